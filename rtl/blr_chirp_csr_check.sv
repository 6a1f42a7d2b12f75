// Chirp configuration check

module blr_chirp_csr_check
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS,
    parameter int N_MAX = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Snapshot of the staging copy, taken with i_start
    input logic i_start,
    input chirp_cfg_t i_cfg,

    output logic o_busy,
    output logic o_done,
    output logic o_pass,
    output chirp_cfg_t o_cfg
);

  localparam int LOG_N_LIMIT = $clog2(N_MAX);
  localparam int RING_LSB = 12;
  localparam int RING_FIELD_W = AXI_ADDR_W - RING_LSB;
  localparam int RING_SHIFT = $clog2(RING_ENTRIES);
  localparam int RING_SUM_W = RING_FIELD_W + RING_SHIFT + 1;

  // Sweep length: SKIP + N takes 13 bits, and 2R adds up to 6 more
  localparam int SPAN_W = SKIP_W + 1;
  localparam int M_W = SPAN_W + LOG_R_MAX + 1;
  localparam int BOUND_W = PHASE_W - 1;
  localparam int ACC_SUM_W = PHASE_W + 1;

  // FIR magnitude sum of 16 coefficients of up to 2^17
  localparam int MAG_W = FIR_COEF_W;
  localparam int FIR_SUM_W = MAG_W + $clog2(FIR_COEFS);
  localparam int FIR_IDX_W = $clog2(FIR_COEFS);

  // Limits
  localparam logic [PHASE_W-1:0] F_LOW = PHASE_W'(1) << 28;
  localparam logic [PHASE_W-1:0] F_HIGH = PHASE_W'(7) << 28;
  localparam logic [FIR_SUM_W-1:0] FIR_SUM_MAX = FIR_SUM_W'(1) << 16;
  localparam logic [RING_SUM_W-1:0] RING_END_MAX = RING_SUM_W'(1) << RING_FIELD_W;
  localparam logic [AXI_ADDR_W-1:0] PROFILE_UNIT = AXI_ADDR_W'(2 * NUM_CHANNELS);

  // Schedule, in cycles after the snapshot
  localparam int STEP_W = 6;
  localparam logic [STEP_W-1:0] STEP_SPAN = STEP_W'(0);
  localparam logic [STEP_W-1:0] STEP_LENGTH = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_ADD_FIRST = STEP_W'(3);
  localparam logic [STEP_W-1:0] STEP_ADD_LAST = STEP_W'(3 + M_W - 1);
  localparam logic [STEP_W-1:0] STEP_SUM_FIRST = STEP_W'(2);
  localparam logic [STEP_W-1:0] STEP_SUM_LAST = STEP_W'(FIR_COEFS + 1);
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(3 + M_W + 1);

  // The done pulse comes STEP_LAST + 2 cycles after the snapshot, within the
  // 64 cycles that software may wait
  if (int'(STEP_LAST) + 2 > 64) begin : g_too_long
    $error("configuration check longer than 64 cycles");
  end

  // Snapshot and progress
  chirp_cfg_t cfg_r;
  logic active_r;
  logic active_nxt;
  logic done_r;
  logic done_nxt;
  logic pass_r;
  logic pass_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;

  // Field rules, first stage
  logic [SPAN_W-1:0] n_size;
  logic log_n_ok_r;
  logic log_r_ok_r;
  logic sweeps_ok_r;
  logic skip_ok_r;
  logic rate_ok_r;
  logic f0_ok_r;
  logic bins_ok_r;
  logic echo_k_ok_r;
  logic [SPAN_W-1:0] span_r;
  logic [PHASE_W-1:0] bound_r;
  logic [AXI_ADDR_W-1:0] profile_r;
  logic [RING_SUM_W-1:0] ring_end_r;

  // Field rules, second and third stage
  logic [M_W-1:0] m_r;
  logic [AXI_ADDR_W-1:0] entry_r;
  logic stride_ok_r;
  logic ring_end_ok_r;

  // End frequency: RATE x (SWEEP_LEN - 1), saturated above BOUND_W bits
  logic [PHASE_W-1:0] addend_r;
  logic [ACC_SUM_W-1:0] acc_sum;
  logic [BOUND_W-1:0] acc_r;
  logic [BOUND_W-1:0] acc_nxt;
  logic acc_over_r;
  logic acc_over_nxt;
  logic chirp_ok_r;

  // FIR magnitude sum
  logic [FIR_IDX_W-1:0] fir_index;
  logic signed [FIR_COEF_W-1:0] coef_r;
  logic [MAG_W-1:0] mag_r;
  logic [FIR_SUM_W-1:0] fir_sum_r;
  logic [FIR_SUM_W-1:0] fir_sum_nxt;
  logic fir_ok_r;

  // Evaluate the field rules
  assign n_size = SPAN_W'(1) << cfg_r.log_n;

  always_ff @(posedge i_clk) begin
    log_n_ok_r <= (cfg_r.log_n >= LOG_N_W'(LOG_N_MIN)) && (cfg_r.log_n <= LOG_N_W'(LOG_N_LIMIT));
    log_r_ok_r <= (cfg_r.log_r >= LOG_R_W'(LOG_R_MIN)) && (cfg_r.log_r <= LOG_R_W'(LOG_R_MAX));
    sweeps_ok_r <= (cfg_r.sweeps != '0) && (cfg_r.sweeps <= SWEEPS_W'(SWEEPS_MAX));
    skip_ok_r <= cfg_r.skip >= SKIP_W'(SKIP_MIN);
    rate_ok_r <= cfg_r.rate != '0;
    f0_ok_r <= (cfg_r.f0 >= F_LOW) && (cfg_r.f0 <= F_HIGH);
    bins_ok_r <= ({1'b0, cfg_r.bg_hi} < (n_size >> 1)) && (cfg_r.bg_hi >= cfg_r.bg_lo);
    echo_k_ok_r <= cfg_r.echo_k != '0;
    span_r <= SPAN_W'(cfg_r.skip) + n_size;
    bound_r <= F_HIGH - cfg_r.f0;
    profile_r <= PROFILE_UNIT << cfg_r.log_n;
    ring_end_r <= RING_SUM_W'(cfg_r.ring_base) + (RING_SUM_W'(cfg_r.ring_stride) << RING_SHIFT);

    entry_r <= AXI_ADDR_W'(PROFILE_OFF) + profile_r;
    ring_end_ok_r <= ring_end_r <= RING_END_MAX;
    stride_ok_r <= {cfg_r.ring_stride, RING_LSB'(0)} >= entry_r;
  end

  // Form SWEEP_LEN - 1, then shift it out MSB first, one addend per cycle
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_LENGTH) begin
      m_r <= (M_W'(span_r) << (cfg_r.log_r + LOG_R_W'(1))) - M_W'(1);
    end else begin
      m_r <= m_r << 1;
    end
    addend_r <= m_r[M_W-1] ? cfg_r.rate : '0;
  end

  // Add the addends into the product. The bound 7 x 2^28 - F0 is below 2^31,
  // so a product that reaches 2^31 fails whatever its exact value, and the
  // product only grows.
  assign acc_sum = {1'b0, acc_r, 1'b0} + ACC_SUM_W'(addend_r);

  always_comb begin
    acc_nxt = acc_r;
    acc_over_nxt = acc_over_r;
    if (step_r == STEP_LENGTH) begin
      acc_nxt = '0;
      acc_over_nxt = 1'b0;
    end else if ((step_r >= STEP_ADD_FIRST) && (step_r <= STEP_ADD_LAST)) begin
      acc_nxt = acc_sum[BOUND_W-1:0];
      acc_over_nxt = acc_over_r || (acc_sum[ACC_SUM_W-1:BOUND_W] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    acc_r <= acc_nxt;
    acc_over_r <= acc_over_nxt;
    chirp_ok_r <= rate_ok_r && f0_ok_r && !acc_over_r && (PHASE_W'(acc_r) <= bound_r);
  end

  // Sum the FIR magnitudes, one coefficient per cycle
  assign fir_index = step_r[FIR_IDX_W-1:0];

  always_comb begin
    fir_sum_nxt = fir_sum_r;
    if (step_r == STEP_SPAN) begin
      fir_sum_nxt = '0;
    end else if ((step_r >= STEP_SUM_FIRST) && (step_r <= STEP_SUM_LAST)) begin
      fir_sum_nxt = fir_sum_r + FIR_SUM_W'(mag_r);
    end
  end

  always_ff @(posedge i_clk) begin
    coef_r <= cfg_r.fir[fir_index];
    mag_r <= coef_r < 0 ? MAG_W'(-coef_r) : MAG_W'(coef_r);
    fir_sum_r <= fir_sum_nxt;
    fir_ok_r <= fir_sum_r <= FIR_SUM_MAX;
  end

  // Step through the schedule and decide at its end
  always_comb begin
    active_nxt = active_r;
    done_nxt   = 1'b0;
    pass_nxt   = pass_r;
    step_nxt   = step_r;

    if (active_r) begin
      step_nxt = step_r + STEP_W'(1);
      if (step_r == STEP_LAST) begin
        active_nxt = 1'b0;
        done_nxt = 1'b1;
        step_nxt = step_r;
        pass_nxt = log_n_ok_r && log_r_ok_r && sweeps_ok_r && skip_ok_r && chirp_ok_r && fir_ok_r
            && bins_ok_r && echo_k_ok_r && stride_ok_r && ring_end_ok_r;
      end
    end

    // Abandon a running check on a new snapshot
    if (i_start) begin
      active_nxt = 1'b1;
      done_nxt   = 1'b0;
      step_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      done_r   <= 1'b0;
      pass_r   <= 1'b0;
      step_r   <= '0;
    end else begin
      active_r <= active_nxt;
      done_r   <= done_nxt;
      pass_r   <= pass_nxt;
      step_r   <= step_nxt;
    end
  end

  // Hold the snapshot
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cfg_r <= i_cfg;
    end
  end

  // The done cycle still counts as busy, so that a read that sees the check
  // finished also sees its outcome.
  assign o_busy = active_r || done_r;
  assign o_done = done_r;
  assign o_pass = pass_r;
  assign o_cfg  = cfg_r;

  // Assertions
  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
`ifndef SYNTHESIS
  property p_done_pulse;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done |=> !o_done;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse);

  property p_check_ends;
    @(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> step_r <= STEP_LAST;
  endproperty
  a_check_ends :
  assert property (p_check_ends);

  property p_check_latency;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_start ##1 (!i_start) [*(STEP_LAST + 1)] |=> o_done;
  endproperty
  a_check_latency :
  assert property (p_check_latency);

  property p_pass_rules;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done && o_pass |-> (o_cfg.rate != '0) && (o_cfg.f0 >= F_LOW) && (o_cfg.f0 <= F_HIGH)
        && (o_cfg.skip >= SKIP_W'(SKIP_MIN)) && (o_cfg.sweeps != '0) && (o_cfg.echo_k != '0)
        && (o_cfg.bg_hi >= o_cfg.bg_lo);
  endproperty
  a_pass_rules :
  assert property (p_pass_rules);
`endif
  // verilog_format: on

endmodule
