// Locks taken while the loop pulls in

// The time error 256 updates after such a lock may be no worse than the 4.4 ns of
// release 1.2
localparam int LOCK_SETTLE_UPDATES = 256;
localparam real LOCK_SETTLE_LIMIT_PS = 4400.0;

// From reset: one master at master_ppm, the free-run word at F_nom, the gain rule's sets
// for the rate, reset lock registers, and a random master time, so that the first
// selection steps to the master and ACQUIRE pulls in the whole frequency offset
task automatic pullin_case(input string what, input int rate_log2, input real master_ppm,
                           input real jitter_ns);
  longint sec = START_SEC + longint'($urandom_range(100_000));
  real ns = real'($urandom_range(400_000_000)) + real'($urandom) / 4294967296.0;
  int steps_before;
  bit locked;
  int lock_index;
  real settled_ps;
  real peak_ps;

  apply_reset(8);
  fork
    watch_servo();
  join_none
  start_master(0, sec, ns, master_ppm, 0.0, 1);
  links[0].rate_log2 = rate_log2;
  links[0].jitter_ns = jitter_ns;
  u_trace.reference  = 0;
  program_rate(rate_log2);
  program_gains(rate_log2, ACQUIRE_FRACTION, TRACK_FRACTION);
  program_port(0, 0);
  steps_before = seen_bus_steps;
  switch_select(what);
  wait_mode(MODE_TRACK, 2000, locked);
  if (!locked) give_up({what, ": no lock"});
  lock_index = te_trail.size();
  check(seen_bus_steps == steps_before + 1, $sformatf(
        "%s: %0d steps at the first selection, 1 expected", what, seen_bus_steps - steps_before));
  wait_te_trail(lock_index + LOCK_SETTLE_UPDATES);
  te_trail_on = 1'b0;

  // Sample LOCK_SETTLE_UPDATES of the trail is the one taken that many updates after the lock
  settled_ps = te_trail[lock_index+LOCK_SETTLE_UPDATES-1];
  peak_ps = trail_peak(lock_index, lock_index + LOCK_SETTLE_UPDATES);
  $display(
      "%s: lock %0d updates after the first selection at %.3f ns, peak %.3f ns after it, %.3f ns %0d updates after it",
      what, lock_index, te_trail[lock_index-1] / 1000.0, peak_ps / 1000.0, settled_ps / 1000.0,
      LOCK_SETTLE_UPDATES);
  check(settled_ps <= LOCK_SETTLE_LIMIT_PS && settled_ps >= -LOCK_SETTLE_LIMIT_PS, $sformatf(
        "%s: time error %.3f ns %0d updates after the lock, beyond %.1f ns",
        what,
        settled_ps / 1000.0,
        LOCK_SETTLE_UPDATES,
        LOCK_SETTLE_LIMIT_PS / 1000.0
        ));
  check_te_trail(lock_index, lock_index + LOCK_SETTLE_UPDATES, TRACK_LIMIT_PS, 1'b1, $sformatf(
                 "%s, %0d updates from the lock", what, LOCK_SETTLE_UPDATES));
  expect_reg(REG_CNT_LOCK_GAINED, 1, '1, {what, ": locks gained"});
  expect_reg(REG_CNT_LOCK_LOST, 0, '1, {what, ": locks lost"});
endtask

// One case per run, because a reset starts the trace again. +rate_log2 and +master_ppm
// pick the case; 65,536 updates/s at +80 ppm moves the master by the same 1.22 ns per
// update against F_nom as the default 32,768 updates/s at +40 ppm.
task automatic pullin_plusargs(output int rate_log2, output int master_ppm);
  rate_log2  = RATE_LOG2;
  master_ppm = 40;
  void'($value$plusargs("rate_log2=%d", rate_log2));
  void'($value$plusargs("master_ppm=%d", master_ppm));
endtask

task automatic test_lock_during_pullin();
  int rate_log2;
  int master_ppm;
  pullin_plusargs(rate_log2, master_ppm);
  cycle_limit = 30_000_000;
  pullin_case($sformatf("lock_during_pullin %0d/s +%0d ppm", 1 << rate_log2, master_ppm), rate_log2,
              real'(master_ppm), 0.0);
  finish_test();
endtask

task automatic test_lock_pullin_jitter();
  int rate_log2;
  int master_ppm;
  pullin_plusargs(rate_log2, master_ppm);
  cycle_limit = 40_000_000;
  pullin_case($sformatf("lock_pullin_jitter %0d/s +%0d ppm", 1 << rate_log2, master_ppm), rate_log2,
              real'(master_ppm), 8.0);
  finish_test();
endtask

task automatic run_lock_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lock_during_pullin": test_lock_during_pullin();
    "lock_pullin_jitter": test_lock_pullin_jitter();
    default: found = 1'b0;
  endcase
endtask
