// SPAD DMA write-data channel cut to its handshakes

// Stands in for the write-data channel in the SPAD DMA proofs. It refuses
// commands at free times, and finishes header commands in issue order at free
// times, each freeing its slot. It pops no beat, which the bounded runs never
// need, and offers a one-beat burst whenever out of reset, so WLAST handshakes
// come whenever WREADY is high. The proofs say nothing of the W channel or of
// write data.
module blr_spad_dma_wdata
  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;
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

  (* anyseq *) logic full_free;
  (* anyseq *) logic done_free;

  logic [SLOT_W:0] hdr_owed_r;
  logic [SLOT_W-1:0] done_slot_r;
  logic hdr_push;

  assign hdr_push = i_cmd_push && (i_cmd.src == SRC_HDR);
  assign o_hdr_done = done_free && (hdr_owed_r != '0);
  assign o_hdr_done_slot = done_slot_r;

  // Count header commands not yet sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_owed_r  <= '0;
      done_slot_r <= '0;
    end else begin
      hdr_owed_r <= hdr_owed_r + (SLOT_W + 1)'(hdr_push) - (SLOT_W + 1)'(o_hdr_done);
      if (o_hdr_done) begin
        done_slot_r <= done_slot_r + 1'b1;
      end
    end
  end

  assign o_cmd_full = full_free;
  assign o_raw_pop = 1'b0;
  assign o_rate_pop = 1'b0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = 1'b1;
  assign o_axi_wvalid = i_rst_n;

endmodule
