// Echo pipelined adder

module blr_chirp_echo_add #(
    parameter int WIDTH = 86,
    parameter int PARTS = 3
) (
    input  logic             i_clk,
    input  logic             i_enable,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [WIDTH-1:0] o_sum,
    output logic             o_carry
);

  // The sum is one bit wider than the operands, split into equal parts
  localparam int SUM_W = WIDTH + 1;
  localparam int PART_W = (SUM_W + PARTS - 1) / PARTS;
  localparam int PAD_W = PART_W * PARTS;

  if (PARTS < 2) begin : g_parts_check
    $error("blr_chirp_echo_add needs at least two parts");
  end

  logic [PAD_W-1:0] a_pad;
  logic [PAD_W-1:0] b_pad;
  logic [PARTS-1:0][PART_W:0] first;

  // Parts of every stage, and the carries still owed into the next part. Part p takes its carry
  // in stage p, so the sum is complete after the last stage.
  // The padding above the sum stays zero and goes unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W-1:0] sum_r[PARTS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PARTS-2:0] carry_r[PARTS-1];
  logic [PARTS-1:1][PART_W:0] step;

  assign a_pad = PAD_W'(i_a);
  assign b_pad = PAD_W'(i_b);

  // Add every part side by side
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      first[part] = {1'b0, a_pad[part*PART_W+:PART_W]} + {1'b0, b_pad[part*PART_W+:PART_W]}
          + (PART_W + 1)'(part == 0 && i_carry);
    end
  end

  // Take the carry into the next part, one part a stage
  always_comb begin
    for (int stage = 1; stage < PARTS; stage++) begin
      step[stage] = {1'b0, sum_r[stage-1][stage*PART_W+:PART_W]}
          + (PART_W + 1)'(carry_r[stage-1][stage-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      for (int part = 0; part < PARTS; part++) begin
        sum_r[0][part*PART_W+:PART_W] <= first[part][PART_W-1:0];
        if (part < PARTS - 1) begin
          carry_r[0][part] <= first[part][PART_W];
        end
      end
      for (int stage = 1; stage < PARTS; stage++) begin
        sum_r[stage] <= sum_r[stage-1];
        sum_r[stage][stage*PART_W+:PART_W] <= step[stage][PART_W-1:0];
        if (stage < PARTS - 1) begin
          carry_r[stage] <= carry_r[stage-1];
          carry_r[stage][stage-1] <= 1'b0;
          carry_r[stage][stage] <= carry_r[stage-1][stage] | step[stage][PART_W];
        end
      end
    end
  end

  assign o_sum   = sum_r[PARTS-1][WIDTH-1:0];
  assign o_carry = sum_r[PARTS-1][WIDTH];

  // Assertions
`ifndef SYNTHESIS
  // A part that takes a carry had none of its own to give, so no carry is lost
  for (genvar stage = 1; stage < PARTS; stage++) begin : g_carry_check
    if (stage < PARTS - 1) begin : g_inner
      a_carry_single :
      assert property (@(posedge i_clk) !$isunknown(
          step[stage]
      ) && !$isunknown(
          carry_r[stage-1]
      ) |-> !(step[stage][PART_W] && carry_r[stage-1][stage]));
    end else begin : g_top
      a_top_no_carry :
      assert property (@(posedge i_clk) !$isunknown(step[stage]) |-> !step[stage][PART_W]);
    end
  end
`endif

endmodule
