// Delayed messages in a tracker's warm-up

task automatic run_warmup_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "return_burst_four": test_return_burst_four();
    "source_warmup_delayed": test_source_warmup_delayed();
    "first_burst_four": test_first_burst_four();
    "return_jitter": test_return_jitter();
    default: found = 1'b0;
  endcase
endtask

localparam real WARMUP_LIMIT_PS = 4000.0;
localparam int WARMUP_SPAN = 100;
localparam int WARMUP_SELECT_UPDATES = 128;
localparam real WARMUP_TOLERANCE_NS = 50.0;

// The offset mean of the seven or more on-time samples that a qualification counts has
// about 1.9 ns rms of the ±8 ns jitter, and the time error means that stand in for the
// true offset add about 1 ns. A message 300 ns late that counts moves it by 56 ns or more.
localparam real WARMUP_PBO_LIMIT_NS = 8.0;

// On-time samples reach the loop with the jitter, the build-out's error and the loop's
// wander, under 20 ns in all. A message 300 ns late does not.
localparam real WARMUP_U_LIMIT_NS = 50.0;

// Set by return_jitter, which holds the returns with jitter to ±4 ns as well
bit warmup_check_jitter = 1'b0;

// A burst of four late messages: the first three by 0.3 to 4 us, the last by 300 to 350 ns
typedef real burst_t[4];

localparam burst_t BURST_EXAMPLE = '{3853.0, 3197.0, 3600.0, 345.0};

// Delays drawn apart by more than twice the run tolerance, so that each late message
// anchors a run of its own and none of them is live
function automatic burst_t draw_burst();
  burst_t delays;
  bit close;
  do begin
    for (int i = 0; i < 3; i++) delays[i] = real'($urandom_range(300, 4000));
    delays[3] = real'($urandom_range(300, 350));
    close = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        if (delays[i] - delays[j] <= 2.0 * WARMUP_TOLERANCE_NS &&
            delays[j] - delays[i] <= 2.0 * WARMUP_TOLERANCE_NS) begin
          close = 1'b1;
        end
      end
    end
  end while (close);
  return delays;
endfunction

function automatic string burst_text(input int first, input int count, input burst_t delays);
  string text = $sformatf("message %0d", first);
  if (count == 0) return "no late message";
  if (count > 1) text = $sformatf("messages %0d to %0d", first, first + count - 1);
  text = {text, " late by"};
  for (int i = 0; i < count; i++) text = {text, $sformatf(" %.0f", delays[i])};
  return {text, " ns"};
endfunction

// One gain set for 1/256 of the update rate, the free-run word at the master's frequency,
// a hold-off of 4 updates and the reset selector counts apart from LOSS
task automatic warmup_program(input int rate_log2, input int loss);
  real kp;
  real ki;
  program_rate(rate_log2);
  loop_gains(rate_log2, TRACK_FRACTION, TRACK_ZETA, kp, ki);
  reg_write(REG_KP_ACQ, gain_word(kp));
  reg_write(REG_KI_ACQ, gain_word(ki));
  reg_write(REG_KP_TRK, gain_word(kp));
  reg_write(REG_KI_TRK, gain_word(ki));
  reg_write(REG_SEL_TIMERS, {16'd64, 16'd4});
  warmup_loss(loss);
  program_free_word(40.0);
endtask

