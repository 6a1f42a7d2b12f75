// Flip-flop cells of the ASAP7 library for netlist tests

// The kit's flip-flop models are built from primitives that the simulator
// runs about forty times slower than a process, too slow for a full test of
// the netlist. These keep the same function, including an unknown D.

`timescale 1ns / 10ps

module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always @(posedge CLK) QN <= ~D;

endmodule
