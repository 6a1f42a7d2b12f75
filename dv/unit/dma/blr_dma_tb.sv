// DMA unit testbench wrapper

module blr_dma_tb
  import blr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame handoff, other chain units' readiness from the test
    input logic frame_valid,
    input logic chain_ready,
    output logic frame_fire,
    output logic ready,
    output logic frame_drop,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input logic [M_W-1:0] frame_m,
    input logic [CHIP_DIV_W-1:0] frame_chip_div,
    input logic [PERIODS_W-1:0] frame_periods,
    input logic [LAG_W-1:0] frame_bg_lo,
    input logic [LAG_W-1:0] frame_bg_hi,
    input logic frame_diag,
    input logic [19:0] frame_ring_base,
    input logic [19:0] frame_ring_stride,
    input logic [NUM_BEAMS*CLIP_W-1:0] frame_clip,

    // Profile stream
    input logic prof_valid,
    output logic prof_ready,
    input logic [BEAM_W-1:0] prof_beam,
    input logic [LAG_W-1:0] prof_lag,
    input logic [MANT_W-1:0] prof_m1,
    input logic [MANT_W-1:0] prof_m2,
    input logic prof_last,

    // Header stream
    input logic hdr_valid,
    output logic hdr_ready,
    input logic [BEAM_W-1:0] hdr_beam,
    input logic [EXP_W-1:0] hdr_e1,
    input logic [EXP_W-1:0] hdr_e2,
    input logic [63:0] hdr_mean_int,
    input logic [FRAC_W-1:0] hdr_mean_frac,
    input logic [63:0] hdr_noise_int,
    input logic [FRAC_W-1:0] hdr_noise_frac,
    input logic [ECHO_CNT_W-1:0] hdr_echo_count,
    input logic [MAX_ECHOES*LAG_W-1:0] hdr_echo_lag,
    input logic [MAX_ECHOES*OFF_W-1:0] hdr_echo_offset,
    input logic [MAX_ECHOES*MANT_W-1:0] hdr_echo_amplitude,

    // Ring and events
    input logic [RING_IDX_W-1:0] ring_rd,
    output logic [RING_IDX_W-1:0] ring_wr,
    output logic ev_frame,
    output logic ev_bus_error,
    output logic ev_drop,
    output logic idle,

    // AXI4 write master under the names the bus models expect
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

  blr_frame_t frame;
  blr_prof_t  prof;
  blr_hdr_t   hdr;

  // Assemble the structs from the flat test ports
  always_comb begin
    frame = '0;
    frame.fc.frame_num = frame_num;
    frame.fc.cfg.m = frame_m;
    frame.fc.cfg.chip_div = frame_chip_div;
    frame.fc.cfg.periods = frame_periods;
    frame.fc.cfg.bg_lo = frame_bg_lo;
    frame.fc.cfg.bg_hi = frame_bg_hi;
    frame.fc.cfg.diag = frame_diag;
    frame.fc.cfg.ring_base = frame_ring_base;
    frame.fc.cfg.ring_stride = frame_ring_stride;
    frame.clip = frame_clip;

    prof.beam = prof_beam;
    prof.lag = prof_lag;
    prof.m1 = prof_m1;
    prof.m2 = prof_m2;
    prof.last = prof_last;

    hdr.beam = hdr_beam;
    hdr.e1 = hdr_e1;
    hdr.e2 = hdr_e2;
    hdr.mean_int = hdr_mean_int;
    hdr.mean_frac = hdr_mean_frac;
    hdr.noise_int = hdr_noise_int;
    hdr.noise_frac = hdr_noise_frac;
    hdr.echo_count = hdr_echo_count;
    for (int j = 0; j < MAX_ECHOES; j++) begin
      hdr.echoes[j].lag = hdr_echo_lag[j*LAG_W+:LAG_W];
      hdr.echoes[j].offset = hdr_echo_offset[j*OFF_W+:OFF_W];
      hdr.echoes[j].amplitude = hdr_echo_amplitude[j*MANT_W+:MANT_W];
    end
  end

  assign frame_fire = frame_valid && chain_ready && ready;

  blr_dma u_dma (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_frame_fire(frame_fire),
      .i_frame(frame),
      .o_ready(ready),
      .o_frame_drop(frame_drop),
      .i_prof_valid(prof_valid),
      .i_prof(prof),
      .o_prof_ready(prof_ready),
      .i_hdr_valid(hdr_valid),
      .i_hdr(hdr),
      .o_hdr_ready(hdr_ready),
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
