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
  localparam int D2_HI_W = D2_W - CHUNK_W;
  localparam int ROW_W = CHUNK_W + D2_W;
  localparam int PAIR_W = ROW_W + CHUNK_W;
  localparam int LOW_W = PAIR_W + 2 * CHUNK_W;

  logic [MUL_LAT-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[MUL_LAT];

  // Stage 1: square the lag
  logic signed [V_W-1:0] value_1_r;
  logic [D2_W-1:0] d2_1_r;

  // Stage 2: partial products
  logic [2*CHUNK_W-1:0] prod_lo_2_r[LOW_CHUNKS];
  logic [CHUNK_W+D2_HI_W-1:0] prod_hi_2_r[LOW_CHUNKS];
  logic signed [TOP_W+CHUNK_W:0] top_lo_2_r;
  logic signed [TOP_W+D2_HI_W:0] top_hi_2_r;

  // Stage 3: one row per chunk
  logic [ROW_W-1:0] row_3_r[LOW_CHUNKS];
  logic signed [TOP_W+D2_W:0] top_3_r;

  // Stage 4: pairs of rows
  logic [PAIR_W-1:0] pair_4_r[2];
  logic signed [TOP_W+D2_W:0] top_4_r;

  // Stage 5: low chunks together
  logic [LOW_W-1:0] low_5_r;
  logic signed [TOP_W+D2_W:0] top_5_r;

  // Stage 6: product
  logic signed [PROD_W-1:0] product_6_r;

  always_ff @(posedge i_clk) begin
    value_1_r <= {i_v_int, i_v_frac};
    d2_1_r <= i_lag * i_lag;
  end

  always_ff @(posedge i_clk) begin
    for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
      prod_lo_2_r[chunk] <= value_1_r[chunk*CHUNK_W+:CHUNK_W] * d2_1_r[CHUNK_W-1:0];
      prod_hi_2_r[chunk] <= value_1_r[chunk*CHUNK_W+:CHUNK_W] * d2_1_r[D2_W-1:CHUNK_W];
    end
    top_lo_2_r <= $signed(value_1_r[V_W-1-:TOP_W]) * $signed({1'b0, d2_1_r[CHUNK_W-1:0]});
    top_hi_2_r <= $signed(value_1_r[V_W-1-:TOP_W]) * $signed({1'b0, d2_1_r[D2_W-1:CHUNK_W]});
  end

  always_ff @(posedge i_clk) begin
    for (int chunk = 0; chunk < LOW_CHUNKS; chunk++) begin
      row_3_r[chunk] <= ROW_W'(prod_lo_2_r[chunk]) + (ROW_W'(prod_hi_2_r[chunk]) << CHUNK_W);
    end
    top_3_r <= (TOP_W + D2_W + 1)'(top_lo_2_r) + ((TOP_W + D2_W + 1)'(top_hi_2_r) <<< CHUNK_W);
  end

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      pair_4_r[pair] <= PAIR_W'(row_3_r[2*pair]) + (PAIR_W'(row_3_r[2*pair+1]) << CHUNK_W);
    end
    top_4_r <= top_3_r;
  end

  always_ff @(posedge i_clk) begin
    low_5_r <= LOW_W'(pair_4_r[0]) + (LOW_W'(pair_4_r[1]) << (2 * CHUNK_W));
    top_5_r <= top_4_r;
  end

  always_ff @(posedge i_clk) begin
    product_6_r <= $signed({{(PROD_W - LOW_W) {1'b0}}, low_5_r}) +
        ($signed(PROD_W'(top_5_r)) <<< (LOW_CHUNKS * CHUNK_W));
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
  assign o_product = product_6_r;

endmodule
