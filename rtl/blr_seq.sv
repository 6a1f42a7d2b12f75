// Bichir-LRP code sequencer

module blr_seq
  import blr_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_adc_valid,
    input  logic                           i_run,
    input  logic                           i_pend_valid,
    // The frame number of the pending copy is not read, the reference side numbers frames
    /* verilator lint_off UNUSEDSIGNAL */
    input  blr_frame_cfg_t                 i_pend,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_pend_take,
    output logic                           o_running,
    output logic           [NUM_BEAMS-1:0] o_emit,
    output logic                           o_ref_valid,
    output blr_ref_t                       o_ref,
    output blr_frame_cfg_t                 o_ref_cfg
);

  localparam int DIV_W = CHIP_DIV_W - 1;
  localparam int LENGTH_W = STATE_W + DIV_W;
  localparam int PATTERN_W = 4;
  localparam logic [PATTERN_W-1:0] PATTERN_LAST = 4'd9;
  localparam int WAIT_W = $clog2(DMAX + 1);
  localparam logic [WAIT_W-1:0] WAIT_LOAD = WAIT_W'(DMAX);
  localparam int DRAIN_W = 2;
  localparam logic [DRAIN_W-1:0] DRAIN_LOAD = 2'd3;

  typedef enum logic [1:0] {
    SEG_IDLE,
    SEG_GUARD,
    SEG_FRAME
  } seg_e;

  // Counter loads
  function automatic logic [DIV_W-1:0] div_load(input logic [CHIP_DIV_W-1:0] chip_div);
    div_load = DIV_W'(chip_div - CHIP_DIV_W'(1));
  endfunction

  function automatic logic [STATE_W-1:0] chip_load(input logic [M_W-1:0] m);
    chip_load = state_mask(m) & ~STATE_W'(1);
  endfunction

  function automatic logic [LENGTH_W-1:0] period_length(input logic [M_W-1:0] m,
                                                        input logic [CHIP_DIV_W-1:0] chip_div);
    logic [LENGTH_W-1:0] chips;
    chips = LENGTH_W'(state_mask(m));
    case (chip_div)
      4'd2: period_length = chips << 1;
      4'd4: period_length = chips << 2;
      4'd8: period_length = chips << 3;
      default: period_length = chips;
    endcase
  endfunction

  // Group g of the alignment pattern holds 10 - g zeros, then g ones
  function automatic logic pattern_bit(input logic [PATTERN_W-1:0] position,
                                       input logic [PATTERN_W-1:0] group);
    logic [PATTERN_W:0] sum;
    sum = (PATTERN_W + 1)'(position) + (PATTERN_W + 1)'(group);
    pattern_bit = sum >= (PATTERN_W + 1)'(PATTERN_LAST);
  endfunction

  // Emitter side
  seg_e seg_r, seg_nxt;
  logic stop_r, stop_nxt;
  blr_cfg_t active_cfg_r, active_cfg_nxt;
  blr_derived_t active_drv_r, active_drv_nxt;
  logic [LENGTH_W-1:0] active_length_r, active_length_nxt;
  logic [STATE_W-1:0] state_r, state_nxt;
  logic [DIV_W-1:0] div_r, div_nxt;
  logic [STATE_W-1:0] chip_r, chip_nxt;
  logic [PERIODS_W-1:0] period_r, period_nxt;
  logic [LENGTH_W-1:0] guard_left_r, guard_left_nxt;
  logic [PATTERN_W-1:0] pattern_position_r, pattern_position_nxt;
  logic [PATTERN_W-1:0] pattern_group_r, pattern_group_nxt;
  logic emit_bit_nxt;
  logic [NUM_BEAMS-1:0] emit_r;

  logic chip_last;
  logic period_last;
  logic stopping;
  logic step;
  logic seg_end;
  logic halt;
  logic boundary;
  logic start;
  logic take;
  logic new_guard;
  logic load;
  logic enter_frame;
  logic code_change;
  logic [M_W-1:0] new_m;
  logic [CHIP_DIV_W-1:0] new_chip_div;
  logic [PERIODS_W-1:0] new_periods;
  logic [STATE_W-1:0] new_start_state;
  logic new_diag;

  // Reference handoff and tail
  logic ref_pend_r, ref_pend_nxt;
  logic [WAIT_W-1:0] ref_wait_r, ref_wait_nxt;
  logic [WAIT_W-1:0] tail_r, tail_nxt;

  // Reference side
  logic ref_start;
  logic ref_in_frame_r, ref_in_frame_nxt;
  logic [M_W-1:0] ref_m_r, ref_m_nxt;
  logic [CHIP_DIV_W-1:0] ref_chip_div_r, ref_chip_div_nxt;
  logic [STATE_W-1:0] ref_poly_r, ref_poly_nxt;
  logic [STATE_W-1:0] ref_start_state_r, ref_start_state_nxt;
  logic [STATE_W-1:0] ref_state_r, ref_state_nxt;
  logic [DIV_W-1:0] ref_div_r, ref_div_nxt;
  logic [STATE_W-1:0] ref_chip_r, ref_chip_nxt;
  logic [PERIODS_W-1:0] ref_period_r, ref_period_nxt;
  logic ref_first_period_r, ref_first_period_nxt;
  logic [FRAME_NUM_W-1:0] frame_count_r, frame_count_nxt;

  logic ref_in_frame;
  logic [M_W-1:0] ref_m;
  logic [CHIP_DIV_W-1:0] ref_chip_div;
  logic [STATE_W-1:0] ref_poly;
  logic [STATE_W-1:0] ref_start_state;
  logic [STATE_W-1:0] ref_state;
  logic [DIV_W-1:0] ref_div;
  logic [STATE_W-1:0] ref_chip;
  logic [PERIODS_W-1:0] ref_period;
  logic ref_first_period;
  logic ref_chip_last;
  logic ref_period_last;
  logic ref_frame_last;
  blr_ref_t ref_step;

  // Reference output pipeline
  logic stage_valid_r;
  blr_ref_t stage_ref_r;
  logic stage_load_r;
  logic out_valid_r;
  blr_ref_t out_ref_r;
  blr_frame_cfg_t out_cfg_r, out_cfg_nxt;
  logic [DRAIN_W-1:0] drain_r, drain_nxt;

  // Decide the emitter's segment
  always_comb begin
    chip_last = div_r == '0;
    period_last = chip_last && (chip_r == '0);
    stopping = stop_r || !i_run;
    step = i_adc_valid && (seg_r != SEG_IDLE);

    // End a guard at the first period end whose samples cover the previous period length
    if (seg_r == SEG_GUARD) begin
      seg_end = step && (stopping || (period_last && (guard_left_r <= LENGTH_W'(1))));
    end else begin
      seg_end = step && period_last && (period_r == PERIODS_W'(1));
    end
    halt = seg_end && stopping;
    boundary = seg_end && !stopping;
    start = (seg_r == SEG_IDLE) && i_run && i_pend_valid;
    take = start || (boundary && i_pend_valid);
    new_m = take ? i_pend.cfg.m : active_cfg_r.m;
    new_chip_div = take ? i_pend.cfg.chip_div : active_cfg_r.chip_div;
    new_periods = take ? i_pend.cfg.periods : active_cfg_r.periods;
    new_diag = take ? i_pend.cfg.diag : active_cfg_r.diag;
    new_start_state = take ? i_pend.drv.start_state : active_drv_r.start_state;

    // Compare only the code bits of the polynomial, bits m and above are ignored
    code_change = (i_pend.cfg.m != active_cfg_r.m) ||
        (i_pend.cfg.chip_div != active_cfg_r.chip_div) ||
        (i_pend.cfg.phase != active_cfg_r.phase) || (i_pend.cfg.diag != active_cfg_r.diag) ||
        ((i_pend.cfg.poly & state_mask(i_pend.cfg.m)) !=
        (active_cfg_r.poly & state_mask(i_pend.cfg.m)));
    new_guard = start || (take && code_change);
    load = start || boundary;
    enter_frame = boundary && !new_guard;
  end

  // Take the pending copy
  always_comb begin
    active_cfg_nxt = active_cfg_r;
    active_drv_nxt = active_drv_r;
    active_length_nxt = active_length_r;
    if (take) begin
      active_cfg_nxt = i_pend.cfg;
      active_drv_nxt = i_pend.drv;
      active_length_nxt = period_length(i_pend.cfg.m, i_pend.cfg.chip_div);
    end
  end

  // Advance the emitter by one sample
  always_comb begin
    seg_nxt = seg_r;
    stop_nxt = stop_r;
    state_nxt = state_r;
    div_nxt = div_r;
    chip_nxt = chip_r;
    period_nxt = period_r;
    guard_left_nxt = guard_left_r;
    pattern_position_nxt = pattern_position_r;
    pattern_group_nxt = pattern_group_r;
    emit_bit_nxt = emit_r[0];

    if (seg_r != SEG_IDLE && !i_run) begin
      stop_nxt = 1'b1;
    end

    if (halt) begin
      seg_nxt = SEG_IDLE;
      stop_nxt = 1'b0;
      emit_bit_nxt = 1'b0;
    end else if (load) begin
      seg_nxt = new_guard ? SEG_GUARD : SEG_FRAME;
      state_nxt = new_start_state;
      div_nxt = div_load(new_chip_div);
      chip_nxt = chip_load(new_m);
      period_nxt = new_periods;
      guard_left_nxt = active_length_r;
      pattern_position_nxt = '0;
      pattern_group_nxt = '0;
      emit_bit_nxt = new_diag ? 1'b0 : new_start_state[0];
    end else if (step) begin
      if (guard_left_r != '0) begin
        guard_left_nxt = guard_left_r - LENGTH_W'(1);
      end
      if (chip_last) begin
        div_nxt = div_load(active_cfg_r.chip_div);
        if (pattern_position_r == PATTERN_LAST) begin
          pattern_position_nxt = '0;
          pattern_group_nxt = (pattern_group_r == PATTERN_LAST) ? '0 : pattern_group_r + 1'b1;
        end else begin
          pattern_position_nxt = pattern_position_r + 1'b1;
        end
        if (period_last) begin
          chip_nxt   = chip_load(active_cfg_r.m);
          state_nxt  = active_drv_r.start_state;
          period_nxt = period_r - PERIODS_W'(1);
        end else begin
          chip_nxt  = chip_r - STATE_W'(1);
          state_nxt = lfsr_step(state_r, active_cfg_r.poly, active_cfg_r.m);
        end
        emit_bit_nxt = active_cfg_r.diag ? pattern_bit(pattern_position_nxt, pattern_group_nxt) :
            state_nxt[0];
      end else begin
        div_nxt = div_r - DIV_W'(1);
      end
    end
  end

  // Hand each frame start to the reference side DMAX samples later
  always_comb begin
    ref_start = i_adc_valid && ref_pend_r && (ref_wait_r == '0);
    ref_pend_nxt = ref_pend_r;
    ref_wait_nxt = ref_wait_r;
    if (enter_frame) begin
      ref_pend_nxt = 1'b1;
      ref_wait_nxt = WAIT_LOAD;
    end else if (ref_start) begin
      ref_pend_nxt = 1'b0;
    end else if (i_adc_valid && ref_pend_r) begin
      ref_wait_nxt = ref_wait_r - WAIT_W'(1);
    end
  end

  // Count down until the reference side has passed the emitter's last active sample
  always_comb begin
    tail_nxt = tail_r;
    if (i_adc_valid) begin
      if (seg_r != SEG_IDLE) begin
        tail_nxt = WAIT_LOAD;
      end else if (tail_r != '0) begin
        tail_nxt = tail_r - WAIT_W'(1);
      end
    end
  end

  // Select the reference position of this sample
  // A frame is replayed from the active copy, which still holds it DMAX samples after its start
  // because every frame is longer than DMAX samples. Guards are not replayed.
  always_comb begin
    if (ref_start) begin
      ref_in_frame = 1'b1;
      ref_m = active_cfg_r.m;
      ref_chip_div = active_cfg_r.chip_div;
      ref_poly = active_cfg_r.poly;
      ref_start_state = active_drv_r.start_state;
      ref_state = active_drv_r.start_state;
      ref_div = div_load(active_cfg_r.chip_div);
      ref_chip = chip_load(active_cfg_r.m);
      ref_period = active_cfg_r.periods;
      ref_first_period = 1'b1;
    end else begin
      ref_in_frame = ref_in_frame_r;
      ref_m = ref_m_r;
      ref_chip_div = ref_chip_div_r;
      ref_poly = ref_poly_r;
      ref_start_state = ref_start_state_r;
      ref_state = ref_state_r;
      ref_div = ref_div_r;
      ref_chip = ref_chip_r;
      ref_period = ref_period_r;
      ref_first_period = ref_first_period_r;
    end
    ref_chip_last   = ref_div == '0;
    ref_period_last = ref_chip_last && (ref_chip == '0);
    ref_frame_last  = ref_period_last && (ref_period == PERIODS_W'(1));
  end

  // Form the reference step
  always_comb begin
    ref_step = '0;
    if (ref_in_frame) begin
      ref_step.accum = 1'b1;
      ref_step.frame_first = ref_start;
      ref_step.frame_last = ref_frame_last;
      ref_step.chip_last = ref_chip_last;
      ref_step.period_first = ref_first_period;
      ref_step.state = ref_state;
    end
  end

  // Advance the reference side by one sample
  always_comb begin
    ref_in_frame_nxt = ref_in_frame_r;
    ref_m_nxt = ref_m;
    ref_chip_div_nxt = ref_chip_div;
    ref_poly_nxt = ref_poly;
    ref_start_state_nxt = ref_start_state;
    ref_state_nxt = ref_state_r;
    ref_div_nxt = ref_div_r;
    ref_chip_nxt = ref_chip_r;
    ref_period_nxt = ref_period_r;
    ref_first_period_nxt = ref_first_period_r;
    if (i_adc_valid && ref_in_frame) begin
      ref_in_frame_nxt = !ref_frame_last;
      ref_state_nxt = ref_state;
      ref_div_nxt = ref_div - DIV_W'(1);
      ref_chip_nxt = ref_chip;
      ref_period_nxt = ref_period;
      ref_first_period_nxt = ref_first_period;
      if (ref_chip_last) begin
        ref_div_nxt = div_load(ref_chip_div);
        if (ref_period_last) begin
          ref_state_nxt = ref_start_state;
          ref_chip_nxt = chip_load(ref_m);
          ref_period_nxt = ref_period - PERIODS_W'(1);
          ref_first_period_nxt = 1'b0;
        end else begin
          ref_state_nxt = lfsr_step(ref_state, ref_poly, ref_m);
          ref_chip_nxt  = ref_chip - STATE_W'(1);
        end
      end
    end
  end

  // Cover the ingest pipeline behind the last reference step
  always_comb begin
    drain_nxt = drain_r;
    if (out_valid_r && out_ref_r.accum) begin
      drain_nxt = DRAIN_LOAD;
    end else if (drain_r != '0) begin
      drain_nxt = drain_r - DRAIN_W'(1);
    end
  end

  // Number the frame and copy its configuration
  always_comb begin
    frame_count_nxt = frame_count_r;
    out_cfg_nxt = out_cfg_r;
    if (stage_load_r) begin
      frame_count_nxt = frame_count_r + FRAME_NUM_W'(1);
      out_cfg_nxt.cfg = active_cfg_r;
      out_cfg_nxt.drv = active_drv_r;
      out_cfg_nxt.frame_num = frame_count_r;
    end
  end

  // Emitter registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_r <= SEG_IDLE;
      stop_r <= 1'b0;
      active_cfg_r <= '0;
      active_drv_r <= '0;
      active_length_r <= '0;
      state_r <= '0;
      div_r <= '0;
      chip_r <= '0;
      period_r <= '0;
      guard_left_r <= '0;
      pattern_position_r <= '0;
      pattern_group_r <= '0;
      emit_r <= '0;
    end else begin
      seg_r <= seg_nxt;
      stop_r <= stop_nxt;
      active_cfg_r <= active_cfg_nxt;
      active_drv_r <= active_drv_nxt;
      active_length_r <= active_length_nxt;
      state_r <= state_nxt;
      div_r <= div_nxt;
      chip_r <= chip_nxt;
      period_r <= period_nxt;
      guard_left_r <= guard_left_nxt;
      pattern_position_r <= pattern_position_nxt;
      pattern_group_r <= pattern_group_nxt;
      emit_r <= {NUM_BEAMS{emit_bit_nxt}};
    end
  end

  // Reference side registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_pend_r <= 1'b0;
      ref_wait_r <= '0;
      tail_r <= '0;
      ref_in_frame_r <= 1'b0;
      ref_m_r <= '0;
      ref_chip_div_r <= '0;
      ref_poly_r <= '0;
      ref_start_state_r <= '0;
      ref_state_r <= '0;
      ref_div_r <= '0;
      ref_chip_r <= '0;
      ref_period_r <= '0;
      ref_first_period_r <= 1'b0;
      frame_count_r <= '0;
      stage_valid_r <= 1'b0;
      stage_ref_r <= '0;
      stage_load_r <= 1'b0;
      out_valid_r <= 1'b0;
      out_ref_r <= '0;
      out_cfg_r <= '0;
      drain_r <= '0;
    end else begin
      ref_pend_r <= ref_pend_nxt;
      ref_wait_r <= ref_wait_nxt;
      tail_r <= tail_nxt;
      ref_in_frame_r <= ref_in_frame_nxt;
      ref_m_r <= ref_m_nxt;
      ref_chip_div_r <= ref_chip_div_nxt;
      ref_poly_r <= ref_poly_nxt;
      ref_start_state_r <= ref_start_state_nxt;
      ref_state_r <= ref_state_nxt;
      ref_div_r <= ref_div_nxt;
      ref_chip_r <= ref_chip_nxt;
      ref_period_r <= ref_period_nxt;
      ref_first_period_r <= ref_first_period_nxt;
      frame_count_r <= frame_count_nxt;
      stage_valid_r <= i_adc_valid;
      stage_ref_r <= ref_step;
      stage_load_r <= ref_start;
      out_valid_r <= stage_valid_r;
      out_ref_r <= stage_ref_r;
      out_cfg_r <= out_cfg_nxt;
      drain_r <= drain_nxt;
    end
  end

  // Outputs
  // Running holds three cycles past the last reference step, so that it covers the frame's
  // last chip item in the ingest unit, which has no idle output of its own
  assign o_pend_take = take;
  assign o_emit = emit_r;
  assign o_ref_valid = out_valid_r;
  assign o_ref = out_ref_r;
  assign o_ref_cfg = out_cfg_r;
  assign o_running = (seg_r != SEG_IDLE) || (tail_r != '0) || ref_pend_r || ref_in_frame_r ||
      (stage_valid_r && stage_ref_r.accum) || (out_valid_r && out_ref_r.accum) ||
      (drain_r != '0);

  // Assertions
`ifndef SYNTHESIS
  logic [31:0] check_steps_r;
  logic [CHIP_DIV_W-1:0] check_chip_steps_r;
  logic [31:0] check_frame_length;
  logic [CHIP_DIV_W-1:0] check_chip_steps;
  logic [31:0] check_steps;

  always_comb begin
    check_frame_length = 32'(o_ref_cfg.cfg.periods) * 32'(code_period(o_ref_cfg.cfg.m)) *
        32'(o_ref_cfg.cfg.chip_div);
    check_steps = o_ref.frame_first ? 32'd1 : check_steps_r + 32'd1;
    check_chip_steps = o_ref.frame_first ? CHIP_DIV_W'(1) : check_chip_steps_r + CHIP_DIV_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_steps_r <= '0;
      check_chip_steps_r <= '0;
    end else if (o_ref_valid && o_ref.accum) begin
      check_steps_r <= check_steps;
      check_chip_steps_r <= o_ref.chip_last ? '0 : check_chip_steps;
    end
  end

  a_take_needs_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pend_take |-> i_pend_valid);

  a_pending_is_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pend_take |-> int'(i_pend.cfg.m) >= M_MIN && int'(i_pend.cfg.m) <= M_LIMIT &&
                    i_pend.cfg.chip_div inside {4'd1, 4'd2, 4'd4, 4'd8} &&
                    i_pend.cfg.periods != '0);

  a_emit_bits_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_emit == '0 || o_emit == '1);

  a_emit_low_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_r == SEG_IDLE |-> o_emit == '0);

  a_emit_moves_on_samples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_adc_valid
  ) && !$past(
      start
  ) |-> $stable(
      o_emit
  ));

  a_one_frame_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enter_frame |-> !ref_pend_r);

  a_reference_follows_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_start |-> seg_r == SEG_FRAME);

  a_config_copied_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_load_r |-> seg_r == SEG_FRAME);

  a_ref_frame_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_start |-> !ref_in_frame_r);

  a_ref_cfg_changes_at_frame_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      o_ref_cfg
  ) |-> o_ref_valid && o_ref.frame_first);

  a_ref_state_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_valid && o_ref.accum |->
      o_ref.state != '0 && (o_ref.state & ~state_mask(
      o_ref_cfg.cfg.m
  )) == '0);

  a_chip_last_every_div :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_valid && o_ref.accum |->
      o_ref.chip_last == (check_chip_steps == o_ref_cfg.cfg.chip_div));

  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_valid && o_ref.accum |-> o_ref.frame_last == (check_steps == check_frame_length));

  a_frame_last_ends_chip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_valid && o_ref.frame_last |-> o_ref.chip_last);

  a_flags_only_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_valid && !o_ref.accum |-> o_ref == '0);
`endif

endmodule
