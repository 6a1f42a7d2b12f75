// Short FIFO for the SPAD DMA ring proofs

// Stands in for the FIFO in the ring proofs. A queue of more than
// FORMAL_SLOTS entries holds only FORMAL_SLOTS, so the response queue limits
// the DMA to 4 bursts outstanding instead of 32. Ordering is that of the
// shipped FIFO, which has its own proof.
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

  localparam int FORMAL_SLOTS = 4;
  localparam int SLOTS = (DEPTH > FORMAL_SLOTS) ? FORMAL_SLOTS : DEPTH;
  localparam int PTR_W = $clog2(SLOTS);

  logic [WIDTH-1:0] mem_r[SLOTS];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(i_push);
      rd_ptr_r <= rd_ptr_r + PTR_W'(i_pop);
      count_r  <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

  assign o_pop_data = mem_r[rd_ptr_r];
  assign o_empty = count_r == '0;
  assign o_full = count_r == COUNT_W'(SLOTS);
  assign o_count = count_r;

  // Callers never overrun or underrun a queue
  always_comb begin
    if (i_rst_n) begin
      assert (!(i_push && o_full && !i_pop));
      assert (!(i_pop && o_empty));
      assert (count_r <= COUNT_W'(SLOTS));
      assert (wr_ptr_r == PTR_W'(rd_ptr_r + PTR_W'(count_r)));
    end
  end

endmodule
