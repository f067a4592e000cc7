// Port engine to frame selector: the gates at the outputs and the windows of every VC
interface dnd_egress_gate_if #(
    parameter int NUM_VCS = dnd_egress_pkg::MAX_VCS
);
  import dnd_egress_pkg::*;

  logic [    NUM_VCS-1:0] gate;
  logic                   grant_en;
  logic                   fit_en;
  logic                   drop_en;
  logic [   WINDOW_W-1:0] window    [NUM_VCS];
  logic [      RUN_W-1:0] longest   [NUM_VCS];
  logic [RUN_SHIFT_W-1:0] run_shift;

  modport port(output gate, grant_en, fit_en, drop_en, window, longest, run_shift);
  modport selector(input gate, grant_en, fit_en, drop_en, window, longest, run_shift);
  modport monitor(input gate, grant_en, fit_en, drop_en, window, longest, run_shift);
endinterface
