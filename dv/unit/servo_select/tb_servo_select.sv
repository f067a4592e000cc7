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
  localparam int SWITCH_LATENCY = 13;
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

  // A long run re-arms the watchdog at each of its steps
  int watchdog_start = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles - watchdog_start > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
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

  function automatic longint ceil_div(input longint a, input longint b);
    return -floor_div(-a, b);
  endfunction

  // Counter responder
  longint step_total = 0;
  int steps_taken = 0;
  step_t last_step;
  int announce_count = -1;

  always_ff @(posedge clk) begin
    if (rst) begin
      step_total <= 0;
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
      loop_ops.delete();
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

  // Stamp of a time given as raw units after the start of second sec
  function automatic stamp_t stamp_of(input longint sec, input longint sub);
    stamp_t s;
    s.sec = SEC_W'(sec + floor_div(sub, SEC_RAW));
    sub = floor_mod(sub, SEC_RAW);
    s.ns = NS_W'(sub / NS_RAW);
    s.frac = 16'(sub % NS_RAW);
    return s;
  endfunction

  function automatic stamp_t arrival(input int port);
    return stamp_of(master_sec, master_ns * NS_RAW + longint'(delay[port]) -
        (master_ahead[port] - step_total));
  endfunction

  // One message into the servo, back once it is taken
  task automatic present(input int port, input time_msg_t m, input stamp_t s);
    @(posedge clk);
    queue.valid <= 1'b1;
    queue.data.port <= PORT_W'(port);
    queue.data.msg.payload <= PAYLOAD_W'(m);
    queue.data.msg.stamp <= s;
    queue.data.msg.epoch <= bus.epoch;
    do @(posedge clk); while (!queue.ready);
    queue.valid <= 1'b0;
  endtask

  // One time message from the port's master, quality 2, identity = port
  task automatic send_time(input int port);
    time_msg_t m;
    m = '0;
    m.msg_type = MSG_TIME;
    m.ns = NS_W'(master_ns);
    m.sec_low = 4'(master_sec % 16);
    m.quality = 4'd2;
    m.identity = 4'(port);
    present(port, m, arrival(port));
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

  // Failover scenario
  localparam int FAILOVERS = 2000;
  localparam int LIVE_UPDATES = 60;
  localparam int FAILOVER_QUALIFY = 4;
  localparam int FAILOVER_LOSS = 3;
  localparam int SELECT_TICKS = 4;
  localparam int SPARE_UPDATES = 8;
  localparam longint unsigned SEED_BASE = 64'd7_340_000;

  // Scenario times are counted in thirds of a raw unit, so that a 5/3 ns cycle is whole
  localparam longint THIRDS_NS = 3 * NS_RAW;
  localparam longint THIRDS_CYCLE = 5 * NS_RAW;
  localparam longint THIRDS_INTERVAL = 3 * SEC_RAW / 65_536;
  localparam longint THIRDS_JITTER = 8 * THIRDS_NS;
  localparam longint THIRDS_LEAD = 2000 * THIRDS_NS;
  localparam longint APART_NS = 1003;
  localparam longint MOVE_LIMIT = 4 * NS_RAW;

  longint unsigned random_state;

  function automatic longint unsigned next_random();
    longint unsigned z;
    random_state += 64'h9E37_79B9_7F4A_7C15;
    z = random_state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint uniform(input longint low, input longint high);
    return low + longint'(next_random() % 64'(high - low + 1));
  endfunction

  // Masters A (preferred) and B, 1,003 ns apart. Both run at +40 ppm, and our time is ideal
  // at their rate, as the locked loop holds it, so e carries no drift. The loop's own motion
  // shifts e alike on both ports and cancels in o_B - o_A, so it is left out. Note that o_A
  // stops at A's last update while o_B takes three more, so a frequency error left in the
  // loop would not cancel.
  int port_a;
  int port_b;
  longint lead[2];
  longint launch_phase[2];
  longint stamp_phase;

  // Master role 0 is A, 1 is B. Each master launches on its first cycle at or after
  // update index / 65,536 s of its time and carries that time truncated to whole ns. We
  // stamp the arrival with our time in the cycle it lands in.
  task automatic send_update(input int role, input int index);
    int port;
    longint launch;
    longint carried;
    longint landing;
    longint stamp;
    time_msg_t m;
    port = role == 0 ? port_a : port_b;
    launch = longint'(index + 1) * THIRDS_INTERVAL - launch_phase[role];
    launch = launch_phase[role] + ceil_div(launch, THIRDS_CYCLE) * THIRDS_CYCLE;
    carried = launch / THIRDS_NS;
    landing = launch - lead[role] + 3 * longint'(delay[port]) +
        uniform(-THIRDS_JITTER, THIRDS_JITTER);
    stamp = stamp_phase + floor_div(landing - stamp_phase, THIRDS_CYCLE) * THIRDS_CYCLE;
    m = '0;
    m.msg_type = MSG_TIME;
    m.ns = NS_W'(carried % 1_000_000_000);
    m.sec_low = 4'((BASE_SEC + carried / 1_000_000_000) % 16);
    m.quality = 4'd2;
    m.identity = 4'(port);
    present(port, m, stamp_of(BASE_SEC, floor_div(stamp, 3) + step_total));
  endtask

  // Back at the message boundary, so that the interval's updates are in before the tick
  task automatic settle();
    do @(posedge clk); while (!queue.ready);
    repeat (2) @(posedge clk);
  endtask

  function automatic longint pbo_raw();
    return longint'($signed(csr.pbo.sec)) * SEC_RAW + longint'(csr.pbo.ns) * NS_RAW +
        longint'(csr.pbo.frac);
  endfunction

  // Ticks, the loss of A and the selection of B, counted from the last reset
  int ticks_seen = 0;
  int loss_tick = -1;
  int select_tick = -1;

  always @(posedge clk) begin
    if (rst) begin
      ticks_seen <= 0;
      loss_tick <= -1;
      select_tick <= -1;
    end else begin
      if (ticks.upd_tick) ticks_seen <= ticks_seen + 1;
      if (csr.port_failed[port_a] && loss_tick < 0) loss_tick <= ticks_seen;
      if (csr.servo_events.select_change && csr.src_port == PORT_W'(port_b) && select_tick < 0)
        select_tick <= ticks_seen;
    end
  end

  int beyond_limit = 0;
  real square_sum = 0.0;
  longint worst_move = 0;

  task automatic run_failover(input int index);
    int commits;
    int holdovers;
    int update;
    longint pbo_before;
    longint moved;
    string tag;
    tag = $sformatf("failover %0d", index);
    random_state = SEED_BASE + 64'(index);
    port_a = index % 2;
    port_b = 1 - port_a;
    lead[0] = uniform(-THIRDS_LEAD, THIRDS_LEAD);
    lead[1] = lead[0] + APART_NS * THIRDS_NS;
    launch_phase[0] = uniform(0, THIRDS_CYCLE - 1);
    launch_phase[1] = uniform(0, THIRDS_CYCLE - 1);
    stamp_phase = uniform(0, THIRDS_CYCLE - 1);

    // Fresh logic, so both trackers start afresh
    @(posedge clk);
    rst <= 1'b1;
    configure();
    csr.gate_cfg.k = 8'd16;
    csr.gate_cfg.warmup = 8'd16;
    csr.gate_cfg.run_len = 4'd4;
    csr.gate_cfg.floor = 32'd20 << 16;
    csr.gate_cfg.d_init = 32'd4 << 16;
    csr.sel_cfg.qualify_count = 8'(FAILOVER_QUALIFY);
    csr.sel_cfg.loss_count = 8'(FAILOVER_LOSS);
    csr.sel_cfg.hold_off = 16'd32;
    csr.port_cfg[port_b].priority_level = 4'd1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    watchdog_start = cycles;
    commits = commit_pulses;
    holdovers = holdover_events;
    repeat (5) @(posedge clk);
    csr.port_cfg[port_a].enable <= 1'b1;
    csr.port_cfg[port_b].enable <= 1'b1;
    repeat (20) @(posedge clk);
    check(sel.state[port_a] == PORT_QUALIFYING && sel.state[port_b] == PORT_QUALIFYING,
          {tag, ", both ports QUALIFYING"});

    // Both live, A first in every interval so that it is selected
    for (update = 0; update < LIVE_UPDATES; update++) begin
      send_update(0, update);
      send_update(1, update);
      settle();
      upd_tick();
    end
    check(sel.state[port_a] == PORT_SELECTED && sel.state[port_b] == PORT_STANDBY,
          {tag, ", A selected, B STANDBY"});
    check(commit_pulses == commits + 1, {tag, ", one commit for A"});
    check_agree({tag, ", before the loss"});
    pbo_before = pbo_raw();

    // A silent
    while (update < LIVE_UPDATES + FAILOVER_LOSS + SELECT_TICKS + SPARE_UPDATES &&
           !(loss_tick >= 0 && ticks_seen >= loss_tick + SELECT_TICKS)) begin
      send_update(1, update);
      settle();
      upd_tick();
      update++;
    end
    check(loss_tick == LIVE_UPDATES + FAILOVER_LOSS,
          $sformatf("%s, loss of A on tick %0d", tag, loss_tick));
    check(select_tick >= 0 && select_tick - loss_tick < SELECT_TICKS,
          $sformatf("%s, B selected %0d ticks after the loss", tag, select_tick - loss_tick));
    check(sel.state[port_b] == PORT_SELECTED && commit_pulses == commits + 2,
          {tag, ", B selected by one commit"});
    check(holdover_events == holdovers, {tag, ", no HOLDOVER"});
    check_agree({tag, ", after the failover"});

    moved = pbo_raw() - pbo_before - APART_NS * NS_RAW;
    check(moved <= MOVE_LIMIT && moved >= -MOVE_LIMIT,
          $sformatf("%s, output moved %.3f ns", tag, real'(moved) / NS_RAW));
    if (moved > MOVE_LIMIT || moved < -MOVE_LIMIT) beyond_limit++;
    square_sum += (real'(moved) / NS_RAW) ** 2;
    if (moved < 0) moved = -moved;
    if (moved > worst_move) worst_move = moved;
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
      check(steps_taken == 1, "first selection steps by o_B");
    end

    // Output motion over many failovers to a standby 1,003 ns away
    if (test == "failover_many") begin
      for (int index = 0; index < FAILOVERS; index++) run_failover(index);
      $display("failover_many: %0d failovers, %0d moved beyond 4 ns, rms %.3f ns, worst %.3f ns",
               FAILOVERS, beyond_limit, $sqrt(square_sum / FAILOVERS),
               real'(worst_move) / NS_RAW);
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
