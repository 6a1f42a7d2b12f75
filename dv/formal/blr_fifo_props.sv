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
    input logic empty_r,
    input logic full_r,
    input logic [COUNT_W-1:0] count_r,
    input logic [PTR_W-1:0] wr_ptr_r,
    input logic [PTR_W-1:0] rd_ptr_r
);

  // Users push only with room and pop only with data
`ifdef PROVE_QUEUES
  f_fifo_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || !full_r);

  f_fifo_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || !empty_r);

`endif

  // Count, flags and pointers agree
  f_fifo_count_in_range :
  assert property (@(posedge i_clk) !i_rst_n || count_r <= COUNT_W'(DEPTH));

  f_fifo_flags_match_count :
  assert property (@(posedge i_clk) !i_rst_n
      || ((empty_r == (count_r == '0)) && (full_r == (count_r == COUNT_W'(DEPTH)))));

  f_fifo_pointers_match_count :
  assert property (@(posedge i_clk) !i_rst_n || (wr_ptr_r == PTR_W'(rd_ptr_r + count_r)));

endmodule
