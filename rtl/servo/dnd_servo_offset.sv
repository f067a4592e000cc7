// Build-out offset arithmetic. We hold the full PBO and its modulo-16 s view PBO16 and
// run every change through one fixed pipeline: an optional wrapped difference, its
// normalization into seconds, ns and fraction by four compare-subtract steps, the
// segmented add into PBO and the reduction of the result modulo 16 s.
module dnd_servo_offset (
    input  logic                                            clk,
    input  logic                                            rst,
    input  logic                                            start,
    input  dnd_offset_pkg::offset_op_e                      op,
    input  logic signed                [dnd_pkg::OFS_W-1:0] operand_a,
    input  logic signed                [dnd_pkg::OFS_W-1:0] operand_b,
    input  dnd_pkg::step_t                                  step_in,
    output logic                                            done,
    output dnd_pkg::pbo_t                                   pbo,
    output logic signed                [dnd_pkg::OFS_W-1:0] pbo16,
    output dnd_pkg::step_t                                  norm_step,
    output logic signed                [dnd_pkg::OFS_W-1:0] step_delta
);

  import dnd_pkg::*;
  import dnd_offset_pkg::*;

  localparam int STAGES = 15;
  localparam int QUOT_W = 4;
  localparam int LO_SUM_W = SEG_W + 1;
  localparam int FRAC_SUM_W = OFS_FRAC_W + 1;
  localparam int NS_SUM_W = NS_W + 1;
  localparam int SEC_HI_W = PBO_SEC_W - SEG_W;
  localparam int STEP_FRAC_LSB = FRAC_W - OFS_FRAC_W;
  localparam logic [NS_W-1:0] NS_MAX = NS_PER_SEC - 1'b1;
  localparam logic signed [QUOT_W:0] QUOT_BIAS = 5'sd8;

  logic [STAGES:1] busy;
  offset_op_e op_q;
  logic signed [OFS_W-1:0] a_q;
  logic signed [OFS_W-1:0] b_q;
  step_t step_q;

  logic [LO_SUM_W-1:0] diff_lo;
  logic signed [WIDE_HI_W-1:0] diff_hi;
  logic signed [WIDE_HI_W-1:0] diff_hi3;
  logic [SEG_W-1:0] diff_lo3;
  logic signed [WIDE_HI_W-1:0] red_hi;
  logic [SEG_W-1:0] red_lo;
  logic signed [WIDE_HI_W-1:0] biased_hi;
  logic [SEG_W-1:0] biased_lo;
  logic signed [WIDE_HI_W-1:0] quot_hi[QUOT_W+1];
  logic [SEG_W-1:0] quot_lo[QUOT_W+1];
  logic [QUOT_W-1:0] quot[QUOT_W+1];

  logic signed [PBO_SEC_W-1:0] y_sec;
  logic [NS_W-1:0] y_ns;
  logic [OFS_FRAC_W-1:0] y_frac;
  logic y_cin;
  logic [FRAC_SUM_W-1:0] frac_sum;
  logic signed [PBO_SEC_W-1:0] y_sec11;
  logic [NS_W-1:0] y_ns11;
  logic [NS_SUM_W-1:0] ns_sum;
  logic [NS_W-1:0] ns_adj;
  logic ns_carry;
  logic [SEG_W:0] sec_lo;
  logic [OFS_FRAC_W-1:0] frac12;
  logic [OFS_FRAC_W-1:0] frac13;
  logic [OFS_FRAC_W-1:0] frac14;
  logic [NS_W-1:0] ns13;
  logic signed [PBO_SEC_W-1:0] y_sec12;
  logic signed [PBO_SEC_W-1:0] y_sec13;
  pbo_t pbo_new;
  logic signed [WIDE_HI_W-1:0] new_hi;
  logic [SEG_W-1:0] new_lo;
  pbo_t pbo_new15;
  logic signed [QUOT_W:0] norm_sec;
  logic applies;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
    end else begin
      busy <= {busy[STAGES-1:1], start && op != OFS_CLEAR};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      op_q <= op;
      a_q <= operand_a;
      b_q <= operand_b;
      step_q <= step_in;
    end
  end

  // Stages 2 and 3: wrapped difference a - b, step reduced modulo 16 s
  always_ff @(posedge clk) begin
    diff_lo <= LO_SUM_W'(a_q[SEG_W-1:0]) - LO_SUM_W'(b_q[SEG_W-1:0]);
    diff_hi <= hi_ext(a_q) - hi_ext(b_q);
    red_hi <= WIDE_HI_W'(SEC_TABLE[step_q.sec[SEC_MOD_W-1:0]]) +
        WIDE_HI_W'(step_q.ns[NS_W-1:NS_LO_W]);
    red_lo <= {step_q.ns[NS_LO_W-1:0], step_q.frac[FRAC_W-1:STEP_FRAC_LSB]};
  end

  always_ff @(posedge clk) begin
    diff_hi3 <= diff_hi - WIDE_HI_W'(diff_lo[SEG_W]);
    diff_lo3 <= diff_lo[SEG_W-1:0];
    if (busy[2]) begin
      step_delta <= {wrap_hi(red_hi), red_lo};
    end
  end

  // Stage 4: wrap and bias by 8 s in one step, so the value lies in [0, 16 s)
  always_ff @(posedge clk) begin
    if (diff_hi3 >= HALF_HI) begin
      biased_hi <= diff_hi3 - HALF_HI;
    end else if (diff_hi3 < -HALF_HI) begin
      biased_hi <= diff_hi3 + SPAN_HI + HALF_HI;
    end else begin
      biased_hi <= diff_hi3 + HALF_HI;
    end
    biased_lo <= diff_lo3;
  end

  // Stages 5 to 8: whole seconds by compare and subtract of 8, 4, 2 and 1 s
  assign quot_hi[0] = biased_hi;
  assign quot_lo[0] = biased_lo;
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
      quot_lo[bit_index+1] <= quot_lo[bit_index];
    end
  end

  // Stage 9: operand for PBO, the normalized offset or the negated step
  assign norm_sec = {1'b0, quot[QUOT_W]} - QUOT_BIAS;

  always_ff @(posedge clk) begin
    if (op_q == OFS_SUB_STEP) begin
      y_sec  <= ~PBO_SEC_W'(step_q.sec);
      y_ns   <= NS_MAX - step_q.ns;
      y_frac <= ~step_q.frac[FRAC_W-1:STEP_FRAC_LSB];
      y_cin  <= 1'b1;
    end else begin
      y_sec  <= PBO_SEC_W'(norm_sec);
      y_ns   <= {quot_hi[QUOT_W][NS_W-NS_LO_W-1:0], quot_lo[QUOT_W][SEG_W-1:OFS_FRAC_W]};
      y_frac <= quot_lo[QUOT_W][OFS_FRAC_W-1:0];
      y_cin  <= 1'b0;
    end
    if (busy[8] && op_q == OFS_NORMALIZE) begin
      norm_step.sec  <= SEC_W'(norm_sec);
      norm_step.ns   <= {quot_hi[QUOT_W][NS_W-NS_LO_W-1:0], quot_lo[QUOT_W][SEG_W-1:OFS_FRAC_W]};
      norm_step.frac <= {quot_lo[QUOT_W][OFS_FRAC_W-1:0], {STEP_FRAC_LSB{1'b0}}};
    end
  end

  // Stages 10 to 14: fraction, ns with the 10^9 carry, seconds in two segments
  always_ff @(posedge clk) begin
    frac_sum <= FRAC_SUM_W'(pbo.frac) + FRAC_SUM_W'(y_frac) + FRAC_SUM_W'(y_cin);
    y_sec11  <= y_sec;
    y_ns11   <= y_ns;
  end

  always_ff @(posedge clk) begin
    ns_sum  <= NS_SUM_W'(pbo.ns) + NS_SUM_W'(y_ns11) + NS_SUM_W'(frac_sum[OFS_FRAC_W]);
    frac12  <= frac_sum[OFS_FRAC_W-1:0];
    y_sec12 <= y_sec11;
  end

  always_ff @(posedge clk) begin
    if (ns_sum >= NS_SUM_W'(NS_PER_SEC)) begin
      ns_adj   <= NS_W'(ns_sum - NS_SUM_W'(NS_PER_SEC));
      ns_carry <= 1'b1;
    end else begin
      ns_adj   <= ns_sum[NS_W-1:0];
      ns_carry <= 1'b0;
    end
    frac13  <= frac12;
    y_sec13 <= y_sec12;
  end

  always_ff @(posedge clk) begin
    sec_lo <= (SEG_W + 1)'(pbo.sec[SEG_W-1:0]) + (SEG_W + 1)'(y_sec13[SEG_W-1:0]) +
        (SEG_W + 1)'(ns_carry);
    ns13 <= ns_adj;
    frac14 <= frac13;
  end

  always_ff @(posedge clk) begin
    pbo_new.sec[PBO_SEC_W-1:SEG_W] <= pbo.sec[PBO_SEC_W-1:SEG_W] +
        y_sec13[PBO_SEC_W-1:SEG_W] + SEC_HI_W'(sec_lo[SEG_W]);
    pbo_new.sec[SEG_W-1:0] <= sec_lo[SEG_W-1:0];
    pbo_new.ns <= ns13;
    pbo_new.frac <= frac14;
  end

  // Stages 15 and 16: PBO16 of the new value
  always_ff @(posedge clk) begin
    new_hi <= WIDE_HI_W'(SEC_TABLE[pbo_new.sec[SEC_MOD_W-1:0]]) +
        WIDE_HI_W'(pbo_new.ns[NS_W-1:NS_LO_W]);
    new_lo <= {pbo_new.ns[NS_LO_W-1:0], pbo_new.frac};
    pbo_new15 <= pbo_new;
  end

  assign applies = op_q == OFS_BUILD_OUT || op_q == OFS_SUB_STEP;

  always_ff @(posedge clk) begin
    if (rst) begin
      pbo   <= '0;
      pbo16 <= '0;
      done  <= 1'b0;
    end else begin
      done <= busy[STAGES] || (start && op == OFS_CLEAR);
      if (start && op == OFS_CLEAR) begin
        pbo   <= '0;
        pbo16 <= '0;
      end else if (busy[STAGES] && applies) begin
        pbo   <= pbo_new15;
        pbo16 <= {wrap_hi(new_hi), new_lo};
      end
    end
  end

endmodule
