// Chirp record accumulator

module blr_chirp_accum
  import blr_chirp_pkg::*;
#(
    parameter  int NUM_CHANNELS = MAX_CHANNELS,
    parameter  int N_MAX        = 4096,
    localparam int ADDR_W       = $clog2(N_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decimated samples from the FIR
    input logic                     i_valid,
    input logic        [CHAN_W-1:0] i_channel,
    input logic                     i_q,
    input logic signed [ DEC_W-1:0] i_y,
    input chirp_tag_t               i_tag,

    // Frame configuration and clip counts
    input chirp_cfg_t                                i_frame_cfg,
    input logic                                      i_clip_valid,
    input logic       [NUM_CHANNELS-1:0][CLIP_W-1:0] i_clips,

    // Bank ports, one per channel
    output logic [NUM_CHANNELS-1:0]             o_bank_en,
    output logic [NUM_CHANNELS-1:0]             o_bank_we,
    output logic [NUM_CHANNELS-1:0][ SET_W-1:0] o_bank_set,
    output logic [NUM_CHANNELS-1:0][ADDR_W-1:0] o_bank_addr,
    output logic [NUM_CHANNELS-1:0][WORD_W-1:0] o_bank_wdata,
    input  logic [NUM_CHANNELS-1:0][WORD_W-1:0] i_bank_rdata,

    // Set ownership, handoff and release
    output logic         [NUM_SETS-1:0] o_chain_owns,
    output logic                        o_handoff_valid,
    output chirp_frame_t                o_handoff,
    input  logic                        i_handoff_ready,
    input  logic                        i_release_fft,
    input  logic         [   SET_W-1:0] i_release_fft_set,
    input  logic                        i_release_drop,
    input  logic         [   SET_W-1:0] i_release_drop_set,

    // Events
    output logic o_drained,
    output logic o_ev_overrun,
    output logic o_ev_gap,
    output logic o_idle
);

  // Pipeline: pair, read issued, RAM output register, sum, write, retire
  localparam int PAIR_STAGE = 1;
  localparam int SUM_STAGE = PAIR_STAGE + 1 + BANK_RD_LAT;
  localparam int WRITE_STAGE = SUM_STAGE + 1;
  localparam int RETIRE_STAGE = WRITE_STAGE + 1;
  localparam int STAGES = RETIRE_STAGE;
  localparam int MAG_W = ACC_W - 1;
  localparam logic [CHAN_W-1:0] LAST_CHANNEL = CHAN_W'(NUM_CHANNELS - 1);
  localparam logic [LOST_W-1:0] LOST_MAX = '1;

  typedef enum logic [1:0] {
    SET_FREE,
    SET_ACCUM,
    SET_WAIT,
    SET_CHAIN
  } set_state_t;

  // One complex decimated sample on its way to the bank
  typedef struct packed {
    logic write;
    logic add;
    logic last_sweep;
    logic frame_first;
    logic frame_last;
    logic gap;
    logic [CHAN_W-1:0] channel;
    logic [SET_W-1:0] set;
    logic [ADDR_W-1:0] addr;
    logic [DEC_W-1:0] re;
    logic [DEC_W-1:0] im;
  } pair_t;

  // Bits of a component below its sign, inverted when it is negative
  function automatic logic [MAG_W-1:0] magnitude_bits(input logic [ACC_W-1:0] value);
    magnitude_bits = value[MAG_W-1:0] ^ {MAG_W{value[ACC_W-1]}};
  endfunction

  // Headroom from the OR of the magnitude bits: MAG_W less the bit length
  function automatic logic [HEADROOM_W-1:0] headroom_of(input logic [MAG_W-1:0] bits);
    headroom_of = HEADROOM_W'(MAG_W);
    for (int bit_idx = 0; bit_idx < MAG_W; bit_idx++) begin
      if (bits[bit_idx]) begin
        headroom_of = HEADROOM_W'(MAG_W - 1 - bit_idx);
      end
    end
  endfunction

  // Count a discarded frame, stopping at the top
  function automatic logic [LOST_W-1:0] count_up(input logic [LOST_W-1:0] count);
    count_up = (count == LOST_MAX) ? count : count + 1'b1;
  endfunction

  // Input pairing
  logic take_i;
  logic take_q;
  logic held_r;
  logic [CHAN_W-1:0] held_channel_r;
  logic [DEC_W-1:0] held_re_r;
  chirp_tag_t held_tag_r;
  pair_t pair_in;

  // Pipeline
  logic [STAGES:1] pair_valid_r;
  pair_t pair_r[PAIR_STAGE:STAGES];
  // Each stage carries the whole pair and uses only its own fields
  // verilator lint_off UNUSEDSIGNAL
  pair_t sum_pair;
  pair_t write_pair;
  pair_t retire_pair;
  // verilator lint_on UNUSEDSIGNAL
  logic sum_write;
  logic [WORD_W-1:0] old_word;
  logic [ACC_W-1:0] old_re;
  logic [ACC_W-1:0] old_im;
  logic [ACC_W-1:0] sum_re;
  logic [ACC_W-1:0] sum_im;

  // Bank ports
  logic [NUM_CHANNELS-1:0] read_hit;
  logic [NUM_CHANNELS-1:0] write_hit;
  logic [NUM_CHANNELS-1:0] bank_en_r;
  logic [NUM_CHANNELS-1:0] bank_we_r;
  logic [NUM_CHANNELS-1:0][SET_W-1:0] bank_set_r;
  logic [NUM_CHANNELS-1:0][ADDR_W-1:0] bank_addr_r;
  logic [WORD_W-1:0] bank_wdata_r;

  // Frame in progress
  logic retire_valid;
  logic retire_first;
  logic retire_last;
  logic frame_gap;
  logic frame_open_r;
  logic frame_active_r;
  logic [SET_W-1:0] frame_set_r;
  logic gap_r;
  logic [FRAME_NUM_W-1:0] frame_num_r;
  logic [LOST_W-1:0] gaps_r;
  logic [LOST_W-1:0] overruns_r;
  logic [NUM_CHANNELS-1:0][CLIP_W-1:0] clips_r;
  logic [NUM_CHANNELS-1:0][MAG_W-1:0] magnitude_r;
  logic [MAX_CHANNELS-1:0][HEADROOM_W-1:0] headroom;
  logic [MAX_CHANNELS-1:0][CLIP_W-1:0] clips_all;
  logic start_taken;
  logic start_overrun;
  logic end_wait;
  logic end_gap;
  logic [SET_W-1:0] free_set;
  logic any_free;

  // Sets and handoff
  set_state_t state_r[NUM_SETS];
  set_state_t state_nxt[NUM_SETS];
  logic [SET_W-1:0] head_r;
  logic [SET_W-1:0] head_nxt;
  logic [SET_W-1:0] head_other;
  logic handoff_fire;
  logic drop_at_handoff;
  chirp_frame_t record_r[NUM_SETS];

  // Events
  logic drained_r;
  logic ev_overrun_r;
  logic ev_gap_r;

  // Hold the I of a channel until its Q
  assign take_i = i_valid && !i_q;
  assign take_q = i_valid && i_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (take_i) begin
      held_r <= 1'b1;
    end else if (take_q) begin
      held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_i) begin
      held_channel_r <= i_channel;
      held_re_r <= i_y;
      held_tag_r <= i_tag;
    end
  end

  // Form the pair and decide its write from the frame's state
  always_comb begin
    pair_in.write = i_tag.record && frame_active_r;
    pair_in.add = !i_tag.first_sweep;
    pair_in.last_sweep = i_tag.last_sweep;
    pair_in.frame_first = i_tag.frame_first && (i_channel == '0);
    pair_in.frame_last = i_tag.frame_last && (i_channel == LAST_CHANNEL);
    pair_in.gap = i_tag.gap || held_tag_r.gap;
    pair_in.channel = i_channel;
    pair_in.set = frame_set_r;
    pair_in.addr = ADDR_W'(i_tag.index);
    pair_in.re = held_re_r;
    pair_in.im = i_y;
  end

  // Advance the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= '0;
    end else begin
      pair_valid_r <= {pair_valid_r[STAGES-1:1], take_q};
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r[PAIR_STAGE] <= pair_in;
    for (int stage = PAIR_STAGE + 1; stage <= STAGES; stage++) begin
      pair_r[stage] <= pair_r[stage-1];
    end
  end

  // Add the read word to the sample, or take the sample alone in the first sweep
  assign sum_pair = pair_r[SUM_STAGE];
  assign sum_write = pair_valid_r[SUM_STAGE] && sum_pair.write;
  assign old_word = i_bank_rdata[sum_pair.channel];
  assign old_re = sum_pair.add ? old_word[ACC_W-1:0] : '0;
  assign old_im = sum_pair.add ? old_word[WORD_W-1:ACC_W] : '0;
  assign sum_re = old_re + {{(ACC_W - DEC_W) {sum_pair.re[DEC_W-1]}}, sum_pair.re};
  assign sum_im = old_im + {{(ACC_W - DEC_W) {sum_pair.im[DEC_W-1]}}, sum_pair.im};

  // Drive each channel's port: reads from the pair stage, writes from the sum stage
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_port
    assign read_hit[channel] = pair_valid_r[PAIR_STAGE] && pair_r[PAIR_STAGE].write
        && pair_r[PAIR_STAGE].add && (pair_r[PAIR_STAGE].channel == CHAN_W'(channel));
    assign write_hit[channel] = sum_write && (sum_pair.channel == CHAN_W'(channel));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_en_r[channel] <= 1'b0;
        bank_we_r[channel] <= 1'b0;
      end else begin
        bank_en_r[channel] <= read_hit[channel] || write_hit[channel];
        bank_we_r[channel] <= write_hit[channel];
      end
    end

    always_ff @(posedge i_clk) begin
      if (write_hit[channel]) begin
        bank_set_r[channel]  <= sum_pair.set;
        bank_addr_r[channel] <= sum_pair.addr;
      end else if (read_hit[channel]) begin
        bank_set_r[channel]  <= pair_r[PAIR_STAGE].set;
        bank_addr_r[channel] <= pair_r[PAIR_STAGE].addr;
      end
    end

    assign o_bank_wdata[channel] = bank_wdata_r;
  end

  // One write word serves every port, because a read carries no data
  always_ff @(posedge i_clk) begin
    if (sum_write) begin
      bank_wdata_r <= {sum_im, sum_re};
    end
  end

  assign o_bank_en = bank_en_r;
  assign o_bank_we = bank_we_r;
  assign o_bank_set = bank_set_r;
  assign o_bank_addr = bank_addr_r;

  // Frame events in the cycle after the pair's write
  assign retire_pair = pair_r[RETIRE_STAGE];
  assign retire_valid = pair_valid_r[RETIRE_STAGE];
  assign retire_first = retire_valid && retire_pair.frame_first;
  assign retire_last = retire_valid && retire_pair.frame_last && frame_open_r;
  assign frame_gap = gap_r || retire_pair.gap;

  // Pick a free set for a new frame
  assign any_free = (state_r[0] == SET_FREE) || (state_r[1] == SET_FREE);
  assign free_set = (state_r[0] == SET_FREE) ? 1'b0 : 1'b1;

  assign start_taken = retire_first && any_free;
  assign start_overrun = retire_first && !any_free;
  assign end_wait = retire_last && frame_active_r && !frame_gap;
  assign end_gap = retire_last && frame_active_r && frame_gap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
      frame_active_r <= 1'b0;
      frame_set_r <= '0;
      gap_r <= 1'b0;
      frame_num_r <= '0;
      gaps_r <= '0;
      overruns_r <= '0;
    end else begin
      if (retire_first) begin
        frame_open_r <= 1'b1;
        frame_active_r <= any_free;
        frame_set_r <= free_set;
        frame_num_r <= frame_num_r + 1'b1;
      end else if (retire_last) begin
        frame_open_r   <= 1'b0;
        frame_active_r <= 1'b0;
      end

      // Gap bits of the frame so far
      if (retire_valid) begin
        gap_r <= retire_first ? retire_pair.gap : (gap_r || retire_pair.gap);
      end

      // Discarded frames since the last frame offered to the chain
      if (start_overrun) begin
        overruns_r <= count_up(overruns_r);
      end else if (end_gap) begin
        gaps_r <= count_up(gaps_r);
      end else if (end_wait) begin
        gaps_r <= '0;
        overruns_r <= '0;
      end
    end
  end

  // Keep the mixer's clip counts for the frame that ends next
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clips_r <= '0;
    end else if (i_clip_valid) begin
      clips_r <= i_clips;
    end
  end

  // Collect the magnitude bits of the last sweep's sums from the write word, a cycle after the
  // add to keep the add alone in its stage
  assign write_pair = pair_r[WRITE_STAGE];

  always_ff @(posedge i_clk) begin
    if (retire_first) begin
      magnitude_r <= '0;
    end else if (pair_valid_r[WRITE_STAGE] && write_pair.write && write_pair.last_sweep) begin
      magnitude_r[write_pair.channel] <= magnitude_r[write_pair.channel] |
          magnitude_bits(bank_wdata_r[ACC_W-1:0]) | magnitude_bits(bank_wdata_r[WORD_W-1:ACC_W]);
    end
  end

  always_comb begin
    headroom  = '0;
    clips_all = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      headroom[channel]  = headroom_of(magnitude_r[channel]);
      clips_all[channel] = clips_r[channel];
    end
  end

  // Fill in the record of the frame's set
  always_ff @(posedge i_clk) begin
    if (start_taken) begin
      record_r[free_set].set <= free_set;
      record_r[free_set].frame_num <= frame_num_r;
      record_r[free_set].cfg <= i_frame_cfg;
    end
    if (end_wait) begin
      record_r[frame_set_r].headroom <= headroom;
      record_r[frame_set_r].clips <= clips_all;
      record_r[frame_set_r].gaps_before <= gaps_r;
      record_r[frame_set_r].overruns_before <= overruns_r;
    end
  end

  // Set states
  assign handoff_fire = o_handoff_valid && i_handoff_ready;
  assign drop_at_handoff = handoff_fire && i_release_drop && (i_release_drop_set == head_r);

  always_comb begin
    for (int set = 0; set < NUM_SETS; set++) begin
      state_nxt[set] = state_r[set];
      case (state_r[set])
        SET_FREE: begin
          if (start_taken && (free_set == SET_W'(set))) begin
            state_nxt[set] = SET_ACCUM;
          end
        end
        SET_ACCUM: begin
          if (end_wait && (frame_set_r == SET_W'(set))) begin
            state_nxt[set] = SET_WAIT;
          end else if (end_gap && (frame_set_r == SET_W'(set))) begin
            state_nxt[set] = SET_FREE;
          end
        end
        SET_WAIT: begin
          if (handoff_fire && (head_r == SET_W'(set))) begin
            state_nxt[set] = drop_at_handoff ? SET_FREE : SET_CHAIN;
          end
        end
        default: begin
          if ((i_release_fft && (i_release_fft_set == SET_W'(set)))
              || (i_release_drop && (i_release_drop_set == SET_W'(set)))) begin
            state_nxt[set] = SET_FREE;
          end
        end
      endcase
    end
  end

  // Offer the older of two waiting sets first
  assign head_other = ~head_r;

  always_comb begin
    head_nxt = head_r;
    if (end_wait && (state_nxt[~frame_set_r] != SET_WAIT)) begin
      head_nxt = frame_set_r;
    end
    if (handoff_fire && (state_nxt[head_other] == SET_WAIT)) begin
      head_nxt = head_other;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        state_r[set] <= SET_FREE;
      end
      head_r <= '0;
    end else begin
      for (int set = 0; set < NUM_SETS; set++) begin
        state_r[set] <= state_nxt[set];
      end
      head_r <= head_nxt;
    end
  end

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_owns
    assign o_chain_owns[set] = state_r[set] == SET_CHAIN;
  end

  assign o_handoff_valid = state_r[head_r] == SET_WAIT;
  assign o_handoff = record_r[head_r];

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_r <= 1'b0;
      ev_overrun_r <= 1'b0;
      ev_gap_r <= 1'b0;
    end else begin
      drained_r <= take_q && i_tag.frame_last && (i_channel == LAST_CHANNEL);
      ev_overrun_r <= start_overrun;
      ev_gap_r <= end_gap;
    end
  end

  assign o_drained = drained_r;
  assign o_ev_overrun = ev_overrun_r;
  assign o_ev_gap = ev_gap_r;
  assign o_idle = !frame_open_r && !held_r && (pair_valid_r == '0)
      && (state_r[0] != SET_ACCUM) && (state_r[0] != SET_WAIT)
      && (state_r[1] != SET_ACCUM) && (state_r[1] != SET_WAIT);

`ifndef SYNTHESIS
  // Assertions

  // Record writes of each channel in the frame, and the index that the next one must carry
  logic [NUM_CHANNELS-1:0][31:0] writes_r;
  logic [NUM_CHANNELS-1:0][ADDR_W:0] next_index_r;
  logic [NUM_CHANNELS-1:0] retire_write;
  logic [NUM_CHANNELS-1:0][31:0] writes_total;
  logic [31:0] frame_words;
  logic [31:0] frame_writes;
  logic writes_complete;

  assign frame_words  = 32'(1) << record_r[frame_set_r].cfg.log_n;
  assign frame_writes = frame_words * 32'(record_r[frame_set_r].cfg.sweeps);

  always_comb begin
    writes_complete = 1'b1;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      retire_write[channel] = retire_valid && retire_pair.write
          && (retire_pair.channel == CHAN_W'(channel));
      writes_total[channel] = writes_r[channel] + 32'(retire_write[channel]);
      writes_complete &= writes_total[channel] == frame_writes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || retire_first) begin
      writes_r <= '0;
      next_index_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (retire_write[channel]) begin
          writes_r[channel] <= writes_total[channel];
          next_index_r[channel] <= (32'(retire_pair.addr) == frame_words - 1) ? '0
              : (ADDR_W + 1)'(retire_pair.addr) + 1'b1;
        end
      end
    end
  end

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (retire_valid && retire_pair.write)
      |-> ((ADDR_W + 1)'(retire_pair.addr) == next_index_r[retire_pair.channel]))
  else
    $error(
        "channel %0d wrote word %0d, expected %0d",
        retire_pair.channel,
        retire_pair.addr,
        next_index_r[retire_pair.channel]
    );

  a_first_sweep_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (retire_valid && retire_pair.write)
      |-> (retire_pair.add == (writes_r[retire_pair.channel] >= frame_words)))
  else
    $error(
        "channel %0d: write %0d of the frame has the wrong kind",
        retire_pair.channel,
        writes_r[retire_pair.channel]
    );

  a_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (retire_last && frame_active_r) |-> writes_complete)
  else
    $error(
        "frame %0d ended without SWEEPS x N writes on every channel",
        record_r[frame_set_r].frame_num
    );

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_q && i_tag.record) |-> (32'(i_tag.index) < N_MAX))
  else $error("record index %0d beyond N_MAX", i_tag.index);

  a_record_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_q && i_tag.record) |-> frame_open_r)
  else $error("record sample outside a frame");

  a_frame_first_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_first |-> !frame_open_r)
  else $error("frame started before the previous frame ended");

  // Pairing of I and Q
  a_pair_i :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_i |-> !held_r)
  else $error("I of channel %0d while the I of channel %0d waits", i_channel, held_channel_r);

  a_pair_q :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_q |-> (held_r && (i_channel == held_channel_r)))
  else $error("Q of channel %0d without its I", i_channel);

  a_pair_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_q |-> ({i_tag.frame_first, i_tag.record, i_tag.index, i_tag.first_sweep,
                   i_tag.last_sweep, i_tag.frame_last}
                  == {held_tag_r.frame_first, held_tag_r.record, held_tag_r.index,
                      held_tag_r.first_sweep, held_tag_r.last_sweep, held_tag_r.frame_last}))
  else $error("I and Q of channel %0d carry different tags", i_channel);

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (32'(i_channel) < NUM_CHANNELS))
  else $error("sample of channel %0d", i_channel);

  // Ownership of the sets
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_port_assert
    a_port_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(read_hit[channel] && write_hit[channel]))
    else $error("channel %0d: read and write in one cycle", channel);

    a_port_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_bank_en[channel] |-> (state_r[o_bank_set[channel]] == SET_ACCUM))
    else
      $error(
          "channel %0d: access to set %0d, which the accumulator does not own",
          channel,
          o_bank_set[channel]
      );

    a_handoff_retired :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_handoff_valid |-> !(o_bank_en[channel] && (o_bank_set[channel] == head_r)))
    else $error("set %0d offered with a write of channel %0d in flight", head_r, channel);
  end

  for (genvar stage = PAIR_STAGE; stage <= STAGES; stage++) begin : g_stage_assert
    a_stage_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pair_valid_r[stage] && pair_r[stage].write)
        |-> (state_r[pair_r[stage].set] == SET_ACCUM))
    else
      $error(
          "stage %0d holds a write to set %0d, which the accumulator does not own",
          stage,
          pair_r[stage].set
      );
  end

  a_release_fft_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_fft |-> (state_r[i_release_fft_set] == SET_CHAIN))
  else $error("FFT released set %0d, which the chain does not own", i_release_fft_set);

  a_release_drop_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_drop |-> ((state_r[i_release_drop_set] == SET_CHAIN)
                          || (handoff_fire && (i_release_drop_set == head_r))))
  else $error("drop released set %0d, which the chain does not own", i_release_drop_set);

  a_release_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_release_fft && i_release_drop) |-> (i_release_fft_set != i_release_drop_set))
  else $error("set %0d released twice in one cycle", i_release_fft_set);

  a_handoff_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_handoff_valid && !i_handoff_ready) |=> (o_handoff_valid && $stable(
      o_handoff
  )))
  else $error("handoff changed before it was taken");

  a_one_accum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((state_r[0] == SET_ACCUM) && (state_r[1] == SET_ACCUM)))
  else $error("both sets accumulating");
`endif

endmodule
