// Servo beside the real source selector, for commits that race with port state changes
module tb_servo_select #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
);
  import dnd_pkg::*;

  localparam longint SEC_RAW = 64'd65_536_000_000_000;
  localparam longint SPAN_RAW = 16 * SEC_RAW;
  localparam longint HALF_RAW = 8 * SEC_RAW;
  localparam longint NS_RAW = 65_536;
  localparam int UPDATE_LATENCY = 13;
  localparam int SWITCH_LATENCY = 11;
  localparam int LOAD_LATENCY = 5;
  localparam int BUS_DELAY = 6;
  localparam int WATCHDOG = 200_000;
  localparam longint BASE_SEC = 64'd1_700_000_000;
  localparam longint MSG_NS = 976_562;
  localparam int QUALIFY = 3;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  dnd_time_bus_if bus ();
  dnd_tick_if ticks ();
  dnd_queue_if queue ();
  dnd_counter_ctl_if ctl ();
  dnd_pd_if pd ();
  dnd_gate_if gate ();
  dnd_loop_if loop ();
  dnd_hold_if hold ();
  dnd_sel_if #(.NUM_PORTS(NUM_PORTS)) sel ();
  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();

  dnd_servo #(
      .NUM_PORTS(NUM_PORTS)
  ) u_servo (
      .clk  (clk),
      .rst  (rst),
      .bus  (bus.user),
      .ticks(ticks.user),
      .queue(queue.dst),
      .ctl  (ctl.servo),
      .pd   (pd.servo),
      .gate (gate.servo),
      .loop (loop.servo),
      .hold (hold.servo),
      .sel  (sel.servo),
      .csr  (csr.servo)
  );

  dnd_phase_detector u_phase_detector (
      .clk(clk),
      .rst(rst),
      .pd (pd.detector)
  );

  dnd_outlier_gate #(
      .NUM_PORTS(NUM_PORTS)
  ) u_outlier_gate (
      .clk (clk),
      .rst (rst),
      .gate(gate.gate),
      .csr (csr.gate)
  );

  dnd_source_select #(
      .NUM_PORTS(NUM_PORTS)
  ) u_source_select (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks.user),
      .sel  (sel.select),
      .csr  (csr.select)
  );

  // Checks
  int checks = 0;
  int failures = 0;
  int cycles = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("check failed at cycle %0d: %s", cycles, what);
    end
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  function automatic longint floor_div(input longint a, input longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint floor_mod(input longint a, input longint b);
    return a - floor_div(a, b) * b;
  endfunction

  // Counter responder
  longint step_total = 0;
  int steps_taken = 0;
  step_t last_step;
  int announce_count = -1;

  always_ff @(posedge clk) begin
    if (rst) begin
      bus.epoch <= '0;
      bus.step_valid <= 1'b0;
      ctl.freq_ready <= 1'b0;
      ctl.step_ready <= 1'b0;
      announce_count <= -1;
    end else begin
      bus.step_valid <= 1'b0;
      ctl.freq_ready <= 1'b1;
      ctl.step_ready <= 1'b1;
      if (ctl.step_valid && ctl.step_ready) begin
        steps_taken <= steps_taken + 1;
        last_step <= ctl.step;
        step_total <= step_total + longint'(ctl.step.sec) * SEC_RAW +
            longint'(ctl.step.ns) * NS_RAW + longint'(ctl.step.frac[39:24]);
        announce_count <= BUS_DELAY;
        ctl.step_ready <= 1'b0;
      end
      if (announce_count > 0) begin
        announce_count <= announce_count - 1;
      end else if (announce_count == 0) begin
        announce_count <= -1;
        bus.step_valid <= 1'b1;
        bus.step <= last_step;
        bus.epoch <= bus.epoch + 1'b1;
      end
    end
  end

  assign bus.valid = !rst;
  assign bus.now = '0;
  assign bus.cycle = '0;
  assign bus.freq = FREQ_NOM;
  assign ticks.pps = 1'b0;
  assign ticks.tick = 1'b0;
  assign ticks.grid = 1'b0;

  // Loop filter responder, a plain integrator with the filter's latencies
  longint integ = 0;
  int loop_pending = -1;
  loop_op_e loop_ops[$];

  always_ff @(posedge clk) begin
    loop.resp_valid <= 1'b0;
    if (rst) begin
      loop_pending <= -1;
      integ <= 0;
    end else if (loop.req_valid) begin
      loop_ops.push_back(loop.req_op);
      if (loop.req_op == LOOP_UPDATE) integ <= integ + longint'(loop.req_u);
      if (loop.req_op == LOOP_LOAD) integ <= loop.req_load;
      loop_pending <= (loop.req_op == LOOP_UPDATE) ? UPDATE_LATENCY - 2 :
          (loop.req_op == LOOP_SWITCH) ? SWITCH_LATENCY - 2 : LOAD_LATENCY - 2;
    end else if (loop_pending > 0) begin
      loop_pending <= loop_pending - 1;
    end else if (loop_pending == 0) begin
      loop_pending <= -1;
      loop.resp_valid <= 1'b1;
      loop.resp_integ <= integ;
      loop.resp_freq <= FREQ_W'(longint'(FREQ_NOM) + (integ >>> 32));
      loop.resp_clamp_hi <= 1'b0;
      loop.resp_clamp_lo <= 1'b0;
    end
  end

  // Holdover memory stays empty
  assign hold.fill = '0;
  assign hold.est_valid = 1'b0;
  assign hold.est = '0;

  // Update tick, either on request or in the cycle the gate answers a chosen port
  logic tick_now = 1'b0;
  int tick_on_answer = -1;
  logic [PORT_W-1:0] sample_port;
  int race_cycle = -1;

  always_ff @(posedge clk) begin
    if (gate.req_valid && gate.req_op == GATE_SAMPLE) sample_port <= gate.req_port;
  end

  assign ticks.upd_tick = tick_now ||
      (tick_on_answer >= 0 && gate.resp_valid && sample_port == PORT_W'(tick_on_answer));

  always @(posedge clk) begin
    if (tick_on_answer >= 0 && ticks.upd_tick && !tick_now) begin
      race_cycle <= cycles;
      tick_on_answer <= -1;
    end
  end

  // Babbling, held by a test or raised on the port a commit names in the commit's own cycle
  logic [NUM_PORTS-1:0] babble_hold = '0;
  logic babble_on_commit = 1'b0;

  always_comb begin
    sel.babbling = babble_hold;
    if (babble_on_commit && sel.commit) begin
      sel.babbling[sel.prop_port[$clog2(NUM_PORTS)-1:0]] = 1'b1;
    end
  end

  // What the servo and the selector did
  int commit_pulses = 0;
  int select_events = 0;
  int holdover_events = 0;
  int freezes = 0;
  int mode_changes = 0;
  loop_mode_e last_mode = MODE_FREE_RUN;

  always @(posedge clk) begin
    if (!rst) begin
      if (sel.commit) commit_pulses <= commit_pulses + 1;
      if (csr.servo_events.select_change) select_events <= select_events + 1;
      if (csr.servo_events.holdover_entry) holdover_events <= holdover_events + 1;
      if (hold.freeze) freezes <= freezes + 1;
      if (csr.mode != last_mode) mode_changes <= mode_changes + 1;
      last_mode <= csr.mode;
    end
  end

  // Master model: every port's master is ahead of our time by master_ahead[p]
  longint master_ahead[NUM_PORTS];
  longint master_sec = BASE_SEC;
  longint master_ns = 0;
  logic [DIST_W-1:0] delay[NUM_PORTS];

  function automatic stamp_t arrival(input int port);
    longint sub;
    longint sec;
    stamp_t s;
    sub = master_ns * NS_RAW + longint'(delay[port]) - (master_ahead[port] - step_total);
    sec = master_sec + floor_div(sub, SEC_RAW);
    sub = floor_mod(sub, SEC_RAW);
    s.sec = SEC_W'(sec);
    s.ns = NS_W'(sub / NS_RAW);
    s.frac = 16'(sub % NS_RAW);
    return s;
  endfunction

  // One time message from the port's master, quality 2, identity = port
  task automatic send_time(input int port);
    time_msg_t m;
    m = '0;
    m.msg_type = MSG_TIME;
    m.ns = NS_W'(master_ns);
    m.sec_low = 4'(master_sec % 16);
    m.quality = 4'd2;
    m.identity = 4'(port);
    @(posedge clk);
    queue.valid <= 1'b1;
    queue.data.port <= PORT_W'(port);
    queue.data.msg.payload <= PAYLOAD_W'(m);
    queue.data.msg.stamp <= arrival(port);
    queue.data.msg.epoch <= bus.epoch;
    do @(posedge clk); while (!queue.ready);
    queue.valid <= 1'b0;
    repeat (100) @(posedge clk);
    master_ns += MSG_NS;
    if (master_ns >= 1_000_000_000) begin
      master_ns -= 1_000_000_000;
      master_sec += 1;
    end
  endtask

  task automatic upd_tick();
    @(posedge clk);
    tick_now <= 1'b1;
    @(posedge clk);
    tick_now <= 1'b0;
    repeat (5) @(posedge clk);
  endtask

  task automatic enable_port(input int port);
    @(posedge clk);
    csr.port_cfg[port].enable <= 1'b1;
    repeat (80) @(posedge clk);
    check(sel.state[port] == PORT_QUALIFYING, $sformatf("port %0d QUALIFYING", port));
  endtask

  // The servo and the selector name the same source
  task automatic check_agree(input string what);
    check(sel.sel_valid && csr.src_valid && csr.src_port == sel.sel_port, what);
    check(csr.mode == MODE_ACQUIRE || csr.mode == MODE_TRACK, {what, ", loop mode"});
  endtask

  task automatic configure();
    queue.valid = 1'b0;
    csr.sw_cmd = '0;
    csr.loop_cfg = '0;
    csr.loop_cfg.servo_enable = 1'b1;
    csr.loop_cfg.free_freq = FREQ_NOM + 42'd1000;
    csr.loop_cfg.lock_thr = 32'd500 << 16;
    csr.loop_cfg.lock_count = 16'd16;
    csr.loop_cfg.unlock_thr = 32'd1000 << 16;
    csr.loop_cfg.unlock_count = 16'd4;
    csr.loop_cfg.step_thr = 32'd1000;
    csr.gate_cfg.k = 8'd255;
    csr.gate_cfg.warmup = 8'd4;
    csr.gate_cfg.run_len = 4'd3;
    csr.gate_cfg.floor = '1;
    csr.gate_cfg.run_tol = 32'd50 << 16;
    csr.gate_cfg.d_init = 32'd10 << 16;
    csr.sel_cfg = '0;
    csr.sel_cfg.qualify_count = 8'(QUALIFY);
    csr.sel_cfg.loss_count = 8'd1;
    csr.sel_cfg.accept_quality = 4'd14;
    csr.sel_cfg.hold_off = 16'd0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      csr.port_cfg[port] = '0;
      delay[port] = DIST_W'((port * 137 + 20) * 65536 + port * 911);
      csr.port_cfg[port].path_delay = delay[port];
      master_ahead[port] = 0;
    end
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    configure();
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (20) @(posedge clk);
    check(csr.mode == MODE_FREE_RUN && !csr.src_valid, "FREE_RUN after reset");

    // Port 0 selected, port 2 STANDBY and port 1 one live update short of STANDBY, all of
    // equal rank but for the port number. Port 0 is lost on the tick of the cycle in which
    // the gate answers port 1's last qualifying message, so port 2 is proposed first and
    // port 1 a cycle later.
    // The third port is a variable, so that the two-port build of this testbench compiles
    if (test == "failover_race") begin
      int third;
      if (NUM_PORTS < 3) $fatal(1, "failover_race needs three ports");
      third = 2;
      enable_port(0);
      repeat (QUALIFY) send_time(0);
      repeat (50) @(posedge clk);
      check(sel.state[0] == PORT_SELECTED && commit_pulses == 1, "port 0 selected");
      check_agree("first selection");
      enable_port(2);
      repeat (QUALIFY) send_time(2);
      check(sel.state[third] == PORT_STANDBY, "port 2 STANDBY");
      enable_port(1);
      repeat (QUALIFY - 2) send_time(1);

      // Ports 1 and 2 are live in the last interval, port 0 is not
      upd_tick();
      check(sel.state[0] == PORT_SELECTED, "port 0 kept by its live updates");
      send_time(2);
      send_time(1);
      check(sel.state[1] == PORT_QUALIFYING, "port 1 one update short");
      tick_on_answer = 1;
      send_time(1);
      check(race_cycle >= 0, "tick in the cycle of port 1's gate answer");
      check(sel.state[0] != PORT_SELECTED, "port 0 lost");
      repeat (200) @(posedge clk);
      check(sel.state[1] == PORT_STANDBY, "port 1 qualified by its last update");
      check(sel.state[third] == PORT_SELECTED, "the first proposal, port 2, is selected");
      check_agree("after the failover");
      check(commit_pulses == 2, "one commit for the failover");
      check(holdover_events == 0 && freezes == 0, "no HOLDOVER while a port is selected");
      send_time(2);
      check_agree("after a message of the new source");
    end

    // The first commit meets a babbling flag of the proposed port in its own cycle. The
    // commit is not taken, so the servo must stay in FREE_RUN with no source, no step and
    // no new load, and select the port once it has qualified again.
    if (test == "commit_refused") begin
      int loads;
      master_ahead[0] = 5000 * NS_RAW;
      enable_port(0);
      repeat (QUALIFY - 1) send_time(0);
      loads = loop_ops.size();
      babble_on_commit = 1'b1;
      send_time(0);
      babble_on_commit = 1'b0;
      repeat (50) @(posedge clk);
      check(commit_pulses == 1, "one commit issued");
      check(sel.state[0] != PORT_SELECTED && !sel.sel_valid, "commit not taken");
      check(csr.mode == MODE_FREE_RUN && !csr.src_valid, "servo stays in FREE_RUN");
      check(mode_changes == 0 && holdover_events == 0 && freezes == 0, "no mode change");
      check(select_events == 0, "no select_change event");
      check(steps_taken == 0, "no first step");
      check(loop_ops.size() == loads, "no free-run load");
      check(csr.pbo == '0, "PBO untouched");

      // Hold-off of zero, so the port is back in QUALIFYING at once
      repeat (20) @(posedge clk);
      check(sel.state[0] == PORT_QUALIFYING, "port 0 qualifying again");
      repeat (QUALIFY) send_time(0);
      repeat (200) @(posedge clk);
      check(commit_pulses == 2 && sel.state[0] == PORT_SELECTED, "second commit taken");
      check_agree("first selection after the refusal");
      check(csr.mode == MODE_ACQUIRE && select_events == 1, "ACQUIRE, one select_change event");
      check(steps_taken == 1, "first selection steps by m_B");
    end

    repeat (50) @(posedge clk);
    if (checks == 0 || failures != 0) begin
      $display("TEST FAILED: %0d checks, %0d failures", checks, failures);
      $fatal(1, "test %s failed", test);
    end
    $display("TEST PASSED: %s at %0d ports, %0d checks", test, NUM_PORTS, checks);
    $finish;
  end

endmodule
