// Range-correction product

module blr_post_mul
  import blr_pkg::*;
  import blr_post_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [V_INT_W-1:0] i_v_int,
    input  logic        [ FRAC_W-1:0] i_v_frac,
    input  logic        [  LAG_W-1:0] i_lag,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output logic signed [ PROD_W-1:0] o_product,
    output logic        [  TAG_W-1:0] o_tag
);

  localparam int CHUNK_W = 16;
  localparam int LOW_CHUNKS = 4;
  localparam int TOP_W = V_W - LOW_CHUNKS * CHUNK_W;
  localparam int DIGIT_W = 8;
  localparam int DIGITS = D2_W / DIGIT_W;
  localparam int HALF_W = CHUNK_W / 2;
  localparam int HALF_PART_W = HALF_W + DIGIT_W;
  localparam int PART_W = CHUNK_W + DIGIT_W;
  localparam int TOP_LOW_W = TOP_W - 1;
  localparam int ROW_W = CHUNK_W + D2_W;
  localparam int PAIR_W = ROW_W + CHUNK_W;
  localparam int PAIR_LO_W = CHUNK_W + ROW_W / 2;
  localparam int PAIR_HI_W = PAIR_W - PAIR_LO_W;
  localparam int CHUNKS = LOW_CHUNKS + 1;
  localparam int TOP_CHUNK = LOW_CHUNKS;
  localparam int MID_W = 2 * CHUNK_W;
  localparam int MID_HALF_W = MID_W / 2;
  localparam int HIGH_W = PROD_W - LOW_CHUNKS * CHUNK_W;
  localparam int HIGH_LO_W = PAIR_W - MID_W;
  localparam int HIGH_HI_W = HIGH_W - HIGH_LO_W;

  logic [MUL_LAT-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[MUL_LAT];

  // Stage 1: square the lag
  (* keep *) logic signed [V_W-1:0] value_1_r;
  (* keep *) logic [D2_W-1:0] d2_1_r[CHUNKS];

  // Stage 2: products of each half chunk and one digit of d^2
  logic [HALF_PART_W-1:0] half_2_r[LOW_CHUNKS][DIGITS][2];
  logic [HALF_PART_W-1:0] top_half_2_r[DIGITS][2];
  logic [D2_W-1:0] top_minus_2_r;

  // Stage 3: products of each chunk and one digit of d^2
  logic [PART_W-1:0] part_3_r[LOW_CHUNKS][DIGITS];
  logic [PART_W-1:0] top_part_3_r[DIGITS];
  logic [D2_W-1:0] top_minus_3_r;

  // Stage 4: one row per chunk
  logic [ROW_W-1:0] row[LOW_CHUNKS];
  logic signed [HIGH_W-1:0] top_row;
  logic [ROW_W-1:0] row_4_r[LOW_CHUNKS];
  logic signed [HIGH_W-1:0] top_4_r;

  // Stages 5 and 6: pairs of rows, the lower half first
  logic [PAIR_LO_W:0] pair_lo_5_r[2];
  logic [PAIR_HI_W-1:0] pair_hi_5_r[2];
  logic signed [HIGH_W-1:0] top_5_r;
  logic [PAIR_W-1:0] pair_6_r[2];
  logic signed [HIGH_W-1:0] top_6_r;

  // Stage 7: low chunks together, in parts
  logic [MID_W-1:0] pair_mid;
  logic [MID_W-1:0] low_7_r;
  logic [MID_HALF_W:0] mid_lo_7_r;
  logic [MID_HALF_W:0] mid_hi_7_r;
  logic [MID_HALF_W:0] mid_up_7_r;
  logic [HIGH_LO_W:0] high_lo_7_r;
  logic [HIGH_LO_W:0] high_lo_up_7_r;
  logic [HIGH_HI_W-1:0] high_hi_7_r;
  logic [HIGH_HI_W-1:0] high_up_7_r;

  // Stage 8: product
  logic [MID_HALF_W:0] mid_hi;
  logic [HIGH_LO_W:0] high_lo;
  logic [HIGH_HI_W-1:0] high_hi;
  logic signed [PROD_W-1:0] product_8_r;

  // Keep one copy of d^2 per chunk. A single register would drive the digit selects of every
  // chunk and miss the clock on its fan-out alone, and the keep attribute stops synthesis from
  // joining the equal copies again. The value register is kept apart from the first tag
  // register, which holds the same bits where the tag carries v_t.
  always_ff @(posedge i_clk) begin
    value_1_r <= {i_v_int, i_v_frac};
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      d2_1_r[chunk] <= i_lag * i_lag;
    end
  end

  // Multiply each half chunk by one digit of d^2. A whole chunk by a digit, with its carry chain
  // across the chunk, misses the clock at the slow corner. The sign bit of the top chunk is taken
  // apart, so that its products are unsigned like the others, and a negative top subtracts d^2
  // at the weight of that bit.
  always_ff @(posedge i_clk) begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
        for (int half = 0; half < 2; half++) begin
          half_2_r[chunk][digit][half] <= value_1_r[chunk*CHUNK_W+half*HALF_W+:HALF_W]
              * d2_1_r[chunk][digit*DIGIT_W+:DIGIT_W];
        end
      end
      for (int half = 0; half < 2; half++) begin
        top_half_2_r[digit][half] <= value_1_r[TOP_CHUNK*CHUNK_W+half*HALF_W+:HALF_W]
            * d2_1_r[TOP_CHUNK][digit*DIGIT_W+:DIGIT_W];
      end
    end
    top_minus_2_r <= value_1_r[V_W-1] ? d2_1_r[TOP_CHUNK] : '0;
  end

  // Join the half products of each chunk and digit
  always_ff @(posedge i_clk) begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
        part_3_r[chunk][digit] <= PART_W'(half_2_r[chunk][digit][0])
            + (PART_W'(half_2_r[chunk][digit][1]) << HALF_W);
      end
      top_part_3_r[digit] <= PART_W'(top_half_2_r[digit][0])
          + (PART_W'(top_half_2_r[digit][1]) << HALF_W);
    end
    top_minus_3_r <= top_minus_2_r;
  end

  // Add the digit products of each chunk
  always_comb begin
    top_row = -(HIGH_W'(top_minus_3_r) << TOP_LOW_W);
    for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
      row[chunk] = '0;
    end
    for (int digit = 0; digit < DIGITS; digit++) begin
      for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
        row[chunk] = row[chunk] + (ROW_W'(part_3_r[chunk][digit]) << (digit * DIGIT_W));
      end
      top_row = top_row + (HIGH_W'(top_part_3_r[digit]) << (digit * DIGIT_W));
    end
  end

  always_ff @(posedge i_clk) begin
    row_4_r <= row;
    top_4_r <= top_row;
  end

  // Add the rows in pairs, with the carry of the lower half held for a cycle
  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      pair_lo_5_r[pair] <= (PAIR_LO_W + 1)'(row_4_r[2*pair][PAIR_LO_W-1:0])
          + (PAIR_LO_W + 1)'({row_4_r[2*pair+1][PAIR_LO_W-CHUNK_W-1:0], {CHUNK_W{1'b0}}});
      pair_hi_5_r[pair] <= PAIR_HI_W'(row_4_r[2*pair][ROW_W-1:PAIR_LO_W])
          + row_4_r[2*pair+1][ROW_W-1:PAIR_LO_W-CHUNK_W];
    end
    top_5_r <= top_4_r;
  end

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      pair_6_r[pair] <= {
        pair_hi_5_r[pair] + PAIR_HI_W'(pair_lo_5_r[pair][PAIR_LO_W]),
        pair_lo_5_r[pair][PAIR_LO_W-1:0]
      };
    end
    top_6_r <= top_5_r;
  end

  // Add the middle bits of the pairs and, beside them, the high pair bits and the lower part of
  // the top. Every part above the lowest is formed both without and with an incoming carry, so
  // that the carries ripple through selects alone in the last stage. One carry chain across the
  // middle bits misses the clock at the slow corner.
  assign pair_mid = MID_W'(pair_6_r[0][PAIR_W-1:MID_W]);

  always_ff @(posedge i_clk) begin
    low_7_r <= pair_6_r[0][MID_W-1:0];
    mid_lo_7_r <= (MID_HALF_W + 1)'(pair_mid[MID_HALF_W-1:0])
        + (MID_HALF_W + 1)'(pair_6_r[1][MID_HALF_W-1:0]);
    mid_hi_7_r <= (MID_HALF_W + 1)'(pair_mid[MID_W-1:MID_HALF_W])
        + (MID_HALF_W + 1)'(pair_6_r[1][MID_W-1:MID_HALF_W]);
    mid_up_7_r <= (MID_HALF_W + 1)'(pair_mid[MID_W-1:MID_HALF_W])
        + (MID_HALF_W + 1)'(pair_6_r[1][MID_W-1:MID_HALF_W]) + (MID_HALF_W + 1)'(1);
    high_lo_7_r <= (HIGH_LO_W + 1)'(top_6_r[HIGH_LO_W-1:0])
        + (HIGH_LO_W + 1)'(pair_6_r[1][PAIR_W-1:MID_W]);
    high_lo_up_7_r <= (HIGH_LO_W + 1)'(top_6_r[HIGH_LO_W-1:0])
        + (HIGH_LO_W + 1)'(pair_6_r[1][PAIR_W-1:MID_W]) + (HIGH_LO_W + 1)'(1);
    high_hi_7_r <= top_6_r[HIGH_W-1:HIGH_LO_W];
    high_up_7_r <= top_6_r[HIGH_W-1:HIGH_LO_W] + 1'b1;
  end

  // Select each part by the carry out of the part below
  assign mid_hi  = mid_lo_7_r[MID_HALF_W] ? mid_up_7_r : mid_hi_7_r;
  assign high_lo = mid_hi[MID_HALF_W] ? high_lo_up_7_r : high_lo_7_r;
  assign high_hi = high_lo[HIGH_LO_W] ? high_up_7_r : high_hi_7_r;

  always_ff @(posedge i_clk) begin
    product_8_r <= {
      high_hi, high_lo[HIGH_LO_W-1:0], mid_hi[MID_HALF_W-1:0], mid_lo_7_r[MID_HALF_W-1:0], low_7_r
    };
  end

  // Carry the tag alongside
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[MUL_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_tag;
    for (int stage = 1; stage < MUL_LAT; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  assign o_valid = valid_r[MUL_LAT-1];
  assign o_tag = tag_r[MUL_LAT-1];
  assign o_product = product_8_r;

  // The top chunk is split into halves like the others
  if (TOP_LOW_W != CHUNK_W) begin : g_top_width_check
    $error("the top chunk has %0d bits below its sign, expected %0d", TOP_LOW_W, CHUNK_W);
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar chunk = 1; chunk < CHUNKS; chunk++) begin : g_copy_assert
    a_d2_copies_equal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[0] |-> d2_1_r[chunk] == d2_1_r[0])
    else $error("copy %0d of d^2 differs from copy 0", chunk);
  end
`endif

endmodule
