// Transform delay-feedback stage

module blr_chirp_fft_stage
  import blr_chirp_pkg::*;
#(
    parameter  int STAGE = 1,
    localparam int IN_W  = FFT_IN_W + STAGE,
    localparam int OUT_W = IN_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Samples of stage STAGE - 1 in natural order, the size with each frame's first sample
    input logic i_valid,
    input logic i_first,
    input logic [LOG_N_W-1:0] i_log_n,
    input logic signed [IN_W-1:0] i_re,
    input logic signed [IN_W-1:0] i_im,

    // Samples of this stage
    output logic o_valid,
    output logic o_first,
    output logic [LOG_N_W-1:0] o_log_n,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int HALF = 1 << (STAGE - 1);
  localparam int GROUP_INDEX_W = (STAGE > 1) ? STAGE - 1 : 1;
  localparam int TWIDDLE_LAT = (STAGE <= 2) ? 2 : 6;
  localparam int LINE_W = 2 * OUT_W + 1;
  localparam int SUM_W = OUT_W + 1;
  localparam int SUM_LOW_W = SUM_W / 2;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;

  // Sample tag through the twiddle pipeline
  typedef struct packed {
    logic first;
    logic [LOG_N_W-1:0] log_n;
    logic active;
    logic lower;
  } tag_t;

  // Delay line word
  typedef struct packed {
    logic valid;
    logic signed [OUT_W-1:0] re;
    logic signed [OUT_W-1:0] im;
  } word_t;

  // Position in the group
  logic [STAGE-1:0] count_r;
  logic [STAGE-1:0] position;
  logic active;
  tag_t tag_in;
  logic [GROUP_INDEX_W-1:0] twiddle_index;

  // Twiddle pipeline
  logic [TWIDDLE_LAT-1:0] tag_valid_r;
  tag_t tag_r[TWIDDLE_LAT];
  logic tag_valid;
  tag_t tag;
  logic signed [OUT_W-1:0] t_re;
  logic signed [OUT_W-1:0] t_im;

  // Butterfly
  word_t delay_in;
  word_t delay_out;
  logic delay_filled;
  logic delayed_valid;
  logic bypass;
  logic butterfly;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] diff_re;
  logic signed [SUM_W-1:0] diff_im;
  logic first_wait_r;
  logic [LOG_N_W-1:0] first_log_n_r;
  logic out_valid_nxt;
  logic out_first_nxt;
  logic signed [OUT_W-1:0] out_re_nxt;
  logic signed [OUT_W-1:0] out_im_nxt;

  // Add or subtract in two halves
  // The high half is formed for both carries of the low half in parallel, so that no carry
  // ripples across the whole word of up to 46 bits.
  function automatic logic [SUM_W-1:0] halves(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                              input logic subtract);
    logic [SUM_W-1:0] operand;
    logic [SUM_LOW_W:0] low;
    logic [SUM_HIGH_W-1:0] high;
    logic [SUM_HIGH_W-1:0] high_carry;
    operand = subtract ? ~b : b;
    low = {1'b0, a[SUM_LOW_W-1:0]} + {1'b0, operand[SUM_LOW_W-1:0]} + (SUM_LOW_W + 1)'(subtract);
    high = a[SUM_W-1:SUM_LOW_W] + operand[SUM_W-1:SUM_LOW_W];
    high_carry = a[SUM_W-1:SUM_LOW_W] + operand[SUM_W-1:SUM_LOW_W] + 1'b1;
    halves = {low[SUM_LOW_W] ? high_carry : high, low[SUM_LOW_W-1:0]};
  endfunction

  // Count samples from each frame's first, so that a frame of any size starts a group
  assign position = i_first ? '0 : count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_enable && i_valid) begin
      count_r <= position + 1'b1;
    end
  end

  // Decide at each frame's first sample whether the stage works or passes the frame by
  if (STAGE <= LOG_N_MIN) begin : g_always
    assign active = 1'b1;
  end else begin : g_sized
    logic active_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r <= 1'b0;
      end else if (i_enable && i_valid && i_first) begin
        active_r <= active;
      end
    end

    assign active = i_first ? (i_log_n >= LOG_N_W'(STAGE)) : active_r;
  end

  // Tag the sample, the lower half of a group being multiplied by its twiddle
  always_comb begin
    tag_in.first  = i_first;
    tag_in.log_n  = i_log_n;
    tag_in.active = active;
    tag_in.lower  = position[STAGE-1];
  end

  // Lower-half samples are never a frame's first, so the counter gives their index
  if (STAGE > 1) begin : g_index
    assign twiddle_index = count_r[GROUP_INDEX_W-1:0];
  end else begin : g_no_index
    assign twiddle_index = '0;
  end

  blr_chirp_fft_twiddle #(
      .STAGE(STAGE),
      .IN_W (IN_W)
  ) u_twiddle (
      .i_clk   (i_clk),
      .i_enable(i_enable),
      .i_apply (i_valid && active && tag_in.lower),
      .i_index (twiddle_index),
      .i_re    (i_re),
      .i_im    (i_im),
      .o_re    (t_re),
      .o_im    (t_im)
  );

  // Carry the tags along the twiddle pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else if (i_enable) begin
      tag_valid_r <= {tag_valid_r[TWIDDLE_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      tag_r[0] <= tag_in;
      for (int step = 1; step < TWIDDLE_LAT; step++) begin
        tag_r[step] <= tag_r[step-1];
      end
    end
  end

  assign tag_valid = tag_valid_r[TWIDDLE_LAT-1];
  assign tag = tag_r[TWIDDLE_LAT-1];

  // Delay line of the upper halves and of the differences
  blr_chirp_fft_delay #(
      .WIDTH(LINE_W),
      .DEPTH(HALF)
  ) u_delay (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_data  (delay_in),
      .o_data  (delay_out),
      .o_filled(delay_filled)
  );

  assign delayed_valid = delay_filled && delay_out.valid;
  assign bypass = tag_valid && !tag.active;
  assign butterfly = tag_valid && tag.active && tag.lower;

  // Butterfly of the delayed upper half u and the product t
  assign sum_re = halves(SUM_W'(delay_out.re), SUM_W'(t_re), 1'b0);
  assign sum_im = halves(SUM_W'(delay_out.im), SUM_W'(t_im), 1'b0);
  assign diff_re = halves(SUM_W'(delay_out.re), SUM_W'(t_re), 1'b1);
  assign diff_im = halves(SUM_W'(delay_out.im), SUM_W'(t_im), 1'b1);

  // Send u + t now and u - t through the line, or store an upper half and send the line out,
  // or pass a smaller frame by
  always_comb begin
    if (butterfly) begin
      out_valid_nxt = 1'b1;
      out_first_nxt = first_wait_r;
      out_re_nxt = OUT_W'(sum_re);
      out_im_nxt = OUT_W'(sum_im);
      delay_in.valid = 1'b1;
      delay_in.re = OUT_W'(diff_re);
      delay_in.im = OUT_W'(diff_im);
    end else if (bypass) begin
      out_valid_nxt = 1'b1;
      out_first_nxt = tag.first;
      out_re_nxt = t_re;
      out_im_nxt = t_im;
      delay_in.valid = 1'b0;
      delay_in.re = t_re;
      delay_in.im = t_im;
    end else begin
      out_valid_nxt = delayed_valid;
      out_first_nxt = 1'b0;
      out_re_nxt = delay_out.re;
      out_im_nxt = delay_out.im;
      delay_in.valid = tag_valid;
      delay_in.re = t_re;
      delay_in.im = t_im;
    end
  end

  // Remember a frame's first sample until its sum leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_wait_r <= 1'b0;
    end else if (i_enable) begin
      if (tag_valid && tag.active && !tag.lower && tag.first) begin
        first_wait_r <= 1'b1;
      end else if (butterfly) begin
        first_wait_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && tag_valid && tag.first) begin
      first_log_n_r <= tag.log_n;
    end
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (i_enable) begin
      o_valid <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      o_first <= out_first_nxt;
      o_log_n <= bypass ? tag.log_n : first_log_n_r;
      o_re    <= out_re_nxt;
      o_im    <= out_im_nxt;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_frames_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable && bypass |-> !delayed_valid)
  else $error("stage %0d: a smaller frame met the previous frame", STAGE);

  a_pair_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable && butterfly |-> delayed_valid)
  else $error("stage %0d: lower half without its upper half", STAGE);

  a_sum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && butterfly |-> (sum_re[OUT_W] == sum_re[OUT_W-1]) &&
      (sum_im[OUT_W] == sum_im[OUT_W-1]) && (diff_re[OUT_W] == diff_re[OUT_W-1]) &&
      (diff_im[OUT_W] == diff_im[OUT_W-1]))
  else $error("stage %0d: butterfly overflows %0d bits", STAGE, OUT_W);

  a_halves_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && butterfly |-> (sum_re == SUM_W'(delay_out.re) + SUM_W'(t_re)) &&
      (sum_im == SUM_W'(delay_out.im) + SUM_W'(t_im)) &&
      (diff_re == SUM_W'(delay_out.re) - SUM_W'(t_re)) &&
      (diff_im == SUM_W'(delay_out.im) - SUM_W'(t_im)))
  else $error("stage %0d: butterfly halves differ from the whole sum", STAGE);
`endif

endmodule
