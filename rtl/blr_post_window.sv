// Window pass

module blr_post_window
  import blr_pkg::*;
  import blr_post_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_frame_valid,
    input  logic     [     WIN_W-1:0] i_win_len,
    output logic                      o_frame_done,
    input  logic                      i_lag_valid,
    // The sum takes whatever lags the stream delivers
    /* verilator lint_off UNUSEDSIGNAL */
    input  blr_lag_t                  i_lag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_lag_ready,
    input  logic                      i_div_idle,
    output logic                      o_div_start,
    output logic                      o_div_negative,
    output logic     [DIVIDEND_W-1:0] o_div_dividend,
    output logic     [     WIN_W-1:0] o_div_divisor,
    output logic                      o_idle
);

  localparam int FLUSH_CYCLES = 3;
  localparam int MAG_W = SUM_W - 1;
  localparam int MAG_LO_W = MAG_W / 2;

  typedef enum logic [2:0] {
    WIN_IDLE,
    WIN_RUN,
    WIN_FLUSH,
    WIN_ABS,
    WIN_ABS_HI,
    WIN_DIV
  } win_state_e;

  win_state_e state_r, state_nxt;
  logic [BEAM_W-1:0] beam_r, beam_nxt;
  logic [1:0] flush_r, flush_nxt;
  logic first_r, first_nxt;
  logic accept;

  logic in_valid_r;
  logic signed [XF_W-1:0] in_value_r;
  logic acc_clear;
  logic signed [SUM_W-1:0] sum;
  logic sum_settled;

  logic negative_r;
  logic [MAG_W-1:0] magnitude_r;
  logic magnitude_carry_r;
  logic [MAG_W-1:0] sum_inverted;
  logic [MAG_LO_W:0] magnitude_lo;

  assign accept = i_lag_valid && o_lag_ready;

  // Register the stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    in_value_r <= i_lag.value;
  end

  // Sum the window
  blr_post_acc #(
      .LO_W(XF_W),
      .HI_W(SUM_HI_W)
  ) u_sum (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(acc_clear),
      .i_valid(in_valid_r),
      .i_value(in_value_r),
      .i_negative(in_value_r[XF_W-1]),
      .o_sum(sum),
      .o_settled(sum_settled)
  );

  // Sequence the beams
  always_comb begin
    state_nxt = state_r;
    beam_nxt = beam_r;
    flush_nxt = flush_r;
    first_nxt = first_r;
    acc_clear = 1'b0;
    o_div_start = 1'b0;
    o_frame_done = 1'b0;
    unique case (state_r)
      WIN_IDLE: begin
        if (i_frame_valid) begin
          state_nxt = WIN_RUN;
          beam_nxt  = '0;
          first_nxt = 1'b1;
        end
      end
      WIN_RUN: begin
        if (accept) begin
          first_nxt = 1'b0;
          if (i_lag.last) begin
            state_nxt = WIN_FLUSH;
            flush_nxt = 2'(FLUSH_CYCLES - 1);
          end
        end
      end
      WIN_FLUSH: begin
        flush_nxt = flush_r - 2'd1;
        if (flush_r == '0) begin
          state_nxt = WIN_ABS;
        end
      end
      WIN_ABS: begin
        state_nxt = WIN_ABS_HI;
      end
      WIN_ABS_HI: begin
        state_nxt = WIN_DIV;
      end
      WIN_DIV: begin
        if (i_div_idle) begin
          o_div_start = 1'b1;
          acc_clear = 1'b1;
          beam_nxt = beam_r + 1'b1;
          first_nxt = 1'b1;
          if (beam_r == BEAM_W'(NUM_BEAMS - 1)) begin
            o_frame_done = 1'b1;
            state_nxt = WIN_IDLE;
          end else begin
            state_nxt = WIN_RUN;
          end
        end
      end
      default: state_nxt = WIN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WIN_IDLE;
      beam_r  <= '0;
      flush_r <= '0;
      first_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      beam_r  <= beam_nxt;
      flush_r <= flush_nxt;
      first_r <= first_nxt;
    end
  end

  // Take the magnitude for the unsigned divider, the lower half first and the upper half with
  // its carry in the next cycle
  assign sum_inverted = sum[MAG_W-1:0] ^ {MAG_W{sum[SUM_W-1]}};
  assign magnitude_lo = {1'b0, sum_inverted[MAG_LO_W-1:0]} + (MAG_LO_W + 1)'(sum[SUM_W-1]);

  always_ff @(posedge i_clk) begin
    if (state_r == WIN_ABS) begin
      negative_r <= sum[SUM_W-1];
      magnitude_r <= {sum_inverted[MAG_W-1:MAG_LO_W], magnitude_lo[MAG_LO_W-1:0]};
      magnitude_carry_r <= magnitude_lo[MAG_LO_W];
    end else if (state_r == WIN_ABS_HI) begin
      magnitude_r[MAG_W-1:MAG_LO_W] <= magnitude_r[MAG_W-1:MAG_LO_W]
          + (MAG_W - MAG_LO_W)'(magnitude_carry_r);
    end
  end

  assign o_lag_ready = (state_r == WIN_RUN);
  assign o_div_negative = negative_r;
  assign o_div_dividend = {magnitude_r, {(DIVIDEND_W - MAG_W) {1'b0}}};
  assign o_div_divisor = i_win_len;
  assign o_idle = (state_r == WIN_IDLE);

  // Assertions
  a_beam_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_lag.beam == beam_r);
  a_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_lag.first == first_r);
  a_sum_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == WIN_ABS |-> sum_settled);
  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == WIN_ABS |-> sum[SUM_W-1:SUM_W-2] != 2'b01 && sum[SUM_W-1:SUM_W-2] != 2'b10);

endmodule
