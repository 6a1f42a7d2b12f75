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
    output logic signed [LO_W+HI_W-1:0] o_sum
);

  logic [LO_W-1:0] lo_r, lo_nxt;
  logic [HI_W-1:0] hi_r, hi_nxt;
  logic carry_r, carry_nxt;
  logic borrow_r, borrow_nxt;
  logic [LO_W:0] lo_sum;

  // Add the low part now and fold its carry and the sign weight into the high part next cycle
  assign lo_sum = {1'b0, lo_r} + {1'b0, i_value};

  always_comb begin
    lo_nxt = lo_r;
    hi_nxt = hi_r + HI_W'(carry_r) - HI_W'(borrow_r);
    carry_nxt = 1'b0;
    borrow_nxt = 1'b0;
    if (i_clear) begin
      lo_nxt = '0;
      hi_nxt = '0;
    end else if (i_valid) begin
      lo_nxt = lo_sum[LO_W-1:0];
      carry_nxt = lo_sum[LO_W];
      borrow_nxt = i_negative;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_r <= '0;
      hi_r <= '0;
      carry_r <= 1'b0;
      borrow_r <= 1'b0;
    end else begin
      lo_r <= lo_nxt;
      hi_r <= hi_nxt;
      carry_r <= carry_nxt;
      borrow_r <= borrow_nxt;
    end
  end

  assign o_sum = {hi_r, lo_r};

  // Assertions
  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_valid);

endmodule
