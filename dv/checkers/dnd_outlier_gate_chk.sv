// Outlier gate protocol and record invariants
module dnd_outlier_gate_chk #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    input logic req_valid,
    input dnd_pkg::gate_op_e req_op,
    input logic resp_valid,
    input logic resp_accept,
    input logic resp_live,
    input logic resp_real_step,
    input logic [3:0] run_rec[NUM_PORTS],
    input logic [7:0] warm_rec[NUM_PORTS],
    input logic [4:0] count_rec[NUM_PORTS],
    input logic signed [dnd_pkg::OFS_W-1:0] mean_rec[NUM_PORTS],
    input logic [dnd_pkg::PORT_W-1:0] mean_port,
    input logic signed [dnd_pkg::OFS_W-1:0] mean
);
  import dnd_pkg::GATE_SAMPLE;
  import dnd_pkg::GATE_RESTART;
  import dnd_pkg::GATE_ADJUST;

  localparam int SAMPLE_LATENCY = 11;
  localparam int ADJUST_LATENCY = NUM_PORTS + 6;
  localparam logic [3:0] RUN_MAX = 4'd14;
  localparam logic [4:0] COUNT_MAX = 5'd31;
  localparam int PORT_INDEX_W = $clog2(NUM_PORTS);

  logic outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= 1'b0;
    end else if (req_valid) begin
      outstanding <= 1'b1;
    end else if (resp_valid) begin
      outstanding <= 1'b0;
    end
  end

  a_op_known :
  assert property (@(posedge clk) disable iff (rst) req_valid |-> req_op inside {GATE_SAMPLE, GATE_RESTART, GATE_ADJUST});

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (rst) req_valid |-> !outstanding);

  a_restart_latency :
  assert property (@(posedge clk) disable iff (rst)
      req_valid && req_op == GATE_RESTART |=> resp_valid && !resp_accept && !resp_live);

  a_sample_latency :
  assert property (@(posedge clk) disable iff (rst)
      req_valid && req_op == GATE_SAMPLE |-> ##SAMPLE_LATENCY resp_valid);

  a_adjust_latency :
  assert property (@(posedge clk) disable iff (rst)
      req_valid && req_op == GATE_ADJUST |-> ##ADJUST_LATENCY resp_valid);

  a_accept_is_live :
  assert property (@(posedge clk) disable iff (rst) resp_accept |-> resp_live);

  a_real_step_rejected :
  assert property (@(posedge clk) disable iff (rst) resp_real_step |-> resp_live && !resp_accept);

  // The mean port shows the record named in the previous cycle
  logic signed [dnd_pkg::OFS_W-1:0] mean_named;
  assign mean_named = mean_rec[mean_port[PORT_INDEX_W-1:0]];

  a_mean_port :
  assert property (@(posedge clk) disable iff (rst) mean === $past(mean_named));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [4:0] count_last;

    always_ff @(posedge clk) count_last <= count_rec[port];

    a_run_bounded :
    assert property (@(posedge clk) disable iff (rst) run_rec[port] <= RUN_MAX);

    // A mean count only counts up by one and saturates. It returns to 0 only with a
    // start or a real step, which both leave the warm-up count at 1.
    a_count_step :
    assert property (@(posedge clk) disable iff (rst)
        count_rec[port] != count_last |->
        6'(count_rec[port]) == 6'(count_last) + 6'd1 ||
        (count_rec[port] == '0 && warm_rec[port] == 8'd1));
  end

  // Cover points
  c_rejected :
  cover property (@(posedge clk) disable iff (rst) resp_valid && !resp_accept);

  c_real_step :
  cover property (@(posedge clk) disable iff (rst) resp_valid && resp_real_step);

  c_count_full :
  cover property (@(posedge clk) disable iff (rst) count_rec[0] == COUNT_MAX);

endmodule
