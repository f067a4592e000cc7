// Layout harness of dnd_egress_selector with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_egress_selector_pnr
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS = MAX_VCS
) (
    input logic clk,
    input logic rst,
    input logic [NUM_VCS-1:0] head_valid,
    input logic [NUM_VCS-1:0][FRAME_LEN_W-1:0] head_len,
    input logic [NUM_VCS-1:0] next_valid,
    input logic [NUM_VCS-1:0][FRAME_LEN_W-1:0] next_len,
    output logic grant_valid,
    output logic [ VC_W-1:0] grant_vc,
    output logic grant_drop,
    input logic link_ready,
    input logic link_done,
    input logic [ RATE_W-1:0] link_rate,
    input logic [    NUM_VCS-1:0] gate_gate,
    input logic gate_grant_en,
    input logic gate_fit_en,
    input logic gate_drop_en,
    input logic [   WINDOW_W-1:0] gate_window [NUM_VCS],
    input logic [      RUN_W-1:0] gate_longest [NUM_VCS],
    input logic [RUN_SHIFT_W-1:0] gate_run_shift,
    input logic [BYTE_TIME_W-1:0] cfg_byte_time [NUM_RATES],
    input logic [ OVERHEAD_W-1:0] cfg_overhead,
    input logic [ PRIORITY_W-1:0] cfg_vc_priority [  NUM_VCS],
    output logic [    NUM_VCS-1:0] cfg_granted,
    output logic cfg_drop,
    output logic cfg_overrun
);

  dnd_egress_gate_if #(
      .NUM_VCS(NUM_VCS)
  ) gate ();
  assign gate.gate = gate_gate;
  assign gate.grant_en = gate_grant_en;
  assign gate.fit_en = gate_fit_en;
  assign gate.drop_en = gate_drop_en;
  assign gate.window = gate_window;
  assign gate.longest = gate_longest;
  assign gate.run_shift = gate_run_shift;

  dnd_egress_sel_cfg_if #(
      .NUM_VCS(NUM_VCS)
  ) cfg ();
  assign cfg.byte_time = cfg_byte_time;
  assign cfg.overhead = cfg_overhead;
  assign cfg.vc_priority = cfg_vc_priority;
  assign cfg_granted = cfg.granted;
  assign cfg_drop = cfg.drop;
  assign cfg_overrun = cfg.overrun;

  dnd_egress_selector #(
      .NUM_VCS(NUM_VCS)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .head_valid(head_valid),
      .head_len(head_len),
      .next_valid(next_valid),
      .next_len(next_len),
      .grant_valid(grant_valid),
      .grant_vc(grant_vc),
      .grant_drop(grant_drop),
      .link_ready(link_ready),
      .link_done(link_done),
      .link_rate(link_rate),
      .gate(gate.selector),
      .cfg(cfg.selector)
  );

endmodule
