// SPAD ring DMA

module blr_spad_dma
  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;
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

  // Record offsets in words
  localparam int HDR_WORD_OFF = HDR_OFF >> BYTE_SEL_W;
  localparam int HDR_STRIDE_LOG = $clog2(HDR_STRIDE) - BYTE_SEL_W;
  localparam int DESC_WORD_OFF = DESC_OFF >> BYTE_SEL_W;
  localparam int ENTRY_PAGES = entry_bytes(NUM_CHANNELS) >> PAGE_OFF_W;

  // Fixed AXI attributes
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [3:0] CACHE_BUFFERABLE_MODIFIABLE = 4'b0011;

  // Claim and set-up
  logic claim;
  logic [CTX_W-1:0] claim_ctx;
  dma_desc_t claim_desc;
  logic [NB_W-1:0] claim_nb;
  logic scale;
  logic load;
  logic [CTX_W-1:0] feed_ctx;
  logic [PAGE_W-1:0] entry_page;
  logic raw_r;
  logic [NB_W-1:0] nb_r;
  logic [BEATS_W-1:0] chan_beats_r;
  logic [TOTAL_W-1:0] rate_total;
  logic [TOTAL_W-1:0] raw_total;
  logic [NUM_CTX-1:0] error;
  // verilator lint_off UNUSEDSIGNAL
  // The streams and header port have ready signals of their own, so the feed status is not needed.
  logic feeding;
  logic hdr_slot_free;
  logic hdr_all;
  // verilator lint_on UNUSEDSIGNAL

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

  // Headers, commands and the address channel
  logic hdr_load;
  logic [SLOT_W-1:0] hdr_slot;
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
    if (claim) begin
      raw_r <= i_claim_frame.cfg.raw;
      nb_r  <= claim_nb;
    end
    if (scale) begin
      chan_beats_r <= BEATS_W'((NB_W'(BEAT_BINS - 1) + nb_r) >> $clog2(BEAT_BINS));
    end
  end

  // Beats of the frame, the same count for each stream
  assign rate_total = TOTAL_W'(chan_beats_r) * TOTAL_W'(NUM_CHANNELS);
  assign raw_total  = raw_r ? rate_total : '0;

  // ---------------------------------------------------------------------------
  // Ring, contexts, address issue and responses

  blr_dma_ring #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHAN_W(CHAN_W),
      .NUM_STREAMS(2),
      .DESC_WORD_OFF(DESC_WORD_OFF),
      .HDR_WORD_OFF(HDR_WORD_OFF),
      .HDR_STRIDE_LOG(HDR_STRIDE_LOG),
      .ENTRY_PAGES(ENTRY_PAGES)
  ) u_ring (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_claim(i_claim),
      .i_claim_base(i_claim_frame.cfg.ring_base[AXI_ADDR_W-1:PAGE_OFF_W]),
      .i_claim_stride(i_claim_frame.cfg.ring_stride[AXI_ADDR_W-1:PAGE_OFF_W]),
      .o_claim_ready(o_claim_ready),
      .o_claim_drop(o_claim_drop),
      .o_claim_take(claim),
      .o_claim_ctx(claim_ctx),
      .o_scale(scale),
      .o_load(load),
      .o_feeding(feeding),
      .o_feed_ctx(feed_ctx),
      .o_entry_page(entry_page),
      .i_streams_done(raw_done && rate_done),
      .i_hdr_valid(i_hdr_valid),
      .i_hdr_channel(i_hdr.channel),
      .o_hdr_ready(o_hdr_ready),
      .o_hdr_load(hdr_load),
      .o_hdr_slot(hdr_slot),
      .o_hdr_slot_free(hdr_slot_free),
      .o_hdr_all(hdr_all),
      .i_hdr_done(hdr_done),
      .i_hdr_done_slot(hdr_done_slot),
      .i_burst_end({rate_end, raw_end}),
      .i_burst_valid({rate_burst_valid, raw_burst_valid}),
      .i_burst({rate_burst, raw_burst}),
      .o_burst_pop({rate_burst_pop, raw_burst_pop}),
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
      .i_ctx(feed_ctx),
      .i_entry_page(entry_page),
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
      .i_ctx(feed_ctx),
      .i_entry_page(entry_page),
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
  // Write-data channel

  blr_spad_dma_wdata #(
      .CMD_DEPTH(WCMD_DEPTH)
  ) u_wdata (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_push(cmd_push),
      .i_cmd(wcmd),
      .o_cmd_full(wcmd_full),
      .i_desc_load(claim),
      .i_desc_ctx(claim_ctx),
      .i_desc(claim_desc),
      .i_error(error),
      .i_hdr_load(hdr_load),
      .i_hdr_slot(hdr_slot),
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
  localparam int CHECK_BEATS_W = TOTAL_W + 2;

  logic aw_fire;
  logic w_fire;
  logic aw_shown_r;
  logic aw_new;
  logic [BEAT_W-1:0] check_len[CHECK_DEPTH];
  logic [CHECK_PTR_W-1:0] check_len_wr_r;
  logic [CHECK_PTR_W-1:0] check_len_rd_r;
  logic [BEAT_W:0] check_beat_r;
  logic [NB_W-1:0] check_claim_chan_beats;
  logic [CHECK_BEATS_W-1:0] check_claim_beats;
  logic [CHECK_BEATS_W-1:0] check_rec_total_r[NUM_CTX];
  logic [CHECK_BEATS_W-1:0] check_rec_beats_r[NUM_CTX];

  // Check that the ring core's layout is this block's
  initial begin
    if (HDR_OFF + MAX_CHANNELS * HDR_STRIDE > (1 << PAGE_OFF_W) || DESC_WORDS != HDR_WORDS
        || DESC_WORDS != DMA_RECORD_WORDS || (CHAN_OFF % (1 << PAGE_OFF_W)) != 0
        || AXI_ADDR_W != DMA_ADDR_W || AXI_DATA_W != DMA_DATA_W || MAX_BURST != DMA_MAX_BURST
        || MAX_OUTSTANDING != DMA_MAX_OUTSTANDING || RING_ENTRIES != DMA_RING_ENTRIES
        || RING_IDX_W != DMA_RING_IDX_W || NUM_CHANNELS > MAX_CHANNELS || NUM_CHANNELS < 1) begin
      $fatal(1, "blr_spad_dma: ring layout does not fit the address forms");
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

  // Record the record beats of every claim
  assign check_claim_chan_beats = (NB_W'(BEAT_BINS - 1) + claim_nb) >> $clog2(BEAT_BINS);
  assign check_claim_beats = CHECK_BEATS_W'(NUM_CHANNELS)
      * (CHECK_BEATS_W'(HDR_WORDS) + (i_claim_frame.cfg.raw ? CHECK_BEATS_W'(2) : CHECK_BEATS_W'(1))
      * CHECK_BEATS_W'(check_claim_chan_beats));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
        end else if (aw_fire && aw_ctx == CTX_W'(c) && (aw_src inside {SRC_HDR, SRC_RAW, SRC_RATE}))
            begin
          check_rec_beats_r[c] <= check_rec_beats_r[c] + CHECK_BEATS_W'(awlen) + 1'b1;
        end
      end
    end
  end

  final_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && aw_src == SRC_FINAL |-> check_rec_beats_r[aw_ctx] == check_rec_total_r[aw_ctx])
  else $error("blr_spad_dma: final descriptor before every record of its entry was issued");

  aw_attributes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> o_axi_awid == '0 && o_axi_awsize == SIZE_8_BYTES
      && o_axi_awburst == BURST_INCR && o_axi_awcache == CACHE_BUFFERABLE_MODIFIABLE
      && o_axi_awprot == '0 && !o_axi_awlock && o_axi_awlen < AXI_LEN_W'(MAX_BURST))
  else $error("blr_spad_dma: burst with the wrong attributes");

  w_has_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> check_len_wr_r != check_len_rd_r)
  else $error("blr_spad_dma: write data ahead of its address");

  wlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> o_axi_wlast == (check_beat_r == {1'b0, check_len[check_len_rd_r]}))
  else $error("blr_spad_dma: WLAST not on the last beat");

  bus_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready
      && !o_claim_ready && !o_raw_ready && !o_rate_ready && !o_hdr_ready)
  else $error("blr_spad_dma: bus or stream active in reset");
`endif

endmodule
