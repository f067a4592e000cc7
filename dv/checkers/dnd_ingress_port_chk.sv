// Assertions for one ingress port
module dnd_ingress_port_chk
  import dnd_pkg::*;
#(
    parameter int PORT_ID = 0
) (
    input logic             clk,
    input logic             rst,
    input rx_events_t       events,
    input logic             babbling,
    input logic             out_valid,
    input logic             out_ready,
    input logic       [3:0] tokens_used
);

  localparam int DEPTH_MAX = 8;

  logic [RX_EVENTS-1:0] reasons;

  // Every outcome but resync, which rides along with accepted
  assign reasons = {
    events.framing,
    events.error_flag,
    events.bad_check,
    events.rate,
    events.duplicate,
    events.stale,
    events.far_ahead,
    1'b0,
    events.fifo_full,
    events.accepted
  };

  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) $onehot0(reasons))
  else $error("port %0d: more than one outcome in one cycle (%b)", PORT_ID, $sampled(events));

  a_resync_accepted :
  assert property (@(posedge clk) disable iff (rst) events.resync |-> events.accepted)
  else $error("port %0d: resync without accepted", PORT_ID);

  a_accept_is_enqueue :
  assert property (@(posedge clk) disable iff (rst) (out_valid && out_ready) |=> events.accepted)
  else $error("port %0d: enqueue without an accepted event", PORT_ID);

  a_accepted_was_enqueued :
  assert property (@(posedge clk) disable iff (rst) events.accepted |-> $past(
      out_valid && out_ready
  ))
  else $error("port %0d: accepted event without an enqueue", PORT_ID);

  a_full_is_refused :
  assert property (@(posedge clk) disable iff (rst) (out_valid && !out_ready) |=> events.fifo_full)
  else $error("port %0d: offer refused without a fifo_full event", PORT_ID);

  a_full_was_refused :
  assert property (@(posedge clk) disable iff (rst) events.fifo_full |-> $past(
      out_valid && !out_ready
  ))
  else $error("port %0d: fifo_full event without a refused offer", PORT_ID);

  a_babbling_rises_on_rate :
  assert property (@(posedge clk) disable iff (rst) $rose(babbling) |-> events.rate)
  else $error("port %0d: babbling rose without a rate drop", PORT_ID);

  a_bucket_bound :
  assert property (@(posedge clk) disable iff (rst) tokens_used <= 4'(DEPTH_MAX))
  else $error("port %0d: more tokens used than the largest depth", PORT_ID);

  // Cover points
  c_babbling :
  cover property (@(posedge clk) disable iff (rst) $rose(babbling));

  c_fifo_full_drop :
  cover property (@(posedge clk) disable iff (rst) events.fifo_full);

  c_stale_drop :
  cover property (@(posedge clk) disable iff (rst) events.stale);

  c_far_ahead_drop :
  cover property (@(posedge clk) disable iff (rst) events.far_ahead);

  c_duplicate_drop :
  cover property (@(posedge clk) disable iff (rst) events.duplicate);

  c_resync :
  cover property (@(posedge clk) disable iff (rst) events.resync);

endmodule
