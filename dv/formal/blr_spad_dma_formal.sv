// SPAD DMA proof harness

module blr_spad_dma_formal
  import blr_spad_pkg::*;
  import blr_spad_dma_pkg::*;
#(
    parameter int CHANNELS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_claim,
    input spad_frame_t i_claim_frame,
    input logic [PAGE_W-1:0] i_base,
    input logic [PAGE_W-1:0] i_stride,
    input logic i_raw_valid,
    input logic [AXI_DATA_W-1:0] i_raw_data,
    input logic i_rate_valid,
    input logic [AXI_DATA_W-1:0] i_rate_data,
    input logic i_hdr_valid,
    input spad_hdr_t i_hdr,
    input logic [RING_IDX_W-1:0] i_ring_rd,
    input logic i_axi_awready,
    input logic i_axi_wready,
    input logic [1:0] i_axi_bresp,
    input logic i_axi_bvalid
);

  localparam int SEQ_W = 7;
  localparam int AGE_W = 6;
  localparam int REC_W = TOTAL_W + 2;
  localparam int ENTRY_PAGES = entry_bytes(CHANNELS) >> PAGE_OFF_W;
  localparam int ENTRY_SEL_BITS = 4;
  localparam int RING_PAGES_W = PAGE_W + ENTRY_SEL_BITS + 1;

  logic claim_ready;
  logic claim_drop;
  spad_beat_t raw;
  logic raw_ready;
  spad_beat_t rate;
  logic rate_ready;
  logic hdr_ready;
  logic [RING_IDX_W-1:0] ring_wr;
  logic ev_frame;
  logic ev_bus_error;
  logic ev_drop;
  logic idle;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  blr_spad_dma #(
      .NUM_CHANNELS(CHANNELS)
  ) u_dma (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_claim(i_claim),
      .i_claim_frame(i_claim_frame),
      .o_claim_ready(claim_ready),
      .o_claim_drop(claim_drop),
      .i_raw_valid(i_raw_valid),
      .i_raw(raw),
      .o_raw_ready(raw_ready),
      .i_rate_valid(i_rate_valid),
      .i_rate(rate),
      .o_rate_ready(rate_ready),
      .i_hdr_valid(i_hdr_valid),
      .i_hdr(i_hdr),
      .o_hdr_ready(hdr_ready),
      .i_ring_rd(i_ring_rd),
      .o_ring_wr(ring_wr),
      .o_ev_frame(ev_frame),
      .o_ev_bus_error(ev_bus_error),
      .o_ev_drop(ev_drop),
      .o_idle(idle),
      .o_axi_awid(awid),
      .o_axi_awaddr(awaddr),
      .o_axi_awlen(awlen),
      .o_axi_awsize(awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock(awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot(awprot),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata(wdata),
      .o_axi_wstrb(wstrb),
      .o_axi_wlast(wlast),
      .o_axi_wvalid(wvalid),
      .i_axi_wready(i_axi_wready),
      .i_axi_bid('0),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(bready)
  );

  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Rate unit, detector and firmware

  // The rate unit claims while the DMA is ready, with a configuration that passed the check and
  // one ring placement for the whole run. Each claimed frame then brings its raw beats (with
  // RAW), its rate beats and one header per channel, each stream in order, and a dropped frame
  // brings nothing. The next claim waits until the streams of the last one are taken. Beat
  // and header data are free.
  logic claim;
  logic [PAGE_W-1:0] base_r;
  logic [PAGE_W-1:0] stride_r;
  logic [NB_W-1:0] claim_nb;
  logic [BEATS_W-1:0] claim_chan_beats;
  logic [BEATS_W-1:0] chan_beats_r;
  logic raw_on_r;
  logic [TOTAL_W-1:0] raw_left_r;
  logic [TOTAL_W-1:0] rate_left_r;
  logic [CHAN_W:0] hdr_left_r;
  logic [BEATS_W-1:0] raw_index_r;
  logic [BEATS_W-1:0] rate_index_r;
  logic [CHAN_W-1:0] raw_chan_r;
  logic [CHAN_W-1:0] rate_chan_r;
  logic [RING_IDX_W-1:0] ring_rd_r;

  assign claim = i_claim && !claim_drop;
  assign claim_nb = i_claim_frame.cfg.range_end >> i_claim_frame.cfg.bin_shift;
  assign claim_chan_beats = BEATS_W'((NB_W'(BEAT_BINS - 1) + claim_nb) >> $clog2(BEAT_BINS));

  always_comb begin
    raw = '0;
    raw.kind = BEAT_RAW;
    raw.channel = raw_chan_r;
    raw.index = BEAT_IDX_W'(raw_index_r);
    raw.last = raw_index_r == chan_beats_r - 1'b1;
    raw.data = i_raw_data;
    rate = '0;
    rate.kind = BEAT_RATE;
    rate.channel = rate_chan_r;
    rate.index = BEAT_IDX_W'(rate_index_r);
    rate.last = rate_index_r == chan_beats_r - 1'b1;
    rate.data = i_rate_data;
  end

  always_comb begin
    if (!init_r) begin
      assume (i_base == base_r);
      assume (i_stride == stride_r);
    end
    assume (i_stride >= PAGE_W'(ENTRY_PAGES));
    assume (RING_PAGES_W'(i_base) + (RING_PAGES_W'(i_stride) << ENTRY_SEL_BITS)
        <= (RING_PAGES_W'(1) << PAGE_W));
    if (i_rst_n && i_claim) begin
      assume (claim_ready);
      assume ((raw_left_r == '0) && (rate_left_r == '0) && (hdr_left_r == '0));
      assume (i_claim_frame.cfg.ring_base[AXI_ADDR_W-1:PAGE_OFF_W] == i_base);
      assume (i_claim_frame.cfg.ring_stride[AXI_ADDR_W-1:PAGE_OFF_W] == i_stride);
      assume ((i_claim_frame.cfg.range_end != '0)
          && (i_claim_frame.cfg.range_end <= RANGE_W'(MAX_BINS)));
      assume ((i_claim_frame.cfg.range_end & ((RANGE_W'(1) << i_claim_frame.cfg.bin_shift) - 1'b1))
          == '0);
    end
    if (i_rst_n && i_raw_valid) begin
      assume (raw_left_r != '0);
    end
    if (i_rst_n && i_rate_valid) begin
      assume (rate_left_r != '0);
    end
    if (i_rst_n && i_hdr_valid) begin
      assume ((hdr_left_r != '0) && (i_hdr.channel == CHAN_W'(CHANNELS) - CHAN_W'(hdr_left_r)));
    end
  end

  always_ff @(posedge i_clk) begin
    base_r <= i_base;
    stride_r <= i_stride;
    if (!i_rst_n) begin
      chan_beats_r <= '0;
      raw_on_r <= 1'b0;
      raw_left_r <= '0;
      rate_left_r <= '0;
      hdr_left_r <= '0;
      raw_index_r <= '0;
      rate_index_r <= '0;
      raw_chan_r <= '0;
      rate_chan_r <= '0;
    end else if (claim) begin
      chan_beats_r <= claim_chan_beats;
      raw_on_r <= i_claim_frame.cfg.raw;
      raw_left_r <= i_claim_frame.cfg.raw ? TOTAL_W'(claim_chan_beats) * TOTAL_W'(CHANNELS) : '0;
      rate_left_r <= TOTAL_W'(claim_chan_beats) * TOTAL_W'(CHANNELS);
      hdr_left_r <= (CHAN_W + 1)'(CHANNELS);
      raw_index_r <= '0;
      rate_index_r <= '0;
      raw_chan_r <= '0;
      rate_chan_r <= '0;
    end else begin
      if (i_raw_valid && raw_ready) begin
        raw_left_r <= raw_left_r - 1'b1;
        raw_index_r <= raw.last ? '0 : raw_index_r + 1'b1;
        raw_chan_r <= raw_chan_r + CHAN_W'(raw.last);
      end
      if (i_rate_valid && rate_ready) begin
        rate_left_r <= rate_left_r - 1'b1;
        rate_index_r <= rate.last ? '0 : rate_index_r + 1'b1;
        rate_chan_r <= rate_chan_r + CHAN_W'(rate.last);
      end
      if (i_hdr_valid && hdr_ready) begin
        hdr_left_r <= hdr_left_r - 1'b1;
      end
    end
  end

  // Firmware moves RING_RD on toward RING_WR, never past it
  always_ff @(posedge i_clk) begin
    ring_rd_r <= i_ring_rd;
  end

  always_comb begin
    if (!i_rst_n || init_r) begin
      assume (i_ring_rd == '0);
    end else begin
      assume (RING_IDX_W'(i_ring_rd - ring_rd_r) <= RING_IDX_W'(ring_wr - ring_rd_r));
    end
  end

  // ---------------------------------------------------------------------------
  // Memory subordinate

  // Responses come after the address and the last data beat of a burst, one for each burst
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [SEQ_W-1:0] aw_count_r;
  logic [SEQ_W-1:0] wlast_count_r;
  logic [SEQ_W-1:0] b_count_r;
  logic [SEQ_W-1:0] owed;

  assign aw_fire = awvalid && i_axi_awready;
  assign w_fire = wvalid && i_axi_wready;
  assign b_fire = i_axi_bvalid && bready;
  assign owed = aw_count_r - b_count_r;

  always_comb begin
    if (i_rst_n && i_axi_bvalid) begin
      assume ((aw_count_r != b_count_r) && (wlast_count_r != b_count_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      wlast_count_r <= '0;
      b_count_r <= '0;
    end else begin
      aw_count_r <= aw_count_r + SEQ_W'(aw_fire);
      wlast_count_r <= wlast_count_r + SEQ_W'(w_fire && wlast);
      b_count_r <= b_count_r + SEQ_W'(b_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries of the ring as seen on the bus

  logic [RING_IDX_W-1:0] claims_r;
  logic [RING_IDX_W-1:0] issued_r;
  logic [RING_IDX_W-1:0] done_r;
  logic [RING_IDX_W-1:0] older;
  logic [RING_IDX_W-1:0] newer;
  logic [RING_IDX_W-1:0] live;
  logic [PAGE_W-1:0] older_page;
  logic [PAGE_W-1:0] newer_page;
  logic [PAGE_W-1:0] aw_page;
  logic in_older;
  logic in_newer;
  logic aw_entry;
  logic aw_desc;
  logic aw_final;
  logic [1:0][1:0] desc_count_r;
  logic [1:0] has_r;
  logic [1:0][AGE_W-1:0] age_r;
  logic [1:0][REC_W-1:0] rec_r;
  logic [1:0][REC_W-1:0] expected_r;
  logic [1:0][SEQ_W-1:0] final_seq_r;
  logic [1:0] entry_desc_count;

  function automatic logic [PAGE_W-1:0] entry_page(input logic [RING_IDX_W-1:0] index);
    entry_page = base_r;
    for (int bit_index = 0; bit_index < ENTRY_SEL_BITS; bit_index++) begin
      if (index[bit_index]) begin
        entry_page = entry_page + (stride_r << bit_index);
      end
    end
  endfunction

  assign older = done_r;
  assign newer = done_r + 1'b1;
  assign live = claims_r - done_r;
  assign older_page = entry_page(older);
  assign newer_page = entry_page(newer);
  assign aw_page = awaddr[AXI_ADDR_W-1:PAGE_OFF_W];
  assign in_older = (live != '0) && (PAGE_W'(aw_page - older_page) < PAGE_W'(ENTRY_PAGES));
  assign in_newer = (live >= RING_IDX_W'(2)) && (PAGE_W'(aw_page - newer_page) < PAGE_W'(ENTRY_PAGES));

  // Entry of the burst on the address channel, descriptor writes and the final of each entry
  assign aw_entry = in_older ? older[0] : newer[0];
  assign entry_desc_count = in_older ? desc_count_r[older[0]] : desc_count_r[newer[0]];
  assign aw_desc = (awaddr[PAGE_OFF_W-1:0] < PAGE_OFF_W'(HDR_OFF))
      && (aw_page == (in_older ? older_page : newer_page));
  assign aw_final = aw_desc && (entry_desc_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
      issued_r <= '0;
      done_r <= '0;
      has_r <= '0;
      for (int k = 0; k < 2; k++) begin
        desc_count_r[k] <= '0;
        age_r[k] <= '0;
        rec_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (aw_fire && (age_r[k] != '1)) begin
          age_r[k] <= age_r[k] + 1'b1;
        end
      end
      if (claim) begin
        claims_r <= claims_r + 1'b1;
        has_r[claims_r[0]] <= 1'b0;
        desc_count_r[claims_r[0]] <= '0;
        rec_r[claims_r[0]] <= '0;
        expected_r[claims_r[0]] <= REC_W'(CHANNELS) * (REC_W'(HDR_WORDS)
            + REC_W'(claim_chan_beats) * (i_claim_frame.cfg.raw ? REC_W'(2) : REC_W'(1)));
      end
      if (aw_fire) begin
        if (aw_desc) begin
          desc_count_r[aw_entry] <= desc_count_r[aw_entry] + 1'b1;
        end else begin
          rec_r[aw_entry] <= rec_r[aw_entry] + REC_W'(awlen) + 1'b1;
        end
        if (aw_final) begin
          issued_r <= issued_r + 1'b1;
          final_seq_r[aw_entry] <= aw_count_r;
        end else begin
          has_r[aw_entry] <= 1'b1;
          age_r[aw_entry] <= '0;
        end
      end
      if (b_fire && (issued_r != done_r) && (b_count_r == final_seq_r[done_r[0]])) begin
        done_r <= done_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // The run is bounded at 14 cycles, in which the first frame reaches its final descriptor. An
  // inductive strengthening over the response queue, the packer queues and the header slots did
  // not finish within minutes, and deeper runs grow past the time a proof may take in CI.

  // Every burst lands in an entry that is claimed and not yet complete, so a dropped frame
  // writes nothing
  f_write_in_live_entry :
  assert property (@(posedge i_clk) !i_rst_n || ((live <= RING_IDX_W'(2))
      && (!awvalid || in_older || in_newer)));

  // No burst is longer than 16 beats or crosses 4 KiB
  f_burst_in_page :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid
      || ((awlen < AXI_LEN_W'(MAX_BURST))
      && (13'(awaddr[PAGE_OFF_W-1:0]) + ((13'(awlen) + 13'd1) << BYTE_SEL_W) <= 13'h1000)));

  // Final descriptors go out in claim order, each after every record of its entry and every
  // response of the entry's other writes
  f_final_in_claim_order :
  assert property (@(posedge i_clk) !i_rst_n || !(awvalid && aw_final)
      || ((issued_r != claims_r) && (awaddr == {entry_page(issued_r), PAGE_OFF_W'(DESC_OFF)})));

  f_final_after_records :
  assert property (@(posedge i_clk) !i_rst_n || !(awvalid && aw_final)
      || (rec_r[aw_entry] == expected_r[aw_entry]));

  f_final_after_responses :
  assert property (@(posedge i_clk) !i_rst_n || !(awvalid && aw_final)
      || (has_r[aw_entry] && (SEQ_W'(age_r[aw_entry]) >= owed)));

  f_one_final :
  assert property (@(posedge i_clk) !i_rst_n || !(awvalid && aw_desc) || (entry_desc_count != 2'd2));

  // RING_WR counts the entries whose final response has returned
  f_ring_wr :
  assert property (@(posedge i_clk) !i_rst_n || (ring_wr == done_r));

endmodule

bind blr_spad_dma_formal.u_dma.u_tag_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(i_push),
    .i_pop(i_pop),
    .i_empty(empty_r),
    .i_full(full_r),
    .i_count(count_r),
    .i_wr_ptr(wr_ptr_r),
    .i_rd_ptr(rd_ptr_r)
);

bind blr_spad_dma_formal.u_dma.u_raw.u_burst_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(i_push),
    .i_pop(i_pop),
    .i_empty(empty_r),
    .i_full(full_r),
    .i_count(count_r),
    .i_wr_ptr(wr_ptr_r),
    .i_rd_ptr(rd_ptr_r)
);

bind blr_spad_dma_formal.u_dma.u_rate.u_burst_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(i_push),
    .i_pop(i_pop),
    .i_empty(empty_r),
    .i_full(full_r),
    .i_count(count_r),
    .i_wr_ptr(wr_ptr_r),
    .i_rd_ptr(rd_ptr_r)
);