task automatic warmup_loss(input int loss);
  reg_write(REG_SEL_CTRL, {8'h00, 4'h1, 4'hE, 8'(loss), 8'd8});
endtask

// As return_wait_clear_phase, at the port's own update rate
task automatic warmup_clear_phase(input string what, input int port);
  real period = 600.0e6 / real'(longint'(1) << links[port].rate_log2);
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
    if (waited > 1200) give_up({what, ": arrivals never left the tick's guard band"});
  end
  if (waited > 0) $display("%s: waited %0d updates for the arrival phase", what, waited);
endtask

// Messages first to first + count - 1 of the port's next qualification leave late by
// delays[0] onwards, each set up once the message before it is in, as in
// delay_in_qualification
task automatic warmup_delay_burst(input int port, input int first, input int count,
                                  input burst_t delays, input string what);
  real period = 600.0e6 / real'(longint'(1) << links[port].rate_log2);
  link_cfg link = links[port];
  int last = first + count - 1;
  longint qualify_cycle;
  longint first_count;
  longint at;
  longint on_time_at = 0;
  int on_time_number = 0;
  int delayed_before;
  real delay_ns;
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
    bit late = number >= first;
    if (late) begin
      delay_ns = delays[number-first];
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

    if (late) begin
      late_cycles = real'(at - on_time_at) - real'(number - on_time_number) * period;
      check(
          buildout_arrival_count[port] - first_count == number &&
                late_cycles >= delay_ns / CYCLE_NS - 16.0 &&
                late_cycles <= delay_ns / CYCLE_NS + 16.0,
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
endtask

// Port states until the port is selected, through any failure and further qualification.
// The TE trail's length marks the last entry to QUALIFYING.
task automatic warmup_watch_select(input int port, output int entries, output longint standby_count,
                                   output int qualify_index, output bit selected);
  port_state_e previous = dut.sel.state[port];
  port_state_e state;
  longint first_count = 0;
  int ticks = 0;
  entries = 0;
  standby_count = -1;
  qualify_index = -1;
  selected = 1'b0;
  while (ticks <= WARMUP_SELECT_UPDATES) begin
    @(negedge clk);
    state = dut.sel.state[port];
    if (state == PORT_QUALIFYING && previous != PORT_QUALIFYING) begin
      entries++;
      first_count   = buildout_arrival_count[port];
      qualify_index = te_trail.size();
    end
    if (state == PORT_STANDBY && previous == PORT_QUALIFYING) begin
      standby_count = buildout_arrival_count[port] - first_count;
    end
    if (state == PORT_SELECTED) begin
      selected = 1'b1;
      break;
    end
    if (dut.ticks.upd_tick) ticks++;
    previous = state;
  end
endtask

// Returns with late messages

// Largest loop input since the last clear
real warmup_u_peak_ps = 0.0;

task automatic warmup_watch_u();
  fork
    forever begin
      @(negedge clk);
      if (dut.loop.req_valid && dut.loop.req_op == LOOP_UPDATE) begin
        real u_ps = real'(longint'(dut.loop.req_u)) / TWO_16 * 1000.0;
        if (u_ps > warmup_u_peak_ps || -u_ps > warmup_u_peak_ps) begin
          warmup_u_peak_ps = u_ps < 0.0 ? -u_ps : u_ps;
        end
      end
    end
  join_none
endtask

// A return keeps the jitter of its offset mean in PBO, so the time error after one return
// is where the next one starts. We take it out with a software step of the mean time
// error, which moves PBO with our time and leaves the loop alone, so that every return
// starts at the master's time as the first one does.
task automatic warmup_centre(input string what, input int updates, output real before_ps);
  real mean_ps;
  wide_t amount;
  longint sec = 0;
  mean_te(updates, mean_ps);
  amount = wide_t'(longint'(-mean_ps / 1000.0 * TWO_40));
  before_ps = mean_ps + real'(amount) / TWO_40 * 1000.0;
  if (amount < 0) begin
    amount += SECOND_UNITS;
    sec = -1;
  end
  software_step_words(sec, 32'(amount >>> 40), 40'(amount), {what, ": centring step"});
endtask

