// Tests of tb_egress_top, selected with +test=NAME

localparam longint US = 1000;
localparam int CYCLES_PER_US = 600;
localparam bit [31:0] CTRL_ON = 32'h1;
localparam bit [31:0] CTRL_GO = 32'h11;

bit need_grants = 1'b1;
string test_name;

// Addresses

function automatic int preg(int p, int offset);
  return int'(PORT_BASE) + (p << PORT_STRIDE_LOG2) + offset;
endfunction

function automatic int entry_addr(int p, int bank, int e);
  return int'(LIST_BASE) + (p << LIST_PORT_STRIDE_LOG2) + (bank << LIST_BANK_STRIDE_LOG2) + 4 * e;
endfunction

function automatic bit [7:0] vc_bits();
  return 8'((1 << NUM_VCS) - 1);
endfunction

// Register access

task automatic reg_write(input int address, input logic [31:0] data,
                         input logic [3:0] strobes = 4'hF, input logic [2:0] prot = 3'b000);
  logic [1:0] resp;
  longint taken, answered;
  u_axi.write(address, data, resp, taken, answered, strobes, prot);
  model.bus_write(taken, answered, address, data, strobes, resp);
endtask

task automatic reg_write_expect(input int address, input logic [31:0] data,
                                input logic [1:0] expected, input string why,
                                input logic [3:0] strobes = 4'hF);
  logic [1:0] resp;
  longint taken, answered;
  u_axi.write(address, data, resp, taken, answered, strobes);
  model.bus_write(taken, answered, address, data, strobes, resp);
  if (resp !== expected)
    tb_error($sformatf("%s: write of 0x%08x to 0x%04x answered %0d, expected %0d", why, data,
                       address, resp, expected));
endtask

// Read checked against the model; the model is brought up to the read first
task automatic reg_check(input int address, output logic [31:0] data, input string why = "",
                         input logic [2:0] prot = 3'b000);
  logic [1:0] resp;
  int expected_resp;
  bit [31:0] value;
  bit [31:0] known;
  u_axi.read(address, data, resp, prot);
  model.flush(cycle);
  model.expect_read(address, expected_resp, value, known);
  if (expected_resp != 3 && int'(resp) != expected_resp)
    tb_error($sformatf("%s read of 0x%04x answered %0d, expected %0d", why, address, resp,
                       expected_resp));
  else if (resp == 2'b00 && ((data ^ value) & known) != 0)
    tb_error($sformatf("%s read of 0x%04x gave 0x%08x, model 0x%08x under 0x%08x", why, address,
                       data, value, known));
endtask

task automatic reg_read(input int address, output logic [31:0] data);
  logic [1:0] resp;
  u_axi.read(address, data, resp);
  if (resp != 2'b00) tb_error($sformatf("read of 0x%04x answered %0d", address, resp));
endtask

// Running

task automatic run(input longint cycles);
  repeat (cycles) @(posedge clk);
endtask

task automatic run_us(input longint us);
  run(us * CYCLES_PER_US);
endtask

task automatic run_until(input longint abs_ns);
  while (clock_time.now_abs() < abs_ns) @(posedge clk);
endtask

task automatic initial_reset();
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
endtask

task automatic apply_reset(input int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
endtask

// Ports

task automatic port_setup(input int p, input bit [31:0] priorities, input bit [7:0] safe,
                          input int overhead_ns, input int bt0, input int bt1, input int bt2,
                          input int bt3);
  reg_write(preg(p, PREG_PRIORITY), priorities);
  reg_write(preg(p, PREG_SAFE_MASK), safe);
  reg_write(preg(p, PREG_OVERHEAD), overhead_ns);
  reg_write(preg(p, PREG_BYTE_TIME0), bt0);
  reg_write(preg(p, PREG_BYTE_TIME0 + 4), bt1);
  reg_write(preg(p, PREG_BYTE_TIME0 + 8), bt2);
  reg_write(preg(p, PREG_BYTE_TIME0 + 12), bt3);
  reg_write(preg(p, PREG_IRQ_ENABLE), 32'h3F);
  traffic[p].byte_time[0] = bt0;
  traffic[p].byte_time[1] = bt1;
  traffic[p].byte_time[2] = bt2;
  traffic[p].byte_time[3] = bt3;
  traffic[p].overhead = overhead_ns;
endtask

task automatic random_setup(input int p);
  bit [31:0] priorities = $urandom & 32'h7777_7777;
  port_setup(p, priorities, 8'($urandom), $urandom_range(0, 40), 256, 512, 128, 1024);
endtask

task automatic enable_port(input int p);
  reg_write(preg(p, PREG_CTRL), CTRL_ON);
endtask

// The list of the list maker into the edit bank of port p
task automatic write_list(input int p);
  int bank;
  model.flush(cycle);
  if (!model.settled_port(p)) $display("note: port %0d has %0d readings when its list is written", p,
                                       model.hyps[p].size());
  bank = model.edit_bank(p);
  for (int k = 0; k < lists.length; k++) reg_write(entry_addr(p, bank, k), lists.words[k]);
  reg_write(preg(p, PREG_EDIT_CYCLE), 32'(lists.cycle));
  reg_write(preg(p, PREG_EDIT_PHASE), 32'(lists.phase));
  reg_write(preg(p, PREG_EDIT_LENGTH), lists.length);
  reg_write(preg(p, PREG_EDIT_SHIFT), lists.shift);
endtask

task automatic commit_at(input int p, input longint abs_ns);
  longint sec = abs_ns / NS_PER_S;
  reg_write(preg(p, PREG_CHANGE_SEC_LO), 32'(sec));
  reg_write(preg(p, PREG_CHANGE_SEC_HI), 32'(sec >> 32));
  reg_write(preg(p, PREG_CHANGE_NS), 32'(abs_ns % NS_PER_S));
  reg_write(preg(p, PREG_CTRL), CTRL_GO);
endtask

// Waits until no port has a commit in check or pending
task automatic wait_commits(input int limit_us = 120);
  logic [31:0] data;
  longint limit = cycle + limit_us * CYCLES_PER_US;
  for (int p = 0; p < NUM_PORTS; p++) begin
    do begin
      reg_read(preg(p, PREG_STATUS), data);
      if (data[STATUS_CHECKING+:2] != 2'b00) run(200);
    end while (data[STATUS_CHECKING+:2] != 2'b00 && cycle < limit);
    if (data[STATUS_CHECKING+:2] != 2'b00) tb_error($sformatf("port %0d commit still open", p));
  end
endtask

// Random list, written and committed to swap in about lead_us from now
task automatic random_commit(input int p, input longint lead_us);
  longint cycles[6] = '{5_000, 8_000, 10_000, 20_000, 25_000, 40_000};
  lists.random_list(cycles[$urandom_range(0, 5)], 256 + 60);
  write_list(p);
  commit_at(p, clock_time.now_abs() + lead_us * US + $urandom_range(0, 5000));
endtask

task automatic random_load(input int p, input int permille);
  for (int v = 0; v < NUM_VCS; v++) begin
    traffic[p].load[v] = $urandom_range(permille / 4, permille);
    traffic[p].min_len[v] = 1;
    traffic[p].max_len[v] = $urandom_range(0, 1) ? 256 : 64;
    traffic[p].depth[v] = 6;
    traffic[p].backlog[v] = 0;
  end
  traffic[p].stopped = 0;
endtask

task automatic set_ready(input int p, input int mode, input int percent = 100);
  traffic[p].ready_mode = mode;
  traffic[p].ready_percent = percent;
endtask

// End of a test: drain, compare the counters and causes, and give the verdict

task automatic check_port_counters(input int p);
  logic [31:0] data;
  reg_check(preg(p, PREG_DROPS), data, $sformatf("port %0d DROPS", p));
  reg_check(preg(p, PREG_OVERRUNS), data, $sformatf("port %0d OVERRUNS", p));
  reg_check(preg(p, PREG_JUMPS), data, $sformatf("port %0d JUMPS", p));
  reg_check(preg(p, PREG_SWAPS), data, $sformatf("port %0d SWAPS", p));
  reg_check(preg(p, PREG_REFUSED), data, $sformatf("port %0d REFUSED", p));
  reg_check(preg(p, PREG_SHORT), data, $sformatf("port %0d SHORT", p));
  for (int v = 0; v < NUM_VCS; v++)
    reg_check(preg(p, PREG_GRANTS0 + 4 * v), data, $sformatf("port %0d GRANTS%0d", p, v));
  reg_check(preg(p, PREG_IRQ_STATUS), data, $sformatf("port %0d IRQ_STATUS", p));
endtask

task automatic end_test(input longint drain_us = 60);
  logic [31:0] data;
  longint limit;
  bit irq_expected = 0;
  int leftovers = 0;
  int traffic_errors = 0;
  longint grants_total = 0;
  bit ok;

  // Drain with ready links
  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic[p].stopped = 1;
    traffic[p].ready_mode = READY_ALWAYS;
  end
  limit = cycle + drain_us * CYCLES_PER_US;
  while (cycle < limit) begin
    int busy = 0;
    run(256);
    for (int p = 0; p < NUM_PORTS; p++) busy += traffic[p].pending_frames() + traffic[p].done_at.size();
    if (busy == 0) break;
  end
  while (cycle < limit + 20 * CYCLES_PER_US) begin
    int flying = 0;
    for (int p = 0; p < NUM_PORTS; p++) flying += traffic[p].done_at.size();
    if (flying == 0) break;
    run(64);
  end
  run(2 * LAG);
  model.flush(cycle);

  // Heads left waiting must be ones the specification lets wait
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (traffic[p].queue[v].size() == 0) continue;
      if (!model.may_wait(p, v, traffic[p].queue[v][0], traffic[p].rate)) begin
        leftovers++;
        tb_error($sformatf("port %0d VC %0d still holds %0d frames (head %0d bytes) in %s",
                           p, v, traffic[p].queue[v].size(), traffic[p].queue[v][0],
                           mode_name(model.state(p).mode)));
      end
    end
  end

  for (int p = 0; p < NUM_PORTS; p++) check_port_counters(p);
  reg_check(REG_IRQ_PORTS, data, "IRQ_PORTS");
  model.flush(cycle);
  for (int p = 0; p < NUM_PORTS; p++)
    if ((model.port_causes(p) & model.irq_enable[p][NUM_CAUSES-1:0]) != 0) irq_expected = 1;
  run(2);
  if (irq !== irq_expected) tb_error($sformatf("irq %b, expected %b", irq, irq_expected));

  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic_errors += traffic[p].errors;
    for (int v = 0; v < NUM_VCS; v++) grants_total += model.grants[p][v];
  end
  $display("checks: %0d gate cycles, %0d grants (%0d fit, %0d within 2 us of the close), %0d drops, %0d rank, %0d rate, %0d work conservation, %0d swaps",
           model.gate_checks, model.grant_checks, model.fit_checks, model.tight_checks,
           model.drop_checks, model.rank_checks, model.rate_checks, model.work_checks,
           model.swaps_seen);
  ok = model.errors == 0 && tb_errors == 0 && traffic_errors == 0 && model.gate_checks > 1000;
  if (need_grants && grants_total == 0) begin
    ok = 0;
    $error("no grant was checked");
  end
  if (ok) $display("TEST PASSED");
  else begin
    $display("model errors %0d, testbench errors %0d, queue errors %0d", model.errors, tb_errors,
             traffic_errors);
    $display("TEST FAILED");
  end
  $finish;
endtask

// Random lists and traffic on every port and VC

task automatic test_random_traffic();
  initial_reset();
  clock_time.set_time(longint'($urandom_range(1000, 100000)), longint'($urandom_range(0, 999_999_999)));
  clock_time.set_ppb(longint'($urandom_range(0, 200_000)) - 100_000);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    random_commit(p, 20);
    random_load(p, 40);
    set_ready(p, READY_RANDOM, $urandom_range(50, 100));
  end
  run_us(20);
  clock_time.step_ns(3);
  wait_commits();
  for (int p = 0; p < NUM_PORTS; p += 2) random_commit(p, 10);
  run_us(15);
  clock_time.step_ns(5);
  for (int p = 1; p < NUM_PORTS; p += 2) random_commit(p, 8);
  run_us(25);
  end_test();
endtask

// Backpressure: random, held low for a while, and always ready
task automatic test_link_backpressure();
  initial_reset();
  clock_time.set_time(5000, 900_000_000);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    random_commit(p, 15);
    random_load(p, 80);
    case (p % 3)
      0: set_ready(p, READY_RANDOM, 20);
      1: set_ready(p, READY_LOW);
      default: set_ready(p, READY_ALWAYS);
    endcase
  end
  run_us(40);
  for (int p = 0; p < NUM_PORTS; p++) if (p % 3 == 1) set_ready(p, READY_RANDOM, 60);
  run_us(40);
  for (int p = 0; p < NUM_PORTS; p++) set_ready(p, (p % 2) ? READY_LOW : READY_RANDOM, 35);
  run_us(20);
  end_test();
endtask

// Done strobes late by link retries of up to 4 us
task automatic test_retry_overruns();
  initial_reset();
  clock_time.set_time(77, 123_456_789);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    random_commit(p, 15);
    random_load(p, 60);
    set_ready(p, READY_ALWAYS);
    traffic[p].retry_percent = 30;
    traffic[p].retry_cycles = 4 * CYCLES_PER_US;
  end
  run_us(120);
  end_test(80);
endtask

// Lane loss: link_rate moves to a slower byte time under load, and back
task automatic test_lane_loss();
  initial_reset();
  clock_time.set_time(300, 0);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    random_commit(p, 15);
    random_load(p, 80);
    set_ready(p, READY_RANDOM, 90);
  end
  run_us(30);
  for (int round = 0; round < 12; round++) begin
    for (int p = 0; p < NUM_PORTS; p++) if ($urandom_range(0, 1)) traffic[p].rate = $urandom_range(0, 3);
    run_us(6);
  end
  end_test();
endtask

// Small forward steps, large forward and backward steps
task automatic test_time_steps();
  initial_reset();
  clock_time.set_time(4242, 10_000_000);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    random_commit(p, 15);
    random_load(p, 50);
  end
  run_us(30);
  for (int i = 0; i < 20; i++) begin
    clock_time.step_ns($urandom_range(1, 5));
    run($urandom_range(50, 400));
  end
  clock_time.step_ns(1_000_000);
  run_us(15);
  clock_time.step_ns(-3000);
  run_us(15);
  clock_time.step_ns(-500_000_000);
  run_us(15);
  clock_time.step_ns(8);
  run_us(15);
  end_test();
endtask

// Whole-second steps are ordinary motion, also with a change time seconds ahead
task automatic test_second_steps();
  longint change;
  initial_reset();
  clock_time.set_time(9000, 999_950_000);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    random_commit(p, 10);
    random_load(p, 40);
  end
  run_us(20);
  clock_time.step_sec(1);
  run_us(10);
  clock_time.step_sec(-1);
  run_us(10);

  // Change time two seconds ahead, brought to within reach by a step of two seconds
  wait_commits();
  change = (clock_time.sec + 2) * NS_PER_S + clock_time.ns + 12 * US;
  for (int p = 0; p < NUM_PORTS; p++) begin
    lists.random_list(10_000, 316);
    write_list(p);
    commit_at(p, change);
  end
  run_us(10);
  clock_time.step_sec(2);
  run_us(30);
  end_test();
endtask

// time_valid lost, as in a reset of Dornoch-DPLL alone, and a sample past 10^9 ns
task automatic test_time_valid_loss();
  initial_reset();
  clock_time.set_time(60, 500_000_000);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    random_commit(p, 10);
    random_load(p, 50);
  end
  run_us(25);
  clock_time.lose(300);
  run(100);
  clock_time.set_time(60, 700_000_000);
  run_us(20);
  clock_time.bad_ns();
  run_us(20);
  clock_time.lose(1);
  run_us(20);
  end_test();
endtask

// Change times in the past, in the future and on a grid start

task automatic two_entry_list(input longint c, input longint p_ns, input bit [7:0] first,
                              input bit [7:0] second);
  lists.cycle = c;
  lists.phase = p_ns;
  lists.length = 2;
  lists.shift = 4;
  lists.set_entry(0, first, c / 2);
  lists.set_entry(1, second, c / 2);
endtask

task automatic start_ports(input longint lead_us);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    random_commit(p, lead_us);
    random_load(p, 40);
  end
endtask

task automatic test_change_past();
  initial_reset();
  clock_time.set_time(123, 400_000_000);
  run(16);
  start_ports(10);
  run_us(25);
  wait_commits();
  for (int p = 0; p < NUM_PORTS; p++) begin
    two_entry_list(2000 * (p + 1), 137 * p, 8'h55, 8'hAA);
    write_list(p);
    commit_at(p, clock_time.now_abs() - (p == 0 ? NS_PER_S : 2 * US));
  end
  run_us(40);
  end_test();
endtask

task automatic test_change_future();
  logic [31:0] data;
  initial_reset();
  clock_time.set_time(124, 0);
  run(16);
  start_ports(10);
  run_us(25);
  wait_commits();
  for (int p = 0; p < NUM_PORTS; p++) begin
    lists.random_list(20_000, 316);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 35 * US + p * 2 * US);
  end
  run_us(15);
  for (int p = 0; p < NUM_PORTS; p++) begin
    reg_check(preg(p, PREG_STATUS), data, "pending STATUS");
    if (!data[STATUS_PENDING]) tb_error($sformatf("port %0d not PENDING 20 us after its commit", p));
  end
  run_us(50);
  for (int p = 0; p < NUM_PORTS; p++) reg_check(preg(p, PREG_STATUS), data, "STATUS after the swap");
  end_test();
endtask

task automatic test_change_on_grid();
  longint base;
  initial_reset();
  clock_time.set_time(125, 999_000_000);
  run(16);
  start_ports(10);
  run_us(25);
  wait_commits();
  base = (clock_time.now_abs() / (20 * US) + 2) * (20 * US);
  for (int p = 0; p < NUM_PORTS; p++) begin
    // Even ports: the change time is a new-grid start; odd ports: 1 ns past one
    two_entry_list(10_000, 250 * p, 8'hF0 | 8'(p), 8'h0F);
    write_list(p);
    commit_at(p, base + 250 * p + (p % 2));
  end
  run_until(base + 25 * US);
  end_test();
endtask

// Cancels and a commit that restarts with a cancel in the same write
task automatic test_cancel();
  logic [31:0] data;
  int bank;
  initial_reset();
  clock_time.set_time(126, 100);
  run(16);
  start_ports(10);
  run_us(25);
  wait_commits();
  for (int p = 0; p < NUM_PORTS; p++) begin
    lists.random_list(10_000, 316);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 30 * US);
  end
  run_us(5);
  model.flush(cycle);
  bank = model.edit_bank(0);
  reg_write_expect(preg(0, PREG_EDIT_CYCLE), 20_000, 2'b10, "locked EDIT_CYCLE");
  reg_write_expect(entry_addr(0, bank, 0), 32'hFF00_1000, 2'b10, "locked edit entry");
  reg_write_expect(preg(0, PREG_CTRL), CTRL_GO, 2'b10, "COMMIT while pending");
  for (int p = 0; p < NUM_PORTS; p += 2) reg_write(preg(p, PREG_CTRL), 32'h21);
  reg_write_expect(preg(0, PREG_EDIT_CYCLE), 10_000, 2'b00, "EDIT_CYCLE after the cancel");
  reg_write(preg(2 % NUM_PORTS, PREG_CTRL), 32'h21);
  for (int p = 1; p < NUM_PORTS; p += 2) reg_write(preg(p, PREG_CTRL), 32'h31);
  run_us(50);
  for (int p = 0; p < NUM_PORTS; p++) reg_check(preg(p, PREG_STATUS), data, "STATUS");
  end_test();
endtask

// Each reason for a refused commit
task automatic test_refused();
  logic [31:0] data;
  initial_reset();
  clock_time.set_time(127, 0);
  run(16);
  start_ports(10);
  run_us(25);
  wait_commits();
  for (int p = 0; p < NUM_PORTS; p++) begin
    lists.random_list(10_000, 316);
    write_list(p);
    for (int reason = 0; reason < 7; reason++) begin
      case (reason)
        0: reg_write(preg(p, PREG_EDIT_CYCLE), 999);
        1: reg_write(preg(p, PREG_EDIT_CYCLE), 1_000_000_001);
        2: reg_write(preg(p, PREG_EDIT_CYCLE), 3000);
        3: begin
          reg_write(preg(p, PREG_EDIT_CYCLE), 10_000);
          reg_write(preg(p, PREG_EDIT_PHASE), 10_000);
        end
        4: begin
          reg_write(preg(p, PREG_EDIT_PHASE), 5);
          reg_write(preg(p, PREG_EDIT_LENGTH), 0);
        end
        5: reg_write(preg(p, PREG_EDIT_LENGTH), LIST_DEPTH + 1);
        default: reg_write(preg(p, PREG_EDIT_CYCLE), 32'h3FFF_FFFF);
      endcase
      commit_at(p, clock_time.now_abs() + 5 * US);
      run(2 * NUM_PORTS * 40 + 64);
    end
    reg_write(preg(p, PREG_EDIT_LENGTH), lists.length);
    reg_write(preg(p, PREG_EDIT_CYCLE), 10_000);
  end
  run_us(20);
  for (int p = 0; p < NUM_PORTS; p++) reg_check(preg(p, PREG_REFUSED), data, "REFUSED");
  end_test();
endtask

// Reset alone in mid-traffic, with a write in the first cycle after release
task automatic test_reset_mid();
  logic [1:0] resp;
  longint taken, answered;
  bit ready_seen;
  initial_reset();
  clock_time.set_time(128, 0);
  run(16);
  start_ports(10);
  for (int p = 0; p < NUM_PORTS; p++) traffic[p].retry_percent = 20;
  for (int p = 0; p < NUM_PORTS; p++) traffic[p].retry_cycles = 600;
  run_us(40);

  // rst_n falls between edges
  @(posedge clk);
  #1 rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
  u_axi.write_now(preg(0, PREG_SAFE_MASK), 32'h5A, resp, taken, answered, ready_seen);
  model.bus_write(taken, answered, preg(0, PREG_SAFE_MASK), 32'h5A, 4'hF, resp);
  if (!ready_seen) tb_error("write in the first cycle after release not taken in that cycle");
  if (resp != 2'b00) tb_error($sformatf("write after release answered %0d", resp));

  run_us(5);
  start_ports(10);
  run_us(40);
  end_test();
endtask

// Start from a random state of the scheduler's registers
task automatic test_random_init();
  initial_reset();
  clock_time.set_time(129, 5);
  run(16);
  start_ports(10);
  run_us(50);
  end_test();
endtask

// Bus rules: read-only and unmapped addresses, strobes, low address bits, prot
task automatic test_reg_access();
  logic [31:0] data;
  int bank;
  initial_reset();
  clock_time.set_time(130, 0);
  run(16);
  reg_check(REG_ID, data, "ID");
  if (data != ID_VALUE) tb_error($sformatf("ID reads 0x%08x", data));
  reg_check(REG_SIZES, data, "SIZES");
  reg_check(REG_IRQ_PORTS, data, "IRQ_PORTS");
  reg_check(32'h000C, data, "unmapped global");
  reg_write_expect(REG_ID, 32'h1, 2'b10, "ID write");
  reg_write_expect(REG_SIZES, 32'h1, 2'b10, "SIZES write");
  reg_write_expect(32'h00F0, 32'h1, 2'b10, "unmapped write");
  if (NUM_PORTS < MAX_PORTS) begin
    reg_check(preg(NUM_PORTS, PREG_CTRL), data, "port above NUM_PORTS");
    reg_write_expect(preg(NUM_PORTS, PREG_SAFE_MASK), 32'h1, 2'b10, "port above NUM_PORTS");
  end
  if (NUM_VCS < MAX_VCS) reg_check(preg(0, PREG_GRANTS0 + 4 * NUM_VCS), data, "GRANTS above NUM_VCS");
  reg_check(preg(0, 32'h58), data, "unmapped port offset");
  reg_write_expect(preg(0, PREG_STATUS), 32'h1, 2'b10, "STATUS write");
  reg_write_expect(preg(0, PREG_RUN_CYCLE), 32'h1, 2'b10, "RUN_CYCLE write");

  // Strobes and the low address bits
  reg_write(preg(0, PREG_OVERHEAD), 32'h0000_1234);
  reg_write(preg(0, PREG_OVERHEAD), 32'h0000_5600, 4'b0010);
  reg_check(preg(0, PREG_OVERHEAD), data, "OVERHEAD after a strobed write");
  reg_write(preg(0, PREG_SAFE_MASK) + 2, 32'h0000_00C3);
  reg_check(preg(0, PREG_SAFE_MASK) + 1, data, "SAFE_MASK through address bits 1:0");
  reg_write(preg(0, PREG_PRIORITY), 32'h7654_3210, 4'hF, 3'b111);
  reg_check(preg(0, PREG_PRIORITY), data, "VC_PRIORITY with awprot set", 3'b101);
  for (int p = 0; p < NUM_PORTS; p++) begin
    reg_check(preg(p, PREG_CTRL), data, "CTRL");
    reg_check(preg(p, PREG_STATUS), data, "STATUS after reset");
    reg_check(preg(p, PREG_EDIT_CYCLE), data, "EDIT_CYCLE after reset");
    reg_check(preg(p, PREG_DROPS), data, "DROPS after reset");
  end

  // A COMMIT that leaves ENABLE clear, then ENABLE and COMMIT in one write (refused, C is 0)
  reg_write_expect(preg(1 % NUM_PORTS, PREG_CTRL), 32'h10, 2'b10, "COMMIT with ENABLE clear");
  reg_write_expect(preg(1 % NUM_PORTS, PREG_CTRL), CTRL_GO, 2'b00, "ENABLE and COMMIT on a DISABLED port");
  run(2 * NUM_PORTS * 40 + 64);

  // Running-bank entries and locked registers
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_setup(p);
    enable_port(p);
    lists.random_list(10_000, 316);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 10 * US);
  end
  run_us(30);
  model.flush(cycle);
  bank = model.edit_bank(0);
  reg_write_expect(entry_addr(0, bank ^ 1, 0), 32'h0100_0100, 2'b10, "running-bank entry");
  reg_check(entry_addr(0, bank ^ 1, 0), data, "running-bank entry read");
  reg_write_expect(entry_addr(0, bank, 1), 32'h0300_0200, 2'b00, "edit-bank entry");
  reg_check(entry_addr(0, bank, 1), data, "edit-bank entry read");
  reg_write(entry_addr(0, bank, 1), 32'h0000_0077, 4'b0001);
  reg_check(entry_addr(0, bank, 1), data, "edit-bank entry after a strobed write");
  reg_check(preg(0, PREG_RUN_CYCLE), data, "RUN_CYCLE");
  reg_check(preg(0, PREG_RUN_LENGTH), data, "RUN_LENGTH");

  // The edit bank locks with the next commit
  lists.random_list(10_000, 316);
  write_list(0);
  commit_at(0, clock_time.now_abs() + 30 * US);
  run(64);
  reg_write_expect(entry_addr(0, bank, 1), 32'h0300_0200, 2'b10, "locked edit-bank entry");
  reg_write_expect(preg(0, PREG_EDIT_SHIFT), 32'h3, 2'b10, "locked EDIT_SHIFT");
  reg_write_expect(preg(0, PREG_CHANGE_NS), 32'h3, 2'b10, "locked CHANGE_NS");
  reg_check(preg(0, PREG_STATUS), data, "STATUS in check or pending");
  if (data[STATUS_CHECKING+:2] == 2'b00) tb_error("STATUS shows neither CHECKING nor PENDING after a commit");

  // Counters clear on a write with any strobe, IRQ_STATUS clears by writing one
  reg_write(preg(0, PREG_SWAPS), 32'h0, 4'b0100);
  reg_check(preg(0, PREG_SWAPS), data, "SWAPS after a clear");
  reg_write(preg(0, PREG_IRQ_STATUS), 32'h1);
  reg_check(preg(0, PREG_IRQ_STATUS), data, "IRQ_STATUS after W1C");
  need_grants = 0;
  end_test(5);
endtask

// E9: SAFE_MASK opens VC 0, which every list entry keeps closed, and its 64-byte frames take
// 3,064 ns at an overhead of 3,000 ns. No window in SAFE_READY or of the 2,000 ns list is as
// wide as that plus the fit margin, so VC 0 must never be granted, in particular not in the
// first cycles after the port leaves SAFE_ANCHOR.
int e9_vc0_grants = 0;
bit e9_counting = 1'b0;

always @(posedge clk) begin
  if (e9_counting && grant_valid[0] && !grant_drop[0] && grant_vc[0] == 0) e9_vc0_grants++;
end

task automatic test_e9_safe_fit();
  initial_reset();
  clock_time.set_time(60, 500_000_000);
  run(16);
  port_setup(0, 32'h0000_0000, 8'h01, 3000, 256, 256, 256, 256);
  enable_port(0);
  two_entry_list(2000, 0, 8'h02, 8'h02);
  write_list(0);
  commit_at(0, clock_time.now_abs() + 10 * US);
  run_us(20);
  e9_counting = 1'b1;
  traffic[0].load[0] = 1000;
  traffic[0].min_len[0] = 64;
  traffic[0].max_len[0] = 64;
  traffic[0].depth[0] = 4;
  traffic[0].stopped = 0;
  run_us(5);
  for (int jump = 0; jump < 4; jump++) begin
    clock_time.lose(300 + 37 * jump);
    run_us(10);
  end
  if (e9_vc0_grants != 0)
    tb_error($sformatf("VC 0 granted %0d times, and none of its frames fits any window",
                       e9_vc0_grants));
  need_grants = 0;
  end_test();
endtask

// Test selection

initial begin
  if (!$value$plusargs("test=%s", test_name)) test_name = "random_traffic";
  $display("test %s, %0d ports, %0d VCs, list depth %0d", test_name, NUM_PORTS, NUM_VCS, LIST_DEPTH);
  case (test_name)
    "jump_restarts": test_jump_restarts();
    "random_traffic": test_random_traffic();
    "list_wait_bound": test_list_wait_bound();
    "link_backpressure": test_link_backpressure();
    "retry_overruns": test_retry_overruns();
    "lane_loss": test_lane_loss();
    "time_steps": test_time_steps();
    "second_steps": test_second_steps();
    "time_valid_loss": test_time_valid_loss();
    "change_past": test_change_past();
    "change_future": test_change_future();
    "change_on_grid": test_change_on_grid();
    "cancel": test_cancel();
    "refused": test_refused();
    "reset_mid": test_reset_mid();
    "random_init": test_random_init();
    "reg_access": test_reg_access();
    "e1_common_change": test_e1_common_change();
    "e2_gate_close": test_e2_gate_close();
    "e3_lane_loss_drop": test_e3_lane_loss_drop();
    "e4_rate_rank": test_e4_rate_rank();
    "e5_jump_anchor": test_e5_jump_anchor();
    "e6_short_entries": test_e6_short_entries();
    "e7_retry_overruns": test_e7_retry_overruns();
    "e9_safe_fit": test_e9_safe_fit();
    default: begin
      $error("unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
  endcase
end
