// FIFO use and count checks

module blr_fifo_props #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic i_pop,
    input logic empty_r,
    input logic full_r,
    input logic [COUNT_W-1:0] count_r
);

  f_fifo_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || !full_r);

  f_fifo_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || !empty_r);

  f_fifo_count_in_range :
  assert property (@(posedge i_clk) !i_rst_n || count_r <= COUNT_W'(DEPTH));

  f_fifo_flags_match_count :
  assert property (@(posedge i_clk) !i_rst_n
      || ((empty_r == (count_r == '0)) && (full_r == (count_r == COUNT_W'(DEPTH)))));

endmodule

bind blr_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_pop  (i_pop),
    .empty_r(empty_r),
    .full_r (full_r),
    .count_r(count_r)
);
