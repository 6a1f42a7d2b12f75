// Echo candidates and top four

module blr_chirp_echo_keep
  import blr_chirp_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_enable,
    input  logic                                    i_valid,
    input  logic [2*FFT_OUT_W-1:0]                  i_power,
    input  logic [      BIN_W-2:0]                  i_index,
    input  logic                                    i_first,
    input  logic                                    i_eligible,
    input  logic                                    i_half_end,
    output logic                                    o_half_end,
    output logic                                    o_clear,
    output logic                                    o_busy,
    output logic [ MAX_ECHOES-1:0]                  o_entry_valid,
    output logic [ MAX_ECHOES-1:0][      BIN_W-2:0] o_entry_bin,
    output logic [ MAX_ECHOES-1:0][2*FFT_OUT_W-1:0] o_entry_left,
    output logic [ MAX_ECHOES-1:0][2*FFT_OUT_W-1:0] o_entry_center,
    output logic [ MAX_ECHOES-1:0][2*FFT_OUT_W-1:0] o_entry_right
);

  localparam int PW = 2 * FFT_OUT_W;
  localparam int HALF_W = BIN_W - 1;
  localparam int CMP_PARTS = 3;
  localparam int CMP_W = (PW + CMP_PARTS - 1) / CMP_PARTS;
  localparam int CMP_PAD_W = CMP_W * CMP_PARTS;

  // Part by part order of two powers, combined a cycle later
  typedef struct packed {
    logic [CMP_PARTS-1:0] greater;
    logic [CMP_PARTS-1:0] equal;
  } order_t;

  function automatic order_t compare_parts(input logic [PW-1:0] a, input logic [PW-1:0] b);
    logic [CMP_PAD_W-1:0] a_pad;
    logic [CMP_PAD_W-1:0] b_pad;
    a_pad = CMP_PAD_W'(a);
    b_pad = CMP_PAD_W'(b);
    for (int part = 0; part < CMP_PARTS; part++) begin
      compare_parts.greater[part] = a_pad[part*CMP_W+:CMP_W] > b_pad[part*CMP_W+:CMP_W];
      compare_parts.equal[part]   = a_pad[part*CMP_W+:CMP_W] == b_pad[part*CMP_W+:CMP_W];
    end
  endfunction

  function automatic logic is_greater(input order_t order);
    is_greater = 1'b0;
    for (int part = 0; part < CMP_PARTS; part++) begin
      is_greater = order.greater[part] || (order.equal[part] && is_greater);
    end
  endfunction

  // Last three powers, newest first
  logic [PW-1:0] history_r[3];

  // Rise against the bin before
  logic c_valid_r;
  order_t c_order_r;
  logic [HALF_W-1:0] c_index_r;
  logic c_first_r;
  logic c_eligible_r;
  logic c_half_end_r;
  logic rise;
  logic rise_before_r;
  logic candidate;

  // Candidate against the kept entries
  logic k_valid_r;
  logic k_candidate_r;
  logic k_first_r;
  logic k_half_end_r;
  logic [HALF_W-1:0] k_bin_r;
  logic [PW-1:0] k_left_r;
  logic [PW-1:0] k_center_r;
  logic [PW-1:0] k_right_r;
  order_t k_order_r[MAX_ECHOES];
  logic take;
  logic insert;
  logic [MAX_ECHOES-1:0] ahead;

  // Kept entries
  logic [MAX_ECHOES-1:0] entry_valid_r;
  logic [MAX_ECHOES-1:0] entry_valid_nxt;
  logic [HALF_W-1:0] entry_bin_r[MAX_ECHOES];
  logic [PW-1:0] entry_left_r[MAX_ECHOES];
  logic [PW-1:0] entry_center_r[MAX_ECHOES];
  logic [PW-1:0] entry_right_r[MAX_ECHOES];

  // Compare every bin with the one before, and keep the last three
  always_ff @(posedge i_clk) begin
    if (i_enable && i_valid) begin
      history_r[0] <= i_power;
      history_r[1] <= history_r[0];
      history_r[2] <= history_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else if (i_enable) begin
      c_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && i_valid) begin
      c_order_r <= compare_parts(i_power, history_r[0]);
      c_index_r <= i_index;
      c_first_r <= i_first;
      c_eligible_r <= i_eligible;
      c_half_end_r <= i_half_end;
    end
  end

  // Judge bin k = j - 1 when bin j has been compared. The history still holds bins j, j - 1 and
  // j - 2 here, because it moves on only with the next bin, at the end of this cycle.
  assign rise = is_greater(c_order_r);
  assign candidate = c_eligible_r && rise_before_r && !rise;

  always_ff @(posedge i_clk) begin
    if (i_enable && c_valid_r) begin
      rise_before_r <= rise;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_valid_r <= 1'b0;
      k_candidate_r <= 1'b0;
    end else if (i_enable) begin
      k_valid_r <= c_valid_r;
      k_candidate_r <= c_valid_r && candidate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && c_valid_r) begin
      k_first_r <= c_first_r;
      k_half_end_r <= c_half_end_r;
      k_bin_r <= c_index_r - HALF_W'(1);
      k_left_r <= history_r[2];
      k_center_r <= history_r[1];
      k_right_r <= history_r[0];
      for (int slot = 0; slot < MAX_ECHOES; slot++) begin
        k_order_r[slot] <= compare_parts(history_r[1], entry_center_r[slot]);
      end
    end
  end

  // Insert behind every entry of equal or larger power, since bins come in rising order.
  // Candidates are at least two bins apart, so the compare above never misses an insert.
  assign take   = i_enable && k_valid_r;
  assign insert = take && k_candidate_r;

  always_comb begin
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      ahead[slot] = !entry_valid_r[slot] || is_greater(k_order_r[slot]);
    end
  end

  always_comb begin
    entry_valid_nxt = entry_valid_r;
    // The valid entries form a prefix, which grows by one unless the list is full
    if (insert && ahead[MAX_ECHOES-1]) begin
      entry_valid_nxt = {entry_valid_r[MAX_ECHOES-2:0], 1'b1};
    end
    if (take && k_first_r) begin
      entry_valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else begin
      entry_valid_r <= entry_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (insert) begin
      if (ahead[0]) begin
        entry_bin_r[0] <= k_bin_r;
        entry_left_r[0] <= k_left_r;
        entry_center_r[0] <= k_center_r;
        entry_right_r[0] <= k_right_r;
      end
      for (int slot = 1; slot < MAX_ECHOES; slot++) begin
        if (ahead[slot-1]) begin
          entry_bin_r[slot] <= entry_bin_r[slot-1];
          entry_left_r[slot] <= entry_left_r[slot-1];
          entry_center_r[slot] <= entry_center_r[slot-1];
          entry_right_r[slot] <= entry_right_r[slot-1];
        end else if (ahead[slot]) begin
          entry_bin_r[slot] <= k_bin_r;
          entry_left_r[slot] <= k_left_r;
          entry_center_r[slot] <= k_center_r;
          entry_right_r[slot] <= k_right_r;
        end
      end
    end
  end

  assign o_half_end = take && k_half_end_r;
  assign o_clear = take && k_first_r;
  assign o_busy = c_valid_r || k_valid_r;

  always_comb begin
    for (int slot = 0; slot < MAX_ECHOES; slot++) begin
      o_entry_valid[slot] = entry_valid_r[slot];
      o_entry_bin[slot] = entry_bin_r[slot];
      o_entry_left[slot] = entry_left_r[slot];
      o_entry_center[slot] = entry_center_r[slot];
      o_entry_right[slot] = entry_right_r[slot];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_insert_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert |=> !insert);
  a_candidate_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   insert |-> k_center_r > k_left_r && k_center_r >= k_right_r
                   && k_bin_r != '0);
  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |-> !insert && !o_half_end);
  a_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((entry_valid_r + MAX_ECHOES'(1)) & entry_valid_r) == '0);

  for (genvar slot = 0; slot < MAX_ECHOES; slot++) begin : g_slot_check
    a_ahead_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     insert |-> ahead[slot] == (!entry_valid_r[slot]
                     || k_center_r > entry_center_r[slot]));
    if (slot > 0) begin : g_order
      a_ahead_monotone :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       insert && ahead[slot-1] |-> ahead[slot]);
      a_list_sorted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       entry_valid_r[slot] |-> entry_valid_r[slot-1]
                       && (entry_center_r[slot-1] > entry_center_r[slot]
                       || (entry_center_r[slot-1] == entry_center_r[slot]
                       && entry_bin_r[slot-1] < entry_bin_r[slot])));
    end
  end
`endif

endmodule
