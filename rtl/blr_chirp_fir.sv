// Time-shared compensating FIR

module blr_chirp_fir
  import blr_chirp_pkg::*;
#(
    parameter int NUM_CHANNELS = MAX_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // CIC outputs, I in [c][0] and Q in [c][1]
    input logic i_valid,
    input logic [NUM_CHANNELS-1:0][1:0][MIX_W-1:0] i_c,
    input logic i_fir_dump,
    input chirp_tag_t i_tag,

    // Coefficients of the frame, taken with its first decimated sample
    input logic [FIR_COEFS-1:0][FIR_COEF_W-1:0] i_fir,

    // Decimated samples, one stream per cycle
    output logic o_valid,
    output logic [CHAN_W-1:0] o_channel,
    output logic o_q,
    output logic signed [DEC_W-1:0] o_y,
    output chirp_tag_t o_tag
);

  localparam int STREAMS = 2 * NUM_CHANNELS;
  localparam int STREAM_W = CHAN_W + 1;
  localparam int SELECT_W = $clog2(STREAMS);
  localparam int PAIR_W = MIX_W + 1;
  // Each product is split in the partial products of the pair's low and high bits, and the two
  // sets are summed apart, so that no add is wider than 32 bits.
  localparam int PAIR_LO_W = 8;
  localparam int PAIR_HI_W = PAIR_W - PAIR_LO_W;
  localparam int PART_LO_W = PAIR_LO_W + 1 + FIR_COEF_W;
  localparam int PART_HI_W = PAIR_HI_W + FIR_COEF_W;
  localparam int LEVELS = $clog2(FIR_COEFS);
  localparam int SUM_LO_W = PART_LO_W + LEVELS;
  localparam int SUM_HI_W = PART_HI_W + LEVELS;
  localparam int JOIN_W = SUM_HI_W + 1;
  // Bits below the output that the joined sum keeps, and the rounding half of them
  localparam int JOIN_SHIFT = FIR_SHIFT - PAIR_LO_W;
  // Stages: pairs, partial products, the adder trees, the join and the rounding
  localparam int STAGES = LEVELS + 4;

  // What travels with an output along the stages
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    chirp_tag_t tag;
  } info_t;

  // History of every stream, newest first, and the CIC output between two FIR dumps
  logic [MIX_W-1:0] history_r[STREAMS][FIR_TAPS];
  logic [MIX_W-1:0] pending_r[STREAMS];

  // Readout of the streams after a FIR dump
  logic busy_r;
  logic [STREAM_W-1:0] stream_r;
  chirp_tag_t tag_r;
  logic last_stream;
  logic [SELECT_W-1:0] select;

  // Pipeline
  logic [STAGES:0] valid_r;
  info_t info_r[STAGES+1];
  logic [FIR_COEFS-1:0][FIR_COEF_W-1:0] coef_r;
  logic [FIR_COEFS-1:0][PAIR_W-1:0] pair_r;
  logic [FIR_COEFS-1:0][PART_LO_W-1:0] part_lo_r;
  logic [FIR_COEFS-1:0][PART_HI_W-1:0] part_hi_r;
  logic [LEVELS:0][FIR_COEFS-1:0][SUM_LO_W-1:0] tree_lo_r;
  logic [LEVELS:0][FIR_COEFS-1:0][SUM_HI_W-1:0] tree_hi_r;
  logic signed [JOIN_W-1:0] join_r;
  logic signed [JOIN_W-1:0] rounded;
  logic signed [DEC_W-1:0] y_r;

  // Keep the odd CIC output and shift both into the history at the FIR dump
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_history
    always_ff @(posedge i_clk) begin
      if (i_valid && !i_fir_dump) begin
        pending_r[stream] <= i_c[stream/2][stream%2];
      end
      if (i_valid && i_fir_dump) begin
        history_r[stream][0] <= i_c[stream/2][stream%2];
        history_r[stream][1] <= pending_r[stream];
        for (int tap = 2; tap < FIR_TAPS; tap++) begin
          history_r[stream][tap] <= history_r[stream][tap-2];
        end
      end
    end
  end

  // Read the streams out one per cycle after the dump
  assign last_stream = (stream_r == STREAM_W'(STREAMS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      stream_r <= '0;
    end else if (i_valid && i_fir_dump) begin
      busy_r   <= 1'b1;
      stream_r <= '0;
    end else if (busy_r) begin
      busy_r   <= !last_stream;
      stream_r <= stream_r + STREAM_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_fir_dump) begin
      tag_r <= i_tag;
    end
  end

  assign select = SELECT_W'(stream_r);
  assign valid_r[0] = busy_r;
  assign info_r[0].stream = stream_r;
  assign info_r[0].tag = tag_r;

  // Take the frame's coefficients as its first sample enters the pipeline
  // The multipliers read them one cycle later, after the last output of the previous frame.
  always_ff @(posedge i_clk) begin
    if (busy_r && (stream_r == '0) && tag_r.frame_first) begin
      coef_r <= i_fir;
    end
  end

  // Add the symmetric pairs of the stream being read
  for (genvar k = 0; k < FIR_COEFS; k++) begin : g_pair
    always_ff @(posedge i_clk) begin
      pair_r[k] <= PAIR_W'($signed(history_r[select][k])) +
          PAIR_W'($signed(history_r[select][FIR_TAPS-1-k]));
    end

    // Multiply the low and high bits of the pair by the coefficient
    always_ff @(posedge i_clk) begin
      part_lo_r[k] <= PART_LO_W'($signed({1'b0, pair_r[k][PAIR_LO_W-1:0]}) * $signed(coef_r[k]));
      part_hi_r[k] <= PART_HI_W'($signed(pair_r[k][PAIR_W-1:PAIR_LO_W]) * $signed(coef_r[k]));
    end

    assign tree_lo_r[0][k] = SUM_LO_W'($signed(part_lo_r[k]));
    assign tree_hi_r[0][k] = SUM_HI_W'($signed(part_hi_r[k]));
  end

  // Add the partial products, one tree level per stage
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar k = 0; k < (FIR_COEFS >> (level + 1)); k++) begin : g_add
      always_ff @(posedge i_clk) begin
        tree_lo_r[level+1][k] <= tree_lo_r[level][2*k] + tree_lo_r[level][2*k+1];
        tree_hi_r[level+1][k] <= tree_hi_r[level][2*k] + tree_hi_r[level][2*k+1];
      end
    end
    for (genvar k = FIR_COEFS >> (level + 1); k < FIR_COEFS; k++) begin : g_unused
      assign tree_lo_r[level+1][k] = '0;
      assign tree_hi_r[level+1][k] = '0;
    end
  end

  // Join the sums in units of 2^8
  // The low sum's bits below 2^8 cannot move the rounded result, because the rounding point
  // 2^15 and its half 2^14 are both multiples of 2^8.
  always_ff @(posedge i_clk) begin
    join_r <= JOIN_W'($signed(tree_hi_r[LEVELS][0])) +
        JOIN_W'($signed(tree_lo_r[LEVELS][0]) >>> PAIR_LO_W);
  end

  // Round to the decimated sample width
  assign rounded = join_r + JOIN_W'(1 << (JOIN_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    y_r <= DEC_W'(rounded >>> JOIN_SHIFT);
  end

  // Stream and tag along the stages
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[stage+1] <= 1'b0;
      end else begin
        valid_r[stage+1] <= valid_r[stage];
      end
    end

    always_ff @(posedge i_clk) begin
      info_r[stage+1] <= info_r[stage];
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_channel = CHAN_W'(info_r[STAGES].stream >> 1);
  assign o_q = info_r[STAGES].stream[0];
  assign o_y = y_r;
  assign o_tag = info_r[STAGES].tag;

`ifndef SYNTHESIS
  // Assertions

  // Rounded sum before the cut to the output width
  logic signed [JOIN_W-1:0] output_full;

  assign output_full = rounded >>> JOIN_SHIFT;

  a_fully_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_fir_dump |-> !busy_r || last_stream)
  else $error("blr_chirp_fir: FIR dump before the previous sample's outputs were read");

  a_tag_with_fir_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_fir_dump |-> i_tag == '0);

  a_frame_last_is_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_fir_dump && i_tag.frame_last |-> i_tag.record && i_tag.last_sweep);

  a_stream_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> 32'(stream_r) < STREAMS);

  // The 18-bit output holds the rounded sum whenever the coefficients pass the check
  a_output_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES-1] && info_r[STAGES-1].tag.record |->
      (output_full < (1 <<< (DEC_W - 1))) && (output_full >= -(1 <<< (DEC_W - 1))));
`endif

endmodule
