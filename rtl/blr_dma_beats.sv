// DMA write-data beat sequencer

module blr_dma_beats #(
    parameter int CMD_DEPTH = 8,
    parameter int TAG_W = 2,
    parameter int BEAT_W = 4,
    parameter int DATA_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // One command per burst, in address order
    input logic i_cmd_push,
    input logic [TAG_W-1:0] i_cmd_tag,
    input logic [BEAT_W-1:0] i_cmd_len,
    output logic o_cmd_full,

    // Beat of the current burst, taken when o_take is high
    output logic [TAG_W-1:0] o_tag,
    output logic [BEAT_W-1:0] o_beat,
    output logic o_last,
    output logic o_take,
    input logic [DATA_W-1:0] i_word,

    // AXI4 write data
    output logic [DATA_W-1:0] o_axi_wdata,
    output logic [DATA_W/8-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    output logic o_axi_wvalid,
    input logic i_axi_wready
);

  localparam int CMD_W = TAG_W + BEAT_W;
  localparam int CMD_COUNT_W = $clog2(CMD_DEPTH + 1);

  logic cmd_pop;
  logic [CMD_W-1:0] cmd_head;
  logic cmd_empty;
  logic [CMD_COUNT_W-1:0] cmd_count;
  logic act_r;
  logic [TAG_W-1:0] tag_r;
  logic [BEAT_W-1:0] len_r;
  logic [BEAT_W-1:0] beat_r;
  logic free;
  logic take;
  logic last_beat;
  logic wvalid_r;
  logic [DATA_W-1:0] wdata_r;
  logic wlast_r;

  blr_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(i_cmd_push),
      .i_push_data({i_cmd_tag, i_cmd_len}),
      .i_pop(cmd_pop),
      .o_pop_data(cmd_head),
      .o_empty(cmd_empty),
      .o_full(o_cmd_full),
      .o_count(cmd_count)
  );

  // Step through the current burst, loading the next command on its last beat
  assign free = !wvalid_r || i_axi_wready;
  assign take = free && act_r;
  assign last_beat = beat_r == len_r;
  assign cmd_pop = !cmd_empty && (!act_r || (take && last_beat));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= 1'b0;
      beat_r <= '0;
      wvalid_r <= 1'b0;
    end else begin
      if (cmd_pop) begin
        act_r <= 1'b1;
      end else if (take && last_beat) begin
        act_r <= 1'b0;
      end

      if (cmd_pop || (take && last_beat)) begin
        beat_r <= '0;
      end else if (take) begin
        beat_r <= beat_r + 1'b1;
      end

      if (take) begin
        wvalid_r <= 1'b1;
      end else if (i_axi_wready) begin
        wvalid_r <= 1'b0;
      end
    end
  end

  // Hold the command of the current burst
  always_ff @(posedge i_clk) begin
    if (cmd_pop) begin
      {tag_r, len_r} <= cmd_head;
    end
  end

  assign o_tag  = tag_r;
  assign o_beat = beat_r;
  assign o_last = last_beat;
  assign o_take = take;

  // Register the beat for the bus
  always_ff @(posedge i_clk) begin
    if (take) begin
      wdata_r <= i_word;
      wlast_r <= last_beat;
    end
  end

  // Hold the bus quiet from the first cycle of reset, before the registers clear
  assign o_axi_wdata  = wdata_r;
  assign o_axi_wstrb  = '1;
  assign o_axi_wlast  = wlast_r;
  assign o_axi_wvalid = i_rst_n && wvalid_r;

  // Assertions

`ifndef SYNTHESIS
  command_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_push |-> !o_cmd_full)
  else $error("blr_dma_beats: command FIFO overrun");

  command_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_count <= CMD_COUNT_W'(CMD_DEPTH))
  else $error("blr_dma_beats: command count out of range");

  beat_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_r |-> beat_r <= len_r)
  else $error("blr_dma_beats: beat past the end of its burst");

  w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready
      |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ))
  else $error("blr_dma_beats: W dropped or changed before WREADY");

  last_closes_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid && !o_axi_wlast |-> act_r)
  else $error("blr_dma_beats: burst left open without WLAST");
`endif

endmodule
