// SPAD DMA ring proof harness

// Runs the DMA with both packers and the write-data channel cut to their
// handshakes (blr_spad_dma_ring_pack.sv, blr_spad_dma_formal_wdata.sv) and with
// queues of at most 4 entries (blr_spad_dma_ring_fifo.sv), so at most 4
// bursts are outstanding instead of 32. One channel, with the ring base and
// stride narrowed to pages below 8. The proofs leave out beat counts and the
// order of beats, record contents, the W channel and error responses, and
// take a burst as answerable once its address has gone out. A burst's
// context and source are read from the DMA's own labels, and the entry run
// ties both to the burst's address.
module blr_spad_dma_ring_formal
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

  localparam int SEQ_W = 4;
  localparam int ENTRY_PAGES = entry_bytes(CHANNELS) >> PAGE_OFF_W;

  // Feed no beats, keep the ring below page 8, and answer a burst any time
  // after its address
  blr_spad_dma_formal_env #(
      .CHANNELS(CHANNELS),
      .SEQ_W(SEQ_W),
      .FEED_BEATS(1'b0),
      .PAGE_FREE_W(3),
      .RESPONSE_AFTER_WLAST(1'b0)
  ) u_env (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Entries of the ring as seen on the bus

  // Each claim takes a context by its parity, as the DMA's are numbered. A
  // burst belongs to the context the DMA labels it with, and the first
  // property ties that label to the burst's address.
  logic [RING_IDX_W-1:0] claims_r;
  logic [RING_IDX_W-1:0] issued_r;
  logic [RING_IDX_W-1:0] done_r;
  logic [1:0][RING_IDX_W-1:0] index_r;
  logic [1:0] live_r;
  logic [1:0][1:0] desc_count_r;
  logic [1:0] owed_r;
  logic [1:0][SEQ_W-1:0] last_seq_r;
  logic [1:0] final_owed_r;
  logic [1:0][SEQ_W-1:0] final_seq_r;
  logic aw_ctx;
  logic [PAGE_W-1:0] aw_page;
  logic [PAGE_W-1:0] ctx_page;
  logic aw_desc;
  logic aw_final;
  logic aw_desc_addr;
  logic [1:0] b_last;
  logic [1:0] b_final;

  // Take descriptor writes and finals by their labels too, and prove the
  // labels against the addresses in the entry run only, which keeps the
  // addresses out of the other runs
  assign aw_ctx = u_env.u_dma.u_ring.aw_ctx_r;
  assign aw_page = u_env.awaddr[AXI_ADDR_W-1:PAGE_OFF_W];
  assign ctx_page = entry_page(u_env.base_r, u_env.stride_r, index_r[aw_ctx]);
  assign aw_desc = (u_env.u_dma.u_ring.aw_src_r == SRC_CLEAR) || (u_env.u_dma.u_ring.aw_src_r == SRC_FINAL);
  assign aw_final = u_env.u_dma.u_ring.aw_src_r == SRC_FINAL;
  assign aw_desc_addr = (u_env.awaddr[PAGE_OFF_W-1:0] == PAGE_OFF_W'(DESC_OFF)) && (aw_page == ctx_page);

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      b_last[c]  = u_env.b_fire && owed_r[c] && (u_env.b_count_r == last_seq_r[c]);
      b_final[c] = u_env.b_fire && final_owed_r[c] && (u_env.b_count_r == final_seq_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
      issued_r <= '0;
      done_r <= '0;
      live_r <= '0;
      owed_r <= '0;
      final_owed_r <= '0;
      for (int c = 0; c < 2; c++) begin
        index_r[c] <= '0;
        desc_count_r[c] <= '0;
        last_seq_r[c] <= '0;
        final_seq_r[c] <= '0;
      end
    end else begin
      if (u_env.claim) begin
        claims_r <= claims_r + 1'b1;
        index_r[claims_r[0]] <= claims_r;
        live_r[claims_r[0]] <= 1'b1;
        desc_count_r[claims_r[0]] <= '0;
      end

      // Note the last response each context owes, and its final
      for (int c = 0; c < 2; c++) begin
        if (b_last[c]) begin
          owed_r[c] <= 1'b0;
        end
        if (b_final[c]) begin
          final_owed_r[c] <= 1'b0;
          live_r[c] <= 1'b0;
          done_r <= done_r + 1'b1;
        end
      end
      if (u_env.aw_fire) begin
        if (aw_desc) begin
          desc_count_r[aw_ctx] <= desc_count_r[aw_ctx] + 1'b1;
        end
        if (aw_final) begin
          issued_r <= issued_r + 1'b1;
          final_owed_r[aw_ctx] <= 1'b1;
          final_seq_r[aw_ctx] <= u_env.aw_count_r;
        end else begin
          owed_r[aw_ctx] <= 1'b1;
          last_seq_r[aw_ctx] <= u_env.aw_count_r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties

`ifdef PROVE_ENTRY
  // Every burst lands in the entry of a claimed frame not yet complete, and no
  // more than 16 entries are claimed ahead of RING_RD, so a dropped frame
  // writes nothing
  f_write_in_live_entry :
  assert property (@(posedge i_clk) !i_rst_n || !u_env.awvalid
      || (live_r[aw_ctx] && (PAGE_W'(aw_page - ctx_page) < PAGE_W'(ENTRY_PAGES))));

  f_desc_by_address :
  assert property (@(posedge i_clk) !i_rst_n || !u_env.awvalid || (aw_desc == aw_desc_addr));

  f_final_second :
  assert property (@(posedge i_clk) !i_rst_n || !(u_env.awvalid && aw_desc)
      || (aw_final == (desc_count_r[aw_ctx] != '0)));

  f_ring_not_overrun :
  assert property (@(posedge i_clk) !i_rst_n
      || (RING_IDX_W'(claims_r - u_env.ring_rd) <= RING_IDX_W'(RING_ENTRIES)));

`endif

`ifdef PROVE_RING
  // Final descriptors go out in claim order. Each index is issued once, so
  // each entry has one final.
  f_final_in_claim_order :
  assert property (@(posedge i_clk) !i_rst_n || !(u_env.awvalid && aw_final)
      || (index_r[aw_ctx] == issued_r));

  // Entries complete in claim order, and RING_WR counts them
  f_complete_in_claim_order :
  assert property (@(posedge i_clk) !i_rst_n || !b_final[0] || (index_r[0] == done_r));

  f_complete_in_claim_order_odd :
  assert property (@(posedge i_clk) !i_rst_n || !b_final[1] || (index_r[1] == done_r));

  f_ring_wr :
  assert property (@(posedge i_clk) !i_rst_n || (u_env.ring_wr == done_r));

  // A final descriptor goes out after the responses of every other write of
  // its entry
  f_final_after_responses :
  assert property (@(posedge i_clk) !i_rst_n || !(u_env.awvalid && aw_final) || !owed_r[aw_ctx]);
`endif


`ifdef PROVE_HELPERS
`ifdef PROVE_RING
  `define RING_FACT assert
`else
  `define RING_FACT assume
`endif

  // ---------------------------------------------------------------------------
  // Strengthening for k-induction

  // The ring run proves these facts. The entry run assumes them, which is
  // sound because the ring run proves them under the same environment.

  localparam int TAG_SLOTS = 4;
  localparam int QUEUE_SLOTS = 4;

  logic [SEQ_W-1:0] on_bus;
  logic [RING_IDX_W-1:0] claimed;
  dma_tag_t tag_at[TAG_SLOTS];
  logic [TAG_SLOTS-1:0] tag_queued;
  logic [TAG_SLOTS-1:0] tag_on_bus;
  dma_resp_e aw_kind;
  logic [1:0][PENDING_W-1:0] pending_sum;
  logic [1:0][2:0] clear_tags;
  logic [1:0] slots_full;
  logic [1:0] slots_sent;
  logic slot_rel;

  function automatic logic [PENDING_W-1:0] queued_bursts(
      input logic [CTX_W-1:0] ctx, input logic [2:0] count, input logic [1:0] read,
      input dma_burst_t mem[QUEUE_SLOTS], input logic close_valid,
      input logic [CTX_W-1:0] close_ctx);
    queued_bursts = PENDING_W'(close_valid && (close_ctx == ctx));
    for (int j = 0; j < QUEUE_SLOTS; j++) begin
      if ((3'(j) < count) && (mem[2'(read+2'(j))].ctx == ctx)) begin
        queued_bursts = queued_bursts + 1'b1;
      end
    end
  endfunction

  assign on_bus = u_env.aw_count_r - u_env.b_count_r;
  assign claimed = claims_r - done_r;
  assign aw_kind = (u_env.u_dma.u_ring.aw_src_r == SRC_FINAL) ? RESP_FINAL
      : (u_env.u_dma.u_ring.aw_src_r == SRC_CLEAR) ? RESP_CLEAR : RESP_RECORD;
  assign slots_full = 2'(u_env.u_dma.u_ring.slot_full_r[0]) + 2'(u_env.u_dma.u_ring.slot_full_r[1]);
  assign slots_sent = 2'(u_env.u_dma.u_ring.slot_sent_r[0]) + 2'(u_env.u_dma.u_ring.slot_sent_r[1]);

  always_comb begin
    for (int j = 0; j < TAG_SLOTS; j++) begin
      tag_at[j] = u_env.u_dma.u_ring.u_tag_fifo.mem_r[2'(u_env.u_dma.u_ring.u_tag_fifo.rd_ptr_r+2'(j))];
      tag_queued[j] = 6'(j) < u_env.u_dma.u_ring.u_tag_fifo.count_r;
      tag_on_bus[j] = SEQ_W'(j) < on_bus;
    end
    for (int c = 0; c < 2; c++) begin
      pending_sum[c] = queued_bursts(
        CTX_W'(c),
        u_env.u_dma.u_raw.u_burst_fifo.count_r,
        u_env.u_dma.u_raw.u_burst_fifo.rd_ptr_r,
        u_env.u_dma.u_raw.u_burst_fifo.mem_r,
        u_env.u_dma.u_raw.close_valid_r,
        u_env.u_dma.u_raw.close_ctx_r
      ) + queued_bursts(
        CTX_W'(c),
        u_env.u_dma.u_rate.u_burst_fifo.count_r,
        u_env.u_dma.u_rate.u_burst_fifo.rd_ptr_r,
        u_env.u_dma.u_rate.u_burst_fifo.mem_r,
        u_env.u_dma.u_rate.close_valid_r,
        u_env.u_dma.u_rate.close_ctx_r
      );
      clear_tags[c] = '0;
      for (int k = 0; k < 2; k++) begin
        if (u_env.u_dma.u_ring.slot_full_r[k] && !u_env.u_dma.u_ring.slot_sent_r[k] && (u_env.u_dma.u_ring.slot_ctx_r[k] == CTX_W'(c))) begin
          pending_sum[c] = pending_sum[c] + 1'b1;
        end
      end
      for (int j = 0; j < TAG_SLOTS; j++) begin
        if (tag_queued[j] && (tag_at[j].ctx == CTX_W'(c)) && (tag_at[j].kind == RESP_RECORD)) begin
          pending_sum[c] = pending_sum[c] + 1'b1;
        end
        if (tag_queued[j] && (tag_at[j].ctx == CTX_W'(c)) && (tag_at[j].kind == RESP_CLEAR)) begin
          clear_tags[c] = clear_tags[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && !u_env.init_r) begin
      // Counts and queues
      `RING_FACT(claims_r == u_env.u_dma.u_ring.claim_idx_r);
      `RING_FACT(u_env.ring_wr == done_r);
      `RING_FACT(on_bus <= SEQ_W'(TAG_SLOTS));
      `RING_FACT(u_env.u_dma.u_ring.u_tag_fifo.count_r == 6'(on_bus) + 6'(u_env.u_dma.u_ring.awvalid_r));
      `RING_FACT(!u_env.u_dma.u_ring.awvalid_r || (u_env.u_dma.u_ring.aw_src_r <= SRC_RATE));
      `RING_FACT(RING_IDX_W'(issued_r - done_r) <= claimed);
      `RING_FACT(claimed <= RING_IDX_W'(2));
      `RING_FACT(u_env.u_dma.u_ring.fin_ctx_r == (issued_r[0] ^ (u_env.u_dma.u_ring.awvalid_r && aw_final)));
      `RING_FACT(u_env.u_dma.u_ring.busy_r == live_r);
      `RING_FACT(
          !u_env.u_dma.u_ring.awvalid_r || ((tag_at[on_bus[1:0]].ctx == aw_ctx)
          && (tag_at[on_bus[1:0]].kind == aw_kind)));
      if (u_env.u_dma.u_ring.awvalid_r && aw_final) begin
        `RING_FACT(live_r[aw_ctx] && (index_r[aw_ctx] == issued_r) && (aw_ctx == issued_r[0]));
      end

      // Feed of the newest frame
      if (u_env.u_dma.u_ring.state_r != 2'd0) begin
        `RING_FACT(
            u_env.u_dma.u_ring.busy_r[u_env.u_dma.u_ring.feed_ctx_r] && !u_env.u_dma.u_ring.fed_r[u_env.u_dma.u_ring.feed_ctx_r]);
      end
      if (u_env.u_dma.u_raw.open_r || u_env.u_dma.u_rate.open_r) begin
        `RING_FACT(u_env.u_dma.u_ring.state_r == 2'd3);
      end
      if (u_env.u_dma.u_ring.clear_pend_r) begin
        `RING_FACT(
            u_env.u_dma.u_ring.busy_r[u_env.u_dma.u_ring.feed_ctx_r] && !u_env.u_dma.u_ring.clear_done_r[u_env.u_dma.u_ring.feed_ctx_r]
            && (clear_tags[u_env.u_dma.u_ring.feed_ctx_r] == '0));
      end

      // Header slots in ring order
      slot_rel = 1'b0;
      `RING_FACT(2'(u_env.u_dma.u_wdata.hdr_owed_r) == slots_sent);
      `RING_FACT(slots_sent <= slots_full);
      `RING_FACT(u_env.u_dma.u_ring.hdr_iss_r == (u_env.u_dma.u_wdata.done_slot_r + slots_sent[0]));
      `RING_FACT(u_env.u_dma.u_ring.hdr_wr_r == (u_env.u_dma.u_wdata.done_slot_r + slots_full[0]));
      for (int k = 0; k < 2; k++) begin
        slot_rel = 1'(k) - u_env.u_dma.u_wdata.done_slot_r;
        `RING_FACT(u_env.u_dma.u_ring.slot_sent_r[k] == (2'(slot_rel) < slots_sent));
        `RING_FACT(u_env.u_dma.u_ring.slot_full_r[k] == (2'(slot_rel) < slots_full));
      end

      for (int c = 0; c < 2; c++) begin
        // Live frames are the newest claims
        `RING_FACT(
            live_r[c] == ((claimed == RING_IDX_W'(2))
            || ((claimed == RING_IDX_W'(1)) && (done_r[0] == 1'(c)))));
        if (live_r[c]) begin
          `RING_FACT(index_r[c] == ((done_r[0] == 1'(c)) ? done_r : done_r + 1'b1));
        end
        `RING_FACT(
            final_owed_r[c] == (live_r[c]
            && (RING_IDX_W'(index_r[c] - done_r) < RING_IDX_W'(issued_r - done_r))));
        if (live_r[c]) begin
          `RING_FACT(
              u_env.u_dma.u_ring.final_sent_r[c] == (final_owed_r[c]
              || (u_env.u_dma.u_ring.awvalid_r && aw_final && (aw_ctx == 1'(c)))));
        end
        if (final_owed_r[c]) begin
          `RING_FACT(SEQ_W'(final_seq_r[c] - u_env.b_count_r) < on_bus);
          `RING_FACT(
              (tag_at[2'(final_seq_r[c] - u_env.b_count_r)].ctx == 1'(c))
              && (tag_at[2'(final_seq_r[c] - u_env.b_count_r)].kind == RESP_FINAL));
        end
        if (final_owed_r[c] && (done_r[0] != 1'(c))) begin
          `RING_FACT(
              final_owed_r[done_r[0]] && (SEQ_W'(final_seq_r[done_r[0]] - u_env.b_count_r)
              < SEQ_W'(final_seq_r[c] - u_env.b_count_r)));
        end
        if (owed_r[c]) begin
          `RING_FACT(SEQ_W'(last_seq_r[c] - u_env.b_count_r) < on_bus);
          `RING_FACT(
              (tag_at[2'(last_seq_r[c] - u_env.b_count_r)].ctx == 1'(c))
              && (tag_at[2'(last_seq_r[c] - u_env.b_count_r)].kind != RESP_FINAL));
        end

        // Responses each context owes
        `RING_FACT(u_env.u_dma.u_ring.pending_r[c] == pending_sum[c]);
        `RING_FACT(live_r[c] || (u_env.u_dma.u_ring.pending_r[c] == '0));
        `RING_FACT(clear_tags[c] <= 3'd1);
        if (u_env.u_dma.u_ring.clear_done_r[c]) begin
          `RING_FACT(clear_tags[c] == '0);
        end
        if (u_env.u_dma.u_ring.fed_r[c] && live_r[c]) begin
          `RING_FACT(
              u_env.u_dma.u_ring.feed_ctx_r != 1'(c) || ((u_env.u_dma.u_ring.state_r == 2'd0)
              && !u_env.u_dma.u_raw.open_r && !u_env.u_dma.u_rate.open_r));
        end
        if (u_env.u_dma.u_ring.final_sent_r[c] && live_r[c]) begin
          `RING_FACT(
              u_env.u_dma.u_ring.fed_r[c] && (u_env.u_dma.u_ring.pending_r[c] == '0) && u_env.u_dma.u_ring.clear_done_r[c]);
        end
        if (final_owed_r[c] && owed_r[c]) begin
          `RING_FACT(
              SEQ_W'(last_seq_r[c] - u_env.b_count_r) < SEQ_W'(final_seq_r[c] - u_env.b_count_r));
        end
      end

      for (int j = 0; j < TAG_SLOTS; j++) begin
        if (tag_queued[j]) begin
          `RING_FACT(live_r[tag_at[j].ctx] && (tag_at[j].kind != 2'd3));
        end
        if (tag_on_bus[j] && (tag_at[j].kind == RESP_FINAL)) begin
          `RING_FACT(
              final_owed_r[tag_at[j].ctx]
              && (final_seq_r[tag_at[j].ctx] == SEQ_W'(u_env.b_count_r + SEQ_W'(j))));
        end
        if (tag_on_bus[j] && (tag_at[j].kind != RESP_FINAL)) begin
          `RING_FACT(
              owed_r[tag_at[j].ctx]
              && (SEQ_W'(j) <= SEQ_W'(last_seq_r[tag_at[j].ctx] - u_env.b_count_r)));
        end
      end
    end
  end
`endif

`ifdef PROVE_ENTRY
  // ---------------------------------------------------------------------------
  // Strengthening of the entry run

  localparam int AREA_PAGE = CHAN_OFF >> PAGE_OFF_W;
  localparam int HDR_WORD_OFF = HDR_OFF >> BYTE_SEL_W;
  localparam int HDR_WORD_LAST = HDR_WORD_OFF + (CHANNELS - 1) * (HDR_STRIDE >> BYTE_SEL_W);

  logic started_r;
  logic loaded_r;
  logic [RING_IDX_W-1:0] newest;
  logic [PAGE_W-1:0] newest_page;
  logic [1:0] clear_sent;

  assign newest = claims_r - 1'b1;
  assign newest_page = entry_page(u_env.base_r, u_env.stride_r, newest);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      loaded_r  <= 1'b0;
    end else begin
      if (u_env.claim) begin
        started_r <= 1'b1;
        loaded_r  <= 1'b0;
      end else if (u_env.u_dma.u_ring.load) begin
        loaded_r <= 1'b1;
      end
    end
  end

  function automatic logic burst_in_area(input dma_burst_t burst);
    logic [PAGE_W-1:0] offset;
    offset = PAGE_W'(burst.addr[WORD_ADDR_W-1:PAGE_WORD_W] -
                     entry_page(u_env.base_r, u_env.stride_r, index_r[burst.ctx]));
    burst_in_area = live_r[burst.ctx] && (offset >= PAGE_W'(AREA_PAGE))
        && (offset < PAGE_W'(ENTRY_PAGES));
  endfunction

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      clear_sent[c] = !((u_env.u_dma.u_ring.feed_ctx_r == 1'(c)) && ((u_env.u_dma.u_ring.state_r == 2'd1)
          || (u_env.u_dma.u_ring.state_r == 2'd2) || u_env.u_dma.u_ring.clear_pend_r))
          && !(u_env.u_dma.u_ring.awvalid_r && (u_env.u_dma.u_ring.aw_src_r == SRC_CLEAR) && (aw_ctx == 1'(c)));
    end
  end

  always_comb begin
    if (i_rst_n && !u_env.init_r) begin
      // Ring rows ahead of RING_RD
      assert (RING_IDX_W'(done_r - u_env.ring_rd_r) <= RING_IDX_W'(claims_r - u_env.ring_rd_r));
      assert (RING_IDX_W'(claims_r - u_env.ring_rd_r) <= RING_IDX_W'(RING_ENTRIES));

      // Placement of the newest frame
      if (started_r) begin
        assert ((u_env.u_dma.u_ring.base_r == u_env.base_r) && (u_env.u_dma.u_ring.stride_r == u_env.stride_r));
        assert (u_env.u_dma.u_ring.entry_sel_r == newest[3:0]);
        assert ((CHAN_W + 1)'(u_env.hdr_left_r + u_env.u_dma.u_ring.hdr_count_r) == (CHAN_W + 1)'(CHANNELS));
        assert (u_env.u_dma.u_ring.hdr_count_r <= (CHAN_W + 1)'(CHANNELS));
        assert (u_env.u_dma.u_ring.feed_ctx_r == newest[0]);
        assert (!live_r[newest[0]] || (index_r[newest[0]] == newest));
      end else begin
        assert ((u_env.u_dma.u_ring.state_r == 2'd0) && (live_r == '0) && !loaded_r && (u_env.hdr_left_r == '0));
      end
      if (u_env.u_dma.u_ring.state_r == 2'd2) begin
        assert (u_env.u_dma.u_ring.entry_page_nxt == newest_page);
      end
      if ((u_env.u_dma.u_ring.state_r == 2'd1) || (u_env.u_dma.u_ring.state_r == 2'd2)) begin
        assert (!u_env.u_dma.u_ring.clear_pend_r && (desc_count_r[u_env.u_dma.u_ring.feed_ctx_r] == '0)
            && !(u_env.u_dma.u_ring.awvalid_r && (u_env.u_dma.u_ring.aw_src_r == SRC_CLEAR)
            && (aw_ctx == u_env.u_dma.u_ring.feed_ctx_r)));
      end
      assert (loaded_r == (started_r && (u_env.u_dma.u_ring.state_r != 2'd1) && (u_env.u_dma.u_ring.state_r != 2'd2)));
      if (loaded_r) begin
        assert (u_env.u_dma.u_ring.entry_page_r == newest_page);
      end

      // Descriptor pages and the writes made to them
      for (int c = 0; c < 2; c++) begin
        if (live_r[c] && ((u_env.u_dma.u_ring.feed_ctx_r != 1'(c)) || loaded_r)) begin
          assert (u_env.u_dma.u_ring.desc_page_r[c] ==
                  entry_page(u_env.base_r, u_env.stride_r, index_r[c]));
        end
        if (live_r[c]) begin
          assert (desc_count_r[c] == (2'(clear_sent[c]) + 2'(final_owed_r[c])));
        end
      end

      // Bursts closing and queued in the packers
      if (u_env.u_dma.u_raw.close_valid_r) begin
        assert ((u_env.u_dma.u_ring.state_r == 2'd3) && (u_env.u_dma.u_raw.close_ctx_r == u_env.u_dma.u_ring.feed_ctx_r)
            && (u_env.u_dma.u_raw.close_page_r >= PAGE_W'(AREA_PAGE))
            && (u_env.u_dma.u_raw.close_page_r < PAGE_W'(ENTRY_PAGES)));
      end
      if (u_env.u_dma.u_rate.close_valid_r) begin
        assert ((u_env.u_dma.u_ring.state_r == 2'd3) && (u_env.u_dma.u_rate.close_ctx_r == u_env.u_dma.u_ring.feed_ctx_r)
            && (u_env.u_dma.u_rate.close_page_r >= PAGE_W'(AREA_PAGE))
            && (u_env.u_dma.u_rate.close_page_r < PAGE_W'(ENTRY_PAGES)));
      end
      for (int j = 0; j < 4; j++) begin
        if (3'(j) < u_env.u_dma.u_raw.u_burst_fifo.count_r) begin
          assert (burst_in_area(u_env.u_dma.u_raw.u_burst_fifo.mem_r[2'(u_env.u_dma.u_raw.u_burst_fifo.rd_ptr_r
              + 2'(j))]));
        end
        if (3'(j) < u_env.u_dma.u_rate.u_burst_fifo.count_r) begin
          assert (burst_in_area(u_env.u_dma.u_rate.u_burst_fifo.mem_r[2'(u_env.u_dma.u_rate.u_burst_fifo.rd_ptr_r
              + 2'(j))]));
        end
      end

      // Burst on the address channel
      if (u_env.u_dma.u_ring.awvalid_r) begin
        assert (live_r[aw_ctx] && (PAGE_W'(aw_page - ctx_page) < PAGE_W'(ENTRY_PAGES))
            && (aw_desc == aw_desc_addr));
      end

      // Header slots
      for (int k = 0; k < 2; k++) begin
        if (u_env.u_dma.u_ring.slot_full_r[k] && !u_env.u_dma.u_ring.slot_sent_r[k]) begin
          assert (live_r[u_env.u_dma.u_ring.slot_ctx_r[k]]
              && (u_env.u_dma.u_ring.slot_addr_r[k][WORD_ADDR_W-1:PAGE_WORD_W] == entry_page(
              u_env.base_r, u_env.stride_r, index_r[u_env.u_dma.u_ring.slot_ctx_r[k]])) &&
              (u_env.u_dma.u_ring.slot_addr_r[k][PAGE_WORD_W-1:0] >= PAGE_WORD_W'(HDR_WORD_OFF)) &&
              (u_env.u_dma.u_ring.slot_addr_r[k][PAGE_WORD_W-1:0] <= PAGE_WORD_W'(HDR_WORD_LAST)));
        end
      end
    end
  end
`endif

`ifdef PROVE_PAGE
  // No burst is longer than 16 beats or crosses 4 KiB
  f_burst_in_page :
  assert property (@(posedge i_clk) !i_rst_n || !u_env.awvalid
      || ((u_env.awlen < AXI_LEN_W'(MAX_BURST))
      && (13'(u_env.awaddr[PAGE_OFF_W-1:0]) + ((13'(u_env.awlen) + 13'd1) << BYTE_SEL_W) <= 13'h1000)));
`endif

endmodule
