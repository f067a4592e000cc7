// Servo thresholds and own quality. We compare |u| of each sample with the lock and unlock
// thresholds and count the run of qualifying updates, so the sequencer knows when an update
// reaches the lock or unlock count, and we compare |x| of a step candidate with the step
// threshold. We also derive the quality of our own broadcasts from the mode, the last
// quality of the source and the holdover ring fill.
module dnd_servo_lock #(
    parameter int LOCK_RUN_W  = 16,
    parameter int HOLD_FILL_W = dnd_pkg::HOLD_FILL_W
) (
    input logic clk,
    input logic rst,
    input dnd_pkg::loop_mode_e mode,
    input logic signed [dnd_pkg::U_W-1:0] u,
    input logic [dnd_pkg::DIST_W-1:0] lock_thr,
    input logic [dnd_pkg::DIST_W-1:0] unlock_thr,
    input logic [LOCK_RUN_W-1:0] lock_count,
    input logic [LOCK_RUN_W-1:0] unlock_count,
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

  logic [LOCK_RUN_W-1:0] lock_run;
  loop_mode_e mode_last;
  logic [QUAL_W-1:0] last_quality;
  logic [DIST_W-1:0] u_mag;
  logic u_far;
  logic below_lock;
  logic above_unlock;
  logic [ABS_LO_W-1:0] abs_lo;
  logic [MAG_W-1:OFS_FRAC_W] magnitude;

  function automatic logic [QUAL_W-1:0] quality_plus(input logic [QUAL_W-1:0] base,
                                                     input logic [QUAL_W-1:0] offset);
    logic [QUAL_SUM_W-1:0] sum;
    sum = QUAL_SUM_W'(base) + QUAL_SUM_W'(offset);
    return (sum > QUAL_SUM_W'(QUAL_CAP)) ? QUAL_CAP : sum[QUAL_W-1:0];
  endfunction

  // |u| for the lock counter, exact beyond 32 bits
  assign u_mag = abs_sat(OFS_W'(u));
  assign u_far = beyond_dist(OFS_W'(u));

  always_ff @(posedge clk) begin
    if (sample_en) begin
      below_lock   <= u_mag < lock_thr;
      above_unlock <= u_far || u_mag > unlock_thr;
    end
  end

  assign lock_reached   = below_lock && lock_run + 1'b1 >= lock_count;
  assign unlock_reached = above_unlock && lock_run + 1'b1 >= unlock_count;

  // Run of qualifying updates, cleared on a mode change and when the count is reached. A
  // commit that keeps the mode keeps the run.
  always_ff @(posedge clk) begin
    if (rst) begin
      mode_last <= MODE_FREE_RUN;
    end else begin
      mode_last <= mode;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      lock_run <= '0;
    end else if (mode != mode_last) begin
      lock_run <= '0;
    end else if (count_en && mode == MODE_ACQUIRE) begin
      lock_run <= (below_lock && !lock_reached) ? lock_run + 1'b1 : '0;
    end else if (count_en && mode == MODE_TRACK) begin
      lock_run <= (above_unlock && !unlock_reached) ? lock_run + 1'b1 : '0;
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
