// Build-out tests: delayed messages at returns and first selections, repeated failovers

localparam int BUILDOUT_RATE_LOG2 = 16;
localparam real BUILDOUT_LIMIT_PS = 4000.0;

// Arrival watch of the build-out tests

longint buildout_last_tick = -1;
longint buildout_arrival_count[PORTS];
longint buildout_last_arrival[PORTS];

// Time messages are counted at their valid cycle, which is when the ingress can act on them
task automatic buildout_watch();
  foreach (buildout_arrival_count[p]) begin
    buildout_arrival_count[p] = 0;
    buildout_last_arrival[p]  = -1;
  end
  fork
    forever begin
      @(negedge clk);
      if (dut.ticks.upd_tick) buildout_last_tick = cycle;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rx_valid[p] && !rx_error[p] && rx_channel[p] == 8'(TIME_CHANNEL) &&
            rx_payload[p][63:62] == 2'd0) begin
          buildout_arrival_count[p]++;
          buildout_last_arrival[p] = cycle;
        end
      end
    end
  join_none
endtask

task automatic buildout_next_arrival(input int port, output longint at);
  longint count = buildout_arrival_count[port];
  while (buildout_arrival_count[port] == count) @(negedge clk);
  at = buildout_last_arrival[port];
endtask

// Full PBO in 2^-16 ns, read low word first so that the other words come from its snapshot
task automatic buildout_read_pbo(output wide_t pbo);
  logic [31:0] frac;
  logic [31:0] ns;
  logic [31:0] sec_low;
  logic [31:0] sec_high;
  logic signed [48:0] seconds;
  reg_read(REG_PBO_FRAC, frac);
  reg_read(REG_PBO_NS, ns);
  reg_read(REG_PBO_SEC_LO, sec_low);
  reg_read(REG_PBO_SEC_HI, sec_high);
  check(
      frac[31:16] == 16'd0 && ns[31:30] == 2'b00 && ns < 32'd1_000_000_000 &&
            sec_high[31:16] == {16{sec_high[16]}},
      $sformatf(
      "PBO words 0x%08x 0x%08x 0x%08x 0x%08x out of their fields", frac, ns, sec_low, sec_high));
  seconds = {sec_high[16:0], sec_low};
  pbo = wide_t'(seconds) * (SECOND_UNITS >>> 24) + (wide_t'(ns[29:0]) <<< 16) + wide_t'(frac[15:0]);
endtask

// Returns with delayed messages
//
// The n-th message after the port enters QUALIFYING is the tracker's n-th sample after its
// restart only if no message is still on its way through the ingress and the servo when
// the restart comes. We therefore start an outage only while the arrivals sit well clear
// of the update tick. The phase drifts by about 0.37 cycles per update against the
// ticks, so at most about a thousand updates are spent waiting.
localparam int RETURN_GUARD_BEFORE = 256;
localparam int RETURN_GUARD_AFTER = 16;
localparam int RETURN_GUARD_MARGIN = 40;
localparam int RETURN_SETTLE = 20;
localparam int RETURN_SPAN = 200;

task automatic return_wait_clear_phase(input string test, input int port);
  real period = 600.0e6 / real'(longint'(1) << BUILDOUT_RATE_LOG2);
  longint at;
  longint phase;
  int waited = 0;
  forever begin
    buildout_next_arrival(port, at);
    phase = at - buildout_last_tick;
    if (phase >= RETURN_GUARD_AFTER + 1 + RETURN_GUARD_MARGIN &&
        real'(phase) <= period + 1.0 - real'(RETURN_GUARD_BEFORE + RETURN_GUARD_MARGIN)) begin
      break;
    end
    waited++;
    if (waited > 1200) give_up({test, ": arrivals never left the tick's guard band"});
  end
  if (waited > 0) $display("%s: waited %0d updates for the arrival phase", test, waited);
endtask

