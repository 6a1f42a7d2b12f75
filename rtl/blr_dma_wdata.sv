// DMA write-data channel

module blr_dma_wdata
  import blr_pkg::*;
  import blr_dma_pkg::*;
#(
    parameter int CMD_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // One command per burst, in address order
    input logic i_cmd_push,
    input dma_wcmd_t i_cmd,
    output logic o_cmd_full,

    // Header buffer
    input logic i_hdr_load,
    input blr_hdr_t i_hdr,
    input logic [CLIP_W-1:0] i_hdr_clip,
    input logic i_diag,

    // Descriptor sources
    input dma_desc_t i_clear_desc,
    input dma_desc_t i_final_desc,
    input logic i_final_error,

    // Packed profile words
    output logic o_prof_pop,
    input logic [AXI_DATA_W-1:0] i_prof_head,

    // Last beat of a burst taken from its source
    output logic o_done,
    output dma_src_e o_done_src,

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    output logic o_axi_wvalid,
    input logic i_axi_wready
);

  localparam int SRC_W = $bits(dma_src_e);
  localparam int HDR_BEAT_W = $clog2(HDR_WORDS);
  localparam int ECHO_SEL_W = $clog2(MAX_ECHOES);

  // Header word indices
  localparam int HDR_W_MAIN = 0;
  localparam int HDR_W_MEAN_INT = 1;
  localparam int HDR_W_MEAN_FRAC = 2;
  localparam int HDR_W_NOISE_INT = 3;
  localparam int HDR_W_NOISE_FRAC = 4;
  localparam int HDR_W_ECHO = 8;

  logic [SRC_W-1:0] tag;
  dma_src_e src;
  logic [BEAT_W-1:0] beat;
  logic last_beat;
  logic take;
  logic [AXI_DATA_W-1:0] word;

  blr_hdr_t hdr_masked;
  blr_hdr_t hdr_r;
  logic [CLIP_W-1:0] hdr_clip_r;
  logic [AXI_DATA_W-1:0] hdr_word;
  logic [ECHO_SEL_W-1:0] echo_sel;
  dma_desc_t desc;
  desc_word0_t desc_word0;
  desc_word1_t desc_word1;

  blr_dma_beats #(
      .CMD_DEPTH(CMD_DEPTH),
      .TAG_W(SRC_W),
      .BEAT_W(BEAT_W),
      .DATA_W(AXI_DATA_W)
  ) u_beats (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_push(i_cmd_push),
      .i_cmd_tag(i_cmd.src),
      .i_cmd_len(i_cmd.len),
      .o_cmd_full(o_cmd_full),
      .o_tag(tag),
      .o_beat(beat),
      .o_last(last_beat),
      .o_take(take),
      .i_word(word),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready)
  );

  // Take profile words and report the last beat of each burst
  assign src = dma_src_e'(tag);
  assign o_prof_pop = take && (src == SRC_PROF);
  assign o_done = take && last_beat;
  assign o_done_src = src;

  // Keep only the beam of a diagnostic header and zero unlisted echoes
  always_comb begin
    hdr_masked = i_hdr;
    if (i_diag) begin
      hdr_masked = '0;
      hdr_masked.beam = i_hdr.beam;
    end
    for (int j = 0; j < MAX_ECHOES; j++) begin
      if (ECHO_CNT_W'(j) >= hdr_masked.echo_count) begin
        hdr_masked.echoes[j] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_load) begin
      hdr_r <= hdr_masked;
      hdr_clip_r <= i_hdr_clip;
    end
  end

  // Format the header word of this beat
  assign echo_sel = beat[ECHO_SEL_W-1:0];

  always_comb begin
    unique case (int'(beat[HDR_BEAT_W-1:0]))
      HDR_W_MAIN: begin
        hdr_word = hdr_word0_t'{
            pad2: '0,
            clip: hdr_clip_r,
            pad1: '0,
            beam: hdr_r.beam,
            pad0: '0,
            echo_count: hdr_r.echo_count,
            e2: hdr_r.e2,
            e1: hdr_r.e1
        };
      end
      HDR_W_MEAN_INT: hdr_word = hdr_r.mean_int;
      HDR_W_MEAN_FRAC: hdr_word = AXI_DATA_W'(hdr_r.mean_frac);
      HDR_W_NOISE_INT: hdr_word = hdr_r.noise_int;
      HDR_W_NOISE_FRAC: hdr_word = AXI_DATA_W'(hdr_r.noise_frac);
      HDR_W_ECHO, HDR_W_ECHO + 1, HDR_W_ECHO + 2, HDR_W_ECHO + 3: begin
        hdr_word = echo_word_t'{
            amplitude: hdr_r.echoes[echo_sel].amplitude,
            offset: hdr_r.echoes[echo_sel].offset,
            pad: '0,
            lag: hdr_r.echoes[echo_sel].lag
        };
      end
      default: hdr_word = '0;
    endcase
  end

  // Format the descriptor, VALID and ERROR only in the final one
  assign desc = (src == SRC_FINAL) ? i_final_desc : i_clear_desc;

  always_comb begin
    desc_word0 = '0;
    desc_word0.frame_num = desc.frame_num;
    desc_word0.valid = (src == SRC_FINAL);
    desc_word0.error = (src == SRC_FINAL) && i_final_error;
    desc_word0.diag = desc.diag;
    desc_word0.m = desc.m;
    desc_word0.chip_div = desc.chip_div;
    desc_word1 = '0;
    desc_word1.periods = desc.periods;
    desc_word1.bg_lo = desc.bg_lo;
    desc_word1.bg_hi = desc.bg_hi;
  end

  always_comb begin
    unique case (src)
      SRC_PROF: word = i_prof_head;
      SRC_HDR:  word = hdr_word;
      default:  word = beat[0] ? AXI_DATA_W'(desc_word1) : AXI_DATA_W'(desc_word0);
    endcase
  end

`ifndef SYNTHESIS
  burst_length_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_push && (i_cmd.src == SRC_CLEAR || i_cmd.src == SRC_FINAL)
      |-> i_cmd.len == BEAT_W'(DESC_WORDS - 1))
  else $error("blr_dma_wdata: descriptor burst of the wrong length");

  header_length_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_push && i_cmd.src == SRC_HDR |-> i_cmd.len == BEAT_W'(HDR_WORDS - 1))
  else $error("blr_dma_wdata: header burst of the wrong length");
`endif

endmodule
