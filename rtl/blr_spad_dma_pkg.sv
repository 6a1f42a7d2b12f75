// SPAD DMA types

package blr_spad_dma_pkg;

  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;

  // Each DMA submodule uses a part of these constants
  // verilator lint_off UNUSEDPARAM

  // Widths of the SPAD record set-up
  localparam int WORD_SEL_W = $clog2(DESC_WORDS);
  localparam int BEATS_W = BEAT_IDX_W + 1;
  localparam int TOTAL_W = BEATS_W + CHAN_W;

  // Sources of the two record streams
  localparam dma_src_e SRC_RAW = SRC_STREAM0;
  localparam dma_src_e SRC_RATE = SRC_STREAM1;

  // verilator lint_on UNUSEDPARAM

  // Frame fields that go into the descriptor
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame_num;
    logic raw;
    logic [SHIFT_W-1:0] bin_shift;
    logic [WIDTH_W-1:0] width;
    logic [STEPS_W-1:0] steps;
    logic [PERIOD_W-1:0] shot_period;
    logic [RANGE_W-1:0] range_end;
    logic [NB_W-1:0] nb;
    logic [SHOTS_W-1:0] total_shots;
    logic [SHOTS_W-1:0] accepted;
    logic [SHOTS_W-1:0] missed;
    logic [BIN_W-1:0] bg_lo;
    logic [BIN_W-1:0] bg_hi;
    logic [EVENT_CNT_W-1:0] late;
    logic [EVENT_CNT_W-1:0] extra;
    logic [EVENT_CNT_W-1:0] stray;
    logic [EVENT_CNT_W-1:0] out_of_gate;
    logic [ECHO_K_W-1:0] echo_k;
    logic [EVENT_CNT_W-1:0] wait_cycles;
  } dma_desc_t;

  // Descriptor words as they appear in memory
  typedef struct packed {
    logic [8:0] pad3;
    logic [STEPS_W-1:0] steps;
    logic [2:0] pad2;
    logic [WIDTH_W-1:0] width;
    logic [1:0] pad1;
    logic [SHIFT_W-1:0] bin_shift;
    logic pad0;
    logic raw;
    logic error;
    logic valid;
    logic [FRAME_NUM_W-1:0] frame_num;
  } desc_word0_t;

  typedef struct packed {
    logic [SHOTS_W-1:0] total_shots;
    logic [2:0] pad1;
    logic [NB_W-1:0] nb;
    logic [2:0] pad0;
    logic [RANGE_W-1:0] range_end;
    logic [PERIOD_W-1:0] shot_period;
  } desc_word1_t;

  typedef struct packed {
    logic [3:0] pad1;
    logic [BIN_W-1:0] bg_hi;
    logic [3:0] pad0;
    logic [BIN_W-1:0] bg_lo;
    logic [SHOTS_W-1:0] missed;
    logic [SHOTS_W-1:0] accepted;
  } desc_word2_t;

  typedef struct packed {
    logic [EVENT_CNT_W-1:0] wait_cycles;
    logic [23:0] pad;
    logic [ECHO_K_W-1:0] echo_k;
  } desc_word5_t;

  // Header words as they appear in memory
  typedef struct packed {
    logic [4:0] pad3;
    logic [ECHO_CNT_W-1:0] echo_count;
    logic [3:0] pad2;
    logic [CHAN_W-1:0] channel;
    logic [6:0] pad1;
    logic bg_empty;
    logic [6:0] pad0;
    logic [MU_W-1:0] mu;
  } hdr_word0_t;

  typedef struct packed {
    logic [15:0] pad1;
    logic [COUNT_W-1:0] total;
    logic [18:0] pad0;
    logic [NB_W-1:0] observed;
  } hdr_word1_t;

  typedef struct packed {
    logic [3:0] pad1;
    logic [WSUM_W-1:0] sum_armed;
    logic [3:0] pad0;
    logic [WSUM_W-1:0] sum_h;
  } hdr_word2_t;

  typedef struct packed {
    logic at_edge;
    logic [AMP_W-1:0] amp;
    logic [EXCESS_W-1:0] excess;
    logic [POS_W-1:0] pos;
  } echo_word_t;

endpackage
