// SPAD ring DMA

module blr_spad_dma
  import blr_spad_pkg::*;
  import blr_spad_dma_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring claim from the rate unit
    input logic i_claim,
    // verilator lint_off UNUSEDSIGNAL
    // The bank set is for other units, and the low 12 bits of the ring fields are zero.
    input spad_frame_t i_claim_frame,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_claim_ready,
    output logic o_claim_drop,

    // Raw and rate beats, channel headers
    input logic i_raw_valid,
    input spad_beat_t i_raw,
    output logic o_raw_ready,
    input logic i_rate_valid,
    input spad_beat_t i_rate,
    output logic o_rate_ready,
    input logic i_hdr_valid,
    input spad_hdr_t i_hdr,
    output logic o_hdr_ready,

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

  // Widths
  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int ENTRY_SEL_W = $clog2(RING_ENTRIES);
  localparam int SCALE_W = PAGE_W + ENTRY_SEL_W;
  localparam int HDR_COUNT_W = CHAN_W + 1;

  // Record offsets in words
  localparam int HDR_WORD_OFF = HDR_OFF >> BYTE_SEL_W;
  localparam int HDR_STRIDE_LOG = $clog2(HDR_STRIDE) - BYTE_SEL_W;
  localparam int DESC_WORD_OFF = DESC_OFF >> BYTE_SEL_W;

  // Fixed AXI attributes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [3:0] CACHE_BUFFERABLE_MODIFIABLE = 4'b0011;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCALE,
    ST_SUM,
    ST_FEED
  } state_e;

  // Claim and set-up
  state_e state_r;
  state_e state_nxt;
  logic [RING_IDX_W-1:0] claim_idx_r;
  logic [CTX_W-1:0] claim_ctx;
  logic claim_free;
  logic claim_full;
  logic claim;
  logic ev_drop_r;
  dma_desc_t claim_desc;
  logic [NB_W-1:0] claim_nb;

  logic [CTX_W-1:0] feed_ctx_r;
  logic [PAGE_W-1:0] base_r;
  logic [PAGE_W-1:0] stride_r;
  logic [ENTRY_SEL_W-1:0] entry_sel_r;
  logic raw_r;
  logic [NB_W-1:0] nb_r;
  logic [SCALE_W-1:0] scale_lo_r;
  logic [SCALE_W-1:0] scale_hi_r;
  logic [BEATS_W-1:0] chan_beats_r;
  logic [PAGE_W-1:0] entry_page_r;
  logic [PAGE_W-1:0] entry_page_nxt;
  logic [TOTAL_W-1:0] rate_total;
  logic [TOTAL_W-1:0] raw_total;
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
  logic [CTX_W-1:0] fin_ctx_r;
  logic [RING_IDX_W-1:0] ring_wr_r;
  logic ev_frame_r;
  logic ev_bus_error_r;

  // Streams
  logic raw_end;
  logic raw_done;
  logic raw_burst_valid;
  dma_burst_t raw_burst;
  logic raw_burst_pop;
  logic raw_pop;
  logic [AXI_DATA_W-1:0] raw_head;
  logic rate_end;
  logic rate_done;
  logic rate_burst_valid;
  dma_burst_t rate_burst;
  logic rate_burst_pop;
  logic rate_pop;
  logic [AXI_DATA_W-1:0] rate_head;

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
  logic hdr_done;
  logic [SLOT_W-1:0] hdr_done_slot;

  // Address channel
  logic go_final;
  logic go_clear;
  logic go_hdr;
  logic go_raw;
  logic go_rate;
  logic pick_raw;
  logic pick_rate;
  logic rate_first_r;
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
  dma_wcmd_t wcmd;
  logic wcmd_full;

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
  assign claim_full = RING_IDX_W'(claim_idx_r - i_ring_rd) == RING_IDX_W'(RING_ENTRIES);
  assign claim_free = (state_r == ST_IDLE) && !busy_r[claim_ctx] && !clear_pend_r;
  assign claim = i_claim && !claim_full;

  assign o_claim_ready = i_rst_n && (claim_free || claim_full);
  assign o_claim_drop = i_rst_n && claim_full;

  // Take the descriptor fields of the claimed frame
  assign claim_nb = i_claim_frame.cfg.range_end >> i_claim_frame.cfg.bin_shift;

  always_comb begin
    claim_desc.frame_num = i_claim_frame.frame_num;
    claim_desc.raw = i_claim_frame.cfg.raw;
    claim_desc.bin_shift = i_claim_frame.cfg.bin_shift;
    claim_desc.width = i_claim_frame.cfg.width;
    claim_desc.steps = i_claim_frame.cfg.steps;
    claim_desc.shot_period = i_claim_frame.cfg.shot_period;
    claim_desc.range_end = i_claim_frame.cfg.range_end;
    claim_desc.nb = claim_nb;
    claim_desc.total_shots = i_claim_frame.cfg.total_shots;
    claim_desc.accepted = i_claim_frame.counts.accepted;
    claim_desc.missed = i_claim_frame.counts.missed;
    claim_desc.bg_lo = i_claim_frame.cfg.bg_lo;
    claim_desc.bg_hi = i_claim_frame.cfg.bg_hi;
    claim_desc.late = i_claim_frame.counts.late;
    claim_desc.extra = i_claim_frame.counts.extra;
    claim_desc.stray = i_claim_frame.counts.stray;
    claim_desc.out_of_gate = i_claim_frame.counts.out_of_gate;
    claim_desc.echo_k = i_claim_frame.cfg.echo_k;
    claim_desc.wait_cycles = i_claim_frame.wait_cycles;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_idx_r <= '0;
      feed_ctx_r  <= '0;
      ev_drop_r   <= 1'b0;
    end else begin
      claim_idx_r <= claim_idx_r + RING_IDX_W'(claim);
      if (claim) begin
        feed_ctx_r <= claim_ctx;
      end
      ev_drop_r <= i_claim && claim_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim) begin
      base_r <= i_claim_frame.cfg.ring_base[AXI_ADDR_W-1:PAGE_OFF_W];
      stride_r <= i_claim_frame.cfg.ring_stride[AXI_ADDR_W-1:PAGE_OFF_W];
      entry_sel_r <= claim_idx_r[ENTRY_SEL_W-1:0];
      raw_r <= i_claim_frame.cfg.raw;
      nb_r <= claim_nb;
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
      chan_beats_r <= BEATS_W'((NB_W'(BEAT_BINS - 1) + nb_r) >> $clog2(BEAT_BINS));
    end
    if (state_r == ST_SUM) begin
      entry_page_r <= entry_page_nxt;
    end
  end

  assign entry_page_nxt = PAGE_W'(SCALE_W'(base_r) + scale_lo_r + scale_hi_r);

  // Beats of the frame, the same count for each stream
  assign rate_total = TOTAL_W'(chan_beats_r) * TOTAL_W'(NUM_CHANNELS);
  assign raw_total = raw_r ? rate_total : '0;
  assign load = state_r == ST_SUM;

  assign feed_done = (raw_done && rate_done) && (hdr_count_r == HDR_COUNT_W'(NUM_CHANNELS));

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

  // ---------------------------------------------------------------------------
  // Raw and rate streams

  blr_spad_dma_pack #(
      .KIND(BEAT_RAW),
      .NUM_CHANNELS(NUM_CHANNELS),
      .DATA_DEPTH(DATA_DEPTH),
      .BURST_DEPTH(BURST_DEPTH)
  ) u_raw (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load),
      .i_total(raw_total),
      .i_ctx(feed_ctx_r),
      .i_entry_page(entry_page_r),
      .i_beat_valid(i_raw_valid),
      .i_beat(i_raw),
      .o_beat_ready(o_raw_ready),
      .o_burst_end(raw_end),
      .o_done(raw_done),
      .o_burst_valid(raw_burst_valid),
      .o_burst(raw_burst),
      .i_burst_pop(raw_burst_pop),
      .i_data_pop(raw_pop),
      .o_data_head(raw_head)
  );

  blr_spad_dma_pack #(
      .KIND(BEAT_RATE),
      .NUM_CHANNELS(NUM_CHANNELS),
      .DATA_DEPTH(DATA_DEPTH),
      .BURST_DEPTH(BURST_DEPTH)
  ) u_rate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(load),
      .i_total(rate_total),
      .i_ctx(feed_ctx_r),
      .i_entry_page(entry_page_r),
      .i_beat_valid(i_rate_valid),
      .i_beat(i_rate),
      .o_beat_ready(o_rate_ready),
      .o_burst_end(rate_end),
      .o_done(rate_done),
      .o_burst_valid(rate_burst_valid),
      .o_burst(rate_burst),
      .i_burst_pop(rate_burst_pop),
      .i_data_pop(rate_pop),
      .o_data_head(rate_head)
  );

  // ---------------------------------------------------------------------------
  // Header slots

  // Take headers into two slots, each freed when its last beat goes out
  assign hdr_ready = (state_r == ST_FEED) && !slot_full_r[hdr_wr_r]
      && (hdr_count_r != HDR_COUNT_W'(NUM_CHANNELS));
  assign hdr_fire = i_hdr_valid && hdr_ready;
  assign o_hdr_ready = i_rst_n && hdr_ready;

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
      if (hdr_done) begin
        slot_full_r[hdr_done_slot] <= 1'b0;
        slot_sent_r[hdr_done_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      slot_ctx_r[hdr_wr_r] <= feed_ctx_r;
      slot_addr_r[hdr_wr_r] <= {
        entry_page_r, PAGE_WORD_W'(HDR_WORD_OFF + (int'(i_hdr.channel) << HDR_STRIDE_LOG))
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Frames in flight

  // Count each context's record bursts from the last beat of each to its response
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pending_nxt[c] = pending_r[c];
      if (feed_ctx_r == CTX_W'(c)) begin
        pending_nxt[c] = pending_nxt[c] + PENDING_W'(raw_end) + PENDING_W'(rate_end)
            + PENDING_W'(hdr_fire);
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

  // ---------------------------------------------------------------------------
  // Address channel

  // Descriptors first, then headers, then the two streams in turn
  assign go_final = busy_r[fin_ctx_r] && fed_r[fin_ctx_r] && clear_done_r[fin_ctx_r]
      && !final_sent_r[fin_ctx_r] && (pending_r[fin_ctx_r] == '0);
  assign go_clear = clear_pend_r;
  assign go_hdr = slot_full_r[hdr_iss_r] && !slot_sent_r[hdr_iss_r]
      && clear_done_r[slot_ctx_r[hdr_iss_r]];
  assign go_raw = raw_burst_valid && clear_done_r[raw_burst.ctx];
  assign go_rate = rate_burst_valid && clear_done_r[rate_burst.ctx];
  assign pick_rate = go_rate && (rate_first_r || !go_raw);
  assign pick_raw = go_raw && !pick_rate;

  always_comb begin
    load_src  = SRC_RATE;
    load_word = rate_burst.addr;
    load_len  = rate_burst.len;
    load_sel  = '0;
    load_tag  = '{ctx: rate_burst.ctx, kind: RESP_RECORD};
    if (go_final) begin
      load_src  = SRC_FINAL;
      load_word = {desc_page_r[fin_ctx_r], PAGE_WORD_W'(DESC_WORD_OFF)};
      load_len  = BEAT_W'(DESC_WORDS - 1);
      load_sel  = SLOT_W'(fin_ctx_r);
      load_tag  = '{ctx: fin_ctx_r, kind: RESP_FINAL};
    end else if (go_clear) begin
      load_src  = SRC_CLEAR;
      load_word = {desc_page_r[feed_ctx_r], PAGE_WORD_W'(DESC_WORD_OFF)};
      load_len  = BEAT_W'(DESC_WORDS - 1);
      load_sel  = SLOT_W'(feed_ctx_r);
      load_tag  = '{ctx: feed_ctx_r, kind: RESP_CLEAR};
    end else if (go_hdr) begin
      load_src  = SRC_HDR;
      load_word = slot_addr_r[hdr_iss_r];
      load_len  = BEAT_W'(HDR_WORDS - 1);
      load_sel  = hdr_iss_r;
      load_tag  = '{ctx: slot_ctx_r[hdr_iss_r], kind: RESP_RECORD};
    end else if (pick_raw) begin
      load_src  = SRC_RAW;
      load_word = raw_burst.addr;
      load_len  = raw_burst.len;
      load_tag  = '{ctx: raw_burst.ctx, kind: RESP_RECORD};
    end
  end

  // Issue within the outstanding limit, while the data channel has room for the command
  assign aw_free = !awvalid_r || i_axi_awready;
  assign aw_load = aw_free && !tag_full && !wcmd_full
      && (go_final || go_clear || go_hdr || go_raw || go_rate);
  assign raw_burst_pop = aw_load && load_src == SRC_RAW;
  assign rate_burst_pop = aw_load && load_src == SRC_RATE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      rate_first_r <= 1'b0;
    end else begin
      if (aw_load) begin
        awvalid_r <= 1'b1;
      end else if (i_axi_awready) begin
        awvalid_r <= 1'b0;
      end
      if (raw_burst_pop) begin
        rate_first_r <= 1'b1;
      end else if (rate_burst_pop) begin
        rate_first_r <= 1'b0;
      end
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

  assign o_axi_awid = '0;
  assign o_axi_awaddr = {aw_word_r, BYTE_SEL_W'(0)};
  assign o_axi_awlen = AXI_LEN_W'(awlen_r);
  assign o_axi_awsize = SIZE_8_BYTES;
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = CACHE_BUFFERABLE_MODIFIABLE;
  assign o_axi_awprot = '0;

  // Hold the bus quiet from the first cycle of reset, before the registers clear
  assign o_axi_awvalid = i_rst_n && awvalid_r;
  assign o_axi_bready = i_rst_n;

  // ---------------------------------------------------------------------------
  // Responses

  // Responses come back in issue order, so a queue of owners names each one
  blr_fifo #(
      .WIDTH($bits(dma_tag_t)),
      .DEPTH(MAX_OUTSTANDING)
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
  // Write-data channel

  // Queue data commands as addresses issue, so data never waits on AWREADY
  assign wcmd.src = load_src;
  assign wcmd.sel = load_sel;
  assign wcmd.len = load_len;

  blr_spad_dma_wdata #(
      .CMD_DEPTH(WCMD_DEPTH)
  ) u_wdata (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_push(aw_load),
      .i_cmd(wcmd),
      .o_cmd_full(wcmd_full),
      .i_desc_load(claim),
      .i_desc_ctx(claim_ctx),
      .i_desc(claim_desc),
      .i_error(err_r),
      .i_hdr_load(hdr_fire),
      .i_hdr_slot(hdr_wr_r),
      .i_hdr(i_hdr),
      .o_raw_pop(raw_pop),
      .i_raw_head(raw_head),
      .o_rate_pop(rate_pop),
      .i_rate_head(rate_head),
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
  localparam int CHECK_OWED_W = OUTSTANDING_W + 1;

  logic aw_fire;
  logic w_fire;
  logic aw_shown_r;
  logic aw_new;
  logic [BEAT_W-1:0] check_len[CHECK_DEPTH];
  logic [CHECK_PTR_W-1:0] check_len_wr_r;
  logic [CHECK_PTR_W-1:0] check_len_rd_r;
  logic [BEAT_W:0] check_beat_r;
  logic [CTX_W-1:0] check_ctx[CHECK_DEPTH];
  dma_src_e check_src[CHECK_DEPTH];
  logic [CHECK_PTR_W-1:0] check_resp_wr_r;
  logic [CHECK_PTR_W-1:0] check_resp_rd_r;
  logic [CHECK_OWED_W-1:0] check_owed_r;
  logic [CHECK_OWED_W-1:0] check_ctx_owed_r[NUM_CTX];
  logic [NUM_CTX-1:0] check_cleared_r;
  logic rd_sane_r;
  logic [RING_IDX_W-1:0] rd_prev_r;

  localparam int CHECK_CLAIMS = 4;
  localparam int CHECK_BEATS_W = TOTAL_W + 2;
  localparam int ENTRY_PAGES = entry_bytes(NUM_CHANNELS) >> PAGE_OFF_W;

  logic [PAGE_W-1:0] check_claim_page;
  logic [NB_W-1:0] check_claim_chan_beats;
  logic [CHECK_BEATS_W-1:0] check_claim_beats;
  logic [PAGE_W-1:0] check_page_r[CHECK_CLAIMS];
  logic [RING_IDX_W-1:0] check_fin_r;
  logic [NUM_CTX-1:0] check_live_r;
  logic [PAGE_W-1:0] check_ctx_page_r[NUM_CTX];
  logic [CHECK_BEATS_W-1:0] check_rec_total_r[NUM_CTX];
  logic [CHECK_BEATS_W-1:0] check_rec_beats_r[NUM_CTX];

  // Check the layout that the address forms rely on
  initial begin
    if (HDR_OFF + MAX_CHANNELS * HDR_STRIDE > (1 << PAGE_OFF_W) || DESC_WORDS != HDR_WORDS
        || DESC_WORDS > MAX_BURST || (CHAN_OFF % (1 << PAGE_OFF_W)) != 0
        || RING_ENTRIES != (1 << ENTRY_SEL_W) || NUM_CHANNELS > MAX_CHANNELS
        || NUM_CHANNELS < 1) begin
      $fatal(1, "blr_spad_dma: ring layout does not fit the address forms");
    end
  end

  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire  = o_axi_wvalid && i_axi_wready;
  assign aw_new  = o_axi_awvalid && !aw_shown_r;

  // Track presented lengths, and the owner of every response owed on the bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_shown_r <= 1'b0;
      check_len_wr_r <= '0;
      check_len_rd_r <= '0;
      check_beat_r <= '0;
      check_resp_wr_r <= '0;
      check_resp_rd_r <= '0;
      check_owed_r <= '0;
      check_cleared_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        check_ctx_owed_r[c] <= '0;
      end
    end else begin
      aw_shown_r <= o_axi_awvalid && !i_axi_awready;
      if (aw_new) begin
        check_len[check_len_wr_r] <= awlen_r;
        check_len_wr_r <= check_len_wr_r + 1'b1;
      end
      if (w_fire) begin
        check_beat_r <= o_axi_wlast ? '0 : check_beat_r + 1'b1;
        if (o_axi_wlast) begin
          check_len_rd_r <= check_len_rd_r + 1'b1;
        end
      end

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
      if (RING_IDX_W'(i_ring_rd - rd_prev_r) > RING_IDX_W'(ring_wr_r - rd_prev_r)) begin
        rd_sane_r <= 1'b0;
      end
    end
  end

  // Record the entry and the record beats of every claim
  assign check_claim_page = i_claim_frame.cfg.ring_base[AXI_ADDR_W-1:PAGE_OFF_W]
      + PAGE_W'(claim_idx_r[ENTRY_SEL_W-1:0]) * i_claim_frame.cfg.ring_stride[AXI_ADDR_W-1:PAGE_OFF_W];
  assign check_claim_chan_beats = (NB_W'(BEAT_BINS - 1) + claim_nb) >> $clog2(BEAT_BINS);
  assign check_claim_beats = CHECK_BEATS_W'(NUM_CHANNELS)
      * (CHECK_BEATS_W'(HDR_WORDS) + (i_claim_frame.cfg.raw ? CHECK_BEATS_W'(2) : CHECK_BEATS_W'(1))
      * CHECK_BEATS_W'(check_claim_chan_beats));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_fin_r  <= '0;
      check_live_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        check_rec_beats_r[c] <= '0;
      end
    end else begin
      if (claim) begin
        check_page_r[claim_idx_r[$clog2(CHECK_CLAIMS)-1:0]] <= check_claim_page;
        check_ctx_page_r[claim_ctx] <= check_claim_page;
        check_rec_total_r[claim_ctx] <= check_claim_beats;
        check_live_r[claim_ctx] <= 1'b1;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (claim && claim_ctx == CTX_W'(c)) begin
          check_rec_beats_r[c] <= '0;
        end else if (aw_fire && aw_ctx_r == CTX_W'(c) && (aw_src_r inside {SRC_HDR, SRC_RAW, SRC_RATE}))
            begin
          check_rec_beats_r[c] <= check_rec_beats_r[c] + CHECK_BEATS_W'(awlen_r) + 1'b1;
        end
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
      && o_axi_awaddr == {check_page_r[check_fin_r[$clog2(CHECK_CLAIMS)-1:0]], PAGE_OFF_W'(DESC_OFF)})
  else $error("blr_spad_dma: final descriptor out of claim order");

  final_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && aw_src_r == SRC_FINAL
      |-> check_rec_beats_r[aw_ctx_r] == check_rec_total_r[aw_ctx_r])
  else $error("blr_spad_dma: final descriptor before every record of its entry was issued");

  write_in_claimed_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> check_live_r[aw_ctx_r]
      && PAGE_W'(o_axi_awaddr[AXI_ADDR_W-1:PAGE_OFF_W] - check_ctx_page_r[aw_ctx_r])
      < PAGE_W'(ENTRY_PAGES))
  else $error("blr_spad_dma: write outside the entry of a claimed frame");

  drop_opens_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim && o_claim_drop |=> $stable(claim_idx_r) && (check_live_r & ~$past(check_live_r)) == '0)
  else $error("blr_spad_dma: dropped frame took a ring entry");

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready
      |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ))
  else $error("blr_spad_dma: AW dropped or changed before AWREADY");

  aw_attributes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> o_axi_awid == '0 && o_axi_awsize == SIZE_8_BYTES
      && o_axi_awburst == BURST_INCR && o_axi_awcache == CACHE_BUFFERABLE_MODIFIABLE
      && o_axi_awprot == '0 && !o_axi_awlock)
  else $error("blr_spad_dma: burst with the wrong attributes");

  burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> (o_axi_awlen < AXI_LEN_W'(MAX_BURST))
      && ((13'(o_axi_awaddr[PAGE_OFF_W-1:0]) + ((13'(o_axi_awlen) + 13'd1) << BYTE_SEL_W))
      <= 13'h1000))
  else $error("blr_spad_dma: burst longer than 16 beats or across 4 KiB");

  w_has_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> check_len_wr_r != check_len_rd_r)
  else $error("blr_spad_dma: write data ahead of its address");

  wlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> o_axi_wlast == (check_beat_r == {1'b0, check_len[check_len_rd_r]}))
  else $error("blr_spad_dma: WLAST not on the last beat");

  outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_owed_r <= CHECK_OWED_W'(MAX_OUTSTANDING))
  else $error("blr_spad_dma: more than 32 bursts outstanding");

  no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> check_owed_r != '0)
  else $error("blr_spad_dma: response without an outstanding burst");

  issue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CHECK_OWED_W'(tag_count) == check_owed_r + CHECK_OWED_W'(o_axi_awvalid))
  else $error("blr_spad_dma: issue count disagrees with the bus");

  final_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && aw_src_r == SRC_FINAL
      |-> check_ctx_owed_r[aw_ctx_r] == '0 && check_cleared_r[aw_ctx_r])
  else $error("blr_spad_dma: final descriptor with responses of its entry still owed");

  records_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && (aw_src_r inside {SRC_HDR, SRC_RAW, SRC_RATE})
      |-> check_cleared_r[aw_ctx_r])
  else $error("blr_spad_dma: record write before the invalidating descriptor's response");

  ring_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_sane_r |-> RING_IDX_W'(claim_idx_r - i_ring_rd) <= RING_IDX_W'(RING_ENTRIES))
  else $error("blr_spad_dma: more than 16 ring entries outstanding");

  frames_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      RING_IDX_W'(claim_idx_r - ring_wr_r) <= RING_IDX_W'(NUM_CTX))
  else $error("blr_spad_dma: entry completed without a claim, or too many frames in flight");

  claim_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_claim_ready)
  else $error("blr_spad_dma: claim while not ready");

  pending_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r[feed_ctx_r] < PENDING_W'(2 * MAX_OUTSTANDING))
  else $error("blr_spad_dma: pending burst count out of range");

  pending_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && b_tag.kind == RESP_RECORD |-> pending_r[b_tag.ctx] != '0)
  else $error("blr_spad_dma: record response without a pending burst");

  response_of_busy_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> busy_r[b_tag.ctx])
  else $error("blr_spad_dma: response for a context with no frame");

  header_channel_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdr_fire |-> int'(i_hdr.channel) < NUM_CHANNELS)
  else $error("blr_spad_dma: header of a channel that does not exist");

  idle_means_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> tag_empty && !raw_burst_valid && !rate_burst_valid && slot_full_r == '0)
  else $error("blr_spad_dma: idle with work left");

  bus_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready
      && !o_claim_ready && !o_raw_ready && !o_rate_ready && !o_hdr_ready)
  else $error("blr_spad_dma: bus or stream active in reset");
`endif

endmodule
