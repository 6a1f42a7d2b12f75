// Echo header finisher

module blr_chirp_echo_finish
  import blr_chirp_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_start,
    input  logic        [FFT_OUT_W*2+BIN_W-2:0]                  i_sum,
    input  logic        [            BIN_W-1:0]                  i_length,
    input  logic        [         ECHO_K_W-1:0]                  i_echo_k,
    input  logic        [       HEADROOM_W-1:0]                  i_headroom,
    input  logic        [       MAX_ECHOES-1:0]                  i_entry_valid,
    input  logic        [       MAX_ECHOES-1:0][      BIN_W-2:0] i_entry_bin,
    input  logic        [       MAX_ECHOES-1:0][2*FFT_OUT_W-1:0] i_entry_left,
    input  logic        [       MAX_ECHOES-1:0][2*FFT_OUT_W-1:0] i_entry_center,
    input  logic        [       MAX_ECHOES-1:0][2*FFT_OUT_W-1:0] i_entry_right,
    output logic                                                 o_busy,
    output logic        [          FLOAT_W-1:0]                  o_noise,
    output logic        [       ECHO_CNT_W-1:0]                  o_count,
    output chirp_echo_t [       MAX_ECHOES-1:0]                  o_echoes
);

  localparam int PW = 2 * FFT_OUT_W;
  localparam int SUM_W = PW + BIN_W - 1;
  localparam int SLOT_W = $clog2(MAX_ECHOES);

  // Noise mean: the sum is normalized, cut to KEEP_W bits with a sticky bit, and divided with
  // EXTRA_W more quotient bits. Those bits are non-zero exactly when the division has a
  // remainder, because L is at most 2^EXTRA_W, so the quotient alone rounds correctly.
  localparam int SUM_COUNT_W = $clog2(SUM_W + 1);
  localparam int KEEP_W = 36;
  localparam int EXTRA_W = BIN_W - 1;
  localparam int NOISE_QUO_W = KEEP_W + 1 + EXTRA_W;
  localparam int NOISE_NUM_W = NOISE_QUO_W + 2;
  // The quotient is Q = S' 2^(EXTRA_W + KEEP_W + 1 - SUM_W) / L with S' = S 2^z, and the mean
  // is Q x 2^-(2h + 2 GUARD_W + z - NOISE_BIAS)
  localparam int NOISE_BIAS = SUM_W - KEEP_W - 1 - EXTRA_W;
  localparam int SHIFT_W = 8;

  // Threshold products 4 P L and ECHO_K S, in limbs of 16 bits
  localparam int MUL_W = 128;
  localparam int LIMB_W = 16;
  localparam int LIMBS = 7;
  localparam int FACTOR_W = BIN_W + 2;
  localparam int PRODUCT_W = LIMB_W + FACTOR_W;
  localparam int ITEMS = MAX_ECHOES + 1;
  localparam int ITEM_W = $clog2(ITEMS);
  localparam int MUL_PARTS = 4;
  localparam int MUL_LAT = 1 + MUL_PARTS;

  // Parabola: common shift to PARABOLA_W bits, differences, den / 2, numerator
  localparam int PW_COUNT_W = $clog2(PW + 1);
  localparam int SHIFT_MAX = PW - PARABOLA_W;
  localparam int N_W = $clog2(SHIFT_MAX + 1);
  localparam int HALF_DEN_W = PARABOLA_W + 1;
  localparam int OFF_NUM_W = PARABOLA_W + 8;
  localparam int OFF_DEN_W = HALF_DEN_W + 1;
  localparam int OFF_QUO_W = 6;
  localparam int PREP_LAT = 8;
  localparam int WAIT_W = $clog2(PREP_LAT);

  localparam logic [2:0] TAG_NOISE = 3'd4;

  typedef enum logic [1:0] {
    PARA_IDLE,
    PARA_PREP,
    PARA_DIV
  } para_state_e;

  // Inputs of the channel
  logic [BIN_W-1:0] length_r;
  logic [ECHO_K_W-1:0] echo_k_r;
  logic [HEADROOM_W-1:0] headroom_r;

  // Noise
  logic [SUM_COUNT_W-1:0] sum_count;
  logic [SUM_W-1:0] sum_r;
  logic [SUM_COUNT_W-1:0] sum_count_r;
  logic [SUM_W-1:0] normal_r;
  logic [SUM_COUNT_W-1:0] normal_count_r;
  logic [1:0] noise_step_r;
  logic noise_pending_r;
  logic noise_start;
  logic [NOISE_NUM_W-1:0] noise_num;
  logic noise_div_busy;
  logic noise_div_valid;
  logic [NOISE_QUO_W-1:0] noise_quotient;
  logic signed [SHIFT_W-1:0] noise_shift;
  logic [FLOAT_W-1:0] noise_r;

  // Threshold
  logic [ITEM_W-1:0] item_r;
  logic item_issue_r;
  logic [LIMBS*LIMB_W-1:0] mul_a;
  logic [FACTOR_W-1:0] mul_b;
  logic [MUL_W-1:0] even_row;
  logic [MUL_W-1:0] odd_row;
  logic [MUL_W-1:0] even_r;
  logic [MUL_W-1:0] odd_r;
  logic [MUL_LAT-1:0] mul_valid_r;
  logic [ITEM_W-1:0] mul_item_r[MUL_LAT];
  logic [MUL_W-1:0] product;
  logic product_unused;
  logic [MUL_W-1:0] threshold_r;
  logic [MUL_PARTS-1:0] cmp_valid_r;
  logic [SLOT_W-1:0] cmp_slot_r[MUL_PARTS];
  logic cmp_not_above;
  logic [MUL_W-1:0] cmp_unused;
  logic [MAX_ECHOES-1:0] listed_r;
  logic list_pending_r;

  // Echo powers and the noise mean through one converter
  logic float_valid;
  logic [PW-1:0] float_value;
  logic signed [SHIFT_W-1:0] float_shift;
  logic [2:0] float_tag;
  logic float_out_valid;
  logic float_busy;
  logic [FLOAT_W-1:0] float_bits;
  logic [2:0] float_out_tag;
  logic power_pending_r;
  logic [FLOAT_W-1:0] power_r[MAX_ECHOES];

  // Parabola
  para_state_e para_state_r;
  logic [SLOT_W-1:0] para_slot_r;
  logic [WAIT_W-1:0] para_wait_r;
  logic para_issue;
  logic [SLOT_W-1:0] para_issue_slot;
  logic para_finish;
  logic [PW_COUNT_W-1:0] center_count;
  logic [PW-1:0] left_r;
  logic [PW-1:0] center_r;
  logic [PW-1:0] right_r;
  logic [N_W-1:0] shift_n_r;
  logic [PARABOLA_W-1:0] a_r;
  logic [PARABOLA_W-1:0] b_r;
  logic [PARABOLA_W-1:0] c_r;
  logic [PARABOLA_W-1:0] rise;
  logic [PARABOLA_W-1:0] fall;
  logic [PARABOLA_W-1:0] center_left;
  logic [PARABOLA_W-1:0] center_right;
  logic not_negative;
  logic fall_unused;
  logic center_left_unused;
  logic center_right_unused;
  logic [PARABOLA_W-1:0] magnitude;
  logic [HALF_DEN_W-1:0] half_den;
  logic half_den_unused;
  logic [OFF_NUM_W-1:0] off_num;
  logic off_num_unused;
  logic off_start;
  logic off_div_busy;
  logic off_div_valid;
  logic [OFF_QUO_W-1:0] off_quotient;
  logic [OFF_QUO_W-1:0] off_magnitude;
  logic [POS_W-1:0] pos_r[MAX_ECHOES];

  // Take the channel
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      length_r <= i_length;
      echo_k_r <= i_echo_k;
      headroom_r <= i_headroom;
      sum_r <= i_sum;
      sum_count_r <= sum_count;
    end
  end

  // Normalize the noise sum, then divide it by L
  blr_chirp_echo_lzc #(
      .WIDTH(SUM_W)
  ) u_sum_lzc (
      .i_value(i_sum),
      .o_count(sum_count)
  );

  always_ff @(posedge i_clk) begin
    normal_r <= sum_r << sum_count_r;
    normal_count_r <= sum_count_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_step_r <= '0;
    end else begin
      noise_step_r <= {noise_step_r[0], i_start};
    end
  end

  assign noise_start = noise_step_r[1];
  assign noise_num = {
    2'b00, normal_r[SUM_W-1-:KEEP_W], |normal_r[SUM_W-1-KEEP_W:0], {EXTRA_W{1'b0}}
  };

  blr_spad_detect_div #(
      .NUM_W  (NOISE_NUM_W),
      .DEN_W  (BIN_W),
      .QUO_W  (NOISE_QUO_W),
      .DIGIT_W(2)
  ) u_noise_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (noise_start),
      .i_num     (noise_num),
      .i_den     (length_r),
      .o_busy    (noise_div_busy),
      .o_valid   (noise_div_valid),
      .o_quotient(noise_quotient)
  );

  assign noise_shift = SHIFT_W'({headroom_r, 1'b0}) + SHIFT_W'(2 * GUARD_W)
      + SHIFT_W'(normal_count_r) - SHIFT_W'(NOISE_BIAS);

  // Issue ECHO_K S first, then 4 P L of every entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_issue_r <= 1'b0;
      item_r <= '0;
    end else if (i_start) begin
      item_issue_r <= 1'b1;
      item_r <= '0;
    end else if (item_issue_r) begin
      item_r <= item_r + ITEM_W'(1);
      if (item_r == ITEM_W'(ITEMS - 1)) begin
        item_issue_r <= 1'b0;
      end
    end
  end

  always_comb begin
    if (item_r == '0) begin
      mul_a = (LIMBS * LIMB_W)'(sum_r);
      mul_b = FACTOR_W'(echo_k_r);
    end else begin
      mul_a = (LIMBS * LIMB_W)'(i_entry_center[SLOT_W'(item_r-ITEM_W'(1))]);
      mul_b = {length_r, 2'b00};
    end
  end

  // Multiply the limbs. Even limbs sit 32 bits apart and odd ones too, so each set fills one row.
  always_comb begin
    even_row = '0;
    odd_row  = '0;
    for (int limb = 0; limb < LIMBS; limb++) begin
      if (limb % 2 == 0) begin
        even_row[limb*LIMB_W+:2*LIMB_W] = (2 * LIMB_W)'(PRODUCT_W'(mul_a[limb*LIMB_W+:LIMB_W])
            * PRODUCT_W'(mul_b));
      end else begin
        odd_row[limb*LIMB_W+:2*LIMB_W] = (2 * LIMB_W)'(PRODUCT_W'(mul_a[limb*LIMB_W+:LIMB_W])
            * PRODUCT_W'(mul_b));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    even_r <= even_row;
    odd_r  <= odd_row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= '0;
    end else begin
      mul_valid_r <= {mul_valid_r[MUL_LAT-2:0], item_issue_r};
    end
  end

  always_ff @(posedge i_clk) begin
    mul_item_r[0] <= item_r;
    for (int stage = 1; stage < MUL_LAT; stage++) begin
      mul_item_r[stage] <= mul_item_r[stage-1];
    end
  end

  blr_chirp_echo_add #(
      .WIDTH(MUL_W),
      .PARTS(MUL_PARTS)
  ) u_product (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (even_r),
      .i_b     (odd_r),
      .i_carry (1'b0),
      .o_sum   (product),
      .o_carry (product_unused)
  );

  // Keep ECHO_K S, and list an entry when ECHO_K S - 4 P L borrows
  always_ff @(posedge i_clk) begin
    if (mul_valid_r[MUL_LAT-1] && mul_item_r[MUL_LAT-1] == '0) begin
      threshold_r <= product;
    end
  end

  blr_chirp_echo_add #(
      .WIDTH(MUL_W),
      .PARTS(MUL_PARTS)
  ) u_compare (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (threshold_r),
      .i_b     (~product),
      .i_carry (1'b1),
      .o_sum   (cmp_unused),
      .o_carry (cmp_not_above)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= '0;
    end else begin
      cmp_valid_r <= {
        cmp_valid_r[MUL_PARTS-2:0], mul_valid_r[MUL_LAT-1] && mul_item_r[MUL_LAT-1] != '0
      };
    end
  end

  always_ff @(posedge i_clk) begin
    cmp_slot_r[0] <= SLOT_W'(mul_item_r[MUL_LAT-1] - ITEM_W'(1));
    for (int stage = 1; stage < MUL_PARTS; stage++) begin
      cmp_slot_r[stage] <= cmp_slot_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r <= '0;
      list_pending_r <= 1'b0;
    end else if (i_start) begin
      listed_r <= '0;
      list_pending_r <= 1'b1;
    end else if (cmp_valid_r[MUL_PARTS-1]) begin
      listed_r[cmp_slot_r[MUL_PARTS-1]] <= i_entry_valid[cmp_slot_r[MUL_PARTS-1]] && !cmp_not_above;
      if (cmp_slot_r[MUL_PARTS-1] == SLOT_W'(MAX_ECHOES - 1)) begin
        list_pending_r <= 1'b0;
      end
    end
  end

  // Convert the four echo powers as their products are issued, and the noise mean when its
  // quotient is ready; the two never meet
  assign float_valid = (item_issue_r && item_r != '0) || noise_div_valid;

  always_comb begin
    if (noise_div_valid) begin
      float_value = PW'(noise_quotient);
      float_shift = noise_shift;
      float_tag   = TAG_NOISE;
    end else begin
      float_value = i_entry_center[SLOT_W'(item_r-ITEM_W'(1))];
      float_shift = SHIFT_W'({headroom_r, 1'b0}) + SHIFT_W'(2 * GUARD_W);
      float_tag   = 3'(item_r - ITEM_W'(1));
    end
  end

  blr_chirp_echo_float #(
      .VALUE_W(PW),
      .SHIFT_W(SHIFT_W),
      .TAG_W  (3)
  ) u_float (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(1'b1),
      .i_valid (float_valid),
      .i_value (float_value),
      .i_shift (float_shift),
      .i_tag   (float_tag),
      .o_valid (float_out_valid),
      .o_bits  (float_bits),
      .o_tag   (float_out_tag),
      .o_busy  (float_busy)
  );

  always_ff @(posedge i_clk) begin
    if (float_out_valid) begin
      if (float_out_tag == TAG_NOISE) begin
        noise_r <= float_bits;
      end else begin
        power_r[SLOT_W'(float_out_tag)] <= float_bits;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_pending_r <= 1'b0;
      power_pending_r <= 1'b0;
    end else if (i_start) begin
      noise_pending_r <= 1'b1;
      power_pending_r <= 1'b1;
    end else if (float_out_valid) begin
      if (float_out_tag == TAG_NOISE) begin
        noise_pending_r <= 1'b0;
      end else if (float_out_tag == 3'(MAX_ECHOES - 1)) begin
        power_pending_r <= 1'b0;
      end
    end
  end

  // Step through the valid entries one at a time: prepare, divide, place
  assign para_finish = (para_state_r == PARA_PREP && para_wait_r == '0 && half_den == '0)
      || (para_state_r == PARA_DIV && off_div_valid);
  assign para_issue = (para_state_r == PARA_IDLE && i_start && i_entry_valid[0])
      || (para_finish && para_slot_r != SLOT_W'(MAX_ECHOES - 1)
      && i_entry_valid[para_slot_r+SLOT_W'(1)]);
  assign para_issue_slot = (para_state_r == PARA_IDLE) ? '0 : para_slot_r + SLOT_W'(1);
  assign off_start = para_state_r == PARA_PREP && para_wait_r == '0 && half_den != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      para_state_r <= PARA_IDLE;
      para_slot_r  <= '0;
      para_wait_r  <= '0;
    end else begin
      if (para_issue) begin
        para_state_r <= PARA_PREP;
        para_slot_r  <= para_issue_slot;
        para_wait_r  <= WAIT_W'(PREP_LAT - 1);
      end else if (para_finish) begin
        para_state_r <= PARA_IDLE;
      end else if (para_state_r == PARA_PREP) begin
        if (off_start) begin
          para_state_r <= PARA_DIV;
        end else begin
          para_wait_r <= para_wait_r - WAIT_W'(1);
        end
      end
    end
  end

  // Shift all three powers so that the center fits PARABOLA_W bits
  blr_chirp_echo_lzc #(
      .WIDTH(PW)
  ) u_center_lzc (
      .i_value(i_entry_center[para_issue_slot]),
      .o_count(center_count)
  );

  always_ff @(posedge i_clk) begin
    if (para_issue) begin
      left_r   <= i_entry_left[para_issue_slot];
      center_r <= i_entry_center[para_issue_slot];
      right_r  <= i_entry_right[para_issue_slot];
      if (center_count >= PW_COUNT_W'(SHIFT_MAX)) begin
        shift_n_r <= '0;
      end else begin
        shift_n_r <= N_W'(PW_COUNT_W'(SHIFT_MAX) - center_count);
      end
    end
  end

  // The data path below runs freely and settles PREP_LAT cycles after the issue
  always_ff @(posedge i_clk) begin
    a_r <= PARABOLA_W'(left_r >> shift_n_r);
    c_r <= PARABOLA_W'(center_r >> shift_n_r);
    b_r <= PARABOLA_W'(right_r >> shift_n_r);
  end

  // num = b - a with its sign, and both c - a and c - b, which are never negative
  blr_chirp_echo_add #(
      .WIDTH(PARABOLA_W),
      .PARTS(2)
  ) u_rise (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (b_r),
      .i_b     (~a_r),
      .i_carry (1'b1),
      .o_sum   (rise),
      .o_carry (not_negative)
  );

  blr_chirp_echo_add #(
      .WIDTH(PARABOLA_W),
      .PARTS(2)
  ) u_fall (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (a_r),
      .i_b     (~b_r),
      .i_carry (1'b1),
      .o_sum   (fall),
      .o_carry (fall_unused)
  );

  blr_chirp_echo_add #(
      .WIDTH(PARABOLA_W),
      .PARTS(2)
  ) u_center_left (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (c_r),
      .i_b     (~a_r),
      .i_carry (1'b1),
      .o_sum   (center_left),
      .o_carry (center_left_unused)
  );

  blr_chirp_echo_add #(
      .WIDTH(PARABOLA_W),
      .PARTS(2)
  ) u_center_right (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (c_r),
      .i_b     (~b_r),
      .i_carry (1'b1),
      .o_sum   (center_right),
      .o_carry (center_right_unused)
  );

  // den / 2 = (c - a) + (c - b)
  blr_chirp_echo_add #(
      .WIDTH(HALF_DEN_W),
      .PARTS(2)
  ) u_half_den (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     (HALF_DEN_W'(center_left)),
      .i_b     (HALF_DEN_W'(center_right)),
      .i_carry (1'b0),
      .o_sum   (half_den),
      .o_carry (half_den_unused)
  );

  // OFF = floor((128 |num| + den) / (2 den)) = floor((64 |num| + den / 2) / den)
  assign magnitude = not_negative ? rise : fall;

  blr_chirp_echo_add #(
      .WIDTH(OFF_NUM_W),
      .PARTS(2)
  ) u_off_num (
      .i_clk   (i_clk),
      .i_enable(1'b1),
      .i_a     ({2'b00, magnitude, 6'b000000}),
      .i_b     (OFF_NUM_W'(half_den)),
      .i_carry (1'b0),
      .o_sum   (off_num),
      .o_carry (off_num_unused)
  );

  blr_spad_detect_div #(
      .NUM_W  (OFF_NUM_W),
      .DEN_W  (OFF_DEN_W),
      .QUO_W  (OFF_QUO_W),
      .DIGIT_W(2)
  ) u_off_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (off_start),
      .i_num     (off_num),
      .i_den     ({half_den, 1'b0}),
      .o_busy    (off_div_busy),
      .o_valid   (off_div_valid),
      .o_quotient(off_quotient)
  );

  // POS = 64 k + OFF
  assign off_magnitude = (para_state_r == PARA_DIV) ? off_quotient : '0;

  always_ff @(posedge i_clk) begin
    if (para_finish) begin
      if (not_negative) begin
        pos_r[para_slot_r] <= {1'b0, i_entry_bin[para_slot_r], 6'b000000} + POS_W'(off_magnitude);
      end else begin
        pos_r[para_slot_r] <= {1'b0, i_entry_bin[para_slot_r], 6'b000000} - POS_W'(off_magnitude);
      end
    end
  end

  // Present the header fields; the valid entries form a prefix and so do the listed ones
  always_comb begin
    o_count = '0;
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      if (listed_r[slot]) begin
        o_count = ECHO_CNT_W'(slot + 1);
        o_echoes[slot].power = power_r[slot];
        o_echoes[slot].pos = pos_r[slot];
      end else begin
        o_echoes[slot] = '0;
      end
    end
  end

  assign o_noise = noise_r;
  assign o_busy = noise_step_r != '0 || noise_pending_r || item_issue_r || mul_valid_r != '0
      || cmp_valid_r != '0 || float_busy || list_pending_r || power_pending_r || para_state_r != PARA_IDLE;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_noise_div_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) noise_start |-> !noise_div_busy);
  a_off_div_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_start |-> !off_div_busy);
  a_float_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   noise_div_valid |-> !(item_issue_r && item_r != '0));
  a_length_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> i_length != '0 && i_length <= BIN_W'(1 << (BIN_W - 1)));
  a_parabola_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   para_state_r == PARA_PREP && para_wait_r == '0
                   |-> c_r >= a_r && c_r >= b_r && {1'b0, magnitude} <= half_den);
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   off_div_valid |-> off_quotient <= OFF_QUO_W'(32));
  a_listed_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((listed_r + MAX_ECHOES'(1)) & listed_r) == '0);
`endif

endmodule
