// SPAD result port proof harness

module blr_spad_ingest_formal
  import blr_spad_pkg::*;
#(
    parameter int CHANNELS = 1,
    parameter int MIN_WINDOW = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_res_valid,
    input logic [TAG_W-1:0] i_res_tag,
    input logic [CHANNELS-1:0] i_res_hit,
    input logic [CHANNELS-1:0][CODE_W-1:0] i_res_code,
    input logic i_frame_start,
    input spad_frame_t i_frame,
    input logic i_shot_fire,
    input spad_shot_t i_shot,
    input logic i_win_end
);

  localparam int AGE_W = $clog2(MIN_WINDOW + 1);
  localparam int OWED_W = 3;
  localparam int SINCE_W = $clog2(RMW_SPACING + 1);

  logic event_valid;
  spad_event_t event_data;
  logic done_valid;
  spad_frame_t done_frame;
  logic ev_missed;
  logic ev_late;
  logic ev_extra;
  logic ev_stray;
  logic [CHAN_W:0] ev_oog;
  logic idle;

  blr_spad_ingest #(
      .NUM_CHANNELS(CHANNELS)
  ) u_ingest (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_res_valid(i_res_valid),
      .i_res_tag(i_res_tag),
      .i_res_hit(i_res_hit),
      .i_res_code(i_res_code),
      .i_frame_start(i_frame_start),
      .i_frame(i_frame),
      .i_shot_fire(i_shot_fire),
      .i_shot(i_shot),
      .i_win_end(i_win_end),
      .o_event_valid(event_valid),
      .o_event(event_data),
      .o_done_valid(done_valid),
      .o_done_frame(done_frame),
      .o_ev_missed(ev_missed),
      .o_ev_late(ev_late),
      .o_ev_extra(ev_extra),
      .o_ev_stray(ev_stray),
      .o_ev_oog(ev_oog),
      .o_idle(idle)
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
  // Scheduler as seen at the ports

  // The scheduler is replaced by what it promises: a frame boundary one cycle ahead of the first
  // strobe, every window ending in the cycle of the next strobe of its frame and the last one at
  // any time, the frame's shot count, and tags in order. A window lasts at least MIN_WINDOW
  // cycles, far fewer than the shortest shot period, so the proof takes in more than the
  // scheduler can do. The histogram unit may free a set from the done pulse of the frame that
  // owns it, which is sooner than it does. The result inputs are free, and one channel is kept.

  logic start_r;
  logic new_parity_r;
  logic [SHOTS_W-1:0] left_r;
  logic open_r;
  logic [AGE_W-1:0] age_r;
  logic last_r;
  logic [TAG_W-1:0] tag_r;
  logic [TAG_W-1:0] win_tag_r;
  logic win_id_r;
  logic win_parity_r;
  logic parity_r;

  // Frames in flight, one record per frame number parity
  logic [1:0] busy_r;
  logic [1:0] closed_r;
  logic [1:0][SET_W-1:0] set_r;
  logic [1:0][FRAME_NUM_W-1:0] num_r;
  logic [1:0][SHOTS_W-1:0] shots_r;
  logic [1:0][SHOTS_W-1:0] accepted_r;
  logic [1:0][SHOTS_W-1:0] missed_r;
  logic [1:0][SHOTS_W-1:0] ended_r;
  logic [1:0][OWED_W-1:0] owed_r;
  logic oldest_r;

  logic set_taken;

  assign set_taken = (busy_r[0] && (set_r[0] == i_frame.set))
      || (busy_r[1] && (set_r[1] == i_frame.set));

  always_comb begin
    if (i_rst_n && !init_r) begin
      // Start a frame only after the last strobe of the one before, on a free set
      if (i_frame_start) begin
        assume (!start_r && (left_r == '0));
        assume (!open_r || (age_r >= AGE_W'(MIN_WINDOW - 1)));
        assume (!busy_r[parity_r] && !set_taken);
        assume (i_frame.frame_num[0] == parity_r);
        assume (i_frame.cfg.total_shots != '0);
        assume (!i_shot_fire);
      end

      // Strobe first in the cycle after the boundary, then in the last cycle of each window
      if (start_r) begin
        assume (i_shot_fire && i_shot.first);
      end else if (i_shot_fire) begin
        assume (!i_shot.first && (left_r != '0) && open_r);
      end
      if (i_shot_fire) begin
        assume (i_shot.tag == tag_r);
        assume (i_shot.last == (left_r == SHOTS_W'(1)));
      end

      // Close a window no sooner than MIN_WINDOW cycles after its strobe
      if (i_win_end) begin
        assume (open_r && (age_r >= AGE_W'(MIN_WINDOW)));
      end
      if (i_win_end && !last_r) begin
        assume (i_shot_fire);
      end
      if (i_shot_fire && open_r) begin
        assume (i_win_end);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      new_parity_r <= 1'b0;
      left_r <= '0;
      open_r <= 1'b0;
      age_r <= '0;
      last_r <= 1'b0;
      tag_r <= '0;
      win_tag_r <= '0;
      win_id_r <= 1'b0;
      win_parity_r <= 1'b0;
      parity_r <= 1'b0;
    end else begin
      start_r <= i_frame_start;
      if (i_frame_start) begin
        new_parity_r <= parity_r;
        parity_r <= !parity_r;
        left_r <= i_frame.cfg.total_shots;
      end
      if (i_shot_fire) begin
        left_r <= left_r - SHOTS_W'(1);
        open_r <= 1'b1;
        age_r <= AGE_W'(1);
        last_r <= left_r == SHOTS_W'(1);
        tag_r <= tag_r + TAG_W'(1);
        win_tag_r <= tag_r;
        win_id_r <= !win_id_r;
        if (start_r) begin
          win_parity_r <= new_parity_r;
        end
      end else begin
        if (i_win_end) begin
          open_r <= 1'b0;
        end
        if (age_r != AGE_W'(MIN_WINDOW)) begin
          age_r <= age_r + AGE_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results and windows two cycles on, where the ingest has classified them

  logic res_valid_d1_r, res_valid_d2_r;
  logic [TAG_W-1:0] res_tag_d1_r, res_tag_d2_r;
  logic open_d1_r, open_d2_r;
  logic [TAG_W-1:0] win_tag_d1_r, win_tag_d2_r;
  logic win_id_d1_r, win_id_d2_r, win_id_d3_r;
  logic win_parity_d1_r, win_parity_d2_r;
  logic win_end_d1_r, win_end_d2_r;
  logic last_d1_r, last_d2_r;
  logic [AGE_W-1:0] age_d1_r, age_d2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_d1_r <= 1'b0;
      res_valid_d2_r <= 1'b0;
      open_d1_r <= 1'b0;
      open_d2_r <= 1'b0;
      win_end_d1_r <= 1'b0;
      win_end_d2_r <= 1'b0;
    end else begin
      res_valid_d1_r <= i_res_valid;
      res_valid_d2_r <= res_valid_d1_r;
      open_d1_r <= open_r;
      open_d2_r <= open_d1_r;
      win_end_d1_r <= i_win_end;
      win_end_d2_r <= win_end_d1_r;
    end
    res_tag_d1_r <= i_res_tag;
    res_tag_d2_r <= res_tag_d1_r;
    win_tag_d1_r <= win_tag_r;
    win_tag_d2_r <= win_tag_d1_r;
    win_id_d1_r <= win_id_r;
    win_id_d2_r <= win_id_d1_r;
    win_id_d3_r <= win_id_d2_r;
    win_parity_d1_r <= win_parity_r;
    win_parity_d2_r <= win_parity_d1_r;
    last_d1_r <= last_r;
    last_d2_r <= last_d1_r;
    age_d1_r <= age_r;
    age_d2_r <= age_d1_r;
  end

  // Outcome of every result and window
  logic accept;
  logic accepted_before_r;
  logic accepted_id_r;
  logic window_had_accept;

  assign accept = u_ingest.cls_accept_r;
  assign window_had_accept = accepted_before_r && (accepted_id_r == win_id_d2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_before_r <= 1'b0;
      accepted_id_r <= 1'b0;
    end else if (accept) begin
      accepted_before_r <= 1'b1;
      accepted_id_r <= win_id_d2_r;
    end else if (accepted_id_r != win_id_d2_r) begin
      accepted_before_r <= 1'b0;
    end
  end

  // Follow each frame from its boundary to its done pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      closed_r <= '0;
      oldest_r <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        owed_r[p] <= '0;
        accepted_r[p] <= '0;
        missed_r[p] <= '0;
        ended_r[p] <= '0;
      end
    end else begin
      if (i_frame_start) begin
        busy_r[parity_r] <= 1'b1;
        closed_r[parity_r] <= 1'b0;
        set_r[parity_r] <= i_frame.set;
        num_r[parity_r] <= i_frame.frame_num;
        shots_r[parity_r] <= i_frame.cfg.total_shots;
        accepted_r[parity_r] <= '0;
        missed_r[parity_r] <= '0;
        ended_r[parity_r] <= '0;
      end
      for (int p = 0; p < 2; p++) begin
        owed_r[p] <= owed_r[p] + OWED_W'(accept && (win_parity_d2_r == 1'(p)))
            - OWED_W'(event_valid && (oldest_r == 1'(p)));
      end
      if (accept) begin
        accepted_r[win_parity_d2_r] <= accepted_r[win_parity_d2_r] + SHOTS_W'(1);
      end
      if (ev_missed) begin
        missed_r[win_parity_d2_r] <= missed_r[win_parity_d2_r] + SHOTS_W'(1);
      end
      if (win_end_d2_r) begin
        ended_r[win_parity_d2_r] <= ended_r[win_parity_d2_r] + SHOTS_W'(1);
      end
      if (win_end_d2_r && last_d2_r) begin
        closed_r[win_parity_d2_r] <= 1'b1;
      end
      if (done_valid) begin
        busy_r[oldest_r] <= 1'b0;
        oldest_r <= !oldest_r;
      end
    end
  end

  // Cycles since the last event
  logic [SINCE_W-1:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= SINCE_W'(RMW_SPACING);
    end else if (event_valid) begin
      since_r <= SINCE_W'(1);
    end else if (since_r != SINCE_W'(RMW_SPACING)) begin
      since_r <= since_r + SINCE_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // A result is accepted only in an open window with its shot's tag, at most once per window
  f_accept_in_window :
  assert property (@(posedge i_clk) !i_rst_n || !accept
      || (res_valid_d2_r && open_d2_r && (res_tag_d2_r == win_tag_d2_r)));

  f_one_accept_per_window :
  assert property (@(posedge i_clk) !i_rst_n || !accept || !window_had_accept);

  // A window is counted missed exactly when it closes with no accepted result
  f_missed_without_accept :
  assert property (@(posedge i_clk) !i_rst_n
      || (ev_missed == (win_end_d2_r && !accept && !window_had_accept)));

  // Events are RMW_SPACING cycles apart and never meet a done pulse
  f_event_spacing :
  assert property (@(posedge i_clk) !i_rst_n || !event_valid || (since_r == SINCE_W'(RMW_SPACING)));

  f_done_apart_from_event :
  assert property (@(posedge i_clk) !i_rst_n || !(event_valid && done_valid));

  // Every event belongs to the oldest frame not yet done
  f_event_of_oldest :
  assert property (@(posedge i_clk) !i_rst_n || !event_valid
      || (busy_r[oldest_r] && (owed_r[oldest_r] != '0) && (event_data.set == set_r[oldest_r])));

  // A frame is done after its last window and its own events, with its counts
  f_done_after_own_events :
  assert property (@(posedge i_clk) !i_rst_n || !done_valid
      || (busy_r[oldest_r] && closed_r[oldest_r] && (owed_r[oldest_r] == '0)));

  f_done_record :
  assert property (@(posedge i_clk) !i_rst_n || !done_valid
      || ((done_frame.frame_num == num_r[oldest_r]) && (done_frame.set == set_r[oldest_r])
      && (done_frame.cfg.total_shots == shots_r[oldest_r])));

  f_done_counts :
  assert property (@(posedge i_clk) !i_rst_n || !done_valid
      || ((done_frame.counts.accepted == accepted_r[oldest_r])
      && (done_frame.counts.missed == missed_r[oldest_r])
      && (done_frame.counts.accepted + done_frame.counts.missed == shots_r[oldest_r])));

  // ---------------------------------------------------------------------------
  // Invariants that make the properties inductive

  localparam int SLOTS = 2;
  localparam int FIFO_DEPTH = 2;
  localparam int ENTRY_W = SET_W + BIN_W + CHANNELS * (1 + BIN_W);

  logic [SLOTS-1:0][FRAME_NUM_W-1:0] slot_num;
  logic [SLOTS-1:0][SET_W-1:0] slot_set;
  logic [SLOTS-1:0][SHOTS_W-1:0] slot_shots;
  logic [FIFO_DEPTH-1:0][SET_W-1:0] fifo_set;
  logic [FIFO_DEPTH-1:0] fifo_entry_ok;
  logic [OWED_W-1:0] owed_in_fifo;
  logic [1:0][SHOTS_W+1:0] remaining;
  logic [1:0] frame_ok;

  always_comb begin
    for (int p = 0; p < SLOTS; p++) begin
      slot_num[p] = u_ingest.slot_r[p].frame_num;
      slot_set[p] = u_ingest.slot_r[p].set;
      slot_shots[p] = u_ingest.slot_r[p].cfg.total_shots;
    end
    for (int e = 0; e < FIFO_DEPTH; e++) begin
      fifo_set[e] = u_ingest.u_fifo.mem_r[e][ENTRY_W-1-:SET_W];
    end
  end

  // Entries from the head: the oldest frame's first, then the next frame's
  assign owed_in_fifo = owed_r[oldest_r] - OWED_W'(u_ingest.event_valid_r);

  always_comb begin
    for (int e = 0; e < FIFO_DEPTH; e++) begin
      fifo_entry_ok[e] = 1'b1;
      if (OWED_W'(e) < OWED_W'(u_ingest.u_fifo.count_r)) begin
        if (OWED_W'(e) < owed_in_fifo) begin
          fifo_entry_ok[e] = fifo_set[1'(u_ingest.u_fifo.rd_ptr_r + 1'(e))] == set_r[oldest_r];
        end else begin
          fifo_entry_ok[e] = fifo_set[1'(u_ingest.u_fifo.rd_ptr_r + 1'(e))] == set_r[!oldest_r];
        end
      end
    end
  end

  // Windows of each frame not yet ended where the ingest classifies them
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      remaining[p] = ((new_parity_r == 1'(p)) ? (SHOTS_W + 2)'(left_r) : '0)
          + (SHOTS_W + 2)'(open_r && (win_parity_r == 1'(p)))
          + (SHOTS_W + 2)'(win_end_d1_r && (win_parity_d1_r == 1'(p)))
          + (SHOTS_W + 2)'(win_end_d2_r && (win_parity_d2_r == 1'(p)));
      frame_ok[p] = !busy_r[p]
          || ((shots_r[p] != '0)
          && ((SHOTS_W + 2)'(ended_r[p]) + remaining[p] == (SHOTS_W + 2)'(shots_r[p]))
          && ((SHOTS_W + 1)'(accepted_r[p]) + (SHOTS_W + 1)'(missed_r[p])
          == (SHOTS_W + 1)'(ended_r[p])
          + (SHOTS_W + 1)'(open_d2_r && (win_parity_d2_r == 1'(p)) && window_had_accept))
          && (slot_num[p] == num_r[p]) && (slot_set[p] == set_r[p])
          && (slot_shots[p] == shots_r[p])
          && (closed_r[p] == (remaining[p] == '0)));
    end
  end

  h_frames :
  assert property (@(posedge i_clk) !i_rst_n || (frame_ok == 2'b11));

  h_oldest_busy :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r[!oldest_r] || busy_r[oldest_r]);

  h_parity :
  assert property (@(posedge i_clk) !i_rst_n
      || (parity_r == (oldest_r ^ busy_r[oldest_r] ^ busy_r[!oldest_r])));

  h_newest_frame :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r[oldest_r] || busy_r[!oldest_r]
      || (new_parity_r == oldest_r));

  h_newer_frame :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r[!oldest_r]
      || ((new_parity_r == !oldest_r) && !closed_r[!oldest_r]
      && ((win_parity_r == oldest_r) || (win_parity_r == new_parity_r))));

  h_current_frame :
  assert property (@(posedge i_clk) !i_rst_n
      || (((left_r == '0) || busy_r[new_parity_r])
      && (!start_r || (busy_r[new_parity_r] && (left_r == shots_r[new_parity_r])))
      && (!busy_r[new_parity_r] || start_r || (win_parity_r == new_parity_r))));

  h_open_window :
  assert property (@(posedge i_clk) !i_rst_n || !open_r
      || (busy_r[win_parity_r]
      && ((win_parity_r == new_parity_r) ? (last_r == (left_r == '0)) : last_r)));

  h_accept_window :
  assert property (@(posedge i_clk) !i_rst_n || !accepted_before_r
      || (accepted_id_r == win_id_d2_r) || ((accepted_id_r == win_id_d3_r) && (win_id_d3_r != win_id_d2_r)));

  h_window :
  assert property (@(posedge i_clk) !i_rst_n
      || ((u_ingest.win_r.open == open_d1_r)
      && (!open_d1_r || ((u_ingest.win_r.tag == win_tag_d1_r) && (u_ingest.win_r.last == last_d1_r)
      && (u_ingest.win_r.slot == win_parity_d1_r) && busy_r[win_parity_d1_r]
      && (u_ingest.win_r.set == set_r[win_parity_d1_r])
      && (u_ingest.win_r.accepted == ((accept && (win_id_d2_r == win_id_d1_r))
      || (accepted_before_r && (accepted_id_r == win_id_d1_r))))))));

  h_counts :
  assert property (@(posedge i_clk) !i_rst_n
      || (((closed_r[win_parity_d2_r] || !busy_r[win_parity_d2_r])
      ? ((u_ingest.accepted_r == '0) && (u_ingest.missed_r == '0))
      : ((u_ingest.accepted_r == accepted_r[win_parity_d2_r])
      && (u_ingest.missed_r == missed_r[win_parity_d2_r])))));

  h_done :
  assert property (@(posedge i_clk) !i_rst_n
      || (((u_ingest.oog_close_r || u_ingest.done_pend_r || u_ingest.done_valid_r)
      == (busy_r[oldest_r] && closed_r[oldest_r]))
      && (!u_ingest.done_valid_r || !u_ingest.done_pend_r)));

  h_done_record :
  assert property (@(posedge i_clk) !i_rst_n
      || !(u_ingest.oog_close_r || u_ingest.done_pend_r || u_ingest.done_valid_r)
      || ((u_ingest.done_slot_r == oldest_r)
      && (u_ingest.done_counts_r.accepted == accepted_r[oldest_r])
      && (u_ingest.done_counts_r.missed == missed_r[oldest_r])));

  h_spacing :
  assert property (@(posedge i_clk) !i_rst_n
      || ((since_r <= SINCE_W'(RMW_SPACING)) && (since_r != '0)
      && (u_ingest.event_valid_r ? (u_ingest.space_r == 2'(RMW_SPACING - 1))
      : ((u_ingest.space_r == '0) ? (since_r >= SINCE_W'(RMW_SPACING - 1))
      : (since_r + SINCE_W'(u_ingest.space_r) == SINCE_W'(RMW_SPACING - 1))))));

  // The older frame is done before the newer frame's first window can close
  logic both_busy;
  logic newer_open;
  logic [7:0] drain;

  assign both_busy = busy_r[0] && busy_r[1];
  assign newer_open = open_r && (win_parity_r == !oldest_r);
  assign drain = 8'(age_r) + (8'(u_ingest.ahead_r) << 2) + 8'(u_ingest.space_r);

  h_drain :
  assert property (@(posedge i_clk) !i_rst_n || !(both_busy && newer_open)
      || (closed_r[oldest_r]
      ? ((u_ingest.ahead_r != '0) ? (drain <= 8'd14) : (age_r <= AGE_W'(12)))
      : (age_r <= AGE_W'(2))));

  // The event queue drains a result of the previous window early in the next one
  logic [7:0] queue_budget;

  assign queue_budget = 8'(age_d2_r) + 8'(u_ingest.space_r) + 8'(u_ingest.done_pend_r)
      + (8'(u_ingest.oog_close_r) << 1);

  h_queue :
  assert property (@(posedge i_clk) !i_rst_n
      || ((u_ingest.u_fifo.count_r != 2'd2) || (window_had_accept && (queue_budget <= 8'd7)))
      && ((u_ingest.u_fifo.count_r == '0) || window_had_accept || (queue_budget <= 8'd6)));

  h_events_owed :
  assert property (@(posedge i_clk) !i_rst_n
      || ((owed_r[oldest_r] + owed_r[!oldest_r]
      == OWED_W'(u_ingest.u_fifo.count_r) + OWED_W'(u_ingest.event_valid_r))
      && (owed_r[oldest_r] <= OWED_W'(FIFO_DEPTH + 1)) && (owed_r[!oldest_r] <= OWED_W'(FIFO_DEPTH))
      && (busy_r[!oldest_r] || (owed_r[!oldest_r] == '0))
      && (busy_r[oldest_r] || (owed_r[oldest_r] == '0))
      && (u_ingest.u_fifo.count_r <= 2'(FIFO_DEPTH))));

  h_events_in_order :
  assert property (@(posedge i_clk) !i_rst_n
      || ((fifo_entry_ok == '1) && (!u_ingest.event_valid_r || (owed_r[oldest_r] != '0))));

  h_events_ahead :
  assert property (@(posedge i_clk) !i_rst_n
      || ((busy_r[oldest_r] && closed_r[oldest_r]) ? (OWED_W'(u_ingest.ahead_r) == owed_in_fifo)
      : (u_ingest.ahead_r == '0)));

endmodule

bind blr_spad_ingest_formal.u_ingest.u_fifo blr_fifo_props #(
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
