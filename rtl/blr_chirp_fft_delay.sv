// Transform stage delay line

module blr_chirp_fft_delay #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Word of this enabled cycle, and the word of DEPTH enabled cycles earlier
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data,
    output logic             o_filled
);

  // Arrangements, chosen by depth
  // Short lines stay in flops. A line of 2,048 words or more fills the one-port macros, which
  // take one access per cycle, so two words share an address and reads and writes alternate.
  // Lines in between use the register-file macros, which read and write in every cycle.
  localparam int SHIFT_MAX_DEPTH = 4;
  localparam int PAIR_MIN_DEPTH = 2048;
  localparam bit USE_SHIFT = DEPTH <= SHIFT_MAX_DEPTH;
  localparam bit USE_PAIR = DEPTH >= PAIR_MIN_DEPTH;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic filled_r;

  assign o_filled = filled_r;

  if (USE_SHIFT) begin : g_shift
    logic [DEPTH-1:0][WIDTH-1:0] line_r;
    logic [PTR_W-1:0] count_r;

    // Shift on every enabled cycle
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        line_r[0] <= i_data;
        for (int word = 1; word < DEPTH; word++) begin
          line_r[word] <= line_r[word-1];
        end
      end
    end

    // Count the first DEPTH words in
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r  <= '0;
        filled_r <= 1'b0;
      end else if (i_enable && !filled_r) begin
        count_r  <= count_r + 1'b1;
        filled_r <= count_r == PTR_W'(DEPTH - 1);
      end
    end

    assign o_data = line_r[DEPTH-1];

  end else begin : g_ram
    logic [PTR_W-1:0] ptr_r;
    logic read_last_r;
    logic [WIDTH-1:0] data_r;

    // Count positions modulo the depth
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ptr_r    <= '0;
        filled_r <= 1'b0;
      end else if (i_enable) begin
        ptr_r <= ptr_r + 1'b1;
        if (ptr_r == PTR_W'(DEPTH - 1)) begin
          filled_r <= 1'b1;
        end
      end
    end

    assign o_data = data_r;

    if (USE_PAIR) begin : g_pair
      localparam int PAIR_DEPTH = DEPTH / 2;
      localparam int PAIR_ADDR_W = PTR_W - 1;

      logic odd;
      logic ram_en;
      logic ram_we;
      logic [PAIR_ADDR_W-1:0] ram_addr;
      logic [2*WIDTH-1:0] ram_rd_data;
      logic [WIDTH-1:0] even_r;
      logic [2*WIDTH-1:0] pair_wr_r;
      logic [2*WIDTH-1:0] pair_hold_r;
      logic [2*WIDTH-1:0] pair_rd_r;

      assign odd = ptr_r[0];

      // Collect the words of positions 2k and 2k + 1
      always_ff @(posedge i_clk) begin
        if (i_enable) begin
          if (odd) begin
            pair_wr_r <= {i_data, even_r};
          end else begin
            even_r <= i_data;
          end
        end
      end

      // Write the pair of 2k and 2k + 1 at position 2k + 2, and read at odd positions the pair
      // needed three positions later
      assign ram_en = i_enable;
      assign ram_we = !odd;
      // Register the address of each position, so that it reaches every macro from a flop
      logic [PAIR_ADDR_W-1:0] addr_r;
      logic [PTR_W-1:0] ptr_next;

      assign ptr_next = ptr_r + 1'b1;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          addr_r <= PAIR_ADDR_W'(PAIR_DEPTH - 1);
        end else if (i_enable) begin
          addr_r <= ptr_next[0] ? PAIR_ADDR_W'((ptr_next >> 1) + PTR_W'(2)) :
              PAIR_ADDR_W'((ptr_next >> 1) - PTR_W'(1));
        end
      end

      assign ram_addr = addr_r;

      blr_ram_1p #(
          .WIDTH(2 * WIDTH),
          .DEPTH(PAIR_DEPTH)
      ) u_ram (
          .i_clk    (i_clk),
          .i_en     (ram_en),
          .i_we     (ram_we),
          .i_addr   (ram_addr),
          .i_wdata  (pair_wr_r),
          .o_rd_data(ram_rd_data)
      );

      // Take the read data in the cycle after the read, held or not
      // The macro output is only defined in that cycle, so a hold keeps a copy.
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          read_last_r <= 1'b0;
        end else begin
          read_last_r <= ram_en && !ram_we;
        end
      end

      always_ff @(posedge i_clk) begin
        if (read_last_r) begin
          pair_hold_r <= ram_rd_data;
        end
      end

      // Load the pair at even positions and hand out its words in turn
      always_ff @(posedge i_clk) begin
        if (i_enable) begin
          if (odd) begin
            data_r <= pair_rd_r[WIDTH-1:0];
          end else begin
            data_r    <= pair_rd_r[2*WIDTH-1:WIDTH];
            pair_rd_r <= read_last_r ? ram_rd_data : pair_hold_r;
          end
        end
      end

`ifndef SYNTHESIS
      initial begin
        if (DEPTH != (1 << PTR_W)) begin
          $fatal(1, "blr_chirp_fft_delay: DEPTH must be a power of two");
        end
      end
`endif

    end else begin : g_dual
      logic [WIDTH-1:0] wr_data_r;
      logic [WIDTH-1:0] ram_rd_data;
      logic [WIDTH-1:0] hold_r;

      logic [PTR_W-1:0] rd_addr_r;
      logic [PTR_W-1:0] wr_addr_r;

      // Write the word of the previous position, and read the word needed two positions later
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rd_addr_r <= PTR_W'(2);
          wr_addr_r <= PTR_W'(DEPTH - 1);
        end else if (i_enable) begin
          rd_addr_r <= rd_addr_r + 1'b1;
          wr_addr_r <= wr_addr_r + 1'b1;
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_enable) begin
          wr_data_r <= i_data;
        end
      end

      blr_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rd_en  (i_enable),
          .i_rd_addr(rd_addr_r),
          .o_rd_data(ram_rd_data),
          .i_wr_en  (i_enable),
          .i_wr_addr(wr_addr_r),
          .i_wr_data(wr_data_r)
      );

      // Take the read data in the cycle after the read, held or not
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          read_last_r <= 1'b0;
        end else begin
          read_last_r <= i_enable;
        end
      end

      always_ff @(posedge i_clk) begin
        if (read_last_r) begin
          hold_r <= ram_rd_data;
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_enable) begin
          data_r <= read_last_r ? ram_rd_data : hold_r;
        end
      end

`ifndef SYNTHESIS
      initial begin
        if (DEPTH != (1 << PTR_W) || DEPTH < 8) begin
          $fatal(1, "blr_chirp_fft_delay: a RAM line needs a power-of-two DEPTH of at least 8");
        end
      end
`endif
    end
  end

endmodule
