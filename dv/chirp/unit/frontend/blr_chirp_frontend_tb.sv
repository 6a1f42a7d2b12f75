// Front-end testbench wrapper

module blr_chirp_frontend_tb
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    output logic [3:0] num_channels,

    // Run state and the configuration fields that the front end uses
    input logic run,
    input logic [LOG_N_W-1:0] cfg_log_n,
    input logic [LOG_R_W-1:0] cfg_log_r,
    input logic [SWEEPS_W-1:0] cfg_sweeps,
    input logic [SKIP_W-1:0] cfg_skip,
    input logic [PHASE_W-1:0] cfg_f0,
    input logic [PHASE_W-1:0] cfg_rate,
    input logic [MAX_CHANNELS*DELAY_W-1:0] cfg_delay,
    input logic [FIR_COEFS*FIR_COEF_W-1:0] cfg_fir,

    // ADC source: a hash of the cycle and the channel, optional clipped codes, and a valid gap
    input logic [31:0] adc_seed,
    input logic adc_clip_en,
    input logic [31:0] gap_lo,
    input logic [31:0] gap_hi,
    output logic [31:0] cycle,

    // NCO
    output logic boundary,
    output logic [DAC_W-1:0] dac,
    output logic tx_en,
    output logic sweep,
    output logic idle,

    // FIR outputs
    output logic fir_valid,
    output logic [CHAN_W-1:0] fir_channel,
    output logic fir_q,
    output logic [DEC_W-1:0] fir_y,
    output logic tag_frame_first,
    output logic tag_record,
    output logic [INDEX_W-1:0] tag_index,
    output logic tag_first_sweep,
    output logic tag_last_sweep,
    output logic tag_frame_last,
    output logic tag_gap,

    // Clip counts
    output logic clip_valid,
    output logic [MAX_CHANNELS*CLIP_W-1:0] clips,
    output logic [CHAN_W:0] clip_inc
);

  chirp_cfg_t cfg;
  chirp_cfg_t frame_cfg;
  logic adc_valid;
  logic [NUM_CHANNELS-1:0][ADC_W-1:0] adc_data;
  chirp_tick_t nco_tick;
  chirp_ref_t nco_ref;
  chirp_tick_t mix_tick;
  logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] mix_iq;
  logic mix_clip_valid;
  logic [NUM_CHANNELS-1:0][CLIP_W-1:0] mix_clips;
  logic cic_valid;
  logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] cic_c;
  logic cic_fir_dump;
  chirp_tag_t cic_tag;
  chirp_tag_t fir_tag;
  logic drained_r;

  // Mix a 32-bit word
  function automatic logic [31:0] hash(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  assign num_channels = 4'(NUM_CHANNELS);

  // Configuration from the test
  always_comb begin
    cfg = '0;
    cfg.log_n = cfg_log_n;
    cfg.log_r = cfg_log_r;
    cfg.sweeps = cfg_sweeps;
    cfg.skip = cfg_skip;
    cfg.f0 = cfg_f0;
    cfg.rate = cfg_rate;
    cfg.delay = cfg_delay;
    cfg.fir = cfg_fir;
  end

  // Cycles since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 32'd1;
    end
  end

  // ADC samples of this cycle
  assign adc_valid = !((cycle >= gap_lo) && (cycle < gap_hi));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_adc
    logic [31:0] word;

    assign word = hash(adc_seed + {cycle[28:0], 3'(c)});
    assign adc_data[c] = (adc_clip_en && (word[15:12] == 4'd0)) ? {ADC_W{word[16]}} : word[11:0];
  end

  // Units
  blr_chirp_nco u_nco (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_run      (run),
      .i_cfg      (cfg),
      .o_boundary (boundary),
      .o_frame_cfg(frame_cfg),
      .o_dac      (dac),
      .o_tx_en    (tx_en),
      .o_sweep    (sweep),
      .o_tick     (nco_tick),
      .o_ref      (nco_ref),
      .i_drained  (drained_r),
      .o_idle     (idle)
  );

  blr_chirp_mix #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_mix (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_adc_valid (adc_valid),
      .i_adc_data  (adc_data),
      .i_tick      (nco_tick),
      .i_ref       (nco_ref),
      .i_delay     (frame_cfg.delay),
      .o_tick      (mix_tick),
      .o_iq        (mix_iq),
      .o_clip_valid(mix_clip_valid),
      .o_clips     (mix_clips),
      .o_clip_inc  (clip_inc)
  );

  blr_chirp_cic #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cic (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_tick    (mix_tick),
      .i_iq      (mix_iq),
      .i_log_r   (frame_cfg.log_r),
      .o_valid   (cic_valid),
      .o_c       (cic_c),
      .o_fir_dump(cic_fir_dump),
      .o_tag     (cic_tag)
  );

  blr_chirp_fir #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_fir (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (cic_valid),
      .i_c       (cic_c),
      .i_fir_dump(cic_fir_dump),
      .i_tag     (cic_tag),
      .i_fir     (frame_cfg.fir),
      .o_valid   (fir_valid),
      .o_channel (fir_channel),
      .o_q       (fir_q),
      .o_y       (fir_y),
      .o_tag     (fir_tag)
  );

  // Stand in for the accumulator: the frame is drained after its last output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained_r <= 1'b0;
    end else begin
      drained_r <= fir_valid && fir_tag.frame_last && fir_q
          && (fir_channel == CHAN_W'(NUM_CHANNELS - 1));
    end
  end

  assign tag_frame_first = fir_tag.frame_first;
  assign tag_record = fir_tag.record;
  assign tag_index = fir_tag.index;
  assign tag_first_sweep = fir_tag.first_sweep;
  assign tag_last_sweep = fir_tag.last_sweep;
  assign tag_frame_last = fir_tag.frame_last;
  assign tag_gap = fir_tag.gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_valid <= 1'b0;
    end else begin
      clip_valid <= mix_clip_valid;
    end
  end

  always_ff @(posedge clk) begin
    clips <= '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      clips[c*CLIP_W+:CLIP_W] <= mix_clips[c];
    end
  end

endmodule
