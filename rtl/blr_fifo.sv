// Synchronous FIFO

module blr_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_push,
    input logic [WIDTH-1:0] i_push_data,
    input logic i_pop,
    output logic [WIDTH-1:0] o_pop_data,

    output logic o_empty,
    output logic o_full,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic empty_r;
  logic empty_nxt;
  logic full_r;
  logic full_nxt;

  // Advance pointers, wrapping at the power-of-two depth
  always_comb begin
    wr_ptr_nxt = wr_ptr_r + PTR_W'(i_push);
    rd_ptr_nxt = rd_ptr_r + PTR_W'(i_pop);
    count_nxt  = count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    empty_nxt  = count_nxt == '0;
    full_nxt   = count_nxt == COUNT_W'(DEPTH);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      empty_r  <= 1'b1;
      full_r   <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      empty_r  <= empty_nxt;
      full_r   <= full_nxt;
    end
  end

  // Store data, storage is not reset
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

  assign o_pop_data = mem_r[rd_ptr_r];
  assign o_empty = empty_r;
  assign o_full = full_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  initial begin
    if (DEPTH != (1 << PTR_W) || DEPTH < 2) begin
      $fatal(1, "blr_fifo: DEPTH must be a power of two of at least 2");
    end
  end

  no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full_r)
  else $error("blr_fifo: push while full");

  no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty_r)
  else $error("blr_fifo: pop while empty");

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("blr_fifo: count out of range");

  pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr_r == PTR_W'(rd_ptr_r + count_r))
  else $error("blr_fifo: pointers disagree with count");

  flags_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (empty_r == (count_r == '0)) && (full_r == (count_r == COUNT_W'(DEPTH))))
  else $error("blr_fifo: flags disagree with count");

  // Follow one word at a time from push to pop
  logic track_valid_r;
  logic [WIDTH-1:0] track_data_r;
  logic [COUNT_W-1:0] track_ahead_r;
  logic track_pop;
  logic track_start;

  assign track_pop   = track_valid_r && i_pop && (track_ahead_r == '0);
  assign track_start = i_push && (!track_valid_r || track_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= 1'b0;
      track_ahead_r <= '0;
    end else if (track_start) begin
      track_valid_r <= 1'b1;
      track_data_r  <= i_push_data;
      track_ahead_r <= count_r - COUNT_W'(i_pop);
    end else if (track_pop) begin
      track_valid_r <= 1'b0;
    end else if (track_valid_r && i_pop) begin
      track_ahead_r <= track_ahead_r - 1'b1;
    end
  end

  order_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_pop |-> o_pop_data === track_data_r)
  else $error("blr_fifo: word popped out of order or changed");

  tracked_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_valid_r |-> track_ahead_r < count_r)
  else $error("blr_fifo: tracked word lost");
`endif

endmodule
