// Chirp DMA write-data channel

module blr_chirp_dma_wdata
  import blr_chirp_pkg::*;
  import blr_dma_ring_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS,
    parameter int CMD_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // One command per burst, in address order
    input logic i_cmd_push,
    input dma_wcmd_t i_cmd,
    output logic o_cmd_full,

    // Frame of each context in flight
    input logic i_desc_load,
    input logic [CTX_W-1:0] i_desc_ctx,
    // verilator lint_off UNUSEDSIGNAL
    // The descriptor shows only the frame's own fields, not its bank set, delays, filter or ring.
    input chirp_frame_t i_desc,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_CTX-1:0] i_error,

    // Header slots
    input logic i_hdr_load,
    input logic [SLOT_W-1:0] i_hdr_slot,
    input chirp_hdr_t i_hdr,

    // Profile beats
    output logic o_profile_pop,
    input logic [AXI_DATA_W-1:0] i_profile_head,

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
  localparam int WORD_SEL_W = $clog2(DMA_RECORD_WORDS);
  localparam int ECHO_SEL_W = $clog2(MAX_ECHOES);
  localparam int CLIP_WORDS = MAX_CHANNELS / 2;
  localparam int CLIP_SEL_W = $clog2(CLIP_WORDS);

  // Word indices of a header and a descriptor
  localparam int HDR_W_MAIN = 0;
  localparam int HDR_W_ECHO = 4;
  localparam int DESC_W_MAIN = 0;
  localparam int DESC_W_SWEEP = 1;
  localparam int DESC_W_LIST = 2;
  localparam int DESC_W_LOST = 3;
  localparam int DESC_W_CLIPS = 4;

  // Fields of a frame that its descriptor shows
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame_num;
    logic win_en;
    logic [LOG_N_W-1:0] log_n;
    logic [LOG_R_W-1:0] log_r;
    logic [SWEEPS_W-1:0] sweeps;
    logic [PHASE_W-1:0] f0;
    logic [PHASE_W-1:0] rate;
    logic [SKIP_W-1:0] skip;
    logic [BIN_W-1:0] bg_lo;
    logic [BIN_W-1:0] bg_hi;
    logic [ECHO_K_W-1:0] echo_k;
    logic [LOST_W-1:0] gaps_before;
    logic [LOST_W-1:0] overruns_before;
    logic [MAX_CHANNELS-1:0][CLIP_W-1:0] clips;
  } desc_t;

  // Descriptor and header words as they appear in memory
  typedef struct packed {
    logic [SWEEPS_W-1:0] sweeps;
    logic [3:0] pad3;
    logic [CHAN_W-1:0] last_channel;
    logic [4:0] pad2;
    logic [LOG_R_W-1:0] log_r;
    logic [LOG_N_W-1:0] log_n;
    logic pad1;
    logic win_en;
    logic error;
    logic valid;
    logic [FRAME_NUM_W-1:0] frame_num;
  } desc_word0_t;

  typedef struct packed {
    logic [7:0] pad3;
    logic [ECHO_K_W-1:0] echo_k;
    logic [3:0] pad2;
    logic [BIN_W-1:0] bg_hi;
    logic [3:0] pad1;
    logic [BIN_W-1:0] bg_lo;
    logic [3:0] pad0;
    logic [SKIP_W-1:0] skip;
  } desc_word2_t;

  typedef struct packed {
    logic [10:0] pad2;
    logic [HEADROOM_W-1:0] headroom;
    logic [4:0] pad1;
    logic [ECHO_CNT_W-1:0] count;
    logic [4:0] pad0;
    logic [CHAN_W-1:0] channel;
    logic [FLOAT_W-1:0] noise;
  } hdr_word0_t;

  typedef struct packed {
    logic [13:0] pad;
    logic [POS_W-1:0] pos;
    logic [FLOAT_W-1:0] power;
  } echo_word_t;

  logic [CMD_TAG_W-1:0] tag;
  dma_src_e src;
  logic [SLOT_W-1:0] sel;
  // A record is eight words, so only the low beat bits select one
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_W-1:0] beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_SEL_W-1:0] word_sel;
  logic last_beat;
  logic take;
  logic [AXI_DATA_W-1:0] word;

  desc_t desc_in;
  desc_t desc_r[NUM_CTX];
  desc_t desc;
  logic desc_final;
  desc_word0_t desc_word0;
  desc_word2_t desc_word2;
  logic [CLIP_SEL_W-1:0] clip_sel;
  logic [AXI_DATA_W-1:0] desc_word;

  chirp_hdr_t hdr_masked;
  chirp_hdr_t hdr_r[HDR_SLOTS];
  // The last-header flag is not written to memory
  /* verilator lint_off UNUSEDSIGNAL */
  chirp_hdr_t hdr;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Take profile beats and report the last beat of each header
  assign src = dma_src_e'(tag[CMD_TAG_W-1-:SRC_W]);
  assign sel = tag[SLOT_W-1:0];
  assign o_profile_pop = take && (src == SRC_STREAM0);
  assign o_hdr_done = take && last_beat && (src == SRC_HDR);
  assign o_hdr_done_slot = sel;

  // Store the descriptor fields of a claimed frame, with no clip count past the last channel
  always_comb begin
    desc_in.frame_num = i_desc.frame_num;
    desc_in.win_en = i_desc.cfg.win_en;
    desc_in.log_n = i_desc.cfg.log_n;
    desc_in.log_r = i_desc.cfg.log_r;
    desc_in.sweeps = i_desc.cfg.sweeps;
    desc_in.f0 = i_desc.cfg.f0;
    desc_in.rate = i_desc.cfg.rate;
    desc_in.skip = i_desc.cfg.skip;
    desc_in.bg_lo = i_desc.cfg.bg_lo;
    desc_in.bg_hi = i_desc.cfg.bg_hi;
    desc_in.echo_k = i_desc.cfg.echo_k;
    desc_in.gaps_before = i_desc.gaps_before;
    desc_in.overruns_before = i_desc.overruns_before;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      desc_in.clips[c] = (c < NUM_CHANNELS) ? i_desc.clips[c] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_desc_load) begin
      desc_r[i_desc_ctx] <= desc_in;
    end
  end

  // Store a header with its unlisted echoes zeroed
  always_comb begin
    hdr_masked = i_hdr;
    for (int j = 0; j < MAX_ECHOES; j++) begin
      if (ECHO_CNT_W'(j) >= i_hdr.count) begin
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
  assign clip_sel = CLIP_SEL_W'(word_sel - WORD_SEL_W'(DESC_W_CLIPS));

  always_comb begin
    desc_word0 = '0;
    desc_word0.frame_num = desc.frame_num;
    desc_word0.valid = desc_final;
    desc_word0.error = desc_final && i_error[sel];
    desc_word0.win_en = desc.win_en;
    desc_word0.log_n = desc.log_n;
    desc_word0.log_r = desc.log_r;
    desc_word0.last_channel = CHAN_W'(NUM_CHANNELS - 1);
    desc_word0.sweeps = desc.sweeps;

    desc_word2 = '0;
    desc_word2.skip = desc.skip;
    desc_word2.bg_lo = desc.bg_lo;
    desc_word2.bg_hi = desc.bg_hi;
    desc_word2.echo_k = desc.echo_k;

    unique case (int'(word_sel))
      DESC_W_MAIN: desc_word = desc_word0;
      DESC_W_SWEEP: desc_word = {desc.rate, desc.f0};
      DESC_W_LIST: desc_word = desc_word2;
      DESC_W_LOST: desc_word = AXI_DATA_W'({desc.overruns_before, desc.gaps_before});
      default: desc_word = {desc.clips[2*clip_sel+1], desc.clips[2*clip_sel]};
    endcase
  end

  // Format the header word of this beat
  assign hdr = hdr_r[sel];
  assign echo_sel = word_sel[ECHO_SEL_W-1:0];

  always_comb begin
    unique case (int'(word_sel))
      HDR_W_MAIN: begin
        hdr_word = hdr_word0_t'{
            pad2: '0,
            headroom: hdr.headroom,
            pad1: '0,
            count: hdr.count,
            pad0: '0,
            channel: hdr.channel,
            noise: hdr.noise
        };
      end
      HDR_W_ECHO, HDR_W_ECHO + 1, HDR_W_ECHO + 2, HDR_W_ECHO + 3: begin
        hdr_word = echo_word_t'{
            pad: '0,
            pos: hdr.echoes[echo_sel].pos,
            power: hdr.echoes[echo_sel].power
        };
      end
      default: hdr_word = '0;
    endcase
  end

  always_comb begin
    unique case (src)
      SRC_STREAM0: word = i_profile_head;
      SRC_HDR: word = hdr_word;
      default: word = desc_word;
    endcase
  end

  // Assertions

`ifndef SYNTHESIS
  initial begin
    if (MAX_CHANNELS % 2 != 0 || DMA_RECORD_WORDS != DESC_WORDS || DMA_RECORD_WORDS != HDR_WORDS
        || HDR_W_ECHO + MAX_ECHOES > HDR_WORDS || DESC_W_CLIPS + CLIP_WORDS > DESC_WORDS) begin
      $fatal(1, "blr_chirp_dma_wdata: record layout does not fit the word selects");
    end
  end

  record_lengths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_push && (i_cmd.src inside {SRC_CLEAR, SRC_FINAL, SRC_HDR})
      |-> i_cmd.len == BEAT_W'(DMA_RECORD_WORDS - 1))
  else $error("blr_chirp_dma_wdata: descriptor or header burst of the wrong length");

  source_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_push |-> i_cmd.src inside {SRC_CLEAR, SRC_FINAL, SRC_HDR, SRC_STREAM0})
  else $error("blr_chirp_dma_wdata: command of no source");
`endif

endmodule
