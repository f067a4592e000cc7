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

// Byte time and overhead that give a one-byte frame a duration of exactly dur/256 ns
task automatic set_duration(input longint dur);
  longint whole;
  whole = dur / NS_UNIT > 200 ? dur / NS_UNIT - 200 : 0;
  sh_overhead = whole;
  sh_byte_time[0] = dur - whole * NS_UNIT;
endtask

// Puts one frame of len bytes on VC v with drops on and grants off, and checks that it is
// dropped or kept
task automatic drop_case(input int v, input int len, input bit dropped, input string what);
  int drops_before;
  drain(2000);
  run(CFG_SETTLE + 3);
  len_min = len;
  len_max = len;
  drops_before = drops_total;
  add_frame(v);
  run(14);
  if (dropped)
    expect_that(q_len[v].size() == 0 && drops_total == drops_before + 1,
                $sformatf("%s: head of VC %0d kept", what, v));
  else
    expect_that(q_len[v].size() == 1 && drops_total == drops_before,
                $sformatf("%s: head of VC %0d dropped", what, v));

  // A longest run of one unit drops any head
  sh_longest[v] = 1;
  run(RUN_AGE + 1);
  drain(100);
  sh_longest[v] = 0;
endtask

task automatic test_drop_rule();
  int v;
  longint longest_ns;
  longint limit_ns;
  set_mode(0, 1, 1);
  always_open = 1'b1;
  for (int u = 0; u < NUM_VCS; u++) sh_longest[u] = 0;
  sh_rate = 0;

  // The example of a 16 ns unit and a longest run of 1,008 ns keeps heads up to 896 ns
  v = NUM_VCS - 1;
  sh_shift = 4;
  sh_longest[v] = 63;
  set_duration(longint'(896) * NS_UNIT);
  drop_case(v, 1, 1'b0, "896 ns under a 1,008 ns run");
  sh_longest[v] = 63;
  set_duration(longint'(896) * NS_UNIT + 1);
  drop_case(v, 1, 1'b1, "896 ns and 1/256 under a 1,008 ns run");

  for (int round = 0; round < 60; round++) begin
    int len;
    int longest;
    longint dur;
    v = $urandom_range(NUM_VCS - 1, 0);
    sh_shift = $urandom_range(14, 0);
    do longest = $urandom_range(254, 1);
    while ((longint'(longest) << sh_shift) <= 97 + (longint'(1) << sh_shift)
           || (longint'(longest) << sh_shift) > 65_000);
    longest_ns = longint'(longest) << sh_shift;
    limit_ns = longest_ns - 96 - (longint'(1) << sh_shift);
    case (round % 4)
      // Exactly at the limit, and 1/256 ns past it
      0: begin
        sh_longest[v] = longest;
        set_duration(limit_ns * NS_UNIT);
        drop_case(v, 1, 1'b0, $sformatf("%0d ns under a %0d ns run", limit_ns, longest_ns));
        sh_longest[v] = longest;
        set_duration(limit_ns * NS_UNIT + 1);
        drop_case(v, 1, 1'b1, $sformatf("%0d ns and 1/256 under a %0d ns run", limit_ns,
                                        longest_ns));
      end
      // A longer frame just inside the limit, then one byte-time step past it
      1: begin
        len = $urandom_range(MAX_FRAME_LEN, 2);
        sh_overhead = limit_ns > longint'(len) * 255 ? limit_ns - longint'(len) * 255 : 0;
        sh_byte_time[0] = (limit_ns - sh_overhead) * NS_UNIT / len;
        dur = longint'(len) * sh_byte_time[0] + sh_overhead * NS_UNIT;
        sh_longest[v] = longest;
        drop_case(v, len, 1'b0, $sformatf("%0d/256 ns under a %0d ns run", dur, longest_ns));
        sh_byte_time[0]++;
        sh_longest[v] = longest;
        drop_case(v, len, 1'b1, $sformatf("%0d/256 ns under a %0d ns run", dur + len,
                                          longest_ns));
      end
      // Within 64 ns of the run, where the old rule kept the head
      default: begin
        if (round % 4 == 2) dur = longest_ns * NS_UNIT;
        else dur = (longest_ns - 64) * NS_UNIT + 1 + $urandom_range(64 * NS_UNIT - 2, 0);
        sh_longest[v] = longest;
        set_duration(dur);
        drop_case(v, 1, 1'b1, $sformatf("%0d/256 ns within 64 ns of a %0d ns run", dur,
                                        longest_ns));
      end
    endcase
  end
endtask

// Longest runs that change while drop_en stays low for the cycle of the change and the four
// after. Head a is due for a drop only under the old runs and head b only under the new.
task automatic drop_swap(input bit early_heads, input bit shift_changes);
  int a;
  int b;
  int old_shift;
  int new_shift;
  int drops_before;
  int raised;
  int b_dropped;
  a = 0;
  b = NUM_VCS - 1;
  old_shift = $urandom_range(6, 3);
  new_shift = shift_changes ? old_shift + 1 : old_shift;

  // Both heads last 1,000 ns. Under the old runs a has 10 units and b 200, and the new runs
  // swap the two, in units twice as long when the shift changes too.
  set_duration(longint'(1000) * NS_UNIT);
  len_min = 1;
  len_max = 1;
  sh_shift = old_shift;
  sh_longest[a] = 10;
  sh_longest[b] = 200;
  set_mode(0, 1, !early_heads);
  run(CFG_SETTLE + 3);
  drops_before = drops_total;
  if (early_heads) begin
    add_frame(a);
    add_frame(b);
    run(40);
  end else begin
    set_mode(0, 1, 1);
    run(10);
    add_frame(a);
    add_frame(b);
    run(2);
  end

  // The list starts
  sh_shift = new_shift;
  sh_longest[a] = shift_changes ? 100 : 200;
  sh_longest[b] = shift_changes ? 5 : 10;
  sh_drop_en = 1'b0;
  run(5);
  sh_drop_en = 1'b1;
  raised = cycle + 1;
  b_dropped = -1;
  for (int k = 0; k < 40; k++) begin
    tick();
    if (r_out[at(cycle)] == OUT_DROP && r_out_vc[at(cycle)] == b) b_dropped = cycle;
  end
  expect_that(drops_total == drops_before + 1,
              $sformatf("%0d drops across the change of runs, 1 expected",
                        drops_total - drops_before));
  expect_that(q_len[a].size() == 1, "head of VC a dropped under the old runs");
  expect_that(b_dropped >= raised && b_dropped <= raised + 2,
              $sformatf("head of VC b dropped in cycle %0d, drop_en raised in %0d", b_dropped,
                        raised));

  sh_longest[a] = 1;
  run(RUN_AGE + 1);
  drain(100);
  for (int u = 0; u < NUM_VCS; u++) sh_longest[u] = 0;
endtask

task automatic test_drop_hold();
  always_open = 1'b1;
  for (int u = 0; u < NUM_VCS; u++) sh_longest[u] = 0;
  for (int round = 0; round < 12; round++) drop_swap(round % 2, (round / 2) % 2);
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
    "drop_rule": test_drop_rule();
    "drop_hold": test_drop_hold();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
