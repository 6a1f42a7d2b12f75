// Descriptor ring DMA core

module blr_dma_ring
  import blr_dma_ring_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int CHAN_W = 4,
    parameter int NUM_STREAMS = 2,
    parameter int DESC_WORD_OFF = 0,
    parameter int HDR_WORD_OFF = 32,
    parameter int HDR_STRIDE_LOG = 3,
    parameter int ENTRY_PAGES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring claim
    input logic i_claim,
    input logic [PAGE_W-1:0] i_claim_base,
    input logic [PAGE_W-1:0] i_claim_stride,
    output logic o_claim_ready,
    output logic o_claim_drop,
    output logic o_claim_take,
    output logic [CTX_W-1:0] o_claim_ctx,

    // Set-up and feed of the newest frame
    output logic o_scale,
    output logic o_load,
    output logic o_feeding,
    output logic [CTX_W-1:0] o_feed_ctx,
    output logic [PAGE_W-1:0] o_entry_page,
    input logic i_streams_done,

    // Channel headers
    input logic i_hdr_valid,
    input logic [CHAN_W-1:0] i_hdr_channel,
    output logic o_hdr_ready,
    output logic o_hdr_load,
    output logic [SLOT_W-1:0] o_hdr_slot,
    output logic o_hdr_slot_free,
    output logic o_hdr_all,
    input logic i_hdr_done,
    input logic [SLOT_W-1:0] i_hdr_done_slot,

    // Closed record bursts
    input logic [NUM_STREAMS-1:0] i_burst_end,
    input logic [NUM_STREAMS-1:0] i_burst_valid,
    input dma_burst_t [NUM_STREAMS-1:0] i_burst,
    output logic [NUM_STREAMS-1:0] o_burst_pop,

    // Write-data commands, and the error flag of each frame in flight
    output logic o_cmd_push,
    output dma_wcmd_t o_cmd,
    input logic i_cmd_full,
    output logic [NUM_CTX-1:0] o_error,

    // Ring indices, events and status
    input logic [DMA_RING_IDX_W-1:0] i_ring_rd,
    output logic [DMA_RING_IDX_W-1:0] o_ring_wr,
    output logic o_ev_frame,
    output logic o_ev_bus_error,
    output logic o_ev_drop,
    output logic o_idle,

    // Burst on the address channel
    output dma_src_e o_aw_src,
    output logic [CTX_W-1:0] o_aw_ctx,

    // AXI4 write address and response
    output logic [DMA_ADDR_W-1:0] o_axi_awaddr,
    output logic [BEAT_W-1:0] o_axi_awlen,
    output logic o_axi_awvalid,
    input logic i_axi_awready,
    input logic [1:0] i_axi_bresp,
    input logic i_axi_bvalid,
    output logic o_axi_bready
);

  // Widths
  localparam int OUTSTANDING_W = $clog2(DMA_MAX_OUTSTANDING + 1);
  localparam int ENTRY_SEL_W = $clog2(DMA_RING_ENTRIES);
  localparam int SCALE_W = PAGE_W + ENTRY_SEL_W;
  localparam int HDR_COUNT_W = CHAN_W + 1;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCALE,
    ST_SUM,
    ST_FEED
  } state_e;

  // Claim and set-up
  state_e state_r;
  state_e state_nxt;
  logic [DMA_RING_IDX_W-1:0] claim_idx_r;
  logic [CTX_W-1:0] claim_ctx;
  logic claim_free;
  logic claim_full;
  logic claim;
  logic ev_drop_r;

  logic [CTX_W-1:0] feed_ctx_r;
  logic [PAGE_W-1:0] base_r;
  logic [PAGE_W-1:0] stride_r;
  logic [ENTRY_SEL_W-1:0] entry_sel_r;
  logic [SCALE_W-1:0] scale_lo_r;
  logic [SCALE_W-1:0] scale_hi_r;
  logic [PAGE_W-1:0] entry_page_r;
  logic [PAGE_W-1:0] entry_page_nxt;
  logic load;
  logic feed_done;
  logic clear_pend_r;

  // Frames in flight, one context each
  logic [NUM_CTX-1:0] busy_r;
  logic [NUM_CTX-1:0] clear_done_r;
  logic [NUM_CTX-1:0] fed_r;
  logic [NUM_CTX-1:0] final_sent_r;
  logic [NUM_CTX-1:0] err_r;
  logic [PAGE_W-1:0] desc_page_r[NUM_CTX];
  logic [PENDING_W-1:0] pending_r[NUM_CTX];
  logic [PENDING_W-1:0] pending_nxt[NUM_CTX];
  logic [PENDING_W-1:0] ends;
  logic [CTX_W-1:0] fin_ctx_r;
  logic [DMA_RING_IDX_W-1:0] ring_wr_r;
  logic ev_frame_r;
  logic ev_bus_error_r;

  // Header slots
  logic hdr_ready;
  logic hdr_fire;
  logic [HDR_COUNT_W-1:0] hdr_count_r;
  logic [SLOT_W-1:0] hdr_wr_r;
  logic [SLOT_W-1:0] hdr_iss_r;
  logic [HDR_SLOTS-1:0] slot_full_r;
  logic [HDR_SLOTS-1:0] slot_sent_r;
  logic [CTX_W-1:0] slot_ctx_r[HDR_SLOTS];
  logic [WORD_ADDR_W-1:0] slot_addr_r[HDR_SLOTS];

  // Address channel
  logic go_final;
  logic go_clear;
  logic go_hdr;
  logic [NUM_STREAMS-1:0] go_stream;
  logic [NUM_STREAMS-1:0] pick;
  logic aw_free;
  logic aw_load;
  logic awvalid_r;
  logic [WORD_ADDR_W-1:0] aw_word_r;
  logic [BEAT_W-1:0] awlen_r;
  dma_src_e aw_src_r;
  logic [CTX_W-1:0] aw_ctx_r;
  dma_src_e load_src;
  logic [WORD_ADDR_W-1:0] load_word;
  logic [BEAT_W-1:0] load_len;
  logic [SLOT_W-1:0] load_sel;
  dma_tag_t load_tag;

  // Responses
  logic b_fire;
  logic b_error;
  dma_tag_t b_tag;
  logic tag_empty;
  logic tag_full;
  logic [OUTSTANDING_W-1:0] tag_count;

  // ---------------------------------------------------------------------------
  // Claim and ring indices

  // Drop when the claim would make 17 entries outstanding, with RING_RD as it is now
  assign claim_ctx = claim_idx_r[CTX_W-1:0];
  assign claim_full = DMA_RING_IDX_W'(claim_idx_r - i_ring_rd) == DMA_RING_IDX_W'(DMA_RING_ENTRIES);
  assign claim_free = (state_r == ST_IDLE) && !busy_r[claim_ctx] && !clear_pend_r;
  assign claim = i_claim && !claim_full;

  assign o_claim_ready = i_rst_n && (claim_free || claim_full);
  assign o_claim_drop = i_rst_n && claim_full;
  assign o_claim_take = claim;
  assign o_claim_ctx = claim_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_idx_r <= '0;
      feed_ctx_r  <= '0;
      ev_drop_r   <= 1'b0;
    end else begin
      claim_idx_r <= claim_idx_r + DMA_RING_IDX_W'(claim);
      if (claim) begin
        feed_ctx_r <= claim_ctx;
      end
      ev_drop_r <= i_claim && claim_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim) begin
      base_r <= i_claim_base;
      stride_r <= i_claim_stride;
      entry_sel_r <= claim_idx_r[ENTRY_SEL_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Set-up and feed

  // Form the entry page in two steps, partial products then sum
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCALE) begin
      scale_lo_r <= (entry_sel_r[0] ? SCALE_W'(stride_r) : '0)
          + (entry_sel_r[1] ? SCALE_W'(stride_r) << 1 : '0);
      scale_hi_r <= (entry_sel_r[2] ? SCALE_W'(stride_r) << 2 : '0)
          + (entry_sel_r[3] ? SCALE_W'(stride_r) << 3 : '0);
    end
    if (state_r == ST_SUM) begin
      entry_page_r <= entry_page_nxt;
    end
  end

  assign entry_page_nxt = PAGE_W'(SCALE_W'(base_r) + scale_lo_r + scale_hi_r);
  assign load = state_r == ST_SUM;
  assign feed_done = i_streams_done && (hdr_count_r == HDR_COUNT_W'(NUM_CHANNELS));

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (claim) begin
          state_nxt = ST_SCALE;
        end
      end
      ST_SCALE: begin
        state_nxt = ST_SUM;
      end
      ST_SUM: begin
        state_nxt = ST_FEED;
      end
      ST_FEED: begin
        if (feed_done) begin
          state_nxt = ST_IDLE;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_scale = state_r == ST_SCALE;
  assign o_load = load;
  assign o_feeding = state_r == ST_FEED;
  assign o_feed_ctx = feed_ctx_r;
  assign o_entry_page = entry_page_r;

  // ---------------------------------------------------------------------------
  // Header slots

  // Take headers into two slots, each freed when its last beat goes out
  assign hdr_ready = (state_r == ST_FEED) && !slot_full_r[hdr_wr_r]
      && (hdr_count_r != HDR_COUNT_W'(NUM_CHANNELS));
  assign hdr_fire = i_hdr_valid && hdr_ready;
  assign o_hdr_ready = i_rst_n && hdr_ready;
  assign o_hdr_load = hdr_fire;
  assign o_hdr_slot = hdr_wr_r;
  assign o_hdr_slot_free = !slot_full_r[hdr_wr_r];
  assign o_hdr_all = hdr_count_r == HDR_COUNT_W'(NUM_CHANNELS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_count_r <= '0;
      hdr_wr_r <= '0;
      hdr_iss_r <= '0;
      slot_full_r <= '0;
      slot_sent_r <= '0;
    end else begin
      if (claim) begin
        hdr_count_r <= '0;
      end else if (hdr_fire) begin
        hdr_count_r <= hdr_count_r + 1'b1;
      end

      if (hdr_fire) begin
        hdr_wr_r <= hdr_wr_r + 1'b1;
        slot_full_r[hdr_wr_r] <= 1'b1;
      end
      if (aw_load && load_src == SRC_HDR) begin
        hdr_iss_r <= hdr_iss_r + 1'b1;
        slot_sent_r[hdr_iss_r] <= 1'b1;
      end
      if (i_hdr_done) begin
        slot_full_r[i_hdr_done_slot] <= 1'b0;
        slot_sent_r[i_hdr_done_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      slot_ctx_r[hdr_wr_r] <= feed_ctx_r;
      slot_addr_r[hdr_wr_r] <= {
        entry_page_r, PAGE_WORD_W'(HDR_WORD_OFF + (int'(i_hdr_channel) << HDR_STRIDE_LOG))
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Frames in flight

  // Count each context's record bursts from the last beat of each to its response
  always_comb begin
    ends = PENDING_W'(hdr_fire);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      ends = ends + PENDING_W'(i_burst_end[s]);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pending_nxt[c] = pending_r[c];
      if (feed_ctx_r == CTX_W'(c)) begin
        pending_nxt[c] = pending_nxt[c] + ends;
      end
      if (b_fire && b_tag.kind == RESP_RECORD && b_tag.ctx == CTX_W'(c)) begin
        pending_nxt[c] = pending_nxt[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      clear_done_r <= '0;
      fed_r <= '0;
      final_sent_r <= '0;
      err_r <= '0;
      clear_pend_r <= 1'b0;
      fin_ctx_r <= '0;
      ring_wr_r <= '0;
      ev_frame_r <= 1'b0;
      ev_bus_error_r <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_r[c] <= pending_nxt[c];
      end

      // Open a context at its claim
      if (claim) begin
        busy_r[claim_ctx] <= 1'b1;
        clear_done_r[claim_ctx] <= 1'b0;
        fed_r[claim_ctx] <= 1'b0;
        final_sent_r[claim_ctx] <= 1'b0;
        err_r[claim_ctx] <= 1'b0;
      end

      if (load) begin
        clear_pend_r <= 1'b1;
      end else if (aw_load && load_src == SRC_CLEAR) begin
        clear_pend_r <= 1'b0;
      end

      if (state_r == ST_FEED && feed_done) begin
        fed_r[feed_ctx_r] <= 1'b1;
      end

      if (aw_load && load_src == SRC_FINAL) begin
        final_sent_r[fin_ctx_r] <= 1'b1;
        fin_ctx_r <= fin_ctx_r + 1'b1;
      end

      // Follow each response to its context
      if (b_fire && b_tag.kind == RESP_CLEAR) begin
        clear_done_r[b_tag.ctx] <= 1'b1;
      end
      if (b_error && b_tag.kind != RESP_FINAL) begin
        err_r[b_tag.ctx] <= 1'b1;
      end
      if (b_fire && b_tag.kind == RESP_FINAL) begin
        busy_r[b_tag.ctx] <= 1'b0;
        ring_wr_r <= ring_wr_r + 1'b1;
      end
      ev_frame_r <= b_fire && b_tag.kind == RESP_FINAL;
      ev_bus_error_r <= b_fire && b_tag.kind == RESP_FINAL && (b_error || err_r[b_tag.ctx]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      desc_page_r[feed_ctx_r] <= entry_page_nxt;
    end
  end

  assign o_error = err_r;

  // ---------------------------------------------------------------------------
  // Address channel

  // Descriptors first, then headers, then the streams in turn
  assign go_final = busy_r[fin_ctx_r] && fed_r[fin_ctx_r] && clear_done_r[fin_ctx_r]
      && !final_sent_r[fin_ctx_r] && (pending_r[fin_ctx_r] == '0);
  assign go_clear = clear_pend_r;
  assign go_hdr = slot_full_r[hdr_iss_r] && !slot_sent_r[hdr_iss_r]
      && clear_done_r[slot_ctx_r[hdr_iss_r]];

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      go_stream[s] = i_burst_valid[s] && clear_done_r[i_burst[s].ctx];
    end
  end

  if (NUM_STREAMS == 1) begin : g_one_stream
    assign pick = go_stream;
  end else begin : g_two_streams
    // Alternate between the streams while both have bursts
    logic second_first_r;

    assign pick[1] = go_stream[1] && (second_first_r || !go_stream[0]);
    assign pick[0] = go_stream[0] && !pick[1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        second_first_r <= 1'b0;
      end else if (o_burst_pop[0]) begin
        second_first_r <= 1'b1;
      end else if (o_burst_pop[1]) begin
        second_first_r <= 1'b0;
      end
    end
  end

  always_comb begin
    load_src  = dma_src_e'($bits(dma_src_e)'(SRC_STREAM0) + $bits(dma_src_e)'(NUM_STREAMS - 1));
    load_word = i_burst[NUM_STREAMS-1].addr;
    load_len  = i_burst[NUM_STREAMS-1].len;
    load_sel  = '0;
    load_tag  = '{ctx: i_burst[NUM_STREAMS-1].ctx, kind: RESP_RECORD};
    if (go_final) begin
      load_src  = SRC_FINAL;
      load_word = {desc_page_r[fin_ctx_r], PAGE_WORD_W'(DESC_WORD_OFF)};
      load_len  = BEAT_W'(DMA_RECORD_WORDS - 1);
      load_sel  = SLOT_W'(fin_ctx_r);
      load_tag  = '{ctx: fin_ctx_r, kind: RESP_FINAL};
    end else if (go_clear) begin
      load_src  = SRC_CLEAR;
      load_word = {desc_page_r[feed_ctx_r], PAGE_WORD_W'(DESC_WORD_OFF)};
      load_len  = BEAT_W'(DMA_RECORD_WORDS - 1);
      load_sel  = SLOT_W'(feed_ctx_r);
      load_tag  = '{ctx: feed_ctx_r, kind: RESP_CLEAR};
    end else if (go_hdr) begin
      load_src  = SRC_HDR;
      load_word = slot_addr_r[hdr_iss_r];
      load_len  = BEAT_W'(DMA_RECORD_WORDS - 1);
      load_sel  = hdr_iss_r;
      load_tag  = '{ctx: slot_ctx_r[hdr_iss_r], kind: RESP_RECORD};
    end else if (NUM_STREAMS > 1 && pick[0]) begin
      load_src  = SRC_STREAM0;
      load_word = i_burst[0].addr;
      load_len  = i_burst[0].len;
      load_tag  = '{ctx: i_burst[0].ctx, kind: RESP_RECORD};
    end
  end

  // Issue within the outstanding limit, while the data channel has room for the command
  assign aw_free = !awvalid_r || i_axi_awready;
  assign aw_load = aw_free && !tag_full && !i_cmd_full
      && (go_final || go_clear || go_hdr || (|go_stream));

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_burst_pop[s] = aw_load &&
          load_src == dma_src_e'($bits(dma_src_e)'(SRC_STREAM0) + $bits(dma_src_e)'(s));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (aw_load) begin
      awvalid_r <= 1'b1;
    end else if (i_axi_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_word_r <= load_word;
      awlen_r   <= load_len;
      aw_src_r  <= load_src;
      aw_ctx_r  <= load_tag.ctx;
    end
  end

  // Hold the bus quiet from the first cycle of reset, before the registers clear
  assign o_axi_awaddr = {aw_word_r, BYTE_SEL_W'(0)};
  assign o_axi_awlen = awlen_r;
  assign o_axi_awvalid = i_rst_n && awvalid_r;
  assign o_axi_bready = i_rst_n;
  assign o_aw_src = aw_src_r;
  assign o_aw_ctx = aw_ctx_r;

  // Queue data commands as addresses issue, so data never waits on AWREADY
  assign o_cmd_push = aw_load;
  assign o_cmd.src = load_src;
  assign o_cmd.sel = load_sel;
  assign o_cmd.len = load_len;

  // ---------------------------------------------------------------------------
  // Responses

  // Responses come back in issue order, so a queue of owners names each one
  blr_fifo #(
      .WIDTH($bits(dma_tag_t)),
      .DEPTH(DMA_MAX_OUTSTANDING)
  ) u_tag_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(aw_load),
      .i_push_data(load_tag),
      .i_pop(b_fire),
      .o_pop_data(b_tag),
      .o_empty(tag_empty),
      .o_full(tag_full),
      .o_count(tag_count)
  );

  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign b_error = b_fire && (i_axi_bresp != RESP_OKAY);

  assign o_ring_wr = ring_wr_r;
  assign o_ev_frame = ev_frame_r;
  assign o_ev_bus_error = ev_bus_error_r;
  assign o_ev_drop = ev_drop_r;
  assign o_idle = (state_r == ST_IDLE) && (busy_r == '0) && !ev_drop_r;

  // ---------------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  localparam int CHECK_DEPTH = 64;
  localparam int CHECK_PTR_W = $clog2(CHECK_DEPTH);
  localparam int CHECK_OWED_W = OUTSTANDING_W + 1;
  localparam int CHECK_CLAIMS = 4;

  logic aw_fire;
  logic [CTX_W-1:0] check_ctx[CHECK_DEPTH];
  dma_src_e check_src[CHECK_DEPTH];
  logic [CHECK_PTR_W-1:0] check_resp_wr_r;
  logic [CHECK_PTR_W-1:0] check_resp_rd_r;
  logic [CHECK_OWED_W-1:0] check_owed_r;
  logic [CHECK_OWED_W-1:0] check_ctx_owed_r[NUM_CTX];
  logic [NUM_CTX-1:0] check_cleared_r;
  logic rd_sane_r;
  logic [DMA_RING_IDX_W-1:0] rd_prev_r;
  logic [PAGE_W-1:0] check_claim_page;
  logic [PAGE_W-1:0] check_page_r[CHECK_CLAIMS];
  logic [DMA_RING_IDX_W-1:0] check_fin_r;
  logic [NUM_CTX-1:0] check_live_r;
  logic [PAGE_W-1:0] check_ctx_page_r[NUM_CTX];

  // Check the layout that the address forms rely on
  initial begin
    if (HDR_WORD_OFF + (NUM_CHANNELS << HDR_STRIDE_LOG) > (1 << PAGE_WORD_W)
        || (1 << HDR_STRIDE_LOG) < DMA_RECORD_WORDS || DMA_RECORD_WORDS > DMA_MAX_BURST
        || DMA_RING_ENTRIES != (1 << ENTRY_SEL_W) || NUM_CHANNELS < 1
        || NUM_CHANNELS >= (1 << CHAN_W) + 1 || NUM_STREAMS < 1 || NUM_STREAMS > 2) begin
      $fatal(1, "blr_dma_ring: ring layout does not fit the address forms");
    end
  end

  assign aw_fire = o_axi_awvalid && i_axi_awready;

  // Track the owner of every response owed on the bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_resp_wr_r <= '0;
      check_resp_rd_r <= '0;
      check_owed_r <= '0;
      check_cleared_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        check_ctx_owed_r[c] <= '0;
      end
    end else begin
      check_owed_r <= check_owed_r + CHECK_OWED_W'(aw_fire) - CHECK_OWED_W'(b_fire);
      if (aw_fire) begin
        check_ctx[check_resp_wr_r] <= aw_ctx_r;
        check_src[check_resp_wr_r] <= aw_src_r;
        check_resp_wr_r <= check_resp_wr_r + 1'b1;
      end
      if (b_fire) begin
        check_resp_rd_r <= check_resp_rd_r + 1'b1;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        check_ctx_owed_r[c] <= check_ctx_owed_r[c]
            + CHECK_OWED_W'(aw_fire && aw_ctx_r == CTX_W'(c))
            - CHECK_OWED_W'(b_fire && check_ctx[check_resp_rd_r] == CTX_W'(c));
      end
      if (aw_fire && aw_src_r == SRC_CLEAR) begin
        check_cleared_r[aw_ctx_r] <= 1'b0;
      end
      if (b_fire && check_src[check_resp_rd_r] == SRC_CLEAR) begin
        check_cleared_r[check_ctx[check_resp_rd_r]] <= 1'b1;
      end
    end
  end

  // Follow RING_RD while software keeps it between its old value and RING_WR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_sane_r <= 1'b1;
      rd_prev_r <= '0;
    end else begin
      rd_prev_r <= i_ring_rd;
      if (DMA_RING_IDX_W'(i_ring_rd - rd_prev_r) > DMA_RING_IDX_W'(ring_wr_r - rd_prev_r)) begin
        rd_sane_r <= 1'b0;
      end
    end
  end

  // Record the entry of every claim
  assign check_claim_page = i_claim_base + PAGE_W'(claim_idx_r[ENTRY_SEL_W-1:0]) * i_claim_stride;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_fin_r  <= '0;
      check_live_r <= '0;
    end else begin
      if (claim) begin
        check_page_r[claim_idx_r[$clog2(CHECK_CLAIMS)-1:0]] <= check_claim_page;
        check_ctx_page_r[claim_ctx] <= check_claim_page;
        check_live_r[claim_ctx] <= 1'b1;
      end
      if (aw_fire && aw_src_r == SRC_FINAL) begin
        check_fin_r <= check_fin_r + 1'b1;
      end
      if (b_fire && check_src[check_resp_rd_r] == SRC_FINAL) begin
        check_live_r[check_ctx[check_resp_rd_r]] <= 1'b0;
      end
    end
  end

  final_in_claim_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && aw_src_r == SRC_FINAL
      |-> check_fin_r != claim_idx_r
      && aw_word_r == {check_page_r[check_fin_r[$clog2(
      CHECK_CLAIMS
  )-1:0]], PAGE_WORD_W'(DESC_WORD_OFF)})
  else $error("blr_dma_ring: final descriptor out of claim order");

  write_in_claimed_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> check_live_r[aw_ctx_r]
      && PAGE_W'(o_axi_awaddr[DMA_ADDR_W-1:PAGE_OFF_W] - check_ctx_page_r[aw_ctx_r])
      < PAGE_W'(ENTRY_PAGES))
  else $error("blr_dma_ring: write outside the entry of a claimed frame");

  drop_opens_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim && o_claim_drop |=> $stable(
      claim_idx_r
  ) && (check_live_r & ~$past(
      check_live_r
  )) == '0)
  else $error("blr_dma_ring: dropped frame took a ring entry");

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready
      |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ))
  else $error("blr_dma_ring: AW dropped or changed before AWREADY");

  burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> ((13'(o_axi_awaddr[PAGE_OFF_W-1:0])
      + ((13'(o_axi_awlen) + 13'd1) << BYTE_SEL_W)) <= 13'h1000))
  else $error("blr_dma_ring: burst across 4 KiB");

  outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_owed_r <= CHECK_OWED_W'(DMA_MAX_OUTSTANDING))
  else $error("blr_dma_ring: more than 32 bursts outstanding");

  no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> check_owed_r != '0)
  else $error("blr_dma_ring: response without an outstanding burst");

  issue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CHECK_OWED_W'(tag_count) == check_owed_r + CHECK_OWED_W'(o_axi_awvalid))
  else $error("blr_dma_ring: issue count disagrees with the bus");

  final_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && aw_src_r == SRC_FINAL
      |-> check_ctx_owed_r[aw_ctx_r] == '0 && check_cleared_r[aw_ctx_r])
  else $error("blr_dma_ring: final descriptor with responses of its entry still owed");

  records_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && (aw_src_r inside {SRC_HDR, SRC_STREAM0, SRC_STREAM1})
      |-> check_cleared_r[aw_ctx_r])
  else $error("blr_dma_ring: record write before the invalidating descriptor's response");

  ring_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_sane_r |-> DMA_RING_IDX_W'(claim_idx_r - i_ring_rd) <= DMA_RING_IDX_W'(DMA_RING_ENTRIES))
  else $error("blr_dma_ring: more than 16 ring entries outstanding");

  frames_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      DMA_RING_IDX_W'(claim_idx_r - ring_wr_r) <= DMA_RING_IDX_W'(NUM_CTX))
  else $error("blr_dma_ring: entry completed without a claim, or too many frames in flight");

  claim_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_claim_ready)
  else $error("blr_dma_ring: claim while not ready");

  pending_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r[feed_ctx_r] < PENDING_W'(2 * DMA_MAX_OUTSTANDING))
  else $error("blr_dma_ring: pending burst count out of range");

  pending_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && b_tag.kind == RESP_RECORD |-> pending_r[b_tag.ctx] != '0)
  else $error("blr_dma_ring: record response without a pending burst");

  response_of_busy_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> busy_r[b_tag.ctx])
  else $error("blr_dma_ring: response for a context with no frame");

  header_channel_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdr_fire |-> int'(i_hdr_channel) < NUM_CHANNELS)
  else $error("blr_dma_ring: header of a channel that does not exist");

  idle_means_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> tag_empty && !(|i_burst_valid) && slot_full_r == '0)
  else $error("blr_dma_ring: idle with work left");

  bus_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axi_awvalid && !o_axi_bready && !o_claim_ready && !o_hdr_ready)
  else $error("blr_dma_ring: bus or header port active in reset");
`endif

endmodule
