// Offer and launch-lock invariants of dnd_regenerator
module dnd_regenerator_chk
  import dnd_pkg::*;
(
    input logic                                clk,
    input logic                                rst,
    input logic [NUM_PORTS-1:0]                tx_valid,
    input logic [NUM_PORTS-1:0][   CHAN_W-1:0] tx_channel,
    input logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] tx_payload,
    input logic [NUM_PORTS-1:0][  CYCLE_W-1:0] tx_launch,
    input logic [NUM_PORTS-1:0]                tx_commit,
    input logic [NUM_PORTS-1:0]                tx_refuse,
    input logic                                req,
    input logic                                grant,
    input logic [  CYCLE_W-1:0]                bus_cycle,
    input logic [  CYCLE_W-1:0]                launch
);

  localparam logic [CYCLE_W-1:0] LEAD_MAX = CYCLE_W'(64);

  logic granted_q;
  logic reached_q;

  // Lock phase as seen at the ports
  always_ff @(posedge clk) begin
    if (rst || !req) begin
      granted_q <= 1'b0;
      reached_q <= 1'b0;
    end else begin
      if (grant) granted_q <= 1'b1;
      if (granted_q && bus_cycle == launch) reached_q <= 1'b1;
    end
  end

  lock_until_launch :
  assert property (@(posedge clk) disable iff (rst) req ##1 !req |-> $past(
      reached_q || (granted_q && bus_cycle == launch)
  ));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    offer_under_lock :
    assert property (@(posedge clk) disable iff (rst) tx_valid[p] |-> req && grant);

    offer_before_launch :
    assert property (@(posedge clk) disable iff (rst)
        tx_valid[p] |-> (CYCLE_W'(tx_launch[p] - bus_cycle) inside {[CYCLE_W'(1) : LEAD_MAX]}));

    offer_held :
    assert property (@(posedge clk) disable iff (rst)
        tx_valid[p] && !tx_commit[p] && !tx_refuse[p] && (bus_cycle != CYCLE_W'(tx_launch[p] - 1))
        |=> tx_valid[p] && $stable(
        tx_payload[p]
    ) && $stable(
        tx_channel[p]
    ) && $stable(
        tx_launch[p]
    ));

    offer_closed :
    assert property (@(posedge clk) disable iff (rst)
        tx_valid[p] && (tx_commit[p] || tx_refuse[p] || (bus_cycle == CYCLE_W'(tx_launch[p] - 1)))
        |=> !tx_valid[p]);
  end

  // Cover points
  logic [NUM_PORTS-1:0] silent;
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      silent[p] = tx_valid[p] && !tx_commit[p] && !tx_refuse[p] &&
          bus_cycle == CYCLE_W'(tx_launch[p] - 1);
    end
  end

  c_all_ports_offer :
  cover property (@(posedge clk) disable iff (rst) &tx_valid);

  c_commit :
  cover property (@(posedge clk) disable iff (rst) tx_commit != '0);

  c_refuse :
  cover property (@(posedge clk) disable iff (rst) tx_refuse != '0);

  c_silence :
  cover property (@(posedge clk) disable iff (rst) silent != '0);

endmodule
