// Assertions on the tick generator's outputs
module dnd_tick_gen_chk
  import dnd_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic bus_valid,
    input logic bus_step_valid,
    input logic seeding,
    input logic boundary,
    input logic held_wrap,
    input logic pps,
    input logic tick,
    input logic grid,
    input logic upd_tick
);

  // Bus cycles after a step in which no event may be sent
  localparam int RESEED_CYCLES = 34;
  localparam int OUT_LATENCY = 2;

  // disable iff sees rst after the clock edge, so the release cycle is masked as well
  logic past_rst;
  always_ff @(posedge clk) begin
    past_rst <= rst;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !pps && !tick && !grid && !upd_tick);
  a_quiet_before_bus :
  assert property (@(posedge clk) disable iff (rst || past_rst) !bus_valid |-> !pps && !tick && !grid);
  a_grid_single :
  assert property (@(posedge clk) disable iff (rst || past_rst) grid |=> !grid);
  a_no_event_in_reseed :
  assert property (@(posedge clk) disable iff (rst || past_rst)
    bus_step_valid |-> ##OUT_LATENCY (!tick && !grid) [* RESEED_CYCLES]);
  a_no_pps_in_reseed :
  assert property (@(posedge clk) disable iff (rst || past_rst)
    bus_step_valid |-> ##OUT_LATENCY (!$rose(
      pps
  )) [* RESEED_CYCLES]);

  // The re-seed keeps the period and rate it read at the step, which holds because only
  // a boundary that the step skips can pass before the re-seed loads
  a_no_boundary_in_reseed :
  assert property (@(posedge clk) disable iff (rst || past_rst) seeding |-> !boundary);

  // Cover points
  c_pps :
  cover property (@(posedge clk) disable iff (rst) pps);

  c_update_tick :
  cover property (@(posedge clk) disable iff (rst) upd_tick);

  c_skipped_boundary_in_reseed :
  cover property (@(posedge clk) disable iff (rst) seeding && held_wrap);

  c_step_seen :
  cover property (@(posedge clk) disable iff (rst) bus_step_valid);

endmodule
