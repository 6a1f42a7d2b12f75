// Transform stage twiddle multiply

module blr_chirp_fft_twiddle
  import blr_chirp_pkg::*;
  import blr_chirp_tables_pkg::*;
#(
    parameter int STAGE = 3,
    parameter int IN_W = FFT_IN_W + STAGE,
    localparam int OUT_W = IN_W + 1,
    localparam int GROUP_INDEX_W = (STAGE > 1) ? STAGE - 1 : 1
) (
    input logic i_clk,
    input logic i_enable,

    // Sample, with the twiddle applied when i_apply is set
    input logic i_apply,
    input logic [GROUP_INDEX_W-1:0] i_index,
    input logic signed [IN_W-1:0] i_re,
    input logic signed [IN_W-1:0] i_im,

    // Product, a fixed number of enabled cycles later
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  // Twiddles of the first two stages are 1 and -i, so those stages need no multiplier
  localparam bit TRIVIAL = STAGE <= 2;

  // Input registers
  logic apply_r;
  logic signed [IN_W-1:0] re_r;
  logic signed [IN_W-1:0] im_r;

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      apply_r <= i_apply;
      re_r    <= i_re;
      im_r    <= i_im;
    end
  end

  if (TRIVIAL) begin : g_trivial
    localparam int NEG_LOW_W = OUT_W / 2;
    localparam int NEG_HIGH_W = OUT_W - NEG_LOW_W;

    logic turn_r;

    // Negate in two halves, the high half formed for both carries of the low half in parallel
    function automatic logic [OUT_W-1:0] negate(input logic [OUT_W-1:0] value);
      logic [OUT_W-1:0] flipped;
      logic [NEG_LOW_W:0] low;
      logic [NEG_HIGH_W-1:0] high_carry;
      flipped = ~value;
      low = {1'b0, flipped[NEG_LOW_W-1:0]} + 1'b1;
      high_carry = flipped[OUT_W-1:NEG_LOW_W] + 1'b1;
      negate = {low[NEG_LOW_W] ? high_carry : flipped[OUT_W-1:NEG_LOW_W], low[NEG_LOW_W-1:0]};
    endfunction

    // Turn by -i at j = 1 of stage 2
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        turn_r <= (STAGE == 2) && i_index[0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        if (apply_r && turn_r) begin
          o_re <= OUT_W'(im_r);
          o_im <= negate(OUT_W'(re_r));
        end else begin
          o_re <= OUT_W'(re_r);
          o_im <= OUT_W'(im_r);
        end
      end
    end

  end else begin : g_multiply
    // Twiddle index k = j x 4,096 / 2^STAGE, folded into the quarter table
    localparam int HALF = 1 << (STAGE - 2);
    localparam int TABLE_STEP = LOG_N_MAX_MAX - STAGE;
    localparam int TABLE_W = 11;
    localparam int COS_W = TWIDDLE_W - 1;

    // Coefficients wr, ws - wr and wr + ws, and the data words they multiply
    localparam int COEF_W = TWIDDLE_W + 1;
    localparam int DATA_W = IN_W + 1;

    // Data chunks of CHUNK_W bits, the top one signed
    localparam int CHUNK_W = 15;
    localparam int CHUNKS = (DATA_W + CHUNK_W - 1) / CHUNK_W;
    localparam int PROD_W = CHUNK_W + 1 + COEF_W;
    localparam int SUM_W = PROD_W + 2;
    localparam int LOW_W = CHUNK_W * (CHUNKS - 1);
    localparam int FULL_W = SUM_W + LOW_W;
    localparam int ONE = 1 << TWIDDLE_SHIFT;
    localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (TWIDDLE_SHIFT - 1);

    // Halves of the wide adds, with the rounding constant above the low half of a chunk sum
    localparam int DATA_LOW_W = DATA_W / 2;
    localparam int DATA_HIGH_W = DATA_W - DATA_LOW_W;
    localparam int SUM_LOW_W = SUM_W / 2;
    localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;
    localparam logic [SUM_HIGH_W-1:0] ROUND_HIGH = SUM_HIGH_W'(ROUND >>> SUM_LOW_W);

    if (SUM_LOW_W >= TWIDDLE_SHIFT) begin : g_round_check
      $error("blr_chirp_fft_twiddle: the rounding constant must lie above the low half");
    end

    logic upper;
    logic [GROUP_INDEX_W-1:0] cos_step;
    logic [GROUP_INDEX_W-1:0] sin_step;
    logic [COS_W-1:0] cos_r;
    logic [COS_W-1:0] sin_r;
    logic negate_r;

    logic signed [COEF_W-1:0] coef_r[3];
    logic signed [DATA_W-1:0] data_r[3];
    logic [CHUNKS-1:0][PROD_W-1:0] prod_r[3];
    logic [CHUNKS-1:0][SUM_W-1:0] sum_re_r;
    logic [CHUNKS-1:0][SUM_W-1:0] sum_im_r;
    logic signed [FULL_W-1:0] full_re;
    logic signed [FULL_W-1:0] full_im;

    // Add in two halves, the high half formed for both carries of the low half in parallel
    function automatic logic [DATA_W-1:0] data_halves(input logic [DATA_W-1:0] a,
                                                      input logic [DATA_W-1:0] b);
      logic [DATA_LOW_W:0] low;
      logic [DATA_HIGH_W-1:0] high;
      logic [DATA_HIGH_W-1:0] high_carry;
      low = {1'b0, a[DATA_LOW_W-1:0]} + {1'b0, b[DATA_LOW_W-1:0]};
      high = a[DATA_W-1:DATA_LOW_W] + b[DATA_W-1:DATA_LOW_W];
      high_carry = a[DATA_W-1:DATA_LOW_W] + b[DATA_W-1:DATA_LOW_W] + 1'b1;
      data_halves = {low[DATA_LOW_W] ? high_carry : high, low[DATA_LOW_W-1:0]};
    endfunction

    // Add or subtract chunk sums in two halves likewise, with the rounding constant if asked
    function automatic logic [SUM_W-1:0] sum_halves(input logic [SUM_W-1:0] a,
                                                    input logic [SUM_W-1:0] b, input logic subtract,
                                                    input logic round);
      logic [SUM_W-1:0] operand;
      logic [SUM_HIGH_W-1:0] offset;
      logic [SUM_LOW_W:0] low;
      logic [SUM_HIGH_W-1:0] high;
      logic [SUM_HIGH_W-1:0] high_carry;
      operand = subtract ? ~b : b;
      offset = round ? ROUND_HIGH : '0;
      low = {1'b0, a[SUM_LOW_W-1:0]} + {1'b0, operand[SUM_LOW_W-1:0]} + (SUM_LOW_W + 1)'(subtract);
      high = a[SUM_W-1:SUM_LOW_W] + operand[SUM_W-1:SUM_LOW_W] + offset;
      high_carry = a[SUM_W-1:SUM_LOW_W] + operand[SUM_W-1:SUM_LOW_W] + offset + 1'b1;
      sum_halves = {low[SUM_LOW_W] ? high_carry : high, low[SUM_LOW_W-1:0]};
    endfunction

    // Read the quarter table, whose last entry is the only one with the top index bit set
    function automatic logic [COS_W-1:0] quarter(input logic [TABLE_W-1:0] table_index);
      if (table_index[TABLE_W-1]) begin
        quarter = COS_W'(TWIDDLE_COS[1<<(TABLE_W-1)]);
      end else begin
        quarter = COS_W'(TWIDDLE_COS[{1'b0, table_index[TABLE_W-2:0]}]);
      end
    endfunction

    // Fold the index into the cosine and sine steps of the quarter table
    assign upper = i_index > GROUP_INDEX_W'(HALF);
    assign cos_step = upper ? -i_index : i_index;
    assign sin_step = upper ? i_index - GROUP_INDEX_W'(HALF) : GROUP_INDEX_W'(HALF) - i_index;

    // Look up the quarter table
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        cos_r    <= quarter(TABLE_W'(cos_step) << TABLE_STEP);
        sin_r    <= quarter(TABLE_W'(sin_step) << TABLE_STEP);
        negate_r <= upper;
      end
    end

    // Form the coefficients and the data words, or multiply by one
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        if (!apply_r) begin
          coef_r[0] <= COEF_W'(ONE);
          coef_r[1] <= -COEF_W'(ONE);
          coef_r[2] <= COEF_W'(ONE);
        end else if (negate_r) begin
          coef_r[0] <= -COEF_W'(cos_r);
          coef_r[1] <= COEF_W'(sin_r) + COEF_W'(cos_r);
          coef_r[2] <= COEF_W'(sin_r) - COEF_W'(cos_r);
        end else begin
          coef_r[0] <= COEF_W'(cos_r);
          coef_r[1] <= COEF_W'(sin_r) - COEF_W'(cos_r);
          coef_r[2] <= COEF_W'(sin_r) + COEF_W'(cos_r);
        end
        data_r[0] <= data_halves(DATA_W'(re_r), DATA_W'(im_r));
        data_r[1] <= DATA_W'(im_r);
        data_r[2] <= DATA_W'(re_r);
      end
    end

    // Multiply each data chunk by its coefficient
    for (genvar product = 0; product < 3; product++) begin : g_product
      for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
        logic signed [CHUNK_W:0] part;

        if (chunk < CHUNKS - 1) begin : g_low
          assign part = {1'b0, data_r[product][chunk*CHUNK_W+:CHUNK_W]};
        end else begin : g_top
          assign part = (CHUNK_W + 1)'($signed(data_r[product][DATA_W-1:chunk*CHUNK_W]));
        end

        always_ff @(posedge i_clk) begin
          if (i_enable) begin
            prod_r[product][chunk] <= PROD_W'(part * coef_r[product]);
          end
        end
      end
    end

    // Add the products of each chunk, with the rounding constant in the lowest
    // The real part is wr (vr + vi) + (ws - wr) vi and the imaginary part wr (vr + vi) - (wr + ws) vr.
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          sum_re_r[chunk] <= sum_halves(
              SUM_W'($signed(prod_r[0][chunk])), SUM_W'($signed(prod_r[1][chunk])), 1'b0, chunk == 0
          );
          sum_im_r[chunk] <= sum_halves(
              SUM_W'($signed(prod_r[0][chunk])), SUM_W'($signed(prod_r[2][chunk])), 1'b1, chunk == 0
          );
        end
      end
    end

    // Carry the chunk sums upward, one chunk per cycle
    // Step s holds the sum so far as a high part and its low 15 s bits.
    for (genvar step = 0; step < CHUNKS; step++) begin : g_carry
      logic signed [SUM_W-1:0] high_re;
      logic signed [SUM_W-1:0] high_im;
      logic [LOW_W-1:0] low_re;
      logic [LOW_W-1:0] low_im;
      // The last step uses no chunk sum beyond its own
      // verilator lint_off UNUSEDSIGNAL
      logic [CHUNKS-1:0][SUM_W-1:0] rest_re;
      logic [CHUNKS-1:0][SUM_W-1:0] rest_im;
      // verilator lint_on UNUSEDSIGNAL

      if (step == 0) begin : g_first
        assign high_re = sum_re_r[0];
        assign high_im = sum_im_r[0];
        assign low_re  = '0;
        assign low_im  = '0;
        assign rest_re = sum_re_r;
        assign rest_im = sum_im_r;
      end else begin : g_next
        logic signed [SUM_W-1:0] high_re_r;
        logic signed [SUM_W-1:0] high_im_r;
        logic [LOW_W-1:0] low_re_r;
        logic [LOW_W-1:0] low_im_r;
        logic [CHUNKS-1:0][SUM_W-1:0] rest_re_r;
        logic [CHUNKS-1:0][SUM_W-1:0] rest_im_r;

        always_ff @(posedge i_clk) begin
          if (i_enable) begin
            high_re_r <= sum_halves(
                g_carry[step-1].high_re >>> CHUNK_W, g_carry[step-1].rest_re[step], 1'b0, 1'b0
            );
            high_im_r <= sum_halves(
                g_carry[step-1].high_im >>> CHUNK_W, g_carry[step-1].rest_im[step], 1'b0, 1'b0
            );
            low_re_r <= g_carry[step-1].low_re |
                (LOW_W'(g_carry[step-1].high_re[CHUNK_W-1:0]) << (CHUNK_W * (step - 1)));
            low_im_r <= g_carry[step-1].low_im |
                (LOW_W'(g_carry[step-1].high_im[CHUNK_W-1:0]) << (CHUNK_W * (step - 1)));
            rest_re_r <= g_carry[step-1].rest_re;
            rest_im_r <= g_carry[step-1].rest_im;
          end
        end

        assign high_re = high_re_r;
        assign high_im = high_im_r;
        assign low_re  = low_re_r;
        assign low_im  = low_im_r;
        assign rest_re = rest_re_r;
        assign rest_im = rest_im_r;
      end
    end

    // Drop the fraction of the rounded sum
    assign full_re = {g_carry[CHUNKS-1].high_re, g_carry[CHUNKS-1].low_re};
    assign full_im = {g_carry[CHUNKS-1].high_im, g_carry[CHUNKS-1].low_im};
    assign o_re = OUT_W'(full_re >>> TWIDDLE_SHIFT);
    assign o_im = OUT_W'(full_im >>> TWIDDLE_SHIFT);
  end

endmodule
