// SPAD DMA proof environment

// Holds the DMA under proof with the surroundings that every SPAD DMA proof
// shares: the rate unit's claims, headers and beat streams, firmware moving
// RING_RD, and a memory that answers each burst once, in order. All inputs
// are free, and each harness reads the signals it checks from this module.
module blr_spad_dma_formal_env
  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;
  import blr_spad_dma_pkg::*;
  import blr_spad_dma_formal_pkg::*;
#(
    parameter int CHANNELS = 1,
    parameter int SEQ_W = 4,
    parameter bit FEED_BEATS = 1'b1,
    parameter int PAGE_FREE_W = PAGE_W,
    parameter bit RESPONSE_AFTER_WLAST = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int ENTRY_PAGES = entry_bytes(CHANNELS) >> PAGE_OFF_W;
  localparam int RING_PAGES_W = PAGE_W + ENTRY_SEL_BITS + 1;

  // Free inputs
  (* anyseq *) logic claim_request;
  (* anyseq *) spad_frame_t claim_frame;
  (* anyseq *) logic [PAGE_W-1:0] base;
  (* anyseq *) logic [PAGE_W-1:0] stride;
  (* anyseq *) logic raw_valid;
  (* anyseq *) logic [AXI_DATA_W-1:0] raw_data;
  (* anyseq *) logic rate_valid;
  (* anyseq *) logic [AXI_DATA_W-1:0] rate_data;
  (* anyseq *) logic hdr_valid;
  (* anyseq *) spad_hdr_t hdr;
  (* anyseq *) logic [RING_IDX_W-1:0] ring_rd;
  (* anyseq *) logic awready;
  (* anyseq *) logic wready;
  (* anyseq *) logic [1:0] bresp;
  (* anyseq *) logic bvalid;

  // verilator lint_off UNUSEDSIGNAL
  logic claim_ready;
  logic claim_drop;
  logic ev_frame;
  logic ev_bus_error;
  logic ev_drop;
  logic idle;
  logic [AXI_ID_W-1:0] awid;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  // verilator lint_on UNUSEDSIGNAL
  spad_beat_t raw;
  logic raw_ready;
  spad_beat_t rate;
  logic rate_ready;
  logic hdr_ready;
  logic [RING_IDX_W-1:0] ring_wr;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic awvalid;
  logic wlast;
  logic wvalid;
  logic bready;

  blr_spad_dma #(
      .NUM_CHANNELS(CHANNELS)
  ) u_dma (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_claim(claim_request),
      .i_claim_frame(claim_frame),
      .o_claim_ready(claim_ready),
      .o_claim_drop(claim_drop),
      .i_raw_valid(raw_valid),
      .i_raw(raw),
      .o_raw_ready(raw_ready),
      .i_rate_valid(rate_valid),
      .i_rate(rate),
      .o_rate_ready(rate_ready),
      .i_hdr_valid(hdr_valid),
      .i_hdr(hdr),
      .o_hdr_ready(hdr_ready),
      .i_ring_rd(ring_rd),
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
      .i_axi_awready(awready),
      .o_axi_wdata(wdata),
      .o_axi_wstrb(wstrb),
      .o_axi_wlast(wlast),
      .o_axi_wvalid(wvalid),
      .i_axi_wready(wready),
      .i_axi_bid('0),
      .i_axi_bresp(bresp),
      .i_axi_bvalid(bvalid),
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
  // Rate unit and detector

  // Claims come while the DMA is ready, with one ring placement for the whole
  // run that stays inside the address space, below page 2^PAGE_FREE_W. Each
  // claimed frame brings one header per channel in channel order, and the
  // next claim waits until they are taken.
  logic claim;
  logic [PAGE_W-1:0] base_r;
  logic [PAGE_W-1:0] stride_r;
  logic [CHAN_W:0] hdr_left_r;
  logic [TOTAL_W-1:0] raw_left_r;
  logic [TOTAL_W-1:0] rate_left_r;

  assign claim = i_rst_n && claim_request && !claim_drop;

  always_comb begin
    if (!init_r) begin
      assume (base == base_r);
      assume (stride == stride_r);
    end
    assume ((RING_PAGES_W'(base) >> PAGE_FREE_W) == '0);
    assume ((RING_PAGES_W'(stride) >> PAGE_FREE_W) == '0);
    assume (stride >= PAGE_W'(ENTRY_PAGES));
    assume (RING_PAGES_W'(base) + (RING_PAGES_W'(stride) << ENTRY_SEL_BITS)
        <= (RING_PAGES_W'(1) << PAGE_W));
    if (i_rst_n && claim_request) begin
      assume (claim_ready);
      assume ((hdr_left_r == '0) && (raw_left_r == '0) && (rate_left_r == '0));
      assume (claim_frame.cfg.ring_base[AXI_ADDR_W-1:PAGE_OFF_W] == base);
      assume (claim_frame.cfg.ring_stride[AXI_ADDR_W-1:PAGE_OFF_W] == stride);
    end
    if (i_rst_n && hdr_valid) begin
      assume ((hdr_left_r != '0) && (hdr.channel == CHAN_W'(CHANNELS) - CHAN_W'(hdr_left_r)));
    end
    if (i_rst_n && raw_valid) begin
      assume (raw_left_r != '0);
    end
    if (i_rst_n && rate_valid) begin
      assume (rate_left_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    base_r   <= base;
    stride_r <= stride;
    if (!i_rst_n) begin
      hdr_left_r <= '0;
    end else if (claim) begin
      hdr_left_r <= (CHAN_W + 1)'(CHANNELS);
    end else if (hdr_valid && hdr_ready) begin
      hdr_left_r <= hdr_left_r - 1'b1;
    end
  end

  // Feed beats only where the harness keeps the real packers
  logic [NB_W-1:0] claim_nb;
  logic [BEATS_W-1:0] claim_chan_beats;

  assign claim_nb = claim_frame.cfg.range_end >> claim_frame.cfg.bin_shift;
  assign claim_chan_beats = BEATS_W'((NB_W'(BEAT_BINS - 1) + claim_nb) >> $clog2(BEAT_BINS));

  if (FEED_BEATS) begin : g_feed
    // Each claimed frame passes the configuration check and brings its raw
    // beats (with RAW) and its rate beats, each stream in order, and a
    // dropped frame brings nothing. Beat data are free.
    logic [BEATS_W-1:0] chan_beats_r;
    logic [BEATS_W-1:0] raw_index_r;
    logic [BEATS_W-1:0] rate_index_r;
    logic [ CHAN_W-1:0] raw_chan_r;
    logic [ CHAN_W-1:0] rate_chan_r;

    always_comb begin
      raw = '0;
      raw.kind = BEAT_RAW;
      raw.channel = raw_chan_r;
      raw.index = BEAT_IDX_W'(raw_index_r);
      raw.last = raw_index_r == chan_beats_r - 1'b1;
      raw.data = raw_data;
      rate = '0;
      rate.kind = BEAT_RATE;
      rate.channel = rate_chan_r;
      rate.index = BEAT_IDX_W'(rate_index_r);
      rate.last = rate_index_r == chan_beats_r - 1'b1;
      rate.data = rate_data;
    end

    always_comb begin
      if (i_rst_n && claim_request) begin
        assume ((claim_frame.cfg.range_end != '0)
            && (claim_frame.cfg.range_end <= RANGE_W'(MAX_BINS)));
        assume ((claim_frame.cfg.range_end & ((RANGE_W'(1) << claim_frame.cfg.bin_shift) - 1'b1))
            == '0);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        chan_beats_r <= '0;
        raw_left_r   <= '0;
        rate_left_r  <= '0;
        raw_index_r  <= '0;
        rate_index_r <= '0;
        raw_chan_r   <= '0;
        rate_chan_r  <= '0;
      end else if (claim) begin
        chan_beats_r <= claim_chan_beats;
        raw_left_r   <= claim_frame.cfg.raw ? TOTAL_W'(claim_chan_beats) * TOTAL_W'(CHANNELS) : '0;
        rate_left_r  <= TOTAL_W'(claim_chan_beats) * TOTAL_W'(CHANNELS);
        raw_index_r  <= '0;
        rate_index_r <= '0;
        raw_chan_r   <= '0;
        rate_chan_r  <= '0;
      end else begin
        if (raw_valid && raw_ready) begin
          raw_left_r  <= raw_left_r - 1'b1;
          raw_index_r <= raw.last ? '0 : raw_index_r + 1'b1;
          raw_chan_r  <= raw_chan_r + CHAN_W'(raw.last);
        end
        if (rate_valid && rate_ready) begin
          rate_left_r  <= rate_left_r - 1'b1;
          rate_index_r <= rate.last ? '0 : rate_index_r + 1'b1;
          rate_chan_r  <= rate_chan_r + CHAN_W'(rate.last);
        end
      end
    end
  end else begin : g_no_feed
    assign raw = '0;
    assign rate = '0;
    assign raw_left_r = '0;
    assign rate_left_r = '0;
  end

  // ---------------------------------------------------------------------------
  // Firmware

  // Move RING_RD on toward RING_WR, never past it
  logic [RING_IDX_W-1:0] ring_rd_r;

  always_ff @(posedge i_clk) begin
    ring_rd_r <= ring_rd;
  end

  always_comb begin
    if (!i_rst_n || init_r) begin
      assume (ring_rd == '0);
    end else begin
      assume (RING_IDX_W'(ring_rd - ring_rd_r) <= RING_IDX_W'(ring_wr - ring_rd_r));
    end
  end

  // ---------------------------------------------------------------------------
  // Memory subordinate

  // Answer each burst once, in order, after its address and, where the
  // harness asks for it, after the last data beat of a burst
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [SEQ_W-1:0] aw_count_r;
  logic [SEQ_W-1:0] wlast_count_r;
  logic [SEQ_W-1:0] b_count_r;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  always_comb begin
    if (i_rst_n && bvalid) begin
      assume (aw_count_r != b_count_r);
      if (RESPONSE_AFTER_WLAST) begin
        assume (wlast_count_r != b_count_r);
      end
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

endmodule
