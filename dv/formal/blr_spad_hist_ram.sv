// Bank RAM stand-in for the ownership proofs

// The proofs follow who reaches each RAM, not what it holds, so the read data is left undriven and
// the prover treats it as a free value in every cycle.
module blr_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 2048,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] free_data;

  assign o_rd_data = free_data;

endmodule
