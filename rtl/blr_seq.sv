// Bichir-LRP code sequencer

module blr_seq
  import blr_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_run,
    input  logic                           i_pend_valid,
    // The frame number of the pending copy is not read, the reference side numbers frames
    /* verilator lint_off UNUSEDSIGNAL */
    input  blr_frame_cfg_t                 i_pend,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_pend_take,
    output logic                           o_running,
    output logic           [NUM_BEAMS-1:0] o_emit,
    output blr_ref_t                       o_ref,
    output blr_frame_cfg_t                 o_ref_cfg
);

  localparam int DIV_W = CHIP_DIV_W - 1;
  localparam int LENGTH_W = STATE_W + DIV_W;
  localparam int PATTERN_W = 4;
  localparam logic [PATTERN_W-1:0] PATTERN_LAST = 4'd9;
  localparam int WAIT_W = $clog2(DMAX + 1);
  localparam logic [WAIT_W-1:0] WAIT_LOAD = WAIT_W'(DMAX);
  localparam logic [WAIT_W-1:0] REF_WAIT_LOAD = WAIT_W'(DMAX - 1);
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

  // Emitter position
  typedef struct packed {
    seg_e seg;
    logic stop;
    logic [STATE_W-1:0] state;
    logic [DIV_W-1:0] div;
    logic [STATE_W-1:0] chip;
    logic [PERIODS_W-1:0] period;
    logic [LENGTH_W-1:0] guard_left;
    logic [PATTERN_W-1:0] pattern_position;
    logic [PATTERN_W-1:0] pattern_group;
  } emitter_t;

  // Reference position
  typedef struct packed {
    logic in_frame;
    logic [M_W-1:0] m;
    logic [CHIP_DIV_W-1:0] chip_div;
    logic [STATE_W-1:0] poly;
    logic [STATE_W-1:0] start_state;
    logic [STATE_W-1:0] state;
    logic [DIV_W-1:0] div;
    logic [STATE_W-1:0] chip;
    logic [PERIODS_W-1:0] period;
    logic first_period;
  } ref_pos_t;

  // Emitter side
  emitter_t emitter_r, emitter_nxt;
  emitter_t emitter_hold;
  emitter_t emitter_load;
  emitter_t emitter_step;
  blr_cfg_t active_cfg_r, active_cfg_nxt;
  blr_derived_t active_drv_r, active_drv_nxt;
  logic [LENGTH_W-1:0] active_length_r, active_length_nxt;
  logic [NUM_BEAMS-1:0] emit_r;
  logic emit_hold;
  logic emit_load;
  logic emit_step;
  logic emit_bit_nxt;

  logic emitting;
  logic chip_last;
  logic period_last;
  logic stopping;
  logic seg_done;
  logic boundary;
  logic start;
  logic take;
  logic load_take;
  logic new_guard;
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
  ref_pos_t ref_r, ref_nxt;
  ref_pos_t ref_start_pos;
  ref_pos_t ref_pos;
  ref_pos_t ref_advance;
  logic ref_period_last;
  blr_ref_t ref_step;
  logic [FRAME_NUM_W-1:0] frame_count_r, frame_count_nxt;

  // Reference output pipeline
  blr_ref_t stage_ref_r;
  logic stage_load_r;
  blr_ref_t out_ref_r;
  blr_frame_cfg_t out_cfg_r, out_cfg_nxt;
  logic [DRAIN_W-1:0] drain_r, drain_nxt;

  // Form the reference step of a position
  function automatic blr_ref_t position_step(
      input logic in_frame, input logic first, input logic [DIV_W-1:0] div,
      input logic [STATE_W-1:0] chip, input logic [PERIODS_W-1:0] period, input logic first_period,
      input logic [STATE_W-1:0] state);
    position_step = '0;
    if (in_frame) begin
      position_step.accum = 1'b1;
      position_step.frame_first = first;
      position_step.frame_last = (div == '0) && (chip == '0) && (period == PERIODS_W'(1));
      position_step.chip_last = div == '0;
      position_step.period_first = first_period;
      position_step.state = state;
    end
  endfunction

  // Decide the emitter's segment
  always_comb begin
    emitting = emitter_r.seg != SEG_IDLE;
    chip_last = emitter_r.div == '0;
    period_last = chip_last && (emitter_r.chip == '0);
    stopping = emitter_r.stop || !i_run;

    // End a guard at the first period end whose cycles cover the previous period length
    if (emitter_r.seg == SEG_GUARD) begin
      seg_done = stopping || (period_last && (emitter_r.guard_left <= LENGTH_W'(1)));
    end else begin
      seg_done = emitting && period_last && (emitter_r.period == PERIODS_W'(1));
    end
    boundary = seg_done && !stopping;
    start = !emitting && i_run && i_pend_valid;
    take = start || (boundary && i_pend_valid);

    // A load comes from a start or a boundary, never both, so the pending flag alone selects its copy
    load_take = start || i_pend_valid;
    new_m = load_take ? i_pend.cfg.m : active_cfg_r.m;
    new_chip_div = load_take ? i_pend.cfg.chip_div : active_cfg_r.chip_div;
    new_periods = load_take ? i_pend.cfg.periods : active_cfg_r.periods;
    new_diag = load_take ? i_pend.cfg.diag : active_cfg_r.diag;
    new_start_state = load_take ? i_pend.drv.start_state : active_drv_r.start_state;

    // Compare only the code bits of the polynomial, bits m and above are ignored
    code_change = (i_pend.cfg.m != active_cfg_r.m) ||
        (i_pend.cfg.chip_div != active_cfg_r.chip_div) ||
        (i_pend.cfg.phase != active_cfg_r.phase) || (i_pend.cfg.diag != active_cfg_r.diag) ||
        ((i_pend.cfg.poly & state_mask(i_pend.cfg.m)) !=
        (active_cfg_r.poly & state_mask(i_pend.cfg.m)));
    new_guard = start || (i_pend_valid && code_change);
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

  // Hold the emitter and note a stop request
  always_comb begin
    emitter_hold = emitter_r;
    emit_hold = emit_r[0];
    if (emitting && !i_run) begin
      emitter_hold.stop = 1'b1;
    end
  end

  // Load a guard or a frame
  always_comb begin
    emitter_load = emitter_hold;
    emitter_load.seg = new_guard ? SEG_GUARD : SEG_FRAME;
    emitter_load.state = new_start_state;
    emitter_load.div = div_load(new_chip_div);
    emitter_load.chip = chip_load(new_m);
    emitter_load.period = new_periods;
    emitter_load.guard_left = active_length_r;
    emitter_load.pattern_position = '0;
    emitter_load.pattern_group = '0;
    emit_load = new_diag ? 1'b0 : new_start_state[0];
  end

  // Step the emitter's counters by one cycle
  always_comb begin
    emitter_step = emitter_hold;
    emit_step = emit_hold;
    if (emitting) begin
      if (emitter_r.guard_left != '0) begin
        emitter_step.guard_left = emitter_r.guard_left - LENGTH_W'(1);
      end
      if (chip_last) begin
        emitter_step.div = div_load(active_cfg_r.chip_div);
        if (emitter_r.pattern_position == PATTERN_LAST) begin
          emitter_step.pattern_position = '0;
          emitter_step.pattern_group = (emitter_r.pattern_group == PATTERN_LAST) ? '0 :
              emitter_r.pattern_group + 1'b1;
        end else begin
          emitter_step.pattern_position = emitter_r.pattern_position + 1'b1;
        end
        if (period_last) begin
          emitter_step.chip   = chip_load(active_cfg_r.m);
          emitter_step.state  = active_drv_r.start_state;
          emitter_step.period = emitter_r.period - PERIODS_W'(1);
        end else begin
          emitter_step.chip  = emitter_r.chip - STATE_W'(1);
          emitter_step.state = lfsr_step(emitter_r.state, active_cfg_r.poly, active_cfg_r.m);
        end
        emit_step = active_cfg_r.diag ? pattern_bit(
            emitter_step.pattern_position, emitter_step.pattern_group) : emitter_step.state[0];
      end else begin
        emitter_step.div = emitter_r.div - DIV_W'(1);
      end
    end
  end

  // Advance the emitter by one cycle
  // A halt leaves the counters loaded or stepped, which is harmless because the next load sets them
  // all. Holding them instead would put the late halt decision into the carry chains.
  always_comb begin
    if (seg_done || start) begin
      emitter_nxt  = emitter_load;
      emit_bit_nxt = emit_load;
    end else begin
      emitter_nxt  = emitter_step;
      emit_bit_nxt = emit_step;
    end
    if (seg_done && stopping) begin
      emitter_nxt.seg = SEG_IDLE;
      emitter_nxt.stop = 1'b0;
      emit_bit_nxt = 1'b0;
    end
  end

  // Hand each frame start to the reference side
  always_comb begin
    ref_start = ref_pend_r && (ref_wait_r == '0);
    ref_pend_nxt = ref_pend_r;
    ref_wait_nxt = ref_wait_r;
    if (enter_frame) begin
      ref_pend_nxt = 1'b1;
      ref_wait_nxt = REF_WAIT_LOAD;
    end else if (ref_start) begin
      ref_pend_nxt = 1'b0;
    end else if (ref_pend_r) begin
      ref_wait_nxt = ref_wait_r - WAIT_W'(1);
    end
  end

  // Count down until the reference side has passed the emitter's last active cycle
  always_comb begin
    tail_nxt = tail_r;
    if (emitting) begin
      tail_nxt = WAIT_LOAD;
    end else if (tail_r != '0) begin
      tail_nxt = tail_r - WAIT_W'(1);
    end
  end

  // Select the reference position
  // A frame is replayed from the active copy, which still holds it DMAX cycles after its start
  // because every frame is longer than DMAX cycles. Guards are not replayed.
  always_comb begin
    ref_start_pos.in_frame = 1'b1;
    ref_start_pos.m = active_cfg_r.m;
    ref_start_pos.chip_div = active_cfg_r.chip_div;
    ref_start_pos.poly = active_cfg_r.poly;
    ref_start_pos.start_state = active_drv_r.start_state;
    ref_start_pos.state = active_drv_r.start_state;
    ref_start_pos.div = div_load(active_cfg_r.chip_div);
    ref_start_pos.chip = chip_load(active_cfg_r.m);
    ref_start_pos.period = active_cfg_r.periods;
    ref_start_pos.first_period = 1'b1;
    ref_pos = ref_start ? ref_start_pos : ref_r;
  end

  // Form the reference step
  assign ref_step = position_step(
      ref_pos.in_frame,
      ref_start,
      ref_pos.div,
      ref_pos.chip,
      ref_pos.period,
      ref_pos.first_period,
      ref_pos.state
  );

  // Advance the reference side by one cycle
  always_comb begin
    ref_period_last = ref_step.chip_last && (ref_pos.chip == '0);
    ref_advance = ref_pos;
    ref_advance.in_frame = !ref_step.frame_last;
    ref_advance.div = ref_pos.div - DIV_W'(1);
    if (ref_step.chip_last) begin
      ref_advance.div = div_load(ref_pos.chip_div);
      if (ref_period_last) begin
        ref_advance.state = ref_pos.start_state;
        ref_advance.chip = chip_load(ref_pos.m);
        ref_advance.period = ref_pos.period - PERIODS_W'(1);
        ref_advance.first_period = 1'b0;
      end else begin
        ref_advance.state = lfsr_step(ref_pos.state, ref_pos.poly, ref_pos.m);
        ref_advance.chip  = ref_pos.chip - STATE_W'(1);
      end
    end
  end

  // Step only within a frame
  assign ref_nxt = ref_pos.in_frame ? ref_advance : ref_r;

  // Cover the ingest pipeline behind the last reference step
  always_comb begin
    drain_nxt = drain_r;
    if (out_ref_r.accum) begin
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
      emitter_r <= '0;
      active_cfg_r <= '0;
      active_drv_r <= '0;
      active_length_r <= '0;
      emit_r <= '0;
    end else begin
      emitter_r <= emitter_nxt;
      active_cfg_r <= active_cfg_nxt;
      active_drv_r <= active_drv_nxt;
      active_length_r <= active_length_nxt;
      emit_r <= {NUM_BEAMS{emit_bit_nxt}};
    end
  end

  // Reference side registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_pend_r <= 1'b0;
      ref_wait_r <= '0;
      tail_r <= '0;
      ref_r <= '0;
      frame_count_r <= '0;
      stage_ref_r <= '0;
      stage_load_r <= 1'b0;
      out_ref_r <= '0;
      out_cfg_r <= '0;
      drain_r <= '0;
    end else begin
      ref_pend_r <= ref_pend_nxt;
      ref_wait_r <= ref_wait_nxt;
      tail_r <= tail_nxt;
      ref_r <= ref_nxt;
      frame_count_r <= frame_count_nxt;
      stage_ref_r <= ref_step;
      stage_load_r <= ref_start;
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
  assign o_ref = out_ref_r;
  assign o_ref_cfg = out_cfg_r;
  assign o_running = emitting || (tail_r != '0) || ref_pend_r || ref_r.in_frame ||
      stage_ref_r.accum || out_ref_r.accum || (drain_r != '0);

  // Assertions
`ifndef SYNTHESIS
  logic [31:0] check_steps_r;
  logic [CHIP_DIV_W-1:0] check_chip_steps_r;
  logic [31:0] check_frame_length;
  logic [CHIP_DIV_W-1:0] check_chip_steps;
  logic [31:0] check_steps;
  logic [31:0] check_emit_cycles_r;
  logic [31:0] check_emit_cycles;
  logic [31:0] check_emit_length;
  logic check_emit_end;
  logic past_rst_n_r;

  // Sample the reset for the properties that look one cycle back
  // After a reset of one cycle, their look back still sees the state from before it, so they skip
  // that cycle. disable iff takes current values, so they read this register through $sampled.
  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
  end

  // Count the cycles of each frame on the emitter
  always_comb begin
    check_emit_cycles = check_emit_cycles_r + 32'd1;
    check_emit_length = 32'(active_cfg_r.periods) * 32'(code_period(active_cfg_r.m)) *
        32'(active_cfg_r.chip_div);
    check_emit_end = (emitter_r.seg == SEG_FRAME) && seg_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (emitter_r.seg != SEG_FRAME) || seg_done) begin
      check_emit_cycles_r <= '0;
    end else begin
      check_emit_cycles_r <= check_emit_cycles;
    end
  end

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
    end else if (o_ref.accum) begin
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emitter_r.seg == SEG_IDLE |-> o_emit == '0);

  a_reference_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enter_frame |-> ##(REF_WAIT_LOAD + 1) ref_start);

  a_emitter_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_emit_end |-> check_emit_cycles == check_emit_length);

  a_one_frame_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enter_frame |-> !ref_pend_r);

  a_reference_follows_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ref_start |-> emitter_r.seg == SEG_FRAME);

  a_config_copied_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_load_r |-> emitter_r.seg == SEG_FRAME);

  a_ref_frame_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_start |-> !ref_r.in_frame);

  // Verible splits system calls inside properties, so this one keeps its own layout.
  // verilog_format: off
  a_ref_cfg_changes_at_frame_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_rst_n_r))
    !$stable(o_ref_cfg) |-> o_ref.frame_first);
  // verilog_format: on

  a_ref_state_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref.accum |->
      o_ref.state != '0 && (o_ref.state & ~state_mask(
      o_ref_cfg.cfg.m
  )) == '0);

  a_chip_last_every_div :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref.accum |->
      o_ref.chip_last == (check_chip_steps == o_ref_cfg.cfg.chip_div));

  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref.accum |-> o_ref.frame_last == (check_steps == check_frame_length));

  a_frame_last_ends_chip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref.frame_last |-> o_ref.chip_last);

  a_flags_only_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ref.accum |-> o_ref == '0);
`endif

endmodule
