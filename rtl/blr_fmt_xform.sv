// Walsh-Hadamard transform engine

module blr_fmt_xform
  import blr_pkg::*;
#(
    parameter  int M_MAX      = M_LIMIT,
    localparam int RAM_ADDR_W = M_MAX - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input  logic           i_start,
    input  logic [M_W-1:0] i_m,
    output logic           o_busy,
    output logic           o_beam_done,

    // Transform port of the banks
    output logic                              o_xf_active,
    output logic [BEAM_W-1:0]                 o_xf_beam,
    output logic [ LANES-1:0]                 o_xf_rd_en,
    output logic [ LANES-1:0][RAM_ADDR_W-1:0] o_xf_rd_addr,
    input  logic [ LANES-1:0][      XF_W-1:0] i_xf_rd_data,
    output logic [ LANES-1:0]                 o_xf_wr_en,
    output logic [ LANES-1:0][RAM_ADDR_W-1:0] o_xf_wr_addr,
    output logic [ LANES-1:0][      XF_W-1:0] o_xf_wr_data
);

  localparam int GROUP_W = M_MAX - LANE_W;
  localparam int PASS_W = M_W;
  localparam int HALF_LANES = LANES / 2;
  localparam int GROUP_SHIFT = 2;
  localparam int LOW_W = XF_W / 2;
  localparam int HIGH_W = XF_W - LOW_W;

  // Read enable to write takes the bank latency and the operand, low-half and write registers
  localparam int XF_LAT = BANK_RD_LAT + 3;
  localparam int DRAIN_W = $clog2(XF_LAT);

  typedef enum logic [1:0] {
    XF_IDLE,
    XF_ISSUE,
    XF_DRAIN
  } xf_state_e;

  typedef enum logic [1:0] {
    BFLY_BIT0,
    BFLY_BIT1,
    BFLY_HIGH
  } bfly_mode_e;

  // Sequencer
  xf_state_e state_r;
  xf_state_e state_nxt;
  logic [BEAM_W-1:0] beam_r;
  logic [BEAM_W-1:0] beam_nxt;
  logic [PASS_W-1:0] pass_r;
  logic [PASS_W-1:0] pass_nxt;
  logic [GROUP_W-1:0] group_r;
  logic [GROUP_W-1:0] group_nxt;
  logic [DRAIN_W-1:0] drain_r;
  logic [DRAIN_W-1:0] drain_nxt;
  logic [PASS_W-1:0] pass_last_r;
  logic [GROUP_W-1:0] group_last_r;
  logic issue;
  logic group_end;
  logic pass_end;

  // Group addressing
  logic [STATE_W-1:0] pair_bit;
  logic [STATE_W-1:0] low_mask;
  logic [STATE_W-1:0] group_spread;
  logic [STATE_W-1:0] group_base;
  logic base_parity;
  logic [STATE_W-1:0] lo_word;
  logic [STATE_W-1:0] hi_word;
  bfly_mode_e issue_mode;

  // Read stage
  logic rd_valid_r;
  logic [BEAM_W-1:0] rd_beam_r;
  logic [RAM_ADDR_W-1:0] rd_lo_addr_r;
  logic [RAM_ADDR_W-1:0] rd_hi_addr_r;
  bfly_mode_e rd_mode_r;
  logic rd_parity_r;
  logic rd_zero_r;
  logic rd_skip_r;
  logic rd_last_r;
  logic [STATE_W-1:0] rd_base_r;
  logic [STATE_W-1:0] rd_pair_bit_r;

  // Bank latency stages, index BANK_RD_LAT-1 meets the read data
  logic [BANK_RD_LAT-1:0] pipe_valid_r;
  logic [BANK_RD_LAT-1:0][RAM_ADDR_W-1:0] pipe_lo_addr_r;
  logic [BANK_RD_LAT-1:0][RAM_ADDR_W-1:0] pipe_hi_addr_r;
  bfly_mode_e [BANK_RD_LAT-1:0] pipe_mode_r;
  logic [BANK_RD_LAT-1:0] pipe_parity_r;
  logic [BANK_RD_LAT-1:0] pipe_zero_r;
  logic [BANK_RD_LAT-1:0] pipe_skip_r;
  logic [BANK_RD_LAT-1:0] pipe_last_r;

  // Operand selection
  logic bf_valid;
  bfly_mode_e bf_mode;
  logic bf_parity;
  logic bf_zero;
  logic bf_skip;
  logic [LANES-1:0][XF_W-1:0] bf_in;
  logic [LANES-1:0][XF_W-1:0] bf_partner;
  logic [LANES-1:0] bf_upper;
  logic [LANES-1:0] bf_store;

  // Operand stage
  logic op_valid_r;
  logic op_last_r;
  logic [LANES-1:0] op_store_r;
  logic [RAM_ADDR_W-1:0] op_lo_addr_r;
  logic [RAM_ADDR_W-1:0] op_hi_addr_r;
  logic [LANES-1:0][XF_W-1:0] op_own_r;
  logic [LANES-1:0][XF_W-1:0] op_partner_r;
  logic [LANES-1:0] op_upper_r;
  logic [LANES-1:0][XF_W-1:0] op_addend;
  logic [LANES-1:0][LOW_W:0] op_low_sum;

  // Low-half stage
  logic low_valid_r;
  logic low_last_r;
  logic [LANES-1:0] low_store_r;
  logic [RAM_ADDR_W-1:0] low_lo_addr_r;
  logic [RAM_ADDR_W-1:0] low_hi_addr_r;
  logic [LANES-1:0][LOW_W-1:0] low_sum_r;
  logic [LANES-1:0] low_carry_r;
  logic [LANES-1:0][HIGH_W-1:0] low_partner_r;
  logic [LANES-1:0][HIGH_W-1:0] low_addend_r;
  logic [LANES-1:0][HIGH_W:0] high_sum;

  // Write stage
  logic wr_valid_r;
  logic wr_last_r;
  logic [LANES-1:0] wr_en_r;
  logic [RAM_ADDR_W-1:0] wr_lo_addr_r;
  logic [RAM_ADDR_W-1:0] wr_hi_addr_r;
  logic [LANES-1:0][XF_W-1:0] wr_data_r;

  // Step through beams, passes and groups
  // Every pass visits its groups in address order. A pass then reads each word at least 2^(m-4)
  // cycles after the previous pass read it (8 at m = 7), later than its write XF_LAT cycles after
  // that read, so passes follow each other without a stall.
  assign issue = (state_r == XF_ISSUE);
  assign group_end = (group_r == group_last_r);
  assign pass_end = (pass_r == pass_last_r);

  always_comb begin
    state_nxt = state_r;
    beam_nxt  = beam_r;
    pass_nxt  = pass_r;
    group_nxt = group_r;
    drain_nxt = drain_r;
    case (state_r)
      XF_IDLE: begin
        if (i_start) begin
          state_nxt = XF_ISSUE;
          beam_nxt  = '0;
          pass_nxt  = '0;
          group_nxt = '0;
        end
      end
      XF_ISSUE: begin
        group_nxt = group_r + 1'b1;
        if (group_end) begin
          group_nxt = '0;
          pass_nxt  = pass_r + 1'b1;
          if (pass_end) begin
            pass_nxt  = '0;
            state_nxt = XF_DRAIN;
            drain_nxt = DRAIN_W'(XF_LAT - 1);
          end
        end
      end
      XF_DRAIN: begin
        // Hold the next beam until the last write is out, because one beam select serves both ports
        drain_nxt = drain_r - 1'b1;
        if (drain_r == '0) begin
          if (beam_r == BEAM_W'(NUM_BEAMS - 1)) begin
            state_nxt = XF_IDLE;
          end else begin
            state_nxt = XF_ISSUE;
            beam_nxt  = beam_r + 1'b1;
          end
        end
      end
      default: state_nxt = XF_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= XF_IDLE;
      beam_r <= '0;
      pass_r <= '0;
      group_r <= '0;
      drain_r <= '0;
      pass_last_r <= '0;
      group_last_r <= '0;
    end else begin
      state_r <= state_nxt;
      beam_r  <= beam_nxt;
      pass_r  <= pass_nxt;
      group_r <= group_nxt;
      drain_r <= drain_nxt;
      if (i_start) begin
        pass_last_r  <= i_m - 1'b1;
        group_last_r <= GROUP_W'((STATE_W'(1) << (i_m - M_W'(LANE_W))) - 1'b1);
      end
    end
  end

  // Place the group counter around bits {0, 1, p}
  always_comb begin
    pair_bit = (pass_r < PASS_W'(GROUP_SHIFT)) ? STATE_W'(1) << GROUP_SHIFT : STATE_W'(1) << pass_r;
    low_mask = pair_bit - 1'b1;
    group_spread = STATE_W'({group_r, GROUP_SHIFT'(0)});
    group_base = (group_spread & low_mask) | ((group_spread & ~low_mask) << 1);
    base_parity = ^group_base[STATE_W-1:GROUP_SHIFT];

    // Lanes 0 to 3 hold the half whose bit p equals the parity of the base
    lo_word = group_base | (base_parity ? pair_bit : '0);
    hi_word = group_base | (base_parity ? '0 : pair_bit);
    if (pass_r == '0) begin
      issue_mode = BFLY_BIT0;
    end else if (pass_r == PASS_W'(1)) begin
      issue_mode = BFLY_BIT1;
    end else begin
      issue_mode = BFLY_HIGH;
    end
  end

  // Issue reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_beam_r  <= '0;
    end else begin
      rd_valid_r <= issue;
      if (issue) begin
        rd_beam_r <= beam_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_lo_addr_r <= RAM_ADDR_W'(lane_addr(lo_word));
      rd_hi_addr_r <= RAM_ADDR_W'(lane_addr(hi_word));
      rd_mode_r <= issue_mode;
      rd_parity_r <= base_parity;
      rd_zero_r <= (pass_r == '0) && (group_r == '0);
      rd_skip_r <= pass_end && (group_r == '0);
      rd_last_r <= pass_end && group_end;
      rd_base_r <= group_base;
      rd_pair_bit_r <= pair_bit;
    end
  end

  // Word 0 of the first pass is not read and counts as zero
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_xf_rd_en[lane]   = rd_valid_r && !((lane == 0) && rd_zero_r);
      o_xf_rd_addr[lane] = (lane < HALF_LANES) ? rd_lo_addr_r : rd_hi_addr_r;
    end
  end

  assign o_xf_beam = rd_beam_r;

  // Wait for the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[BANK_RD_LAT-2:0], rd_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_lo_addr_r[0] <= rd_lo_addr_r;
    pipe_hi_addr_r[0] <= rd_hi_addr_r;
    pipe_mode_r[0] <= rd_mode_r;
    pipe_parity_r[0] <= rd_parity_r;
    pipe_zero_r[0] <= rd_zero_r;
    pipe_skip_r[0] <= rd_skip_r;
    pipe_last_r[0] <= rd_last_r;
    for (int stage = 1; stage < BANK_RD_LAT; stage++) begin
      pipe_lo_addr_r[stage] <= pipe_lo_addr_r[stage-1];
      pipe_hi_addr_r[stage] <= pipe_hi_addr_r[stage-1];
      pipe_mode_r[stage] <= pipe_mode_r[stage-1];
      pipe_parity_r[stage] <= pipe_parity_r[stage-1];
      pipe_zero_r[stage] <= pipe_zero_r[stage-1];
      pipe_skip_r[stage] <= pipe_skip_r[stage-1];
      pipe_last_r[stage] <= pipe_last_r[stage-1];
    end
  end

  assign bf_valid  = pipe_valid_r[BANK_RD_LAT-1];
  assign bf_mode   = pipe_mode_r[BANK_RD_LAT-1];
  assign bf_parity = pipe_parity_r[BANK_RD_LAT-1];
  assign bf_zero   = pipe_zero_r[BANK_RD_LAT-1];
  assign bf_skip   = pipe_skip_r[BANK_RD_LAT-1];

  // Pair the lanes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      bf_in[lane] = ((lane == 0) && bf_zero) ? '0 : i_xf_rd_data[lane];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      case (bf_mode)
        BFLY_BIT0: begin
          bf_partner[lane] = bf_in[lane^1];
          bf_upper[lane]   = lane[0];
        end
        BFLY_BIT1: begin
          bf_partner[lane] = bf_in[lane^2];
          bf_upper[lane]   = lane[1];
        end
        default: begin
          bf_partner[lane] = bf_in[lane^HALF_LANES];
          bf_upper[lane]   = lane[LANE_W-1] ^ bf_parity;
        end
      endcase
      bf_store[lane] = !((lane == 0) && bf_skip);
    end
  end

  // Register the operands
  // The read data cross from the banks, so the adders start from a register of their own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_last_r  <= 1'b0;
      op_store_r <= '0;
    end else begin
      op_valid_r <= bf_valid;
      op_last_r  <= bf_valid && pipe_last_r[BANK_RD_LAT-1];
      op_store_r <= bf_valid ? bf_store : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bf_valid) begin
      op_lo_addr_r <= pipe_lo_addr_r[BANK_RD_LAT-1];
      op_hi_addr_r <= pipe_hi_addr_r[BANK_RD_LAT-1];
      op_own_r     <= bf_in;
      op_partner_r <= bf_partner;
      op_upper_r   <= bf_upper;
    end
  end

  // Add the low halves
  // The lower word of each pair takes a + b and the upper word a - b, formed as partner minus own
  // with one adder per lane. One 40-bit carry chain misses 450 MHz, so the low half is added first
  // and its carry registered into the high half.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      op_addend[lane] = op_own_r[lane] ^ {XF_W{op_upper_r[lane]}};
      op_low_sum[lane] = (LOW_W + 1)'(op_partner_r[lane][LOW_W-1:0])
          + (LOW_W + 1)'(op_addend[lane][LOW_W-1:0]) + (LOW_W + 1)'(op_upper_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_valid_r <= 1'b0;
      low_last_r  <= 1'b0;
      low_store_r <= '0;
    end else begin
      low_valid_r <= op_valid_r;
      low_last_r  <= op_last_r;
      low_store_r <= op_store_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r) begin
      low_lo_addr_r <= op_lo_addr_r;
      low_hi_addr_r <= op_hi_addr_r;
      for (int lane = 0; lane < LANES; lane++) begin
        low_sum_r[lane] <= op_low_sum[lane][LOW_W-1:0];
        low_carry_r[lane] <= op_low_sum[lane][LOW_W];
        low_partner_r[lane] <= op_partner_r[lane][XF_W-1:LOW_W];
        low_addend_r[lane] <= op_addend[lane][XF_W-1:LOW_W];
      end
    end
  end

  // Add the high halves with the low carry, one sign bit wider for the overflow check
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      high_sum[lane] = {low_partner_r[lane][HIGH_W-1], low_partner_r[lane]}
          + {low_addend_r[lane][HIGH_W-1], low_addend_r[lane]}
          + (HIGH_W + 1)'(low_carry_r[lane]);
    end
  end

  // Write back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_last_r <= 1'b0;
      wr_en_r <= '0;
    end else begin
      wr_valid_r <= low_valid_r;
      wr_last_r <= low_last_r;
      wr_en_r <= low_store_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (low_valid_r) begin
      wr_lo_addr_r <= low_lo_addr_r;
      wr_hi_addr_r <= low_hi_addr_r;
      for (int lane = 0; lane < LANES; lane++) begin
        wr_data_r[lane] <= {high_sum[lane][HIGH_W-1:0], low_sum_r[lane]};
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_xf_wr_addr[lane] = (lane < HALF_LANES) ? wr_lo_addr_r : wr_hi_addr_r;
    end
  end

  assign o_xf_wr_en = wr_en_r;
  assign o_xf_wr_data = wr_data_r;
  assign o_beam_done = wr_last_r;
  assign o_busy = (state_r != XF_IDLE) || rd_valid_r || (|pipe_valid_r) || op_valid_r || low_valid_r
      || wr_valid_r;
  assign o_xf_active = o_busy;

`ifndef SYNTHESIS
  // Assertions
  logic [LANES-1:0] group_lanes;
  logic group_addr_ok;

  always_comb begin
    group_lanes   = '0;
    group_addr_ok = 1'b1;
    for (int word = 0; word < LANES; word++) begin
      logic [STATE_W-1:0] addr;
      logic [ LANE_W-1:0] lane;
      addr = rd_base_r | STATE_W'(word % HALF_LANES);
      if (word >= HALF_LANES) begin
        addr = addr | rd_pair_bit_r;
      end
      lane = lane_of(addr);
      group_lanes[lane] = 1'b1;
      if (o_xf_rd_addr[lane] != RAM_ADDR_W'(lane_addr(addr))) begin
        group_addr_ok = 1'b0;
      end
      if ((addr & ~state_mask(i_m)) != '0) begin
        group_addr_ok = 1'b0;
      end
    end
  end

  a_group_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid_r |-> (&group_lanes) && group_addr_ok)
  else $error("transform group at %0h does not map onto eight lanes", rd_base_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("transform started while busy");

  a_degree_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (32'(i_m) <= M_MAX))
  else $error("transform of degree %0d on banks of 2^%0d words", i_m, M_MAX);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_assert
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (low_valid_r && low_store_r[lane]) |-> (high_sum[lane][HIGH_W] == high_sum[lane][HIGH_W-1]))
    else $error("butterfly overflow in lane %0d", lane);

    a_read_write_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_xf_rd_en[lane] && o_xf_wr_en[lane]) |-> (o_xf_rd_addr[lane] != o_xf_wr_addr[lane]))
    else $error("lane %0d read and written at %0d in one cycle", lane, o_xf_wr_addr[lane]);
  end
`endif

endmodule
