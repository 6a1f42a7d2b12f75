// Echo detector

module blr_echo
  import blr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic           [ECHO_K_W-1:0] i_echo_k,
    input  logic           [  FRAC_W-1:0] i_noise_int,
    input  logic           [  FRAC_W-1:0] i_noise_frac,
    input  logic           [  FRAC_W-1:0] i_v_frac,
    input  logic                          i_valid,
    input  logic           [   LAG_W-1:0] i_lag,
    input  logic signed    [    XF_W-1:0] i_r,
    input  logic signed    [      XF_W:0] i_v_int,
    input  logic signed    [  MANT_W-1:0] i_m1,
    input  logic                          i_last,
    output logic                          o_done,
    output blr_echo_list_t                o_list
);

  // Datapath widths, with the parabola terms split into halves to keep the carry chains short
  localparam int V_INT_W = XF_W + 1;
  localparam int LO_W = XF_W / 2;
  localparam int HI_W = XF_W - LO_W;
  localparam int NUM_W = XF_W;
  localparam int DEN_W = XF_W + 1;

  // Threshold product ECHO_K x noise_t, in carry-saved segments
  localparam int NOISE_W = 2 * FRAC_W;
  localparam int THR_SEGS = 4;
  localparam int THR_SEG_W = (ECHO_K_W + NOISE_W + THR_SEGS) / THR_SEGS;
  localparam int THR_W = THR_SEGS * THR_SEG_W;
  localparam int THR_SHIFT = FRAC_W;
  localparam int THR_STEPS = ECHO_K_W + THR_SEGS - 1;
  localparam int THR_COUNT_W = $clog2(THR_STEPS);
  localparam logic signed [V_INT_W-1:0] THR_SAT = {1'b0, {(V_INT_W - 1) {1'b1}}};

  typedef enum logic [3:0] {
    ECHO_IDLE,
    ECHO_COLLECT,
    ECHO_WRAP_FIRST,
    ECHO_WRAP_SECOND,
    ECHO_DRAIN,
    ECHO_FILTER,
    ECHO_LAUNCH,
    ECHO_DIVIDE,
    ECHO_DONE
  } echo_state_e;

  typedef struct packed {
    logic [LAG_W-1:0] lag;
    logic signed [XF_W-1:0] r;
    logic signed [V_INT_W-1:0] v_int;
    logic signed [MANT_W-1:0] m1;
  } lag_rec_t;

  typedef struct packed {
    logic [LAG_W-1:0] lag;
    logic signed [XF_W-1:0] peak;
    logic signed [V_INT_W-1:0] v_int;
    logic signed [MANT_W-1:0] m1;
    logic negative;
    logic [NUM_W-1:0] num;
    logic [DEN_W-1:0] den;
  } entry_t;

  // Control
  echo_state_e state_r, state_nxt;
  logic [1:0] fill_r, fill_nxt;
  logic div_launch;
  logic [MAX_ECHOES-1:0] div_wait_r, div_wait_nxt;
  logic beam_open_r;
  logic [LAG_W-1:0] next_lag_r;

  // Input and lag window
  logic replay_first;
  logic replay_second;
  logic in_valid_r;
  logic in_last_r;
  lag_rec_t in_rec_r;
  lag_rec_t first_rec_r;
  logic signed [XF_W-1:0] second_r;
  lag_rec_t center_r;
  logic signed [XF_W-1:0] left_r;
  logic evaluate;
  logic rise;
  logic hold;

  // Candidate, low halves of the parabola terms
  logic cand_valid_r;
  lag_rec_t cand_rec_r;
  logic [HI_W-1:0] cand_left_hi_r;
  logic [HI_W-1:0] cand_right_hi_r;
  logic [LO_W:0] cand_rise_lo_r;
  logic [LO_W:0] cand_fall_lo_r;
  logic [LO_W:0] cand_diff_lo_r;
  logic [LO_W:0] cand_back_lo_r;
  logic [HI_W:0] rise_hi;
  logic [HI_W:0] fall_hi;
  logic [HI_W:0] diff_hi;
  logic [HI_W-1:0] back_hi;

  // Candidate, numerator and low half of the denominator
  logic prep_valid_r;
  lag_rec_t prep_rec_r;
  logic [HI_W-1:0] prep_rise_hi_r;
  logic [HI_W-1:0] prep_fall_hi_r;
  logic [LO_W:0] prep_den_lo_r;
  logic [NUM_W-1:0] prep_num_r;
  logic prep_negative_r;
  logic [DEN_W-LO_W-1:0] den_hi;
  logic [MAX_ECHOES-1:0] ahead;

  // Sorted insert
  logic ins_valid_r;
  entry_t ins_entry_r;
  logic [MAX_ECHOES-1:0] ins_ahead_r;
  logic [MAX_ECHOES-1:0] entry_valid_r, entry_valid_nxt;
  entry_t entry_r[MAX_ECHOES];
  entry_t entry_nxt[MAX_ECHOES];

  // Threshold
  logic thr_busy_r;
  logic thr_fold_r;
  logic thr_ready_r;
  logic [THR_COUNT_W-1:0] thr_count_r;
  logic [ECHO_K_W-1:0] thr_mult_r;
  logic [THR_W-1:0] thr_mcand_r;
  logic [THR_SEGS-1:0][THR_SEG_W-1:0] thr_acc_r;
  logic [THR_SEGS-1:0] thr_carry_r;
  logic [THR_W-1:0] thr_addend;
  logic [THR_SEGS-1:0][THR_SEG_W:0] thr_sum;
  logic [THR_W-1:0] thr_total;
  logic thr_over;
  logic signed [V_INT_W-1:0] thr_r;

  // Filter, divide and list
  logic [MAX_ECHOES-1:0] pass_r;
  logic [ECHO_CNT_W-1:0] pass_count;
  logic [MAX_ECHOES-1:0] div_start;
  logic [MAX_ECHOES-1:0] div_busy;
  logic [MAX_ECHOES-1:0] div_valid;
  logic signed [OFF_W-1:0] div_offset[MAX_ECHOES];
  blr_echo_list_t list_r;

  // Sequence the beam
  always_comb begin
    state_nxt  = state_r;
    div_launch = 1'b0;
    unique case (state_r)
      ECHO_IDLE: begin
        if (i_start) begin
          state_nxt = ECHO_COLLECT;
        end
      end
      ECHO_COLLECT: begin
        if (replay_first) begin
          state_nxt = ECHO_WRAP_FIRST;
        end
      end
      ECHO_WRAP_FIRST: begin
        state_nxt = ECHO_WRAP_SECOND;
      end
      ECHO_WRAP_SECOND: begin
        state_nxt = ECHO_DRAIN;
      end
      ECHO_DRAIN: begin
        if (!in_valid_r && !cand_valid_r && !prep_valid_r && !ins_valid_r && thr_ready_r) begin
          state_nxt = ECHO_FILTER;
        end
      end
      ECHO_FILTER: begin
        state_nxt = ECHO_LAUNCH;
      end
      ECHO_LAUNCH: begin
        state_nxt  = ECHO_DIVIDE;
        div_launch = 1'b1;
      end
      ECHO_DIVIDE: begin
        if (div_wait_r == '0) begin
          state_nxt = ECHO_DONE;
        end
      end
      ECHO_DONE: begin
        state_nxt = ECHO_IDLE;
      end
      default: state_nxt = ECHO_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ECHO_IDLE;
      div_wait_r <= '0;
      beam_open_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      div_wait_r <= div_wait_nxt;
      beam_open_r <= i_start || (beam_open_r && !o_done);
    end
  end

  // Register the lags, then replay lags 0 and 1 after the last one to close the circle
  assign replay_first  = (state_r == ECHO_COLLECT) && in_valid_r && in_last_r;
  assign replay_second = (state_r == ECHO_WRAP_FIRST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_last_r  <= 1'b0;
    end else begin
      in_valid_r <= i_valid || replay_first || replay_second;
      in_last_r  <= i_valid && i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (replay_first) begin
      in_rec_r <= first_rec_r;
    end else if (replay_second) begin
      in_rec_r   <= '0;
      in_rec_r.r <= second_r;
    end else begin
      in_rec_r.lag <= i_lag;
      in_rec_r.r <= i_r;
      in_rec_r.v_int <= i_v_int;
      in_rec_r.m1 <= i_m1;
    end
  end

  // Slide the window, a lag is judged when its right neighbor arrives
  assign fill_nxt = (in_valid_r && fill_r != 2'd2) ? fill_r + 2'd1 : fill_r;
  assign evaluate = in_valid_r && (fill_r == 2'd2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      next_lag_r <= '0;
    end else if (i_start) begin
      fill_r <= '0;
      next_lag_r <= '0;
    end else begin
      fill_r <= fill_nxt;
      if (in_valid_r && state_r == ECHO_COLLECT) begin
        next_lag_r <= next_lag_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      center_r <= in_rec_r;
      left_r   <= center_r.r;
    end
    if (in_valid_r && fill_r == 2'd0) begin
      first_rec_r <= in_rec_r;
    end
    if (in_valid_r && fill_r == 2'd1) begin
      second_r <= in_rec_r.r;
    end
  end

  // Test the local maximum and take the low halves of y0 - y-, y0 - y+, y+ - y- and y- - y+
  assign rise = center_r.r > left_r;
  assign hold = center_r.r >= in_rec_r.r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= evaluate && rise && hold;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_rec_r <= center_r;
    cand_left_hi_r <= left_r[XF_W-1:LO_W];
    cand_right_hi_r <= in_rec_r.r[XF_W-1:LO_W];
    cand_rise_lo_r <= {1'b0, center_r.r[LO_W-1:0]} - {1'b0, left_r[LO_W-1:0]};
    cand_fall_lo_r <= {1'b0, center_r.r[LO_W-1:0]} - {1'b0, in_rec_r.r[LO_W-1:0]};
    cand_diff_lo_r <= {1'b0, in_rec_r.r[LO_W-1:0]} - {1'b0, left_r[LO_W-1:0]};
    cand_back_lo_r <= {1'b0, left_r[LO_W-1:0]} - {1'b0, in_rec_r.r[LO_W-1:0]};
  end

  // Finish the high halves, pick |y+ - y-| and start the denominator (y0 - y-) + (y0 - y+)
  function automatic logic [HI_W:0] high_diff(
      input logic [HI_W-1:0] minuend, input logic [HI_W-1:0] subtrahend, input logic borrow);
    high_diff = {minuend[HI_W-1], minuend} - {subtrahend[HI_W-1], subtrahend} - (HI_W + 1)'(borrow);
  endfunction

  assign rise_hi = high_diff(cand_rec_r.r[XF_W-1:LO_W], cand_left_hi_r, cand_rise_lo_r[LO_W]);
  assign fall_hi = high_diff(cand_rec_r.r[XF_W-1:LO_W], cand_right_hi_r, cand_fall_lo_r[LO_W]);
  assign diff_hi = high_diff(cand_right_hi_r, cand_left_hi_r, cand_diff_lo_r[LO_W]);
  assign back_hi = HI_W'(high_diff(cand_left_hi_r, cand_right_hi_r, cand_back_lo_r[LO_W]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_valid_r <= 1'b0;
    end else begin
      prep_valid_r <= cand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prep_rec_r <= cand_rec_r;
    prep_rise_hi_r <= rise_hi[HI_W-1:0];
    prep_fall_hi_r <= fall_hi[HI_W-1:0];
    prep_den_lo_r <= {1'b0, cand_rise_lo_r[LO_W-1:0]} + {1'b0, cand_fall_lo_r[LO_W-1:0]};
    prep_negative_r <= diff_hi[HI_W];
    if (diff_hi[HI_W]) begin
      prep_num_r <= {back_hi, cand_back_lo_r[LO_W-1:0]};
    end else begin
      prep_num_r <= {diff_hi[HI_W-1:0], cand_diff_lo_r[LO_W-1:0]};
    end
  end

  // Compare the candidate with every entry, ties to the lower lag. Neighboring lags are never both
  // maxima, so candidates come at least two cycles apart and the previous one is already inserted.
  always_comb begin
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      ahead[slot] = !entry_valid_r[slot]
          || (prep_rec_r.r > entry_r[slot].peak)
          || ((prep_rec_r.r == entry_r[slot].peak) && (prep_rec_r.lag < entry_r[slot].lag));
    end
  end

  assign den_hi = (DEN_W - LO_W)'(prep_rise_hi_r) + (DEN_W - LO_W)'(prep_fall_hi_r)
      + (DEN_W - LO_W)'(prep_den_lo_r[LO_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_valid_r <= 1'b0;
    end else begin
      ins_valid_r <= prep_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ins_ahead_r <= ahead;
    ins_entry_r.lag <= prep_rec_r.lag;
    ins_entry_r.peak <= prep_rec_r.r;
    ins_entry_r.v_int <= prep_rec_r.v_int;
    ins_entry_r.m1 <= prep_rec_r.m1;
    ins_entry_r.negative <= prep_negative_r;
    ins_entry_r.num <= prep_num_r;
    ins_entry_r.den <= {den_hi, prep_den_lo_r[LO_W-1:0]};
  end

  // Insert, shifting the smaller entries down
  always_comb begin
    entry_valid_nxt = entry_valid_r;
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      entry_nxt[slot] = entry_r[slot];
    end
    if (ins_valid_r) begin
      if (ins_ahead_r[0]) begin
        entry_valid_nxt[0] = 1'b1;
        entry_nxt[0] = ins_entry_r;
      end
      for (int slot = 1; slot < MAX_ECHOES; slot++) begin
        if (ins_ahead_r[slot] && ins_ahead_r[slot-1]) begin
          entry_valid_nxt[slot] = entry_valid_r[slot-1];
          entry_nxt[slot] = entry_r[slot-1];
        end else if (ins_ahead_r[slot]) begin
          entry_valid_nxt[slot] = 1'b1;
          entry_nxt[slot] = ins_entry_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else if (i_start) begin
      entry_valid_r <= '0;
    end else begin
      entry_valid_r <= entry_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      entry_r[slot] <= entry_nxt[slot];
    end
  end

  // Multiply ECHO_K by noise_t, starting from -v_frac, one multiplier bit per cycle. Carries
  // move up one segment per cycle and settle in the last THR_SEGS - 1 steps.
  assign thr_addend = thr_mult_r[0] ? thr_mcand_r : '0;

  always_comb begin
    for (int seg = 0; seg < THR_SEGS; seg++) begin
      thr_sum[seg] = {1'b0, thr_acc_r[seg]}
          + {1'b0, thr_addend[seg*THR_SEG_W+:THR_SEG_W]}
          + (THR_SEG_W + 1)'(thr_carry_r[seg]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thr_busy_r  <= 1'b0;
      thr_fold_r  <= 1'b0;
      thr_ready_r <= 1'b0;
      thr_count_r <= '0;
    end else if (i_start) begin
      thr_busy_r  <= 1'b1;
      thr_fold_r  <= 1'b0;
      thr_ready_r <= 1'b0;
      thr_count_r <= THR_COUNT_W'(THR_STEPS - 1);
    end else begin
      thr_fold_r <= thr_busy_r && (thr_count_r == '0);
      if (thr_busy_r) begin
        thr_count_r <= thr_count_r - THR_COUNT_W'(1);
        if (thr_count_r == '0) begin
          thr_busy_r <= 1'b0;
        end
      end
      if (thr_fold_r) begin
        thr_ready_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      thr_mult_r  <= i_echo_k;
      thr_mcand_r <= THR_W'({i_noise_int, i_noise_frac});
      thr_acc_r   <= ~THR_W'(i_v_frac);
      thr_carry_r <= THR_SEGS'(1);
    end else if (thr_busy_r) begin
      thr_mult_r <= thr_mult_r >> 1;
      thr_mcand_r <= thr_mcand_r << 1;
      thr_carry_r[0] <= 1'b0;
      for (int seg = 0; seg < THR_SEGS; seg++) begin
        thr_acc_r[seg] <= thr_sum[seg][THR_SEG_W-1:0];
      end
      for (int seg = 1; seg < THR_SEGS; seg++) begin
        thr_carry_r[seg] <= thr_sum[seg-1][THR_SEG_W];
      end
    end
  end

  // Fold to floor((ECHO_K x noise_t - v_frac) / 2^40), saturated. A lag has
  // v_t > ECHO_K x noise_t exactly when its v_int is above this value.
  assign thr_total = thr_acc_r;
  assign thr_over  = !thr_total[THR_W-1] && (thr_total[THR_W-2:THR_SHIFT+V_INT_W-1] != '0);

  always_ff @(posedge i_clk) begin
    if (thr_fold_r) begin
      thr_r <= thr_over ? THR_SAT : thr_total[THR_SHIFT+:V_INT_W];
    end
  end

  // Drop the entries below the threshold, which form a tail because v_t rises with r
  always_ff @(posedge i_clk) begin
    if (state_r == ECHO_FILTER) begin
      for (int slot = 0; slot < MAX_ECHOES; slot++) begin
        pass_r[slot] <= entry_valid_r[slot] && (entry_r[slot].v_int > thr_r);
      end
    end
  end

  always_comb begin
    pass_count = '0;
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      if (pass_r[slot]) begin
        pass_count = ECHO_CNT_W'(slot + 1);
      end
    end
  end

  // Divide every kept entry at once
  assign div_start = div_launch ? pass_r : '0;

  always_comb begin
    div_wait_nxt = div_wait_r | div_start;
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      if (div_valid[slot]) begin
        div_wait_nxt[slot] = 1'b0;
      end
    end
  end

  generate
    for (genvar slot = 0; slot < MAX_ECHOES; slot++) begin : g_div
      blr_echo_div #(
          .NUM_W(NUM_W),
          .DEN_W(DEN_W)
      ) u_div (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_start(div_start[slot]),
          .i_negative(entry_r[slot].negative),
          .i_num(entry_r[slot].num),
          .i_den(entry_r[slot].den),
          .o_busy(div_busy[slot]),
          .o_valid(div_valid[slot]),
          .o_offset(div_offset[slot])
      );
    end
  endgenerate

  // Fill the list
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      list_r <= '0;
    end else begin
      if (state_r == ECHO_DIVIDE) begin
        list_r.count <= pass_count;
      end
      for (int slot = 0; slot < MAX_ECHOES; slot++) begin
        if (div_wait_r[slot] && div_valid[slot]) begin
          list_r.echoes[slot].lag <= entry_r[slot].lag;
          list_r.echoes[slot].offset <= div_offset[slot];
          list_r.echoes[slot].amplitude <= entry_r[slot].m1;
        end
      end
    end
  end

  assign o_done = (state_r == ECHO_DONE);
  assign o_list = list_r;

  // Assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !beam_open_r);
  a_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> beam_open_r);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_valid_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> state_r == ECHO_COLLECT && !i_start);
  a_lag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_valid_r && state_r == ECHO_COLLECT |-> in_rec_r.lag == next_lag_r);
  a_window_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_first |-> fill_r == 2'd2);
  a_cand_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_valid_r |=> !cand_valid_r);
  a_terms_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cand_valid_r |-> !rise_hi[HI_W] && !fall_hi[HI_W]
                   && {rise_hi, cand_rise_lo_r[LO_W-1:0]} != '0);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done |-> o_list.count <= ECHO_CNT_W'(MAX_ECHOES));
  a_threshold_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) thr_ready_r |-> thr_r >= -1);

  generate
    for (genvar slot = 0; slot < MAX_ECHOES; slot++) begin : g_slot_check
      a_div_idle :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start[slot] |-> !div_busy[slot]);
      a_offset_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       o_done |-> o_list.echoes[slot].offset >= -16'sd128
                       && o_list.echoes[slot].offset <= 16'sd128);
      a_unused_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       o_done && ECHO_CNT_W'(slot) >= o_list.count |-> o_list.echoes[slot] == '0);
      a_list_copy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       o_done && ECHO_CNT_W'(slot) < o_list.count
                       |-> o_list.echoes[slot].lag == entry_r[slot].lag
                       && o_list.echoes[slot].amplitude == entry_r[slot].m1);
      if (slot > 0) begin : g_order
        a_entries_sorted :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
                         entry_valid_r[slot] |-> entry_valid_r[slot-1]
                         && (entry_r[slot-1].peak > entry_r[slot].peak
                         || (entry_r[slot-1].peak == entry_r[slot].peak
                         && entry_r[slot-1].lag < entry_r[slot].lag)));
        a_pass_ordered :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
                         state_r == ECHO_DIVIDE && pass_r[slot] |-> pass_r[slot-1]);
      end
    end
  endgenerate

endmodule
