// Layout harness of dnd_source_select with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_source_select_pnr
  import dnd_pkg::*;
#(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    input logic ticks_pps,
    input logic ticks_tick,
    input logic ticks_grid,
    input logic ticks_upd_tick,
    input logic sel_upd_valid,
    input logic [PORT_W-1:0] sel_upd_port,
    input logic sel_upd_live,
    input logic [QUAL_W-1:0] sel_upd_quality,
    input logic [ID_W-1:0] sel_upd_identity,
    input logic sel_commit,
    input logic sel_deselect,
    input logic [NUM_PORTS-1:0] sel_babbling,
    output logic sel_prop_valid,
    output logic [PORT_W-1:0] sel_prop_port,
    output logic sel_sel_valid,
    output logic [PORT_W-1:0] sel_sel_port,
    output port_state_e sel_state[NUM_PORTS],
    output logic [QUAL_W-1:0] sel_quality[NUM_PORTS],
    output logic [NUM_PORTS-1:0] sel_window_clear,
    input port_cfg_t csr_port_cfg[NUM_PORTS],
    input sel_cfg_t csr_sel_cfg,
    output logic [NUM_PORTS-1:0] csr_port_failed
);

  dnd_tick_if ticks ();
  assign ticks.pps = ticks_pps;
  assign ticks.tick = ticks_tick;
  assign ticks.grid = ticks_grid;
  assign ticks.upd_tick = ticks_upd_tick;

  dnd_sel_if #(.NUM_PORTS(NUM_PORTS)) sel ();
  assign sel.upd_valid = sel_upd_valid;
  assign sel.upd_port = sel_upd_port;
  assign sel.upd_live = sel_upd_live;
  assign sel.upd_quality = sel_upd_quality;
  assign sel.upd_identity = sel_upd_identity;
  assign sel.commit = sel_commit;
  assign sel.deselect = sel_deselect;
  assign sel.babbling = sel_babbling;
  assign sel_prop_valid = sel.prop_valid;
  assign sel_prop_port = sel.prop_port;
  assign sel_sel_valid = sel.sel_valid;
  assign sel_sel_port = sel.sel_port;
  assign sel_state = sel.state;
  assign sel_quality = sel.quality;
  assign sel_window_clear = sel.window_clear;

  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  assign csr.port_cfg = csr_port_cfg;
  assign csr.sel_cfg = csr_sel_cfg;
  assign csr_port_failed = csr.port_failed;

  dnd_source_select #(
      .NUM_PORTS(NUM_PORTS)
  ) u_unit (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks.user),
      .sel  (sel.select),
      .csr  (csr.select)
  );

endmodule
