// Code sequencer against its mutant

module blr_seq_miter
  import blr_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_run,
    input logic           i_pend_valid,
    input blr_frame_cfg_t i_pend
);

  logic gold_take;
  logic gold_running;
  logic [NUM_BEAMS-1:0] gold_emit;
  blr_ref_t gold_ref;
  blr_frame_cfg_t gold_ref_cfg;
  logic mutant_take;
  logic mutant_running;
  logic [NUM_BEAMS-1:0] mutant_emit;
  blr_ref_t mutant_ref;
  blr_frame_cfg_t mutant_ref_cfg;
  logic started_r;

  blr_seq u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (i_run),
      .i_pend_valid(i_pend_valid),
      .i_pend      (i_pend),
      .o_pend_take (gold_take),
      .o_running   (gold_running),
      .o_emit      (gold_emit),
      .o_ref       (gold_ref),
      .o_ref_cfg   (gold_ref_cfg)
  );

  blr_seq_mutant u_mutant (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (i_run),
      .i_pend_valid(i_pend_valid),
      .i_pend      (i_pend),
      .o_pend_take (mutant_take),
      .o_running   (mutant_running),
      .o_emit      (mutant_emit),
      .o_ref       (mutant_ref),
      .o_ref_cfg   (mutant_ref_cfg)
  );

  // Start both copies from reset and compare every output
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assert (gold_running == mutant_running);
      assert (gold_take == mutant_take);
      assert (gold_emit == mutant_emit);
      assert (gold_ref == mutant_ref);
      assert (gold_ref_cfg == mutant_ref_cfg);
    end
  end

endmodule
