// Chirp bank sets and port selects

module blr_chirp_banks
  import blr_chirp_pkg::*;
#(
    parameter  int NUM_CHANNELS = MAX_CHANNELS,
    parameter  int N_MAX        = 4096,
    localparam int ADDR_W       = $clog2(N_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Chain ownership of each set
    input logic [NUM_SETS-1:0] i_chain_owns,

    // Accumulator ports, one per channel
    input  logic [NUM_CHANNELS-1:0]             i_bank_en,
    input  logic [NUM_CHANNELS-1:0]             i_bank_we,
    input  logic [NUM_CHANNELS-1:0][ SET_W-1:0] i_bank_set,
    input  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] i_bank_addr,
    input  logic [NUM_CHANNELS-1:0][WORD_W-1:0] i_bank_wdata,
    output logic [NUM_CHANNELS-1:0][WORD_W-1:0] o_bank_rdata,

    // FFT read port
    input  logic              i_fft_en,
    input  logic [ SET_W-1:0] i_fft_set,
    input  logic [CHAN_W-1:0] i_fft_channel,
    input  logic [ADDR_W-1:0] i_fft_addr,
    output logic [WORD_W-1:0] o_fft_rdata
);

  // RAM ports
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] ram_en;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] ram_we;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0][ADDR_W-1:0] ram_addr;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0][WORD_W-1:0] ram_rd_data;

  // Reads in flight and registered read data
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] acc_rd_r;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] fft_rd_r;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] acc_rd_q;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0] fft_rd_q;
  logic [NUM_SETS-1:0][NUM_CHANNELS-1:0][WORD_W-1:0] rd_data_r;

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_bank
      logic acc_hit;
      logic fft_hit;

      // Give the RAM to the owner of its set
      assign acc_hit = i_bank_en[channel] && (i_bank_set[channel] == SET_W'(set))
          && !i_chain_owns[set];
      assign fft_hit = i_fft_en && (i_fft_set == SET_W'(set))
          && (i_fft_channel == CHAN_W'(channel)) && i_chain_owns[set];

      assign ram_en[set][channel] = acc_hit || fft_hit;
      assign ram_we[set][channel] = acc_hit && i_bank_we[channel];
      assign ram_addr[set][channel] = i_chain_owns[set] ? i_fft_addr : i_bank_addr[channel];

      blr_ram_1p #(
          .WIDTH(WORD_W),
          .DEPTH(N_MAX)
      ) u_ram (
          .i_clk    (i_clk),
          .i_en     (ram_en[set][channel]),
          .i_we     (ram_we[set][channel]),
          .i_addr   (ram_addr[set][channel]),
          .i_wdata  (i_bank_wdata[channel]),
          .o_rd_data(ram_rd_data[set][channel])
      );

      // Track reads in flight
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          acc_rd_r[set][channel] <= 1'b0;
          fft_rd_r[set][channel] <= 1'b0;
          acc_rd_q[set][channel] <= 1'b0;
          fft_rd_q[set][channel] <= 1'b0;
        end else begin
          acc_rd_r[set][channel] <= acc_hit && !i_bank_we[channel];
          fft_rd_r[set][channel] <= fft_hit;
          acc_rd_q[set][channel] <= acc_rd_r[set][channel];
          fft_rd_q[set][channel] <= fft_rd_r[set][channel];
        end
      end

      // Register the RAM output in the cycle after the read, the only cycle in which a macro
      // holds it
      always_ff @(posedge i_clk) begin
        if (acc_rd_r[set][channel] || fft_rd_r[set][channel]) begin
          rd_data_r[set][channel] <= ram_rd_data[set][channel];
        end
      end
    end
  end

  // Select the read data by the flags, so that a bank not read gives zero
  always_comb begin
    o_bank_rdata = '0;
    o_fft_rdata  = '0;
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        o_bank_rdata[channel] |= {WORD_W{acc_rd_q[set][channel]}} & rd_data_r[set][channel];
        o_fft_rdata |= {WORD_W{fft_rd_q[set][channel]}} & rd_data_r[set][channel];
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_port_assert
    a_acc_owns :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_bank_en[channel] |-> !i_chain_owns[i_bank_set[channel]])
    else
      $error(
          "channel %0d: accumulator addressed set %0d, which the chain owns",
          channel,
          i_bank_set[channel]
      );
  end

  a_fft_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fft_en |-> i_chain_owns[i_fft_set])
  else $error("FFT addressed set %0d, which the chain does not own", i_fft_set);

  a_fft_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fft_en |-> (32'(i_fft_channel) < NUM_CHANNELS))
  else $error("FFT addressed channel %0d", i_fft_channel);

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fft_rd_q))
  else $error("FFT read data from two banks at once");
`endif

endmodule
