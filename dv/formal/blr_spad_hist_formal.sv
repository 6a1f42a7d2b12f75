// SPAD set ownership proof harness

module blr_spad_hist_formal
  import blr_spad_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    localparam int NUM_BANKS    = NUM_CHANNELS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ingest
    input logic        i_event_valid,
    input spad_event_t i_event,
    input logic        i_done_valid,
    input spad_frame_t i_done_frame,

    // Scheduler
    input logic             i_set_claim,
    input logic [SET_W-1:0] i_set_claim_idx,

    // Chain
    input logic                   i_handoff_ready,
    input logic                   i_release,
    input logic [      SET_W-1:0] i_release_idx,
    input logic [      SET_W-1:0] i_chain_set,
    input logic                   i_st_en,
    input logic [     CHAN_W-1:0] i_st_chan,
    input logic [BANK_ADDR_W-1:0] i_st_addr,
    input logic                   i_out_en,
    input logic                   i_out_we,
    input logic [     CHAN_W-1:0] i_out_chan,
    input logic [BANK_ADDR_W-1:0] i_out_addr,
    input logic                   i_exp_en,
    input logic                   i_exp_we,
    input logic [BANK_ADDR_W-1:0] i_exp_addr,
    input logic                   i_clr_en,
    input logic [BANK_ADDR_W-1:0] i_clr_addr
);

  localparam int QUIET_W = 2;

  logic [NUM_SETS-1:0] set_free;
  logic [NUM_SETS-1:0] set_owner;
  logic clearing;
  logic handoff_valid;
  spad_frame_t handoff_frame;
  logic [SET_W-1:0] acc_set;
  logic acc_all;
  logic [NUM_BANKS-1:0] acc_en;
  logic [NUM_BANKS-1:0] acc_we;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] acc_addr;
  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] acc_wdata;
  logic [NUM_BANKS-1:0][BANK_DATA_W-1:0] acc_rdata;
  logic [BANK_DATA_W-1:0] st_rdata;
  logic [BANK_DATA_W-1:0] out_rdata;
  logic [BANK_DATA_W-1:0] exp_rdata;
  logic idle;

  blr_spad_hist #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_hist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_event_valid  (i_event_valid),
      .i_event        (i_event),
      .i_done_valid   (i_done_valid),
      .i_done_frame   (i_done_frame),
      .i_set_claim    (i_set_claim),
      .i_set_claim_idx(i_set_claim_idx),
      .o_set_free     (set_free),
      .o_set_owner    (set_owner),
      .o_clearing     (clearing),
      .o_handoff_valid(handoff_valid),
      .o_handoff_frame(handoff_frame),
      .i_handoff_ready(i_handoff_ready),
      .i_release      (i_release),
      .i_release_idx  (i_release_idx),
      .o_acc_set      (acc_set),
      .o_acc_all      (acc_all),
      .o_acc_en       (acc_en),
      .o_acc_we       (acc_we),
      .o_acc_addr     (acc_addr),
      .o_acc_wdata    (acc_wdata),
      .i_acc_rdata    (acc_rdata),
      .o_idle         (idle)
  );

  blr_spad_banks #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_banks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_set_owner(set_owner),
      .i_acc_set  (acc_set),
      .i_acc_all  (acc_all),
      .i_acc_en   (acc_en),
      .i_acc_we   (acc_we),
      .i_acc_addr (acc_addr),
      .i_acc_wdata(acc_wdata),
      .o_acc_rdata(acc_rdata),
      .i_chain_set(i_chain_set),
      .i_st_en    (i_st_en),
      .i_st_chan  (i_st_chan),
      .i_st_addr  (i_st_addr),
      .o_st_rdata (st_rdata),
      .i_out_en   (i_out_en),
      .i_out_we   (i_out_we),
      .i_out_chan (i_out_chan),
      .i_out_addr (i_out_addr),
      .o_out_rdata(out_rdata),
      .i_exp_en   (i_exp_en),
      .i_exp_we   (i_exp_we),
      .i_exp_addr (i_exp_addr),
      .o_exp_rdata(exp_rdata),
      .i_clr_en   (i_clr_en),
      .i_clr_addr (i_clr_addr)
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

  // Follow every set through its owners as the neighbours see it
  logic handoff_fire;
  logic chain_req;
  logic [NUM_SETS-1:0] open_r;
  logic [NUM_SETS-1:0] ended_r;
  logic [NUM_SETS-1:0] held_r;
  logic [NUM_SETS-1:0] offered_r;
  logic [RMW_SPACING-2:0] recent_r;
  logic [QUIET_W-1:0] chain_quiet_r;

  assign handoff_fire = handoff_valid && i_handoff_ready;
  assign chain_req = i_st_en || i_out_en || i_exp_en || i_clr_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= '0;
      ended_r       <= '0;
      held_r        <= '0;
      offered_r     <= '0;
      recent_r      <= '0;
      chain_quiet_r <= '0;
    end else begin
      for (int set = 0; set < NUM_SETS; set++) begin
        if (i_set_claim && (i_set_claim_idx == SET_W'(set))) begin
          open_r[set]    <= 1'b1;
          offered_r[set] <= 1'b0;
        end
        if (i_done_valid && (i_done_frame.set == SET_W'(set))) begin
          open_r[set]  <= 1'b0;
          ended_r[set] <= 1'b1;
        end
        if (handoff_valid && (handoff_frame.set == SET_W'(set))) begin
          offered_r[set] <= 1'b1;
        end
        if (handoff_fire && (handoff_frame.set == SET_W'(set))) begin
          ended_r[set] <= 1'b0;
          held_r[set]  <= 1'b1;
        end
        if (i_release && (i_release_idx == SET_W'(set))) begin
          held_r[set] <= 1'b0;
        end
      end
      recent_r <= {recent_r[RMW_SPACING-3:0], i_event_valid};
      if (chain_req) begin
        chain_quiet_r <= '0;
      end else if (chain_quiet_r != QUIET_W'(BANK_RD_LAT)) begin
        chain_quiet_r <= chain_quiet_r + QUIET_W'(1);
      end
    end
  end

  // Scheduler: claims only a free set
  always_comb begin
    if (i_rst_n && i_set_claim) begin
      assume (set_free[i_set_claim_idx]);
    end
  end

  // Ingest: events of a claimed frame until its done pulse, spaced, and no done beside an event
  always_comb begin
    if (i_rst_n && i_event_valid) begin
      assume (open_r[i_event.set]);
      assume (recent_r == '0);
    end
    if (i_rst_n && i_done_valid) begin
      assume (open_r[i_done_frame.set]);
      assume (!i_event_valid);
    end
  end

  // Chain: one frame at a time, requests only on the held set, release after quiet cycles
  always_comb begin
    if (i_rst_n) begin
      if (i_handoff_ready) begin
        assume (held_r == '0);
      end
      if (chain_req) begin
        assume (held_r[i_chain_set]);
      end
      if (i_release) begin
        assume (held_r[i_release_idx]);
        assume (!chain_req && (chain_quiet_r == QUIET_W'(BANK_RD_LAT)));
      end
    end
  end

  // Cycles since the last accumulator write of each set, counted from the cycle after it, and the
  // last cycle's requests
  logic [NUM_SETS-1:0][QUIET_W-1:0] acc_quiet_r;
  logic clear_q_r;
  logic release_q_r;
  logic [SET_W-1:0] release_idx_q_r;
  logic offer_stall_r;
  spad_frame_t offer_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_quiet_r     <= '{default: QUIET_W'(BANK_RD_LAT)};
      clear_q_r       <= 1'b0;
      release_q_r     <= 1'b0;
      release_idx_q_r <= '0;
      offer_stall_r   <= 1'b0;
      offer_frame_r   <= '0;
    end else begin
      for (int set = 0; set < NUM_SETS; set++) begin
        if ((|acc_we) && !acc_all && (acc_set == SET_W'(set))) begin
          acc_quiet_r[set] <= '0;
        end else if (acc_quiet_r[set] != QUIET_W'(BANK_RD_LAT)) begin
          acc_quiet_r[set] <= acc_quiet_r[set] + QUIET_W'(1);
        end
      end
      clear_q_r       <= acc_all && (|acc_en);
      release_q_r     <= i_release;
      release_idx_q_r <= i_release_idx;
      offer_stall_r   <= handoff_valid && !i_handoff_ready;
      offer_frame_r   <= handoff_frame;
    end
  end

  // The offer holds until the chain takes it
  f_offer_held :
  assert property (@(posedge i_clk) !i_rst_n || !offer_stall_r
      || (handoff_valid && (handoff_frame == offer_frame_r)));

  // The chain owns at most one set
  f_one_chain_set :
  assert property (@(posedge i_clk) !i_rst_n || !(&set_owner));

  // The reset clearing writes both sets only while neither is in use or can be claimed
  f_clear_unused :
  assert property (@(posedge i_clk) !i_rst_n || !acc_all
      || ((open_r == '0) && (ended_r == '0) && (held_r == '0) && (set_free == '0)
      && (u_hist.busy_r == '0)));

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set
    logic free_seen;
    logic offer_here;
    logic write_here;
    logic [NUM_BANKS-1:0] acc_ram;
    logic [NUM_BANKS-1:0] acc_ram_write;
    logic [NUM_BANKS-1:0] chain_ram;

    assign free_seen = !open_r[set] && !ended_r[set] && !held_r[set];
    assign offer_here = handoff_valid && (handoff_frame.set == SET_W'(set));
    assign write_here = (|acc_we) && !acc_all && (acc_set == SET_W'(set));

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign acc_ram[bank] = u_banks.ram_en[set][bank] && !u_banks.sel_r[set][bank];
      assign acc_ram_write[bank] = acc_ram[bank] && u_banks.ram_we[set][bank];
      assign chain_ram[bank] = u_banks.ram_en[set][bank] && u_banks.sel_r[set][bank];
    end

    // Exactly one of free, accumulating, waiting and chain, as the neighbours see it
    f_state_free :
    assert property (@(posedge i_clk) !i_rst_n || ((u_hist.set_state_r[set] == 2'd0) == free_seen));

    f_state_accum :
    assert property (@(posedge i_clk) !i_rst_n
        || ((u_hist.set_state_r[set] == 2'd1) == open_r[set]));

    f_state_wait :
    assert property (@(posedge i_clk) !i_rst_n
        || ((u_hist.set_state_r[set] == 2'd2) == ended_r[set]));

    f_state_chain :
    assert property (@(posedge i_clk) !i_rst_n
        || ((u_hist.set_state_r[set] == 2'd3) == held_r[set]));

    f_owner_port :
    assert property (@(posedge i_clk) !i_rst_n || (set_owner[set] == held_r[set]));

    f_free_port :
    assert property (@(posedge i_clk) !i_rst_n || (set_free[set] == (free_seen && !clearing)));

    // A released set is free in the next cycle
    f_release_frees :
    assert property (@(posedge i_clk) !i_rst_n || !release_q_r
        || (release_idx_q_r != SET_W'(set)) || set_free[set]);

    // The accumulator reaches a RAM of the set only while the set accumulates or drains
    f_acc_reaches_own :
    assert property (@(posedge i_clk) !i_rst_n || (acc_ram == '0) || open_r[set] || ended_r[set]
        || clear_q_r);

    // The chain reaches a RAM of the set only while it holds the set
    f_chain_reaches_held :
    assert property (@(posedge i_clk) !i_rst_n || (chain_ram == '0) || held_r[set]);

    // Neither side's request is turned away at a bank
    f_acc_not_blocked :
    assert property (@(posedge i_clk) !i_rst_n
        || ((u_banks.acc_en_r[set] & u_banks.sel_r[set]) == '0));

    f_chain_not_blocked :
    assert property (@(posedge i_clk) !i_rst_n
        || ((u_banks.chain_en_r[set] & ~u_banks.sel_r[set]) == '0));

    // A set is offered only after a waiting frame's last write has retired, and is written no more
    f_offer_ended :
    assert property (@(posedge i_clk) !i_rst_n || !offer_here || ended_r[set]);

    f_offer_retired :
    assert property (@(posedge i_clk) !i_rst_n || !offer_here
        || (!write_here && (acc_quiet_r[set] >= QUIET_W'(BANK_RD_LAT - 1))));

    f_no_write_after_offer :
    assert property (@(posedge i_clk) !i_rst_n || (acc_ram_write == '0) || !offered_r[set]);
  end

endmodule
