// Windowed transform of the accumulated records

module blr_chirp_fft
  import blr_chirp_pkg::*;
#(
    parameter  int NUM_CHANNELS = MAX_CHANNELS,
    parameter  int N_MAX        = 4096,
    localparam int LOG_N_MAX    = $clog2(N_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input  logic       i_job_valid,
    input  chirp_job_t i_job,
    output logic       o_job_ready,

    // Bank reads and set release
    output logic                 o_bank_en,
    output logic [    SET_W-1:0] o_bank_set,
    output logic [   CHAN_W-1:0] o_bank_channel,
    output logic [LOG_N_MAX-1:0] o_bank_addr,
    input  logic [   WORD_W-1:0] i_bank_rdata,
    output logic                 o_release,
    output logic [    SET_W-1:0] o_release_set,

    // Window table writes
    input logic                 i_win_we,
    input logic [LOG_N_MAX-1:0] i_win_addr,
    input logic [    WIN_W-1:0] i_win_data,

    // Bins
    input  logic       i_enable,
    output logic       o_bin_valid,
    output chirp_bin_t o_bin,
    output logic       o_idle
);

  localparam int OUT_W = FFT_IN_W + LOG_N_MAX + 1;
  localparam int FLIGHT_W = LOG_N_MAX + CHAN_W + 3;
  localparam int INFO_DEPTH = 4;

  // Job fields that the bins carry
  typedef struct packed {
    logic [LOG_N_W-1:0] log_n;
    logic [MAX_CHANNELS-1:0][HEADROOM_W-1:0] headroom;
    logic [BIN_W-1:0] bg_lo;
    logic [BIN_W-1:0] bg_hi;
    logic [ECHO_K_W-1:0] echo_k;
  } info_t;

  // Reader
  logic job_held;
  logic start;
  // The set and the window enable of a job end at the reader
  // verilator lint_off UNUSEDSIGNAL
  chirp_job_t start_job;
  // verilator lint_on UNUSEDSIGNAL

  // Stage inputs, one more than the stages
  logic [LOG_N_MAX:0] stage_valid;
  logic [LOG_N_MAX:0] stage_first;
  logic [LOG_N_MAX:0][LOG_N_W-1:0] stage_log_n;
  logic [LOG_N_MAX:0][OUT_W-1:0] stage_re;
  logic [LOG_N_MAX:0][OUT_W-1:0] stage_im;

  // Bin tags
  info_t start_info;
  info_t info;
  logic info_empty;
  logic info_full;
  logic [$clog2(INFO_DEPTH+1)-1:0] info_count;
  logic info_pop;
  logic last_valid;
  logic [BIN_W-1:0] bin_r;
  logic [CHAN_W-1:0] channel_r;
  logic bin_last;
  logic channel_last;
  chirp_bin_t bin_nxt;

  // Occupancy
  logic bin_taken;
  logic [FLIGHT_W-1:0] flight_r;
  logic [FLIGHT_W-1:0] flight_nxt;

  // Bank reads, headroom shift and window
  blr_chirp_fft_window #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_job_valid   (i_job_valid),
      .i_job         (i_job),
      .o_job_ready   (o_job_ready),
      .o_job_held    (job_held),
      .o_bank_en     (o_bank_en),
      .o_bank_set    (o_bank_set),
      .o_bank_channel(o_bank_channel),
      .o_bank_addr   (o_bank_addr),
      .i_bank_rdata  (i_bank_rdata),
      .o_release     (o_release),
      .o_release_set (o_release_set),
      .i_win_we      (i_win_we),
      .i_win_addr    (i_win_addr),
      .i_win_data    (i_win_data),
      .o_start       (start),
      .o_start_job   (start_job),
      .o_valid       (stage_valid[0]),
      .o_first       (stage_first[0]),
      .o_log_n       (stage_log_n[0]),
      .o_re          (stage_re[0][FFT_IN_W-1:0]),
      .o_im          (stage_im[0][FFT_IN_W-1:0])
  );

  assign stage_re[0][OUT_W-1:FFT_IN_W] = {(OUT_W - FFT_IN_W) {stage_re[0][FFT_IN_W-1]}};
  assign stage_im[0][OUT_W-1:FFT_IN_W] = {(OUT_W - FFT_IN_W) {stage_im[0][FFT_IN_W-1]}};

  // Stages, each passing a smaller frame by
  for (genvar stage = 1; stage <= LOG_N_MAX; stage++) begin : g_stage
    localparam int IN_W = FFT_IN_W + stage;
    localparam int STAGE_OUT_W = IN_W + 1;

    logic signed [STAGE_OUT_W-1:0] out_re;
    logic signed [STAGE_OUT_W-1:0] out_im;

    blr_chirp_fft_stage #(
        .STAGE(stage)
    ) u_stage (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_enable(i_enable),
        .i_valid (stage_valid[stage-1]),
        .i_first (stage_first[stage-1]),
        .i_log_n (stage_log_n[stage-1]),
        .i_re    (stage_re[stage-1][IN_W-1:0]),
        .i_im    (stage_im[stage-1][IN_W-1:0]),
        .o_valid (stage_valid[stage]),
        .o_first (stage_first[stage]),
        .o_log_n (stage_log_n[stage]),
        .o_re    (out_re),
        .o_im    (out_im)
    );

    assign stage_re[stage] = OUT_W'(out_re);
    assign stage_im[stage] = OUT_W'(out_im);
  end

  // Keep the job fields of each frame in the pipeline
  always_comb begin
    start_info.log_n = start_job.log_n;
    start_info.headroom = start_job.headroom;
    start_info.bg_lo = start_job.bg_lo;
    start_info.bg_hi = start_job.bg_hi;
    start_info.echo_k = start_job.echo_k;
  end

  blr_fifo #(
      .WIDTH($bits(info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (start),
      .i_push_data(start_info),
      .i_pop      (info_pop),
      .o_pop_data (info),
      .o_empty    (info_empty),
      .o_full     (info_full),
      .o_count    (info_count)
  );

  // Number the bins of each channel and the channels of each frame
  assign last_valid = i_enable && stage_valid[LOG_N_MAX];
  assign bin_last = bin_r == BIN_W'((1 << info.log_n) - 1);
  assign channel_last = channel_r == CHAN_W'(NUM_CHANNELS - 1);
  assign info_pop = last_valid && bin_last && channel_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_r <= '0;
      channel_r <= '0;
    end else if (last_valid) begin
      bin_r <= bin_last ? '0 : bin_r + 1'b1;
      if (bin_last) begin
        channel_r <= channel_last ? '0 : channel_r + 1'b1;
      end
    end
  end

  always_comb begin
    bin_nxt.re = FFT_OUT_W'($signed(stage_re[LOG_N_MAX]));
    bin_nxt.im = FFT_OUT_W'($signed(stage_im[LOG_N_MAX]));
    bin_nxt.channel = channel_r;
    bin_nxt.bin = bin_r;
    bin_nxt.first = bin_r == '0;
    bin_nxt.last = bin_last;
    bin_nxt.frame_last = bin_last && channel_last;
    bin_nxt.log_n = info.log_n;
    bin_nxt.headroom = info.headroom[channel_r];
    bin_nxt.bg_lo = info.bg_lo;
    bin_nxt.bg_hi = info.bg_hi;
    bin_nxt.echo_k = info.echo_k;
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bin_valid <= 1'b0;
    end else if (i_enable) begin
      o_bin_valid <= stage_valid[LOG_N_MAX];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      o_bin <= bin_nxt;
    end
  end

  // Count words from their read to their bin
  assign bin_taken  = o_bin_valid && i_enable;
  assign flight_nxt = flight_r + FLIGHT_W'(o_bank_en) - FLIGHT_W'(bin_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      o_idle   <= 1'b0;
    end else begin
      flight_r <= flight_nxt;
      o_idle   <= !job_held && !(i_job_valid && o_job_ready) && (flight_nxt == '0);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_win_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_we |-> !job_held && (flight_r == '0))
  else $error("window table written while a job runs");

  a_frame_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_valid |-> stage_first[LOG_N_MAX] == ((bin_r == '0) && (channel_r == '0)))
  else $error("frame of the wrong length: first bin at bin %0d of channel %0d", bin_r, channel_r);

  a_frames_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !info_full)
  else $error("more than %0d frames in the pipeline", info_count);

  a_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_valid |-> !info_empty)
  else $error("bin without a job");

  a_frame_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_valid && stage_first[LOG_N_MAX] |-> stage_log_n[LOG_N_MAX] == info.log_n)
  else $error("frame size %0d, job size %0d", stage_log_n[LOG_N_MAX], info.log_n);

  a_bins_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bin_taken |-> ((BIN_W + 1)'(o_bin.bin) < ((BIN_W + 1)'(1) << o_bin.log_n)) &&
      (o_bin.last == (o_bin.bin == BIN_W'((1 << o_bin.log_n) - 1))))
  else $error("bin %0d outside a channel of 2^%0d", o_bin.bin, o_bin.log_n);

  a_held_while_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> $stable(
      o_bin_valid
  ) && (!o_bin_valid || $stable(
      o_bin
  )))
  else $error("bin changed while disabled");

  a_read_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_en |-> i_enable)
  else $error("bank read while disabled");

  a_flight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bin_taken && !o_bank_en && (flight_r == '0)))
  else $error("bin without a read");
`endif

endmodule
