// Mantissa rounding with the tie window

module blr_post_round
  import blr_pkg::*;
#(
    parameter int IN_W = 81,
    parameter int SHIFT_W = 4
) (
    input  logic                      i_clk,
    input  logic signed [   IN_W-1:0] i_value,
    input  logic        [SHIFT_W-1:0] i_shift,
    output logic signed [ MANT_W-1:0] o_mant,
    output logic                      o_fits
);

  localparam int KEEP_W = MANT_W + 2;
  localparam int TIE_LSB = FRAC_W - 16;
  localparam int HALF_W = IN_W - (FRAC_W - 1);

  logic signed [HALF_W-1:0] halves;
  logic signed [HALF_W-1:0] shifted;
  logic [IN_W-1:0] tie_mask;
  logic high_sign;

  logic signed [KEEP_W-1:0] keep_r;
  logic half_r;
  logic low_zero_r;
  logic overflow_r;
  logic round_up;
  logic signed [KEEP_W-1:0] rounded;

  // Shift to half-LSB units of the mantissa
  assign halves = i_value[IN_W-1:FRAC_W-1];
  assign shifted = halves >>> i_shift;

  // Mark the bits between the tie window and the half bit
  assign tie_mask = ({IN_W{1'b1}} << TIE_LSB) & ~({IN_W{1'b1}} << (FRAC_W - 1 + int'(i_shift)));

  assign high_sign = shifted[HALF_W-1];

  always_ff @(posedge i_clk) begin
    keep_r <= shifted[KEEP_W:1];
    half_r <= shifted[0];
    low_zero_r <= ((i_value & $signed(tie_mask)) == '0);
    overflow_r <= (shifted[HALF_W-1:KEEP_W] != {(HALF_W - KEEP_W) {high_sign}})
        || (shifted[KEEP_W] != high_sign);
  end

  // Round to nearest, a value in the tie window to even
  assign round_up = half_r && (!low_zero_r || keep_r[0]);
  assign rounded  = keep_r + KEEP_W'(round_up);

  always_ff @(posedge i_clk) begin
    o_mant <= rounded[MANT_W-1:0];
    o_fits <= !overflow_r && (rounded[KEEP_W-1:MANT_W-1] == '0 || rounded[KEEP_W-1:MANT_W-1] == '1);
  end

endmodule
