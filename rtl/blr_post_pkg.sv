// Bichir-LRP post-processing types

package blr_post_pkg;

  import blr_pkg::*;

  // Widths of the post datapath
  localparam int SUM_HI_W = 13;
  localparam int SUM_W = XF_W + SUM_HI_W;
  localparam int DIVIDEND_W = 92;
  localparam int MEAN_Q_W = MEAN_INT_W + FRAC_W;
  localparam int NOISE_Q_W = 80;
  localparam int V_INT_W = 41;
  localparam int V_W = V_INT_W + FRAC_W;
  localparam int D2_W = 2 * LAG_W;
  localparam int PROD_W = V_W + D2_W;
  localparam int Q1_W = V_W - (FRAC_W - 1);
  localparam int Q2_W = PROD_W - (FRAC_W - 1);
  localparam int SHIFT1_W = 4;
  localparam int SHIFT2_W = 6;
  localparam int SHIFT1_MAX = 10;
  localparam int SHIFT2_MAX = 34;

  // Pipeline latencies
  localparam int MUL_LAT = 8;
  localparam int ROUND_LAT = 2;

  // Per-beam results handed from the full pass to the output pass
  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic signed [MEAN_INT_W-1:0] mean_int;
    logic [FRAC_W-1:0] mean_frac;
    logic signed [V_INT_W-1:0] mean_ceil;
    logic [FRAC_W-1:0] v_frac;
    logic [SHIFT1_W-1:0] shift1;
    logic [SHIFT2_W-1:0] shift2;
  } blr_post_res_t;

endpackage
