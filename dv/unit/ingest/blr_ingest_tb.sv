// Ingest unit testbench wrapper

module blr_ingest_tb
  import blr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pins
    input logic adc_valid,
    input logic [NUM_BEAMS*ADC_W-1:0] adc_data,

    // Reference step and the fields of its frame configuration
    input logic ref_accum,
    input logic ref_frame_first,
    input logic ref_frame_last,
    input logic ref_chip_last,
    input logic ref_period_first,
    input logic [STATE_W-1:0] ref_state,
    input logic [M_W-1:0] cfg_m,
    input logic [CHIP_DIV_W-1:0] cfg_chip_div,
    input logic [PERIODS_W-1:0] cfg_periods,
    input logic [NUM_BEAMS*DELAY_W-1:0] cfg_delay,
    input logic cfg_diag,

    // Chip items
    output logic chip_valid,
    output logic chip_store,
    output logic chip_frame_first,
    output logic chip_frame_last,
    output logic chip_gap,
    output logic chip_period_first,
    output logic [STATE_W-1:0] chip_addr,
    output logic [NUM_BEAMS*CHIP_W-1:0] chip_value,
    output logic [NUM_BEAMS*CLIP_W-1:0] clip_count,
    output logic [NUM_BEAMS-1:0] clip_event
);

  blr_ref_t ref_step;
  blr_frame_cfg_t ref_cfg;
  blr_chip_t chip;
  // The item's configuration is the step's, which the test drives itself
  /* verilator lint_off UNUSEDSIGNAL */
  blr_frame_cfg_t chip_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_BEAMS-1:0][ADC_W-1:0] adc;
  logic [NUM_BEAMS-1:0][CLIP_W-1:0] clips;

  // Build the step and the configuration
  always_comb begin
    ref_step = '0;
    ref_step.accum = ref_accum;
    ref_step.frame_first = ref_frame_first;
    ref_step.frame_last = ref_frame_last;
    ref_step.chip_last = ref_chip_last;
    ref_step.period_first = ref_period_first;
    ref_step.state = ref_state;

    ref_cfg = '0;
    ref_cfg.cfg.m = cfg_m;
    ref_cfg.cfg.chip_div = cfg_chip_div;
    ref_cfg.cfg.periods = cfg_periods;
    ref_cfg.cfg.delay = cfg_delay;
    ref_cfg.cfg.diag = cfg_diag;
  end

  assign adc = adc_data;

  blr_ingest u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_adc_valid (adc_valid),
      .i_adc_data  (adc),
      .i_ref       (ref_step),
      .i_ref_cfg   (ref_cfg),
      .o_chip_valid(chip_valid),
      .o_chip      (chip),
      .o_chip_cfg  (chip_cfg),
      .o_clip_count(clips),
      .o_clip_event(clip_event)
  );

  // Flatten the item
  assign chip_store = chip.store;
  assign chip_frame_first = chip.frame_first;
  assign chip_frame_last = chip.frame_last;
  assign chip_gap = chip.gap;
  assign chip_period_first = chip.period_first;
  assign chip_addr = chip.addr;
  assign chip_value = chip.value;
  assign clip_count = clips;

endmodule
