// Loop filter handshake and output range checks
module dnd_loop_filter_chk
  import dnd_pkg::*;
#(
    parameter int UPDATE_LATENCY = 13,
    parameter int SWITCH_LATENCY = 13,
    parameter int LOAD_LATENCY   = 5
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   busy,
    input logic                   req_valid,
    input loop_op_e               req_op,
    input logic                   resp_valid,
    input logic     [ FREQ_W-1:0] resp_freq,
    input logic     [INTEG_W-1:0] resp_integ,
    input logic                   resp_clamp_hi,
    input logic                   resp_clamp_lo
);

  localparam logic [FREQ_W-1:0] FREQ_MAX = FREQ_NOM + FREQ_W'(CLAMP_MAX);
  localparam logic [FREQ_W-1:0] FREQ_MIN = FREQ_NOM - FREQ_W'(CLAMP_MAX);

  logic [INTEG_W-1:0] integ_at_request;

  // One request at a time
  a_one_request :
  assert property (@(posedge clk) disable iff (rst) req_valid |-> !busy);

  // Latency by operation, counted from the request cycle
  a_update_latency :
  assert property (@(posedge clk) disable iff (rst)
    req_valid && req_op == LOOP_UPDATE |-> ##UPDATE_LATENCY resp_valid);

  a_switch_latency :
  assert property (@(posedge clk) disable iff (rst)
    req_valid && req_op == LOOP_SWITCH |-> ##SWITCH_LATENCY resp_valid);

  a_load_latency :
  assert property (@(posedge clk) disable iff (rst)
    req_valid && req_op == LOOP_LOAD |-> ##LOAD_LATENCY resp_valid);

  // A switch leaves I as it is
  always_ff @(posedge clk) begin
    if (req_valid) begin
      integ_at_request <= resp_integ;
    end
  end

  a_switch_keeps_integ :
  assert property (@(posedge clk) disable iff (rst)
    req_valid && req_op == LOOP_SWITCH |-> ##SWITCH_LATENCY resp_integ == integ_at_request);

  a_no_early_response :
  assert property (@(posedge clk) disable iff (rst) req_valid |=> !resp_valid);

  a_response_pulse :
  assert property (@(posedge clk) disable iff (rst) resp_valid |=> !resp_valid);

  a_response_requested :
  assert property (@(posedge clk) disable iff (rst) resp_valid |-> $past(busy));

  // Word inside the pull-in range
  a_word_range :
  assert property (@(posedge clk) disable iff (rst)
    resp_valid |-> (resp_freq <= FREQ_MAX) && (resp_freq >= FREQ_MIN));

  a_clamp_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(resp_clamp_hi && resp_clamp_lo));

  // Cover points
  c_clamp_hi :
  cover property (@(posedge clk) disable iff (rst) resp_valid && resp_clamp_hi);

  c_clamp_lo :
  cover property (@(posedge clk) disable iff (rst) resp_valid && resp_clamp_lo);

  c_switch :
  cover property (@(posedge clk) disable iff (rst) req_valid && req_op == LOOP_SWITCH);

endmodule
