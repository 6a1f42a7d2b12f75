// Chirped ranging engine types

package blr_chirp_pkg;

  // Each unit uses a part of these constants
  // verilator lint_off UNUSEDPARAM

  // Channels and sizes
  localparam int MAX_CHANNELS = 8;
  localparam int CHAN_W = 3;
  localparam int LOG_N_MIN = 8;
  localparam int LOG_N_MAX_MAX = 12;
  localparam int LOG_N_W = 4;
  localparam int INDEX_W = 12;
  localparam int BIN_W = 12;

  // Transmit side
  localparam int PHASE_W = 32;
  localparam int REF_W = 16;
  localparam int REF_PEAK = 32767;
  localparam int DAC_W = 14;
  localparam logic [DAC_W-1:0] DAC_MID = 14'h2000;

  // Receive side and delay lines
  localparam int ADC_W = 12;
  localparam logic [ADC_W-1:0] ADC_MID = 12'h800;
  localparam logic [ADC_W-1:0] ADC_CODE_MAX = 12'hFFF;
  localparam int DMAX = 64;
  localparam int NCO_LEAD = 24;
  localparam int DELAY_W = 6;

  // Mixer, CIC and FIR
  localparam int MIX_W = 16;
  localparam int MIX_SHIFT = 11;
  localparam int CIC_ORDER = 5;
  localparam int CIC_W = 41;
  localparam int LOG_R_W = 3;
  localparam int LOG_R_MIN = 3;
  localparam int LOG_R_MAX = 5;
  localparam int FIR_TAPS = 32;
  localparam int FIR_COEFS = 16;
  localparam int FIR_COEF_W = 18;
  localparam int FIR_SHIFT = 15;
  localparam int DEC_W = 18;

  // Sweeps and frames
  localparam int SKIP_W = 12;
  localparam int SKIP_MIN = 24;
  localparam int SWEEPS_W = 9;
  localparam int SWEEPS_MAX = 256;
  localparam int SWEEP_IDX_W = 8;
  localparam int FRAME_NUM_W = 32;
  localparam int CLIP_W = 32;
  localparam int LOST_W = 16;

  // Banks: two sets of one bank per channel, one complex word per record sample
  localparam int NUM_SETS = 2;
  localparam int SET_W = 1;
  localparam int ACC_W = 26;
  localparam int WORD_W = 2 * ACC_W;
  localparam int HEADROOM_W = 5;
  localparam int BANK_RD_LAT = 2;

  // Window and transform
  localparam int WIN_W = 16;
  localparam int WIN_ONE = 32768;
  localparam int WIN_SHIFT = 9;
  localparam int GUARD_W = 6;
  localparam int FFT_IN_W = ACC_W + GUARD_W;
  localparam int TWIDDLE_W = 26;
  localparam int TWIDDLE_SHIFT = 24;

  // Output component width at the largest size: FFT_IN_W + LOG_N + 1
  localparam int FFT_OUT_W = FFT_IN_W + LOG_N_MAX_MAX + 1;
  localparam int POWER_W = 2 * FFT_OUT_W;

  // Echoes
  localparam int ECHO_K_W = 8;
  localparam int MAX_ECHOES = 4;
  localparam int ECHO_CNT_W = 3;
  localparam int POS_W = 18;
  localparam int POS_FRAC_W = 6;
  localparam int PARABOLA_W = 48;
  localparam int FLOAT_W = 32;

  // Register port
  localparam int AXIL_ADDR_W = 15;
  localparam int AXIL_DATA_W = 32;

  // Memory port
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int MAX_BURST = 16;
  localparam int MAX_OUTSTANDING = 32;

  // Ring entry layout in bytes
  localparam int RING_ENTRIES = 16;
  localparam int RING_IDX_W = 5;
  localparam int DESC_OFF = 'h0000;
  localparam int DESC_WORDS = 8;
  localparam int HDR_OFF = 'h0040;
  localparam int HDR_STRIDE = 'h0040;
  localparam int HDR_WORDS = 8;
  localparam int PROFILE_OFF = 'h1000;

  // verilator lint_on UNUSEDPARAM

  // Frame configuration, one copy per frame from the NCO to the ring entry
  typedef struct packed {
    logic [LOG_N_W-1:0] log_n;
    logic [LOG_R_W-1:0] log_r;
    logic [SWEEPS_W-1:0] sweeps;
    logic [SKIP_W-1:0] skip;
    logic [PHASE_W-1:0] f0;
    logic [PHASE_W-1:0] rate;
    logic [MAX_CHANNELS-1:0][DELAY_W-1:0] delay;
    logic [FIR_COEFS-1:0][FIR_COEF_W-1:0] fir;
    logic win_en;
    logic [BIN_W-1:0] bg_lo;
    logic [BIN_W-1:0] bg_hi;
    logic [ECHO_K_W-1:0] echo_k;
    logic [AXI_ADDR_W-1:12] ring_base;
    logic [AXI_ADDR_W-1:12] ring_stride;
  } chirp_cfg_t;

  // Record bookkeeping of one decimated sample, set by the NCO and filled in on the way
  typedef struct packed {
    logic frame_first;
    logic record;
    logic [INDEX_W-1:0] index;
    logic first_sweep;
    logic last_sweep;
    logic frame_last;
    logic gap;
  } chirp_tag_t;

  // Timeline of the NCO, one per cycle, delayed to the mixers with the reference
  typedef struct packed {
    logic tick;
    logic in_frame;
    logic frame_start;
    logic frame_end;
    logic cic_dump;
    logic fir_dump;
    chirp_tag_t tag;
  } chirp_tick_t;

  // Complex reference from the CORDIC
  typedef struct packed {
    logic signed [REF_W-1:0] cos;
    logic signed [REF_W-1:0] sin;
  } chirp_ref_t;

  // Frame passed from the accumulator to the chain with its bank set
  typedef struct packed {
    logic [SET_W-1:0] set;
    logic [FRAME_NUM_W-1:0] frame_num;
    chirp_cfg_t cfg;
    logic [MAX_CHANNELS-1:0][HEADROOM_W-1:0] headroom;
    logic [MAX_CHANNELS-1:0][CLIP_W-1:0] clips;
    logic [LOST_W-1:0] gaps_before;
    logic [LOST_W-1:0] overruns_before;
  } chirp_frame_t;

  // Transform job of one frame
  typedef struct packed {
    logic [SET_W-1:0] set;
    logic [LOG_N_W-1:0] log_n;
    logic win_en;
    logic [BIN_W-1:0] bg_lo;
    logic [BIN_W-1:0] bg_hi;
    logic [ECHO_K_W-1:0] echo_k;
    logic [MAX_CHANNELS-1:0][HEADROOM_W-1:0] headroom;
  } chirp_job_t;

  // One spectrum bin from the transform, natural order
  typedef struct packed {
    logic signed [FFT_OUT_W-1:0] re;
    logic signed [FFT_OUT_W-1:0] im;
    logic [CHAN_W-1:0] channel;
    logic [BIN_W-1:0] bin;
    logic first;
    logic last;
    logic frame_last;
    logic [LOG_N_W-1:0] log_n;
    logic [HEADROOM_W-1:0] headroom;
    logic [BIN_W-1:0] bg_lo;
    logic [BIN_W-1:0] bg_hi;
    logic [ECHO_K_W-1:0] echo_k;
  } chirp_bin_t;

  // Profile beat: bins 2i (low half) and 2i + 1 (high half) of one channel
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [CHAN_W-1:0] channel;
    logic [BIN_W-2:0] index;
    logic last;
  } chirp_beat_t;

  // One listed echo
  typedef struct packed {
    logic [FLOAT_W-1:0] power;
    logic [POS_W-1:0]   pos;
  } chirp_echo_t;

  // Channel header, known after the channel's last bin
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic frame_last;
    logic [FLOAT_W-1:0] noise;
    logic [HEADROOM_W-1:0] headroom;
    logic [ECHO_CNT_W-1:0] count;
    chirp_echo_t [MAX_ECHOES-1:0] echoes;
  } chirp_hdr_t;

  // Bytes of one ring entry
  function automatic logic [AXI_ADDR_W-1:0] entry_bytes(input int unsigned channels,
                                                        input logic [LOG_N_W-1:0] log_n);
    entry_bytes = AXI_ADDR_W'(PROFILE_OFF) + AXI_ADDR_W'(channels) * (AXI_ADDR_W'(2) << log_n);
  endfunction

endpackage
