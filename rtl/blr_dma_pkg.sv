// Bichir-LRP DMA types

package blr_dma_pkg;

  import blr_pkg::*;

  // Widths of the DMA datapath
  localparam int BEAT_W = $clog2(MAX_BURST);
  localparam int BYTE_SEL_W = $clog2(AXI_DATA_W / 8);
  localparam int WORD_ADDR_W = AXI_ADDR_W - BYTE_SEL_W;
  localparam int PROF_WORD_W = LAG_W;
  localparam int SAMPLE_W = 16;
  localparam int SAMPLE_LANES = AXI_DATA_W / SAMPLE_W;
  localparam int LANE_SEL_W = $clog2(SAMPLE_LANES);

  // Source of a burst's write data
  typedef enum logic [1:0] {
    SRC_PROF,
    SRC_HDR,
    SRC_CLEAR,
    SRC_FINAL
  } dma_src_e;

  // Write-data command, one per issued burst
  typedef struct packed {
    dma_src_e src;
    logic [BEAT_W-1:0] len;
  } dma_wcmd_t;

  // Frame fields that go into the descriptor
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame_num;
    logic diag;
    logic [M_W-1:0] m;
    logic [CHIP_DIV_W-1:0] chip_div;
    logic [PERIODS_W-1:0] periods;
    logic [LAG_W-1:0] bg_lo;
    logic [LAG_W-1:0] bg_hi;
  } dma_desc_t;

  // Descriptor words as they appear in memory
  typedef struct packed {
    logic [11:0] pad2;
    logic [CHIP_DIV_W-1:0] chip_div;
    logic [3:0] pad1;
    logic [M_W-1:0] m;
    logic [4:0] pad0;
    logic diag;
    logic error;
    logic valid;
    logic [FRAME_NUM_W-1:0] frame_num;
  } desc_word0_t;

  typedef struct packed {
    logic [3:0] pad2;
    logic [LAG_W-1:0] bg_hi;
    logic [3:0] pad1;
    logic [LAG_W-1:0] bg_lo;
    logic [14:0] pad0;
    logic [PERIODS_W-1:0] periods;
  } desc_word1_t;

  // Header words as they appear in memory
  typedef struct packed {
    logic [3:0] pad2;
    logic [CLIP_W-1:0] clip;
    logic [4:0] pad1;
    logic [BEAM_W-1:0] beam;
    logic [4:0] pad0;
    logic [ECHO_CNT_W-1:0] echo_count;
    logic [EXP_W-1:0] e2;
    logic [EXP_W-1:0] e1;
  } hdr_word0_t;

  typedef struct packed {
    logic [MANT_W-1:0] amplitude;
    logic [OFF_W-1:0] offset;
    logic [3:0] pad;
    logic [LAG_W-1:0] lag;
  } echo_word_t;

endpackage