// The link goes silent until HOLDOVER and returns with messages first onwards of its new
// qualification late. Three results follow the late messages wherever the gate lets them
// through:
// * PBO must take the offset that the on-time messages give. The loop held our time at
//   the offset PBO_before + TE_before, TE_before being the mean time error before the
//   outage, so the return should give PBO = PBO_before + TE_before - TE_q, with TE_q the
//   mean time error over the port's last qualification.
// * No loop input from the return on may exceed WARMUP_U_LIMIT_NS.
// * A late message that comes after the commit is counted as an outlier, and no other.
// The time error from the return to WARMUP_SPAN updates after the commit must stay within
// ±4 ns on the returns without jitter. With ±8 ns of jitter it is only reported, because
// the build-out then holds the jitter of the few samples that the port qualified on
// (about 2 ns rms) and the loop's wander at the outage, which together can pass 4 ns with
// no late message in the offset mean.
task automatic warmup_return(input string test, input int port, input int loss, input int first,
                             input int count, input burst_t delays, input te_stats all);
  link_cfg link = links[port];
  bit jitter = link.jitter_ns != 0.0;
  string what = $sformatf("%s: %s, LOSS %0d, %s", test, jitter ? "jitter" : "no jitter", loss,
                          burst_text(first, count, delays));
  bit reached;
  bit selected;
  int entries;
  longint standby_count;
  int qualify_index;
  int return_index;
  int commit_index;
  int expected_outliers = 0;
  real before_ps;
  real qualify_ps;
  real pbo_error_ns;
  te_stats window = new(WARMUP_LIMIT_PS);
  wide_t pbo_before;
  wide_t pbo_after;
  logic [31:0] outliers_before;
  logic [31:0] outliers_after;

  warmup_loss(loss);
  wait_mode(MODE_TRACK, 2000, reached);
  if (!reached) give_up({what, ": no lock before the outage"});
  warmup_centre(what, jitter ? 64 : 16, before_ps);
  buildout_read_pbo(pbo_before);
  reg_read(REG_CNT_OUTLIER, outliers_before);
  warmup_clear_phase(what, port);

  link.send = 1'b0;
  wait_mode(MODE_HOLDOVER, loss + 4, reached);
  if (!reached) give_up({what, ": HOLDOVER never entered"});
  link.send = 1'b1;
  return_index = te_trail.size();
  warmup_u_peak_ps = 0.0;

  fork
    warmup_delay_burst(port, first, count, delays, what);
    warmup_watch_select(port, entries, standby_count, qualify_index, selected);
  join
  if (!selected) give_up({what, ": port not selected again"});
  commit_index = te_trail.size();

  wait_ticks(2);
  buildout_read_pbo(pbo_after);
  wait_te_trail(commit_index + WARMUP_SPAN);
  reg_read(REG_CNT_OUTLIER, outliers_after);

  qualify_ps   = trail_mean(qualify_index, commit_index);
  pbo_error_ns = real'(pbo_after - pbo_before) / TWO_16 - (before_ps - qualify_ps) / 1000.0;
  for (int i = return_index; i < commit_index + WARMUP_SPAN; i++) window.add(te_trail[i]);
  if (entries == 1) begin
    for (int number = first; number < first + count; number++) begin
      if (number > standby_count) expected_outliers++;
    end
  end

  $display(
      "%s: %0d qualifications, standby after %0d messages, TE %.3f ns before and %.3f ns in the last qualification, PBO %.3f ns, %.3f ns off, loop input up to %.3f ns, %0d outliers",
      what, entries, standby_count, before_ps / 1000.0, qualify_ps / 1000.0,
      real'(pbo_after) / TWO_16, pbo_error_ns, warmup_u_peak_ps / 1000.0,
      outliers_after - outliers_before);
  $display(
      "%s: TE from the return: %0d of %0d updates within 4.0 ns, worst %.3f ns, mean %.3f ns%s",
      what, window.in_limit, window.total, window.worst / 1000.0,
      window.sum / real'(window.total) / 1000.0,
      (jitter && !warmup_check_jitter) ? " (reported only)" : "");
  if (!jitter || warmup_check_jitter) begin
    for (int i = return_index; i < commit_index + WARMUP_SPAN; i++) all.add(te_trail[i]);
    check(window.in_limit == window.total, $sformatf(
          "%s: %0d of %0d updates from the return outside +/-4 ns, worst %.3f ns",
          what,
          window.total - window.in_limit,
          window.total,
          window.worst / 1000.0
          ));
  end
  check(pbo_error_ns <= WARMUP_PBO_LIMIT_NS && pbo_error_ns >= -WARMUP_PBO_LIMIT_NS, $sformatf(
        "%s: PBO %.3f ns off the offset of the on-time messages, limit %.1f ns",
        what,
        pbo_error_ns,
        WARMUP_PBO_LIMIT_NS
        ));
  check(warmup_u_peak_ps <= WARMUP_U_LIMIT_NS * 1000.0, $sformatf(
        "%s: loop input of %.3f ns after the return, limit %.1f ns",
        what,
        warmup_u_peak_ps / 1000.0,
        WARMUP_U_LIMIT_NS
        ));
  check(outliers_after - outliers_before == expected_outliers, $sformatf(
        "%s: %0d outliers counted, %0d expected",
        what,
        outliers_after - outliers_before,
        expected_outliers
        ));
endtask

// One clean +40 ppm master with ±8 ns of jitter, tracked for 512 updates after the lock.
// The master reads half an update interval more than in the other tests, which puts its
// arrivals midway between the ticks, so that their drift of 0.4 to 0.7 cycles per update
// does not reach the ticks' guard band within the run.
task automatic warmup_start(input string test, input int rate_log2);
  bit locked;
  apply_reset(8);
  start_master(0, START_SEC, START_NS + 0.5e9 / real'(longint'(1) << rate_log2), 40.0, 0.0, 1);
  links[0].rate_log2 = rate_log2;
  u_trace.reference  = 0;
  warmup_program(rate_log2, 4);
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  buildout_watch();
  warmup_watch_u();
  start_te_trail();
  lock_on(0, locked);
  if (!locked) give_up({test, ": no lock on port 0"});
  wait_ticks(SETTLE_UPDATES / 2);
