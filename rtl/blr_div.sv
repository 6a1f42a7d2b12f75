// Radix-4 restoring divider

module blr_div #(
    parameter int DIVIDEND_W = 92,
    parameter int DIVISOR_W  = 13
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic                         i_negative,
    input  logic        [DIVIDEND_W-1:0] i_dividend,
    input  logic        [ DIVISOR_W-1:0] i_divisor,
    output logic                         o_idle,
    output logic                         o_valid,
    input  logic                         i_take,
    output logic signed [  DIVIDEND_W:0] o_quotient
);

  localparam int STEPS = DIVIDEND_W / 2;
  localparam int COUNT_W = $clog2(STEPS + 1);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_RUN,
    DIV_FIX,
    DIV_HOLD
  } div_state_e;

  div_state_e state_r, state_nxt;
  logic [COUNT_W-1:0] count_r, count_nxt;
  logic negative_r, negative_nxt;
  logic [DIVISOR_W-1:0] divisor_r, divisor_nxt;
  logic [DIVISOR_W-1:0] rem_r, rem_nxt;
  logic [DIVIDEND_W-1:0] quo_r, quo_nxt;
  logic signed [DIVIDEND_W:0] result_r, result_nxt;

  logic [DIVISOR_W-1:0] rem_step[3];
  logic [DIVIDEND_W-1:0] quo_step[3];
  logic [DIVISOR_W:0] shifted[2];
  logic [DIVISOR_W+1:0] trial[2];

  // Take two quotient bits per cycle
  always_comb begin
    rem_step[0] = rem_r;
    quo_step[0] = quo_r;
    for (int step = 0; step < 2; step++) begin
      shifted[step] = {rem_step[step], quo_step[step][DIVIDEND_W-1]};
      trial[step]   = {1'b0, shifted[step]} - {2'b00, divisor_r};
      if (!trial[step][DIVISOR_W+1]) begin
        rem_step[step+1] = trial[step][DIVISOR_W-1:0];
        quo_step[step+1] = {quo_step[step][DIVIDEND_W-2:0], 1'b1};
      end else begin
        rem_step[step+1] = shifted[step][DIVISOR_W-1:0];
        quo_step[step+1] = {quo_step[step][DIVIDEND_W-2:0], 1'b0};
      end
    end
  end

  // Sequence the steps
  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    negative_nxt = negative_r;
    divisor_nxt = divisor_r;
    rem_nxt = rem_r;
    quo_nxt = quo_r;
    result_nxt = result_r;
    unique case (state_r)
      DIV_IDLE: begin
        if (i_start) begin
          state_nxt = DIV_RUN;
          count_nxt = COUNT_W'(STEPS - 1);
          negative_nxt = i_negative;
          divisor_nxt = i_divisor;
          rem_nxt = '0;
          quo_nxt = i_dividend;
        end
      end
      DIV_RUN: begin
        rem_nxt   = rem_step[2];
        quo_nxt   = quo_step[2];
        count_nxt = count_r - COUNT_W'(1);
        if (count_r == '0) begin
          state_nxt = DIV_FIX;
        end
      end
      DIV_FIX: begin
        // Round a negative quotient toward minus infinity
        if (!negative_r) begin
          result_nxt = {1'b0, quo_r};
        end else if (rem_r != '0) begin
          result_nxt = ~{1'b0, quo_r};
        end else begin
          result_nxt = ~{1'b0, quo_r} + 1'b1;
        end
        state_nxt = DIV_HOLD;
      end
      DIV_HOLD: begin
        if (i_take) begin
          state_nxt = DIV_IDLE;
        end
      end
      default: state_nxt = DIV_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DIV_IDLE;
      count_r <= '0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    negative_r <= negative_nxt;
    divisor_r <= divisor_nxt;
    rem_r <= rem_nxt;
    quo_r <= quo_nxt;
    result_r <= result_nxt;
  end

  assign o_idle = (state_r == DIV_IDLE);
  assign o_valid = (state_r == DIV_HOLD);
  assign o_quotient = result_r;

  // Assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == DIV_IDLE);
  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_divisor != '0);
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> state_r == DIV_HOLD);
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_take |=> o_valid && $stable(
      o_quotient
  ));

endmodule
