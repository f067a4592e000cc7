// Outlier gate protocol and record invariants
module dnd_outlier_gate_chk #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    input logic req_valid,
    input dnd_pkg::gate_op_e req_op,
    input logic [dnd_pkg::PORT_W-1:0] req_port,
    input logic signed [dnd_pkg::OFS_W-1:0] req_value,
    input logic resp_valid,
    input logic resp_accept,
    input logic resp_live,
    input logic resp_real_step,
    input logic [3:0] run_rec[NUM_PORTS],
    input logic [7:0] warm_rec[NUM_PORTS],
    input logic [4:0] count_rec[NUM_PORTS],
    input logic signed [dnd_pkg::OFS_W-1:0] mean_rec[NUM_PORTS],
    input logic signed [dnd_pkg::OFS_W-1:0] median_rec[NUM_PORTS],
    input logic [dnd_pkg::DIST_W-1:0] dev_rec[NUM_PORTS],
    input dnd_pkg::gate_cfg_t gate_cfg,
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
  localparam longint DIST_MAX = 64'hFFFF_FFFF;
  localparam longint OFS_SPAN = 64'd16_000_000_000 << dnd_pkg::OFS_FRAC_W;
  localparam longint OFS_HALF = OFS_SPAN / 2;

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

  // Record updates. With one request outstanding, the record at a request is the one
  // before its sample and the record at the response the one after it. The warm-up rules
  // are checked only when the configuration stayed the same over the sample.
  logic sample_pending;
  logic [PORT_INDEX_W-1:0] sample_port;
  logic sample_warm;
  logic signed [dnd_pkg::OFS_W-1:0] value_before;
  logic signed [dnd_pkg::OFS_W-1:0] median_before;
  logic [dnd_pkg::DIST_W-1:0] dev_before;
  logic signed [dnd_pkg::OFS_W-1:0] mean_before;
  logic [4:0] count_before;
  dnd_pkg::gate_cfg_t cfg_before;
  logic warm_done;
  longint r_before;
  longint a_before;
  longint thr_before;
  longint median_move;
  longint step_before;
  longint dev_pull;
  longint dev_judged;
  longint count_next;

  function automatic longint wrap(longint x);
    longint res = x;
    if (res >= OFS_HALF) res -= OFS_SPAN;
    else if (res < -OFS_HALF) res += OFS_SPAN;
    return res;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      sample_pending <= 1'b0;
    end else if (req_valid) begin
      sample_pending <= req_op == GATE_SAMPLE;
    end else if (resp_valid) begin
      sample_pending <= 1'b0;
    end
    if (req_valid) begin
      sample_port <= req_port[PORT_INDEX_W-1:0];
      sample_warm <= warm_rec[req_port[PORT_INDEX_W-1:0]] != '0 &&
          warm_rec[req_port[PORT_INDEX_W-1:0]] < gate_cfg.warmup;
      value_before <= req_value;
      median_before <= median_rec[req_port[PORT_INDEX_W-1:0]];
      dev_before <= dev_rec[req_port[PORT_INDEX_W-1:0]];
      mean_before <= mean_rec[req_port[PORT_INDEX_W-1:0]];
      count_before <= count_rec[req_port[PORT_INDEX_W-1:0]];
      cfg_before <= gate_cfg;
    end
  end

  always_comb begin
    warm_done = resp_valid && sample_pending && sample_warm && gate_cfg == cfg_before;
    r_before = wrap(longint'(value_before) - longint'(median_before));
    a_before = (r_before < 0) ? -r_before : r_before;
    if (a_before > DIST_MAX) a_before = DIST_MAX;
    thr_before = (longint'(cfg_before.k) * longint'(dev_before)) >> 2;
    if (thr_before > DIST_MAX) thr_before = DIST_MAX;
    if (thr_before < longint'(cfg_before.floor)) thr_before = longint'(cfg_before.floor);
    median_move = wrap(longint'(median_rec[sample_port]) - longint'(median_before));

    // Judged move, median step s = min(a, max(d >> 3, 1)) and d by 1/16
    step_before = longint'(dev_before >> 3);
    if (step_before < 1) step_before = 1;
    if (step_before > a_before) step_before = a_before;
    if (r_before < 0) step_before = -step_before;
    dev_judged = longint'(dev_before);
    if (a_before > longint'(dev_before)) begin
      dev_judged += (dev_before >> 4 == '0) ? 1 : longint'(dev_before >> 4);
      if (dev_judged > DIST_MAX) dev_judged = DIST_MAX;
    end else if (a_before < longint'(dev_before)) begin
      dev_judged -= longint'(dev_before >> 4);
    end

    // Warm-up move, a quarter of the way
    dev_pull = longint'(dev_before) + ((a_before - longint'(dev_before)) >>> 2);
    if (dev_pull < 1) dev_pull = 1;
    if (dev_pull > DIST_MAX) dev_pull = DIST_MAX;
    count_next = (count_before == COUNT_MAX) ? longint'(COUNT_MAX) : longint'(count_before) + 1;
  end

  a_warmup_reject :
  assert property (@(posedge clk) disable iff (rst)
      warm_done && a_before > thr_before |-> !resp_accept);

  // A rejected warm-up sample that does not complete a real step leaves o and c alone
  a_warmup_reject_mean :
  assert property (@(posedge clk) disable iff (rst)
      warm_done && a_before > thr_before && !resp_real_step |->
      mean_rec[sample_port] == mean_before && count_rec[sample_port] == count_before);

  a_warmup_reject_step :
  assert property (@(posedge clk) disable iff (rst)
      warm_done && a_before > thr_before && !resp_real_step |->
      median_move == step_before && longint'(dev_rec[sample_port]) == dev_judged);

  a_warmup_accept :
  assert property (@(posedge clk) disable iff (rst)
      warm_done && a_before <= thr_before |->
      resp_accept && median_move == wrap(r_before >>> 2) &&
      longint'(dev_rec[sample_port]) == dev_pull &&
      longint'(count_rec[sample_port]) == count_next);

  // A real step re-centres the record on its sample, in warm-up as after it
  a_real_step_record :
  assert property (@(posedge clk) disable iff (rst)
      resp_valid && sample_pending && resp_real_step |->
      median_rec[sample_port] == value_before && mean_rec[sample_port] == value_before &&
      count_rec[sample_port] == '0 && warm_rec[sample_port] == 8'd1);

  // Cover points
  c_warmup_rejected :
  cover property (@(posedge clk) disable iff (rst)
      resp_valid && sample_pending && sample_warm && !resp_accept);

  c_warmup_real_step :
  cover property (@(posedge clk) disable iff (rst)
      resp_valid && sample_pending && sample_warm && resp_real_step);

  c_rejected :
  cover property (@(posedge clk) disable iff (rst) resp_valid && !resp_accept);

  c_real_step :
  cover property (@(posedge clk) disable iff (rst) resp_valid && resp_real_step);

  c_count_full :
  cover property (@(posedge clk) disable iff (rst) count_rec[0] == COUNT_MAX);

endmodule
