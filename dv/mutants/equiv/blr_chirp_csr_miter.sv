// Chirp register unit against its mutant

module blr_chirp_csr_miter
  import blr_chirp_pkg::*;
  import blr_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_axil_awvalid,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic [2:0] i_axil_awprot,
    input logic i_axil_wvalid,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    input logic i_axil_bready,
    input logic i_axil_arvalid,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic [2:0] i_axil_arprot,
    input logic i_axil_rready,
    input logic i_boundary,
    input logic i_idle,
    input logic i_ev_frame,
    input logic i_ev_bus_error,
    input logic i_ev_drop,
    input logic i_ev_overrun,
    input logic i_ev_gap,
    input logic [CHAN_W:0] i_clip_inc,
    input logic [RING_IDX_W-1:0] i_ring_wr
);

  // Both copies take their default parameters, which are those of the chirp top
  localparam int N_MAX = 4096;
  localparam int WIN_IDX_W = $clog2(N_MAX);

  logic gold_axil_awready;
  logic gold_axil_wready;
  logic gold_axil_bvalid;
  logic [1:0] gold_axil_bresp;
  logic gold_axil_arready;
  logic gold_axil_rvalid;
  logic [AXIL_DATA_W-1:0] gold_axil_rdata;
  logic [1:0] gold_axil_rresp;
  chirp_cfg_t gold_cfg;
  logic gold_run;
  logic gold_win_we;
  logic [WIN_IDX_W-1:0] gold_win_addr;
  logic [WIN_W-1:0] gold_win_data;
  logic [RING_IDX_W-1:0] gold_ring_rd;
  logic gold_irq;
  logic mutant_axil_awready;
  logic mutant_axil_wready;
  logic mutant_axil_bvalid;
  logic [1:0] mutant_axil_bresp;
  logic mutant_axil_arready;
  logic mutant_axil_rvalid;
  logic [AXIL_DATA_W-1:0] mutant_axil_rdata;
  logic [1:0] mutant_axil_rresp;
  chirp_cfg_t mutant_cfg;
  logic mutant_run;
  logic mutant_win_we;
  logic [WIN_IDX_W-1:0] mutant_win_addr;
  logic [WIN_W-1:0] mutant_win_data;
  logic [RING_IDX_W-1:0] mutant_ring_rd;
  logic mutant_irq;
  logic started_r;

  blr_chirp_csr u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(gold_axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awprot(i_axil_awprot),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(gold_axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(gold_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(gold_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(gold_axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arprot(i_axil_arprot),
      .o_axil_rvalid(gold_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(gold_axil_rdata),
      .o_axil_rresp(gold_axil_rresp),
      .o_cfg(gold_cfg),
      .i_boundary(i_boundary),
      .o_run(gold_run),
      .i_idle(i_idle),
      .o_win_we(gold_win_we),
      .o_win_addr(gold_win_addr),
      .o_win_data(gold_win_data),
      .i_ev_frame(i_ev_frame),
      .i_ev_bus_error(i_ev_bus_error),
      .i_ev_drop(i_ev_drop),
      .i_ev_overrun(i_ev_overrun),
      .i_ev_gap(i_ev_gap),
      .i_clip_inc(i_clip_inc),
      .o_ring_rd(gold_ring_rd),
      .i_ring_wr(i_ring_wr),
      .o_irq(gold_irq)
  );

  blr_chirp_csr_mutant u_mutant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(mutant_axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awprot(i_axil_awprot),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(mutant_axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(mutant_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(mutant_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(mutant_axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arprot(i_axil_arprot),
      .o_axil_rvalid(mutant_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(mutant_axil_rdata),
      .o_axil_rresp(mutant_axil_rresp),
      .o_cfg(mutant_cfg),
      .i_boundary(i_boundary),
      .o_run(mutant_run),
      .i_idle(i_idle),
      .o_win_we(mutant_win_we),
      .o_win_addr(mutant_win_addr),
      .o_win_data(mutant_win_data),
      .i_ev_frame(i_ev_frame),
      .i_ev_bus_error(i_ev_bus_error),
      .i_ev_drop(i_ev_drop),
      .i_ev_overrun(i_ev_overrun),
      .i_ev_gap(i_ev_gap),
      .i_clip_inc(i_clip_inc),
      .o_ring_rd(mutant_ring_rd),
      .i_ring_wr(i_ring_wr),
      .o_irq(mutant_irq)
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
      assert (gold_axil_awready == mutant_axil_awready);
      assert (gold_axil_wready == mutant_axil_wready);
      assert (gold_axil_bvalid == mutant_axil_bvalid);
      assert (gold_axil_bresp == mutant_axil_bresp);
      assert (gold_axil_arready == mutant_axil_arready);
      assert (gold_axil_rvalid == mutant_axil_rvalid);
      assert (gold_axil_rdata == mutant_axil_rdata);
      assert (gold_axil_rresp == mutant_axil_rresp);
      assert (gold_cfg == mutant_cfg);
      assert (gold_run == mutant_run);
      assert (gold_win_we == mutant_win_we);
      assert (gold_win_addr == mutant_win_addr);
      assert (gold_win_data == mutant_win_data);
      assert (gold_ring_rd == mutant_ring_rd);
      assert (gold_irq == mutant_irq);
    end
  end

endmodule
