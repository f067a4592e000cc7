// Tests of tb_top, selected with +test=NAME

// Master and link defaults of the tests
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
// The worked examples of the gain rule take a damping of 0.707 as exactly 1/sqrt(2)
localparam real TRACK_ZETA = 0.7071067811865476;
// The loop leaves TRACK past the unlock threshold, so a tracking loop stays inside it
localparam real TRACK_LIMIT_PS = 100_000.0;
localparam int SETTLE_UPDATES = 1024;

int min_checks = 20;

// Trace kinds that every locking run produces
localparam string SMOKE_KINDS[17] = '{
    "CFG",
    "TICK",
    "BUS_STEP",
    "MSG",
    "PD",
    "GREQ",
    "GRSP",
    "LREQ",
    "LRSP",
    "FREQ",
    "STEP",
    "SEL",
    "STATE",
    "MODE",
    "HLEVEL",
    "HSAMP",
    "TE"
};

// Register access

task automatic reg_write(input int address, input logic [31:0] data);
  logic [1:0] resp;
  u_axi.write(address, data, resp);
  check(resp == 2'b00, $sformatf("write of 0x%08x to %s answered %0d", data, reg_name(address), resp
        ));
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
  check((data & mask) == (expected & mask), $sformatf(
        "%s: %s read 0x%08x, expected 0x%08x under mask 0x%08x",
        why,
        reg_name(
            address
        ),
        data,
        expected,
        mask
        ));
endtask

// Reset and its release

function automatic void clear_tx_counts();
  foreach (txs[p]) begin
    txs[p].offers = 0;
    txs[p].commits = 0;
    txs[p].refusals = 0;
    txs[p].withdrawals = 0;
    txs[p].launches = 0;
    txs[p].time_offers = 0;
    txs[p].seconds_offers = 0;
  end
endfunction

