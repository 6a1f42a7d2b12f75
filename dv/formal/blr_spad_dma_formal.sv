// SPAD DMA proof harness

module blr_spad_dma_formal
  import blr_spad_pkg::*;
  import blr_dma_ring_pkg::*;
  import blr_spad_dma_pkg::*;
  import blr_spad_dma_formal_pkg::*;
#(
    parameter int CHANNELS = 1
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int SEQ_W = 7;
  localparam int AGE_W = 6;
  localparam int REC_W = TOTAL_W + 2;
  localparam int ENTRY_PAGES = entry_bytes(CHANNELS) >> PAGE_OFF_W;

  // Feed beats to the real packers, and answer a burst after its address and
  // its last data beat
  blr_spad_dma_formal_env #(
      .CHANNELS(CHANNELS),
      .SEQ_W(SEQ_W),
      .FEED_BEATS(1'b1),
      .RESPONSE_AFTER_WLAST(1'b1)
  ) u_env (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Entries of the ring as seen on the bus

  logic [SEQ_W-1:0] owed;
  logic [RING_IDX_W-1:0] claims_r;
  logic [RING_IDX_W-1:0] issued_r;
  logic [RING_IDX_W-1:0] done_r;
  logic [RING_IDX_W-1:0] older;
  logic [RING_IDX_W-1:0] newer;
  logic [RING_IDX_W-1:0] live;
  logic [PAGE_W-1:0] older_page;
  logic [PAGE_W-1:0] newer_page;
  logic [PAGE_W-1:0] aw_page;
  logic in_older;
  logic in_newer;
  logic aw_entry;
  logic aw_desc;
  logic aw_final;
  logic [1:0][1:0] desc_count_r;
  logic [1:0] has_r;
  logic [1:0][AGE_W-1:0] age_r;
  logic [1:0][REC_W-1:0] rec_r;
  logic [1:0][REC_W-1:0] expected_r;
  logic [1:0][SEQ_W-1:0] final_seq_r;
  logic [1:0] entry_desc_count;

  assign owed = u_env.aw_count_r - u_env.b_count_r;
  assign older = done_r;
  assign newer = done_r + 1'b1;
  assign live = claims_r - done_r;
  assign older_page = entry_page(u_env.base_r, u_env.stride_r, older);
  assign newer_page = entry_page(u_env.base_r, u_env.stride_r, newer);
  assign aw_page = u_env.awaddr[AXI_ADDR_W-1:PAGE_OFF_W];
  assign in_older = (live != '0) && (PAGE_W'(aw_page - older_page) < PAGE_W'(ENTRY_PAGES));
  assign in_newer = (live >= RING_IDX_W'(2))
      && (PAGE_W'(aw_page - newer_page) < PAGE_W'(ENTRY_PAGES));

  // Entry of the burst on the address channel, descriptor writes and the final of each entry
  assign aw_entry = in_older ? older[0] : newer[0];
  assign entry_desc_count = in_older ? desc_count_r[older[0]] : desc_count_r[newer[0]];
  assign aw_desc = (u_env.awaddr[PAGE_OFF_W-1:0] < PAGE_OFF_W'(HDR_OFF))
      && (aw_page == (in_older ? older_page : newer_page));
  assign aw_final = aw_desc && (entry_desc_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
      issued_r <= '0;
      done_r <= '0;
      has_r <= '0;
      for (int k = 0; k < 2; k++) begin
        desc_count_r[k] <= '0;
        age_r[k] <= '0;
        rec_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (u_env.aw_fire && (age_r[k] != '1)) begin
          age_r[k] <= age_r[k] + 1'b1;
        end
      end
      if (u_env.claim) begin
        claims_r <= claims_r + 1'b1;
        has_r[claims_r[0]] <= 1'b0;
        desc_count_r[claims_r[0]] <= '0;
        rec_r[claims_r[0]] <= '0;
        expected_r[claims_r[0]] <= REC_W'(CHANNELS) * (REC_W'(HDR_WORDS)
            + REC_W'(u_env.claim_chan_beats) * (u_env.claim_frame.cfg.raw ? REC_W'(2) : REC_W'(1)));
      end
      if (u_env.aw_fire) begin
        if (aw_desc) begin
          desc_count_r[aw_entry] <= desc_count_r[aw_entry] + 1'b1;
        end else begin
          rec_r[aw_entry] <= rec_r[aw_entry] + REC_W'(u_env.awlen) + 1'b1;
        end
        if (aw_final) begin
          issued_r <= issued_r + 1'b1;
          final_seq_r[aw_entry] <= u_env.aw_count_r;
        end else begin
          has_r[aw_entry] <= 1'b1;
          age_r[aw_entry] <= '0;
        end
      end
      if (u_env.b_fire && (issued_r != done_r) && (u_env.b_count_r == final_seq_r[done_r[0]])) begin
        done_r <= done_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

  // The run is bounded at 14 cycles, in which the first frame reaches its final descriptor. An
  // inductive strengthening over the response queue, the packer queues and the header slots did
  // not finish within minutes, and deeper runs grow past the time a proof may take in CI.

  // Every burst lands in an entry that is claimed and not yet complete, so a dropped frame
  // writes nothing
  f_write_in_live_entry :
  assert property (@(posedge i_clk) !i_rst_n || ((live <= RING_IDX_W'(2))
      && (!u_env.awvalid || in_older || in_newer)));

  // No burst is longer than 16 beats or crosses 4 KiB
  f_burst_in_page :
  assert property (@(posedge i_clk) !i_rst_n || !u_env.awvalid
      || ((u_env.awlen < AXI_LEN_W'(MAX_BURST))
      && (13'(u_env.awaddr[PAGE_OFF_W-1:0]) + ((13'(u_env.awlen) + 13'd1) << BYTE_SEL_W)
      <= 13'h1000)));

  // Final descriptors go out in claim order, each after every record of its entry and every
  // response of the entry's other writes
  f_final_in_claim_order :
  assert property (@(posedge i_clk) !i_rst_n || !(u_env.awvalid && aw_final)
      || ((issued_r != claims_r)
      && (u_env.awaddr == {entry_page(
      u_env.base_r, u_env.stride_r, issued_r
  ), PAGE_OFF_W'(DESC_OFF)})));

  f_final_after_records :
  assert property (@(posedge i_clk) !i_rst_n || !(u_env.awvalid && aw_final)
      || (rec_r[aw_entry] == expected_r[aw_entry]));

  f_final_after_responses :
  assert property (@(posedge i_clk) !i_rst_n || !(u_env.awvalid && aw_final)
      || (has_r[aw_entry] && (SEQ_W'(age_r[aw_entry]) >= owed)));

  f_one_final :
  assert property (@(posedge i_clk) !i_rst_n || !(u_env.awvalid && aw_desc)
      || (entry_desc_count != 2'd2));

  // RING_WR counts the entries whose final response has returned
  f_ring_wr :
  assert property (@(posedge i_clk) !i_rst_n || (u_env.ring_wr == done_r));

endmodule
