// SPAD DMA beat packer

module blr_spad_dma_pack
  import blr_spad_pkg::*;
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

  localparam int DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int BURST_COUNT_W = $clog2(BURST_DEPTH + 1);

  // Pages of the area within an entry
  localparam int AREA_OFF = CHAN_OFF + ((KIND == BEAT_RATE) ? RATE_OFF : RAW_OFF);
  localparam int AREA_PAGE = AREA_OFF >> PAGE_OFF_W;
  localparam int CHAN_PAGES_LOG = $clog2(CHAN_STRIDE) - PAGE_OFF_W;
  localparam int INDEX_PAGE_W = BEAT_IDX_W - PAGE_WORD_W;
  localparam int PAGE_SUM_W = CHAN_W + CHAN_PAGES_LOG + 1;

  logic fire;
  logic burst_end;
  logic ready_r;
  logic [TOTAL_W-1:0] remaining_r;
  logic [TOTAL_W-1:0] remaining_nxt;
  logic [BEAT_W-1:0] beats_r;
  logic [BEAT_IDX_W-1:0] first_index_r;
  logic [CHAN_W-1:0] first_chan_r;

  logic close_valid_r;
  logic [CTX_W-1:0] close_ctx_r;
  logic [CHAN_W-1:0] close_chan_r;
  logic [BEAT_IDX_W-1:0] close_index_r;
  logic [BEAT_W-1:0] close_len_r;
  logic [PAGE_SUM_W-1:0] close_page_off;
  dma_burst_t burst_in;

  logic data_empty;
  logic data_full;
  logic [DATA_COUNT_W-1:0] data_count;
  logic [DATA_COUNT_W-1:0] data_count_nxt;
  logic burst_empty;
  logic burst_full;
  logic [BURST_COUNT_W-1:0] burst_count;
  logic [BURST_COUNT_W-1:0] burst_count_nxt;

  // Close a burst at each 128-byte line, at the end of a channel and at the frame's last beat
  assign fire = i_beat_valid && ready_r;
  assign burst_end = fire && (i_beat.last || (&i_beat.index[BEAT_W-1:0])
      || (&beats_r) || (remaining_r == TOTAL_W'(1)));

  assign remaining_nxt = i_load ? i_total : remaining_r - TOTAL_W'(fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_r <= '0;
      beats_r <= '0;
      close_valid_r <= 1'b0;
    end else begin
      remaining_r <= remaining_nxt;
      if (burst_end) begin
        beats_r <= '0;
      end else if (fire) begin
        beats_r <= beats_r + 1'b1;
      end
      close_valid_r <= burst_end;
    end
  end

  // Remember where the open burst starts
  always_ff @(posedge i_clk) begin
    if (fire && beats_r == '0) begin
      first_index_r <= i_beat.index;
      first_chan_r  <= i_beat.channel;
    end
    if (burst_end) begin
      close_ctx_r   <= i_ctx;
      close_chan_r  <= (beats_r == '0) ? i_beat.channel : first_chan_r;
      close_index_r <= (beats_r == '0) ? i_beat.index : first_index_r;
      close_len_r   <= beats_r;
    end
  end

  // Queue the closed burst with its word address
  assign close_page_off = PAGE_SUM_W'(AREA_PAGE)
      + (PAGE_SUM_W'(close_chan_r) << CHAN_PAGES_LOG)
      + PAGE_SUM_W'(close_index_r[BEAT_IDX_W-1-:INDEX_PAGE_W]);

  always_comb begin
    burst_in.ctx  = close_ctx_r;
    burst_in.addr = {i_entry_page + PAGE_W'(close_page_off), close_index_r[PAGE_WORD_W-1:0]};
    burst_in.len  = close_len_r;
  end

  blr_fifo #(
      .WIDTH($bits(dma_burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(close_valid_r),
      .i_push_data(burst_in),
      .i_pop(i_burst_pop),
      .o_pop_data(o_burst),
      .o_empty(burst_empty),
      .o_full(burst_full),
      .o_count(burst_count)
  );

  blr_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(fire),
      .i_push_data(i_beat.data),
      .i_pop(i_data_pop),
      .o_pop_data(o_data_head),
      .o_empty(data_empty),
      .o_full(data_full),
      .o_count(data_count)
  );

  // Ready from next-cycle fill, keeping room for two bursts still closing
  assign data_count_nxt = data_count + DATA_COUNT_W'(fire) - DATA_COUNT_W'(i_data_pop);
  assign burst_count_nxt = burst_count + BURST_COUNT_W'(close_valid_r)
      - BURST_COUNT_W'(i_burst_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= (remaining_nxt != '0)
          && (data_count_nxt != DATA_COUNT_W'(DATA_DEPTH))
          && (burst_count_nxt <= BURST_COUNT_W'(BURST_DEPTH - 2));
    end
  end

  assign o_beat_ready = i_rst_n && ready_r;
  assign o_burst_end = burst_end;
  assign o_done = remaining_r == '0;
  assign o_burst_valid = !burst_empty;

  // Assertions

`ifndef SYNTHESIS
  initial begin
    if ((CHAN_STRIDE != (1 << (CHAN_PAGES_LOG + PAGE_OFF_W))) || (AREA_OFF % (1 << PAGE_OFF_W)) != 0
        || (1 << (INDEX_PAGE_W + PAGE_WORD_W)) != (1 << BEAT_IDX_W)) begin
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

  burst_starts_on_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && beats_r == '0 |-> i_beat.index[BEAT_W-1:0] == '0)
  else $error("blr_spad_dma_pack: burst starts inside a 128-byte line");

  beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && beats_r != '0
      |-> i_beat.index == first_index_r + BEAT_IDX_W'(beats_r) && i_beat.channel == first_chan_r)
  else $error("blr_spad_dma_pack: beats out of order within a burst");

  load_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> remaining_r == '0 && beats_r == '0)
  else $error("blr_spad_dma_pack: frame loaded while the last one streams");

  data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> !data_full)
  else $error("blr_spad_dma_pack: data FIFO overrun");

  data_pop_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_pop |-> !data_empty)
  else $error("blr_spad_dma_pack: beat taken before it arrived");

  burst_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_valid_r |-> !burst_full)
  else $error("blr_spad_dma_pack: burst queue overrun");

  burst_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_valid_r |-> (BEAT_W + 1)'(close_index_r[BEAT_W-1:0]) + (BEAT_W + 1)'(close_len_r)
      < (BEAT_W + 1)'(MAX_BURST))
  else $error("blr_spad_dma_pack: burst runs past its 128-byte line");

  burst_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !burst_empty |-> 32'(data_count) > 32'(o_burst.len))
  else $error("blr_spad_dma_pack: queued burst without its data");
`endif

endmodule
