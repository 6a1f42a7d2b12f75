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
  // Register-file lines of this depth or more are split into at least two banks of at most this
  // depth, each with its own address registers. Address copies that load on every enabled cycle
  // are the same in every stage, so synthesis merges them into one high-fanout counter.
  localparam int BANK_MAX_DEPTH = 256;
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
      localparam int BANKS = (DEPTH > BANK_MAX_DEPTH) ? DEPTH / BANK_MAX_DEPTH :
          (DEPTH == BANK_MAX_DEPTH) ? 2 : 1;
      localparam int BANK_DEPTH = DEPTH / BANKS;
      localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
      localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
      localparam logic [PTR_W-1:0] RD_RESET = PTR_W'(2);
      localparam logic [PTR_W-1:0] WR_RESET = PTR_W'(DEPTH - 1);

      logic [WIDTH-1:0] wr_data_r;
      logic [WIDTH-1:0] ram_rd_data;
      logic [WIDTH-1:0] hold_r;
      logic [PTR_W-1:0] rd_next;
      logic [BANKS-1:0] rd_sel;
      logic [BANKS-1:0] wr_sel;
      logic [BANKS-1:0] rd_last_sel_r;
      logic [BANKS-1:0][WIDTH-1:0] bank_rd_data;

      function automatic logic [BANK_W-1:0] bank_of(input logic [PTR_W-1:0] addr);
        return (BANKS > 1) ? BANK_W'(addr >> BANK_ADDR_W) : BANK_W'(0);
      endfunction

      // Write the word of the previous position, and read the word needed two positions later
      // The write address trails the pointer by one and the read address leads it by two. Every
      // bank keeps its own registered copies of both, loaded from the pointer, because pointer
      // bits that drive macro pins as well as their own increment miss the clock.
      assign rd_next = ptr_r + PTR_W'(3);

      always_ff @(posedge i_clk) begin
        if (i_enable) begin
          wr_data_r <= i_data;
        end
      end

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
        logic rd_sel_r;
        logic wr_sel_r;
        logic [BANK_ADDR_W-1:0] rd_addr_r;
        logic [BANK_ADDR_W-1:0] wr_addr_r;
        logic rd_en;
        logic wr_en;

        // Select the bank of the next read and write
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            rd_sel_r <= bank_of(RD_RESET) == BANK_W'(bank);
            wr_sel_r <= bank_of(WR_RESET) == BANK_W'(bank);
          end else if (i_enable) begin
            rd_sel_r <= bank_of(rd_next) == BANK_W'(bank);
            wr_sel_r <= bank_of(ptr_r) == BANK_W'(bank);
          end
        end

        // Load the addresses only for accesses to this bank
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            rd_addr_r <= BANK_ADDR_W'(RD_RESET);
          end else if (i_enable && bank_of(rd_next) == BANK_W'(bank)) begin
            rd_addr_r <= BANK_ADDR_W'(rd_next);
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            wr_addr_r <= BANK_ADDR_W'(WR_RESET);
          end else if (i_enable && bank_of(ptr_r) == BANK_W'(bank)) begin
            wr_addr_r <= BANK_ADDR_W'(ptr_r);
          end
        end

        assign rd_sel[bank] = rd_sel_r;
        assign wr_sel[bank] = wr_sel_r;
        assign rd_en = i_enable && rd_sel_r;
        assign wr_en = i_enable && wr_sel_r;

        blr_ram_1r1w #(
            .WIDTH(WIDTH),
            .DEPTH(BANK_DEPTH)
        ) u_ram (
            .i_clk    (i_clk),
            .i_rd_en  (rd_en),
            .i_rd_addr(rd_addr_r),
            .o_rd_data(bank_rd_data[bank]),
            .i_wr_en  (wr_en),
            .i_wr_addr(wr_addr_r),
            .i_wr_data(wr_data_r)
        );
      end

      // Remember the bank read for the output mux
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rd_last_sel_r <= '0;
        end else if (i_enable) begin
          rd_last_sel_r <= rd_sel;
        end
      end

      always_comb begin
        ram_rd_data = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (rd_last_sel_r[bank]) begin
            ram_rd_data = ram_rd_data | bank_rd_data[bank];
          end
        end
      end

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

      a_bank_one_hot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(rd_sel) && $onehot(wr_sel))
      else $error("blr_chirp_fft_delay: bank selects not one-hot");
`endif
    end
  end

endmodule
