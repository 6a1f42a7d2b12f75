// DMA write-data channel proof harness

module blr_dma_wdata_formal
  import blr_pkg::*;
  import blr_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_cmd_push,
    input dma_wcmd_t i_cmd,
    input logic i_hdr_load,
    input blr_hdr_t i_hdr,
    input logic [CLIP_W-1:0] i_hdr_clip,
    input logic i_diag,
    input dma_desc_t i_clear_desc,
    input dma_desc_t i_final_desc,
    input logic i_final_error,
    input logic [AXI_DATA_W-1:0] i_prof_head,
    input logic i_axi_wready,
    input logic i_pick
);

  localparam int INDEX_W = 5;

  logic cmd_full;
  logic prof_pop;
  logic done;
  dma_src_e done_src;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;

  blr_dma_wdata u_wdata (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_push   (i_cmd_push),
      .i_cmd        (i_cmd),
      .o_cmd_full   (cmd_full),
      .i_hdr_load   (i_hdr_load),
      .i_hdr        (i_hdr),
      .i_hdr_clip   (i_hdr_clip),
      .i_diag       (i_diag),
      .i_clear_desc (i_clear_desc),
      .i_final_desc (i_final_desc),
      .i_final_error(i_final_error),
      .o_prof_pop   (prof_pop),
      .i_prof_head  (i_prof_head),
      .o_done       (done),
      .o_done_src   (done_src),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (i_axi_wready)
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

  // Commands come only with room, as the address channel issues them
  always_comb begin
    if (i_rst_n && i_cmd_push) begin
      assume (!cmd_full);
    end
  end

  // Follow one command picked at random to its last beat
  logic w_fire;
  logic [INDEX_W-1:0] cmd_index_r;
  logic [INDEX_W-1:0] w_index_r;
  logic tracking_r;
  logic [INDEX_W-1:0] track_index_r;
  logic [BEAT_W-1:0] track_len_r;
  logic [BEAT_W:0] beat_r;
  logic track_beat;

  assign w_fire = wvalid && i_axi_wready;
  assign track_beat = tracking_r && w_fire && (w_index_r == track_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_index_r <= '0;
      w_index_r <= '0;
      tracking_r <= 1'b0;
      track_index_r <= '0;
      track_len_r <= '0;
      beat_r <= '0;
    end else begin
      cmd_index_r <= cmd_index_r + INDEX_W'(i_cmd_push);
      if (w_fire && wlast) begin
        w_index_r <= w_index_r + 1'b1;
      end
      if (i_cmd_push && i_pick && !tracking_r) begin
        tracking_r <= 1'b1;
        track_index_r <= cmd_index_r;
        track_len_r <= i_cmd.len;
        beat_r <= '0;
      end else if (track_beat) begin
        beat_r <= beat_r + 1'b1;
        if (wlast) begin
          tracking_r <= 1'b0;
        end
      end
    end
  end

  // Bursts whose last beat has left the command stepper
  localparam int CMD_DEPTH = 8;
  localparam int CMD_PTR_W = 3;

  logic [INDEX_W-1:0] taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else if (u_wdata.u_beats.take && u_wdata.u_beats.last_beat) begin
      taken_r <= taken_r + 1'b1;
    end
  end

  // Place of the tracked command: queued, stepping, or its last beat on the bus
  logic [INDEX_W-1:0] ahead;
  logic [INDEX_W-1:0] queue_offset;
  logic [CMD_PTR_W-1:0] queue_entry;
  logic last_in_output;
  logic track_placed;

  assign ahead = track_index_r - taken_r;
  assign queue_offset = ahead - INDEX_W'(u_wdata.u_beats.act_r);
  assign queue_entry = CMD_PTR_W'(u_wdata.u_beats.u_cmd_fifo.rd_ptr_r + CMD_PTR_W'(queue_offset));
  assign last_in_output = u_wdata.u_beats.wvalid_r && u_wdata.u_beats.wlast_r;

  always_comb begin
    track_placed = 1'b1;
    if (tracking_r) begin
      if (ahead == '1) begin
        track_placed = last_in_output && (w_index_r == track_index_r)
            && (beat_r == {1'b0, track_len_r});
      end else if ((ahead == '0) && u_wdata.u_beats.act_r) begin
        if (w_index_r == track_index_r) begin
          track_placed = (u_wdata.u_beats.len_r == track_len_r)
              && ({1'b0, u_wdata.u_beats.beat_r}
              == beat_r + (BEAT_W + 1)'(u_wdata.u_beats.wvalid_r))
              && !last_in_output;
        end else begin
          track_placed = (u_wdata.u_beats.len_r == track_len_r) && (u_wdata.u_beats.beat_r == '0)
              && (beat_r == '0) && last_in_output && (w_index_r + 1'b1 == track_index_r);
        end
      end else begin
        track_placed = (queue_offset < INDEX_W'(u_wdata.u_beats.u_cmd_fifo.count_r))
            && (u_wdata.u_beats.u_cmd_fifo.mem_r[queue_entry][BEAT_W-1:0] == track_len_r)
            && (beat_r == '0);
      end
    end
  end

  // Counts of commands, stepped bursts and finished bursts agree
  f_counts :
  assert property (@(posedge i_clk) !i_rst_n
      || ((taken_r == w_index_r + INDEX_W'(last_in_output))
      && (cmd_index_r == taken_r + INDEX_W'(u_wdata.u_beats.act_r)
      + INDEX_W'(u_wdata.u_beats.u_cmd_fifo.count_r))
      && (!u_wdata.u_beats.act_r || (u_wdata.u_beats.beat_r <= u_wdata.u_beats.len_r))
      && (!u_wdata.u_beats.wvalid_r || u_wdata.u_beats.wlast_r || u_wdata.u_beats.act_r)));

  f_track_placed :
  assert property (@(posedge i_clk) !i_rst_n || track_placed);

  // Every command gives LEN + 1 beats, in command order, with WLAST on the last
  f_wlast_on_last_beat :
  assert property (@(posedge i_clk) !i_rst_n || !track_beat
      || (wlast == (beat_r == {1'b0, track_len_r})));

  f_w_has_command :
  assert property (@(posedge i_clk) !i_rst_n || !wvalid || (w_index_r != cmd_index_r));

endmodule

bind blr_dma_wdata_formal.u_wdata.u_beats.u_cmd_fifo blr_fifo_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (i_push),
    .i_pop   (i_pop),
    .i_empty (empty_r),
    .i_full  (full_r),
    .i_count (count_r),
    .i_wr_ptr(wr_ptr_r),
    .i_rd_ptr(rd_ptr_r)
);
