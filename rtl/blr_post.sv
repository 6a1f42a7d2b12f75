// Post-processing

module blr_post
  import blr_pkg::*;
  import blr_post_pkg::*;
#(
    parameter int BLR_ECHO  = 1,
    parameter int BLR_RCORR = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_frame_fire,
    // Only the post-processing fields of the frame are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  blr_frame_t       i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_frame_drop,
    output logic             o_ready,
    input  logic       [2:0] i_lag_valid,
    input  blr_lag_t   [2:0] i_lag,
    output logic       [2:0] o_lag_ready,
    output logic             o_prof_valid,
    output blr_prof_t        o_prof,
    input  logic             i_prof_ready,
    output logic             o_hdr_valid,
    output blr_hdr_t         o_hdr,
    input  logic             i_hdr_ready,
    output logic             o_idle
);

  localparam int SLOTS = 2;
  localparam int STAGES = 3;
  localparam int STAGE_WIN = 0;
  localparam int STAGE_FULL = 1;
  localparam int STAGE_OUT = 2;

  // Frame slots
  logic [SLOTS-1:0] slot_valid_r, slot_valid_nxt;
  logic [SLOTS-1:0][STAGES-1:0] slot_done_r, slot_done_nxt;
  logic [M_W-1:0] slot_m_r[SLOTS];
  logic slot_diag_r[SLOTS];
  logic [ECHO_K_W-1:0] slot_echo_k_r[SLOTS];
  logic [LAG_W-1:0] slot_bg_lo_r[SLOTS];
  logic [LAG_W-1:0] slot_bg_hi_r[SLOTS];
  logic [WIN_W-1:0] slot_win_len_r[SLOTS];
  logic wr_ptr_r, wr_ptr_nxt;
  logic free_ptr_r, free_ptr_nxt;
  logic [STAGES-1:0] stage_ptr_r, stage_ptr_nxt;
  logic [STAGES-1:0] stage_avail;
  logic [STAGES-1:0] stage_diag;
  logic [STAGES-1:0] stage_done;
  logic frame_take;

  // Stage handshakes
  logic win_done, full_done, out_done;
  logic win_frame_valid;
  logic full_frame_valid;
  logic out_slot_free;
  logic win_idle, full_idle, out_idle;

  // Mean divider
  logic mean_start;
  logic mean_negative;
  logic [DIVIDEND_W-1:0] mean_dividend;
  logic [WIN_W-1:0] mean_divisor;
  logic mean_idle;
  logic mean_valid;
  logic mean_take;
  logic signed [DIVIDEND_W:0] mean_quotient;

  // Noise divider
  logic noise_start;
  logic [DIVIDEND_W-1:0] noise_dividend;
  logic [WIN_W-1:0] noise_divisor;
  logic noise_idle;
  logic noise_valid;
  logic noise_take;
  logic signed [DIVIDEND_W:0] noise_quotient;

  // Per-beam results between the full and output passes
  logic res_valid;
  logic res_take;
  blr_post_res_t res;

  // Take a frame into the next free slot
  assign o_ready = !slot_valid_r[wr_ptr_r];
  assign frame_take = i_frame_fire && !i_frame_drop;

  always_ff @(posedge i_clk) begin
    if (frame_take) begin
      slot_m_r[wr_ptr_r] <= i_frame.fc.cfg.m;
      slot_diag_r[wr_ptr_r] <= i_frame.fc.cfg.diag;
      slot_echo_k_r[wr_ptr_r] <= i_frame.fc.cfg.echo_k;
      slot_bg_lo_r[wr_ptr_r] <= i_frame.fc.cfg.bg_lo;
      slot_bg_hi_r[wr_ptr_r] <= i_frame.fc.cfg.bg_hi;
      slot_win_len_r[wr_ptr_r] <= i_frame.fc.drv.win_len;
    end
  end

  // Find each stage's frame
  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_avail[stage] = slot_valid_r[stage_ptr_r[stage]]
          && !slot_done_r[stage_ptr_r[stage]][stage];
      stage_diag[stage] = slot_diag_r[stage_ptr_r[stage]];
    end
  end

  // Skip the window and full passes of a diagnostic frame
  assign win_frame_valid = stage_avail[STAGE_WIN] && !stage_diag[STAGE_WIN];
  assign full_frame_valid = stage_avail[STAGE_FULL] && !stage_diag[STAGE_FULL];

  assign stage_done[STAGE_WIN] = win_done || (stage_avail[STAGE_WIN] && stage_diag[STAGE_WIN]);
  assign stage_done[STAGE_FULL] = full_done || (stage_avail[STAGE_FULL] && stage_diag[STAGE_FULL]);
  assign stage_done[STAGE_OUT] = out_done;

  always_comb begin
    slot_valid_nxt = slot_valid_r;
    slot_done_nxt = slot_done_r;
    wr_ptr_nxt = wr_ptr_r;
    free_ptr_nxt = free_ptr_r;
    stage_ptr_nxt = stage_ptr_r;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage_done[stage]) begin
        slot_done_nxt[stage_ptr_r[stage]][stage] = 1'b1;
        stage_ptr_nxt[stage] = !stage_ptr_r[stage];
      end
    end
    if (out_slot_free) begin
      slot_valid_nxt[free_ptr_r] = 1'b0;
      slot_done_nxt[free_ptr_r] = '0;
      free_ptr_nxt = !free_ptr_r;
    end
    if (frame_take) begin
      slot_valid_nxt[wr_ptr_r] = 1'b1;
      wr_ptr_nxt = !wr_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_done_r <= '0;
      wr_ptr_r <= 1'b0;
      free_ptr_r <= 1'b0;
      stage_ptr_r <= '0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
      slot_done_r <= slot_done_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      free_ptr_r <= free_ptr_nxt;
      stage_ptr_r <= stage_ptr_nxt;
    end
  end

  // Window pass
  blr_post_window u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_frame_valid(win_frame_valid),
      .i_win_len(slot_win_len_r[stage_ptr_r[STAGE_WIN]]),
      .o_frame_done(win_done),
      .i_lag_valid(i_lag_valid[STAGE_WIN]),
      .i_lag(i_lag[STAGE_WIN]),
      .o_lag_ready(o_lag_ready[STAGE_WIN]),
      .i_div_idle(mean_idle),
      .o_div_start(mean_start),
      .o_div_negative(mean_negative),
      .o_div_dividend(mean_dividend),
      .o_div_divisor(mean_divisor),
      .o_idle(win_idle)
  );

  blr_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (WIN_W)
  ) u_mean_div (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(mean_start),
      .i_negative(mean_negative),
      .i_dividend(mean_dividend),
      .i_divisor(mean_divisor),
      .o_idle(mean_idle),
      .o_valid(mean_valid),
      .i_take(mean_take),
      .o_quotient(mean_quotient)
  );

  // Full pass
  blr_post_full #(
      .BLR_RCORR(BLR_RCORR)
  ) u_full (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_frame_valid(full_frame_valid),
      .i_bg_lo(slot_bg_lo_r[stage_ptr_r[STAGE_FULL]]),
      .i_bg_hi(slot_bg_hi_r[stage_ptr_r[STAGE_FULL]]),
      .i_win_len(slot_win_len_r[stage_ptr_r[STAGE_FULL]]),
      .o_frame_done(full_done),
      .i_lag_valid(i_lag_valid[STAGE_FULL]),
      .i_lag(i_lag[STAGE_FULL]),
      .o_lag_ready(o_lag_ready[STAGE_FULL]),
      .i_mean_valid(mean_valid),
      .i_mean_q(mean_quotient[MEAN_Q_W-1:0]),
      .o_mean_take(mean_take),
      .i_noise_idle(noise_idle),
      .o_noise_start(noise_start),
      .o_noise_dividend(noise_dividend),
      .o_noise_divisor(noise_divisor),
      .o_res_valid(res_valid),
      .o_res(res),
      .i_res_take(res_take),
      .o_idle(full_idle)
  );

  blr_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (WIN_W)
  ) u_noise_div (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(noise_start),
      .i_negative(1'b0),
      .i_dividend(noise_dividend),
      .i_divisor(noise_divisor),
      .o_idle(noise_idle),
      .o_valid(noise_valid),
      .i_take(noise_take),
      .o_quotient(noise_quotient)
  );

  // Output pass
  blr_post_out #(
      .BLR_ECHO (BLR_ECHO),
      .BLR_RCORR(BLR_RCORR)
  ) u_out (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_frame_valid(stage_avail[STAGE_OUT]),
      .i_diag(stage_diag[STAGE_OUT]),
      .i_m(slot_m_r[stage_ptr_r[STAGE_OUT]]),
      .i_echo_k(slot_echo_k_r[stage_ptr_r[STAGE_OUT]]),
      .o_stage_done(out_done),
      .o_slot_free(out_slot_free),
      .i_lag_valid(i_lag_valid[STAGE_OUT]),
      .i_lag(i_lag[STAGE_OUT]),
      .o_lag_ready(o_lag_ready[STAGE_OUT]),
      .i_res_valid(res_valid),
      .i_res(res),
      .o_res_take(res_take),
      .i_noise_valid(noise_valid),
      .i_noise_q(noise_quotient[NOISE_Q_W-1:0]),
      .o_noise_take(noise_take),
      .o_prof_valid(o_prof_valid),
      .o_prof(o_prof),
      .i_prof_ready(i_prof_ready),
      .o_hdr_valid(o_hdr_valid),
      .o_hdr(o_hdr),
      .i_hdr_ready(i_hdr_ready),
      .o_idle(out_idle)
  );

  assign o_idle = (slot_valid_r == '0);

  // Assertions
  a_fire_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_fire |-> o_ready);
  a_idle_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> win_idle && full_idle && out_idle);
  a_idle_dividers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> mean_idle && noise_idle);
  a_mean_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mean_valid |-> mean_quotient[DIVIDEND_W:MEAN_Q_W-1] == '0
                   || mean_quotient[DIVIDEND_W:MEAN_Q_W-1] == '1);
  a_noise_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   noise_valid |-> noise_quotient[DIVIDEND_W:NOISE_Q_W] == '0);
  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   frame_take |-> i_frame.fc.drv.win_len
                       == WIN_W'(i_frame.fc.cfg.bg_hi) - WIN_W'(i_frame.fc.cfg.bg_lo) + 1'b1);
  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_slot_free |-> slot_valid_r[free_ptr_r] && slot_done_r[free_ptr_r] == '1);

  for (genvar stream = 0; stream < STAGES; stream++) begin : g_stream_check
    a_lag_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_lag_valid[stream] && !o_lag_ready[stream]
                     |=> i_lag_valid[stream] && $stable(
        i_lag[stream]
    ));
    a_lag_framed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_lag_ready[stream] |-> slot_valid_r != '0);
  end

endmodule