// Returns in the posedge that starts the first cycle after release (cycle 0 after reset)
task automatic apply_reset(input int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  clear_tx_counts();
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
endtask

// Time bus after release: invalid in cycles 0 to 3, then time 0 at cycle number 0 and
// one nominal cycle (1 ns and 0xAAAA of fraction) later; pps and tick rise in cycle 6
task automatic check_release();
  for (int after = 0; after <= 7; after++) begin
    @(negedge clk);
    if (after < 4) begin
      check(!time_valid, $sformatf("time_valid high in cycle %0d after reset", after));
    end else if (after == 4) begin
      check(time_valid && time_sec == 0 && time_ns == 0 && time_frac == 0 && time_cycle == 0,
            $sformatf(
            "cycle 4 after reset shows valid %0d, %0d s 0x%08x ns, cycle %0d",
            time_valid,
            time_sec,
            time_ns,
            time_cycle
            ));
    end else if (after == 5) begin
      check(time_valid && time_sec == 0 && time_ns == 1 && time_frac == 16'hAAAA && time_cycle == 1,
            $sformatf(
            "cycle 5 after reset shows valid %0d, %0d s 0x%08x ns frac 0x%04x, cycle %0d",
            time_valid,
            time_sec,
            time_ns,
            time_frac,
            time_cycle
            ));
    end
    if (after < 6) begin
      check(!pps && !tick && !irq, $sformatf("pps, tick or irq high in cycle %0d", after));
    end else if (after == 6) begin
      check(pps && tick && !irq, $sformatf(
            "cycle 6 after reset shows pps %0d, tick %0d, irq %0d", pps, tick, irq));
    end else begin
      check(pps && !tick && !irq, $sformatf(
            "cycle 7 after reset shows pps %0d, tick %0d, irq %0d", pps, tick, irq));
    end
  end
  @(posedge clk);
endtask

task automatic check_reset_registers();
  logic [31:0] build = {20'd0, 4'(NUM_PORTS), 6'd0, REGEN_EN, DRIFT_EN};
  logic [31:0] data;
  expect_reg(REG_ID, 32'h444E_4401, '1, "after reset");
  expect_reg(REG_BUILD, build, '1, "after reset");
  // FREE_RUN sends quality 15, so STATUS reads 15 in OWN_QUALITY
  expect_reg(REG_STATUS, 32'h0000_F000, '1, "after reset");
  for (int p = 0; p < NUM_PORTS; p++) begin
    expect_reg(port_reg(p, REG_PORT_STATUS), 32'h0000_0F00, '1, "after reset");
  end
  expect_reg(REG_UPD_INT, 18310, '1, "after reset");
  expect_reg(REG_UPD_FRAC, 32'h8C00, '1, "after reset");
  expect_reg(REG_TIME_NS, 0, '1, "time snapshot after reset");
  reg_read(REG_TIME_FRAC_LO, data);
  check_time_ns_reg("time after reset");
  expect_reg(REG_TIME_SEC_LO, 0, '1, "time after reset");
  expect_reg(REG_TIME_SEC_HI, 0, '1, "time after reset");
endtask

// The nanosecond registers are 32 bits wide, with 31:30 reading zero below 10^9
task automatic check_time_ns_reg(input string why);
  logic [31:0] data;
  reg_read(REG_TIME_NS, data);
  check(data[31:30] == 2'b00 && data < 32'd1_000_000_000, $sformatf(
        "%s: TIME_NS reads 0x%08x", why, data));
endtask

task automatic check_step_ns_reg();
  reg_write(REG_STEP_NS, 32'd999_999_999);
  expect_reg(REG_STEP_NS, 32'd999_999_999, '1, "STEP_NS read back");
  reg_write(REG_STEP_NS, 0);
  expect_reg(REG_STEP_NS, 0, '1, "STEP_NS read back");
endtask

// Programming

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

task automatic program_gains(input int rate_log2, input real acquire_fraction,
                             input real track_fraction);
  real kp;
  real ki;
  loop_gains(rate_log2, acquire_fraction, ACQUIRE_ZETA, kp, ki);
  reg_write(REG_KP_ACQ, gain_word(kp));
  reg_write(REG_KI_ACQ, gain_word(ki));
  loop_gains(rate_log2, track_fraction, TRACK_ZETA, kp, ki);
  reg_write(REG_KP_TRK, gain_word(kp));
  reg_write(REG_KI_TRK, gain_word(ki));
endtask

// The worked examples of the gain rule
function automatic void check_gain_rule();
  real kp;
  real ki;
  loop_gains(15, 1.0 / 256.0, TRACK_ZETA, kp, ki);
  check(gain_word(kp) == {6'd12, 16'd63_292} && gain_word(ki) == {6'd18, 16'd34_157}, $sformatf(
        "tracking gains of the example: %h %h", gain_word(kp), gain_word(ki)));
  loop_gains(0, 1.0 / 65536.0, TRACK_ZETA, kp, ki);
  check(gain_word(kp) == {6'd35, 16'd63_292} && gain_word(ki) == {6'd49, 16'd34_157}, $sformatf(
        "1 update/s gains of the example: %h %h", gain_word(kp), gain_word(ki)));
  loop_gains(15, 1.0 / 64.0, 1.0, kp, ki);
  check(gain_word(kp) == {6'd9, 16'd37_106} && gain_word(ki) == {6'd15, 16'd46_960}, $sformatf(
        "acquisition gains of the example: %h %h", gain_word(kp), gain_word(ki)));
endfunction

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
  reg_write(port_reg(port, REG_PORT_CTRL), {
            8'd8, 4'd8, 4'(priority_level), 8'(link.channel), 7'd0, 1'b1});
endtask

task automatic program_common();
  program_rate(RATE_LOG2);
  program_gains(RATE_LOG2, ACQUIRE_FRACTION, TRACK_FRACTION);
  program_regen(REGEN_RATE_LOG2, 8'((1 << NUM_PORTS) - 1));
endtask

// A master on a port, reading sec + ns at the current cycle
function automatic void start_master(int port, longint sec, real ns, real ppm, real ramp,
                                     int identity);
  link_cfg link = new();
  link.master = new(sec, ns, real'(cycle), ppm, ramp);
  link.channel = TIME_CHANNEL;
  link.identity = identity;
  link.rate_log2 = RATE_LOG2;
  link.send = 1'b1;
  links[port] = link;
endfunction

// Waits

task automatic wait_ticks(input int count);
  int seen = 0;
  while (seen < count) begin
    @(posedge clk);
    if (dut.ticks.upd_tick) seen++;
  end
endtask

task automatic wait_state(input int port, input port_state_e state, input int updates,
                          output bit reached);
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
  check(reached, $sformatf(
        "port %0d did not reach state %s within %0d updates", port, state.name(), updates));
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

task automatic next_te(output real te_ps);
  int count = u_trace.te_count;
  while (u_trace.te_count == count) @(posedge clk);
  te_ps = u_trace.te_ps;
endtask

// Qualify, select and lock on one port
task automatic lock_on(input int port, output bit locked);
  bit reached;
  locked = 1'b0;

  // A port that qualified before the servo was enabled can be selected one cycle after
  // the enable write, so STANDBY is awaited only while the port has not reached it yet
  if (!(dut.sel.state[port] inside {PORT_STANDBY, PORT_SELECTED})) begin
    wait_state(port, PORT_STANDBY, 64, reached);
    if (!reached) return;
  end
  wait_state(port, PORT_SELECTED, 16, reached);
  if (!reached) return;
  wait_mode(MODE_TRACK, 2000, reached);
  locked = reached;
endtask

// Every TE sample of a stretch of updates within a limit
task automatic check_te_span(input int updates, input real limit_ps, input string what,
                             input real offset_ps = 0.0);
  te_stats stats = new(limit_ps);
  real te_ps;
  int outside_track = 0;
  repeat (updates) begin
    next_te(te_ps);
    stats.add(te_ps - offset_ps);
    if (dut.csr.mode != MODE_TRACK) outside_track++;
  end
  check(outside_track == 0, $sformatf("%s: %0d updates out of TRACK", what, outside_track));
  $display("%s: %0d of %0d updates within %.1f ns, worst %.3f ns, mean %.3f ns", what,
           stats.in_limit, stats.total, limit_ps / 1000.0, stats.worst / 1000.0,
           stats.sum / real'(stats.total) / 1000.0);
  check(stats.in_limit == stats.total, $sformatf(
        "%s: %0d of %0d updates outside %.1f ns, worst %.3f ns",
        what,
        stats.total - stats.in_limit,
        stats.total,
        limit_ps / 1000.0,
        stats.worst / 1000.0
        ));
endtask

task automatic mean_te(input int updates, output real mean_ps);
  real te_ps;
  real sum = 0.0;
  repeat (updates) begin
    next_te(te_ps);
    sum += te_ps;
  end
  mean_ps = sum / real'(updates);
endtask

// Stop the regenerator, let open launches finish, then compare the counts
task automatic check_transmit(input int min_offers);
  logic [31:0] data;
  reg_write(REG_REGEN_CTRL, {4'd0, 4'(OWN_IDENTITY), 1'b0, 7'd32, 8'(OWN_CHANNEL), 8'h00});
  repeat (400) @(posedge clk);
  for (int p = 0; p < NUM_PORTS; p++) begin
    tx_cfg tx = txs[p];
    $display(
        "port %0d transmit: %0d offers (%0d time, %0d seconds), %0d commits, %0d launches checked, %0d refused, %0d withdrawn",
        p, tx.offers, tx.time_offers, tx.seconds_offers, tx.commits, tx.launches, tx.refusals,
        tx.withdrawals);
    if (REGEN_EN) begin
      check(tx.offers >= min_offers, $sformatf(
            "port %0d: %0d offers, expected at least %0d", p, tx.offers, min_offers));
      check(tx.commits > 0 && tx.launches == tx.commits, $sformatf(
            "port %0d: %0d commits, %0d launches seen", p, tx.commits, tx.launches));
      check(tx.seconds_offers > 0 || tx.offers < 2, $sformatf("port %0d: no full-seconds message", p
            ));
      expect_reg(port_reg(p, REG_CNT_TX_COMMIT), tx.commits, '1, "commit count");
      expect_reg(port_reg(p, REG_CNT_TX_REFUSE), tx.refusals + tx.withdrawals, '1, "refusal count");
    end else begin
      check(tx.offers == 0, $sformatf("port %0d: offers without the regenerator", p));
      expect_reg(port_reg(p, REG_CNT_TX_COMMIT), 0, '1, "commit count");
    end
  end
  expect_reg(REG_CNT_TX_SENT, REGEN_EN ? txs[0].offers : 0, '1, "broadcasts built");
  if (!REGEN_EN) begin
    check(
        idle_violations == 0 && tx_valid == '0 && tx_channel == '0 && tx_payload == '0 &&
              tx_launch == '0,
        "transmit outputs not idle without the regenerator");
  end
endtask

task automatic finish_test();
  check(reset_cycles > 0 && reset_violations == 0, $sformatf(
        "%0d of %0d cycles in reset with a ready, response, offer or output high",
        reset_violations,
        reset_cycles
        ));
  check(bus_cycles > 0 && bus_violations == 0, $sformatf(
        "%0d of %0d valid bus cycles with time_ns at 10^9 or above", bus_violations, bus_cycles));
  $display("checks: %0d, failed: %0d, trace lines: %0d", checks, errors, u_trace.lines);
  if (errors == 0 && checks >= min_checks) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED");
    if (checks < min_checks) $error("only %0d checks ran", checks);
  end
  $finish;
endtask

// Abandon a test whose precondition failed, so that it stops early
task automatic give_up(input string why);
  check(1'b0, why);
  finish_test();
endtask

// Tests

task automatic test_smoke();
  bit locked;
  logic [31:0] data;
  cycle_limit = 30_000_000;
  apply_reset(8);
  check_release();
  check_reset_registers();
  check_step_ns_reg();
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("smoke: no lock on port 0");
  wait_ticks(64);
  foreach (txs[p]) txs[p].expect_quality = links[0].quality + 1;
  check_te_span(256, TRACK_LIMIT_PS, "smoke tracking");
  reg_read(REG_TIME_FRAC_LO, data);
  check_time_ns_reg("tracking");
  reg_read(REG_PBO_FRAC, data);
  reg_read(REG_PBO_NS, data);
  check(data[31:30] == 2'b00, $sformatf("smoke: PBO_NS reads 0x%08x", data));
  expect_reg(REG_STATUS, {16'd0, 4'(links[0].quality + 1), 1'b0, 3'd0, 3'd0, 1'b1, 2'd0, MODE_TRACK
             }, 32'h0000_F713, "tracking");
  check_transmit(8);
  foreach (SMOKE_KINDS[i]) begin
    check(u_trace.count_of(SMOKE_KINDS[i]) > 0, {"smoke: no ", SMOKE_KINDS[i], " line in the trace"
          });
  end
  finish_test();
endtask

// The acceptance run: lock on a +40 ppm master with +/-8 ns jitter, then from 4,000 updates
// after the first qualification measure 8,000 updates against +/-4 ns
task automatic test_accept(input bit stress, input int skip, input int window);
  bit reached;
  real te_ps;
  te_stats stats = new(4000.0);
  link_cfg link;
  cycle_limit = longint'(skip + window + 400) * 18311 + 2_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  link = links[0];
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  if (stress) begin
    link.delay_pct = 2.0;
    link.error_pct = 0.5;
    link.duplicate_pct = 0.5;
    link.bad_check_pct = 0.2;
  end
  reg_write(REG_CTRL, 1);
  wait_state(0, PORT_STANDBY, 64, reached);
  if (!reached) give_up("acceptance: port 0 never qualified");
  wait_ticks(skip);
  check(dut.csr.mode == MODE_TRACK, "acceptance: not in TRACK when the window opens");
  repeat (window) begin
    next_te(te_ps);
    stats.add(te_ps);
  end
  $display("acceptance %s: %0d of %0d updates within +/-4 ns (%.3f%%), worst %.3f ns, mean %.3f ns",
           stress ? "stress" : "clean", stats.in_limit, stats.total, 100.0 * stats.share(),
           stats.worst / 1000.0, stats.sum / real'(stats.total) / 1000.0);
  check(stats.share() >= 0.999, $sformatf(
        "acceptance: %.3f%% within +/-4 ns, 99.9%% needed", 100.0 * stats.share()));

  // Every injected fault is counted by its reason
  link.send = 1'b0;
  repeat (20_000) @(posedge clk);
  $display(
      "link 0: %0d time, %0d delayed, %0d error-flagged, %0d duplicated, %0d bad checks, %0d bumped",
      link.sent_time, link.delayed, link.errored, link.duplicated, link.bad_checks, link.bumped);
  check(link.bumped == 0, $sformatf(
        "link 0: %0d timed messages held back by other traffic", link.bumped));
  expect_reg(port_reg(0, REG_CNT_ERROR_FLAG), link.errored, '1, "error-flagged messages");
  expect_reg(port_reg(0, REG_CNT_BAD_CHECK), link.bad_checks, '1, "messages with bad checks");
  expect_reg(port_reg(0, REG_CNT_DUPLICATE), link.duplicated, '1, "duplicated messages");
  expect_reg(port_reg(0, REG_CNT_FRAMING), 0, '1, "framing drops");
  expect_reg(port_reg(0, REG_CNT_RATE), 0, '1, "rate drops of a +40 ppm master");
  check_transmit(8);
  finish_test();
endtask

// Loss of the selected master with a standby whose master reads 1 us more
task automatic test_failover();
  bit locked;
  bit reached;
  real before_ps;
  real after_ps;
  int ticks_to_select = 0;
  logic [31:0] pbo_ns;
  logic [31:0] data;
  cycle_limit = 80_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  start_master(1, START_SEC, START_NS + 1000.0, 40.0, 0.0, 2);
  links[1].path_delay_ns = 800.0;
  links[1].master.base_cycle = links[0].master.base_cycle;
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("failover: no lock on port 0");
  program_port(1, 1);
  wait_state(1, PORT_STANDBY, 64, reached);
  wait_ticks(SETTLE_UPDATES);
  mean_te(64, before_ps);

  // Loss of master A
  links[0].send = 1'b0;
  wait_state(0, PORT_FAILED, 16, reached);
  if (!reached) give_up("failover: port 0 never failed");
  while (dut.sel.state[1] != PORT_SELECTED && ticks_to_select <= 8) begin
    @(posedge clk);
    if (dut.ticks.upd_tick) ticks_to_select++;
  end
  check(dut.sel.state[1] == PORT_SELECTED && ticks_to_select <= 4, $sformatf(
        "failover: standby selected after %0d updates, at most 4 allowed", ticks_to_select));
  check(dut.csr.mode == MODE_TRACK, "failover: mode left TRACK");
  wait_ticks(2);
  mean_te(64, after_ps);
  $display("failover: standby selected %0d updates after the failure, output moved %.3f ns",
           ticks_to_select, (after_ps - before_ps) / 1000.0);
  check(after_ps - before_ps <= 4000.0 && after_ps - before_ps >= -4000.0, $sformatf(
        "failover: output moved %.3f ns", (after_ps - before_ps) / 1000.0));

  // The build-out now holds the 1 us between the masters
  reg_read(REG_PBO_FRAC, data);
  reg_read(REG_PBO_NS, pbo_ns);
  expect_reg(REG_PBO_SEC_LO, 0, '1, "build-out seconds");
  check(pbo_ns >= 996 && pbo_ns <= 1003, $sformatf("failover: build-out %0d ns", pbo_ns));
  check_te_span(128, TRACK_LIMIT_PS, "after failover");

  // Master B now steps by 5 us; the step is e - PBO, so our time moves by 5 us, not 6 us
  links[1].master.step(real'(cycle), 5000.0);
  wait_mode(MODE_ACQUIRE, 32, reached);
  wait_mode(MODE_TRACK, 2000, reached);
  if (!reached) give_up("failover: no lock after the step of master B");
  wait_ticks(SETTLE_UPDATES / 2);
  mean_te(64, after_ps);
  $display("failover: after a 5 us step of the standby master we lead master A by %.3f ns",
           after_ps / 1000.0);
  check(after_ps >= 4_980_000.0 && after_ps <= 5_020_000.0, $sformatf(
        "failover: %.3f ns ahead of master A after its 5 us step, 5000 expected", after_ps / 1000.0
        ));
  finish_test();
endtask

// A standby port floods the time channel while the selected master stays locked
task automatic test_babble();
  bit locked;
  bit reached;
  logic [31:0] data;
  bit babbling_seen = 1'b0;
  int babbler = 2;
  cycle_limit = 40_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  start_master(2, START_SEC, START_NS + 300.0, -15.0, 0.0, 3);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("babble: no lock on port 0");
  program_port(2, 2);
  wait_state(2, PORT_STANDBY, 64, reached);
  wait_ticks(SETTLE_UPDATES / 2);

  links[2].babble_per_update = 24;
  fork
    check_te_span(384, TRACK_LIMIT_PS, "selected master under babbling");
    begin
      repeat (384 * 18311 / 64) begin
        repeat (64) @(posedge clk);
        if (dut.sel.babbling[babbler]) babbling_seen = 1'b1;
        if (dut.sel.state[0] != PORT_SELECTED || dut.csr.mode != MODE_TRACK) begin
          check(1'b0, $sformatf(
                "babble: port 0 state %s, mode %s", dut.sel.state[0].name(), dut.csr.mode.name()));
          break;
        end
      end
    end
  join
  check(babbling_seen, "babble: port 2 never flagged as babbling");
  reg_read(port_reg(2, REG_CNT_RATE), data);
  check(data > 0, "babble: no rate drops on port 2");
  expect_reg(port_reg(2, REG_CNT_FAILURES), 1, '1, "babble: failures of port 2");
  expect_reg(port_reg(0, REG_CNT_RATE), 0, '1, "babble: rate drops on port 0");

  // Once the flood ends the port waits out babble_clear and the hold-off, then qualifies
  links[2].babble_per_update = 0;
  wait_state(2, PORT_STANDBY, 8 + 32 + 8 + 16, reached);
  check(dut.sel.state[0] == PORT_SELECTED, "babble: port 0 lost the selection");
  finish_test();
endtask

// Reset in mid-traffic, then an AXI write and broadcasts in the first cycle after release
task automatic test_reset_mid();
  bit locked;
  logic [31:0] data;
  bit aw_first = 1'b0;
  cycle_limit = 40_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  for (int p = 1; p <= 3; p++) begin
    reg_write(port_reg(p, REG_PORT_CTRL), {8'd8, 4'd8, 4'd0, 8'(TIME_CHANNEL), 7'd0, 1'b1});
  end
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("reset_mid: no lock on port 0");
  wait_ticks(16);

  // Port 1 gets a strobe before the reset whose valid comes after it
  @(posedge clk);
  direct_strobe[1] <= 1'b1;
  @(posedge clk);
  direct_strobe[1] <= 1'b0;
  rst_n <= 1'b0;
  repeat (6) @(posedge clk);
  clear_tx_counts();
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);

  // First cycle after release: a write, a lone valid on port 2, strobe and valid on port 3
  direct_payload <= time_payload(5, 0, 1, 1, 0);
  direct_channel <= 8'(TIME_CHANNEL);
  direct_valid   <= NUM_PORTS'(8'b0000_1110);
  direct_strobe  <= NUM_PORTS'(8'b0000_1000);
  fork
    begin
      @(posedge clk);
      aw_first = s_axi_awready && s_axi_wready;
      direct_valid  <= '0;
      direct_strobe <= '0;
    end
    reg_write(REG_SEL_TIMERS, 32'h0010_0008);
  join
  check(aw_first, "reset_mid: write not accepted in the first cycle after release");
  expect_reg(REG_SEL_TIMERS, 32'h0010_0008, '1, "write in the first cycle");
  expect_reg(REG_STATUS, 32'h0000_F000, '1, "after the reset");
  expect_reg(port_reg(1, REG_CNT_FRAMING), 1, '1, "valid after a strobe from before the reset");
  expect_reg(port_reg(2, REG_CNT_FRAMING), 1, '1, "lone valid in the first cycle");
  expect_reg(port_reg(3, REG_CNT_FRAMING), 0, '1, "paired broadcast on a disabled port");
  for (int p = 0; p < NUM_PORTS; p++) begin
    expect_reg(port_reg(p, REG_PORT_STATUS), 0, 32'h7, "ports after the reset");
  end

  // The block locks again from scratch
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  check(locked, "reset_mid: no lock after the reset");
  if (locked) check_te_span(64, TRACK_LIMIT_PS, "after the reset");
  finish_test();
endtask

// Holdover on a master ramping at 2 ppm/s after a full 8,192-update memory window
task automatic test_holdover();
  bit  locked;
  bit  reached;
  real te_ps;
  real worst_ps = 0.0;
  int  hold_updates = 16_384;
  cycle_limit = longint'(SETTLE_UPDATES + 8192 + 512 + hold_updates + 64) * 18311 + 4_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 2.0, 1);
  u_trace.reference = 0;
  program_common();
  reg_write(REG_HOLD_CTRL, 13);
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("holdover: no lock on port 0");
  wait_ticks(8192 + 512);
  check(dut.hold.fill == 6'd32, $sformatf("holdover: memory holds %0d blocks", dut.hold.fill));

  links[0].send = 1'b0;
  wait_mode(MODE_HOLDOVER, 16, reached);
  if (!reached) give_up("holdover: never entered HOLDOVER");
  for (int update = 1; update <= hold_updates; update++) begin
    next_te(te_ps);
    if (te_ps > worst_ps || -te_ps > worst_ps) worst_ps = te_ps < 0.0 ? -te_ps : te_ps;
  end
  $display("holdover: time error %.3f ns after %0d updates, worst %.3f ns", te_ps / 1000.0,
           hold_updates, worst_ps / 1000.0);
  check(te_ps <= 30_000.0 && te_ps >= -30_000.0, $sformatf(
        "holdover: time error %.3f ns after %0d updates", te_ps / 1000.0, hold_updates));
  check(dut.csr.mode == MODE_HOLDOVER, "holdover: left HOLDOVER with no source");
  finish_test();
endtask

// A real master step of 5 us inside a burst of retry-delayed messages. Port 0 must not
// be declared lost on the way, so the burst is shaped by the gate and loss rules below.
task automatic test_step_burst();
  bit locked;
  bit reached;
  real before_ps;
  real after_ps;
  int sent;
  int burst_sent;
  int burst_delayed;
  logic [31:0] steps_before;
  logic [31:0] steps_after;
  logic [31:0] data;
  cycle_limit = 50_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("step_burst: no lock on port 0");
  wait_ticks(SETTLE_UPDATES / 2);
  reg_read(REG_CNT_REAL_STEP, steps_before);
  reg_read(port_reg(0, REG_CNT_FAILURES), data);

  // Delayed messages never come back to back. A delay of 300 to 4000 ns puts a message
  // outside the 50 ns run tolerance of an on-time anchor, and on-time messages stay
  // within 18 ns of each other (8 ns jitter and a cycle of strobe rounding). A lone
  // delayed message is then the only sample in a row that is not live: before the step
  // it is rejected between accepted ones, and after it, in a run of two or more, it sets
  // the miss flag and the next on-time message joins. Live samples are therefore at most
  // two update intervals apart, so at most three ticks pass without one and LOSS (4) is
  // never reached.
  links[0].delay_run_limit = 1;

  // A few delayed messages are outliers and move nothing
  links[0].delay_pct = 5.0;
  check_te_span(256, TRACK_LIMIT_PS, "delayed messages before the step");
  mean_te(32, before_ps);

  // The master steps by 5 us in the middle of a burst with 40% of its messages delayed.
  // Because a delayed message is always followed by an on-time one, a chance of 2/3
  // after an on-time message gives that share.
  burst_sent = links[0].sent_time;
  burst_delayed = links[0].delayed;
  links[0].delay_pct = 200.0 / 3.0;
  wait_ticks(6);

  // A miss restarts a run of fewer than two members, so the message before the step and
  // the first two stepped ones leave on time: the first anchors the run and the second
  // joins it, which keeps the gap between live samples at two intervals. The message
  // planned next after the step still launches at the cycle the master had planned
  // before it, so it reads as unstepped and is the fourth one kept on time.
  links[0].on_time_next = 4;
  sent = links[0].sent_time;
  while (links[0].sent_time == sent) @(posedge clk);
  links[0].master.step(real'(cycle), 5000.0);

  // The re-centred tracker accepts its next 15 samples (WARMUP 16), so the delayed
  // messages of the 10 updates after ACQUIRE are live and cannot start a second run
  wait_mode(MODE_ACQUIRE, 32, reached);
  wait_ticks(10);
  links[0].delay_pct = 0.0;
  burst_sent = links[0].sent_time - burst_sent;
  burst_delayed = links[0].delayed - burst_delayed;
  wait_mode(MODE_TRACK, 2000, reached);
  if (!reached) give_up("step_burst: no lock after the step");
  wait_ticks(SETTLE_UPDATES / 2);
  mean_te(32, after_ps);
  reg_read(REG_CNT_REAL_STEP, steps_after);
  $display("step_burst: %0d of %0d messages of the burst delayed", burst_delayed, burst_sent);
  $display("step_burst: time error %.3f ns before, %.3f ns after, %0d real steps",
           before_ps / 1000.0, after_ps / 1000.0, steps_after - steps_before);
  check(steps_after - steps_before == 1, $sformatf(
        "step_burst: %0d real steps, 1 expected", steps_after - steps_before));
  check(after_ps <= 20_000.0 && after_ps >= -20_000.0, $sformatf(
        "step_burst: time error %.3f ns after the step", after_ps / 1000.0));
  expect_reg(port_reg(0, REG_CNT_FAILURES), 0, '1, "step_burst: port 0 failures");
  finish_test();
endtask

// A -37 s software step while tracking: the output keeps the step and the loop its lock
task automatic test_soft_step();
  bit locked;
  real before_ps;
  real after_ps;
  real moved_ps;
  logic [31:0] data;
  cycle_limit = 40_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("soft_step: no lock on port 0");
  wait_ticks(SETTLE_UPDATES / 2);
  mean_te(32, before_ps);

  // -37 s is sec = -37, ns = 0, fraction 0
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_STEP_FRAC_LO, 0);
  reg_write(REG_STEP_FRAC_HI, 0);
  reg_write(REG_STEP_NS, 0);
  reg_write(REG_STEP_SEC_LO, -37);
  reg_write(REG_STEP_SEC_HI, 32'h0000_FFFF);
  wait_step_done("soft_step", 10_000);
  wait_ticks(4);
  mean_te(32, after_ps);

  // Modulo 16 s the step of -37 s reads as -5 s
  moved_ps = after_ps - before_ps + 5.0e12;
  $display("soft_step: output moved by -37 s and %.3f ns", moved_ps / 1000.0);
  check(moved_ps <= 4000.0 && moved_ps >= -4000.0, $sformatf(
        "soft_step: output moved by -37 s and %.3f ns", moved_ps / 1000.0));
  check(dut.csr.mode == MODE_TRACK, "soft_step: lock lost");
  reg_read(REG_PBO_FRAC, data);
  expect_reg(REG_PBO_SEC_LO, 37, '1, "soft_step: build-out seconds");
  check_te_span(256, TRACK_LIMIT_PS, "after the software step", -5.0e12);
  finish_test();
endtask

// Software steps whose STEP_NS words carry bits 31:30

typedef logic signed [127:0] wide_t;
localparam wide_t SECOND_UNITS = wide_t'(1_000_000_000) <<< 40;
localparam wide_t TIME_SPAN_UNITS = SECOND_UNITS <<< 48;
localparam logic [41:0] FREE_RESET_WORD = {10'h1AA, 32'hAAAA_AAAB};

// A step in 2^-40 ns, with the nanoseconds taken from bits 29:0 of the register word
function automatic wide_t step_units(longint sec, logic [31:0] ns_word, logic [39:0] frac);
  return wide_t'(sec) * SECOND_UNITS + (wide_t'(ns_word[29:0]) <<< 40) + wide_t'(frac);
endfunction

// Steps shown on the bus within a window, and the last one's amount
task automatic watch_bus_steps(input int cycles, output int count, output longint sec,
                               output logic [31:0] ns, output logic [39:0] frac);
  count = 0;
  sec = 0;
  ns = '0;
  frac = '0;
  repeat (cycles) begin
    @(negedge clk);
    if (dut.time_bus.step_valid) begin
      count++;
      sec  = longint'($signed(dut.time_bus.step.sec));
      ns   = 32'(dut.time_bus.step.ns);
      frac = 40'(dut.time_bus.step.frac);
    end
  end
endtask

// Read STATUS until STEP_BUSY falls, at most max_reads times
task automatic wait_step_idle(input string what, input int max_reads);
  logic [31:0] data;
  int waited = 0;
  do begin
    reg_read(REG_STATUS, data);
    waited++;
  end while (data[24] && waited < max_reads);
  check(!data[24], $sformatf("%s: STEP_BUSY never fell", what));
endtask

task automatic wait_step_done(input string what, input int max_reads = 1000);
  wait_step_idle(what, max_reads);
  expect_reg(REG_IRQ_STATUS, 32'h0000_0402, 32'h0000_0402, {what, ": STEP and SW_STEP_DONE"});
endtask

// Write the five STEP words, watch the bus for the step and wait for STEP_BUSY to fall
task automatic software_step_words(input longint sec, input logic [31:0] ns_word,
                                   input logic [39:0] frac, input string what);
  logic [31:0] stored = {2'b00, ns_word[29:0]};
  int bus_steps;
  longint bus_sec;
  logic [31:0] bus_ns;
  logic [39:0] bus_frac;
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_STEP_FRAC_LO, frac[31:0]);
  reg_write(REG_STEP_FRAC_HI, 32'(frac[39:32]));
  reg_write(REG_STEP_NS, ns_word);
  expect_reg(REG_STEP_NS, stored, '1, $sformatf("%s: STEP_NS after writing 0x%08x", what, ns_word));
  reg_write(REG_STEP_SEC_LO, sec[31:0]);

  fork
    reg_write(REG_STEP_SEC_HI, 32'(sec[47:32]));
    watch_bus_steps(2000, bus_steps, bus_sec, bus_ns, bus_frac);
  join
  check(bus_steps == 1, $sformatf("%s: %0d steps on the bus, 1 expected", what, bus_steps));
  check(bus_sec == sec && bus_ns == stored && bus_frac == frac, $sformatf(
        "%s: bus step %0d s %0d ns frac 0x%010x, expected %0d s %0d ns frac 0x%010x",
        what,
        bus_sec,
        bus_ns,
        bus_frac,
        sec,
        stored,
        frac
        ));

  wait_step_done(what);
  expect_reg(REG_STEP_NS, stored, '1, {what, ": STEP_NS after the step"});
endtask

// Time outputs against the free-running time, which starts at 0 in cycle first_cycle and
// advances by the reset free-run word every cycle
task automatic check_free_time(input longint first_cycle, input wide_t steps, input string what);
  wide_t total;
  wide_t offset;
  longint unsigned want_sec;
  logic [31:0] want_ns;
  logic [15:0] want_frac;
  logic [15:0] want_cycle;
  bit same;
  @(negedge clk);
  total = wide_t'(cycle - first_cycle) * wide_t'(FREE_RESET_WORD) + steps;
  total = total % TIME_SPAN_UNITS;
  if (total < 0) total += TIME_SPAN_UNITS;
  offset = total % SECOND_UNITS;
  want_sec = longint'(total / SECOND_UNITS);
  want_ns = 32'(offset >>> 40);
  want_frac = offset[39:24];
  want_cycle = 16'(cycle - first_cycle);
  same = time_valid && time_sec == want_sec && time_ns == want_ns && time_frac == want_frac &&
      time_cycle == want_cycle;
  check(same, $sformatf(
        "%s: time %0d s %0d ns frac 0x%04x cycle %0d, expected %0d s %0d ns frac 0x%04x cycle %0d",
        what,
        time_sec,
        time_ns,
        time_frac,
        time_cycle,
        want_sec,
        want_ns,
        want_frac,
        want_cycle
        ));
endtask

// The full PBO in 2^-16 ns
task automatic check_pbo(input wide_t expected, input string what);
  logic [31:0] frac;
  logic [31:0] ns;
  logic [31:0] sec_low;
  logic [31:0] sec_high;
  logic signed [48:0] seconds;
  wide_t seen;
  reg_read(REG_PBO_FRAC, frac);
  reg_read(REG_PBO_NS, ns);
  reg_read(REG_PBO_SEC_LO, sec_low);
  reg_read(REG_PBO_SEC_HI, sec_high);
  seconds = {sec_high[16:0], sec_low};
  seen = wide_t'(seconds) * (SECOND_UNITS >>> 24) + (wide_t'(ns[29:0]) <<< 16);
  seen += wide_t'(frac[15:0]);
  check(seen == expected && ns[31:30] == 2'b00 && frac[31:16] == 16'd0, $sformatf(
        "%s: PBO %0d s %0d ns frac 0x%04x, expected %0d in 2^-16 ns",
        what,
        seconds,
        ns,
        frac,
        expected
        ));
endtask

// Steps in FREE_RUN are checked against the exact free-running time and PBO, then one
// step while tracking against the time error, the PBO and the lock
task automatic test_step_ns_upper();
  localparam int CASES = 5;
  localparam longint SECONDS[CASES] = '{0, 0, 2, -3, -1};
  localparam logic [31:0] NS_WORDS[CASES] = '{
      32'hC75B_CD15,
      32'h7B9A_C9FF,
      32'h9DCD_6500,
      32'hFB9A_C9FF,
      32'hC000_0000
  };
  localparam logic [39:0] FRACTIONS[CASES] = '{
      40'h00_0000_0000,
      40'hFF_FFFF_FFFF,
      40'h80_0000_0000,
      40'h12_3456_789A,
      40'h00_0000_0000
  };
  localparam longint TRACK_SECONDS = -2;
  localparam logic [31:0] TRACK_NS_WORD = 32'hFB9A_C618;
  bit locked;
  longint first_cycle;
  wide_t steps = 0;
  wide_t pbo = 0;
  wide_t track_step;
  real step_ps;
  real before_ps;
  real after_ps;
  real moved_ps;
  cycle_limit = 40_000_000;
  apply_reset(8);

  while (!time_valid) @(negedge clk);
  first_cycle = cycle;
  check(time_sec == 0 && time_ns == 0 && time_frac == 0 && time_cycle == 0, $sformatf(
        "step_ns_upper: first valid time %0d s %0d ns frac 0x%04x cycle %0d",
        time_sec,
        time_ns,
        time_frac,
        time_cycle
        ));
  check_free_time(first_cycle, 0, "step_ns_upper: before the steps");

  // FREE_RUN with the servo disabled
  foreach (SECONDS[i]) begin
    string what = $sformatf("step_ns_upper: STEP_NS 0x%08x", NS_WORDS[i]);
    wide_t step = step_units(SECONDS[i], NS_WORDS[i], FRACTIONS[i]);
    software_step_words(SECONDS[i], NS_WORDS[i], FRACTIONS[i], what);
    steps += step;

    // PBO holds 16 fraction bits, so the step enters it with its fraction cut to bits 39:24
    pbo -= step >>> 24;
    check_free_time(first_cycle, steps, what);
    check_pbo(pbo, what);
  end

  // Tracking: a step of -1.000001 s
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("step_ns_upper: no lock on port 0");
  wait_ticks(SETTLE_UPDATES / 2);
  check_pbo(0, "step_ns_upper: tracking");
  mean_te(32, before_ps);
  software_step_words(TRACK_SECONDS, TRACK_NS_WORD, 0, "step_ns_upper: tracking step");
  wait_ticks(4);
  mean_te(32, after_ps);

  track_step = step_units(TRACK_SECONDS, TRACK_NS_WORD, 0);
  step_ps = real'(track_step >>> 40) * 1000.0;
  moved_ps = after_ps - before_ps - step_ps;
  $display("step_ns_upper: output moved by %.3f ns more than the step", moved_ps / 1000.0);
  check(moved_ps <= 4000.0 && moved_ps >= -4000.0, $sformatf(
        "step_ns_upper: output moved by %.3f ns more than the step", moved_ps / 1000.0));
  check(dut.csr.mode == MODE_TRACK, "step_ns_upper: lock lost");
  check_pbo(-(track_step >>> 24), "step_ns_upper: after the tracking step");
  check_te_span(256, TRACK_LIMIT_PS, "after the tracking step", step_ps);
  finish_test();
endtask

// Responses of single accesses, with strobes and protection bits of our choosing
localparam logic [1:0] RESP_OKAY = 2'b00;
localparam logic [1:0] RESP_SLVERR = 2'b10;

task automatic expect_write(input int address, input logic [31:0] data, input logic [1:0] expected,
                            input string why, input logic [3:0] strobes = 4'hF,
                            input logic [2:0] prot = 3'b000);
  logic [1:0] resp;
  u_axi.write(address, data, resp, strobes, prot);
  check(resp == expected, $sformatf(
        "%s: write of 0x%08x to 0x%03x with strobes %b answered %0d, expected %0d",
        why,
        data,
        address,
        strobes,
        resp,
        expected
        ));
endtask

// Read data is compared only for an OKAY response
task automatic expect_read(input int address, input logic [31:0] expected_data,
                           input logic [1:0] expected, input string why,
                           input logic [2:0] prot = 3'b000);
  logic [31:0] data;
  logic [ 1:0] resp;
  u_axi.read(address, data, resp, prot);
  check(resp == expected && (resp != RESP_OKAY || data == expected_data), $sformatf(
        "%s: read of 0x%03x answered %0d with 0x%08x, expected %0d with 0x%08x",
        why,
        address,
        resp,
        data,
        expected,
        expected_data
        ));
endtask

// Unimplemented bits, byte strobes, awprot, arprot and address bits 1:0, STEP writes
// while a step is busy, and the blocks of absent ports. A lock afterwards gives the trace
// its updates.
task automatic test_reg_rules();
  localparam int WIDE_COUNT = 11;
  localparam int WIDE_REGS[WIDE_COUNT] = '{
      REG_IRQ_ENABLE,
      REG_KP_ACQ,
      REG_CLAMP,
      REG_LOCK_COUNT,
      REG_UNLOCK_COUNT,
      REG_GATE_CTRL,
      REG_HOLD_CTRL,
      REG_SEL_CTRL,
      REG_PPS_WIDTH,
      REG_TICK_PERIOD,
      REG_REGEN_RATE
  };
  localparam logic [31:0] WIDE_MASKS[WIDE_COUNT] = '{
      32'h0000_07FF,
      32'h003F_FFFF,
      32'h1FFF_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h000F_FFFF,
      32'h0000_001F,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h3FFF_FFFF,
      32'h0000_001F
  };
  localparam logic [31:0] WIDE_RESETS[WIDE_COUNT] = '{
      32'h0000_0000,
      32'h0000_0000,
      32'h15D8_67C4,
      32'd16,
      32'd4,
      32'h0004_1010,
      32'd13,
      32'h001E_0408,
      32'd600_000,
      32'd1_000_000,
      32'h0000_0000
  };
  localparam logic [31:0] TIMERS_RESET = 32'h0040_0020;
  localparam logic [31:0] REGEN_RESET = 32'h0020_0000;
  localparam int REG_UNMAPPED = 'h01C;
  localparam int PORT_UNMAPPED = 'h44;
  localparam int ABSENT_WORDS[5] = '{
      REG_PORT_CTRL,
      REG_RX_LATENCY,
      REG_PATH_DELAY,
      REG_CNT_FRAMING,
      REG_CNT_FAILURES
  };
  logic [7:0] present = 8'((1 << NUM_PORTS) - 1);
  bit locked;
  int bus_steps;
  longint bus_sec;
  logic [31:0] bus_ns;
  logic [39:0] bus_frac;
  cycle_limit = 30_000_000;
  apply_reset(8);
  check_release();

  // Bits a register does not implement
  foreach (WIDE_REGS[i]) begin
    string why = $sformatf("reg_rules: %s", reg_name(WIDE_REGS[i]));
    reg_write(WIDE_REGS[i], 32'hFFFF_FFFF);
    expect_reg(WIDE_REGS[i], WIDE_MASKS[i], '1, {why, " after all ones"});
    reg_write(WIDE_REGS[i], WIDE_RESETS[i]);
    expect_reg(WIDE_REGS[i], WIDE_RESETS[i], '1, {why, " restored"});
  end
  reg_write(REG_REGEN_CTRL, 32'hFFFF_FFFF);
  expect_reg(REG_REGEN_CTRL, {24'h0F7F_FF, present}, '1, "reg_rules: REGEN_CTRL after all ones");
  reg_write(REG_REGEN_CTRL, REGEN_RESET);

  // Byte strobes
  expect_write(REG_SEL_TIMERS, 32'h1122_3344, RESP_OKAY, "reg_rules: bytes 2 and 0", 4'b0101);
  expect_read(REG_SEL_TIMERS, 32'h0022_0044, RESP_OKAY, "reg_rules: bytes 2 and 0");
  expect_write(REG_SEL_TIMERS, 32'hFFFF_FFFF, RESP_OKAY, "reg_rules: no strobe", 4'b0000);
  expect_read(REG_SEL_TIMERS, 32'h0022_0044, RESP_OKAY, "reg_rules: no strobe");
  expect_write(REG_UNMAPPED, 32'hFFFF_FFFF, RESP_SLVERR, "reg_rules: no strobe, unmapped", 4'b0000);
  expect_write(REG_STATUS, 32'hFFFF_FFFF, RESP_SLVERR, "reg_rules: no strobe, read-only", 4'b0000);

  // awprot, arprot and address bits 1:0
  expect_write(REG_SEL_TIMERS + 3, 32'h0030_0018, RESP_OKAY, "reg_rules: address bits 1:0", 4'hF,
               3'b111);
  expect_read(REG_SEL_TIMERS + 2, 32'h0030_0018, RESP_OKAY, "reg_rules: address bits 1:0", 3'b101);
  expect_read(REG_SEL_TIMERS + 1, 32'h0030_0018, RESP_OKAY, "reg_rules: address bits 1:0");
  reg_write(REG_SEL_TIMERS, TIMERS_RESET);
  expect_reg(REG_SEL_TIMERS, TIMERS_RESET, '1, "reg_rules: SEL_TIMERS restored");

  // A step of -1 s and 0xFF00000000 of fraction, written with every bit set in STEP_FRAC_HI
  // and STEP_SEC_HI, then STEP writes refused while it is busy
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_STEP_FRAC_LO, 0);
  reg_write(REG_STEP_FRAC_HI, 32'hFFFF_FFFF);
  expect_reg(REG_STEP_FRAC_HI, 32'h0000_00FF, '1, "reg_rules: STEP_FRAC_HI after all ones");
  reg_write(REG_STEP_NS, 0);
  reg_write(REG_STEP_SEC_LO, 32'hFFFF_FFFF);
  fork
    begin
      reg_write(REG_STEP_SEC_HI, 32'hFFFF_FFFF);
      expect_write(REG_STEP_NS, 32'd500, RESP_SLVERR, "reg_rules: STEP_NS while busy");
      expect_write(REG_STEP_FRAC_LO, 32'd1, RESP_SLVERR, "reg_rules: STEP_FRAC_LO while busy");
      expect_write(REG_STEP_SEC_HI, 32'd0, RESP_SLVERR, "reg_rules: STEP_SEC_HI while busy");
    end
    watch_bus_steps(2000, bus_steps, bus_sec, bus_ns, bus_frac);
  join
  check(bus_steps == 1 && bus_sec == -1 && bus_ns == 0 && bus_frac == 40'hFF_0000_0000, $sformatf(
        "reg_rules: %0d bus steps, last %0d s %0d ns frac 0x%010x, expected one of -1 s",
        bus_steps,
        bus_sec,
        bus_ns,
        bus_frac
        ));
  wait_step_done("reg_rules");
  expect_reg(REG_STEP_FRAC_LO, 0, '1, "reg_rules: after the refused writes");
  expect_reg(REG_STEP_FRAC_HI, 32'h0000_00FF, '1, "reg_rules: after the refused writes");
  expect_reg(REG_STEP_NS, 0, '1, "reg_rules: after the refused writes");
  expect_reg(REG_STEP_SEC_LO, 32'hFFFF_FFFF, '1, "reg_rules: after the refused writes");
  expect_reg(REG_STEP_SEC_HI, 32'h0000_FFFF, '1, "reg_rules: after the refused writes");

  // Blocks of absent ports
  for (int p = NUM_PORTS; p < PORTS; p++) begin
    string why = $sformatf("reg_rules: absent port %0d", p);
    foreach (ABSENT_WORDS[i]) begin
      expect_write(port_reg(p, ABSENT_WORDS[i]), 32'hFFFF_FFFF, RESP_OKAY, why);
      expect_read(port_reg(p, ABSENT_WORDS[i]), 0, RESP_OKAY, why);
    end
    expect_write(port_reg(p, REG_PORT_STATUS), 32'hFFFF_FFFF, RESP_SLVERR, why);
    expect_read(port_reg(p, REG_PORT_STATUS), 0, RESP_OKAY, why);
    expect_write(port_reg(p, PORT_UNMAPPED), 32'hFFFF_FFFF, RESP_SLVERR, why);
    expect_read(port_reg(p, PORT_UNMAPPED), 0, RESP_SLVERR, why);
  end

  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("reg_rules: no lock on port 0");
  check_te_span(64, TRACK_LIMIT_PS, "reg_rules tracking");
  finish_test();
endtask

// First acquisition of a master at 1.9e9 s that leads our time by 5.65 s modulo 16 s.
// With +full_seconds the run goes on until the seconds check has stepped our seconds.
task automatic test_first_acquire();
  bit locked;
  bit full_seconds = $test$plusargs("full_seconds");
  logic [31:0] data;
  longint seconds;
  real picoseconds;
  cycle_limit = full_seconds ? 1_500_000_000 : 30_000_000;
  apply_reset(8);
  start_master(0, 64'd1_900_000_005, 400.0e6 + START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("first_acquire: no lock on port 0");
  check_te_span(256, TRACK_LIMIT_PS, "first acquisition, modulo 16 s");
  expect_reg(REG_CNT_REAL_STEP, 0, '1, "first acquisition: real steps");
  if (full_seconds) begin
    // Two full-seconds messages one second apart confirm the 16 s multiple
    wait_ticks(2 * 32_768 + 64);
    expect_reg(REG_CNT_SECONDS_STEP, 1, '1, "first acquisition: seconds steps");
    picoseconds = diff_ps_sub(u_trace.bus_time(), links[0].master.at(real'(cycle)), seconds);
    check(seconds == 0 && picoseconds <= 100_000.0 && picoseconds >= -100_000.0, $sformatf(
          "first acquisition: full time error %s ps", ps_string(seconds, picoseconds)));
  end
  finish_test();
endtask

// Holdover entered from ACQUIRE, with no memory block, then the master comes back
task automatic test_holdover_acquire();
  bit locked;
  bit reached;
  real before_ps;
  real after_ps;
  logic [31:0] data;
  cycle_limit = 40_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  reg_write(REG_LOCK_COUNT, 4000);
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  wait_state(0, PORT_SELECTED, 64, reached);
  if (!reached) give_up("holdover_acquire: port 0 never selected");
  wait_ticks(48);
  check(dut.csr.mode == MODE_ACQUIRE, "holdover_acquire: not in ACQUIRE");

  links[0].send = 1'b0;
  wait_mode(MODE_HOLDOVER, 16, reached);
  if (!reached) give_up("holdover_acquire: never entered HOLDOVER");
  wait_ticks(8);
  expect_reg(REG_STATUS, {16'd0, 4'd14, 1'b0, 3'd0, 3'd0, 1'b0, 2'd0, MODE_HOLDOVER}, 32'h003F_F713,
             "holdover_acquire: no blocks, quality 14, no source");
  foreach (txs[p]) txs[p].expect_quality = 14;
  wait_ticks(64);
  foreach (txs[p]) txs[p].expect_quality = -1;

  // The master returns; its port qualifies after the hold-off and is selected again
  reg_write(REG_LOCK_COUNT, 16);
  links[0].send = 1'b1;
  while (dut.csr.mode == MODE_HOLDOVER) begin
    next_te(before_ps);
  end
  next_te(after_ps);
  $display("holdover_acquire: output moved %.3f ns when the master came back",
           (after_ps - before_ps) / 1000.0);
  check(after_ps - before_ps <= 20_000.0 && after_ps - before_ps >= -20_000.0, $sformatf(
        "holdover_acquire: output moved %.3f ns when the master came back",
        (after_ps - before_ps) / 1000.0
        ));
  wait_mode(MODE_TRACK, 2000, reached);
  check_transmit(4);
  finish_test();
endtask

// Revertive selection back to a recovered port while the loop still settles
task automatic test_revert();
  bit locked;
  bit reached;
  real before_ps;
  real after_ps;
  int ticks_back = 0;
  logic [31:0] pbo_ns;
  logic [31:0] data;
  cycle_limit = 60_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  start_master(1, START_SEC, START_NS + 1000.0, 40.0, 0.0, 2);
  links[1].path_delay_ns = 800.0;
  links[1].master.base_cycle = links[0].master.base_cycle;
  u_trace.reference = 0;
  program_common();
  reg_write(REG_SEL_TIMERS, {16'd8, 16'd4});

  // Both masters send quality 2, so only a hysteresis of 0 lets priority decide
  reg_write(REG_SEL_CTRL, 32'h000E_0408);
  program_port(0, 0);
  reg_write(REG_CTRL, 3);
  lock_on(0, locked);
  if (!locked) give_up("revert: no lock on port 0");
  program_port(1, 1);
  wait_state(1, PORT_STANDBY, 64, reached);
  wait_ticks(SETTLE_UPDATES);
  mean_te(64, before_ps);

  // Port 0 goes silent for 12 updates, port 1 takes over, then port 0 wins back
  links[0].send = 1'b0;
  wait_state(1, PORT_SELECTED, 16, reached);
  if (!reached) give_up("revert: no failover to port 1");
  wait_ticks(8);
  links[0].send = 1'b1;
  while (dut.sel.state[0] != PORT_SELECTED && ticks_back <= 64) begin
    @(posedge clk);
    if (dut.ticks.upd_tick) ticks_back++;
  end
  check(dut.sel.state[0] == PORT_SELECTED, $sformatf(
        "revert: port 0 not selected again %0d updates after it came back", ticks_back));
  check(dut.csr.mode == MODE_TRACK, "revert: mode left TRACK");
  wait_ticks(2);
  mean_te(64, after_ps);
  $display("revert: port 0 selected again after %0d updates, output moved %.3f ns", ticks_back,
           (after_ps - before_ps) / 1000.0);
  check(after_ps - before_ps <= 4000.0 && after_ps - before_ps >= -4000.0, $sformatf(
        "revert: output moved %.3f ns", (after_ps - before_ps) / 1000.0));
  reg_read(REG_PBO_FRAC, data);
  reg_read(REG_PBO_NS, pbo_ns);
  reg_read(REG_PBO_SEC_LO, data);
  check((data == 0 && pbo_ns <= 4) || (data == 32'hFFFF_FFFF && pbo_ns >= 999_999_996), $sformatf(
        "revert: build-out %0d s %0d ns, about 0 expected", $signed(data), pbo_ns));
  finish_test();
endtask

// Time of the bus in 2^-40 ns since the start of its second, and its seconds
function automatic void bus_now(output longint unsigned seconds, output logic [71:0] offset,
                                output logic [41:0] freq);
  seconds = longint'(dut.time_bus.now.sec);
  offset = {dut.time_bus.now.ns, dut.time_bus.now.frac};
  freq = dut.time_bus.freq;
endfunction

// We check T(c+1) = T(c) + F(c) on every cycle of a window, with the rollover at 10^9 ns
task automatic watch_bus(input int cycles, output int faults);
  longint unsigned seconds;
  longint unsigned seconds_next;
  logic [71:0] offset;
  logic [71:0] offset_next;
  logic [71:0] expected;
  logic [41:0] freq;
  logic [41:0] freq_next;
  localparam logic [71:0] SECOND = 72'd1_000_000_000 << 40;
  faults = 0;
  @(negedge clk);
  bus_now(seconds, offset, freq);
  repeat (cycles) begin
    @(negedge clk);
    bus_now(seconds_next, offset_next, freq_next);
    expected = offset + 72'(freq);
    if (expected >= SECOND) begin
      expected -= SECOND;
      seconds++;
    end
    if (!dut.time_bus.step_valid && (expected != offset_next || seconds != seconds_next)) begin
      faults++;
      check(1'b0, $sformatf(
            "cycle %0d: bus %0d s %0d ns, expected %0d s %0d ns from F = %0d",
            cycle,
            seconds_next,
            offset_next[71:40],
            seconds,
            expected[71:40],
            freq
            ));
    end
    seconds = seconds_next;
    offset = offset_next;
    freq = freq_next;
  end
endtask

// A frequency word lands on the cycle of a nanosecond rollover. In FREE_RUN software
// loads the word, so we step the time to just before a second and time the write,
// sweeping the landing cycle around the rollover.
task automatic test_rollover();
  localparam int OFFSETS[10] = '{0, 0, 0, -1, 1, 0, 0, -1, 1, 0};
  longint unsigned seconds;
  logic [71:0] offset;
  logic [41:0] freq;
  longint latency = -1;
  longint write_cycle;
  longint word_cycle;
  longint rollover_cycle;
  int faults;
  int on_rollover = 0;
  cycle_limit = 20_000_000;
  apply_reset(8);

  foreach (OFFSETS[trial]) begin
    logic [41:0] word = trial % 2 ? FREQ_NOM + 42'd1000 : FREQ_NOM - 42'd1000;
    longint target;

    // Step to about 20 us before the next second
    bus_now(seconds, offset, freq);
    reg_write(REG_STEP_FRAC_LO, 0);
    reg_write(REG_STEP_FRAC_HI, 0);
    reg_write(REG_STEP_NS, 32'd999_980_000 - 32'(offset[71:40]));
    reg_write(REG_STEP_SEC_LO, 0);
    reg_write(REG_STEP_SEC_HI, 0);
    wait_step_idle("rollover", 1000);

    // The rollover cycle follows from the bus, which now runs at a known word
    @(negedge clk);
    bus_now(seconds, offset, freq);
    rollover_cycle = cycle + longint'(((72'd1_000_000_000 << 40) - offset + 72'(freq) - 1) /
                                      72'(freq));
    reg_write(REG_FREE_FREQ_LO, word[31:0]);
    target = rollover_cycle - 6 - (latency < 0 ? 40 : latency) + OFFSETS[trial];
    check(target > cycle + 2, $sformatf("rollover: trial %0d starts too late", trial));
    while (cycle < target - 1) @(posedge clk);
    write_cycle = cycle;
    word_cycle  = -1;
    fork
      reg_write(REG_FREE_FREQ_HI, 32'(word[41:32]));
      begin
        while (word_cycle < 0) begin
          @(negedge clk);
          if (dut.counter_ctl.freq_valid && dut.counter_ctl.freq_ready) word_cycle = cycle;
        end
      end
      watch_bus(int'(rollover_cycle - cycle) + 64, faults);
    join
    latency = word_cycle - write_cycle;
    check(faults == 0, $sformatf("rollover: trial %0d, %0d bus faults", trial, faults));
    $display("rollover trial %0d: word taken in cycle %0d, first used at %0d, rollover at %0d",
             trial, word_cycle, word_cycle + 6, rollover_cycle);
    if (word_cycle + 6 == rollover_cycle) on_rollover++;
  end
  check(on_rollover > 0, "rollover: no word landed on a rollover cycle");
  finish_test();
endtask

// A master restarts 300 sequence numbers behind, then the other master changes identity
task automatic test_restart();
  bit locked;
  bit reached;
  logic [31:0] data;
  cycle_limit = 60_000_000;
  apply_reset(8);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  start_master(1, START_SEC, START_NS + 1000.0, 40.0, 0.0, 2);
  links[1].master.base_cycle = links[0].master.base_cycle;
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("restart: no lock on port 0");
  program_port(1, 1);
  wait_state(1, PORT_STANDBY, 64, reached);
  wait_ticks(64);

  // Stale sequences are dropped, so port 0 is lost and port 1 takes over
  links[0].seq_next = (links[0].seq_next + 1024 - 300) % 1024;
  wait_state(0, PORT_FAILED, 16, reached);
  wait_state(1, PORT_SELECTED, 8, reached);
  reg_read(port_reg(0, REG_CNT_STALE), data);
  check(data > 0, "restart: no stale drops on port 0");

  // The window clears on QUALIFYING, so port 0 qualifies again after its hold-off
  wait_state(0, PORT_STANDBY, 32 + 8 + 16, reached);

  // A new identity on the selected port fails it at once, and port 0 takes over
  links[1].identity = 7;
  wait_state(1, PORT_FAILED, 4, reached);
  wait_state(0, PORT_SELECTED, 8, reached);
  check(dut.csr.mode == MODE_TRACK, "restart: mode left TRACK");
  wait_state(1, PORT_STANDBY, 32 + 8 + 16, reached);
  expect_reg(port_reg(1, REG_CNT_FAILURES), 1, '1, "restart: failures of port 1");
  check_te_span(64, TRACK_LIMIT_PS, "after the restarts");
  finish_test();
endtask

// Every register with a fixed reset value, and the framing count the pairing table
// predicts. The snapshot words are read before their low word takes a new snapshot.
// The table is two arrays because an array of structs as a localparam stops Verilator
// with an internal fault.
localparam int RESET_ADDRESSES[58] = '{
    'h000,
    'h008,
    'h00C,
    'h014,
    'h018,
    'h024,
    'h028,
    'h02C,
    'h030,
    'h034,
    'h03C,
    'h044,
    'h048,
    'h04C,
    'h050,
    'h054,
    'h058,
    'h05C,
    'h060,
    'h064,
    'h068,
    'h070,
    'h074,
    'h078,
    'h07C,
    'h080,
    'h084,
    'h088,
    'h08C,
    'h090,
    'h094,
    'h098,
    'h09C,
    'h0A0,
    'h0A4,
    'h0A8,
    'h0AC,
    'h0B0,
    'h0B4,
    'h0B8,
    'h0BC,
    'h0C0,
    'h0C4,
    'h0C8,
    'h0CC,
    'h100,
    'h104,
    'h108,
    'h10C,
    'h110,
    'h114,
    'h118,
    'h11C,
    'h120,
    'h124,
    'h128,
    'h010,
    'h004
};

localparam logic [31:0] RESET_VALUES[58] = '{
    32'h444E_4401,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'hAAAA_AAAB,
    32'h0000_01AA,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h15D8_67C4,
    32'h0014_0000,
    32'd16,
    32'h0064_0000,
    32'd4,
    32'd1000,
    32'h0004_1010,
    32'h0014_0000,
    32'h0032_0000,
    32'h0004_0000,
    32'd13,
    32'hFFFF_FFFF,
    32'h001E_0408,
    32'h0040_0020,
    32'h0000_8C00,
    32'd18310,
    32'd600000,
    32'd1000000,
    32'h0000_0000,
    32'h0020_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_F000,
    32'h0000_0000
};

task automatic check_all_reset_values(input string why);
  logic [31:0] build = {20'd0, 4'(NUM_PORTS), 6'd0, REGEN_EN, DRIFT_EN};
  logic [31:0] data;
  foreach (RESET_ADDRESSES[i]) begin
    if (RESET_ADDRESSES[i] == REG_BUILD) expect_reg(REG_BUILD, build, '1, why);
    else expect_reg(RESET_ADDRESSES[i], RESET_VALUES[i], '1, why);
  end
  reg_read(REG_TIME_FRAC_LO, data);
  check_time_ns_reg(why);
  for (int p = 0; p < NUM_PORTS; p++) begin
    expect_reg(port_reg(p, REG_PORT_CTRL), 32'h0880_0000, '1, why);
    expect_reg(port_reg(p, REG_RX_LATENCY), 0, '1, why);
    expect_reg(port_reg(p, REG_PATH_DELAY), 0, '1, why);
    expect_reg(port_reg(p, REG_PORT_STATUS), 32'h0000_0F00, '1, why);
    expect_reg(port_reg(p, REG_CNT_FRAMING), framing_expected[p], '1, $sformatf(
               "%s, framing from the pairing table", why));
    for (int offset = REG_CNT_ERROR_FLAG; offset <= REG_CNT_FAILURES; offset += 4) begin
      expect_reg(port_reg(p, offset), 0, '1, why);
    end
  end
endtask

// Reset and release at exact edges, without the three-cycle wait of apply_reset
task automatic assert_reset();
  @(posedge clk);
  rst_n <= 1'b0;
endtask

// A reset on its own while two masters send, eight ports offer and the loop tracks. Its
// length and its place within the update interval are drawn from the seed.
task automatic test_reset_alone();
  bit locked;
  bit reached;
  int length;
  int delay;
  cycle_limit = 60_000_000;
  length = $urandom_range(1, 12);
  delay = $urandom_range(0, 18_309);
  apply_reset(8);
  check_release();
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  start_master(1, START_SEC, START_NS + 1000.0, 40.0, 0.0, 2);
  links[1].master.base_cycle = links[0].master.base_cycle;
  links[0].other_per_update = 6.0;
  links[1].other_per_update = 6.0;
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("reset_alone: no lock on port 0");
  program_port(1, 1);
  wait_state(1, PORT_STANDBY, 64, reached);
  wait_ticks(16);
  repeat (delay) @(posedge clk);
  $display("reset_alone: %0d cycles of reset, %0d cycles after an update tick", length, delay);

  assert_reset();
  repeat (length) @(posedge clk);
  clear_tx_counts();
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
  check_release();

  // The links keep sending, but every port is disabled and no port may offer
  repeat (2000) @(posedge clk);
  check_all_reset_values("after a reset on its own");
  foreach (txs[p]) begin
    check(txs[p].offers == 0, $sformatf(
          "reset_alone: port %0d offered %0d broadcasts", p, txs[p].offers));
  end

  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  check(locked, "reset_alone: no lock after the reset");
  if (locked) check_te_span(64, TRACK_LIMIT_PS, "after the reset");
  check_transmit(4);
  finish_test();
endtask

// Requests around a release. First AW, W and AR for one register are held through a
// reset: none may be taken before cycle 0, all are taken at its end, and the read
// returns the old value. Then requests and broadcasts are placed in the cycle before
// release and in cycle 0.
task automatic test_reset_first();
  localparam logic [31:0] TIMERS_HELD = 32'h0030_0010;
  localparam logic [31:0] TIMERS_FIRST = 32'h0018_000C;
  localparam logic [31:0] TIMERS_RESET = 32'h0040_0020;
  bit locked;
  int length;
  int aw_edges;
  int w_edges;
  int ar_edges;
  logic [1:0] write_resp;
  logic [31:0] read_data;
  logic [1:0] read_resp;
  cycle_limit = 40_000_000;
  length = $urandom_range(1, 12);
  apply_reset(8);
  check_release();
  reg_write(REG_SEL_TIMERS, TIMERS_FIRST);

  // Held through reset: the handshakes close the cycle 0 that starts length + 3 edges on
  assert_reset();
  u_axi.present_write(REG_SEL_TIMERS, TIMERS_HELD);
  u_axi.present_read(REG_SEL_TIMERS);
  fork
    u_axi.complete(1'b1, 1'b1, aw_edges, w_edges, ar_edges, write_resp, read_data, read_resp);
    begin
      repeat (length) @(posedge clk);
      clear_tx_counts();
      rst_n <= 1'b1;
    end
  join
  $display("reset_first: %0d cycles of reset, AW, W and AR taken after %0d, %0d and %0d edges",
           length, aw_edges, w_edges, ar_edges);
  check(aw_edges == length + 4 && w_edges == length + 4 && ar_edges == length + 4, $sformatf(
        "reset_first: held requests taken after %0d, %0d, %0d edges, %0d expected",
        aw_edges,
        w_edges,
        ar_edges,
        length + 4
        ));
  check(write_resp == 2'b00 && read_resp == 2'b00, $sformatf(
        "reset_first: held requests answered %0d and %0d", write_resp, read_resp));
  check(read_data == TIMERS_RESET, $sformatf(
        "reset_first: read with its write in the same cycle returned 0x%08x", read_data));
  expect_reg(REG_SEL_TIMERS, TIMERS_HELD, '1, "write held through reset");

  // Cycle -1: a lone strobe on port 1 and a lone valid on port 4, both ignored
  direct_payload <= time_payload(5, 0, 1, 1, 0);
  direct_channel <= 8'(TIME_CHANNEL);
  assert_reset();
  repeat (length) @(posedge clk);
  clear_tx_counts();
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);
  direct_strobe <= NUM_PORTS'(8'b0000_0010);
  direct_valid  <= NUM_PORTS'(8'b0001_0000);
  @(posedge clk);

  // Cycle 0: AW, W and AR for one register; valid on port 1 (its strobe came before the
  // release), strobe and valid on port 2, a strobe on port 3 with its valid in cycle 1,
  // and a lone valid on port 5
  direct_strobe <= NUM_PORTS'(8'b0000_1100);
  direct_valid  <= NUM_PORTS'(8'b0010_0110);
  u_axi.present_write(REG_SEL_TIMERS, TIMERS_FIRST);
  u_axi.present_read(REG_SEL_TIMERS);
  fork
    check_release();
    u_axi.complete(1'b1, 1'b1, aw_edges, w_edges, ar_edges, write_resp, read_data, read_resp);
    begin
      @(posedge clk);
      direct_strobe <= '0;
      direct_valid  <= NUM_PORTS'(8'b0000_1000);
      @(posedge clk);
      direct_valid <= '0;
    end
  join
  check(aw_edges == 1 && w_edges == 1 && ar_edges == 1, $sformatf(
        "reset_first: requests of cycle 0 taken after %0d, %0d, %0d edges, 1 expected",
        aw_edges,
        w_edges,
        ar_edges
        ));
  check(write_resp == 2'b00 && read_resp == 2'b00, $sformatf(
        "reset_first: requests of cycle 0 answered %0d and %0d", write_resp, read_resp));
  check(read_data == TIMERS_RESET, $sformatf(
        "reset_first: read of cycle 0 returned 0x%08x", read_data));
  expect_reg(REG_SEL_TIMERS, TIMERS_FIRST, '1, "write of cycle 0");
  repeat (16) @(posedge clk);
  for (int p = 1; p <= 5 && p < NUM_PORTS; p++) begin
    check(framing_expected[p] == ((p == 1 || p == 5) ? 1 : 0), $sformatf(
          "reset_first: pairing table disagrees with the planned framing on port %0d", p));
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    expect_reg(port_reg(p, REG_CNT_FRAMING), framing_expected[p], '1, $sformatf(
               "framing after broadcasts around the release, port %0d", p));
  end

  // The block locks normally afterwards
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  check(locked, "reset_first: no lock after the accesses around the release");
  if (locked) check_te_span(64, TRACK_LIMIT_PS, "after the release");
  finish_test();
endtask

initial begin
  string name;
  foreach (txs[p]) txs[p] = new();
  check(check_of(64'h0) == 8'h95, "check field of an all-zero payload");
  check(check_of({56'h12_3456_789A_BCDE, 8'h00}) == 8'hCF, "check field of the example");
  check_gain_rule();
  if (!$value$plusargs("test=%s", name)) name = "smoke";
  $display("test %s, NUM_PORTS %0d, DRIFT_EN %0d, REGEN_EN %0d", name, NUM_PORTS, DRIFT_EN,
           REGEN_EN);
  case (name)
    "smoke", "random_init": test_smoke();
    "smoke_ports2": begin
      if (NUM_PORTS != 2) give_up($sformatf("smoke_ports2 built with %0d ports", NUM_PORTS));
      test_smoke();
    end
    "accept_clean": test_accept(1'b0, 4000, 8000);
    "accept_stress": test_accept(1'b1, 4000, 8000);
    "accept_clean_short": test_accept(1'b0, 1000, 2000);
    "accept_stress_short": test_accept(1'b1, 1000, 2000);
    "failover": test_failover();
    "babble": test_babble();
    "reset_mid": test_reset_mid();
    "reset_alone": test_reset_alone();
    "reset_first": test_reset_first();
    "reset_async": test_reset_async();
    "holdover": test_holdover();
    "step_burst": test_step_burst();
    "soft_step": test_soft_step();
    "step_ns_upper": test_step_ns_upper();
    "reg_rules": test_reg_rules();
    "reg_rules_ports2": begin
      if (NUM_PORTS != 2) give_up($sformatf("reg_rules_ports2 built with %0d ports", NUM_PORTS));
      test_reg_rules();
    end
    "first_acquire": test_first_acquire();
    "holdover_acquire": test_holdover_acquire();
    "revert": test_revert();
    "rollover": test_rollover();
    "restart": test_restart();
    "value_ticks": test_value_ticks();
    "value_silent": test_value_silent();
    "value_flood": test_value_flood();
    "value_loop": test_value_loop();
    "value_hold": test_value_hold();
    "upd_range": test_upd_range();
    "return_delayed": test_return_delayed();
    "return_two_delayed": test_return_two_delayed();
    "first_two_delayed": test_first_two_delayed();
    "failover_repeat": test_failover_repeat();
    "switch_late": test_switch_late();
    "lock_steady": test_lock_steady();
    "lock_pullin": test_lock_pullin();
    "unlock_switch": test_unlock_switch();
    "seconds_wrap": test_seconds_wrap();
    "time_wrap": test_time_wrap();
    "far_master": test_far_master();
    default: begin
      bit found;
      run_warmup_test(name, found);
      if (!found) run_lock_test(name, found);
      if (!found) run_standby_test(name, found);
      if (!found) begin
        $display("TEST FAILED");
        $fatal(1, "unknown test %s", name);
      end
    end
  endcase
end
