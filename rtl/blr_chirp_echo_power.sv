// Echo bin power

module blr_chirp_echo_power
  import blr_chirp_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_enable,
    input  logic                          i_valid,
    input  logic signed [  FFT_OUT_W-1:0] i_re,
    input  logic signed [  FFT_OUT_W-1:0] i_im,
    input  logic        [      TAG_W-1:0] i_tag,
    output logic                          o_valid,
    output logic        [2*FFT_OUT_W-1:0] o_power,
    output logic        [      TAG_W-1:0] o_tag,
    output logic                          o_busy
);

  // Magnitudes of 45 bits in three limbs of 15 bits, so every product is at most 15 x 15
  localparam int MAG_W = FFT_OUT_W;
  localparam int POWER_OUT_W = 2 * FFT_OUT_W;
  localparam int LIMB_W = (MAG_W + 2) / 3;
  localparam int TOP_LIMB_W = MAG_W - 2 * LIMB_W;
  localparam int ABS_PARTS = 2;
  localparam int SUM_PARTS = 3;
  localparam int LAT = ABS_PARTS + 2 + SUM_PARTS;

  if (LIMB_W > 16 || TOP_LIMB_W < 1) begin : g_width_check
    $error("blr_chirp_echo_power expects components of 3 to 48 bits");
  end

  typedef struct packed {
    logic [2*LIMB_W-1:0] p00;
    logic [2*LIMB_W-1:0] p01;
    logic [LIMB_W+TOP_LIMB_W-1:0] p02;
    logic [2*LIMB_W-1:0] p11;
    logic [LIMB_W+TOP_LIMB_W-1:0] p12;
    logic [2*TOP_LIMB_W-1:0] p22;
  } square_t;

  logic [LAT-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[LAT];

  logic [MAG_W-1:0] re_flip;
  logic [MAG_W-1:0] im_flip;
  logic [MAG_W-1:0] re_mag;
  logic [MAG_W-1:0] im_mag;
  // The carry out of a magnitude is always clear
  logic re_mag_unused;
  logic im_mag_unused;

  square_t re_sq_r;
  square_t im_sq_r;
  logic [POWER_OUT_W-1:0] rows[6];
  logic [POWER_OUT_W-1:0] sum1;
  logic [POWER_OUT_W-1:0] carry1;
  logic [POWER_OUT_W-1:0] sum2;
  logic [POWER_OUT_W-1:0] carry2;
  logic [POWER_OUT_W-1:0] sum3;
  logic [POWER_OUT_W-1:0] carry3;
  logic [POWER_OUT_W-1:0] sum4;
  logic [POWER_OUT_W-1:0] carry4;
  logic [POWER_OUT_W-1:0] csa_sum_r;
  logic [POWER_OUT_W-1:0] csa_carry_r;
  logic power_unused;

  function automatic square_t limb_products(input logic [MAG_W-1:0] mag);
    logic [LIMB_W-1:0] x0;
    logic [LIMB_W-1:0] x1;
    logic [TOP_LIMB_W-1:0] x2;
    x0 = mag[LIMB_W-1:0];
    x1 = mag[2*LIMB_W-1:LIMB_W];
    x2 = mag[MAG_W-1:2*LIMB_W];
    limb_products.p00 = (2 * LIMB_W)'(x0) * (2 * LIMB_W)'(x0);
    limb_products.p01 = (2 * LIMB_W)'(x0) * (2 * LIMB_W)'(x1);
    limb_products.p02 = (LIMB_W + TOP_LIMB_W)'(x0) * (LIMB_W + TOP_LIMB_W)'(x2);
    limb_products.p11 = (2 * LIMB_W)'(x1) * (2 * LIMB_W)'(x1);
    limb_products.p12 = (LIMB_W + TOP_LIMB_W)'(x1) * (LIMB_W + TOP_LIMB_W)'(x2);
    limb_products.p22 = (2 * TOP_LIMB_W)'(x2) * (2 * TOP_LIMB_W)'(x2);
  endfunction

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

  // Take the magnitudes as the ones' complement plus the sign
  assign re_flip = i_re ^ {MAG_W{i_re[MAG_W-1]}};
  assign im_flip = i_im ^ {MAG_W{i_im[MAG_W-1]}};

  blr_chirp_echo_add #(
      .WIDTH(MAG_W),
      .PARTS(ABS_PARTS)
  ) u_re_abs (
      .i_clk   (i_clk),
      .i_enable(i_enable),
      .i_a     (re_flip),
      .i_b     ('0),
      .i_carry (i_re[MAG_W-1]),
      .o_sum   (re_mag),
      .o_carry (re_mag_unused)
  );

  blr_chirp_echo_add #(
      .WIDTH(MAG_W),
      .PARTS(ABS_PARTS)
  ) u_im_abs (
      .i_clk   (i_clk),
      .i_enable(i_enable),
      .i_a     (im_flip),
      .i_b     ('0),
      .i_carry (i_im[MAG_W-1]),
      .o_sum   (im_mag),
      .o_carry (im_mag_unused)
  );

  // Multiply the limbs
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      re_sq_r <= limb_products(re_mag);
      im_sq_r <= limb_products(im_mag);
    end
  end

  // Lay each square out as three rows that do not overlap within a row:
  // x^2 = p00 + 2^30 p11 + 2^60 p22 + 2^16 p01 + 2^46 p12 + 2^31 p02
  always_comb begin
    rows[0] = {re_sq_r.p22, re_sq_r.p11, re_sq_r.p00};
    rows[1] = POWER_OUT_W'({re_sq_r.p12, re_sq_r.p01, {(LIMB_W + 1) {1'b0}}});
    rows[2] = POWER_OUT_W'({re_sq_r.p02, {(2 * LIMB_W + 1) {1'b0}}});
    rows[3] = {im_sq_r.p22, im_sq_r.p11, im_sq_r.p00};
    rows[4] = POWER_OUT_W'({im_sq_r.p12, im_sq_r.p01, {(LIMB_W + 1) {1'b0}}});
    rows[5] = POWER_OUT_W'({im_sq_r.p02, {(2 * LIMB_W + 1) {1'b0}}});
  end

  // Reduce the six rows to two in three carry-save levels
  always_comb begin
    sum1   = rows[0] ^ rows[1] ^ rows[2];
    carry1 = ((rows[0] & rows[1]) | (rows[0] & rows[2]) | (rows[1] & rows[2])) << 1;
    sum2   = rows[3] ^ rows[4] ^ rows[5];
    carry2 = ((rows[3] & rows[4]) | (rows[3] & rows[5]) | (rows[4] & rows[5])) << 1;
    sum3   = sum1 ^ carry1 ^ sum2;
    carry3 = ((sum1 & carry1) | (sum1 & sum2) | (carry1 & sum2)) << 1;
    sum4   = sum3 ^ carry3 ^ carry2;
    carry4 = ((sum3 & carry3) | (sum3 & carry2) | (carry3 & carry2)) << 1;
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      csa_sum_r   <= sum4;
      csa_carry_r <= carry4;
    end
  end

  // Add the last two rows. The carry-save rows are kept modulo 2^90, which holds the power, so
  // the carry out means nothing.
  blr_chirp_echo_add #(
      .WIDTH(POWER_OUT_W),
      .PARTS(SUM_PARTS)
  ) u_sum (
      .i_clk   (i_clk),
      .i_enable(i_enable),
      .i_a     (csa_sum_r),
      .i_b     (csa_carry_r),
      .i_carry (1'b0),
      .o_sum   (o_power),
      .o_carry (power_unused)
  );

  assign o_valid = valid_r[LAT-1];
  assign o_tag   = tag_r[LAT-1];
  assign o_busy  = valid_r != '0;

  // Assertions
`ifndef SYNTHESIS
  a_magnitude_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[ABS_PARTS-1] |-> !re_mag_unused && !im_mag_unused);
`endif

endmodule
