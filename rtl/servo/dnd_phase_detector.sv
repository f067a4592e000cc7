// Phase detector. We reduce the master time and the arrival stamp modulo 16 s, form
// e = wrap(M + D - A), then e_pbo = wrap(e - PBO16) and its saturated copy u. Every
// 50-bit sum runs as a low and a high segment with a registered carry, and each wrap
// has a stage of its own, so a request is answered exactly LATENCY cycles later.
module dnd_phase_detector (
    input logic clk,
    input logic rst,
    dnd_pd_if.detector pd
);

  import dnd_pkg::*;
  import dnd_offset_pkg::*;

  localparam int LATENCY = 8;
  localparam int LO_SUM_W = SEG_W + 1;
  localparam int D_HI_W = DIST_W - SEG_W;
  localparam logic signed [U_W-1:0] U_MAX = {1'b0, {(U_W - 1) {1'b1}}};
  localparam logic signed [U_W-1:0] U_MIN = {1'b1, {(U_W - 1) {1'b0}}};

  logic [LATENCY-1:0] stage_valid;

  // Request capture
  logic [SEC_MOD_W-1:0] in_sec_low;
  logic [NS_W-1:0] in_ns;
  logic [DIST_W-1:0] in_delay;
  stamp_t in_stamp;
  logic signed [OFS_W-1:0] in_pbo;

  // Modulo-16 s operands and the sums
  logic signed [WIDE_HI_W-1:0] master_hi;
  logic signed [WIDE_HI_W-1:0] arrival_hi;
  logic [SEG_W-1:0] arrival_lo;
  logic [LO_SUM_W-1:0] sum_lo;
  logic signed [WIDE_HI_W-1:0] sum_hi;
  logic [LO_SUM_W-1:0] err_lo;
  logic signed [WIDE_HI_W-1:0] err_hi;
  logic signed [HI_W-1:0] e_hi;
  logic [SEG_W-1:0] e_lo;
  logic [LO_SUM_W-1:0] rel_lo;
  logic signed [WIDE_HI_W-1:0] rel_hi;
  logic signed [HI_W-1:0] e_pbo_hi;
  logic [SEG_W-1:0] e_pbo_lo;
  logic [D_HI_W-1:0] delay_hi_s1;
  logic signed [OFS_W-1:0] pbo_s1;
  logic signed [OFS_W-1:0] pbo_s2;
  logic signed [OFS_W-1:0] pbo_s3;
  logic signed [HI_W-1:0] pbo_hi_s4;
  logic signed [HI_W-1:0] e_hi_s6;
  logic [SEG_W-1:0] e_lo_s5;
  logic [SEG_W-1:0] e_lo_s6;
  logic signed [WIDE_HI_W-1:0] arrival_hi_s2;
  logic signed [OFS_W-1:0] e_s7;
  logic signed [OFS_W-1:0] e_pbo;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-2:0], pd.req_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (pd.req_valid) begin
      in_sec_low <= pd.req_sec_low;
      in_ns <= pd.req_ns;
      in_delay <= pd.req_path_delay;
      in_stamp <= pd.req_stamp;
      in_pbo <= pd.req_pbo;
    end
  end

  // Stage 1: seconds table and the low sum M + D
  always_ff @(posedge clk) begin
    master_hi <= WIDE_HI_W'(SEC_TABLE[in_sec_low]) + WIDE_HI_W'(in_ns[NS_W-1:NS_LO_W]);
    arrival_hi <= WIDE_HI_W'(SEC_TABLE[in_stamp.sec[SEC_MOD_W-1:0]]) +
        WIDE_HI_W'(in_stamp.ns[NS_W-1:NS_LO_W]);
    arrival_lo <= {in_stamp.ns[NS_LO_W-1:0], in_stamp.frac};
    sum_lo <= LO_SUM_W'({in_ns[NS_LO_W-1:0], {OFS_FRAC_W{1'b0}}}) + LO_SUM_W'(in_delay[SEG_W-1:0]);
    delay_hi_s1 <= in_delay[DIST_W-1:SEG_W];
    pbo_s1 <= in_pbo;
  end

  // Stage 2: high sum, low difference against the arrival
  always_ff @(posedge clk) begin
    sum_hi <= master_hi + WIDE_HI_W'(delay_hi_s1) + WIDE_HI_W'(sum_lo[SEG_W]);
    err_lo <= LO_SUM_W'(sum_lo[SEG_W-1:0]) - LO_SUM_W'(arrival_lo);
    arrival_hi_s2 <= arrival_hi;
    pbo_s2 <= pbo_s1;
  end

  // Stage 3: high difference
  always_ff @(posedge clk) begin
    err_hi <= sum_hi - arrival_hi_s2 - WIDE_HI_W'(err_lo[SEG_W]);
    e_lo   <= err_lo[SEG_W-1:0];
    pbo_s3 <= pbo_s2;
  end

  // Stage 4: wrap e, low difference against PBO16
  always_ff @(posedge clk) begin
    e_hi <= wrap_hi(err_hi);
    rel_lo <= LO_SUM_W'(e_lo) - LO_SUM_W'(pbo_s3[SEG_W-1:0]);
    e_lo_s5 <= e_lo;
    pbo_hi_s4 <= pbo_s3[OFS_W-1:SEG_W];
  end

  // Stage 5: high difference
  always_ff @(posedge clk) begin
    rel_hi   <= WIDE_HI_W'(e_hi) - WIDE_HI_W'(pbo_hi_s4) - WIDE_HI_W'(rel_lo[SEG_W]);
    e_pbo_lo <= rel_lo[SEG_W-1:0];
    e_hi_s6  <= e_hi;
    e_lo_s6  <= e_lo_s5;
  end

  // Stage 6: wrap e_pbo
  always_ff @(posedge clk) begin
    e_pbo_hi <= wrap_hi(rel_hi);
    e_s7 <= {e_hi_s6, e_lo_s6};
  end

  assign e_pbo = {e_pbo_hi, e_pbo_lo};

  // Stage 7: saturate the loop input
  always_ff @(posedge clk) begin
    pd.resp_e <= e_s7;
    pd.resp_e_pbo <= e_pbo;
    if (e_pbo[OFS_W-1:U_W-1] == '0 || e_pbo[OFS_W-1:U_W-1] == '1) begin
      pd.resp_u <= e_pbo[U_W-1:0];
    end else if (e_pbo[OFS_W-1]) begin
      pd.resp_u <= U_MIN;
    end else begin
      pd.resp_u <= U_MAX;
    end
  end

  assign pd.resp_valid = stage_valid[LATENCY-1];

endmodule
