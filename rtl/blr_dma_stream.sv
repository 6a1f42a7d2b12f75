// Ring DMA record stream packer

module blr_dma_stream
  import blr_dma_ring_pkg::*;
#(
    parameter int OFFSET_W = 16,
    parameter int TOTAL_W = 18,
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

    // Beat stream, each beat with its word offset in the entry
    input logic i_beat_valid,
    input logic [DMA_DATA_W-1:0] i_beat_data,
    input logic [OFFSET_W-1:0] i_beat_offset,
    input logic i_beat_close,
    output logic o_beat_ready,
    output logic o_burst_end,
    output logic o_done,

    // Closed bursts toward the address channel
    output logic o_burst_valid,
    output dma_burst_t o_burst,
    input logic i_burst_pop,

    // Beat data toward the write-data channel
    input logic i_data_pop,
    output logic [DMA_DATA_W-1:0] o_data_head
);

  localparam int DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int BURST_COUNT_W = $clog2(BURST_DEPTH + 1);

  logic fire;
  logic burst_end;
  logic ready_r;
  logic [TOTAL_W-1:0] remaining_r;
  logic [TOTAL_W-1:0] remaining_nxt;
  logic [BEAT_W-1:0] beats_r;
  logic [OFFSET_W-1:0] first_offset_r;

  logic close_valid_r;
  logic [CTX_W-1:0] close_ctx_r;
  logic [OFFSET_W-1:0] close_offset_r;
  logic [BEAT_W-1:0] close_len_r;
  dma_burst_t burst_in;

  logic data_empty;
  logic data_full;
  logic [DATA_COUNT_W-1:0] data_count;
  logic [DATA_COUNT_W-1:0] data_count_nxt;
  logic burst_empty;
  logic burst_full;
  logic [BURST_COUNT_W-1:0] burst_count;
  logic [BURST_COUNT_W-1:0] burst_count_nxt;

  // Close a burst where the caller asks, at 16 beats and at the frame's last beat
  assign fire = i_beat_valid && ready_r;
  assign burst_end = fire && (i_beat_close || (&beats_r) || (remaining_r == TOTAL_W'(1)));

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
      first_offset_r <= i_beat_offset;
    end
    if (burst_end) begin
      close_ctx_r <= i_ctx;
      close_offset_r <= (beats_r == '0) ? i_beat_offset : first_offset_r;
      close_len_r <= beats_r;
    end
  end

  // Queue the closed burst with its word address
  always_comb begin
    burst_in.ctx  = close_ctx_r;
    burst_in.addr = {i_entry_page, PAGE_WORD_W'(0)} + WORD_ADDR_W'(close_offset_r);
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
      .WIDTH(DMA_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(fire),
      .i_push_data(i_beat_data),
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
  burst_starts_on_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && beats_r == '0 |-> i_beat_offset[BEAT_W-1:0] == '0)
  else $error("blr_dma_stream: burst starts inside a 128-byte line");

  beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && beats_r != '0 |-> i_beat_offset == first_offset_r + OFFSET_W'(beats_r))
  else $error("blr_dma_stream: beats out of order within a burst");

  load_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> remaining_r == '0 && beats_r == '0)
  else $error("blr_dma_stream: frame loaded while the last one streams");

  data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> !data_full)
  else $error("blr_dma_stream: data FIFO overrun");

  data_pop_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_pop |-> !data_empty)
  else $error("blr_dma_stream: beat taken before it arrived");

  burst_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_valid_r |-> !burst_full)
  else $error("blr_dma_stream: burst queue overrun");

  burst_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_valid_r |-> (BEAT_W + 1)'(close_offset_r[BEAT_W-1:0]) + (BEAT_W + 1)'(close_len_r)
      < (BEAT_W + 1)'(DMA_MAX_BURST))
  else $error("blr_dma_stream: burst runs past its 128-byte line");

  burst_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !burst_empty |-> 32'(data_count) > 32'(o_burst.len))
  else $error("blr_dma_stream: queued burst without its data");
`endif

endmodule
