// Bichir-LRP shared definitions

package blr_pkg;

  // Sizes
  localparam int NUM_BEAMS = 8;
  localparam int BEAM_W = 3;
  localparam int M_MIN = 7;
  localparam int M_LIMIT = 12;
  localparam int M_W = 4;
  localparam int STATE_W = 12;
  localparam int ADC_W = 12;
  localparam int ADC_MAX = 4095;
  localparam int CHIP_W = 15;
  localparam int ACC_W = 28;
  localparam int XF_W = 40;
  localparam int DMAX = 64;
  localparam int DELAY_W = 6;
  localparam int CHIP_DIV_W = 4;
  localparam int PERIODS_W = 17;
  localparam int PERIODS_MAX = 65536;
  localparam int LAG_W = 12;
  localparam int WIN_W = 13;
  localparam int FRAC_W = 40;
  localparam int MEAN_INT_W = 41;
  localparam int MANT_W = 32;
  localparam int EXP_W = 8;
  localparam int ECHO_K_W = 12;
  localparam int MAX_ECHOES = 4;
  localparam int ECHO_CNT_W = 3;
  localparam int OFF_W = 16;
  localparam int CLIP_W = 28;
  localparam int FRAME_NUM_W = 32;
  localparam int CNT_W = 32;

  // Bank organisation
  // A lane address has LANE_ADDR_W bits at M_MAX = 12. Smaller builds keep the low M_MAX - LANE_W
  // bits, and their lanes hold 2^M_MAX / LANES words.
  localparam int NUM_SETS = 2;
  localparam int SET_W = 1;
  localparam int LANES = 8;
  localparam int LANE_W = 3;
  localparam int LANE_ADDR_W = STATE_W - LANE_W;
  localparam int BANK_RD_LAT = 2;

  // Timing of the reference side and the sample pipeline
  localparam int REF_LAT = 2;

  // Bus widths
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int MAX_BURST = 16;
  localparam int MAX_OUTSTANDING = 32;

  // Ring and record layout, byte offsets within an entry
  localparam int RING_ENTRIES = 16;
  localparam int RING_IDX_W = 5;
  localparam int DESC_OFF = 'h0000;
  localparam int DESC_WORDS = 2;
  localparam int HDR_OFF = 'h0080;
  localparam int HDR_STRIDE = 'h0080;
  localparam int HDR_WORDS = 16;
  localparam int PROF_OFF = 'h1000;
  localparam int PROF_STRIDE = 'h8000;
  localparam int ENTRY_BYTES = 'h41000;
  localparam int DIAG_SAMPLES = 4096;

  // Descriptor word 0 fields
  localparam int DESC_VALID_BIT = 32;
  localparam int DESC_ERROR_BIT = 33;
  localparam int DESC_DIAG_BIT = 34;
  localparam int DESC_M_LSB = 40;
  localparam int DESC_CHIP_DIV_LSB = 48;

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_FRAMES = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DROPS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_OVERRUNS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUS_ERRORS = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_GAPS = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CLIP0 = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_MODE = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_PERIODS = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_POLY = 12'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFG_PHASE = 12'h08C;
  localparam logic [AXIL_ADDR_W-1:0] REG_WIN = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECHO_K = 12'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE = 12'h098;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_STRIDE = 12'h09C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DELAY0 = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_RD = 12'h0C0;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_WR = 12'h0C4;

  localparam logic [15:0] ID_CODE = 16'hB1C4;
  localparam logic [3:0] ID_VERSION = 4'h1;

  // Interrupt bits
  localparam int IRQ_FRAME = 0;
  localparam int IRQ_BUS_ERROR = 1;
  localparam int IRQ_DROP = 2;
  localparam int IRQ_OVERRUN = 3;
  localparam int IRQ_REJECT = 4;
  localparam int IRQ_IDLE = 5;
  localparam int IRQ_GAP = 6;
  localparam int IRQ_W = 7;

  // Reset values of the frame configuration
  localparam logic [M_W-1:0] RST_M = 4'd12;
  localparam logic [CHIP_DIV_W-1:0] RST_CHIP_DIV = 4'd1;
  localparam logic [PERIODS_W-1:0] RST_PERIODS = 17'd64;
  localparam logic [STATE_W:0] RST_POLY = 13'h1053;
  localparam logic [LAG_W-1:0] RST_BG_LO = 12'd3840;
  localparam logic [LAG_W-1:0] RST_BG_HI = 12'd4094;
  localparam logic [ECHO_K_W-1:0] RST_ECHO_K = 12'd6;
  localparam logic [19:0] RST_RING_STRIDE = 20'h00041;

  // Frame configuration as written by software and checked
  typedef struct packed {
    logic [M_W-1:0] m;
    logic [CHIP_DIV_W-1:0] chip_div;
    logic [PERIODS_W-1:0] periods;
    logic [STATE_W-1:0] poly;
    logic [STATE_W-1:0] phase;
    logic [LAG_W-1:0] bg_lo;
    logic [LAG_W-1:0] bg_hi;
    logic [ECHO_K_W-1:0] echo_k;
    logic [NUM_BEAMS-1:0][DELAY_W-1:0] delay;
    logic diag;
    logic [19:0] ring_base;
    logic [19:0] ring_stride;
  } blr_cfg_t;

  // Values derived by the check engine
  typedef struct packed {
    logic [STATE_W-1:0] start_state;
    logic [STATE_W-1:0] bg_lo_addr;
    logic [WIN_W-1:0] win_len;
  } blr_derived_t;

  // Configuration that travels with a frame
  typedef struct packed {
    blr_cfg_t cfg;
    blr_derived_t drv;
    logic [FRAME_NUM_W-1:0] frame_num;
  } blr_frame_cfg_t;

  // One step of the reference side, from blr_seq to blr_ingest
  typedef struct packed {
    logic accum;
    logic frame_first;
    logic frame_last;
    logic chip_last;
    logic period_first;
    logic [STATE_W-1:0] state;
  } blr_ref_t;

  // One chip of all beams, from blr_ingest to blr_accum
  typedef struct packed {
    logic store;
    logic frame_first;
    logic frame_last;
    logic gap;
    logic period_first;
    logic [STATE_W-1:0] addr;
    logic [NUM_BEAMS-1:0][CHIP_W-1:0] value;
  } blr_chip_t;

  // A frame leaving the accumulator
  typedef struct packed {
    blr_frame_cfg_t fc;
    logic [SET_W-1:0] set;
    logic [NUM_BEAMS-1:0][CLIP_W-1:0] clip;
  } blr_frame_t;

  // One lag of a read-out stream, from blr_fmt to blr_post
  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [LAG_W-1:0] lag;
    logic signed [XF_W-1:0] value;
    logic first;
    logic last;
  } blr_lag_t;

  // One profile word, from blr_post to blr_dma
  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [LAG_W-1:0] lag;
    logic [MANT_W-1:0] m2;
    logic [MANT_W-1:0] m1;
    logic last;
  } blr_prof_t;

  typedef struct packed {
    logic [LAG_W-1:0] lag;
    logic signed [OFF_W-1:0] offset;
    logic signed [MANT_W-1:0] amplitude;
  } blr_echo_t;

  // One beam header, from blr_post to blr_dma
  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic signed [EXP_W-1:0] e1;
    logic signed [EXP_W-1:0] e2;
    logic signed [63:0] mean_int;
    logic [FRAC_W-1:0] mean_frac;
    logic [63:0] noise_int;
    logic [FRAC_W-1:0] noise_frac;
    logic [ECHO_CNT_W-1:0] echo_count;
    blr_echo_t [MAX_ECHOES-1:0] echoes;
  } blr_hdr_t;

  // Output of the echo detector for one beam
  typedef struct packed {
    logic [ECHO_CNT_W-1:0] count;
    blr_echo_t [MAX_ECHOES-1:0] echoes;
  } blr_echo_list_t;

  // Code period N = 2^m - 1
  function automatic logic [STATE_W-1:0] code_period(input logic [M_W-1:0] m);
    code_period = STATE_W'((13'd1 << m) - 13'd1);
  endfunction

  // Mask of the low m state bits
  function automatic logic [STATE_W-1:0] state_mask(input logic [M_W-1:0] m);
    state_mask = code_period(m);
  endfunction

  // Step the code LFSR by one chip
  function automatic logic [STATE_W-1:0] lfsr_step(input logic [STATE_W-1:0] state,
                                                   input logic [STATE_W-1:0] poly,
                                                   input logic [M_W-1:0] m);
    logic feedback;
    feedback = ^(state & poly & state_mask(m));
    lfsr_step = (state >> 1) | (STATE_W'(feedback) << (m - 1));
  endfunction

  // Step the lag read-out generator from lag d to lag d+1
  function automatic logic [STATE_W-1:0] readout_step(input logic [STATE_W-1:0] addr,
                                                      input logic [STATE_W-1:0] poly,
                                                      input logic [M_W-1:0] m);
    logic [STATE_W-1:0] taps;
    taps = (STATE_W'(1) << (m - 1)) | ((poly & state_mask(m)) >> 1);
    readout_step = (addr >> 1) ^ (addr[0] ? taps : '0);
  endfunction

  // Lane of a bank word: any group of words differing in bits {0, 1, p} hits eight lanes
  function automatic logic [LANE_W-1:0] lane_of(input logic [STATE_W-1:0] addr);
    lane_of = {^addr[STATE_W-1:2], addr[1:0]};
  endfunction

  function automatic logic [LANE_ADDR_W-1:0] lane_addr(input logic [STATE_W-1:0] addr);
    lane_addr = addr[STATE_W-1:3];
  endfunction

  // Transform slot per beam in cycles
  function automatic logic [12:0] transform_slot(input logic [M_W-1:0] m);
    case (m)
      4'd7: transform_slot = 13'd384;
      4'd8: transform_slot = 13'd544;
      4'd9: transform_slot = 13'd896;
      4'd10: transform_slot = 13'd1728;
      4'd11: transform_slot = 13'd3584;
      default: transform_slot = 13'd7424;
    endcase
  endfunction

endpackage
