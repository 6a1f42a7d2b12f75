// Cover points of the top level, sequencer, ingest, accumulator and registers

// Incomplete frames, seen through register reads
module blr_cover_top
  import blr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_axil_arvalid,
    input logic o_axil_arready,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic o_axil_rvalid,
    input logic i_axil_rready,
    input logic [AXIL_DATA_W-1:0] o_axil_rdata
);

  localparam logic [AXIL_ADDR_W-3:0] WORD_STATUS = REG_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [AXIL_ADDR_W-1:0] GAPS_OFFSET = 12'h01C;
  localparam logic [AXIL_ADDR_W-3:0] WORD_GAPS = GAPS_OFFSET[AXIL_ADDR_W-1:2];
  localparam logic [AXIL_ADDR_W-3:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[AXIL_ADDR_W-1:2];
  localparam int STATUS_GAP = 5;
  localparam int IRQ_GAP = 6;

  logic [AXIL_ADDR_W-3:0] read_word_r;
  logic read_done;
  logic gap_seen;

  // Hold the address of the read in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_word_r <= '0;
    end else if (i_axil_arvalid && o_axil_arready) begin
      read_word_r <= i_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  assign read_done = o_axil_rvalid && i_axil_rready;
  assign gap_seen = ((read_word_r == WORD_GAPS) && (o_axil_rdata != '0))
      || ((read_word_r == WORD_STATUS) && o_axil_rdata[STATUS_GAP])
      || ((read_word_r == WORD_IRQ_STATUS) && o_axil_rdata[IRQ_GAP]);

  cov_gap_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_done && gap_seen);

endmodule

// Configuration changes at frame boundaries
module blr_cover_seq
  import blr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input blr_frame_cfg_t i_pend,
    input logic o_pend_take,
    input logic o_running,
    input logic emitting
);

  blr_cfg_t active_r;
  logic boundary_take;
  logic [STATE_W-1:0] code_mask;

  // Shadow the active copy
  always_ff @(posedge i_clk) begin
    if (o_pend_take) begin
      active_r <= i_pend.cfg;
    end
  end

  assign boundary_take = o_pend_take && emitting;
  assign code_mask = state_mask(i_pend.cfg.m);

  cov_change_m :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  boundary_take && (i_pend.cfg.m != active_r.m));
  cov_change_poly :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  boundary_take && (i_pend.cfg.m == active_r.m)
                  && ((i_pend.cfg.poly & code_mask) != (active_r.poly & code_mask)));
  cov_change_phase :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  boundary_take && (i_pend.cfg.phase != active_r.phase));
  cov_change_chip_div :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  boundary_take && (i_pend.cfg.chip_div != active_r.chip_div));
  cov_change_diag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  boundary_take && (i_pend.cfg.diag != active_r.diag));

  cov_reset_busy_seq :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && o_running);

endmodule

// A whole period at full scale
module blr_cover_ingest
  import blr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input blr_frame_cfg_t i_ref_cfg,
    input logic accum,
    // Delayed line words, the clip and valid bits above the sample
    input logic [NUM_BEAMS-1:0][ADC_W+1:0] sample
);

  localparam int RUN_W = 16;

  logic [NUM_BEAMS-1:0][RUN_W-1:0] run_r;
  logic [RUN_W-1:0] period_len;
  logic [NUM_BEAMS-1:0] whole_period;

  assign period_len = RUN_W'(code_period(i_ref_cfg.cfg.m)) * RUN_W'(i_ref_cfg.cfg.chip_div);

  // Count the accumulated samples at full scale in a row on every beam
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (!i_rst_n) begin
        run_r[b] <= '0;
      end else if (accum) begin
        if (sample[b][ADC_W:0] != {1'b1, ADC_W'(ADC_MAX)}) begin
          run_r[b] <= '0;
        end else if (run_r[b] != '1) begin
          run_r[b] <= run_r[b] + RUN_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      whole_period[b] = accum && (period_len != '0) && (run_r[b] >= period_len);
    end
  end

  cov_clipped_period :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |whole_period);

  cov_reset_busy_ingest :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && $past(accum));

endmodule

