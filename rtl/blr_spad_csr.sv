// SPAD register unit

module blr_spad_csr
  import blr_spad_pkg::*;
  import blr_spad_csr_pkg::*;
  import blr_csr_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    // The protection type and the byte offset bits of each address are ignored.
    input logic i_axil_awvalid,
    output logic o_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic [2:0] i_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_axil_wvalid,
    output logic o_axil_wready,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic o_axil_bvalid,
    input logic i_axil_bready,
    output logic [1:0] o_axil_bresp,
    input logic i_axil_arvalid,
    output logic o_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic [2:0] i_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_axil_rvalid,
    input logic i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [1:0] o_axil_rresp,

    // Scheduler
    output logic o_run,
    output logic o_pend_valid,
    output spad_cfg_t o_pend_cfg,
    output spad_step_t [MAX_STEPS-1:0] o_pend_steps,
    input logic i_pend_take,

    // Block state
    input logic i_clearing,
    input logic i_idle,

    // Events
    input logic i_wait_cycle,
    input logic i_ev_wait,
    input logic i_ev_missed,
    input logic i_ev_late,
    input logic i_ev_extra,
    input logic i_ev_stray,
    input logic [CHAN_W:0] i_ev_oog,
    input logic i_ev_frame,
    input logic i_ev_bus_error,
    input logic i_ev_drop,

    // Ring indices
    input  logic [RING_IDX_W-1:0] i_ring_wr,
    output logic [RING_IDX_W-1:0] o_ring_rd,

    output logic o_irq
);

  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int TABLE_W = WORD_W - STEP_IDX_W;
  localparam int INC_W = CHAN_W + 1;

  // Word addresses
  localparam logic [WORD_W-1:0] WORD_ID = REG_ID[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CTRL = REG_CTRL[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = REG_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_FRAMES = REG_FRAMES[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_DROPS = REG_DROPS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_WAIT_CYCLES = REG_WAIT_CYCLES[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_BUS_ERRORS = REG_BUS_ERRORS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_MISSED = REG_MISSED[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LATE = REG_LATE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_EXTRA = REG_EXTRA[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STRAY = REG_STRAY[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_OUT_OF_GATE = REG_OUT_OF_GATE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_SHOT_PERIOD = REG_SHOT_PERIOD[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RANGE = REG_RANGE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STEPS = REG_STEPS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_WIN = REG_WIN[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_DETECT = REG_DETECT[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RING_BASE = REG_RING_BASE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RING_STRIDE = REG_RING_STRIDE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RING_RD = REG_RING_RD[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RING_WR = REG_RING_WR[AXIL_ADDR_W-1:2];
  localparam logic [TABLE_W-1:0] TABLE_STEP = REG_STEP_BASE[AXIL_ADDR_W-1:STEP_IDX_W+2];

  localparam logic [ID_CHANNELS_W-1:0] ID_CHANNELS = ID_CHANNELS_W'(NUM_CHANNELS);
  localparam logic [AXIL_DATA_W-1:0] ID_WORD = (AXIL_DATA_W'(ID_MAGIC) << ID_MAGIC_LSB)
      | (AXIL_DATA_W'(ID_VERSION) << ID_VERSION_LSB) | AXIL_DATA_W'(ID_CHANNELS);

  // Counters, in register order
  localparam int CNT_FRAMES = 0;
  localparam int CNT_DROPS = 1;
  localparam int CNT_WAIT_CYCLES = 2;
  localparam int CNT_BUS_ERRORS = 3;
  localparam int CNT_MISSED = 4;
  localparam int CNT_LATE = 5;
  localparam int CNT_EXTRA = 6;
  localparam int CNT_STRAY = 7;
  localparam int CNT_OUT_OF_GATE = 8;
  localparam int NUM_COUNTERS = 9;

  // One select per writable register, and one for the whole step table
  typedef struct packed {
    logic ctrl;
    logic irq_status;
    logic irq_enable;
    logic shot_period;
    logic range;
    logic steps;
    logic win;
    logic detect;
    logic ring_base;
    logic ring_stride;
    logic ring_rd;
    logic [NUM_COUNTERS-1:0] counter;
    logic [MAX_STEPS-1:0] step;
    logic step_table;
  } write_select_t;

  // Register image of one step table entry
  function automatic logic [AXIL_DATA_W-1:0] step_image(input spad_step_t entry);
    step_image = '0;
    step_image[STEP_DELAY_LSB+:CODE_W] = entry.delay;
    step_image[STEP_SHOTS_LSB+:SHOTS_W] = entry.shots;
  endfunction

  // Register writes
  logic [WORD_W-1:0] aw_word;
  write_select_t aw_select;
  // The held address is used only for its step table select, which no write uses
  /* verilator lint_off UNUSEDSIGNAL */
  write_select_t held_select;
  write_select_t write_select;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_held;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [STRB_W-1:0] w_strb_r;

  // Register reads, two stages from the address to the data
  logic ar_full_r;
  logic [WORD_W-1:0] ar_word_r;
  logic [AXIL_DATA_W-1:0] rd_reg_word;
  logic [AXIL_DATA_W-1:0] rd_reg_r;
  logic [AXIL_DATA_W-1:0] rd_step_r;
  logic rd_is_step_r;
  logic [AXIL_DATA_W-1:0] rd_word;

  // Register images
  logic [AXIL_DATA_W-1:0] ctrl_word;
  logic [AXIL_DATA_W-1:0] status_word;
  logic [AXIL_DATA_W-1:0] range_word;
  logic [AXIL_DATA_W-1:0] win_word;
  logic [AXIL_DATA_W-1:0] detect_word;
  logic [AXIL_DATA_W-1:0] ring_base_word;
  logic [AXIL_DATA_W-1:0] ring_stride_word;

  // Strobed write values, full words of which only the field bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] ctrl_merged;
  logic [AXIL_DATA_W-1:0] shot_period_merged;
  logic [AXIL_DATA_W-1:0] range_merged;
  logic [AXIL_DATA_W-1:0] steps_merged;
  logic [AXIL_DATA_W-1:0] win_merged;
  logic [AXIL_DATA_W-1:0] detect_merged;
  logic [AXIL_DATA_W-1:0] ring_base_merged;
  logic [AXIL_DATA_W-1:0] ring_stride_merged;
  logic [AXIL_DATA_W-1:0] irq_enable_merged;
  logic [AXIL_DATA_W-1:0] ring_rd_merged;
  logic [AXIL_DATA_W-1:0] strobed_data;
  logic [MAX_STEPS-1:0][AXIL_DATA_W-1:0] step_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  // Staging copy
  spad_stage_t stage_r;
  spad_stage_t stage_nxt;
  spad_step_t [MAX_STEPS-1:0] stage_steps_r;
  spad_step_t [MAX_STEPS-1:0] stage_steps_nxt;

  // Check engine
  logic commit;
  logic check_start;
  logic check_busy;
  logic check_done;
  logic check_pass;
  spad_cfg_t check_cfg;

  // Run control
  run_state_e state_r;
  logic go_r;
  logic run_r;
  logic start_from_idle;
  logic idle_event;

  // Check outcome and pending copy
  logic reject_event;
  logic reject_r;
  logic reject_nxt;
  logic pend_load;
  logic pend_valid_r;
  logic pend_valid_nxt;
  spad_cfg_t pend_cfg_r;
  spad_step_t [MAX_STEPS-1:0] pend_steps_r;

  // Counters
  logic [NUM_COUNTERS-1:0][INC_W-1:0] counter_inc;
  logic [NUM_COUNTERS-1:0][EVENT_CNT_W-1:0] counter_r;
  logic [NUM_COUNTERS-1:0][EVENT_CNT_W-1:0] counter_nxt;
  logic waited_r;
  logic waited_nxt;

  // Interrupts and ring index
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic irq_r;
  logic [RING_IDX_W-1:0] ring_rd_r;
  logic [RING_IDX_W-1:0] ring_rd_nxt;

  // Hold a step table write while a check runs, because the check reads the
  // staging table in place instead of keeping its own copy.
  assign write_held = held_select.step_table && check_busy;

  // Take register reads and writes, select the read data in two stages
  blr_axil_port #(
      .ADDR_W(AXIL_ADDR_W),
      .DATA_W(AXIL_DATA_W),
      .READ_STAGES(2),
      .SELECT_W($bits(write_select_t))
  ) u_port (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(o_axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(o_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .o_axil_rvalid(o_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .i_aw_select(aw_select),
      .i_write_hold(write_held),
      .i_write_error(1'b0),
      .o_select(held_select),
      .o_write_select(write_select),
      .o_write_data(w_data_r),
      .o_write_strb(w_strb_r),
      .o_read_lookup(ar_full_r),
      .o_read_word(ar_word_r),
      .i_read_data(rd_word)
  );

  // Look up the register and the step table entry
  always_ff @(posedge i_clk) begin
    if (ar_full_r) begin
      rd_reg_r <= rd_reg_word;
      rd_step_r <= step_image(stage_steps_r[ar_word_r[STEP_IDX_W-1:0]]);
      rd_is_step_r <= ar_word_r[WORD_W-1:STEP_IDX_W] == TABLE_STEP;
    end
  end

  assign rd_word = rd_is_step_r ? rd_step_r : rd_reg_r;

  // Build the register images
  always_comb begin
    ctrl_word = '0;
    ctrl_word[CTRL_GO] = go_r;
    ctrl_word[CTRL_COMMIT] = check_busy;
    ctrl_word[CTRL_RAW] = stage_r.raw;

    status_word = '0;
    status_word[STATUS_BUSY] = (state_r == ST_RUN) || (state_r == ST_STOP);
    status_word[STATUS_CHECK] = check_busy;
    status_word[STATUS_PENDING] = pend_valid_r;
    status_word[STATUS_REJECT] = reject_r;
    status_word[STATUS_RUNNING] = run_r;
    status_word[STATUS_CLEARING] = i_clearing;
    status_word[STATUS_WAITED] = waited_r;

    range_word = '0;
    range_word[RANGE_END_LSB+:RANGE_W] = stage_r.range_end;
    range_word[BIN_SHIFT_LSB+:SHIFT_REG_W] = stage_r.bin_shift;

    win_word = '0;
    win_word[BG_LO_LSB+:BIN_W] = stage_r.bg_lo;
    win_word[BG_HI_LSB+:BIN_W] = stage_r.bg_hi;

    detect_word = '0;
    detect_word[ECHO_K_LSB+:ECHO_K_W] = stage_r.echo_k;
    detect_word[WIDTH_LSB+:WIDTH_W] = stage_r.width;

    ring_base_word = {stage_r.ring_base, RING_LSB'(0)};
    ring_stride_word = {stage_r.ring_stride, RING_LSB'(0)};
  end

  // Select the read data of the named registers
  always_comb begin
    rd_reg_word = '0;
    unique case (ar_word_r)
      WORD_ID: rd_reg_word = ID_WORD;
      WORD_CTRL: rd_reg_word = ctrl_word;
      WORD_STATUS: rd_reg_word = status_word;
      WORD_FRAMES: rd_reg_word = counter_r[CNT_FRAMES];
      WORD_DROPS: rd_reg_word = counter_r[CNT_DROPS];
      WORD_WAIT_CYCLES: rd_reg_word = counter_r[CNT_WAIT_CYCLES];
      WORD_BUS_ERRORS: rd_reg_word = counter_r[CNT_BUS_ERRORS];
      WORD_MISSED: rd_reg_word = counter_r[CNT_MISSED];
      WORD_LATE: rd_reg_word = counter_r[CNT_LATE];
      WORD_EXTRA: rd_reg_word = counter_r[CNT_EXTRA];
      WORD_STRAY: rd_reg_word = counter_r[CNT_STRAY];
      WORD_OUT_OF_GATE: rd_reg_word = counter_r[CNT_OUT_OF_GATE];
      WORD_IRQ_STATUS: rd_reg_word = AXIL_DATA_W'(irq_status_r);
      WORD_IRQ_ENABLE: rd_reg_word = AXIL_DATA_W'(irq_enable_r);
      WORD_SHOT_PERIOD: rd_reg_word = AXIL_DATA_W'(stage_r.shot_period);
      WORD_RANGE: rd_reg_word = range_word;
      WORD_STEPS: rd_reg_word = AXIL_DATA_W'(stage_r.steps);
      WORD_WIN: rd_reg_word = win_word;
      WORD_DETECT: rd_reg_word = detect_word;
      WORD_RING_BASE: rd_reg_word = ring_base_word;
      WORD_RING_STRIDE: rd_reg_word = ring_stride_word;
      WORD_RING_RD: rd_reg_word = AXIL_DATA_W'(ring_rd_r);
      WORD_RING_WR: rd_reg_word = AXIL_DATA_W'(i_ring_wr);
      default: rd_reg_word = '0;
    endcase
  end

  // Decode the offered write address; the port keeps the selects with the address
  assign aw_word = i_axil_awaddr[AXIL_ADDR_W-1:2];

  always_comb begin
    aw_select = '0;
    aw_select.ctrl = aw_word == WORD_CTRL;
    aw_select.irq_status = aw_word == WORD_IRQ_STATUS;
    aw_select.irq_enable = aw_word == WORD_IRQ_ENABLE;
    aw_select.shot_period = aw_word == WORD_SHOT_PERIOD;
    aw_select.range = aw_word == WORD_RANGE;
    aw_select.steps = aw_word == WORD_STEPS;
    aw_select.win = aw_word == WORD_WIN;
    aw_select.detect = aw_word == WORD_DETECT;
    aw_select.ring_base = aw_word == WORD_RING_BASE;
    aw_select.ring_stride = aw_word == WORD_RING_STRIDE;
    aw_select.ring_rd = aw_word == WORD_RING_RD;

    aw_select.counter[CNT_FRAMES] = aw_word == WORD_FRAMES;
    aw_select.counter[CNT_DROPS] = aw_word == WORD_DROPS;
    aw_select.counter[CNT_WAIT_CYCLES] = aw_word == WORD_WAIT_CYCLES;
    aw_select.counter[CNT_BUS_ERRORS] = aw_word == WORD_BUS_ERRORS;
    aw_select.counter[CNT_MISSED] = aw_word == WORD_MISSED;
    aw_select.counter[CNT_LATE] = aw_word == WORD_LATE;
    aw_select.counter[CNT_EXTRA] = aw_word == WORD_EXTRA;
    aw_select.counter[CNT_STRAY] = aw_word == WORD_STRAY;
    aw_select.counter[CNT_OUT_OF_GATE] = aw_word == WORD_OUT_OF_GATE;

    aw_select.step_table = aw_word[WORD_W-1:STEP_IDX_W] == TABLE_STEP;
    for (int i = 0; i < MAX_STEPS; i++) begin
      aw_select.step[i] = aw_select.step_table && (aw_word[STEP_IDX_W-1:0] == STEP_IDX_W'(i));
    end
  end

  // Merge the strobed bytes into each writable image
  always_comb begin
    ctrl_merged = apply_strobe(ctrl_word, w_data_r, w_strb_r);
    shot_period_merged = apply_strobe(AXIL_DATA_W'(stage_r.shot_period), w_data_r, w_strb_r);
    range_merged = apply_strobe(range_word, w_data_r, w_strb_r);
    steps_merged = apply_strobe(AXIL_DATA_W'(stage_r.steps), w_data_r, w_strb_r);
    win_merged = apply_strobe(win_word, w_data_r, w_strb_r);
    detect_merged = apply_strobe(detect_word, w_data_r, w_strb_r);
    ring_base_merged = apply_strobe(ring_base_word, w_data_r, w_strb_r);
    ring_stride_merged = apply_strobe(ring_stride_word, w_data_r, w_strb_r);
    irq_enable_merged = apply_strobe(AXIL_DATA_W'(irq_enable_r), w_data_r, w_strb_r);
    ring_rd_merged = apply_strobe(AXIL_DATA_W'(ring_rd_r), w_data_r, w_strb_r);
    strobed_data = apply_strobe('0, w_data_r, w_strb_r);
    for (int i = 0; i < MAX_STEPS; i++) begin
      step_merged[i] = apply_strobe(step_image(stage_steps_r[i]), w_data_r, w_strb_r);
    end
  end

  // Update the staging copy
  always_comb begin
    stage_nxt = stage_r;
    stage_steps_nxt = stage_steps_r;

    if (write_select.ctrl) begin
      stage_nxt.raw = ctrl_merged[CTRL_RAW];
    end
    if (write_select.shot_period) begin
      stage_nxt.shot_period = shot_period_merged[PERIOD_W-1:0];
    end
    if (write_select.range) begin
      stage_nxt.range_end = range_merged[RANGE_END_LSB+:RANGE_W];
      stage_nxt.bin_shift = range_merged[BIN_SHIFT_LSB+:SHIFT_REG_W];
    end
    if (write_select.steps) begin
      stage_nxt.steps = steps_merged[STEPS_W-1:0];
    end
    if (write_select.win) begin
      stage_nxt.bg_lo = win_merged[BG_LO_LSB+:BIN_W];
      stage_nxt.bg_hi = win_merged[BG_HI_LSB+:BIN_W];
    end
    if (write_select.detect) begin
      stage_nxt.echo_k = detect_merged[ECHO_K_LSB+:ECHO_K_W];
      stage_nxt.width  = detect_merged[WIDTH_LSB+:WIDTH_W];
    end
    if (write_select.ring_base) begin
      stage_nxt.ring_base = ring_base_merged[AXIL_DATA_W-1:RING_LSB];
    end
    if (write_select.ring_stride) begin
      stage_nxt.ring_stride = ring_stride_merged[AXIL_DATA_W-1:RING_LSB];
    end
    for (int i = 0; i < MAX_STEPS; i++) begin
      if (write_select.step[i]) begin
        stage_steps_nxt[i].delay = step_merged[i][STEP_DELAY_LSB+:CODE_W];
        stage_steps_nxt[i].shots = step_merged[i][STEP_SHOTS_LSB+:SHOTS_W];
      end
    end
  end

  // Check a snapshot that includes this cycle's write
  assign commit = write_select.ctrl && w_strb_r[0] && w_data_r[CTRL_COMMIT];
  assign check_start = commit || start_from_idle;

  blr_spad_csr_check #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(check_start),
      .i_stage(stage_nxt),
      .i_steps(stage_steps_r),
      .o_busy (check_busy),
      .o_done (check_done),
      .o_pass (check_pass),
      .o_cfg  (check_cfg)
  );

  // Step the run state on GO as written in the same cycle
  blr_run_ctrl #(
      .GO_SAME_CYCLE(1)
  ) u_run (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_go_write   (write_select.ctrl),
      .i_go_data    (ctrl_merged[CTRL_GO]),
      .i_check_done (check_done),
      .i_check_pass (check_pass),
      .i_idle       (i_idle),
      .o_go         (go_r),
      .o_check_start(start_from_idle),
      .o_idle_event (idle_event),
      .o_state      (state_r),
      .o_run        (run_r)
  );

  // Take the check outcome
  assign pend_load = check_done && check_pass;
  assign reject_event = check_done && !check_pass;

  always_comb begin
    pend_valid_nxt = pend_valid_r;
    reject_nxt = reject_r;

    if (i_pend_take) begin
      pend_valid_nxt = 1'b0;
    end
    if (pend_load) begin
      pend_valid_nxt = 1'b1;
      reject_nxt = 1'b0;
    end
    if (reject_event) begin
      reject_nxt = 1'b1;
    end
  end

  // Count events; a clear in the cycle of an event keeps the event
  always_comb begin
    counter_inc = '0;
    counter_inc[CNT_FRAMES] = INC_W'(i_ev_frame);
    counter_inc[CNT_DROPS] = INC_W'(i_ev_drop);
    counter_inc[CNT_WAIT_CYCLES] = INC_W'(i_wait_cycle);
    counter_inc[CNT_BUS_ERRORS] = INC_W'(i_ev_bus_error);
    counter_inc[CNT_MISSED] = INC_W'(i_ev_missed);
    counter_inc[CNT_LATE] = INC_W'(i_ev_late);
    counter_inc[CNT_EXTRA] = INC_W'(i_ev_extra);
    counter_inc[CNT_STRAY] = INC_W'(i_ev_stray);
    counter_inc[CNT_OUT_OF_GATE] = i_ev_oog;

    // Select after the add, so that the write decode stays off the carry chain
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      counter_nxt[k] = write_select.counter[k] ? EVENT_CNT_W'(counter_inc[k])
          : counter_r[k] + EVENT_CNT_W'(counter_inc[k]);
    end
    waited_nxt = (waited_r && !write_select.counter[CNT_WAIT_CYCLES]) || i_ev_wait;
  end

  // Update interrupts and the read index; a new event wins over a clear
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FRAME] = i_ev_frame;
    irq_event[IRQ_BUS_ERROR] = i_ev_bus_error;
    irq_event[IRQ_DROP] = i_ev_drop;
    irq_event[IRQ_WAIT] = i_ev_wait;
    irq_event[IRQ_REJECT] = reject_event;
    irq_event[IRQ_IDLE] = idle_event;
    irq_event[IRQ_PORT] = i_ev_missed || i_ev_late || i_ev_extra || i_ev_stray;

    irq_clear = write_select.irq_status ? strobed_data[IRQ_W-1:0] : '0;
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
    irq_enable_nxt = write_select.irq_enable ? irq_enable_merged[IRQ_W-1:0] : irq_enable_r;
    ring_rd_nxt = write_select.ring_rd ? ring_rd_merged[RING_IDX_W-1:0] : ring_rd_r;
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_r <= 1'b0;
      pend_valid_r <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      ring_rd_r <= '0;
      waited_r <= 1'b0;
    end else begin
      reject_r <= reject_nxt;
      pend_valid_r <= pend_valid_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      ring_rd_r <= ring_rd_nxt;
      waited_r <= waited_nxt;
    end
  end

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else begin
      counter_r <= counter_nxt;
    end
  end

  // Staging copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r.raw <= 1'b0;
      stage_r.shot_period <= RST_SHOT_PERIOD;
      stage_r.range_end <= RST_RANGE_END;
      stage_r.bin_shift <= RST_BIN_SHIFT;
      stage_r.steps <= RST_STEPS;
      stage_r.bg_lo <= RST_BG_LO;
      stage_r.bg_hi <= RST_BG_HI;
      stage_r.echo_k <= RST_ECHO_K;
      stage_r.width <= RST_WIDTH;
      stage_r.ring_base <= RST_RING_BASE;
      stage_r.ring_stride <= RST_RING_STRIDE;
      stage_steps_r <= '0;
      stage_steps_r[0].shots <= RST_STEP0_SHOTS;
    end else begin
      stage_r <= stage_nxt;
      stage_steps_r <= stage_steps_nxt;
    end
  end

  // Pending copy, cleared so that nothing downstream sees unknown fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_cfg_r   <= '0;
      pend_steps_r <= '0;
    end else if (pend_load) begin
      pend_cfg_r   <= check_cfg;
      pend_steps_r <= stage_steps_r;
    end
  end

  assign o_run = run_r;
  assign o_pend_valid = pend_valid_r;
  assign o_pend_cfg = pend_cfg_r;
  assign o_pend_steps = pend_steps_r;
  assign o_ring_rd = ring_rd_r;
  assign o_irq = i_rst_n && irq_r;

  // Assertions
  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  property p_step_write_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    check_busy && !check_start |=> $stable(stage_steps_r);
  endproperty
  a_step_write_held :
  assert property (p_step_write_held);

  property p_pend_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_pend_valid && !pend_load |=> $stable(o_pend_cfg) && $stable(o_pend_steps);
  endproperty
  a_pend_stable :
  assert property (p_pend_stable);

  property p_pend_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_pend_valid && !i_pend_take |=> o_pend_valid;
  endproperty
  a_pend_kept :
  assert property (p_pend_kept);

  property p_run_after_pass;
    @(posedge i_clk) disable iff (!i_rst_n)
    !o_run ##1 o_run |-> o_pend_valid && $past(pend_load);
  endproperty
  a_run_after_pass :
  assert property (p_run_after_pass);

  property p_irq_event_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
    irq_event != '0 |=> (irq_status_r & $past(irq_event)) == $past(irq_event);
  endproperty
  a_irq_event_kept :
  assert property (p_irq_event_kept);
  // verilog_format: on

endmodule
