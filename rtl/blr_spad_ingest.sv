// SPAD result port

module blr_spad_ingest
  import blr_spad_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Shot result
    input logic i_res_valid,
    input logic [TAG_W-1:0] i_res_tag,
    input logic [NUM_CHANNELS-1:0] i_res_hit,
    input logic [NUM_CHANNELS-1:0][CODE_W-1:0] i_res_code,

    // Scheduler
    input logic i_frame_start,
    // The counts of a new frame are zero and are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input spad_frame_t i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_shot_fire,
    input spad_shot_t i_shot,
    input logic i_win_end,

    // Events and completed frames toward the histogram unit
    output logic o_event_valid,
    output spad_event_t o_event,
    output logic o_done_valid,
    output spad_frame_t o_done_frame,

    // Register counters
    output logic o_ev_missed,
    output logic o_ev_late,
    output logic o_ev_extra,
    output logic o_ev_stray,
    output logic [CHAN_W:0] o_ev_oog,
    output logic o_idle
);

  localparam int FIFO_DEPTH = 2;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int SPACE_W = $clog2(RMW_SPACING);
  localparam int OOG_W = CHAN_W + 1;
  localparam int SLOTS = 2;

  // Frame as the scheduler gave it, without counts
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [SET_W-1:0]       set;
    spad_cfg_t              cfg;
    logic [EVENT_CNT_W-1:0] wait_cycles;
  } frame_id_t;

  // Window of the latest shot
  typedef struct packed {
    logic               open;
    logic [TAG_W-1:0]   tag;
    logic               accepted;
    logic [CODE_W-1:0]  delay;
    logic [RANGE_W-1:0] range_end;
    logic [SHIFT_W-1:0] bin_shift;
    logic               last;
    logic [SET_W-1:0]   set;
    logic               slot;
  } window_t;

  // Event in the FIFO, only the channels that exist
  typedef struct packed {
    logic [SET_W-1:0]                   set;
    logic [BIN_W-1:0]                   exp_bin;
    logic [NUM_CHANNELS-1:0]            hit;
    logic [NUM_CHANNELS-1:0][BIN_W-1:0] bin;
  } entry_t;

  // Count the set bits by a tree of adders
  function automatic logic [OOG_W-1:0] ones(input logic [NUM_CHANNELS-1:0] bits);
    logic [MAX_CHANNELS-1:0][OOG_W-1:0] level;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      level[c] = (c < NUM_CHANNELS) ? OOG_W'(bits[c%NUM_CHANNELS]) : '0;
    end
    for (int width = MAX_CHANNELS / 2; width >= 1; width = width / 2) begin
      for (int c = 0; c < width; c++) begin
        level[c] = level[2*c] + level[2*c+1];
      end
    end
    ones = level[0];
  endfunction

  // Add with saturation
  function automatic logic [EVENT_CNT_W-1:0] add_sat(input logic [EVENT_CNT_W-1:0] count,
                                                     input logic [OOG_W-1:0] step);
    logic [EVENT_CNT_W:0] sum;
    sum = (EVENT_CNT_W + 1)'(count) + (EVENT_CNT_W + 1)'(step);
    add_sat = sum[EVENT_CNT_W] ? '1 : sum[EVENT_CNT_W-1:0];
  endfunction

  // Port registers
  logic res_valid_r;
  logic [TAG_W-1:0] res_tag_r;
  logic [NUM_CHANNELS-1:0] res_hit_r;
  logic [NUM_CHANNELS-1:0][CODE_W-1:0] res_code_r;
  logic frame_start_r;
  logic shot_fire_r;
  spad_shot_t shot_r;
  logic win_end_r;

  // Frames started, one slot per frame number parity
  frame_id_t slot_r[SLOTS];
  logic [SET_W-1:0] new_set_r;
  logic new_slot_r;
  logic new_waited_r;
  logic since_reset_r;

  // Window and classification
  window_t win_r, win_nxt;
  logic tag_match;
  logic accept;
  logic missed;
  logic [NUM_CHANNELS-1:0] outside;
  logic [NUM_CHANNELS-1:0] in_gate;
  entry_t entry;

  // Classified result
  logic cls_stray_r;
  logic cls_late_r;
  logic cls_extra_r;
  logic cls_accept_r;
  logic cls_missed_r;
  logic cls_close_r;
  logic cls_first_r;
  logic cls_fresh_r;
  logic cls_slot_r;
  logic [NUM_CHANNELS-1:0] cls_oog_r;
  entry_t cls_entry_r;

  // Counts of the frame in its windows
  logic [SHOTS_W-1:0] accepted_r, accepted_nxt;
  logic [SHOTS_W-1:0] missed_r, missed_nxt;
  logic [EVENT_CNT_W-1:0] late_r, late_nxt;
  logic [EVENT_CNT_W-1:0] extra_r, extra_nxt;
  logic [EVENT_CNT_W-1:0] pool_r, pool_nxt;
  logic [EVENT_CNT_W-1:0] pool_sum;
  logic [EVENT_CNT_W-1:0] stray_r;
  logic [OOG_W-1:0] oog_count_r;
  logic oog_close_r;
  logic [EVENT_CNT_W-1:0] oog_r, oog_sum;

  // Completed frame
  spad_counts_t done_counts_r;
  logic done_slot_r;
  logic done_pend_r;
  logic [FIFO_COUNT_W-1:0] ahead_r, ahead_nxt;
  logic done_go;

  // FIFO and spacing
  logic fifo_pop;
  entry_t fifo_data;
  logic fifo_empty;
  logic fifo_full;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [SPACE_W-1:0] space_r;
  logic event_valid_r;
  spad_event_t event_r;
  logic done_valid_r;

  // Register the port and the scheduler
  // Every input takes the same one-cycle delay, so that results and windows stay aligned.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      frame_start_r <= 1'b0;
      shot_fire_r <= 1'b0;
      win_end_r <= 1'b0;
    end else begin
      res_valid_r <= i_res_valid;
      frame_start_r <= i_frame_start;
      shot_fire_r <= i_shot_fire;
      win_end_r <= i_win_end;
    end
  end

  always_ff @(posedge i_clk) begin
    res_tag_r  <= i_res_tag;
    res_hit_r  <= i_res_hit;
    res_code_r <= i_res_code;
    shot_r     <= i_shot;
  end

  // Keep the record of every frame started
  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      slot_r[i_frame.frame_num[0]].frame_num <= i_frame.frame_num;
      slot_r[i_frame.frame_num[0]].set <= i_frame.set;
      slot_r[i_frame.frame_num[0]].cfg <= i_frame.cfg;
      slot_r[i_frame.frame_num[0]].wait_cycles <= i_frame.wait_cycles;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_set_r <= '0;
      new_slot_r <= 1'b0;
      new_waited_r <= 1'b0;
      since_reset_r <= 1'b1;
    end else begin
      if (i_frame_start) begin
        new_set_r <= i_frame.set;
        new_slot_r <= i_frame.frame_num[0];
        new_waited_r <= i_frame.wait_cycles != '0;
      end
      if (frame_start_r) begin
        since_reset_r <= 1'b0;
      end
    end
  end

  // Classify the result against the window of its cycle
  always_comb begin
    tag_match = res_tag_r == win_r.tag;
    accept = res_valid_r && win_r.open && tag_match && !win_r.accepted;
    missed = win_end_r && !win_r.accepted && !accept;

    // Check every code against the gate and bin it
    entry = '0;
    entry.set = win_r.set;
    entry.exp_bin = BIN_W'(win_r.delay >> win_r.bin_shift);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      outside[c]   = (res_code_r[c] < win_r.delay) || (RANGE_W'(res_code_r[c]) >= win_r.range_end);
      in_gate[c]   = res_hit_r[c] && !outside[c];
      entry.hit[c] = in_gate[c];
      entry.bin[c] = in_gate[c] ? BIN_W'(res_code_r[c] >> win_r.bin_shift) : '0;
    end
  end

  // Open a window at every strobe and close it at its end
  // A strobe that ends the previous window opens the next one from the following cycle, so a
  // result in the strobe cycle still meets the previous window.
  always_comb begin
    win_nxt = win_r;
    if (shot_fire_r) begin
      win_nxt.open = 1'b1;
      win_nxt.tag = shot_r.tag;
      win_nxt.accepted = 1'b0;
      win_nxt.delay = shot_r.delay;
      win_nxt.range_end = shot_r.range_end;
      win_nxt.bin_shift = shot_r.bin_shift;
      win_nxt.last = shot_r.last;
      if (shot_r.first) begin
        win_nxt.set  = new_set_r;
        win_nxt.slot = new_slot_r;
      end
    end else if (win_end_r) begin
      win_nxt.open = 1'b0;
    end else if (accept) begin
      win_nxt.accepted = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_r <= '0;
      cls_stray_r <= 1'b0;
      cls_late_r <= 1'b0;
      cls_extra_r <= 1'b0;
      cls_accept_r <= 1'b0;
      cls_missed_r <= 1'b0;
      cls_close_r <= 1'b0;
      cls_first_r <= 1'b0;
      cls_fresh_r <= 1'b0;
      cls_slot_r <= 1'b0;
      cls_oog_r <= '0;
    end else begin
      win_r <= win_nxt;
      cls_stray_r <= res_valid_r && !win_r.open;
      cls_late_r <= res_valid_r && win_r.open && !tag_match;
      cls_extra_r <= res_valid_r && win_r.open && tag_match && win_r.accepted;
      cls_accept_r <= accept;
      cls_missed_r <= missed;
      cls_close_r <= win_end_r && win_r.last;
      cls_first_r <= shot_fire_r && shot_r.first;
      // A frame from idle restarts the stray count, a frame that follows another or waited for
      // a set takes the strays since the previous frame's last window.
      cls_fresh_r <= frame_start_r && !win_r.open && !new_waited_r && !since_reset_r;
      cls_slot_r <= win_r.slot;
      cls_oog_r <= accept ? (res_hit_r & outside) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    cls_entry_r <= entry;
  end

  // Count the frame's results
  always_comb begin
    accepted_nxt = accepted_r + SHOTS_W'(cls_accept_r);
    missed_nxt = missed_r + SHOTS_W'(cls_missed_r);
    late_nxt = add_sat(late_r, OOG_W'(cls_late_r));
    extra_nxt = add_sat(extra_r, OOG_W'(cls_extra_r));
    pool_sum = add_sat(pool_r, OOG_W'(cls_stray_r));
    if (cls_fresh_r) begin
      pool_nxt = EVENT_CNT_W'(cls_stray_r);
    end else if (cls_first_r) begin
      pool_nxt = '0;
    end else begin
      pool_nxt = pool_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      missed_r <= '0;
      late_r <= '0;
      extra_r <= '0;
      pool_r <= '0;
      stray_r <= '0;
      oog_count_r <= '0;
      oog_close_r <= 1'b0;
      oog_r <= '0;
      done_counts_r <= '0;
      done_slot_r <= 1'b0;
      done_pend_r <= 1'b0;
    end else begin
      pool_r <= pool_nxt;
      if (cls_first_r) begin
        stray_r <= pool_sum;
      end

      // Hand the counts to the completed frame at its last window
      if (cls_close_r) begin
        done_counts_r.accepted <= accepted_nxt;
        done_counts_r.missed <= missed_nxt;
        done_counts_r.late <= late_nxt;
        done_counts_r.extra <= extra_nxt;
        done_counts_r.stray <= stray_r;
        done_slot_r <= cls_slot_r;
        accepted_r <= '0;
        missed_r <= '0;
        late_r <= '0;
        extra_r <= '0;
      end else begin
        accepted_r <= accepted_nxt;
        missed_r <= missed_nxt;
        late_r <= late_nxt;
        extra_r <= extra_nxt;
      end

      // Count out-of-gate codes one stage later
      oog_count_r <= ones(cls_oog_r);
      oog_close_r <= cls_close_r;
      if (oog_close_r) begin
        done_counts_r.out_of_gate <= oog_sum;
        oog_r <= '0;
      end else begin
        oog_r <= oog_sum;
      end

      if (oog_close_r) begin
        done_pend_r <= 1'b1;
      end else if (done_go) begin
        done_pend_r <= 1'b0;
      end
    end
  end

  assign oog_sum = add_sat(oog_r, oog_count_r);

  // Space the events
  blr_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(cls_accept_r),
      .i_push_data(cls_entry_r),
      .i_pop(fifo_pop),
      .o_pop_data(fifo_data),
      .o_empty(fifo_empty),
      .o_full(fifo_full),
      .o_count(fifo_count)
  );

  // Let the completed frame out once its own events have left, ahead of the next frame's
  always_comb begin
    done_go  = done_pend_r && (ahead_r == '0);
    fifo_pop = !fifo_empty && (space_r == '0) && !done_go;
    if (cls_close_r) begin
      ahead_nxt = fifo_count + FIFO_COUNT_W'(cls_accept_r) - FIFO_COUNT_W'(fifo_pop);
    end else if (fifo_pop && (ahead_r != '0)) begin
      ahead_nxt = ahead_r - FIFO_COUNT_W'(1);
    end else begin
      ahead_nxt = ahead_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
      space_r <= '0;
      event_valid_r <= 1'b0;
      done_valid_r <= 1'b0;
    end else begin
      ahead_r <= ahead_nxt;
      if (fifo_pop) begin
        space_r <= SPACE_W'(RMW_SPACING - 1);
      end else if (space_r != '0) begin
        space_r <= space_r - SPACE_W'(1);
      end
      event_valid_r <= fifo_pop;
      done_valid_r  <= done_go;
    end
  end

  // Widen the event to every channel of the record
  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      event_r <= '0;
      event_r.set <= fifo_data.set;
      event_r.exp_bin <= fifo_data.exp_bin;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        event_r.hit[c] <= fifo_data.hit[c];
        event_r.bin[c] <= fifo_data.bin[c];
      end
    end
  end

  // Outputs
  always_comb begin
    o_done_frame = '0;
    o_done_frame.frame_num = slot_r[done_slot_r].frame_num;
    o_done_frame.set = slot_r[done_slot_r].set;
    o_done_frame.cfg = slot_r[done_slot_r].cfg;
    o_done_frame.wait_cycles = slot_r[done_slot_r].wait_cycles;
    o_done_frame.counts = done_counts_r;
  end

  assign o_event_valid = event_valid_r;
  assign o_event = event_r;
  assign o_done_valid = done_valid_r;
  assign o_ev_missed = cls_missed_r;
  assign o_ev_late = cls_late_r;
  assign o_ev_extra = cls_extra_r;
  assign o_ev_stray = cls_stray_r;
  assign o_ev_oog = oog_count_r;
  assign o_idle = !win_r.open && !shot_fire_r && !win_end_r && !cls_accept_r && !cls_close_r &&
      !oog_close_r && !done_pend_r && fifo_empty && !event_valid_r && !done_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic [1:0] check_accepts_r;
  logic [SLOTS-1:0] check_slot_busy_r;
  logic [NUM_SETS-1:0] check_owned_r;
  logic [NUM_SETS-1:0] check_closed_r;
  logic [FIFO_COUNT_W:0] check_queued_r[NUM_SETS];
  logic past_rst_n_r;

  // Skip the first cycle after a reset in the properties that look one cycle back, because $past
  // there still reads the cycle before the reset. The disable condition sees current values, in
  // which the register already holds this cycle's reset, so it is read through $sampled.
  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
  end

  // Follow the accepts of the window, the frames in flight and the sets they own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_accepts_r <= '0;
      check_slot_busy_r <= '0;
      check_owned_r <= '0;
    end else begin
      if (shot_fire_r) begin
        check_accepts_r <= '0;
      end else if (accept && check_accepts_r != 2'd3) begin
        check_accepts_r <= check_accepts_r + 2'd1;
      end
      if (i_frame_start) begin
        check_slot_busy_r[i_frame.frame_num[0]] <= 1'b1;
        check_owned_r[i_frame.set] <= 1'b1;
      end
      if (o_done_valid) begin
        check_slot_busy_r[done_slot_r]  <= 1'b0;
        check_owned_r[o_done_frame.set] <= 1'b0;
      end
    end
  end

  // Follow each set's accepted results to their events, and its frame from close to done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_closed_r <= '0;
      for (int s = 0; s < NUM_SETS; s++) begin
        check_queued_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SETS; s++) begin
        check_queued_r[s] <= check_queued_r[s]
            + (FIFO_COUNT_W + 1)'(cls_accept_r && (cls_entry_r.set == SET_W'(s)))
            - (FIFO_COUNT_W + 1)'(o_event_valid && (o_event.set == SET_W'(s)));
      end
      if (cls_close_r) begin
        check_closed_r[cls_entry_r.set] <= 1'b1;
      end
      if (o_done_valid) begin
        check_closed_r[o_done_frame.set] <= 1'b0;
      end
    end
  end

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cls_accept_r |-> !fifo_full)
  else $error("blr_spad_ingest: event FIFO overflow");

  a_event_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_valid |=> !o_event_valid [* (RMW_SPACING - 1)])
  else $error("blr_spad_ingest: events closer than RMW_SPACING");

  a_done_apart_from_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done_valid && o_event_valid));

  a_one_accept_per_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> check_accepts_r == '0)
  else $error("blr_spad_ingest: two results accepted in one window");

  a_event_set_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_valid |-> check_owned_r[o_event.set])
  else $error("blr_spad_ingest: event for a set that no frame owns");

  a_done_set_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> check_owned_r[o_done_frame.set] && check_slot_busy_r[done_slot_r]);

  a_new_set_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_start |-> !check_owned_r[i_frame.set] && !check_slot_busy_r[i_frame.frame_num[0]])
  else $error("blr_spad_ingest: frame started over one in flight");

  a_done_counts_all_shots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> o_done_frame.counts.accepted + o_done_frame.counts.missed ==
                     o_done_frame.cfg.total_shots)
  else $error("blr_spad_ingest: accepted and missed do not add up to the shots");

  a_windows_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shot_fire_r && win_r.open |-> win_end_r);

  a_window_end_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_end_r |-> win_r.open);

  a_close_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cls_close_r |-> !done_pend_r && !oog_close_r)
  else $error("blr_spad_ingest: frame closed before the previous one was done");

  a_ahead_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_r <= fifo_count);

  a_done_after_own_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> check_closed_r[o_done_frame.set] && check_queued_r[o_done_frame.set] == '0)
  else $error("blr_spad_ingest: frame done before its own events or its last window");

  a_events_after_previous_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_valid |-> (check_closed_r & ~(NUM_SETS'(1) << o_event.set)) == '0)
  else $error("blr_spad_ingest: event of a frame ahead of the previous frame's done");

  a_accept_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> win_r.open && res_tag_r == win_r.tag);

  a_missed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    win_end_r |-> (missed != (check_accepts_r != '0 || accept)));

  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  a_first_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
    shot_fire_r && shot_r.first |-> $past(frame_start_r));
  // verilog_format: on
`endif

endmodule
