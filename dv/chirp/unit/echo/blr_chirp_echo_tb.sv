// Echo unit testbench wrapper

module blr_chirp_echo_tb
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Chain enable from the DMA side
    input logic enable,

    // Bin stream as the transform sends it
    input logic bin_valid,
    input logic signed [FFT_OUT_W-1:0] bin_re,
    input logic signed [FFT_OUT_W-1:0] bin_im,
    input logic [CHAN_W-1:0] bin_channel,
    input logic [BIN_W-1:0] bin_index,
    input logic bin_first,
    input logic bin_last,
    input logic bin_frame_last,
    input logic [LOG_N_W-1:0] bin_log_n,
    input logic [HEADROOM_W-1:0] bin_headroom,
    input logic [BIN_W-1:0] bin_bg_lo,
    input logic [BIN_W-1:0] bin_bg_hi,
    input logic [ECHO_K_W-1:0] bin_echo_k,

    // Profile beats
    output logic beat_valid,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic [CHAN_W-1:0] beat_channel,
    output logic [BIN_W-2:0] beat_index,
    output logic beat_last,

    // Channel headers, echo j in bits 32 j + 31 to 32 j and 18 j + 17 to 18 j
    output logic hdr_valid,
    output logic [CHAN_W-1:0] hdr_channel,
    output logic hdr_frame_last,
    output logic [FLOAT_W-1:0] hdr_noise,
    output logic [HEADROOM_W-1:0] hdr_headroom,
    output logic [ECHO_CNT_W-1:0] hdr_count,
    output logic [MAX_ECHOES*FLOAT_W-1:0] hdr_powers,
    output logic [MAX_ECHOES*POS_W-1:0] hdr_positions,

    output logic idle
);

  chirp_bin_t  bin;
  chirp_beat_t beat;
  chirp_hdr_t  hdr;

  always_comb begin
    bin.re = bin_re;
    bin.im = bin_im;
    bin.channel = bin_channel;
    bin.bin = bin_index;
    bin.first = bin_first;
    bin.last = bin_last;
    bin.frame_last = bin_frame_last;
    bin.log_n = bin_log_n;
    bin.headroom = bin_headroom;
    bin.bg_lo = bin_bg_lo;
    bin.bg_hi = bin_bg_hi;
    bin.echo_k = bin_echo_k;
  end

  blr_chirp_echo #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_bin_valid (bin_valid),
      .i_bin       (bin),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .o_hdr_valid (hdr_valid),
      .o_hdr       (hdr),
      .o_idle      (idle)
  );

  always_comb begin
    beat_data = beat.data;
    beat_channel = beat.channel;
    beat_index = beat.index;
    beat_last = beat.last;
    hdr_channel = hdr.channel;
    hdr_frame_last = hdr.frame_last;
    hdr_noise = hdr.noise;
    hdr_headroom = hdr.headroom;
    hdr_count = hdr.count;
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      hdr_powers[slot*FLOAT_W+:FLOAT_W] = hdr.echoes[slot].power;
      hdr_positions[slot*POS_W+:POS_W]  = hdr.echoes[slot].pos;
    end
  end

endmodule
