// Output pass, profiles and headers

module blr_post_out
  import blr_pkg::*;
  import blr_post_pkg::*;
#(
    parameter int BLR_ECHO  = 1,
    parameter int BLR_RCORR = 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_frame_valid,
    input  logic                          i_diag,
    input  logic          [      M_W-1:0] i_m,
    // The threshold goes to the echo detector only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [ ECHO_K_W-1:0] i_echo_k,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_stage_done,
    output logic                          o_slot_free,
    input  logic                          i_lag_valid,
    input  blr_lag_t                      i_lag,
    output logic                          o_lag_ready,
    input  logic                          i_res_valid,
    input  blr_post_res_t                 i_res,
    output logic                          o_res_take,
    input  logic                          i_noise_valid,
    input  logic          [NOISE_Q_W-1:0] i_noise_q,
    output logic                          o_noise_take,
    output logic                          o_prof_valid,
    output blr_prof_t                     o_prof,
    input  logic                          i_prof_ready,
    output logic                          o_hdr_valid,
    output blr_hdr_t                      o_hdr,
    input  logic                          i_hdr_ready,
    output logic                          o_idle
);

  localparam int FIFO_DEPTH = 16;
  localparam int CREDIT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_WAIT,
    OUT_RUN,
    OUT_DRAIN,
    OUT_HDR
  } out_state_e;

  typedef struct packed {
    logic last;
    logic [LAG_W-1:0] lag;
    logic signed [XF_W-1:0] value;
    logic signed [V_INT_W-1:0] v_int;
  } out_tag_t;

  out_state_e state_r, state_nxt;
  logic [BEAM_W-1:0] beam_r, beam_nxt;
  logic first_r, first_nxt;
  logic accept;
  logic beam_load;
  logic diag_load;
  logic hdr_load;
  logic tail;
  logic tail_seen_r, tail_seen_nxt;
  logic [CREDIT_W-1:0] credit_r, credit_nxt;

  // Beam constants
  logic diag_r;
  logic signed [V_INT_W-1:0] mean_ceil_r;
  logic [FRAC_W-1:0] v_frac_r;
  logic [SHIFT1_W-1:0] shift1_r;
  // The range-corrected shift is unused without range correction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHIFT2_W-1:0] shift2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  blr_hdr_t hdr_stage_r;

  // Pipeline
  logic in_valid_r;
  logic signed [XF_W-1:0] in_value_r;
  logic [LAG_W-1:0] in_lag_r;
  logic in_last_r;
  logic d_valid_r;
  logic signed [XF_W-1:0] d_value_r;
  logic [LAG_W-1:0] d_lag_r;
  logic d_last_r;
  logic signed [V_INT_W-1:0] v_int;
  logic v_valid_r;
  logic v_last_r;
  logic [LAG_W-1:0] v_lag_r;
  logic signed [XF_W-1:0] v_value_r;
  out_tag_t v_tag;
  logic m_valid;
  out_tag_t m_tag;
  logic [ROUND_LAT-1:0] r_valid_r;
  out_tag_t r_tag_r[ROUND_LAT];
  logic signed [MANT_W-1:0] mant1, mant2;
  logic fits1, fits2;
  logic [MANT_W-1:0] m1_word, m2_word;
  blr_prof_t prof_word;

  // Queue and header
  logic push;
  logic pop;
  logic prof_valid;
  logic prof_empty;
  blr_prof_t prof_out;
  logic hdr_full_r, hdr_full_nxt;
  logic hdr_frame_end_r;
  blr_hdr_t hdr_r;
  logic [1:0] lasts_r, lasts_nxt;
  logic hdr_fire;

  // Echo detector
  logic echo_done;
  blr_echo_list_t echo_list;
  logic echo_done_r, echo_done_nxt;
  blr_echo_list_t echo_list_r;

  assign accept = i_lag_valid && o_lag_ready;

  // Sequence the beams
  always_comb begin
    state_nxt = state_r;
    beam_nxt = beam_r;
    first_nxt = first_r;
    tail_seen_nxt = tail_seen_r || tail;
    beam_load = 1'b0;
    diag_load = 1'b0;
    hdr_load = 1'b0;
    o_stage_done = 1'b0;
    unique case (state_r)
      OUT_IDLE: begin
        if (i_frame_valid) begin
          state_nxt = OUT_WAIT;
          beam_nxt  = '0;
        end
      end
      OUT_WAIT: begin
        if (i_diag) begin
          diag_load = 1'b1;
        end else if (i_res_valid && i_noise_valid) begin
          beam_load = 1'b1;
        end
        if (diag_load || beam_load) begin
          first_nxt = 1'b1;
          tail_seen_nxt = 1'b0;
          state_nxt = OUT_RUN;
        end
      end
      OUT_RUN: begin
        if (accept) begin
          first_nxt = 1'b0;
          if (i_lag.last) begin
            state_nxt = OUT_DRAIN;
          end
        end
      end
      OUT_DRAIN: begin
        if (tail_seen_r && echo_done_r) begin
          state_nxt = OUT_HDR;
        end
      end
      OUT_HDR: begin
        if (!hdr_full_r) begin
          hdr_load = 1'b1;
          beam_nxt = beam_r + 1'b1;
          if (beam_r == BEAM_W'(NUM_BEAMS - 1)) begin
            o_stage_done = 1'b1;
            state_nxt = OUT_IDLE;
          end else begin
            state_nxt = OUT_WAIT;
          end
        end
      end
      default: state_nxt = OUT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= OUT_IDLE;
      beam_r <= '0;
      first_r <= 1'b0;
      tail_seen_r <= 1'b0;
      credit_r <= CREDIT_W'(FIFO_DEPTH);
    end else begin
      state_r <= state_nxt;
      beam_r <= beam_nxt;
      first_r <= first_nxt;
      tail_seen_r <= tail_seen_nxt;
      credit_r <= credit_nxt;
    end
  end

  // Count free queue entries, including words still in the pipeline
  assign credit_nxt   = credit_r - CREDIT_W'(accept) + CREDIT_W'(pop);
  assign o_lag_ready  = (state_r == OUT_RUN) && (credit_r != '0);
  assign o_res_take   = beam_load;
  assign o_noise_take = beam_load;

  // Load the beam constants and the header fields known before the pass
  always_ff @(posedge i_clk) begin
    if (beam_load) begin
      diag_r <= 1'b0;
      mean_ceil_r <= i_res.mean_ceil;
      v_frac_r <= i_res.v_frac;
      shift1_r <= i_res.shift1;
      shift2_r <= (BLR_RCORR != 0) ? i_res.shift2 : '0;
      hdr_stage_r <= '0;
      hdr_stage_r.beam <= beam_r;
      hdr_stage_r.e1 <= EXP_W'(i_res.shift1) - EXP_W'(i_m) + EXP_W'(1);
      hdr_stage_r.e2 <= (BLR_RCORR != 0) ? EXP_W'(i_res.shift2) - EXP_W'(i_m) + EXP_W'(1) : '0;
      hdr_stage_r.mean_int <= 64'(i_res.mean_int);
      hdr_stage_r.mean_frac <= i_res.mean_frac;
      hdr_stage_r.noise_int <= 64'(i_noise_q[NOISE_Q_W-1:FRAC_W]);
      hdr_stage_r.noise_frac <= i_noise_q[FRAC_W-1:0];
    end else if (diag_load) begin
      diag_r <= 1'b1;
      mean_ceil_r <= '0;
      v_frac_r <= '0;
      shift1_r <= '0;
      shift2_r <= '0;
      hdr_stage_r <= '0;
      hdr_stage_r.beam <= beam_r;
    end
  end

  // Register the stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      d_valid_r  <= 1'b0;
      v_valid_r  <= 1'b0;
      r_valid_r  <= '0;
    end else begin
      in_valid_r <= accept;
      d_valid_r  <= in_valid_r;
      v_valid_r  <= d_valid_r;
      r_valid_r  <= {r_valid_r[ROUND_LAT-2:0], m_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    in_value_r <= i_lag.value;
    in_lag_r   <= i_lag.lag;
    in_last_r  <= i_lag.last;
  end

  // Subtract the mean over two cycles
  blr_post_sub u_sub (
      .i_clk      (i_clk),
      .i_value    (in_value_r),
      .i_mean_ceil(mean_ceil_r),
      .o_v_int    (v_int)
  );

  always_ff @(posedge i_clk) begin
    d_value_r <= in_value_r;
    d_lag_r   <= in_lag_r;
    d_last_r  <= in_last_r;
  end

  always_ff @(posedge i_clk) begin
    v_last_r  <= d_last_r;
    v_lag_r   <= d_lag_r;
    v_value_r <= d_value_r;
  end

  assign v_tag.last  = v_last_r;
  assign v_tag.lag   = v_lag_r;
  assign v_tag.value = v_value_r;
  assign v_tag.v_int = v_int;

  // Multiply by d^2
  generate
    if (BLR_RCORR != 0) begin : g_rcorr
      logic signed [PROD_W-1:0] m_product;

      blr_post_mul #(
          .TAG_W($bits(out_tag_t))
      ) u_mul (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(v_valid_r),
          .i_v_int(v_tag.v_int),
          .i_v_frac(v_frac_r),
          .i_lag(v_tag.lag),
          .i_tag(v_tag),
          .o_valid(m_valid),
          .o_product(m_product),
          .o_tag(m_tag)
      );

      blr_post_round #(
          .IN_W(PROD_W),
          .SHIFT_W(SHIFT2_W)
      ) u_round2 (
          .i_clk  (i_clk),
          .i_value(m_product),
          .i_shift(shift2_r),
          .o_mant (mant2),
          .o_fits (fits2)
      );
    end else begin : g_no_rcorr
      assign m_valid = v_valid_r;
      assign m_tag   = v_tag;
      assign mant2   = '0;
      assign fits2   = 1'b1;
    end
  endgenerate

  // Round both profiles
  blr_post_round #(
      .IN_W(V_W),
      .SHIFT_W(SHIFT1_W)
  ) u_round1 (
      .i_clk  (i_clk),
      .i_value({m_tag.v_int, v_frac_r}),
      .i_shift(shift1_r),
      .o_mant (mant1),
      .o_fits (fits1)
  );

  always_ff @(posedge i_clk) begin
    r_tag_r[0] <= m_tag;
    for (int stage = 1; stage < ROUND_LAT; stage++) begin
      r_tag_r[stage] <= r_tag_r[stage-1];
    end
  end

  // Form the profile word, raw samples in a diagnostic frame
  assign m1_word = diag_r ? MANT_W'(r_tag_r[ROUND_LAT-1].value[ADC_W-1:0]) : mant1;
  assign m2_word = diag_r ? '0 : mant2;

  always_comb begin
    prof_word.beam = beam_r;
    prof_word.lag  = r_tag_r[ROUND_LAT-1].lag;
    prof_word.m2   = m2_word;
    prof_word.m1   = m1_word;
    prof_word.last = r_tag_r[ROUND_LAT-1].last;
  end

  assign push = r_valid_r[ROUND_LAT-1];
  assign tail = push && prof_word.last;

  // The credits keep the queue from overflowing, so its full flag and count go unused
  /* verilator lint_off PINCONNECTEMPTY */
  blr_fifo #(
      .WIDTH($bits(blr_prof_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(push),
      .i_push_data(prof_word),
      .i_pop(pop),
      .o_pop_data(prof_out),
      .o_empty(prof_empty),
      .o_full(),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign prof_valid = !prof_empty;
  assign pop = prof_valid && i_prof_ready;
  assign o_prof_valid = prof_valid;
  assign o_prof = prof_out;

  // Find the echoes
  generate
    if (BLR_ECHO != 0) begin : g_echo
      blr_echo u_echo (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_start(beam_load),
          .i_echo_k(i_echo_k),
          .i_noise_int(i_noise_q[NOISE_Q_W-1:FRAC_W]),
          .i_noise_frac(i_noise_q[FRAC_W-1:0]),
          .i_v_frac(i_res.v_frac),
          .i_valid(push && !diag_r),
          .i_lag(prof_word.lag),
          .i_r(r_tag_r[ROUND_LAT-1].value),
          .i_v_int(r_tag_r[ROUND_LAT-1].v_int),
          .i_m1(mant1),
          .i_last(prof_word.last),
          .o_done(echo_done),
          .o_list(echo_list)
      );
    end else begin : g_no_echo
      assign echo_done = 1'b0;
      assign echo_list = '0;
    end
  endgenerate

  // Hold the echo list until the header is formed
  always_comb begin
    echo_done_nxt = echo_done_r;
    if (diag_load || (beam_load && BLR_ECHO == 0)) begin
      echo_done_nxt = 1'b1;
    end else if (beam_load) begin
      echo_done_nxt = 1'b0;
    end else if (echo_done) begin
      echo_done_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      echo_done_r <= 1'b0;
    end else begin
      echo_done_r <= echo_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beam_load || diag_load) begin
      echo_list_r <= '0;
    end else if (echo_done) begin
      echo_list_r <= echo_list;
    end
  end

  // Release a header once its beam's last profile word has left
  assign hdr_fire = o_hdr_valid && i_hdr_ready;
  assign o_hdr_valid = hdr_full_r && (lasts_r != '0);
  assign lasts_nxt = lasts_r + 2'(pop && prof_out.last) - 2'(hdr_fire);
  assign hdr_full_nxt = hdr_load || (hdr_full_r && !hdr_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_full_r <= 1'b0;
      hdr_frame_end_r <= 1'b0;
      lasts_r <= '0;
    end else begin
      hdr_full_r <= hdr_full_nxt;
      lasts_r <= lasts_nxt;
      if (hdr_load) begin
        hdr_frame_end_r <= (beam_r == BEAM_W'(NUM_BEAMS - 1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_load) begin
      hdr_r <= hdr_stage_r;
      hdr_r.echo_count <= echo_list_r.count;
      hdr_r.echoes <= echo_list_r.echoes;
    end
  end

  assign o_hdr = hdr_r;
  assign o_slot_free = hdr_fire && hdr_frame_end_r;
  assign o_idle = (state_r == OUT_IDLE) && !hdr_full_r && !prof_valid;

  // Assertions
  a_beam_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_lag.beam == beam_r);
  a_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_lag.first == first_r);
  a_res_beam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beam_load |-> i_res.beam == beam_r);
  a_mant1_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !diag_r |-> fits1);
  a_mant2_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !diag_r |-> fits2);
  a_shift1_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beam_load |-> i_res.shift1 <= SHIFT1_W'(SHIFT1_MAX));
  a_shift2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   beam_load |-> i_res.shift2 <= SHIFT2_W'(SHIFT2_MAX));
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(FIFO_DEPTH));
  a_lasts_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lasts_r <= 2'd2);
  a_prof_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_prof_valid && !i_prof_ready |=> o_prof_valid && $stable(
      o_prof
  ));
  a_hdr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_hdr_valid && !i_hdr_ready |=> o_hdr_valid && $stable(
      o_hdr
  ));

endmodule
