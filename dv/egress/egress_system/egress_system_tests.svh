// Tests of tb_egress_system, selected with +test=NAME

// Master and loop settings of the Dornoch-DPLL acceptance runs
localparam longint START_SEC = 64'd1_700_000_000;
localparam real START_NS = 250.0e6;
localparam int TIME_CHANNEL = 8'h20;
localparam int OWN_CHANNEL = 8'h21;
localparam int OWN_IDENTITY = 5;
localparam int RATE_LOG2 = 15;
localparam int REGEN_RATE_LOG2 = 12;
localparam real ACQUIRE_FRACTION = 1.0 / 64.0;
localparam real ACQUIRE_ZETA = 1.0;
localparam real TRACK_FRACTION = 1.0 / 256.0;
localparam real TRACK_ZETA = 0.7071067811865476;

// Egress register map
localparam int EGRESS_PORT_BLOCK = 'h0100;
localparam int EGRESS_LIST_WINDOW = 'h1000;
localparam int EGRESS_CTRL = 'h00;
localparam int EGRESS_STATUS = 'h04;
localparam int EGRESS_EDIT_CYCLE = 'h08;
localparam int EGRESS_EDIT_PHASE = 'h0C;
localparam int EGRESS_EDIT_LENGTH = 'h10;
localparam int EGRESS_EDIT_SHIFT = 'h14;
localparam int EGRESS_CHANGE_SEC_LO = 'h18;
localparam int EGRESS_CHANGE_SEC_HI = 'h1C;
localparam int EGRESS_CHANGE_NS = 'h20;
localparam int EGRESS_SAFE_MASK = 'h34;
localparam int EGRESS_IRQ_STATUS = 'h50;
localparam int EGRESS_JUMPS = 'h68;
localparam int EGRESS_SWAPS = 'h6C;
localparam int EGRESS_SHORT = 'h74;
localparam logic [31:0] EGRESS_ENABLE_COMMIT = 32'h11;
localparam int EGRESS_MODE_RUNNING = 3;
localparam int EGRESS_CAUSE_JUMP = 4;

// Every port runs a 125 us list
localparam longint LIST_CYCLE_NS = 125_000;
localparam int LIST_CYCLE_CYCLES = 75_000;

// Edge bound: the time error of Dornoch-DPLL plus one cycle of bus resolution
localparam real TE_LIMIT_NS = 4.0;
localparam real EDGE_BOUND_NS = TE_LIMIT_NS + BUS_CYCLE_NS;

// The anchors of all ports are done within 2 * NUM_PORTS * 40 cycles of the last jump sample
localparam longint ANCHOR_NS = longint'($ceil(real'(2 * EGRESS_PORTS * 40 + 8) * BUS_CYCLE_NS));

int min_checks = 40;

// Dornoch-DPLL registers

