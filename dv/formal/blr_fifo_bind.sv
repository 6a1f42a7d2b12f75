// FIFO checks of a proof

// Check every blr_fifo of the design under proof
bind blr_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(i_push),
    .i_pop(i_pop),
    .i_empty(empty_r),
    .i_full(full_r),
    .i_count(count_r),
    .i_wr_ptr(wr_ptr_r),
    .i_rd_ptr(rd_ptr_r)
);
