// Chirp DMA write-data channel against its mutant

module blr_chirp_dma_wdata_miter
  import blr_chirp_pkg::*;
  import blr_dma_ring_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cmd_push,
    input dma_wcmd_t i_cmd,
    input logic i_desc_load,
    input logic [CTX_W-1:0] i_desc_ctx,
    input chirp_frame_t i_desc,
    input logic [NUM_CTX-1:0] i_error,
    input logic i_hdr_load,
    input logic [SLOT_W-1:0] i_hdr_slot,
    input chirp_hdr_t i_hdr,
    input logic [AXI_DATA_W-1:0] i_profile_head,
    input logic i_axi_wready
);

  // Take the configuration of the chirp DMA
  localparam int NUM_CHANNELS = MAX_CHANNELS;
  localparam int CMD_DEPTH = 8;

  logic gold_cmd_full;
  logic gold_profile_pop;
  logic gold_hdr_done;
  logic [SLOT_W-1:0] gold_hdr_done_slot;
  logic [AXI_DATA_W-1:0] gold_axi_wdata;
  logic [AXI_DATA_W/8-1:0] gold_axi_wstrb;
  logic gold_axi_wlast;
  logic gold_axi_wvalid;
  logic mutant_cmd_full;
  logic mutant_profile_pop;
  logic mutant_hdr_done;
  logic [SLOT_W-1:0] mutant_hdr_done_slot;
  logic [AXI_DATA_W-1:0] mutant_axi_wdata;
  logic [AXI_DATA_W/8-1:0] mutant_axi_wstrb;
  logic mutant_axi_wlast;
  logic mutant_axi_wvalid;
  logic started_r;

  blr_chirp_dma_wdata #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CMD_DEPTH(CMD_DEPTH)
  ) u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_push(i_cmd_push),
      .i_cmd(i_cmd),
      .o_cmd_full(gold_cmd_full),
      .i_desc_load(i_desc_load),
      .i_desc_ctx(i_desc_ctx),
      .i_desc(i_desc),
      .i_error(i_error),
      .i_hdr_load(i_hdr_load),
      .i_hdr_slot(i_hdr_slot),
      .i_hdr(i_hdr),
      .o_profile_pop(gold_profile_pop),
      .i_profile_head(i_profile_head),
      .o_hdr_done(gold_hdr_done),
      .o_hdr_done_slot(gold_hdr_done_slot),
      .o_axi_wdata(gold_axi_wdata),
      .o_axi_wstrb(gold_axi_wstrb),
      .o_axi_wlast(gold_axi_wlast),
      .o_axi_wvalid(gold_axi_wvalid),
      .i_axi_wready(i_axi_wready)
  );

  blr_chirp_dma_wdata_mutant #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CMD_DEPTH(CMD_DEPTH)
  ) u_mutant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_push(i_cmd_push),
      .i_cmd(i_cmd),
      .o_cmd_full(mutant_cmd_full),
      .i_desc_load(i_desc_load),
      .i_desc_ctx(i_desc_ctx),
      .i_desc(i_desc),
      .i_error(i_error),
      .i_hdr_load(i_hdr_load),
      .i_hdr_slot(i_hdr_slot),
      .i_hdr(i_hdr),
      .o_profile_pop(mutant_profile_pop),
      .i_profile_head(i_profile_head),
      .o_hdr_done(mutant_hdr_done),
      .o_hdr_done_slot(mutant_hdr_done_slot),
      .o_axi_wdata(mutant_axi_wdata),
      .o_axi_wstrb(mutant_axi_wstrb),
      .o_axi_wlast(mutant_axi_wlast),
      .o_axi_wvalid(mutant_axi_wvalid),
      .i_axi_wready(i_axi_wready)
  );

  // Hold reset in the first cycle
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Compare every output from then on
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assert (gold_cmd_full == mutant_cmd_full);
      assert (gold_profile_pop == mutant_profile_pop);
      assert (gold_hdr_done == mutant_hdr_done);
      assert (gold_hdr_done_slot == mutant_hdr_done_slot);
      assert (gold_axi_wdata == mutant_axi_wdata);
      assert (gold_axi_wstrb == mutant_axi_wstrb);
      assert (gold_axi_wlast == mutant_axi_wlast);
      assert (gold_axi_wvalid == mutant_axi_wvalid);
    end
  end

endmodule
