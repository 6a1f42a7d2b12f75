// Chirp reference CORDIC

module blr_chirp_cordic
  import blr_chirp_pkg::*;
  import blr_chirp_tables_pkg::*;
#(
    parameter  int SIDE_W  = 1,
    // Phase bits that the CORDIC uses, in 2^-18 turn
    localparam int TURN_W  = 18,
    // Cycles from i_turn to o_cos and o_sin: the steps, the quadrant and the rounding
    localparam int LATENCY = CORDIC_STEPS + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TURN_W-1:0] i_turn,
    input logic [SIDE_W-1:0] i_side,

    output logic signed [ REF_W-1:0] o_cos,
    output logic signed [ REF_W-1:0] o_sin,
    output logic        [SIDE_W-1:0] o_side
);

  // Rotation registers carry a few bits above the gain-corrected magnitude of 2^19
  localparam int XY_W = 21;
  localparam int Z_W = 21;
  localparam int FOLD_W = 16;
  localparam int ROUND_SHIFT = 4;
  localparam int ROUNDED_W = XY_W - ROUND_SHIFT;

  logic signed [XY_W-1:0] x_r[CORDIC_STEPS+1];
  logic signed [XY_W-1:0] y_r[CORDIC_STEPS+1];
  logic signed [Z_W-1:0] z_r[CORDIC_STEPS];
  logic [1:0] quadrant_r[CORDIC_STEPS+1];
  logic [SIDE_W-1:0] side_r[LATENCY+1];
  logic [LATENCY:0] live_r;

  logic signed [FOLD_W-1:0] fold;

  logic signed [XY_W-1:0] rot_c_r;
  logic signed [XY_W-1:0] rot_s_r;
  logic signed [ROUNDED_W-1:0] round_c;
  logic signed [ROUNDED_W-1:0] round_s;
  logic signed [REF_W-1:0] cos_r;
  logic signed [REF_W-1:0] sin_r;

  // Limit a rounded value to the reference range
  function automatic logic signed [REF_W-1:0] clamp(input logic signed [ROUNDED_W-1:0] value);
    if (value > ROUNDED_W'(REF_PEAK)) begin
      clamp = REF_W'(REF_PEAK);
    end else if (value < -ROUNDED_W'(REF_PEAK)) begin
      clamp = -REF_W'(REF_PEAK);
    end else begin
      clamp = value[REF_W-1:0];
    end
  endfunction

  // Fold the phase to the nearest quarter turn
  assign fold = i_turn[FOLD_W-1:0];

  assign x_r[0] = XY_W'(CORDIC_X0);
  assign y_r[0] = '0;
  assign z_r[0] = Z_W'($signed({fold, 4'b0000}));
  assign quadrant_r[0] = i_turn[TURN_W-1:TURN_W-2] + 2'(i_turn[FOLD_W-1]);
  assign side_r[0] = i_side;

  // Rotation steps, one per stage
  for (genvar step = 0; step < CORDIC_STEPS; step++) begin : g_step
    logic signed [XY_W-1:0] x_shift;
    logic signed [XY_W-1:0] y_shift;
    logic down;

    assign x_shift = x_r[step] >>> step;
    assign y_shift = y_r[step] >>> step;
    assign down = !z_r[step][Z_W-1];

    always_ff @(posedge i_clk) begin
      x_r[step+1] <= down ? x_r[step] - y_shift : x_r[step] + y_shift;
      y_r[step+1] <= down ? y_r[step] + x_shift : y_r[step] - x_shift;
      quadrant_r[step+1] <= quadrant_r[step];
    end

    // The angle after the last step is not needed
    if (step < CORDIC_STEPS - 1) begin : g_angle
      logic signed [Z_W-1:0] angle;

      assign angle = Z_W'(CORDIC_ATAN[step]);

      always_ff @(posedge i_clk) begin
        z_r[step+1] <= down ? z_r[step] - angle : z_r[step] + angle;
      end
    end
  end

  // Rotate by the quarter turns
  always_ff @(posedge i_clk) begin
    unique case (quadrant_r[CORDIC_STEPS])
      2'd0: begin
        rot_c_r <= x_r[CORDIC_STEPS];
        rot_s_r <= y_r[CORDIC_STEPS];
      end
      2'd1: begin
        rot_c_r <= -y_r[CORDIC_STEPS];
        rot_s_r <= x_r[CORDIC_STEPS];
      end
      2'd2: begin
        rot_c_r <= -x_r[CORDIC_STEPS];
        rot_s_r <= -y_r[CORDIC_STEPS];
      end
      default: begin
        rot_c_r <= y_r[CORDIC_STEPS];
        rot_s_r <= -x_r[CORDIC_STEPS];
      end
    endcase
  end

  // Round to the reference width and clamp
  assign round_c = ROUNDED_W'((rot_c_r + XY_W'(8)) >>> ROUND_SHIFT);
  assign round_s = ROUNDED_W'((rot_s_r + XY_W'(8)) >>> ROUND_SHIFT);

  always_ff @(posedge i_clk) begin
    cos_r <= clamp(round_c);
    sin_r <= clamp(round_s);
  end

  assign o_cos = cos_r;
  assign o_sin = sin_r;

  // Side data along the stages
  for (genvar stage = 0; stage < LATENCY; stage++) begin : g_side
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        side_r[stage+1] <= '0;
      end else begin
        side_r[stage+1] <= side_r[stage];
      end
    end
  end

  assign o_side = side_r[LATENCY];

  // Stages that have seen a phase since reset
  assign live_r[0] = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r[LATENCY:1] <= '0;
    end else begin
      live_r[LATENCY:1] <= live_r[LATENCY-1:0];
    end
  end

`ifndef SYNTHESIS
  // Assertions

  // The vector stays within the rotation registers
  a_vector_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[CORDIC_STEPS] |->
    (x_r[CORDIC_STEPS] < XY_W'(1 << 20) - XY_W'(1)) && (x_r[CORDIC_STEPS] > -XY_W'(1 << 20) + XY_W'(1))
    && (y_r[CORDIC_STEPS] < XY_W'(1 << 20) - XY_W'(1))
    && (y_r[CORDIC_STEPS] > -XY_W'(1 << 20) + XY_W'(1)));

  a_reference_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[LATENCY] |->
    (o_cos >= -REF_W'(REF_PEAK)) && (o_sin >= -REF_W'(REF_PEAK)));
`endif

endmodule
