// Chirp profile and echo unit

module blr_chirp_echo
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_enable,
    input  logic        i_bin_valid,
    input  chirp_bin_t  i_bin,
    output logic        o_beat_valid,
    output chirp_beat_t o_beat,
    output logic        o_hdr_valid,
    output chirp_hdr_t  o_hdr,
    output logic        o_idle
);

  localparam int PW = 2 * FFT_OUT_W;
  localparam int SUM_W = PW + BIN_W - 1;
  localparam int HALF_W = BIN_W - 1;
  localparam int SHIFT_W = 8;
  localparam int SUM_PARTS = 4;
  localparam int SUM_PART_W = (SUM_W + SUM_PARTS - 1) / SUM_PARTS;
  localparam int SUM_PAD_W = SUM_PART_W * SUM_PARTS;
  // The noise sum takes its last carries SUM_PARTS - 1 cycles after its last bin, which is
  // SETTLE cycles after the keeper has judged that bin
  localparam int SETTLE = 2;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [HALF_W-1:0] index;
    logic first;
    logic last;
    logic frame_last;
    logic positive;
    logic window;
    logic eligible;
    logic half_end;
    logic [HEADROOM_W-1:0] headroom;
  } meta_t;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [HALF_W-1:0] index;
    logic last;
    logic frame_last;
    logic positive;
    logic half_end;
    logic [HEADROOM_W-1:0] headroom;
  } out_meta_t;

  // Input
  logic in_valid_r;
  chirp_bin_t in_bin_r;
  logic [LOG_N_W-1:0] half_log;
  meta_t in_meta;
  logic open_r;
  logic [BIN_W-1:0] length_r;
  logic [ECHO_K_W-1:0] echo_k_r;
  logic [HEADROOM_W-1:0] headroom_r;

  // Power
  logic power_valid;
  logic [PW-1:0] power;
  meta_t power_meta;
  logic power_busy;

  // Noise sum in parts with carries in flight
  logic sum_take;
  logic sum_restart;
  logic [SUM_PAD_W-1:0] addend;
  logic [SUM_PAD_W-1:0] sum_r;
  logic [SUM_PARTS-2:0] sum_carry_r;
  logic [SUM_PARTS-1:0][SUM_PART_W:0] sum_step;

  // Candidates and the top four
  logic keep_half_end;
  logic keep_clear;
  logic keep_busy;
  logic [MAX_ECHOES-1:0] entry_valid;
  logic [MAX_ECHOES-1:0][HALF_W-1:0] entry_bin;
  logic [MAX_ECHOES-1:0][PW-1:0] entry_left;
  logic [MAX_ECHOES-1:0][PW-1:0] entry_center;
  logic [MAX_ECHOES-1:0][PW-1:0] entry_right;
  logic [SETTLE-1:0] settle_r;
  logic finish_start;
  logic finish_busy;
  logic [FLOAT_W-1:0] noise;
  logic [ECHO_CNT_W-1:0] count;
  chirp_echo_t [MAX_ECHOES-1:0] echoes;

  // Profile
  logic signed [SHIFT_W-1:0] profile_shift;
  logic float_valid;
  logic [FLOAT_W-1:0] float_bits;
  out_meta_t profile_meta;
  out_meta_t float_meta;
  logic float_busy;
  logic out_take;
  logic [FLOAT_W-1:0] low_r;
  logic beat_valid_r;
  chirp_beat_t beat_r;
  logic hdr_valid_r;
  chirp_hdr_t hdr_r;

  // Take a bin
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (i_enable) begin
      in_valid_r <= i_bin_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && i_bin_valid) begin
      in_bin_r <= i_bin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_enable && i_bin_valid) begin
      open_r <= !i_bin.last;
    end
  end

  // Mark the bin: positive half, last positive bin, noise window, candidate judge
  assign half_log = in_bin_r.log_n - LOG_N_W'(1);

  always_comb begin
    in_meta.channel = in_bin_r.channel;
    in_meta.index = in_bin_r.bin[HALF_W-1:0];
    in_meta.first = in_bin_r.first;
    in_meta.last = in_bin_r.last;
    in_meta.frame_last = in_bin_r.frame_last;
    in_meta.positive = (in_bin_r.bin >> half_log) == '0;
    in_meta.window = (in_bin_r.bin >= in_bin_r.bg_lo) && (in_bin_r.bin <= in_bin_r.bg_hi);
    in_meta.eligible = in_meta.positive && (in_bin_r.bin >= BIN_W'(2));
    in_meta.half_end = (in_bin_r.bin == (BIN_W'(1) << half_log) - BIN_W'(1));
    in_meta.headroom = in_bin_r.headroom;
  end

  // Keep the channel's noise window and threshold until the finisher takes them
  always_ff @(posedge i_clk) begin
    if (i_enable && in_valid_r && in_bin_r.first) begin
      length_r   <= in_bin_r.bg_hi - in_bin_r.bg_lo + BIN_W'(1);
      echo_k_r   <= in_bin_r.echo_k;
      headroom_r <= in_bin_r.headroom;
    end
  end

  blr_chirp_echo_power #(
      .TAG_W($bits(meta_t))
  ) u_power (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_valid (in_valid_r),
      .i_re    (in_bin_r.re),
      .i_im    (in_bin_r.im),
      .i_tag   (in_meta),
      .o_valid (power_valid),
      .o_power (power),
      .o_tag   (power_meta),
      .o_busy  (power_busy)
  );

  // Sum the noise window. Every part adds its share and the carry of the part below from the
  // cycle before, so the carries keep moving up while no bin comes.
  assign sum_take = i_enable && power_valid;
  assign sum_restart = sum_take && power_meta.first;
  assign addend = (sum_take && power_meta.window) ? SUM_PAD_W'(power) : '0;

  always_comb begin
    for (int part = 0; part < SUM_PARTS; part++) begin
      sum_step[part] = {1'b0, sum_r[part*SUM_PART_W+:SUM_PART_W] & {SUM_PART_W{!sum_restart}}}
          + {1'b0, addend[part*SUM_PART_W+:SUM_PART_W]};
      if (part > 0) begin
        sum_step[part] = sum_step[part] + (SUM_PART_W + 1)'(sum_carry_r[part-1] && !sum_restart);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < SUM_PARTS; part++) begin
      sum_r[part*SUM_PART_W+:SUM_PART_W] <= sum_step[part][SUM_PART_W-1:0];
      if (part < SUM_PARTS - 1) begin
        sum_carry_r[part] <= sum_step[part][SUM_PART_W];
      end
    end
  end

  blr_chirp_echo_keep u_keep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_valid       (power_valid),
      .i_power       (power),
      .i_index       (power_meta.index),
      .i_first       (power_meta.first),
      .i_eligible    (power_meta.eligible),
      .i_half_end    (power_meta.half_end),
      .o_half_end    (keep_half_end),
      .o_clear       (keep_clear),
      .o_busy        (keep_busy),
      .o_entry_valid (entry_valid),
      .o_entry_bin   (entry_bin),
      .o_entry_left  (entry_left),
      .o_entry_center(entry_center),
      .o_entry_right (entry_right)
  );

  // Start the finisher once the sum has settled. It reads the entries in place, and they stay
  // until the next channel's bin 0 reaches the keeper at least N/2 cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else begin
      settle_r <= {settle_r[SETTLE-2:0], keep_half_end};
    end
  end

  assign finish_start = settle_r[SETTLE-1];

  blr_chirp_echo_finish u_finish (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (finish_start),
      .i_sum         (sum_r[SUM_W-1:0]),
      .i_length      (length_r),
      .i_echo_k      (echo_k_r),
      .i_headroom    (headroom_r),
      .i_entry_valid (entry_valid),
      .i_entry_bin   (entry_bin),
      .i_entry_left  (entry_left),
      .i_entry_center(entry_center),
      .i_entry_right (entry_right),
      .o_busy        (finish_busy),
      .o_noise       (noise),
      .o_count       (count),
      .o_echoes      (echoes)
  );

  // Convert the profile
  assign profile_shift = SHIFT_W'({power_meta.headroom, 1'b0}) + SHIFT_W'(2 * GUARD_W);

  always_comb begin
    profile_meta.channel = power_meta.channel;
    profile_meta.index = power_meta.index;
    profile_meta.last = power_meta.last;
    profile_meta.frame_last = power_meta.frame_last;
    profile_meta.positive = power_meta.positive;
    profile_meta.half_end = power_meta.half_end;
    profile_meta.headroom = power_meta.headroom;
  end

  blr_chirp_echo_float #(
      .VALUE_W(PW),
      .SHIFT_W(SHIFT_W),
      .TAG_W  ($bits(out_meta_t))
  ) u_float (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_valid (power_valid),
      .i_value (power),
      .i_shift (profile_shift),
      .i_tag   (profile_meta),
      .o_valid (float_valid),
      .o_bits  (float_bits),
      .o_tag   (float_meta),
      .o_busy  (float_busy)
  );

  // Pair the bins into beats, and send the header with the channel's last bin
  assign out_take = i_enable && float_valid;

  always_ff @(posedge i_clk) begin
    if (out_take && float_meta.positive && !float_meta.index[0]) begin
      low_r <= float_bits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      hdr_valid_r  <= 1'b0;
    end else if (i_enable) begin
      beat_valid_r <= float_valid && float_meta.positive && float_meta.index[0];
      hdr_valid_r  <= float_valid && float_meta.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_take && float_meta.positive && float_meta.index[0]) begin
      beat_r.data <= {float_bits, low_r};
      beat_r.channel <= float_meta.channel;
      beat_r.index <= (BIN_W - 1)'(float_meta.index[HALF_W-1:1]);
      beat_r.last <= float_meta.half_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_take && float_meta.last) begin
      hdr_r.channel <= float_meta.channel;
      hdr_r.frame_last <= float_meta.frame_last;
      hdr_r.noise <= noise;
      hdr_r.headroom <= float_meta.headroom;
      hdr_r.count <= count;
      hdr_r.echoes <= echoes;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;
  assign o_hdr_valid = hdr_valid_r;
  assign o_hdr = hdr_r;
  assign o_idle = !open_r && !in_valid_r && !power_busy && !keep_busy && (settle_r == '0)
      && !finish_busy && !float_busy && !beat_valid_r && !hdr_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic taken;
  logic [BIN_W-1:0] next_bin_r;
  logic [CHAN_W-1:0] channel_r;
  logic [LOG_N_W-1:0] log_n_r;
  logic [1:0] owed_r;
  logic started_r;

  assign taken = i_enable && i_bin_valid;

  always_ff @(posedge i_clk) begin
    if (taken) begin
      next_bin_r <= i_bin.bin + BIN_W'(1);
      channel_r  <= i_bin.channel;
      log_n_r    <= i_bin.log_n;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      started_r <= 1'b0;
    end else begin
      owed_r <= owed_r + 2'(taken && i_bin.last) - 2'(o_hdr_valid && i_enable);
      if (finish_start) begin
        started_r <= 1'b1;
      end else if (out_take && float_meta.last) begin
        started_r <= 1'b0;
      end
    end
  end

  a_bin_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   taken |-> i_bin.log_n >= LOG_N_W'(LOG_N_MIN)
                   && i_bin.log_n <= LOG_N_W'(LOG_N_MAX_MAX)
                   && i_bin.bg_lo <= i_bin.bg_hi
                   && i_bin.bg_hi < (BIN_W'(1) << (i_bin.log_n - LOG_N_W'(1)))
                   && i_bin.echo_k != '0 && 32'(i_bin.channel) < NUM_CHANNELS);
  a_first_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   taken |-> i_bin.first == (i_bin.bin == '0));
  a_last_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   taken |-> i_bin.last == (i_bin.bin == (BIN_W'(1) << i_bin.log_n) - BIN_W'(1)));
  a_channel_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken && !open_r |-> i_bin.first);
  a_bins_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   taken && open_r |-> i_bin.bin == next_bin_r && i_bin.channel == channel_r
                   && i_bin.log_n == log_n_r);
  a_beat_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_beat_valid |-> o_beat.index < ((BIN_W - 1)'(1) << (log_n_r - LOG_N_W'(2))));
  a_headers_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= 2'd1);
  a_header_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_valid |-> owed_r == 2'd1);
  a_header_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_take && float_meta.last |-> started_r && !finish_busy);
  a_finish_before_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   keep_clear |-> !finish_busy && settle_r == '0);
  a_sum_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   finish_start |-> sum_carry_r == '0 && sum_r[SUM_PAD_W-1:SUM_W] == '0);
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> $stable(
      o_beat_valid
  ) && $stable(
      o_hdr_valid
  ));
  a_beat_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable && o_beat_valid |=> $stable(
      o_beat
  ));
  a_hdr_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable && o_hdr_valid |=> $stable(
      o_hdr
  ));
`endif

endmodule