// Messages first_position and second_position (0 for none) of the port's next
// qualification leave late by delay_ns. Message k is planned about 256 cycles before it
// leaves, which is well after message k - 1 has arrived even when that one was late, so
// each delay is set up once the message before it is in.
task automatic delay_in_qualification(input int port, input int first_position,
                                      input int second_position, input real delay_ns,
                                      input string what, output longint standby_count);
  real period = 600.0e6 / real'(longint'(1) << BUILDOUT_RATE_LOG2);
  real delay_cycles = delay_ns / CYCLE_NS;
  link_cfg link = links[port];
  int last = second_position > first_position ? second_position : first_position;
  longint qualify_cycle;
  longint first_count;
  longint at;
  longint on_time_at = 0;
  int on_time_number = 0;
  int delayed_before;
  real late_cycles;

  while (dut.sel.state[port] != PORT_QUALIFYING) @(negedge clk);
  qualify_cycle = cycle;
  first_count   = buildout_arrival_count[port];
  check(qualify_cycle - buildout_last_arrival[port] > RETURN_GUARD_BEFORE, $sformatf(
        "%s: a message arrived %0d cycles before QUALIFYING",
        what,
        qualify_cycle - buildout_last_arrival[port]
        ));

  for (int number = 1; number <= last; number++) begin
    bit late = number == first_position || number == second_position;
    if (late) begin
      delayed_before = link.delayed;
      link.delay_min_ns = delay_ns;
      link.delay_max_ns = delay_ns;
      link.delay_run_limit = 0;
      link.on_time_next = 0;
      link.delay_pct = 100.0;
      while (link.delayed == delayed_before) @(negedge clk);
      link.delay_pct = 0.0;
    end

    buildout_next_arrival(port, at);
    if (number == 1) begin
      check(at - qualify_cycle > RETURN_GUARD_AFTER, $sformatf(
            "%s: first message %0d cycles after QUALIFYING", what, at - qualify_cycle));
    end

    // A delayed message must arrive in its place, late by the delay against the last
    // message that left on time
    if (late) begin
      late_cycles = real'(at - on_time_at) - real'(number - on_time_number) * period;
      check(
          buildout_arrival_count[port] - first_count == number &&
                late_cycles >= delay_cycles - 16.0 && late_cycles <= delay_cycles + 16.0,
          $sformatf(
          "%s: message %0d arrived %.0f cycles late",
          what,
          buildout_arrival_count[port] - first_count,
          late_cycles
          ));
    end else begin
      on_time_at = at;
      on_time_number = number;
    end
  end

  while (!(dut.sel.state[port] inside {PORT_STANDBY, PORT_SELECTED})) @(negedge clk);
  standby_count = buildout_arrival_count[port] - first_count;
endtask

// Messages of a qualification up to STANDBY with messages first and second (0 for none)
// late by one delay. A late message that anchors a new run of the tracker is not live and
// starts the count of QUALIFY (8) live messages again, and a late message right after it
// joins that run and is live.
function automatic longint expected_standby(input int first_position, input int second_position);
  int restart = first_position;
  if (second_position > first_position + 1) restart = second_position;
  return longint'(restart + 8);
endfunction

task automatic return_outage(input string test, input int port, input int first_position,
                             input int second_position, input real delay_ns,
                             input te_stats all);
  link_cfg link = links[port];
  bit reached;
  real before_ps;
  real te_ps;
  real at_settle_ps = 0.0;
  te_stats window = new(BUILDOUT_LIMIT_PS);
  real worst_early_ps = 0.0;
  longint standby_count = -1;
  string what = second_position == 0 ?
      $sformatf("%s: message %0d delayed %.0f ns", test, first_position, delay_ns) :
      $sformatf("%s: messages %0d and %0d delayed %.0f ns", test, first_position,
                second_position, delay_ns);

  return_wait_clear_phase(test, port);
  check(dut.csr.mode == MODE_TRACK, {what, ": not in TRACK before the outage"});
  mean_te(16, before_ps);

  link.send = 1'b0;
  wait_mode(MODE_HOLDOVER, 16, reached);
  if (!reached) give_up({what, ": HOLDOVER never entered"});
  link.send = 1'b1;

  fork
    // Time error from the return on
    for (int update = 1; update < RETURN_SETTLE + RETURN_SPAN; update++) begin
      next_te(te_ps);
      if (update < RETURN_SETTLE) begin
        worst_early_ps = te_ps > worst_early_ps ? te_ps : worst_early_ps;
        worst_early_ps = -te_ps > worst_early_ps ? -te_ps : worst_early_ps;
      end else begin
        if (update == RETURN_SETTLE) at_settle_ps = te_ps;
        window.add(te_ps);
        all.add(te_ps);
      end
    end

    begin
      delay_in_qualification(port, first_position, second_position, delay_ns, what,
                             standby_count);
      wait_state(port, PORT_SELECTED, 4, reached);
    end
  join

  check(standby_count == expected_standby(first_position, second_position), $sformatf(
        "%s: port qualified after %0d messages, %0d expected",
        what,
        standby_count,
        expected_standby(first_position, second_position)
        ));
  $display(
      "%s: TE %.3f ns before, worst %.3f ns in the first %0d updates, %.3f ns at update %0d, worst %.3f ns and mean %.3f ns over the next %0d",
      what, before_ps / 1000.0, worst_early_ps / 1000.0, RETURN_SETTLE - 1, at_settle_ps / 1000.0,
      RETURN_SETTLE, window.worst / 1000.0, window.sum / real'(window.total) / 1000.0,
      window.total);
  check(window.in_limit == window.total, $sformatf(
        "%s: %0d of %0d updates from update %0d outside +/-4 ns, worst %.3f ns",
        what,
        window.total - window.in_limit,
        window.total,
        RETURN_SETTLE,
        window.worst / 1000.0
        ));
