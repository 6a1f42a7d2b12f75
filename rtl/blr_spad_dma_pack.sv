// SPAD DMA beat packer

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

    // Frame set-up
    input logic i_load,
    input logic [TOTAL_W-1:0] i_total,
    input logic [CTX_W-1:0] i_ctx,
    input logic [PAGE_W-1:0] i_entry_page,

    // Beat stream
    input logic i_beat_valid,
    input spad_beat_t i_beat,
    output logic o_beat_ready,
    output logic o_burst_end,
    output logic o_done,

    // Closed bursts toward the address channel
    output logic o_burst_valid,
    output dma_burst_t o_burst,
    input logic i_burst_pop,

    // Beat data toward the write-data channel
    input logic i_data_pop,
    output logic [AXI_DATA_W-1:0] o_data_head
);

  // Pages of the area within an entry
  localparam int AREA_OFF = CHAN_OFF + ((KIND == BEAT_RATE) ? RATE_OFF : RAW_OFF);
  localparam int AREA_PAGE = AREA_OFF >> PAGE_OFF_W;
  localparam int CHAN_PAGES_LOG = $clog2(CHAN_STRIDE) - PAGE_OFF_W;
  localparam int INDEX_PAGE_W = BEAT_IDX_W - PAGE_WORD_W;
  localparam int PAGE_SUM_W = CHAN_W + CHAN_PAGES_LOG + 1;
  localparam int OFFSET_W = PAGE_SUM_W + PAGE_WORD_W;

  logic [PAGE_SUM_W-1:0] beat_page;
  logic [OFFSET_W-1:0] beat_offset;
  logic beat_close;

  // Place the beat in its channel's area, and close bursts at each 128-byte line and channel end
  assign beat_page = PAGE_SUM_W'(AREA_PAGE) + (PAGE_SUM_W'(i_beat.channel) << CHAN_PAGES_LOG)
      + PAGE_SUM_W'(i_beat.index[BEAT_IDX_W-1-:INDEX_PAGE_W]);
  assign beat_offset = {beat_page, i_beat.index[PAGE_WORD_W-1:0]};
  assign beat_close = i_beat.last || (&i_beat.index[BEAT_W-1:0]);

  blr_dma_stream #(
      .OFFSET_W(OFFSET_W),
      .TOTAL_W(TOTAL_W),
      .DATA_DEPTH(DATA_DEPTH),
      .BURST_DEPTH(BURST_DEPTH)
  ) u_stream (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load(i_load),
      .i_total(i_total),
      .i_ctx(i_ctx),
      .i_entry_page(i_entry_page),
      .i_beat_valid(i_beat_valid),
      .i_beat_data(i_beat.data),
      .i_beat_offset(beat_offset),
      .i_beat_close(beat_close),
      .o_beat_ready(o_beat_ready),
      .o_burst_end(o_burst_end),
      .o_done(o_done),
      .o_burst_valid(o_burst_valid),
      .o_burst(o_burst),
      .i_burst_pop(i_burst_pop),
      .i_data_pop(i_data_pop),
      .o_data_head(o_data_head)
  );

  // Assertions

`ifndef SYNTHESIS
  logic fire;

  assign fire = i_beat_valid && o_beat_ready;

  initial begin
    if ((CHAN_STRIDE != (1 << (CHAN_PAGES_LOG + PAGE_OFF_W))) || (AREA_OFF % (1 << PAGE_OFF_W)) != 0
        || (1 << (INDEX_PAGE_W + PAGE_WORD_W)) != (1 << BEAT_IDX_W)
        || AXI_DATA_W != DMA_DATA_W) begin
      $fatal(1, "blr_spad_dma_pack: area layout does not fit the address form");
    end
  end

  kind_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> i_beat.kind == KIND)
  else $error("blr_spad_dma_pack: beat of the other kind");

  channel_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire |-> int'(i_beat.channel) < NUM_CHANNELS)
  else $error("blr_spad_dma_pack: beat of a channel that does not exist");
`endif

endmodule
