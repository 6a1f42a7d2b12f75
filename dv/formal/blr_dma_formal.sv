// DMA proof harness

module blr_dma_formal
  import blr_pkg::*;
  import blr_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_frame_fire,
    input blr_frame_t i_frame,
    input logic i_prof_valid,
    input blr_prof_t i_prof,
    input logic i_hdr_valid,
    input blr_hdr_t i_hdr,
    input logic [RING_IDX_W-1:0] i_ring_rd,
    input logic i_axi_awready,
    input logic i_axi_wready,
    input logic [1:0] i_axi_bresp,
    input logic i_axi_bvalid,
    input logic i_pick
);

  localparam int OWED_W = 7;
  localparam int INDEX_W = 5;
  localparam int PAGE_BYTES = 4096;

  logic ready;
  logic frame_drop;
  logic prof_ready;
  logic hdr_ready;
  logic [RING_IDX_W-1:0] ring_wr;
  logic ev_frame;
  logic ev_bus_error;
  logic ev_drop;
  logic idle;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  blr_dma u_dma (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_fire  (i_frame_fire),
      .i_frame       (i_frame),
      .o_ready       (ready),
      .o_frame_drop  (frame_drop),
      .i_prof_valid  (i_prof_valid),
      .i_prof        (i_prof),
      .o_prof_ready  (prof_ready),
      .i_hdr_valid   (i_hdr_valid),
      .i_hdr         (i_hdr),
      .o_hdr_ready   (hdr_ready),
      .i_ring_rd     (i_ring_rd),
      .o_ring_wr     (ring_wr),
      .o_ev_frame    (ev_frame),
      .o_ev_bus_error(ev_bus_error),
      .o_ev_drop     (ev_drop),
      .o_idle        (idle),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_awlock  (awlock),
      .o_axi_awcache (awcache),
      .o_axi_awprot  (awprot),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     ('0),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (bready)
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

  // Bus events
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic claim;
  logic final_issue;

  assign aw_fire = awvalid && i_axi_awready;
  assign w_fire = wvalid && i_axi_wready;
  assign b_fire = i_axi_bvalid && bready;
  assign claim = i_frame_fire && !frame_drop;
  assign final_issue = aw_fire && (u_dma.aw_src_r == SRC_FINAL);

  // Count bursts owed a response
  logic [OWED_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + OWED_W'(aw_fire) - OWED_W'(b_fire);
    end
  end

  // Frames come only while the DMA is ready
  always_comb begin
    if (i_rst_n && i_frame_fire) begin
      assume (ready);
    end
  end

  // Responses come only for outstanding bursts
  always_comb begin
    if (i_rst_n && i_axi_bvalid) begin
      assume (owed_r != '0);
    end
  end

  // Profile words of each beam come in lag order from lag 0, beams in order
  logic [BEAM_W-1:0] beam_r;
  logic [ LAG_W-1:0] lag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || claim) begin
      beam_r <= '0;
      lag_r  <= '0;
    end else if (i_prof_valid && prof_ready) begin
      if (i_prof.last) begin
        beam_r <= beam_r + 1'b1;
        lag_r  <= '0;
      end else begin
        lag_r <= lag_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (i_prof_valid) begin
      assume (i_prof.beam == beam_r);
      assume (i_prof.lag == lag_r);
      if (lag_r == LAG_W'(DIAG_SAMPLES - 1)) begin
        assume (i_prof.last);
      end
      if (!u_dma.cur_desc_r.diag && (lag_r == LAG_W'(DIAG_SAMPLES - 2))) begin
        assume (i_prof.last);
      end
    end
  end

  // Firmware reads only completed entries, one at a time
  logic [RING_IDX_W-1:0] ring_rd_r;

  always_ff @(posedge i_clk) begin
    ring_rd_r <= i_ring_rd;
  end

  always_comb begin
    if (!i_rst_n || init_r) begin
      assume (i_ring_rd == '0);
    end else if (ring_rd_r != ring_wr) begin
      assume ((i_ring_rd == ring_rd_r) || (i_ring_rd == ring_rd_r + 1'b1));
    end else begin
      assume (i_ring_rd == ring_rd_r);
    end
  end

  // Follow one burst picked at random from its issue to its last beat
  logic [INDEX_W-1:0] aw_index_r;
  logic [INDEX_W-1:0] w_index_r;
  logic [INDEX_W-1:0] taken_r;
  logic tracking_r;
  logic [INDEX_W-1:0] track_index_r;
  logic [BEAT_W-1:0] track_len_r;
  logic [BEAT_W:0] beat_r;
  logic track_beat;

  assign track_beat = tracking_r && w_fire && (w_index_r == track_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_index_r <= '0;
      w_index_r <= '0;
      taken_r <= '0;
      tracking_r <= 1'b0;
      track_index_r <= '0;
      track_len_r <= '0;
      beat_r <= '0;
    end else begin
      aw_index_r <= aw_index_r + INDEX_W'(u_dma.aw_load);
      if (w_fire && wlast) begin
        w_index_r <= w_index_r + 1'b1;
      end
      if (u_dma.u_wdata.u_beats.take && u_dma.u_wdata.u_beats.last_beat) begin
        taken_r <= taken_r + 1'b1;
      end
      if (u_dma.aw_load && i_pick && !tracking_r) begin
        tracking_r <= 1'b1;
        track_index_r <= aw_index_r;
        track_len_r <= u_dma.burst_head.len;
        beat_r <= '0;
      end else if (track_beat) begin
        beat_r <= beat_r + 1'b1;
        if (wlast) begin
          tracking_r <= 1'b0;
        end
      end
    end
  end

  // Frames through the ring
  logic [RING_IDX_W-1:0] claims_r;
  logic [RING_IDX_W-1:0] completed_r;
  logic final_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
      completed_r <= '0;
      final_owed_r <= 1'b0;
    end else begin
      claims_r <= claims_r + RING_IDX_W'(claim);
      if (final_issue) begin
        final_owed_r <= 1'b1;
      end else if (b_fire) begin
        final_owed_r <= 1'b0;
      end
      if (b_fire && final_owed_r) begin
        completed_r <= completed_r + 1'b1;
      end
    end
  end

  // Queued final descriptors that would issue without the fence
  localparam int BURST_DEPTH = 8;
  localparam int BURST_PTR_W = 3;

  logic unfenced_final;

  always_comb begin
    unfenced_final = 1'b0;
    for (int entry = 0; entry < BURST_DEPTH; entry++) begin
      if ((BURST_PTR_W'(entry - int'(u_dma.u_burst_fifo.rd_ptr_r)) < u_dma.u_burst_fifo.count_r)
          && (u_dma.u_burst_fifo.mem_r[entry][2:1] == SRC_FINAL)
          && !u_dma.u_burst_fifo.mem_r[entry][0]) begin
        unfenced_final = 1'b1;
      end
    end
  end

  // Queued bursts that would run past their 128-byte line
  logic queued_past_line;

  always_comb begin
    queued_past_line = 1'b0;
    for (int entry = 0; entry < BURST_DEPTH; entry++) begin
      if ((BURST_PTR_W'(entry - int'(u_dma.u_burst_fifo.rd_ptr_r)) < u_dma.u_burst_fifo.count_r)
          && (5'(u_dma.u_burst_fifo.mem_r[entry][10:7]) + 5'(u_dma.u_burst_fifo.mem_r[entry][6:3])
          >= 5'(MAX_BURST))) begin
        queued_past_line = 1'b1;
      end
    end
  end

  // Place of the tracked burst: queued for data, stepping, or its last beat on the bus
  localparam int CMD_PTR_W = 3;
  localparam int CMD_DEPTH = 8;

  logic [INDEX_W-1:0] ahead;
  logic [INDEX_W-1:0] queue_offset;
  logic [CMD_PTR_W-1:0] queue_entry;
  logic last_in_output;
  logic track_placed;

  assign ahead = track_index_r - taken_r;
  assign queue_offset = ahead - INDEX_W'(u_dma.u_wdata.u_beats.act_r);
  assign queue_entry = CMD_PTR_W'(u_dma.u_wdata.u_beats.u_cmd_fifo.rd_ptr_r
      + CMD_PTR_W'(queue_offset));
  assign last_in_output = u_dma.u_wdata.u_beats.wvalid_r && u_dma.u_wdata.u_beats.wlast_r;

  always_comb begin
    track_placed = 1'b1;
    if (tracking_r) begin
      if (ahead == '1) begin
        track_placed = last_in_output && (w_index_r == track_index_r)
            && (beat_r == {1'b0, track_len_r});
      end else if ((ahead == '0) && u_dma.u_wdata.u_beats.act_r) begin
        if (w_index_r == track_index_r) begin
          track_placed = (u_dma.u_wdata.u_beats.len_r == track_len_r)
              && ({1'b0, u_dma.u_wdata.u_beats.beat_r}
              == beat_r + (BEAT_W + 1)'(u_dma.u_wdata.u_beats.wvalid_r))
              && !last_in_output;
        end else begin
          track_placed = (u_dma.u_wdata.u_beats.len_r == track_len_r)
              && (u_dma.u_wdata.u_beats.beat_r == '0)
              && (beat_r == '0) && last_in_output && (w_index_r + 1'b1 == track_index_r);
        end
      end else begin
        track_placed = (queue_offset < INDEX_W'(u_dma.u_wdata.u_beats.u_cmd_fifo.count_r))
            && (u_dma.u_wdata.u_beats.u_cmd_fifo.mem_r[queue_entry][BEAT_W-1:0] == track_len_r)
            && (beat_r == '0);
      end
    end
  end

  // Finals and headers in flight, and the fenced first record burst of the frame
  logic frame_busy;
  logic [3:0] finals_pending;
  logic fenced_loaded_r;
  logic fence_pushed_r;
  logic [BURST_PTR_W-1:0] fence_entry_r;
  logic [BURST_PTR_W-1:0] fence_offset;
  logic fence_queued;
  logic late_final;
  logic early_header;
  logic header_issued;
  logic [4:0] headers_held;

  assign frame_busy = u_dma.state_r != 3'd0;
  assign fence_offset = BURST_PTR_W'(fence_entry_r - u_dma.u_burst_fifo.rd_ptr_r);
  assign fence_queued = (4'(fence_offset) < u_dma.u_burst_fifo.count_r)
      && u_dma.u_burst_fifo.mem_r[fence_entry_r][0]
      && (u_dma.u_burst_fifo.mem_r[fence_entry_r][2:1] != SRC_FINAL)
      && (u_dma.u_burst_fifo.mem_r[fence_entry_r][2:1] != SRC_CLEAR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || claim) begin
      fenced_loaded_r <= 1'b0;
      fence_pushed_r  <= 1'b0;
    end else begin
      if (u_dma.aw_load && fence_pushed_r && (u_dma.u_burst_fifo.rd_ptr_r == fence_entry_r)) begin
        fenced_loaded_r <= 1'b1;
      end
      if (u_dma.burst_push && u_dma.burst_in.fence
          && ((u_dma.burst_in.src == SRC_PROF) || (u_dma.burst_in.src == SRC_HDR))) begin
        fence_pushed_r <= 1'b1;
        fence_entry_r  <= u_dma.u_burst_fifo.wr_ptr_r;
      end
    end
  end

  always_comb begin
    finals_pending = 4'(awvalid && (u_dma.aw_src_r == SRC_FINAL)) + 4'(final_owed_r);
    late_final = 1'b0;
    early_header = 1'b0;
    for (int entry = 0; entry < BURST_DEPTH; entry++) begin
      if (BURST_PTR_W'(entry - int'(u_dma.u_burst_fifo.rd_ptr_r)) < u_dma.u_burst_fifo.count_r) begin
        if (u_dma.u_burst_fifo.mem_r[entry][2:1] == SRC_FINAL) begin
          finals_pending = finals_pending + 4'd1;
          if (fence_pushed_r && !fenced_loaded_r
              && (BURST_PTR_W'(entry - int'(u_dma.u_burst_fifo.rd_ptr_r)) > fence_offset)) begin
            late_final = 1'b1;
          end
        end
        if ((u_dma.u_burst_fifo.mem_r[entry][2:1] == SRC_HDR)
            && (!fence_pushed_r
            || (BURST_PTR_W'(entry - int'(u_dma.u_burst_fifo.rd_ptr_r)) < fence_offset))) begin
          early_header = 1'b1;
        end
      end
    end
    header_issued = u_dma.u_wdata.u_beats.act_r && (u_dma.u_wdata.src == SRC_HDR);
    for (int entry = 0; entry < CMD_DEPTH; entry++) begin
      if ((3'(entry - int'(u_dma.u_wdata.u_beats.u_cmd_fifo.rd_ptr_r))
          < u_dma.u_wdata.u_beats.u_cmd_fifo.count_r)
          && (u_dma.u_wdata.u_beats.u_cmd_fifo.mem_r[entry][5:4] == SRC_HDR)) begin
        header_issued = 1'b1;
      end
    end
  end

  // Headers accepted and not yet written
  always_comb begin
    headers_held = {4'b0000, u_dma.hdr_pend_r};
    if (u_dma.u_wdata.u_beats.act_r && (u_dma.u_wdata.src == SRC_HDR)) begin
      headers_held = headers_held + 5'd1;
    end
    for (int entry = 0; entry < BURST_DEPTH; entry++) begin
      if ((BURST_PTR_W'(entry - int'(u_dma.u_burst_fifo.rd_ptr_r)) < u_dma.u_burst_fifo.count_r)
          && (u_dma.u_burst_fifo.mem_r[entry][2:1] == SRC_HDR)) begin
        headers_held = headers_held + 5'd1;
      end
    end
    for (int entry = 0; entry < CMD_DEPTH; entry++) begin
      if ((3'(entry - int'(u_dma.u_wdata.u_beats.u_cmd_fifo.rd_ptr_r))
          < u_dma.u_wdata.u_beats.u_cmd_fifo.count_r)
          && (u_dma.u_wdata.u_beats.u_cmd_fifo.mem_r[entry][5:4] == SRC_HDR)) begin
        headers_held = headers_held + 5'd1;
      end
    end
  end

  // Every burst carries AWLEN + 1 beats with WLAST on the last
`ifdef PROVE_BEATS
  f_beat_counts :
  assert property (@(posedge i_clk) !i_rst_n
      || ((taken_r == w_index_r + INDEX_W'(last_in_output))
      && (aw_index_r == taken_r + INDEX_W'(u_dma.u_wdata.u_beats.act_r)
      + INDEX_W'(u_dma.u_wdata.u_beats.u_cmd_fifo.count_r))
      && (!u_dma.u_wdata.u_beats.act_r
      || (u_dma.u_wdata.u_beats.beat_r <= u_dma.u_wdata.u_beats.len_r))
      && (!u_dma.u_wdata.u_beats.wvalid_r || u_dma.u_wdata.u_beats.wlast_r
      || u_dma.u_wdata.u_beats.act_r)));

  f_track_placed :
  assert property (@(posedge i_clk) !i_rst_n || track_placed);

  f_awlen_of_tracked :
  assert property (@(posedge i_clk) !i_rst_n
      || !(tracking_r && awvalid && (aw_index_r - 1'b1 == track_index_r))
      || (awlen == AXI_LEN_W'(track_len_r)));

  f_wlast_on_last_beat :
  assert property (@(posedge i_clk) !i_rst_n || !track_beat
      || (wlast == (beat_r == {1'b0, track_len_r})));

  f_w_has_address :
  assert property (@(posedge i_clk) !i_rst_n || !wvalid || (w_index_r != aw_index_r));
`endif

  // No burst is longer than 16 beats or crosses 4 KiB
`ifdef PROVE_PAGE
  // Packer guarantee, proved on the packer alone under the obligations below
  always_comb begin
    if (i_rst_n && u_dma.close_valid) begin
      assume (5'(u_dma.close_word[BEAT_W-1:0]) + 5'(u_dma.close_len) < 5'(MAX_BURST));
    end
  end

  logic claim_r;

  always_ff @(posedge i_clk) begin
    claim_r <= i_rst_n && claim;
  end

  f_pack_quiet_at_start :
  assert property (@(posedge i_clk) !i_rst_n || !(claim || claim_r) || !u_dma.u_pack.prof_ready_r);

  f_queue_in_line :
  assert property (@(posedge i_clk) !i_rst_n || !queued_past_line);

  f_aw_in_line :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid
      || (5'(u_dma.aw_word_r[BEAT_W-1:0]) + 5'(u_dma.awlen_r) < 5'(MAX_BURST)));

  f_burst_in_page :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid
      || ((awlen < AXI_LEN_W'(MAX_BURST))
      && (13'(awaddr[11:0]) + ((13'(awlen) + 13'd1) << BYTE_SEL_W) <= 13'(PAGE_BYTES))));
`endif

  // At most 32 bursts outstanding
`ifdef PROVE_OUTSTANDING
  f_issue_count :
  assert property (@(posedge i_clk) !i_rst_n || (8'(u_dma.aw_count_r) == 8'(owed_r) + 8'(awvalid)));

  f_outstanding_limit :
  assert property (@(posedge i_clk) !i_rst_n || (8'(owed_r) + 8'(awvalid) <= 8'(MAX_OUTSTANDING)));
`endif

  // The final descriptor issues only with no response owed
`ifdef PROVE_QUEUE_SHAPE
  // Profile bursts always find a queue slot
  f_burst_queue_reserve :
  assert property (@(posedge i_clk) !i_rst_n
      || ((5'(u_dma.burst_count) + 5'(u_dma.close_valid) <= 5'(BURST_DEPTH))
      && (!u_dma.u_pack.prof_ready_r || (u_dma.burst_count <= 4'(BURST_DEPTH - 2)))));
`endif

`ifdef PROVE_FINAL
  f_final_fenced :
  assert property (@(posedge i_clk) !i_rst_n || !unfenced_final);

  f_final_after_responses :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid || (u_dma.aw_src_r != SRC_FINAL)
      || (owed_r == '0));
`endif

`ifdef PROVE_PACK
  // The packer holds no open burst outside the profile phase of a frame
  f_pack_closed_outside_run :
  assert property (@(posedge i_clk) !i_rst_n || (u_dma.state_r == 3'd4)
      || ((u_dma.u_pack.beats_r == '0) && !u_dma.close_valid && !u_dma.u_pack.prof_ready_r));

  f_pack_closed_after_last_beam :
  assert property (@(posedge i_clk) !i_rst_n || (u_dma.last_count_r != 4'(NUM_BEAMS))
      || ((u_dma.u_pack.beats_r == '0) && !u_dma.u_pack.prof_ready_r));

  // An open burst continues at the next lag and ends at its line
  f_pack_open_burst :
  assert property (@(posedge i_clk) !i_rst_n || (u_dma.u_pack.beats_r == '0)
      || (((u_dma.cur_desc_r.diag ? PROF_WORD_W'(lag_r >> LANE_SEL_W) : lag_r)
      == u_dma.u_pack.first_word_r + PROF_WORD_W'(u_dma.u_pack.beats_r))
      && (5'(u_dma.u_pack.first_word_r[BEAT_W-1:0]) + 5'(u_dma.u_pack.beats_r) < 5'(MAX_BURST))));
`endif

`ifdef PROVE_PACK_LINKS
  // The packer FIFO proof assumes these of the packer's neighbours
  logic start_r;
  logic diag_r;

  always_ff @(posedge i_clk) begin
    start_r <= claim;
    diag_r  <= u_dma.u_pack.i_diag;
  end

  f_pack_closed_at_claim :
  assert property (@(posedge i_clk) !i_rst_n || !claim
      || ((u_dma.u_pack.beats_r == '0) && !u_dma.close_valid));

  f_pack_diag_held :
  assert property (@(posedge i_clk) !i_rst_n || init_r || start_r
      || (u_dma.u_pack.i_diag == diag_r));

  f_prof_burst_queued :
  assert property (@(posedge i_clk) !i_rst_n
      || (u_dma.close_valid ? (u_dma.burst_push && (u_dma.burst_in.src == SRC_PROF)
      && (u_dma.burst_in.len == u_dma.close_len))
      : (!u_dma.burst_push || (u_dma.burst_in.src != SRC_PROF))));

  f_issue_to_command :
  assert property (@(posedge i_clk) !i_rst_n
      || ((u_dma.u_wdata.u_beats.i_cmd_push == u_dma.u_burst_fifo.i_pop)
      && (u_dma.u_wdata.u_beats.i_cmd_tag == u_dma.burst_head.src)
      && (u_dma.u_wdata.u_beats.i_cmd_len == u_dma.burst_head.len)
      && (u_dma.prof_pop == (u_dma.u_wdata.u_beats.take
      && (dma_src_e'(u_dma.u_wdata.u_beats.tag_r) == SRC_PROF)))));
`endif

`ifdef PROVE_RING
  // RING_WR counts exactly the final descriptors whose response has returned
  f_final_owed :
  assert property (@(posedge i_clk) !i_rst_n
      || (u_dma.final_owed_r == (final_owed_r || (awvalid && (u_dma.aw_src_r == SRC_FINAL)))));

  f_ring_wr_counts_frames :
  assert property (@(posedge i_clk) !i_rst_n || (ring_wr == completed_r));

  // Every frame handed over is claimed or counted as dropped
  f_claim_or_drop :
  assert property (@(posedge i_clk) !i_rst_n || !i_frame_fire || (u_dma.claim != frame_drop));
`endif

`ifdef PROVE_ORDER
  // Frames in the DMA: the one in progress and the finals not yet completed
  f_frames_counted :
  assert property (@(posedge i_clk) !i_rst_n
      || ((5'(claims_r - completed_r) == 5'(frame_busy) + 5'(finals_pending))
      && (finals_pending <= 4'd1)
      && (claims_r == u_dma.claim_idx_r)
      && (!frame_busy || (u_dma.cur_slot_r == 4'(claims_r - 1'b1)))
      && (!final_owed_r || (owed_r != '0))));

  // The first record burst of a frame is fenced behind every earlier final
  f_fence_order :
  assert property (@(posedge i_clk) !i_rst_n || !frame_busy
      || ((!fenced_loaded_r || (fence_pushed_r && (finals_pending == '0)))
      && (fenced_loaded_r || !fence_pushed_r || fence_queued)
      && (fence_pushed_r || (u_dma.state_r < 3'd4) || u_dma.fence_next_r)
      && !late_final));

  // One header at a time, from acceptance to its last beat
  f_one_header :
  assert property (@(posedge i_clk) !i_rst_n || (headers_held == 5'(u_dma.hdr_full_r)));

  f_fence_flag :
  assert property (@(posedge i_clk) !i_rst_n
      || (frame_busy ? (fence_pushed_r == ((u_dma.state_r >= 3'd4) && !u_dma.fence_next_r))
      : !u_dma.fence_next_r));

  f_no_header_outside_run :
  assert property (@(posedge i_clk) !i_rst_n
      || (((u_dma.state_r == 3'd4) || !u_dma.hdr_pend_r)
      && (!frame_busy || (u_dma.state_r >= 3'd4) || (u_dma.hdr_count_r == '0))));

  // Headers of a frame are written only after its fence
  f_headers_after_fence :
  assert property (@(posedge i_clk) !i_rst_n || !frame_busy
      || (((u_dma.state_r != 3'd5) || fenced_loaded_r)
      && ((u_dma.hdr_count_r == '0) || u_dma.hdr_full_r || fenced_loaded_r)
      && ((u_dma.hdr_count_r < 4'd2) || fenced_loaded_r)
      && ((u_dma.hdr_count_r == '0) || fenced_loaded_r || (!header_issued && !early_header))));

  f_drop_flag :
  assert property (@(posedge i_clk) !i_rst_n || init_r
      || (u_dma.drop_r == (RING_IDX_W'(u_dma.claim_idx_r - ring_rd_r) == RING_IDX_W'(RING_ENTRIES))));

  // Entries complete in claim order, none twice and none ahead of its claim
  f_frames_in_flight :
  assert property (@(posedge i_clk) !i_rst_n || (RING_IDX_W'(claims_r - completed_r) <= 2));

  f_final_of_next_entry :
  assert property (@(posedge i_clk) !i_rst_n || !u_dma.push_final
      || (u_dma.cur_slot_r == ring_wr[3:0]));

  // A claim never reuses an entry that firmware has not read
  f_claim_free_entry :
  assert property (@(posedge i_clk) !i_rst_n
      || ((RING_IDX_W'(u_dma.claim_idx_r - i_ring_rd) <= RING_IDX_W'(RING_ENTRIES))
      && (RING_IDX_W'(ring_wr - i_ring_rd) <= RING_IDX_W'(u_dma.claim_idx_r - i_ring_rd))
      && (init_r || (RING_IDX_W'(u_dma.claim_idx_r - ring_rd_r) <= RING_IDX_W'(RING_ENTRIES)))
      && (init_r || (RING_IDX_W'(ring_wr - ring_rd_r) <= RING_IDX_W'(u_dma.claim_idx_r - ring_rd_r)))));
`endif

endmodule

`ifdef PROVE_QUEUES
bind blr_dma_formal.u_dma.u_burst_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(i_push),
    .i_pop(i_pop),
    .i_empty(empty_r),
    .i_full(full_r),
    .i_count(count_r),
    .i_wr_ptr(wr_ptr_r),
    .i_rd_ptr(rd_ptr_r)
);
`endif

`ifdef PROVE_QUEUES
bind blr_dma_formal.u_dma.u_wdata.u_beats.u_cmd_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(i_push),
    .i_pop(i_pop),
    .i_empty(empty_r),
    .i_full(full_r),
    .i_count(count_r),
    .i_wr_ptr(wr_ptr_r),
    .i_rd_ptr(rd_ptr_r)
);
`endif

`ifdef PROVE_PACK_QUEUE
bind blr_dma_formal.u_dma.u_pack.u_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(i_push),
    .i_pop(i_pop),
    .i_empty(empty_r),
    .i_full(full_r),
    .i_count(count_r),
    .i_wr_ptr(wr_ptr_r),
    .i_rd_ptr(rd_ptr_r)
);
`endif
