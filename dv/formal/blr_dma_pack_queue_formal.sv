// DMA packer FIFO proof harness

module blr_dma_pack_queue_formal
  import blr_pkg::*;
  import blr_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_diag,
    input logic i_accept,
    input logic i_prof_valid,
    input blr_prof_t i_prof,
    input logic i_other_push,
    input dma_src_e i_other_src,
    input logic [BEAT_W-1:0] i_other_len,
    input logic i_issue,
    input logic i_axi_wready
);

  localparam int PROF_DEPTH = 32;
  localparam int BURST_DEPTH = 8;
  localparam int CMD_DEPTH = 8;
  localparam int BURST_PTR_W = $clog2(BURST_DEPTH);
  localparam int CMD_PTR_W = $clog2(CMD_DEPTH);
  localparam int PROF_COUNT_W = $clog2(PROF_DEPTH + 1);
  localparam int WORDS_W = 10;

  // Burst queue entry, the fields that the write-data channel sees
  typedef struct packed {
    dma_src_e src;
    logic [BEAT_W-1:0] len;
  } burst_t;

  // Packer
  logic prof_ready;
  logic beam_last;
  logic close_valid;
  logic [BEAM_W-1:0] close_beam;
  logic [PROF_WORD_W-1:0] close_word;
  logic [BEAT_W-1:0] close_len;
  logic prof_pop;
  logic [AXI_DATA_W-1:0] prof_head;

  blr_dma_pack #(
      .DEPTH(PROF_DEPTH)
  ) u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_diag       (i_diag),
      .i_accept     (i_accept),
      .i_prof_valid (i_prof_valid),
      .i_prof       (i_prof),
      .o_prof_ready (prof_ready),
      .o_beam_last  (beam_last),
      .o_close_valid(close_valid),
      .o_close_beam (close_beam),
      .o_close_word (close_word),
      .o_close_len  (close_len),
      .i_pop        (prof_pop),
      .o_head       (prof_head)
  );

  // Burst queue, profile bursts from the packer and any other source beside them
  logic burst_push;
  burst_t burst_in;
  burst_t burst_head;
  logic burst_empty;
  logic burst_full;
  logic [BURST_PTR_W:0] burst_count;

  assign burst_push = close_valid || i_other_push;

  always_comb begin
    if (close_valid) begin
      burst_in.src = SRC_PROF;
      burst_in.len = close_len;
    end else begin
      burst_in.src = i_other_src;
      burst_in.len = i_other_len;
    end
  end

  blr_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (burst_push),
      .i_push_data(burst_in),
      .i_pop      (i_issue),
      .o_pop_data (burst_head),
      .o_empty    (burst_empty),
      .o_full     (burst_full),
      .o_count    (burst_count)
  );

  // Command queue and beat sequencer of the write-data channel
  logic cmd_full;
  logic [1:0] tag;
  logic [BEAT_W-1:0] beat;
  logic last_beat;
  logic take;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;

  blr_dma_beats #(
      .CMD_DEPTH(CMD_DEPTH),
      .TAG_W    (2),
      .BEAT_W   (BEAT_W),
      .DATA_W   (AXI_DATA_W)
  ) u_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_push  (i_issue),
      .i_cmd_tag   (burst_head.src),
      .i_cmd_len   (burst_head.len),
      .o_cmd_full  (cmd_full),
      .o_tag       (tag),
      .o_beat      (beat),
      .o_last      (last_beat),
      .o_take      (take),
      .i_word      (prof_head),
      .o_axi_wdata (wdata),
      .o_axi_wstrb (wstrb),
      .o_axi_wlast (wlast),
      .o_axi_wvalid(wvalid),
      .i_axi_wready(i_axi_wready)
  );

  assign prof_pop = take && (dma_src_e'(tag) == SRC_PROF);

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

  // Use the queues as the DMA does, proved there
  always_comb begin
    if (i_rst_n) begin
      assume (!(i_other_push && (i_other_src == SRC_PROF)));
      assume (!(burst_push && burst_full));
      assume (!(i_issue && (burst_empty || cmd_full)));
    end
  end

  // Start a frame with the packer closed, and hold the mode from the cycle after
  logic start_r;
  logic diag_r;

  always_ff @(posedge i_clk) begin
    start_r <= i_start;
    diag_r  <= i_diag;
  end

  always_comb begin
    if (i_rst_n && !init_r) begin
      if (!start_r) begin
        assume (i_diag == diag_r);
      end
      if (i_start || start_r) begin
        assume (!prof_ready);
      end
      if (i_start) begin
        assume ((u_pack.beats_r == '0) && !close_valid);
      end
    end
  end

  // Profile words of each beam come in lag order from lag 0
  logic [LAG_W-1:0] lag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      lag_r <= '0;
    end else if (i_prof_valid && prof_ready) begin
      lag_r <= i_prof.last ? '0 : lag_r + 1'b1;
    end
  end

  always_comb begin
    if (i_prof_valid) begin
      assume (i_prof.lag == lag_r);
      if (lag_r == LAG_W'(DIAG_SAMPLES - 1)) begin
        assume (i_prof.last);
      end
    end
  end

  // Count words pushed, popped and closed, and mark the end of the issued burst
  localparam int INDEX_W = 6;

  typedef logic [INDEX_W-1:0] index_t;

  index_t pushed_r;
  index_t popped_r;
  index_t closed_r;
  index_t issued_end_r;
  index_t burst_start_r[BURST_DEPTH];
  index_t cmd_start_r[CMD_DEPTH];

  logic [BURST_PTR_W-1:0] burst_rd;
  logic [BURST_PTR_W-1:0] burst_wr;
  logic [CMD_PTR_W-1:0] cmd_rd;
  logic [CMD_PTR_W-1:0] cmd_wr;
  logic [CMD_PTR_W:0] cmd_count;
  logic cmd_pop;

  assign burst_rd = u_burst_fifo.rd_ptr_r;
  assign burst_wr = u_burst_fifo.wr_ptr_r;
  assign cmd_rd = u_beats.u_cmd_fifo.rd_ptr_r;
  assign cmd_wr = u_beats.u_cmd_fifo.wr_ptr_r;
  assign cmd_count = u_beats.u_cmd_fifo.count_r;
  assign cmd_pop = u_beats.cmd_pop;

  // Words of a queued burst, none for a header or descriptor
  function automatic index_t burst_words(logic [5:0] entry);
    return (entry[5:4] == SRC_PROF) ? index_t'(entry[3:0]) + index_t'(1) : '0;
  endfunction

  index_t close_words;
  index_t active_words;
  index_t cmd_end[CMD_DEPTH];
  index_t burst_end[BURST_DEPTH];

  assign close_words = close_valid ? index_t'(close_len) + index_t'(1) : '0;
  assign active_words = (u_beats.act_r && (dma_src_e'(u_beats.tag_r) == SRC_PROF))
      ? index_t'(u_beats.len_r) - index_t'(u_beats.beat_r) + index_t'(1) : '0;

  always_comb begin
    for (int entry = 0; entry < CMD_DEPTH; entry++) begin
      cmd_end[entry] = cmd_start_r[entry] + burst_words(u_beats.u_cmd_fifo.mem_r[entry]);
    end
    for (int entry = 0; entry < BURST_DEPTH; entry++) begin
      burst_end[entry] = burst_start_r[entry] + burst_words(u_burst_fifo.mem_r[entry]);
    end
  end

  // Give every queued burst the index of its first word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
      popped_r <= '0;
      closed_r <= '0;
      issued_end_r <= '0;
    end else begin
      pushed_r <= pushed_r + index_t'(u_pack.push);
      popped_r <= popped_r + index_t'(prof_pop);
      closed_r <= closed_r + close_words;
      if (cmd_pop) begin
        issued_end_r <= cmd_end[cmd_rd];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_push) begin
      burst_start_r[burst_wr] <= closed_r;
    end
    if (i_issue) begin
      cmd_start_r[cmd_wr] <= burst_start_r[burst_rd];
    end
  end

  // Check that the bursts tile the held words in queue order
  function automatic logic [INDEX_W:0] distance(index_t index);
    return {1'b0, index_t'(index - popped_r)};
  endfunction

  logic [CMD_PTR_W-1:0] cmd_last;
  logic [BURST_PTR_W-1:0] burst_last;
  index_t cmd_tail_end;
  index_t queued_end;
  logic cmd_tiled;
  logic burst_tiled;
  logic [CMD_DEPTH-1:0] cmd_link;
  logic [CMD_DEPTH-1:0] cmd_order;
  logic [BURST_DEPTH-1:0] burst_link;
  logic [BURST_DEPTH-1:0] burst_order;

  assign cmd_last = cmd_wr - 1'b1;
  assign burst_last = burst_wr - 1'b1;
  assign cmd_tail_end = (cmd_count != '0) ? cmd_end[cmd_last] : issued_end_r;
  assign queued_end = (burst_count != '0) ? burst_end[burst_last] : cmd_tail_end;

  always_comb begin
    for (int entry = 0; entry < CMD_DEPTH; entry++) begin
      cmd_link[entry] = 1'b1;
      cmd_order[entry] = 1'b1;
      if (CMD_PTR_W'(entry - int'(cmd_rd)) < cmd_count) begin
        if (CMD_PTR_W'(entry) == cmd_rd) begin
          cmd_link[entry] = cmd_start_r[entry] == issued_end_r;
        end else begin
          cmd_link[entry] = cmd_start_r[entry] == cmd_end[(entry + CMD_DEPTH - 1) % CMD_DEPTH];
        end
        cmd_order[entry] = (distance(issued_end_r) <= distance(cmd_start_r[entry]))
            && (distance(cmd_end[entry]) <= distance(closed_r))
            && (distance(cmd_start_r[entry]) <= distance(cmd_end[entry]));
      end
    end
    for (int entry = 0; entry < BURST_DEPTH; entry++) begin
      burst_link[entry] = 1'b1;
      burst_order[entry] = 1'b1;
      if (BURST_PTR_W'(entry - int'(burst_rd)) < burst_count) begin
        if (BURST_PTR_W'(entry) == burst_rd) begin
          burst_link[entry] = burst_start_r[entry] == cmd_tail_end;
        end else begin
          burst_link[entry] = burst_start_r[entry] == burst_end[(entry + BURST_DEPTH - 1) % BURST_DEPTH];
        end
        burst_order[entry] = (distance(cmd_tail_end) <= distance(burst_start_r[entry]))
            && (distance(burst_end[entry]) <= distance(closed_r))
            && (distance(burst_start_r[entry]) <= distance(burst_end[entry]));
      end
    end
    cmd_tiled = (&cmd_link) && (&cmd_order);
    burst_tiled = (&burst_link) && (&burst_order);
  end

`ifdef PROVE_HELPERS
  // An open burst continues at the next lag and ends at its line
  f_open_burst :
  assert property (@(posedge i_clk) !i_rst_n || (u_pack.beats_r == '0)
      || (((i_diag ? PROF_WORD_W'(lag_r >> LANE_SEL_W) : lag_r)
      == u_pack.first_word_r + PROF_WORD_W'(u_pack.beats_r))
      && (5'(u_pack.first_word_r[BEAT_W-1:0]) + 5'(u_pack.beats_r) < 5'(MAX_BURST))));

  // The packer takes a word only with a free slot
  f_ready_room :
  assert property (@(posedge i_clk) !i_rst_n || !u_pack.prof_ready_r
      || (u_pack.fifo_count != PROF_COUNT_W'(PROF_DEPTH)));

  // Open, closed, queued and issued bursts tile the packer FIFO from its head
  f_words_counted :
  assert property (@(posedge i_clk) !i_rst_n
      || ((index_t'(u_pack.fifo_count) == index_t'(pushed_r - popped_r))
      && (pushed_r == closed_r + index_t'(u_pack.beats_r) + close_words)));

  f_issued_words :
  assert property (@(posedge i_clk) !i_rst_n
      || ((issued_end_r == popped_r + active_words)
      && (!u_beats.act_r || (u_beats.beat_r <= u_beats.len_r))));

  f_words_in_order :
  assert property (@(posedge i_clk) !i_rst_n
      || ((distance(closed_r) <= (INDEX_W + 1)'(u_pack.fifo_count))
      && (distance(issued_end_r) <= distance(cmd_tail_end))
      && (distance(cmd_tail_end) <= distance(closed_r))
      && (queued_end == closed_r)));

  f_cmd_tiled :
  assert property (@(posedge i_clk) !i_rst_n || cmd_tiled);

  f_burst_tiled :
  assert property (@(posedge i_clk) !i_rst_n || burst_tiled);
`endif

endmodule
