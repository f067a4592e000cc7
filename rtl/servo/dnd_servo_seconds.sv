// Seconds check. We estimate the master's launch time as T_a - D + PBO + wrap(o - PBO16) and
// find its whole seconds with a compare-subtract quotient on the sub-second part. Both
// seconds are times of day, so S_c - S_e is taken modulo 2^48 in [-2^47, 2^47) before
// k = floor((S_c - S_e + 8) / 16) is formed. We keep a nonzero k as pending and request a
// step of 16 k seconds when the next check repeats it.
module dnd_servo_seconds (
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic                                  start,
    input  dnd_pkg::stamp_t                       stamp,
    input  logic            [dnd_pkg::DIST_W-1:0] path_delay,
    input  dnd_pkg::pbo_t                         pbo,
    input  logic signed     [ dnd_pkg::OFS_W-1:0] pbo16,
    input  logic signed     [ dnd_pkg::OFS_W-1:0] mean,
    input  logic            [ dnd_pkg::SEC_W-1:0] carried_sec,
    output logic                                  done,
    output logic                                  step_req,
    output logic signed     [ dnd_pkg::SEC_W-1:0] step_sec
);

  import dnd_pkg::*;
  import dnd_offset_pkg::*;

  localparam int STAGES = 16;
  localparam int QUOT_W = 5;
  localparam int LO_SUM_W = SEG_W + 1;
  localparam int DIFF_HI_W = SEC_W - SEG_W;
  localparam int DIFF_W = SEG_W + DIFF_HI_W;
  localparam int SEC_SHIFT = 4;
  localparam int BIAS_BIT = SEC_SHIFT - 1;
  localparam int ADJ_W = QUOT_W + 1;
  localparam logic signed [WIDE_HI_W-1:0] NINE_SEC_HI = 27'sd17_578_125;
  localparam logic signed [ADJ_W-1:0] ADJ_BIAS = 6'sd17;

  logic [STAGES:1] busy;
  logic signed [SEC_W-1:0] mismatch;
  logic pending_valid;
  logic signed [SEC_W-1:0] pending;
  stamp_t stamp_q;
  logic [DIST_W-1:0] delay_q;
  pbo_t pbo_q;
  logic signed [OFS_W-1:0] pbo16_q;
  logic signed [OFS_W-1:0] mean_q;
  logic [SEC_W-1:0] carried_q;

  logic [LO_SUM_W-1:0] x_lo;
  logic signed [WIDE_HI_W-1:0] x_hi;
  logic [LO_SUM_W-1:0] t_lo;
  logic signed [WIDE_HI_W-1:0] t_hi;
  logic [LO_SUM_W-1:0] d1_lo;
  logic signed [DIFF_HI_W-1:0] d1_hi;
  logic signed [WIDE_HI_W-1:0] x_hi3;
  logic signed [WIDE_HI_W-1:0] t_hi3;
  logic signed [DIFF_HI_W-1:0] d1_hi3;
  logic [LO_SUM_W-1:0] r_lo;
  logic signed [WIDE_HI_W-1:0] x_hi4;
  logic signed [WIDE_HI_W-1:0] t_hi4;
  logic [LO_SUM_W-1:0] d2_lo;
  logic signed [DIFF_HI_W-1:0] d2_hi;
  logic signed [WIDE_HI_W-1:0] r_hi;
  logic [SEG_W-1:0] r_lo5;
  logic [LO_SUM_W-1:0] r2_lo;
  logic signed [WIDE_HI_W-1:0] r2_hi;
  logic signed [WIDE_HI_W-1:0] r2_hi7;
  logic signed [WIDE_HI_W-1:0] quot_hi[QUOT_W+1];
  logic [QUOT_W-1:0] quot[QUOT_W+1];
  logic [SEG_W-1:0] d2_lo_keep;
  logic signed [DIFF_HI_W-1:0] d2_hi_keep;
  logic signed [ADJ_W-1:0] adjust;
  logic signed [DIFF_W-1:0] adjust_ext;
  logic [LO_SUM_W-1:0] d3_lo;
  logic signed [DIFF_W-1:0] d3;
  logic negative;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
      done <= 1'b0;
    end else begin
      busy <= {busy[STAGES-1:1], start};
      done <= busy[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      stamp_q <= stamp;
      delay_q <= path_delay;
      pbo_q <= pbo;
      pbo16_q <= pbo16;
      mean_q <= mean;
      carried_q <= carried_sec;
    end
  end

  // Stage 2: o - PBO16, the ns sums of T_a and PBO, S_c - T_a.sec
  always_ff @(posedge clk) begin
    x_lo <= LO_SUM_W'(mean_q[SEG_W-1:0]) - LO_SUM_W'(pbo16_q[SEG_W-1:0]);
    x_hi <= hi_ext(mean_q) - hi_ext(pbo16_q);
    t_lo <= LO_SUM_W'({stamp_q.ns[NS_LO_W-1:0], stamp_q.frac}) +
        LO_SUM_W'({pbo_q.ns[NS_LO_W-1:0], pbo_q.frac});
    t_hi <= WIDE_HI_W'(stamp_q.ns[NS_W-1:NS_LO_W]) + WIDE_HI_W'(pbo_q.ns[NS_W-1:NS_LO_W]);
    d1_lo <= LO_SUM_W'(carried_q[SEG_W-1:0]) - LO_SUM_W'(stamp_q.sec[SEG_W-1:0]);
    d1_hi <= DIFF_HI_W'(carried_q[SEC_W-1:SEG_W]) - DIFF_HI_W'(stamp_q.sec[SEC_W-1:SEG_W]);
  end

  // Stage 3: carries
  always_ff @(posedge clk) begin
    x_hi3  <= x_hi - WIDE_HI_W'(x_lo[SEG_W]);
    t_hi3  <= t_hi + WIDE_HI_W'(t_lo[SEG_W]);
    d1_hi3 <= d1_hi - DIFF_HI_W'(d1_lo[SEG_W]);
  end

  // Stage 4: wrap, add the offset to the ns sum, subtract PBO seconds
  always_ff @(posedge clk) begin
    x_hi4 <= WIDE_HI_W'(wrap_hi(x_hi3));
    t_hi4 <= t_hi3;
    r_lo  <= LO_SUM_W'(t_lo[SEG_W-1:0]) + LO_SUM_W'(x_lo[SEG_W-1:0]);
    d2_lo <= LO_SUM_W'(d1_lo[SEG_W-1:0]) - LO_SUM_W'(pbo_q.sec[SEG_W-1:0]);
    d2_hi <= d1_hi3 - pbo_q.sec[SEC_W-1:SEG_W];
  end

  // Stage 5
  always_ff @(posedge clk) begin
    r_hi <= t_hi4 + x_hi4 + WIDE_HI_W'(r_lo[SEG_W]);
    r_lo5 <= r_lo[SEG_W-1:0];
    d2_hi_keep <= d2_hi - DIFF_HI_W'(d2_lo[SEG_W]);
    d2_lo_keep <= d2_lo[SEG_W-1:0];
  end

  // Stages 6 to 8: less the path delay, plus 9 s so the value is positive
  always_ff @(posedge clk) begin
    r2_lo <= LO_SUM_W'(r_lo5) - LO_SUM_W'(delay_q[SEG_W-1:0]);
    r2_hi <= r_hi - WIDE_HI_W'(delay_q[DIST_W-1:SEG_W]);
  end

  always_ff @(posedge clk) begin
    r2_hi7 <= r2_hi - WIDE_HI_W'(r2_lo[SEG_W]);
  end

  always_ff @(posedge clk) begin
    quot_hi[0] <= r2_hi7 + NINE_SEC_HI;
  end

  // Stages 9 to 13: whole seconds 0 to 18 of the biased value
  assign quot[0] = '0;

  for (genvar bit_index = 0; bit_index < QUOT_W; bit_index++) begin : g_quotient
    localparam int WEIGHT = QUOT_W - 1 - bit_index;
    localparam logic signed [WIDE_HI_W-1:0] STEP_HI = SEC_HI <<< WEIGHT;

    always_ff @(posedge clk) begin
      if (quot_hi[bit_index] >= STEP_HI) begin
        quot_hi[bit_index+1] <= quot_hi[bit_index] - STEP_HI;
        quot[bit_index+1] <= quot[bit_index] | QUOT_W'(1 << WEIGHT);
      end else begin
        quot_hi[bit_index+1] <= quot_hi[bit_index];
        quot[bit_index+1] <= quot[bit_index];
      end
    end
  end

  // Stages 14 to 16: S_c - T_a.sec - PBO.sec + 17 - q, modulo 2^48
  assign adjust_ext = DIFF_W'(adjust);

  always_ff @(posedge clk) begin
    adjust <= ADJ_BIAS - ADJ_W'(quot[QUOT_W]);
  end

  always_ff @(posedge clk) begin
    d3_lo <= LO_SUM_W'(d2_lo_keep) + LO_SUM_W'(adjust_ext[SEG_W-1:0]);
  end

  always_ff @(posedge clk) begin
    d3[SEG_W-1:0] <= d3_lo[SEG_W-1:0];
    d3[DIFF_W-1:SEG_W] <= d2_hi_keep + adjust_ext[DIFF_W-1:SEG_W] + DIFF_HI_W'(d3_lo[SEG_W]);
  end

  // Stage 17: floor by 16. The sum carries the bias of 8, so it is negative from 2^47 + 8 up.
  assign negative = d3[DIFF_W-1] && d3[DIFF_W-2:BIAS_BIT] != '0;

  always_ff @(posedge clk) begin
    mismatch <= SEC_W'(signed'({negative, d3[DIFF_W-1:SEC_SHIFT]}));
  end

  // Pending mismatch, a step when it repeats
  assign step_req = done && mismatch != '0 && pending_valid && mismatch == pending;
  assign step_sec = mismatch <<< SEC_SHIFT;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_valid <= 1'b0;
    end else if (done) begin
      pending_valid <= mismatch != '0 && !step_req;
    end
  end

  always_ff @(posedge clk) begin
    if (done && mismatch != '0 && !step_req) begin
      pending <= mismatch;
    end
  end

endmodule
