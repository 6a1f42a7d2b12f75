// Cover points of the transform unit

module blr_cover_fmt (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_xf_active,
    input logic o_idle
);

  cov_reset_busy_transform :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && o_xf_active);
  cov_reset_busy_fmt :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && !o_idle);

endmodule

bind blr_fmt blr_cover_fmt u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .o_xf_active(o_xf_active),
    .o_idle     (o_idle)
);
