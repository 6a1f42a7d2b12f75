// Echo offset divider

module blr_echo_div
  import blr_pkg::*;
#(
    parameter int NUM_W = XF_W,
    parameter int DEN_W = XF_W + 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_negative,
    input  logic        [NUM_W-1:0] i_num,
    input  logic        [DEN_W-1:0] i_den,
    output logic                    o_busy,
    output logic                    o_valid,
    output logic signed [OFF_W-1:0] o_offset
);

  localparam int QUO_W = 8;
  localparam int QUO_MAX = 128;
  localparam int STEP_W = $clog2(QUO_W);
  localparam int REM_W = DEN_W + 1;
  localparam int LO_W = REM_W / 2;
  localparam int HI_W = REM_W - LO_W;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_LOW,
    DIV_HIGH
  } div_state_e;

  div_state_e state_r, state_nxt;
  logic [STEP_W-1:0] step_r, step_nxt;
  logic valid_r, valid_nxt;

  logic negative_r;
  logic [REM_W-1:0] rem_r, rem_nxt;
  logic [QUO_W-1:0] quo_r, quo_nxt;
  logic [LO_W-1:0] low_r;
  logic borrow_r;

  logic [REM_W-1:0] den_wide;
  logic [LO_W:0] low_trial;
  logic [HI_W:0] high_trial;
  logic fits;

  // Subtract the denominator in two halves, one cycle each, to keep the carry chains short
  assign den_wide = REM_W'(i_den);
  assign low_trial = {1'b0, rem_r[LO_W-1:0]} - {1'b0, den_wide[LO_W-1:0]};
  assign high_trial = {1'b0, rem_r[REM_W-1:LO_W]} - {1'b0, den_wide[REM_W-1:LO_W]}
      - (HI_W + 1)'(borrow_r);
  assign fits = !high_trial[HI_W];

  // Sequence the quotient bits, the first without a shift because the numerator never exceeds
  // the denominator
  always_comb begin
    state_nxt = state_r;
    step_nxt  = step_r;
    valid_nxt = 1'b0;
    rem_nxt   = rem_r;
    quo_nxt   = quo_r;
    unique case (state_r)
      DIV_IDLE: begin
        if (i_start) begin
          state_nxt = DIV_LOW;
          step_nxt  = STEP_W'(QUO_W - 1);
          rem_nxt   = REM_W'(i_num);
          quo_nxt   = '0;
        end
      end
      DIV_LOW: begin
        state_nxt = DIV_HIGH;
      end
      DIV_HIGH: begin
        if (fits) begin
          rem_nxt = {high_trial[HI_W-2:0], low_r, 1'b0};
        end else begin
          rem_nxt = {rem_r[REM_W-2:0], 1'b0};
        end
        quo_nxt  = {quo_r[QUO_W-2:0], fits};
        step_nxt = step_r - STEP_W'(1);
        if (step_r == '0) begin
          state_nxt = DIV_IDLE;
          valid_nxt = 1'b1;
        end else begin
          state_nxt = DIV_LOW;
        end
      end
      default: state_nxt = DIV_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DIV_IDLE;
      step_r  <= '0;
      valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      step_r  <= step_nxt;
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DIV_IDLE && i_start) begin
      negative_r <= i_negative;
    end
    rem_r <= rem_nxt;
    quo_r <= quo_nxt;
    low_r <= low_trial[LO_W-1:0];
    borrow_r <= low_trial[LO_W];
  end

  // Apply the sign
  assign o_busy   = (state_r != DIV_IDLE);
  assign o_valid  = valid_r;
  assign o_offset = negative_r ? -OFF_W'(quo_r) : OFF_W'(quo_r);

  // Assertions
`ifndef SYNTHESIS
  logic past_rst_n_r;

  // Sample the reset for the properties that look one cycle back
  // After a reset of one cycle, their look back still sees the state from before it, so they skip
  // that cycle. disable iff takes current values, so they read this register through $sampled.
  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_den_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_den != '0);
  a_num_le_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> DEN_W'(i_num) <= i_den);
  // Verible splits system calls inside properties, so this one keeps its own layout.
  // verilog_format: off
  a_den_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
                   o_busy |-> $stable(i_den));
  // verilog_format: on
  a_rem_below_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> rem_r < {i_den, 1'b0});
  a_quo_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> quo_r <= QUO_W'(QUO_MAX));
`endif

endmodule
