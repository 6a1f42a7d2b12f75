// SPAD DMA packer cut to its handshakes

// Stands in for the beat packer in the ring proofs. It takes no beat and
// holds no data. While a frame is loaded it closes bursts at free times, each
// of a free length and start inside its stream's part of the entry and inside
// one 128-byte line, queues them in order with the context they were closed
// in, and reports done after a free last burst. Beat counts, channel order and
// the write data are left out.
module blr_spad_dma_pack
  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;
  import blr_spad_dma_pkg::*;
#(
    parameter spad_beat_e KIND = BEAT_RAW,
    parameter int NUM_CHANNELS = MAX_CHANNELS,
    parameter int DATA_DEPTH = 32,
    parameter int BURST_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input logic i_load,
    input logic [TOTAL_W-1:0] i_total,
    input logic [CTX_W-1:0] i_ctx,
    input logic [PAGE_W-1:0] i_entry_page,

    input logic i_beat_valid,
    input spad_beat_t i_beat,
    output logic o_beat_ready,
    output logic o_burst_end,
    output logic o_done,

    output logic o_burst_valid,
    output dma_burst_t o_burst,
    input logic i_burst_pop,

    input logic i_data_pop,
    output logic [AXI_DATA_W-1:0] o_data_head
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int ENTRY_PAGES = entry_bytes(NUM_CHANNELS) >> PAGE_OFF_W;
  localparam int AREA_PAGE = CHAN_OFF >> PAGE_OFF_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  (* anyseq *) logic close_free;
  (* anyseq *) logic last_free;
  (* anyseq *) logic [PAGE_W-1:0] page_free;
  (* anyseq *) logic [PAGE_WORD_W-1:0] word_free;
  (* anyseq *) logic [BEAT_W-1:0] len_free;

  logic open_r;
  logic burst_end;
  logic close_valid_r;
  logic [CTX_W-1:0] close_ctx_r;
  logic [PAGE_W-1:0] close_page_r;
  logic [PAGE_WORD_W-1:0] close_word_r;
  logic [BEAT_W-1:0] close_len_r;
  dma_burst_t burst_in;
  logic queue_empty;
  logic queue_full;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  // Place each burst in the stream's pages and inside one line
  always_comb begin
    assume ((page_free >= PAGE_W'(AREA_PAGE)) && (page_free < PAGE_W'(ENTRY_PAGES)));
    assume ((BEAT_W + 1)'(word_free[BEAT_W-1:0]) + (BEAT_W + 1)'(len_free)
        < (BEAT_W + 1)'(MAX_BURST));
  end

  // Close bursts while the frame is open and the queue has room
  assign burst_end = open_r && close_free
      && ((QUEUE_COUNT_W + 1)'(queue_count) + (QUEUE_COUNT_W + 1)'(close_valid_r)
      < (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      close_valid_r <= 1'b0;
    end else begin
      if (i_load) begin
        open_r <= i_total != '0;
      end else if (burst_end && last_free) begin
        open_r <= 1'b0;
      end
      close_valid_r <= burst_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_end) begin
      close_ctx_r  <= i_ctx;
      close_page_r <= page_free;
      close_word_r <= word_free;
      close_len_r  <= len_free;
    end
  end

  always_comb begin
    burst_in.ctx  = close_ctx_r;
    burst_in.addr = {i_entry_page + close_page_r, close_word_r};
    burst_in.len  = close_len_r;
  end

  blr_fifo #(
      .WIDTH($bits(dma_burst_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_burst_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(close_valid_r),
      .i_push_data(burst_in),
      .i_pop(i_burst_pop),
      .o_pop_data(o_burst),
      .o_empty(queue_empty),
      .o_full(queue_full),
      .o_count(queue_count)
  );

  assign o_beat_ready = 1'b0;
  assign o_burst_end = burst_end;
  assign o_done = !open_r;
  assign o_burst_valid = !queue_empty;
  assign o_data_head = '0;

endmodule
