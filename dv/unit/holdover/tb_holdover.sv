// Holdover memory testbench with its own floating-point least-squares fit
module tb_holdover #(
    parameter bit DRIFT_EN = 1'b1
);

  import dnd_pkg::*;

  localparam int RING_DEPTH = 32;
  localparam int TICK_SPACING = 1024;
  localparam int TICK_JITTER = 64;
  localparam int SAMPLE_DELAY = 20;
  localparam int FREEZE_LATENCY = 1000;
  localparam int TICK_LATENCY = 12;
  localparam longint WATCHDOG_CYCLES = 64'd20_000_000;
  localparam longint BASE = 64'sh0450_0000_1234_5678;

  logic clk = 1'b0;
  logic rst = 1'b1;

  dnd_tick_if ticks ();
  dnd_hold_if hold ();
  dnd_csr_if csr ();

  dnd_holdover #(
      .DRIFT_EN(DRIFT_EN)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks.user),
      .hold (hold.holdover),
      .csr  (csr.holdover)
  );

  always #1 clk = ~clk;

  // Watchdog
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // Model state
  int checks = 0;
  int errors = 0;
  int window_log2 = 8;
  int block_ticks = 8;
  int tick_in_block = 0;
  real block_sum = 0.0;
  int block_count = 0;
  real ring[$];
  logic signed [INTEG_W-1:0] integ = BASE;
  bit recording = 1'b0;
  bit frozen = 1'b0;

  // Expected estimate
  bit expect_est = 1'b0;
  real model_est;
  real model_slope;
  real est_bound;
  longint est_due;
  int ticks_since_freeze;
  real freeze_distance;
  logic signed [INTEG_W-1:0] last_est;
  bit exact_est;
  int est_seen = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("TEST FAILED: %s", what);
    end
  endtask

  // Estimate monitor
  always @(posedge clk) begin
    if (!rst && hold.est_valid) begin
      est_seen++;
      check(expect_est, "estimate without a pending expectation");
      check(cycle <= est_due, $sformatf("estimate late at cycle %0d, due %0d", cycle, est_due));
      if (exact_est) begin
        check(hold.est == last_est, $sformatf(
              "estimate %0d, expected exactly %0d", hold.est, last_est));
      end else begin
        real diff;
        diff = real'(hold.est - BASE) - model_est;
        if (diff < 0.0) diff = -diff;
        check(diff <= est_bound, $sformatf(
              "estimate %0d off the fit by %0.1f (bound %0.1f, tick %0d)",
              hold.est,
              diff,
              est_bound,
              ticks_since_freeze
              ));
      end
      last_est   <= hold.est;
      expect_est <= 1'b0;
    end
  end

  task automatic configure(input int log2_window, input int max_drift);
    window_log2 = log2_window;
    block_ticks = 1 << (log2_window - 5);
    csr.hold_cfg.window_log2 = 5'(log2_window);
    csr.hold_cfg.max_drift = 32'(max_drift);
  endtask

  task automatic model_reset();
    tick_in_block = 0;
    block_sum = 0.0;
    block_count = 0;
    ring.delete();
    frozen = 1'b0;
    expect_est = 1'b0;
  endtask

  task automatic do_reset();
    rst <= 1'b1;
    hold.record <= 1'b0;
    hold.sample_valid <= 1'b0;
    hold.freeze <= 1'b0;
    hold.clear <= 1'b0;
    hold.clamp_hi <= 1'b0;
    hold.clamp_lo <= 1'b0;
    ticks.upd_tick <= 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    recording = 1'b0;
    model_reset();
    @(posedge clk);
    check(hold.fill == 0, "fill not zero after reset");
  endtask

  task automatic pulse_clear();
    hold.clear <= 1'b1;
    @(posedge clk);
    hold.clear <= 1'b0;
    model_reset();
    @(posedge clk);
    check(hold.fill == 0, "fill not zero after clear");
  endtask

  // One update interval: a tick, then optionally a sample of the new integrator
  task automatic update(input longint next_integ, input bit give_sample);
    repeat (TICK_SPACING + $urandom_range(TICK_JITTER)) @(posedge clk);
    ticks.upd_tick <= 1'b1;
    if (recording && !frozen) begin
      tick_in_block++;
      if (tick_in_block == block_ticks) begin
        real mean;
        mean = (block_count > 0) ? block_sum / block_count : real'(integ - BASE);
        ring.push_back(mean);
        if (ring.size() > RING_DEPTH) void'(ring.pop_front());
        tick_in_block = 0;
        block_sum = 0.0;
        block_count = 0;
      end
    end
    if (frozen) tick_frozen();
    @(posedge clk);
    ticks.upd_tick <= 1'b0;
    repeat (SAMPLE_DELAY) @(posedge clk);
    integ <= next_integ;
    hold.sample <= next_integ;
    if (give_sample) begin
      hold.sample_valid <= 1'b1;
      if (recording && !frozen) begin
        block_sum += real'(next_integ - BASE);
        block_count++;
      end
    end
    @(posedge clk);
    hold.sample_valid <= 1'b0;
  endtask

  // Least-squares fit of the model ring
  task automatic fit(output real mean, output real slope);
    int  n;
    real kbar;
    real num;
    real den;
    n = ring.size();
    mean = 0.0;
    foreach (ring[k]) mean += ring[k];
    mean = mean / n;
    kbar = (n - 1) / 2.0;
    num  = 0.0;
    den  = 0.0;
    foreach (ring[k]) begin
      num += (k - kbar) * (ring[k] - mean);
      den += (k - kbar) * (k - kbar);
    end
    slope = (n >= 2) ? num / den / block_ticks : 0.0;
  endtask

  task automatic freeze(input int max_drift);
    real mean;
    real slope;
    real cap;
    int  n;
    n = ring.size();
    hold.freeze <= 1'b1;
    hold.record <= 1'b0;
    recording = 1'b0;
    frozen = 1'b1;
    ticks_since_freeze = 0;
    exact_est = 1'b0;
    if (n < 2) begin
      model_est = real'(integ - BASE);
      model_slope = 0.0;
      exact_est = 1'b1;
      last_est = integ;
      est_bound = 0.0;
    end else begin
      fit(mean, slope);
      cap = real'(max_drift) * 65536.0;
      if (!DRIFT_EN) slope = 0.0;
      else if (slope > cap) slope = cap;
      else if (slope < -cap) slope = -cap;
      freeze_distance = n * block_ticks / 2.0 + tick_in_block;
      model_slope = slope;
      model_est = mean + slope * freeze_distance;
      // Truncation of block means, the mean and the slope: under 2 plus 3 per update of
      // extrapolation, doubled for margin; every extrapolation tick adds 3 more
      est_bound = (slope == 0.0) ? 4.0 : 8.0 + 3.0 * freeze_distance;
    end
    est_due = cycle + FREEZE_LATENCY;
    expect_est = 1'b1;
    @(posedge clk);
    hold.freeze <= 1'b0;
  endtask

  // Extrapolation step, with the clamp levels of the tick cycle
  task automatic tick_frozen();
    bit blocked;
    blocked = (model_slope > 0.0 && hold.clamp_hi) || (model_slope < 0.0 && hold.clamp_lo);
    ticks_since_freeze++;
    if (model_slope == 0.0 || blocked) begin
      exact_est = 1'b1;
    end else begin
      exact_est = 1'b0;
      model_est += model_slope;
      est_bound += 3.0;
    end
    est_due = cycle + TICK_LATENCY;
    expect_est = 1'b1;
  endtask

  task automatic wait_est();
    int guard;
    guard = 0;
    while (expect_est && guard < FREEZE_LATENCY + 10) begin
      @(posedge clk);
      guard++;
    end
    check(!expect_est, "estimate never came");
  endtask

  function automatic longint ramp(input longint start, input real per_update, input int t,
                                  input longint noise);
    longint jitter;
    jitter = (noise > 0) ? longint'($urandom_range(2 * noise)) - noise : 0;
    return start + longint'(per_update * t) + jitter;
  endfunction

  // Record a run of updates with a ramp, samples dropped at the given percentage
  task automatic record_ramp(input int updates, input real per_update, input int drop_percent,
                             input longint noise, inout int t);
    hold.record <= 1'b1;
    recording = 1'b1;
    for (int i = 0; i < updates; i++) begin
      t++;
      update(ramp(BASE, per_update, t, noise), $urandom_range(99) >= drop_percent);
    end
  endtask

  // Let a block that just closed reach the ring
  task automatic settle();
    repeat (FREEZE_LATENCY) @(posedge clk);
  endtask

  task automatic holdover_ticks(input int count);
    for (int i = 0; i < count; i++) begin
      update(integ, 1'b0);
      wait_est();
    end
  endtask

  // Tests
  localparam real RAMP_2PPM = 112.0 * 4294967296.0;
  localparam int NO_CAP = 32'h7FFF_FFFF;

  task automatic test_ramp(input int log2_window, input int blocks);
    int t;
    t = 0;
    configure(log2_window, NO_CAP);
    record_ramp(blocks * (1 << (log2_window - 5)) + $urandom_range((1 << (log2_window - 5)) - 1),
                RAMP_2PPM, 3, 64'sd400_000_000_000, t);
    settle();
    check(hold.fill == ((ring.size() > RING_DEPTH) ? RING_DEPTH : ring.size()), $sformatf(
          "fill %0d, model %0d", hold.fill, ring.size()));
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(20);
  endtask

  task automatic test_short();
    int t;
    t = 0;
    configure(7, NO_CAP);
    // Holdover entered during acquisition
    for (int i = 0; i < 6; i++) begin
      t++;
      update(ramp(BASE, RAMP_2PPM, t, 0), 1'b1);
    end
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(3);
    pulse_clear();
    // One block only
    record_ramp(6, RAMP_2PPM, 0, 0, t);
    settle();
    check(hold.fill == 1, "fill not one after one block");
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(3);
    pulse_clear();
  endtask

  task automatic test_partial();
    int t;
    int blocks;
    t = 0;
    configure(7, NO_CAP);
    blocks = 2 + $urandom_range(29);
    record_ramp(blocks * 4 + $urandom_range(3), -RAMP_2PPM / 3.0, 3, 64'sd100_000_000_000, t);
    settle();
    check(hold.fill == blocks, $sformatf("fill %0d, expected %0d", hold.fill, blocks));
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(10);
  endtask

  task automatic test_zero_count();
    int t;
    t = 0;
    configure(7, NO_CAP);
    record_ramp(22, RAMP_2PPM, 0, 0, t);
    // Samples stop for five blocks while record stays high
    for (int i = 0; i < 20; i++) update(integ, 1'b0);
    record_ramp(30, RAMP_2PPM, 0, 0, t);
    settle();
    check(hold.fill == 18, $sformatf("fill %0d after zero-count blocks, expected 18", hold.fill));
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(5);
  endtask

  task automatic test_clear_refill();
    int t;
    t = 0;
    configure(7, NO_CAP);
    record_ramp(140, RAMP_2PPM, 2, 64'sd50_000_000_000, t);
    settle();
    check(hold.fill == RING_DEPTH, "ring not full");
    // Clear in mid-block, then refill ten blocks and a part
    record_ramp(2, RAMP_2PPM, 0, 0, t);
    pulse_clear();
    record_ramp(42, -RAMP_2PPM, 2, 64'sd50_000_000_000, t);
    settle();
    check(hold.fill == 10, $sformatf("fill %0d after refill, expected 10", hold.fill));
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(5);
    // Leave holdover and hold over again eight blocks later
    pulse_clear();
    record_ramp(33, RAMP_2PPM * 2.0, 0, 0, t);
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(5);
  endtask

  task automatic test_clamp();
    int t;
    logic signed [INTEG_W-1:0] held;
    t = 0;
    configure(7, NO_CAP);
    record_ramp(70, RAMP_2PPM * 50.0, 0, 0, t);
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(4);
    // The loop reports the clamp in the slope's direction, so the estimate stops
    hold.clamp_hi <= 1'b1;
    @(posedge clk);
    held = last_est;
    holdover_ticks(5);
    check(last_est == held, "estimate moved while clamped");
    // The other direction does not stop it
    hold.clamp_hi <= 1'b0;
    hold.clamp_lo <= 1'b1;
    @(posedge clk);
    holdover_ticks(3);
    check(last_est > held, "estimate did not resume after the clamp");
    hold.clamp_lo <= 1'b0;
  endtask

  task automatic test_cap();
    int t;
    int max_drift;
    t = 0;
    max_drift = 1000;
    configure(8, max_drift);
    record_ramp(270, -RAMP_2PPM, 0, 64'sd10_000_000_000, t);
    freeze(max_drift);
    wait_est();
    holdover_ticks(6);
  endtask

  task automatic test_reset_mid();
    int t;
    t = 0;
    configure(7, NO_CAP);
    record_ramp(45, RAMP_2PPM, 0, 0, t);
    // Reset a few cycles after a block closes, while the solve runs
    repeat (TICK_SPACING) @(posedge clk);
    ticks.upd_tick <= 1'b1;
    @(posedge clk);
    ticks.upd_tick <= 1'b0;
    repeat (3 + $urandom_range(100)) @(posedge clk);
    do_reset();
    configure(7, NO_CAP);
    record_ramp(30, -RAMP_2PPM, 0, 0, t);
    settle();
    check(hold.fill == 7, $sformatf("fill %0d after reset and refill, expected 7", hold.fill));
    freeze(NO_CAP);
    wait_est();
    holdover_ticks(4);
  endtask

  // A freeze while frozen is ignored, also while the first estimate is still pending: the
  // estimate keeps the sample of the first freeze cycle
  task automatic test_refreeze();
    int t;
    logic signed [INTEG_W-1:0] first_sample;
    logic signed [INTEG_W-1:0] second_sample;
    t = 0;
    configure(7, NO_CAP);
    record_ramp(3, RAMP_2PPM, 0, 0, t);
    // The tick that closes the first block, then the freeze on the next cycle, so the
    // block still enters the ring (n = 1) and the estimate is the captured sample
    repeat (TICK_SPACING) @(posedge clk);
    ticks.upd_tick <= 1'b1;
    tick_in_block++;
    check(tick_in_block == block_ticks, "closing tick not at the end of the block");
    ring.push_back(block_sum / block_count);
    tick_in_block = 0;
    block_sum = 0.0;
    block_count = 0;
    @(posedge clk);
    ticks.upd_tick <= 1'b0;
    first_sample = BASE + 64'sd987_654_321_987;
    second_sample = BASE - 64'sd123_456_789_123;
    integ = first_sample;
    hold.sample <= first_sample;
    freeze(NO_CAP);
    // Second freeze with another sample while the block and the first estimate are in work
    repeat (2) @(posedge clk);
    check(expect_est, "first estimate came before the second freeze");
    hold.sample <= second_sample;
    hold.freeze <= 1'b1;
    @(posedge clk);
    hold.freeze <= 1'b0;
    hold.sample <= first_sample;
    wait_est();
    check(last_est == first_sample, $sformatf(
          "estimate %0d after a second freeze, expected the first freeze sample %0d",
          last_est,
          first_sample
          ));
    check(hold.fill == 1, $sformatf("fill %0d after the refreeze, expected 1", hold.fill));
    holdover_ticks(2);
    check(last_est == first_sample, "estimate moved with no slope");
  endtask

  initial begin
    string name;
    csr.hold_cfg = '0;
    ticks.pps = 1'b0;
    ticks.tick = 1'b0;
    ticks.grid = 1'b0;
    ticks.upd_tick = 1'b0;
    hold.sample_valid = 1'b0;
    hold.sample = BASE;
    if (!$value$plusargs("test=%s", name)) name = "ramp";
    do_reset();
    case (name)
      "ramp": test_ramp(8, 40);
      "ramp_long": test_ramp(11, 33);
      "short": test_short();
      "partial": test_partial();
      "zero_count": test_zero_count();
      "clear_refill": test_clear_refill();
      "clamp": test_clamp();
      "cap": test_cap();
      "reset_mid": test_reset_mid();
      "refreeze": test_refreeze();
      "nodrift": begin
        test_ramp(7, 36);
        pulse_clear();
        test_partial();
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
    repeat (10) @(posedge clk);
    $display("%0d checks, %0d estimates, %0d errors", checks, est_seen, errors);
    if (errors == 0 && checks >= 10 && est_seen > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
