// Delayed messages after a real step and in a recently qualified standby

localparam real STANDBY_LATE_NS = 3000.0;
localparam real STANDBY_MASTER_PPM = 40.0;
localparam real STANDBY_JITTER_NS = 8.0;

// Loop activity of the current window

int     window_updates = 0;
longint window_u_low = 0;
longint window_u_high = 0;
longint window_first_word = -1;
int     window_bus_steps = 0;

function automatic void clear_window();
  window_updates = 0;
  window_u_low = 0;
  window_u_high = 0;
  window_first_word = -1;
endfunction

task automatic watch_window();
  forever begin
    @(negedge clk);
    if (dut.loop.req_valid && dut.loop.req_op == LOOP_UPDATE) begin
      longint u = longint'(dut.loop.req_u);
      if (window_updates == 0 || u < window_u_low) window_u_low = u;
      if (window_updates == 0 || u > window_u_high) window_u_high = u;
      window_updates++;
    end
    if (dut.counter_ctl.freq_valid && dut.counter_ctl.freq_ready && window_updates > 0 &&
        window_first_word < 0) begin
      window_first_word = cycle;
    end
    if (dut.time_bus.step_valid) window_bus_steps++;
  end
endtask

function automatic string window_u_text();
  return $sformatf("loop inputs %.3f to %.3f ns", real'(window_u_low) / TWO_16,
                   real'(window_u_high) / TWO_16);
endfunction

// The loop takes no input beyond low_ns to high_ns, so no delayed message reached it
function automatic void check_window_u(input real low_ns, input real high_ns, input string what);
  check(window_updates > 0, {what, ": no loop update in the window"});
  check(real'(window_u_low) / TWO_16 >= low_ns && real'(window_u_high) / TWO_16 <= high_ns,
        $sformatf("%s: %s, a delayed message reached the loop", what, window_u_text()));
endfunction

// Real steps of the source
//
// A delayed message that reaches the loop drives P to the lower clamp until the next
// update. The integrator is held at the clamp, so the message moves our time by
// 240 ppm (the clamp and the master's 40 ppm) of the rest of that interval, about 6.6 ns
// at 32,768 updates per second, and nothing else. A narrow loop then takes tens of
// updates to win that back.

localparam real SERVO_STEP_NS = 5000.0;
localparam int SERVO_POSITIONS[4] = '{1, 5, 10, 15};
localparam int SERVO_WINDOW = 48;
localparam real SERVO_LIMIT_PS = 4000.0;
localparam real SERVO_MOVE_PS = 3000.0;
localparam real SERVO_U_NS = 100.0;

// The slew is below STEP_THR, and the acquisition gains hold P at the clamp while the
// error is above about 62 ns. We follow it while 150 ns or more remain.
localparam real SLEW_STEP_NS = 350.0;
localparam real SLEW_CLAMPED_NS = 150.0;
localparam int SLEW_POSITIONS[3] = '{1, 8, 15};
localparam real SLEW_LINE_PS = 2000.0;
localparam int SLEW_SETTLE = 64;
localparam int SLEW_TRACK = 128;

// One gain set for 1/256 of the update rate in both modes
task automatic program_narrow_gains(input int rate_log2);
  real kp;
  real ki;
  loop_gains(rate_log2, TRACK_FRACTION, TRACK_ZETA, kp, ki);
  reg_write(REG_KP_ACQ, gain_word(kp));
  reg_write(REG_KI_ACQ, gain_word(ki));
  reg_write(REG_KP_TRK, gain_word(kp));
  reg_write(REG_KI_TRK, gain_word(ki));
endtask

// Message position of the warm-up after the real step leaves late. The real step is
// found on the fourth stepped message, so counting starts when the mode drops to ACQUIRE.
task automatic late_after_step(input int position);
  repeat (position - 1) wait_planned(0);
  plan_late_message(0, STANDBY_LATE_NS);
endtask

// The master steps by step_ns, above STEP_THR, and the servo steps with it. The run's
// messages leave without jitter, because the servo takes its step from the last of them
// and would otherwise leave up to 8 ns to settle. Our time must then stay within 4 ns of
// the master's through the warm-up and 48 updates after the delayed message. The step
// still leaves up to about 2 ns from the rounding of arrivals, which the narrow loop
// hardly moves in that time, so we also hold the time error to 3 ns around its mean over
// the updates before the delayed message arrives.
task automatic servo_step_late(input int position, input real step_ns, input te_stats all);
  string what = $sformatf("step_warmup_delayed: %.0f ns step, message %0d of the warm-up late",
                          step_ns, position);
  te_stats window = new(SERVO_LIMIT_PS);
  int steps_before = window_bus_steps;
  int delayed_before = links[0].delayed;
  real samples[$];
  real before_ps = 0.0;
  real moved_ps = 0.0;
  real te_ps;
  bit reached;

  links[0].jitter_ns = 0.0;
  wait_planned(0);
  links[0].master.step(real'(cycle), step_ns);
  wait_mode(MODE_ACQUIRE, 16, reached);
  links[0].jitter_ns = STANDBY_JITTER_NS;
  if (!reached) give_up({what, ": no real step"});
  repeat (256) begin
    if (window_bus_steps != steps_before) break;
    @(posedge clk);
  end
  check(window_bus_steps == steps_before + 1, $sformatf(
        "%s: %0d steps on the bus, 1 expected", what, window_bus_steps - steps_before));

  // The first samples, up to the position, come before the delayed message arrives
  clear_window();
  fork
    late_after_step(position);
    repeat (position + SERVO_WINDOW) begin
      next_te(te_ps);
      samples.push_back(te_ps);
      window.add(te_ps);
      all.add(te_ps);
    end
  join
  for (int i = 0; i < position; i++) before_ps += samples[i] / real'(position);
  foreach (samples[i]) begin
    if (samples[i] - before_ps > moved_ps || before_ps - samples[i] > moved_ps) begin
      moved_ps = samples[i] > before_ps ? samples[i] - before_ps : before_ps - samples[i];
    end
  end

  $display("%s: %.3f ns before it, worst %.3f ns and %.3f ns from there over %0d updates, %s",
           what, before_ps / 1000.0, window.worst / 1000.0, moved_ps / 1000.0, window.total,
           window_u_text());
  check(links[0].delayed == delayed_before + 1, {what, ": the message did not leave late"});
  check_window_u(-SERVO_U_NS, SERVO_U_NS, what);
  check(window.in_limit == window.total, $sformatf(
        "%s: %0d of %0d updates outside +/-%.1f ns, worst %.3f ns",
        what,
        window.total - window.in_limit,
        window.total,
        SERVO_LIMIT_PS / 1000.0,
        window.worst / 1000.0
        ));
  check(moved_ps <= SERVO_MOVE_PS, $sformatf(
        "%s: time error moved %.3f ns from its mean before the delayed message", what,
        moved_ps / 1000.0));
endtask

// The master steps ahead by SLEW_STEP_NS and the loop slews at the upper clamp, so our
// time gains on the master at the clamp less the master's rate, the same amount every
// cycle. From the first word of the slew the time error must follow that line within
// 2 ns, which allows for the word before it. A delayed message that reached the loop
// would put it about 11 ns below the line for the rest of the slew. Once the slew has
// settled and the loop is back in TRACK, the usual 4 ns hold.
task automatic slew_late(input int position);
  string what = $sformatf("step_warmup_delayed: %.0f ns slew, message %0d of the warm-up late",
                          SLEW_STEP_NS, position);
  real slope_ps = ((real'(FREQ_NOMINAL + CLAMP_LIMIT) / TWO_40) -
                   CYCLE_NS * (1.0 + STANDBY_MASTER_PPM * 1.0e-6)) * 1000.0;
  int steps_before = window_bus_steps;
  int delayed_before = links[0].delayed;
  real flat_ps = 0.0;
  real te_ps;
  real expected_ps;
  real worst_ps = 0.0;
  int samples = 0;
  longint at;
  bit reached;

  wait_planned(0);
  links[0].master.step(real'(cycle), SLEW_STEP_NS);
  wait_mode(MODE_ACQUIRE, 16, reached);
  if (!reached) give_up({what, ": no real step"});

  clear_window();
  fork
    late_after_step(position);
    begin
      // Time error on the word from before the slew
      forever begin
        next_te(te_ps);
        at = cycle;
        if (window_first_word >= 0 && window_first_word < at) break;
        flat_ps = te_ps;
        if (samples++ > 32) give_up({what, ": no loop update after the real step"});
      end
      samples = 0;

      // Time error on the slew
      forever begin
        expected_ps = flat_ps + slope_ps * real'(at - window_first_word);
        if (expected_ps - flat_ps >= (SLEW_STEP_NS - SLEW_CLAMPED_NS) * 1000.0) break;
        if (te_ps - expected_ps > worst_ps || expected_ps - te_ps > worst_ps) begin
          worst_ps = te_ps > expected_ps ? te_ps - expected_ps : expected_ps - te_ps;
        end
        samples++;
        next_te(te_ps);
        at = cycle;
      end
    end
  join

  $display("%s: %0d updates on the clamp at %.3f ns per update, worst %.3f ns off the line, %s",
           what, samples, slope_ps * 600.0e6 / real'(longint'(1) << RATE_LOG2) / 1000.0,
           worst_ps / 1000.0, window_u_text());
  check(links[0].delayed == delayed_before + 1, {what, ": the message did not leave late"});
  check(window_bus_steps == steps_before, $sformatf(
        "%s: %0d steps on the bus, the loop should slew", what, window_bus_steps - steps_before));
  check(samples >= 20, $sformatf("%s: only %0d updates on the clamp", what, samples));
  check_window_u(0.0, SLEW_STEP_NS + 50.0, what);
  check(worst_ps <= SLEW_LINE_PS, $sformatf(
        "%s: time error %.3f ns off the clamp's line", what, worst_ps / 1000.0));

  wait_mode(MODE_TRACK, 2000, reached);
  if (!reached) give_up({what, ": no lock after the slew"});
  wait_ticks(SLEW_SETTLE);
  check_te_span(SLEW_TRACK, SERVO_LIMIT_PS, {what, ", settled"});
endtask

// The master of a source in TRACK with +/-8 ns of jitter steps, above and below STEP_THR,
// and one message of the warm-up after each step is 3 us late
task automatic test_step_warmup_delayed();
  te_stats all = new(SERVO_LIMIT_PS);
  bit locked;
  bit reached;
  cycle_limit = 70_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, STANDBY_MASTER_PPM, 0.0, 1);
  links[0].jitter_ns = STANDBY_JITTER_NS;
  u_trace.reference = 0;
  program_rate(RATE_LOG2);
  program_narrow_gains(RATE_LOG2);
  program_free_word(STANDBY_MASTER_PPM);
  program_port(0, 0);
  fork
    watch_window();
  join_none
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("step_warmup_delayed: no lock on port 0");
  wait_ticks(SETTLE_UPDATES / 4);

  // Servo steps, back and forth
  foreach (SERVO_POSITIONS[i]) begin
    wait_mode(MODE_TRACK, 2000, reached);
    if (!reached) give_up("step_warmup_delayed: no lock after the step");
    wait_ticks(32);
    servo_step_late(SERVO_POSITIONS[i], i % 2 == 0 ? SERVO_STEP_NS : -SERVO_STEP_NS, all);
  end
  $display("step_warmup_delayed: servo steps, %0d of %0d updates within +/-%.1f ns, worst %.3f ns",
           all.in_limit, all.total, SERVO_LIMIT_PS / 1000.0, all.worst / 1000.0);

  // Slews, with the acquisition gains of the gain rule
  program_gains(RATE_LOG2, ACQUIRE_FRACTION, TRACK_FRACTION);
  foreach (SLEW_POSITIONS[i]) begin
    wait_mode(MODE_TRACK, 2000, reached);
    if (!reached) give_up("step_warmup_delayed: no lock before the slew");
    wait_ticks(32);
    slew_late(SLEW_POSITIONS[i]);
  end

  check(links[0].bumped == 0, $sformatf(
        "step_warmup_delayed: %0d timed messages held back by other traffic", links[0].bumped));
  finish_test();
endtask

// Failovers to a standby that qualified recently
//
// Two masters 1,003 ns apart without jitter, so that the build-out is only as good as the
// standby's offset mean. The standby is enabled while the source tracks, and four
// messages of its qualification, from message first on, arrive late by the delays below.
// The source then fails within the standby's warm-up (it is disabled as soon as the
// standby qualifies) or after it (its link stops after the standby's 14th sample, and
// loss takes LOSS updates more). Each case runs with LOSS 5, where the burst stays in the
// standby's record, and with LOSS 4, where four messages that are not live fail the port
// and it qualifies again from a restarted record.

localparam int BURST_LENGTH = 4;
localparam real BURST_NS[BURST_LENGTH] = '{3853.0, 3197.0, 3600.0, 345.0};
localparam int BURST_FIRSTS[3] = '{2, 3, 4};
localparam int STANDBY_WARMUP = 16;
localparam int STANDBY_SILENT_AFTER = 14;
localparam int STANDBY_SPAN = 64;

// Tracker samples of each port since its last restart
int samples_since_restart[PORTS];

task automatic watch_samples();
  forever begin
    @(negedge clk);
    if (dut.gate.req_valid && dut.gate.req_op == GATE_RESTART) begin
      samples_since_restart[dut.gate.req_port] = 0;
    end
    if (dut.gate.req_valid && dut.gate.req_op == GATE_SAMPLE) begin
      samples_since_restart[dut.gate.req_port]++;
    end
  end
endtask

// Messages first to first + 3 of the port's qualification leave late by the burst's
// delays. Returns once the port stands by, and whether it failed on the way.
task automatic burst_in_qualification(input int port, input int first, input string what,
                                      output bit failed);
  real period = 600.0e6 / real'(longint'(1) << BUILDOUT_RATE_LOG2);
  link_cfg link = links[port];
  longint entry_count;
  longint at;
  longint on_time_at = 0;
  int on_time_number = 0;
  int ticks = 0;

  failed = 1'b0;
  while (dut.sel.state[port] != PORT_QUALIFYING) @(negedge clk);
  entry_count = buildout_arrival_count[port];

  for (int number = 1; number < first + BURST_LENGTH; number++) begin
    bit late = number >= first;
    real delay_ns = late ? BURST_NS[number-first] : 0.0;
    if (late) begin
      int delayed_before = link.delayed;
      link.delay_min_ns = delay_ns;
      link.delay_max_ns = delay_ns;
      link.delay_run_limit = 0;
      link.on_time_next = 0;
      link.delay_pct = 100.0;
      while (link.delayed == delayed_before) @(negedge clk);
      link.delay_pct = 0.0;
    end

    buildout_next_arrival(port, at);
    if (late) begin
      real late_cycles = real'(at - on_time_at) - real'(number - on_time_number) * period;
      real delay_cycles = delay_ns / CYCLE_NS;
      check(
          buildout_arrival_count[port] - entry_count == number &&
                late_cycles >= delay_cycles - 16.0 && late_cycles <= delay_cycles + 16.0,
          $sformatf(
          "%s: message %0d arrived %.0f cycles late",
          what,
          buildout_arrival_count[port] - entry_count,
          late_cycles
          ));
    end else begin
      on_time_at = at;
      on_time_number = number;
    end
  end
  link.delay_min_ns = 300.0;
  link.delay_max_ns = 4000.0;

  while (dut.sel.state[port] != PORT_STANDBY) begin
    @(negedge clk);
    if (dut.sel.state[port] == PORT_FAILED) failed = 1'b1;
    if (dut.ticks.upd_tick) ticks++;
    if (ticks > 64) give_up({what, ": the standby never qualified"});
  end
endtask

task automatic standby_round(input int source, input int first, input bit in_warmup,
                             input int loss, input te_stats all);
  int standby = 1 - source;
  string what = $sformatf("failover_standby_burst: LOSS %0d, burst from message %0d, %s",
                          loss, first, in_warmup ? "failover in the warm-up" :
                                                   "failover after the warm-up");
  real expected_ns = standby == 1 ? FAILOVER_OFFSET_NS : -FAILOVER_OFFSET_NS;
  te_stats window = new(BUILDOUT_LIMIT_PS);
  bit round_open = 1'b1;
  bit failed;
  bit reached;
  longint at;
  int standby_count = 0;
  int commit_count = 0;
  wide_t pbo_before;
  wide_t pbo_after;
  real move_ns;
  real te_ps;
  real trail[$];
  int failure_index = 0;
  int commit_index = 0;
  int first_sample;
  real before_ps = 0.0;
  real after_ps = 0.0;

  check(dut.sel.state[source] == PORT_SELECTED && dut.csr.mode == MODE_TRACK, $sformatf(
        "%s: port %0d %s in mode %s at the start",
        what,
        source,
        dut.sel.state[source].name(),
        dut.csr.mode.name()
        ));
  buildout_read_pbo(pbo_before);

  // The standby is enabled between two of its arrivals, far from both
  buildout_next_arrival(standby, at);
  while (cycle < at + FIRST_ENABLE_AFTER) @(posedge clk);

  fork
    while (round_open) begin
      next_te(te_ps);
      trail.push_back(te_ps);
      window.add(te_ps);
      all.add(te_ps);
    end

    begin
      fork
        program_port(standby, standby);
        burst_in_qualification(standby, first, what, failed);
      join
      standby_count = samples_since_restart[standby];

      // Failure of the source
      if (in_warmup) begin
        failure_index = trail.size();
        reg_write(port_reg(source, REG_PORT_CTRL), {8'd8, 4'd8, 4'(source), 8'(TIME_CHANNEL), 8'd0
                  });
      end else begin
        while (samples_since_restart[standby] < STANDBY_SILENT_AFTER) @(negedge clk);
        failure_index = trail.size();
        links[source].send = 1'b0;
      end
      wait_state(standby, PORT_SELECTED, 16, reached);
      commit_count = samples_since_restart[standby];
      commit_index = trail.size();
      if (!reached) give_up({what, ": no failover to the standby"});
      check(dut.csr.mode == MODE_TRACK, $sformatf(
            "%s: mode %s after the failover", what, dut.csr.mode.name()));
      wait_ticks(2);
      buildout_read_pbo(pbo_after);
      wait_ticks(STANDBY_SPAN);
      round_open = 1'b0;
    end
  join

  // Mean time error over up to 16 updates on each side of the failover
  first_sample = failure_index > 16 ? failure_index - 16 : 0;
  check(failure_index > first_sample, {what, ": no time error before the failover"});
  for (int i = first_sample; i < failure_index; i++) begin
    before_ps += trail[i] / real'(failure_index - first_sample);
  end
  for (int i = commit_index + 2; i < commit_index + 18; i++) after_ps += trail[i] / 16.0;
  move_ns = real'(pbo_after - pbo_before) / TWO_16 - expected_ns;
  $display("%s: standby qualified at sample %0d%s and selected at sample %0d", what,
           standby_count, failed ? " after failing on the burst" : "", commit_count);
  $display("%s: PBO %.3f ns off, time error moved %.3f ns, worst %.3f ns over %0d updates",
           what, move_ns, (after_ps - before_ps) / 1000.0, window.worst / 1000.0, window.total);
  if (in_warmup) begin
    check(commit_count < STANDBY_WARMUP, $sformatf(
          "%s: standby selected at sample %0d, not within its warm-up", what, commit_count));
  end else begin
    check(commit_count > STANDBY_WARMUP, $sformatf(
          "%s: standby selected at sample %0d, not after its warm-up", what, commit_count));
  end
  check(move_ns <= BUILDOUT_LIMIT_PS / 1000.0 && move_ns >= -BUILDOUT_LIMIT_PS / 1000.0,
        $sformatf(
        "%s: PBO moved %.3f ns, expected %.0f ns within %.1f ns",
        what,
        real'(pbo_after - pbo_before) / TWO_16,
        expected_ns,
        BUILDOUT_LIMIT_PS / 1000.0
        ));
  check(after_ps - before_ps <= BUILDOUT_LIMIT_PS && after_ps - before_ps >= -BUILDOUT_LIMIT_PS,
        $sformatf(
        "%s: time error moved %.3f ns across the failover", what, (after_ps - before_ps) / 1000.0));
  check(window.in_limit == window.total, $sformatf(
        "%s: %0d of %0d updates outside +/-%.1f ns, worst %.3f ns",
        what,
        window.total - window.in_limit,
        window.total,
        BUILDOUT_LIMIT_PS / 1000.0,
        window.worst / 1000.0
        ));

  // The old source stands down until it is the next round's standby
  if (!in_warmup) begin
    reg_write(port_reg(source, REG_PORT_CTRL), {8'd8, 4'd8, 4'(source), 8'(TIME_CHANNEL), 8'd0});
    wait_state(source, PORT_DISABLED, 4, reached);
    links[source].send = 1'b1;
  end
endtask

task automatic test_failover_standby_burst();
  localparam int LOSSES[2] = '{5, 4};
  te_stats all = new(BUILDOUT_LIMIT_PS);
  int source = 0;
  int rounds = 0;
  bit locked;
  cycle_limit = 60_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, STANDBY_MASTER_PPM, 0.0, 1);
  start_master(1, START_SEC, START_NS + FAILOVER_OFFSET_NS, STANDBY_MASTER_PPM, 0.0, 2);
  links[1].master.base_cycle = links[0].master.base_cycle;
  links[1].path_delay_ns = 800.0;
  foreach (links[p]) begin
    if (links[p] != null) begin
      links[p].rate_log2 = BUILDOUT_RATE_LOG2;
      links[p].jitter_ns = 0.0;
    end
  end
  u_trace.reference = 0;

  buildout_program(1'b1);
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  buildout_watch();
  fork
    watch_samples();
  join_none
  lock_on(0, locked);
  if (!locked) give_up("failover_standby_burst: no lock on port 0");
  wait_ticks(SETTLE_UPDATES / 4);

  foreach (LOSSES[l]) begin
    reg_write(REG_SEL_CTRL, {8'h00, 4'h1, 4'hE, 8'(LOSSES[l]), 8'd8});
    foreach (BURST_FIRSTS[f]) begin
      for (int in_warmup = 1; in_warmup >= 0; in_warmup--) begin
        standby_round(source, BURST_FIRSTS[f], 1'(in_warmup), LOSSES[l], all);
        source = 1 - source;
        rounds++;
      end
    end
  end

  $display(
      "failover_standby_burst: %0d failovers, %0d of %0d updates within +/-%.1f ns, worst %.3f ns",
      rounds, all.in_limit, all.total, BUILDOUT_LIMIT_PS / 1000.0, all.worst / 1000.0);
  check(links[0].delayed + links[1].delayed == BURST_LENGTH * rounds, $sformatf(
        "failover_standby_burst: %0d messages delayed, %0d planned",
        links[0].delayed + links[1].delayed,
        BURST_LENGTH * rounds
        ));
  check(links[0].bumped == 0 && links[1].bumped == 0,
        "failover_standby_burst: timed messages held back by other traffic");
  finish_test();
endtask

task automatic run_standby_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "step_warmup_delayed": test_step_warmup_delayed();
    "failover_standby_burst": test_failover_standby_burst();
    default: found = 1'b0;
  endcase
endtask
