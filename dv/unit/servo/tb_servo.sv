// Directed testbench of the servo with its phase detector and outlier gate
module tb_servo #(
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
  localparam int WATCHDOG = 400_000;
  localparam longint BASE_SEC = 64'd1_700_000_000;
  localparam longint MSG_NS = 976_562;
  localparam longint SEC_HALF_SPAN = longint'(1) <<< (SEC_W - 1);
  localparam longint U_MAX = (longint'(1) <<< (U_W - 1)) - 1;
  localparam longint U_MIN = -(longint'(1) <<< (U_W - 1));
  // The lock mean bound is LOCK_THR / 16 = 312.5 ns, so that blocks of the constant 300 ns
  // of most tests pass. The lock comes on the sixth sample at LOCK_COUNT 3.
  localparam logic [DIST_W-1:0] LOCK_THR = 32'd5000 << 16;
  localparam int LOCK_SAMPLES = 6;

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

  // Checks
  int checks = 0;
  int failures = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("check failed: %s", what);
    end
  endtask

  // Offset arithmetic of the testbench, on 64-bit integers in units of 2^-16 ns
  function automatic longint floor_div(input longint a, input longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint floor_mod(input longint a, input longint b);
    return a - floor_div(a, b) * b;
  endfunction

  function automatic longint wrap(input longint x);
    return floor_mod(x + HALF_RAW, SPAN_RAW) - HALF_RAW;
  endfunction

  function automatic longint sat_u(input longint x);
    longint lim;
    lim = longint'(1) <<< 47;
    if (x >= lim) return lim - 1;
    if (x < -lim) return -lim;
    return x;
  endfunction

  // Expected normalized step of an offset
  function automatic step_t normalize(input longint x);
    step_t  s;
    longint sec;
    longint rest;
    sec = floor_div(x, SEC_RAW);
    rest = x - sec * SEC_RAW;
    s.sec = SEC_W'(sec);
    s.ns = NS_W'(rest / NS_RAW);
    s.frac = {16'(rest % NS_RAW), 24'd0};
    return s;
  endfunction

  // Counter responder: takes words and steps, announces each step on the bus. A test stalls
  // either handshake with hold_freq or hold_step, as a launch lock does.
  longint step_total = 0;
  int steps_taken = 0;
  step_t last_step;
  int freq_taken = 0;
  logic [FREQ_W-1:0] last_freq;
  logic [FREQ_W-1:0] freq_words[$];
  int announce_count = -1;
  logic hold_freq = 1'b0;
  logic hold_step = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) begin
      freq_words.delete();
      bus.epoch <= '0;
      bus.step_valid <= 1'b0;
      ctl.freq_ready <= 1'b0;
      ctl.step_ready <= 1'b0;
      announce_count <= -1;
    end else begin
      bus.step_valid <= 1'b0;
      ctl.freq_ready <= !hold_freq && ($urandom_range(0, 3) != 0);
      ctl.step_ready <= !hold_step && ($urandom_range(0, 1) != 0);
      if (ctl.freq_valid && ctl.freq_ready) begin
        freq_taken <= freq_taken + 1;
        last_freq  <= ctl.freq;
        freq_words.push_back(ctl.freq);
      end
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
  assign ticks.upd_tick = 1'b0;

  // Loop filter responder: a plain integrator with the filter's own latencies, counted from
  // the req_valid cycle to the resp_valid cycle. The word carries a response serial number in
  // its low bits, so that the bench can tell the responses apart at the counter.
  longint integ = 0;
  int loop_pending = -1;
  int loop_age = 0;
  int loop_req_latency = 0;
  int switches = 0;

  function automatic int loop_latency(input loop_op_e op);
    unique case (op)
      LOOP_UPDATE: return UPDATE_LATENCY;
      LOOP_SWITCH: return SWITCH_LATENCY;
      default: return LOAD_LATENCY;
    endcase
  endfunction
  int resp_serial = 0;
  logic [FREQ_W-1:0] resp_words[$];
  loop_op_e loop_ops[$];
  logic loop_tracks[$];
  longint loop_values[$];

  always_ff @(posedge clk) begin
    loop.resp_valid <= 1'b0;
    loop_age <= loop_age + 1;
    if (rst) begin
      loop_pending <= -1;
      integ <= 0;
      resp_words.delete();
    end else begin
      if (loop.req_valid) begin
        loop_age <= 1;
        loop_req_latency <= loop_latency(loop.req_op);
        if (loop.req_op == LOOP_SWITCH) switches <= switches + 1;
        loop_ops.push_back(loop.req_op);
        loop_tracks.push_back(loop.req_track);
        loop_values.push_back(
            loop.req_op == LOOP_LOAD ? longint'(loop.req_load) : longint'(loop.req_u));
        if (loop.req_op == LOOP_UPDATE) integ <= integ + longint'(loop.req_u);
        if (loop.req_op == LOOP_LOAD) integ <= loop.req_load;
        loop_pending <= loop_latency(loop.req_op) - 2;
      end else if (loop_pending > 0) begin
        loop_pending <= loop_pending - 1;
      end else if (loop_pending == 0) begin
        loop_pending <= -1;
        loop.resp_valid <= 1'b1;
        loop.resp_integ <= integ;
        loop.resp_freq <= FREQ_W'(longint'(FREQ_NOM) + (integ >>> 32) + resp_serial);
        resp_words.push_back(FREQ_W'(longint'(FREQ_NOM) + (integ >>> 32) + resp_serial));
        resp_serial <= resp_serial + 1;
        loop.resp_clamp_hi <= 1'b0;
        loop.resp_clamp_lo <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && loop.resp_valid) begin
      check(loop_age == loop_req_latency, "loop responder latency");
    end
  end

  // Holdover responder
  int freeze_count = 0;
  int clear_count = 0;
  int sample_count = 0;
  logic [5:0] fill_level = '0;
  assign hold.fill = fill_level;

  always @(posedge clk) begin
    if (hold.freeze) freeze_count <= freeze_count + 1;
    if (hold.clear) clear_count <= clear_count + 1;
    if (hold.sample_valid) begin
      sample_count <= sample_count + 1;
      check(hold.record, "holdover sample only in TRACK");
      check(hold.sample == integ, "holdover sample carries the integrator");
    end
  end

  // Selector responder
  int   commit_count = 0;
  int   deselect_count = 0;
  int   upd_count = 0;
  logic last_upd_live;

  always @(posedge clk) begin
    if (rst) begin
      sel.sel_valid  <= 1'b0;
      sel.sel_port   <= '0;
      sel.prop_valid <= 1'b0;
      sel.prop_port  <= '0;
    end else begin
      if (sel.commit) begin
        commit_count <= commit_count + 1;
        sel.sel_valid <= 1'b1;
        sel.sel_port <= sel.prop_port;
        sel.prop_valid <= 1'b0;
        sel.state[sel.prop_port] <= PORT_SELECTED;
      end
      if (sel.deselect) begin
        deselect_count <= deselect_count + 1;
        sel.sel_valid  <= 1'b0;
      end
      if (sel.upd_valid) begin
        upd_count <= upd_count + 1;
        last_upd_live <= sel.upd_live;
      end
    end
  end

  // Gate request log
  gate_op_e gate_ops[$];
  logic [PORT_W-1:0] gate_ports[$];
  longint gate_values[$];

  always_ff @(posedge clk) begin
    if (gate.req_valid) begin
      gate_ops.push_back(gate.req_op);
      gate_ports.push_back(gate.req_port);
      gate_values.push_back(longint'(gate.req_value));
    end
  end

  // Phase detector results
  int pd_count = 0;
  longint pd_e;
  longint pd_u;

  always_ff @(posedge clk) begin
    if (pd.resp_valid) begin
      pd_count <= pd_count + 1;
      pd_e <= longint'(pd.resp_e);
      pd_u <= longint'(pd.resp_u);
    end
  end

  // Event counts
  int ev_epoch_drop = 0;
  int ev_outlier = 0;
  int ev_real_step = 0;
  int ev_step = 0;
  int ev_seconds_step = 0;
  int ev_select = 0;
  int ev_holdover = 0;
  int ev_lock_gained = 0;
  int ev_lock_lost = 0;

  always_ff @(posedge clk) begin
    if (csr.servo_events.epoch_drop) ev_epoch_drop <= ev_epoch_drop + 1;
    if (csr.servo_events.outlier) ev_outlier <= ev_outlier + 1;
    if (csr.servo_events.real_step) ev_real_step <= ev_real_step + 1;
    if (csr.servo_events.step) ev_step <= ev_step + 1;
    if (csr.servo_events.seconds_step) ev_seconds_step <= ev_seconds_step + 1;
    if (csr.servo_events.select_change) ev_select <= ev_select + 1;
    if (csr.servo_events.holdover_entry) ev_holdover <= ev_holdover + 1;
    if (csr.servo_events.lock_gained) ev_lock_gained <= ev_lock_gained + 1;
    if (csr.servo_events.lock_lost) ev_lock_lost <= ev_lock_lost + 1;
  end

  // Watchdog
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // Queue transfers and what they lead to. No message reaches the phase detector or the
  // gate unless it was taken from the queue.
  int xfer_count = 0;
  int xfer_cycle = 0;
  int pd_req_count = 0;
  int sample_req_count = 0;
  int commit_cycle = 0;
  int freeze_cycle = 0;
  loop_mode_e xfer_mode;
  logic [PORT_W-1:0] xfer_src_port;

  always @(posedge clk) begin
    if (queue.valid && queue.ready) begin
      xfer_count <= xfer_count + 1;
      xfer_cycle <= cycles;
      xfer_mode <= csr.mode;
      xfer_src_port <= csr.src_port;
    end
    if (pd.req_valid) begin
      pd_req_count <= pd_req_count + 1;
      check(pd_req_count < xfer_count, "phase detector request without a queue transfer");
    end
    if (gate.req_valid && gate.req_op == GATE_SAMPLE) begin
      sample_req_count <= sample_req_count + 1;
      check(sample_req_count < xfer_count, "gate sample without a queue transfer");
    end
    if (sel.commit) commit_cycle <= cycles;
    if (hold.freeze) freeze_cycle <= cycles;
  end

  // Port of the build for a test written for eight ports: the port itself when the build
  // has it, else the fallback
  function automatic int port_or(input int port, input int fallback);
    return (port < NUM_PORTS) ? port : fallback;
  endfunction

  // Master model: each port's master is ahead of our time by master_ahead[p]
  longint master_ahead[NUM_PORTS];
  longint master_sec = BASE_SEC;
  longint master_ns = 0;
  logic [DIST_W-1:0] delay[NUM_PORTS];
  longint expected_pbo_sec = 0;
  logic [QUAL_W-1:0] msg_quality = 4'd2;
  longint expected_pbo_sub = 0;

  function automatic longint expected_pbo16();
    return wrap(floor_mod(expected_pbo_sec, 16) * SEC_RAW + expected_pbo_sub);
  endfunction

  function automatic longint expected_e(input int port);
    return wrap(master_ahead[port] - step_total);
  endfunction

  // Adds an offset to the expected full PBO
  task automatic pbo_add(input longint x);
    longint sub;
    sub = expected_pbo_sub + x;
    expected_pbo_sec += floor_div(sub, SEC_RAW);
    expected_pbo_sub = floor_mod(sub, SEC_RAW);
  endtask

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

  task automatic advance_master();
    master_ns += MSG_NS;
    if (master_ns >= 1_000_000_000) begin
      master_ns -= 1_000_000_000;
      master_sec += 1;
    end
  endtask

  task automatic push(input int port, input logic [PAYLOAD_W-1:0] payload, input stamp_t stamp,
                      input logic [EPOCH_W-1:0] epoch);
    @(posedge clk);
    queue.valid <= 1'b1;
    queue.data.port <= PORT_W'(port);
    queue.data.msg.payload <= payload;
    queue.data.msg.stamp <= stamp;
    queue.data.msg.epoch <= epoch;
    do @(posedge clk); while (!queue.ready);
    queue.valid <= 1'b0;
    repeat (120) @(posedge clk);
  endtask

  // Sends one time message and checks e against the formula of the interface
  task automatic send_time(input int port, input logic bad_epoch = 1'b0);
    time_msg_t m;
    stamp_t a;
    longint e_formula;
    int pd_before;
    m = '0;
    m.msg_type = MSG_TIME;
    m.ns = NS_W'(master_ns);
    m.sec_low = 4'(master_sec % 16);
    m.quality = msg_quality;
    m.identity = 4'(port);
    a = arrival(port);
    e_formula = wrap((longint'(m.sec_low) * 1_000_000_000 + longint'(m.ns)) * NS_RAW +
                     longint'(delay[port]) - (longint'(a.sec % 16) * SEC_RAW +
                                              longint'(a.ns) * NS_RAW + longint'(a.frac)));
    pd_before = pd_count;
    push(port, PAYLOAD_W'(m), a, bad_epoch ? bus.epoch + 1'b1 : bus.epoch);
    if (!bad_epoch && sel.state[port] != PORT_DISABLED) begin
      check(pd_count == pd_before + 1, "time message reaches the phase detector");
      check(pd_e == e_formula, $sformatf("e %0d, formula %0d", pd_e, e_formula));
    end
    advance_master();
  endtask

  task automatic send_seconds(input int port, input longint carried);
    seconds_msg_t m;
    m = '0;
    m.msg_type = MSG_SECONDS;
    m.sec = SEC_W'(carried);
    m.identity = 4'(port);
    push(port, PAYLOAD_W'(m), arrival(port), bus.epoch);
  endtask

  // k of the seconds check, from the estimate of the master launch time. The seconds
  // difference is taken modulo 2^48 in [-2^47, 2^47).
  function automatic longint expected_k(input int port, input longint carried);
    stamp_t a;
    longint sub;
    longint sec;
    longint diff;
    a = arrival(port);
    sub = longint'(a.ns) * NS_RAW + longint'(a.frac) - longint'(delay[port]) + expected_pbo_sub +
        wrap(expected_e(port) - expected_pbo16());
    sec = longint'(a.sec) + expected_pbo_sec + floor_div(sub, SEC_RAW);
    diff = floor_mod(carried - sec + SEC_HALF_SPAN, 2 * SEC_HALF_SPAN) - SEC_HALF_SPAN;
    return floor_div(diff + 8, 16);
  endfunction

  // Software step request, one cycle wide
  task automatic request_step(input step_t step);
    @(posedge clk);
    csr.sw_cmd.step_req <= 1'b1;
    csr.sw_cmd.step <= step;
    @(posedge clk);
    csr.sw_cmd.step_req <= 1'b0;
  endtask

  task automatic propose(input int port);
    @(posedge clk);
    sel.prop_valid <= 1'b1;
    sel.prop_port  <= PORT_W'(port);
    repeat (200) @(posedge clk);
  endtask

  task automatic fail_source();
    @(posedge clk);
    sel.sel_valid <= 1'b0;
    sel.state[sel.sel_port] <= PORT_FAILED;
  endtask

  // Fails the current source in the cycle a time message from it appears at the queue, with
  // or without a standby proposal one cycle later, and checks that the message is taken once,
  // processed once and only after the boundary action.
  task automatic fail_with_waiting(input int port, input int standby);
    time_msg_t m;
    int xfers;
    int pds;
    int samples;
    int upds;
    int commits;
    int freezes;
    int holdovers;
    m = '0;
    m.msg_type = MSG_TIME;
    m.ns = NS_W'(master_ns);
    m.sec_low = 4'(master_sec % 16);
    m.quality = msg_quality;
    m.identity = 4'(port);
    xfers = xfer_count;
    pds = pd_req_count;
    samples = sample_req_count;
    upds = upd_count;
    commits = commit_count;
    freezes = freeze_count;
    holdovers = ev_holdover;
    check(csr.src_valid && csr.src_port == port, "source selected");
    @(posedge clk);
    queue.valid <= 1'b1;
    queue.data.port <= PORT_W'(port);
    queue.data.msg.payload <= PAYLOAD_W'(m);
    queue.data.msg.stamp <= arrival(port);
    queue.data.msg.epoch <= bus.epoch;
    sel.sel_valid <= 1'b0;
    sel.state[port] <= PORT_FAILED;
    @(posedge clk);
    if (standby >= 0) begin
      sel.prop_valid <= 1'b1;
      sel.prop_port  <= PORT_W'(standby);
    end
    while (!queue.ready) @(posedge clk);
    queue.valid <= 1'b0;
    advance_master();
    repeat (150) @(posedge clk);
    check(xfer_count == xfers + 1, "one queue transfer");
    check(pd_req_count == pds + 1 && pd_count > 0, "one phase detector request");
    check(sample_req_count == samples + 1, "one gate SAMPLE per transfer");
    check(upd_count == upds + 1, "one selector update per transfer");
    if (standby >= 0) begin
      check(commit_count == commits + 1 && freeze_count == freezes && ev_holdover == holdovers,
            "standby committed once, no HOLDOVER");
      check(csr.src_valid && csr.src_port == standby, "standby is the source");
      check(commit_cycle < xfer_cycle && xfer_src_port == standby,
            "switchover before the waiting message");
    end else begin
      check(freeze_count == freezes + 1 && ev_holdover == holdovers + 1 && commit_count == commits,
            "HOLDOVER entered once, no commit");
      check(csr.mode == MODE_HOLDOVER && !csr.src_valid, "HOLDOVER with no source");
      check(freeze_cycle <= xfer_cycle && xfer_mode == MODE_HOLDOVER,
            "HOLDOVER entry before the waiting message");
    end
  endtask

  // Integrator load of a free-run word, (free - F_nom)·2^32 saturated to 64 bits
  function automatic longint free_load(input logic [FREQ_W-1:0] free);
    longint diff;
    diff = longint'(free) - longint'(FREQ_NOM);
    if (diff >= (longint'(1) <<< 31)) return 64'h7fff_ffff_ffff_ffff;
    if (diff < -(longint'(1) <<< 31)) return 64'h8000_0000_0000_0000;
    return diff <<< 32;
  endfunction

  // Quality of our own broadcasts, from the mode and the last source quality
  function automatic logic [QUAL_W-1:0] expected_quality(input loop_mode_e mode, input int quality,
                                                         input int fill);
    int offset;
    if (mode == MODE_FREE_RUN) return 4'd15;
    if (mode == MODE_HOLDOVER && fill < 2) return 4'd14;
    if (mode == MODE_ACQUIRE) offset = 3;
    else if (mode == MODE_TRACK) offset = 1;
    else if (fill >= 32) offset = 2;
    else offset = 4;
    return QUAL_W'((quality + offset > 14) ? 14 : quality + offset);
  endfunction

  function automatic int loop_updates();
    int count;
    count = 0;
    foreach (loop_ops[n]) if (loop_ops[n] == LOOP_UPDATE) count++;
    return count;
  endfunction

  // One sample of port 0 at u, with PBO zero, and the mode it must leave the servo in
  task automatic lock_sample(input longint u, input loop_mode_e mode, input string what);
    int outliers;
    int updates;
    outliers = ev_outlier;
    updates = loop_updates();
    master_ahead[0] = u;
    send_time(0);
    check(pd_u == u && pd_u == sat_u(wrap(expected_e(0) - expected_pbo16())), $sformatf(
          "%s: u of %0d", what, u));
    check(ev_outlier == outliers && loop_updates() == updates + 1, {
          what, ": sample accepted, loop updated"});
    check(csr.mode == mode, $sformatf("%s: %s after u of %0d", what, mode.name(), u));
  endtask

  // Blocks of four at the limit 16·|S| = 4·LOCK_THR: one passing, one a raw unit above it
  // on either side, each failing, and one at the negative limit, passing
  task automatic lock_edges(input longint limit, input string prefix);
    repeat (4) lock_sample(limit, MODE_ACQUIRE, {prefix, "16·S at the limit"});
    repeat (3) lock_sample(limit, MODE_ACQUIRE, {prefix, "16·S one unit above the limit"});
    lock_sample(limit + 1, MODE_ACQUIRE, {prefix, "16·S one unit above the limit"});
    repeat (3) lock_sample(-limit, MODE_ACQUIRE, {prefix, "-16·S one unit above the limit"});
    lock_sample(-limit - 1, MODE_ACQUIRE, {prefix, "-16·S one unit above the limit"});
    repeat (4) lock_sample(-limit, MODE_ACQUIRE, {prefix, "-16·S at the limit"});
  endtask

  // Waits for the last loop response to reach the counter
  task automatic drain_words();
    int waited;
    waited = 0;
    while ((loop_pending >= 0 || ctl.freq_valid || freq_words.size() != resp_words.size()) &&
           waited < 200) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic configure();
    queue.valid = 1'b0;
    csr.sw_cmd = '0;
    csr.loop_cfg = '0;
    csr.loop_cfg.servo_enable = 1'b1;
    csr.loop_cfg.free_freq = FREQ_NOM + 42'd1000;
    csr.loop_cfg.lock_thr = LOCK_THR;
    csr.loop_cfg.lock_count = 16'd3;
    csr.loop_cfg.unlock_thr = 32'd1000 << 16;
    csr.loop_cfg.unlock_count = 16'd2;
    csr.loop_cfg.step_thr = 32'd1000;
    csr.gate_cfg.k = 8'd255;
    csr.gate_cfg.warmup = 8'd4;
    csr.gate_cfg.run_len = 4'd3;
    csr.gate_cfg.floor = '1;
    csr.gate_cfg.run_tol = 32'd50 << 16;
    csr.gate_cfg.d_init = 32'd10 << 16;
    hold.est_valid = 1'b0;
    sel.window_clear = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      csr.port_cfg[port] = '0;
      delay[port] = DIST_W'((port * 137 + 20) * 65536 + port * 911);
      csr.port_cfg[port].path_delay = delay[port];
      master_ahead[port] = 0;
      sel.state[port] = PORT_STANDBY;
    end
  endtask

  // First selection of port 0, 300 ns ahead, then lock on the last sample of the second block
  task automatic acquire_and_lock();
    master_ahead[0] = 300 * NS_RAW;
    repeat (3) send_time(0);
    propose(0);
    check(commit_count == 1 && csr.mode == MODE_ACQUIRE && csr.src_valid && csr.src_port == 0,
          "first selection commits and enters ACQUIRE");
    check(
        loop_ops.size() > 0 && loop_ops[$] == LOOP_LOAD && loop_values[$] == (longint'(1000) <<< 32),
        "first selection loads the free-run word");
    check(steps_taken == 0, "no step below the threshold");
    check(csr.pbo == '0, "PBO is zero after the first selection");
    for (int n = 0; n < LOCK_SAMPLES; n++) begin
      send_time(0);
      check(loop_ops[$-(n==LOCK_SAMPLES-1?1 : 0)] == LOOP_UPDATE,
            "accepted sample updates the loop");
      check(pd_u == sat_u(wrap(expected_e(0) - expected_pbo16())), "u is e less PBO16");
      if (n < LOCK_SAMPLES - 1)
        check(csr.mode == MODE_ACQUIRE, "no lock before the second block ends");
    end
    check(csr.mode == MODE_TRACK && ev_lock_gained == 1, "two passing blocks, TRACK");
    check(loop_ops[$] == LOOP_SWITCH && loop_tracks[$] == 1'b1, "switch to the tracking gains");
    check(hold.record, "holdover records in TRACK");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    configure();
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (5) @(posedge clk);
    check(csr.mode == MODE_FREE_RUN && !csr.src_valid, "FREE_RUN after reset");

    if (test == "epoch_drop" || test == "all") begin
      int pd_before;
      int other;
      pd_before = pd_count;
      other = port_or(2, 0);
      send_time(1, 1'b1);
      check(ev_epoch_drop == 1 && pd_count == pd_before && upd_count == 0,
            "old-epoch message dropped and counted");
      sel.state[other] = PORT_DISABLED;
      send_time(other);
      check(pd_count == pd_before && upd_count == 0, "message from a DISABLED port dropped");
      sel.state[other] = PORT_STANDBY;
      send_time(other);
      check(upd_count == 1 && last_upd_live, "selector told about a live sample");
    end

    if (test == "track" || test == "all") begin
      acquire_and_lock();
      check(switches == 1, "one switch on the lock");
      send_time(0);
      check(loop_tracks[$] == 1'b1 && sample_count == 1, "tracking update is a holdover sample");
      master_ahead[0] = 3000 * NS_RAW;
      send_time(0);
      send_time(0);
      check(csr.mode == MODE_ACQUIRE && ev_lock_lost == 1 && clear_count == 1,
            "unlock count reached, ACQUIRE, holdover cleared");
      check(loop_ops[$] == LOOP_SWITCH && loop_tracks[$] == 1'b0,
            "switch to the acquisition gains");
      check(switches == 2, "one switch on each mode change");
    end

    if (test == "first_step") begin
      master_ahead[1] = 64'sd5_400_000_000 * NS_RAW + 12345;
      repeat (2) send_time(1);
      propose(1);
      check(steps_taken == 1 && last_step == normalize(wrap(master_ahead[1])),
            "first selection steps by m_B");
      check(gate_ops[$] == GATE_ADJUST && gate_values[$] == wrap(master_ahead[1]),
            "trackers adjusted by the step");
      send_time(1, 1'b1);
      check(ev_epoch_drop == 1, "message of the old epoch dropped");
      send_time(1);
      check(pd_e == 0, "e is zero after the step");
      check(loop_ops[$] == LOOP_UPDATE && loop_values[$] == 0, "loop sees u = 0");
    end

    // Step threshold at its edge on the negative side: a first selection steps only when
    // floor(|m_B| / 2^16) exceeds step_thr (1000 ns), so one raw unit below 1001 ns does not
    // step and exactly -1001 ns does
    if (test == "step_edge") begin
      int near;
      near = port_or(2, 0);
      master_ahead[near] = -(64'sd1001 * NS_RAW) + 1;
      master_ahead[1] = -(64'sd1001 * NS_RAW);
      repeat (2) send_time(near);
      repeat (2) send_time(1);
      propose(near);
      check(commit_count == 1 && csr.mode == MODE_ACQUIRE && csr.src_port == near,
            "first selection of the near port");
      check(steps_taken == 0 && ev_step == 0, "|m_B| of 1000 ns and a fraction does not step");
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b0;
      repeat (100) @(posedge clk);
      check(csr.mode == MODE_FREE_RUN && !csr.src_valid, "servo_enable low returns to FREE_RUN");
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b1;
      propose(1);
      check(commit_count == 2 && csr.mode == MODE_ACQUIRE && csr.src_port == 1,
            "first selection of port 1");
      check(steps_taken == 1 && last_step == normalize(wrap(master_ahead[1])),
            "|m_B| of exactly 1001 ns steps by m_B");
      check(gate_ops[$] == GATE_ADJUST && gate_values[$] == wrap(master_ahead[1]),
            "trackers adjusted by the step");
      send_time(1);
      check(pd_e == 0, "e is zero after the step");
    end

    if (test == "holdover") begin
      int standby;
      standby = port_or(2, 1);
      acquire_and_lock();
      master_ahead[standby] = 700 * NS_RAW;
      repeat (2) send_time(standby);
      fail_source();
      repeat (50) @(posedge clk);
      check(csr.mode == MODE_HOLDOVER && !csr.src_valid && freeze_count == 1 && ev_holdover == 1,
            "failure with no standby enters HOLDOVER");
      @(posedge clk);
      hold.est_valid <= 1'b1;
      hold.est <= 64'sd123456789;
      @(posedge clk);
      hold.est_valid <= 1'b0;
      repeat (60) @(posedge clk);
      check(loop_ops[$] == LOOP_LOAD && loop_values[$] == 123456789, "estimate loaded in HOLDOVER");
      propose(standby);
      pbo_add(wrap(expected_e(standby) - expected_pbo16()));
      check(csr.mode == MODE_ACQUIRE && clear_count == 1, "HOLDOVER to ACQUIRE clears the memory");
      check(u_servo.pbo16 == 50'(expected_e(standby)), "PBO16 equals m_B");
      check(
          longint'(csr.pbo.sec) == expected_pbo_sec &&
            longint'(csr.pbo.ns) * NS_RAW + longint'(csr.pbo.frac) == expected_pbo_sub,
          "full PBO after leaving HOLDOVER");
      send_time(standby);
      check(loop_values[$] == 0, "u continuous after holdover");
    end

    if (test == "switchover") begin
      int standby;
      standby = port_or(3, 1);
      acquire_and_lock();
      master_ahead[standby] = 1300 * NS_RAW;
      repeat (2) send_time(standby);
      fail_source();
      sel.prop_valid <= 1'b1;
      sel.prop_port  <= PORT_W'(standby);
      repeat (200) @(posedge clk);
      pbo_add(wrap(expected_e(standby) - expected_e(0)));
      check(commit_count == 2 && csr.src_port == standby && csr.mode == MODE_TRACK,
            "failover commits the standby, mode kept");
      check(
          longint'(csr.pbo.sec) == expected_pbo_sec &&
            longint'(csr.pbo.ns) * NS_RAW + longint'(csr.pbo.frac) == expected_pbo_sub,
          "PBO += m_B - m_A");
      repeat (3) send_time(standby);
      check(longint'(csr.pbo.ns) * NS_RAW + longint'(csr.pbo.frac) == expected_pbo_sub,
            "build-out applied once");
      check(loop_values[$] == 300 * NS_RAW, "u continuous across the switchover");
      @(posedge clk);
      csr.sw_cmd.pbo_clear <= 1'b1;
      @(posedge clk);
      csr.sw_cmd.pbo_clear <= 1'b0;
      repeat (60) @(posedge clk);
      expected_pbo_sec = 0;
      expected_pbo_sub = 0;
      check(csr.pbo == '0, "PBO cleared by command");
      send_time(standby);
      check(pd_u == expected_e(standby), "u = e after the clear");
    end

    if (test == "fail_pending") begin
      int standby;
      standby = port_or(3, 1);
      acquire_and_lock();
      master_ahead[standby] = 1300 * NS_RAW;
      repeat (2) send_time(standby);
      repeat (20) @(posedge clk);
      fail_with_waiting(0, standby);
      check(csr.mode == MODE_TRACK, "failover keeps the mode");
      repeat (2) send_time(standby);
      repeat (20) @(posedge clk);
      fail_with_waiting(standby, -1);
    end

    if (test == "sw_step") begin
      acquire_and_lock();
      for (int n = 0; n < 2; n++) begin
        step_t  s;
        longint total;
        s = '0;
        s.sec = (n == 0) ? -48'sd37 : 48'sd37;
        s.ns = (n == 0) ? 30'd250_000_000 : 30'd0;
        total = longint'(s.sec) * SEC_RAW + longint'(s.ns) * NS_RAW;
        request_step(s);
        @(posedge clk);
        check(csr.sw_step_busy, "step busy after the request");
        repeat (200) @(posedge clk);
        check(!csr.sw_step_busy && steps_taken == n + 1 && last_step == s,
              "software step passed to the counter exactly");
        check(gate_ops[$] == GATE_ADJUST && gate_values[$] == wrap(total),
              "trackers adjusted by the step modulo 16 s");
        pbo_add(-total);
        check(
            longint'(csr.pbo.sec) == expected_pbo_sec &&
              longint'(csr.pbo.ns) * NS_RAW + longint'(csr.pbo.frac) == expected_pbo_sub,
            "full PBO reduced by the whole step");
        send_time(0);
        check(csr.mode == MODE_TRACK && loop_values[$] == 300 * NS_RAW,
              "lock kept through the step");
        repeat (2) send_seconds(0, master_sec);
        check(steps_taken == n + 1, "seconds check does not undo the step");
      end
    end

    if (test == "seconds") begin
      acquire_and_lock();
      check(expected_k(0, master_sec) == 0, "testbench estimate agrees with the master");
      for (int offset = -3; offset <= 7; offset += 10) begin
        check(expected_k(0, master_sec + offset) == 0, "testbench k near the boundary");
        repeat (2) send_seconds(0, master_sec + offset);
      end
      send_seconds(0, master_sec + 16);
      send_seconds(0, master_sec);
      send_seconds(0, master_sec + 16);
      check(steps_taken == 0, "single mismatches do not step");
      check(expected_k(0, master_sec + 16) == 1, "testbench k of the mismatch");
      send_seconds(0, master_sec + 16);
      check(steps_taken == 1 && last_step.sec == 16 && last_step.ns == 0 && last_step.frac == 0,
            "two agreeing mismatches step 16 s");
      check(ev_seconds_step == 1 && gate_ops[$] != GATE_ADJUST, "seconds step adjusts nothing");
      send_time(0);
      check(loop_values[$] == wrap(300 * NS_RAW - 16 * SEC_RAW), "e unchanged modulo 16 s");
    end

    if (test == "real_step") begin
      longint jump;
      csr.gate_cfg.k = 8'd16;
      csr.gate_cfg.floor = 32'd100 << 16;
      acquire_and_lock();
      repeat (6) send_time(0);
      master_ahead[0] = 5300 * NS_RAW;
      send_time(0);
      send_time(0);
      check(ev_outlier == 2 && steps_taken == 0, "first members of the run rejected");
      jump = wrap(expected_e(0) - expected_pbo16());
      send_time(0);
      check(ev_real_step == 1 && steps_taken == 1 && last_step == normalize(jump),
            "real step stepped by e_pbo");
      check(csr.mode == MODE_ACQUIRE && ev_lock_lost == 1, "real step returns to ACQUIRE");
      check(switches == 2, "switches on the lock and on the real step");
      repeat (100) @(posedge clk);
      check(gate_ops[$] == GATE_ADJUST, "trackers adjusted after the real step");
      send_time(0);
      check(pd_e == 0, "e is zero after the real step");
    end

    if (test == "restart") begin
      int low;
      int high;
      low = port_or(4, 0);
      high = port_or(5, 1);
      master_ahead[low] = 100 * NS_RAW;
      @(posedge clk);
      queue.valid <= 1'b1;
      queue.data.port <= PORT_W'(low);
      queue.data.msg.payload <= '0;
      queue.data.msg.stamp <= arrival(low);
      queue.data.msg.epoch <= bus.epoch;
      do @(posedge clk); while (!queue.ready);
      queue.valid <= 1'b0;
      repeat (3) @(posedge clk);
      sel.window_clear <= NUM_PORTS'((1 << low) | (1 << high));
      @(posedge clk);
      sel.window_clear <= NUM_PORTS'(1 << high);
      @(posedge clk);
      sel.window_clear <= '0;
      repeat (150) @(posedge clk);
      check(gate_ops.size() >= 3 && gate_ops[$] == GATE_RESTART && gate_ops[$-1] == GATE_RESTART,
            "queued restarts issued after the message");
      check(
          (gate_ports[$] == high && gate_ports[$-1] == low) ||
              (gate_ports[$] == high && gate_ports[$-2] == low),
          "restart for each cleared port");
    end

    if (test == "unlock_far") begin
      acquire_and_lock();
      csr.loop_cfg.unlock_thr = '1;
      csr.loop_cfg.unlock_count = 16'd1;
      master_ahead[0] = (longint'(1) <<< 32) - 1;
      send_time(0);
      check(pd_u == (longint'(1) <<< 32) - 1 && csr.mode == MODE_TRACK,
            "|u| equal to the unlock threshold keeps the lock");
      master_ahead[0] = longint'(1) <<< 32;
      send_time(0);
      check(pd_u == longint'(1) <<< 32 && csr.mode == MODE_ACQUIRE && ev_lock_lost == 1,
            "|u| of 2^32 is above an unlock threshold of 2^32 - 1");
      master_ahead[0] = -(longint'(1) <<< 40);
      repeat (3) send_time(0);
      check(csr.mode == MODE_ACQUIRE && ev_lock_gained == 1, "no lock far away");
    end

    if (test == "disable") begin
      int clears;
      int loads;
      acquire_and_lock();
      clears = clear_count;
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b0;
      repeat (100) @(posedge clk);
      check(csr.mode == MODE_FREE_RUN && !csr.src_valid, "servo_enable low returns to FREE_RUN");
      check(deselect_count == 1 && !sel.sel_valid, "selection dropped");
      check(clear_count == clears + 1, "leaving TRACK clears the holdover memory");
      check(loop_ops[$] == LOOP_LOAD && loop_values[$] == free_load(csr.loop_cfg.free_freq),
            "free-run word loaded");
      check(freq_words.size() > 0 && freq_words[$] == resp_words[$],
            "word of the load handed to the counter");
      check(csr.own_quality == 4'd15, "FREE_RUN quality");
      loads = loop_ops.size();
      send_time(0);
      check(loop_ops.size() == loads && upd_count > 0 && last_upd_live,
            "sample in FREE_RUN reaches the selector, not the loop");
      propose(0);
      check(commit_count == 1 && csr.mode == MODE_FREE_RUN, "no commit while servo_enable is low");

      // Disable from ACQUIRE leaves the memory alone
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b1;
      repeat (100) @(posedge clk);
      check(commit_count == 2 && csr.mode == MODE_ACQUIRE, "pending proposal taken once enabled");
      clears = clear_count;
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b0;
      repeat (100) @(posedge clk);
      check(csr.mode == MODE_FREE_RUN && deselect_count == 2 && clear_count == clears,
            "leaving ACQUIRE keeps the memory");
      check(loop_ops[$] == LOOP_LOAD && loop_values[$] == free_load(csr.loop_cfg.free_freq),
            "free-run word loaded again");

      // Disable from HOLDOVER clears the memory, with no selection to drop
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b1;
      sel.prop_valid <= 1'b1;
      sel.prop_port <= 3'd0;
      repeat (100) @(posedge clk);
      repeat (LOCK_SAMPLES) send_time(0);
      check(csr.mode == MODE_TRACK, "TRACK again");
      fail_source();
      repeat (50) @(posedge clk);
      check(csr.mode == MODE_HOLDOVER, "HOLDOVER after the failure");
      clears = clear_count;
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b0;
      repeat (100) @(posedge clk);
      check(csr.mode == MODE_FREE_RUN && deselect_count == 2 && clear_count == clears + 1,
            "leaving HOLDOVER clears the memory");
    end

    if (test == "free_word") begin
      logic [FREQ_W-1:0] words[4];
      int loads;
      words = '{FREQ_NOM - 42'd5000, '1, '0, FREQ_NOM + 42'd366_503_876};
      repeat (50) @(posedge clk);
      check(loop_ops.size() == 1 && loop_ops[0] == LOOP_LOAD && loop_values[0] == free_load(
            csr.loop_cfg.free_freq), "free-run word loaded after reset");
      foreach (words[n]) begin
        @(posedge clk);
        csr.loop_cfg.free_freq <= words[n];
        repeat (60) @(posedge clk);
        check(loop_ops.size() == n + 2 && loop_ops[$] == LOOP_LOAD && loop_values[$] == free_load(
              words[n]), $sformatf("new free-run word %0d loaded", n));
        check(freq_words.size() == n + 2 && freq_words[$] == resp_words[$],
              "its word handed to the counter");
      end
      repeat (200) @(posedge clk);
      check(loop_ops.size() == 5, "an unchanged word is not loaded again");

      // A change outside FREE_RUN waits for the next return to it
      @(posedge clk);
      csr.loop_cfg.free_freq <= FREQ_NOM + 42'd1000;
      repeat (60) @(posedge clk);
      acquire_and_lock();
      loads = loop_ops.size();
      @(posedge clk);
      csr.loop_cfg.free_freq <= FREQ_NOM + 42'd77;
      repeat (100) @(posedge clk);
      check(loop_ops.size() == loads, "no load in TRACK");
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b0;
      repeat (100) @(posedge clk);
      check(
          csr.mode == MODE_FREE_RUN && loop_ops.size() == loads + 1 && loop_values[$] == free_load(
          FREQ_NOM + 42'd77), "the changed word is loaded on the return to FREE_RUN, once");
    end

    if (test == "quality") begin
      int other;
      other = port_or(2, 1);
      check(csr.own_quality == expected_quality(MODE_FREE_RUN, 0, 0), "quality after reset");
      master_ahead[0] = 300 * NS_RAW;
      repeat (3) send_time(0);
      check(csr.own_quality == 4'd15, "FREE_RUN ignores the port quality");
      propose(0);
      for (int n = 0; n < LOCK_SAMPLES; n++) begin
        msg_quality = QUAL_W'((n * 5) % 14);
        send_time(0);
        check(csr.own_quality == expected_quality(csr.mode, msg_quality, 0), $sformatf(
              "quality %0d in mode %s", msg_quality, csr.mode.name()));
      end
      check(csr.mode == MODE_TRACK, "TRACK reached");
      msg_quality = 4'd5;
      send_time(0);
      check(csr.own_quality == 4'd6, "TRACK adds one");
      msg_quality = 4'd0;
      master_ahead[other] = 700 * NS_RAW;
      send_time(other);
      check(csr.own_quality == 4'd6, "other ports do not set the quality");
      fail_source();
      repeat (50) @(posedge clk);
      check(csr.mode == MODE_HOLDOVER, "HOLDOVER");
      for (int fill = 0; fill <= 32; fill++) begin
        fill_level <= 6'(fill);
        repeat (3) @(posedge clk);
        check(csr.own_quality == expected_quality(MODE_HOLDOVER, 5, fill), $sformatf(
              "HOLDOVER quality with %0d blocks", fill));
      end
      send_time(other);
      check(csr.own_quality == expected_quality(MODE_HOLDOVER, 5, 32),
            "HOLDOVER keeps the last source quality");
    end

    if (test == "reset_mid") begin
      acquire_and_lock();
      master_ahead[0] = 350 * NS_RAW;
      @(posedge clk);
      queue.valid <= 1'b1;
      queue.data.port <= 3'd0;
      queue.data.msg.payload <= '0;
      queue.data.msg.stamp <= arrival(0);
      queue.data.msg.epoch <= bus.epoch;
      do @(posedge clk); while (!queue.ready);
      queue.valid <= 1'b0;
      wait (loop.req_valid);
      repeat (5) @(posedge clk);
      rst <= 1'b1;
      repeat (4) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      check(csr.mode == MODE_FREE_RUN && !csr.src_valid && csr.pbo == '0 && !csr.sw_step_busy,
            "reset in mid-traffic returns to FREE_RUN");
      @(posedge clk);
      check(csr.own_quality == 4'd15, "quality after reset");
      repeat (50) @(posedge clk);
      check(resp_words.size() == 1 && loop_ops[$] == LOOP_LOAD && loop_values[$] == free_load(
            csr.loop_cfg.free_freq), "only the free-run load follows the reset");
      for (int port = 0; port < NUM_PORTS; port++) sel.state[port] = PORT_STANDBY;
      send_time(0);
      check(last_upd_live && ev_outlier == 0, "tracker restarted by the reset");
      propose(0);
      check(csr.mode == MODE_ACQUIRE && csr.src_valid && csr.src_port == 0,
            "first selection after the reset");
      send_time(0);
      check(loop_ops[$] == LOOP_UPDATE && pd_u == sat_u(wrap(expected_e(0) - expected_pbo16())),
            "loop runs after the reset");
    end

    if (test == "stall") begin
      int words;
      int ops;
      time_msg_t held;
      step_t s;
      master_ahead[0] = 300 * NS_RAW;
      repeat (3) send_time(0);
      propose(0);
      repeat (LOCK_SAMPLES - 1) send_time(0);
      check(csr.mode == MODE_ACQUIRE, "one sample short of the lock");

      // The lock sample's word waits while its switch runs
      words = freq_words.size();
      ops = loop_ops.size();
      hold_freq = 1'b1;
      @(posedge clk);
      queue.valid <= 1'b1;
      queue.data.port <= 3'd0;
      held = '0;
      held.msg_type = MSG_TIME;
      held.ns = NS_W'(master_ns);
      held.sec_low = 4'(master_sec % 16);
      held.quality = 4'd2;
      held.identity = 4'd0;
      queue.data.msg.payload <= PAYLOAD_W'(held);
      queue.data.msg.stamp   <= arrival(0);
      queue.data.msg.epoch   <= bus.epoch;
      do @(posedge clk); while (!queue.ready);
      queue.valid <= 1'b0;
      advance_master();
      repeat (150) @(posedge clk);
      check(
          loop_ops.size() == ops + 2 && loop_ops[$] == LOOP_SWITCH && resp_words.size() == words + 2,
          "switch answered while the update word waits");
      check(ctl.freq_valid && ctl.freq == resp_words[words] && freq_words.size() == words,
            "update word held for the counter");
      hold_freq = 1'b0;
      repeat (40) @(posedge clk);
      check(
          freq_words.size() == words + 2 && freq_words[words] == resp_words[words] &&
              freq_words[words+1] == resp_words[words+1],
          "both words handed in order");
      check(csr.mode == MODE_TRACK, "TRACK after the stall");

      // A software step waits on step_ready; the queue stays closed
      s = '{sec: 48'sd3, ns: 30'd1_000, frac: '0};
      hold_step = 1'b1;
      request_step(s);
      queue.valid <= 1'b1;
      queue.data.port <= 3'd0;
      queue.data.msg.payload <= '0;
      queue.data.msg.stamp <= arrival(0);
      queue.data.msg.epoch <= bus.epoch;
      for (int n = 0; n < 150; n++) begin
        @(posedge clk);
        check(!queue.ready, "no message taken while the step waits");
      end
      check(ctl.step_valid && ctl.step == s && steps_taken == 0 && csr.sw_step_busy,
            "step held for the counter");
      hold_step = 1'b0;
      do @(posedge clk); while (!queue.ready);
      queue.valid <= 1'b0;
      check(steps_taken == 1 && last_step == s && !csr.sw_step_busy,
            "step taken once, adjustment done before the next message");
      check(gate_ops[$] == GATE_ADJUST, "trackers adjusted");
      repeat (20) @(posedge clk);
      check(ev_epoch_drop == 1, "message of the old epoch dropped");
      pbo_add(-(longint'(s.sec) * SEC_RAW + longint'(s.ns) * NS_RAW));
      send_time(0);
      check(csr.mode == MODE_TRACK && loop_values[$] == 300 * NS_RAW, "lock kept through the step");
    end

    // A failover that keeps the mode keeps the block and its pass flag. With LOCK_COUNT 16,
    // port 0 fills a passing block and 15 samples of the next, and the standby's first sample
    // after the failover ends that block and locks.
    if (test == "lock_failover") begin
      int standby;
      standby = port_or(3, 1);
      csr.loop_cfg.lock_count = 16'd16;
      master_ahead[0] = 300 * NS_RAW;
      repeat (3) send_time(0);
      propose(0);
      master_ahead[standby] = 1300 * NS_RAW;
      repeat (2) send_time(standby);
      repeat (31) send_time(0);
      check(csr.mode == MODE_ACQUIRE && ev_lock_gained == 0, "a block and 15 samples on port 0");
      fail_source();
      sel.prop_valid <= 1'b1;
      sel.prop_port  <= PORT_W'(standby);
      repeat (200) @(posedge clk);
      check(commit_count == 2 && csr.src_port == standby && csr.mode == MODE_ACQUIRE,
            "failover in ACQUIRE");
      pbo_add(wrap(expected_e(standby) - expected_e(0)));
      send_time(standby);
      check(pd_u == sat_u(wrap(expected_e(standby) - expected_pbo16())) && pd_u == 300 * NS_RAW,
            "sample of the new source continues u");
      check(csr.mode == MODE_TRACK && ev_lock_gained == 1,
            "32nd sample ends the second block and locks");
    end

    // The same for the unlock run. UNLOCK_COUNT 4, three samples above the unlock threshold on
    // port 0, a failover, then the standby's master moves by 3 us.
    if (test == "unlock_failover") begin
      int standby;
      standby = port_or(3, 1);
      acquire_and_lock();
      csr.loop_cfg.unlock_count = 16'd4;
      master_ahead[standby] = 1300 * NS_RAW;
      repeat (2) send_time(standby);
      master_ahead[0] = 3300 * NS_RAW;
      repeat (3) begin
        send_time(0);
        check(pd_u > 1000 * NS_RAW, "sample above the unlock threshold");
      end
      check(csr.mode == MODE_TRACK && ev_lock_lost == 0, "three samples above the threshold");
      fail_source();
      sel.prop_valid <= 1'b1;
      sel.prop_port  <= PORT_W'(standby);
      repeat (200) @(posedge clk);
      check(commit_count == 2 && csr.src_port == standby && csr.mode == MODE_TRACK,
            "failover in TRACK");
      master_ahead[standby] = 4300 * NS_RAW;
      send_time(standby);
      check(pd_u > 1000 * NS_RAW, "sample of the new source above the unlock threshold");
      check(csr.mode == MODE_ACQUIRE && ev_lock_lost == 1, "fourth sample of the run unlocks");
    end

    // A port disabled while its message is in the servo gets no selector update
    if (test == "disable_in_flight") begin
      int other;
      other = port_or(2, 1);
      send_time(other);
      check(upd_count == 1, "update for an enabled port");
      fork
        send_time(other);
        begin
          @(posedge clk iff pd.req_valid);
          sel.state[other] <= PORT_DISABLED;
        end
      join
      check(sample_req_count == 2, "the message was sampled");
      check(upd_count == 1, "no update once the port is DISABLED");
      sel.state[other] = PORT_STANDBY;
      send_time(other);
      check(upd_count == 2, "updates again once enabled");
    end

    // A master 2.2 s ahead and one 2.2 s behind, each taken by a first selection that
    // slews because the step threshold is at its top. e_pbo lies beyond the 48-bit range of
    // u, so the loop gets u saturated.
    if (test == "u_saturation") begin
      int behind;
      behind = port_or(5, 1);
      csr.loop_cfg.step_thr = '1;
      master_ahead[0] = 64'sd2_200_000_000 * NS_RAW;
      master_ahead[behind] = -64'sd2_200_000_000 * NS_RAW;
      repeat (3) send_time(0);
      check(pd_u == U_MAX && pd_u == sat_u(expected_e(0)), "u of a master 2.2 s ahead");
      repeat (3) send_time(behind);
      check(pd_u == U_MIN && pd_u == sat_u(expected_e(behind)), "u of a master 2.2 s behind");

      propose(0);
      check(csr.mode == MODE_ACQUIRE && csr.src_port == 0 && steps_taken == 0,
            "first selection slews");
      repeat (2) begin
        send_time(0);
        check(loop_ops[$] == LOOP_UPDATE && loop_values[$] == U_MAX,
              "loop gets u saturated at 2^47 - 1");
      end
      check(csr.mode == MODE_ACQUIRE, "no lock at the edge of u");

      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b0;
      repeat (100) @(posedge clk);
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b1;
      propose(behind);
      check(
          commit_count == 2 && csr.mode == MODE_ACQUIRE && csr.src_port == behind &&
                steps_taken == 0,
          "first selection of the port behind slews");
      repeat (2) begin
        send_time(behind);
        check(loop_ops[$] == LOOP_UPDATE && loop_values[$] == U_MIN,
              "loop gets u saturated at -2^47");
      end
    end

    // Lock blocks counted by hand. LOCK_THR is 0x01F4_FFF0 raw (just under 501 ns), whose
    // low half makes both products of n·LOCK_THR count. At LOCK_COUNT 4 a block passes when
    // |S| <= 4·EDGE, with EDGE = LOCK_THR / 16 = 2,052,095 raw, and at LOCK_COUNT 0 or 1 when
    // |u| <= EDGE. The last part takes LOCK_THR to 0xFFFF_FFF0 raw, so that sums and limits
    // reach the high segments. The lock comes on the last sample of a passing block that
    // follows a passing block.
    if (test == "lock_mean") begin
      localparam longint THR = 64'h01F4_FFF0;
      localparam longint EDGE = THR / 16;
      localparam longint WIDE_THR = 64'hFFFF_FFF0;
      localparam longint WIDE_EDGE = WIDE_THR / 16;
      localparam longint HALF = WIDE_THR / 2;
      check(EDGE * 16 == THR && EDGE == 2_052_095 && WIDE_EDGE * 16 == WIDE_THR,
            "testbench limits");
      csr.loop_cfg.lock_thr = DIST_W'(THR);
      csr.loop_cfg.lock_count = 16'd4;
      csr.loop_cfg.unlock_thr = 32'd1000 << 16;
      csr.loop_cfg.unlock_count = 16'd1;
      master_ahead[0] = 0;
      repeat (3) send_time(0);
      propose(0);
      check(csr.mode == MODE_ACQUIRE && steps_taken == 0 && csr.pbo == '0,
            "first selection, no step, PBO zero");

      // Every sample within LOCK_THR, but a mean of 100 ns, twice with a passing block between
      repeat (4) lock_sample(100 * NS_RAW, MODE_ACQUIRE, "mean 100 ns");
      lock_sample(400 * NS_RAW, MODE_ACQUIRE, "mean 7.5 ns");
      lock_sample(-380 * NS_RAW, MODE_ACQUIRE, "mean 7.5 ns");
      lock_sample(350 * NS_RAW, MODE_ACQUIRE, "mean 7.5 ns");
      lock_sample(-340 * NS_RAW, MODE_ACQUIRE, "mean 7.5 ns");
      repeat (4) lock_sample(100 * NS_RAW, MODE_ACQUIRE, "mean 100 ns after a pass");

      // 16·|S| equal to n·LOCK_THR passes, one raw unit more fails, on either side
      lock_edges(EDGE, "");
      repeat (3) lock_sample(-EDGE, MODE_ACQUIRE, "second block at the limit");
      lock_sample(-EDGE, MODE_TRACK, "second block at the limit");
      check(ev_lock_gained == 1 && switches == 1, "one lock, on the 32nd sample");

      // A sample at LOCK_THR, either sign, empties the block and clears the pass flag
      lock_sample(3000 * NS_RAW, MODE_ACQUIRE, "unlock");
      lock_sample(THR - 1, MODE_ACQUIRE, "samples just within LOCK_THR");
      lock_sample(-(THR - 1), MODE_ACQUIRE, "samples just within LOCK_THR");
      repeat (2) lock_sample(0, MODE_ACQUIRE, "samples just within LOCK_THR");
      repeat (2) lock_sample(0, MODE_ACQUIRE, "block emptied by +LOCK_THR");
      lock_sample(THR, MODE_ACQUIRE, "block emptied by +LOCK_THR");
      repeat (4) lock_sample(0, MODE_ACQUIRE, "pass after the emptied block");
      repeat (2) lock_sample(0, MODE_ACQUIRE, "block emptied by -LOCK_THR");
      lock_sample(-THR, MODE_ACQUIRE, "block emptied by -LOCK_THR");
      repeat (4) lock_sample(0, MODE_ACQUIRE, "pass after the emptied block");
      repeat (3) lock_sample(0, MODE_ACQUIRE, "second pass");
      lock_sample(0, MODE_TRACK, "second pass");
      check(ev_lock_gained == 2 && ev_lock_lost == 1, "second lock");

      // A passing block, then FREE_RUN and a new selection, which clear the pass flag
      lock_sample(3000 * NS_RAW, MODE_ACQUIRE, "unlock");
      repeat (4) lock_sample(0, MODE_ACQUIRE, "pass before FREE_RUN");
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b0;
      repeat (100) @(posedge clk);
      check(csr.mode == MODE_FREE_RUN, "FREE_RUN");
      @(posedge clk);
      csr.loop_cfg.servo_enable <= 1'b1;
      propose(0);
      check(csr.mode == MODE_ACQUIRE && commit_count == 2 && steps_taken == 0 && csr.pbo == '0,
            "selected again, no step, PBO zero");
      repeat (4) lock_sample(0, MODE_ACQUIRE, "first pass after the selection");
      repeat (3) lock_sample(0, MODE_ACQUIRE, "second pass after the selection");
      lock_sample(0, MODE_TRACK, "second pass after the selection");
      check(ev_lock_gained == 3, "third lock");

      // LOCK_COUNT 1: every sample is a block
      csr.loop_cfg.lock_count = 16'd1;
      lock_sample(3000 * NS_RAW, MODE_ACQUIRE, "unlock");
      lock_sample(EDGE, MODE_ACQUIRE, "LOCK_COUNT 1, 16·u at the limit");
      lock_sample(40 * NS_RAW, MODE_ACQUIRE, "LOCK_COUNT 1, 40 ns fails");
      lock_sample(-10 * NS_RAW, MODE_ACQUIRE, "LOCK_COUNT 1, pass");
      lock_sample(-EDGE, MODE_TRACK, "LOCK_COUNT 1, second pass");
      check(ev_lock_gained == 4, "fourth lock");

      // LOCK_COUNT 0 counts as 1
      csr.loop_cfg.lock_count = 16'd0;
      lock_sample(3000 * NS_RAW, MODE_ACQUIRE, "unlock");
      lock_sample(0, MODE_ACQUIRE, "LOCK_COUNT 0, pass");
      lock_sample(THR, MODE_ACQUIRE, "LOCK_COUNT 0, emptied by LOCK_THR");
      lock_sample(5 * NS_RAW, MODE_ACQUIRE, "LOCK_COUNT 0, pass");
      lock_sample(5 * NS_RAW, MODE_TRACK, "LOCK_COUNT 0, second pass");
      check(ev_lock_gained == 5 && ev_lock_lost == 4, "fifth lock");

      // Wide values at LOCK_COUNT 4. Samples stay within LOCK_THR / 2 of zero, so that the
      // gate accepts every one of them.
      csr.loop_cfg.lock_thr   = DIST_W'(WIDE_THR);
      csr.loop_cfg.lock_count = 16'd4;
      lock_sample(3000 * NS_RAW, MODE_ACQUIRE, "unlock");
      repeat (4) lock_sample(HALF, MODE_ACQUIRE, "sum of 2·LOCK_THR");
      repeat (4) lock_sample(-HALF, MODE_ACQUIRE, "sum of -2·LOCK_THR");
      repeat (4) lock_sample(-(longint'(1) <<< 30), MODE_ACQUIRE, "sum of -2^32, low half zero");
      lock_edges(WIDE_EDGE, "wide ");
      lock_sample(HALF, MODE_ACQUIRE, "wide second block at the limit");
      lock_sample(-HALF, MODE_ACQUIRE, "wide second block at the limit");
      lock_sample(2 * WIDE_EDGE, MODE_ACQUIRE, "wide second block at the limit");
      lock_sample(2 * WIDE_EDGE, MODE_TRACK, "wide second block at the limit");
      check(ev_lock_gained == 6 && ev_lock_lost == 5, "sixth lock");
    end

    // Seconds check across the 2^48 s wrap. The master runs from 0.3 s, and a software step
    // of -37.25 s takes our time to about 2^48 - 36.95 s with PBO at +37.25 s, so the
    // master's seconds and our estimate agree modulo 2^48.
    if (test == "seconds_wrap") begin
      step_t s;
      longint total;
      int adjusts;
      master_sec = 0;
      master_ns  = 300_000_000;
      acquire_and_lock();
      repeat (2) send_seconds(0, master_sec);
      check(steps_taken == 0, "no seconds step before the wrap");

      s = '{sec: -48'sd38, ns: 30'd750_000_000, frac: '0};
      total = longint'(s.sec) * SEC_RAW + longint'(s.ns) * NS_RAW;
      request_step(s);
      repeat (200) @(posedge clk);
      check(steps_taken == 1 && last_step == s && !csr.sw_step_busy, "software step taken");
      pbo_add(-total);
      check(longint'(csr.pbo.sec) == 37 && csr.pbo.ns == 30'd250_000_000, "PBO at +37.25 s");
      check(arrival(0).sec > 48'hffff_ffff_ff00, "arrival stamps just below 2^48 s");
      send_time(0);
      check(csr.mode == MODE_TRACK && loop_values[$] == 300 * NS_RAW, "lock kept through the step");

      adjusts = 0;
      foreach (gate_ops[n]) if (gate_ops[n] == GATE_ADJUST) adjusts++;
      for (int n = 0; n < 6; n++) begin
        check(expected_k(0, master_sec) == 0, "testbench k across the wrap");
        send_seconds(0, master_sec);
      end
      repeat (100) @(posedge clk);
      check(steps_taken == 1 && ev_step == 1 && ev_seconds_step == 0 && !ctl.step_valid,
            "no step from the seconds check across the wrap");
      foreach (gate_ops[n]) if (gate_ops[n] == GATE_ADJUST) adjusts--;
      check(adjusts == 0, "no GATE_ADJUST from the seconds check");

      // A real mismatch of one 16 s period across the wrap still steps
      check(expected_k(0, master_sec - 16) == -1, "testbench k of the mismatch");
      repeat (2) send_seconds(0, (master_sec - 16) & ((longint'(1) <<< SEC_W) - 1));
      check(
          steps_taken == 2 && last_step.sec == -48'sd16 && last_step.ns == 0 &&
                last_step.frac == 0 && ev_seconds_step == 1,
          "two agreeing mismatches step -16 s");
      check(expected_k(0, master_sec - 16) == 0, "testbench k after the step");
      repeat (2) send_seconds(0, (master_sec - 16) & ((longint'(1) <<< SEC_W) - 1));
      check(steps_taken == 2, "seconds agree after the step");
      send_time(0);
      check(loop_values[$] == 300 * NS_RAW, "e unchanged modulo 16 s");
    end

    drain_words();
    check(freq_words == resp_words, "every loop response handed to the counter once, in order");
    repeat (20) @(posedge clk);
    if (checks == 0 || failures != 0) begin
      $display("TEST FAILED: %0d checks, %0d failures", checks, failures);
      $fatal(1, "test %s failed", test);
    end
    $display("TEST PASSED: %s at %0d ports, %0d checks", test, NUM_PORTS, checks);
    $finish;
  end

endmodule
