// Ring DMA

module blr_dma
  import blr_pkg::*;
  import blr_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frame handoff
    input logic i_frame_fire,
    // verilator lint_off UNUSEDSIGNAL
    // The frame also carries the code, window addresses and set for other units.
    input blr_frame_t i_frame,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_ready,
    output logic o_frame_drop,

    // Profiles and headers
    input logic i_prof_valid,
    input blr_prof_t i_prof,
    output logic o_prof_ready,
    input logic i_hdr_valid,
    input blr_hdr_t i_hdr,
    output logic o_hdr_ready,

    // Ring indices
    input  logic [RING_IDX_W-1:0] i_ring_rd,
    output logic [RING_IDX_W-1:0] o_ring_wr,

    // Events and status
    output logic o_ev_frame,
    output logic o_ev_bus_error,
    output logic o_ev_drop,
    output logic o_idle,

    // AXI4 write master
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
  localparam int PROF_DEPTH = 32;
  localparam int BURST_DEPTH = 8;
  localparam int WCMD_DEPTH = 8;

  // Widths
  localparam int BURST_COUNT_W = $clog2(BURST_DEPTH + 1);
  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int PAGE_OFF_W = 12;
  localparam int PAGE_W = AXI_ADDR_W - PAGE_OFF_W;
  localparam int PAGE_WORD_W = PAGE_OFF_W - BYTE_SEL_W;
  localparam int SLOT_W = $clog2(RING_ENTRIES);
  localparam int SCALE_W = PAGE_W + SLOT_W;
  localparam int BEAM_COUNT_W = $clog2(NUM_BEAMS + 1);

  // Record offsets
  localparam int PROF_PAGE = PROF_OFF >> PAGE_OFF_W;
  localparam int BEAM_PAGES_LOG = $clog2(PROF_STRIDE) - PAGE_OFF_W;
  localparam int HDR_WORD_OFF = HDR_OFF >> BYTE_SEL_W;
  localparam int HDR_STRIDE_LOG = $clog2(HDR_STRIDE) - BYTE_SEL_W;

  // Fixed AXI attributes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [3:0] CACHE_BUFFERABLE_MODIFIABLE = 4'b0011;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCALE,
    ST_OFFSET,
    ST_CLEAR,
    ST_RUN,
    ST_FINAL
  } state_e;

  // One queued burst
  typedef struct packed {
    logic [WORD_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0] len;
    dma_src_e src;
    logic fence;
  } burst_t;

  // Frame control
  state_e state_r;
  state_e state_nxt;
  logic claim;
  logic [RING_IDX_W-1:0] claim_idx_r;
  logic [RING_IDX_W-1:0] claim_idx_nxt;
  logic drop_r;
  logic drop_nxt;
  logic [RING_IDX_W-1:0] ring_wr_r;
  logic ev_frame_r;
  logic ev_bus_error_r;
  logic ev_drop_r;

  dma_desc_t cur_desc_r;
  logic [PAGE_W-1:0] cur_base_r;
  logic [PAGE_W-1:0] cur_stride_r;
  logic [SLOT_W-1:0] cur_slot_r;
  logic [NUM_BEAMS-1:0][CLIP_W-1:0] cur_clip_r;
  logic [SCALE_W-1:0] scale_lo_r;
  logic [SCALE_W-1:0] scale_hi_r;
  logic [PAGE_W-1:0] entry_r;
  logic [BEAM_COUNT_W-1:0] hdr_count_r;
  logic [BEAM_COUNT_W-1:0] last_count_r;
  logic [BEAM_COUNT_W-1:0] last_count_nxt;
  logic frame_done;
  logic fence_next_r;
  logic clear_busy_r;
  logic final_busy_r;
  dma_desc_t final_desc_r;

  // Profile packer
  logic prof_accept;
  logic beam_last;
  logic close_valid;
  logic [BEAM_W-1:0] close_beam;
  logic [PROF_WORD_W-1:0] close_word;
  logic [BEAT_W-1:0] close_len;
  logic [PAGE_W-1:0] close_page;
  logic prof_pop;
  logic [AXI_DATA_W-1:0] prof_head;

  // Header buffer state
  logic hdr_fire;
  logic hdr_full_r;
  logic hdr_pend_r;
  logic [BEAM_W-1:0] hdr_beam_r;

  // Burst queue
  logic low_room;
  logic push_prof;
  logic push_hdr;
  logic push_clear;
  logic push_final;
  logic burst_push;
  burst_t burst_in;
  burst_t burst_head;
  logic burst_empty;
  logic burst_full;
  logic [BURST_COUNT_W-1:0] burst_count;
  logic [BURST_COUNT_W-1:0] burst_count_nxt;

  // Address channel and responses
  logic aw_free;
  logic aw_load;
  logic awvalid_r;
  logic [WORD_ADDR_W-1:0] aw_word_r;
  logic [BEAT_W-1:0] awlen_r;
  dma_src_e aw_src_r;
  logic [OUTSTANDING_W-1:0] aw_count_r;
  logic b_fire;
  logic b_error;
  logic err_acc_r;
  logic final_err_r;
  logic final_owed_r;

  // Write-data channel
  dma_wcmd_t wcmd;
  logic wcmd_full;
  logic w_done;
  dma_src_e w_done_src;

  // ---------------------------------------------------------------------------
  // Claim and ring indices

  // Claim unless the registered ring-full flag says drop
  assign claim = i_frame_fire && !drop_r;
  assign claim_idx_nxt = claim_idx_r + RING_IDX_W'(claim);
  assign drop_nxt = RING_IDX_W'(claim_idx_nxt - i_ring_rd) == RING_IDX_W'(RING_ENTRIES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_idx_r <= '0;
      drop_r <= 1'b0;
      ev_drop_r <= 1'b0;
    end else begin
      claim_idx_r <= claim_idx_nxt;
      drop_r <= drop_nxt;
      ev_drop_r <= i_frame_fire && drop_r;
    end
  end

  // Latch the claimed frame
  always_ff @(posedge i_clk) begin
    if (claim) begin
      cur_desc_r.frame_num <= i_frame.fc.frame_num;
      cur_desc_r.diag <= i_frame.fc.cfg.diag;
      cur_desc_r.m <= i_frame.fc.cfg.m;
      cur_desc_r.chip_div <= i_frame.fc.cfg.chip_div;
      cur_desc_r.periods <= i_frame.fc.cfg.periods;
      cur_desc_r.bg_lo <= i_frame.fc.cfg.bg_lo;
      cur_desc_r.bg_hi <= i_frame.fc.cfg.bg_hi;
      cur_base_r <= i_frame.fc.cfg.ring_base;
      cur_stride_r <= i_frame.fc.cfg.ring_stride;
      cur_slot_r <= claim_idx_r[SLOT_W-1:0];
      cur_clip_r <= i_frame.clip;
    end
  end

  // Form the entry page in two steps, partial products then sum
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCALE) begin
      scale_lo_r <= (cur_slot_r[0] ? SCALE_W'(cur_stride_r) : '0)
          + (cur_slot_r[1] ? SCALE_W'(cur_stride_r) << 1 : '0);
      scale_hi_r <= (cur_slot_r[2] ? SCALE_W'(cur_stride_r) << 2 : '0)
          + (cur_slot_r[3] ? SCALE_W'(cur_stride_r) << 3 : '0);
    end
    if (state_r == ST_OFFSET) begin
      entry_r <= PAGE_W'(SCALE_W'(cur_base_r) + scale_lo_r + scale_hi_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Frame sequence

  assign frame_done = (hdr_count_r == BEAM_COUNT_W'(NUM_BEAMS))
      && (last_count_r == BEAM_COUNT_W'(NUM_BEAMS))
      && !close_valid
      && !hdr_pend_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (claim) begin
          state_nxt = ST_SCALE;
        end
      end
      ST_SCALE: begin
        state_nxt = ST_OFFSET;
      end
      ST_OFFSET: begin
        state_nxt = ST_CLEAR;
      end
      ST_CLEAR: begin
        if (push_clear) begin
          state_nxt = ST_RUN;
        end
      end
      ST_RUN: begin
        if (frame_done) begin
          state_nxt = ST_FINAL;
        end
      end
      ST_FINAL: begin
        if (push_final) begin
          state_nxt = ST_IDLE;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  assign last_count_nxt = claim ? '0 : last_count_r + BEAM_COUNT_W'(beam_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      hdr_count_r <= '0;
      last_count_r <= '0;
      fence_next_r <= 1'b0;
      clear_busy_r <= 1'b0;
      final_busy_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      last_count_r <= last_count_nxt;

      if (claim) begin
        hdr_count_r <= '0;
      end else if (hdr_fire) begin
        hdr_count_r <= hdr_count_r + 1'b1;
      end

      // Fence the first record burst behind the invalidating descriptor
      if (push_clear) begin
        fence_next_r <= 1'b1;
      end else if (push_prof || push_hdr) begin
        fence_next_r <= 1'b0;
      end

      // Hold each descriptor source until its data has gone out
      if (push_clear) begin
        clear_busy_r <= 1'b1;
      end else if (w_done && w_done_src == SRC_CLEAR) begin
        clear_busy_r <= 1'b0;
      end

      if (push_final) begin
        final_busy_r <= 1'b1;
      end else if (w_done && w_done_src == SRC_FINAL) begin
        final_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_final) begin
      final_desc_r <= cur_desc_r;
    end
  end

  // A dropped frame never waits for the engine
  assign o_ready = (state_r == ST_IDLE && !clear_busy_r) || drop_r;
  assign o_frame_drop = drop_r;

  // ---------------------------------------------------------------------------
  // Profiles and headers

  // Accept profile words while a burst queue slot is kept for each one in flight
  assign burst_count_nxt = burst_count + BURST_COUNT_W'(burst_push) - BURST_COUNT_W'(aw_load);
  assign prof_accept = (state_nxt == ST_RUN)
      && (last_count_nxt != BEAM_COUNT_W'(NUM_BEAMS))
      && (burst_count_nxt <= BURST_COUNT_W'(BURST_DEPTH - 2));

  blr_dma_pack #(
      .DEPTH(PROF_DEPTH)
  ) u_pack (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(claim),
      .i_diag(cur_desc_r.diag),
      .i_accept(prof_accept),
      .i_prof_valid(i_prof_valid),
      .i_prof(i_prof),
      .o_prof_ready(o_prof_ready),
      .o_beam_last(beam_last),
      .o_close_valid(close_valid),
      .o_close_beam(close_beam),
      .o_close_word(close_word),
      .o_close_len(close_len),
      .i_pop(prof_pop),
      .o_head(prof_head)
  );

  // Take one header at a time, the buffer frees when its last beat goes out
  assign o_hdr_ready = (state_r == ST_RUN) && !hdr_full_r
      && (hdr_count_r != BEAM_COUNT_W'(NUM_BEAMS));
  assign hdr_fire = i_hdr_valid && o_hdr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_full_r <= 1'b0;
      hdr_pend_r <= 1'b0;
    end else begin
      if (hdr_fire) begin
        hdr_full_r <= 1'b1;
      end else if (w_done && w_done_src == SRC_HDR) begin
        hdr_full_r <= 1'b0;
      end

      if (hdr_fire) begin
        hdr_pend_r <= 1'b1;
      end else if (push_hdr) begin
        hdr_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      hdr_beam_r <= i_hdr.beam;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst queue

  // Profile bursts always find room, the others leave two slots for them
  assign low_room = burst_count <= BURST_COUNT_W'(BURST_DEPTH - 3);
  assign push_prof = close_valid;
  assign push_hdr = hdr_pend_r && !close_valid && low_room;
  assign push_clear = (state_r == ST_CLEAR) && low_room;
  assign push_final = (state_r == ST_FINAL) && !final_busy_r && low_room;
  assign burst_push = push_prof || push_hdr || push_clear || push_final;

  assign close_page = entry_r + PAGE_W'(PROF_PAGE)
      + PAGE_W'({close_beam, close_word[PROF_WORD_W-1:PAGE_WORD_W]});

  always_comb begin
    burst_in = '0;
    burst_in.fence = fence_next_r;
    if (push_prof) begin
      burst_in.addr = {close_page, close_word[PAGE_WORD_W-1:0]};
      burst_in.len  = close_len;
      burst_in.src  = SRC_PROF;
    end else if (push_hdr) begin
      burst_in.addr = {entry_r, PAGE_WORD_W'(HDR_WORD_OFF + (int'(hdr_beam_r) << HDR_STRIDE_LOG))};
      burst_in.len  = BEAT_W'(HDR_WORDS - 1);
      burst_in.src  = SRC_HDR;
    end else if (push_clear) begin
      burst_in.addr  = {entry_r, PAGE_WORD_W'(DESC_OFF)};
      burst_in.len   = BEAT_W'(DESC_WORDS - 1);
      burst_in.src   = SRC_CLEAR;
      burst_in.fence = 1'b0;
    end else begin
      burst_in.addr  = {entry_r, PAGE_WORD_W'(DESC_OFF)};
      burst_in.len   = BEAT_W'(DESC_WORDS - 1);
      burst_in.src   = SRC_FINAL;
      burst_in.fence = 1'b1;
    end
  end

  blr_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(burst_push),
      .i_push_data(burst_in),
      .i_pop(aw_load),
      .o_pop_data(burst_head),
      .o_empty(burst_empty),
      .o_full(burst_full),
      .o_count(burst_count)
  );

  // ---------------------------------------------------------------------------
  // Address channel and responses

  // Issue within the outstanding limit, a fenced burst only once nothing is owed
  assign aw_free = !awvalid_r || i_axi_awready;
  assign aw_load = aw_free
      && !burst_empty
      && !wcmd_full
      && (aw_count_r != OUTSTANDING_W'(MAX_OUTSTANDING))
      && (!burst_head.fence || aw_count_r == '0);

  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign b_error = b_fire && (i_axi_bresp != RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      aw_count_r <= '0;
      err_acc_r <= 1'b0;
      final_err_r <= 1'b0;
      final_owed_r <= 1'b0;
      ring_wr_r <= '0;
      ev_frame_r <= 1'b0;
      ev_bus_error_r <= 1'b0;
    end else begin
      aw_count_r <= aw_count_r + OUTSTANDING_W'(aw_load) - OUTSTANDING_W'(b_fire);

      if (aw_load) begin
        awvalid_r <= 1'b1;
      end else if (i_axi_awready) begin
        awvalid_r <= 1'b0;
      end

      // Take the frame's error state as its final descriptor issues, nothing else is owed then
      if (aw_load && burst_head.src == SRC_FINAL) begin
        final_err_r <= err_acc_r;
        final_owed_r <= 1'b1;
        err_acc_r <= 1'b0;
      end else if (b_fire && final_owed_r) begin
        final_owed_r <= 1'b0;
      end else if (b_error) begin
        err_acc_r <= 1'b1;
      end

      // Complete the entry on the final descriptor's response
      ev_frame_r <= b_fire && final_owed_r;
      ev_bus_error_r <= b_fire && final_owed_r && (final_err_r || b_error);
      if (b_fire && final_owed_r) begin
        ring_wr_r <= ring_wr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_word_r <= burst_head.addr;
      awlen_r   <= burst_head.len;
      aw_src_r  <= burst_head.src;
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

  assign o_ring_wr = ring_wr_r;
  assign o_ev_frame = ev_frame_r;
  assign o_ev_bus_error = ev_bus_error_r;
  assign o_ev_drop = ev_drop_r;
  assign o_idle = (state_r == ST_IDLE) && burst_empty && (aw_count_r == '0);

  // ---------------------------------------------------------------------------
  // Write-data channel

  // Queue data commands as addresses issue, so data never waits on AWREADY
  assign wcmd.src = burst_head.src;
  assign wcmd.len = burst_head.len;

  blr_dma_wdata #(
      .CMD_DEPTH(WCMD_DEPTH)
  ) u_wdata (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_push(aw_load),
      .i_cmd(wcmd),
      .o_cmd_full(wcmd_full),
      .i_hdr_load(hdr_fire),
      .i_hdr(i_hdr),
      .i_hdr_clip(cur_clip_r[i_hdr.beam]),
      .i_diag(cur_desc_r.diag),
      .i_clear_desc(cur_desc_r),
      .i_final_desc(final_desc_r),
      .i_final_error(final_err_r),
      .o_prof_pop(prof_pop),
      .i_prof_head(prof_head),
      .o_done(w_done),
      .o_done_src(w_done_src),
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

  logic aw_shown_r;
  logic aw_new;
  logic aw_fire;
  logic w_fire;
  logic [BEAT_W-1:0] check_len[CHECK_DEPTH];
  logic [CHECK_PTR_W-1:0] check_wr_r;
  logic [CHECK_PTR_W-1:0] check_rd_r;
  logic [BEAT_W:0] check_beat_r;
  logic [CHECK_OWED_W-1:0] check_owed_r;
  logic clear_owed_r;
  logic check_final_owed_r;
  logic [RING_IDX_W-1:0] check_claims_r;
  logic [RING_IDX_W-1:0] check_completed_r;

  // Check the record geometry that the address forms rely on
  initial begin
    if (PROF_WORD_W - PAGE_WORD_W != BEAM_PAGES_LOG || (PROF_OFF % (1 << PAGE_OFF_W)) != 0
        || HDR_OFF + NUM_BEAMS * HDR_STRIDE > (1 << PAGE_OFF_W)) begin
      $fatal(1, "blr_dma: record layout does not fit the address forms");
    end
  end

  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire  = o_axi_wvalid && i_axi_wready;
  assign aw_new  = o_axi_awvalid && !aw_shown_r;

  // Track the lengths of presented addresses and the responses owed on the bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_shown_r <= 1'b0;
      check_wr_r <= '0;
      check_rd_r <= '0;
      check_beat_r <= '0;
      check_owed_r <= '0;
      clear_owed_r <= 1'b0;
      check_final_owed_r <= 1'b0;
      check_claims_r <= '0;
      check_completed_r <= '0;
    end else begin
      aw_shown_r <= o_axi_awvalid && !i_axi_awready;
      if (aw_new) begin
        check_len[check_wr_r] <= awlen_r;
        check_wr_r <= check_wr_r + 1'b1;
      end
      if (w_fire) begin
        check_beat_r <= o_axi_wlast ? '0 : check_beat_r + 1'b1;
        if (o_axi_wlast) begin
          check_rd_r <= check_rd_r + 1'b1;
        end
      end
      check_owed_r <= check_owed_r + CHECK_OWED_W'(aw_fire) - CHECK_OWED_W'(b_fire);
      if (aw_fire && aw_src_r == SRC_CLEAR) begin
        clear_owed_r <= 1'b1;
      end else if (check_owed_r == '0 && !o_axi_awvalid) begin
        clear_owed_r <= 1'b0;
      end

      // Count claims, and entries whose final descriptor has its response
      check_claims_r <= check_claims_r + RING_IDX_W'(claim);
      if (aw_fire && aw_src_r == SRC_FINAL) begin
        check_final_owed_r <= 1'b1;
      end else if (b_fire) begin
        check_final_owed_r <= 1'b0;
      end
      if (b_fire && check_final_owed_r) begin
        check_completed_r <= check_completed_r + 1'b1;
      end
    end
  end

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ))
  else $error("blr_dma: AW dropped or changed before AWREADY");

  w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ))
  else $error("blr_dma: W dropped or changed before WREADY");

  b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid && !o_axi_bready |=> i_axi_bvalid && $stable(
      i_axi_bresp
  ))
  else $error("blr_dma: B dropped or changed before BREADY");

  burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> (o_axi_awlen < AXI_LEN_W'(MAX_BURST))
      && ((13'(o_axi_awaddr[PAGE_OFF_W-1:0]) + ((13'(o_axi_awlen) + 13'd1) << BYTE_SEL_W))
      <= 13'h1000))
  else $error("blr_dma: burst longer than 16 beats or across 4 KiB");

  w_has_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> check_wr_r != check_rd_r)
  else $error("blr_dma: write data ahead of its address");

  wlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> o_axi_wlast == (check_beat_r == {1'b0, check_len[check_rd_r]}))
  else $error("blr_dma: WLAST not on the last beat");

  outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_owed_r <= CHECK_OWED_W'(MAX_OUTSTANDING))
  else $error("blr_dma: more than 32 bursts outstanding");

  no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> check_owed_r != '0)
  else $error("blr_dma: response without an outstanding burst");

  final_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && aw_src_r == SRC_FINAL |-> check_owed_r == '0)
  else $error("blr_dma: final descriptor with responses still owed");

  records_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && (aw_src_r == SRC_PROF || aw_src_r == SRC_HDR) |-> !clear_owed_r)
  else $error("blr_dma: record write before the invalidating descriptor's response");

  issue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CHECK_OWED_W'(aw_count_r) == check_owed_r + CHECK_OWED_W'(o_axi_awvalid))
  else $error("blr_dma: issue count disagrees with the bus");

  ring_wr_counts_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_wr_r == check_completed_r)
  else $error("blr_dma: RING_WR disagrees with the completed entries");

  frames_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      RING_IDX_W'(check_claims_r - check_completed_r) <= RING_IDX_W'(2))
  else $error("blr_dma: entry completed without a claim, or more than two frames in flight");

  final_of_next_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_final |-> cur_slot_r == ring_wr_r[SLOT_W-1:0])
  else $error("blr_dma: final descriptor queued out of ring order");

  claim_or_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_fire |-> claim != drop_r)
  else $error("blr_dma: frame neither claimed nor dropped");

  claim_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_fire |-> o_ready)
  else $error("blr_dma: frame handed over while not ready");

  burst_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_push |-> !burst_full)
  else $error("blr_dma: burst queue overrun");

  profile_burst_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_valid |-> burst_push && (burst_in.src == SRC_PROF) && (burst_in.len == close_len))
  else $error("blr_dma: closed profile burst not queued with its length");

  profile_bursts_from_packer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_push && !close_valid |-> burst_in.src != SRC_PROF)
  else $error("blr_dma: profile burst queued that the packer did not close");

  pack_mode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !claim |=> $stable(cur_desc_r.diag))
  else $error("blr_dma: packer mode changed outside a claim");

  bus_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready)
  else $error("blr_dma: bus active in reset");
`endif

endmodule
