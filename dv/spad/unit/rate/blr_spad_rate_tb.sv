// Rate unit testbench wrapper

module blr_spad_rate_tb
  import blr_spad_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Record widths and size, for the test to check its own layout
    output logic [15:0] frame_bits,
    output logic [15:0] stats_bits,
    output logic [15:0] bin_bits,
    output logic [15:0] beat_bits,
    output logic [15:0] cfg_bits,
    output logic [ 4:0] num_channels,

    // Frame handoff
    input logic handoff_valid,
    input logic [$bits(spad_frame_t)-1:0] handoff_frame,
    output logic handoff_ready,

    // Ring claim and release
    output logic claim,
    output logic [$bits(spad_frame_t)-1:0] claim_frame,
    input logic claim_ready,
    input logic claim_drop,
    output logic release_set,
    output logic [SET_W-1:0] release_idx,

    // Detector side
    output logic [$bits(spad_cfg_t)-1:0] chain_cfg,
    output logic stats_valid,
    output logic [$bits(spad_stats_t)-1:0] stats,
    input logic stats_ready,
    input logic pass_ready,
    output logic bin_valid,
    output logic [$bits(spad_bin_t)-1:0] bin,

    // DMA side
    output logic raw_valid,
    output logic [$bits(spad_beat_t)-1:0] raw,
    input logic raw_ready,
    output logic rate_valid,
    output logic [$bits(spad_beat_t)-1:0] rate,
    input logic rate_ready,
    output logic idle,

    // Bank loading from rate_set<S>.hex and the count of words left non-zero in a set
    output logic bank_busy,
    input logic load_en,
    input logic [SET_W-1:0] load_set,
    input logic check_en,
    input logic [SET_W-1:0] check_set,
    output logic [31:0] nonzero_words,

    // Clear requests seen, for the test to count
    output logic [31:0] clear_count
);

  localparam int NUM_BANKS = NUM_CHANNELS + 1;
  localparam int SET_WORDS = NUM_BANKS * BANK_WORDS;
  localparam int MEM_WORDS = NUM_SETS * SET_WORDS;

  // Chain side of the banks
  logic [SET_W-1:0] chain_set;
  logic st_en;
  logic [CHAN_W-1:0] st_chan;
  logic [BANK_ADDR_W-1:0] st_addr;
  logic [BANK_DATA_W-1:0] st_rdata;
  logic out_en;
  logic out_we;
  logic [CHAN_W-1:0] out_chan;
  logic [BANK_ADDR_W-1:0] out_addr;
  logic [BANK_DATA_W-1:0] out_rdata;
  logic exp_en;
  logic exp_we;
  logic [BANK_ADDR_W-1:0] exp_addr;
  logic [BANK_DATA_W-1:0] exp_rdata;
  logic clr_en;
  logic [BANK_ADDR_W-1:0] clr_addr;

  // Sets that the chain owns, from the handoff to the cycle after the release
  logic [NUM_SETS-1:0] owned_r;

  spad_frame_t handoff_frame_s;
  spad_cfg_t chain_cfg_s;
  spad_frame_t claim_frame_s;
  spad_stats_t stats_s;
  spad_bin_t bin_s;
  spad_beat_t raw_s;
  spad_beat_t rate_s;

  assign frame_bits = 16'($bits(spad_frame_t));
  assign stats_bits = 16'($bits(spad_stats_t));
  assign bin_bits = 16'($bits(spad_bin_t));
  assign beat_bits = 16'($bits(spad_beat_t));
  assign cfg_bits = 16'($bits(spad_cfg_t));
  assign num_channels = 5'(NUM_CHANNELS);

  blr_spad_rate #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rate (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_handoff_valid(handoff_valid),
      .i_handoff_frame(handoff_frame_s),
      .o_handoff_ready(handoff_ready),
      .o_claim(claim),
      .o_claim_frame(claim_frame_s),
      .i_claim_ready(claim_ready),
      .i_claim_drop(claim_drop),
      .o_release(release_set),
      .o_release_idx(release_idx),
      .o_chain_set(chain_set),
      .o_st_en(st_en),
      .o_st_chan(st_chan),
      .o_st_addr(st_addr),
      .i_st_rdata(st_rdata),
      .o_out_en(out_en),
      .o_out_we(out_we),
      .o_out_chan(out_chan),
      .o_out_addr(out_addr),
      .i_out_rdata(out_rdata),
      .o_exp_en(exp_en),
      .o_exp_we(exp_we),
      .o_exp_addr(exp_addr),
      .i_exp_rdata(exp_rdata),
      .o_clr_en(clr_en),
      .o_clr_addr(clr_addr),
      .o_chain_cfg(chain_cfg_s),
      .o_stats_valid(stats_valid),
      .o_stats(stats_s),
      .i_stats_ready(stats_ready),
      .i_pass_ready(pass_ready),
      .o_bin_valid(bin_valid),
      .o_bin(bin_s),
      .o_raw_valid(raw_valid),
      .o_raw(raw_s),
      .i_raw_ready(raw_ready),
      .o_rate_valid(rate_valid),
      .o_rate(rate_s),
      .i_rate_ready(rate_ready),
      .o_idle(idle)
  );

  assign handoff_frame_s = handoff_frame;
  assign claim_frame = claim_frame_s;
  assign chain_cfg = chain_cfg_s;
  assign stats = stats_s;
  assign bin = bin_s;
  assign raw = raw_s;
  assign rate = rate_s;

