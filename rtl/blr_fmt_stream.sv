// Lag read-out stream

module blr_fmt_stream
  import blr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass request
    input  logic               i_start,
    input  logic [ BEAM_W-1:0] i_beam,
    input  logic [STATE_W-1:0] i_addr,
    input  logic [  LAG_W-1:0] i_first_lag,
    input  logic [  LAG_W-1:0] i_last_lag,
    input  logic               i_diag,
    input  logic [STATE_W-1:0] i_poly,
    input  logic [    M_W-1:0] i_m,
    output logic               o_busy,
    output logic               o_idle,
    output logic               o_pass_end,
    output logic [ BEAM_W-1:0] o_pass_end_beam,

    // Stream port of the banks
    output logic               o_rd_en,
    output logic [ BEAM_W-1:0] o_rd_beam,
    output logic [STATE_W-1:0] o_rd_addr,
    input  logic [   XF_W-1:0] i_rd_data,

    // Lag items
    output logic     o_lag_valid,
    output blr_lag_t o_lag,
    input  logic     i_lag_ready
);

  // Two reads in flight plus two held covers the bank latency at one item per cycle
  localparam int SKID_DEPTH = BANK_RD_LAT + 2;
  localparam int SKID_PTR_W = $clog2(SKID_DEPTH);
  localparam int SKID_CNT_W = $clog2(SKID_DEPTH + 1);

  // Pass state
  logic busy_r;
  logic busy_nxt;
  logic [BEAM_W-1:0] beam_r;
  logic [STATE_W-1:0] addr_r;
  logic [STATE_W-1:0] addr_nxt;
  logic [LAG_W-1:0] lag_r;
  logic [LAG_W-1:0] lag_nxt;
  logic [LAG_W-1:0] last_lag_r;
  logic first_r;
  logic diag_r;
  logic pass_last;

  // Flow control
  logic issue;
  logic push;
  logic pop;
  logic [SKID_CNT_W-1:0] pending_r;
  logic [SKID_CNT_W-1:0] fill_r;
  logic [SKID_PTR_W-1:0] wr_ptr_r;
  logic [SKID_PTR_W-1:0] rd_ptr_r;

  // Reads in flight, index BANK_RD_LAT-1 meets the read data
  logic [BANK_RD_LAT-1:0] pipe_valid_r;
  logic [BANK_RD_LAT-1:0][BEAM_W-1:0] pipe_beam_r;
  logic [BANK_RD_LAT-1:0][LAG_W-1:0] pipe_lag_r;
  logic [BANK_RD_LAT-1:0] pipe_first_r;
  logic [BANK_RD_LAT-1:0] pipe_last_r;
  logic [BANK_RD_LAT-1:0] pipe_raw_r;

  // Skid buffer
  blr_lag_t [SKID_DEPTH-1:0] skid_r;
  blr_lag_t arrival;

  // Issue one read per cycle while credit remains
  assign issue = busy_r && (pending_r < SKID_CNT_W'(SKID_DEPTH));
  assign pass_last = (lag_r == last_lag_r);
  assign push = pipe_valid_r[BANK_RD_LAT-1];
  assign pop = o_lag_valid && i_lag_ready;

  // Step the lag generator
  always_comb begin
    lag_nxt = lag_r + 1'b1;
    if (diag_r) begin
      addr_nxt = STATE_W'(lag_nxt);
    end else begin
      addr_nxt = readout_step(addr_r, i_poly, i_m);
    end
    busy_nxt = busy_r;
    if (i_start) begin
      busy_nxt = 1'b1;
    end else if (issue && pass_last) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      pending_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      pending_r <= pending_r + SKID_CNT_W'(issue) - SKID_CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      beam_r <= i_beam;
      addr_r <= i_addr;
      lag_r <= i_first_lag;
      last_lag_r <= i_last_lag;
      first_r <= 1'b1;
      diag_r <= i_diag;
    end else if (issue) begin
      addr_r  <= addr_nxt;
      lag_r   <= lag_nxt;
      first_r <= 1'b0;
    end
  end

  assign o_rd_en   = issue;
  assign o_rd_beam = beam_r;
  assign o_rd_addr = addr_r;

  // Carry the item fields alongside the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[BANK_RD_LAT-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_beam_r[0]  <= beam_r;
    pipe_lag_r[0]   <= lag_r;
    pipe_first_r[0] <= first_r;
    pipe_last_r[0]  <= pass_last;
    pipe_raw_r[0]   <= diag_r;
    for (int stage = 1; stage < BANK_RD_LAT; stage++) begin
      pipe_beam_r[stage]  <= pipe_beam_r[stage-1];
      pipe_lag_r[stage]   <= pipe_lag_r[stage-1];
      pipe_first_r[stage] <= pipe_first_r[stage-1];
      pipe_last_r[stage]  <= pipe_last_r[stage-1];
      pipe_raw_r[stage]   <= pipe_raw_r[stage-1];
    end
  end

  // Negate the transform output, pass raw samples as they are
  always_comb begin
    arrival.beam  = pipe_beam_r[BANK_RD_LAT-1];
    arrival.lag   = pipe_lag_r[BANK_RD_LAT-1];
    arrival.value = pipe_raw_r[BANK_RD_LAT-1] ? i_rd_data : XF_W'('0 - i_rd_data);
    arrival.first = pipe_first_r[BANK_RD_LAT-1];
    arrival.last  = pipe_last_r[BANK_RD_LAT-1];
  end

  // Queue the arrivals
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r   <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      fill_r <= fill_r + SKID_CNT_W'(push) - SKID_CNT_W'(pop);
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == SKID_PTR_W'(SKID_DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == SKID_PTR_W'(SKID_DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      skid_r[wr_ptr_r] <= arrival;
    end
  end

  assign o_lag_valid = (fill_r != '0);
  assign o_lag = skid_r[rd_ptr_r];
  assign o_busy = busy_r;
  assign o_idle = !busy_r && (pending_r == '0);
  assign o_pass_end = push && arrival.last;
  assign o_pass_end_beam = arrival.beam;

`ifndef SYNTHESIS
  // Assertions
  a_lag_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lag_valid && !i_lag_ready) |=> o_lag_valid && $stable(
      o_lag
  ))
  else $error("lag item changed while stalled");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (fill_r < SKID_CNT_W'(SKID_DEPTH)))
  else $error("skid buffer overrun");

  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= SKID_CNT_W'(SKID_DEPTH))
  else $error("more reads in flight than buffer room");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("stream pass started while busy");
`endif

endmodule
