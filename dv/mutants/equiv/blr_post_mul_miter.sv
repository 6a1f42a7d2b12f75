// Range-correction product against its mutant

module blr_post_mul_miter
  import blr_pkg::*;
  import blr_post_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_valid,
    input logic signed [V_INT_W-1:0] i_v_int,
    input logic        [ FRAC_W-1:0] i_v_frac,
    input logic        [  LAG_W-1:0] i_lag,
    input logic                      i_tag
);

  localparam int SETTLE = MUL_LAT + 1;

  logic gold_valid;
  logic signed [PROD_W-1:0] gold_product;
  logic gold_tag;
  logic mutant_valid;
  logic signed [PROD_W-1:0] mutant_product;
  logic mutant_tag;
  logic [3:0] age_r;

  blr_post_mul u_gold (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_v_int  (i_v_int),
      .i_v_frac (i_v_frac),
      .i_lag    (i_lag),
      .i_tag    (i_tag),
      .o_valid  (gold_valid),
      .o_product(gold_product),
      .o_tag    (gold_tag)
  );

  blr_post_mul_mutant u_mutant (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_v_int  (i_v_int),
      .i_v_frac (i_v_frac),
      .i_lag    (i_lag),
      .i_tag    (i_tag),
      .o_valid  (mutant_valid),
      .o_product(mutant_product),
      .o_tag    (mutant_tag)
  );

  // Count cycles until every pipeline stage has been loaded once. The product
  // pipeline has no reset, so the two copies only agree from then on.
  initial age_r = '0;

  always_ff @(posedge i_clk) begin
    if (age_r != 4'(SETTLE)) begin
      age_r <= age_r + 4'(1);
    end
  end

  // Start both copies from reset and compare every output once settled
  always_comb begin
    if (age_r == '0) begin
      assume (!i_rst_n);
    end
    if (age_r == 4'(SETTLE)) begin
      assert (gold_valid == mutant_valid);
      assert (gold_product == mutant_product);
      assert (gold_tag == mutant_tag);
    end
  end

endmodule
