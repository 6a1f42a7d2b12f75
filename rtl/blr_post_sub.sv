// Bichir-LRP mean subtraction

module blr_post_sub
  import blr_pkg::*;
  import blr_post_pkg::*;
(
    input  logic                      i_clk,
    input  logic signed [   XF_W-1:0] i_value,
    input  logic signed [V_INT_W-1:0] i_mean_ceil,
    output logic signed [V_INT_W-1:0] o_v_int
);

  localparam int V_LO_W = V_INT_W / 2;
  localparam int V_HI_W = V_INT_W - V_LO_W;

  logic signed [V_INT_W-1:0] value_wide;
  logic [V_LO_W:0] low_r;
  logic [V_HI_W-1:0] high_r;

  assign value_wide = V_INT_W'(i_value);

  // Subtract the lower half first, then the upper half with its borrow, so no
  // 41-bit carry chain sits in one cycle
  always_ff @(posedge i_clk) begin
    low_r  <= {1'b0, value_wide[V_LO_W-1:0]} - {1'b0, i_mean_ceil[V_LO_W-1:0]};
    high_r <= value_wide[V_INT_W-1:V_LO_W];
  end

  always_ff @(posedge i_clk) begin
    o_v_int <= {high_r - i_mean_ceil[V_INT_W-1:V_LO_W] - V_HI_W'(low_r[V_LO_W]), low_r[V_LO_W-1:0]};
  end

endmodule
