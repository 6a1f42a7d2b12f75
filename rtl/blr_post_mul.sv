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
  localparam int PART_W = CHUNK_W + DIGIT_W;
  localparam int TOP_LOW_W = TOP_W - 1;
  localparam int TOP_PART_W = TOP_LOW_W + DIGIT_W;
  localparam int ROW_W = CHUNK_W + D2_W;
  localparam int PAIR_W = ROW_W + CHUNK_W;
  localparam int PAIR_LO_W = CHUNK_W + ROW_W / 2;
  localparam int PAIR_HI_W = PAIR_W - PAIR_LO_W;
  localparam int CHUNKS = LOW_CHUNKS + 1;
  localparam int TOP_CHUNK = LOW_CHUNKS;
  localparam int MID_W = 2 * CHUNK_W;
  localparam int HIGH_W = PROD_W - LOW_CHUNKS * CHUNK_W;
  localparam int HIGH_LO_W = PAIR_W - MID_W;
  localparam int HIGH_HI_W = HIGH_W - HIGH_LO_W;

  logic [MUL_LAT-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[MUL_LAT];

  // Stage 1: square the lag
  logic signed [V_W-1:0] value_1_r;
  (* keep *) logic [D2_W-1:0] d2_1_r[CHUNKS];

  // Stage 2: partial products of a chunk and one digit of d^2
  logic [PART_W-1:0] part_2_r[LOW_CHUNKS][DIGITS];
  logic [TOP_PART_W-1:0] top_part_2_r[DIGITS];
  logic [D2_W-1:0] top_minus_2_r;

  // Stage 3: one row per chunk
  logic [ROW_W-1:0] row[LOW_CHUNKS];
  logic signed [HIGH_W-1:0] top_row;
  logic [ROW_W-1:0] row_3_r[LOW_CHUNKS];
  logic signed [HIGH_W-1:0] top_3_r;

  // Stages 4 and 5: pairs of rows, the lower half first
  logic [PAIR_LO_W:0] pair_lo_4_r[2];
  logic [PAIR_HI_W-1:0] pair_hi_4_r[2];
  logic signed [HIGH_W-1:0] top_4_r;
  logic [PAIR_W-1:0] pair_5_r[2];
  logic signed [HIGH_W-1:0] top_5_r;

  // Stage 6: low chunks together, in parts
  logic [MID_W-1:0] low_6_r;
  logic [MID_W:0] mid_6_r;
  logic [HIGH_LO_W:0] high_lo_6_r;
  logic [HIGH_HI_W-1:0] high_hi_6_r;
  logic [HIGH_HI_W-1:0] high_up_6_r;

  // Stage 7: product
  logic [HIGH_LO_W:0] high_lo;
  logic signed [PROD_W-1:0] product_7_r;

  // Keep one copy of d^2 per chunk. A single register would drive the digit selects of every
  // chunk and miss the clock on its fan-out alone, and the keep attribute stops synthesis from
  // joining the equal copies again.
  always_ff @(posedge i_clk) begin
    value_1_r <= {i_v_int, i_v_frac};
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      d2_1_r[chunk] <= i_lag * i_lag;
    end
  end

  // Multiply each chunk by one digit of d^2 at a time to keep the carry chains short. The sign
  // bit of the top chunk is taken apart, so that its products are unsigned like the others, and a
  // negative top subtracts d^2 at the weight of that bit.
  always_ff @(posedge i_clk) begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
        part_2_r[chunk][digit] <= value_1_r[chunk*CHUNK_W+:CHUNK_W]
            * d2_1_r[chunk][digit*DIGIT_W+:DIGIT_W];
      end
      top_part_2_r[digit] <= value_1_r[LOW_CHUNKS*CHUNK_W+:TOP_LOW_W]
          * d2_1_r[TOP_CHUNK][digit*DIGIT_W+:DIGIT_W];
    end
    top_minus_2_r <= value_1_r[V_W-1] ? d2_1_r[TOP_CHUNK] : '0;
  end

  // Add the digit products of each chunk
  always_comb begin
    top_row = -(HIGH_W'(top_minus_2_r) << TOP_LOW_W);
    for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
      row[chunk] = '0;
    end
    for (int digit = 0; digit < DIGITS; digit++) begin
      for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
        row[chunk] = row[chunk] + (ROW_W'(part_2_r[chunk][digit]) << (digit * DIGIT_W));
      end
      top_row = top_row + (HIGH_W'(top_part_2_r[digit]) << (digit * DIGIT_W));
    end
  end

  always_ff @(posedge i_clk) begin
    row_3_r <= row;
    top_3_r <= top_row;
  end

  // Add the rows in pairs, with the carry of the lower half held for a cycle
  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      pair_lo_4_r[pair] <= (PAIR_LO_W + 1)'(row_3_r[2*pair][PAIR_LO_W-1:0])
          + (PAIR_LO_W + 1)'({row_3_r[2*pair+1][PAIR_LO_W-CHUNK_W-1:0], {CHUNK_W{1'b0}}});
      pair_hi_4_r[pair] <= PAIR_HI_W'(row_3_r[2*pair][ROW_W-1:PAIR_LO_W])
          + row_3_r[2*pair+1][ROW_W-1:PAIR_LO_W-CHUNK_W];
    end
    top_4_r <= top_3_r;
  end

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      pair_5_r[pair] <= {
        pair_hi_4_r[pair] + PAIR_HI_W'(pair_lo_4_r[pair][PAIR_LO_W]),
        pair_lo_4_r[pair][PAIR_LO_W-1:0]
      };
    end
    top_5_r <= top_4_r;
  end

  // Add the middle bits of the pairs and, beside them, the high pair bits and the lower part of
  // the top. The upper part of the top is kept both as it is and incremented.
  always_ff @(posedge i_clk) begin
    low_6_r <= pair_5_r[0][MID_W-1:0];
    mid_6_r <= (MID_W + 1)'(pair_5_r[0][PAIR_W-1:MID_W]) + (MID_W + 1)'(pair_5_r[1][MID_W-1:0]);
    high_lo_6_r <= (HIGH_LO_W + 1)'(top_5_r[HIGH_LO_W-1:0])
        + (HIGH_LO_W + 1)'(pair_5_r[1][PAIR_W-1:MID_W]);
    high_hi_6_r <= top_5_r[HIGH_W-1:HIGH_LO_W];
    high_up_6_r <= top_5_r[HIGH_W-1:HIGH_LO_W] + 1'b1;
  end

  // Fold the middle carry into the high part. A carry out of the lower high part, from either
  // sum, selects the incremented upper part. The two carries never come together.
  assign high_lo = {1'b0, high_lo_6_r[HIGH_LO_W-1:0]} + (HIGH_LO_W + 1)'(mid_6_r[MID_W]);

  always_ff @(posedge i_clk) begin
    product_7_r <= {
      (high_lo_6_r[HIGH_LO_W] || high_lo[HIGH_LO_W]) ? high_up_6_r : high_hi_6_r,
      high_lo[HIGH_LO_W-1:0],
      mid_6_r[MID_W-1:0],
      low_6_r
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
  assign o_product = product_7_r;

endmodule
