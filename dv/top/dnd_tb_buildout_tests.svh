// Build-out tests: a return with one delayed message, and repeated failovers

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

// Return with a delayed message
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

task automatic return_wait_clear_phase(input int port);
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
    if (waited > 1200) give_up("return_delayed: arrivals never left the tick's guard band");
  end
  if (waited > 0) $display("return_delayed: waited %0d updates for the arrival phase", waited);
endtask

task automatic return_outage(input int port, input int position, input real delay_ns,
                             input te_stats all);
  real period = 600.0e6 / real'(longint'(1) << BUILDOUT_RATE_LOG2);
  real delay_cycles = delay_ns / CYCLE_NS;
  link_cfg link = links[port];
  bit reached;
  real before_ps;
  real te_ps;
  real at_settle_ps = 0.0;
  te_stats window = new(BUILDOUT_LIMIT_PS);
  real worst_early_ps = 0.0;
  longint qualify_cycle;
  longint first_count;
  longint previous_at;
  longint delayed_at;
  real late_cycles;
  longint standby_count = -1;
  int delayed_before;
  string what = $sformatf("return_delayed: message %0d delayed %.0f ns", position, delay_ns);

  return_wait_clear_phase(port);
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

    // The n-th message of the new qualification leaves late
    begin
      while (dut.sel.state[port] != PORT_QUALIFYING) @(negedge clk);
      qualify_cycle = cycle;
      first_count   = buildout_arrival_count[port];
      check(qualify_cycle - buildout_last_arrival[port] > RETURN_GUARD_BEFORE, $sformatf(
            "%s: a message arrived %0d cycles before QUALIFYING",
            what,
            qualify_cycle - buildout_last_arrival[port]
            ));
      while (buildout_arrival_count[port] - first_count < position - 1) @(negedge clk);
      previous_at = buildout_last_arrival[port];
      if (position == 2) begin
        check(previous_at - qualify_cycle > RETURN_GUARD_AFTER, $sformatf(
              "%s: first message %0d cycles after QUALIFYING", what, previous_at - qualify_cycle));
      end

      delayed_before = link.delayed;
      link.delay_min_ns = delay_ns;
      link.delay_max_ns = delay_ns;
      link.delay_run_limit = 0;
      link.on_time_next = 0;
      link.delay_pct = 100.0;
      while (link.delayed == delayed_before) @(negedge clk);
      link.delay_pct = 0.0;

      // The delayed message must be the next one to arrive, late by the delay
      buildout_next_arrival(port, delayed_at);
      late_cycles = real'(delayed_at - previous_at) - period;
      check(
          buildout_arrival_count[port] - first_count == position &&
                late_cycles >= delay_cycles - 16.0 && late_cycles <= delay_cycles + 16.0,
          $sformatf(
          "%s: message %0d arrived %.0f cycles late",
          what,
          buildout_arrival_count[port] - first_count,
          late_cycles
          ));

      while (!(dut.sel.state[port] inside {PORT_STANDBY, PORT_SELECTED})) @(negedge clk);
      standby_count = buildout_arrival_count[port] - first_count;
      wait_state(port, PORT_SELECTED, 4, reached);
    end
  join

  check(standby_count == 8, $sformatf(
        "%s: port qualified after %0d messages, QUALIFY is 8", what, standby_count));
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

// A clean +40 ppm master returns after each holdover with one message of its new
// qualification 3 us late, for n = 2 to 6, then the same with 300 ns
task automatic test_return_delayed();
  localparam int POSITIONS[5] = '{2, 3, 4, 5, 6};
  localparam real DELAYS_NS[2] = '{3000.0, 300.0};
  bit locked;
  real kp;
  real ki;
  te_stats all = new(BUILDOUT_LIMIT_PS);
  cycle_limit = 250_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  links[0].rate_log2 = BUILDOUT_RATE_LOG2;
  links[0].jitter_ns = 0.0;
  u_trace.reference  = 0;

  // One gain set for both modes, and a hold-off of 4 updates
  program_rate(BUILDOUT_RATE_LOG2);
  loop_gains(BUILDOUT_RATE_LOG2, TRACK_FRACTION, TRACK_ZETA, kp, ki);
  reg_write(REG_KP_ACQ, gain_word(kp));
  reg_write(REG_KI_ACQ, gain_word(ki));
  reg_write(REG_KP_TRK, gain_word(kp));
  reg_write(REG_KI_TRK, gain_word(ki));
  reg_write(REG_SEL_TIMERS, {16'd64, 16'd4});
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  buildout_watch();
  lock_on(0, locked);
  if (!locked) give_up("return_delayed: no lock on port 0");

  // Track until the holdover memory's 8,192-update window has left the acquisition
  // behind. The loop reaches TRACK while its integrator still climbs, and a fit over those
  // blocks would drift the first holdover by a few nanoseconds.
  wait_ticks(8192 + SETTLE_UPDATES);

  foreach (DELAYS_NS[d]) begin
    foreach (POSITIONS[i]) return_outage(0, POSITIONS[i], DELAYS_NS[d], all);
  end

  $display("return_delayed: %0d outages, %0d of %0d updates within +/-4 ns, worst %.3f ns",
           links[0].delayed, all.in_limit, all.total, all.worst / 1000.0);
  check(links[0].delayed == 10, $sformatf(
        "return_delayed: %0d messages delayed, 10 planned", links[0].delayed));
  check(links[0].bumped == 0, $sformatf(
        "return_delayed: %0d timed messages held back by other traffic", links[0].bumped));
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
