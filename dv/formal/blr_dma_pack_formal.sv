// DMA profile packer proof harness

module blr_dma_pack_formal
  import blr_pkg::*;
  import blr_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_diag,
    input logic i_accept,
    input logic i_prof_valid,
    input blr_prof_t i_prof,
    input logic i_pop
);

  localparam int DEPTH = 32;

  logic prof_ready;
  logic beam_last;
  logic close_valid;
  logic [BEAM_W-1:0] close_beam;
  logic [PROF_WORD_W-1:0] close_word;
  logic [BEAT_W-1:0] close_len;
  logic [AXI_DATA_W-1:0] head;

  blr_dma_pack #(
      .DEPTH(DEPTH)
  ) u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_diag       (i_diag),
      .i_accept     (i_accept),
      .i_prof_valid (i_prof_valid),
      .i_prof       (i_prof),
      .o_prof_ready (prof_ready),
      .o_beam_last  (beam_last),
      .o_close_valid(close_valid),
      .o_close_beam (close_beam),
      .o_close_word (close_word),
      .o_close_len  (close_len),
      .i_pop        (i_pop),
      .o_head       (head)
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

  // The mode changes only in the cycle after a frame start, and no word is taken in either cycle
  logic start_r;
  logic diag_r;

  always_ff @(posedge i_clk) begin
    start_r <= i_start;
    diag_r  <= i_diag;
  end

  always_comb begin
    if (i_rst_n && !init_r) begin
      if (!start_r) begin
        assume (i_diag == diag_r);
      end
      if (i_start || start_r) begin
        assume (!prof_ready);
      end
    end
  end

  // Profile words of each beam come in lag order from lag 0
  logic [LAG_W-1:0] lag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      lag_r <= '0;
    end else if (i_prof_valid && prof_ready) begin
      lag_r <= i_prof.last ? '0 : lag_r + 1'b1;
    end
  end

  always_comb begin
    if (i_prof_valid) begin
      assume (i_prof.lag == lag_r);
      if (lag_r == LAG_W'(DIAG_SAMPLES - 1)) begin
        assume (i_prof.last);
      end
    end
  end

  // A closed burst stays inside its 128-byte line
  f_burst_in_line :
  assert property (@(posedge i_clk) !i_rst_n || !close_valid
      || (5'(close_word[BEAT_W-1:0]) + 5'(close_len) < 5'(MAX_BURST)));

endmodule
