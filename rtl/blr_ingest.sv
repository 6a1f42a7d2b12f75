// Bichir-LRP sample ingest

module blr_ingest
  import blr_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_adc_valid,
    input  logic           [NUM_BEAMS-1:0][ ADC_W-1:0] i_adc_data,
    input  blr_ref_t                                   i_ref,
    input  blr_frame_cfg_t                             i_ref_cfg,
    output logic                                       o_chip_valid,
    output blr_chip_t                                  o_chip,
    output blr_frame_cfg_t                             o_chip_cfg,
    output logic           [NUM_BEAMS-1:0][CLIP_W-1:0] o_clip_count,
    output logic           [NUM_BEAMS-1:0]             o_clip_event
);

  localparam int LINE_W = ADC_W + 2;
  localparam int LINE_ADDR_W = $clog2(DMAX);
  localparam logic [DELAY_W-1:0] DELAY_BYPASS = DELAY_W'(DMAX - 1);
  localparam int INDEX_W = $clog2(DIAG_SAMPLES) + 1;

  // A word of the line, the clip and valid bits above the sample
  typedef struct packed {
    logic clip;
    logic valid;
    logic [ADC_W-1:0] data;
  } line_word_t;

  // Input and line registers
  logic adc_valid_r;
  logic [NUM_BEAMS-1:0][ADC_W-1:0] adc_r;
  line_word_t [NUM_BEAMS-1:0] line_in_r;
  (* keep *) logic [LINE_ADDR_W-1:0] write_addr_r[NUM_BEAMS];
  (* keep *) logic [LINE_ADDR_W-1:0] read_base_r[NUM_BEAMS];
  logic [NUM_BEAMS-1:0][LINE_ADDR_W-1:0] read_addr;
  logic [NUM_BEAMS-1:0] read_en;
  line_word_t [NUM_BEAMS-1:0] line_out;
  logic [NUM_BEAMS-1:0] bypass_r;
  line_word_t [NUM_BEAMS-1:0] bypass_data_r;

  // Aligned step
  blr_ref_t step_r;
  logic step_diag_r;
  line_word_t [NUM_BEAMS-1:0] sample;
  logic [NUM_BEAMS-1:0] sample_valid;

  // Integration and capture
  logic chip_open_r, chip_open_nxt;
  logic first_chip_r, first_chip_nxt;
  logic [NUM_BEAMS-1:0][CHIP_W-1:0] sum_r, sum_nxt;
  logic [INDEX_W-1:0] index_r, index_nxt;
  logic [INDEX_W-1:0] index;
  logic in_window;
  logic [NUM_BEAMS-1:0][CHIP_W:0] sum_wide;
  logic [NUM_BEAMS-1:0] clip;
  logic accum;
  logic gap_r, gap_nxt;
  logic frame_gap;
  logic [NUM_BEAMS-1:0][CLIP_W-1:0] clip_count_r, clip_count_nxt;
  logic item_valid;
  blr_chip_t item;
  blr_frame_cfg_t chip_cfg_r;

  // Register the ADC inputs
  // The data of a cycle without valid is zeroed, so that nothing unknown reaches the sums of the
  // frame that it makes incomplete.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adc_valid_r <= 1'b0;
    end else begin
      adc_valid_r <= i_adc_valid;
    end
  end

  // Step the line addresses of every beam. Each line has its own write address and its own copy
  // one ahead of it, from which the read address is formed. A single counter would drive the
  // read address adders and write decoders of all eight lines and miss the clock on its fan-out,
  // and the keep attribute stops synthesis from joining the equal copies again.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (!i_rst_n) begin
        write_addr_r[b] <= '0;
        read_base_r[b]  <= LINE_ADDR_W'(1);
      end else begin
        write_addr_r[b] <= write_addr_r[b] + LINE_ADDR_W'(1);
        read_base_r[b]  <= read_base_r[b] + LINE_ADDR_W'(1);
      end
    end
  end

  // Detect clipped samples before the line. The compare after the line, in series with the
  // bypass select and the count, misses the clock at the slow corner.
  always_ff @(posedge i_clk) begin
    adc_r <= i_adc_valid ? i_adc_data : '0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      line_in_r[b].clip  <= adc_valid_r && ((adc_r[b] == '0) || (adc_r[b] == ADC_W'(ADC_MAX)));
      line_in_r[b].valid <= adc_valid_r;
      line_in_r[b].data  <= adc_r[b];
    end
  end

  // Keep one delay line per beam, each small enough for the wrapper to build from flops
  // The line holds a word for DMAX - 1 - DELAY[b] cycles. At DELAY[b] = DMAX - 1 that is the word
  // written in the same cycle, which the RAM cannot return, so that word comes from a copy of the
  // write data instead.
  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_line
    assign read_addr[b] = read_base_r[b] + LINE_ADDR_W'(i_ref_cfg.cfg.delay[b]);
    assign read_en[b]   = i_ref_cfg.cfg.delay[b] != DELAY_BYPASS;

    blr_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(DMAX)
    ) u_line (
        .i_clk    (i_clk),
        .i_rd_en  (read_en[b]),
        .i_rd_addr(read_addr[b]),
        .o_rd_data(line_out[b]),
        .i_wr_en  (1'b1),
        .i_wr_addr(write_addr_r[b]),
        .i_wr_data(line_in_r[b])
    );

    // Bypass the line at the largest delay
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bypass_r[b] <= 1'b0;
      end else begin
        bypass_r[b] <= !read_en[b];
      end
    end

    always_ff @(posedge i_clk) begin
      bypass_data_r[b] <= line_in_r[b];
    end

    assign sample[b] = bypass_r[b] ? bypass_data_r[b] : line_out[b];
    assign sample_valid[b] = sample[b].valid;
  end

  // Align the delayed samples with their reference step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      step_diag_r <= 1'b0;
    end else begin
      step_r <= i_ref;
      step_diag_r <= i_ref_cfg.cfg.diag;
    end
  end

  // Integrate, dump and capture
  always_comb begin
    accum = step_r.accum;
    chip_open_nxt = chip_open_r;
    first_chip_nxt = first_chip_r;
    sum_nxt = sum_r;
    index_nxt = index_r;
    clip_count_nxt = clip_count_r;
    gap_nxt = gap_r;
    item_valid = 1'b0;
    item = '0;

    index = step_r.frame_first ? '0 : index_r;
    in_window = !index[INDEX_W-1];

    // Note a cycle without valid in the window of any beam
    frame_gap = (!step_r.frame_first && gap_r) || !(&sample_valid);

    // Count clipped samples and add each sample into its chip
    for (int b = 0; b < NUM_BEAMS; b++) begin
      clip[b] = accum && sample[b].clip;
      sum_wide[b] = (step_r.frame_first || !chip_open_r) ? (CHIP_W + 1)'(sample[b].data) :
          (CHIP_W + 1)'(sum_r[b]) + (CHIP_W + 1)'(sample[b].data);
    end

    if (accum) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        sum_nxt[b] = sum_wide[b][CHIP_W-1:0];
        clip_count_nxt[b] = (step_r.frame_first ? '0 : clip_count_r[b]) + CLIP_W'(clip[b]);
      end
      gap_nxt = frame_gap;
      chip_open_nxt = !step_r.chip_last;
      first_chip_nxt = step_r.frame_first ? !step_r.chip_last : first_chip_r && !step_r.chip_last;

      // Pass raw samples in a diagnostic frame, up to DIAG_SAMPLES and the frame's last one
      if (step_diag_r) begin
        if (in_window) begin
          index_nxt = index + INDEX_W'(1);
        end
        item_valid = in_window || step_r.frame_last;
        item.store = in_window;
        item.frame_first = step_r.frame_first;
        item.frame_last = step_r.frame_last;
        item.gap = step_r.frame_last && frame_gap;
        item.period_first = 1'b1;
        item.addr = index[STATE_W-1:0];
        for (int b = 0; b < NUM_BEAMS; b++) begin
          item.value[b] = CHIP_W'(sample[b].data);
        end
      end else begin
        // Dump the sum at the chip's last sample
        item_valid = step_r.chip_last;
        item.store = 1'b1;
        item.frame_first = step_r.frame_first || first_chip_r;
        item.frame_last = step_r.frame_last;
        item.gap = step_r.frame_last && frame_gap;
        item.period_first = step_r.period_first;
        item.addr = step_r.state;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          item.value[b] = sum_wide[b][CHIP_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chip_open_r <= 1'b0;
      first_chip_r <= 1'b0;
      sum_r <= '0;
      index_r <= '0;
      clip_count_r <= '0;
      gap_r <= 1'b0;
      o_clip_event <= '0;
      o_chip_valid <= 1'b0;
      o_chip <= '0;
      chip_cfg_r <= '0;
    end else begin
      chip_open_r <= chip_open_nxt;
      first_chip_r <= first_chip_nxt;
      sum_r <= sum_nxt;
      index_r <= index_nxt;
      clip_count_r <= clip_count_nxt;
      gap_r <= gap_nxt;
      o_clip_event <= clip;
      o_chip_valid <= item_valid;
      if (item_valid) begin
        o_chip <= item;
      end
      // The reference configuration already shows this frame, it changed with the step before
      if (accum && step_r.frame_first) begin
        chip_cfg_r <= i_ref_cfg;
      end
    end
  end

  // Outputs
  assign o_chip_cfg   = chip_cfg_r;
  assign o_clip_count = clip_count_r;

  // Assertions
`ifndef SYNTHESIS
  logic [31:0] check_steps_r;
  logic [CHIP_DIV_W-1:0] check_chip_steps_r;
  logic [31:0] check_steps;
  logic [CHIP_DIV_W-1:0] check_chip_steps;
  logic [31:0] check_frame_length;
  logic [CHIP_DIV_W-1:0] check_chip_div;
  // Wide enough for the longest frame, 65,536 periods x 4,095 chips
  logic [31:0] check_items_r;
  logic [LINE_ADDR_W:0] check_fill_r;

  always_comb begin
    check_steps = step_r.frame_first ? 32'd1 : check_steps_r + 32'd1;
    check_chip_steps = (step_r.frame_first || !chip_open_r) ? CHIP_DIV_W'(1) :
        check_chip_steps_r + CHIP_DIV_W'(1);
    check_frame_length = 32'(chip_cfg_r.cfg.periods) * 32'(code_period(chip_cfg_r.cfg.m)) *
        32'(chip_cfg_r.cfg.chip_div);
    check_chip_div = step_r.frame_first ? i_ref_cfg.cfg.chip_div : chip_cfg_r.cfg.chip_div;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_steps_r <= '0;
      check_chip_steps_r <= '0;
      check_items_r <= '0;
      check_fill_r <= '0;
    end else begin
      if (check_fill_r != (LINE_ADDR_W + 1)'(DMAX)) begin
        check_fill_r <= check_fill_r + 1'b1;
      end
      if (accum) begin
        check_steps_r <= check_steps;
        check_chip_steps_r <= check_chip_steps;
      end
      if (o_chip_valid) begin
        check_items_r <= o_chip.frame_last ? '0 : check_items_r + 32'd1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_line_assert
    a_line_read_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_en[b] |-> read_addr[b] != write_addr_r[b]);

    a_write_addr_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write_addr_r[b] == write_addr_r[0]);

    a_read_base_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_base_r[b] == write_addr_r[b] + LINE_ADDR_W'(1));

    a_clip_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accum |-> sample[b].clip == (sample[b].valid &&
                                   (sample[b].data == '0 || sample[b].data == ADC_W'(ADC_MAX))));
  end

  a_line_written_since_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accum |-> check_fill_r == (LINE_ADDR_W + 1)'(DMAX));

  a_gap_only_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chip_valid && o_chip.gap |-> o_chip.frame_last);

  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accum && !step_r.frame_first |-> step_r.frame_last == (check_steps == check_frame_length));

  a_chip_per_div_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accum && !step_diag_r |-> step_r.chip_last == (check_chip_steps == check_chip_div));

  a_chip_value_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accum |-> sum_wide[0][CHIP_W] == 1'b0 && sum_wide[1][CHIP_W] == 1'b0 &&
              sum_wide[2][CHIP_W] == 1'b0 && sum_wide[3][CHIP_W] == 1'b0 &&
              sum_wide[4][CHIP_W] == 1'b0 && sum_wide[5][CHIP_W] == 1'b0 &&
              sum_wide[6][CHIP_W] == 1'b0 && sum_wide[7][CHIP_W] == 1'b0);

  a_store_clear_only_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chip_valid && !o_chip.store |-> o_chip.frame_last);

  a_diag_addresses_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chip_valid && o_chip_cfg.cfg.diag && o_chip.store |-> o_chip.addr == check_items_r[STATE_W-1:0]);

  a_first_item_starts_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chip_valid |-> o_chip.frame_first == (check_items_r == '0));
`endif

endmodule
