// Tests of tb_egress_selector

task automatic traffic(input int pct, input int lo, input int hi);
  len_min = lo;
  len_max = hi;
  for (int v = 0; v < NUM_VCS; v++) arrive_pct[v] = pct;
endtask

task automatic set_mode(input bit grant_on, input bit fit_on, input bit drop_on);
  sh_grant_en = grant_on;
  sh_fit_en = fit_on;
  sh_drop_en = drop_on;
endtask

task automatic random_longest();
  for (int v = 0; v < NUM_VCS; v++) begin
    case ($urandom_range(4))
      0: sh_longest[v] = 0;
      1: sh_longest[v] = RUN_SAT;
      2: sh_longest[v] = $urandom_range(40, 1);
      default: sh_longest[v] = $urandom_range(254, 41);
    endcase
  end
  sh_shift = $urandom_range(4, 0);
endtask

task automatic test_basic();
  traffic(40, 1, 256);
  link_ready_pct = 80;
  set_mode(1, 1, 0);
  run(15_000);
  set_mode(1, 0, 0);
  run(3000);
  set_mode(0, 1, 1);
  random_longest();
  run(3000);
  set_mode(1, 1, 1);
  run(8000);
endtask

task automatic test_priority();
  int top;
  int top_count;
  int lowest;
  int highest;
  top = 0;
  for (int v = 0; v < NUM_VCS; v++) begin
    sh_prio[v] = $urandom_range(3, 1);
    if (sh_prio[v] > top) top = sh_prio[v];
  end
  sh_prio[$urandom_range(NUM_VCS - 1, 0)] = 4;
  top = 4;
  sh_prio[(NUM_VCS > 2) ? 2 : 1] = 4;
  for (int v = 0; v < NUM_VCS; v++) backlog[v] = 3;
  len_min = 1;
  len_max = 64;
  always_open = 1'b1;
  long_window = 1'b1;
  link_ready_pct = 70;
  link_delay_max = 3;
  run(100);
  for (int v = 0; v < NUM_VCS; v++) grants_by_vc[v] = 0;
  run(4000);

  // Only the top priority is served while all VCs stay backlogged, in turns
  top_count = 0;
  lowest = 1 << 30;
  highest = 0;
  for (int v = 0; v < NUM_VCS; v++) begin
    if (sh_prio[v] < top)
      expect_that(grants_by_vc[v] == 0, $sformatf("VC %0d of priority %0d got %0d grants", v,
                                                 sh_prio[v], grants_by_vc[v]));
    else begin
      top_count++;
      if (grants_by_vc[v] < lowest) lowest = grants_by_vc[v];
      if (grants_by_vc[v] > highest) highest = grants_by_vc[v];
    end
  end
  expect_that(highest - lowest <= 1, $sformatf("top VCs took turns unevenly, %0d to %0d grants",
                                              lowest, highest));

  // Mixed traffic with gates that open and close
  always_open = 1'b0;
  long_window = 1'b0;
  for (int v = 0; v < NUM_VCS; v++) begin
    backlog[v] = 0;
    sh_prio[v] = $urandom_range(7, 0);
  end
  drain(20_000);
  traffic(60, 1, 200);
  run(10_000);
endtask

