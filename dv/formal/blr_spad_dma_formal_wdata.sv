// SPAD DMA write-data channel for proofs

// Stands in for the write-data channel in the DMA proof. It takes every
// command, ends a burst at every handshake, and pops no beat and frees no
// header slot, which the bounded depth never needs. The proof therefore says
// nothing of the W channel.
module blr_spad_dma_wdata
  import blr_spad_pkg::*;
  import blr_spad_dma_pkg::*;
#(
    parameter int CMD_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input logic i_cmd_push,
    input dma_wcmd_t i_cmd,
    output logic o_cmd_full,

    input logic i_desc_load,
    input logic [CTX_W-1:0] i_desc_ctx,
    input dma_desc_t i_desc,
    input logic [NUM_CTX-1:0] i_error,

    input logic i_hdr_load,
    input logic [SLOT_W-1:0] i_hdr_slot,
    input spad_hdr_t i_hdr,

    output logic o_raw_pop,
    input logic [AXI_DATA_W-1:0] i_raw_head,
    output logic o_rate_pop,
    input logic [AXI_DATA_W-1:0] i_rate_head,

    output logic o_hdr_done,
    output logic [SLOT_W-1:0] o_hdr_done_slot,

    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    output logic o_axi_wvalid,
    input logic i_axi_wready
    // verilator lint_on UNUSEDSIGNAL
);

  assign o_cmd_full = 1'b0;
  assign o_raw_pop = 1'b0;
  assign o_rate_pop = 1'b0;
  assign o_hdr_done = 1'b0;
  assign o_hdr_done_slot = '0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = 1'b1;
  assign o_axi_wvalid = i_rst_n;

endmodule
