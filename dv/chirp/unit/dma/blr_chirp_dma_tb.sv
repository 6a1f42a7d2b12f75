// Chirp DMA testbench wrapper

module blr_chirp_dma_tb
  import blr_chirp_pkg::*;
#(
    parameter  int NUM_CHANNELS = MAX_CHANNELS,
    parameter  int N_MAX        = 4096,
    localparam int FRAME_W      = $bits(chirp_frame_t),
    localparam int BEAT_BITS    = $bits(chirp_beat_t),
    localparam int HDR_BITS     = $bits(chirp_hdr_t)
) (
    input logic clk,
    input logic rst_n,

    // Sizes, for the test to check its own layout
    output logic [ 7:0] num_channels,
    output logic [15:0] n_max,
    output logic [15:0] frame_bits,
    output logic [15:0] beat_bits,
    output logic [15:0] hdr_bits,

    // Handoff claim
    input logic claim,
    input logic [FRAME_W-1:0] claim_frame,
    output logic claim_ready,
    output logic claim_drop,

    // Chain
    output logic enable,
    input logic beat_valid,
    input logic [BEAT_BITS-1:0] beat,
    input logic hdr_valid,
    input logic [HDR_BITS-1:0] hdr,

    // Ring and events
    input logic [RING_IDX_W-1:0] ring_rd,
    output logic [RING_IDX_W-1:0] ring_wr,
    output logic ev_frame,
    output logic ev_bus_error,
    output logic ev_drop,
    output logic idle,

    // AXI4 write manager
    output logic [AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [AXI_LEN_W-1:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awlock,
    output logic [3:0] axi_awcache,
    output logic [2:0] axi_awprot,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_DATA_W/8-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [AXI_ID_W-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready
);

  assign num_channels = 8'(NUM_CHANNELS);
  assign n_max = 16'(N_MAX);
  assign frame_bits = 16'(FRAME_W);
  assign beat_bits = 16'(BEAT_BITS);
  assign hdr_bits = 16'(HDR_BITS);

  blr_chirp_dma #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX(N_MAX)
  ) u_dma (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_claim(claim),
      .i_claim_frame(claim_frame),
      .o_claim_ready(claim_ready),
      .o_claim_drop(claim_drop),
      .o_enable(enable),
      .i_beat_valid(beat_valid),
      .i_beat(beat),
      .i_hdr_valid(hdr_valid),
      .i_hdr(hdr),
      .i_ring_rd(ring_rd),
      .o_ring_wr(ring_wr),
      .o_ev_frame(ev_frame),
      .o_ev_bus_error(ev_bus_error),
      .o_ev_drop(ev_drop),
      .o_idle(idle),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awlock(axi_awlock),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot(axi_awprot),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(axi_wready),
      .i_axi_bid(axi_bid),
      .i_axi_bresp(axi_bresp),
      .i_axi_bvalid(axi_bvalid),
      .o_axi_bready(axi_bready)
  );

endmodule
