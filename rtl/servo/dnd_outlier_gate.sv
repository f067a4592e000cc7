// Outlier gate. We keep one tracker record per port (median, anchor, deviation, offset
// mean and the run, miss, warm-up and mean count state) and run each SAMPLE, after its
// issue cycle, through a nine-stage pipeline that reads the record, judges the sample,
// folds it into the mean and writes the record back. GATE_ADJUST streams every port's
// record through the first four stages, and GATE_RESTART only clears the control state,
// so it is answered on the next cycle.
module dnd_outlier_gate #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    dnd_gate_if.gate gate,
    dnd_csr_if.gate csr
);

  import dnd_pkg::*;
  import dnd_offset_pkg::*;

  localparam int WARM_W = 8;
  localparam int RUN_W = 4;
  localparam int COUNT_W = 5;
  localparam int MEAN_SHIFT_W = 3;
  localparam int LO_SUM_W = SEG_W + 1;
  localparam int K_W = 8;
  localparam int HALF_W = 16;
  localparam int PART_W = K_W + HALF_W;
  localparam int PROD_W = DIST_W + K_W;
  localparam int K_FRAC_W = 2;
  localparam int DIFF_W = DIST_W + 1;
  localparam int DNEXT_W = DIST_W + 2;
  localparam int MED_SHIFT = 3;
  localparam int DEV_SHIFT = 4;
  localparam int WARM_SHIFT = 2;
  localparam logic [WARM_W-1:0] WARM_MAX = '1;
  localparam logic [DIST_W-1:0] DIST_ONE = 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // The servo only names ports below NUM_PORTS, so the low bits of a port number index
  // the records of a smaller build.
  localparam int PORT_INDEX_W = $clog2(NUM_PORTS);
  localparam logic [PORT_INDEX_W-1:0] LAST_PORT = PORT_INDEX_W'(NUM_PORTS - 1);

  // Tracker records
  logic signed [OFS_W-1:0] median_rec[NUM_PORTS];
  logic signed [OFS_W-1:0] anchor_rec[NUM_PORTS];
  logic [DIST_W-1:0] dev_rec[NUM_PORTS];
  logic [WARM_W-1:0] warm_rec[NUM_PORTS];
  logic [RUN_W-1:0] run_rec[NUM_PORTS];
  logic [NUM_PORTS-1:0] miss_rec;
  logic signed [OFS_W-1:0] mean_rec[NUM_PORTS];
  logic [COUNT_W-1:0] count_rec[NUM_PORTS];

  // Issue stage
  logic adjust_active;
  logic [PORT_INDEX_W-1:0] adjust_port;
  logic issue_valid;
  logic issue_adjust;
  logic issue_last;
  logic [PORT_INDEX_W-1:0] issue_port;
  logic [PORT_INDEX_W-1:0] req_index;
  logic [PORT_INDEX_W-1:0] mean_index;
  logic signed [OFS_W-1:0] issue_value;

  // Pipeline stages
  localparam int STAGE_READ = 1;
  localparam int STAGE_DIFF = 2;
  localparam int STAGE_BORROW = 3;
  localparam int STAGE_WRAP = 4;
  localparam int STAGE_MAGNITUDE = 5;
  localparam int STAGE_JUDGE = 6;
  localparam int STAGE_STEP_LOW = 7;
  localparam int STAGE_STEP_HIGH = 8;
  localparam int STAGE_RECORD = 9;
  localparam int STAGES = STAGE_RECORD;

  // Pipeline valids, SAMPLE and ADJUST
  logic [STAGES:STAGE_READ] sample_valid;
  logic [STAGE_WRAP:STAGE_READ] adjust_valid;
  logic [STAGE_WRAP:STAGE_READ] adjust_last;

  // Stage 1, record read
  logic [PORT_INDEX_W-1:0] port1;
  logic signed [OFS_W-1:0] value1;
  logic signed [OFS_W-1:0] median1;
  logic signed [OFS_W-1:0] anchor1;
  logic [DIST_W-1:0] dev1;
  logic [WARM_W-1:0] warm1;
  logic [RUN_W-1:0] run1;
  logic miss1;
  logic signed [OFS_W-1:0] mean1;
  logic [COUNT_W-1:0] count1;

  // Stage 2, low and high differences, K*d partial products
  logic [LO_SUM_W-1:0] x_lo2;
  logic [LO_SUM_W-1:0] y_lo2;
  logic [LO_SUM_W-1:0] z_lo2;
  logic signed [WIDE_HI_W-1:0] x_hi2;
  logic signed [WIDE_HI_W-1:0] y_hi2;
  logic signed [WIDE_HI_W-1:0] z_hi2;
  logic [PART_W-1:0] kd_lo2;
  logic [PART_W-1:0] kd_hi2;

  // Stage 3, borrows and the product sum
  logic [SEG_W-1:0] x_lo3;
  logic [SEG_W-1:0] y_lo3;
  logic [SEG_W-1:0] z_lo3;
  logic signed [WIDE_HI_W-1:0] x_hi3;
  logic signed [WIDE_HI_W-1:0] y_hi3;
  logic signed [WIDE_HI_W-1:0] z_hi3;
  /* verilator lint_off UNUSEDSIGNAL */
  // The two fraction bits of K*d fall away in the shift
  logic [PROD_W-1:0] kd3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 4, wraps, the threshold and the mean shift
  logic signed [OFS_W-1:0] x4;
  logic signed [OFS_W-1:0] y4;
  logic signed [OFS_W-1:0] z4;
  logic [DIST_W-1:0] thr4;
  logic [MEAN_SHIFT_W-1:0] mean_shift4;

  // Stage 5, magnitudes and the mean step
  logic signed [OFS_W-1:0] mean_step5;
  logic [DIST_W-1:0] a5;
  logic [DIST_W-1:0] b5;
  logic b_far5;
  logic signed [OFS_W-1:0] r5;
  logic [DIST_W-1:0] thr5;

  // Stage 6, compares
  logic reject6;
  logic join6;
  logic [DIST_W-1:0] step6;
  logic a_gt_d6;
  logic a_lt_d6;
  logic signed [DIFF_W-1:0] diff6;
  logic [LO_SUM_W-1:0] wm_lo6;
  logic signed [WIDE_HI_W-1:0] wm_hi6;
  logic r_neg6;
  logic [LO_SUM_W-1:0] mean_lo6;
  logic signed [WIDE_HI_W-1:0] mean_hi6;

  // Stage 7, median step and deviation candidates
  logic [LO_SUM_W-1:0] ms_lo7;
  logic signed [WIDE_HI_W-1:0] ms_hi7;
  logic [DIST_W:0] dev_up7;
  logic [DIST_W-1:0] dev_down7;
  logic signed [DNEXT_W-1:0] dev_warm7;
  logic [SEG_W-1:0] wm_lo7;
  logic signed [WIDE_HI_W-1:0] wm_hi7;
  logic reject7;
  logic join7;
  logic a_gt_d7;
  logic a_lt_d7;
  logic r_neg7;
  logic [SEG_W-1:0] mean_lo7;
  logic signed [WIDE_HI_W-1:0] mean_hi7;

  // Stage 8, median carry and the deviation
  logic [SEG_W-1:0] ms_lo8;
  logic signed [WIDE_HI_W-1:0] ms_hi8;
  logic [DIST_W-1:0] dev_judge8;
  logic [DIST_W-1:0] dev_warm8;
  logic signed [OFS_W-1:0] wm8;
  logic reject8;
  logic join8;
  logic signed [OFS_W-1:0] mean8;

  // Stage 9, final record
  logic signed [OFS_W-1:0] median9;
  logic signed [OFS_W-1:0] anchor9;
  logic [DIST_W-1:0] dev9;
  logic [WARM_W-1:0] warm9;
  logic [RUN_W-1:0] run9;
  logic miss9;
  logic accept9;
  logic live9;
  logic real_step9;
  logic [PORT_INDEX_W-1:0] port9;
  logic signed [OFS_W-1:0] mean9;
  logic [COUNT_W-1:0] count9;
  logic mean_write9;

  // Values that ride along unchanged from stage 1 to stage 8
  logic [PORT_INDEX_W-1:0] port_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic signed [OFS_W-1:0] value_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic signed [OFS_W-1:0] median_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic signed [OFS_W-1:0] anchor_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic [DIST_W-1:0] dev_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic [WARM_W-1:0] warm_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic [RUN_W-1:0] run_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic miss_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic start_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic warmup_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic [COUNT_W-1:0] count_pipe[STAGE_DIFF:STAGE_STEP_HIGH];
  logic signed [OFS_W-1:0] mean_pipe[STAGE_DIFF:STAGE_MAGNITUDE];

  logic kd_over_floor;
  logic signed [OFS_W-1:0] quarter_r;
  logic [DIST_W-1:0] dev_floor;
  logic [DIST_W-1:0] dev_eighth;
  logic [DIST_W-1:0] dev_sixteenth;
  logic [DIST_W-1:0] kd_scaled;
  logic [DIST_W-1:0] d_init_held;
  logic [RUN_W:0] run_plus;
  logic run_hits_len;
  logic joins_run;
  logic new_anchor;
  logic is_start8;
  logic warm_accept8;
  logic mean_restart8;

  assign req_index  = gate.req_port[PORT_INDEX_W-1:0];
  assign mean_index = gate.mean_port[PORT_INDEX_W-1:0];

  if (PORT_INDEX_W < PORT_W) begin : g_narrow_ports
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_port_bits;
    assign unused_port_bits = ^{
        gate.req_port[PORT_W-1:PORT_INDEX_W],
        gate.mean_port[PORT_W-1:PORT_INDEX_W]
    };
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Request issue; ADJUST walks every port
  always_ff @(posedge clk) begin
    if (rst) begin
      adjust_active <= 1'b0;
      adjust_port <= '0;
      issue_valid <= 1'b0;
      issue_adjust <= 1'b0;
      issue_last <= 1'b0;
    end else begin
      issue_valid <= 1'b0;
      issue_last  <= 1'b0;
      if (gate.req_valid && gate.req_op == GATE_SAMPLE) begin
        issue_valid  <= 1'b1;
        issue_adjust <= 1'b0;
      end else if (gate.req_valid && gate.req_op == GATE_ADJUST) begin
        adjust_active <= 1'b1;
        adjust_port   <= '0;
      end else if (adjust_active) begin
        issue_valid <= 1'b1;
        issue_adjust <= 1'b1;
        issue_last <= adjust_port == LAST_PORT;
        adjust_port <= adjust_port + 1'b1;
        adjust_active <= adjust_port != LAST_PORT;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gate.req_valid && gate.req_op != GATE_RESTART) begin
      issue_value <= gate.req_value;
      issue_port  <= req_index;
    end else if (adjust_active) begin
      issue_port <= adjust_port;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sample_valid <= '0;
      adjust_valid <= '0;
      adjust_last  <= '0;
    end else begin
      sample_valid <= {sample_valid[STAGES-1:STAGE_READ], issue_valid && !issue_adjust};
      adjust_valid <= {adjust_valid[STAGE_WRAP-1:STAGE_READ], issue_valid && issue_adjust};
      adjust_last  <= {adjust_last[STAGE_WRAP-1:STAGE_READ], issue_last};
    end
  end

  // Stage 1: read the record
  always_ff @(posedge clk) begin
    port1 <= issue_port;
    value1 <= issue_value;
    median1 <= median_rec[issue_port];
    anchor1 <= anchor_rec[issue_port];
    dev1 <= dev_rec[issue_port];
    warm1 <= warm_rec[issue_port];
    run1 <= run_rec[issue_port];
    miss1 <= miss_rec[issue_port];
    mean1 <= mean_rec[issue_port];
    count1 <= count_rec[issue_port];
  end

  // Stage 2: SAMPLE forms e - m, e - anchor and e - o, ADJUST forms m - delta,
  // anchor - delta and o - delta
  always_ff @(posedge clk) begin
    if (adjust_valid[STAGE_READ]) begin
      x_lo2 <= LO_SUM_W'(median1[SEG_W-1:0]) - LO_SUM_W'(value1[SEG_W-1:0]);
      x_hi2 <= hi_ext(median1) - hi_ext(value1);
      y_lo2 <= LO_SUM_W'(anchor1[SEG_W-1:0]) - LO_SUM_W'(value1[SEG_W-1:0]);
      y_hi2 <= hi_ext(anchor1) - hi_ext(value1);
      z_lo2 <= LO_SUM_W'(mean1[SEG_W-1:0]) - LO_SUM_W'(value1[SEG_W-1:0]);
      z_hi2 <= hi_ext(mean1) - hi_ext(value1);
    end else begin
      x_lo2 <= LO_SUM_W'(value1[SEG_W-1:0]) - LO_SUM_W'(median1[SEG_W-1:0]);
      x_hi2 <= hi_ext(value1) - hi_ext(median1);
      y_lo2 <= LO_SUM_W'(value1[SEG_W-1:0]) - LO_SUM_W'(anchor1[SEG_W-1:0]);
      y_hi2 <= hi_ext(value1) - hi_ext(anchor1);
      z_lo2 <= LO_SUM_W'(value1[SEG_W-1:0]) - LO_SUM_W'(mean1[SEG_W-1:0]);
      z_hi2 <= hi_ext(value1) - hi_ext(mean1);
    end
    kd_lo2 <= csr.gate_cfg.k * dev1[HALF_W-1:0];
    kd_hi2 <= csr.gate_cfg.k * dev1[DIST_W-1:HALF_W];
  end

  // Stage 3: borrows into the high segments, K*d
  always_ff @(posedge clk) begin
    x_lo3 <= x_lo2[SEG_W-1:0];
    y_lo3 <= y_lo2[SEG_W-1:0];
    x_hi3 <= x_hi2 - WIDE_HI_W'(x_lo2[SEG_W]);
    y_hi3 <= y_hi2 - WIDE_HI_W'(y_lo2[SEG_W]);
    z_lo3 <= z_lo2[SEG_W-1:0];
    z_hi3 <= z_hi2 - WIDE_HI_W'(z_lo2[SEG_W]);
    kd3   <= {kd_hi2 + PART_W'(kd_lo2[PART_W-1:HALF_W]), kd_lo2[HALF_W-1:0]};
  end

  // Stage 4: wrap, threshold max(min(K*d >> 2, 2^32 - 1), floor)
  assign kd_scaled = (kd3[PROD_W-1:DIST_W+K_FRAC_W] != '0) ? DIST_MAX :
      kd3[DIST_W+K_FRAC_W-1:K_FRAC_W];
  assign kd_over_floor = kd_scaled > csr.gate_cfg.floor;

  always_ff @(posedge clk) begin
    x4   <= {wrap_hi(x_hi3), x_lo3};
    y4   <= {wrap_hi(y_hi3), y_lo3};
    z4   <= {wrap_hi(z_hi3), z_lo3};
    thr4 <= kd_over_floor ? kd_scaled : csr.gate_cfg.floor;
  end

  // Stage 4: mean shift g = min(floor(log2(c + 1)), 5)
  always_ff @(posedge clk) begin
    if (count_pipe[STAGE_BORROW] == COUNT_MAX) begin
      mean_shift4 <= MEAN_SHIFT_W'(5);
    end else if (count_pipe[STAGE_BORROW] >= COUNT_W'(15)) begin
      mean_shift4 <= MEAN_SHIFT_W'(4);
    end else if (count_pipe[STAGE_BORROW] >= COUNT_W'(7)) begin
      mean_shift4 <= MEAN_SHIFT_W'(3);
    end else if (count_pipe[STAGE_BORROW] >= COUNT_W'(3)) begin
      mean_shift4 <= MEAN_SHIFT_W'(2);
    end else if (count_pipe[STAGE_BORROW] >= COUNT_W'(1)) begin
      mean_shift4 <= MEAN_SHIFT_W'(1);
    end else begin
      mean_shift4 <= MEAN_SHIFT_W'(0);
    end
  end

  // Stage 5: magnitudes
  always_ff @(posedge clk) begin
    a5 <= abs_sat(x4);
    b5 <= abs_sat(y4);
    b_far5 <= beyond_dist(y4);
    r5 <= x4;
    thr5 <= thr4;
    mean_step5 <= z4 >>> mean_shift4;
  end

  // Stage 6: judge, median step s = min(a, max(d >> 3, 1)), warm-up m + (r >>> 2)
  assign dev_eighth = dev_pipe[STAGE_MAGNITUDE] >> MED_SHIFT;
  assign dev_floor  = (dev_eighth == '0) ? DIST_ONE : dev_eighth;
  assign quarter_r  = r5 >>> WARM_SHIFT;

  always_ff @(posedge clk) begin
    reject6 <= a5 > thr5;
    join6   <= !b_far5 && b5 <= csr.gate_cfg.run_tol;
    step6   <= (a5 < dev_floor) ? a5 : dev_floor;
    a_gt_d6 <= a5 > dev_pipe[STAGE_MAGNITUDE];
    a_lt_d6 <= a5 < dev_pipe[STAGE_MAGNITUDE];
    diff6   <= DIFF_W'(a5) - DIFF_W'(dev_pipe[STAGE_MAGNITUDE]);
    wm_lo6  <= LO_SUM_W'(median_pipe[STAGE_MAGNITUDE][SEG_W-1:0]) + LO_SUM_W'(quarter_r[SEG_W-1:0]);
    wm_hi6  <= hi_ext(median_pipe[STAGE_MAGNITUDE]) + hi_ext(quarter_r);
    r_neg6  <= r5[OFS_W-1];
  end

  // Stage 6: mean sum o + (wrap(e - o) >>> g)
  always_ff @(posedge clk) begin
    mean_lo6 <= LO_SUM_W'(mean_pipe[STAGE_MAGNITUDE][SEG_W-1:0]) + LO_SUM_W'(mean_step5[SEG_W-1:0]);
    mean_hi6 <= hi_ext(mean_pipe[STAGE_MAGNITUDE]) + hi_ext(mean_step5);
  end

  // Stages 7 and 8: mean carry and wrap
  always_ff @(posedge clk) begin
    mean_lo7 <= mean_lo6[SEG_W-1:0];
    mean_hi7 <= mean_hi6 + WIDE_HI_W'(mean_lo6[SEG_W]);
    mean8 <= {wrap_hi(mean_hi7), mean_lo7};
  end

  // Stage 7: median step low segment, deviation candidates, warm-up median carry
  assign dev_sixteenth = dev_pipe[STAGE_JUDGE] >> DEV_SHIFT;

  always_ff @(posedge clk) begin
    if (r_neg6) begin
      ms_lo7 <= LO_SUM_W'(median_pipe[STAGE_JUDGE][SEG_W-1:0]) - LO_SUM_W'(step6[SEG_W-1:0]);
      ms_hi7 <= hi_ext(median_pipe[STAGE_JUDGE]) - WIDE_HI_W'(step6[DIST_W-1:SEG_W]);
    end else begin
      ms_lo7 <= LO_SUM_W'(median_pipe[STAGE_JUDGE][SEG_W-1:0]) + LO_SUM_W'(step6[SEG_W-1:0]);
      ms_hi7 <= hi_ext(median_pipe[STAGE_JUDGE]) + WIDE_HI_W'(step6[DIST_W-1:SEG_W]);
    end
    dev_up7 <= (DIST_W + 1)'(dev_pipe[STAGE_JUDGE]) +
        (DIST_W + 1)'((dev_sixteenth == '0) ? DIST_ONE : dev_sixteenth);
    dev_down7 <= dev_pipe[STAGE_JUDGE] - dev_sixteenth;
    dev_warm7 <= DNEXT_W'(dev_pipe[STAGE_JUDGE]) + DNEXT_W'(diff6 >>> WARM_SHIFT);
    wm_lo7 <= wm_lo6[SEG_W-1:0];
    wm_hi7 <= wm_hi6 + WIDE_HI_W'(wm_lo6[SEG_W]);
    reject7 <= reject6;
    join7 <= join6;
    a_gt_d7 <= a_gt_d6;
    a_lt_d7 <= a_lt_d6;
    r_neg7 <= r_neg6;
  end

  // Stage 8: median step high segment, deviation held in [1, 2^32 - 1], warm-up median
  // wrap
  always_ff @(posedge clk) begin
    ms_lo8 <= ms_lo7[SEG_W-1:0];
    if (r_neg7) begin
      ms_hi8 <= ms_hi7 - WIDE_HI_W'(ms_lo7[SEG_W]);
    end else begin
      ms_hi8 <= ms_hi7 + WIDE_HI_W'(ms_lo7[SEG_W]);
    end
    if (a_gt_d7) begin
      dev_judge8 <= dev_up7[DIST_W] ? DIST_MAX : dev_up7[DIST_W-1:0];
    end else if (a_lt_d7) begin
      dev_judge8 <= dev_down7;
    end else begin
      dev_judge8 <= dev_pipe[STAGE_STEP_LOW];
    end
    if (dev_warm7 < DNEXT_W'(1)) begin
      dev_warm8 <= DIST_ONE;
    end else if (dev_warm7 > DNEXT_W'(DIST_MAX)) begin
      dev_warm8 <= DIST_MAX;
    end else begin
      dev_warm8 <= dev_warm7[DIST_W-1:0];
    end
    wm8 <= {wrap_hi(wm_hi7), wm_lo7};
    reject8 <= reject7;
    join8 <= join7;
  end

  // Stage 9: runs of rejected samples and the final record
  assign d_init_held = (csr.gate_cfg.d_init == '0) ? DIST_ONE : csr.gate_cfg.d_init;
  assign run_plus = (RUN_W + 1)'(run_pipe[STAGE_STEP_HIGH]) + 1'b1;
  assign run_hits_len = run_plus >= (RUN_W + 1)'(csr.gate_cfg.run_len);
  assign joins_run = reject8 && run_pipe[STAGE_STEP_HIGH] != '0 && join8;
  assign new_anchor = reject8 && (run_pipe[STAGE_STEP_HIGH] == '0 ||
      (!join8 && (run_pipe[STAGE_STEP_HIGH] < RUN_W'(2) || miss_pipe[STAGE_STEP_HIGH])));
  assign is_start8 = start_pipe[STAGE_STEP_HIGH];
  assign warm_accept8 = warmup_pipe[STAGE_STEP_HIGH] && !reject8;

  always_ff @(posedge clk) begin
    port9 <= port_pipe[STAGE_STEP_HIGH];
    anchor9 <= anchor_pipe[STAGE_STEP_HIGH];
    real_step9 <= 1'b0;
    warm9 <= (warm_pipe[STAGE_STEP_HIGH] == WARM_MAX) ? WARM_MAX : warm_pipe[STAGE_STEP_HIGH] + 1'b1;
    if (is_start8) begin
      median9 <= value_pipe[STAGE_STEP_HIGH];
      dev9 <= d_init_held;
      run9 <= '0;
      miss9 <= 1'b0;
      accept9 <= 1'b1;
      live9 <= 1'b1;
    end else if (warm_accept8) begin
      median9 <= wm8;
      dev9 <= dev_warm8;
      run9 <= '0;
      miss9 <= 1'b0;
      accept9 <= 1'b1;
      live9 <= 1'b1;
    end else begin
      median9 <= {wrap_hi(ms_hi8), ms_lo8};
      dev9 <= dev_judge8;
      accept9 <= !reject8;
      live9 <= !reject8 || joins_run;
      run9 <= run_pipe[STAGE_STEP_HIGH];
      miss9 <= miss_pipe[STAGE_STEP_HIGH];
      if (!reject8) begin
        run9  <= '0;
        miss9 <= 1'b0;
      end else if (joins_run && run_hits_len) begin
        median9 <= value_pipe[STAGE_STEP_HIGH];
        dev9 <= d_init_held;
        warm9 <= WARM_W'(1);
        run9 <= '0;
        miss9 <= 1'b0;
        real_step9 <= 1'b1;
      end else if (joins_run) begin
        run9  <= run_plus[RUN_W-1:0];
        miss9 <= 1'b0;
      end else if (new_anchor) begin
        anchor9 <= value_pipe[STAGE_STEP_HIGH];
        run9 <= RUN_W'(1);
        miss9 <= 1'b0;
      end else begin
        miss9 <= 1'b1;
      end
    end
  end

  // Stage 9: offset mean, set to e by a start or a real step, else moved by an accepted
  // sample
  assign mean_restart8 = is_start8 || (joins_run && run_hits_len);

  always_ff @(posedge clk) begin
    mean_write9 <= mean_restart8 || !reject8;
    if (mean_restart8) begin
      mean9  <= value_pipe[STAGE_STEP_HIGH];
      count9 <= '0;
    end else begin
      mean9 <= mean8;
      count9 <= (count_pipe[STAGE_STEP_HIGH] == COUNT_MAX) ? COUNT_MAX :
          count_pipe[STAGE_STEP_HIGH] + 1'b1;
    end
  end

  // Values carried along the pipeline
  always_ff @(posedge clk) begin
    port_pipe[STAGE_DIFF] <= port1;
    value_pipe[STAGE_DIFF] <= value1;
    median_pipe[STAGE_DIFF] <= median1;
    anchor_pipe[STAGE_DIFF] <= anchor1;
    dev_pipe[STAGE_DIFF] <= dev1;
    warm_pipe[STAGE_DIFF] <= warm1;
    run_pipe[STAGE_DIFF] <= run1;
    miss_pipe[STAGE_DIFF] <= miss1;
    start_pipe[STAGE_DIFF] <= warm1 == '0;
    warmup_pipe[STAGE_DIFF] <= warm1 != '0 && warm1 < csr.gate_cfg.warmup;
    count_pipe[STAGE_DIFF] <= count1;
    mean_pipe[STAGE_DIFF] <= mean1;
    for (int stage = STAGE_BORROW; stage <= STAGE_STEP_HIGH; stage++) begin
      port_pipe[stage] <= port_pipe[stage-1];
      value_pipe[stage] <= value_pipe[stage-1];
      median_pipe[stage] <= median_pipe[stage-1];
      anchor_pipe[stage] <= anchor_pipe[stage-1];
      dev_pipe[stage] <= dev_pipe[stage-1];
      warm_pipe[stage] <= warm_pipe[stage-1];
      run_pipe[stage] <= run_pipe[stage-1];
      miss_pipe[stage] <= miss_pipe[stage-1];
      start_pipe[stage] <= start_pipe[stage-1];
      warmup_pipe[stage] <= warmup_pipe[stage-1];
      count_pipe[stage] <= count_pipe[stage-1];
    end
    for (int stage = STAGE_BORROW; stage <= STAGE_MAGNITUDE; stage++) begin
      mean_pipe[stage] <= mean_pipe[stage-1];
    end
  end

  // Record write-back: ADJUST from stage 4, SAMPLE from stage 9
  always_ff @(posedge clk) begin
    if (adjust_valid[STAGE_WRAP]) begin
      median_rec[port_pipe[STAGE_WRAP]] <= x4;
      anchor_rec[port_pipe[STAGE_WRAP]] <= y4;
      mean_rec[port_pipe[STAGE_WRAP]]   <= z4;
    end else if (sample_valid[STAGE_RECORD]) begin
      median_rec[port9] <= median9;
      anchor_rec[port9] <= anchor9;
      dev_rec[port9] <= dev9;
      if (mean_write9) begin
        mean_rec[port9]  <= mean9;
        count_rec[port9] <= count9;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        warm_rec[port] <= '0;
        run_rec[port]  <= '0;
      end
      miss_rec <= '0;
    end else if (gate.req_valid && gate.req_op == GATE_RESTART) begin
      warm_rec[req_index] <= '0;
      run_rec[req_index]  <= '0;
      miss_rec[req_index] <= 1'b0;
    end else if (sample_valid[STAGE_RECORD]) begin
      warm_rec[port9] <= warm9;
      run_rec[port9]  <= run9;
      miss_rec[port9] <= miss9;
    end
  end

  // Response
  always_ff @(posedge clk) begin
    if (rst) begin
      gate.resp_valid <= 1'b0;
    end else begin
      gate.resp_valid <= (gate.req_valid && gate.req_op == GATE_RESTART) || sample_valid[STAGE_RECORD] || (adjust_valid[STAGE_WRAP] && adjust_last[STAGE_WRAP]);
    end
  end

  always_ff @(posedge clk) begin
    gate.resp_accept <= sample_valid[STAGE_RECORD] && accept9;
    gate.resp_live <= sample_valid[STAGE_RECORD] && live9;
    gate.resp_real_step <= sample_valid[STAGE_RECORD] && real_step9;
  end

  // Mean port for build-out and the seconds check
  always_ff @(posedge clk) begin
    gate.mean <= mean_rec[mean_index];
  end

endmodule
