// SPAD DMA write-data channel

module blr_spad_dma_wdata
  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;
  import blr_spad_dma_pkg::*;
#(
    parameter int CMD_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // One command per burst, in address order
    input logic i_cmd_push,
    input dma_wcmd_t i_cmd,
    output logic o_cmd_full,

    // Descriptor of each frame in flight
    input logic i_desc_load,
    input logic [CTX_W-1:0] i_desc_ctx,
    input dma_desc_t i_desc,
    input logic [NUM_CTX-1:0] i_error,

    // Header slots
    input logic i_hdr_load,
    input logic [SLOT_W-1:0] i_hdr_slot,
    input spad_hdr_t i_hdr,

    // Beat data of the two streams
    output logic o_raw_pop,
    input logic [AXI_DATA_W-1:0] i_raw_head,
    output logic o_rate_pop,
    input logic [AXI_DATA_W-1:0] i_rate_head,

    // Last beat of a header taken from its slot
    output logic o_hdr_done,
    output logic [SLOT_W-1:0] o_hdr_done_slot,

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    output logic o_axi_wvalid,
    input logic i_axi_wready
);

  localparam int SRC_W = $bits(dma_src_e);
  localparam int CMD_TAG_W = SRC_W + SLOT_W;
  localparam int ECHO_SEL_W = $clog2(MAX_ECHOES);

  // Word indices of a header and a descriptor
  localparam int HDR_W_MAIN = 0;
  localparam int HDR_W_COUNTS = 1;
  localparam int HDR_W_SUMS = 2;
  localparam int HDR_W_ECHO = 4;
  localparam int DESC_W_MAIN = 0;
  localparam int DESC_W_SHOTS = 1;
  localparam int DESC_W_COUNTS = 2;
  localparam int DESC_W_PORT = 3;
  localparam int DESC_W_STRAY = 4;
  localparam int DESC_W_WAIT = 5;

  logic [CMD_TAG_W-1:0] tag;
  dma_src_e src;
  logic [SLOT_W-1:0] sel;
  // A record is at most eight words, so only the low beat bits select one
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_W-1:0] beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_SEL_W-1:0] word_sel;
  logic last_beat;
  logic take;
  logic [AXI_DATA_W-1:0] word;

  dma_desc_t desc_r[NUM_CTX];
  dma_desc_t desc;
  logic desc_final;
  desc_word0_t desc_word0;
  desc_word1_t desc_word1;
  desc_word2_t desc_word2;
  desc_word5_t desc_word5;
  logic [AXI_DATA_W-1:0] desc_word;

  spad_hdr_t hdr_masked;
  spad_hdr_t hdr_r[HDR_SLOTS];
  spad_hdr_t hdr;
  logic [ECHO_SEL_W-1:0] echo_sel;
  logic [AXI_DATA_W-1:0] hdr_word;

  blr_dma_beats #(
      .CMD_DEPTH(CMD_DEPTH),
      .TAG_W(CMD_TAG_W),
      .BEAT_W(BEAT_W),
      .DATA_W(AXI_DATA_W)
  ) u_beats (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_push(i_cmd_push),
      .i_cmd_tag({i_cmd.src, i_cmd.sel}),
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

  // Take stream beats and report the last beat of each header
  assign src = dma_src_e'(tag[CMD_TAG_W-1-:SRC_W]);
  assign sel = tag[SLOT_W-1:0];
  assign o_raw_pop = take && (src == SRC_RAW);
  assign o_rate_pop = take && (src == SRC_RATE);
  assign o_hdr_done = take && last_beat && (src == SRC_HDR);
  assign o_hdr_done_slot = sel;

  // Store the descriptor of a claimed frame
  always_ff @(posedge i_clk) begin
    if (i_desc_load) begin
      desc_r[i_desc_ctx] <= i_desc;
    end
  end

  // Store a header with its unlisted echoes zeroed
  always_comb begin
    hdr_masked = i_hdr;
    for (int j = 0; j < MAX_ECHOES; j++) begin
      if (ECHO_CNT_W'(j) >= i_hdr.echo_count) begin
        hdr_masked.echoes[j] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_load) begin
      hdr_r[i_hdr_slot] <= hdr_masked;
    end
  end

  // Format the descriptor word of this beat, VALID and ERROR only in the final one
  assign word_sel = WORD_SEL_W'(beat);
  assign desc = desc_r[sel];
  assign desc_final = src == SRC_FINAL;

  always_comb begin
    desc_word0 = '0;
    desc_word0.frame_num = desc.frame_num;
    desc_word0.valid = desc_final;
    desc_word0.error = desc_final && i_error[sel];
    desc_word0.raw = desc.raw;
    desc_word0.bin_shift = desc.bin_shift;
    desc_word0.width = desc.width;
    desc_word0.steps = desc.steps;

    desc_word1 = '0;
    desc_word1.shot_period = desc.shot_period;
    desc_word1.range_end = desc.range_end;
    desc_word1.nb = desc.nb;
    desc_word1.total_shots = desc.total_shots;

    desc_word2 = '0;
    desc_word2.accepted = desc.accepted;
    desc_word2.missed = desc.missed;
    desc_word2.bg_lo = desc.bg_lo;
    desc_word2.bg_hi = desc.bg_hi;

    desc_word5 = '0;
    desc_word5.echo_k = desc.echo_k;
    desc_word5.wait_cycles = desc.wait_cycles;

    unique case (int'(word_sel))
      DESC_W_MAIN: desc_word = desc_word0;
      DESC_W_SHOTS: desc_word = desc_word1;
      DESC_W_COUNTS: desc_word = desc_word2;
      DESC_W_PORT: desc_word = {desc.extra, desc.late};
      DESC_W_STRAY: desc_word = {desc.out_of_gate, desc.stray};
      DESC_W_WAIT: desc_word = desc_word5;
      default: desc_word = '0;
    endcase
  end

  // Format the header word of this beat
  assign hdr = hdr_r[sel];
  assign echo_sel = word_sel[ECHO_SEL_W-1:0];

  always_comb begin
    unique case (int'(word_sel))
      HDR_W_MAIN: begin
        hdr_word = hdr_word0_t'{
            pad3: '0,
            echo_count: hdr.echo_count,
            pad2: '0,
            channel: hdr.channel,
            pad1: '0,
            bg_empty: hdr.bg_empty,
            pad0: '0,
            mu: hdr.mu
        };
      end
      HDR_W_COUNTS: begin
        hdr_word = hdr_word1_t'{
            pad1: '0,
            total: hdr.stats.total_h,
            pad0: '0,
            observed: hdr.stats.observed
        };
      end
      HDR_W_SUMS: begin
        hdr_word = hdr_word2_t'{
            pad1: '0,
            sum_armed: hdr.stats.sum_armed,
            pad0: '0,
            sum_h: hdr.stats.sum_h
        };
      end
      HDR_W_ECHO, HDR_W_ECHO + 1, HDR_W_ECHO + 2, HDR_W_ECHO + 3: begin
        hdr_word = echo_word_t'{
            at_edge: hdr.echoes[echo_sel].at_edge,
            amp: hdr.echoes[echo_sel].amp,
            excess: hdr.echoes[echo_sel].excess,
            pos: hdr.echoes[echo_sel].pos
        };
      end
      default: hdr_word = '0;
    endcase
  end

  always_comb begin
    unique case (src)
      SRC_RAW:  word = i_raw_head;
      SRC_RATE: word = i_rate_head;
      SRC_HDR:  word = hdr_word;
      default:  word = desc_word;
    endcase
  end

  // Assertions

`ifndef SYNTHESIS
  record_lengths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_push && (i_cmd.src == SRC_CLEAR || i_cmd.src == SRC_FINAL || i_cmd.src == SRC_HDR)
      |-> i_cmd.len == BEAT_W'(DESC_WORDS - 1))
  else $error("blr_spad_dma_wdata: descriptor or header burst of the wrong length");

  source_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_push |-> i_cmd.src inside {SRC_CLEAR, SRC_FINAL, SRC_HDR, SRC_RAW, SRC_RATE})
  else $error("blr_spad_dma_wdata: command of no source");
`endif

endmodule
