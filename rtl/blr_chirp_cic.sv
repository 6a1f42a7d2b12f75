// CIC decimator

module blr_chirp_cic
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Products from the mixer, I in [c][0] and Q in [c][1]
    // The integrators run on every tick, so in_frame and frame_end are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input chirp_tick_t i_tick,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] i_iq,

    // Decimation of the frame, taken at its first tick
    input logic [LOG_R_W-1:0] i_log_r,

    // Decimated outputs, one per CIC dump
    output logic o_valid,
    output logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] o_c,
    output logic o_fir_dump,
    output chirp_tag_t o_tag
);

  // Each 41-bit register is split in a low and a high half, and the high half adds the carry
  // of the low half one cycle later.
  localparam int LO_W = 21;
  localparam int HI_W = CIC_W - LO_W;
  // Integrator lows at stages 0 to 4, comb lows at 5 to 9, the last comb high at 10, output at 11
  localparam int COMB_START = CIC_ORDER;
  localparam int ROUND_STAGE = 2 * CIC_ORDER + 1;
  localparam int LATENCY = ROUND_STAGE + 1;
  localparam int FIELD_W = MIX_W + 2;
  localparam int SHIFT_W = 5;

  // What travels with a dump to the output
  typedef struct packed {
    logic fir_dump;
    logic [LOG_R_W-1:0] log_r;
    chirp_tag_t tag;
  } dump_t;

  logic [LOG_R_W-1:0] log_r_r;
  logic [CIC_ORDER:0] tick_r;
  logic [LATENCY:0] dump_r;
  dump_t dump_info_r[LATENCY+1];
  logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] c_r;
  logic valid_r;

  // Round the comb output to 16 bits: (v + 2^(s-1)) >> s with s = 5 LOG_R
  function automatic logic [MIX_W-1:0] round_output(input logic [CIC_W-1:0] value,
                                                    input logic [LOG_R_W-1:0] log_r);
    logic [SHIFT_W-1:0] shift;
    logic signed [FIELD_W-1:0] field;
    shift = SHIFT_W'(CIC_ORDER) * SHIFT_W'(log_r) - SHIFT_W'(1);
    field = FIELD_W'($signed(value) >>> shift);
    field = field + FIELD_W'(1);
    round_output = MIX_W'(field >>> 1);
  endfunction

  // Take the frame's decimation with its first tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_r_r <= LOG_R_W'(LOG_R_MIN);
    end else if (i_tick.frame_start) begin
      log_r_r <= i_log_r;
    end
  end

  // Ticks and dumps along the stages
  assign tick_r[0] = i_tick.tick;
  assign dump_r[0] = i_tick.cic_dump;
  assign dump_info_r[0].fir_dump = i_tick.fir_dump;
  assign dump_info_r[0].log_r = log_r_r;
  assign dump_info_r[0].tag = i_tick.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r[CIC_ORDER:1] <= '0;
      dump_r[LATENCY:1]   <= '0;
    end else begin
      tick_r[CIC_ORDER:1] <= tick_r[CIC_ORDER-1:0];
      dump_r[LATENCY:1]   <= dump_r[LATENCY-1:0];
    end
  end

  for (genvar stage = 0; stage < LATENCY; stage++) begin : g_info
    always_ff @(posedge i_clk) begin
      if (dump_r[stage]) begin
        dump_info_r[stage+1] <= dump_info_r[stage];
      end
    end
  end

  // One integrator and comb chain per component of every channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic [CIC_W-1:0] product;
      logic [CIC_ORDER:0][LO_W-1:0] in_lo;
      logic [CIC_ORDER:0][HI_W-1:0] in_hi;
      logic [HI_W-1:0] product_hi_r;
      logic [CIC_ORDER:0][LO_W-1:0] comb_in_lo;
      logic [CIC_ORDER:0][HI_W-1:0] comb_in_hi;

      assign product  = CIC_W'($signed(i_iq[c][part]));
      assign in_lo[0] = product[LO_W-1:0];

      always_ff @(posedge i_clk) begin
        product_hi_r <= product[CIC_W-1:LO_W];
      end

      assign in_hi[0] = product_hi_r;

      // Integrators: the low half on the tick, the high half a cycle later
      for (genvar order = 0; order < CIC_ORDER; order++) begin : g_integrator
        logic [LO_W-1:0] lo_r;
        logic [HI_W-1:0] hi_r;
        logic carry_r;
        logic [LO_W:0] lo_sum;

        assign lo_sum = {1'b0, lo_r} + {1'b0, in_lo[order]};

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            lo_r <= '0;
            carry_r <= 1'b0;
          end else if (tick_r[order]) begin
            lo_r <= lo_sum[LO_W-1:0];
            carry_r <= lo_sum[LO_W];
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            hi_r <= '0;
          end else if (tick_r[order+1]) begin
            hi_r <= hi_r + in_hi[order] + HI_W'(carry_r);
          end
        end

        assign in_lo[order+1] = lo_r;
        assign in_hi[order+1] = hi_r;
      end

      // Combs at the dumps, split the same way
      assign comb_in_lo[0] = in_lo[CIC_ORDER];
      assign comb_in_hi[0] = in_hi[CIC_ORDER];

      for (genvar order = 0; order < CIC_ORDER; order++) begin : g_comb
        logic [LO_W-1:0] delay_lo_r;
        logic [HI_W-1:0] delay_hi_r;
        logic [LO_W-1:0] diff_lo_r;
        logic [HI_W-1:0] diff_hi_r;
        logic borrow_r;
        logic [LO_W:0] lo_diff;

        assign lo_diff = {1'b0, comb_in_lo[order]} - {1'b0, delay_lo_r};

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            delay_lo_r <= '0;
            diff_lo_r  <= '0;
            borrow_r   <= 1'b0;
          end else if (dump_r[COMB_START+order]) begin
            delay_lo_r <= comb_in_lo[order];
            diff_lo_r  <= lo_diff[LO_W-1:0];
            borrow_r   <= lo_diff[LO_W];
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            delay_hi_r <= '0;
            diff_hi_r  <= '0;
          end else if (dump_r[COMB_START+order+1]) begin
            delay_hi_r <= comb_in_hi[order];
            diff_hi_r  <= comb_in_hi[order] - delay_hi_r - HI_W'(borrow_r);
          end
        end

        assign comb_in_lo[order+1] = diff_lo_r;
        assign comb_in_hi[order+1] = diff_hi_r;
      end

      // Remove the gain
      always_ff @(posedge i_clk) begin
        if (dump_r[ROUND_STAGE]) begin
          c_r[c][part] <= round_output({comb_in_hi[CIC_ORDER], comb_in_lo[CIC_ORDER]},
                                       dump_info_r[ROUND_STAGE].log_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= dump_r[ROUND_STAGE];
    end
  end

  assign o_valid = valid_r;
  assign o_c = c_r;
  assign o_fir_dump = dump_info_r[LATENCY].fir_dump;
  assign o_tag = dump_info_r[LATENCY].tag;

`ifndef SYNTHESIS
  // Assertions

  // Ticks since the last CIC dump, and CIC dumps since the last FIR dump
  logic [LOG_R_MAX-1:0] check_ticks_r;
  logic check_odd_r;
  logic [LOG_R_W-1:0] check_log_r;
  logic [LOG_R_MAX-1:0] check_mask;

  assign check_log_r = i_tick.frame_start ? i_log_r : log_r_r;
  assign check_mask  = ~(LOG_R_MAX'('1) << check_log_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_ticks_r <= '0;
      check_odd_r   <= 1'b0;
    end else if (i_tick.tick) begin
      if (i_tick.cic_dump) begin
        check_ticks_r <= '0;
        check_odd_r   <= !check_odd_r && !i_tick.frame_start;
      end else begin
        check_ticks_r <= i_tick.frame_start ? LOG_R_MAX'(1) : check_ticks_r + LOG_R_MAX'(1);
        if (i_tick.frame_start) begin
          check_odd_r <= 1'b0;
        end
      end
    end
  end

  a_dumps_on_ticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_tick.cic_dump || i_tick.tick) && (!i_tick.fir_dump || i_tick.cic_dump))
  else $error("blr_chirp_cic: dump outside a tick or FIR dump without CIC dump");

  a_dump_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tick.cic_dump && !i_tick.frame_start |-> check_ticks_r == check_mask)
  else $error("blr_chirp_cic: CIC dumps not R ticks apart");

  a_fir_dump_every_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tick.cic_dump |-> i_tick.fir_dump == check_odd_r)
  else $error("blr_chirp_cic: FIR dump not on every second CIC dump");

  a_tag_with_fir_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tick.fir_dump |-> i_tick.tag == '0);

  a_decimation_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tick.frame_start |-> (i_log_r >= LOG_R_W'(LOG_R_MIN)) && (i_log_r <= LOG_R_W'(LOG_R_MAX)));

  a_dumps_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_r[0] |=> !dump_r[0] [* (1 << LOG_R_MIN) - 1]);
`endif

endmodule