endtask

// One gain set for both modes, and a hold-off of 4 updates
task automatic buildout_program(input bit free_at_master);
  real kp;
  real ki;
  program_rate(BUILDOUT_RATE_LOG2);
  loop_gains(BUILDOUT_RATE_LOG2, TRACK_FRACTION, TRACK_ZETA, kp, ki);
  reg_write(REG_KP_ACQ, gain_word(kp));
  reg_write(REG_KI_ACQ, gain_word(ki));
  reg_write(REG_KP_TRK, gain_word(kp));
  reg_write(REG_KI_TRK, gain_word(ki));
  reg_write(REG_SEL_TIMERS, {16'd64, 16'd4});
  if (free_at_master) program_free_word(40.0);
endtask

// One clean +40 ppm master, tracked until the holdover memory's 8,192-update window has
// left the acquisition behind. The loop reaches TRACK while its integrator still climbs,
// and a fit over those blocks would drift the first holdover by a few nanoseconds.
task automatic return_start(input string test, input bit free_at_master);
  bit locked;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  links[0].rate_log2 = BUILDOUT_RATE_LOG2;
  links[0].jitter_ns = 0.0;
  u_trace.reference  = 0;

  buildout_program(free_at_master);
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  buildout_watch();
  lock_on(0, locked);
  if (!locked) give_up({test, ": no lock on port 0"});
  wait_ticks(8192 + SETTLE_UPDATES);
endtask

