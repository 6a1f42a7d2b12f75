// SPAD shot scheduler proof harness

module blr_spad_sched_formal
  import blr_spad_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_run,
    input logic i_pend_valid,
    input spad_cfg_t i_pend_cfg,
    input spad_step_t [MAX_STEPS-1:0] i_pend_steps,
    input logic [NUM_SETS-1:0] i_set_free
);

  logic pend_take;
  logic set_claim;
  logic [SET_W-1:0] set_claim_idx;
  logic frame_start;
  spad_frame_t frame;
  logic shot;
  logic [TAG_W-1:0] shot_tag;
  logic [CODE_W-1:0] gate_delay;
  logic [RANGE_W-1:0] range_end;
  logic shot_fire;
  spad_shot_t shot_info;
  logic win_end;
  logic wait_cycle;
  logic ev_wait;
  logic idle;

  blr_spad_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (i_run),
      .i_pend_valid   (i_pend_valid),
      .i_pend_cfg     (i_pend_cfg),
      .i_pend_steps   (i_pend_steps),
      .o_pend_take    (pend_take),
      .i_set_free     (i_set_free),
      .o_set_claim    (set_claim),
      .o_set_claim_idx(set_claim_idx),
      .o_frame_start  (frame_start),
      .o_frame        (frame),
      .o_shot         (shot),
      .o_shot_tag     (shot_tag),
      .o_gate_delay   (gate_delay),
      .o_range_end    (range_end),
      .o_shot_fire    (shot_fire),
      .o_shot_info    (shot_info),
      .o_win_end      (win_end),
      .o_wait_cycle   (wait_cycle),
      .o_ev_wait      (ev_wait),
      .o_idle         (idle)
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

  // Last cycle's inputs and claim
  logic run_q_r;
  logic pend_held_r;
  logic [NUM_SETS-1:0] free_kept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_q_r     <= 1'b0;
      pend_held_r <= 1'b0;
      free_kept_r <= '0;
    end else begin
      run_q_r     <= i_run;
      pend_held_r <= i_pend_valid && !pend_take;
      for (int set = 0; set < NUM_SETS; set++) begin
        free_kept_r[set] <= i_set_free[set] && !(set_claim && (set_claim_idx == SET_W'(set)));
      end
    end
  end

  // Register unit: a checked pending copy, held until taken, and runs that start from idle
  always_comb begin
    if (i_rst_n) begin
      if (i_pend_valid) begin
        assume (i_pend_cfg.shot_period >= PERIOD_W'(PERIOD_MIN));
        assume (i_pend_cfg.total_shots != '0);
      end
      if (pend_held_r) begin
        assume (i_pend_valid);
      end
      if (i_run && !run_q_r) begin
        assume (idle && i_pend_valid);
      end
    end
  end

  // Histogram unit: a free set stays free until it is claimed
  always_comb begin
    if (i_rst_n) begin
      assume ((free_kept_r & ~i_set_free) == '0);
    end
  end

  // Windows as the ports show them: open from the cycle after a strobe to its last cycle
  logic window_r;
  logic [PERIOD_W-1:0] since_r;
  logic [PERIOD_W-1:0] period_r;
  logic last_r;
  logic [PERIOD_W-1:0] frame_period_r;
  logic [SHOTS_W-1:0] frame_shots_r;
  logic [SHOTS_W-1:0] shot_count_r;
  logic [SHOTS_W-1:0] shot_count;
  logic window_last;

  assign window_last = window_r && (since_r == period_r);
  assign shot_count = shot_info.first ? SHOTS_W'(1) : shot_count_r + SHOTS_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r       <= 1'b0;
      since_r        <= '0;
      period_r       <= '0;
      last_r         <= 1'b0;
      frame_period_r <= '0;
      frame_shots_r  <= '0;
      shot_count_r   <= '0;
    end else begin
      if (frame_start) begin
        frame_period_r <= frame.cfg.shot_period;
        frame_shots_r  <= frame.cfg.total_shots;
      end
      if (shot) begin
        window_r     <= 1'b1;
        since_r      <= PERIOD_W'(1);
        period_r     <= frame_period_r;
        last_r       <= shot_info.last;
        shot_count_r <= shot_count;
      end else if (window_last) begin
        window_r <= 1'b0;
      end else if (window_r) begin
        since_r <= since_r + PERIOD_W'(1);
      end
    end
  end

  // Boundary decisions: the one due before a frame's last window closes, and each held one
  logic decide_due;
  logic held_r;
  logic held_q_r;
  logic held_qq_r;
  logic decide_start_r;

  assign decide_due = window_r && last_r && (since_r == period_r - PERIOD_W'(2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= 1'b0;
      held_q_r     <= 1'b0;
      held_qq_r    <= 1'b0;
      decide_start_r <= 1'b0;
    end else begin
      held_r       <= (decide_due || held_r) && i_run && !(|i_set_free);
      held_q_r     <= held_r;
      held_qq_r    <= held_q_r;
      decide_start_r <= (decide_due || held_r || idle) && i_run && (|i_set_free);
    end
  end

  // Every window lasts exactly SHOT_PERIOD cycles and ends at the window end pulse
  f_win_end :
  assert property (@(posedge i_clk) !i_rst_n || (win_end == window_last));

  f_window_length :
  assert property (@(posedge i_clk) !i_rst_n || !window_r
      || ((since_r <= period_r) && (since_r != '0) && (period_r >= PERIOD_W'(PERIOD_MIN))));

  // Windows never overlap: a strobe comes only while no window is open or in a window's last cycle
  f_no_overlap :
  assert property (@(posedge i_clk) !i_rst_n || !shot || !window_r || window_last);

  // Windows of a frame leave no gap: the next strobe of the frame comes in the last cycle
  f_no_gap :
  assert property (@(posedge i_clk) !i_rst_n || !window_last || last_r
      || (shot && !shot_info.first));

  f_continue_frame :
  assert property (@(posedge i_clk) !i_rst_n || !shot || shot_info.first || window_last);

  // A frame begins only after the previous frame's last window, and has exactly S windows
  f_first_after_last :
  assert property (@(posedge i_clk) !i_rst_n || !shot || !shot_info.first || !window_r || last_r);

  f_frame_shots :
  assert property (@(posedge i_clk) !i_rst_n || !shot
      || ((shot_count <= frame_shots_r) && (shot_info.last == (shot_count == frame_shots_r))));

  // Boundaries: back to back when a set is free, in the cycle after a set is free while held, and
  // never otherwise
  f_boundary_bound :
  assert property (@(posedge i_clk) !i_rst_n || (frame_start == decide_start_r));

  f_wait_cycles :
  assert property (@(posedge i_clk) !i_rst_n || ((wait_cycle == held_q_r)
      && (ev_wait == (held_q_r && !held_qq_r))));

  // Claims name a free set, with the frame start
  f_claim_free :
  assert property (@(posedge i_clk) !i_rst_n || ((set_claim == frame_start)
      && (!set_claim || i_set_free[set_claim_idx])));

  // Invariants that tie the scheduler's timer and walk to the windows, for the induction
  logic window_mid;
  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (frame_start) begin
      started_r <= 1'b1;
    end
  end

  h_checked :
  assert property (@(posedge i_clk) !i_rst_n || (started_r
      ? ((u_sched.cfg_r.shot_period >= PERIOD_W'(PERIOD_MIN)) && (u_sched.cfg_r.total_shots != '0))
      : (!window_r && !u_sched.active_r && (!run_q_r || pend_held_r))));

  assign window_mid = window_r && (since_r < period_r);

  h_config :
  assert property (@(posedge i_clk) !i_rst_n || ((frame_period_r == u_sched.cfg_r.shot_period)
      && (frame_shots_r == u_sched.cfg_r.total_shots)));

  h_window_mid :
  assert property (@(posedge i_clk) !i_rst_n || !window_mid || (u_sched.active_r
      && (u_sched.left_r == (period_r - since_r - PERIOD_W'(1)))
      && (u_sched.tick_r == (since_r == period_r - PERIOD_W'(1))) && !u_sched.win_end_r
      && !u_sched.shot_r && (period_r == frame_period_r) && (last_r == u_sched.info_r.last)
      && ((shot_count_r + u_sched.frame_left_r) == frame_shots_r)
      && (shot_count_r <= frame_shots_r) && (shot_count_r != '0)
      && (last_r == (u_sched.frame_left_r == '0))));

  h_window_last :
  assert property (@(posedge i_clk) !i_rst_n || !window_last || (u_sched.win_end_r
      && !u_sched.tick_r && (u_sched.active_r == u_sched.shot_r)
      && (!u_sched.shot_r || ((shot_info.first == last_r)
      && (u_sched.left_r == (frame_period_r - PERIOD_W'(1))))) && (shot_count_r != '0)
));

  h_no_window :
  assert property (@(posedge i_clk) !i_rst_n || window_r || (!u_sched.tick_r
      && !u_sched.win_end_r && (u_sched.active_r == u_sched.shot_r)
      && (!u_sched.shot_r || (shot_info.first
      && (u_sched.left_r == (frame_period_r - PERIOD_W'(1)))))));

  h_shot_count :
  assert property (@(posedge i_clk) !i_rst_n || !shot
      || (((shot_count + u_sched.frame_left_r) == frame_shots_r)
      && (shot_info.last == (u_sched.frame_left_r == '0)) && (frame_shots_r != '0)
      && (frame_period_r >= PERIOD_W'(PERIOD_MIN))));

  h_boundary :
  assert property (@(posedge i_clk) !i_rst_n || ((u_sched.start_r == decide_start_r)
      && (u_sched.waiting_r == held_r) && (u_sched.wait_cycle_r == held_q_r)
      && (u_sched.wait_first_r == (held_r && !held_q_r))
      && (u_sched.ev_wait_r == (held_q_r && !held_qq_r))));

  h_start :
  assert property (@(posedge i_clk) !i_rst_n || !u_sched.start_r || (!u_sched.shot_r
      && (!window_r || (last_r && (since_r >= period_r - PERIOD_W'(1))))));

  h_wait :
  assert property (@(posedge i_clk) !i_rst_n || !held_r || (!u_sched.shot_r
      && !u_sched.start_r && (!window_r || (last_r && (since_r >= period_r - PERIOD_W'(1))))));

endmodule
