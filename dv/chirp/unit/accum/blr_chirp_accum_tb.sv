// Accumulator and bank testbench wrapper

module blr_chirp_accum_tb
  import blr_chirp_pkg::*;
#(
    parameter  int NUM_CHANNELS = MAX_CHANNELS,
    parameter  int N_MAX        = 4096,
    localparam int ADDR_W       = $clog2(N_MAX),
    localparam int FRAME_W      = $bits(chirp_frame_t)
) (
    output logic clk,
    input  logic rst_n,

    // Sizes, for the test to check its own layout
    output logic [ 7:0] num_channels,
    output logic [15:0] n_max,
    output logic [15:0] frame_bits,
    output logic [15:0] cfg_bits,
    output logic [15:0] tag_bits,

    // Player of the FIR output, the clip counts and the frame configuration
    input  logic        play_load,
    input  logic        play_start,
    input  logic [31:0] play_length,
    input  logic [15:0] play_spacing,
    output logic        play_busy,
    output logic [31:0] cycle,

    // FIR output as played
    output logic fir_valid,
    output logic fir_q,
    output logic [CHAN_W-1:0] fir_channel,
    output logic fir_record,
    output logic fir_frame_last,

    // Bank ports of the accumulator
    output logic [NUM_CHANNELS-1:0] bank_en,
    output logic [NUM_CHANNELS-1:0] bank_we,

    // Handoff, ownership and release
    output logic handoff_valid,
    output logic [FRAME_W-1:0] handoff,
    input logic handoff_ready,
    output logic [NUM_SETS-1:0] chain_owns,
    input logic release_fft,
    input logic [SET_W-1:0] release_fft_set,
    input logic release_drop,
    input logic [SET_W-1:0] release_drop_set,

    // FFT read port
    input  logic              fft_en,
    input  logic [ SET_W-1:0] fft_set,
    input  logic [CHAN_W-1:0] fft_channel,
    input  logic [ADDR_W-1:0] fft_addr,
    output logic [WORD_W-1:0] fft_rdata,

    // Events and their counts
    output logic drained,
    output logic ev_overrun,
    output logic ev_gap,
    output logic idle,
    output logic [31:0] drained_count,
    output logic [31:0] overrun_count,
    output logic [31:0] gap_count
);

  // Script entry: the samples of every channel (I in the low half), the tag, and controls
  localparam int SAMPLE_W = 2 * DEC_W;
  localparam int TAG_W = $bits(chirp_tag_t);
  localparam int TAG_LSB = MAX_CHANNELS * SAMPLE_W;
  localparam int CLIP_BIT = TAG_LSB + TAG_W;
  localparam int SPLIT_BIT = CLIP_BIT + 1;
  localparam int CFG_BIT = CLIP_BIT + 2;
  localparam int ENTRY_W = 320;
  localparam int SCRIPT_DEPTH = 1 << 17;
  localparam int TABLE_DEPTH = 1024;
  localparam int CFG_W = $bits(chirp_cfg_t);
  localparam int CLIPS_W = MAX_CHANNELS * CLIP_W;

  // Clock of 10 ns, generated here because the simulator runs three times faster than with a
  // clock driven from the test
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [ENTRY_W-1:0] script[SCRIPT_DEPTH];
  logic [CFG_W-1:0] cfg_table[TABLE_DEPTH];
  logic [CLIPS_W-1:0] clip_table[TABLE_DEPTH];

  logic busy_r;
  logic [31:0] entry_r;
  logic [15:0] slot_r;
  logic [31:0] cfg_idx_r;
  logic [31:0] clip_idx_r;
  logic [31:0] cycle_r;
  logic [ENTRY_W-1:0] entry;
  logic split;
  logic [15:0] output_idx;
  logic emit;
  logic [CHAN_W-1:0] emit_channel;
  logic emit_q;
  logic [SAMPLE_W-1:0] emit_sample;

  chirp_cfg_t frame_cfg_r;
  logic clip_valid_r;
  logic [MAX_CHANNELS-1:0][CLIP_W-1:0] clips_r;
  logic [NUM_CHANNELS-1:0][CLIP_W-1:0] clips;

  // FIR side
  logic in_valid;
  logic [CHAN_W-1:0] in_channel;
  logic in_q;
  logic signed [DEC_W-1:0] in_y;
  chirp_tag_t in_tag;

  // Bank side
  logic [NUM_CHANNELS-1:0][SET_W-1:0] acc_set;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] acc_addr;
  logic [NUM_CHANNELS-1:0][WORD_W-1:0] acc_wdata;
  logic [NUM_CHANNELS-1:0][WORD_W-1:0] acc_rdata;
  chirp_frame_t handoff_frame;

  assign num_channels = 8'(NUM_CHANNELS);
  assign n_max = 16'(N_MAX);
  assign frame_bits = 16'(FRAME_W);
  assign cfg_bits = 16'(CFG_W);
  assign tag_bits = 16'(TAG_W);

  // Read the script files written by the test
  always @(posedge clk) begin
    if (play_load) begin
      $readmemh("accum_script.hex", script);
      $readmemh("accum_cfg.hex", cfg_table);
      $readmemh("accum_clips.hex", clip_table);
    end
  end

  // Play one entry per period: the 2C outputs from slot 0, or every other slot when split
  assign entry = script[entry_r];
  assign split = entry[SPLIT_BIT];
  assign output_idx = split ? (slot_r >> 1) : slot_r;
  assign emit = busy_r && (!split || !slot_r[0]) && (32'(output_idx) < 2 * NUM_CHANNELS);
  assign emit_channel = CHAN_W'(output_idx >> 1);
  assign emit_q = output_idx[0];
  assign emit_sample = entry[32'(emit_channel)*SAMPLE_W+:SAMPLE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_r <= 1'b0;
      entry_r <= '0;
      slot_r <= '0;
      cfg_idx_r <= '0;
      clip_idx_r <= '0;
      clip_valid_r <= 1'b0;
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1;
      clip_valid_r <= 1'b0;
      if (play_start) begin
        busy_r <= play_length != 0;
        entry_r <= '0;
        slot_r <= '0;
        cfg_idx_r <= '0;
        clip_idx_r <= '0;
      end else if (busy_r) begin
        if ((slot_r == 0) && entry[CFG_BIT]) begin
          frame_cfg_r <= cfg_table[cfg_idx_r];
          cfg_idx_r   <= cfg_idx_r + 1;
        end
        if (slot_r == play_spacing - 1) begin
          if (entry[CLIP_BIT]) begin
            clip_valid_r <= 1'b1;
            clips_r <= clip_table[clip_idx_r];
            clip_idx_r <= clip_idx_r + 1;
          end
          slot_r  <= '0;
          entry_r <= entry_r + 1;
          busy_r  <= entry_r + 1 < play_length;
        end else begin
          slot_r <= slot_r + 1;
        end
      end
    end
  end

  // Drive the accumulator from the entry
  always_comb begin
    in_valid = emit;
    in_channel = emit_channel;
    in_q = emit_q;
    in_y = emit_q ? emit_sample[SAMPLE_W-1:DEC_W] : emit_sample[DEC_W-1:0];
    in_tag = entry[TAG_LSB+:TAG_W];
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      clips[channel] = clips_r[channel];
    end
  end

  assign play_busy = busy_r;
  assign cycle = cycle_r;
  assign fir_valid = in_valid;
  assign fir_q = in_q;
  assign fir_channel = in_channel;
  assign fir_record = in_tag.record;
  assign fir_frame_last = in_tag.frame_last;

  blr_chirp_accum #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_accum (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_valid           (in_valid),
      .i_channel         (in_channel),
      .i_q               (in_q),
      .i_y               (in_y),
      .i_tag             (in_tag),
      .i_frame_cfg       (frame_cfg_r),
      .i_clip_valid      (clip_valid_r),
      .i_clips           (clips),
      .o_bank_en         (bank_en),
      .o_bank_we         (bank_we),
      .o_bank_set        (acc_set),
      .o_bank_addr       (acc_addr),
      .o_bank_wdata      (acc_wdata),
      .i_bank_rdata      (acc_rdata),
      .o_chain_owns      (chain_owns),
      .o_handoff_valid   (handoff_valid),
      .o_handoff         (handoff_frame),
      .i_handoff_ready   (handoff_ready),
      .i_release_fft     (release_fft),
      .i_release_fft_set (release_fft_set),
      .i_release_drop    (release_drop),
      .i_release_drop_set(release_drop_set),
      .o_drained         (drained),
      .o_ev_overrun      (ev_overrun),
      .o_ev_gap          (ev_gap),
      .o_idle            (idle)
  );

  assign handoff = handoff_frame;

  blr_chirp_banks #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_banks (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_chain_owns (chain_owns),
      .i_bank_en    (bank_en),
      .i_bank_we    (bank_we),
      .i_bank_set   (acc_set),
      .i_bank_addr  (acc_addr),
      .i_bank_wdata (acc_wdata),
      .o_bank_rdata (acc_rdata),
      .i_fft_en     (fft_en),
      .i_fft_set    (fft_set),
      .i_fft_channel(fft_channel),
      .i_fft_addr   (fft_addr),
      .o_fft_rdata  (fft_rdata)
  );

  // Count the events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_count <= '0;
      overrun_count <= '0;
      gap_count <= '0;
    end else begin
      drained_count <= drained_count + 32'(drained);
      overrun_count <= overrun_count + 32'(ev_overrun);
      gap_count <= gap_count + 32'(ev_gap);
    end
  end

endmodule