// The master returns after each holdover with one message of its new qualification
// 3 us late, for n = 2 to 6, then the same with 300 ns
task automatic test_return_delayed();
  localparam int POSITIONS[5] = '{2, 3, 4, 5, 6};
  localparam real DELAYS_NS[2] = '{3000.0, 300.0};
  te_stats all = new(BUILDOUT_LIMIT_PS);
  cycle_limit = 250_000_000;
  return_start("return_delayed", 1'b0);

  foreach (DELAYS_NS[d]) begin
    foreach (POSITIONS[i]) return_outage("return_delayed", 0, POSITIONS[i], 0, DELAYS_NS[d], all);
  end

  $display("return_delayed: %0d outages, %0d of %0d updates within +/-4 ns, worst %.3f ns",
           links[0].delayed, all.in_limit, all.total, all.worst / 1000.0);
  check(links[0].delayed == 10, $sformatf(
        "return_delayed: %0d messages delayed, 10 planned", links[0].delayed));
  check(links[0].bumped == 0, $sformatf(
        "return_delayed: %0d timed messages held back by other traffic", links[0].bumped));
  finish_test();
endtask

// Pairs of delayed messages in a qualification of eight. A warm-up that let the first
// delayed sample widen the threshold fully would take the second one of each pair into
// the offset mean. Pairs such as (2, 6) are left out, because there the threshold would
// have narrowed again before the second message.
localparam int TWO_DELAYED_PAIRS = 7;
localparam int TWO_DELAYED_FIRST[TWO_DELAYED_PAIRS] = '{2, 2, 3, 4, 4, 5, 6};
localparam int TWO_DELAYED_SECOND[TWO_DELAYED_PAIRS] = '{3, 5, 6, 5, 7, 6, 7};
localparam real TWO_DELAYED_NS[2] = '{3000.0, 300.0};

// The master returns after each holdover with two messages of its new qualification late
task automatic test_return_two_delayed();
  te_stats all = new(BUILDOUT_LIMIT_PS);
  cycle_limit = 300_000_000;
  return_start("return_two_delayed", 1'b1);

  foreach (TWO_DELAYED_NS[d]) begin
    for (int i = 0; i < TWO_DELAYED_PAIRS; i++) begin
      return_outage("return_two_delayed", 0, TWO_DELAYED_FIRST[i], TWO_DELAYED_SECOND[i],
                    TWO_DELAYED_NS[d], all);
    end
  end

  $display(
      "return_two_delayed: %0d outages, %0d of %0d updates within +/-4 ns, worst %.3f ns, mean %.3f ns",
      links[0].delayed / 2, all.in_limit, all.total, all.worst / 1000.0,
      all.sum / real'(all.total) / 1000.0);
  check(links[0].delayed == 4 * TWO_DELAYED_PAIRS, $sformatf(
        "return_two_delayed: %0d messages delayed, %0d planned",
        links[0].delayed,
        4 * TWO_DELAYED_PAIRS
        ));
  check(links[0].bumped == 0, $sformatf(
        "return_two_delayed: %0d timed messages held back by other traffic", links[0].bumped));
  finish_test();
endtask

// First selections with two delayed messages
//
// The port is enabled from DISABLED with the servo enabled in FREE_RUN, and the first
// selection steps our time by the new port's offset mean. Right after that step our time
// must be within 4 ns of the master's, the bound of the build-out tests, which holds the
// rounding of arrivals to whole cycles. The links have no jitter and FREE_FREQ runs our
// time at the master's rate, so neither adds to it. What the loop does between the step
// and the time error sample is added. With the gains of the gain rule as phase per
// update, kp = 2 zeta omega and ki = omega^2 (about 1.7% and 0.014% here), n updates with
// inputs up to |u| move our time by at most n * (kp + n * ki) * |u|.
localparam real FIRST_SHIFT_NS = 2.0e6;
localparam int FIRST_ENABLE_AFTER = 1000;

task automatic first_selection(input int first_position, input int second_position,
                               input real delay_ns, input real proportional,
                               input real integral, input te_stats all);
  bit stepped = 1'b0;
  longint standby_count = -1;
  longint at;
  longint step_sec = 0;
  longint step_ns = 0;
  int updates = 0;
  real largest_u_ps = 0.0;
  real allowance_ps;
  real te_ps = 0.0;
  int ticks = 0;
  int te_before;
  string what = $sformatf("first_two_delayed: messages %0d and %0d delayed %.0f ns",
                          first_position, second_position, delay_ns);

  // The port is enabled between two arrivals, far from both
  buildout_next_arrival(0, at);
  while (cycle < at + FIRST_ENABLE_AFTER) @(posedge clk);

  fork
    delay_in_qualification(0, first_position, second_position, delay_ns, what, standby_count);
    program_port(0, 0);

    // The step of the first selection, then the loop updates up to the next time error
    begin
      while (!dut.time_bus.step_valid && ticks < 64) begin
        @(negedge clk);
        if (dut.ticks.upd_tick) ticks++;
      end
      if (dut.time_bus.step_valid) begin
        stepped  = 1'b1;
        step_sec = longint'($signed(dut.time_bus.step.sec));
        step_ns  = longint'(dut.time_bus.step.ns);
        repeat (4) @(negedge clk);
        te_before = u_trace.te_count;
        while (u_trace.te_count == te_before) begin
          if (dut.loop.req_valid && dut.loop.req_op == LOOP_UPDATE) begin
            real u_ps = real'(longint'(dut.loop.req_u)) / TWO_16 * 1000.0;
            updates++;
            if (u_ps > largest_u_ps || -u_ps > largest_u_ps) begin
              largest_u_ps = u_ps < 0.0 ? -u_ps : u_ps;
            end
          end
          @(negedge clk);
        end
        te_ps = u_trace.te_ps;
      end
    end
  join

  if (!stepped) give_up({what, ": no step within 64 updates of the enable"});
  check(standby_count == expected_standby(first_position, second_position), $sformatf(
        "%s: port qualified after %0d messages, %0d expected",
        what,
        standby_count,
        expected_standby(first_position, second_position)
        ));
  check(dut.sel.state[0] == PORT_SELECTED && dut.csr.mode == MODE_ACQUIRE, $sformatf(
        "%s: port state %s and mode %s after the step",
        what,
        dut.sel.state[0].name(),
        dut.csr.mode.name()
        ));

  allowance_ps = real'(updates) * (proportional + real'(updates) * integral) * largest_u_ps;
  all.add(te_ps);
  $display(
      "%s: stepped %0d s %0d ns, TE %.3f ns after %0d loop updates with |u| up to %.3f ns, limit %.3f ns",
      what, step_sec, step_ns, te_ps / 1000.0, updates, largest_u_ps / 1000.0,
      (BUILDOUT_LIMIT_PS + allowance_ps) / 1000.0);
  check(te_ps <= BUILDOUT_LIMIT_PS + allowance_ps && te_ps >= -BUILDOUT_LIMIT_PS - allowance_ps,
        $sformatf(
        "%s: TE %.3f ns right after the step, limit +/-%.3f ns",
        what,
        te_ps / 1000.0,
        (BUILDOUT_LIMIT_PS + allowance_ps) / 1000.0
        ));
endtask

// Between selections the servo goes back to FREE_RUN, the port is disabled and the
// master's time moves 2 ms ahead or back, so that every first selection steps
task automatic test_first_two_delayed();
  real phase_per_lsb = 600.0e6 / real'(longint'(1) << BUILDOUT_RATE_LOG2) / 16777216.0;
  real kp;
  real ki;
  bit reached;
  int number = 0;
  te_stats all = new(BUILDOUT_LIMIT_PS);
  cycle_limit = 10_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  links[0].rate_log2 = BUILDOUT_RATE_LOG2;
  links[0].jitter_ns = 0.0;
  u_trace.reference  = 0;

  buildout_program(1'b1);
  loop_gains(BUILDOUT_RATE_LOG2, TRACK_FRACTION, TRACK_ZETA, kp, ki);
  reg_write(REG_CTRL, 1);
  buildout_watch();

  foreach (TWO_DELAYED_NS[d]) begin
    for (int i = 0; i < TWO_DELAYED_PAIRS; i++) begin
      if (number > 0) begin
        reg_write(REG_CTRL, 0);
        wait_mode(MODE_FREE_RUN, 4, reached);
        if (!reached) give_up("first_two_delayed: no FREE_RUN after the servo was disabled");
        reg_write(port_reg(0, REG_PORT_CTRL), {8'd8, 4'd8, 4'd0, 8'(TIME_CHANNEL), 8'd0});
        wait_state(0, PORT_DISABLED, 4, reached);
        links[0].send = 1'b0;
        wait_ticks(2);
        links[0].master.step(real'(cycle), number % 2 == 1 ? FIRST_SHIFT_NS : -FIRST_SHIFT_NS);
        links[0].send = 1'b1;
        reg_write(REG_CTRL, 1);
      end
      first_selection(TWO_DELAYED_FIRST[i], TWO_DELAYED_SECOND[i], TWO_DELAYED_NS[d],
                      kp * phase_per_lsb, ki * phase_per_lsb, all);
      number++;
    end
  end

  $display("first_two_delayed: %0d first selections, %0d within +/-4 ns, worst %.3f ns",
           all.total, all.in_limit, all.worst / 1000.0);
  check(links[0].delayed == 4 * TWO_DELAYED_PAIRS, $sformatf(
        "first_two_delayed: %0d messages delayed, %0d planned",
        links[0].delayed,
        4 * TWO_DELAYED_PAIRS
        ));
  check(links[0].bumped == 0, $sformatf(
        "first_two_delayed: %0d timed messages held back by other traffic", links[0].bumped));
  finish_test();
endtask

// Repeated failovers between two masters 1,003 ns apart

// About five minutes of the simulator at 500,000 cycles per second
localparam longint FAILOVER_CYCLES = 150_000_000;
localparam real FAILOVER_OFFSET_NS = 1003.0;
localparam int FAILOVER_STANDBY = 100;

task automatic failover_once(input int from, input int to, input int number, inout real sum_sq,
                             inout real worst, inout int worst_number);
  bit reached;
  int ticks_to_select = 0;
  wide_t pbo_before;
  wide_t pbo_after;
  real expected_ns = to == 1 ? FAILOVER_OFFSET_NS : -FAILOVER_OFFSET_NS;
  real move_ns;

  buildout_read_pbo(pbo_before);
  links[from].send = 1'b0;
  wait_state(from, PORT_FAILED, 8, reached);
  if (!reached) give_up($sformatf("failover_repeat %0d: port %0d never failed", number, from));
  while (dut.sel.state[to] != PORT_SELECTED && ticks_to_select <= 8) begin
    @(posedge clk);
    if (dut.ticks.upd_tick) ticks_to_select++;
  end
  check(dut.sel.state[to] == PORT_SELECTED && ticks_to_select <= 4, $sformatf(
        "failover_repeat %0d: port %0d selected %0d updates after port %0d failed",
        number,
        to,
        ticks_to_select,
        from
        ));
  check(dut.csr.mode inside {MODE_ACQUIRE, MODE_TRACK}, $sformatf(
        "failover_repeat %0d: mode %s after the failover", number, dut.csr.mode.name()));
  wait_ticks(2);
  buildout_read_pbo(pbo_after);

  move_ns = real'(pbo_after - pbo_before) / TWO_16 - expected_ns;
  sum_sq += move_ns * move_ns;
  if (move_ns > worst || -move_ns > worst) begin
    worst = move_ns < 0.0 ? -move_ns : move_ns;
    worst_number = number;
  end
  $display("failover_repeat %0d: port %0d to %0d after %0d updates, PBO moved %.3f ns, %.3f ns off",
           number, from, to, ticks_to_select, real'(pbo_after - pbo_before) / TWO_16, move_ns);
  check(move_ns <= 4.0 && move_ns >= -4.0, $sformatf(
        "failover_repeat %0d: PBO moved %.3f ns, expected %.0f ns within 4 ns",
        number,
        real'(pbo_after - pbo_before) / TWO_16,
        expected_ns
        ));
endtask

// The preferred master is lost 60 updates after the servo starts, then the masters take
// turns: the failed link returns, stands by for 100 updates, and the selected one fails
task automatic test_failover_repeat();
  bit reached;
  longint start;
  int selected = 0;
  int count = 0;
  real sum_sq = 0.0;
  real worst = 0.0;
  int worst_number = 0;
  int away;
  cycle_limit = FAILOVER_CYCLES + 30_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  start_master(1, START_SEC, START_NS + FAILOVER_OFFSET_NS, 40.0, 0.0, 2);
  links[1].master.base_cycle = links[0].master.base_cycle;
  links[1].path_delay_ns = 800.0;
  foreach (links[p]) if (links[p] != null) links[p].rate_log2 = BUILDOUT_RATE_LOG2;
  u_trace.reference = 0;

  program_rate(BUILDOUT_RATE_LOG2);
  program_gains(BUILDOUT_RATE_LOG2, 1.0 / 64.0, 1.0 / 64.0);
  reg_write(REG_SEL_CTRL, {8'h00, 4'h1, 4'hE, 8'd3, 8'd4});
  program_port(0, 0);
  program_port(1, 1);

  // Both ports stand by before the servo starts, so the preferred one is selected first
  wait_state(0, PORT_STANDBY, 16, reached);
  if (!reached) give_up("failover_repeat: port 0 never qualified");
  wait_state(1, PORT_STANDBY, 16, reached);
  if (!reached) give_up("failover_repeat: port 1 never qualified");
  reg_write(REG_CTRL, 1);
  start = cycle;
  wait_ticks(60);
  check(dut.sel.state[0] == PORT_SELECTED, "failover_repeat: port 0 not selected at update 60");

  while (count == 0 || cycle - start < FAILOVER_CYCLES) begin
    int standby = 1 - selected;
    count++;
    failover_once(selected, standby, count, sum_sq, worst, worst_number);
    links[selected].send = 1'b1;
    wait_state(selected, PORT_STANDBY, 32 + 4 + 16, reached);
    if (!reached) give_up($sformatf("failover_repeat: port %0d never qualified again", selected));
    away = 0;
    repeat (FAILOVER_STANDBY) begin
      wait_ticks(1);
      if (dut.sel.state[selected] != PORT_STANDBY || dut.sel.state[standby] != PORT_SELECTED) begin
        away++;
      end
    end
    check(away == 0, $sformatf(
          "failover_repeat %0d: port %0d out of STANDBY or port %0d out of SELECTED on %0d of %0d updates",
          count,
          selected,
          standby,
          away,
          FAILOVER_STANDBY
          ));
    selected = standby;
  end

  $display(
      "failover_repeat: %0d failovers, PBO move off the masters' offset by %.3f ns rms, worst %.3f ns (failover %0d)",
      count, $sqrt(sum_sq / real'(count)), worst, worst_number);
  finish_test();
endtask
