// Ring DMA types

package blr_dma_ring_pkg;

  // Each ring DMA module uses a part of these constants
  // verilator lint_off UNUSEDPARAM

  // Memory port and ring, the same for every block that writes a descriptor ring
  localparam int DMA_ADDR_W = 32;
  localparam int DMA_DATA_W = 64;
  localparam int DMA_MAX_BURST = 16;
  localparam int DMA_MAX_OUTSTANDING = 32;
  localparam int DMA_RING_ENTRIES = 16;
  localparam int DMA_RING_IDX_W = 5;
  localparam int DMA_RECORD_WORDS = 8;

  // Widths of the DMA datapath
  localparam int BEAT_W = $clog2(DMA_MAX_BURST);
  localparam int BYTE_SEL_W = $clog2(DMA_DATA_W / 8);
  localparam int WORD_ADDR_W = DMA_ADDR_W - BYTE_SEL_W;
  localparam int PAGE_OFF_W = 12;
  localparam int PAGE_W = DMA_ADDR_W - PAGE_OFF_W;
  localparam int PAGE_WORD_W = PAGE_OFF_W - BYTE_SEL_W;
  localparam int PENDING_W = 8;

  // Frames in flight: one streaming, one awaiting its final descriptor
  localparam int NUM_CTX = 2;
  localparam int CTX_W = 1;
  localparam int HDR_SLOTS = 2;
  localparam int SLOT_W = 1;

  // verilator lint_on UNUSEDPARAM

  // Source of a burst's write data
  typedef enum logic [2:0] {
    SRC_CLEAR,
    SRC_FINAL,
    SRC_HDR,
    SRC_STREAM0,
    SRC_STREAM1
  } dma_src_e;

  // What a write response completes
  typedef enum logic [1:0] {
    RESP_CLEAR,
    RESP_RECORD,
    RESP_FINAL
  } dma_resp_e;

  // Write-data command, one per issued burst
  typedef struct packed {
    dma_src_e src;
    logic [SLOT_W-1:0] sel;
    logic [BEAT_W-1:0] len;
  } dma_wcmd_t;

  // One closed record burst
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [WORD_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0] len;
  } dma_burst_t;

  // Owner of one outstanding burst
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    dma_resp_e kind;
  } dma_tag_t;

endpackage
