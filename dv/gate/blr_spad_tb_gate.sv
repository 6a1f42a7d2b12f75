// SPAD histogram processor netlist testbench top

module blr_spad_tb_gate (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_shot,
    output logic [3:0] o_shot_tag,
    output logic [11:0] o_gate_delay,
    output logic [12:0] o_range_end,

    input logic i_res_valid,
    input logic [3:0] i_res_tag,
    input logic [15:0] i_res_hit,
    input logic [191:0] i_res_code,

    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,

    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [3:0] m_axi_awid,
    output logic [31:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [63:0] m_axi_wdata,
    output logic [7:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [3:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,

    output logic o_irq,

    // Channel count as the tests see it
    output logic [4:0] o_channels
);

  logic clk_known;

  assign o_channels = 5'd16;

  // Take an unknown clock as low. The testbench starts its clock high at time
  // 0, a step from x that the cell models do not count as a rising edge.
  assign clk_known  = (i_clk === 1'b1);

  // The netlist is the full build, with its parameters built in
  blr_spad_top u_dut (
      .i_clk         (clk_known),
      .i_rst_n       (i_rst_n),
      .o_shot        (o_shot),
      .o_shot_tag    (o_shot_tag),
      .o_gate_delay  (o_gate_delay),
      .o_range_end   (o_range_end),
      .i_res_valid   (i_res_valid),
      .i_res_tag     (i_res_tag),
      .i_res_hit     (i_res_hit),
      .i_res_code    (i_res_code),
      .i_axil_awvalid(s_axil_awvalid),
      .o_axil_awready(s_axil_awready),
      .i_axil_awaddr (s_axil_awaddr),
      .i_axil_awprot (s_axil_awprot),
      .i_axil_wvalid (s_axil_wvalid),
      .o_axil_wready (s_axil_wready),
      .i_axil_wdata  (s_axil_wdata),
      .i_axil_wstrb  (s_axil_wstrb),
      .o_axil_bvalid (s_axil_bvalid),
      .i_axil_bready (s_axil_bready),
      .o_axil_bresp  (s_axil_bresp),
      .i_axil_arvalid(s_axil_arvalid),
      .o_axil_arready(s_axil_arready),
      .i_axil_araddr (s_axil_araddr),
      .i_axil_arprot (s_axil_arprot),
      .o_axil_rvalid (s_axil_rvalid),
      .i_axil_rready (s_axil_rready),
      .o_axil_rdata  (s_axil_rdata),
      .o_axil_rresp  (s_axil_rresp),
      .o_axi_awvalid (m_axi_awvalid),
      .i_axi_awready (m_axi_awready),
      .o_axi_awid    (m_axi_awid),
      .o_axi_awaddr  (m_axi_awaddr),
      .o_axi_awlen   (m_axi_awlen),
      .o_axi_awsize  (m_axi_awsize),
      .o_axi_awburst (m_axi_awburst),
      .o_axi_awlock  (m_axi_awlock),
      .o_axi_awcache (m_axi_awcache),
      .o_axi_awprot  (m_axi_awprot),
      .o_axi_wvalid  (m_axi_wvalid),
      .i_axi_wready  (m_axi_wready),
      .o_axi_wdata   (m_axi_wdata),
      .o_axi_wstrb   (m_axi_wstrb),
      .o_axi_wlast   (m_axi_wlast),
      .i_axi_bvalid  (m_axi_bvalid),
      .o_axi_bready  (m_axi_bready),
      .i_axi_bid     (m_axi_bid),
      .i_axi_bresp   (m_axi_bresp),
      .o_irq         (o_irq)
  );

endmodule
