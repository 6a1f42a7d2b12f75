// AXI4-Lite subordinate port

module blr_axil_port #(
    parameter  int ADDR_W      = 12,
    parameter  int DATA_W      = 32,
    parameter  int READ_STAGES = 1,
    parameter  int SELECT_W    = 1,
    localparam int WORD_W      = ADDR_W - 2,
    localparam int STRB_W      = DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    // The byte offset bits of each address are ignored.
    input logic i_axil_awvalid,
    output logic o_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ADDR_W-1:0] i_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_axil_wvalid,
    output logic o_axil_wready,
    input logic [DATA_W-1:0] i_axil_wdata,
    input logic [STRB_W-1:0] i_axil_wstrb,
    output logic o_axil_bvalid,
    input logic i_axil_bready,
    output logic [1:0] o_axil_bresp,
    input logic i_axil_arvalid,
    output logic o_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ADDR_W-1:0] i_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_axil_rvalid,
    input logic i_axil_rready,
    output logic [DATA_W-1:0] o_axil_rdata,
    output logic [1:0] o_axil_rresp,

    // Register write
    // The unit decodes the offered write address into i_aw_select, which is
    // registered when the address is taken, so that a write needs no address compare.
    // i_write_error is taken with the write that fires and answers it with SLVERR.
    input logic [SELECT_W-1:0] i_aw_select,
    input logic i_write_hold,
    input logic i_write_error,
    output logic [SELECT_W-1:0] o_select,
    output logic [SELECT_W-1:0] o_write_select,
    output logic [DATA_W-1:0] o_write_data,
    output logic [STRB_W-1:0] o_write_strb,

    // Register read
    output logic o_read_lookup,
    output logic [WORD_W-1:0] o_read_word,
    input logic [DATA_W-1:0] i_read_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Write channels
  logic aw_fire;
  logic w_fire;
  logic write_fire;
  logic aw_full_r;
  logic w_full_r;
  logic b_valid_r;
  logic b_error_r;
  logic [SELECT_W-1:0] select_r;
  logic [DATA_W-1:0] w_data_r;
  logic [STRB_W-1:0] w_strb_r;

  // Read channels, one valid bit for each select stage
  logic ar_fire;
  logic [READ_STAGES-1:0] rd_stage_r;
  logic [READ_STAGES-1:0] rd_stage_nxt;
  logic rd_last;
  logic r_valid_r;
  logic [WORD_W-1:0] ar_word_r;
  logic [DATA_W-1:0] r_data_r;

  // Accept one address and one data beat, then write once the response is free
  // and the register side does not hold the write
  assign aw_fire = i_axil_awvalid && o_axil_awready;
  assign w_fire = i_axil_wvalid && o_axil_wready;
  assign write_fire = aw_full_r && w_full_r && !b_valid_r && !i_write_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      b_valid_r <= 1'b0;
      b_error_r <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full_r <= 1'b1;
      end else if (write_fire) begin
        aw_full_r <= 1'b0;
      end

      if (w_fire) begin
        w_full_r <= 1'b1;
      end else if (write_fire) begin
        w_full_r <= 1'b0;
      end

      if (write_fire) begin
        b_valid_r <= 1'b1;
        b_error_r <= i_write_error;
      end else if (i_axil_bready) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      select_r <= i_aw_select;
    end
    if (w_fire) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // Readies are held low during reset and rise in the first cycle after it.
  assign o_axil_awready = i_rst_n && !aw_full_r;
  assign o_axil_wready = i_rst_n && !w_full_r;
  assign o_axil_bvalid = i_rst_n && b_valid_r;
  assign o_axil_bresp = b_error_r ? RESP_SLVERR : RESP_OKAY;

  // Take one read address, select through the stages, hold the data until taken
  assign ar_fire = i_axil_arvalid && o_axil_arready;
  assign rd_last = rd_stage_r[READ_STAGES-1];

  always_comb begin
    rd_stage_nxt[0] = ar_fire;
    for (int i = 1; i < READ_STAGES; i++) begin
      rd_stage_nxt[i] = rd_stage_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_stage_r <= '0;
      r_valid_r  <= 1'b0;
    end else begin
      rd_stage_r <= rd_stage_nxt;
      if (rd_last) begin
        r_valid_r <= 1'b1;
      end else if (i_axil_rready) begin
        r_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      ar_word_r <= i_axil_araddr[ADDR_W-1:2];
    end
    if (rd_last) begin
      r_data_r <= i_read_data;
    end
  end

  assign o_axil_arready = i_rst_n && (rd_stage_r == '0) && !r_valid_r;
  assign o_axil_rvalid = i_rst_n && r_valid_r;
  assign o_axil_rdata = r_data_r;
  assign o_axil_rresp = RESP_OKAY;

  assign o_select = select_r;
  assign o_write_select = write_fire ? select_r : '0;
  assign o_write_data = w_data_r;
  assign o_write_strb = w_strb_r;
  assign o_read_lookup = rd_stage_r[0];
  assign o_read_word = ar_word_r;

  // Assertions
`ifndef SYNTHESIS
  localparam int SINCE_RESET_W = $clog2(READ_STAGES + 1);
  logic [SINCE_RESET_W-1:0] since_reset_r;

  // Count the cycles since reset, up to the depth of the read stages
  // The read response check looks READ_STAGES cycles back, and in the cycles just after a reset of
  // one cycle that reaches the reset cycle, whose samples still hold the state from before the
  // reset. The check waits until its look back stays after the reset. It reads the count through
  // $sampled, because disable iff takes current values, which already include this cycle's step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != SINCE_RESET_W'(READ_STAGES - 1)) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(i_axil_awaddr);
  endproperty
  a_aw_stable :
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(i_axil_wdata)
        && $stable(i_axil_wstrb);
  endproperty
  a_w_stable :
  assert property (p_w_stable);

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(i_axil_araddr);
  endproperty
  a_ar_stable :
  assert property (p_ar_stable);

  property p_b_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(o_axil_bresp);
  endproperty
  a_b_stable :
  assert property (p_b_stable);

  property p_r_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(o_axil_rdata)
        && $stable(o_axil_rresp);
  endproperty
  a_r_stable :
  assert property (p_r_stable);

  property p_one_write_response;
    @(posedge i_clk) disable iff (!i_rst_n)
    write_fire |-> !b_valid_r;
  endproperty
  a_one_write_response :
  assert property (p_one_write_response);

  property p_write_response_after_write;
    @(posedge i_clk) disable iff (!i_rst_n)
    !o_axil_bvalid ##1 o_axil_bvalid |-> $past(write_fire);
  endproperty
  a_write_response_after_write :
  assert property (p_write_response_after_write);

  property p_one_read_response;
    @(posedge i_clk) disable iff (!i_rst_n)
    ar_fire |-> (rd_stage_r == '0) && !r_valid_r;
  endproperty
  a_one_read_response :
  assert property (p_one_read_response);

  property p_read_response_after_read;
    @(posedge i_clk)
    disable iff (!i_rst_n || $sampled(since_reset_r) != SINCE_RESET_W'(READ_STAGES - 1))
    !o_axil_rvalid ##1 o_axil_rvalid |-> $past(rd_last) && $past(rd_stage_r[0], READ_STAGES);
  endproperty
  a_read_response_after_read :
  assert property (p_read_response_after_read);
  // verilog_format: on
`endif

endmodule
