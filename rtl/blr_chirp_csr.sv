// Chirp register unit

module blr_chirp_csr
  import blr_chirp_pkg::*;
  import blr_chirp_tables_pkg::*;
  import blr_csr_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS,
    parameter int N_MAX = 4096,
    localparam int WIN_IDX_W = $clog2(N_MAX),
    localparam int CLIP_INC_W = CHAN_W + 1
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

    // Active configuration
    output chirp_cfg_t o_cfg,
    input  logic       i_boundary,

    // Run state
    output logic o_run,
    input  logic i_idle,

    // Window table
    output logic o_win_we,
    output logic [WIN_IDX_W-1:0] o_win_addr,
    output logic [WIN_W-1:0] o_win_data,

    // Events
    input logic i_ev_frame,
    input logic i_ev_bus_error,
    input logic i_ev_drop,
    input logic i_ev_overrun,
    input logic i_ev_gap,
    input logic [CLIP_INC_W-1:0] i_clip_inc,

    // Ring indices
    output logic [RING_IDX_W-1:0] o_ring_rd,
    input  logic [RING_IDX_W-1:0] i_ring_wr,

    output logic o_irq
);

  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int REG_WORD_W = AXIL_ADDR_W - 2;
  localparam int RING_LSB = 12;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_FRAMES = 'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_SWEEP = 'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_SKIP = 'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_F0 = 'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_RATE = 'h08C;
  localparam logic [AXIL_ADDR_W-1:0] REG_WIN = 'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECHO_K = 'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE = 'h098;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_STRIDE = 'h09C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_RD = 'h0C0;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_WR = 'h0C4;
  localparam logic [AXIL_ADDR_W-1:0] REG_DELAY0 = 'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_FIR0 = 'h140;
  localparam logic [AXIL_ADDR_W-1:0] REG_WIN_TABLE = 'h4000;

  // Word addresses and array groups
  localparam logic [REG_WORD_W-1:0] WORD_ID = REG_ID[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_CTRL = REG_CTRL[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_STATUS = REG_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_FRAMES = REG_FRAMES[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_SWEEP = REG_SWEEP[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_SKIP = REG_SKIP[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_F0 = REG_F0[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_RATE = REG_RATE[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] REG_WORD_WIN = REG_WIN[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_ECHO_K = REG_ECHO_K[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_RING_BASE = REG_RING_BASE[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_RING_STRIDE = REG_RING_STRIDE[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_RING_RD = REG_RING_RD[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] WORD_RING_WR = REG_RING_WR[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:0] REG_WORD_WIN_TABLE = REG_WIN_TABLE[AXIL_ADDR_W-1:2];
  localparam logic [REG_WORD_W-1:CHAN_W] GROUP_DELAY = REG_DELAY0[AXIL_ADDR_W-1:CHAN_W+2];
  localparam int FIR_IDX_W = $clog2(FIR_COEFS);
  localparam logic [REG_WORD_W-1:FIR_IDX_W] GROUP_FIR = REG_FIR0[AXIL_ADDR_W-1:FIR_IDX_W+2];
  localparam logic [REG_WORD_W-1:WIN_IDX_W] GROUP_WIN_TABLE = REG_WORD_WIN_TABLE[REG_WORD_W-1:WIN_IDX_W];

  // Field positions
  localparam int CTRL_GO = 0;
  localparam int CTRL_COMMIT = 1;
  localparam int CTRL_WIN_EN = 2;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_CHECK = 1;
  localparam int STATUS_PENDING = 2;
  localparam int STATUS_REJECT = 3;
  localparam int STATUS_RUNNING = 4;
  localparam int LOG_N_LSB = 0;
  localparam int LOG_R_LSB = 8;
  localparam int SWEEPS_LSB = 16;
  localparam int BG_LO_LSB = 0;
  localparam int BG_HI_LSB = 16;

  // Interrupt bits
  localparam int IRQ_FRAME = 0;
  localparam int IRQ_BUS_ERROR = 1;
  localparam int IRQ_DROP = 2;
  localparam int IRQ_OVERRUN = 3;
  localparam int IRQ_GAP = 4;
  localparam int IRQ_REJECT = 5;
  localparam int IRQ_IDLE = 6;
  localparam int IRQ_W = 7;

  // Counters, in register order from FRAMES
  localparam int CNT_FRAMES = 0;
  localparam int CNT_DROPS = 1;
  localparam int CNT_OVERRUNS = 2;
  localparam int CNT_GAPS = 3;
  localparam int CNT_BUS_ERRORS = 4;
  localparam int CNT_CLIPS = 5;
  localparam int NUM_COUNTERS = 6;
  localparam int CNT_W = 32;

  // Identification
  localparam logic [15:0] ID_MAGIC = 16'hB1CE;
  localparam logic [3:0] ID_VERSION = 4'd1;
  localparam logic [AXIL_DATA_W-1:0] ID_WORD = {
    ID_MAGIC, ID_VERSION, 4'(WIN_IDX_W), 4'd0, 4'(NUM_CHANNELS)
  };

  // Window coefficient of 1.0, the largest stored
  localparam logic [WIN_W-1:0] WIN_LIMIT = WIN_W'(WIN_ONE);

  // Reset configuration
  function automatic chirp_cfg_t reset_cfg();
    reset_cfg = '0;
    reset_cfg.log_n = LOG_N_W'(8);
    reset_cfg.log_r = LOG_R_W'(3);
    reset_cfg.sweeps = SWEEPS_W'(1);
    reset_cfg.skip = SKIP_W'(64);
    reset_cfg.f0 = PHASE_W'('h1000_0000);
    reset_cfg.rate = PHASE_W'('h100);
    reset_cfg.bg_lo = BIN_W'(96);
    reset_cfg.bg_hi = BIN_W'(127);
    reset_cfg.echo_k = ECHO_K_W'(24);
    reset_cfg.ring_stride = (AXI_ADDR_W - RING_LSB)'('h11);
    for (int i = 0; i < FIR_COEFS; i++) begin
      reset_cfg.fir[i] = FIR_RESET[i];
    end
  endfunction

  localparam chirp_cfg_t RESET_CFG = reset_cfg();

  // One select per writable register, and the window table entry
  typedef struct packed {
    logic ctrl;
    logic irq_status;
    logic irq_enable;
    logic sweep;
    logic skip;
    logic f0;
    logic rate;
    logic win;
    logic echo_k;
    logic ring_base;
    logic ring_stride;
    logic ring_rd;
    logic [NUM_COUNTERS-1:0] counter;
    logic [MAX_CHANNELS-1:0] delay;
    logic [FIR_COEFS-1:0] fir;
    logic win_table;
    logic [WIN_IDX_W-1:0] win_index;
  } write_select_t;

  // Register writes
  logic [REG_WORD_W-1:0] aw_word;
  write_select_t aw_select;
  // Only the window table fields of the held select are used, for the
  // response and the table address
  /* verilator lint_off UNUSEDSIGNAL */
  write_select_t held_select;
  write_select_t write_select;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [STRB_W-1:0] w_strb_r;
  logic table_locked;
  logic write_refused;

  // Register reads, two stages from the address to the data
  logic ar_full_r;
  logic [REG_WORD_W-1:0] ar_word_r;
  logic [AXIL_DATA_W-1:0] rd_reg_word;
  logic [AXIL_DATA_W-1:0] rd_reg_r;
  logic [AXIL_DATA_W-1:0] rd_delay_r;
  logic [AXIL_DATA_W-1:0] rd_fir_r;
  logic rd_is_delay_r;
  logic rd_is_fir_r;
  logic [AXIL_DATA_W-1:0] rd_word;

  // Register images
  logic [AXIL_DATA_W-1:0] ctrl_word;
  logic [AXIL_DATA_W-1:0] status_word;
  logic [AXIL_DATA_W-1:0] sweep_word;
  logic [AXIL_DATA_W-1:0] win_word;
  logic [AXIL_DATA_W-1:0] ring_base_word;
  logic [AXIL_DATA_W-1:0] ring_stride_word;
  logic [MAX_CHANNELS-1:0][AXIL_DATA_W-1:0] delay_word;
  logic [FIR_COEFS-1:0][AXIL_DATA_W-1:0] fir_word;

  // Strobed write values, full words of which only the field bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] ctrl_merged;
  logic [AXIL_DATA_W-1:0] sweep_merged;
  logic [AXIL_DATA_W-1:0] skip_merged;
  logic [AXIL_DATA_W-1:0] f0_merged;
  logic [AXIL_DATA_W-1:0] rate_merged;
  logic [AXIL_DATA_W-1:0] win_merged;
  logic [AXIL_DATA_W-1:0] echo_k_merged;
  logic [AXIL_DATA_W-1:0] ring_base_merged;
  logic [AXIL_DATA_W-1:0] ring_stride_merged;
  logic [AXIL_DATA_W-1:0] irq_enable_merged;
  logic [AXIL_DATA_W-1:0] ring_rd_merged;
  logic [AXIL_DATA_W-1:0] strobed_data;
  logic [MAX_CHANNELS-1:0][AXIL_DATA_W-1:0] delay_merged;
  logic [FIR_COEFS-1:0][AXIL_DATA_W-1:0] fir_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  // Staging copy
  chirp_cfg_t stage_r;
  chirp_cfg_t stage_nxt;

  // Check engine
  logic commit;
  logic check_start;
  logic check_busy;
  logic check_done;
  logic check_pass;
  chirp_cfg_t check_cfg;

  // Run control
  run_state_e state_r;
  logic go_r;
  logic run_r;
  logic busy;
  logic start_from_idle;
  logic idle_event;

  // Check outcome, pending and active copies
  logic reject_event;
  logic reject_r;
  logic reject_nxt;
  logic pend_load;
  logic pend_apply;
  logic pend_valid_r;
  logic pend_valid_nxt;
  chirp_cfg_t pend_cfg_r;
  chirp_cfg_t active_cfg_r;

  // Window table write
  logic win_we_r;
  logic [WIN_IDX_W-1:0] win_addr_r;
  logic [WIN_W-1:0] win_data_r;
  logic [WIN_W-1:0] win_value;

  // Counters
  logic [NUM_COUNTERS-1:0][CLIP_INC_W-1:0] counter_inc;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] counter_r;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] counter_nxt;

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

  // Refuse window table writes while the block runs or GO is set
  assign busy = (state_r == ST_RUN) || (state_r == ST_STOP);
  assign table_locked = busy || go_r;
  assign write_refused = held_select.win_table && table_locked;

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
      .i_write_hold(1'b0),
      .i_write_error(write_refused),
      .o_select(held_select),
      .o_write_select(write_select),
      .o_write_data(w_data_r),
      .o_write_strb(w_strb_r),
      .o_read_lookup(ar_full_r),
      .o_read_word(ar_word_r),
      .i_read_data(rd_word)
  );

  // Look up the named registers and both arrays
  always_ff @(posedge i_clk) begin
    if (ar_full_r) begin
      rd_reg_r <= rd_reg_word;
      rd_delay_r <= delay_word[ar_word_r[CHAN_W-1:0]];
      rd_fir_r <= fir_word[ar_word_r[FIR_IDX_W-1:0]];
      rd_is_delay_r <= ar_word_r[REG_WORD_W-1:CHAN_W] == GROUP_DELAY;
      rd_is_fir_r <= ar_word_r[REG_WORD_W-1:FIR_IDX_W] == GROUP_FIR;
    end
  end

  always_comb begin
    rd_word = rd_reg_r;
    if (rd_is_delay_r) begin
      rd_word = rd_delay_r;
    end else if (rd_is_fir_r) begin
      rd_word = rd_fir_r;
    end
  end

  // Build the register images
  always_comb begin
    ctrl_word = '0;
    ctrl_word[CTRL_GO] = go_r;
    ctrl_word[CTRL_COMMIT] = check_busy;
    ctrl_word[CTRL_WIN_EN] = stage_r.win_en;

    status_word = '0;
    status_word[STATUS_BUSY] = busy;
    status_word[STATUS_CHECK] = check_busy;
    status_word[STATUS_PENDING] = pend_valid_r;
    status_word[STATUS_REJECT] = reject_r;
    status_word[STATUS_RUNNING] = run_r;

    sweep_word = '0;
    sweep_word[LOG_N_LSB+:LOG_N_W] = stage_r.log_n;
    sweep_word[LOG_R_LSB+:LOG_R_W] = stage_r.log_r;
    sweep_word[SWEEPS_LSB+:SWEEPS_W] = stage_r.sweeps;

    win_word = '0;
    win_word[BG_LO_LSB+:BIN_W] = stage_r.bg_lo;
    win_word[BG_HI_LSB+:BIN_W] = stage_r.bg_hi;

    ring_base_word = {stage_r.ring_base, RING_LSB'(0)};
    ring_stride_word = {stage_r.ring_stride, RING_LSB'(0)};

    for (int c = 0; c < MAX_CHANNELS; c++) begin
      delay_word[c] = AXIL_DATA_W'(stage_r.delay[c]);
    end
    for (int i = 0; i < FIR_COEFS; i++) begin
      fir_word[i] = AXIL_DATA_W'(stage_r.fir[i]);
    end
  end

  // Select the read data of the named registers
  always_comb begin
    rd_reg_word = '0;
    unique case (ar_word_r)
      WORD_ID: rd_reg_word = ID_WORD;
      WORD_CTRL: rd_reg_word = ctrl_word;
      WORD_STATUS: rd_reg_word = status_word;
      WORD_FRAMES + REG_WORD_W'(CNT_FRAMES): rd_reg_word = counter_r[CNT_FRAMES];
      WORD_FRAMES + REG_WORD_W'(CNT_DROPS): rd_reg_word = counter_r[CNT_DROPS];
      WORD_FRAMES + REG_WORD_W'(CNT_OVERRUNS): rd_reg_word = counter_r[CNT_OVERRUNS];
      WORD_FRAMES + REG_WORD_W'(CNT_GAPS): rd_reg_word = counter_r[CNT_GAPS];
      WORD_FRAMES + REG_WORD_W'(CNT_BUS_ERRORS): rd_reg_word = counter_r[CNT_BUS_ERRORS];
      WORD_FRAMES + REG_WORD_W'(CNT_CLIPS): rd_reg_word = counter_r[CNT_CLIPS];
      WORD_IRQ_STATUS: rd_reg_word = AXIL_DATA_W'(irq_status_r);
      WORD_IRQ_ENABLE: rd_reg_word = AXIL_DATA_W'(irq_enable_r);
      WORD_SWEEP: rd_reg_word = sweep_word;
      WORD_SKIP: rd_reg_word = AXIL_DATA_W'(stage_r.skip);
      WORD_F0: rd_reg_word = stage_r.f0;
      WORD_RATE: rd_reg_word = stage_r.rate;
      REG_WORD_WIN: rd_reg_word = win_word;
      WORD_ECHO_K: rd_reg_word = AXIL_DATA_W'(stage_r.echo_k);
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
    aw_select.sweep = aw_word == WORD_SWEEP;
    aw_select.skip = aw_word == WORD_SKIP;
    aw_select.f0 = aw_word == WORD_F0;
    aw_select.rate = aw_word == WORD_RATE;
    aw_select.win = aw_word == REG_WORD_WIN;
    aw_select.echo_k = aw_word == WORD_ECHO_K;
    aw_select.ring_base = aw_word == WORD_RING_BASE;
    aw_select.ring_stride = aw_word == WORD_RING_STRIDE;
    aw_select.ring_rd = aw_word == WORD_RING_RD;

    for (int k = 0; k < NUM_COUNTERS; k++) begin
      aw_select.counter[k] = aw_word == WORD_FRAMES + REG_WORD_W'(k);
    end

    // Channels from NUM_CHANNELS up have no delay field
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      aw_select.delay[c] = (aw_word[REG_WORD_W-1:CHAN_W] == GROUP_DELAY)
          && (aw_word[CHAN_W-1:0] == CHAN_W'(c));
    end
    for (int i = 0; i < FIR_COEFS; i++) begin
      aw_select.fir[i] = (aw_word[REG_WORD_W-1:FIR_IDX_W] == GROUP_FIR)
          && (aw_word[FIR_IDX_W-1:0] == FIR_IDX_W'(i));
    end

    aw_select.win_table = aw_word[REG_WORD_W-1:WIN_IDX_W] == GROUP_WIN_TABLE;
    aw_select.win_index = aw_word[WIN_IDX_W-1:0];
  end

  // Merge the strobed bytes into each writable image
  always_comb begin
    ctrl_merged = apply_strobe(ctrl_word, w_data_r, w_strb_r);
    sweep_merged = apply_strobe(sweep_word, w_data_r, w_strb_r);
    skip_merged = apply_strobe(AXIL_DATA_W'(stage_r.skip), w_data_r, w_strb_r);
    f0_merged = apply_strobe(stage_r.f0, w_data_r, w_strb_r);
    rate_merged = apply_strobe(stage_r.rate, w_data_r, w_strb_r);
    win_merged = apply_strobe(win_word, w_data_r, w_strb_r);
    echo_k_merged = apply_strobe(AXIL_DATA_W'(stage_r.echo_k), w_data_r, w_strb_r);
    ring_base_merged = apply_strobe(ring_base_word, w_data_r, w_strb_r);
    ring_stride_merged = apply_strobe(ring_stride_word, w_data_r, w_strb_r);
    irq_enable_merged = apply_strobe(AXIL_DATA_W'(irq_enable_r), w_data_r, w_strb_r);
    ring_rd_merged = apply_strobe(AXIL_DATA_W'(ring_rd_r), w_data_r, w_strb_r);
    strobed_data = apply_strobe('0, w_data_r, w_strb_r);
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      delay_merged[c] = apply_strobe(delay_word[c], w_data_r, w_strb_r);
    end
    for (int i = 0; i < FIR_COEFS; i++) begin
      fir_merged[i] = apply_strobe(fir_word[i], w_data_r, w_strb_r);
    end
  end

  // Update the staging copy
  always_comb begin
    stage_nxt = stage_r;

    if (write_select.ctrl) begin
      stage_nxt.win_en = ctrl_merged[CTRL_WIN_EN];
    end
    if (write_select.sweep) begin
      stage_nxt.log_n  = sweep_merged[LOG_N_LSB+:LOG_N_W];
      stage_nxt.log_r  = sweep_merged[LOG_R_LSB+:LOG_R_W];
      stage_nxt.sweeps = sweep_merged[SWEEPS_LSB+:SWEEPS_W];
    end
    if (write_select.skip) begin
      stage_nxt.skip = skip_merged[SKIP_W-1:0];
    end
    if (write_select.f0) begin
      stage_nxt.f0 = f0_merged;
    end
    if (write_select.rate) begin
      stage_nxt.rate = rate_merged;
    end
    if (write_select.win) begin
      stage_nxt.bg_lo = win_merged[BG_LO_LSB+:BIN_W];
      stage_nxt.bg_hi = win_merged[BG_HI_LSB+:BIN_W];
    end
    if (write_select.echo_k) begin
      stage_nxt.echo_k = echo_k_merged[ECHO_K_W-1:0];
    end
    if (write_select.ring_base) begin
      stage_nxt.ring_base = ring_base_merged[AXIL_DATA_W-1:RING_LSB];
    end
    if (write_select.ring_stride) begin
      stage_nxt.ring_stride = ring_stride_merged[AXIL_DATA_W-1:RING_LSB];
    end
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      if (write_select.delay[c]) begin
        stage_nxt.delay[c] = delay_merged[c][DELAY_W-1:0];
      end
    end
    for (int i = 0; i < FIR_COEFS; i++) begin
      if (write_select.fir[i]) begin
        stage_nxt.fir[i] = fir_merged[i][FIR_COEF_W-1:0];
      end
    end
  end

  // Check a snapshot that includes this cycle's write
  assign commit = write_select.ctrl && w_strb_r[0] && w_data_r[CTRL_COMMIT];
  assign check_start = commit || start_from_idle;

  blr_chirp_csr_check #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX(N_MAX)
  ) u_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(check_start),
      .i_cfg  (stage_nxt),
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

  // Take the check outcome; a boundary applies the pending copy held before it
  assign pend_load = check_done && check_pass;
  assign pend_apply = i_boundary && pend_valid_r;
  assign reject_event = check_done && !check_pass;

  always_comb begin
    pend_valid_nxt = pend_valid_r;
    reject_nxt = reject_r;

    if (i_boundary) begin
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

  // Clamp a window coefficient to 1.0; unstrobed bytes count as zero
  assign win_value = strobed_data[WIN_W-1:0] > WIN_LIMIT ? WIN_LIMIT : strobed_data[WIN_W-1:0];

  // Count events; a clear in the cycle of an event keeps the event
  always_comb begin
    counter_inc = '0;
    counter_inc[CNT_FRAMES] = CLIP_INC_W'(i_ev_frame);
    counter_inc[CNT_DROPS] = CLIP_INC_W'(i_ev_drop);
    counter_inc[CNT_OVERRUNS] = CLIP_INC_W'(i_ev_overrun);
    counter_inc[CNT_GAPS] = CLIP_INC_W'(i_ev_gap);
    counter_inc[CNT_BUS_ERRORS] = CLIP_INC_W'(i_ev_bus_error);
    counter_inc[CNT_CLIPS] = i_clip_inc;

    // Select after the add, so that the write decode stays off the carry chain
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      counter_nxt[k] = write_select.counter[k] ? CNT_W'(counter_inc[k])
          : counter_r[k] + CNT_W'(counter_inc[k]);
    end
  end

  // Update interrupts and the read index; a new event wins over a clear
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_FRAME] = i_ev_frame;
    irq_event[IRQ_BUS_ERROR] = i_ev_bus_error;
    irq_event[IRQ_DROP] = i_ev_drop;
    irq_event[IRQ_OVERRUN] = i_ev_overrun;
    irq_event[IRQ_GAP] = i_ev_gap;
    irq_event[IRQ_REJECT] = reject_event;
    irq_event[IRQ_IDLE] = idle_event;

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
      win_we_r <= 1'b0;
    end else begin
      reject_r <= reject_nxt;
      pend_valid_r <= pend_valid_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      ring_rd_r <= ring_rd_nxt;
      win_we_r <= write_select.win_table && !table_locked;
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

  // Staging and active copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= RESET_CFG;
      active_cfg_r <= RESET_CFG;
    end else begin
      stage_r <= stage_nxt;
      if (pend_apply) begin
        active_cfg_r <= pend_cfg_r;
      end
    end
  end

  // Pending copy, read only while valid
  always_ff @(posedge i_clk) begin
    if (pend_load) begin
      pend_cfg_r <= check_cfg;
    end
  end

  // Window table write
  always_ff @(posedge i_clk) begin
    if (write_select.win_table) begin
      win_addr_r <= held_select.win_index;
      win_data_r <= win_value;
    end
  end

  assign o_cfg = active_cfg_r;
  assign o_run = run_r;
  assign o_win_we = win_we_r;
  assign o_win_addr = win_addr_r;
  assign o_win_data = win_data_r;
  assign o_ring_rd = ring_rd_r;
  assign o_irq = i_rst_n && irq_r;

  // Assertions
  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
`ifndef SYNTHESIS
  property p_win_write_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_win_we |-> !go_r && (state_r == ST_IDLE);
  endproperty
  a_win_write_idle :
  assert property (p_win_write_idle);

  property p_win_refused;
    @(posedge i_clk) disable iff (!i_rst_n)
    write_select.win_table && table_locked |=> !o_win_we && o_axil_bvalid
        && (o_axil_bresp == RESP_SLVERR);
  endproperty
  a_win_refused :
  assert property (p_win_refused);

  property p_okay_response;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && (o_axil_bresp != RESP_OKAY) |-> o_axil_bresp == RESP_SLVERR;
  endproperty
  a_okay_response :
  assert property (p_okay_response);

  property p_win_clamped;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_win_we |-> o_win_data <= WIN_LIMIT;
  endproperty
  a_win_clamped :
  assert property (p_win_clamped);

  property p_pend_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    pend_valid_r && !pend_load |=> $stable(pend_cfg_r);
  endproperty
  a_pend_stable :
  assert property (p_pend_stable);

  property p_active_at_boundary;
    @(posedge i_clk) disable iff (!i_rst_n)
    !i_boundary |=> $stable(o_cfg);
  endproperty
  a_active_at_boundary :
  assert property (p_active_at_boundary);

  property p_run_after_pass;
    @(posedge i_clk) disable iff (!i_rst_n)
    !o_run ##1 o_run |-> pend_valid_r && $past(pend_load);
  endproperty
  a_run_after_pass :
  assert property (p_run_after_pass);

  property p_irq_event_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
    irq_event != '0 |=> (irq_status_r & $past(irq_event)) == $past(irq_event);
  endproperty
  a_irq_event_kept :
  assert property (p_irq_event_kept);

  if (NUM_CHANNELS < MAX_CHANNELS) begin : g_delay_absent
    property p_delay_absent;
      @(posedge i_clk) disable iff (!i_rst_n)
      stage_r.delay[MAX_CHANNELS-1:NUM_CHANNELS] == '0;
    endproperty
    a_delay_absent :
    assert property (p_delay_absent);
  end
`endif
  // verilog_format: on

endmodule
