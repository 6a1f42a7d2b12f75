// SPAD histogram read-modify-write and set ownership

module blr_spad_hist
  import blr_spad_pkg::*;
#(
    parameter  int NUM_CHANNELS = MAX_CHANNELS,
    localparam int NUM_BANKS    = NUM_CHANNELS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events and frame ends from the ingest
    input logic        i_event_valid,
    input spad_event_t i_event,
    input logic        i_done_valid,
    input spad_frame_t i_done_frame,

    // Set claim by the scheduler
    input logic             i_set_claim,
    input logic [SET_W-1:0] i_set_claim_idx,

    // Set ownership
    output logic [NUM_SETS-1:0] o_set_free,
    output logic [NUM_SETS-1:0] o_set_owner,
    output logic                o_clearing,

    // Handoff to the chain and release
    output logic                    o_handoff_valid,
    output spad_frame_t             o_handoff_frame,
    input  logic                    i_handoff_ready,
    input  logic                    i_release,
    input  logic        [SET_W-1:0] i_release_idx,

    // Accumulator port of the banks
    output logic [    SET_W-1:0]                  o_acc_set,
    output logic                                  o_acc_all,
    output logic [NUM_BANKS-1:0]                  o_acc_en,
    output logic [NUM_BANKS-1:0]                  o_acc_we,
    output logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] o_acc_addr,
    output logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] o_acc_wdata,
    input  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] i_acc_rdata,

    output logic o_idle
);

  // Owner and progress of a bank set
  typedef enum logic [1:0] {
    SET_FREE,
    SET_ACCUM,
    SET_WAIT,
    SET_CHAIN
  } set_state_e;

  localparam int EXP_BANK = NUM_CHANNELS;
  localparam logic [BANK_ADDR_W-1:0] LAST_ADDR = BANK_ADDR_W'(BANK_WORDS - 1);

  // Stages of an event, counted from the read
  // A set stays busy for BANK_RD_LAT - 2 cycles after the write. The drain check and the handoff
  // register add two more, so a frame is offered exactly BANK_RD_LAT cycles after its last write.
  localparam int STAGE_READ = 0;
  localparam int STAGE_WRITE = STAGE_READ + BANK_RD_LAT;
  localparam int STAGE_LAST = STAGE_WRITE + BANK_RD_LAT - 2;
  localparam int STAGES = STAGE_LAST + 1;

  // Event fields by bank
  logic [NUM_BANKS-1:0] ev_touch;
  logic [NUM_BANKS-1:0][BIN_W-1:0] ev_bin;

  // Read-modify-write pipeline
  logic [NUM_SETS-1:0][STAGES-1:0] busy_r;
  logic [NUM_BANKS-1:0] touch_r;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] addr_r;
  logic [NUM_BANKS-1:0] odd_r;
  logic [SET_W-1:0] set_r;
  logic rmw_read;
  logic rmw_write;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] count_lo;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] count_hi;
  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] sum;

  // Clearing after reset
  logic clearing_r;
  logic clearing_nxt;
  logic clear_run_r;
  logic clear_last;
  logic [BANK_ADDR_W-1:0] clear_addr_r;

  // Ownership and handoff
  set_state_e [NUM_SETS-1:0] set_state_r;
  set_state_e [NUM_SETS-1:0] set_state_nxt;
  spad_frame_t [NUM_SETS-1:0] frame_r;
  logic [NUM_SETS-1:0] drained;
  logic handoff_fire;
  logic handoff_valid_r;
  logic handoff_valid_nxt;
  logic [SET_W-1:0] present_set_r;
  logic [SET_W-1:0] present_set_nxt;
  logic idle_sets;

  // Spread the event over the banks, the exposure bank always counts
  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      ev_touch[chan] = i_event.hit[chan];
      ev_bin[chan]   = i_event.bin[chan];
    end
    ev_touch[EXP_BANK] = 1'b1;
    ev_bin[EXP_BANK]   = i_event.exp_bin;
  end

  // Track each event from its read to past its write, per set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      touch_r <= '0;
    end else begin
      for (int set = 0; set < NUM_SETS; set++) begin
        busy_r[set] <= {busy_r[set][STAGES-2:0], i_event_valid && (i_event.set == SET_W'(set))};
      end
      if (i_event_valid) begin
        touch_r <= ev_touch;
      end
    end
  end

  // Hold the word address and half of every bank until the write
  always_ff @(posedge i_clk) begin
    if (i_event_valid) begin
      set_r <= i_event.set;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        addr_r[bank] <= ev_bin[bank][BIN_W-1:1];
        odd_r[bank]  <= ev_bin[bank][0];
      end
    end
  end

  always_comb begin
    rmw_read  = 1'b0;
    rmw_write = 1'b0;
    for (int set = 0; set < NUM_SETS; set++) begin
      rmw_read |= busy_r[set][STAGE_READ];
      rmw_write |= busy_r[set][STAGE_WRITE];
    end
  end

  // Add one to the addressed half of the registered read data
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      count_lo[bank] = i_acc_rdata[bank][COUNT_W-1:0];
      count_hi[bank] = i_acc_rdata[bank][BANK_DATA_W-1:COUNT_W];
      sum[bank] = {count_hi[bank] + COUNT_W'(odd_r[bank]), count_lo[bank] + COUNT_W'(!odd_r[bank])};
    end
  end

  // Drive the accumulator port, clearing overrides the pipeline
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_acc_en[bank]    = clear_run_r || (touch_r[bank] && (rmw_read || rmw_write));
      o_acc_we[bank]    = clear_run_r || (touch_r[bank] && rmw_write);
      o_acc_addr[bank]  = clear_run_r ? clear_addr_r : addr_r[bank];
      o_acc_wdata[bank] = clear_run_r ? '0 : sum[bank];
    end
  end

  assign o_acc_set = set_r;
  assign o_acc_all = clear_run_r;

  // Write zero to every word of both sets after reset
  assign clear_last = clear_run_r && (clear_addr_r == LAST_ADDR);
  assign clearing_nxt = clearing_r && !clear_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_run_r  <= 1'b0;
      clear_addr_r <= '0;
    end else begin
      clearing_r  <= clearing_nxt;
      clear_run_r <= clearing_nxt;
      if (clear_run_r) begin
        clear_addr_r <= clear_addr_r + 1'b1;
      end
    end
  end

  // Find the sets whose last write has left the pipeline
  always_comb begin
    for (int set = 0; set < NUM_SETS; set++) begin
      drained[set] = busy_r[set] == '0;
    end
  end

  // Move each set through accumulate, wait and chain
  assign handoff_fire = handoff_valid_r && i_handoff_ready;

  always_comb begin
    set_state_nxt = set_state_r;
    for (int set = 0; set < NUM_SETS; set++) begin
      if (i_set_claim && (i_set_claim_idx == SET_W'(set))) begin
        set_state_nxt[set] = SET_ACCUM;
      end
      if (i_done_valid && (i_done_frame.set == SET_W'(set))) begin
        set_state_nxt[set] = SET_WAIT;
      end
      if (handoff_fire && (present_set_r == SET_W'(set))) begin
        set_state_nxt[set] = SET_CHAIN;
      end
      if (i_release && (i_release_idx == SET_W'(set))) begin
        set_state_nxt[set] = SET_FREE;
      end
    end
  end

  // Offer a drained waiting set, held until the chain takes it
  // Frames drain in the order they end, so the first drained set is the oldest.
  always_comb begin
    handoff_valid_nxt = handoff_valid_r && !i_handoff_ready;
    present_set_nxt   = present_set_r;
    if (!handoff_valid_r || i_handoff_ready) begin
      for (int set = NUM_SETS - 1; set >= 0; set--) begin
        if ((set_state_r[set] == SET_WAIT) && drained[set]
            && !(handoff_fire && (present_set_r == SET_W'(set)))) begin
          handoff_valid_nxt = 1'b1;
          present_set_nxt   = SET_W'(set);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_state_r     <= '{default: SET_FREE};
      handoff_valid_r <= 1'b0;
      present_set_r   <= '0;
    end else begin
      set_state_r     <= set_state_nxt;
      handoff_valid_r <= handoff_valid_nxt;
      present_set_r   <= present_set_nxt;
    end
  end

  // Keep the frame record of each set from its done pulse
  always_ff @(posedge i_clk) begin
    for (int set = 0; set < NUM_SETS; set++) begin
      if (i_done_valid && (i_done_frame.set == SET_W'(set))) begin
        frame_r[set] <= i_done_frame;
      end
    end
  end

  assign o_handoff_valid = handoff_valid_r;
  assign o_handoff_frame = frame_r[present_set_r];

  // Report ownership and idle
  always_comb begin
    idle_sets = 1'b1;
    for (int set = 0; set < NUM_SETS; set++) begin
      o_set_free[set]  = (set_state_r[set] == SET_FREE) && !clearing_r;
      o_set_owner[set] = set_state_r[set] == SET_CHAIN;
      if ((set_state_r[set] == SET_ACCUM) || (set_state_r[set] == SET_WAIT) || !drained[set]) begin
        idle_sets = 1'b0;
      end
    end
  end

  assign o_clearing = clearing_r;
  assign o_idle = idle_sets && !clearing_r;

  // Hits and bins of channels beyond NUM_CHANNELS are ignored
  // verilator lint_off UNUSEDSIGNAL
  logic unused_event;
  assign unused_event = ^i_event.hit ^ ^i_event.bin;
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Assertions
  a_event_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid |=> !i_event_valid [* RMW_SPACING - 1])
  else $error("events closer than %0d cycles", RMW_SPACING);

  a_event_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid |-> (set_state_r[i_event.set] == SET_ACCUM))
  else $error("event for set %0d, which is not accumulating", i_event.set);

  a_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> ((set_state_r[i_done_frame.set] == SET_ACCUM) && !i_event_valid))
  else $error("done pulse for set %0d, which is not accumulating", i_done_frame.set);

  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_claim |-> o_set_free[i_set_claim_idx])
  else $error("claim of set %0d, which is not free", i_set_claim_idx);

  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release |-> (set_state_r[i_release_idx] == SET_CHAIN))
  else $error("release of set %0d, which the chain does not own", i_release_idx);

  a_acc_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((|o_acc_en) && !o_acc_all)
      |-> ((set_state_r[o_acc_set] == SET_ACCUM) || (set_state_r[o_acc_set] == SET_WAIT)))
  else $error("access to set %0d, which the accumulator does not own", o_acc_set);

  a_clear_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acc_all |-> ((o_set_owner == '0) && !i_event_valid && (busy_r == '0)))
  else $error("clearing while a set is in use");

  a_owner_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_set_owner & o_set_free) == '0)
  else $error("set owned by the chain and free at once");

  // An offer holds until it is taken
  spad_frame_t offered_frame_r;

  always_ff @(posedge i_clk) begin
    offered_frame_r <= o_handoff_frame;
  end

  a_handoff_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_handoff_valid && !i_handoff_ready)
      |=> (o_handoff_valid && (o_handoff_frame == offered_frame_r)))
  else $error("handoff withdrawn or changed before it was taken");

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set_assert
    logic write_here;
    logic offer_here;

    assign write_here = (|o_acc_we) && !o_acc_all && (o_acc_set == SET_W'(set));
    assign offer_here = o_handoff_valid && (present_set_r == SET_W'(set));

    // A set is offered only once its last write has retired
    a_handoff_retired :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_here |-> !offer_here [* BANK_RD_LAT])
    else $error("set %0d offered within %0d cycles of a write", set, BANK_RD_LAT);

    a_handoff_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer_here |-> (set_state_r[set] == SET_WAIT))
    else $error("set %0d offered before its frame ended", set);
  end

  // Sets as the neighbours see them: claimed, ended, held by the chain and offered
  logic [NUM_SETS-1:0] check_open_r;
  logic [NUM_SETS-1:0] check_ended_r;
  logic [NUM_SETS-1:0] check_held_r;
  logic [NUM_SETS-1:0] check_offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_open_r    <= '0;
      check_ended_r   <= '0;
      check_held_r    <= '0;
      check_offered_r <= '0;
    end else begin
      for (int set = 0; set < NUM_SETS; set++) begin
        if (i_set_claim && (i_set_claim_idx == SET_W'(set))) begin
          check_open_r[set]    <= 1'b1;
          check_offered_r[set] <= 1'b0;
        end
        if (i_done_valid && (i_done_frame.set == SET_W'(set))) begin
          check_open_r[set]  <= 1'b0;
          check_ended_r[set] <= 1'b1;
        end
        if (o_handoff_valid && (o_handoff_frame.set == SET_W'(set))) begin
          check_offered_r[set] <= 1'b1;
        end
        if (handoff_fire && (o_handoff_frame.set == SET_W'(set))) begin
          check_ended_r[set] <= 1'b0;
          check_held_r[set]  <= 1'b1;
        end
        if (i_release && (i_release_idx == SET_W'(set))) begin
          check_held_r[set] <= 1'b0;
        end
      end
    end
  end

  a_one_chain_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&o_set_owner))
  else $error("the chain owns both sets");

  a_clear_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acc_all |-> ((o_set_free == '0) && (check_open_r == '0) && (check_ended_r == '0)
      && (check_held_r == '0)))
  else $error("clearing while a set is claimed");

  a_handoff_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_handoff_valid |-> (o_handoff_frame.set == present_set_r))
  else $error("offer names set %0d for set %0d", o_handoff_frame.set, present_set_r);

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_owner_assert
    logic free_seen;
    logic write_here;

    assign free_seen  = !check_open_r[set] && !check_ended_r[set] && !check_held_r[set];
    assign write_here = (|o_acc_we) && !o_acc_all && (o_acc_set == SET_W'(set));

    // Exactly one of free, accumulating, waiting and chain, as the neighbours see it
    a_state_seen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((set_state_r[set] == SET_FREE) == free_seen)
        && ((set_state_r[set] == SET_ACCUM) == check_open_r[set])
        && ((set_state_r[set] == SET_WAIT) == check_ended_r[set])
        && ((set_state_r[set] == SET_CHAIN) == check_held_r[set]))
    else $error("set %0d in state %0d against its claims and releases", set, set_state_r[set]);

    a_ports_seen :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_set_owner[set] == check_held_r[set]) && (o_set_free[set] == (free_seen && !clearing_r)))
    else $error("set %0d: free or owner output disagrees with its claim and release", set);

    // A released set is free in the next cycle
    a_release_frees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_release && (i_release_idx == SET_W'(set))) |=> o_set_free[set])
    else $error("set %0d not free after its release", set);

    // An offered set is not written again until it is claimed anew
    a_offered_unwritten :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write_here |-> !check_offered_r[set])
    else $error("set %0d written after it was offered", set);
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_assert
    // Counts stay within 16 bits
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_acc_we[bank] && !o_acc_all)
        |-> ((odd_r[bank] ? count_hi[bank] : count_lo[bank]) != '1))
    else $error("bank %0d word %0d: count overflows", bank, addr_r[bank]);
  end
`endif

endmodule
