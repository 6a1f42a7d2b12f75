// Transform unit handoff proof harness

module blr_fmt_formal
  import blr_pkg::*;
#(
    localparam int STREAMS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_frame_fire,
    input blr_frame_t i_frame,
    input logic i_frame_drop,
    input logic [LANES-1:0][XF_W-1:0] i_xf_rd_data,
    input logic [STREAMS-1:0][XF_W-1:0] i_st_rd_data,
    input logic [STREAMS-1:0] i_lag_ready
);

  logic ready;
  logic release_valid;
  logic [SET_W-1:0] release_set;
  logic [SET_W-1:0] chain_set;
  logic xf_active;
  logic [BEAM_W-1:0] xf_beam;
  logic [LANES-1:0] xf_rd_en;
  logic [LANES-1:0][LANE_ADDR_W-1:0] xf_rd_addr;
  logic [LANES-1:0] xf_wr_en;
  logic [LANES-1:0][LANE_ADDR_W-1:0] xf_wr_addr;
  logic [LANES-1:0][XF_W-1:0] xf_wr_data;
  logic [STREAMS-1:0] st_rd_en;
  logic [STREAMS-1:0][BEAM_W-1:0] st_beam;
  logic [STREAMS-1:0][STATE_W-1:0] st_rd_addr;
  logic [STREAMS-1:0] lag_valid;
  blr_lag_t [STREAMS-1:0] lag;
  logic idle;

  blr_fmt u_fmt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_fire (i_frame_fire),
      .i_frame      (i_frame),
      .i_frame_drop (i_frame_drop),
      .o_ready      (ready),
      .o_release    (release_valid),
      .o_release_set(release_set),
      .o_chain_set  (chain_set),
      .o_xf_active  (xf_active),
      .o_xf_beam    (xf_beam),
      .o_xf_rd_en   (xf_rd_en),
      .o_xf_rd_addr (xf_rd_addr),
      .i_xf_rd_data (i_xf_rd_data),
      .o_xf_wr_en   (xf_wr_en),
      .o_xf_wr_addr (xf_wr_addr),
      .o_xf_wr_data (xf_wr_data),
      .o_st_rd_en   (st_rd_en),
      .o_st_beam    (st_beam),
      .o_st_rd_addr (st_rd_addr),
      .i_st_rd_data (i_st_rd_data),
      .o_lag_valid  (lag_valid),
      .o_lag        (lag),
      .i_lag_ready  (i_lag_ready),
      .o_idle       (idle)
  );

  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Frames come only while the unit is ready, with a checked configuration
  always_comb begin
    if (i_rst_n && i_frame_fire) begin
      assume (ready);
      assume ((i_frame.fc.cfg.m >= M_W'(M_MIN)) && (i_frame.fc.cfg.m <= M_W'(M_LIMIT)));
      assume (i_frame.fc.cfg.bg_lo <= i_frame.fc.cfg.bg_hi);
      assume (i_frame.fc.cfg.bg_hi < code_period(i_frame.fc.cfg.m));
    end
  end

  // Frame held by the chain, from handoff to release
  logic held_r;
  logic [SET_W-1:0] held_set_r;
  logic drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      held_set_r <= '0;
      drop_r <= 1'b0;
    end else begin
      drop_r <= i_frame_fire && i_frame_drop;
      if (i_frame_fire) begin
        held_r <= 1'b1;
        held_set_r <= i_frame.set;
      end else if (release_valid) begin
        held_r <= 1'b0;
      end
    end
  end

  // Frame state agrees with the handoff
  f_frame_state :
  assert property (@(posedge i_clk) !i_rst_n || ((u_fmt.held_r == held_r)
      && (!held_r || (u_fmt.set_r == held_set_r))
      && (!(u_fmt.prime_r || u_fmt.run_r || u_fmt.release_r) || held_r)
      && (!u_fmt.release_r || !(u_fmt.prime_r || u_fmt.run_r))
      && (!u_fmt.prime_r || !u_fmt.run_r)
      && (drop_r == (u_fmt.release_r && !$past(
      u_fmt.run_r
  )))));

  // Release only the set that was handed over, once
  f_release_held :
  assert property (@(posedge i_clk) !i_rst_n || !release_valid
      || (held_r && (release_set == held_set_r)));

  f_ready_after_release :
  assert property (@(posedge i_clk) !i_rst_n || (ready == !held_r));

  // Release a dropped frame in the next cycle
  f_drop_released :
  assert property (@(posedge i_clk) !i_rst_n || !drop_r || release_valid);

endmodule
