// Transform and lag read-out

module blr_fmt
  import blr_pkg::*;
#(
    parameter  int M_MAX      = M_LIMIT,
    localparam int STREAMS    = 3,
    localparam int RAM_ADDR_W = M_MAX - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame handoff
    input  logic                   i_frame_fire,
    // The frame number and clip counts are for post-processing and the DMA
    /* verilator lint_off UNUSEDSIGNAL */
    input  blr_frame_t             i_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_frame_drop,
    output logic                   o_ready,
    output logic                   o_release,
    output logic       [SET_W-1:0] o_release_set,

    // Set used by the chain
    output logic [SET_W-1:0] o_chain_set,

    // Transform port of the banks
    output logic                              o_xf_active,
    output logic [BEAM_W-1:0]                 o_xf_beam,
    output logic [ LANES-1:0]                 o_xf_rd_en,
    output logic [ LANES-1:0][RAM_ADDR_W-1:0] o_xf_rd_addr,
    input  logic [ LANES-1:0][      XF_W-1:0] i_xf_rd_data,
    output logic [ LANES-1:0]                 o_xf_wr_en,
    output logic [ LANES-1:0][RAM_ADDR_W-1:0] o_xf_wr_addr,
    output logic [ LANES-1:0][      XF_W-1:0] o_xf_wr_data,

    // Read-out stream ports of the banks
    output logic [STREAMS-1:0]              o_st_rd_en,
    output logic [STREAMS-1:0][ BEAM_W-1:0] o_st_beam,
    output logic [STREAMS-1:0][STATE_W-1:0] o_st_rd_addr,
    input  logic [STREAMS-1:0][   XF_W-1:0] i_st_rd_data,

    // Lag streams to post-processing
    output logic     [STREAMS-1:0] o_lag_valid,
    output blr_lag_t [STREAMS-1:0] o_lag,
    input  logic     [STREAMS-1:0] i_lag_ready,

    output logic o_idle
);

  localparam int STREAM_WINDOW = 0;
  localparam int STREAM_FULL = 1;
  localparam int STREAM_OUTPUT = 2;
  localparam int COUNT_W = BEAM_W + 1;
  localparam logic [COUNT_W-1:0] ALL_BEAMS = COUNT_W'(NUM_BEAMS);
  localparam logic [BEAM_W-1:0] LAST_BEAM = BEAM_W'(NUM_BEAMS - 1);
  localparam int CHIP_SAMPLES_W = PERIODS_W + CHIP_DIV_W;

  // A diagnostic frame reads back at most the samples that one bank holds
  localparam int CAPTURE = (DIAG_SAMPLES < (1 << M_MAX)) ? DIAG_SAMPLES : (1 << M_MAX);

  // Frame state
  logic held_r;
  logic held_nxt;
  logic prime_r;
  logic prime_nxt;
  logic run_r;
  logic run_nxt;
  logic release_r;
  logic release_nxt;
  logic [SET_W-1:0] set_r;

  // Frame configuration
  logic [M_W-1:0] m_r;
  logic [STATE_W-1:0] poly_r;
  logic [LAG_W-1:0] bg_lo_r;
  logic [LAG_W-1:0] bg_hi_r;
  logic [STATE_W-1:0] bg_lo_addr_r;
  logic diag_r;
  logic [CHIP_SAMPLES_W-1:0] chip_samples_r;
  logic [LAG_W-1:0] diag_samples_less_one;
  logic diag_saturate;
  logic [LAG_W-1:0] lag_last_r;
  logic [LAG_W-1:0] diag_last_r;

  // Beam progress
  logic xf_start;
  logic xf_busy;
  logic xf_beam_done;
  logic [COUNT_W-1:0] xf_done_r;
  logic [STREAMS-1:0][COUNT_W-1:0] started_r;
  logic [STREAMS-1:0][COUNT_W-1:0] stream_done;
  logic [STREAMS-1:0] stream_start;
  logic [STREAMS-1:0] stream_busy;
  logic [STREAMS-1:0] stream_idle;
  logic [STREAMS-1:0] stream_end;
  logic [STREAMS-1:0][BEAM_W-1:0] stream_end_beam;
  logic [STREAMS-1:0][STATE_W-1:0] start_addr;
  logic [STREAMS-1:0][LAG_W-1:0] start_first_lag;
  logic [STREAMS-1:0][LAG_W-1:0] start_last_lag;
  logic [STREAMS-1:0] start_diag;
  logic frame_end;

  // Take frames and release sets
  assign frame_end = run_r && stream_end[STREAM_OUTPUT]
      && (stream_end_beam[STREAM_OUTPUT] == LAST_BEAM);

  always_comb begin
    held_nxt = held_r;
    prime_nxt = 1'b0;
    run_nxt = run_r;
    release_nxt = 1'b0;
    if (i_frame_fire) begin
      held_nxt = 1'b1;
      if (i_frame_drop) begin
        release_nxt = 1'b1;
      end else begin
        prime_nxt = 1'b1;
      end
    end
    if (prime_r) begin
      run_nxt = 1'b1;
    end
    if (frame_end) begin
      run_nxt = 1'b0;
      release_nxt = 1'b1;
    end
    if (release_r) begin
      held_nxt = 1'b0;
    end
  end

  // PERIODS x D, where D is 1, 2, 4 or 8
  function automatic logic [CHIP_SAMPLES_W-1:0] chip_samples(input logic [PERIODS_W-1:0] periods,
                                                             input logic [CHIP_DIV_W-1:0] chip_div);
    case (chip_div)
      4'd2: chip_samples = CHIP_SAMPLES_W'(periods) << 1;
      4'd4: chip_samples = CHIP_SAMPLES_W'(periods) << 2;
      4'd8: chip_samples = CHIP_SAMPLES_W'(periods) << 3;
      default: chip_samples = CHIP_SAMPLES_W'(periods);
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      prime_r <= 1'b0;
      run_r <= 1'b0;
      release_r <= 1'b0;
      set_r <= '0;
      m_r <= RST_M;
      poly_r <= '0;
      bg_lo_r <= '0;
      bg_hi_r <= '0;
      bg_lo_addr_r <= '0;
      diag_r <= 1'b0;
      chip_samples_r <= '0;
      lag_last_r <= '0;
      diag_last_r <= '0;
    end else begin
      held_r <= held_nxt;
      prime_r <= prime_nxt;
      run_r <= run_nxt;
      release_r <= release_nxt;
      if (i_frame_fire) begin
        set_r <= i_frame.set;
        m_r <= i_frame.fc.cfg.m;
        poly_r <= i_frame.fc.cfg.poly;
        bg_lo_r <= i_frame.fc.cfg.bg_lo;
        bg_hi_r <= i_frame.fc.cfg.bg_hi;
        bg_lo_addr_r <= i_frame.fc.drv.bg_lo_addr;
        diag_r <= i_frame.fc.cfg.diag;
        chip_samples_r <= chip_samples(i_frame.fc.cfg.periods, i_frame.fc.cfg.chip_div);
      end
      if (prime_r) begin
        lag_last_r  <= code_period(m_r) - 1'b1;
        diag_last_r <= diag_saturate ? LAG_W'(CAPTURE - 1) : diag_samples_less_one;
      end
    end
  end

  // Clamp PERIODS x N x D - 1 to the capture length without a wide add. With
  // N = 2^m - 1 and CAPTURE = 2^c the frame holds CAPTURE samples or more exactly when
  // PERIODS x D exceeds 2^(c - m), and below that the low 12 bits of the frame length are exact.
  assign diag_saturate = chip_samples_r > CHIP_SAMPLES_W'(CAPTURE >> m_r);
  assign diag_samples_less_one = (chip_samples_r[LAG_W-1:0] << m_r) + ~chip_samples_r[LAG_W-1:0];

  assign o_ready = !held_r;
  assign o_release = release_r;
  assign o_release_set = set_r;
  assign o_chain_set = set_r;

  // Transform beams 0 to 7 back to back
  assign xf_start = prime_r && !diag_r;

  blr_fmt_xform #(
      .M_MAX(M_MAX)
  ) u_xform (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (xf_start),
      .i_m         (m_r),
      .o_busy      (xf_busy),
      .o_beam_done (xf_beam_done),
      .o_xf_active (o_xf_active),
      .o_xf_beam   (o_xf_beam),
      .o_xf_rd_en  (o_xf_rd_en),
      .o_xf_rd_addr(o_xf_rd_addr),
      .i_xf_rd_data(i_xf_rd_data),
      .o_xf_wr_en  (o_xf_wr_en),
      .o_xf_wr_addr(o_xf_wr_addr),
      .o_xf_wr_data(o_xf_wr_data)
  );

  // Count finished beams per stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xf_done_r <= '0;
      started_r <= '0;
    end else if (i_frame_fire) begin
      xf_done_r <= '0;
      started_r <= '0;
    end else begin
      xf_done_r <= xf_done_r + COUNT_W'(xf_beam_done);
      for (int stream = 0; stream < STREAMS; stream++) begin
        started_r[stream] <= started_r[stream] + COUNT_W'(stream_start[stream]);
      end
    end
  end

  // Start each beam once the stage before has finished with it
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_done[stream] = started_r[stream] - COUNT_W'(stream_busy[stream]);
    end
    stream_start[STREAM_WINDOW] = run_r && !diag_r && !stream_busy[STREAM_WINDOW]
        && (started_r[STREAM_WINDOW] != ALL_BEAMS)
        && (xf_done_r > started_r[STREAM_WINDOW]);
    stream_start[STREAM_FULL] = run_r && !diag_r && !stream_busy[STREAM_FULL]
        && (started_r[STREAM_FULL] != ALL_BEAMS)
        && (stream_done[STREAM_WINDOW] > started_r[STREAM_FULL]);
    stream_start[STREAM_OUTPUT] = run_r && !stream_busy[STREAM_OUTPUT]
        && (started_r[STREAM_OUTPUT] != ALL_BEAMS)
        && (diag_r || (stream_done[STREAM_FULL] > started_r[STREAM_OUTPUT]));
  end

  // Pass ranges
  always_comb begin
    start_addr[STREAM_WINDOW] = bg_lo_addr_r;
    start_first_lag[STREAM_WINDOW] = bg_lo_r;
    start_last_lag[STREAM_WINDOW] = bg_hi_r;
    start_diag[STREAM_WINDOW] = 1'b0;
    start_addr[STREAM_FULL] = STATE_W'(1);
    start_first_lag[STREAM_FULL] = '0;
    start_last_lag[STREAM_FULL] = lag_last_r;
    start_diag[STREAM_FULL] = 1'b0;
    start_addr[STREAM_OUTPUT] = diag_r ? '0 : STATE_W'(1);
    start_first_lag[STREAM_OUTPUT] = '0;
    start_last_lag[STREAM_OUTPUT] = diag_r ? diag_last_r : lag_last_r;
    start_diag[STREAM_OUTPUT] = diag_r;
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    blr_fmt_stream u_stream (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_start        (stream_start[stream]),
        .i_beam         (started_r[stream][BEAM_W-1:0]),
        .i_addr         (start_addr[stream]),
        .i_first_lag    (start_first_lag[stream]),
        .i_last_lag     (start_last_lag[stream]),
        .i_diag         (start_diag[stream]),
        .i_poly         (poly_r),
        .i_m            (m_r),
        .o_busy         (stream_busy[stream]),
        .o_idle         (stream_idle[stream]),
        .o_pass_end     (stream_end[stream]),
        .o_pass_end_beam(stream_end_beam[stream]),
        .o_rd_en        (o_st_rd_en[stream]),
        .o_rd_beam      (o_st_beam[stream]),
        .o_rd_addr      (o_st_rd_addr[stream]),
        .i_rd_data      (i_st_rd_data[stream]),
        .o_lag_valid    (o_lag_valid[stream]),
        .o_lag          (o_lag[stream]),
        .i_lag_ready    (i_lag_ready[stream])
    );
  end

  assign o_idle = !held_r && (&stream_idle);

