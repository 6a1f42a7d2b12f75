// Run control of a register unit

module blr_run_ctrl
  import blr_csr_pkg::*;
#(
    // 1: a GO write moves the run state in its own cycle.
    // 0: the run state follows the registered GO, and only a write of one starts it from idle.
    parameter int GO_SAME_CYCLE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // CTRL write
    input logic i_go_write,
    input logic i_go_data,

    // Check engine
    input logic i_check_done,
    input logic i_check_pass,

    // Block idle after a stop
    input logic i_idle,

    output logic o_go,
    output logic o_check_start,
    output logic o_idle_event,
    output run_state_e o_state,
    output logic o_run
);

  // Cycles after o_run falls before i_idle is trusted
  localparam int STOP_SETTLE = 3;
  localparam int SETTLE_W = 2;

  run_state_e state_r;
  run_state_e state_nxt;
  logic [SETTLE_W-1:0] settle_r;
  logic [SETTLE_W-1:0] settle_nxt;
  logic go_r;
  logic go_nxt;
  logic go_step;
  logic start_request;
  logic start_fail;
  logic run_r;
  logic run_nxt;

  // Apply GO writes and a failed start
  assign start_fail = (state_r == ST_START) && ((GO_SAME_CYCLE != 0) || go_r) && i_check_done
      && !i_check_pass;

  always_comb begin
    go_nxt = go_r;
    if (i_go_write) begin
      go_nxt = i_go_data;
    end
    if (start_fail) begin
      go_nxt = 1'b0;
    end
  end

  // Pick the GO that the run state steps on
  assign go_step = (GO_SAME_CYCLE != 0) ? go_nxt : go_r;
  assign start_request = (GO_SAME_CYCLE != 0) ? go_nxt : i_go_write && i_go_data;

  // Step the run state
  always_comb begin
    state_nxt = state_r;
    settle_nxt = settle_r;
    o_check_start = 1'b0;
    o_idle_event = 1'b0;

    unique case (state_r)
      ST_IDLE: begin
        if (start_request) begin
          state_nxt = ST_START;
          o_check_start = 1'b1;
        end
      end
      ST_START: begin
        if (!go_step) begin
          state_nxt = ST_IDLE;
        end else if (i_check_done) begin
          state_nxt = i_check_pass ? ST_RUN : ST_IDLE;
        end
      end
      ST_RUN: begin
        if (!go_step) begin
          state_nxt  = ST_STOP;
          settle_nxt = SETTLE_W'(STOP_SETTLE);
        end
      end
      ST_STOP: begin
        if (settle_r != '0) begin
          settle_nxt = settle_r - SETTLE_W'(1);
        end else if (i_idle) begin
          o_idle_event = 1'b1;
          if (go_step) begin
            state_nxt = ST_START;
            o_check_start = 1'b1;
          end else begin
            state_nxt = ST_IDLE;
          end
        end
      end
      default: state_nxt = ST_IDLE;
    endcase

    run_nxt = state_nxt == ST_RUN;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      settle_r <= '0;
      go_r <= 1'b0;
      run_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      settle_r <= settle_nxt;
      go_r <= go_nxt;
      run_r <= run_nxt;
    end
  end

  assign o_go = go_r;
  assign o_state = state_r;
  assign o_run = run_r;

  // Assertions
  // Verible splits system calls inside properties, so this block keeps its own layout.
  // verilog_format: off
  property p_run_state;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_run == (state_r == ST_RUN);
  endproperty
  a_run_state :
  assert property (p_run_state);

  property p_run_after_pass;
    @(posedge i_clk) disable iff (!i_rst_n)
    !o_run ##1 o_run |-> $past(i_check_done && i_check_pass);
  endproperty
  a_run_after_pass :
  assert property (p_run_after_pass);

  property p_run_with_go;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_run && (GO_SAME_CYCLE != 0) |-> go_r;
  endproperty
  a_run_with_go :
  assert property (p_run_with_go);

  property p_failed_start_clears_go;
    @(posedge i_clk) disable iff (!i_rst_n)
    start_fail |=> !go_r && (state_r == ST_IDLE);
  endproperty
  a_failed_start_clears_go :
  assert property (p_failed_start_clears_go);

  property p_settle_before_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_idle_event |-> (state_r == ST_STOP) && (settle_r == '0);
  endproperty
  a_settle_before_idle :
  assert property (p_settle_before_idle);
  // verilog_format: on

endmodule
