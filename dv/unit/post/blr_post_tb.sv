// Post-processing testbench wrapper

module blr_post_tb
  import blr_pkg::*;
#(
    parameter int BLR_ECHO  = 0,
    parameter int BLR_RCORR = 1
) (
    input logic clk,
    input logic rst_n,

    // Frame handoff
    input logic frame_fire,
    input logic frame_drop,
    output logic ready,
    input logic [M_W-1:0] frame_m,
    input logic frame_diag,
    input logic [ECHO_K_W-1:0] frame_echo_k,
    input logic [LAG_W-1:0] frame_bg_lo,
    input logic [LAG_W-1:0] frame_bg_hi,
    input logic [WIN_W-1:0] frame_win_len,

    // Read-out streams, one field vector per stream
    input logic [2:0] lag_valid,
    output logic [2:0] lag_ready,
    input logic [3*BEAM_W-1:0] lag_beam,
    input logic [3*LAG_W-1:0] lag_lag,
    input logic [3*XF_W-1:0] lag_value,
    input logic [2:0] lag_first,
    input logic [2:0] lag_last,

    // Profile words
    output logic prof_valid,
    input logic prof_ready,
    output logic [BEAM_W-1:0] prof_beam,
    output logic [LAG_W-1:0] prof_lag,
    output logic [MANT_W-1:0] prof_m1,
    output logic [MANT_W-1:0] prof_m2,
    output logic prof_last,

    // Headers
    output logic hdr_valid,
    input logic hdr_ready,
    output logic [BEAM_W-1:0] hdr_beam,
    output logic [EXP_W-1:0] hdr_e1,
    output logic [EXP_W-1:0] hdr_e2,
    output logic [63:0] hdr_mean_int,
    output logic [FRAC_W-1:0] hdr_mean_frac,
    output logic [63:0] hdr_noise_int,
    output logic [FRAC_W-1:0] hdr_noise_frac,
    output logic [ECHO_CNT_W-1:0] hdr_echo_count,
    output logic [$bits(blr_echo_t)*MAX_ECHOES-1:0] hdr_echoes,

    output logic idle
);

  blr_frame_t frame;
  blr_lag_t [2:0] lag;
  blr_prof_t prof;
  blr_hdr_t hdr;

  // Build the frame from the fields that post-processing reads
  always_comb begin
    frame = '0;
    frame.fc.cfg.m = frame_m;
    frame.fc.cfg.diag = frame_diag;
    frame.fc.cfg.echo_k = frame_echo_k;
    frame.fc.cfg.bg_lo = frame_bg_lo;
    frame.fc.cfg.bg_hi = frame_bg_hi;
    frame.fc.drv.win_len = frame_win_len;
  end

  always_comb begin
    for (int stream = 0; stream < 3; stream++) begin
      lag[stream].beam  = lag_beam[stream*BEAM_W+:BEAM_W];
      lag[stream].lag   = lag_lag[stream*LAG_W+:LAG_W];
      lag[stream].value = lag_value[stream*XF_W+:XF_W];
      lag[stream].first = lag_first[stream];
      lag[stream].last  = lag_last[stream];
    end
  end

  blr_post #(
      .BLR_ECHO (BLR_ECHO),
      .BLR_RCORR(BLR_RCORR)
  ) u_post (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_frame_fire(frame_fire),
      .i_frame(frame),
      .i_frame_drop(frame_drop),
      .o_ready(ready),
      .i_lag_valid(lag_valid),
      .i_lag(lag),
      .o_lag_ready(lag_ready),
      .o_prof_valid(prof_valid),
      .o_prof(prof),
      .i_prof_ready(prof_ready),
      .o_hdr_valid(hdr_valid),
      .o_hdr(hdr),
      .i_hdr_ready(hdr_ready),
      .o_idle(idle)
  );

  assign prof_beam = prof.beam;
  assign prof_lag = prof.lag;
  assign prof_m1 = prof.m1;
  assign prof_m2 = prof.m2;
  assign prof_last = prof.last;

  assign hdr_beam = hdr.beam;
  assign hdr_e1 = hdr.e1;
  assign hdr_e2 = hdr.e2;
  assign hdr_mean_int = hdr.mean_int;
  assign hdr_mean_frac = hdr.mean_frac;
  assign hdr_noise_int = hdr.noise_int;
  assign hdr_noise_frac = hdr.noise_frac;
  assign hdr_echo_count = hdr.echo_count;
  assign hdr_echoes = hdr.echoes;

endmodule
