// Chirped ranging engine testbench top

module blr_chirp_tb_top #(
    parameter int NUM_CHANNELS = 4,
    parameter int N_MAX        = 1024,
    parameter int PLAY_DEPTH   = 262144,
    parameter int REC_DEPTH    = 131072
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADC sample player
    input logic i_play_arm,
    input logic i_play_load,
    input logic [31:0] i_play_lo,
    input logic [31:0] i_play_hi,
    input logic i_idle_valid,
    input logic [12*NUM_CHANNELS-1:0] i_idle_data,
    output logic o_play_started,
    output logic [63:0] o_play_start,
    output logic [63:0] o_cycle,

    // Transmit capture
    input logic i_rec_dump,
    output logic o_dac_valid,
    output logic [13:0] o_dac,
    output logic o_tx_en,
    output logic o_sweep,

    // Memory port stalls, in 1/256 of cycles
    input logic [7:0] i_aw_stall,
    input logic [7:0] i_w_stall,

    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [14:0] s_axil_awaddr,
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
    input logic [14:0] s_axil_araddr,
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

    // Port checks
    output logic [31:0] o_axi_faults,
    output logic [ 7:0] o_axi_fault_code,
    output logic [31:0] o_reset_faults,
    output logic [31:0] o_reset_first_faults,
    output logic [31:0] o_outstanding_max,
    output logic [63:0] o_aw_count,
    output logic [63:0] o_b_count,

    // Build as the tests see it
    output logic [ 3:0] o_channels,
    output logic [15:0] o_n_max
);

  localparam int ADC_BITS = 12 * NUM_CHANNELS;
  localparam int PLAY_W = ADC_BITS + 1;
  localparam int PLAY_AW = $clog2(PLAY_DEPTH);
  localparam int REC_AW = $clog2(REC_DEPTH);

  assign o_channels = 4'(NUM_CHANNELS);
  assign o_n_max = 16'(N_MAX);

  logic adc_valid;
  logic [ADC_BITS-1:0] adc_data;

  logic dut_awvalid;
  logic dut_awready;
  logic dut_wvalid;
  logic dut_wready;
  logic [3:0] dut_awid;
  logic [31:0] dut_awaddr;
  logic [7:0] dut_awlen;
  logic [2:0] dut_awsize;
  logic [1:0] dut_awburst;
  logic dut_awlock;
  logic [3:0] dut_awcache;
  logic [2:0] dut_awprot;
  logic [63:0] dut_wdata;
  logic [7:0] dut_wstrb;
  logic dut_wlast;

  // Cycle count, free running from time zero
  logic [63:0] cycle_r;
  initial cycle_r = '0;
  always @(posedge i_clk) cycle_r <= cycle_r + 64'd1;
  assign o_cycle = cycle_r;

  // Sample player: plays word k in the k-th cycle after the strobe that starts it
  logic [PLAY_W-1:0] play_mem[PLAY_DEPTH];
  logic play_armed_r;
  logic play_started_r;
  logic [63:0] play_start_r;
  logic [PLAY_AW-1:0] play_index_r;
  logic play_now;
  logic [PLAY_W-1:0] play_word;

  initial begin
    play_armed_r   = 1'b0;
    play_started_r = 1'b0;
    play_start_r   = '0;
    play_index_r   = '0;
  end

  always @(posedge i_clk) begin
    if (i_play_load) $readmemh("chirp_play.hex", play_mem, i_play_lo, i_play_hi);
  end

  assign play_now = play_armed_r && !play_started_r && o_sweep;

  always @(posedge i_clk) begin
    if (i_play_arm) begin
      play_armed_r   <= 1'b1;
      play_started_r <= 1'b0;
    end else if (play_now) begin
      play_started_r <= 1'b1;
      play_start_r   <= cycle_r;
      play_index_r   <= PLAY_AW'(1);
    end else if (play_started_r) begin
      play_index_r <= play_index_r + PLAY_AW'(1);
    end
  end

  always_comb begin
    if (play_now) play_word = play_mem[0];
    else if (play_started_r) play_word = play_mem[play_index_r];
    else play_word = {i_idle_valid, i_idle_data};
  end

  assign adc_valid = play_word[ADC_BITS];
  assign adc_data = play_word[ADC_BITS-1:0];
  assign o_play_started = play_started_r;
  assign o_play_start = play_start_r;

  // Transmit capture, one word per cycle at the cycle count modulo the depth
  logic [15:0] rec_mem[REC_DEPTH];

  always @(posedge i_clk) begin
    rec_mem[cycle_r[REC_AW-1:0]] <= {o_sweep, o_tx_en, o_dac};
    if (i_rec_dump) $writememh("chirp_dac.hex", rec_mem);
  end

  assign o_dac_valid = 1'b1;

  // Memory port stalls: AWREADY and WREADY held low, and valid hidden from the memory model
  logic [31:0] lfsr_r;
  logic stall_aw;
  logic stall_w;

  initial lfsr_r = 32'h1;
  always @(posedge i_clk) lfsr_r <= {lfsr_r[30:0], lfsr_r[31] ^ lfsr_r[21] ^ lfsr_r[1] ^ lfsr_r[0]};
  assign stall_aw = lfsr_r[7:0] < i_aw_stall;
  assign stall_w = lfsr_r[23:16] < i_w_stall;

  assign m_axi_awvalid = dut_awvalid && !stall_aw;
  assign dut_awready = m_axi_awready && !stall_aw;
  assign m_axi_wvalid = dut_wvalid && !stall_w;
  assign dut_wready = m_axi_wready && !stall_w;
  assign m_axi_awid = dut_awid;
  assign m_axi_awaddr = dut_awaddr;
  assign m_axi_awlen = dut_awlen;
  assign m_axi_awsize = dut_awsize;
  assign m_axi_awburst = dut_awburst;
  assign m_axi_awlock = dut_awlock;
  assign m_axi_awcache = dut_awcache;
  assign m_axi_awprot = dut_awprot;
  assign m_axi_wdata = dut_wdata;
  assign m_axi_wstrb = dut_wstrb;
  assign m_axi_wlast = dut_wlast;

  blr_chirp_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .N_MAX       (N_MAX)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_adc_valid   (adc_valid),
      .i_adc_data    (adc_data),
      .o_dac         (o_dac),
      .o_tx_en       (o_tx_en),
      .o_sweep       (o_sweep),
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
      .o_axi_awvalid (dut_awvalid),
      .i_axi_awready (dut_awready),
      .o_axi_awid    (dut_awid),
      .o_axi_awaddr  (dut_awaddr),
      .o_axi_awlen   (dut_awlen),
      .o_axi_awsize  (dut_awsize),
      .o_axi_awburst (dut_awburst),
      .o_axi_awlock  (dut_awlock),
      .o_axi_awcache (dut_awcache),
      .o_axi_awprot  (dut_awprot),
      .o_axi_wvalid  (dut_wvalid),
      .i_axi_wready  (dut_wready),
      .o_axi_wdata   (dut_wdata),
      .o_axi_wstrb   (dut_wstrb),
      .o_axi_wlast   (dut_wlast),
      .i_axi_bvalid  (m_axi_bvalid),
      .o_axi_bready  (m_axi_bready),
      .i_axi_bid     (m_axi_bid),
      .i_axi_bresp   (m_axi_bresp),
      .o_irq         (o_irq)
  );

  // Memory port rules, checked on the block's side of the stalls
  localparam logic [7:0] FAULT_AWLEN = 8'd1;
  localparam logic [7:0] FAULT_AWFIELDS = 8'd2;
  localparam logic [7:0] FAULT_4K = 8'd3;
  localparam logic [7:0] FAULT_WSTRB = 8'd4;
  localparam logic [7:0] FAULT_AW_HOLD = 8'd5;
  localparam logic [7:0] FAULT_W_HOLD = 8'd6;
  localparam logic [7:0] FAULT_OUTSTANDING = 8'd7;
  localparam logic [7:0] FAULT_WLAST = 8'd8;
  localparam logic [7:0] FAULT_UNKNOWN = 8'd9;

  logic [31:0] axi_faults_r;
  logic [7:0] axi_fault_code_r;
  logic [63:0] aw_count_r;
  logic [63:0] b_count_r;
  logic [63:0] w_bursts_r;
  logic [31:0] outstanding_max_r;
  logic aw_hold_r;
  logic w_hold_r;
  logic [51:0] aw_payload_r;
  logic [72:0] w_payload_r;
  logic [7:0] w_beat_r;
  logic [7:0] wlen_fifo[64];
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic [7:0] fault_now;
  logic [12:0] burst_end;
  logic [63:0] outstanding;

  assign aw_hs = dut_awvalid && dut_awready;
  assign w_hs = dut_wvalid && dut_wready;
  assign b_hs = m_axi_bvalid && m_axi_bready;
  assign burst_end = {1'b0, dut_awaddr[11:0]} + ((13'(dut_awlen) + 13'd1) << 3);
  assign outstanding = aw_count_r - b_count_r;

  always_comb begin
    fault_now = 8'd0;
    if (aw_hs) begin
      if (dut_awlen > 8'd15) fault_now = FAULT_AWLEN;
      if (dut_awsize != 3'd3 || dut_awburst != 2'b01 || dut_awid != 4'd0 || dut_awcache != 4'b0011 ||
          dut_awprot != 3'd0 || dut_awlock != 1'b0 || dut_awaddr[2:0] != 3'd0)
        fault_now = FAULT_AWFIELDS;
      if (burst_end > 13'h1000) fault_now = FAULT_4K;
    end
    if (w_hs && dut_wstrb != 8'hFF) fault_now = FAULT_WSTRB;
    if (w_hs && dut_wlast != (w_beat_r == wlen_fifo[w_bursts_r[5:0]]) && w_bursts_r < aw_count_r)
      fault_now = FAULT_WLAST;
    if (aw_hold_r && (!dut_awvalid || aw_payload_r != {
            dut_awid, dut_awaddr, dut_awlen, dut_awsize, dut_awburst, dut_awlock, dut_awcache, dut_awprot
        }))
      fault_now = FAULT_AW_HOLD;
    if (w_hold_r && (!dut_wvalid || w_payload_r != {dut_wdata, dut_wstrb, dut_wlast}))
      fault_now = FAULT_W_HOLD;
    if (outstanding > 64'd32) fault_now = FAULT_OUTSTANDING;
    if (i_rst_n && ($isunknown(dut_awvalid) || $isunknown(dut_wvalid) || $isunknown(m_axi_bready)))
      fault_now = FAULT_UNKNOWN;
  end

  initial begin
    axi_faults_r = '0;
    axi_fault_code_r = '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      b_count_r <= '0;
      w_bursts_r <= '0;
      w_beat_r <= '0;
      aw_hold_r <= 1'b0;
      w_hold_r <= 1'b0;
      outstanding_max_r <= '0;
    end else begin
      if (fault_now != 8'd0) begin
        axi_faults_r <= axi_faults_r + 32'd1;
        if (axi_fault_code_r == 8'd0) axi_fault_code_r <= fault_now;
      end
      if (aw_hs) begin
        aw_count_r <= aw_count_r + 64'd1;
        wlen_fifo[aw_count_r[5:0]] <= dut_awlen;
      end
      if (b_hs) b_count_r <= b_count_r + 64'd1;
      if (w_hs) begin
        if (dut_wlast) begin
          w_beat_r   <= '0;
          w_bursts_r <= w_bursts_r + 64'd1;
        end else begin
          w_beat_r <= w_beat_r + 8'd1;
        end
      end
      if (32'(outstanding) > outstanding_max_r) outstanding_max_r <= 32'(outstanding);
      aw_hold_r <= dut_awvalid && !dut_awready;
      w_hold_r <= dut_wvalid && !dut_wready;
      aw_payload_r <= {
        dut_awid,
        dut_awaddr,
        dut_awlen,
        dut_awsize,
        dut_awburst,
        dut_awlock,
        dut_awcache,
        dut_awprot
      };
      w_payload_r <= {dut_wdata, dut_wstrb, dut_wlast};
    end
  end

  assign o_axi_faults = axi_faults_r;
  assign o_axi_fault_code = axi_fault_code_r;
  assign o_outstanding_max = outstanding_max_r;
  assign o_aw_count = aw_count_r;
  assign o_b_count = b_count_r;

  // Outputs in reset: the first cycle of reset is counted apart from the later ones
  logic rst_seen_r;
  logic [31:0] reset_faults_r;
  logic [31:0] reset_first_faults_r;
  logic reset_bad;

  assign reset_bad = o_dac !== 14'h2000 || o_tx_en !== 1'b0 || o_sweep !== 1'b0 ||
      s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
      s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0 || dut_awvalid !== 1'b0 ||
      dut_wvalid !== 1'b0 || m_axi_bready !== 1'b0;

  initial begin
    rst_seen_r = 1'b0;
    reset_faults_r = '0;
    reset_first_faults_r = '0;
  end

  always @(posedge i_clk) begin
    rst_seen_r <= !i_rst_n;
    if (!i_rst_n && reset_bad) begin
      if (rst_seen_r) reset_faults_r <= reset_faults_r + 32'd1;
      else reset_first_faults_r <= reset_first_faults_r + 32'd1;
    end
  end

  assign o_reset_faults = reset_faults_r;
  assign o_reset_first_faults = reset_first_faults_r;

endmodule
