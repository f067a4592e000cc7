// Holdover memory: samples and mode changes from the servo, the estimate back
interface dnd_hold_if;
  import dnd_pkg::*;

  logic                          record;
  logic                          sample_valid;
  logic signed [    INTEG_W-1:0] sample;
  logic                          freeze;
  logic                          clear;
  logic                          clamp_hi;
  logic                          clamp_lo;

  logic                          est_valid;
  logic signed [    INTEG_W-1:0] est;
  logic        [HOLD_FILL_W-1:0] fill;

  modport servo(
      output record, sample_valid, sample, freeze, clear, clamp_hi, clamp_lo,
      input est_valid, est, fill
  );
  modport holdover(
      input record, sample_valid, sample, freeze, clear, clamp_hi, clamp_lo,
      output est_valid, est, fill
  );
endinterface