endtask

task automatic warmup_summary(input string test, input te_stats all, input int planned);
  $display("%s: %0d of %0d updates without jitter within +/-4 ns, worst %.3f ns, mean %.3f ns",
           test, all.in_limit, all.total, all.worst / 1000.0, all.sum / real'(all.total) / 1000.0);
  check(links[0].delayed == planned, $sformatf(
        "%s: %0d messages delayed, %0d planned", test, links[0].delayed, planned));
  check(links[0].bumped == 0, $sformatf(
        "%s: %0d timed messages held back by other traffic", test, links[0].bumped));
endtask

// Bursts of four at 65,536 updates/s, from the second, third and fourth message of the
// return, at the reset LOSS of 4 and at a LOSS of 8, first with ±8 ns of jitter and then
// without. Four late messages in a row are not live, which at LOSS 4 fails the port
// again, so the LOSS 8 returns are the ones that keep the burst in the record of the
// qualification that is committed.
task automatic test_return_burst_four();
  localparam int RETURNS = 8;
  localparam int FIRSTS[RETURNS] = '{2, 3, 4, 0, 2, 3, 4, 0};
  localparam int LOSSES[RETURNS] = '{4, 4, 4, 4, 8, 8, 8, 8};
  localparam real JITTERS_NS[2] = '{8.0, 0.0};
  te_stats all = new(WARMUP_LIMIT_PS);
  cycle_limit = 100_000_000;
  warmup_start("return_burst_four", BUILDOUT_RATE_LOG2);

  foreach (JITTERS_NS[j]) begin
    links[0].jitter_ns = JITTERS_NS[j];
    for (int i = 0; i < RETURNS; i++) begin
      int first = FIRSTS[i];
      burst_t delays = BURST_EXAMPLE;
      if (first == 0) begin
        first  = $urandom_range(2, 4);
        delays = draw_burst();
      end
      warmup_return("return_burst_four", 0, LOSSES[i], first, 4, delays, all);
    end
  end

  warmup_summary("return_burst_four", all, 2 * 4 * RETURNS);
  finish_test();
endtask

// One message 3 us late at the ninth to fifteenth message of a return at 32,768
// updates/s, first with ±8 ns of jitter and then without. The port is committed at its
// eighth message, so the late one is a sample of the source while its tracker is still
// in warm-up.
task automatic test_source_warmup_delayed();
  localparam real JITTERS_NS[2] = '{8.0, 0.0};
  burst_t  delays = '{3000.0, 0.0, 0.0, 0.0};
  te_stats all = new(WARMUP_LIMIT_PS);
  cycle_limit = 150_000_000;
  warmup_start("source_warmup_delayed", RATE_LOG2);

  foreach (JITTERS_NS[j]) begin
    links[0].jitter_ns = JITTERS_NS[j];
    for (int position = 9; position <= 15; position++) begin
      warmup_return("source_warmup_delayed", 0, 4, position, 1, delays, all);
    end
  end

  warmup_summary("source_warmup_delayed", all, 2 * 7);
  finish_test();
endtask

// First selections with a burst of four

// The first selection from FREE_RUN steps our time by the offset mean of the new port. With
// no jitter and FREE_FREQ at the master's rate our time is a fixed offset from the master's
// before the step, so the step must land within the build-out bound of 4 ns of the
// master's time: the time error just before it plus the step, which leaves out whatever
// the loop does afterwards.
task automatic first_burst(input int loss, input int first, input burst_t delays,
                           input te_stats all);
  string what = $sformatf("first_burst_four: LOSS %0d, %s", loss, burst_text(first, 4, delays));
  bit stepped = 1'b0;
  bit selected;
  int entries;
  longint standby_count;
  int qualify_index;
  longint at;
  int ticks = 0;
  real before_ps = 0.0;
  real step_ps = 0.0;
  real landing_ps;
  real after_ps;

  warmup_loss(loss);
  buildout_next_arrival(0, at);
  while (cycle < at + FIRST_ENABLE_AFTER) @(posedge clk);

  fork
    warmup_delay_burst(0, first, 4, delays, what);
    warmup_watch_select(0, entries, standby_count, qualify_index, selected);
    program_port(0, 0);
    begin
      while (!dut.time_bus.step_valid && ticks < WARMUP_SELECT_UPDATES) begin
        @(negedge clk);
        if (dut.ticks.upd_tick) ticks++;
      end
      if (dut.time_bus.step_valid) begin
        stepped = 1'b1;
        before_ps = u_trace.te_ps;
        step_ps = real'(longint'($signed(dut.time_bus.step.sec))) * 1.0e12 +
            real'(longint'(dut.time_bus.step.ns)) * 1000.0 +
            real'(longint'(dut.time_bus.step.frac)) / TWO_40 * 1000.0;
      end
    end
  join

  if (!selected) give_up({what, ": port never selected"});
  if (!stepped) give_up({what, ": no step at the first selection"});
  next_te(after_ps);
  landing_ps = before_ps + step_ps;
  all.add(landing_ps);
  $display(
      "%s: %0d qualifications, standby after %0d messages, TE %.3f ns before a step of %.3f ns, lands at %.3f ns, next TE %.3f ns",
      what, entries, standby_count, before_ps / 1000.0, step_ps / 1000.0, landing_ps / 1000.0,
      after_ps / 1000.0);
  check(dut.sel.state[0] == PORT_SELECTED && dut.csr.mode == MODE_ACQUIRE, $sformatf(
        "%s: port state %s and mode %s after the step",
        what,
        dut.sel.state[0].name(),
        dut.csr.mode.name()
        ));
  check(
      landing_ps <= BUILDOUT_LIMIT_PS && landing_ps >= -BUILDOUT_LIMIT_PS, $sformatf(
      "%s: the step lands %.3f ns from the master's time, limit +/-4 ns", what, landing_ps / 1000.0
      ));
