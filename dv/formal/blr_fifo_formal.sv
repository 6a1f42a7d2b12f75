// FIFO proof harness

module blr_fifo_formal #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic [WIDTH-1:0] i_push_data,
    input logic i_pop,
    input logic i_pick
);

  logic [WIDTH-1:0] pop_data;
  logic empty;
  logic full;
  logic [COUNT_W-1:0] count;

  blr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_data(i_push_data),
      .i_pop      (i_pop),
      .o_pop_data (pop_data),
      .o_empty    (empty),
      .o_full     (full),
      .o_count    (count)
  );

  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Use the FIFO as its users must
  always_comb begin
    if (i_rst_n) begin
      assume (!(i_push && full));
      assume (!(i_pop && empty));
    end
  end

  // Follow one word picked at random from push to pop
  logic tracking_r;
  logic [WIDTH-1:0] track_data_r;
  logic [COUNT_W-1:0] track_ahead_r;
  logic track_start;
  logic track_pop;

  assign track_start = i_push && i_pick && !tracking_r;
  assign track_pop   = tracking_r && i_pop && (track_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      track_ahead_r <= '0;
    end else if (track_start) begin
      tracking_r <= 1'b1;
      track_data_r <= i_push_data;
      track_ahead_r <= count - COUNT_W'(i_pop);
    end else if (track_pop) begin
      tracking_r <= 1'b0;
    end else if (tracking_r && i_pop) begin
      track_ahead_r <= track_ahead_r - 1'b1;
    end
  end

  // Pop the tracked word in its turn and unchanged
  f_order_kept :
  assert property (@(posedge i_clk) !i_rst_n || !track_pop || (pop_data == track_data_r));

  f_tracked_word_held :
  assert property (@(posedge i_clk) !i_rst_n || !tracking_r || (track_ahead_r < count));

endmodule

bind blr_fifo_formal.u_fifo blr_fifo_props #(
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
