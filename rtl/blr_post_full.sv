// Full pass, noise and shifts

module blr_post_full
  import blr_pkg::*;
  import blr_post_pkg::*;
#(
    parameter int BLR_RCORR = 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_frame_valid,
    input  logic          [     LAG_W-1:0] i_bg_lo,
    input  logic          [     LAG_W-1:0] i_bg_hi,
    input  logic          [     WIN_W-1:0] i_win_len,
    output logic                           o_frame_done,
    input  logic                           i_lag_valid,
    input  blr_lag_t                       i_lag,
    output logic                           o_lag_ready,
    input  logic                           i_mean_valid,
    input  logic signed   [  MEAN_Q_W-1:0] i_mean_q,
    output logic                           o_mean_take,
    input  logic                           i_noise_idle,
    output logic                           o_noise_start,
    output logic          [DIVIDEND_W-1:0] o_noise_dividend,
    output logic          [     WIN_W-1:0] o_noise_divisor,
    output logic                           o_res_valid,
    output blr_post_res_t                  o_res,
    input  logic                           i_res_take,
    output logic                           o_idle
);

  localparam int FLUSH_CYCLES = 3;
  localparam int ABS_HI_W = 12;
  localparam int ABS_SUM_W = FRAC_W + ABS_HI_W;
  localparam int FRAC_SUM_W = FRAC_W + 1 + ABS_HI_W;
  localparam int INT_LO_W = ABS_SUM_W / 2;
  localparam int DIVIDEND_LO_W = FRAC_W + INT_LO_W;
  localparam int Q2_LO_W = Q2_W / 2;
  localparam longint FIT_HI = 64'sd4294967294;
  localparam longint FIT_LO = -64'sd4294967297;
  localparam logic signed [V_INT_W-1:0] V_MIN = {1'b1, {(V_INT_W - 1) {1'b0}}};
  localparam logic signed [V_INT_W-1:0] V_MAX = {1'b0, {(V_INT_W - 1) {1'b1}}};
  localparam logic signed [Q2_W-1:0] Q2_MIN = {1'b1, {(Q2_W - 1) {1'b0}}};
  localparam logic signed [Q2_W-1:0] Q2_MAX = {1'b0, {(Q2_W - 1) {1'b1}}};

  typedef enum logic [2:0] {
    FULL_IDLE,
    FULL_MEAN,
    FULL_RUN,
    FULL_DRAIN,
    FULL_FLUSH,
    FULL_HAND
  } full_state_e;

  typedef enum logic [1:0] {
    FIN_IDLE,
    FIN_SUM,
    FIN_START,
    FIN_SEARCH
  } fin_state_e;

  typedef struct packed {
    logic hi_greater;
    logic hi_equal;
    logic lo_greater;
  } halves_cmp_t;

  full_state_e state_r, state_nxt;
  logic [BEAM_W-1:0] beam_r, beam_nxt;
  logic [1:0] flush_r, flush_nxt;
  logic first_r, first_nxt;
  logic accept;
  logic mean_load;
  logic hand;

  // Beam constants
  logic signed [MEAN_INT_W-1:0] mean_int_r;
  logic [FRAC_W-1:0] mean_frac_r;
  logic mean_up_r;
  logic signed [V_INT_W-1:0] mean_ceil_r;
  logic [FRAC_W-1:0] v_frac_r;
  logic [FRAC_W:0] neg_frac_r;

  // Input and two difference stages
  logic in_valid_r;
  logic signed [XF_W-1:0] in_value_r;
  logic [LAG_W-1:0] in_lag_r;
  logic in_last_r;
  logic d_valid_r;
  logic [LAG_W-1:0] d_lag_r;
  logic d_last_r;
  logic v_valid_r;
  logic signed [V_INT_W-1:0] v_int_r;
  // The lag feeds the range-correction multiplier only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LAG_W-1:0] v_lag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic v_last_r;
  logic v_window_r;

  // Window sums of |v_t|
  logic abs_valid_r;
  logic [FRAC_W-1:0] abs_int_r;
  logic [FRAC_W:0] abs_frac_r;
  logic signed [ABS_SUM_W-1:0] abs_int_sum;
  logic signed [FRAC_SUM_W-1:0] abs_frac_sum;
  logic abs_int_settled;
  logic abs_frac_settled;

  // Extremes
  logic signed [V_INT_W-1:0] v_max_r, v_min_r;
  logic signed [Q2_W-1:0] q2_max_r, q2_min_r;
  logic tail;
  logic tail_seen_r, tail_seen_nxt;

  // Finish unit
  fin_state_e fin_state_r, fin_state_nxt;
  logic signed [Q1_W-1:0] fin_q1_max_r, fin_q1_min_r;
  logic signed [Q2_W-1:0] fin_q2_max_r, fin_q2_min_r;
  logic [SHIFT1_W-1:0] fin_shift1_r;
  logic [SHIFT2_W-1:0] fin_shift2_r;
  logic [DIVIDEND_W-1:0] fin_dividend_r;
  logic [DIVIDEND_LO_W:0] dividend_lo;
  logic dividend_carry_r;
  logic [WIN_W-1:0] fin_divisor_r;
  blr_post_res_t fin_res_r;
  logic fit1, fit2;
  logic res_valid_r, res_valid_nxt;
  blr_post_res_t res_r;

  assign accept = i_lag_valid && o_lag_ready;

  // Sequence the beams
  always_comb begin
    state_nxt = state_r;
    beam_nxt = beam_r;
    flush_nxt = flush_r;
    first_nxt = first_r;
    tail_seen_nxt = tail_seen_r || tail;
    mean_load = 1'b0;
    hand = 1'b0;
    o_frame_done = 1'b0;
    unique case (state_r)
      FULL_IDLE: begin
        if (i_frame_valid) begin
          state_nxt = FULL_MEAN;
          beam_nxt  = '0;
        end
      end
      FULL_MEAN: begin
        if (i_mean_valid) begin
          mean_load = 1'b1;
          first_nxt = 1'b1;
          tail_seen_nxt = 1'b0;
          state_nxt = FULL_RUN;
        end
      end
      FULL_RUN: begin
        if (accept) begin
          first_nxt = 1'b0;
          if (i_lag.last) begin
            state_nxt = FULL_DRAIN;
          end
        end
      end
      FULL_DRAIN: begin
        if (tail_seen_r) begin
          state_nxt = FULL_FLUSH;
          flush_nxt = 2'(FLUSH_CYCLES - 1);
        end
      end
      FULL_FLUSH: begin
        flush_nxt = flush_r - 2'd1;
        if (flush_r == '0) begin
          state_nxt = FULL_HAND;
        end
      end
      FULL_HAND: begin
        if (fin_state_r == FIN_IDLE) begin
          hand = 1'b1;
          beam_nxt = beam_r + 1'b1;
          if (beam_r == BEAM_W'(NUM_BEAMS - 1)) begin
            o_frame_done = 1'b1;
            state_nxt = FULL_IDLE;
          end else begin
            state_nxt = FULL_MEAN;
          end
        end
      end
      default: state_nxt = FULL_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FULL_IDLE;
      beam_r <= '0;
      flush_r <= '0;
      first_r <= 1'b0;
      tail_seen_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      beam_r <= beam_nxt;
      flush_r <= flush_nxt;
      first_r <= first_nxt;
      tail_seen_r <= tail_seen_nxt;
    end
  end

  assign o_lag_ready = (state_r == FULL_RUN);
  assign o_mean_take = mean_load;

  // Split the mean into the integer and fraction of v_t
  always_ff @(posedge i_clk) begin
    if (mean_load) begin
      mean_int_r <= i_mean_q[MEAN_Q_W-1:FRAC_W];
      mean_frac_r <= i_mean_q[FRAC_W-1:0];
      mean_up_r <= (i_mean_q[FRAC_W-1:0] != '0);
      v_frac_r <= -i_mean_q[FRAC_W-1:0];
      neg_frac_r <= (i_mean_q[FRAC_W-1:0] == '0) ? {1'b1, {FRAC_W{1'b0}}} : {1'b0, i_mean_q[FRAC_W-1:0]};
    end
  end

  // Round the mean up a cycle after the load. The first lag reaches the subtraction one cycle
  // later still.
  always_ff @(posedge i_clk) begin
    mean_ceil_r <= V_INT_W'(mean_int_r) + V_INT_W'(mean_up_r);
  end

  // Register the stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      d_valid_r  <= 1'b0;
      v_valid_r  <= 1'b0;
    end else begin
      in_valid_r <= accept;
      d_valid_r  <= in_valid_r;
      v_valid_r  <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    in_value_r <= i_lag.value;
    in_lag_r   <= i_lag.lag;
    in_last_r  <= i_lag.last;
  end

  // Subtract the mean over two cycles
  blr_post_sub u_sub (
      .i_clk      (i_clk),
      .i_value    (in_value_r),
      .i_mean_ceil(mean_ceil_r),
      .o_v_int    (v_int_r)
  );

  always_ff @(posedge i_clk) begin
    d_lag_r  <= in_lag_r;
    d_last_r <= in_last_r;
  end

  always_ff @(posedge i_clk) begin
    v_lag_r <= d_lag_r;
    v_last_r <= d_last_r;
    v_window_r <= (d_lag_r >= i_bg_lo) && (d_lag_r <= i_bg_hi);
  end

  // Add |v_t| over the window as integer and fraction sums. A negative v_t adds ~v_int and
  // 2^40 - v_frac, so that no lag needs a full-width negation. The terms are registered because
  // the sign bit alone selects about 80 bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_valid_r <= 1'b0;
    end else begin
      abs_valid_r <= v_valid_r && v_window_r;
    end
  end

  always_ff @(posedge i_clk) begin
    abs_int_r  <= v_int_r[V_INT_W-1] ? ~v_int_r[FRAC_W-1:0] : v_int_r[FRAC_W-1:0];
    abs_frac_r <= v_int_r[V_INT_W-1] ? neg_frac_r : {1'b0, v_frac_r};
  end

  blr_post_acc #(
      .LO_W(FRAC_W),
      .HI_W(ABS_HI_W)
  ) u_abs_int (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(mean_load),
      .i_valid(abs_valid_r),
      .i_value(abs_int_r),
      .i_negative(1'b0),
      .o_sum(abs_int_sum),
      .o_settled(abs_int_settled)
  );

  blr_post_acc #(
      .LO_W(FRAC_W + 1),
      .HI_W(ABS_HI_W)
  ) u_abs_frac (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(mean_load),
      .i_valid(abs_valid_r),
      .i_value(abs_frac_r),
      .i_negative(1'b0),
      .o_sum(abs_frac_sum),
      .o_settled(abs_frac_settled)
  );

  // Track the extremes of v_t
  always_ff @(posedge i_clk) begin
    if (mean_load) begin
      v_max_r <= V_MIN;
      v_min_r <= V_MAX;
    end else if (v_valid_r) begin
      if (v_int_r > v_max_r) begin
        v_max_r <= v_int_r;
      end
      if (v_int_r < v_min_r) begin
        v_min_r <= v_int_r;
      end
    end
  end

  // Compare two words in an upper signed and a lower unsigned half
  function automatic halves_cmp_t compare_halves(input logic signed [Q2_W-1:0] a,
                                                 input logic signed [Q2_W-1:0] b);
    compare_halves.hi_greater = $signed(a[Q2_W-1:Q2_LO_W]) > $signed(b[Q2_W-1:Q2_LO_W]);
    compare_halves.hi_equal   = (a[Q2_W-1:Q2_LO_W] == b[Q2_W-1:Q2_LO_W]);
    compare_halves.lo_greater = (a[Q2_LO_W-1:0] > b[Q2_LO_W-1:0]);
  endfunction

  function automatic logic greater(input halves_cmp_t cmp);
    return cmp.hi_greater || (cmp.hi_equal && cmp.lo_greater);
  endfunction

  // Track the extremes of v_t x d^2
  generate
    if (BLR_RCORR != 0) begin : g_rcorr
      logic mul_valid;
      // The fit test needs the product in half-LSB units only
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [PROD_W-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */
      logic mul_last;
      logic signed [Q2_W-1:0] q2;
      logic q2_valid_r;
      logic signed [Q2_W-1:0] q2_r;
      halves_cmp_t max_vs_ext_r, max_vs_prev_r;
      halves_cmp_t min_vs_ext_r, min_vs_prev_r;
      logic max_won_r, min_won_r;
      logic max_wins, min_wins;

      blr_post_mul #(
          .TAG_W(1)
      ) u_mul (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(v_valid_r),
          .i_v_int(v_int_r),
          .i_v_frac(v_frac_r),
          .i_lag(v_lag_r),
          .i_tag(v_last_r),
          .o_valid(mul_valid),
          .o_product(product),
          .o_tag(mul_last)
      );

      assign q2 = product[PROD_W-1:FRAC_W-1];

      // Compare each product in halves with the extremes and with the product before it, and
      // update the extremes a cycle later. Where the product before has just replaced an extreme,
      // the comparison with that product decides.
      always_ff @(posedge i_clk) begin
        q2_r <= q2;
        max_vs_ext_r <= compare_halves(q2, q2_max_r);
        max_vs_prev_r <= compare_halves(q2, q2_r);
        min_vs_ext_r <= compare_halves(q2_min_r, q2);
        min_vs_prev_r <= compare_halves(q2_r, q2);
      end

      assign max_wins = q2_valid_r && greater(max_won_r ? max_vs_prev_r : max_vs_ext_r);
      assign min_wins = q2_valid_r && greater(min_won_r ? min_vs_prev_r : min_vs_ext_r);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          q2_valid_r <= 1'b0;
          max_won_r  <= 1'b0;
          min_won_r  <= 1'b0;
        end else begin
          q2_valid_r <= mul_valid;
          max_won_r  <= max_wins && !mean_load;
          min_won_r  <= min_wins && !mean_load;
        end
      end

      always_ff @(posedge i_clk) begin
        if (mean_load) begin
          q2_max_r <= Q2_MIN;
          q2_min_r <= Q2_MAX;
        end else begin
          if (max_wins) begin
            q2_max_r <= q2_r;
          end
          if (min_wins) begin
            q2_min_r <= q2_r;
          end
        end
      end

      assign tail = mul_valid && mul_last;
    end else begin : g_no_rcorr
      assign q2_max_r = '0;
      assign q2_min_r = '0;
      assign tail = v_valid_r && v_last_r;
    end
  endgenerate

  // Search the shifts while the noise divides. In half-LSB units a rounded extreme fits 32 bits
  // exactly when it lies in [-2^32 - 1, 2^32 - 2], ties at both ends included.
  always_comb begin
    fin_state_nxt = fin_state_r;
    res_valid_nxt = res_valid_r && !i_res_take;
    o_noise_start = 1'b0;
    fit1 = (fin_q1_max_r <= Q1_W'(FIT_HI)) && (fin_q1_min_r >= Q1_W'(FIT_LO));
    fit2 = (fin_q2_max_r <= Q2_W'(FIT_HI)) && (fin_q2_min_r >= Q2_W'(FIT_LO));
    unique case (fin_state_r)
      FIN_IDLE: begin
        if (hand) begin
          fin_state_nxt = FIN_SUM;
        end
      end
      FIN_SUM: begin
        fin_state_nxt = FIN_START;
      end
      FIN_START: begin
        if (i_noise_idle && !res_valid_r) begin
          o_noise_start = 1'b1;
          fin_state_nxt = FIN_SEARCH;
        end
      end
      FIN_SEARCH: begin
        if (fit1 && fit2) begin
          res_valid_nxt = 1'b1;
          fin_state_nxt = FIN_IDLE;
        end
      end
      default: fin_state_nxt = FIN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_state_r <= FIN_IDLE;
      res_valid_r <= 1'b0;
    end else begin
      fin_state_r <= fin_state_nxt;
      res_valid_r <= res_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hand) begin
      fin_q1_max_r <= {v_max_r, v_frac_r[FRAC_W-1]};
      fin_q1_min_r <= {v_min_r, v_frac_r[FRAC_W-1]};
      fin_q2_max_r <= q2_max_r;
      fin_q2_min_r <= q2_min_r;
      fin_shift1_r <= '0;
      fin_shift2_r <= '0;
      fin_divisor_r <= i_win_len;
      fin_res_r.beam <= beam_r;
      fin_res_r.mean_int <= mean_int_r;
      fin_res_r.mean_frac <= mean_frac_r;
      fin_res_r.mean_ceil <= mean_ceil_r;
      fin_res_r.v_frac <= v_frac_r;
      fin_res_r.shift1 <= '0;
      fin_res_r.shift2 <= '0;
    end else if (fin_state_r == FIN_SEARCH) begin
      if (!fit1) begin
        fin_q1_max_r <= fin_q1_max_r >>> 1;
        fin_q1_min_r <= fin_q1_min_r >>> 1;
        fin_shift1_r <= fin_shift1_r + 1'b1;
      end
      if (!fit2) begin
        fin_q2_max_r <= fin_q2_max_r >>> 1;
        fin_q2_min_r <= fin_q2_min_r >>> 1;
        fin_shift2_r <= fin_shift2_r + 1'b1;
      end
    end
  end

  // Add the window sums into the noise dividend, the upper part with its carry a cycle later
  assign dividend_lo = {1'b0, abs_int_sum[INT_LO_W-1:0], {FRAC_W{1'b0}}}
      + {{(DIVIDEND_LO_W + 1 - FRAC_SUM_W) {1'b0}}, abs_frac_sum};

  always_ff @(posedge i_clk) begin
    if (hand) begin
      fin_dividend_r   <= {abs_int_sum[ABS_SUM_W-1:INT_LO_W], dividend_lo[DIVIDEND_LO_W-1:0]};
      dividend_carry_r <= dividend_lo[DIVIDEND_LO_W];
    end else if (fin_state_r == FIN_SUM) begin
      fin_dividend_r[DIVIDEND_W-1:DIVIDEND_LO_W] <= fin_dividend_r[DIVIDEND_W-1:DIVIDEND_LO_W]
          + (DIVIDEND_W - DIVIDEND_LO_W)'(dividend_carry_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fin_state_r == FIN_SEARCH && fit1 && fit2) begin
      res_r <= fin_res_r;
      res_r.shift1 <= fin_shift1_r;
      res_r.shift2 <= fin_shift2_r;
    end
  end

  assign o_noise_dividend = fin_dividend_r;
  assign o_noise_divisor = fin_divisor_r;
  assign o_res_valid = res_valid_r;
  assign o_res = res_r;
  assign o_idle = (state_r == FULL_IDLE) && (fin_state_r == FIN_IDLE) && !res_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic past_rst_n_r;

  // Sample the reset for the properties that look one cycle back
  // After a reset of one cycle, their look back still sees the state from before it, so they skip
  // that cycle. disable iff takes current values, so they read this register through $sampled.
  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
  end

  a_beam_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_lag.beam == beam_r);
  a_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_lag.first == first_r);
  a_shift1_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fin_state_r == FIN_SEARCH |-> fin_shift1_r <= SHIFT1_W'(SHIFT1_MAX));
  a_shift2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fin_state_r == FIN_SEARCH |-> fin_shift2_r <= SHIFT2_W'(SHIFT2_MAX));
  a_res_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_take |-> res_valid_r);
  a_sums_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hand |-> !abs_valid_r && abs_int_settled && abs_frac_settled);
  // Verible splits system calls inside properties, so this one keeps its own layout.
  // verilog_format: off
  a_ceil_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
                   in_valid_r |-> !$past(mean_load));
  // verilog_format: on
  a_mean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mean_load |-> i_mean_q[MEAN_Q_W-1] == i_mean_q[MEAN_Q_W-2]);
`endif

endmodule
