// Cover points of the ring writer

module blr_cover_dma
  import blr_pkg::*;
  import blr_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic issue,
    input dma_src_e issue_src,
    input logic b_fire,
    input logic b_error,
    input logic o_ev_drop,
    input logic o_idle
);

  // Bursts in flight never exceed the outstanding limit plus the address register
  localparam int DEPTH = 2 * MAX_OUTSTANDING;
  localparam int PTR_W = $clog2(DEPTH);

  dma_src_e src_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  dma_src_e answered;

  // Follow the source of every burst to its response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (issue) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      end
      if (b_fire) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      src_r[wr_ptr_r] <= issue_src;
    end
  end

  assign answered = src_r[rd_ptr_r];

  cov_bus_error_profile :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_error && answered == SRC_PROF);
  cov_bus_error_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_error && answered == SRC_HDR);
  cov_bus_error_descriptor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  b_error && (answered == SRC_CLEAR || answered == SRC_FINAL));

  cov_ring_full_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_drop);

  cov_reset_busy_dma :
  cover property (@(posedge i_clk) $past(i_rst_n) && !i_rst_n && !o_idle);

endmodule

bind blr_dma blr_cover_dma u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .issue    (aw_load),
    .issue_src(burst_head.src),
    .b_fire   (b_fire),
    .b_error  (b_error),
    .o_ev_drop(o_ev_drop),
    .o_idle   (o_idle)
);