`ifndef SYNTHESIS
  // Assertions
  a_fire_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_fire |-> o_ready)
  else $error("frame fired while a set is held");

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release |-> held_r ##1 (!held_r && !o_release))
  else $error("release without a held set, or released twice");

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_frame_fire && !i_frame_drop && !i_frame.fc.cfg.diag)
      |-> (WIN_W'(i_frame.fc.cfg.bg_hi) - WIN_W'(i_frame.fc.cfg.bg_lo) + 1'b1
           == i_frame.fc.drv.win_len))
  else $error("window length disagrees with BG_LO and BG_HI");

  a_transform_idle_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release |-> !xf_busy)
  else $error("set released during a transform");

  a_window_after_transform :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_st_rd_en[STREAM_WINDOW] |-> (xf_done_r > COUNT_W'(o_st_beam[STREAM_WINDOW])))
  else $error("window pass read beam %0d before its transform finished", o_st_beam[STREAM_WINDOW]);

  a_idle_streams_in_diag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (run_r && diag_r) |-> !o_xf_active && !o_st_rd_en[STREAM_WINDOW] && !o_st_rd_en[STREAM_FULL])
  else $error("transform or statistics stream active in a diagnostic frame");

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_bank_assert
    a_stream_vs_transform :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_st_rd_en[stream] && o_xf_active) |-> (o_st_beam[stream] != o_xf_beam))
    else $error("stream %0d and the transform on bank %0d", stream, o_xf_beam);

    a_stream_in_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_rd_en[stream] |-> run_r)
    else $error("stream %0d read outside a frame", stream);

    for (genvar other = stream + 1; other < STREAMS; other++) begin : g_pair
      a_stream_vs_stream :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_st_rd_en[stream] && o_st_rd_en[other]) |-> (o_st_beam[stream] != o_st_beam[other]))
      else $error("streams %0d and %0d on bank %0d", stream, other, o_st_beam[stream]);
    end
  end
`endif

endmodule