`ifdef BLR_SPAD_RATE_REAL_BANKS
  // ---------------------------------------------------------------------------
  // The bank sets of the design, loaded and checked through the accumulator port

  logic [NUM_BANKS-1:0] acc_en;
  logic [NUM_BANKS-1:0] acc_we;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] acc_addr;
  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] acc_wdata;
  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] acc_rdata;
  logic [BANK_DATA_W-1:0] stage[SET_WORDS];
  logic loading_r;
  logic checking_r;
  logic [SET_W-1:0] acc_set_r;
  logic [BANK_ADDR_W-1:0] acc_word_r;
  logic [BANK_RD_LAT-1:0] check_rd_r;
  logic [31:0] nonzero_r;

  blr_spad_banks #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_banks (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_set_owner(owned_r),
      .i_acc_set(acc_set_r),
      .i_acc_all(1'b0),
      .i_acc_en(acc_en),
      .i_acc_we(acc_we),
      .i_acc_addr(acc_addr),
      .i_acc_wdata(acc_wdata),
      .o_acc_rdata(acc_rdata),
      .i_chain_set(chain_set),
      .i_st_en(st_en),
      .i_st_chan(st_chan),
      .i_st_addr(st_addr),
      .o_st_rdata(st_rdata),
      .i_out_en(out_en),
      .i_out_we(out_we),
      .i_out_chan(out_chan),
      .i_out_addr(out_addr),
      .o_out_rdata(out_rdata),
      .i_exp_en(exp_en),
      .i_exp_we(exp_we),
      .i_exp_addr(exp_addr),
      .o_exp_rdata(exp_rdata),
      .i_clr_en(clr_en),
      .i_clr_addr(clr_addr)
  );

  // Write every word of every bank of the set, one word of each bank per cycle
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      acc_en[bank] = loading_r || checking_r;
      acc_we[bank] = loading_r;
      acc_addr[bank] = acc_word_r;
      acc_wdata[bank] = loading_r ? stage[bank*BANK_WORDS+int'(acc_word_r)] : '0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_r  <= 1'b0;
      checking_r <= 1'b0;
      check_rd_r <= '0;
    end else begin
      check_rd_r <= {check_rd_r[BANK_RD_LAT-2:0], checking_r};
      if (load_en) begin
        if (load_set == 1'b0) begin
          $readmemh("rate_set0.hex", stage);
        end else begin
          $readmemh("rate_set1.hex", stage);
        end
        loading_r  <= 1'b1;
        acc_set_r  <= load_set;
        acc_word_r <= '0;
      end else if (check_en) begin
        checking_r <= 1'b1;
        acc_set_r  <= check_set;
        acc_word_r <= '0;
        nonzero_r  <= '0;
      end else if (loading_r || checking_r) begin
        acc_word_r <= acc_word_r + 1'b1;
        if (acc_word_r == BANK_ADDR_W'(BANK_WORDS - 1)) begin
          loading_r  <= 1'b0;
          checking_r <= 1'b0;
        end
      end

      // Count the words read back that are not zero
      if (check_rd_r[BANK_RD_LAT-1]) begin
        automatic int count = 0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (acc_rdata[bank] !== '0) begin
            count++;
          end
        end
        nonzero_r <= nonzero_r + 32'(count);
      end
    end
  end

  assign bank_busy = loading_r || checking_r || (|check_rd_r);
  assign nonzero_words = nonzero_r;

`else
  // ---------------------------------------------------------------------------
  // Bank model: both sets, channel banks then the exposure bank, 2,048 words each

  logic [BANK_DATA_W-1:0] mem[MEM_WORDS];

  function automatic int word_of(input logic [SET_W-1:0] set, input int bank,
                                 input logic [BANK_ADDR_W-1:0] addr);
    return (int'(set) * NUM_BANKS + bank) * BANK_WORDS + int'(addr);
  endfunction

  // Request stage of every port
  logic st_en_r;
  logic out_en_r;
  logic out_we_r;
  logic exp_en_r;
  logic exp_we_r;
  logic clr_en_r;
  int st_word_r;
  int out_word_r;
  int exp_word_r;
  logic [SET_W-1:0] clr_set_r;
  logic [BANK_ADDR_W-1:0] clr_addr_r;

  // Array stage and output stage, three cycles from request to read data
  logic [BANK_DATA_W-1:0] st_data_r;
  logic [BANK_DATA_W-1:0] out_data_r;
  logic [BANK_DATA_W-1:0] exp_data_r;
  logic [BANK_DATA_W-1:0] st_rdata_r;
  logic [BANK_DATA_W-1:0] out_rdata_r;
  logic [BANK_DATA_W-1:0] exp_rdata_r;

  always_ff @(posedge clk) begin
    st_en_r <= st_en;
    out_en_r <= out_en;
    out_we_r <= out_we;
    exp_en_r <= exp_en;
    exp_we_r <= exp_we;
    clr_en_r <= clr_en;
    st_word_r <= word_of(chain_set, int'(st_chan), st_addr);
    out_word_r <= word_of(chain_set, int'(out_chan), out_addr);
    exp_word_r <= word_of(chain_set, NUM_CHANNELS, exp_addr);
    clr_set_r <= chain_set;
    clr_addr_r <= clr_addr;
  end

  always @(posedge clk) begin
    if (st_en_r) begin
      st_data_r <= mem[st_word_r];
    end else begin
      st_data_r <= 'x;
    end
    if (out_en_r && !out_we_r) begin
      out_data_r <= mem[out_word_r];
    end else begin
      out_data_r <= 'x;
    end
    if (exp_en_r && !exp_we_r) begin
      exp_data_r <= mem[exp_word_r];
    end else begin
      exp_data_r <= 'x;
    end
    if (out_en_r && out_we_r) begin
      mem[out_word_r] <= '0;
    end
    if (exp_en_r && exp_we_r) begin
      mem[exp_word_r] <= '0;
    end
    if (clr_en_r) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        mem[word_of(clr_set_r, bank, clr_addr_r)] <= '0;
      end
    end
    if (load_en) begin
      if (load_set == 1'b0) begin
        $readmemh("rate_set0.hex", mem, 0, SET_WORDS - 1);
      end else begin
        $readmemh("rate_set1.hex", mem, SET_WORDS, 2 * SET_WORDS - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    st_rdata_r  <= st_data_r;
    out_rdata_r <= out_data_r;
    exp_rdata_r <= exp_data_r;
  end

  assign st_rdata  = st_rdata_r;
  assign out_rdata = out_rdata_r;
  assign exp_rdata = exp_rdata_r;

  // Count the words of a set that are not zero
  always @(posedge clk) begin
    if (check_en) begin
      automatic int count = 0;
      for (int word = 0; word < SET_WORDS; word++) begin
        if (mem[int'(check_set)*SET_WORDS+word] !== '0) begin
          count++;
        end
      end
      nonzero_words <= 32'(count);
    end
  end

  assign bank_busy = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Set ownership and bank request checks

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_r <= '0;
      clear_count <= '0;
    end else begin
      if (handoff_valid && handoff_ready) begin
        owned_r[handoff_frame_s.set] <= 1'b1;
      end
      if (release_set) begin
        owned_r[release_idx] <= 1'b0;
      end
      clear_count <= clear_count + 32'(clr_en);
    end
  end

  a_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (st_en || out_en || exp_en || clr_en) |-> owned_r[chain_set]);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) release_set |-> owned_r[release_idx]);

  a_channel_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!st_en || 32'(st_chan) < NUM_CHANNELS) && (!out_en || 32'(out_chan) < NUM_CHANNELS));

`ifndef SYNTHESIS
  // A clear pass walks the words in order from 0
  logic clr_seen_r;
  logic [BANK_ADDR_W-1:0] clr_seen_addr_r;
  logic past_rst_n_r;

  always_ff @(posedge clk) begin
    clr_seen_r <= clr_en;
    clr_seen_addr_r <= clr_addr;
  end

  // Skip the first cycle after a reset, in which the clear seen still comes from before the reset.
  // The disable condition sees current values, in which the register already holds this cycle's
  // reset, so it is read through $sampled.
  always_ff @(posedge clk) begin
    past_rst_n_r <= rst_n;
  end

  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  a_clear_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(past_rst_n_r))
    clr_en |-> (clr_addr == (clr_seen_r ? clr_seen_addr_r + 1'b1 : '0)));
  // verilog_format: on

  a_no_load_of_owned :
  assert property (@(posedge clk) disable iff (!rst_n) load_en |-> !owned_r[load_set]);
`endif

endmodule
