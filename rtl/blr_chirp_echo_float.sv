// Echo binary32 converter

module blr_chirp_echo_float
  import blr_chirp_pkg::*;
#(
    parameter int VALUE_W = 86,
    parameter int SHIFT_W = 8,
    parameter int TAG_W   = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_enable,
    input  logic                      i_valid,
    input  logic        [VALUE_W-1:0] i_value,
    input  logic signed [SHIFT_W-1:0] i_shift,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output logic        [FLOAT_W-1:0] o_bits,
    output logic        [  TAG_W-1:0] o_tag,
    output logic                      o_busy
);

  localparam int LAT = 4;
  localparam int COUNT_W = $clog2(VALUE_W + 1);
  localparam int EXP_W = 10;
  localparam int BIASED_W = 8;
  localparam int MANT_W = 24;
  localparam int FRAC_W = MANT_W - 1;
  localparam int BIAS = 127;
  localparam int TOP_EXP = BIAS + VALUE_W - 1;

  logic [LAT-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[LAT];
  logic [COUNT_W-1:0] count;

  // Leading zeros
  logic [VALUE_W-1:0] value_r;
  logic [COUNT_W-1:0] count_r;
  logic signed [SHIFT_W-1:0] shift_r;

  // Coarse shift
  logic [VALUE_W-1:0] coarse_r;
  logic [2:0] fine_r;
  logic signed [EXP_W-1:0] exp_r;
  logic coarse_zero_r;

  // Fine shift
  logic [VALUE_W-1:0] normal;
  logic [FRAC_W-1:0] frac_r;
  logic round_r;
  logic sticky_r;
  logic [BIASED_W-1:0] biased_r;
  logic zero_r;

  // Rounding
  logic up;
  logic [FLOAT_W-1:0] bits_r;

  blr_chirp_echo_lzc #(
      .WIDTH(VALUE_W)
  ) u_lzc (
      .i_value(i_value),
      .o_count(count)
  );

  // Move the valid flags and tags along
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_enable) begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      tag_r[0] <= i_tag;
      for (int stage = 1; stage < LAT; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  // Count the leading zeros
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      value_r <= i_value;
      count_r <= count;
      shift_r <= i_shift;
    end
  end

  // Shift by whole bytes and form the exponent
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      coarse_r <= value_r << {count_r[COUNT_W-1:3], 3'b000};
      fine_r <= count_r[2:0];
      exp_r <= EXP_W'(TOP_EXP) - EXP_W'(count_r) - EXP_W'(shift_r);
      coarse_zero_r <= (count_r == COUNT_W'(VALUE_W));
    end
  end

  // Shift the leading one to the top and split off the round and sticky bits
  assign normal = coarse_r << fine_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      frac_r   <= normal[VALUE_W-2-:FRAC_W];
      round_r  <= normal[VALUE_W-1-MANT_W];
      sticky_r <= |normal[VALUE_W-2-MANT_W:0];
      biased_r <= exp_r[BIASED_W-1:0];
      zero_r   <= coarse_zero_r;
    end
  end

  // Round to nearest, ties to even, letting a carry out of the fraction raise the exponent
  assign up = round_r && (sticky_r || frac_r[0]);

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      bits_r <= zero_r ? '0 : {1'b0, biased_r, frac_r} + FLOAT_W'(up);
    end
  end

  assign o_valid = valid_r[LAT-1];
  assign o_bits  = bits_r;
  assign o_tag   = tag_r[LAT-1];
  assign o_busy  = valid_r != '0;

  // Assertions
`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[1] && !coarse_zero_r |-> normal[VALUE_W-1]);
  a_exponent_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[1] && !coarse_zero_r |-> exp_r > 0 && exp_r < EXP_W'(255));
  a_no_infinity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[LAT-1] |-> bits_r[FLOAT_W-2-:BIASED_W] != '1);
`endif

endmodule
