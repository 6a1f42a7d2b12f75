// Chirp ring DMA

module blr_chirp_dma
  import blr_chirp_pkg::*;
  import blr_dma_ring_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS,
    parameter int N_MAX = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring claim at the handoff
    input logic i_claim,
    input chirp_frame_t i_claim_frame,
    output logic o_claim_ready,
    output logic o_claim_drop,

    // Chain enable, profile beats and channel headers
    output logic o_enable,
    input logic i_beat_valid,
    input chirp_beat_t i_beat,
    input logic i_hdr_valid,
    input chirp_hdr_t i_hdr,

    // Ring indices
    input  logic [RING_IDX_W-1:0] i_ring_rd,
    output logic [RING_IDX_W-1:0] o_ring_wr,

    // Events and status
    output logic o_ev_frame,
    output logic o_ev_bus_error,
    output logic o_ev_drop,
    output logic o_idle,

    // AXI4 write manager
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [AXI_LEN_W-1:0] o_axi_awlen,
    output logic [2:0] o_axi_awsize,
    output logic [1:0] o_axi_awburst,
    output logic o_axi_awlock,
    output logic [3:0] o_axi_awcache,
    output logic [2:0] o_axi_awprot,
    output logic o_axi_awvalid,
    input logic i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    output logic o_axi_wvalid,
    input logic i_axi_wready,
    // verilator lint_off UNUSEDSIGNAL
    // Every burst carries ID 0, so responses need no ID match.
    input logic [AXI_ID_W-1:0] i_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    input logic [1:0] i_axi_bresp,
    input logic i_axi_bvalid,
    output logic o_axi_bready
);

  // Buffer depths
  localparam int DATA_DEPTH = 32;
  localparam int BURST_DEPTH = 8;
  localparam int WCMD_DEPTH = 8;

  // Sizes of the largest frame
  localparam int LOG_N_MAX = $clog2(N_MAX);
  localparam int PROFILE_SHIFT_W = $clog2(LOG_N_MAX_MAX);
  localparam int TOTAL_W = CHAN_W + 1 + LOG_N_MAX - 2;
  localparam int ENTRY_PAGES = (32'(entry_bytes(
      NUM_CHANNELS, LOG_N_W'(LOG_N_MAX)
  )) + (1 << PAGE_OFF_W) - 1) >> PAGE_OFF_W;

  // Record offsets in words
  localparam int DESC_WORD_OFF = DESC_OFF >> BYTE_SEL_W;
  localparam int HDR_WORD_OFF = HDR_OFF >> BYTE_SEL_W;
  localparam int HDR_STRIDE_LOG = $clog2(HDR_STRIDE) - BYTE_SEL_W;
  localparam int PROFILE_WORD_OFF = PROFILE_OFF >> BYTE_SEL_W;
  localparam int OFFSET_W = $clog2(PROFILE_WORD_OFF + NUM_CHANNELS * N_MAX / 4);

  // Fixed AXI attributes
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [3:0] CACHE_BUFFERABLE_MODIFIABLE = 4'b0011;

  // Claim and set-up
  logic claim;
  logic [CTX_W-1:0] claim_ctx;
  logic scale;
  logic load;
  logic feeding;
  logic [CTX_W-1:0] feed_ctx;
  logic [PAGE_W-1:0] entry_page;
  logic [LOG_N_W-1:0] log_n_r;
  logic [PROFILE_SHIFT_W-1:0] profile_shift_r;
  logic [TOTAL_W-1:0] total_r;
  logic [NUM_CTX-1:0] error;

  // Profile stream
  logic [OFFSET_W-1:0] beat_offset;
  logic beat_close;
  logic beat_ready;
  logic profile_end;
  logic profile_done;
  logic burst_valid;
  dma_burst_t burst;
  logic burst_pop;
  logic profile_pop;
  logic [AXI_DATA_W-1:0] profile_head;

  // Headers, commands and the address channel
  logic hdr_ready;
  logic hdr_load;
  logic [SLOT_W-1:0] hdr_slot;
  logic hdr_slot_free;
  logic hdr_all;
  logic hdr_done;
  logic [SLOT_W-1:0] hdr_done_slot;
  logic cmd_push;
  dma_wcmd_t wcmd;
  logic wcmd_full;
  dma_src_e aw_src;
  logic [CTX_W-1:0] aw_ctx;
  logic [BEAT_W-1:0] awlen;

  // ---------------------------------------------------------------------------
  // Claim and set-up

  // Size the profile area of the claimed frame: N/4 words a channel
  always_ff @(posedge i_clk) begin
    if (claim) begin
      log_n_r <= i_claim_frame.cfg.log_n;
    end
    if (scale) begin
      profile_shift_r <= PROFILE_SHIFT_W'(log_n_r - LOG_N_W'(2));
      total_r <= TOTAL_W'(NUM_CHANNELS) << (log_n_r - LOG_N_W'(2));
    end
  end

  // ---------------------------------------------------------------------------
  // Ring, contexts, address issue and responses

  blr_dma_ring #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHAN_W(CHAN_W),
      .NUM_STREAMS(1),
      .DESC_WORD_OFF(DESC_WORD_OFF),
      .HDR_WORD_OFF(HDR_WORD_OFF),
      .HDR_STRIDE_LOG(HDR_STRIDE_LOG),
      .ENTRY_PAGES(ENTRY_PAGES)
  ) u_ring (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_claim(i_claim),
      .i_claim_base(i_claim_frame.cfg.ring_base),
      .i_claim_stride(i_claim_frame.cfg.ring_stride),
      .o_claim_ready(o_claim_ready),
      .o_claim_drop(o_claim_drop),
      .o_claim_take(claim),
      .o_claim_ctx(claim_ctx),
      .o_scale(scale),
      .o_load(load),
      .o_feeding(feeding),
      .o_feed_ctx(feed_ctx),
      .o_entry_page(entry_page),
      .i_streams_done(profile_done),
      .i_hdr_valid(i_hdr_valid && o_enable),
      .i_hdr_channel(i_hdr.channel),
      .o_hdr_ready(hdr_ready),
      .o_hdr_load(hdr_load),
      .o_hdr_slot(hdr_slot),
      .o_hdr_slot_free(hdr_slot_free),
      .o_hdr_all(hdr_all),
      .i_hdr_done(hdr_done),
      .i_hdr_done_slot(hdr_done_slot),
      .i_burst_end(profile_end),
      .i_burst_valid(burst_valid),
      .i_burst(burst),
      .o_burst_pop(burst_pop),
      .o_cmd_push(cmd_push),
      .o_cmd(wcmd),
      .i_cmd_full(wcmd_full),
      .o_error(error),
      .i_ring_rd(i_ring_rd),
      .o_ring_wr(o_ring_wr),
      .o_ev_frame(o_ev_frame),
      .o_ev_bus_error(o_ev_bus_error),
      .o_ev_drop(o_ev_drop),
      .o_idle(o_idle),
      .o_aw_src(aw_src),
      .o_aw_ctx(aw_ctx),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(awlen),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready)
  );

  assign o_axi_awid = '0;
  assign o_axi_awlen = AXI_LEN_W'(awlen);
  assign o_axi_awsize = SIZE_8_BYTES;
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = CACHE_BUFFERABLE_MODIFIABLE;
  assign o_axi_awprot = '0;

  // ---------------------------------------------------------------------------
  // Chain enable

  // Let the chain advance while the stream and a header slot can each take one more item,
  // or need none. Both are registered one cycle ahead, so whatever the chain offers in an
  // enabled cycle is taken.
  assign o_enable = i_rst_n && feeding && (beat_ready || profile_done) && (hdr_slot_free || hdr_all);

  // ---------------------------------------------------------------------------
  // Profile stream

  // Place beat i of channel c at word 0x200 + c N/4 + i, closing bursts at 128-byte lines
  assign beat_offset = OFFSET_W'(PROFILE_WORD_OFF)
      + ((OFFSET_W'(i_beat.channel) << profile_shift_r) | OFFSET_W'(i_beat.index));
  assign beat_close = i_beat.last || (&i_beat.index[BEAT_W-1:0]);

  blr_dma_stream #(
      .OFFSET_W(OFFSET_W),
      .TOTAL_W(TOTAL_W),
      .DATA_DEPTH(DATA_DEPTH),
      .BURST_DEPTH(BURST_DEPTH)
  ) u_profile (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load),
      .i_total(total_r),
      .i_ctx(feed_ctx),
      .i_entry_page(entry_page),
      .i_beat_valid(i_beat_valid && o_enable),
      .i_beat_data(i_beat.data),
      .i_beat_offset(beat_offset),
      .i_beat_close(beat_close),
      .o_beat_ready(beat_ready),
      .o_burst_end(profile_end),
      .o_done(profile_done),
      .o_burst_valid(burst_valid),
      .o_burst(burst),
      .i_burst_pop(burst_pop),
      .i_data_pop(profile_pop),
      .o_data_head(profile_head)
  );

  // ---------------------------------------------------------------------------
  // Write-data channel

  blr_chirp_dma_wdata #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CMD_DEPTH(WCMD_DEPTH)
  ) u_wdata (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_push(cmd_push),
      .i_cmd(wcmd),
      .o_cmd_full(wcmd_full),
      .i_desc_load(claim),
      .i_desc_ctx(claim_ctx),
      .i_desc(i_claim_frame),
      .i_error(error),
      .i_hdr_load(hdr_load),
      .i_hdr_slot(hdr_slot),
      .i_hdr(i_hdr),
      .o_profile_pop(profile_pop),
      .i_profile_head(profile_head),
      .o_hdr_done(hdr_done),
      .o_hdr_done_slot(hdr_done_slot),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready)
  );

  // ---------------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  localparam int CHECK_DEPTH = 64;
  localparam int CHECK_PTR_W = $clog2(CHECK_DEPTH);
  localparam int CHECK_BEATS_W = TOTAL_W + 8;

  logic aw_fire;
  logic w_fire;
  logic aw_shown_r;
  logic aw_new;
  logic [BEAT_W-1:0] check_len[CHECK_DEPTH];
  logic [CHECK_PTR_W-1:0] check_len_wr_r;
  logic [CHECK_PTR_W-1:0] check_len_rd_r;
  logic [BEAT_W:0] check_beat_r;
  logic [CHECK_BEATS_W-1:0] check_claim_beats;
  logic [CHECK_BEATS_W-1:0] check_rec_total_r[NUM_CTX];
  logic [CHECK_BEATS_W-1:0] check_rec_beats_r[NUM_CTX];
  logic [CHECK_BEATS_W-1:0] check_in_r;
  logic [CHECK_BEATS_W-1:0] check_out_r;
  logic [CHECK_BEATS_W-1:0] check_hdr_in_r;
  logic [CHECK_BEATS_W-1:0] check_hdr_out_r;

  // Check that the ring core's layout is this block's
  initial begin
    if (HDR_OFF + MAX_CHANNELS * HDR_STRIDE > PROFILE_OFF || DESC_WORDS != DMA_RECORD_WORDS
        || HDR_WORDS != DMA_RECORD_WORDS || (PROFILE_OFF % (1 << PAGE_OFF_W)) != 0
        || AXI_ADDR_W != DMA_ADDR_W || AXI_DATA_W != DMA_DATA_W || MAX_BURST != DMA_MAX_BURST
        || MAX_OUTSTANDING != DMA_MAX_OUTSTANDING || RING_ENTRIES != DMA_RING_ENTRIES
        || RING_IDX_W != DMA_RING_IDX_W || NUM_CHANNELS > MAX_CHANNELS || NUM_CHANNELS < 1
        || N_MAX < (1 << LOG_N_MIN) || N_MAX > (1 << LOG_N_MAX_MAX) || N_MAX != (1 << LOG_N_MAX))
        begin
      $fatal(1, "blr_chirp_dma: ring layout does not fit the address forms");
    end
  end

  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire  = o_axi_wvalid && i_axi_wready;
  assign aw_new  = o_axi_awvalid && !aw_shown_r;

  // Track presented lengths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_shown_r <= 1'b0;
      check_len_wr_r <= '0;
      check_len_rd_r <= '0;
      check_beat_r <= '0;
    end else begin
      aw_shown_r <= o_axi_awvalid && !i_axi_awready;
      if (aw_new) begin
        check_len[check_len_wr_r] <= awlen;
        check_len_wr_r <= check_len_wr_r + 1'b1;
      end
      if (w_fire) begin
        check_beat_r <= o_axi_wlast ? '0 : check_beat_r + 1'b1;
        if (o_axi_wlast) begin
          check_len_rd_r <= check_len_rd_r + 1'b1;
        end
      end
    end
  end

  // Count record beats of every claim, and profile and header beats in and out
  assign check_claim_beats = CHECK_BEATS_W'(NUM_CHANNELS) * (CHECK_BEATS_W'(HDR_WORDS)
      + (CHECK_BEATS_W'(1) << (i_claim_frame.cfg.log_n - LOG_N_W'(2))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_in_r <= '0;
      check_out_r <= '0;
      check_hdr_in_r <= '0;
      check_hdr_out_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        check_rec_beats_r[c] <= '0;
      end
    end else begin
      if (claim) begin
        check_rec_total_r[claim_ctx] <= check_claim_beats;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (claim && claim_ctx == CTX_W'(c)) begin
          check_rec_beats_r[c] <= '0;
        end else if (aw_fire && aw_ctx == CTX_W'(c) && (aw_src inside {SRC_HDR, SRC_STREAM0})) begin
          check_rec_beats_r[c] <= check_rec_beats_r[c] + CHECK_BEATS_W'(awlen) + 1'b1;
        end
      end
      check_in_r <= check_in_r + CHECK_BEATS_W'(i_beat_valid && o_enable);
      check_out_r <= check_out_r + CHECK_BEATS_W'(profile_pop);
      check_hdr_in_r <= check_hdr_in_r + CHECK_BEATS_W'(hdr_load);
      check_hdr_out_r <= check_hdr_out_r + CHECK_BEATS_W'(hdr_done);
    end
  end

  final_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && aw_src == SRC_FINAL |-> check_rec_beats_r[aw_ctx] == check_rec_total_r[aw_ctx])
  else $error("blr_chirp_dma: final descriptor before every record of its entry was issued");

  aw_attributes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> o_axi_awid == '0 && o_axi_awsize == SIZE_8_BYTES
      && o_axi_awburst == BURST_INCR && o_axi_awcache == CACHE_BUFFERABLE_MODIFIABLE
      && o_axi_awprot == '0 && !o_axi_awlock && o_axi_awlen < AXI_LEN_W'(MAX_BURST))
  else $error("blr_chirp_dma: burst with the wrong attributes or longer than 16 beats");

  w_has_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> check_len_wr_r != check_len_rd_r)
  else $error("blr_chirp_dma: write data ahead of its address");

  wlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> o_axi_wlast == (check_beat_r == {1'b0, check_len[check_len_rd_r]}))
  else $error("blr_chirp_dma: WLAST not on the last beat");

  beat_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid && o_enable |-> beat_ready)
  else $error("blr_chirp_dma: profile beat offered while enabled but not taken");

  header_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid && o_enable |-> hdr_ready)
  else $error("blr_chirp_dma: header offered while enabled but not taken");

  last_header_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdr_load |-> i_hdr.frame_last == (i_hdr.channel == CHAN_W'(NUM_CHANNELS - 1)))
  else $error("blr_chirp_dma: frame's last header not on its last channel");

  beats_not_duplicated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_out_r <= check_in_r && check_hdr_out_r <= check_hdr_in_r)
  else $error("blr_chirp_dma: more beats written than the chain gave");

  nothing_left_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> check_out_r == check_in_r && check_hdr_out_r == check_hdr_in_r)
  else $error("blr_chirp_dma: idle with a beat or header not written");

  w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ))
  else $error("blr_chirp_dma: W dropped or changed before WREADY");

  bus_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready && !o_claim_ready && !o_enable)
  else $error("blr_chirp_dma: bus or chain active in reset");
`endif

endmodule
