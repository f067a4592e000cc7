// Offer and launch-lock invariants of dnd_regenerator
module dnd_regenerator_chk
  import dnd_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter logic [LEAD_W-1:0] LEAD_MAX = LEAD_W'(64),
    // Time bus latency D of the counter, which also bounds its grant delay
    parameter int BUS_LATENCY = 6
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic  [NUM_PORTS-1:0]                tx_valid,
    input logic  [NUM_PORTS-1:0][   CHAN_W-1:0] tx_channel,
    input logic  [NUM_PORTS-1:0][PAYLOAD_W-1:0] tx_payload,
    input logic  [NUM_PORTS-1:0][  CYCLE_W-1:0] tx_launch,
    input logic  [NUM_PORTS-1:0]                tx_commit,
    input logic  [NUM_PORTS-1:0]                tx_refuse,
    input logic                                 req,
    input logic                                 grant,
    input logic                                 bus_valid,
    input time_t                                bus_now,
    input logic  [  CYCLE_W-1:0]                bus_cycle,
    input logic  [  CYCLE_W-1:0]                launch,
    input logic  [   LEAD_W-1:0]                lead
);

  // Seconds bits in a time message
  localparam int SEC_LOW_W = 4;

  // Longest lock: the counter's grant delay, the lead and the build of a late snapshot
  localparam int HELD_W = LEAD_W + 2;

  logic               granted_q;
  logic               reached_q;
  logic               launch_due;
  logic [CYCLE_W-1:0] to_launch;
  logic [ HELD_W-1:0] held_q;

  // The launch cycle is reached or passed when L - bus.cycle, modulo 2^16, is zero or has
  // its sign bit set
  assign to_launch  = launch - bus_cycle;
  assign launch_due = (to_launch == '0) || to_launch[CYCLE_W-1];

  // Lock phase as seen at the ports, and the cycles with req high before this one
  always_ff @(posedge clk) begin
    if (rst || !req) begin
      granted_q <= 1'b0;
      reached_q <= 1'b0;
      held_q    <= '0;
    end else begin
      if (grant) granted_q <= 1'b1;
      if (granted_q && launch_due) reached_q <= 1'b1;
      if (held_q != '1) held_q <= held_q + HELD_W'(1);
    end
  end

  no_offer_in_reset :
  assert property (@(posedge clk) rst |-> tx_valid == '0);

  lock_until_launch :
  assert property (@(posedge clk) disable iff (rst) req ##1 !req |-> $past(
      reached_q || (granted_q && launch_due)
  ));

  // The lock never outlives its lead: req is high for at most lead + D + 8 cycles
  lock_bounded :
  assert property (@(posedge clk) disable iff (rst)
      req |-> held_q < HELD_W'(lead) + HELD_W'(BUS_LATENCY) + HELD_W'(8));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    offer_under_lock :
    assert property (@(posedge clk) disable iff (rst) tx_valid[p] |-> req && grant);

    offer_before_launch :
    assert property (@(posedge clk) disable iff (rst)
        tx_valid[p] |-> (CYCLE_W'(tx_launch[p] - bus_cycle) inside {[CYCLE_W'(1) : CYCLE_W'(LEAD_MAX)]}));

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

    // Committed payload against the bus at its launch cycle
    logic                         pending;
    logic         [PAYLOAD_W-1:0] pending_payload;
    logic         [  CYCLE_W-1:0] pending_launch;
    logic                         at_launch;
    time_msg_t                    time_msg;
    seconds_msg_t                 seconds_msg;

    assign at_launch = pending && (bus_cycle == pending_launch);
    assign time_msg = pending_payload;
    assign seconds_msg = pending_payload;

    always_ff @(posedge clk) begin
      if (rst) begin
        pending <= 1'b0;
      end else if (tx_valid[p] && tx_commit[p]) begin
        pending <= 1'b1;
      end else if (at_launch) begin
        pending <= 1'b0;
      end
      if (tx_valid[p] && tx_commit[p]) begin
        pending_payload <= tx_payload[p];
        pending_launch  <= tx_launch[p];
      end
    end

    launch_time :
    assert property (@(posedge clk) disable iff (rst) at_launch |-> bus_valid && (
        (time_msg.msg_type == MSG_TIME && time_msg.ns == bus_now.ns &&
         time_msg.sec_low == bus_now.sec[SEC_LOW_W-1:0]) ||
        (seconds_msg.msg_type == MSG_SECONDS && seconds_msg.sec == bus_now.sec)));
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
