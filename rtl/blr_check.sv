// Configuration check engine

module blr_check
  import blr_pkg::*;
#(
    parameter int M_MAX = M_LIMIT
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input blr_cfg_t i_cfg,

    output logic o_busy,
    output logic o_done,
    output logic o_pass,
    output blr_frame_cfg_t o_frame_cfg
);

  // Static rules settle in this many cycles after the snapshot
  localparam int STAGES = 4;
  localparam int STAGE_W = 3;

  localparam int SHIFT_W = 2;
  localparam int SCALED_PERIODS_W = PERIODS_W + 3;
  localparam int FRAME_LEN_W = PERIODS_W + STATE_W;
  localparam int MIN_LEN_W = 17;
  localparam int RING_FIELD_W = 20;
  localparam int RING_SUM_W = RING_FIELD_W + 5;

  // Ring limits in 4 KiB units
  localparam logic [RING_FIELD_W-1:0] STRIDE_MIN = RING_FIELD_W'(ENTRY_BYTES >> 12);
  localparam logic [RING_SUM_W-1:0] RING_END_MAX = RING_SUM_W'(1) << RING_FIELD_W;

  localparam logic [M_W-1:0] M_TOP = M_W'((M_MAX < M_LIMIT) ? M_MAX : M_LIMIT);
  localparam logic [SCALED_PERIODS_W-1:0] SCALED_PERIODS_MAX = SCALED_PERIODS_W'(PERIODS_MAX);

  // Snapshot and progress
  blr_cfg_t cfg_r;
  logic active_r;
  logic active_nxt;
  logic [STAGE_W-1:0] stage_r;
  logic [STAGE_W-1:0] stage_nxt;
  logic done_r;
  logic done_nxt;
  logic pass_r;
  logic pass_nxt;

  // LFSR walk
  logic walk_r;
  logic walk_nxt;
  logic walk_ok_r;
  logic walk_ok_nxt;
  logic [STATE_W-1:0] step_r;
  logic [STATE_W-1:0] step_nxt;
  logic [STATE_W-1:0] state_r;
  logic [STATE_W-1:0] state_nxt;
  logic [STATE_W-1:0] readout_r;
  logic [STATE_W-1:0] readout_nxt;
  logic [STATE_W-1:0] start_state_r;
  logic [STATE_W-1:0] start_state_nxt;
  logic [STATE_W-1:0] bg_lo_addr_r;
  logic [STATE_W-1:0] bg_lo_addr_nxt;
  logic walk_end;
  logic state_is_one;
  logic step_is_period;

  // Stage 1
  logic m_ok_r;
  logic div_ok_r;
  logic [SHIFT_W-1:0] div_shift;
  logic [SCALED_PERIODS_W-1:0] scaled_periods_r;
  logic periods_ok_r;
  logic order_ok_r;
  logic stride_ok_r;
  logic [RING_SUM_W-1:0] ring_end_r;
  logic [STATE_W-1:0] period_r;
  logic [WIN_W-1:0] win_len_r;
  logic [12:0] slot_r;

  // Stage 2
  logic rules_a_ok_r;
  logic scaled_ok_r;
  logic phase_ok_r;
  logic bg_hi_ok_r;
  logic ring_ok_r;
  logic [FRAME_LEN_W-1:0] shifted_periods_r;
  logic [SCALED_PERIODS_W-1:0] scaled_periods_s2_r;
  logic [MIN_LEN_W-1:0] min_len_r;

  // Stage 3
  logic rules_b_ok_r;
  logic [FRAME_LEN_W-1:0] frame_len_r;
  logic [MIN_LEN_W-1:0] min_len_s3_r;

  // Stage 4
  logic rules_ok_r;

  // Decode the chip divider
  always_comb begin
    unique case (cfg_r.chip_div)
      4'd2: div_shift = 2'd1;
      4'd4: div_shift = 2'd2;
      4'd8: div_shift = 2'd3;
      default: div_shift = 2'd0;
    endcase
  end

  // Evaluate the rules that need no LFSR
  always_ff @(posedge i_clk) begin
    m_ok_r <= (cfg_r.m >= M_W'(M_MIN)) && (cfg_r.m <= M_TOP);
    div_ok_r <= (cfg_r.chip_div == 4'd1) || (cfg_r.chip_div == 4'd2)
        || (cfg_r.chip_div == 4'd4) || (cfg_r.chip_div == 4'd8);
    scaled_periods_r <= SCALED_PERIODS_W'(cfg_r.periods) << div_shift;
    periods_ok_r <= (cfg_r.periods != '0) && (cfg_r.periods <= PERIODS_W'(PERIODS_MAX));
    order_ok_r <= (cfg_r.bg_hi >= cfg_r.bg_lo);
    stride_ok_r <= (cfg_r.ring_stride >= STRIDE_MIN);
    ring_end_r <= RING_SUM_W'(cfg_r.ring_base) + (RING_SUM_W'(cfg_r.ring_stride) << 4);
    period_r <= code_period(cfg_r.m);
    win_len_r <= WIN_W'(cfg_r.bg_hi) - WIN_W'(cfg_r.bg_lo) + WIN_W'(1);
    slot_r <= transform_slot(cfg_r.m);

    rules_a_ok_r <= m_ok_r && div_ok_r && periods_ok_r && order_ok_r && stride_ok_r;
    scaled_ok_r <= (scaled_periods_r <= SCALED_PERIODS_MAX);
    phase_ok_r <= (cfg_r.phase < period_r);
    bg_hi_ok_r <= (cfg_r.bg_hi < period_r);
    ring_ok_r <= (ring_end_r <= RING_END_MAX);
    shifted_periods_r <= FRAME_LEN_W'(scaled_periods_r) << cfg_r.m;
    scaled_periods_s2_r <= scaled_periods_r;
    min_len_r <= (MIN_LEN_W'(slot_r) << 3) + MIN_LEN_W'(win_len_r);

    // Frame length PERIODS x D x N, with N = 2^m - 1
    rules_b_ok_r <= rules_a_ok_r && scaled_ok_r && phase_ok_r && bg_hi_ok_r && ring_ok_r;
    frame_len_r <= shifted_periods_r - FRAME_LEN_W'(scaled_periods_s2_r);
    min_len_s3_r <= min_len_r;

    rules_ok_r <= rules_b_ok_r && (frame_len_r >= FRAME_LEN_W'(min_len_s3_r));
  end

  // Walk the LFSR and the read-out generator from state 1
  assign state_is_one = state_r == STATE_W'(1);
  assign step_is_period = step_r == period_r;
  assign walk_end = (step_r != '0) && (!m_ok_r || state_is_one || step_is_period);

  always_comb begin
    walk_nxt = walk_r;
    walk_ok_nxt = walk_ok_r;
    step_nxt = step_r;
    state_nxt = state_r;
    readout_nxt = readout_r;
    start_state_nxt = start_state_r;
    bg_lo_addr_nxt = bg_lo_addr_r;

    if (walk_r) begin
      if (step_r == cfg_r.phase) begin
        start_state_nxt = state_r;
      end
      if (step_r == cfg_r.bg_lo) begin
        bg_lo_addr_nxt = readout_r;
      end

      if (walk_end) begin
        walk_nxt = 1'b0;
        walk_ok_nxt = m_ok_r && state_is_one && step_is_period;
      end else begin
        step_nxt = step_r + STATE_W'(1);
        state_nxt = lfsr_step(state_r, cfg_r.poly, cfg_r.m);
        readout_nxt = readout_step(readout_r, cfg_r.poly, cfg_r.m);
      end
    end

    // Restart on a new snapshot
    if (i_start) begin
      walk_nxt = 1'b1;
      walk_ok_nxt = 1'b0;
      step_nxt = '0;
      state_nxt = STATE_W'(1);
      readout_nxt = STATE_W'(1);
    end
  end

  // Report once both the rules and the walk have finished
  always_comb begin
    active_nxt = active_r;
    stage_nxt  = stage_r;
    done_nxt   = 1'b0;
    pass_nxt   = pass_r;

    if (active_r) begin
      if (stage_r != STAGE_W'(STAGES)) begin
        stage_nxt = stage_r + STAGE_W'(1);
      end else if (!walk_r) begin
        active_nxt = 1'b0;
        done_nxt   = 1'b1;
        pass_nxt   = rules_ok_r && walk_ok_r;
      end
    end

    if (i_start) begin
      active_nxt = 1'b1;
      stage_nxt  = '0;
      done_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      stage_r <= '0;
      done_r <= 1'b0;
      pass_r <= 1'b0;
      walk_r <= 1'b0;
      walk_ok_r <= 1'b0;
      step_r <= '0;
      state_r <= STATE_W'(1);
      readout_r <= STATE_W'(1);
    end else begin
      active_r <= active_nxt;
      stage_r <= stage_nxt;
      done_r <= done_nxt;
      pass_r <= pass_nxt;
      walk_r <= walk_nxt;
      walk_ok_r <= walk_ok_nxt;
      step_r <= step_nxt;
      state_r <= state_nxt;
      readout_r <= readout_nxt;
    end
  end

  // Hold the snapshot and the captured values
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cfg_r <= i_cfg;
    end
    start_state_r <= start_state_nxt;
    bg_lo_addr_r  <= bg_lo_addr_nxt;
  end

  assign o_busy = active_r || done_r;
  assign o_done = done_r;
  assign o_pass = pass_r;

  always_comb begin
    o_frame_cfg = '0;
    o_frame_cfg.cfg = cfg_r;
    o_frame_cfg.drv.start_state = start_state_r;
    o_frame_cfg.drv.bg_lo_addr = bg_lo_addr_r;
    o_frame_cfg.drv.win_len = win_len_r;
  end

  // Assertions
  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  property p_pass_after_period;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done && o_pass |-> step_r == period_r && state_is_one && m_ok_r;
  endproperty
  a_pass_after_period :
  assert property (p_pass_after_period);

  property p_walk_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
    walk_r && (step_r != '0) && m_ok_r |-> step_r <= period_r;
  endproperty
  a_walk_bounded :
  assert property (p_walk_bounded);

  property p_done_pulse;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done |=> !o_done;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse);

  property p_done_after_rules;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> stage_r == STAGE_W'(STAGES) && !walk_r;
  endproperty
  a_done_after_rules :
  assert property (p_done_after_rules);
  // verilog_format: on

endmodule
