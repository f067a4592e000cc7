// Segment split, constants and helpers for the modulo-16 s phase offset arithmetic, and the
// servo's boundary actions
package dnd_offset_pkg;
  import dnd_pkg::*;

  // A raw offset is split at bit 25. One second (10^9 ns at 16 fraction bits) is
  // 1953125 * 2^25, so whole-second constants only touch the high segment.
  localparam int SEG_W = 25;
  localparam int HI_W = OFS_W - SEG_W;
  localparam int WIDE_HI_W = HI_W + 2;
  localparam int NS_LO_W = SEG_W - OFS_FRAC_W;

  localparam logic signed [WIDE_HI_W-1:0] SEC_HI = 27'sd1_953_125;
  localparam logic signed [WIDE_HI_W-1:0] HALF_HI = 27'sd15_625_000;
  localparam logic signed [WIDE_HI_W-1:0] SPAN_HI = 27'sd31_250_000;

  localparam int SEC_MOD_W = 4;

  // (s mod 16) * 10^9 ns in high-segment units
  localparam logic [HI_W-1:0] SEC_TABLE[16] = '{
      25'd0,
      25'd1_953_125,
      25'd3_906_250,
      25'd5_859_375,
      25'd7_812_500,
      25'd9_765_625,
      25'd11_718_750,
      25'd13_671_875,
      25'd15_625_000,
      25'd17_578_125,
      25'd19_531_250,
      25'd21_484_375,
      25'd23_437_500,
      25'd25_390_625,
      25'd27_343_750,
      25'd29_296_875
  };

  localparam logic [DIST_W-1:0] DIST_MAX = '1;

  typedef enum logic [1:0] {
    OFS_CLEAR     = 2'd0,
    OFS_BUILD_OUT = 2'd1,
    OFS_SUB_STEP  = 2'd2,
    OFS_NORMALIZE = 2'd3
  } offset_op_e;

  // Servo boundary actions in priority order, ACT_MESSAGE when none is due. ACT_FAIL_WAIT
  // holds the boundary for one cycle while a first-seen failure waits for a proposal.
  typedef enum logic [3:0] {
    ACT_MESSAGE    = 4'd0,
    ACT_SERVO_STEP = 4'd1,
    ACT_RESTART    = 4'd2,
    ACT_SW_STEP    = 4'd3,
    ACT_PBO_CLEAR  = 4'd4,
    ACT_DISABLE    = 4'd5,
    ACT_HOLDOVER   = 4'd6,
    ACT_COMMIT     = 4'd7,
    ACT_FREE_LOAD  = 4'd8,
    ACT_HOLD_LOAD  = 4'd9,
    ACT_FAIL_WAIT  = 4'd10
  } boundary_act_e;

  // Sign-extended high segment of an offset
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the high segment is taken
  function automatic logic signed [WIDE_HI_W-1:0] hi_ext(input logic signed [OFS_W-1:0] x);
    logic signed [HI_W-1:0] hi;
    hi = x[OFS_W-1:SEG_W];
    return WIDE_HI_W'(hi);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Wrap a high segment in (-24 s, 24 s) back into [-8 s, 8 s)
  function automatic logic signed [HI_W-1:0] wrap_hi(input logic signed [WIDE_HI_W-1:0] hi);
    /* verilator lint_off UNUSEDSIGNAL */
    // The two guard bits are zero once the value is back in range
    logic signed [WIDE_HI_W-1:0] res;
    /* verilator lint_on UNUSEDSIGNAL */
    if (hi >= HALF_HI) begin
      res = hi - SPAN_HI;
    end else if (hi < -HALF_HI) begin
      res = hi + SPAN_HI;
    end else begin
      res = hi;
    end
    return res[HI_W-1:0];
  endfunction

  // min(|x|, 2^32 - 1) of an offset, one 32-bit increment
  function automatic logic [DIST_W-1:0] abs_sat(input logic signed [OFS_W-1:0] x);
    logic [DIST_W-1:0] res;
    if (!x[OFS_W-1]) begin
      res = (x[OFS_W-1:DIST_W] != '0) ? DIST_MAX : x[DIST_W-1:0];
    end else if (x[OFS_W-1:DIST_W] != '1 || x[DIST_W-1:0] == '0) begin
      res = DIST_MAX;
    end else begin
      res = ~x[DIST_W-1:0] + 1'b1;
    end
    return res;
  endfunction

  // |x| > 2^32 - 1, the case where abs_sat is not exact
  function automatic logic beyond_dist(input logic signed [OFS_W-1:0] x);
    logic res;
    if (!x[OFS_W-1]) begin
      res = x[OFS_W-1:DIST_W] != '0;
    end else begin
      res = x[OFS_W-1:DIST_W] != '1 || x[DIST_W-1:0] == '0;
    end
    return res;
  endfunction

endpackage
