// Chirp NCO, sweep and frame timeline

module blr_chirp_nco
  import blr_chirp_pkg::*;
  import blr_chirp_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run state and configuration
    input logic i_run,
    input chirp_cfg_t i_cfg,
    output logic o_boundary,
    output chirp_cfg_t o_frame_cfg,

    // Transmit pins
    output logic [DAC_W-1:0] o_dac,
    output logic o_tx_en,
    output logic o_sweep,

    // Timeline and reference to the mixer, DMAX cycles behind the DAC code
    output chirp_tick_t o_tick,
    output chirp_ref_t  o_ref,

    // Drain after a stop
    input  logic i_drained,
    output logic o_idle
);

  localparam int CORDIC_TURN_W = 18;
  localparam int CORDIC_LATENCY = CORDIC_STEPS + 2;
  // Cycles from the phase register to o_dac
  localparam int DAC_LATENCY = CORDIC_LATENCY + 1;
  // Cycles from the boundary to the first sample at the phase register
  localparam int START_DELAY = NCO_LEAD - DAC_LATENCY;
  localparam int LEAD_W = $clog2(START_DELAY + 1);
  localparam int SUB_W = LOG_R_MAX + 1;
  localparam int DEC_IDX_W = SKIP_W + 1;
  localparam int LINE_ADDR_W = $clog2(DMAX);

  // Delay line word: the tick and the reference of one DAC sample
  typedef struct packed {
    chirp_tick_t tick;
    chirp_ref_t  ref_iq;
  } line_t;

  // Side data that runs with the phase through the CORDIC
  typedef struct packed {
    chirp_tick_t tick;
    logic        sweep_start;
  } side_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SEND,
    ST_DRAIN
  } state_e;

  // Timeline of the sample at the phase register
  state_e state_r, state_nxt;
  logic [LEAD_W-1:0] lead_r, lead_nxt;
  logic boundary_r, boundary_nxt;
  logic take_r;
  logic [SUB_W-1:0] sub_r, sub_nxt;
  logic [DEC_IDX_W-1:0] dec_r, dec_nxt;
  logic [SWEEP_IDX_W-1:0] sweep_r, sweep_nxt;
  logic start;
  logic dec_end;
  logic sweep_end;
  logic frame_end;
  logic decide;

  // Frame configuration and the settings of the frame being sent
  chirp_cfg_t frame_cfg_r;
  logic [PHASE_W-1:0] cur_f0_r;
  logic [PHASE_W-1:0] cur_rate_r;
  logic [SUB_W-1:0] cur_dec_mask_r;
  logic [SUB_W-1:0] cur_cic_mask_r;
  logic [SUB_W-1:0] cur_decide_r;
  logic [SKIP_W-1:0] cur_skip_r;
  logic [DEC_IDX_W-1:0] cur_dec_last_r;
  logic [SWEEP_IDX_W-1:0] cur_sweep_last_r;
  logic [SUB_W-1:0] start_dec_mask;
  logic [DEC_IDX_W-1:0] start_dec_last;

  // Phase accumulators
  logic [PHASE_W-1:0] phase_r, phase_nxt;
  logic [PHASE_W-1:0] freq_r, freq_nxt;

  // Tick of the sample at the phase register, and after the CORDIC
  chirp_tick_t tick;
  side_t side;
  side_t cordic_side;
  logic signed [REF_W-1:0] cordic_cos;
  logic signed [REF_W-1:0] cordic_sin;

  // Transmit registers
  logic [DAC_W-1:0] dac_r;
  logic tx_en_r;
  logic sweep_r_out;

  // Delay line to the mixer
  logic [LINE_ADDR_W-1:0] line_ptr_r;
  logic line_primed_r;
  logic line_rd_ok_r;
  line_t line_wr_data;
  line_t line_rd_data;
  chirp_tick_t tick_out_r;
  chirp_ref_t ref_out_r;

  // Take the frame configuration in the cycle after the boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
    end else begin
      take_r <= boundary_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_r) begin
      frame_cfg_r <= i_cfg;
    end
  end

  // Derive the frame's counter limits
  assign start_dec_mask = ~(SUB_W'('1) << (frame_cfg_r.log_r + LOG_R_W'(1)));
  assign start_dec_last = DEC_IDX_W'(frame_cfg_r.skip) + ~(DEC_IDX_W'('1) << frame_cfg_r.log_n);

  // Locate the sample in its decimated sample, sweep and frame
  assign start = (lead_r == LEAD_W'(1));
  assign dec_end = (sub_r == cur_dec_mask_r);
  assign sweep_end = dec_end && (dec_r == cur_dec_last_r);
  assign frame_end = sweep_end && (sweep_r == cur_sweep_last_r);
  assign decide = (sub_r == cur_decide_r) && (dec_r == cur_dec_last_r)
      && (sweep_r == cur_sweep_last_r);

  // Step the timeline
  always_comb begin
    state_nxt = state_r;
    lead_nxt = (lead_r != '0) ? lead_r - LEAD_W'(1) : '0;
    boundary_nxt = 1'b0;
    sub_nxt = dec_end ? '0 : sub_r + SUB_W'(1);
    dec_nxt = dec_end ? dec_r + DEC_IDX_W'(1) : dec_r;
    sweep_nxt = sweep_r;
    phase_nxt = phase_r + freq_r;
    freq_nxt = freq_r + cur_rate_r;

    unique case (state_r)
      ST_IDLE: begin
        phase_nxt = phase_r;
        freq_nxt  = freq_r;
        if (i_run && (lead_r == '0)) begin
          boundary_nxt = 1'b1;
          lead_nxt = LEAD_W'(START_DELAY);
        end
      end
      ST_SEND: begin
        if (decide && i_run) begin
          boundary_nxt = 1'b1;
          lead_nxt = LEAD_W'(START_DELAY);
        end
        if (sweep_end) begin
          dec_nxt   = '0;
          sweep_nxt = sweep_r + SWEEP_IDX_W'(1);
          phase_nxt = '0;
          freq_nxt  = cur_f0_r;
        end
        if (frame_end) begin
          state_nxt = ST_DRAIN;
        end
      end
      default: begin
        if (i_drained) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase

    if (start) begin
      state_nxt = ST_SEND;
      sub_nxt   = '0;
      dec_nxt   = '0;
      sweep_nxt = '0;
      phase_nxt = '0;
      freq_nxt  = frame_cfg_r.f0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      lead_r <= '0;
      boundary_r <= 1'b0;
      sub_r <= '0;
      dec_r <= '0;
      sweep_r <= '0;
      phase_r <= '0;
      freq_r <= '0;
    end else begin
      state_r <= state_nxt;
      lead_r <= lead_nxt;
      boundary_r <= boundary_nxt;
      sub_r <= sub_nxt;
      dec_r <= dec_nxt;
      sweep_r <= sweep_nxt;
      phase_r <= phase_nxt;
      freq_r <= freq_nxt;
    end
  end

  // Hold the frame's settings from its first sample to the next start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_f0_r <= '0;
      cur_rate_r <= '0;
      cur_dec_mask_r <= '1;
      cur_cic_mask_r <= '1;
      cur_decide_r <= '1;
      cur_skip_r <= '0;
      cur_dec_last_r <= '0;
      cur_sweep_last_r <= '0;
    end else if (start) begin
      cur_f0_r <= frame_cfg_r.f0;
      cur_rate_r <= frame_cfg_r.rate;
      cur_dec_mask_r <= start_dec_mask;
      cur_cic_mask_r <= start_dec_mask >> 1;
      cur_decide_r <= start_dec_mask - SUB_W'(START_DELAY);
      cur_skip_r <= frame_cfg_r.skip;
      cur_dec_last_r <= start_dec_last;
      cur_sweep_last_r <= SWEEP_IDX_W'(frame_cfg_r.sweeps - SWEEPS_W'(1));
    end
  end

  // Tick and tag of the sample
  always_comb begin
    tick = '0;
    tick.tick = (state_r != ST_IDLE);
    tick.in_frame = (state_r == ST_SEND);
    tick.frame_start = tick.in_frame && (sweep_r == '0) && (dec_r == '0) && (sub_r == '0);
    tick.frame_end = tick.in_frame && frame_end;
    tick.cic_dump = tick.tick && ((sub_r & cur_cic_mask_r) == cur_cic_mask_r);
    tick.fir_dump = tick.tick && dec_end;
    if (tick.fir_dump && tick.in_frame) begin
      tick.tag.record = (dec_r >= DEC_IDX_W'(cur_skip_r));
      tick.tag.index = INDEX_W'(dec_r - DEC_IDX_W'(cur_skip_r));
      tick.tag.first_sweep = (sweep_r == '0);
      tick.tag.last_sweep = (sweep_r == cur_sweep_last_r);
      tick.tag.frame_first = (sweep_r == '0) && (dec_r == '0);
      tick.tag.frame_last = frame_end;
    end
  end

  assign side.tick = tick;
  assign side.sweep_start = tick.in_frame && (dec_r == '0) && (sub_r == '0);

  // Sine and cosine
  blr_chirp_cordic #(
      .SIDE_W($bits(side_t))
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_turn (phase_r[PHASE_W-1-:CORDIC_TURN_W]),
      .i_side (side),
      .o_cos  (cordic_cos),
      .o_sin  (cordic_sin),
      .o_side (cordic_side)
  );

  // Drive the DAC, mid-scale outside sweeps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dac_r <= DAC_MID;
      tx_en_r <= 1'b0;
      sweep_r_out <= 1'b0;
    end else begin
      dac_r <= cordic_side.tick.in_frame ? {~cordic_sin[REF_W-1], cordic_sin[REF_W-2:2]} : DAC_MID;
      tx_en_r <= cordic_side.tick.in_frame;
      sweep_r_out <= cordic_side.sweep_start;
    end
  end

  assign o_dac = dac_r;
  assign o_tx_en = tx_en_r;
  assign o_sweep = sweep_r_out;

  // Delay the tick and the reference by DMAX
  // The word written in cycle w goes out of the register in cycle w + DMAX + 1, one cycle after
  // its DAC code, so the read address runs one entry ahead of the write address.
  assign line_wr_data.tick = cordic_side.tick;
  assign line_wr_data.ref_iq.cos = cordic_cos;
  assign line_wr_data.ref_iq.sin = cordic_sin;

  blr_ram_1r1w #(
      .WIDTH($bits(line_t)),
      .DEPTH(DMAX)
  ) u_line (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(line_ptr_r + LINE_ADDR_W'(1)),
      .o_rd_data(line_rd_data),
      .i_wr_en  (1'b1),
      .i_wr_addr(line_ptr_r),
      .i_wr_data(line_wr_data)
  );

  // Trust the line once every entry was written after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_ptr_r <= '0;
      line_primed_r <= 1'b0;
      line_rd_ok_r <= 1'b0;
      tick_out_r <= '0;
    end else begin
      line_ptr_r <= line_ptr_r + LINE_ADDR_W'(1);
      line_primed_r <= line_primed_r || (line_ptr_r == '1);
      line_rd_ok_r <= line_primed_r || (line_ptr_r == '1);
      tick_out_r <= line_rd_ok_r ? line_rd_data.tick : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_out_r <= line_rd_data.ref_iq;
  end

  assign o_tick = tick_out_r;
  assign o_ref = ref_out_r;
  assign o_boundary = boundary_r;
  assign o_frame_cfg = frame_cfg_r;
  assign o_idle = (state_r == ST_IDLE) && (lead_r == '0);

`ifndef SYNTHESIS
  // Assertions

  a_boundary_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_boundary |-> ##NCO_LEAD o_sweep)
  else $error("blr_chirp_nco: first sweep strobe not NCO_LEAD cycles after the boundary");

  a_no_start_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> state_r != ST_DRAIN)
  else $error("blr_chirp_nco: frame start during a drain");

  a_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && (state_r == ST_SEND) |-> frame_end)
  else $error("blr_chirp_nco: next frame not aligned to the end of the frame");

  a_frame_ends_on_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_SEND) && frame_end && (lead_r != '0) |-> start);

  a_dac_mid_while_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tx_en |-> o_dac == DAC_MID)
  else $error("blr_chirp_nco: DAC code off mid-scale while transmit is off");

  a_sweep_while_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sweep |-> o_tx_en);

  a_dumps_on_ticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_tick.cic_dump || o_tick.tick) && (!o_tick.fir_dump || o_tick.cic_dump))
  else $error("blr_chirp_nco: dump outside a tick or FIR dump without CIC dump");

  a_tag_with_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tick.fir_dump |-> o_tick.tag == '0);

  a_frame_cfg_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> (frame_cfg_r.log_r >= LOG_R_W'(LOG_R_MIN)) && (frame_cfg_r.log_r <= LOG_R_W'(LOG_R_MAX))
    && (frame_cfg_r.sweeps != '0) && (frame_cfg_r.skip >= SKIP_W'(SKIP_MIN)));
`endif

endmodule
