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

  // Progress of the transform: beams done, the last group of a beam in flight, and the beam issuing
  localparam int XF_IDLE = 0;
  localparam int XF_ISSUE = 1;
  localparam int XF_DRAIN = 2;

  logic [1:0] xf_state;
  logic [3:0] xf_markers;
  logic xf_busy;
  logic [4:0] xf_beams;

  assign xf_state = 2'(u_fmt.u_xform.state_r);
  assign xf_busy = u_fmt.xf_busy;
  assign xf_markers = 4'(u_fmt.u_xform.rd_valid_r && u_fmt.u_xform.rd_last_r)
      + 4'(u_fmt.u_xform.pipe_valid_r[0] && u_fmt.u_xform.pipe_last_r[0])
      + 4'(u_fmt.u_xform.pipe_valid_r[1] && u_fmt.u_xform.pipe_last_r[1])
      + 4'(u_fmt.u_xform.op_last_r) + 4'(u_fmt.u_xform.low_last_r) + 4'(u_fmt.u_xform.wr_last_r);
  assign xf_beams = 5'(u_fmt.xf_done_r) + 5'(xf_markers) + 5'(xf_state == 2'(XF_ISSUE));

  // The drain counter names the stage that holds the last group of the beam
  logic [2:0] xf_drain;
  logic xf_drain_ok;

  assign xf_drain = 3'(u_fmt.u_xform.drain_r);
  assign xf_drain_ok = (xf_drain <= 3'd4)
      && ((xf_drain == 3'd4) == (u_fmt.u_xform.rd_valid_r && u_fmt.u_xform.rd_last_r))
      && ((xf_drain == 3'd3) == (u_fmt.u_xform.pipe_valid_r[0] && u_fmt.u_xform.pipe_last_r[0]))
      && ((xf_drain == 3'd2) == (u_fmt.u_xform.pipe_valid_r[1] && u_fmt.u_xform.pipe_last_r[1]))
      && ((xf_drain == 3'd1) == u_fmt.u_xform.op_last_r)
      && ((xf_drain == 3'd0) == u_fmt.u_xform.low_last_r)
      && ((xf_drain == 3'd4) || !u_fmt.u_xform.rd_valid_r)
      && ((xf_drain >= 3'd3) || !u_fmt.u_xform.pipe_valid_r[0])
      && ((xf_drain >= 3'd2) || !u_fmt.u_xform.pipe_valid_r[1])
      && ((xf_drain >= 3'd1) || !u_fmt.u_xform.op_valid_r);

  f_transform_progress :
  assert property (@(posedge i_clk) !i_rst_n
      || ((xf_markers <= 4'd1)
      && (!u_fmt.u_xform.op_last_r || u_fmt.u_xform.op_valid_r)
      && (!u_fmt.u_xform.low_last_r || u_fmt.u_xform.low_valid_r)
      && (!u_fmt.u_xform.wr_last_r || u_fmt.u_xform.wr_valid_r)
      && ((xf_state == 2'(XF_IDLE)) ? ((xf_beams == 5'd0) || (xf_beams == 5'd8))
      : (xf_beams == 5'(u_fmt.u_xform.beam_r) + 5'd1))
      && ((xf_state != 2'(XF_IDLE)) || (!u_fmt.u_xform.rd_valid_r
      && (u_fmt.u_xform.pipe_valid_r == '0) && !u_fmt.u_xform.op_valid_r
      && !u_fmt.u_xform.low_valid_r
      && (!u_fmt.u_xform.wr_valid_r || u_fmt.u_xform.wr_last_r)))
      && ((xf_state != 2'(XF_DRAIN)) || xf_drain_ok)
      && ((xf_state != 2'(XF_ISSUE)) || (!(u_fmt.u_xform.rd_valid_r && u_fmt.u_xform.rd_last_r)
      && !(u_fmt.u_xform.pipe_valid_r[0] && u_fmt.u_xform.pipe_last_r[0])
      && !(u_fmt.u_xform.pipe_valid_r[1] && u_fmt.u_xform.pipe_last_r[1])
      && !u_fmt.u_xform.op_last_r && !u_fmt.u_xform.low_last_r
      && (u_fmt.u_xform.pass_r <= u_fmt.u_xform.pass_last_r)
      && (u_fmt.u_xform.group_r <= u_fmt.u_xform.group_last_r)))
      && ((xf_state == 2'(XF_ISSUE))
      || ((u_fmt.u_xform.pass_r == '0) && (u_fmt.u_xform.group_r == '0)))
      && ((xf_state == 2'(XF_IDLE)) || ((u_fmt.m_r >= M_W'(M_MIN)) && (u_fmt.m_r <= M_W'(M_LIMIT))
      && (u_fmt.u_xform.pass_last_r == u_fmt.m_r - 1'b1)
      && (12'(u_fmt.u_xform.group_last_r) == (12'd1 << (u_fmt.m_r - 4'd3)) - 12'd1)))
      && (xf_state != 2'd3)));

  // Progress of the streams, each beam in order behind the stage before
  logic [2:0][3:0] stream_started;
  logic [2:0][3:0] stream_done;
  logic [2:0] stream_busy;
  logic [2:0] stream_clean;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_started[stream] = 4'(u_fmt.started_r[stream]);
      stream_busy[stream] = u_fmt.stream_busy[stream];
      stream_done[stream] = stream_started[stream] - 4'(stream_busy[stream]);
    end
    stream_clean[0] = (!u_fmt.g_stream[0].u_stream.busy_r || (4'(u_fmt.g_stream[0].u_stream.beam_r) + 4'd1 == stream_started[0]))
        && (!(u_fmt.g_stream[0].u_stream.pipe_valid_r[0] && u_fmt.g_stream[0].u_stream.pipe_last_r[0]) || !u_fmt.g_stream[0].u_stream.busy_r
        || (4'(u_fmt.g_stream[0].u_stream.pipe_beam_r[0]) + 4'd1 != stream_started[0]))
        && (!u_fmt.g_stream[0].u_stream.pipe_valid_r[0] || (4'(u_fmt.g_stream[0].u_stream.pipe_beam_r[0]) + 4'd1 == stream_started[0])
        || (4'(u_fmt.g_stream[0].u_stream.pipe_beam_r[0]) + 4'd2 == stream_started[0]))
        && (!(u_fmt.g_stream[0].u_stream.pipe_valid_r[1] && u_fmt.g_stream[0].u_stream.pipe_last_r[1]) || !u_fmt.g_stream[0].u_stream.busy_r
        || (4'(u_fmt.g_stream[0].u_stream.pipe_beam_r[1]) + 4'd1 != stream_started[0]))
        && (!u_fmt.g_stream[0].u_stream.pipe_valid_r[1] || (4'(u_fmt.g_stream[0].u_stream.pipe_beam_r[1]) + 4'd1 == stream_started[0])
        || (4'(u_fmt.g_stream[0].u_stream.pipe_beam_r[1]) + 4'd2 == stream_started[0]));
    stream_clean[1] = (!u_fmt.g_stream[1].u_stream.busy_r || (4'(u_fmt.g_stream[1].u_stream.beam_r) + 4'd1 == stream_started[1]))
        && (!(u_fmt.g_stream[1].u_stream.pipe_valid_r[0] && u_fmt.g_stream[1].u_stream.pipe_last_r[0]) || !u_fmt.g_stream[1].u_stream.busy_r
        || (4'(u_fmt.g_stream[1].u_stream.pipe_beam_r[0]) + 4'd1 != stream_started[1]))
        && (!u_fmt.g_stream[1].u_stream.pipe_valid_r[0] || (4'(u_fmt.g_stream[1].u_stream.pipe_beam_r[0]) + 4'd1 == stream_started[1])
        || (4'(u_fmt.g_stream[1].u_stream.pipe_beam_r[0]) + 4'd2 == stream_started[1]))
        && (!(u_fmt.g_stream[1].u_stream.pipe_valid_r[1] && u_fmt.g_stream[1].u_stream.pipe_last_r[1]) || !u_fmt.g_stream[1].u_stream.busy_r
        || (4'(u_fmt.g_stream[1].u_stream.pipe_beam_r[1]) + 4'd1 != stream_started[1]))
        && (!u_fmt.g_stream[1].u_stream.pipe_valid_r[1] || (4'(u_fmt.g_stream[1].u_stream.pipe_beam_r[1]) + 4'd1 == stream_started[1])
        || (4'(u_fmt.g_stream[1].u_stream.pipe_beam_r[1]) + 4'd2 == stream_started[1]));
    stream_clean[2] = (!u_fmt.g_stream[2].u_stream.busy_r || (4'(u_fmt.g_stream[2].u_stream.beam_r) + 4'd1 == stream_started[2]))
        && (!(u_fmt.g_stream[2].u_stream.pipe_valid_r[0] && u_fmt.g_stream[2].u_stream.pipe_last_r[0]) || !u_fmt.g_stream[2].u_stream.busy_r
        || (4'(u_fmt.g_stream[2].u_stream.pipe_beam_r[0]) + 4'd1 != stream_started[2]))
        && (!u_fmt.g_stream[2].u_stream.pipe_valid_r[0] || (4'(u_fmt.g_stream[2].u_stream.pipe_beam_r[0]) + 4'd1 == stream_started[2])
        || (4'(u_fmt.g_stream[2].u_stream.pipe_beam_r[0]) + 4'd2 == stream_started[2]))
        && (!(u_fmt.g_stream[2].u_stream.pipe_valid_r[1] && u_fmt.g_stream[2].u_stream.pipe_last_r[1]) || !u_fmt.g_stream[2].u_stream.busy_r
        || (4'(u_fmt.g_stream[2].u_stream.pipe_beam_r[1]) + 4'd1 != stream_started[2]))
        && (!u_fmt.g_stream[2].u_stream.pipe_valid_r[1] || (4'(u_fmt.g_stream[2].u_stream.pipe_beam_r[1]) + 4'd1 == stream_started[2])
        || (4'(u_fmt.g_stream[2].u_stream.pipe_beam_r[1]) + 4'd2 == stream_started[2]));
  end

  f_stream_progress :
  assert property (@(posedge i_clk) !i_rst_n
      || ((stream_clean == 3'b111)
      && (stream_started[0] <= 4'd8) && (stream_started[1] <= 4'd8) && (stream_started[2] <= 4'd8)
      && ((stream_started[0] != '0) || !stream_busy[0])
      && ((stream_started[1] != '0) || !stream_busy[1])
      && ((stream_started[2] != '0) || !stream_busy[2])
      && (u_fmt.diag_r ? ((stream_started[0] == '0) && (stream_started[1] == '0)
      && (xf_state == 2'(XF_IDLE)) && !xf_busy && (u_fmt.xf_done_r == '0))
      : ((stream_started[0] <= 4'(u_fmt.xf_done_r)) && (stream_started[1] <= stream_done[0])
      && (stream_started[2] <= stream_done[1])))));

  // Nothing runs outside a frame
  f_quiet_outside_frame :
  assert property (@(posedge i_clk) !i_rst_n
      || ((u_fmt.run_r || (u_fmt.prime_r && !u_fmt.diag_r) || (!xf_busy && (stream_busy == '0)))
      && (!u_fmt.prime_r || ((stream_started == '0) && (u_fmt.xf_done_r == '0) && !xf_busy
      && (xf_state == 2'(XF_IDLE))))
      && (u_fmt.run_r || u_fmt.prime_r || (u_fmt.xf_done_r == '0) || (u_fmt.xf_done_r == 4'd8))
      && ((u_fmt.xf_done_r != 4'd8) || ((xf_state == 2'(XF_IDLE)) && (xf_markers == '0)))));

  // Touch the banks only between handoff and release, and only the set handed over
  f_access_held :
  assert property (@(posedge i_clk) !i_rst_n
      || !((xf_active && (|xf_rd_en || |xf_wr_en)) || |st_rd_en)
      || (held_r && (chain_set == held_set_r)));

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