task automatic test_rate();
  int taken_before;
  int start;
  drain(1000);
  always_open = 1'b1;
  long_window = 1'b1;
  link_ready_pct = 100;
  link_delay_min = 1;
  link_delay_max = 3;
  len_min = 1;
  len_max = 1;
  set_mode(1, 1, 0);
  for (int v = 0; v < NUM_VCS; v++) sh_prio[v] = 0;
  sh_prio[0] = 6;
  sh_prio[1] = 3;
  backlog[0] = 4;
  backlog[1] = 4;
  run(50);
  for (int v = 0; v < NUM_VCS; v++) grants_by_vc[v] = 0;
  taken_before = grants_total;
  start = cycle;
  run(1000);
  expect_that(grants_total - taken_before == cycle - start,
              $sformatf("%0d grants in %0d cycles of a ready link", grants_total - taken_before,
                        cycle - start));
  expect_that(grants_by_vc[1] == 0, $sformatf("lower VC got %0d grants", grants_by_vc[1]));

  // Two VCs of one priority take turns, still a grant in every cycle
  sh_prio[1] = 6;
  run(20);
  for (int v = 0; v < NUM_VCS; v++) grants_by_vc[v] = 0;
  taken_before = grants_total;
  start = cycle;
  run(1000);
  expect_that(grants_total - taken_before == cycle - start,
              $sformatf("%0d grants in %0d cycles with two VCs", grants_total - taken_before,
                        cycle - start));
  expect_that(grants_by_vc[0] - grants_by_vc[1] <= 1 && grants_by_vc[1] - grants_by_vc[0] <= 1,
              $sformatf("turns %0d and %0d", grants_by_vc[0], grants_by_vc[1]));

  // Full-size frames with overhead: the window still lets every frame go
  len_min = 200;
  len_max = 256;
  run(1000);
endtask

task automatic test_fit();
  longint need;
  always_open = 1'b1;
  link_ready_pct = 100;
  link_delay_max = 2;
  set_mode(1, 1, 0);
  for (int round = 0; round < 40; round++) begin
    int v;
    int len;
    drain(4000);
    v = $urandom_range(NUM_VCS - 1, 0);
    len = $urandom_range(256, 1);
    sh_byte_time[0] = $urandom_range(2048, 1);
    sh_overhead = $urandom_range(100, 0);
    run(8);
    need = longint'(len) * sh_byte_time[0] + (sh_overhead << BYTE_FRAC_W) + MARGIN;
    need = (need + NS_UNIT - 1) / NS_UNIT;
    for (int u = 0; u < NUM_VCS; u++) window_fixed[u] = 0;
    window_fixed[v] = need - (round % 3 == 0 ? 1 : 0) + (round % 3 == 2 ? 1 : 0);
    if (window_fixed[v] > WINDOW_SAT) window_fixed[v] = WINDOW_SAT;
    len_min = len;
    len_max = len;
    run(4);
    add_frame(v);
    run(12);
    if (round % 3 == 0)
      expect_that(q_len[v].size() == 1, $sformatf("frame that needs %0d ns granted into %0d ns",
                                                    need, window_fixed[v]));
    else
      expect_that(q_len[v].size() == 0, $sformatf("frame not granted into a window of %0d ns",
                                                   window_fixed[v]));
    for (int u = 0; u < NUM_VCS; u++) window_fixed[u] = -1;
  end

  // Tight windows with random traffic
  always_open = 1'b0;
  open_min = 100;
  open_max = 3000;
  window_slack_max = 300;
  traffic(50, 1, 256);
  run(15_000);
endtask

task automatic test_drops();
  set_mode(1, 1, 1);
  traffic(50, 1, 256);
  for (int v = 0; v < NUM_VCS; v++) sh_longest[v] = $urandom_range(30, 1);
  sh_longest[0] = 0;
  sh_longest[NUM_VCS-1] = RUN_SAT;
  sh_shift = 2;
  run(4000);

  // Drops without link_ready and on closed gates
  link_ready_pct = 0;
  closed_max = 6000;
  run(3000);
  link_ready_pct = 60;
  random_longest();
  for (int v = 0; v < NUM_VCS; v++) sh_prio[v] = $urandom_range(7, 0);
  run(8000);
  set_mode(0, 1, 1);
  run(2000);
  set_mode(1, 1, 0);
  run(2000);
endtask

task automatic test_overrun();
  traffic(50, 1, 256);
  link_delay_min = 10;
  link_delay_max = 60;
  open_min = 50;
  open_max = 800;
  closed_max = 400;
  window_slack_max = 0;
  set_mode(1, 0, 0);
  run(8000);
  set_mode(1, 1, 0);
  run(8000);
