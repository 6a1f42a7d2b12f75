// Register unit

module blr_csr
  import blr_pkg::*;
  import blr_csr_pkg::*;
#(
    parameter int BLR_ECHO = 1,
    parameter int BLR_RCORR = 1,
    parameter int M_MAX = M_LIMIT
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

    // Sequencer
    output logic o_run,
    output logic o_pend_valid,
    output blr_frame_cfg_t o_pend,
    input logic i_pend_take,
    input logic i_seq_running,
    input logic i_chain_idle,

    // Events
    input logic i_ev_frame,
    input logic i_ev_bus_error,
    input logic i_ev_drop,
    input logic i_ev_overrun,
    input logic i_ev_gap,
    input logic [NUM_BEAMS-1:0] i_clip_event,

    // Ring indices
    output logic [RING_IDX_W-1:0] o_ring_rd,
    input  logic [RING_IDX_W-1:0] i_ring_wr,

    output logic o_irq
);

  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int ARRAY_W = AXIL_ADDR_W - 5;
  localparam int RING_LSB = 12;

  // CTRL and STATUS bits
  localparam int CTRL_GO = 0;
  localparam int CTRL_COMMIT = 1;
  localparam int CTRL_DIAG = 2;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_CHECK = 1;
  localparam int STATUS_PENDING = 2;
  localparam int STATUS_REJECT = 3;
  localparam int STATUS_RUNNING = 4;
  localparam int STATUS_GAP = 5;

  localparam logic [WORD_W-1:0] WORD_ID = REG_ID[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CTRL = REG_CTRL[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = REG_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_FRAMES = REG_FRAMES[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_DROPS = REG_DROPS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_OVERRUNS = REG_OVERRUNS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_BUS_ERRORS = REG_BUS_ERRORS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_GAPS = REG_GAPS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CFG_MODE = REG_CFG_MODE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CFG_PERIODS = REG_CFG_PERIODS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CFG_POLY = REG_CFG_POLY[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CFG_PHASE = REG_CFG_PHASE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_WIN = REG_WIN[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_ECHO_K = REG_ECHO_K[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RING_BASE = REG_RING_BASE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RING_STRIDE = REG_RING_STRIDE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RING_RD = REG_RING_RD[AXIL_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RING_WR = REG_RING_WR[AXIL_ADDR_W-1:2];
  localparam logic [ARRAY_W-1:0] ARRAY_CLIP = REG_CLIP0[AXIL_ADDR_W-1:5];
  localparam logic [ARRAY_W-1:0] ARRAY_DELAY = REG_DELAY0[AXIL_ADDR_W-1:5];

  localparam logic [AXIL_DATA_W-1:0] ID_WORD = {
    ID_CODE, ID_VERSION, 4'd0, 4'(M_MAX), 2'd0, (BLR_RCORR != 0), (BLR_ECHO != 0)
  };

  // One select per writable register
  typedef struct packed {
    logic ctrl;
    logic frames;
    logic drops;
    logic overruns;
    logic bus_errors;
    logic gaps;
    logic [NUM_BEAMS-1:0] clip;
    logic irq_status;
    logic irq_enable;
    logic mode;
    logic periods;
    logic poly;
    logic phase;
    logic win;
    logic echo_k;
    logic ring_base;
    logic ring_stride;
    logic [NUM_BEAMS-1:0] delay;
    logic ring_rd;
  } write_select_t;

  // Register access
  logic [WORD_W-1:0] aw_word;
  write_select_t aw_select;
  write_select_t write_select;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [STRB_W-1:0] w_strb_r;
  logic [WORD_W-1:0] ar_word_r;
  logic [AXIL_DATA_W-1:0] rd_word;

  // Register images
  logic [AXIL_DATA_W-1:0] ctrl_word;
  logic [AXIL_DATA_W-1:0] status_word;
  logic [AXIL_DATA_W-1:0] mode_word;
  logic [AXIL_DATA_W-1:0] periods_word;
  logic [AXIL_DATA_W-1:0] poly_word;
  logic [AXIL_DATA_W-1:0] phase_word;
  logic [AXIL_DATA_W-1:0] win_word;
  logic [AXIL_DATA_W-1:0] echo_k_word;
  logic [AXIL_DATA_W-1:0] ring_base_word;
  logic [AXIL_DATA_W-1:0] ring_stride_word;
  logic [NUM_BEAMS-1:0][AXIL_DATA_W-1:0] delay_word;
  logic [AXIL_DATA_W-1:0] irq_status_word;
  logic [AXIL_DATA_W-1:0] irq_enable_word;
  logic [AXIL_DATA_W-1:0] ring_rd_word;
  logic [AXIL_DATA_W-1:0] ring_wr_word;

  // Strobed write values, full words of which only the field bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] ctrl_merged;
  logic [AXIL_DATA_W-1:0] mode_merged;
  logic [AXIL_DATA_W-1:0] periods_merged;
  logic [AXIL_DATA_W-1:0] poly_merged;
  logic [AXIL_DATA_W-1:0] phase_merged;
  logic [AXIL_DATA_W-1:0] win_merged;
  logic [AXIL_DATA_W-1:0] echo_k_merged;
  logic [AXIL_DATA_W-1:0] ring_base_merged;
  logic [AXIL_DATA_W-1:0] ring_stride_merged;
  logic [NUM_BEAMS-1:0][AXIL_DATA_W-1:0] delay_merged;
  logic [AXIL_DATA_W-1:0] irq_enable_merged;
  logic [AXIL_DATA_W-1:0] ring_rd_merged;
  logic [AXIL_DATA_W-1:0] strobed_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Staging copy; CFG_POLY bit 12 is kept for read-back only
  blr_cfg_t staging_r;
  blr_cfg_t staging_nxt;
  logic poly_top_r;
  logic poly_top_nxt;

  // Check engine
  logic commit;
  logic check_start;
  logic check_busy;
  logic check_done;
  logic check_pass;
  blr_frame_cfg_t check_frame_cfg;

  // Run control
  run_state_e state_r;
  logic go_r;
  logic run_r;
  logic start_from_idle;
  logic idle_event;
  logic reject_event;
  logic reject_r;
  logic reject_nxt;
  logic pend_valid_r;
  logic pend_valid_nxt;
  blr_frame_cfg_t pend_r;
  blr_frame_cfg_t pend_nxt;

  // Counters
  logic [CNT_W-1:0] frames_r;
  logic [CNT_W-1:0] frames_nxt;
  logic [CNT_W-1:0] drops_r;
  logic [CNT_W-1:0] drops_nxt;
  logic [CNT_W-1:0] overruns_r;
  logic [CNT_W-1:0] overruns_nxt;
  logic [CNT_W-1:0] bus_errors_r;
  logic [CNT_W-1:0] bus_errors_nxt;
  logic [CNT_W-1:0] gaps_r;
  logic [CNT_W-1:0] gaps_nxt;
  logic gap_seen_r;
  logic gap_seen_nxt;
  logic [NUM_BEAMS-1:0][CNT_W-1:0] clip_r;
  logic [NUM_BEAMS-1:0][CNT_W-1:0] clip_nxt;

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

  // Take register reads and writes, with one read select stage.
  // The read data is selected in the lookup cycle itself, so the lookup strobe goes unused,
  // and no write is held, so the held select goes unused too.
  /* verilator lint_off PINCONNECTEMPTY */
  blr_axil_port #(
      .ADDR_W(AXIL_ADDR_W),
      .DATA_W(AXIL_DATA_W),
      .READ_STAGES(1),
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
      .i_write_hold(1'b0),
      .i_write_error(1'b0),
      .o_select(),
      .o_write_select(write_select),
      .o_write_data(w_data_r),
      .o_write_strb(w_strb_r),
      .o_read_lookup(),
      .o_read_word(ar_word_r),
      .i_read_data(rd_word)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Build the register images
  always_comb begin
    ctrl_word = '0;
    ctrl_word[CTRL_GO] = go_r;
    ctrl_word[CTRL_COMMIT] = check_busy;
    ctrl_word[CTRL_DIAG] = staging_r.diag;

    status_word = '0;
    status_word[STATUS_BUSY] = (state_r == ST_RUN) || (state_r == ST_STOP);
    status_word[STATUS_CHECK] = check_busy;
    status_word[STATUS_PENDING] = pend_valid_r;
    status_word[STATUS_REJECT] = reject_r;
    status_word[STATUS_RUNNING] = i_seq_running;
    status_word[STATUS_GAP] = gap_seen_r;

    mode_word = '0;
    mode_word[3:0] = staging_r.m;
    mode_word[11:8] = staging_r.chip_div;

    periods_word = AXIL_DATA_W'(staging_r.periods);
    poly_word = AXIL_DATA_W'({poly_top_r, staging_r.poly});
    phase_word = AXIL_DATA_W'(staging_r.phase);

    win_word = '0;
    win_word[11:0] = staging_r.bg_lo;
    win_word[27:16] = staging_r.bg_hi;

    echo_k_word = AXIL_DATA_W'(staging_r.echo_k);
    ring_base_word = {staging_r.ring_base, RING_LSB'(0)};
    ring_stride_word = {staging_r.ring_stride, RING_LSB'(0)};

    for (int b = 0; b < NUM_BEAMS; b++) begin
      delay_word[b] = AXIL_DATA_W'(staging_r.delay[b]);
    end

    irq_status_word = AXIL_DATA_W'(irq_status_r);
    irq_enable_word = AXIL_DATA_W'(irq_enable_r);
    ring_rd_word = AXIL_DATA_W'(ring_rd_r);
    ring_wr_word = AXIL_DATA_W'(i_ring_wr);
  end

  // Select the read data
  always_comb begin
    rd_word = '0;
    unique case (ar_word_r)
      WORD_ID: rd_word = ID_WORD;
      WORD_CTRL: rd_word = ctrl_word;
      WORD_STATUS: rd_word = status_word;
      WORD_FRAMES: rd_word = frames_r;
      WORD_DROPS: rd_word = drops_r;
      WORD_OVERRUNS: rd_word = overruns_r;
      WORD_BUS_ERRORS: rd_word = bus_errors_r;
      WORD_GAPS: rd_word = gaps_r;
      WORD_IRQ_STATUS: rd_word = irq_status_word;
      WORD_IRQ_ENABLE: rd_word = irq_enable_word;
      WORD_CFG_MODE: rd_word = mode_word;
      WORD_CFG_PERIODS: rd_word = periods_word;
      WORD_CFG_POLY: rd_word = poly_word;
      WORD_CFG_PHASE: rd_word = phase_word;
      WORD_WIN: rd_word = win_word;
      WORD_ECHO_K: rd_word = echo_k_word;
      WORD_RING_BASE: rd_word = ring_base_word;
      WORD_RING_STRIDE: rd_word = ring_stride_word;
      WORD_RING_RD: rd_word = ring_rd_word;
      WORD_RING_WR: rd_word = ring_wr_word;
      default: begin
        if (ar_word_r[WORD_W-1:BEAM_W] == ARRAY_CLIP) begin
          rd_word = clip_r[ar_word_r[BEAM_W-1:0]];
        end else if (ar_word_r[WORD_W-1:BEAM_W] == ARRAY_DELAY) begin
          rd_word = delay_word[ar_word_r[BEAM_W-1:0]];
        end
      end
    endcase
  end

  // Decode the offered write address; the port keeps the selects with the address
  assign aw_word = i_axil_awaddr[AXIL_ADDR_W-1:2];

  always_comb begin
    aw_select = '0;
    aw_select.ctrl = aw_word == WORD_CTRL;
    aw_select.frames = aw_word == WORD_FRAMES;
    aw_select.drops = aw_word == WORD_DROPS;
    aw_select.overruns = aw_word == WORD_OVERRUNS;
    aw_select.bus_errors = aw_word == WORD_BUS_ERRORS;
    aw_select.gaps = aw_word == WORD_GAPS;
    aw_select.irq_status = aw_word == WORD_IRQ_STATUS;
    aw_select.irq_enable = aw_word == WORD_IRQ_ENABLE;
    aw_select.mode = aw_word == WORD_CFG_MODE;
    aw_select.periods = aw_word == WORD_CFG_PERIODS;
    aw_select.poly = aw_word == WORD_CFG_POLY;
    aw_select.phase = aw_word == WORD_CFG_PHASE;
    aw_select.win = aw_word == WORD_WIN;
    aw_select.echo_k = aw_word == WORD_ECHO_K;
    aw_select.ring_base = aw_word == WORD_RING_BASE;
    aw_select.ring_stride = aw_word == WORD_RING_STRIDE;
    aw_select.ring_rd = aw_word == WORD_RING_RD;

    for (int b = 0; b < NUM_BEAMS; b++) begin
      aw_select.clip[b] = (aw_word[WORD_W-1:BEAM_W] == ARRAY_CLIP)
          && (aw_word[BEAM_W-1:0] == BEAM_W'(b));
      aw_select.delay[b] = (aw_word[WORD_W-1:BEAM_W] == ARRAY_DELAY)
          && (aw_word[BEAM_W-1:0] == BEAM_W'(b));
    end
  end

  // Merge the strobed bytes into each writable image
  always_comb begin
    ctrl_merged = apply_strobe(ctrl_word, w_data_r, w_strb_r);
    mode_merged = apply_strobe(mode_word, w_data_r, w_strb_r);
    periods_merged = apply_strobe(periods_word, w_data_r, w_strb_r);
    poly_merged = apply_strobe(poly_word, w_data_r, w_strb_r);
    phase_merged = apply_strobe(phase_word, w_data_r, w_strb_r);
    win_merged = apply_strobe(win_word, w_data_r, w_strb_r);
    echo_k_merged = apply_strobe(echo_k_word, w_data_r, w_strb_r);
    ring_base_merged = apply_strobe(ring_base_word, w_data_r, w_strb_r);
    ring_stride_merged = apply_strobe(ring_stride_word, w_data_r, w_strb_r);
    irq_enable_merged = apply_strobe(irq_enable_word, w_data_r, w_strb_r);
    ring_rd_merged = apply_strobe(ring_rd_word, w_data_r, w_strb_r);
    strobed_data = apply_strobe('0, w_data_r, w_strb_r);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      delay_merged[b] = apply_strobe(delay_word[b], w_data_r, w_strb_r);
    end
  end

  // Update the staging copy
  always_comb begin
    staging_nxt  = staging_r;
    poly_top_nxt = poly_top_r;

    if (write_select.ctrl) begin
      staging_nxt.diag = ctrl_merged[CTRL_DIAG];
    end
    if (write_select.mode) begin
      staging_nxt.m = mode_merged[3:0];
      staging_nxt.chip_div = mode_merged[11:8];
    end
    if (write_select.periods) begin
      staging_nxt.periods = periods_merged[PERIODS_W-1:0];
    end
    if (write_select.poly) begin
      staging_nxt.poly = poly_merged[STATE_W-1:0];
      poly_top_nxt = poly_merged[STATE_W];
    end
    if (write_select.phase) begin
      staging_nxt.phase = phase_merged[STATE_W-1:0];
    end
    if (write_select.win) begin
      staging_nxt.bg_lo = win_merged[11:0];
      staging_nxt.bg_hi = win_merged[27:16];
    end
    if (write_select.echo_k) begin
      staging_nxt.echo_k = echo_k_merged[ECHO_K_W-1:0];
    end
    if (write_select.ring_base) begin
      staging_nxt.ring_base = ring_base_merged[AXIL_DATA_W-1:RING_LSB];
    end
    if (write_select.ring_stride) begin
      staging_nxt.ring_stride = ring_stride_merged[AXIL_DATA_W-1:RING_LSB];
    end
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (write_select.delay[b]) begin
        staging_nxt.delay[b] = delay_merged[b][DELAY_W-1:0];
      end
    end
  end

  // Run the check on a snapshot that includes this cycle's write
  assign commit = write_select.ctrl && w_strb_r[0] && w_data_r[CTRL_COMMIT];
  assign check_start = commit || start_from_idle;

  blr_check #(
      .M_MAX(M_MAX)
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (check_start),
      .i_cfg      (staging_nxt),
      .o_busy     (check_busy),
      .o_done     (check_done),
      .o_pass     (check_pass),
      .o_frame_cfg(check_frame_cfg)
  );

  // Step the run state on the registered GO
  blr_run_ctrl #(
      .GO_SAME_CYCLE(0)
  ) u_run (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_go_write   (write_select.ctrl),
      .i_go_data    (ctrl_merged[CTRL_GO]),
      .i_check_done (check_done),
      .i_check_pass (check_pass),
      .i_idle       (!i_seq_running && i_chain_idle),
      .o_go         (go_r),
      .o_check_start(start_from_idle),
      .o_idle_event (idle_event),
      .o_state      (state_r),
      .o_run        (run_r)
  );

  // Take the check result
  always_comb begin
    pend_valid_nxt = pend_valid_r;
    pend_nxt = pend_r;
    reject_nxt = reject_r;
    reject_event = 1'b0;

    if (i_pend_take) begin
      pend_valid_nxt = 1'b0;
    end
    if (check_done) begin
      if (check_pass) begin
        pend_valid_nxt = 1'b1;
        pend_nxt = check_frame_cfg;
        reject_nxt = 1'b0;
      end else begin
        reject_nxt   = 1'b1;
        reject_event = 1'b1;
      end
    end
  end

  // Count events; a clear in the cycle of an event keeps the event
  // Select after the add, so that the write select stays off the carry chain
  always_comb begin
    frames_nxt = write_select.frames ? CNT_W'(i_ev_frame) : frames_r + CNT_W'(i_ev_frame);
    drops_nxt = write_select.drops ? CNT_W'(i_ev_drop) : drops_r + CNT_W'(i_ev_drop);
    overruns_nxt = write_select.overruns ? CNT_W'(i_ev_overrun) : overruns_r + CNT_W'(i_ev_overrun);
    bus_errors_nxt = write_select.bus_errors ? CNT_W'(i_ev_bus_error)
        : bus_errors_r + CNT_W'(i_ev_bus_error);
    gaps_nxt = write_select.gaps ? CNT_W'(i_ev_gap) : gaps_r + CNT_W'(i_ev_gap);
    gap_seen_nxt = (gap_seen_r && !write_select.gaps) || i_ev_gap;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      clip_nxt[b] = write_select.clip[b] ? CNT_W'(i_clip_event[b])
          : clip_r[b] + CNT_W'(i_clip_event[b]);
    end
  end

  // Update interrupts and the read index; a new event wins over a clear
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FRAME] = i_ev_frame;
    irq_event[IRQ_BUS_ERROR] = i_ev_bus_error;
    irq_event[IRQ_DROP] = i_ev_drop;
    irq_event[IRQ_OVERRUN] = i_ev_overrun;
    irq_event[IRQ_REJECT] = reject_event;
    irq_event[IRQ_IDLE] = idle_event;
    irq_event[IRQ_GAP] = i_ev_gap;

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
    end else begin
      reject_r <= reject_nxt;
      pend_valid_r <= pend_valid_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      ring_rd_r <= ring_rd_nxt;
    end
  end

  // Staging copy and counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staging_r.m <= RST_M;
      staging_r.chip_div <= RST_CHIP_DIV;
      staging_r.periods <= RST_PERIODS;
      staging_r.poly <= RST_POLY[STATE_W-1:0];
      staging_r.phase <= '0;
      staging_r.bg_lo <= RST_BG_LO;
      staging_r.bg_hi <= RST_BG_HI;
      staging_r.echo_k <= RST_ECHO_K;
      staging_r.delay <= '0;
      staging_r.diag <= 1'b0;
      staging_r.ring_base <= '0;
      staging_r.ring_stride <= RST_RING_STRIDE;
      poly_top_r <= RST_POLY[STATE_W];
      frames_r <= '0;
      drops_r <= '0;
      overruns_r <= '0;
      bus_errors_r <= '0;
      gaps_r <= '0;
      gap_seen_r <= 1'b0;
      clip_r <= '0;
    end else begin
      staging_r <= staging_nxt;
      poly_top_r <= poly_top_nxt;
      frames_r <= frames_nxt;
      drops_r <= drops_nxt;
      overruns_r <= overruns_nxt;
      bus_errors_r <= bus_errors_nxt;
      gaps_r <= gaps_nxt;
      gap_seen_r <= gap_seen_nxt;
      clip_r <= clip_nxt;
    end
  end

  // Pending copy, cleared so that nothing downstream sees unknown fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend_nxt;
    end
  end

  assign o_run = run_r;
  assign o_pend_valid = pend_valid_r;
  assign o_pend = pend_r;
  assign o_ring_rd = ring_rd_r;
  assign o_irq = i_rst_n && irq_r;

  // Assertions
  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  property p_run_after_pass;
    @(posedge i_clk) disable iff (!i_rst_n)
    !o_run ##1 o_run |-> o_pend_valid && $past(check_done && check_pass);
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
