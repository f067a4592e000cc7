// Servo thresholds and own quality. In ACQUIRE we collect the accepted samples of the source
// in blocks of max(lock_count, 1) and raise lock_reached when a full block's mean of u is
// within lock_thr / 16 and the block before it passed too. In TRACK we count the run of
// samples above unlock_thr. We also compare |x| of a step candidate with the step threshold
// and derive the quality of our own broadcasts from the mode and the holdover ring fill.
module dnd_servo_lock #(
    parameter int COUNT_W     = dnd_pkg::LOCK_COUNT_W,
    parameter int HOLD_FILL_W = dnd_pkg::HOLD_FILL_W
) (
    input logic clk,
    input logic rst,
    input dnd_pkg::loop_mode_e mode,
    input logic signed [dnd_pkg::U_W-1:0] u,
    input logic [dnd_pkg::DIST_W-1:0] lock_thr,
    input logic [dnd_pkg::DIST_W-1:0] unlock_thr,
    input logic [COUNT_W-1:0] lock_count,
    input logic [COUNT_W-1:0] unlock_count,
    input logic sample_en,
    input logic count_en,
    input logic quality_en,
    input logic [dnd_pkg::QUAL_W-1:0] quality,
    input logic [HOLD_FILL_W-1:0] hold_fill,
    input logic signed [dnd_pkg::OFS_W-1:0] abs_in,
    input logic abs_lo_en,
    input logic abs_hi_en,
    input logic [dnd_pkg::DIST_W-1:0] step_thr,
    output logic step_exceeds,
    output logic lock_reached,
    output logic unlock_reached,
    output logic [dnd_pkg::QUAL_W-1:0] own_quality
);

  import dnd_pkg::*;
  import dnd_offset_pkg::*;

  localparam int QUAL_SUM_W = QUAL_W + 1;
  localparam int ABS_LO_W = SEG_W + 1;
  localparam int MAG_W = OFS_W;
  localparam logic [QUAL_W-1:0] QUAL_CAP = 4'd14;
  localparam logic [HOLD_FILL_W-1:0] RING_FULL = 6'd32;
  localparam logic [HOLD_FILL_W-1:0] RING_MIN = 6'd2;

  // Block sum and limit. A joining u is below 2^32, so n·lock_thr fits in LIMIT_W bits and
  // the signed sum in one bit more. Both run as a 32-bit low and a high segment.
  localparam int LIMIT_W = DIST_W + COUNT_W;
  localparam int SUM_W = LIMIT_W + 1;
  localparam int LOW_W = DIST_W;
  localparam int SUM_HI_W = SUM_W - LOW_W;
  localparam int HALF_W = DIST_W / 2;
  localparam int SCALE_W = 4;
  localparam int SCALED_HI_W = SUM_HI_W + SCALE_W;

  // Block, pass flag and unlock run
  logic [COUNT_W-1:0] block_count;
  logic signed [SUM_W-1:0] block_sum;
  logic block_passed;
  logic [COUNT_W-1:0] unlock_run;
  loop_mode_e mode_last;

  // Decision pipeline
  logic [COUNT_W-1:0] block_size;
  logic [COUNT_W-1:0] size_q;
  logic [DIST_W-1:0] thr_q;
  logic [DIST_W-1:0] u_mag;
  logic u_far;
  logic below_lock;
  logic above_unlock;
  logic block_full;
  logic u_negative;
  logic [LOW_W:0] sum_lo;
  logic [LOW_W-1:0] next_lo;
  logic [SUM_HI_W-1:0] next_hi;
  logic [DIST_W-1:0] part_lo;
  logic [DIST_W-1:0] part_hi;
  logic [LIMIT_W-1:0] limit;
  logic [LOW_W:0] mag_lo;
  logic [SUM_HI_W-1:0] mag_hi;
  logic scaled_lo_within;
  logic block_pass;

  logic [QUAL_W-1:0] last_quality;
  logic [ABS_LO_W-1:0] abs_lo;
  logic [MAG_W-1:OFS_FRAC_W] magnitude;

  function automatic logic [QUAL_W-1:0] quality_plus(input logic [QUAL_W-1:0] base,
                                                     input logic [QUAL_W-1:0] offset);
    logic [QUAL_SUM_W-1:0] sum;
    sum = QUAL_SUM_W'(base) + QUAL_SUM_W'(offset);
    return (sum > QUAL_SUM_W'(QUAL_CAP)) ? QUAL_CAP : sum[QUAL_W-1:0];
  endfunction

  assign u_mag = abs_sat(OFS_W'(u));
  assign u_far = beyond_dist(OFS_W'(u));
  assign block_size = (lock_count == '0) ? COUNT_W'(1) : lock_count;

  // u, the block and the registers hold from the gate request until count_en, at least 13
  // cycles later, so only the first stage takes an enable and the four after it run free.
  always_ff @(posedge clk) begin
    if (sample_en) begin
      below_lock   <= u_mag < lock_thr;
      above_unlock <= u_far || u_mag > unlock_thr;
      block_full   <= block_count + 1'b1 >= block_size;
      u_negative   <= u[U_W-1];
      sum_lo       <= {1'b0, block_sum[LOW_W-1:0]} + {1'b0, u[LOW_W-1:0]};
      size_q       <= block_size;
      thr_q        <= lock_thr;
    end
  end

  // S + u, and n·lock_thr in two 16x16 products
  always_ff @(posedge clk) begin
    next_lo <= sum_lo[LOW_W-1:0];
    next_hi <= block_sum[SUM_W-1:LOW_W] + {SUM_HI_W{u_negative}} + SUM_HI_W'(sum_lo[LOW_W]);
    part_lo <= size_q * thr_q[HALF_W-1:0];
    part_hi <= size_q * thr_q[DIST_W-1:HALF_W];
  end

  // |S + u| low segment and n·lock_thr
  always_ff @(posedge clk) begin
    mag_lo <= next_hi[SUM_HI_W-1] ? {1'b0, ~next_lo} + 1'b1 : {1'b0, next_lo};
    limit[HALF_W-1:0] <= part_lo[HALF_W-1:0];
    limit[LIMIT_W-1:HALF_W] <= part_hi + DIST_W'(part_lo[DIST_W-1:HALF_W]);
  end

  // |S + u| high segment, and the low 32 bits of 16·|S + u| against the limit
  always_ff @(posedge clk) begin
    mag_hi <= next_hi[SUM_HI_W-1] ? ~next_hi + SUM_HI_W'(mag_lo[LOW_W]) : next_hi;
    scaled_lo_within <= {mag_lo[LOW_W-SCALE_W-1:0], SCALE_W'(0)} <= limit[LOW_W-1:0];
  end

  // 16·|S + u| <= n·lock_thr
  always_ff @(posedge clk) begin
    block_pass <= {mag_hi, mag_lo[LOW_W-1:LOW_W-SCALE_W]} < SCALED_HI_W'(limit[LIMIT_W-1:LOW_W]) ||
        ({mag_hi, mag_lo[LOW_W-1:LOW_W-SCALE_W]} == SCALED_HI_W'(limit[LIMIT_W-1:LOW_W]) &&
         scaled_lo_within);
  end

  assign lock_reached   = below_lock && block_full && block_pass && block_passed;
  assign unlock_reached = above_unlock && unlock_run + 1'b1 >= unlock_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      mode_last <= MODE_FREE_RUN;
    end else begin
      mode_last <= mode;
    end
  end

  // A mode change clears the block, the flag and the run. A commit that keeps the mode keeps
  // them.
  always_ff @(posedge clk) begin
    if (rst) begin
      block_count <= '0;
      block_sum <= '0;
      block_passed <= 1'b0;
      unlock_run <= '0;
    end else if (mode != mode_last) begin
      block_count <= '0;
      block_sum <= '0;
      block_passed <= 1'b0;
      unlock_run <= '0;
    end else if (count_en && mode == MODE_ACQUIRE) begin
      if (!below_lock) begin
        block_count <= '0;
        block_sum <= '0;
        block_passed <= 1'b0;
      end else if (block_full) begin
        block_count <= '0;
        block_sum <= '0;
        block_passed <= block_pass;
      end else begin
        block_count <= block_count + 1'b1;
        block_sum   <= {next_hi, next_lo};
      end
    end else if (count_en && mode == MODE_TRACK) begin
      unlock_run <= (above_unlock && !unlock_reached) ? unlock_run + 1'b1 : '0;
    end
  end

  // |x| of a step candidate in two segments, compared in whole ns with the step threshold
  always_ff @(posedge clk) begin
    if (abs_lo_en) begin
      abs_lo <= abs_in[OFS_W-1] ? {1'b0, ~abs_in[SEG_W-1:0]} + 1'b1 : ABS_LO_W'(abs_in[SEG_W-1:0]);
    end
    if (abs_hi_en) begin
      magnitude[SEG_W-1:OFS_FRAC_W] <= abs_lo[SEG_W-1:OFS_FRAC_W];
      magnitude[MAG_W-1:SEG_W] <= abs_in[OFS_W-1] ?
          ~abs_in[OFS_W-1:SEG_W] + HI_W'(abs_lo[SEG_W]) : abs_in[OFS_W-1:SEG_W];
    end
  end

  assign step_exceeds = magnitude[MAG_W-1:DIST_W+OFS_FRAC_W] != '0 ||
      magnitude[DIST_W+OFS_FRAC_W-1:OFS_FRAC_W] > step_thr;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_quality <= QUAL_UNUSABLE;
    end else if (quality_en) begin
      last_quality <= quality;
    end
  end

  // Own quality
  always_ff @(posedge clk) begin
    if (rst) begin
      own_quality <= QUAL_UNUSABLE;
    end else begin
      unique case (mode)
        MODE_FREE_RUN: own_quality <= QUAL_UNUSABLE;
        MODE_ACQUIRE: own_quality <= quality_plus(last_quality, QUAL_W'(3));
        MODE_TRACK: own_quality <= quality_plus(last_quality, QUAL_W'(1));
        default: begin
          if (hold_fill >= RING_FULL) begin
            own_quality <= quality_plus(last_quality, QUAL_W'(2));
          end else if (hold_fill >= RING_MIN) begin
            own_quality <= quality_plus(last_quality, QUAL_W'(4));
          end else begin
            own_quality <= QUAL_CAP;
          end
        end
      endcase
    end
  end

endmodule
