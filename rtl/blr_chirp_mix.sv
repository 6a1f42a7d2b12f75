// Receive alignment and complex mixer

module blr_chirp_mix
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADC pins
    input logic i_adc_valid,
    input logic [NUM_CHANNELS-1:0][ADC_W-1:0] i_adc_data,

    // Timeline, reference and the frame's distance offsets
    input chirp_tick_t i_tick,
    input chirp_ref_t i_ref,
    // Offsets of the channels from NUM_CHANNELS up are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_CHANNELS-1:0][DELAY_W-1:0] i_delay,
    /* verilator lint_on UNUSEDSIGNAL */

    // Products, I in [c][0] and Q in [c][1]
    output chirp_tick_t o_tick,
    output logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] o_iq,

    // Clip counts
    output logic o_clip_valid,
    output logic [NUM_CHANNELS-1:0][CLIP_W-1:0] o_clips,
    output logic [CHAN_W:0] o_clip_inc
);

  localparam int LINE_ADDR_W = $clog2(DMAX);
  localparam int SIGNED_W = ADC_W;
  localparam int PRODUCT_W = SIGNED_W + REF_W;
  // The reference is split in an unsigned low byte and a signed high byte
  localparam int REF_LO_W = 8;
  localparam int PART_LO_W = SIGNED_W + REF_LO_W + 1;
  localparam int PART_HI_W = SIGNED_W + REF_W - REF_LO_W;
  localparam int CLIP_INC_W = CHAN_W + 1;
  // Stages from the read of the line to the products
  localparam int STAGES = 4;

  // One sample of the delay line
  typedef struct packed {
    logic valid;
    logic [ADC_W-1:0] code;
  } sample_t;

  // Pin registers and line write
  logic adc_valid_r;
  logic [NUM_CHANNELS-1:0][ADC_W-1:0] adc_data_r;
  logic [LINE_ADDR_W-1:0] line_ptr_r;

  // Frame offsets and read alignment
  logic [NUM_CHANNELS-1:0][DELAY_W-1:0] delay_r;
  logic [NUM_CHANNELS-1:0][DELAY_W-1:0] delay;
  logic [NUM_CHANNELS-1:0] forward_r;
  sample_t [NUM_CHANNELS-1:0] forward_data_r;
  sample_t [NUM_CHANNELS-1:0] line_rd_data;
  sample_t [NUM_CHANNELS-1:0] sample_r;

  // Timeline and reference along the stages
  chirp_tick_t tick_r[STAGES+1];
  chirp_ref_t ref_r[3];

  // Products and rounding
  sample_t [NUM_CHANNELS-1:0] line_sample;
  logic [NUM_CHANNELS-1:0][SIGNED_W-1:0] offset_r;
  logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] iq_r;

  // Gap and clips
  logic [NUM_CHANNELS-1:0] sample_valid;
  logic miss;
  logic gap_r;
  chirp_tick_t gap_tick;
  logic [NUM_CHANNELS-1:0] clip;
  logic [NUM_CHANNELS-1:0] clip_r;
  logic [NUM_CHANNELS-1:0][CLIP_W-1:0] clip_count_r;
  logic [NUM_CHANNELS-1:0][CLIP_W-1:0] clip_sum;
  logic clip_valid_r;
  logic [NUM_CHANNELS-1:0][CLIP_W-1:0] clips_r;
  logic [CLIP_INC_W-1:0] clip_inc_r;

  // Count the set bits of a channel mask
  function automatic logic [CLIP_INC_W-1:0] ones(input logic [NUM_CHANNELS-1:0] bits);
    ones = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ones = ones + CLIP_INC_W'(bits[c]);
    end
  endfunction

  // Register the pins, ignoring samples in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adc_valid_r <= 1'b0;
      line_ptr_r  <= '0;
    end else begin
      adc_valid_r <= i_adc_valid;
      line_ptr_r  <= line_ptr_r + LINE_ADDR_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    adc_data_r <= i_adc_data;
  end

  // Take the frame's offsets with its first tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= '0;
    end else if (i_tick.frame_start) begin
      delay_r <= delay;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    sample_t wr_data;
    logic [LINE_ADDR_W-1:0] rd_addr;

    assign delay[c] = i_tick.frame_start ? i_delay[c] : delay_r[c];

    // Read the sample of pin cycle T - DMAX + DELAY for the tick of cycle T
    // The sample was written 63 - DELAY cycles before the read. At DELAY = 63 it is written in
    // the cycle of the read, so it is taken from the write data instead.
    assign wr_data.valid = adc_valid_r;
    assign wr_data.code = adc_data_r[c];
    assign rd_addr = line_ptr_r + LINE_ADDR_W'(delay[c]) + LINE_ADDR_W'(1);

    blr_ram_1r1w #(
        .WIDTH($bits(sample_t)),
        .DEPTH(DMAX)
    ) u_line (
        .i_clk    (i_clk),
        .i_rd_en  (1'b1),
        .i_rd_addr(rd_addr),
        .o_rd_data(line_rd_data[c]),
        .i_wr_en  (1'b1),
        .i_wr_addr(line_ptr_r),
        .i_wr_data(wr_data)
    );

    always_ff @(posedge i_clk) begin
      forward_r[c] <= (delay[c] == DELAY_W'(DMAX - 1));
      forward_data_r[c] <= wr_data;
    end

    assign line_sample[c] = forward_r[c] ? forward_data_r[c] : line_rd_data[c];

    // Remove the offset, zero outside frames and for missing samples
    always_ff @(posedge i_clk) begin
      sample_r[c] <= line_sample[c];
      offset_r[c] <= (line_sample[c].valid && tick_r[1].in_frame) ?
          {~line_sample[c].code[ADC_W-1], line_sample[c].code[ADC_W-2:0]} : '0;
    end

    assign sample_valid[c] = sample_r[c].valid;

    assign clip[c] = tick_r[2].in_frame && sample_r[c].valid
        && ((sample_r[c].code == '0) || (sample_r[c].code == ADC_CODE_MAX));

    for (genvar part = 0; part < 2; part++) begin : g_part
      logic [REF_W-1:0] reference;
      logic signed [PART_LO_W-1:0] part_lo_r;
      logic signed [PART_HI_W-1:0] part_hi_r;
      logic signed [PRODUCT_W-1:0] product;

      assign reference = (part == 0) ? ref_r[2].cos : ref_r[2].sin;

      // Multiply by the low and high bytes of the reference
      always_ff @(posedge i_clk) begin
        part_lo_r <= PART_LO_W'($signed(offset_r[c]) * $signed({1'b0, reference[REF_LO_W-1:0]}));
        part_hi_r <= PART_HI_W'($signed(offset_r[c]) * $signed(reference[REF_W-1:REF_LO_W]));
      end

      // Join the partial products and round
      assign product = PRODUCT_W'({part_hi_r, {REF_LO_W{1'b0}}}) + PRODUCT_W'(part_lo_r)
          + PRODUCT_W'(1 << (MIX_SHIFT - 1));

      always_ff @(posedge i_clk) begin
        iq_r[c][part] <= MIX_W'(product >>> MIX_SHIFT);
      end
    end

    assign clip_sum[c] = clip_count_r[c] + CLIP_W'(clip_r[c]);
  end

  // Timeline along the stages
  assign tick_r[0] = i_tick;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_tick
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tick_r[stage+1] <= '0;
      end else if (stage == 2) begin
        tick_r[stage+1] <= gap_tick;
      end else begin
        tick_r[stage+1] <= tick_r[stage];
      end
    end
  end

  assign ref_r[0] = i_ref;

  always_ff @(posedge i_clk) begin
    ref_r[1] <= ref_r[0];
    ref_r[2] <= ref_r[1];
  end

  // Collect missing samples over the decimated sample and mark its tag
  assign miss = tick_r[2].in_frame && !(&sample_valid);

  always_comb begin
    gap_tick = tick_r[2];
    if (tick_r[2].fir_dump) begin
      gap_tick.tag.gap = gap_r || miss;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= 1'b0;
    end else begin
      gap_r <= !tick_r[2].fir_dump && (gap_r || miss);
    end
  end

  // Count clipped samples per frame and hand the counts over after the frame's last tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_r <= '0;
      clip_count_r <= '0;
      clip_valid_r <= 1'b0;
      clip_inc_r <= '0;
    end else begin
      clip_r <= clip;
      clip_count_r <= tick_r[3].frame_end ? '0 : clip_sum;
      clip_valid_r <= tick_r[3].frame_end;
      clip_inc_r <= ones(clip_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (tick_r[3].frame_end) begin
      clips_r <= clip_sum;
    end
  end

  assign o_tick = tick_r[STAGES];
  assign o_iq = iq_r;
  assign o_clip_valid = clip_valid_r;
  assign o_clips = clips_r;
  assign o_clip_inc = clip_inc_r;

`ifndef SYNTHESIS
  // Assertions

  // Reset of the cycle before
  // A check that looks one cycle back is disabled in the first cycle after a reset, because a
  // reset of one cycle leaves the state from before it in that look. The disable condition reads
  // current values, in which this register has already taken the new cycle, so it is read
  // through $sampled.
  logic past_rst_n_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
  end

  a_dumps_on_ticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_tick.cic_dump || i_tick.tick) && (!i_tick.fir_dump || i_tick.cic_dump))
  else $error("blr_chirp_mix: dump outside a tick or FIR dump without CIC dump");

  a_frame_in_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick.in_frame |-> i_tick.tick);

  a_gap_only_at_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tick.fir_dump |-> !o_tick.tag.gap);

  // Verible splits system calls inside properties, so these checks keep their own layout.
  // verilog_format: off
  a_start_from_idle_or_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
    i_tick.frame_start |-> !$past(i_tick.tick) || $past(i_tick.frame_end))
  else $error("blr_chirp_mix: frame start during a drain");

  // The offsets have no reset, and a reset of one cycle loads them from the frame flag of before it
  a_zero_outside_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
    !tick_r[2].in_frame |-> offset_r == '0);
  // verilog_format: on
`endif

endmodule
