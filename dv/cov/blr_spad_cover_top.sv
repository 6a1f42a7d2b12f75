// Cover points of the SPAD histogram processor

// Frame settings, ring events and resets
module blr_spad_cover_top
  import blr_spad_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic handoff_valid,
    input logic handoff_ready,
    input spad_frame_t handoff_frame,
    input logic hdr_valid,
    input logic hdr_ready,
    input logic hdr_bg_empty,
    input logic ev_wait,
    input logic ev_drop,
    input logic ev_bus_error,
    input logic [RING_IDX_W-1:0] ring_wr,
    input logic frame_busy,
    input logic chain_busy,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic axi_wlast,
    input logic axil_aw_fire,
    input logic axil_ar_fire
);

  localparam logic [RING_IDX_W-1:0] RING_LAST = '1;

  logic handoff;
  logic [RING_IDX_W-1:0] ring_wr_r;
  logic in_burst_r;
  logic rst_n_r;
  logic reset_edge;
  logic first_cycle;

  // The model starts from random values, so only a reset after the first one counts. These
  // flags take their start value from the declaration, which the testbench alone may do.
  logic released_r = 1'b0;
  logic reset_frame_r = 1'b0;
  logic reset_chain_r = 1'b0;
  logic reset_burst_r = 1'b0;

  assign handoff = handoff_valid && handoff_ready;

  // Follow the ring index and the write bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_wr_r  <= '0;
      in_burst_r <= 1'b0;
    end else begin
      ring_wr_r <= ring_wr;
      if (axi_wvalid && axi_wready) begin
        in_burst_r <= !axi_wlast;
      end
    end
  end

  // Follow the reset input
  always_ff @(posedge i_clk) begin
    released_r <= released_r || i_rst_n;
    rst_n_r <= i_rst_n;
  end

  assign reset_edge  = released_r && rst_n_r && !i_rst_n;
  assign first_cycle = i_rst_n && !rst_n_r;

  // Remember what the last reset caught busy
  always_ff @(posedge i_clk) begin
    if (reset_edge) begin
      reset_frame_r <= frame_busy;
      reset_chain_r <= chain_busy;
      reset_burst_r <= in_burst_r;
    end
  end

  cov_spad_shift_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && handoff_frame.cfg.bin_shift == 2'd0);
  cov_spad_shift_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && handoff_frame.cfg.bin_shift == 2'd1);
  cov_spad_shift_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && handoff_frame.cfg.bin_shift == 2'd2);
  cov_spad_shift_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && handoff_frame.cfg.bin_shift == 2'd3);

  cov_spad_width_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && handoff_frame.cfg.width == 5'd1);
  cov_spad_width_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && handoff_frame.cfg.width == 5'd4);
  cov_spad_width_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) handoff && handoff_frame.cfg.width == 5'd16);

  cov_spad_bg_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hdr_valid && hdr_ready && hdr_bg_empty);

  cov_spad_wait_for_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_wait);

  cov_spad_ring_full_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_drop);

  cov_spad_bus_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_bus_error);

  cov_spad_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ring_wr_r == RING_LAST && ring_wr == '0);

  cov_spad_reset_frame :
  cover property (@(posedge i_clk) reset_edge && frame_busy);
  cov_spad_reset_chain :
  cover property (@(posedge i_clk) reset_edge && chain_busy);
  cov_spad_reset_burst :
  cover property (@(posedge i_clk) reset_edge && in_burst_r);

  cov_spad_first_access_frame :
  cover property (@(posedge i_clk) first_cycle && reset_frame_r && (axil_aw_fire || axil_ar_fire));
  cov_spad_first_access_chain :
  cover property (@(posedge i_clk) first_cycle && reset_chain_r && (axil_aw_fire || axil_ar_fire));
  cov_spad_first_access_burst :
  cover property (@(posedge i_clk) first_cycle && reset_burst_r && (axil_aw_fire || axil_ar_fire));

endmodule

