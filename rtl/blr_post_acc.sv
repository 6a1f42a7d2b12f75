// Split running sum

module blr_post_acc #(
    parameter int LO_W = 40,
    parameter int HI_W = 13
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_valid,
    input  logic        [     LO_W-1:0] i_value,
    input  logic                        i_negative,
    output logic signed [LO_W+HI_W-1:0] o_sum,
    output logic                        o_settled
);

  localparam int LOW_W = LO_W / 2;
  localparam int MID_W = LO_W - LOW_W;

  logic [LOW_W-1:0] low_r, low_nxt;
  logic [MID_W-1:0] mid_r, mid_nxt;
  logic [HI_W-1:0] hi_r, hi_nxt;
  logic low_carry_r, low_carry_nxt;
  logic mid_carry_r, mid_carry_nxt;
  logic borrow_r, borrow_nxt;
  logic [MID_W-1:0] mid_value;
  logic [  LOW_W:0] low_sum;
  logic [  MID_W:0] mid_sum;

  // Add the two low parts now and fold each carry and the sign weight into the part above it
  // next cycle. A carry into the middle part still folds in while no value arrives.
  assign mid_value = i_valid ? i_value[LO_W-1:LOW_W] : '0;
  assign low_sum   = {1'b0, low_r} + {1'b0, i_value[LOW_W-1:0]};
  assign mid_sum   = {1'b0, mid_r} + {1'b0, mid_value} + (MID_W + 1)'(low_carry_r);

  always_comb begin
    low_nxt = low_r;
    mid_nxt = mid_sum[MID_W-1:0];
    hi_nxt = hi_r + HI_W'(mid_carry_r) - HI_W'(borrow_r);
    low_carry_nxt = 1'b0;
    mid_carry_nxt = mid_sum[MID_W];
    borrow_nxt = 1'b0;
    if (i_clear) begin
      low_nxt = '0;
      mid_nxt = '0;
      hi_nxt = '0;
      mid_carry_nxt = 1'b0;
    end else if (i_valid) begin
      low_nxt = low_sum[LOW_W-1:0];
      low_carry_nxt = low_sum[LOW_W];
      borrow_nxt = i_negative;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r <= '0;
      mid_r <= '0;
      hi_r <= '0;
      low_carry_r <= 1'b0;
      mid_carry_r <= 1'b0;
      borrow_r <= 1'b0;
    end else begin
      low_r <= low_nxt;
      mid_r <= mid_nxt;
      hi_r <= hi_nxt;
      low_carry_r <= low_carry_nxt;
      mid_carry_r <= mid_carry_nxt;
      borrow_r <= borrow_nxt;
    end
  end

  // The sum holds every value from the third cycle after it on, once no carry is pending
  assign o_sum = {hi_r, mid_r, low_r};
  assign o_settled = !low_carry_r && !mid_carry_r && !borrow_r;

  // Assertions
  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_valid);

endmodule
