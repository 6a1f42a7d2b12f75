// FIFO use and count checks

module blr_fifo_props #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3,
    parameter int PTR_W   = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic i_pop,
    input logic i_empty,
    input logic i_full,
    input logic [COUNT_W-1:0] i_count,
    input logic [PTR_W-1:0] i_wr_ptr,
    input logic [PTR_W-1:0] i_rd_ptr
);

  // Users push only with room and pop only with data
`ifdef PROVE_QUEUES
  f_fifo_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || !i_full);

  f_fifo_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || !i_empty);

`endif

  // Count, flags and pointers agree
  f_fifo_count_in_range :
  assert property (@(posedge i_clk) !i_rst_n || i_count <= COUNT_W'(DEPTH));

  f_fifo_flags_match_count :
  assert property (@(posedge i_clk) !i_rst_n
      || ((i_empty == (i_count == '0)) && (i_full == (i_count == COUNT_W'(DEPTH)))));

  f_fifo_pointers_match_count :
  assert property (@(posedge i_clk) !i_rst_n || (i_wr_ptr == PTR_W'(i_rd_ptr + i_count)));

endmodule
