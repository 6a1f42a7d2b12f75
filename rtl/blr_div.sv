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
  localparam int FIX_PARTS = 3;
  localparam int PART_W = (DIVIDEND_W + 1) / FIX_PARTS;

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
  logic [DIVISOR_W+1:0] divisor3_r, divisor3_nxt;
  logic [DIVISOR_W-1:0] rem_r, rem_nxt;
  logic [DIVIDEND_W-1:0] quo_r, quo_nxt;
  logic signed [DIVIDEND_W:0] result_r, result_nxt;
  logic carry_r, carry_nxt;
  logic [PART_W:0] fix_part;

  logic [DIVISOR_W+1:0] window;
  logic [DIVISOR_W+2:0] trial[3];
  logic [1:0] digit;
  logic [DIVISOR_W-1:0] rem_step;

  // Take two quotient bits per cycle as one radix-4 digit. The remainder with the next two
  // dividend bits is compared with one, two and three times the divisor side by side, so that
  // no subtraction waits for another.
  assign window   = {rem_r, quo_r[DIVIDEND_W-1-:2]};
  assign trial[0] = {1'b0, window} - {2'b00, divisor_r};
  assign trial[1] = {1'b0, window} - {1'b0, divisor_r, 1'b0};
  assign trial[2] = {1'b0, window} - {1'b0, divisor3_r};

  always_comb begin
    if (!trial[2][DIVISOR_W+2]) begin
      digit = 2'd3;
      rem_step = trial[2][DIVISOR_W-1:0];
    end else if (!trial[1][DIVISOR_W+2]) begin
      digit = 2'd2;
      rem_step = trial[1][DIVISOR_W-1:0];
    end else if (!trial[0][DIVISOR_W+2]) begin
      digit = 2'd1;
      rem_step = trial[0][DIVISOR_W-1:0];
    end else begin
      digit = 2'd0;
      rem_step = window[DIVISOR_W-1:0];
    end
  end

  // Round a negative quotient toward minus infinity, -q when exact and ~q otherwise. The
  // quotient is already inverted, so only an increment is left. It runs over the quotient in
  // parts of PART_W bits, one part per cycle from the bottom, with the carry held between them.
  // The carry starts at the sign and counts only for a zero remainder.
  assign fix_part = {1'b0, quo_r[PART_W-1:0]} + (PART_W + 1)'(carry_r && rem_r == '0);

  // Sequence the steps
  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    negative_nxt = negative_r;
    divisor_nxt = divisor_r;
    divisor3_nxt = divisor3_r;
    rem_nxt = rem_r;
    quo_nxt = quo_r;
    result_nxt = result_r;
    carry_nxt = carry_r;
    unique case (state_r)
      DIV_IDLE: begin
        if (i_start) begin
          state_nxt = DIV_RUN;
          count_nxt = COUNT_W'(STEPS - 1);
          negative_nxt = i_negative;
          divisor_nxt = i_divisor;
          divisor3_nxt = {1'b0, i_divisor, 1'b0} + {2'b00, i_divisor};
          rem_nxt = '0;
          quo_nxt = i_dividend;
        end
      end
      DIV_RUN: begin
        // Store the quotient inverted for a negative dividend
        rem_nxt   = rem_step;
        quo_nxt   = {quo_r[DIVIDEND_W-3:0], digit ^ {2{negative_r}}};
        count_nxt = count_r - COUNT_W'(1);
        if (count_r == '0) begin
          state_nxt = DIV_FIX;
          count_nxt = COUNT_W'(FIX_PARTS - 1);
          carry_nxt = negative_r;
        end
      end
      DIV_FIX: begin
        result_nxt = {fix_part[PART_W-1:0], result_r[DIVIDEND_W:PART_W]};
        quo_nxt = {{PART_W{negative_r}}, quo_r[DIVIDEND_W-1:PART_W]};
        carry_nxt = fix_part[PART_W];
        count_nxt = count_r - COUNT_W'(1);
        if (count_r == '0) begin
          state_nxt = DIV_HOLD;
        end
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
    divisor3_r <= divisor3_nxt;
    rem_r <= rem_nxt;
    quo_r <= quo_nxt;
    result_r <= result_nxt;
    carry_r <= carry_nxt;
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