endtask

task automatic test_modes();
  traffic(40, 1, 256);
  random_longest();
  for (int k = 0; k < 30; k++) begin
    case ($urandom_range(4))
      0: set_mode(1, 0, 0);
      1: set_mode(1, 1, 0);
      2: set_mode(1, 1, 1);
      3: set_mode(0, $urandom_range(1), 1);
      default: set_mode(1, 1, 1);
    endcase
    if ($urandom_range(3) == 0) random_longest();
    run($urandom_range(800, 1));
  end
endtask

task automatic test_rate_change();
  traffic(60, 1, 256);
  set_mode(1, 1, 1);
  random_longest();
  for (int k = 0; k < NUM_RATES; k++) sh_byte_time[k] = $urandom_range(1024, 64);
  run(20);
  for (int k = 0; k < 60; k++) begin
    sh_rate = $urandom_range(NUM_RATES - 1, 0);
    run($urandom_range(300, 1));
  end
endtask

task automatic test_faults();
  traffic(50, 1, 256);
  link_ready_pct = 80;
  for (int k = 0; k < 200; k++) begin
    int v;
    v = $urandom_range(NUM_VCS - 1, 0);
    case ($urandom_range(3))
      0: hidden_until[v] = cycle + $urandom_range(20, 1);
      1: fault_done_pct = $urandom_range(20, 0);
      2: fault_ready_full = $urandom_range(1);
      default: ;
    endcase
    run($urandom_range(150, 5));
  end
  fault_done_pct = 0;
  fault_ready_full = 1'b0;
  run(500);
endtask

task automatic test_config();
  traffic(50, 1, 256);
  set_mode(1, 1, 1);
  random_longest();
  for (int k = 0; k < 80; k++) begin
    case ($urandom_range(2))
      0: sh_byte_time[$urandom_range(NUM_RATES - 1, 0)] = $urandom_range(2048, 1);
      1: sh_overhead = $urandom_range(300, 0);
      default: sh_prio[$urandom_range(NUM_VCS - 1, 0)] = $urandom_range(7, 0);
    endcase
    run($urandom_range(200, 1));
  end
endtask

task automatic test_random();
  int budget;
  budget = cycle_limit - 20_000;
  traffic(40, 1, 256);
  while (cycle < budget) begin
    case ($urandom_range(15))
      0: traffic($urandom_range(200, 0), $urandom_range(64, 1), $urandom_range(256, 64));
      1: set_mode($urandom_range(1), $urandom_range(1), $urandom_range(1));
      2: random_longest();
      3: sh_prio[$urandom_range(NUM_VCS - 1, 0)] = $urandom_range(7, 0);
      4: sh_rate = $urandom_range(NUM_RATES - 1, 0);
      5: sh_byte_time[$urandom_range(NUM_RATES - 1, 0)] = $urandom_range(1024, 1);
      6: sh_overhead = $urandom_range(200, 0);
      7: link_ready_pct = $urandom_range(100, 0);
      8: begin
        link_delay_min = $urandom_range(5, 1);
        link_delay_max = link_delay_min + $urandom_range(40, 0);
      end
      9: begin
        open_min = $urandom_range(500, 30);
        open_max = open_min + $urandom_range(8000, 0);
        closed_max = $urandom_range(3000, 1);
      end
      10: backlog[$urandom_range(NUM_VCS - 1, 0)] = $urandom_range(3, 0);
      11: window_slack_max = $urandom_range(200, 0);
      default: ;
    endcase
    run($urandom_range(1500, 10));
  end
endtask

task automatic run_test(input string name);
  case (name)
    "basic": test_basic();
    "priority": test_priority();
    "rate": test_rate();
    "fit": test_fit();
    "drops": test_drops();
    "overrun": test_overrun();
    "modes": test_modes();
    "rate_change": test_rate_change();
    "faults": test_faults();
    "config": test_config();
    "random": test_random();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
