// Servo tests: the gain switch, the seconds check, the time wraps and far masters

localparam int FAST_RATE_LOG2 = 16;
localparam longint U_LIMIT_HIGH = (64'sd1 <<< 47) - 1;
localparam longint U_LIMIT_LOW = -(64'sd1 <<< 47);

// Servo activity seen on the unit interfaces
int     seen_updates = 0;
longint seen_update_u = 0;
int     seen_seconds_messages = 0;
int     seen_pd = 0;
int     seen_pd_high = 0;
int     seen_pd_low = 0;
longint seen_far_min = 0;
longint seen_far_max = 0;
int     seen_bus_steps = 0;
longint seen_step_sec = 0;
longint seen_step_ns = 0;

// Time error samples and the mode each was taken in
real    te_trail[$];
bit     te_trail_track[$];
bit     te_trail_on = 1'b0;

function automatic void clear_far_counts();
  seen_pd_high = 0;
  seen_pd_low  = 0;
  seen_far_min = 0;
  seen_far_max = 0;
endfunction

// Every phase detector result must carry u = e_pbo limited to [-2^47, 2^47 - 1]
task automatic watch_servo();
  forever begin
    @(negedge clk);
    if (dut.loop.req_valid && dut.loop.req_op == LOOP_UPDATE) begin
      seen_updates++;
      seen_update_u = longint'(dut.loop.req_u);
    end
    if (dut.queue.valid && dut.queue.ready && dut.queue.data.msg.payload[63:62] == 2'd1) begin
      seen_seconds_messages++;
    end
    if (dut.time_bus.step_valid) begin
      seen_bus_steps++;
      seen_step_sec = longint'($signed(dut.time_bus.step.sec));
      seen_step_ns  = longint'(dut.time_bus.step.ns);
    end
    if (dut.pd.resp_valid) begin
      longint e_pbo = longint'(dut.pd.resp_e_pbo);
      longint u = longint'(dut.pd.resp_u);
      longint limited = e_pbo > U_LIMIT_HIGH ? U_LIMIT_HIGH :
          (e_pbo < U_LIMIT_LOW ? U_LIMIT_LOW : e_pbo);
      seen_pd++;
      check(u == limited, $sformatf(
            "cycle %0d: phase detector u = %0d for e_pbo = %0d, expected %0d", cycle, u, e_pbo,
            limited));
      if (e_pbo > U_LIMIT_HIGH || e_pbo < U_LIMIT_LOW) begin
        if (e_pbo > 0) seen_pd_high++;
        else seen_pd_low++;
        if (seen_pd_high + seen_pd_low == 1 || e_pbo < seen_far_min) seen_far_min = e_pbo;
        if (seen_pd_high + seen_pd_low == 1 || e_pbo > seen_far_max) seen_far_max = e_pbo;
      end
    end
  end
endtask

task automatic collect_te();
  int count = u_trace.te_count;
  while (te_trail_on) begin
    @(posedge clk);
    if (u_trace.te_count != count) begin
      count = u_trace.te_count;
      te_trail.push_back(u_trace.te_ps);
      te_trail_track.push_back(dut.csr.mode == MODE_TRACK);
    end
  end
endtask

function automatic void start_te_trail();
  te_trail.delete();
  te_trail_track.delete();
  te_trail_on = 1'b1;
  fork
    collect_te();
  join_none
endfunction

task automatic wait_te_trail(input int samples);
  while (te_trail.size() < samples) @(posedge clk);
endtask

// Samples first to last - 1 of the trail against a limit, all in TRACK when asked
function automatic void check_te_trail(input int first, input int last, input real limit_ps,
                                       input bit tracking, input string what);
  te_stats stats = new(limit_ps);
  int outside_track = 0;
  for (int i = first; i < last; i++) begin
    stats.add(te_trail[i]);
    if (!te_trail_track[i]) outside_track++;
  end
  $display("%s: %0d of %0d updates within %.1f ns, worst %.3f ns, mean %.3f ns", what,
           stats.in_limit, stats.total, limit_ps / 1000.0, stats.worst / 1000.0,
           stats.sum / real'(stats.total) / 1000.0);
  check(stats.total == last - first && stats.total > 0, $sformatf("%s: no samples", what));
  check(stats.in_limit == stats.total, $sformatf(
        "%s: %0d of %0d updates outside %.1f ns, worst %.3f ns",
        what,
        stats.total - stats.in_limit,
        stats.total,
        limit_ps / 1000.0,
        stats.worst / 1000.0
        ));
  if (tracking) begin
    check(outside_track == 0, $sformatf("%s: %0d updates out of TRACK", what, outside_track));
  end
endfunction

function automatic real trail_mean(input int first, input int last);
  real sum = 0.0;
  for (int i = first; i < last; i++) sum += te_trail[i];
  return sum / real'(last - first);
endfunction

task automatic wait_planned(input int port);
  int sent = links[port].sent_time;
  while (links[port].sent_time == sent) @(posedge clk);
endtask

// The next time message of the port leaves exactly late_ns after its time, without jitter
task automatic plan_late_message(input int port, input real late_ns);
  link_cfg link = links[port];
  real jitter = link.jitter_ns;
  link.jitter_ns = 0.0;
  link.delay_min_ns = late_ns;
  link.delay_max_ns = late_ns;
  link.delay_pct = 100.0;
  wait_planned(port);
  link.delay_pct = 0.0;
  link.delay_min_ns = 300.0;
  link.delay_max_ns = 4000.0;
  link.jitter_ns = jitter;
endtask

task automatic program_free_word(input real ppm);
  logic [41:0] word = 42'(longint'(TWO_40 * CYCLE_NS * (1.0 + ppm * 1.0e-6) + 0.5));
  reg_write(REG_FREE_FREQ_LO, word[31:0]);
  reg_write(REG_FREE_FREQ_HI, 32'(word[41:32]));
endtask

task automatic read_epoch(output logic [1:0] epoch);
  localparam int REG_TIME_INFO = 'h034;
  logic [31:0] data;
  reg_read(REG_TIME_FRAC_LO, data);
  reg_read(REG_TIME_INFO, data);
  check(data[31], "TIME_INFO reads the time as not valid");
  epoch = data[17:16];
endtask

// Gain switch on a late sample

// From ACQUIRE with no sample under a lock threshold of 0, the threshold goes to 256 ns
// just before the message ahead of one that arrives 8 ns late. With LOCK_COUNT 1 every
// sample is a block of its own, passing within LOCK_THR / 16 (16 ns), so the on-time
// sample passes the first block and the late sample completes the lock.
task automatic late_lock(input string what, input real u_low_ns, input real u_high_ns,
                         output bit locked, output int lock_index);
  int updates_before;
  real u_ns;
  wait_planned(0);
  reg_write(REG_LOCK_THR, dist_of(256.0));
  plan_late_message(0, 8.0);
  updates_before = seen_updates;
  check(dut.csr.mode == MODE_ACQUIRE, {what, ": not in ACQUIRE before the late sample"});
  wait_mode(MODE_TRACK, 4, locked);
  lock_index = te_trail.size();
  u_ns = real'(seen_update_u) / TWO_16;
  $display("%s: lock on update %0d after the late message was planned, u = %.3f ns", what,
           seen_updates - updates_before, u_ns);
  check(seen_updates - updates_before == 1, $sformatf(
        "%s: the lock came %0d updates after the late message was planned, 1 expected", what,
        seen_updates - updates_before));
  check(u_ns >= u_low_ns && u_ns <= u_high_ns, $sformatf(
        "%s: the late sample gave u = %.3f ns, expected %.1f to %.1f ns", what, u_ns, u_low_ns,
        u_high_ns));
endtask

task automatic test_switch_late();
  localparam real MASTER_PPM = 40.0;
  localparam int ACQUIRE_UPDATES = 32;
  bit reached;
  bit locked;
  int lock_index;
  real mean_ps;
  cycle_limit = 12_000_000;
  apply_reset(8);
  fork
    watch_servo();
  join_none

  start_master(0, START_SEC, START_NS, MASTER_PPM, 0.0, 1);
  links[0].rate_log2 = FAST_RATE_LOG2;
  links[0].jitter_ns = 0.0;
  u_trace.reference = 0;
  program_rate(FAST_RATE_LOG2);
  program_gains(FAST_RATE_LOG2, ACQUIRE_FRACTION, TRACK_FRACTION);
  program_free_word(MASTER_PPM);
  reg_write(REG_LOCK_COUNT, 1);
  reg_write(REG_LOCK_THR, 0);
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  wait_state(0, PORT_SELECTED, 64, reached);
  if (!reached) give_up("switch_late: port 0 never selected");
  wait_mode(MODE_ACQUIRE, 4, reached);
  if (!reached) give_up("switch_late: no ACQUIRE after the selection");

  // Clean master: the time error stays within 4 ns before, across and after the switch
  wait_ticks(4);
  start_te_trail();
  wait_te_trail(ACQUIRE_UPDATES);
  late_lock("switch_late clean", -10.0, -5.0, locked, lock_index);
  if (!locked) give_up("switch_late: no lock on the late sample");
  wait_te_trail(lock_index + 100);
  check_te_trail(0, lock_index, 4000.0, 1'b0, "switch_late clean, ACQUIRE before the switch");
  check_te_trail(lock_index, lock_index + 40, 4000.0, 1'b1,
                 "switch_late clean, 40 updates after the switch");
  check_te_trail(lock_index + 40, lock_index + 100, 4000.0, 1'b1,
                 "switch_late clean, updates 41 to 100 after the switch");
  te_trail_on = 1'b0;

  // The same with +/-8 ns of jitter, after a return to FREE_RUN and a new first selection
  reg_write(REG_CTRL, 0);
  wait_mode(MODE_FREE_RUN, 4, reached);
  if (!reached) give_up("switch_late: no FREE_RUN after the servo was disabled");
  reg_write(REG_LOCK_THR, 0);
  links[0].jitter_ns = 8.0;
  wait_ticks(64);
  reg_write(REG_CTRL, 1);
  wait_mode(MODE_ACQUIRE, 4, reached);
  if (!reached) give_up("switch_late: no second selection");
  wait_ticks(4);
  start_te_trail();
  wait_te_trail(ACQUIRE_UPDATES);
  late_lock("switch_late jitter", -14.0, -2.0, locked, lock_index);
  if (!locked) give_up("switch_late: no lock on the late sample with jitter");
  wait_te_trail(lock_index + 120);
  check_te_trail(lock_index, lock_index + 120, TRACK_LIMIT_PS, 1'b1,
                 "switch_late jitter, 120 updates after the switch");
  mean_ps = trail_mean(lock_index + 79, lock_index + 120);
  $display("switch_late jitter: mean time error %.3f ns over updates 80 to 120 after the lock",
           mean_ps / 1000.0);
  check(mean_ps <= 4000.0 && mean_ps >= -4000.0, $sformatf(
        "switch_late jitter: mean time error %.3f ns over updates 80 to 120 after the lock",
        mean_ps / 1000.0));
  te_trail_on = 1'b0;
  finish_test();
endtask

// Gain switches of an ordinary lock, a lock during a pull-in and a lock loss

localparam real SWITCH_LIMIT_PS = 4000.0;
localparam int STEADY_LOCKS = 8;
localparam int STEADY_SETTLE = 8;
localparam int STEADY_TRACK = 256;
localparam int PULLIN_TRACK = 1000;
localparam int UNLOCK_TRACK = 256;

// Integrator on each side of every LOOP_SWITCH
int seen_switches = 0;
int seen_unlock_switches = 0;

task automatic watch_switches();
  longint integ = 0;
  bit pending = 1'b0;
  bit to_track = 1'b0;
  forever begin
    @(negedge clk);
    if (dut.loop.resp_valid) begin
      if (pending) begin
        pending = 1'b0;
        seen_switches++;
        if (!to_track) seen_unlock_switches++;
        $display("cycle %0d: switch to %s, integrator %0d before and %0d after", cycle,
                 to_track ? "TRACK" : "ACQUIRE", integ, longint'(dut.loop.resp_integ));
        check(longint'(dut.loop.resp_integ) == integ, $sformatf(
              "cycle %0d: the switch to the %s gains moved the integrator from %0d to %0d",
              cycle, to_track ? "tracking" : "acquisition", integ,
              longint'(dut.loop.resp_integ)));
      end
      integ = longint'(dut.loop.resp_integ);
    end
    if (dut.loop.req_valid && dut.loop.req_op == LOOP_SWITCH) begin
      pending  = 1'b1;
      to_track = dut.loop.req_track;
    end
  end
endtask

task automatic switch_setup(input real master_ppm, input real jitter_ns, input longint sec,
                            input real ns);
  apply_reset(8);
  fork
    watch_servo();
  join_none
  start_master(0, sec, ns, master_ppm, 0.0, 1);
  links[0].rate_log2 = FAST_RATE_LOG2;
  links[0].jitter_ns = jitter_ns;
  u_trace.reference = 0;
  program_rate(FAST_RATE_LOG2);
  program_gains(FAST_RATE_LOG2, ACQUIRE_FRACTION, TRACK_FRACTION);
  program_port(0, 0);
endtask

// The sample of largest magnitude in a stretch of the trail
function automatic real trail_peak(input int first, input int last);
  real peak = 0.0;
  for (int i = first; i < last; i++) begin
    if ((te_trail[i] < 0.0 ? -te_trail[i] : te_trail[i]) > (peak < 0.0 ? -peak : peak)) begin
      peak = te_trail[i];
    end
  end
  return peak;
endfunction

// Selection from FREE_RUN, with the time error trail started at the selection
task automatic switch_select(input string what);
  bit reached;
  reg_write(REG_CTRL, 1);
  wait_state(0, PORT_SELECTED, 64, reached);
  if (!reached) give_up({what, ": port 0 never selected"});
  start_te_trail();
  wait_mode(MODE_ACQUIRE, 4, reached);
  if (!reached) give_up({what, ": no ACQUIRE after the selection"});
endtask

task automatic switch_release(input string what);
  bit reached;
  te_trail_on = 1'b0;
  reg_write(REG_CTRL, 0);
  wait_mode(MODE_FREE_RUN, 4, reached);
  if (!reached) give_up({what, ": no FREE_RUN after the servo was disabled"});
  wait_ticks(2);
endtask

// Ordinary lock

// Our time moves by a random step while the servo is off, so the next selection steps
// back by it. The nanoseconds stay 10 us clear of a whole second, so that step always
// exceeds the step threshold.
task automatic steady_offset(input string what);
  longint sec = longint'($urandom_range(6)) - 3;
  logic [31:0] ns = 32'($urandom_range(999_990_000, 10_000));
  logic [39:0] frac = {8'($urandom), 32'($urandom)};
  software_step_words(sec, ns, frac, what);
endtask

task automatic steady_lock(input int number, inout int failed);
  string what = $sformatf("lock_steady lock %0d", number);
  int steps_before = seen_bus_steps;
  int errors_before = errors;
  bit locked;
  int lock_index;
  switch_select(what);
  wait_mode(MODE_TRACK, 2000, locked);
  if (!locked) give_up({what, ": no lock"});
  lock_index = te_trail.size();
  $display("%s: lock %0d updates after the selection", what, lock_index);
  check(seen_bus_steps == steps_before + 1, $sformatf(
        "%s: %0d steps at the selection, 1 expected", what, seen_bus_steps - steps_before));
  check(lock_index > STEADY_SETTLE, $sformatf(
        "%s: lock %0d updates after the selection, before the settling", what, lock_index));
  wait_te_trail(lock_index + STEADY_TRACK);
  te_trail_on = 1'b0;

  // The selection's step is only as good as the offset mean, so the bound applies from
  // STEADY_SETTLE updates after it
  check_te_trail(STEADY_SETTLE, lock_index, SWITCH_LIMIT_PS, 1'b0, {what, ", ACQUIRE"});
  check_te_trail(lock_index, lock_index + STEADY_TRACK, SWITCH_LIMIT_PS, 1'b1, $sformatf(
                 "%s, %0d updates from the lock", what, STEADY_TRACK));
  if (errors != errors_before) failed++;
endtask

task automatic test_lock_steady();
  localparam real MASTER_PPM = 40.0;
  longint sec = START_SEC + longint'($urandom_range(100_000));
  real ns = real'($urandom_range(400_000_000)) + real'($urandom) / 4294967296.0;
  int failed = 0;
  cycle_limit = 40_000_000;
  switch_setup(MASTER_PPM, 8.0, sec, ns);
  program_free_word(MASTER_PPM);
  for (int number = 1; number <= STEADY_LOCKS; number++) begin
    string what = $sformatf("lock_steady lock %0d", number);
    if (number > 1) begin
      switch_release(what);
      steady_offset(what);
    end
    steady_lock(number, failed);
  end
  $display("lock_steady: %0d of %0d locks left %.1f ns", failed, STEADY_LOCKS,
           SWITCH_LIMIT_PS / 1000.0);
  finish_test();
endtask

// Lock during a pull-in

task automatic step_by(input real step_ns, input string what);
  longint sec = longint'($floor(step_ns / dnd_tb_pkg::NS_PER_SEC));
  real rest = step_ns - real'(sec) * dnd_tb_pkg::NS_PER_SEC;
  longint whole = longint'($floor(rest));
  software_step_words(sec, 32'(whole), 40'(longint'((rest - real'(whole)) * TWO_40)), what);
endtask

// Our time is stepped ahead of the master by behind_ns, below the step threshold, so the
// selection slews from an integrator at F_nom while the master runs 40 ppm faster
task automatic pullin_lock(input real behind_ns);
  string what = $sformatf("lock_pullin %.0f ns", behind_ns);
  real te_ps;
  int steps_before;
  int updates_before;
  bit locked;
  int lock_index;
  real u_ns;
  real peak_ps;
  next_te(te_ps);
  step_by(behind_ns - te_ps / 1000.0, what);
  reg_write(REG_CNT_LOCK_GAINED, 0);
  reg_write(REG_CNT_LOCK_LOST, 0);
  steps_before = seen_bus_steps;
  updates_before = seen_updates;
  switch_select(what);
  while (seen_updates == updates_before) @(posedge clk);
  u_ns = real'(seen_update_u) / TWO_16;
  $display("%s: first update after the selection with u = %.3f ns", what, u_ns);
  check(u_ns + behind_ns < 10.0 && u_ns + behind_ns > -10.0, $sformatf(
        "%s: the first update has u = %.3f ns", what, u_ns));
  wait_mode(MODE_TRACK, 2000, locked);
  if (!locked) give_up({what, ": no lock"});
  lock_index = te_trail.size();
  $display("%s: lock %0d updates after the selection, time error %.3f ns", what, lock_index,
           te_trail[lock_index - 1] / 1000.0);
  check(seen_bus_steps == steps_before, $sformatf(
        "%s: %0d steps after the selection, none expected", what, seen_bus_steps - steps_before));
  wait_te_trail(lock_index + PULLIN_TRACK);
  te_trail_on = 1'b0;
  check_te_trail(lock_index, lock_index + PULLIN_TRACK, TRACK_LIMIT_PS, 1'b1, $sformatf(
                 "%s, %0d updates from the lock", what, PULLIN_TRACK));
  peak_ps = trail_peak(lock_index, lock_index + PULLIN_TRACK);
  $display("%s: peak time error %.3f ns after the lock", what, peak_ps / 1000.0);
  expect_reg(REG_CNT_LOCK_GAINED, 1, '1, {what, ": locks gained"});
  expect_reg(REG_CNT_LOCK_LOST, 0, '1, {what, ": locks lost"});
  switch_release(what);
endtask

task automatic test_lock_pullin();
  localparam real MASTER_PPM = 40.0;
  bit reached;
  cycle_limit = 80_000_000;
  switch_setup(MASTER_PPM, 0.0, START_SEC, START_NS);
  wait_state(0, PORT_STANDBY, 64, reached);
  if (!reached) give_up("lock_pullin: port 0 never qualified");
  pullin_lock(300.0);
  pullin_lock(600.0);
  pullin_lock(900.0);
  finish_test();
endtask

// Lock loss

// From a lock loss at sample unlock_index of the trail to the next lock and the tracking
// after it. The switch may add no more than the tracking bound to the time error.
task automatic unlock_follow(input string what, input int unlock_index);
  real before_ps = te_trail[unlock_index - 1];
  real peak_ps;
  bit locked;
  int relock_index;
  wait_mode(MODE_TRACK, 2000, locked);
  if (!locked) give_up({what, ": no lock after the lock loss"});
  relock_index = te_trail.size();
  peak_ps = trail_peak(unlock_index, relock_index);
  $display("%s: lock lost at a time error of %.3f ns, peak %.3f ns, lock again %0d updates later",
           what, before_ps / 1000.0, peak_ps / 1000.0, relock_index - unlock_index);
  check((peak_ps < 0.0 ? -peak_ps : peak_ps) <=
            (before_ps < 0.0 ? -before_ps : before_ps) + SWITCH_LIMIT_PS, $sformatf(
        "%s: the time error went from %.3f ns to %.3f ns after the switch", what,
        before_ps / 1000.0, peak_ps / 1000.0));
  wait_te_trail(relock_index + UNLOCK_TRACK);
  check_te_trail(relock_index, relock_index + UNLOCK_TRACK, TRACK_LIMIT_PS, 1'b1, $sformatf(
                 "%s, %0d updates from the new lock", what, UNLOCK_TRACK));
endtask

task automatic test_unlock_switch();
  localparam real MASTER_PPM = 40.0;
  localparam real MASTER_NEW_PPM = 120.0;
  localparam real UNLOCK_NS = 30.0;
  localparam real MASTER_STEP_NS = -400.0;
  longint sec = START_SEC + longint'($urandom_range(100_000));
  real ns = real'($urandom_range(400_000_000)) + real'($urandom) / 4294967296.0;
  bit reached;
  int steps_before;
  cycle_limit = 40_000_000;
  switch_setup(MASTER_PPM, 8.0, sec, ns);
  program_free_word(MASTER_PPM);

  // The acquisition proportional term alone reaches the clamp at about 39 ns, so we lose
  // the lock below that, where the time error still shows what the switch left in the loop
  reg_write(REG_UNLOCK_THR, dist_of(UNLOCK_NS));
  fork
    watch_switches();
  join_none
  switch_select("unlock_switch");
  wait_mode(MODE_TRACK, 2000, reached);
  if (!reached) give_up("unlock_switch: no first lock");
  wait_te_trail(te_trail.size() + 64);

  // Lock loss past the unlock threshold after a change of the master's frequency
  links[0].master.set_rate(real'(cycle), MASTER_NEW_PPM, 0.0);
  wait_mode(MODE_ACQUIRE, 400, reached);
  if (!reached) give_up("unlock_switch: no lock loss after the frequency change");
  unlock_follow("unlock_switch frequency", te_trail.size());

  // Real step in TRACK, slewed because it is below the step threshold. A lock during a
  // slew can peak well beyond 30 ns, so the unlock threshold is back at its reset value.
  reg_write(REG_UNLOCK_THR, dist_of(100.0));
  steps_before = seen_bus_steps;
  links[0].master.step(real'(cycle), MASTER_STEP_NS);
  wait_mode(MODE_ACQUIRE, 64, reached);
  if (!reached) give_up("unlock_switch: no lock loss after the master's step");
  unlock_follow("unlock_switch step", te_trail.size());
  te_trail_on = 1'b0;
  check(seen_bus_steps == steps_before, $sformatf(
        "unlock_switch: %0d steps after the master's step, none expected",
        seen_bus_steps - steps_before));

  expect_reg(REG_CNT_LOCK_GAINED, 3, '1, "unlock_switch: locks gained");
  expect_reg(REG_CNT_LOCK_LOST, 2, '1, "unlock_switch: locks lost");
  expect_reg(REG_CNT_REAL_STEP, 1, '1, "unlock_switch: real steps");
  check(seen_switches == 5 && seen_unlock_switches == 2, $sformatf(
        "unlock_switch: %0d switches, %0d of them to the acquisition gains, 5 and 2 expected",
        seen_switches, seen_unlock_switches));
  finish_test();
endtask

// Seconds check across the 2^48 s wrap

// The link sends a full-seconds message once per master second, which no run of this
// length reaches, so the test gives the port its master's full-seconds messages itself.
// They go in the middle of an update interval, where the link is idle.
task automatic send_seconds(input longint unsigned seconds, input string what);
  int queued = seen_seconds_messages;
  wait_planned(0);
  repeat (3_000) @(posedge clk);
  check(!link_valid[0] && !link_strobe[0], {what, ": link busy at the full-seconds message"});
  direct_payload <= seconds_payload(seconds, links[0].identity);
  direct_channel <= 8'(TIME_CHANNEL);
  direct_strobe  <= NUM_PORTS'(1);
  direct_valid   <= NUM_PORTS'(1);
  @(posedge clk);
  direct_strobe <= '0;
  direct_valid  <= '0;
  repeat (300) @(posedge clk);
  check(seen_seconds_messages == queued + 1, {what, ": full-seconds message not queued"});
endtask

task automatic send_seconds_run(input int count, input longint unsigned seconds,
                                input logic [1:0] epoch, input string what);
  logic [1:0] now;
  for (int i = 1; i <= count; i++) begin
    send_seconds(seconds, what);
    read_epoch(now);
    check(now == epoch, $sformatf(
          "%s: epoch %0d after full-seconds message %0d, %0d expected", what, now, i, epoch));
  end
endtask

// Our seconds as the master's seconds less a whole offset, modulo 2^48
task automatic expect_seconds(input longint offset_sec, input real offset_ns, input string what);
  logic [31:0] data;
  logic [47:0] seen;
  logic [47:0] expected;
  tb_time_t ours = normalize(links[0].master.at(real'(cycle)).sec - offset_sec,
                             links[0].master.at(real'(cycle)).ns - offset_ns);
  expected = 48'(ours.sec);
  reg_read(REG_TIME_FRAC_LO, data);
  reg_read(REG_TIME_SEC_LO, data);
  seen[31:0] = data;
  reg_read(REG_TIME_SEC_HI, data);
  seen[47:32] = data[15:0];
  check(seen == expected && data[31:16] == 16'd0, $sformatf(
        "%s: time seconds 0x%012x, expected 0x%012x", what, seen, expected));
endtask

task automatic test_seconds_wrap();
  localparam int REG_CNT_STEP = 'h10C;
  localparam logic [31:0] IRQ_SECONDS_STEP = 32'h0000_0040;
  localparam wide_t PBO_SECOND = SECOND_UNITS >>> 24;
  bit reached;
  logic [1:0] epoch;
  logic [1:0] now;
  real te_ps;
  cycle_limit = 20_000_000;
  apply_reset(8);
  fork
    watch_servo();
  join_none

  start_master(0, 0, 0.3e9, 40.0, 0.0, 1);
  links[0].other_per_update = 0.0;
  u_trace.reference = 0;
  program_rate(RATE_LOG2);
  program_gains(RATE_LOG2, ACQUIRE_FRACTION, TRACK_FRACTION);
  reg_write(REG_LOCK_COUNT, 16'hFFFF);
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  wait_state(0, PORT_SELECTED, 64, reached);
  if (!reached) give_up("seconds_wrap: port 0 never selected");
  wait_mode(MODE_ACQUIRE, 4, reached);
  if (!reached) give_up("seconds_wrap: no ACQUIRE after the selection");
  wait_ticks(64);

  // Counts start after the first selection's step of about 0.3 s
  reg_write(REG_CNT_STEP, 0);
  reg_write(REG_CNT_SECONDS_STEP, 0);
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  expect_reg(REG_STATUS, {27'd0, 1'b1, 2'd0, MODE_ACQUIRE}, 32'h0000_0713,
             "seconds_wrap: port 0 the source in ACQUIRE");
  read_epoch(epoch);
  send_seconds_run(2, 0, epoch, "seconds_wrap: before the steps");

  software_step_words(37, 0, 0, "seconds_wrap: +37 s");
  epoch++;
  read_epoch(now);
  check(now == epoch, $sformatf("seconds_wrap: epoch %0d after +37 s, %0d expected", now, epoch));
  check_pbo(-37 * PBO_SECOND, "seconds_wrap: PBO after +37 s");
  send_seconds_run(2, 0, epoch, "seconds_wrap: after +37 s");
  expect_reg(REG_IRQ_STATUS, 0, IRQ_SECONDS_STEP, "seconds_wrap: after +37 s");

  // -74.25 s is sec = -75, ns = 750,000,000
  software_step_words(-75, 750_000_000, 0, "seconds_wrap: -74.25 s");
  epoch++;
  read_epoch(now);
  check(now == epoch, $sformatf("seconds_wrap: epoch %0d after -74.25 s, %0d expected", now,
                                epoch));
  check_pbo(37 * PBO_SECOND + PBO_SECOND / 4, "seconds_wrap: PBO after -74.25 s");
  expect_seconds(37, 0.25e9, "seconds_wrap: our time below 2^48 s");
  send_seconds_run(6, 0, epoch, "seconds_wrap: after -74.25 s");

  expect_reg(REG_CNT_STEP, 2, '1, "seconds_wrap: steps");
  expect_reg(REG_CNT_SECONDS_STEP, 0, '1, "seconds_wrap: seconds steps");
  expect_reg(REG_IRQ_STATUS, 0, IRQ_SECONDS_STEP, "seconds_wrap: SECONDS_STEP cause");
  expect_reg(REG_STATUS, {27'd0, 1'b1, 2'd0, MODE_ACQUIRE}, 32'h0000_0713,
             "seconds_wrap: port 0 still the source in ACQUIRE");
  expect_seconds(37, 0.25e9, "seconds_wrap: our time after the full-seconds messages");

  // Modulo 16 s we trail the master by 37.25 s, which reads as -5.25 s
  mean_te(32, te_ps);
  $display("seconds_wrap: time error %.3f ns beyond -5.25 s", (te_ps + 5.25e12) / 1000.0);
  check(te_ps + 5.25e12 <= 20_000.0 && te_ps + 5.25e12 >= -20_000.0, $sformatf(
        "seconds_wrap: time error %.3f ns beyond -5.25 s", (te_ps + 5.25e12) / 1000.0));

  // The same messages still reach the check: seconds 16 twice is a step of +16 s
  send_seconds_run(1, 16, epoch, "seconds_wrap: first message of second 16");
  send_seconds(16, "seconds_wrap: second message of second 16");
  epoch++;
  read_epoch(now);
  check(now == epoch, $sformatf("seconds_wrap: epoch %0d after a 16 s mismatch, %0d expected",
                                now, epoch));
  expect_reg(REG_CNT_SECONDS_STEP, 1, '1, "seconds_wrap: seconds steps after a 16 s mismatch");
  expect_reg(REG_IRQ_STATUS, IRQ_SECONDS_STEP, IRQ_SECONDS_STEP,
             "seconds_wrap: SECONDS_STEP cause after a 16 s mismatch");
  expect_seconds(21, 0.25e9, "seconds_wrap: our time after the seconds step");
  expect_reg(port_reg(0, REG_CNT_FRAMING), 0, '1, "seconds_wrap: framing drops on port 0");
  finish_test();
endtask

// Time wraps

// The free-running time of cycle c, as seconds modulo 2^48 and 2^-40 ns into the second
function automatic void free_time_at(input longint first_cycle, input wide_t steps,
                                     input longint at, output longint unsigned seconds,
                                     output wide_t offset);
  wide_t total = wide_t'(at - first_cycle) * wide_t'(FREE_RESET_WORD) + steps;
  total = total % TIME_SPAN_UNITS;
  if (total < 0) total += TIME_SPAN_UNITS;
  seconds = longint'(total / SECOND_UNITS);
  offset  = total % SECOND_UNITS;
endfunction

// The time registers against the free-running time of the snapshot's span of cycles
task automatic check_time_registers(input longint first_cycle, input wide_t steps,
                                    input string what);
  logic [31:0] frac_low;
  logic [31:0] frac_high;
  logic [31:0] ns;
  logic [31:0] sec_low;
  logic [31:0] sec_high;
  longint earliest = cycle;
  longint latest;
  longint unsigned sec_early;
  longint unsigned sec_late;
  wide_t offset_early;
  wide_t offset_late;
  wide_t offset;
  reg_read(REG_TIME_FRAC_LO, frac_low);
  latest = cycle;
  reg_read(REG_TIME_FRAC_HI, frac_high);
  reg_read(REG_TIME_NS, ns);
  reg_read(REG_TIME_SEC_LO, sec_low);
  reg_read(REG_TIME_SEC_HI, sec_high);
  // One cycle of slack on each side, because cycle changes on the same edge we wake on
  free_time_at(first_cycle, steps, earliest - 1, sec_early, offset_early);
  free_time_at(first_cycle, steps, latest + 1, sec_late, offset_late);
  check(sec_early == sec_late, {what, ": the read straddles a second"});
  offset = (wide_t'(ns[29:0]) <<< 40) + (wide_t'(frac_high[7:0]) <<< 32) + wide_t'(frac_low);
  check({sec_high[15:0], sec_low} == 48'(sec_early) && sec_high[31:16] == 0 &&
        ns[31:30] == 0 && offset >= offset_early && offset <= offset_late, $sformatf(
        "%s: registers read %0d s %0d ns, expected %0d s and %0d to %0d ns",
        what,
        {sec_high[15:0], sec_low},
        ns,
        sec_early,
        offset_early >>> 40,
        offset_late >>> 40
        ));
endtask

// A software step with the cycle of its write and of its bus step
task automatic timed_step(input longint sec, input logic [31:0] ns, input logic [39:0] frac,
                          input longint start, output longint bus_cycle, input string what);
  int bus_steps = 0;
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_STEP_FRAC_LO, frac[31:0]);
  reg_write(REG_STEP_FRAC_HI, 32'(frac[39:32]));
  reg_write(REG_STEP_NS, ns);
  reg_write(REG_STEP_SEC_LO, sec[31:0]);
  check(cycle < start, {what, ": the step words took too long"});
  while (cycle < start) @(posedge clk);
  bus_cycle = -1;
  fork
    reg_write(REG_STEP_SEC_HI, 32'(sec[47:32]));
    for (int waited = 0; waited < 2_000 && bus_cycle < 0; waited++) begin
      @(negedge clk);
      if (dut.time_bus.step_valid) begin
        bus_steps++;
        bus_cycle = cycle;
        check(longint'($signed(dut.time_bus.step.sec)) == sec && dut.time_bus.step.ns == ns &&
              dut.time_bus.step.frac == frac, $sformatf(
              "%s: bus step %0d s %0d ns, expected %0d s %0d ns", what,
              $signed(dut.time_bus.step.sec), dut.time_bus.step.ns, sec, ns));
      end
    end
  join
  check(bus_steps == 1, $sformatf("%s: %0d steps on the bus, 1 expected", what, bus_steps));
  wait_step_done(what);
endtask

task automatic test_time_wrap();
  localparam int PPS_CYCLES = 64;
  localparam wide_t TARGET = (wide_t'(48'hFFFF_FFFF_FFFF) * SECOND_UNITS) +
      (wide_t'(999_997_000) <<< 40);
  longint first_cycle;
  longint start;
  longint step_cycle;
  longint latency;
  longint wrap_cycle;
  longint pps_rise = -1;
  longint unsigned seconds;
  wide_t offset;
  wide_t steps;
  wide_t step;
  wide_t landed;
  wide_t total;
  wide_t next_wrap;
  longint step_sec;
  int pps_high = 0;
  int ticks = 0;
  cycle_limit = 4_000_000;
  apply_reset(8);
  while (!time_valid) @(negedge clk);
  first_cycle = cycle;
  check_free_time(first_cycle, 0, "time_wrap: after reset");

  // -1 s in the first second takes the seconds below 0, to 2^48 - 1
  start = cycle + 100;
  timed_step(-1, 0, 0, start, step_cycle, "time_wrap: -1 s");
  latency = step_cycle - start;
  steps = step_units(-1, 0, 0);
  check_free_time(first_cycle, steps, "time_wrap: after -1 s");
  check(time_sec == 48'hFFFF_FFFF_FFFF, $sformatf("time_wrap: time_sec %0d after -1 s", time_sec));
  check_time_registers(first_cycle, steps, "time_wrap: after -1 s");
  check_pbo(SECOND_UNITS >>> 24, "time_wrap: PBO after -1 s");

  // The reset's 1PPS pulse ends before the wrap, which must give a pulse of its own
  while (pps && cycle < 700_000) @(negedge clk);
  check(!pps, "time_wrap: the 1PPS pulse of reset never ended");
  reg_write(REG_PPS_WIDTH, PPS_CYCLES);

  // A step that lands on 2^48 - 1 s + 999,997,000 ns, 3 us before the wrap
  start = cycle + 200;
  free_time_at(first_cycle, steps, start + latency, seconds, offset);
  step = TARGET - (wide_t'(seconds) * SECOND_UNITS + offset);
  step_sec = longint'(step / SECOND_UNITS);
  if (step < 0 && step % SECOND_UNITS != 0) step_sec--;
  step -= wide_t'(step_sec) * SECOND_UNITS;
  timed_step(step_sec, 32'(step >>> 40), 40'(step), start, step_cycle,
             "time_wrap: step to 3 us before the wrap");
  steps += wide_t'(step_sec) * SECOND_UNITS + step;
  free_time_at(first_cycle, steps, step_cycle, seconds, offset);
  landed = wide_t'(seconds) * SECOND_UNITS + offset;
  $display("time_wrap: landed %0d ns from 2^48 - 1 s + 999,997,000 ns, %0d cycles after the write",
           (landed - TARGET) >>> 40, step_cycle - start);
  check(landed - TARGET < (wide_t'(1000) <<< 40) && TARGET - landed < (wide_t'(1000) <<< 40),
        $sformatf("time_wrap: the step landed %0d ns from its target", (landed - TARGET) >>> 40));

  // The wrap is the first cycle whose total reaches the next multiple of 2^48 s. The total
  // can still be negative here, and / truncates toward zero.
  total = wide_t'(step_cycle - first_cycle) * wide_t'(FREE_RESET_WORD) + steps;
  next_wrap = (total / TIME_SPAN_UNITS) * TIME_SPAN_UNITS;
  if (next_wrap <= total) next_wrap += TIME_SPAN_UNITS;
  wrap_cycle = first_cycle + longint'((next_wrap - steps + wide_t'(FREE_RESET_WORD) - 1) /
                                      wide_t'(FREE_RESET_WORD));
  $display("time_wrap: step on the bus in cycle %0d, wrap expected in cycle %0d", step_cycle,
           wrap_cycle);

  fork
    begin
      while (cycle < wrap_cycle + PPS_CYCLES + 16) begin
        check_free_time(first_cycle, steps, "time_wrap: around the wrap");
        if (cycle == wrap_cycle - 1) begin
          check(time_sec == 48'hFFFF_FFFF_FFFF && time_ns >= 999_999_998, $sformatf(
                "time_wrap: cycle before the wrap reads %0d s %0d ns", time_sec, time_ns));
        end
        if (cycle == wrap_cycle) begin
          check(time_sec == 0 && time_ns <= 1, $sformatf(
                "time_wrap: wrap cycle reads %0d s %0d ns", time_sec, time_ns));
        end
        if (pps) begin
          pps_high++;
          if (pps_rise < 0) pps_rise = cycle;
        end
        if (tick) begin
          ticks++;
          check(cycle == wrap_cycle + 2, $sformatf(
                "time_wrap: tick in cycle %0d, only at %0d expected", cycle, wrap_cycle + 2));
        end
      end
    end
    begin
      while (cycle < step_cycle + 40) @(posedge clk);
      check_time_registers(first_cycle, steps, "time_wrap: before the wrap");
      while (cycle < wrap_cycle + 20) @(posedge clk);
      check_time_registers(first_cycle, steps, "time_wrap: after the wrap");
    end
  join
  $display("time_wrap: 1PPS rose in cycle %0d and stayed high for %0d cycles", pps_rise, pps_high);
  check(pps_rise == wrap_cycle + 2 && pps_high == PPS_CYCLES, $sformatf(
        "time_wrap: 1PPS rose in cycle %0d for %0d cycles, expected %0d for %0d", pps_rise,
        pps_high, wrap_cycle + 2, PPS_CYCLES));
  check(ticks == 1, $sformatf("time_wrap: %0d ticks at the wrap, 1 expected", ticks));
  check_free_time(first_cycle, steps, "time_wrap: after the wrap");
  finish_test();
endtask

// Masters more than 2^31 ns away at the first selection

// The step threshold lies between 2^31 ns, where u saturates, and the 2.2 s offset, so
// the first selection must step by the offset mean rather than by a limited u
task automatic far_part(input int port, input real offset_ns, input string what);
  localparam real OFFSET_TOLERANCE_NS = 2_000.0;
  bit reached;
  bit locked;
  int steps_before = seen_bus_steps;
  tb_time_t ours = u_trace.bus_time();
  real far_ns;
  real step_ns;
  clear_far_counts();
  start_master(port, ours.sec, ours.ns + offset_ns, 40.0, 0.0, port + 1);
  u_trace.reference = port;
  program_port(port, 0);
  wait_state(port, PORT_STANDBY, 64, reached);
  if (!reached) give_up({what, ": port never qualified"});

  // The qualifying samples lie beyond 2^47 raw and reach the gate with u limited
  far_ns = real'(offset_ns > 0.0 ? seen_far_min : seen_far_max) / TWO_16;
  $display("%s: %0d results with u limited high, %0d low, e_pbo %.3f ns to %.3f ns", what,
           seen_pd_high, seen_pd_low, real'(seen_far_min) / TWO_16, real'(seen_far_max) / TWO_16);
  check((offset_ns > 0.0 ? seen_pd_high : seen_pd_low) >= 8, $sformatf(
        "%s: %0d results with u limited", what, offset_ns > 0.0 ? seen_pd_high : seen_pd_low));
  check(real'(seen_far_max - seen_far_min) / TWO_16 < OFFSET_TOLERANCE_NS &&
        far_ns - offset_ns < OFFSET_TOLERANCE_NS && offset_ns - far_ns < OFFSET_TOLERANCE_NS,
        $sformatf("%s: e_pbo %.3f ns to %.3f ns, about %.0f ns expected", what,
                  real'(seen_far_min) / TWO_16, real'(seen_far_max) / TWO_16, offset_ns));

  reg_write(REG_CTRL, 1);
  wait_state(port, PORT_SELECTED, 16, reached);
  if (!reached) give_up({what, ": port never selected"});
  wait_mode(MODE_ACQUIRE, 4, reached);
  if (!reached) give_up({what, ": no ACQUIRE after the selection"});
  wait_ticks(2);
  step_ns = real'(seen_step_sec) * dnd_tb_pkg::NS_PER_SEC + real'(seen_step_ns);
  $display("%s: first selection stepped by %0d s and %0d ns", what, seen_step_sec, seen_step_ns);
  check(seen_bus_steps == steps_before + 1 && step_ns - offset_ns < OFFSET_TOLERANCE_NS &&
        offset_ns - step_ns < OFFSET_TOLERANCE_NS, $sformatf(
        "%s: %0d steps at the first selection, the last %0d s %0d ns, %.0f ns expected", what,
        seen_bus_steps - steps_before, seen_step_sec, seen_step_ns, offset_ns));

  wait_mode(MODE_TRACK, 2000, locked);
  if (!locked) give_up({what, ": no lock"});
  check_te_span(64, TRACK_LIMIT_PS, {what, ", tracking"});
endtask

task automatic test_far_master();
  localparam int REG_STEP_THR = 'h094;
  localparam int REG_CNT_STEP = 'h10C;
  bit reached;
  cycle_limit = 40_000_000;
  apply_reset(8);
  fork
    watch_servo();
  join_none
  program_rate(RATE_LOG2);
  program_gains(RATE_LOG2, ACQUIRE_FRACTION, TRACK_FRACTION);
  reg_write(REG_STEP_THR, 32'd2_150_000_000);

  far_part(0, 2.2e9, "far_master ahead");
  expect_reg(REG_CNT_STEP, 1, '1, "far_master ahead: steps");

  // Back to FREE_RUN, port 0 off, and a new master 2.2 s behind on port 1
  reg_write(REG_CTRL, 0);
  wait_mode(MODE_FREE_RUN, 4, reached);
  if (!reached) give_up("far_master: no FREE_RUN after the servo was disabled");
  links[0].send = 1'b0;
  reg_write(port_reg(0, REG_PORT_CTRL), {8'd8, 4'd8, 4'd0, 8'(TIME_CHANNEL), 8'd0});
  wait_state(0, PORT_DISABLED, 4, reached);
  far_part(1, -2.2e9, "far_master behind");
  expect_reg(REG_CNT_STEP, 2, '1, "far_master behind: steps");
  expect_reg(REG_CNT_REAL_STEP, 0, '1, "far_master: real steps");
  check(seen_pd > 0, "far_master: no phase detector result");
  finish_test();
endtask