endtask

// Between selections the servo goes back to FREE_RUN, the port is disabled and the
// master's time moves 2 ms ahead or back, as in first_two_delayed
task automatic test_first_burst_four();
  localparam int CASES = 8;
  localparam int FIRSTS[CASES] = '{2, 3, 4, 0, 2, 3, 4, 0};
  localparam int LOSSES[CASES] = '{4, 4, 4, 4, 8, 8, 8, 8};
  bit reached;
  te_stats all = new(BUILDOUT_LIMIT_PS);
  cycle_limit = 30_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  links[0].rate_log2 = BUILDOUT_RATE_LOG2;
  links[0].jitter_ns = 0.0;
  u_trace.reference  = 0;
  warmup_program(BUILDOUT_RATE_LOG2, 4);
  reg_write(REG_CTRL, 1);
  buildout_watch();

  for (int i = 0; i < CASES; i++) begin
    int first = FIRSTS[i];
    burst_t delays = BURST_EXAMPLE;
    if (first == 0) begin
      first  = $urandom_range(2, 4);
      delays = draw_burst();
    end
    if (i > 0) begin
      reg_write(REG_CTRL, 0);
      wait_mode(MODE_FREE_RUN, 4, reached);
      if (!reached) give_up("first_burst_four: no FREE_RUN after the servo was disabled");
      reg_write(port_reg(0, REG_PORT_CTRL), {8'd8, 4'd8, 4'd0, 8'(TIME_CHANNEL), 8'd0});
      wait_state(0, PORT_DISABLED, 4, reached);
      links[0].send = 1'b0;
      wait_ticks(2);
      links[0].master.step(real'(cycle), i % 2 == 1 ? FIRST_SHIFT_NS : -FIRST_SHIFT_NS);
      links[0].send = 1'b1;
      reg_write(REG_CTRL, 1);
    end
    first_burst(LOSSES[i], first, delays, all);
  end

  $display("first_burst_four: %0d first selections, %0d land within +/-4 ns, worst %.3f ns",
           all.total, all.in_limit, all.worst / 1000.0);
  check(links[0].delayed == 4 * CASES, $sformatf(
        "first_burst_four: %0d messages delayed, %0d planned", links[0].delayed, 4 * CASES));
  check(links[0].bumped == 0, $sformatf(
        "first_burst_four: %0d timed messages held back by other traffic", links[0].bumped));
  finish_test();
endtask

// Returns with ±8 ns of jitter and no late message, each held to ±4 ns from the return
// to 100 updates after the commit
task automatic test_return_jitter();
  localparam int RETURNS = 8;
  burst_t  none = '{0.0, 0.0, 0.0, 0.0};
  te_stats all = new(WARMUP_LIMIT_PS);
  cycle_limit = 100_000_000;
  warmup_check_jitter = 1'b1;
  warmup_start("return_jitter", BUILDOUT_RATE_LOG2);
  links[0].jitter_ns = 8.0;
  for (int i = 0; i < RETURNS; i++) warmup_return("return_jitter", 0, 4, 1, 0, none, all);
  warmup_summary("return_jitter", all, 0);
  finish_test();
endtask
