// Cover points of post-processing and the echo detector

module blr_cover_post (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_idle
);

  cov_reset_busy_post :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && !o_idle);

endmodule

// Block exponents and ties
module blr_cover_post_out
  import blr_pkg::*;
  import blr_post_pkg::*;
#(
    parameter int BLR_RCORR = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_res_take,
    input blr_post_res_t i_res,
    input logic round_valid,
    input logic diag,
    input logic half1,
    input logic low_zero1,
    input logic odd1
);

  logic tie1;

  cov_p1_shift_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_res_take && i_res.shift1 == '0);
  cov_p1_shift_above_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_res_take && i_res.shift1 != '0);

  // A tie is a discarded part inside the tie window, rounded to even
  assign tie1 = round_valid && !diag && half1 && low_zero1;

  cov_p1_tie_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tie1 && odd1);
  cov_p1_tie_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tie1 && !odd1);

  // Reach into the range-correction rounder of the bound unit, which only this build has
  if (BLR_RCORR != 0) begin : g_p2
    logic tie2;
    logic odd2;

    assign tie2 = round_valid && !diag && g_rcorr.u_round2.half_r && g_rcorr.u_round2.low_zero_r;
    assign odd2 = g_rcorr.u_round2.keep_r[0];

    cov_p2_shift_zero :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) o_res_take && i_res.shift2 == '0);
    cov_p2_shift_above_zero :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) o_res_take && i_res.shift2 != '0);
    cov_p2_tie_up :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) tie2 && odd2);
    cov_p2_tie_down :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) tie2 && !odd2);
  end

endmodule

// Echo lists
module blr_cover_echo
  import blr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_valid,
    input logic [LAG_W-1:0] i_lag,
    input logic signed [XF_W:0] i_v_int,
    input logic i_last,
    input logic o_done,
    input blr_echo_list_t o_list,
    input logic insert,
    input logic signed [XF_W:0] threshold,
    input logic busy
);

  localparam int INSERT_W = 4;

  logic [LAG_W-1:0] last_lag_r;
  logic [INSERT_W-1:0] inserts_r;
  logic signed [XF_W:0] previous_r;
  logic signed [XF_W:0] pair_r;
  logic signed [XF_W:0] pair_low;
  logic first_r;
  logic [MAX_ECHOES-1:0] at_zero;
  logic [MAX_ECHOES-1:0] at_last;

  assign pair_low = (i_v_int < previous_r) ? i_v_int : previous_r;

  // Track the last lag, the maxima seen and the highest pair of neighbouring lags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      inserts_r <= '0;
      pair_r <= {1'b1, {XF_W{1'b0}}};
      first_r <= 1'b1;
      previous_r <= '0;
    end else begin
      if (insert && inserts_r != '1) begin
        inserts_r <= inserts_r + INSERT_W'(1);
      end
      if (i_valid) begin
        previous_r <= i_v_int;
        first_r <= 1'b0;
        if (!first_r && pair_low > pair_r) begin
          pair_r <= pair_low;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_last) begin
      last_lag_r <= i_lag;
    end
  end

  always_comb begin
    for (int j = 0; j < MAX_ECHOES; j++) begin
      at_zero[j] = (ECHO_CNT_W'(j) < o_list.count) && (o_list.echoes[j].lag == '0);
      at_last[j] = (ECHO_CNT_W'(j) < o_list.count) && (o_list.echoes[j].lag == last_lag_r);
    end
  end

  cov_echo_lag_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && |at_zero);
  cov_echo_lag_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && |at_last);
  cov_echo_adjacent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_done && o_list.count != '0 && pair_r > threshold);
  cov_echo_four :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_done && o_list.count == ECHO_CNT_W'(MAX_ECHOES));
  cov_echo_more_than_four :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  o_done && o_list.count == ECHO_CNT_W'(MAX_ECHOES)
                  && inserts_r > INSERT_W'(MAX_ECHOES));

  cov_reset_busy_echo :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && busy);

endmodule

bind blr_post blr_cover_post u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_idle (o_idle)
);

bind blr_post_out blr_cover_post_out #(
    .BLR_RCORR(BLR_RCORR)
) u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .o_res_take (o_res_take),
    .i_res      (i_res),
    .round_valid(r_valid_r[0]),
    .diag       (diag_r),
    .half1      (u_round1.half_r),
    .low_zero1  (u_round1.low_zero_r),
    .odd1       (u_round1.keep_r[0])
);

bind blr_echo blr_cover_echo u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_start  (i_start),
    .i_valid  (i_valid),
    .i_lag    (i_lag),
    .i_v_int  (i_v_int),
    .i_last   (i_last),
    .o_done   (o_done),
    .o_list   (o_list),
    .insert   (ins_valid_r),
    .threshold(thr_r),
    .busy     (state_r != ECHO_IDLE)
);
