// SPAD DMA record count proof harness

// Runs the DMA with its real packers and queues, one channel, and checks that
// a final descriptor goes out only after every record beat of its entry has
// been addressed. Bursts are taken by the DMA's own context and source labels,
// which the entry run ties to their addresses, and the write-data channel is
// the stand-in. The run is bounded at 20 cycles, in which two frames reach
// their final descriptors and the second final's response returns.
module blr_spad_dma_records_formal
  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;
  import blr_spad_dma_pkg::*;
#(
    parameter int CHANNELS = 1
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int SEQ_W = 7;
  localparam int REC_W = TOTAL_W + 2;

  blr_spad_dma_formal_env #(
      .CHANNELS(CHANNELS),
      .SEQ_W(SEQ_W),
      .FEED_BEATS(1'b1),
      .RESPONSE_AFTER_WLAST(1'b0)
  ) u_env (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Reset only at the start. A later reset would begin the same runs afresh,
  // with the ring placement held over, so the bound covers those too.
  always_comb begin
    if (!u_env.init_r) begin
      assume (i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Record beats of each context

  // Each claim takes the context of its parity, as the DMA numbers them
  logic [RING_IDX_W-1:0] claims_r;
  logic [1:0][REC_W-1:0] rec_r;
  logic [1:0][REC_W-1:0] expected_r;
  logic aw_record;
  logic aw_final;
  logic aw_ctx;

  assign aw_ctx = u_env.u_dma.u_ring.aw_ctx_r;
  assign aw_record = (u_env.u_dma.u_ring.aw_src_r == SRC_HDR)
      || (u_env.u_dma.u_ring.aw_src_r == SRC_RAW) || (u_env.u_dma.u_ring.aw_src_r == SRC_RATE);
  assign aw_final = u_env.u_dma.u_ring.aw_src_r == SRC_FINAL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
      rec_r <= '0;
    end else begin
      if (u_env.claim) begin
        claims_r <= claims_r + 1'b1;
        rec_r[claims_r[0]] <= '0;
        expected_r[claims_r[0]] <= REC_W'(CHANNELS) * (REC_W'(HDR_WORDS)
            + (REC_W'(u_env.claim_chan_beats) << u_env.claim_frame.cfg.raw));
      end
      if (u_env.aw_fire && aw_record) begin
        rec_r[aw_ctx] <= rec_r[aw_ctx] + REC_W'(u_env.awlen) + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // A final descriptor goes out only after every record beat of its entry
  f_final_after_records :
  assert property (@(posedge i_clk) !i_rst_n || !(u_env.awvalid && aw_final)
      || (rec_r[aw_ctx] == expected_r[aw_ctx]));

  // Reach the final of the second frame, and the response that completes it
  c_second_final :
  cover property (@(posedge i_clk) i_rst_n && u_env.awvalid && aw_final && (claims_r >= 5'd2)
      && (u_env.ring_wr == 5'd1));

  c_two_frames :
  cover property (@(posedge i_clk) i_rst_n && u_env.b_fire
      && (u_env.u_dma.u_ring.b_tag.kind == RESP_FINAL) && (u_env.ring_wr == 5'd1));

endmodule
