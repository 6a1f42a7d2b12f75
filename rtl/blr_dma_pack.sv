// DMA profile packer

module blr_dma_pack
  import blr_pkg::*;
  import blr_dma_pkg::*;
#(
    parameter int DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame start and mode
    input logic i_start,
    input logic i_diag,

    // Profile stream, accepted while the frame runs and the burst queue has room
    input logic i_accept,
    input logic i_prof_valid,
    input blr_prof_t i_prof,
    output logic o_prof_ready,
    output logic o_beam_last,

    // Closed burst, one cycle after its last word
    output logic o_close_valid,
    output logic [BEAM_W-1:0] o_close_beam,
    output logic [PROF_WORD_W-1:0] o_close_word,
    output logic [BEAT_W-1:0] o_close_len,

    // Packed words to the write-data channel
    input logic i_pop,
    output logic [AXI_DATA_W-1:0] o_head
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic prof_fire;
  logic prof_ready_r;
  logic [PROF_WORD_W-1:0] word_idx;
  logic [LANE_SEL_W-1:0] lane;
  logic [AXI_DATA_W-1:0] sample_word;
  logic [AXI_DATA_W-1:0] diag_word;
  logic [AXI_DATA_W-1:0] pack_r;
  logic push;
  logic [AXI_DATA_W-1:0] push_data;
  logic burst_end;
  logic [BEAT_W-1:0] beats_r;
  logic [PROF_WORD_W-1:0] first_word_r;
  logic close_valid_r;
  logic [BEAM_W-1:0] close_beam_r;
  logic [PROF_WORD_W-1:0] close_word_r;
  logic [BEAT_W-1:0] close_len_r;
  logic fifo_empty;
  logic fifo_full;
  logic [COUNT_W-1:0] fifo_count;
  logic [COUNT_W-1:0] fifo_count_nxt;

  assign prof_fire = i_prof_valid && prof_ready_r;
  assign o_beam_last = prof_fire && i_prof.last;

  // Place the sample of a diagnostic frame in its 16-bit lane
  assign word_idx = i_diag ? PROF_WORD_W'(i_prof.lag >> LANE_SEL_W) : i_prof.lag;
  assign lane = i_prof.lag[LANE_SEL_W-1:0];
  assign sample_word = AXI_DATA_W'(i_prof.m1[ADC_W-1:0]) << (SAMPLE_W * lane);
  assign diag_word = pack_r | sample_word;

  // Push a word per lag, or per four samples in a diagnostic frame
  assign push = prof_fire && (!i_diag || lane == LANE_SEL_W'(SAMPLE_LANES - 1) || i_prof.last);
  assign push_data = i_diag ? diag_word : {i_prof.m2, i_prof.m1};

  // Close a burst at each 128-byte line and at the end of a beam
  assign burst_end = push && (&word_idx[BEAT_W-1:0] || i_prof.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_r <= '0;
      beats_r <= '0;
      close_valid_r <= 1'b0;
    end else begin
      if (i_start || push) begin
        pack_r <= '0;
      end else if (prof_fire) begin
        pack_r <= diag_word;
      end

      if (i_start || burst_end) begin
        beats_r <= '0;
      end else if (push) begin
        beats_r <= beats_r + 1'b1;
      end

      close_valid_r <= burst_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push && beats_r == '0) begin
      first_word_r <= word_idx;
    end
    if (burst_end) begin
      close_beam_r <= i_prof.beam;
      close_word_r <= (beats_r == '0) ? word_idx : first_word_r;
      close_len_r  <= beats_r;
    end
  end

  // Ready from the next-cycle fill, so the stream runs while any slot is free
  assign fifo_count_nxt = fifo_count + COUNT_W'(push) - COUNT_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prof_ready_r <= 1'b0;
    end else begin
      prof_ready_r <= i_accept && (fifo_count_nxt != COUNT_W'(DEPTH));
    end
  end

  assign o_prof_ready  = prof_ready_r;
  assign o_close_valid = close_valid_r;
  assign o_close_beam  = close_beam_r;
  assign o_close_word  = close_word_r;
  assign o_close_len   = close_len_r;

  blr_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(push),
      .i_push_data(push_data),
      .i_pop(i_pop),
      .o_pop_data(o_head),
      .o_empty(fifo_empty),
      .o_full(fifo_full),
      .o_count(fifo_count)
  );

`ifndef SYNTHESIS
  lags_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && beats_r != '0 |-> word_idx == first_word_r + PROF_WORD_W'(beats_r))
  else $error("blr_dma_pack: profile words out of lag order");

  no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full)
  else $error("blr_dma_pack: profile FIFO overrun");

  no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !fifo_empty)
  else $error("blr_dma_pack: burst issued before its data");

  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !prof_ready_r && !close_valid_r && (beats_r == '0))
  else $error("blr_dma_pack: new frame while a burst is still open");
`endif

endmodule
