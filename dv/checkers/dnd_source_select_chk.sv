// Selection invariants of dnd_source_select
module dnd_source_select_chk
  import dnd_pkg::*;
#(
    // The bound unit's port count overrides the package's shipped count on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic                     clk,
    input logic                     rst,
    input port_state_e              state     [NUM_PORTS],
    input logic                     prop_valid,
    input logic        [PORT_W-1:0] prop_port,
    input logic                     commit,
    input logic                     deselect,
    input logic                     sel_valid,
    input logic        [PORT_W-1:0] sel_port
);

  logic [NUM_PORTS-1:0] selected;
  logic [NUM_PORTS-1:0] failed;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      selected[p] = state[p] == PORT_SELECTED;
      failed[p]   = state[p] == PORT_FAILED;
    end
  end

  one_selected :
  assert property (@(posedge clk) disable iff (rst) $countones(selected) <= 1);

  selection_reported :
  assert property (@(posedge clk) disable iff (rst)
      sel_valid == (selected != '0) && (!sel_valid || selected[sel_port]));

  proposal_is_standby :
  assert property (@(posedge clk) disable iff (rst)
      prop_valid |-> state[prop_port] == PORT_STANDBY);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // A port is selected only by a commit that names it
    enters_on_commit :
    assert property (@(posedge clk) disable iff (rst) !selected[p] ##1 selected[p] |-> $past(
        commit && prop_valid && prop_port == PORT_W'(p)
    ));

    // A selected port leaves only on a commit, a deselect, a failure or a disable
    leaves_on_cause :
    assert property (@(posedge clk) disable iff (rst) selected[p] ##1 !selected[p] |-> $past(
        commit || deselect
    ) || failed[p] || state[p] == PORT_DISABLED);

    leaves_to_standby :
    assert property (@(posedge clk) disable iff (rst)
        selected[p] ##1 !selected[p] |->
            state[p] inside {PORT_STANDBY, PORT_FAILED, PORT_DISABLED});

    failed_one_cycle :
    assert property (@(posedge clk) disable iff (rst)
        failed[p] |=> state[p] inside {PORT_HOLD_OFF, PORT_DISABLED});
  end

  // Cover points
  c_switchover :
  cover property (@(posedge clk) disable iff (rst) commit && sel_valid);

  c_selected_fails :
  cover property (@(posedge clk) disable iff (rst) (failed & $past(selected)) != '0);

  c_deselect :
  cover property (@(posedge clk) disable iff (rst) deselect);

endmodule
