// Echo leading zero count against its mutant

module blr_chirp_echo_lzc_miter
  import blr_chirp_pkg::*;
(
    input logic [POWER_W-1:0] i_value
);

  // Take the width of the power that the echo unit converts
  localparam int COUNT_W = $clog2(POWER_W + 1);

  logic [COUNT_W-1:0] gold_count;
  logic [COUNT_W-1:0] mutant_count;

  blr_chirp_echo_lzc #(
      .WIDTH(POWER_W)
  ) u_gold (
      .i_value(i_value),
      .o_count(gold_count)
  );

  blr_chirp_echo_lzc_mutant #(
      .WIDTH(POWER_W)
  ) u_mutant (
      .i_value(i_value),
      .o_count(mutant_count)
  );

  // Compare the count for every value
  always_comb begin
    assert (gold_count == mutant_count);
  end

endmodule
