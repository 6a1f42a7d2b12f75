// SPAD histogram bank sets and port selects

module blr_spad_banks
  import blr_spad_pkg::*;
#(
    parameter  int NUM_CHANNELS = MAX_CHANNELS,
    localparam int NUM_BANKS    = NUM_CHANNELS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Chain ownership of each set
    input logic [NUM_SETS-1:0] i_set_owner,

    // Accumulator port, one request per bank
    input  logic [    SET_W-1:0]                  i_acc_set,
    input  logic                                  i_acc_all,
    input  logic [NUM_BANKS-1:0]                  i_acc_en,
    input  logic [NUM_BANKS-1:0]                  i_acc_we,
    input  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] i_acc_addr,
    input  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] i_acc_wdata,
    output logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] o_acc_rdata,

    // Chain port
    input  logic [      SET_W-1:0] i_chain_set,
    input  logic                   i_st_en,
    input  logic [     CHAN_W-1:0] i_st_chan,
    input  logic [BANK_ADDR_W-1:0] i_st_addr,
    output logic [BANK_DATA_W-1:0] o_st_rdata,
    input  logic                   i_out_en,
    input  logic                   i_out_we,
    input  logic [     CHAN_W-1:0] i_out_chan,
    input  logic [BANK_ADDR_W-1:0] i_out_addr,
    output logic [BANK_DATA_W-1:0] o_out_rdata,
    input  logic                   i_exp_en,
    input  logic                   i_exp_we,
    input  logic [BANK_ADDR_W-1:0] i_exp_addr,
    output logic [BANK_DATA_W-1:0] o_exp_rdata,
    input  logic                   i_clr_en,
    input  logic [BANK_ADDR_W-1:0] i_clr_addr
);

  localparam int EXP_BANK = NUM_CHANNELS;

  // Request registers at every bank
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] sel_r;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] acc_en_r;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] acc_we_r;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] acc_addr_r;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0][BANK_DATA_W-1:0] acc_wdata_r;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] chain_en_r;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] chain_we_r;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] chain_addr_r;

  // Reads in flight, one flag per bank and port
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] acc_rd_r;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] st_rd_r;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] out_rd_r;
  logic [NUM_SETS-1:0] exp_rd_r;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] acc_rd_q;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] st_rd_q;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] out_rd_q;
  logic [NUM_SETS-1:0] exp_rd_q;

  // RAM ports
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] ram_en;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0] ram_we;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] ram_addr;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0][BANK_DATA_W-1:0] ram_wdata;
  logic [NUM_SETS-1:0][NUM_BANKS-1:0][BANK_DATA_W-1:0] ram_rd_data;

  // Read data
  logic [NUM_BANKS-1:0] acc_rd_any;
  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] acc_data;
  logic [BANK_DATA_W-1:0] st_data;
  logic [BANK_DATA_W-1:0] out_data;
  logic [BANK_DATA_W-1:0] exp_data;
  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] acc_rdata_r;
  logic [BANK_DATA_W-1:0] st_rdata_r;
  logic [BANK_DATA_W-1:0] out_rdata_r;
  logic [BANK_DATA_W-1:0] exp_rdata_r;

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic acc_hit;
      logic chain_hit;
      logic st_hit;
      logic out_hit;
      logic exp_hit;
      logic clr_hit;
      logic chain_we;
      logic [BANK_ADDR_W-1:0] chain_addr;

      // Decode the requests that name this bank
      assign acc_hit   = i_acc_en[bank] && (i_acc_all || (i_acc_set == SET_W'(set)));
      assign chain_hit = i_chain_set == SET_W'(set);
      assign clr_hit   = chain_hit && i_clr_en;

      if (bank == EXP_BANK) begin : g_exp
        assign st_hit  = 1'b0;
        assign out_hit = 1'b0;
        assign exp_hit = chain_hit && i_exp_en;
      end else begin : g_chan
        assign st_hit  = chain_hit && i_st_en && (i_st_chan == CHAN_W'(bank));
        assign out_hit = chain_hit && i_out_en && (i_out_chan == CHAN_W'(bank));
        assign exp_hit = 1'b0;
      end

      // Pick the chain request, every chain write is a write of zero
      always_comb begin
        if (out_hit) begin
          chain_we   = i_out_we;
          chain_addr = i_out_addr;
        end else if (st_hit) begin
          chain_we   = 1'b0;
          chain_addr = i_st_addr;
        end else if (exp_hit) begin
          chain_we   = i_exp_we;
          chain_addr = i_exp_addr;
        end else begin
          chain_we   = 1'b1;
          chain_addr = i_clr_addr;
        end
      end

      // Register the select and both requests at the bank
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          sel_r[set][bank]      <= 1'b0;
          acc_en_r[set][bank]   <= 1'b0;
          acc_we_r[set][bank]   <= 1'b0;
          chain_en_r[set][bank] <= 1'b0;
          chain_we_r[set][bank] <= 1'b0;
          acc_rd_r[set][bank]   <= 1'b0;
          acc_rd_q[set][bank]   <= 1'b0;
        end else begin
          sel_r[set][bank]      <= i_set_owner[set];
          acc_en_r[set][bank]   <= acc_hit;
          acc_we_r[set][bank]   <= acc_hit && i_acc_we[bank];
          chain_en_r[set][bank] <= st_hit || out_hit || exp_hit || clr_hit;
          chain_we_r[set][bank] <= chain_we && (st_hit || out_hit || exp_hit || clr_hit);
          acc_rd_r[set][bank]   <= acc_hit && !i_acc_we[bank];
          acc_rd_q[set][bank]   <= acc_rd_r[set][bank] && !sel_r[set][bank];
        end
      end

      always_ff @(posedge i_clk) begin
        acc_addr_r[set][bank]   <= i_acc_addr[bank];
        acc_wdata_r[set][bank]  <= i_acc_wdata[bank];
        chain_addr_r[set][bank] <= chain_addr;
      end

      // Chain read flags of this bank
      if (bank == EXP_BANK) begin : g_exp_rd
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            exp_rd_r[set] <= 1'b0;
            exp_rd_q[set] <= 1'b0;
          end else begin
            exp_rd_r[set] <= exp_hit && !i_exp_we;
            exp_rd_q[set] <= exp_rd_r[set] && sel_r[set][bank];
          end
        end
      end else begin : g_chan_rd
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            st_rd_r[set][bank]  <= 1'b0;
            out_rd_r[set][bank] <= 1'b0;
            st_rd_q[set][bank]  <= 1'b0;
            out_rd_q[set][bank] <= 1'b0;
          end else begin
            st_rd_r[set][bank]  <= st_hit;
            out_rd_r[set][bank] <= out_hit && !i_out_we;
            st_rd_q[set][bank]  <= st_rd_r[set][bank] && sel_r[set][bank];
            out_rd_q[set][bank] <= out_rd_r[set][bank] && sel_r[set][bank];
          end
        end
      end

      // Steer the RAM by the select of this bank alone
      assign ram_en[set][bank] = sel_r[set][bank] ? chain_en_r[set][bank] : acc_en_r[set][bank];
      assign ram_we[set][bank] = sel_r[set][bank] ? chain_we_r[set][bank] : acc_we_r[set][bank];
      assign ram_addr[set][bank] = sel_r[set][bank] ? chain_addr_r[set][bank]
          : acc_addr_r[set][bank];
      assign ram_wdata[set][bank] = sel_r[set][bank] ? '0 : acc_wdata_r[set][bank];

      blr_ram_1p #(
          .WIDTH(BANK_DATA_W),
          .DEPTH(BANK_WORDS)
      ) u_ram (
          .i_clk    (i_clk),
          .i_en     (ram_en[set][bank]),
          .i_we     (ram_we[set][bank]),
          .i_addr   (ram_addr[set][bank]),
          .i_wdata  (ram_wdata[set][bank]),
          .o_rd_data(ram_rd_data[set][bank])
      );
    end
  end

  // Gather read data by the flags of each bank
  // A bank that was not read contributes zero, which also masks the unknown output of an idle
  // macro.
  always_comb begin
    acc_rd_any = '0;
    acc_data = '0;
    st_data = '0;
    out_data = '0;
    exp_data = '0;
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        acc_rd_any[bank] |= acc_rd_q[set][bank];
        acc_data[bank] |= {BANK_DATA_W{acc_rd_q[set][bank]}} & ram_rd_data[set][bank];
      end
      for (int bank = 0; bank < NUM_CHANNELS; bank++) begin
        st_data |= {BANK_DATA_W{st_rd_q[set][bank]}} & ram_rd_data[set][bank];
        out_data |= {BANK_DATA_W{out_rd_q[set][bank]}} & ram_rd_data[set][bank];
      end
      exp_data |= {BANK_DATA_W{exp_rd_q[set]}} & ram_rd_data[set][EXP_BANK];
    end
  end

  // Register the read data
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (acc_rd_any[bank]) begin
        acc_rdata_r[bank] <= acc_data[bank];
      end
    end
    if (|st_rd_q) begin
      st_rdata_r <= st_data;
    end
    if (|out_rd_q) begin
      out_rdata_r <= out_data;
    end
    if (|exp_rd_q) begin
      exp_rdata_r <= exp_data;
    end
  end

  assign o_acc_rdata = acc_rdata_r;
  assign o_st_rdata  = st_rdata_r;
  assign o_out_rdata = out_rdata_r;
  assign o_exp_rdata = exp_rdata_r;

`ifndef SYNTHESIS
  // Assertions
  logic chain_req;
  logic past_rst_n_r;

  assign chain_req = i_st_en || i_out_en || i_exp_en || i_clr_en;

  // Skip the first cycle after a reset in the properties that look one cycle back, because $past
  // there still reads the cycle before the reset. The disable condition sees current values, in
  // which the register already holds this cycle's reset, so it is read through $sampled.
  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
  end

  a_acc_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((|i_acc_en) && !i_acc_all) |-> !i_set_owner[i_acc_set])
  else $error("accumulator addressed set %0d that the chain owns", i_acc_set);

  a_acc_all_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((|i_acc_en) && i_acc_all) |-> (i_set_owner == '0))
  else $error("accumulator addressed both sets while the chain owns one");

  a_acc_all_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_all |-> ((i_acc_en & ~i_acc_we) == '0))
  else $error("accumulator read both sets at once");

  a_chain_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_req |-> i_set_owner[i_chain_set])
  else $error("chain addressed set %0d that it does not own", i_chain_set);

  a_st_out_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_st_en && i_out_en) |-> (i_st_chan != i_out_chan))
  else $error("statistics and output ports both addressed channel %0d", i_st_chan);

  a_st_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_st_en |-> (32'(i_st_chan) < NUM_CHANNELS))
  else $error("statistics port addressed channel %0d", i_st_chan);

  a_out_chan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_en |-> (32'(i_out_chan) < NUM_CHANNELS))
  else $error("output port addressed channel %0d", i_out_chan);

  a_clr_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clr_en |-> !(i_st_en || i_out_en || i_exp_en))
  else $error("clear port shared a cycle with another chain port");

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set_assert
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_assert
      // Only the owner of the set reaches the RAM
      a_acc_side :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          acc_en_r[set][bank] |-> !sel_r[set][bank])
      else $error("set %0d bank %0d: accumulator request while the chain owns it", set, bank);

      a_chain_side :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          chain_en_r[set][bank] |-> sel_r[set][bank])
      else $error("set %0d bank %0d: chain request while the accumulator owns it", set, bank);

      // The RAM sees the accumulator only on a set that the chain did not own, and the chain only on
      // the set that it owned
      // Verible splits system calls inside properties, so these keep their own layout.
      // verilog_format: off
      a_ram_acc :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
          (ram_en[set][bank] && !sel_r[set][bank])
          |-> $past(g_set[set].g_bank[bank].acc_hit && !i_set_owner[set]))
      else $error("set %0d bank %0d: accumulator reached a set that the chain owned", set, bank);

      a_ram_chain :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
          (ram_en[set][bank] && sel_r[set][bank])
          |-> $past(i_set_owner[set] && (i_chain_set == SET_W'(set))))
      else $error("set %0d bank %0d: chain reached a set that it did not own", set, bank);
      // verilog_format: on

      // The select follows the owner once it has settled
      a_sel_chain :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_set_owner[set] ##1 i_set_owner[set] |-> sel_r[set][bank])
      else $error("set %0d bank %0d: select missed the chain as owner", set, bank);

      a_sel_acc :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !i_set_owner[set] ##1 !i_set_owner[set] |-> !sel_r[set][bank])
      else $error("set %0d bank %0d: select missed the accumulator as owner", set, bank);
    end
  end
`endif

endmodule
