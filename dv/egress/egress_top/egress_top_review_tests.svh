// Directed tests of the review findings E1 to E7

task automatic backlog(input int p, input int v, input int shortest, input int longest,
                       input int frames = 4);
  traffic[p].backlog[v] = frames;
  traffic[p].depth[v] = frames + 2;
  traffic[p].min_len[v] = shortest;
  traffic[p].max_len[v] = longest;
  traffic[p].load[v] = 0;
  traffic[p].stopped = 0;
endtask

task automatic require(input bit condition, input string what);
  if (!condition) tb_error(what);
endtask

// E1: every port commits one change time that is a start of the new grid
task automatic test_e1_common_change();
  longint change = 1000 * NS_PER_S;
  logic [31:0] data;
  initial_reset();
  clock_time.set_time(999, 999_880_000);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_setup(p, $urandom & 32'h7777_7777, 8'h81, 20, 256, 512, 128, 1024);
    enable_port(p);
    two_entry_list(10_000, 0, 8'h0F, 8'h3C);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 10 * US);
    random_load(p, 40);
  end
  run_us(20);

  // New lists of C = 125 us with P = 0, so 1,000 s is a grid start
  for (int p = 0; p < NUM_PORTS; p++) begin
    lists.cycle = 125_000;
    lists.phase = 0;
    lists.length = 3;
    lists.shift = 9;
    lists.set_entry(0, 8'hF0, 40_000);
    lists.set_entry(1, 8'h0F, 40_000);
    lists.set_entry(2, 8'hFF, 45_000);
    write_list(p);
    commit_at(p, change);
  end
  run_until(change + 30 * US);
  model.flush(cycle);
  for (int p = 0; p < NUM_PORTS; p++) begin
    require(model.settled_port(p) && model.state(p).swaps == 2 &&
            model.state(p).swapped_at > 0, $sformatf("port %0d did not swap twice", p));
    reg_check(preg(p, PREG_STATUS), data, "STATUS after the common swap");
    reg_check(preg(p, PREG_RUN_CYCLE), data, "RUN_CYCLE after the common swap");
  end
  end_test();
endtask

// E2: no frame ends after its gate closes around a swap mid-entry, a swap on a cycle
// end, a jump with a SAFE_MASK VC backlogged, and the first list after enable
task automatic test_e2_gate_close();
  longint now;
  initial_reset();
  clock_time.set_time(2000, 100_000_000);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int v = p % NUM_VCS;
    bit [7:0] own = 8'(1 << v);
    port_setup(p, 32'h7777_7777, own, 30, 512, 256, 1024, 128);
    enable_port(p);
    backlog(p, v, 200, 256);
    for (int u = 0; u < NUM_VCS; u++) if (u != v) begin
      traffic[p].load[u] = 20;
      traffic[p].max_len[u] = 64;
      traffic[p].depth[u] = 4;
    end
    case (p % 4)
      // First list after enable: the port is IDLE with a backlog, then FIRST
      2: begin
        run_us(8);
        two_entry_list(20_000, 3_000, ~own, 8'hFF);
        write_list(p);
        commit_at(p, clock_time.now_abs() + 20 * US);
      end
      default: begin
        two_entry_list(20_000, 0, 8'hFF, ~own);
        lists.set_entry(0, 8'hFF, 15_000);
        lists.set_entry(1, ~own, 5_000);
        if (p % 4 == 3) begin
          lists.set_entry(0, ~own, 5_000);
          lists.set_entry(1, 8'hFF, 15_000);
        end
        write_list(p);
        commit_at(p, clock_time.now_abs() + 10 * US);
      end
    endcase
  end
  run_us(30);

  // Swap mid-entry (ports 0 mod 4) and on a cycle end (ports 3 mod 4)
  now = clock_time.now_abs();
  for (int p = 0; p < NUM_PORTS; p++) begin
    int v = p % NUM_VCS;
    bit [7:0] own = 8'(1 << v);
    if (p % 4 == 0) begin
      two_entry_list(20_000, 7_000, ~own, 8'hFF);
      write_list(p);
      commit_at(p, now + 25 * US);
    end else if (p % 4 == 3) begin
      two_entry_list(20_000, 0, ~own, 8'hFF);
      write_list(p);
      commit_at(p, now + 25 * US);
    end
  end
  run_us(45);

  // Jump with the SAFE_MASK VC backlogged
  clock_time.step_ns(37_123);
  run_us(40);
  model.flush(cycle);
  require(model.tight_checks > 0, "no grant came within 2 us of its gate closing");
  end_test();
endtask

// E3: 500 ns entries keep VC0 open for 20 us; one lane makes the longest frames too long
task automatic test_e3_lane_loss_drop();
  longint dropped_before;
  longint sent_before[NUM_PORTS];
  initial_reset();
  clock_time.set_time(3000, 0);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_setup(p, 32'h0000_0007, 8'h01, 100, 20 * 256, 80 * 256, 20 * 256, 20 * 256);
    enable_port(p);
    lists.cycle = 25_000;
    lists.phase = 1_000 * p;
    lists.length = 41;
    lists.shift = 7;
    for (int k = 0; k < 40; k++) lists.set_entry(k, (k % 2) ? 8'h0F : 8'hF1, 500);
    lists.set_entry(40, 8'hFE, 5_000);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 8 * US);
    backlog(p, 0, 1, 120, 2);
    for (int v = 1; v < NUM_VCS; v++) begin
      traffic[p].load[v] = 5;
      traffic[p].max_len[v] = 32;
    end
  end
  run_us(40);
  model.flush(cycle);
  dropped_before = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    dropped_before += model.drops[p];
    sent_before[p] = traffic[p].sent_vc[0];
    traffic[p].rate = 1;
  end

  // Frames of 249 bytes and more last longer than the 19,968 ns longest run on one lane
  for (int round = 0; round < 4; round++) begin
    for (int p = 0; p < NUM_PORTS; p++) traffic[p].add(0, $urandom_range(249, 256), cycle);
    run_us(25);
  end
  model.flush(cycle);
  for (int p = 0; p < NUM_PORTS; p++) begin
    require(model.drops[p] > 0, $sformatf("port %0d dropped nothing on one lane", p));
    require(traffic[p].sent_vc[0] > sent_before[p] + 3,
            $sformatf("port %0d VC0 sent %0d frames on one lane", p,
                      traffic[p].sent_vc[0] - sent_before[p]));
  end
  require(dropped_before == 0, "drops before the lane loss");
  for (int p = 0; p < NUM_PORTS; p++) traffic[p].rate = 0;

  // Heads of 17 to 32 bytes fit only the 5 us entry, so a VC whose eight queued frames are
  // all of that size drains over eight cycles of 25 us
  end_test(250);
endtask

// E4: a grant every cycle for 1-byte frames, and no lower-priority grant meanwhile
task automatic test_e4_rate_rank();
  int high = NUM_VCS - 1;
  longint grants_high;
  longint grants_low;
  longint span;
  initial_reset();
  clock_time.set_time(4000, 0);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit [31:0] priorities = 32'h0000_0001;
    priorities[4*high+:3] = 3'd7;
    port_setup(p, priorities, 8'hFF, 0, 128, 128, 128, 128);
    enable_port(p);
    lists.cycle = 10_000;
    lists.phase = 0;
    lists.length = 2;
    lists.shift = 6;
    lists.set_entry(0, 8'hFF, 5_000);
    lists.set_entry(1, 8'(1 << high) | 8'h01, 5_000);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 8 * US);
  end
  run_us(15);
  for (int p = 0; p < NUM_PORTS; p++) backlog(p, high, 1, 1, 6);
  run_us(2);
  model.flush(cycle);
  grants_high = model.grants[0][high];
  span = cycle;
  run_us(10);
  model.flush(cycle);
  span = cycle - span;
  grants_high = model.grants[0][high] - grants_high;
  $display("port 0: %0d grants of VC %0d in %0d cycles", grants_high, high, span);
  require(grants_high >= span - 8, "the ready link did not get a grant every cycle");

  // Lower priority backlogged too
  for (int p = 0; p < NUM_PORTS; p++) backlog(p, 0, 1, 1, 6);
  model.flush(cycle);
  grants_low = model.grants[0][0];
  run_us(10);
  model.flush(cycle);
  require(model.grants[0][0] - grants_low <= 2, "lower-priority grants while the high VC was eligible");

  // The high VC empties and the low one takes every cycle
  for (int p = 0; p < NUM_PORTS; p++) traffic[p].backlog[high] = 0;
  run_us(10);
  end_test();
endtask

// E5: a step with C = 1 us and commits pending on every port
task automatic test_e5_jump_anchor();
  int first_jumps;
  longint worst = 0;
  initial_reset();
  clock_time.set_time(5000, 0);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_setup(p, $urandom & 32'h7777_7777, 8'h30, 10, 128, 128, 128, 128);
    enable_port(p);
    lists.cycle = 1_000;
    lists.phase = 61 * p;
    lists.length = 2;
    lists.shift = 2;
    lists.set_entry(0, 8'hFF, 500);
    lists.set_entry(1, 8'h0F, 500);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 8 * US);
    for (int v = 0; v < NUM_VCS; v++) begin
      traffic[p].load[v] = 30;
      traffic[p].max_len[v] = 48;
      traffic[p].depth[v] = 4;
    end
  end
  run_us(15);
  for (int p = 0; p < NUM_PORTS; p++) begin
    lists.cycle = 2_000;
    lists.phase = 17 * p;
    lists.set_entry(0, 8'hC3, 1_200);
    lists.set_entry(1, 8'h3C, 800);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 1000 * US);
  end
  run_us(5);
  model.flush(cycle);
  first_jumps = model.jump_ends.size();

  clock_time.step_ns(123_457);
  run_us(6);
  clock_time.step_ns(-2_222);
  run(150);
  clock_time.step_ns(400_000);
  run_us(8);
  model.flush(cycle);
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint last_jump = model.jump_ends[model.jump_ends.size() - 1];
    longint resumed = model.state(p).resumed_at;
    require(model.settled_port(p) && resumed > last_jump,
            $sformatf("port %0d shows no resumption after the last jump", p));
    if (resumed > last_jump) begin
      $display("port %0d resumed %0d cycles after the last jump sample", p, resumed - last_jump);
      worst = max2(worst, resumed - last_jump);
    end
  end
  $display("latest resumption %0d cycles after the jump, bound %0d cycles plus one cycle time",
           worst, 2 * NUM_PORTS * 40);
  require(model.jump_ends.size() == first_jumps + 3, "the three steps were not three jumps");
  run_us(40);
  end_test();
endtask

// E6: 32 and 39 ns entries alternating in a 1 us cycle
task automatic test_e6_short_entries();
  logic [31:0] data;
  initial_reset();
  clock_time.set_time(6000, 0);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_setup(p, $urandom & 32'h7777_7777, 8'h00, 0, 64, 64, 64, 64);
    enable_port(p);
    lists.cycle = 1_000;
    lists.phase = 7 * p;
    lists.length = 40;
    lists.shift = 0;
    for (int k = 0; k < 40; k++) lists.set_entry(k, 8'(k * 29 + 5) | 8'h01, (k % 2) ? 39 : 32);
    lists.set_entry(27, 8'h5A, 39);
    lists.set_entry(28, 8'hA5, 32);
    lists.set_entry(0, 8'h81, 32);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 8 * US);
    for (int v = 0; v < NUM_VCS; v++) begin
      traffic[p].load[v] = 50;
      traffic[p].max_len[v] = 8;
      traffic[p].depth[v] = 4;
    end
  end
  run_us(20);
  for (int p = 0; p < NUM_PORTS; p++) reg_check(preg(p, PREG_SHORT), data, "SHORT of the 32/39 list");

  // Entries below 32 ns are lengthened and count too
  for (int p = 0; p < NUM_PORTS; p++) begin
    lists.length = 12;
    for (int k = 0; k < 12; k++) lists.set_entry(k, 8'(k * 53 + 1), (k % 3 == 1) ? 9 : 100);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 6 * US);
  end
  run_us(20);
  end_test();
endtask

// E7: retries delay the done strobes of back-to-back frames of two VCs
task automatic test_e7_retry_overruns();
  longint total = 0;
  initial_reset();
  clock_time.set_time(7000, 0);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_setup(p, 32'h0000_0011, 8'h03, 20, 256, 256, 256, 256);
    enable_port(p);
    lists.cycle = 10_000;
    lists.phase = 0;
    lists.length = 3;
    lists.shift = 5;
    lists.set_entry(0, 8'h01, 4_000);
    lists.set_entry(1, 8'h02, 4_000);
    lists.set_entry(2, 8'h00, 2_000);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 8 * US);
    backlog(p, 0, 20, 200);
    backlog(p, 1, 20, 200);
    traffic[p].retry_percent = 50 + 5 * p;
    traffic[p].retry_cycles = 4 * CYCLES_PER_US;
  end
  run_us(100);
  model.flush(cycle);
  for (int p = 0; p < NUM_PORTS; p++) total += model.overruns[p];
  $display("overruns counted by the model: %0d", total);
  require(total > 0, "no overrun happened");
  end_test(80);
endtask