// Frames handed to the chain, overruns
module blr_cover_accum
  import blr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic o_frame_valid,
    input blr_frame_t o_frame,
    input logic i_frame_ready,
    input logic o_overrun,
    input logic o_idle
);

  logic handoff;
  logic [M_W-1:0] m;
  logic [CHIP_DIV_W-1:0] chip_div;

  assign handoff = o_frame_valid && i_frame_ready && !o_frame.fc.cfg.diag;
  assign m = o_frame.fc.cfg.m;
  assign chip_div = o_frame.fc.cfg.chip_div;

  cov_frame_m7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && m == 4'd7);
  cov_frame_m8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && m == 4'd8);
  cov_frame_m9 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && m == 4'd9);
  cov_frame_m10 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && m == 4'd10);
  cov_frame_m11 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && m == 4'd11);
  cov_frame_m12 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && m == 4'd12);

  cov_frame_d1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && chip_div == 4'd1);
  cov_frame_d2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && chip_div == 4'd2);
  cov_frame_d4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && chip_div == 4'd4);
  cov_frame_d8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && chip_div == 4'd8);

  cov_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overrun);

  cov_reset_busy_accum :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && !o_idle);

endmodule

// Commits while running
module blr_cover_csr (
    input logic i_clk,
    input logic i_rst_n,
    input logic commit,
    input logic running,
    input logic busy
);

  cov_commit_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit && running);

  cov_reset_busy_csr :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && busy);

endmodule

// Reject rules of the configuration check
module blr_cover_check
  import blr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic o_done,
    input logic o_busy,
    input blr_cfg_t cfg_r,
    input logic m_ok_r,
    input logic div_ok_r,
    input logic scaled_ok_r,
    input logic phase_ok_r,
    input logic bg_hi_ok_r,
    input logic order_ok_r,
    input logic stride_ok_r,
    input logic ring_ok_r,
    input logic rules_b_ok_r,
    input logic rules_ok_r,
    input logic walk_ok_r
);

  logic periods_zero;
  logic periods_over;

  assign periods_zero = cfg_r.periods == '0;
  assign periods_over = cfg_r.periods > PERIODS_W'(PERIODS_MAX);

  cov_reject_m :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !m_ok_r);
  cov_reject_chip_div :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !div_ok_r);
  cov_reject_periods_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && periods_zero);
  cov_reject_periods_over :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && periods_over);
  cov_reject_periods_chip_div :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_done && !periods_zero && !periods_over && !scaled_ok_r);
  cov_reject_phase :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !phase_ok_r);
  cov_reject_bg_hi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !bg_hi_ok_r);
  cov_reject_bg_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !order_ok_r);
  cov_reject_stride :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !stride_ok_r);
  cov_reject_ring_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !ring_ok_r);
  cov_reject_frame_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && rules_b_ok_r && !rules_ok_r);
  cov_reject_poly :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && m_ok_r && !walk_ok_r);

  cov_reset_busy_check :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && o_busy);

endmodule

bind blr_top blr_cover_top u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_axil_arvalid(i_axil_arvalid),
    .o_axil_arready(o_axil_arready),
    .i_axil_araddr (i_axil_araddr),
    .o_axil_rvalid (o_axil_rvalid),
    .i_axil_rready (i_axil_rready),
    .o_axil_rdata  (o_axil_rdata)
);

bind blr_seq blr_cover_seq u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_pend      (i_pend),
    .o_pend_take (o_pend_take),
    .o_running   (o_running),
    .emitting    (emitting)
);

bind blr_ingest blr_cover_ingest u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ref_cfg   (i_ref_cfg),
    .accum       (accum),
    .sample      (sample)
);

bind blr_accum blr_cover_accum u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_frame_valid(o_frame_valid),
    .o_frame      (o_frame),
    .i_frame_ready(i_frame_ready),
    .o_overrun    (o_overrun),
    .o_idle       (o_idle)
);

bind blr_csr blr_cover_csr u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .commit (commit),
    .running(state_r == ST_RUN),
    .busy   (state_r != ST_IDLE)
);

bind blr_check blr_cover_check u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_done      (o_done),
    .o_busy      (o_busy),
    .cfg_r       (cfg_r),
    .m_ok_r      (m_ok_r),
    .div_ok_r    (div_ok_r),
    .scaled_ok_r (scaled_ok_r),
    .phase_ok_r  (phase_ok_r),
    .bg_hi_ok_r  (bg_hi_ok_r),
    .order_ok_r  (order_ok_r),
    .stride_ok_r (stride_ok_r),
    .ring_ok_r   (ring_ok_r),
    .rules_b_ok_r(rules_b_ok_r),
    .rules_ok_r  (rules_ok_r),
    .walk_ok_r   (walk_ok_r)
);
