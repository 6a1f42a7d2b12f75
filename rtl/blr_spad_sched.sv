// SPAD shot scheduler

module blr_spad_sched
  import blr_spad_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register unit
    input logic i_run,
    input logic i_pend_valid,
    input spad_cfg_t i_pend_cfg,
    input spad_step_t [MAX_STEPS-1:0] i_pend_steps,
    output logic o_pend_take,

    // Bank sets
    input logic [NUM_SETS-1:0] i_set_free,
    output logic o_set_claim,
    output logic [SET_W-1:0] o_set_claim_idx,

    // Frame record
    output logic o_frame_start,
    output spad_frame_t o_frame,

    // Shot command
    output logic o_shot,
    output logic [TAG_W-1:0] o_shot_tag,
    output logic [CODE_W-1:0] o_gate_delay,
    output logic [RANGE_W-1:0] o_range_end,

    // Shots and windows toward the ingest
    output logic o_shot_fire,
    output spad_shot_t o_shot_info,
    output logic o_win_end,

    // Waits and idle
    output logic o_wait_cycle,
    output logic o_ev_wait,
    output logic o_idle
);

  // Result of a search for the first live step entry
  typedef struct packed {
    logic                  found;
    logic [STEP_IDX_W-1:0] index;
    logic [CODE_W-1:0]     delay;
  } pick_t;

  // Entries below STEPS with shots
  function automatic logic [MAX_STEPS-1:0] live_entries(input spad_step_t [MAX_STEPS-1:0] steps,
                                                        input logic [STEPS_W-1:0] count);
    for (int i = 0; i < MAX_STEPS; i++) begin
      live_entries[i] = (STEPS_W'(i) < count) && (steps[i].shots != '0);
    end
  endfunction

  // Pick the lowest marked entry by a tree of pairwise choices
  function automatic pick_t first_entry(input logic [MAX_STEPS-1:0] mark,
                                        input spad_step_t [MAX_STEPS-1:0] steps);
    pick_t [MAX_STEPS-1:0] level;
    for (int i = 0; i < MAX_STEPS; i++) begin
      level[i].found = mark[i];
      level[i].index = STEP_IDX_W'(i);
      level[i].delay = steps[i].delay;
    end
    for (int width = MAX_STEPS / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i].found ? level[2*i] : level[2*i+1];
      end
    end
    first_entry = level[0];
  endfunction

  // Active copy
  // The step table is data and is not reset. Every read of it is qualified by the live mask,
  // which is empty until the first boundary loads a checked copy.
  spad_cfg_t cfg_r;
  spad_step_t [MAX_STEPS-1:0] steps_r;
  logic [MAX_STEPS-1:0] live_r;

  // Step walk, looked up ahead of the next strobe
  logic [STEP_IDX_W-1:0] entry_r, entry_nxt;
  logic [SHOTS_W-1:0] issued_r, issued_nxt;
  logic [SHOTS_W-1:0] entry_shots_r;
  logic entry_done_r;
  logic [MAX_STEPS-1:0] later_live;
  pick_t first_r;
  pick_t next_r;
  logic [SHOTS_W-1:0] frame_left_r, frame_left_nxt;

  // Shot timer
  logic active_r, active_nxt;
  logic [PERIOD_W-1:0] left_r, left_nxt;
  logic tick_r;
  logic [TAG_W-1:0] shots_r;

  // Frame boundaries and waits
  logic start_r, start_nxt;
  logic start_fresh_r;
  logic [SET_W-1:0] claim_idx_r, claim_idx_nxt;
  logic waiting_r;
  logic [EVENT_CNT_W-1:0] wait_count_r, wait_count_nxt;
  logic [FRAME_NUM_W-1:0] frame_num_r;
  logic idle_now;
  logic due_last;
  logic wait_fail;

  // Boundary values, from the pending copy when one waits
  logic [MAX_STEPS-1:0] pend_live;
  pick_t pend_first;
  spad_cfg_t next_cfg;
  pick_t next_first;

  // Shot outputs
  logic shot_r, shot_nxt;
  spad_shot_t info_r, info_nxt;
  logic win_end_r;
  logic wait_first_r;
  logic wait_cycle_r;
  logic ev_wait_r;

  // Find the first live entry of the pending copy
  // This is the one search that cannot be done ahead, because the pending copy may change in the
  // cycle before the boundary.
  always_comb begin
    pend_live  = live_entries(i_pend_steps, i_pend_cfg.steps);
    pend_first = first_entry(pend_live, i_pend_steps);
    next_cfg   = i_pend_valid ? i_pend_cfg : cfg_r;
    next_first = i_pend_valid ? pend_first : first_r;
  end

  // Look up the walk of the active copy
  always_comb begin
    for (int i = 0; i < MAX_STEPS; i++) begin
      later_live[i] = live_r[i] && (STEP_IDX_W'(i) > entry_r);
    end
  end

  always_ff @(posedge i_clk) begin
    live_r <= live_entries(steps_r, cfg_r.steps);
    first_r <= first_entry(live_r, steps_r);
    next_r <= first_entry(later_live, steps_r);
    entry_shots_r <= steps_r[entry_r].shots;
    entry_done_r <= issued_r == entry_shots_r;
  end

  // Decide the boundary one cycle ahead
  always_comb begin
    idle_now = !active_r && !waiting_r && !start_r && !win_end_r;
    due_last = active_r && (left_r == PERIOD_W'(1)) && info_r.last;
    start_nxt = (due_last || waiting_r || idle_now) && i_run && (|i_set_free);
    wait_fail = (due_last || waiting_r) && i_run && !(|i_set_free);

    claim_idx_nxt = '0;
    for (int s = NUM_SETS - 1; s >= 0; s--) begin
      if (i_set_free[s]) begin
        claim_idx_nxt = SET_W'(s);
      end
    end

    if (wait_fail) begin
      wait_count_nxt = (&wait_count_r) ? wait_count_r : wait_count_r + EVENT_CNT_W'(1);
    end else if (waiting_r) begin
      wait_count_nxt = wait_count_r;
    end else begin
      wait_count_nxt = '0;
    end
  end

  // Strobe, walk the steps and close windows
  always_comb begin
    shot_nxt = 1'b0;
    info_nxt = info_r;
    active_nxt = active_r;
    left_nxt = left_r;
    entry_nxt = entry_r;
    issued_nxt = issued_r;
    frame_left_nxt = frame_left_r;

    if (start_r) begin
      // Start a frame with the first live entry
      shot_nxt = 1'b1;
      info_nxt.tag = shots_r;
      info_nxt.delay = next_first.delay;
      info_nxt.range_end = next_cfg.range_end;
      info_nxt.bin_shift = next_cfg.bin_shift;
      info_nxt.first = 1'b1;
      info_nxt.last = next_cfg.total_shots == SHOTS_W'(1);
      active_nxt = 1'b1;
      left_nxt = next_cfg.shot_period - PERIOD_W'(1);
      entry_nxt = next_first.index;
      issued_nxt = SHOTS_W'(1);
      frame_left_nxt = next_cfg.total_shots - SHOTS_W'(1);
    end else if (tick_r && !info_r.last) begin
      // Issue the next shot, moving on when the entry is used up
      shot_nxt = 1'b1;
      info_nxt.tag = shots_r;
      info_nxt.first = 1'b0;
      info_nxt.last = frame_left_r == SHOTS_W'(1);
      left_nxt = cfg_r.shot_period - PERIOD_W'(1);
      frame_left_nxt = frame_left_r - SHOTS_W'(1);
      if (entry_done_r) begin
        info_nxt.delay = next_r.delay;
        entry_nxt = next_r.index;
        issued_nxt = SHOTS_W'(1);
      end else begin
        issued_nxt = issued_r + SHOTS_W'(1);
      end
    end else if (tick_r) begin
      // Stop after the last shot's window
      active_nxt = 1'b0;
    end else if (active_r) begin
      left_nxt = left_r - PERIOD_W'(1);
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      left_r <= '0;
      tick_r <= 1'b0;
      shots_r <= '0;
      start_r <= 1'b0;
      start_fresh_r <= 1'b0;
      claim_idx_r <= '0;
      waiting_r <= 1'b0;
      wait_count_r <= '0;
      frame_num_r <= '0;
      entry_r <= '0;
      issued_r <= '0;
      frame_left_r <= '0;
      shot_r <= 1'b0;
      info_r <= '0;
      win_end_r <= 1'b0;
      wait_first_r <= 1'b0;
      wait_cycle_r <= 1'b0;
      ev_wait_r <= 1'b0;
      cfg_r <= '0;
    end else begin
      active_r <= active_nxt;
      left_r <= left_nxt;
      tick_r <= active_r && (left_r == PERIOD_W'(1));
      start_r <= start_nxt;
      start_fresh_r <= start_nxt && idle_now;
      claim_idx_r <= claim_idx_nxt;
      waiting_r <= wait_fail;
      wait_count_r <= wait_count_nxt;
      entry_r <= entry_nxt;
      issued_r <= issued_nxt;
      frame_left_r <= frame_left_nxt;
      shot_r <= shot_nxt;
      info_r <= info_nxt;
      win_end_r <= tick_r;
      // Pulse the waits in the cycles of the held strobe, two after each failed decision
      wait_first_r <= wait_fail && !waiting_r;
      wait_cycle_r <= waiting_r;
      ev_wait_r <= wait_first_r;
      if (shot_nxt) begin
        shots_r <= shots_r + TAG_W'(1);
      end
      if (start_r) begin
        frame_num_r <= frame_num_r + FRAME_NUM_W'(1);
      end
      if (start_r && i_pend_valid) begin
        cfg_r <= i_pend_cfg;
      end
    end
  end

  // Load the step table at the boundary
  always_ff @(posedge i_clk) begin
    if (start_r && i_pend_valid) begin
      steps_r <= i_pend_steps;
    end
  end

  // Boundary outputs
  always_comb begin
    o_frame = '0;
    o_frame.frame_num = frame_num_r;
    o_frame.set = claim_idx_r;
    o_frame.cfg = next_cfg;
    o_frame.wait_cycles = wait_count_r;
  end

  assign o_pend_take = start_r && i_pend_valid;
  assign o_set_claim = start_r;
  assign o_set_claim_idx = claim_idx_r;
  assign o_frame_start = start_r;

  // Shot outputs
  assign o_shot = shot_r;
  assign o_shot_tag = info_r.tag;
  assign o_gate_delay = info_r.delay;
  assign o_range_end = info_r.range_end;
  assign o_shot_fire = shot_r;
  assign o_shot_info = info_r;
  assign o_win_end = win_end_r;
  assign o_wait_cycle = wait_cycle_r;
  assign o_ev_wait = ev_wait_r;
  assign o_idle = idle_now;

  // Assertions
`ifndef SYNTHESIS
  logic [PERIOD_W:0] check_since_r;
  logic [PERIOD_W-1:0] check_period_r;
  logic check_window_r;
  logic check_started_r;
  logic [SHOTS_W:0] check_shots_r;
  logic check_last_r;
  logic check_due;
  logic check_held_r;
  logic check_held_q_r;
  logic check_held_qq_r;
  logic past_rst_n_r;

  // Skip the first cycle after a reset in the properties that look one cycle back, because $past
  // there still reads the cycle before the reset. The disable condition sees current values, in
  // which the register already holds this cycle's reset, so it is read through $sampled.
  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
  end

  // Follow the strobes, the open window and the shots of the frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_since_r   <= '0;
      check_period_r  <= '0;
      check_window_r  <= 1'b0;
      check_started_r <= 1'b0;
      check_shots_r   <= '0;
      check_last_r    <= 1'b0;
    end else begin
      if (o_shot) begin
        check_last_r    <= o_shot_info.last;
        check_since_r   <= (PERIOD_W + 1)'(1);
        check_period_r  <= cfg_r.shot_period;
        check_window_r  <= 1'b1;
        check_started_r <= 1'b1;
        check_shots_r   <= o_shot_info.first ? (SHOTS_W + 1)'(1) : check_shots_r + 1'b1;
      end else begin
        if (!(&check_since_r)) begin
          check_since_r <= check_since_r + 1'b1;
        end
        if (o_win_end) begin
          check_window_r <= 1'b0;
        end
      end
    end
  end

  // Find the boundary that is due before a frame's last window closes, and each one held for a set
  assign check_due = check_window_r && check_last_r
      && (check_since_r == (PERIOD_W + 1)'(check_period_r) - (PERIOD_W + 1)'(2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_held_r    <= 1'b0;
      check_held_q_r  <= 1'b0;
      check_held_qq_r <= 1'b0;
    end else begin
      check_held_r    <= (check_due || check_held_r) && i_run && !(|i_set_free);
      check_held_q_r  <= check_held_r;
      check_held_qq_r <= check_held_q_r;
    end
  end

  // Windows tile time: no overlap, no gap inside a frame, and a frame only after the last window
  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_window_r |-> (check_since_r <= (PERIOD_W + 1)'(check_period_r)));

  a_windows_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shot |-> !check_window_r || o_win_end)
  else $error("blr_spad_sched: strobe inside an open window");

  a_windows_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_win_end && !check_last_r |-> o_shot && !o_shot_info.first)
  else $error("blr_spad_sched: gap between two windows of a frame");

  a_shot_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot && !o_shot_info.first |-> o_win_end);

  a_frame_after_last_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot && o_shot_info.first |-> !check_window_r || check_last_r)
  else $error("blr_spad_sched: frame started inside the previous frame");

  a_frame_shot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot && !o_shot_info.last |=> check_shots_r < (SHOTS_W + 1)'(cfg_r.total_shots));

  // A boundary comes in the cycle after a set is free once it is due or held, and never otherwise
  a_boundary_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (check_due || check_held_r || o_idle) && i_run && (|i_set_free) |=> o_frame_start)
  else $error("blr_spad_sched: boundary late with a free set");

  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  a_boundary_only_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
    o_frame_start |-> $past((check_due || check_held_r || o_idle) && i_run && (|i_set_free)))
  else $error("blr_spad_sched: boundary that was not due");
  // verilog_format: on

  a_wait_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wait_cycle == check_held_q_r) && (o_ev_wait == (check_held_q_r && !check_held_qq_r)))
  else $error("blr_spad_sched: held cycles misreported");

  a_claim_free_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_set_claim |-> i_set_free[o_set_claim_idx])
  else $error("blr_spad_sched: claimed a set that is not free");

  a_start_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_start |-> next_first.found)
  else $error("blr_spad_sched: frame without a live step entry");

  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pend_take |-> i_pend_valid);

  a_fresh_start_has_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_fresh_r |-> i_pend_valid)
  else $error("blr_spad_sched: frame from idle without a checked copy");

  a_first_strobe_follows_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_start |=> o_shot && o_shot_info.first);

  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  a_first_only_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
    o_shot && o_shot_info.first |-> $past(o_frame_start));
  // verilog_format: on

  a_shots_period_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot && check_started_r |-> check_since_r >= (PERIOD_W + 1)'(check_period_r))
  else $error("blr_spad_sched: strobe too early");

  a_shots_of_frame_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot && !o_shot_info.first |-> check_since_r == (PERIOD_W + 1)'(check_period_r));

  a_window_end_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_win_end |-> check_window_r && check_since_r == (PERIOD_W + 1)'(check_period_r));

  a_window_end_not_missed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_window_r && check_since_r == (PERIOD_W + 1)'(check_period_r) |-> o_win_end);

  a_frame_has_all_shots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot && o_shot_info.last |=> check_shots_r == (SHOTS_W + 1)'(cfg_r.total_shots))
  else $error("blr_spad_sched: frame length differs from its shot count");

  a_walk_ends_with_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot |-> ##3 (entry_done_r && !next_r.found) == o_shot_info.last)
  else $error("blr_spad_sched: step table and shot count disagree");

  a_walk_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot |-> ##1 live_r[entry_r] && steps_r[entry_r].delay == o_gate_delay);

  a_delay_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot |-> RANGE_W'(o_gate_delay) < o_range_end);

  a_period_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot |-> cfg_r.shot_period >= PERIOD_W'(PERIOD_MIN));

  a_wait_event_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_wait |-> o_wait_cycle);

  a_no_strobe_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wait_cycle |-> !o_shot);

  a_one_frame_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_start |-> !o_shot);
`endif

endmodule
