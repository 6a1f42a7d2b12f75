// RAM with one read and one write port

module blr_ram_1r1w #(
    parameter  int WIDTH  = 40,
    parameter  int DEPTH  = 512,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

`ifdef BLR_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Register-file macros of the platform, smallest first
  // The 128 x 64 register file is not used. Its abstract puts many signal pins next to its own
  // power stripes, and the router leaves thousands of violations at those pins.
  localparam int MACRO_32X46 = 0;
  localparam int MACRO_64X64 = 1;

  function automatic int macro_depth(input int kind);
    return (kind == MACRO_32X46) ? 32 : 64;
  endfunction

  function automatic int macro_width(input int kind);
    return (kind == MACRO_32X46) ? 46 : 64;
  endfunction

  // Footprint of the macros that hold the array, in 0.0001 um2
  // Each footprint includes the placement halo of 2 um on every side, which is a large share of
  // the area of macros this small.
  function automatic int macro_cost(input int kind);
    int footprint;
    int rows;
    int columns;
    footprint = (kind == MACRO_32X46) ? (608 + 400) * (1680 + 400) : (836 + 400) * (2800 + 400);
    rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    columns = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return rows * columns * footprint;
  endfunction

  // Pick the macro of least total footprint, the larger one on a tie
  function automatic int macro_choice();
    return (macro_cost(MACRO_64X64) <= macro_cost(MACRO_32X46)) ? MACRO_64X64 : MACRO_32X46;
  endfunction

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
    end

    // Read port
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro
    // Macro geometry
    localparam int MACRO_KIND = macro_choice();
    localparam int MACRO_WIDTH = macro_width(MACRO_KIND);
    localparam int MACRO_DEPTH = macro_depth(MACRO_KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row_r;
    logic [PAD_W-1:0] wr_data_pad;
    logic [PAD_W-1:0] wr_mask;
    logic [ROWS-1:0][PAD_W-1:0] row_data;

    // Split word addresses into row and macro address
    if (ROWS > 1) begin : g_rows
      assign rd_row = ROW_W'(i_rd_addr >> MACRO_ADDR_W);
      assign wr_row = ROW_W'(i_wr_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end
    assign rd_macro_addr = MACRO_ADDR_W'(i_rd_addr);
    assign wr_macro_addr = MACRO_ADDR_W'(i_wr_addr);

    // Pad the word to whole macros and mask the spare bits
    assign wr_data_pad = PAD_W'(i_wr_data);
    assign wr_mask = PAD_W'({WIDTH{1'b1}});

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = i_rd_en && (rd_row == ROW_W'(row));
      assign row_wr_en = i_wr_en && (wr_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_KIND == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Remember the row being read for the output mux
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    // Select the row after the macro outputs
    assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  // Assertions
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH))
  else $error("read address %0d beyond depth %0d", i_rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH))
  else $error("write address %0d beyond depth %0d", i_wr_addr, DEPTH);
`endif

endmodule
