// Tests of tb_egress_port

function automatic int depth_min(input int n);
  return n > LIST_DEPTH ? LIST_DEPTH : n;
endfunction

task automatic start_running(input sched_list l);
  longint s;
  longint n;
  if (port_mode() === MODE_DISABLED) set_enable(1'b1);
  time_ahead(-5000, s, n);
  commit_list(l, s, n);
  wait_mode(MODE_RUNNING, 4 * int'(l.cycle < 100_000 ? l.cycle : 100_000) + 2000);
endtask

task automatic commit_ahead(input sched_list l, input longint ns_ahead);
  longint s;
  longint n;
  time_ahead(ns_ahead, s, n);
  commit_list(l, s, n);
endtask

function automatic sched_list uniform_list(input longint cycle_ns, input int length,
                                           input longint span);
  sched_list l;
  l = new_list(cycle_ns, $urandom_range(int'(cycle_ns - 1), 0), depth_min(length),
               $urandom_range(3, 0));
  for (int k = 0; k < l.length; k++) l.set_entry(k, random_mask(), span);
  return l;
endfunction

// Hand-worked examples of the model, no port checks
task automatic test_model_examples();
  sched_list l;
  port_model m;
  longint win[MAX_VCS];
  bit wdef[MAX_VCS];
  bit bounded;
  int i;

  hyps[0].check_from = 1 << 30;

  // Eight entries of 130 ns in 1 us: entry 7 is cut to 90 ns
  l = new(1, 8, 1000, 0, 8, 0);
  for (int k = 0; k < 8; k++) l.set_entry(k, 8'h01, 130);
  l.build();
  expect_that(l.last == 7 && l.start[7] == 910 && l.span[7] == 90,
              $sformatf("130 ns list: last %0d start %0d span %0d", l.last, l.start[7], l.span[7]));

  // 40 entries of 32 and 39 ns: entry 27 runs to the end, 45 ns, one short interval
  l = new(2, 8, 1000, 0, 40, 0);
  for (int k = 0; k < 40; k++) l.set_entry(k, 8'h01, k % 2 ? 39 : 32);
  l.build();
  expect_that(l.last == 27 && l.start[27] == 955 && l.span[27] == 45 && l.short_count == 1,
              $sformatf("32/39 list: last %0d start %0d span %0d short %0d", l.last,
                        l.start[27], l.span[27], l.short_count));

  // Short intervals are lengthened to 32 ns
  l = new(3, 8, 1000, 0, 4, 0);
  l.set_entry(0, 8'h01, 0);
  l.set_entry(1, 8'h01, 5);
  l.set_entry(2, 8'h01, 31);
  l.set_entry(3, 8'h01, 100);
  l.build();
  expect_that(l.start[1] == 32 && l.start[2] == 64 && l.start[3] == 96 && l.last == 3
              && l.span[3] == 904, "lengthened list");

  // The entry after 980 ns would get 20 ns, so entry 2 runs on
  l = new(4, 8, 1000, 0, 4, 0);
  l.set_entry(0, 8'h01, 400);
  l.set_entry(1, 8'h01, 400);
  l.set_entry(2, 8'h01, 180);
  l.set_entry(3, 8'h01, 50);
  l.build();
  expect_that(l.last == 2 && l.span[2] == 200, "32 ns rule at 980 ns");

  // Exactly 32 ns left starts the next entry, which the cycle end cuts to 32 ns
  l = new(5, 8, 1000, 0, 3, 0);
  l.set_entry(0, 8'h01, 968);
  l.set_entry(1, 8'h01, 40);
  l.set_entry(2, 8'h01, 40);
  l.build();
  expect_that(l.last == 1 && l.span[1] == 32, "32 ns left");
  l = new(6, 8, 1000, 0, 2, 0);
  l.set_entry(0, 8'h01, 990);
  l.set_entry(1, 8'h01, 5);
  l.build();
  expect_that(l.last == 0 && l.span[0] == 1000, "10 ns left");

  // Runs of VC0 (closed in entry 2) and VC1 (closed in entry 0) with 4 ns units
  l = new(7, 8, 1000, 0, 4, 2);
  l.set_entry(0, 8'b1001, 100);
  l.set_entry(1, 8'b1011, 200);
  l.set_entry(2, 8'b1010, 300);
  l.set_entry(3, 8'b1011, 400);
  l.build();
  expect_that(l.stored[0][0] == 75 && l.stored[1][0] == 50 && l.stored[2][0] == 0
              && l.stored[3][0] == 175, $sformatf("runs of VC0 %0d %0d %0d %0d",
              l.stored[0][0], l.stored[1][0], l.stored[2][0], l.stored[3][0]));
  expect_that(l.stored[0][1] == 0 && l.stored[1][1] == 225 && l.stored[2][1] == 175
              && l.stored[3][1] == 100, "runs of VC1");
  expect_that(l.longest[0] == 175 && l.longest[1] == 225 && l.longest[2] == 0
              && l.longest[3] == 255 && l.endless[3], "longest runs");
  l.shift = 0;
  l.build();
  expect_that(l.stored[0][0] == 255 && l.stored[1][0] == 200 && l.stored[3][0] == 255
              && l.longest[0] == 255, "saturated runs");
  l.shift = 2;
  l.build();

  // Grid starts at least 32 ns ahead
  expect_that(grid_offset(50, 1000, 100) == 50, "grid start at 100 from 50");
  expect_that(grid_offset(70, 1000, 100) == 1030, "grid start at 1100 from 70");
  expect_that(wrap_ns(999_999_990 + grid_offset(999_999_990, 1000, 0)) == 1000,
              "grid start across the second");

  // Windows in entry 1 at 250 ns: VC0 closes at 300, VC1 runs on for 700 ns of table run
  m = new(plog, 8, 1 << 30);
  i = plog.at(2000);
  plog.smp_ns[i] = 250;
  plog.smp_sec[i] = 10;
  plog.cum[i] = 250;
  plog.smp_jump[i] = 1'b0;
  m.mode = MODE_RUNNING;
  m.run = l;
  m.entry = 1;
  m.cycle_cum = 0;
  m.next_cum = 300;
  m.windows(2000, win, wdef, bounded);
  expect_that(wdef[0] && win[0] == 50 && win[1] == 750 && win[3] == 50 + (255 << 2),
              $sformatf("running windows %0d %0d %0d", win[0], win[1], win[3]));

  // A swap due at 400 ns of a list whose entry 0 opens VC0 for 75 units of 4 ns
  m.pend = l;
  m.pend_anchor = ANCHOR_DONE;
  m.pend_cum = 400;
  m.change_sec = 10;
  m.change_ns = 0;
  m.windows(2000, win, wdef, bounded);
  // VC3 is open in every entry of both lists, so the running list's own run is the lesser
  expect_that(win[0] == 50 && win[1] == 150 && win[3] == 50 + (255 << 2),
              $sformatf("windows before a swap %0d %0d %0d", win[0], win[1], win[3]));

  // The pending-grid start at 300 ns is before the change time at 350 ns
  m.pend_cum = 300;
  m.change_ns = 350;
  m.windows(2000, win, wdef, bounded);
  expect_that(win[0] == 50 && win[1] == 100, $sformatf("windows before a change time %0d %0d",
                                                       win[0], win[1]));

  // The change time is a second ahead: no bound from it
  m.change_sec = 11;
  m.windows(2000, win, wdef, bounded);
  expect_that(win[1] == 750, "windows with a change a second ahead");

  // A start at 999,999,998 ns crossed by a sample at 10 s + 3 ns lies in second 9
  i = plog.at(2001);
  plog.smp_ns[i] = 3;
  plog.smp_sec[i] = 10;
  plog.cum[i] = 1000;
  m.change_sec = 9;
  m.change_ns = 999_999_998;
  expect_that(m.swap_due_at(2001, 995), "start in the second before");
  m.change_sec = 10;
  m.change_ns = 0;
  expect_that(!m.swap_due_at(2001, 995), "start before the change second");
endtask

task automatic test_single_list();
  sched_list l;
  set_enable(1'b1);
  run(50);

  l = uniform_list(1000, 8, 130);
  start_running(l);
  run(3000);

  l = new_list(2000, $urandom_range(1999, 0), depth_min(6), 2);
  l.set_entry(0, random_mask(), 5);
  l.set_entry(1, random_mask(), 0);
  l.set_entry(2, random_mask(), 31);
  l.set_entry(3, random_mask(), 200);
  if (l.length > 4) l.set_entry(4, random_mask(), 300);
  if (l.length > 5) l.set_entry(5, random_mask(), 100);
  commit_ahead(l, 3000);
  wait_swap(8000);
  run(5000);

  l = random_list(1000, 16);
  commit_ahead(l, 2000);
  wait_swap(6000);
  run(3000);

  // VC1 open everywhere, VC2 closed everywhere
  l = new_list(1250, $urandom_range(1249, 0), depth_min(5), 1);
  for (int k = 0; k < l.length; k++) l.set_entry(k, (random_mask() | 8'h02) & ~8'h04,
                                                $urandom_range(400, 100));
  commit_ahead(l, 2000);
  wait_swap(6000);
  run(3000);
endtask

task automatic test_e6_short();
  sched_list l;
  set_enable(1'b1);
  if (LIST_DEPTH >= 40) begin
    l = new_list(1000, $urandom_range(999, 0), 40, 0);
    for (int k = 0; k < 40; k++) l.set_entry(k, k % 2 ? 8'hA5 : 8'h5A, k % 2 ? 39 : 32);
  end else begin
    l = new_list(1000, $urandom_range(999, 0), 4, 0);
    l.set_entry(0, 8'hA5, 400);
    l.set_entry(1, 8'h5A, 400);
    l.set_entry(2, 8'hA5, 180);
    l.set_entry(3, 8'h5A, 50);
  end
  start_running(l);
  run(4000);

  l = new_list(1000, $urandom_range(999, 0), 4, 1);
  l.set_entry(0, 8'h0F, 32);
  l.set_entry(1, 8'hF0, 39);
  l.set_entry(2, 8'h3C, 32);
  l.set_entry(3, 8'hC3, 39);
  commit_ahead(l, 2000);
  wait_swap(6000);
  run(3000);

  l = new_list(1000, $urandom_range(999, 0), 2, 0);
  l.set_entry(0, 8'h33, 990);
  l.set_entry(1, 8'hCC, 5);
  commit_ahead(l, 2000);
  wait_swap(6000);
  run(3000);

  l = new_list(1000, $urandom_range(999, 0), 3, 3);
  l.set_entry(0, 8'h55, 968);
  l.set_entry(1, 8'hAA, 40);
  l.set_entry(2, 8'hFF, 40);
  commit_ahead(l, 2000);
  wait_swap(6000);
  run(3000);

  l = new_list(1000, $urandom_range(999, 0), 1, 0);
  l.set_entry(0, 8'h96, 1000);
  commit_ahead(l, 2000);
  wait_swap(6000);
  run(2000);
endtask

task automatic test_swap_times();
  sched_list l;
  longint s;
  longint n;
  set_enable(1'b1);
  noise_pct = 2;
  start_running(random_list(1000, 8));
  run(1000);

  // Change time ahead
  l = random_list(2000, 6);
  commit_ahead(l, 2500 + $urandom_range(2000, 0));
  wait_swap(10000);
  run(2000);

  // Change time a second past
  l = random_list(1000, 5);
  commit_list(l, gen_sec - 1, gen_ns);
  wait_swap(4000);
  run(1500);

  // Exactly on a pending-grid start, and one ns after one
  l = random_list(1000, 4);
  grid_start_ahead(l, 4000, s, n);
  commit_list(l, s, n);
  wait_swap(8000);
  run(1500);
  l = random_list(2500, 4);
  grid_start_ahead(l, 4000, s, n);
  commit_list(l, s, wrap_ns(n + 1) == 0 ? n : n + 1);
  wait_swap(12000);
  run(1500);

  // Change times in the next second
  time_jump(gen_sec, 999_993_000);
  wait_mode(MODE_RUNNING, 4000);
  l = random_list(1000, 4);
  l.phase = 0;
  commit_list(l, gen_sec + 1, 0);
  wait_swap(8000);
  run(1000);
  time_jump(gen_sec, 999_994_000);
  wait_mode(MODE_RUNNING, 4000);
  l = random_list(2000, 4);
  commit_list(l, gen_sec + 1, 700);
  wait_swap(10000);
  run(2000);
endtask

task automatic test_first_list();
  sched_list l;
  run(100);
  set_enable(1'b1);
  run(200);

  l = random_list(1000, 6);
  commit_ahead(l, 3000);
  wait_swap(6000);
  run(2000);

  set_enable(1'b0);
  run(100);
  set_enable(1'b1);
  run(100);

  // Change far ahead, then within 2^17 ns
  l = random_list(5000, 8);
  commit_ahead(l, 1_000_000);
  run(2000);
  cancel();
  run(300);
  l = random_list(2000, 8);
  commit_ahead(l, 133_000);
  run(5000);
  cancel();
  run(300);

  l = random_list(2500, 8);
  commit_ahead(l, 5000);
  wait_swap(10000);
  run(2000);
endtask

task automatic test_cancel();
  sched_list l;
  longint s;
  longint n;
  set_enable(1'b1);
  start_running(random_list(1000, 8));

  l = random_list(2000, 6);
  commit_ahead(l, 1_000_000);
  run(1000);
  cancel();
  run(500);
  cancel();
  run(200);

  l = random_list(1000, 6);
  commit_ahead(l, 2000);
  wait_swap(6000);
  run(500);

  // Cancels from before to after the swap
  for (int offset = -12; offset <= 10; offset += 2) begin
    l = random_list(1000, 4);
    grid_start_ahead(l, 3000, s, n);
    commit_list(l, s, n);
    run_until_near(s, n, offset, 8000);
    cancel();
    run(1200);
    wait_idle_commit(4000);
  end

  // Cancel in FIRST
  set_enable(1'b0);
  set_enable(1'b1);
  commit_ahead(random_list(1000, 4), 500_000);
  run(400);
  cancel();
  run(400);
  commit_ahead(random_list(1000, 4), 2000);
  wait_swap(6000);
  run(500);
endtask

task automatic test_disable();
  sched_list l;
  longint s;
  longint n;
  set_enable(1'b1);
  start_running(random_list(1000, 8));
  run(1500);
  set_enable(1'b0);
  run(300);
  set_enable(1'b1);
  run(200);
  start_running(random_list(2000, 8));
  run(1000);

  commit_ahead(random_list(1000, 4), 500_000);
  run(300);
  set_enable(1'b0);
  run(100);
  set_enable(1'b1);
  run(100);
  commit_ahead(random_list(1000, 4), 20_000);
  run(500);
  set_enable(1'b0);
  run(100);
  set_enable(1'b1);

  // Disables from before to after the swap
  for (int offset = -10; offset <= 8; offset += 3) begin
    start_running(random_list(1000, 6));
    l = random_list(1000, 4);
    grid_start_ahead(l, 3000, s, n);
    commit_list(l, s, n);
    run_until_near(s, n, offset, 8000);
    set_enable(1'b0);
    run(100);
    set_enable(1'b1);
    run(100);
  end
endtask

task automatic test_jump_running();
  set_enable(1'b1);
  noise_pct = 2;
  start_running(random_list(1000, 8));
  run(1000);

  time_jump_by(5000);
  wait_mode(MODE_RUNNING, 4000);
  run(800);
  time_jump_by(-3000);
  wait_mode(MODE_RUNNING, 4000);
  run(800);
  time_jump_by(8);
  wait_mode(MODE_RUNNING, 4000);
  run(500);
  time_invalid(1);
  wait_mode(MODE_RUNNING, 4000);
  run(500);
  time_bad_ns();
  wait_mode(MODE_RUNNING, 4000);
  run(500);

  // A run of jump samples counts once
  time_jump_by(100);
  time_jump_by(70_000);
  time_jump_by(-20);
  wait_mode(MODE_RUNNING, 4000);
  run(500);

  // A jump in SAFE_READY
  time_jump_by(20_000);
  wait_mode(MODE_SAFE_READY, 4000);
  time_jump_by(1500);
  wait_mode(MODE_RUNNING, 4000);
  run(1000);

  start_running(random_list(4000, 12));
  for (int k = 0; k < 6; k++) begin
    time_jump_by($urandom_range(40_000, 0) - 20_000);
    run($urandom_range(3000, 20));
  end
  wait_mode(MODE_RUNNING, 8000);
  run(3000);
endtask

task automatic test_jump_first();
  sched_list l;
  set_enable(1'b1);
  l = random_list(1000, 6);
  commit_ahead(l, 30_000);
  run(500);
  time_jump_by(2000);
  wait_mode(MODE_SAFE_READY, 4000);
  wait_swap(30_000);
  run(1500);

  // Jump before the pending anchor is done
  set_enable(1'b0);
  set_enable(1'b1);
  rem_wait_max = 5;
  rem_lat_min = 35;
  l = random_list(2000, 6);
  commit_ahead(l, -3000);
  run(3);
  time_jump_by(4000);
  wait_swap(10_000);
  run(1500);

  set_enable(1'b0);
  set_enable(1'b1);
  l = random_list(1000, 6);
  commit_ahead(l, 8000);
  run(20);
  time_invalid(15);
  run(40);
  time_jump_by(-700);
  wait_swap(12_000);
  run(1500);
endtask

task automatic test_jump_anchor();
  sched_list l;
  rem_lat_min = 30;
  rem_lat_max = 39;
  rem_wait_max = 60;
  set_enable(1'b1);
  start_running(random_list(1000, 8));
  run(800);

  // Jumps while the running anchor is in flight
  for (int k = 0; k < 5; k++) begin
    time_jump_by($urandom_range(9000, 0) - 3000);
    run($urandom_range(90, 4));
    time_jump_by($urandom_range(9000, 0) - 3000);
    wait_mode(MODE_RUNNING, 6000);
    run($urandom_range(900, 100));
  end

  // Jumps while the pending anchor is in flight
  for (int k = 0; k < 4; k++) begin
    l = random_list(2000, 5);
    commit_ahead(l, 15_000);
    run($urandom_range(60, 1));
    time_jump_by($urandom_range(6000, 0) - 3000);
    wait_swap(20_000);
    run(600);
  end
endtask

task automatic test_jump_pending();
  sched_list l;
  longint cycles[3];
  cycles[0] = 1000;
  cycles[1] = 2000;
  cycles[2] = 2500;
  set_enable(1'b1);
  start_running(random_list(1000, 8));
  for (int k = 0; k < 8; k++) begin
    int ahead;
    rem_wait_max = $urandom_range(80, 0);
    l = random_list(cycles[$urandom_range(2, 0)], 6);
    ahead = $urandom_range(6000, 1500);
    commit_ahead(l, ahead);

    // Jump before the change time, mostly after the pending anchor
    run($urandom_range(ahead / 2, 20));
    time_jump_by($urandom_range(4000, 0) - 1000);
    wait_idle_commit(20_000);
    run(500);
  end
endtask

task automatic test_cycle_1s();
  sched_list l;
  longint phase;
  set_enable(1'b1);
  phase = wrap_ns(gen_ns + 20_000);
  l = new_list(NS_SEC, phase, depth_min(5), 15);
  l.set_entry(0, 8'h0F, 3000);
  l.set_entry(1, 8'hF1, 5000);
  l.set_entry(2, 8'h3C, 20);
  l.set_entry(3, 8'hC3, 2000);
  if (l.length > 4) l.set_entry(4, 8'h99, 10);
  commit_list(l, gen_sec - 1, 0);
  wait_swap(20_000);
  run(8000);

  // Back to shortly before the start of the next second's cycle
  time_jump(gen_sec + 1, wrap_ns(phase - 4000));
  wait_mode(MODE_RUNNING, 6000);
  run(8000);

  l = new_list(NS_SEC, wrap_ns(gen_ns + 15_000), depth_min(3), 4);
  l.set_entry(0, 8'h81, 1000);
  l.set_entry(1, 8'h7E, 1000);
  l.set_entry(2, 8'h18, 1000);
  commit_list(l, gen_sec - 1, 0);
  wait_swap(20_000);
  run(2000);
  time_sec_step(3);
  run(2000);
endtask

task automatic test_cycle_1us();
  sched_list l;
  time_jump(gen_sec, 999_996_000);
  noise_pct = 2;
  set_enable(1'b1);
  l = uniform_list(1000, 8, 125);
  l.phase = 999;
  commit_list(l, gen_sec + 1, 0);
  wait_swap(8000);
  run(4000);

  l = random_list(1000, 8);
  l.phase = 0;
  commit_ahead(l, 1500);
  wait_swap(4000);
  run(3000);
endtask

task automatic test_sec_steps();
  sched_list l;
  set_enable(1'b1);
  noise_pct = 2;
  start_running(random_list(1000, 8));
  time_sec_step(2);
  run(500);
  time_sec_step(-1);
  run(500);

  // The change time five seconds ahead becomes near by a step
  l = random_list(2000, 6);
  commit_list(l, gen_sec + 5, wrap_ns(gen_ns + 1500));
  run(1500);
  time_sec_step(5);
  wait_swap(4000);
  run(1000);

  // A step back puts the change two seconds ahead, a step forward makes it past
  l = random_list(1000, 6);
  commit_ahead(l, 3000);
  run(100);
  time_sec_step(-2);
  run(3000);
  expect_that(port_pending() === 1'b1, $sformatf("cycle %0d: swap despite the change time two seconds ahead", cycle));
  time_sec_step(2);
  wait_swap(4000);
  run(1000);

  l = random_list(2500, 6);
  commit_list(l, gen_sec + 1, wrap_ns(gen_ns - 2000));
  run(200);
  time_sec_step(1);
  wait_swap(6000);
  run(1000);
endtask

task automatic test_valid_loss();
  sched_list l;
  set_enable(1'b1);
  start_running(random_list(1000, 8));
  run(1000);
  time_invalid(1);
  wait_mode(MODE_RUNNING, 4000);
  time_invalid(50);
  wait_mode(MODE_RUNNING, 4000);
  run(500);

  set_enable(1'b0);
  set_enable(1'b1);
  l = random_list(1000, 6);
  commit_ahead(l, 20_000);
  run(300);
  time_invalid(10);
  wait_swap(20_000);
  run(1000);

  // IDLE and DISABLED ports ignore jumps
  set_enable(1'b0);
  set_enable(1'b1);
  run(50);
  time_invalid(10);
  run(300);
  set_enable(1'b0);
  time_invalid(10);
  run(300);
endtask

task automatic test_random();
  sched_list l;
  longint s;
  longint n;
  longint cycles[6];
  int budget;
  cycles[0] = 1000;
  cycles[1] = 2000;
  cycles[2] = 2500;
  cycles[3] = 4000;
  cycles[4] = 5000;
  cycles[5] = 8000;
  budget = cycle_limit - 30_000;
  noise_pct = 3;
  set_enable(1'b1);
  start_running(random_list(1000, 8));
  while (cycle < budget) begin
    rem_wait_max = $urandom_range(80, 0);
    rem_lat_min = $urandom_range(20, 1);
    case ($urandom_range(19))
      0, 1, 2, 3, 4: begin
        if (port_pending() !== 1'b1 && port_mode() !== MODE_DISABLED) begin
          l = random_list(cycles[$urandom_range(5, 0)], $urandom_range(LIST_DEPTH, 1));
          case ($urandom_range(3))
            0: commit_ahead(l, -$urandom_range(100_000, 0));
            1: begin
              grid_start_ahead(l, $urandom_range(20_000, 100), s, n);
              commit_list(l, s, n);
            end
            default: commit_ahead(l, $urandom_range(30_000, 0));
          endcase
        end
      end
      5: cancel();
      6, 7: time_jump_by($urandom_range(60_000, 0) - 20_000);
      8: time_invalid($urandom_range(30, 1));
      9: time_sec_step($urandom_range(4, 0) - 2);
      10: begin
        set_enable(1'b0);
        run($urandom_range(50, 1));
        set_enable(1'b1);
      end
      11: if (!(port_mode() inside {MODE_SAFE_ANCHOR, MODE_SAFE_READY})) sh_safe = MASK_W'($urandom);
      12: scribble_edit_bank();
      13: req_hold = $urandom_range(5, 1);
      14: time_bad_ns();
      default: ;
    endcase
    run($urandom_range(3000, 50));
  end
endtask

// A second jump at each cycle of an anchor, so that every step of the anchor sees a restart,
// first on the running grid alone and then with the pending grid beside it
task automatic test_jump_sweep();
  sched_list l;
  rem_lat_min = 6;
  rem_lat_max = 12;
  rem_wait_max = 3;
  set_enable(1'b1);
  start_running(random_list(1000, 8));
  run(500);
  for (int offset = 0; offset < 40; offset++) begin
    time_jump_by($urandom_range(9000, 0) - 3000);
    run(offset);
    time_jump_by($urandom_range(9000, 0) - 3000);
    wait_mode(MODE_RUNNING, 6000);
    run($urandom_range(300, 100));
  end

  for (int offset = 0; offset < 40; offset += 3) begin
    l = random_list(2000, 5);
    commit_ahead(l, 15_000);
    wait_mode(MODE_RUNNING, 2000);
    run(offset);
    time_jump_by($urandom_range(6000, 0) - 3000);
    wait_swap(20_000);
    run(400);
  end
endtask

// A first list cancelled while the port anchors after a jump, and again once it is
// SAFE_READY: with no list left the port is IDLE, and a new commit starts afresh
task automatic test_cancel_safe();
  sched_list l;
  rem_lat_min = 30;
  rem_lat_max = 39;
  rem_wait_max = 40;
  set_enable(1'b1);

  l = random_list(1000, 6);
  commit_ahead(l, 40_000);
  wait_mode(MODE_FIRST, 2000);
  run(400);
  time_jump_by(2000);
  run(2);
  expect_that(port_mode() === MODE_SAFE_ANCHOR, "SAFE_ANCHOR after the jump");
  cancel();
  wait_mode(MODE_IDLE, 100);
  run(500);

  l = random_list(1000, 6);
  commit_ahead(l, 40_000);
  wait_mode(MODE_FIRST, 2000);
  run(400);
  time_jump_by(2000);
  wait_mode(MODE_SAFE_READY, 4000);
  run(50);
  cancel();
  wait_mode(MODE_IDLE, 100);
  run(500);

  commit_ahead(random_list(1000, 6), 3000);
  wait_swap(10_000);
  run(1000);
endtask

task automatic run_test(input string name);
  case (name)
    "model_examples": test_model_examples();
    "single_list": test_single_list();
    "e6_short": test_e6_short();
    "swap_times": test_swap_times();
    "first_list": test_first_list();
    "cancel": test_cancel();
    "disable": test_disable();
    "jump_running": test_jump_running();
    "jump_first": test_jump_first();
    "jump_anchor": test_jump_anchor();
    "jump_pending": test_jump_pending();
    "cycle_1s": test_cycle_1s();
    "cycle_1us": test_cycle_1us();
    "sec_steps": test_sec_steps();
    "valid_loss": test_valid_loss();
    "random": test_random();
    "jump_sweep": test_jump_sweep();
    "cancel_safe": test_cancel_safe();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
