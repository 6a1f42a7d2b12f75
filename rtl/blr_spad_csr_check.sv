// Frame configuration check

module blr_spad_csr_check
  import blr_spad_pkg::*;
  import blr_spad_csr_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Snapshot of the scalar fields, taken with i_start
    input logic i_start,
    input spad_stage_t i_stage,

    // Step table, held still by the register unit while o_busy is high
    input spad_step_t [MAX_STEPS-1:0] i_steps,

    output logic o_busy,
    output logic o_done,
    output logic o_pass,
    output spad_cfg_t o_cfg
);

  localparam int RING_SHIFT = $clog2(RING_ENTRIES);
  localparam int RING_SUM_W = RING_FIELD_W + RING_SHIFT + 1;
  localparam int SUM_W = SHOTS_W + 1;
  localparam int SHIFT_MAX = 3;

  // Limits, ring sizes in 4 KiB units
  localparam int ENTRY_BYTES = entry_bytes(NUM_CHANNELS);
  localparam logic [RING_FIELD_W-1:0] STRIDE_MIN = RING_FIELD_W'(ENTRY_BYTES >> RING_LSB);
  localparam logic [RING_SUM_W-1:0] RING_END_MAX = RING_SUM_W'(1) << RING_FIELD_W;
  localparam logic [RANGE_W-1:0] RANGE_MAX = RANGE_W'(MAX_BINS);
  localparam logic [STEPS_W-1:0] STEPS_MAX = STEPS_W'(MAX_STEPS);
  localparam logic [WIDTH_W-1:0] WIDTH_LIMIT = WIDTH_W'(WIDTH_MAX);
  // A threshold below one standard deviation would list single photons
  localparam logic [ECHO_K_W-1:0] ECHO_K_MIN = ECHO_K_W'(16);
  localparam logic [PERIOD_W-1:0] PERIOD_LIMIT = PERIOD_W'(PERIOD_MIN);
  localparam logic [STEP_IDX_W-1:0] LAST_INDEX = STEP_IDX_W'(MAX_STEPS - 1);

  // Snapshot and progress
  spad_stage_t cfg_r;
  logic active_r;
  logic active_nxt;
  logic done_r;
  logic done_nxt;
  logic pass_r;
  logic pass_nxt;

  // Table walk: fetch one entry per cycle, then judge it
  logic walk_r;
  logic walk_nxt;
  logic [STEP_IDX_W-1:0] index_r;
  logic [STEP_IDX_W-1:0] index_nxt;
  logic fetch_valid_r;
  logic fetch_valid_nxt;
  logic fetch_last_r;
  logic fetch_last_nxt;
  logic [STEP_IDX_W-1:0] fetch_index_r;
  spad_step_t fetch_entry_r;
  logic judge_last_r;
  logic judge_last_nxt;

  // Entry judgement
  logic entry_below;
  logic entry_used;
  logic entry_bad;
  logic [SUM_W-1:0] entry_sum;
  logic [SHOTS_W-1:0] sum_r;
  logic [SHOTS_W-1:0] sum_nxt;
  logic sum_over_r;
  logic sum_over_nxt;
  logic [CODE_W-1:0] min_delay_r;
  logic [CODE_W-1:0] min_delay_nxt;
  logic table_bad_r;
  logic table_bad_nxt;

  // Static rules, first stage
  logic [SHIFT_W-1:0] shift;
  logic [RANGE_W-1:0] shift_mask_r;
  logic [NB_W-1:0] bins_r;
  logic steps_ok_r;
  logic period_ok_r;
  logic shift_ok_r;
  logic range_ok_r;
  logic width_ok_r;
  logic echo_k_ok_r;
  logic order_ok_r;
  logic stride_ok_r;
  logic [RING_SUM_W-1:0] ring_end_r;

  // Static rules, second stage
  logic static_ok_r;

  // Final rule
  logic [CODE_W-1:0] min_bin;
  logic cover_ok;

  assign shift = cfg_r.bin_shift[SHIFT_W-1:0];

  // Evaluate the rules that need no table walk
  always_ff @(posedge i_clk) begin
    shift_mask_r <= (RANGE_W'(1) << shift) - RANGE_W'(1);
    bins_r <= NB_W'(cfg_r.range_end >> shift);
    steps_ok_r <= (cfg_r.steps != '0) && (cfg_r.steps <= STEPS_MAX);
    period_ok_r <= cfg_r.shot_period >= PERIOD_LIMIT;
    shift_ok_r <= cfg_r.bin_shift <= SHIFT_REG_W'(SHIFT_MAX);
    range_ok_r <= (cfg_r.range_end != '0) && (cfg_r.range_end <= RANGE_MAX);
    width_ok_r <= (cfg_r.width != '0) && (cfg_r.width <= WIDTH_LIMIT);
    echo_k_ok_r <= cfg_r.echo_k >= ECHO_K_MIN;
    order_ok_r <= cfg_r.bg_hi >= cfg_r.bg_lo;
    stride_ok_r <= cfg_r.ring_stride >= STRIDE_MIN;
    ring_end_r <= RING_SUM_W'(cfg_r.ring_base) + (RING_SUM_W'(cfg_r.ring_stride) << RING_SHIFT);

    static_ok_r <= steps_ok_r && period_ok_r && shift_ok_r && range_ok_r
        && ((cfg_r.range_end & shift_mask_r) == '0)
        && width_ok_r && (NB_W'(cfg_r.width) < bins_r) && echo_k_ok_r
        && order_ok_r && (NB_W'(cfg_r.bg_hi) < bins_r)
        && stride_ok_r && (ring_end_r <= RING_END_MAX);
  end

  // Judge the fetched entry
  always_comb begin
    entry_below = {1'b0, fetch_index_r} < cfg_r.steps;
    entry_used = entry_below && (fetch_entry_r.shots != '0);
    entry_bad = entry_used && ((RANGE_W'(fetch_entry_r.delay) >= cfg_r.range_end)
        || ((RANGE_W'(fetch_entry_r.delay) & shift_mask_r) != '0));
    entry_sum = SUM_W'(sum_r) + SUM_W'(entry_below ? fetch_entry_r.shots : '0);
  end

  // Walk the table and gather S, the smallest delay and the entry rules
  always_comb begin
    walk_nxt = walk_r;
    index_nxt = index_r;
    fetch_valid_nxt = 1'b0;
    fetch_last_nxt = 1'b0;
    judge_last_nxt = 1'b0;
    sum_nxt = sum_r;
    sum_over_nxt = sum_over_r;
    min_delay_nxt = min_delay_r;
    table_bad_nxt = table_bad_r;

    if (walk_r) begin
      fetch_valid_nxt = 1'b1;
      fetch_last_nxt = index_r == LAST_INDEX;
      index_nxt = index_r + STEP_IDX_W'(1);
      if (index_r == LAST_INDEX) begin
        walk_nxt = 1'b0;
      end
    end

    if (fetch_valid_r) begin
      judge_last_nxt = fetch_last_r;
      sum_nxt = entry_sum[SHOTS_W-1:0];
      sum_over_nxt = sum_over_r || entry_sum[SHOTS_W];
      table_bad_nxt = table_bad_r || entry_bad;
      if (entry_used && (fetch_entry_r.delay < min_delay_r)) begin
        min_delay_nxt = fetch_entry_r.delay;
      end
    end

    // Restart on a new snapshot
    if (i_start) begin
      walk_nxt = 1'b1;
      index_nxt = '0;
      fetch_valid_nxt = 1'b0;
      fetch_last_nxt = 1'b0;
      judge_last_nxt = 1'b0;
      sum_nxt = '0;
      sum_over_nxt = 1'b0;
      min_delay_nxt = '1;
      table_bad_nxt = 1'b0;
    end
  end

  // Decide once the last entry has been judged
  assign min_bin  = min_delay_r >> shift;
  assign cover_ok = cfg_r.bg_hi >= min_bin;

  always_comb begin
    active_nxt = active_r;
    done_nxt   = 1'b0;
    pass_nxt   = pass_r;

    if (judge_last_r) begin
      active_nxt = 1'b0;
      done_nxt   = 1'b1;
      pass_nxt   = static_ok_r && !table_bad_r && !sum_over_r && (sum_r != '0) && cover_ok;
    end

    if (i_start) begin
      active_nxt = 1'b1;
      done_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      done_r <= 1'b0;
      pass_r <= 1'b0;
      walk_r <= 1'b0;
      index_r <= '0;
      fetch_valid_r <= 1'b0;
      fetch_last_r <= 1'b0;
      judge_last_r <= 1'b0;
      sum_r <= '0;
      sum_over_r <= 1'b0;
      min_delay_r <= '1;
      table_bad_r <= 1'b0;
    end else begin
      active_r <= active_nxt;
      done_r <= done_nxt;
      pass_r <= pass_nxt;
      walk_r <= walk_nxt;
      index_r <= index_nxt;
      fetch_valid_r <= fetch_valid_nxt;
      fetch_last_r <= fetch_last_nxt;
      judge_last_r <= judge_last_nxt;
      sum_r <= sum_nxt;
      sum_over_r <= sum_over_nxt;
      min_delay_r <= min_delay_nxt;
      table_bad_r <= table_bad_nxt;
    end
  end

  // Hold the snapshot and the fetched entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (i_start) begin
      cfg_r <= i_stage;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_index_r <= index_r;
    fetch_entry_r <= i_steps[index_r];
  end

  // The done cycle still counts as busy, so that a read that sees the check
  // finished also sees its outcome.
  assign o_busy = active_r || done_r;
  assign o_done = done_r;
  assign o_pass = pass_r;

  always_comb begin
    o_cfg = '0;
    o_cfg.raw = cfg_r.raw;
    o_cfg.shot_period = cfg_r.shot_period;
    o_cfg.range_end = cfg_r.range_end;
    o_cfg.bin_shift = shift;
    o_cfg.steps = cfg_r.steps;
    o_cfg.total_shots = sum_r;
    o_cfg.bg_lo = cfg_r.bg_lo;
    o_cfg.bg_hi = cfg_r.bg_hi;
    o_cfg.echo_k = cfg_r.echo_k;
    o_cfg.width = cfg_r.width;
    o_cfg.ring_base = {cfg_r.ring_base, RING_LSB'(0)};
    o_cfg.ring_stride = {cfg_r.ring_stride, RING_LSB'(0)};
  end

  // Assertions
`ifndef SYNTHESIS
  localparam int SETTLE_LOOK = 3;

  logic [1:0] since_reset_r;

  // Count the cycles since reset, up to the settle check's look back
  // The settle check looks three cycles back, and $past reads the state from before a short reset
  // until that look stays after the reset. The disable condition sees current values, in which the
  // count has already moved on this cycle, so it is read through $sampled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != 2'(SETTLE_LOOK)) begin
      since_reset_r <= since_reset_r + 2'd1;
    end
  end

  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  property p_done_pulse;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done |=> !o_done;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse);

  property p_done_after_walk;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !walk_r && !fetch_valid_r && !active_r;
  endproperty
  a_done_after_walk :
  assert property (p_done_after_walk);

  property p_walk_in_check;
    @(posedge i_clk) disable iff (!i_rst_n)
    walk_r || fetch_valid_r || judge_last_r |-> active_r;
  endproperty
  a_walk_in_check :
  assert property (p_walk_in_check);

  property p_pass_rules;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done && o_pass |-> (o_cfg.total_shots != '0) && (o_cfg.steps != '0)
        && (o_cfg.steps <= STEPS_MAX) && (o_cfg.shot_period >= PERIOD_LIMIT)
        && (o_cfg.range_end != '0) && (o_cfg.range_end <= RANGE_MAX);
  endproperty
  a_pass_rules :
  assert property (p_pass_rules);

  property p_static_settled;
    @(posedge i_clk) disable iff (!i_rst_n || $sampled(since_reset_r) != 2'(SETTLE_LOOK))
    judge_last_r |-> $past(!i_start, 3) && $past(!i_start, 2) && $past(!i_start, 1);
  endproperty
  a_static_settled :
  assert property (p_static_settled);
  // verilog_format: on
`endif

endmodule
