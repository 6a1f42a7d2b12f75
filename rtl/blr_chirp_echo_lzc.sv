// Echo leading zero count

module blr_chirp_echo_lzc #(
    parameter int WIDTH   = 86,
    parameter int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] i_value,
    output logic [COUNT_W-1:0] o_count
);

  // Bytes from the top. Ones fill the value up to whole bytes below, so a zero value counts
  // WIDTH and the byte search always ends.
  localparam int BYTES = (WIDTH + 8) / 8;
  localparam int PAD_W = 8 * BYTES;

  logic [PAD_W-1:0] padded;
  logic [BYTES-1:0] any;
  logic [BYTES-1:0][2:0] inner;

  assign padded = {i_value, {(PAD_W - WIDTH) {1'b1}}};

  // Count within every byte
  always_comb begin
    for (int index = 0; index < BYTES; index++) begin
      any[index]   = |padded[PAD_W-8*index-1-:8];
      inner[index] = 3'd7;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (padded[PAD_W-8*index-8+bit_index]) begin
          inner[index] = 3'(7 - bit_index);
        end
      end
    end
  end

  // Take the first byte with a one
  always_comb begin
    o_count = '0;
    for (int index = BYTES - 1; index >= 0; index--) begin
      if (any[index]) begin
        o_count = COUNT_W'(8 * index) + COUNT_W'(inner[index]);
      end
    end
  end

endmodule
