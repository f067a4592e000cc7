// Source selection: per-message bookkeeping from the servo, proposals and port states
// from the selector, babbling flags from and window clears to the ingress ports
interface dnd_sel_if #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
);
  import dnd_pkg::*;

  // Servo to selector
  logic                        upd_valid;
  logic        [   PORT_W-1:0] upd_port;
  logic                        upd_live;
  logic        [   QUAL_W-1:0] upd_quality;
  logic        [     ID_W-1:0] upd_identity;
  logic                        commit;
  logic                        deselect;

  // Selector to servo
  logic                        prop_valid;
  logic        [   PORT_W-1:0] prop_port;
  logic                        sel_valid;
  logic        [   PORT_W-1:0] sel_port;
  port_state_e                 state        [NUM_PORTS];
  logic        [   QUAL_W-1:0] quality      [NUM_PORTS];

  // Selector to ingress, ingress to selector
  logic        [NUM_PORTS-1:0] window_clear;
  logic        [NUM_PORTS-1:0] babbling;

  modport servo(
      output upd_valid, upd_port, upd_live, upd_quality, upd_identity, commit, deselect,
      input prop_valid, prop_port, sel_valid, sel_port, state, quality, window_clear
  );
  modport select(
      input upd_valid, upd_port, upd_live, upd_quality, upd_identity, commit, deselect, babbling,
      output prop_valid, prop_port, sel_valid, sel_port, state, quality, window_clear
  );
  modport ingress(input window_clear, output babbling);
  modport monitor(
      input upd_valid, upd_port, upd_live, upd_quality, upd_identity, commit, deselect,
      input prop_valid, prop_port, sel_valid, sel_port, state, quality, window_clear, babbling
  );
endinterface