// Rows of the result port and the cycles of a window
module blr_spad_cover_ingest (
    input logic i_clk,
    input logic i_rst_n,
    input logic shot_fire_r,
    input logic win_end_r,
    input logic accept,
    input logic cls_stray_r,
    input logic cls_late_r,
    input logic cls_extra_r,
    input logic cls_accept_r,
    input logic cls_missed_r
);

  logic first_r;

  // Mark the first cycle of every window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else begin
      first_r <= shot_fire_r;
    end
  end

  cov_spad_port_stray :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cls_stray_r);
  cov_spad_port_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cls_late_r);
  cov_spad_port_extra :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cls_extra_r);
  cov_spad_port_accept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cls_accept_r);
  cov_spad_port_missed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cls_missed_r);

  cov_spad_result_first_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && first_r);
  cov_spad_result_last_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && win_end_r && !shot_fire_r);
  cov_spad_result_strobe_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept && shot_fire_r);

endmodule

// GO cleared while a frame issues its shots
module blr_spad_cover_sched (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic active_r
);

  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= i_run;
    end
  end

  cov_spad_go_clear_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) run_r && !i_run && active_r);

endmodule

// Clear-only pass of a dropped frame
module blr_spad_cover_rate (
    input logic i_clk,
    input logic i_rst_n,
    input logic dropped_r,
    input logic clear_last
);

  cov_spad_drop_clear_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dropped_r && clear_last);

endmodule

// Peaks, stretches and runs of the detector
module blr_spad_cover_peak
  import blr_spad_pkg::*;
#(
    parameter int SPAN_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic peak,
    input logic judge,
    input logic [SPAN_W-1:0] run_len_r,
    input logic c_valid_r,
    input logic interior,
    input logic p_valid_r,
    input logic same_stretch
);

  cov_spad_edge_peak :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && !interior);

  cov_spad_stretch_keeps_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) p_valid_r && same_stretch);

  cov_spad_run_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) peak && run_len_r == SPAN_W'(RUN_MAX));

  cov_spad_run_over_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) judge && run_len_r > SPAN_W'(RUN_MAX));

endmodule

bind blr_spad_top blr_spad_cover_top u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .handoff_valid(handoff_valid),
    .handoff_ready(handoff_ready),
    .handoff_frame(handoff_frame),
    .hdr_valid    (hdr_valid),
    .hdr_ready    (hdr_ready),
    .hdr_bg_empty (hdr.bg_empty),
    .ev_wait      (ev_wait),
    .ev_drop      (ev_drop),
    .ev_bus_error (ev_bus_error),
    .ring_wr      (ring_wr),
    .frame_busy   (!sched_idle),
    .chain_busy   (!rate_idle || !detect_idle),
    .axi_wvalid   (o_axi_wvalid),
    .axi_wready   (i_axi_wready),
    .axi_wlast    (o_axi_wlast),
    .axil_aw_fire (i_axil_awvalid && o_axil_awready),
    .axil_ar_fire (i_axil_arvalid && o_axil_arready)
);

bind blr_spad_ingest blr_spad_cover_ingest u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .shot_fire_r (shot_fire_r),
    .win_end_r   (win_end_r),
    .accept      (accept),
    .cls_stray_r (cls_stray_r),
    .cls_late_r  (cls_late_r),
    .cls_extra_r (cls_extra_r),
    .cls_accept_r(cls_accept_r),
    .cls_missed_r(cls_missed_r)
);

bind blr_spad_sched blr_spad_cover_sched u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_run   (i_run),
    .active_r(active_r)
);

bind blr_spad_rate blr_spad_cover_rate u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .dropped_r (dropped_r),
    .clear_last(state_r == F_CLEAR && clr_addr_r == BANK_ADDR_W'(BANK_WORDS - 1))
);

bind blr_spad_detect_peak blr_spad_cover_peak #(
    .SPAN_W(SPAN_W)
) u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .peak        (peak),
    .judge       (judge),
    .run_len_r   (run_len_r),
    .c_valid_r   (c_valid_r),
    .interior    (interior),
    .p_valid_r   (p_valid_r),
    .same_stretch(same_stretch)
);