task automatic reg_write(input int address, input logic [31:0] data);
  logic [1:0] resp;
  u_axi.write(address, data, resp);
  check(resp == 2'b00, $sformatf("write of 0x%08x to %s answered %0d", data, reg_name(address), resp));
endtask

task automatic reg_read(input int address, output logic [31:0] data);
  logic [1:0] resp;
  u_axi.read(address, data, resp);
  check(resp == 2'b00, $sformatf("read of %s answered %0d", reg_name(address), resp));
endtask

task automatic expect_reg(input int address, input logic [31:0] expected, input logic [31:0] mask,
                          input string why);
  logic [31:0] data;
  reg_read(address, data);
  check((data & mask) == (expected & mask), $sformatf("%s: %s read 0x%08x, expected 0x%08x under 0x%08x",
                                                      why, reg_name(address), data, expected, mask));
endtask

// Egress registers

function automatic int egress_reg(int port, int offset);
  return EGRESS_PORT_BLOCK + 'h100 * port + offset;
endfunction

function automatic int egress_entry(int port, int bank, int entry);
  return EGRESS_LIST_WINDOW + 'h200 * port + 'h100 * bank + 4 * entry;
endfunction

task automatic egress_write(input int address, input logic [31:0] data);
  logic [1:0] resp;
  u_egress_axi.write(address, data, resp);
  check(resp == 2'b00, $sformatf("egress write of 0x%08x to 0x%04x answered %0d", data, address, resp));
endtask

task automatic egress_expect(input int address, input logic [31:0] expected, input logic [31:0] mask,
                             input string why);
  logic [31:0] data;
  logic [ 1:0] resp;
  u_egress_axi.read(address, data, resp);
  check(resp == 2'b00 && (data & mask) == (expected & mask), $sformatf(
        "%s: egress 0x%04x read 0x%08x (response %0d), expected 0x%08x under 0x%08x", why, address,
        data, resp, expected, mask));
endtask

// Reset: returns in the first cycle after release
task automatic apply_reset(input int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
endtask

// Programming of Dornoch-DPLL, as its own top-level tests do it

task automatic program_rate(input int rate_log2);
  real interval = 600.0e6 / real'(longint'(1) << rate_log2);
  longint whole = longint'($floor(interval));
  longint frac = longint'((interval - real'(whole)) * TWO_16);
  reg_write(REG_UPD_FRAC, 32'(frac));
  reg_write(REG_UPD_INT, 32'(whole));
endtask

// Gain rule of the loop filter: a type-2 loop with 3 dB bandwidth b*R and damping zeta
function automatic void loop_gains(input int rate_log2, input real fraction, input real zeta,
                                   output real kp, output real ki);
  real pi = 3.14159265358979;
  real phase_per_lsb = 600.0e6 / real'(longint'(1) << rate_log2) / 16777216.0;
  real spread = 1.0 + 2.0 * zeta * zeta;
  real omega = 2.0 * pi * fraction / $sqrt(spread + $sqrt(spread * spread + 1.0));
  kp = 2.0 * zeta * omega / phase_per_lsb;
  ki = omega * omega / phase_per_lsb;
endfunction

task automatic program_gains(input int rate_log2);
  real kp;
  real ki;
  loop_gains(rate_log2, ACQUIRE_FRACTION, ACQUIRE_ZETA, kp, ki);
  reg_write(REG_KP_ACQ, gain_word(kp));
  reg_write(REG_KI_ACQ, gain_word(ki));
  loop_gains(rate_log2, TRACK_FRACTION, TRACK_ZETA, kp, ki);
  reg_write(REG_KP_TRK, gain_word(kp));
  reg_write(REG_KI_TRK, gain_word(ki));
endtask

task automatic program_regen(input int rate_log2, input logic [7:0] ports);
  reg_write(REG_REGEN_RATE, rate_log2);
  reg_write(REG_REGEN_CTRL, {4'd0, 4'(OWN_IDENTITY), 1'b0, 7'd32, 8'(OWN_CHANNEL), ports});
  foreach (txs[p]) begin
    txs[p].channel  = OWN_CHANNEL;
    txs[p].identity = OWN_IDENTITY;
  end
endtask

task automatic program_port(input int port, input int priority_level);
  link_cfg link = links[port];
  reg_write(port_reg(port, REG_RX_LATENCY), dist_of(link.rx_latency_ns));
  reg_write(port_reg(port, REG_PATH_DELAY), dist_of(link.path_delay_ns));
  reg_write(port_reg(port, REG_PORT_CTRL), {8'd8, 4'd8, 4'(priority_level), 8'(link.channel), 7'd0, 1'b1});
endtask

function automatic void start_master(int port, longint sec, real ns, real ppm, int identity);
  link_cfg link = new();
  link.master = new(sec, ns, real'(cycle), ppm, 0.0);
  link.channel = TIME_CHANNEL;
  link.identity = identity;
  link.rate_log2 = RATE_LOG2;
  link.send = 1'b1;
  links[port] = link;
endfunction

task automatic wait_ticks(input int count);
  int seen = 0;
  while (seen < count) begin
    @(posedge clk);
    if (dut.ticks.upd_tick) seen++;
  end
endtask

task automatic wait_state(input int port, input port_state_e state, input int updates, output bit reached);
  int seen = 0;
  reached = 1'b0;
  while (seen <= updates) begin
    @(posedge clk);
    if (dut.sel.state[port] == state) begin
      reached = 1'b1;
      break;
    end
    if (dut.ticks.upd_tick) seen++;
  end
  check(reached, $sformatf("port %0d did not reach %s within %0d updates", port, state.name(), updates));
endtask

task automatic wait_mode(input loop_mode_e mode, input int updates, output bit reached);
  int seen = 0;
  reached = 1'b0;
  while (seen <= updates) begin
    @(posedge clk);
    if (dut.csr.mode == mode) begin
      reached = 1'b1;
      break;
    end
    if (dut.ticks.upd_tick) seen++;
  end
  check(reached, $sformatf("mode %s not reached within %0d updates", mode.name(), updates));
endtask

task automatic lock_on(input int port, output bit locked);
  bit reached;
  locked = 1'b0;
  if (!(dut.sel.state[port] inside {PORT_STANDBY, PORT_SELECTED})) begin
    wait_state(port, PORT_STANDBY, 64, reached);
    if (!reached) return;
  end
  wait_state(port, PORT_SELECTED, 16, reached);
  if (!reached) return;
  wait_mode(MODE_TRACK, 2000, reached);
  locked = reached;
endtask

// A software step through the STEP words, done when STEP_BUSY falls
task automatic software_step(input longint sec, input logic [31:0] ns, input string what);
  logic [31:0] data;
  int reads = 0;
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_STEP_FRAC_LO, 0);
  reg_write(REG_STEP_FRAC_HI, 0);
  reg_write(REG_STEP_NS, ns);
  reg_write(REG_STEP_SEC_LO, sec[31:0]);
  reg_write(REG_STEP_SEC_HI, 32'(sec[47:32]));
  do begin
    reg_read(REG_STATUS, data);
    reads++;
  end while (data[24] && reads < 1000);
  check(!data[24], $sformatf("%s: STEP_BUSY never fell", what));
  expect_reg(REG_IRQ_STATUS, 32'h0000_0402, 32'h0000_0402, {what, ": STEP and SW_STEP_DONE"});
endtask

// Bus samples as the scheduler sees them, the gates of every port against its list, and
// the time error of Dornoch-DPLL at each update

sample_t      history       [GATE_LATENCY + 2];
gate_follower followers     [EGRESS_PORTS];
bit           following = 1'b0;
real          step_ns = 0.0;
real          step_due_ns = 0.0;
bit           step_due = 1'b0;
int           jump_runs = 0;
bit           te_measure = 1'b0;
te_stats      te = new(TE_LIMIT_NS * 1000.0);

function automatic real true_ns_now();
  tb_time_t now = links[0].master.at(real'(cycle));
  return now.ns + step_ns;
endfunction

always @(negedge clk) begin
  for (int i = GATE_LATENCY + 1; i > 0; i--) history[i] = history[i-1];
  history[0].valid = time_valid;
  history[0].sec = longint'(time_sec);
  history[0].ns = longint'(time_ns);

  // A commanded step counts from the first sample that shows it
  if (is_jump(history[0], history[1]) && !is_jump(history[1], history[2])) begin
    jump_runs++;
    if (step_due) begin
      step_ns += step_due_ns;
      step_due = 1'b0;
    end
  end

  if (following) begin
    automatic real true_ns = true_ns_now();
    for (int p = 0; p < EGRESS_PORTS; p++) begin
      followers[p].step(history[GATE_LATENCY], history[GATE_LATENCY+1], is_jump(
                        history[GATE_LATENCY], history[GATE_LATENCY+1]), 8'(gate_mask[p]), true_ns,
                        cycle);
    end
  end

  if (te_measure && dut.ticks.upd_tick && time_valid) begin
    automatic real bus_ns = real'(time_ns) + real'(time_frac) / TWO_16;
    te.add(1000.0 * wrap_ns(bus_ns - true_ns_now()));
  end
end

// The lists: cut, held, lengthened and not-started entries, and entries of 40 ns
function automatic gate_list port_list(int port);
  gate_list list;
  case (port % 8)
    0: begin
      list = new(LIST_CYCLE_NS, 0);
      list.add(8'h01, 31_250);
      list.add(8'h02, 31_250);
      list.add(8'h04, 31_250);
      list.add(8'h08, 31_250);
    end
    1: begin
      list = new(LIST_CYCLE_NS, 1234);
      list.add(8'h0F, 10_000);
      list.add(8'hF0, 20_000);
      list.add(8'h3C, 30_000);
    end
    2: begin
      list = new(LIST_CYCLE_NS, 62_500);
      list.add(8'h11, 40_000);
      list.add(8'h22, 40_000);
      list.add(8'h44, 40_000);
      list.add(8'h88, 40_000);
      list.add(8'h99, 40_000);
    end
    3: begin
      list = new(LIST_CYCLE_NS, 99_999);
      list.add(8'h03, 50_000);
      list.add(8'h0C, 74_990);
      list.add(8'h30, 1000);
    end
    4: begin
      list = new(LIST_CYCLE_NS, 7);
      list.add(8'h01, 60_000);
      list.add(8'h02, 40);
      list.add(8'h04, 40);
      list.add(8'h08, 64_920);
    end
    5: begin
      list = new(LIST_CYCLE_NS, 124_999);
      list.add(8'hFF, 62_500);
      list.add(8'h00, 62_500);
    end
    6: begin
      list = new(LIST_CYCLE_NS, 50_000);
      list.add(8'h81, 1000);
      list.add(8'h42, 2000);
      list.add(8'h24, 3000);
      list.add(8'h18, 119_000);
    end
    default: begin
      list = new(LIST_CYCLE_NS, 333);
      list.add(8'h55, 100_000);
      list.add(8'hAA, 25_000);
    end
  endcase
  list.build();
  return list;
endfunction

function automatic logic [7:0] safe_mask(int port);
  return 8'h5A ^ 8'(port);
endfunction

// Every port: its list in bank 1, its parameters, one change time for all, then COMMIT
task automatic program_egress(input longint change_sec, input longint change_ns);
  for (int p = 0; p < EGRESS_PORTS; p++) begin
    gate_list list = followers[p].list;
    egress_write(egress_reg(p, EGRESS_SAFE_MASK), 32'(safe_mask(p)));
    for (int k = 0; k < list.length(); k++) begin
      egress_write(egress_entry(p, 1, k), entry_word(list.masks[k], int'(list.intervals[k])));
    end
    egress_write(egress_reg(p, EGRESS_EDIT_CYCLE), 32'(list.cycle_ns));
    egress_write(egress_reg(p, EGRESS_EDIT_PHASE), 32'(list.phase));
    egress_write(egress_reg(p, EGRESS_EDIT_LENGTH), 32'(list.length()));
    egress_write(egress_reg(p, EGRESS_EDIT_SHIFT), 32'd9);
    egress_write(egress_reg(p, EGRESS_CHANGE_SEC_LO), change_sec[31:0]);
    egress_write(egress_reg(p, EGRESS_CHANGE_SEC_HI), 32'(change_sec[47:32]));
    egress_write(egress_reg(p, EGRESS_CHANGE_NS), 32'(change_ns));
    egress_write(egress_reg(p, EGRESS_CTRL), EGRESS_ENABLE_COMMIT);
  end
endtask

// Wait until every follower has counted the event, at most max_cycles
task automatic wait_followers(input string event_name, input int count, input int max_cycles);
  longint start = cycle;
  bit all;
  do begin
    @(posedge clk);
    all = 1'b1;
    for (int p = 0; p < EGRESS_PORTS; p++) begin
      if (event_name == "swap" && followers[p].swaps < count) all = 1'b0;
      if (event_name == "resumption" && followers[p].resumptions < count) all = 1'b0;
    end
  end while (!all && cycle - start < max_cycles);
  check(all, $sformatf("not every port saw %0d %s within %0d cycles", count, event_name, max_cycles));
endtask

task automatic report_window(input string what);
  int edges = 0;
  int mismatches = 0;
  int over = 0;
  real worst = 0.0;
  real sum = 0.0;
  for (int p = 0; p < EGRESS_PORTS; p++) begin
    edges += followers[p].edges;
    mismatches += followers[p].mismatches;
    over += followers[p].over_bound;
    sum += followers[p].error_sum_ns;
    if (followers[p].worst_error_ns > worst) worst = followers[p].worst_error_ns;
  end
  $display("%s: %0d gate edges measured so far, worst %.3f ns, mean %.3f ns, %0d over %.3f ns, %0d cycles off the list",
           what, edges, worst, edges > 0 ? sum / real'(edges) : 0.0, over, EDGE_BOUND_NS, mismatches);
  $display("%s: time error of Dornoch-DPLL so far, %0d updates: worst %.3f ns, mean %.3f ns, %0d outside %.1f ns",
           what, te.total, te.worst / 1000.0, te.total > 0 ? te.sum / real'(te.total) / 1000.0 : 0.0,
           te.total - te.in_limit, TE_LIMIT_NS);
endtask

task automatic finish_test();
  $display("checks: %0d, failed: %0d, cycles: %0d", checks, errors, cycle);
  if (errors == 0 && checks >= min_checks) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED");
    if (checks < min_checks) $error("only %0d checks ran", checks);
  end
  $finish;
endtask

task automatic give_up(input string why);
  check(1'b0, why);
  finish_test();
endtask

// Lock, run every port's list, then ride a +2 us step and a whole-second step
task automatic test_lock_step();
  bit locked;
  int settle_updates = 256;
  int list_cycles = 3;
  longint change_sec;
  longint change_ns;
  longint before_sec;
  longint before_ns;
  longint before_cycle;
  real moved_ns;
  longint lock_cycle;
  int runs_before;
  cycle_limit = 30_000_000;
  void'($value$plusargs("settle_updates=%d", settle_updates));

  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 1);
  program_rate(RATE_LOG2);
  program_gains(RATE_LOG2);
  program_regen(REGEN_RATE_LOG2, 8'((1 << NUM_PORTS) - 1));
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("no lock on port 0");
  lock_cycle = cycle;
  $display("cycle %0d: Dornoch-DPLL in TRACK, settling for %0d updates", cycle, settle_updates);
  wait_ticks(settle_updates);
  te_measure = 1'b1;

  // Every egress port swaps its first list in at one change time, 300 us ahead
  for (int p = 0; p < EGRESS_PORTS; p++) begin
    followers[p] = new(p, NUM_VCS, port_list(p), safe_mask(p), ANCHOR_NS, EDGE_BOUND_NS);
  end
  @(negedge clk);
  change_ns = longint'(time_ns) + 300_000;
  change_sec = longint'(time_sec);
  if (change_ns >= SECOND_NS) begin
    change_ns -= SECOND_NS;
    change_sec++;
  end
  foreach (followers[p]) followers[p].arm_swap(change_sec, change_ns);
  following = 1'b1;
  program_egress(change_sec, change_ns);
  wait_followers("swap", 1, 2 * LIST_CYCLE_CYCLES + 300_000 * 3 / 5);
  for (int p = 0; p < EGRESS_PORTS; p++) begin
    egress_expect(egress_reg(p, EGRESS_STATUS), 32'h10 | EGRESS_MODE_RUNNING, 32'h7F, "after the swap");
    egress_expect(egress_reg(p, EGRESS_SWAPS), 1, '1, "after the swap");
    egress_expect(egress_reg(p, EGRESS_SHORT), followers[p].list.short_count, '1, "short intervals");
  end
  repeat (list_cycles * LIST_CYCLE_CYCLES) @(posedge clk);
  report_window("lists running");

  // +2 us: a jump for the scheduler, SAFE_MASK, then every list resumes at a grid start
  step_due_ns = 2000.0;
  step_due = 1'b1;
  runs_before = jump_runs;
  software_step(0, 32'd2000, "+2 us step");
  check(jump_runs == runs_before + 1, $sformatf("+2 us step: %0d runs of jump samples",
                                                jump_runs - runs_before));
  wait_followers("resumption", 1, 2 * LIST_CYCLE_CYCLES);
  repeat (list_cycles * LIST_CYCLE_CYCLES) @(posedge clk);
  check(dut.csr.mode == MODE_TRACK, "+2 us step: Dornoch-DPLL left TRACK");
  for (int p = 0; p < EGRESS_PORTS; p++) begin
    egress_expect(egress_reg(p, EGRESS_JUMPS), 1, '1, "after the +2 us step");
    egress_expect(egress_reg(p, EGRESS_IRQ_STATUS), 1 << EGRESS_CAUSE_JUMP, 1 << EGRESS_CAUSE_JUMP,
                  "JUMP cause after the +2 us step");
    egress_expect(egress_reg(p, EGRESS_STATUS), EGRESS_MODE_RUNNING, 32'h67, "after the +2 us step");
  end
  report_window("after the +2 us step");

  // +1 s leaves the nanoseconds alone: ordinary motion, no jump
  runs_before = jump_runs;
  @(negedge clk);
  before_sec = longint'(time_sec);
  before_ns = longint'(time_ns);
  before_cycle = cycle;
  software_step(1, 32'd0, "+1 s step");
  repeat (list_cycles * LIST_CYCLE_CYCLES) @(posedge clk);
  @(negedge clk);
  moved_ns = real'((longint'(time_sec) - before_sec) * SECOND_NS + longint'(time_ns) - before_ns) -
      real'(cycle - before_cycle) * BUS_CYCLE_NS - 1.0e9;
  check(moved_ns < 100.0 && moved_ns > -100.0, $sformatf(
        "+1 s step: bus moved %.1f ns more than 1 s and the elapsed cycles", moved_ns));
  check(jump_runs == runs_before, $sformatf("+1 s step: %0d runs of jump samples", jump_runs - runs_before));
  check(dut.csr.mode == MODE_TRACK, "+1 s step: Dornoch-DPLL left TRACK");
  for (int p = 0; p < EGRESS_PORTS; p++) begin
    egress_expect(egress_reg(p, EGRESS_JUMPS), 1, '1, "after the +1 s step");
    egress_expect(egress_reg(p, EGRESS_STATUS), EGRESS_MODE_RUNNING, 32'h67, "after the +1 s step");
  end
  report_window("after the +1 s step");

  // Results of the whole run
  for (int p = 0; p < EGRESS_PORTS; p++) begin
    gate_follower f = followers[p];
    $display("egress port %0d: %0d cycles compared, %0d off, %0d edges, worst %.3f ns, %0d swap, %0d jump, %0d resumption",
             p, f.compared, f.mismatches, f.edges, f.worst_error_ns, f.swaps, f.jumps, f.resumptions);
    check(f.mismatches == 0, $sformatf("egress port %0d: %0d cycles with the wrong gates", p, f.mismatches));
    check(f.over_bound == 0, $sformatf("egress port %0d: %0d edges beyond %.3f ns", p, f.over_bound,
                                       EDGE_BOUND_NS));
    check(f.edges >= 4 * list_cycles, $sformatf("egress port %0d: only %0d edges measured", p, f.edges));
    check(f.swaps == 1 && f.jumps == 1 && f.resumptions == 1, $sformatf(
          "egress port %0d: %0d swaps, %0d jumps, %0d resumptions", p, f.swaps, f.jumps, f.resumptions));
  end
  check(grants_seen == 0, "grants on idle queues");
  $display("run: lock after %0d cycles, %0d cycles in all", lock_cycle, cycle);
  finish_test();
endtask

initial begin
  string name;
  foreach (txs[p]) txs[p] = new();
  if (!$value$plusargs("test=%s", name)) name = "lock_step";
  $display("test %s, %0d egress ports, NUM_VCS %0d, LIST_DEPTH %0d", name, EGRESS_PORTS, NUM_VCS,
           LIST_DEPTH);
  case (name)
    "lock_step": test_lock_step();
    default: begin
      $display("TEST FAILED");
      $fatal(1, "unknown test %s", name);
    end
  endcase
end
