// Unit testbench for the time counter and the tick generator against a wide-integer time model
module tb_time_counter;
  import dnd_pkg::*;

  // Model units are 2^-40 ns in 128 bits
  typedef logic [127:0] wide_t;
  typedef logic signed [127:0] swide_t;

  localparam wide_t NS_UNIT = wide_t'(1) << FRAC_W;
  localparam wide_t SEC_UNIT = wide_t'(NS_PER_SEC) << FRAC_W;
  localparam wide_t TIME_SPAN = SEC_UNIT << SEC_W;

  // Figures from the specification
  localparam int BUS_LATENCY = 6;
  localparam int WORD_LATENCY = 5;
  localparam int FIRST_VALID = 4;
  localparam int OUT_LATENCY = 2;
  localparam int SKIP_LEAD_NS = 256;
  localparam int PERIOD_MIN = 8;
  localparam int RATE_MAX = 16;
  localparam int PREDICT_AFTER = 6;
  localparam int RESEED_CYCLES = 34;

  // Cycles from queueing a step on the falling edge to the bus cycle that shows it, less one
  localparam int IDLE_LEAD = 8;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_ERRORS = 20;
  localparam logic [CLAMP_W-1:0] PPM200 = CLAMP_MAX;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_cmd = 1'b1;

  always #1 clk = !clk;

  dnd_time_bus_if bus ();
  dnd_counter_ctl_if ctl ();
  dnd_lock_if lock ();
  dnd_tick_if ticks ();
  dnd_csr_if csr ();

  dnd_time_counter u_time_counter (
      .clk (clk),
      .rst (rst),
      .ctl (ctl.counter),
      .lock(lock.counter),
      .bus (bus.counter)
  );

  dnd_tick_gen u_tick_gen (
      .clk  (clk),
      .rst  (rst),
      .bus  (bus.user),
      .csr  (csr.tick),
      .ticks(ticks.gen)
  );

  // Bookkeeping
  int errors = 0;
  longint checks = 0;
  longint cycle_total = 0;
  int words_offered = 0;
  int words_accepted = 0;
  int words_applied = 0;
  int steps_accepted = 0;
  int steps_applied = 0;
  int grants = 0;
  int predictions = 0;
  int pps_events = 0;
  int tick_events = 0;
  int grid_events = 0;
  int upd_events = 0;
  int skipped_boundaries = 0;
  int word_on_rollover = 0;
  int word_on_sec_carry = 0;
  int ns_double_wrap = 0;
  int step_on_boundary = 0;
  int boundary_in_reseed = 0;
  int change_in_reseed = 0;
  int first_cycle_words = 0;
  int first_cycle_steps = 0;
  int first_cycle_locks = 0;
  int seconds_wraps = 0;
  int wraps_watched = 0;
  int lock_gap_seen[BUS_LATENCY+4];

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle_total, what);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      fail(what);
    end
  endfunction

  // Wide time helpers
  function automatic wide_t time_to_wide(input time_t t);
    return wide_t'(t.sec) * SEC_UNIT + wide_t'(t.ns) * NS_UNIT + wide_t'(t.frac);
  endfunction

  function automatic wide_t wrap_time(input wide_t t);
    wide_t r = t;
    while (r >= TIME_SPAN) begin
      r = r - TIME_SPAN;
    end
    return r;
  endfunction

  function automatic wide_t step_to_wide(input step_t s);
    return
        wrap_time(wide_t'(unsigned'(s.sec)) * SEC_UNIT + wide_t'(s.ns) * NS_UNIT + wide_t'(s.frac));
  endfunction

  function automatic swide_t step_value(input step_t s);
    return swide_t'(s.sec) * swide_t'(SEC_UNIT) + swide_t'(s.ns) * swide_t'(NS_UNIT)
        + swide_t'(s.frac);
  endfunction

  function automatic step_t normalize(input swide_t value);
    step_t  s;
    swide_t sec;
    swide_t rest;
    if (value >= 0) begin
      sec = value / swide_t'(SEC_UNIT);
    end else begin
      sec = -((-value + swide_t'(SEC_UNIT) - 1) / swide_t'(SEC_UNIT));
    end
    rest   = value - sec * swide_t'(SEC_UNIT);
    s.sec  = SEC_W'(sec);
    s.ns   = NS_W'(rest >>> FRAC_W);
    s.frac = rest[FRAC_W-1:0];
    return s;
  endfunction

  function automatic string wide_str(input wide_t t);
    wide_t q = t >> FRAC_W;
    return $sformatf("%0d.%09d s + %0d/2^40 ns", q / NS_PER_SEC, q % NS_PER_SEC, t[FRAC_W-1:0]);
  endfunction

  // Stimulus queues and knobs
  logic [FREQ_W-1:0] word_queue[$];
  step_t step_queue[$];
  int word_offer_pct = 100;
  int step_offer_pct = 100;
  int word_burst_pct = 50;
  int step_burst_pct = 50;
  int req_hold = 0;
  bit random_words = 1'b0;
  bit random_steps = 1'b0;
  bit random_locks = 1'b0;
  bit random_config = 1'b0;
  int word_rate = 20;
  int step_rate = 3;
  int lock_rate = 4;
  swide_t inflight = 0;

  // Handshake and lock drivers, which follow rst_cmd so that a request can meet the
  // first cycle after reset
  always @(posedge clk) begin
    rst <= rst_cmd;
    if (rst_cmd) begin
      ctl.freq_valid <= 1'b0;
      ctl.step_valid <= 1'b0;
      lock.req <= 1'b0;
    end else begin
      if (ctl.freq_valid && ctl.freq_ready && !rst) begin
        if (word_queue.size() > 0 && $urandom_range(99) < word_burst_pct) begin
          ctl.freq <= word_queue.pop_front();
          words_offered++;
        end else begin
          ctl.freq_valid <= 1'b0;
        end
      end else if (!ctl.freq_valid && word_queue.size() > 0 && $urandom_range(
              99
          ) < word_offer_pct) begin
        ctl.freq_valid <= 1'b1;
        ctl.freq <= word_queue.pop_front();
        words_offered++;
      end

      if (ctl.step_valid && ctl.step_ready && !rst) begin
        if (step_queue.size() > 0 && $urandom_range(99) < step_burst_pct) begin
          ctl.step <= step_queue.pop_front();
        end else begin
          ctl.step_valid <= 1'b0;
        end
      end else if (!ctl.step_valid && step_queue.size() > 0 && $urandom_range(
              99
          ) < step_offer_pct) begin
        ctl.step_valid <= 1'b1;
        ctl.step <= step_queue.pop_front();
      end

      if (req_hold > 0) begin
        lock.req <= 1'b1;
        req_hold <= req_hold - 1;
      end else begin
        lock.req <= 1'b0;
      end
    end
  end

  // Model state
  int cur = -1;
  wide_t m_time;
  logic [FREQ_W-1:0] m_freq;
  logic [EPOCH_W-1:0] m_epoch;
  int last_accept;
  logic m_grant;
  wide_t m_snap_time;
  logic [FREQ_W-1:0] m_snap_freq;
  logic [CYCLE_W-1:0] m_snap_cycle;
  int predict_last;
  bit prev_req;
  bit word_fresh;
  wide_t saved_snap_time;
  logic [FREQ_W-1:0] saved_snap_freq;
  logic [CYCLE_W-1:0] saved_snap_cycle;

  typedef struct {
    int at;
    logic [FREQ_W-1:0] word;
  } word_event_t;
  typedef struct {
    int at;
    step_t step;
  } step_event_t;
  word_event_t word_events[$];
  step_event_t step_events[$];

  // Tick model: next event of each output as a model time, and its second's end
  bit prev_valid;
  bit prev_step;
  wide_t prev_time;
  wide_t last_time;
  wide_t next_pps;
  bit tick_on;
  wide_t next_tick;
  wide_t tick_end;
  wide_t tick_step;
  bit grid_on;
  wide_t next_grid;
  wide_t grid_end;
  wide_t grid_step;
  bit exp_tick;
  bit exp_grid;
  int pps_from;
  int pps_to;

  // Update-interval model
  bit upd_running;
  longint upd_next;
  logic [15:0] upd_acc;
  bit exp_upd;

  function automatic logic [NS_W-1:0] period_of(input logic [NS_W-1:0] p);
    if (p == 0) return 0;
    if (p < PERIOD_MIN) return NS_W'(PERIOD_MIN);
    return p;
  endfunction

  function automatic int rate_of(input logic [RATE_LOG2_W-1:0] r);
    return (r > RATE_MAX) ? RATE_MAX : int'(r);
  endfunction

  function automatic void model_reset();
    m_time = 0;
    m_freq = FREQ_NOM;
    m_epoch = 0;
    last_accept = -100;
    m_grant = 1'b0;
    predict_last = -100;
    prev_req = 1'b0;
    word_fresh = 1'b0;
    words_accepted -= word_events.size();
    steps_accepted -= step_events.size();
    word_events.delete();
    step_events.delete();
    prev_valid = 1'b0;
    last_time = 0;
    prev_step = 1'b0;
    next_pps = 0;
    tick_on = 1'b0;
    grid_on = 1'b0;
    exp_tick = 1'b0;
    exp_grid = 1'b0;
    pps_from = 0;
    pps_to = 0;
    upd_running = 1'b0;
    upd_acc = 0;
    exp_upd = 1'b0;
  endfunction

  // Start of a second at model time start
  function automatic void boundary(input wide_t start);
    logic [NS_W-1:0] period;
    int rate;
    period = period_of(csr.tick_cfg.tick_period);
    rate   = rate_of(csr.tick_cfg.regen_rate_log2);
    pps_events++;
    if (csr.tick_cfg.pps_width != 0) begin
      pps_from = cur + 1;
      pps_to   = cur + 1 + int'(csr.tick_cfg.pps_width);
    end else begin
      pps_to = cur + 1;
    end
    exp_tick  = period != 0;
    exp_grid  = 1'b1;
    next_pps  = start + SEC_UNIT;
    tick_step = wide_t'(period) * NS_UNIT;
    tick_on   = period != 0 && period < NS_PER_SEC;
    next_tick = start + tick_step;
    tick_end  = start + SEC_UNIT;
    grid_step = SEC_UNIT >> rate;
    grid_on   = rate != 0;
    next_grid = start + grid_step;
    grid_end  = start + SEC_UNIT;
  endfunction

  // Re-seed after a step shown at model time t
  function automatic void reseed(input wide_t t);
    wide_t lead_time;
    wide_t start;
    wide_t offset_in_second;
    wide_t k;
    logic [NS_W-1:0] period;
    int rate;
    period = period_of(csr.tick_cfg.tick_period);
    rate = rate_of(csr.tick_cfg.regen_rate_log2);
    lead_time = t + wide_t'(SKIP_LEAD_NS) * NS_UNIT;
    start = (lead_time / SEC_UNIT) * SEC_UNIT;
    offset_in_second = lead_time - start;
    if (start > t) begin
      skipped_boundaries++;
    end
    next_pps  = start + SEC_UNIT;
    tick_step = wide_t'(period) * NS_UNIT;
    tick_end  = start + SEC_UNIT;
    grid_step = SEC_UNIT >> rate;
    grid_end  = start + SEC_UNIT;
    tick_on   = 1'b0;
    if (period != 0) begin
      k = offset_in_second / tick_step + 1;
      next_tick = start + k * tick_step;
      tick_on = next_tick < tick_end;
    end
    k = offset_in_second / grid_step + 1;
    next_grid = start + k * grid_step;
    grid_on = next_grid < grid_end;
  endfunction

  // Events of bus cycle cur-1, shown in cycle cur+1
  function automatic void tick_model();
    wide_t now;
    exp_tick = 1'b0;
    exp_grid = 1'b0;
    if (!prev_valid) begin
      return;
    end

    // The events of the last second before the 2^48 s wrap lie at TIME_SPAN and above, so
    // across the wrap the time is compared one span up and the events are moved down after.
    now = prev_time;
    if (!prev_step && prev_time < last_time) begin
      now = prev_time + TIME_SPAN;
      seconds_wraps++;
    end
    last_time = prev_time;

    if (prev_step) begin
      reseed(prev_time);
    end else if (now >= next_pps) begin
      boundary(next_pps);
    end else begin
      if (tick_on && now >= next_tick) begin
        exp_tick = 1'b1;
        while (tick_on && now >= next_tick) begin
          next_tick = next_tick + tick_step;
          tick_on   = next_tick < tick_end;
        end
      end
      if (grid_on && now >= next_grid) begin
        exp_grid = 1'b1;
        while (grid_on && now >= next_grid) begin
          next_grid = next_grid + grid_step;
          grid_on   = next_grid < grid_end;
        end
      end
    end
    if (exp_tick) tick_events++;
    if (exp_grid) grid_events++;

    if (now >= TIME_SPAN) begin
      next_pps  = next_pps - TIME_SPAN;
      next_tick = next_tick - TIME_SPAN;
      tick_end  = tick_end - TIME_SPAN;
      next_grid = next_grid - TIME_SPAN;
      grid_end  = grid_end - TIME_SPAN;
    end
  endfunction

  // Update-interval tick of cycle cur, shown in cycle cur+1
  function automatic void upd_model();
    logic [16:0] sum;
    exp_upd = 1'b0;
    if (csr.tick_cfg.upd_interval == 0) begin
      upd_running = 1'b0;
      upd_acc = 0;
    end else if (!upd_running || longint'(cur) == upd_next) begin
      exp_upd = 1'b1;
      upd_events++;
      sum = 17'(upd_acc) + 17'(csr.tick_cfg.upd_interval_frac);
      upd_acc = sum[15:0];
      upd_next = longint'(cur) + longint'(csr.tick_cfg.upd_interval) + longint'(sum[16]);
      upd_running = 1'b1;
    end
  endfunction

  // Per-cycle model and checks
  always @(posedge clk) begin
    bit exp_ready;
    bit step_now;
    step_t step_shown;
    bit pps_exp;
    wide_t predicted;
    wide_t time_before;
    wide_t offset_in_second;
    logic [CYCLE_W-1:0] elapsed;
    cycle_total++;
    if (cycle_total > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired");
    end

    if (rst) begin
      check(!bus.valid && !lock.grant && !ctl.freq_ready && !ctl.step_ready,
            "bus, grant or ready active in reset");
      check(!ticks.pps && !ticks.tick && !ticks.grid && !ticks.upd_tick, "tick output in reset");
      cur = -1;
      model_reset();
    end else begin
      cur++;

      // Outputs due in this cycle
      pps_exp = cur >= pps_from && cur < pps_to;
      check(ticks.pps == pps_exp, $sformatf("pps %0b, expected %0b", ticks.pps, pps_exp));
      check(ticks.tick == exp_tick, $sformatf("tick %0b, expected %0b", ticks.tick, exp_tick));
      check(ticks.grid == exp_grid, $sformatf("grid %0b, expected %0b", ticks.grid, exp_grid));
      check(ticks.upd_tick == exp_upd, $sformatf(
            "upd_tick %0b, expected %0b", ticks.upd_tick, exp_upd));

      // Time bus
      step_now = 1'b0;
      if (cur < FIRST_VALID) begin
        check(!bus.valid, "bus valid before the pipeline is primed");
      end else begin
        time_before = m_time;
        if (cur > FIRST_VALID) begin
          m_time = wrap_time(m_time + wide_t'(m_freq));
        end
        if (word_fresh && m_time / SEC_UNIT != time_before / SEC_UNIT) begin
          word_on_rollover++;
          if ((time_before / SEC_UNIT) % (1 << 24) == (1 << 24) - 1) word_on_sec_carry++;
        end
        word_fresh = 1'b0;
        while (step_events.size() > 0 && step_events[0].at == cur) begin
          step_now = 1'b1;
          step_shown = step_events[0].step;
          offset_in_second = time_before % SEC_UNIT + wide_t'(m_freq) + wide_t'(step_shown.ns) * NS_UNIT
              + wide_t'(step_shown.frac);
          if (offset_in_second >= 2 * SEC_UNIT) ns_double_wrap++;
          if (wrap_time(m_time + step_to_wide(step_shown)) % SEC_UNIT == 0) step_on_boundary++;
          m_time   = wrap_time(m_time + step_to_wide(step_shown));
          inflight = inflight - step_value(step_shown);
          m_epoch  = m_epoch + 1'b1;
          steps_applied++;
          void'(step_events.pop_front());
        end
        while (word_events.size() > 0 && word_events[0].at == cur) begin
          m_freq = word_events[0].word;
          word_fresh = 1'b1;
          words_applied++;
          void'(word_events.pop_front());
        end
        check(bus.valid, "bus not valid");
        check(bus.now.ns < NS_PER_SEC, "bus ns out of range");
        check(time_to_wide(bus.now) == m_time, $sformatf(
              "bus time %s, expected %s", wide_str(time_to_wide(bus.now)), wide_str(m_time)));
        check(bus.freq == m_freq, $sformatf("bus freq %h, expected %h", bus.freq, m_freq));
        check(bus.cycle == CYCLE_W'(cur - FIRST_VALID), "bus cycle count");
        check(bus.epoch == m_epoch, $sformatf("epoch %0d, expected %0d", bus.epoch, m_epoch));
        check(bus.step_valid == step_now, $sformatf(
              "step_valid %0b, expected %0b", bus.step_valid, step_now));
        if (step_now) begin
          check(bus.step == step_shown, "bus step amount");
        end
      end

      if (cur == 0) begin
        if (ctl.freq_valid) first_cycle_words++;
        if (ctl.step_valid) first_cycle_steps++;
        if (lock.req) first_cycle_locks++;
      end

      // Handshakes
      exp_ready = !lock.req && !m_grant;
      check(ctl.freq_ready == exp_ready && ctl.step_ready == exp_ready, $sformatf(
            "ready %0b/%0b, expected %0b", ctl.freq_ready, ctl.step_ready, exp_ready));
      if (ctl.freq_valid && ctl.freq_ready) begin
        word_events.push_back('{at: cur + WORD_LATENCY, word: ctl.freq});
        words_accepted++;
        last_accept = cur;
      end
      if (ctl.step_valid && ctl.step_ready) begin
        step_events.push_back('{at: cur + BUS_LATENCY, step: ctl.step});
        steps_accepted++;
        last_accept = cur;
      end

      // Launch lock
      check(lock.grant == m_grant, $sformatf("grant %0b, expected %0b", lock.grant, m_grant));
      if (m_grant) begin
        check(time_to_wide(lock.snap_time
              ) == m_snap_time && lock.snap_freq == m_snap_freq && lock.snap_cycle == m_snap_cycle,
              "snapshot");
      end
      if (lock.req && !prev_req && cur - last_accept < BUS_LATENCY + 4) begin
        lock_gap_seen[cur-last_accept]++;
      end
      prev_req = lock.req;
      if (lock.req && !m_grant) begin
        if (cur >= FIRST_VALID && cur >= last_accept + BUS_LATENCY) begin
          m_snap_time = m_time;
          m_snap_freq = m_freq;
          m_snap_cycle = CYCLE_W'(cur - FIRST_VALID);
          m_grant = 1'b1;
          grants++;
        end
      end else if (!lock.req) begin
        m_grant = 1'b0;
      end

      // The snapshot predicts the bus offset_in_second the lock and up to six cycles after req falls
      if (lock.grant) begin
        saved_snap_time = time_to_wide(lock.snap_time);
        saved_snap_freq = lock.snap_freq;
        saved_snap_cycle = lock.snap_cycle;
        predict_last = lock.req ? cur + BUS_LATENCY * 1000 : cur + PREDICT_AFTER;
      end
      if (cur <= predict_last) begin
        elapsed   = bus.cycle - saved_snap_cycle;
        predicted = wrap_time(saved_snap_time + wide_t'(elapsed) * wide_t'(saved_snap_freq));
        check(time_to_wide(bus.now) == predicted, $sformatf(
              "lock prediction %s, bus %s", wide_str(predicted), wide_str(time_to_wide(bus.now))));
        predictions++;
      end

      // Ticks
      tick_model();
      prev_valid = bus.valid;
      prev_step  = bus.step_valid;
      prev_time  = m_time;
      upd_model();
    end
  end

  // Stimulus helpers, all run on the falling edge
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic logic [FREQ_W-1:0] random_word();
    int pick = $urandom_range(99);
    longint offset;
    if (pick < 70) begin
      offset = longint'($urandom_range(2 * PPM200)) - longint'(PPM200);
    end else if (pick < 90) begin
      offset = (longint'($urandom_range(2 * PPM200)) - longint'(PPM200)) * 64;
    end else if (pick < 95) begin
      return FREQ_W'({$urandom(), $urandom()});
    end else begin
      offset = 0;
    end
    return FREQ_W'(longint'(FREQ_NOM) + offset);
  endfunction

  // Projected time once everything queued or in flight has been applied
  function automatic swide_t projected();
    swide_t t = swide_t'(m_time) + inflight;
    return t;
  endfunction

  // Queue a step and keep the projected time offset_in_second 1 s to 2^46 s
  function automatic void push_step(input swide_t value);
    swide_t target;
    swide_t limit = swide_t'(SEC_UNIT) << (SEC_W - 2);
    target = projected() + value;
    if (target < swide_t'(SEC_UNIT) || target > limit) begin
      value  = -value;
      target = projected() + value;
      if (target < swide_t'(SEC_UNIT) || target > limit) begin
        value = swide_t'(SEC_UNIT) * 1000 - projected();
      end
    end
    step_queue.push_back(normalize(value));
    inflight = inflight + value;
  endfunction

  // Step that lands the time at target, allowing for cycles not yet run
  function automatic void push_step_to(input swide_t target, input int lead_cycles);
    swide_t drift = swide_t'(lead_cycles) * swide_t'(m_freq);
    push_step(target - projected() - drift);
  endfunction

  // A target just time_before a second boundary, a grid point or a tick
  function automatic swide_t event_target(input int span_ns);
    swide_t second = swide_t'(1 + $urandom_range(100_000)) * swide_t'(SEC_UNIT);
    swide_t within_second;
    int pick = $urandom_range(3);
    logic [NS_W-1:0] period = period_of(csr.tick_cfg.tick_period);
    int rate = rate_of(csr.tick_cfg.regen_rate_log2);
    if (pick == 0 || period == 0) begin
      within_second = swide_t'(SEC_UNIT);
    end else if (pick == 1) begin
      within_second = swide_t'(SEC_UNIT >> rate) * swide_t'($urandom_range((1 << rate) - 1) + 1);
    end else begin
      within_second = swide_t'(period) * swide_t'(NS_UNIT) * swide_t'($urandom_range(20) + 1);
      if (within_second > swide_t'(SEC_UNIT)) within_second = swide_t'(period) * swide_t'(NS_UNIT);
      if (within_second > swide_t'(SEC_UNIT)) within_second = swide_t'(SEC_UNIT);
    end
    return second + within_second - swide_t'($urandom_range(
        span_ns
    )) * swide_t'(NS_UNIT) + swide_t'($urandom_range(
        255
    )) * swide_t'(NS_UNIT) - swide_t'(128) * swide_t'(NS_UNIT);
  endfunction

  function automatic void random_step();
    int pick = $urandom_range(99);
    swide_t value;
    if (pick < 8) begin
      value = swide_t'(1_900_000_000) * swide_t'(SEC_UNIT);
    end else if (pick < 16) begin
      value = -swide_t'(SEC_UNIT);
    end else if (pick < 24) begin
      value = -swide_t'(37) * swide_t'(SEC_UNIT);
    end else if (pick < 40) begin
      value = (swide_t'($urandom_range(6)) - 3) * swide_t'(SEC_UNIT) +
          swide_t'($urandom_range(NS_PER_SEC - 1)) * swide_t'(NS_UNIT) +
          swide_t'({$urandom(), $urandom()} & 64'hFF_FFFF_FFFF);
    end else if (pick < 50) begin
      value = swide_t'($urandom_range(2000)) * swide_t'(NS_UNIT) -
          swide_t'(1000) * swide_t'(NS_UNIT) + swide_t'($urandom());
    end else if (pick < 55) begin
      value = 0;
    end else if (pick < 60) begin
      value = swide_t'({$urandom(), $urandom()} & 64'h3FFF_FFFF_FFFF) * swide_t'(SEC_UNIT)
          - (swide_t'(SEC_UNIT) << (SEC_W - 3));
    end else begin
      push_step_to(event_target(3000), 4);
      return;
    end
    push_step(value);
  endfunction

  function automatic void random_tick_config();
    int pick = $urandom_range(9);
    logic [NS_W-1:0] periods[10] = '{
        0,
        1,
        8,
        9,
        15,
        1000,
        3333,
        600_000_000,
        999_999_999,
        1_000_000_000
    };
    csr.tick_cfg.tick_period = periods[pick];
    if ($urandom_range(3) == 0) begin
      csr.tick_cfg.tick_period = NS_W'($urandom_range(5000) + 8);
    end
    csr.tick_cfg.regen_rate_log2 = RATE_LOG2_W'($urandom_range(31));
    if ($urandom_range(1) == 0) begin
      csr.tick_cfg.regen_rate_log2 = RATE_LOG2_W'(14 + $urandom_range(2));
    end
    csr.tick_cfg.pps_width = 24'($urandom_range(20));
  endfunction

  function automatic void random_upd_config();
    csr.tick_cfg.upd_interval = 30'($urandom_range(300));
    if ($urandom_range(7) == 0) begin
      csr.tick_cfg.upd_interval = 30'($urandom_range(3));
    end
    csr.tick_cfg.upd_interval_frac = 16'($urandom());
  endfunction

  // Background traffic
  always @(negedge clk) begin
    if (!rst_cmd) begin
      if (random_words && word_queue.size() < 3 && $urandom_range(999) < word_rate) begin
        word_queue.push_back(random_word());
      end
      if (random_steps && step_queue.size() < 3 && $urandom_range(999) < step_rate) begin
        random_step();
      end
      if (random_locks && req_hold == 0 && !lock.req && $urandom_range(999) < lock_rate) begin
        req_hold = ($urandom_range(3) == 0) ? $urandom_range(1, 4) : $urandom_range(1, 80);
      end
      if (random_config && $urandom_range(19_999) == 0) begin
        random_tick_config();
      end
      if (random_config && $urandom_range(19_999) == 0) begin
        random_upd_config();
      end
    end
  end

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_cmd = 1'b1;
    word_queue.delete();
    step_queue.delete();
    req_hold = 0;
    wait_cycles(cycles);
    inflight = 0;
    rst_cmd  = 1'b0;
  endtask

  task automatic default_config();
    csr.tick_cfg.pps_width = 24'd4;
    csr.tick_cfg.tick_period = 30'd1000;
    csr.tick_cfg.regen_rate_log2 = 5'd16;
    csr.tick_cfg.upd_interval = 30'd97;
    csr.tick_cfg.upd_interval_frac = 16'h4000;
  endtask

  task automatic wait_idle();
    while (word_queue.size() > 0 || step_queue.size() > 0 || ctl.freq_valid || ctl.step_valid
           || lock.req || lock.grant || req_hold > 0) begin
      @(negedge clk);
    end
    wait_cycles(BUS_LATENCY + 2);
  endtask

  // Tests
  task automatic test_basic();
    wait_cycles(3000);
    word_queue.push_back(FREQ_W'(FREQ_NOM + 1000));
    word_queue.push_back(FREQ_W'(FREQ_NOM - 366_503_876));
    wait_cycles(50);
    push_step(swide_t'(123_456) * swide_t'(NS_UNIT));
    wait_cycles(200);
    push_step_to(swide_t'(3) * swide_t'(SEC_UNIT) - swide_t'(3000) * swide_t'(NS_UNIT), IDLE_LEAD);
    wait_cycles(4000);
    push_step_to(swide_t'(5) * swide_t'(SEC_UNIT) - swide_t'(16_000) * swide_t'(NS_UNIT),
                 IDLE_LEAD);
    wait_cycles(12_000);
  endtask

  task automatic test_random(input int cycles);
    random_words   = 1'b1;
    random_steps   = 1'b1;
    random_locks   = 1'b1;
    random_config  = 1'b1;
    word_offer_pct = 40;
    step_offer_pct = 40;
    random_tick_config();
    random_upd_config();
    for (int i = 0; i < cycles / 1000; i++) begin
      word_burst_pct = $urandom_range(100);
      step_burst_pct = $urandom_range(100);
      word_rate = $urandom_range(300);
      step_rate = ($urandom_range(1) == 0) ? $urandom_range(2) : $urandom_range(20);
      lock_rate = $urandom_range(30);
      wait_cycles(1000);
    end
    random_words  = 1'b0;
    random_steps  = 1'b0;
    random_locks  = 1'b0;
    random_config = 1'b0;
    wait_idle();
  endtask

  // Words landing on nanosecond rollovers and seconds carries, including the carry
  // between the two seconds segments
  task automatic test_rollover();
    swide_t seconds[6] = '{
        swide_t'(1),
        swide_t'(1) << 24,
        swide_t'(3) << 24,
        swide_t'(1) << 32,
        swide_t'(1_900_000_000),
        swide_t'(1) << 45
    };
    word_offer_pct = 100;
    word_burst_pct = 100;
    for (int i = 0; i < 6; i++) begin
      for (int offset = 0; offset < 12; offset++) begin
        push_step_to(seconds[i] * swide_t'(SEC_UNIT) - swide_t'(30 + offset) * swide_t'(NS_UNIT),
                     IDLE_LEAD);
        wait_cycles(BUS_LATENCY + 2);
        for (int w = 0; w < 24; w++) begin
          word_queue.push_back(random_word());
        end
        wait_idle();
      end
    end
  endtask

  // Steps whose nanosecond sum needs the 2 x 10^9 wrap
  task automatic test_ns_wrap();
    step_offer_pct = 100;
    step_burst_pct = 100;
    for (int i = 0; i < 60; i++) begin
      push_step_to(swide_t'(10 + i) * swide_t'(SEC_UNIT) - swide_t'($urandom_range(1, 1 << 21
                   )) * swide_t'(1 << 20), IDLE_LEAD);
      step_queue.push_back(
          '{sec: SEC_W'(i % 3) - SEC_W'(1), ns: NS_W'(NS_PER_SEC - 1 - i % 4),
          frac: FRAC_W'({$urandom(), $urandom()}) | ((i % 2) ? {FRAC_W{1'b1}} : '0)});
      inflight = inflight + step_value(step_queue[$]);
      if (i % 4 == 0) begin
        step_queue.push_back('{sec: 0, ns: NS_W'(NS_PER_SEC - 1), frac: '1});
        inflight = inflight + step_value(step_queue[$]);
      end
      wait_idle();
    end
  endtask

  // A word or step accepted 0 to D+2 cycles time_before a lock request
  task automatic test_lock();
    word_offer_pct = 100;
    step_offer_pct = 100;
    for (int round = 0; round < 3; round++) begin
      for (int gap = 0; gap <= BUS_LATENCY + 2; gap++) begin
        for (int kind = 0; kind < 3; kind++) begin
          wait_idle();
          if (kind != 1) word_queue.push_back(random_word());
          if (kind != 0) random_step();
          wait_cycles(gap);
          req_hold = $urandom_range(2, 40);
          if (round == 2) begin
            word_queue.push_back(random_word());
            random_step();
          end
        end
      end
    end
    wait_idle();
  endtask

  // Large and backward steps, then the PPS, tick and grid event times
  task automatic test_row7();
    swide_t big = swide_t'(1_900_000_000) * swide_t'(SEC_UNIT);
    csr.tick_cfg.pps_width = 24'd3;
    csr.tick_cfg.tick_period = 30'd1000;
    csr.tick_cfg.regen_rate_log2 = 5'd16;
    csr.tick_cfg.upd_interval = 30'd1000;
    csr.tick_cfg.upd_interval_frac = 16'h1234;
    wait_cycles(2000);
    push_step(big);
    wait_cycles(3000);
    push_step_to(big + swide_t'(SEC_UNIT) - swide_t'(3000) * swide_t'(NS_UNIT), IDLE_LEAD);
    wait_cycles(4000);
    push_step_to(big + swide_t'(2) * swide_t'(SEC_UNIT) - swide_t'(2000) * swide_t'(NS_UNIT),
                 IDLE_LEAD);
    wait_cycles(200);
    push_step(-swide_t'(SEC_UNIT));
    wait_cycles(4000);
    push_step_to(big + swide_t'(3) * swide_t'(SEC_UNIT) - swide_t'(1500) * swide_t'(NS_UNIT),
                 IDLE_LEAD);
    wait_cycles(100);
    push_step(-swide_t'(37) * swide_t'(SEC_UNIT));
    wait_cycles(4000);
    // Inside the skip lead, exactly on a boundary, and on a grid point
    // The skipped boundary passes after the re-seed, then during it
    push_step_to(swide_t'(40) * swide_t'(SEC_UNIT) - swide_t'(100) * swide_t'(NS_UNIT), IDLE_LEAD);
    wait_cycles(10_000);
    push_step_to(swide_t'(43) * swide_t'(SEC_UNIT) - swide_t'(20) * swide_t'(NS_UNIT), IDLE_LEAD);
    wait_cycles(10_000);
    push_step_to(swide_t'(41) * swide_t'(SEC_UNIT), IDLE_LEAD);
    wait_cycles(1000);
    push_step_to(swide_t'(41) * swide_t'(SEC_UNIT) + swide_t'(SEC_UNIT >> 16) * 3, IDLE_LEAD);
    wait_cycles(1000);
    push_step_to(
        swide_t'(41) * swide_t'(SEC_UNIT) + swide_t'(SEC_UNIT >> 16) * 5
                 - swide_t'(2000) * swide_t'(NS_UNIT),
        IDLE_LEAD);
    wait_cycles(4000);
    // The skipped boundary passing on the cycle the re-seed loads
    csr.tick_cfg.tick_period = 30'd100;
    for (int ns_before = 40; ns_before < 70; ns_before++) begin
      push_step_to(
          swide_t'(44 + ns_before) * swide_t'(SEC_UNIT) - swide_t'(ns_before) * swide_t'(NS_UNIT),
          IDLE_LEAD);
      wait_cycles(300);
    end
    csr.tick_cfg.tick_period = 30'd600_000_000;
    push_step_to(
        swide_t'(120) * swide_t'(SEC_UNIT) + swide_t'(600_000_000 - 1000) * swide_t'(NS_UNIT),
        IDLE_LEAD);
    wait_cycles(3000);

    // Short tick period and slower grids
    csr.tick_cfg.tick_period = 30'd8;
    csr.tick_cfg.regen_rate_log2 = 5'd3;
    push_step_to(swide_t'(50) * swide_t'(SEC_UNIT) - swide_t'(1500) * swide_t'(NS_UNIT), IDLE_LEAD);
    wait_cycles(2000);
    csr.tick_cfg.tick_period = 30'd999_999_999;
    csr.tick_cfg.regen_rate_log2 = 5'd31;
    push_step_to(swide_t'(51) * swide_t'(SEC_UNIT) - swide_t'(1500) * swide_t'(NS_UNIT), IDLE_LEAD);
    wait_cycles(2000);
    push_step_to(swide_t'(52) * swide_t'(SEC_UNIT) - swide_t'(7) * swide_t'(NS_UNIT), IDLE_LEAD);
    wait_cycles(2000);
    push_step(-swide_t'(SEC_UNIT));
    wait_cycles(2000);
    csr.tick_cfg.pps_width   = 24'd0;
    csr.tick_cfg.tick_period = 30'd0;
    push_step_to(swide_t'(60) * swide_t'(SEC_UNIT) - swide_t'(1500) * swide_t'(NS_UNIT), IDLE_LEAD);
    wait_cycles(2000);
    wait_idle();
  endtask

  // Steps aimed just ahead of second boundaries, grid points and ticks, under random
  // words and locks and changing tick configuration
  task automatic test_events(input int cycles);
    int spent = 0;
    random_words = 1'b1;
    random_locks = 1'b1;
    word_rate = 5;
    lock_rate = 2;
    word_offer_pct = 50;
    while (spent < cycles) begin
      int gap = $urandom_range(1500, 5000);
      if ($urandom_range(2) == 0) begin
        random_tick_config();
        if ($urandom_range(1) == 0) csr.tick_cfg.regen_rate_log2 = 5'd16;
      end
      if ($urandom_range(4) == 0) random_step();
      push_step_to(event_target(2500), 4);
      wait_cycles(gap);
      spent += gap;
    end
    random_words = 1'b0;
    random_locks = 1'b0;
    wait_idle();
  endtask

  // Steps landing just ahead of a second boundary, with the tick configuration changed
  // in a later cycle, before or after the boundary passes. Each run lasts until after the
  // first grid point of the next second at the faster rate.
  task automatic test_reseed_config();
    int before_ns[14] = '{0, 1, 4, 30, 60, 100, 131, 200, 240, 255, 256, 260, 300, 700};
    int change_at[9] = '{1, 2, 5, 20, 33, 34, 40, 70, 200};
    logic [FREQ_W-1:0] words[2] = '{FREQ_NOM, '1};
    logic [SEC_W-1:0] step_sec;
    int second = 200;
    int crossed_at;
    int run_cycles;
    word_offer_pct = 100;
    step_offer_pct = 100;
    foreach (words[w]) begin
      word_queue.push_back(words[w]);
      wait_idle();
      foreach (before_ns[d]) begin
        foreach (change_at[c]) begin
          csr.tick_cfg.pps_width = 24'd3;
          csr.tick_cfg.tick_period = 30'd700;
          csr.tick_cfg.regen_rate_log2 = 5'd16;
          push_step_to(
              swide_t'(second) * swide_t'(SEC_UNIT) - swide_t'(before_ns[d]) * swide_t'(NS_UNIT),
              IDLE_LEAD);
          second += 2;
          @(negedge clk);
          while (!bus.step_valid) @(negedge clk);
          step_sec   = bus.now.sec;
          run_cycles = int'((wide_t'(before_ns[d] + 16_000) * NS_UNIT) / wide_t'(words[w]));

          // Count the cycles to the next boundary while changing the configuration
          crossed_at = 0;
          for (int j = 1; j <= run_cycles; j++) begin
            @(negedge clk);
            if (crossed_at == 0 && bus.now.sec != step_sec) crossed_at = j;
            if (j == change_at[c]) begin
              csr.tick_cfg.pps_width = 24'd6;
              csr.tick_cfg.tick_period = 30'd300;
              csr.tick_cfg.regen_rate_log2 = 5'd15;
            end
          end
          if (crossed_at > 0 && crossed_at < RESEED_CYCLES) begin
            boundary_in_reseed++;
            if (change_at[c] < crossed_at) change_in_reseed++;
          end
          wait_idle();
        end
      end
    end
  endtask

  // Watches a step to target and the seconds wrap that follows it. The wrap must take the
  // time from the last second to exactly the advance less 2^48 s, and the PPS of second 0
  // must start two cycles after the first bus cycle of that second.
  task automatic watch_wrap(input wide_t target, input int cycles);
    time_t last_now;
    logic [FREQ_W-1:0] last_freq;
    bit stepped = 1'b0;
    bit last_pps = 1'b0;
    int wrap_at = -1;
    int pps_at = -1;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (bus.step_valid) begin
        check(time_to_wide(bus.now) == target, $sformatf(
              "step landed at %s, expected %s", wide_str(time_to_wide(bus.now)), wide_str(target)));
        stepped = 1'b1;
      end else if (stepped && wrap_at < 0 && bus.now.sec != last_now.sec) begin
        check(last_now.sec == '1 && bus.now.sec == '0, "seconds leave the last second for 0");
        check(time_to_wide(bus.now) == time_to_wide(last_now) + wide_t'(last_freq) - TIME_SPAN,
              "time wraps by exactly 2^48 s");
        wrap_at = n;
      end
      if (stepped && ticks.pps && !last_pps && pps_at < 0) pps_at = n;
      last_pps  = ticks.pps;
      last_now  = bus.now;
      last_freq = bus.freq;
    end
    check(wrap_at > 0, "no seconds wrap");
    check(pps_at == wrap_at + OUT_LATENCY, $sformatf(
          "PPS %0d cycles after the wrap, expected %0d", pps_at - wrap_at, OUT_LATENCY));
    wraps_watched++;
  endtask

  // A step past the range of push_step, queued as it is
  function automatic void queue_step(input swide_t value);
    step_queue.push_back(normalize(value));
    inflight = inflight + value;
  endfunction

  // Forward steps of up to 2^47 - 1 s to 2^48 - 1 s + 999,997,000 ns, then a backward step
  // in the first second after reset to 2,000 ns below 2^48 s. Each is followed by the
  // seconds wrap to 0.
  task automatic test_seconds_wrap();
    swide_t step_max = swide_t'(SEC_UNIT) * ((swide_t'(1) <<< (SEC_W - 1)) - 1);
    swide_t target;
    step_offer_pct = 100;
    step_burst_pct = 100;

    wait_cycles(2000);
    target = swide_t'(TIME_SPAN) - swide_t'(3000) * swide_t'(NS_UNIT);
    while (target - projected() > step_max) begin
      queue_step(step_max);
      wait_idle();
    end
    queue_step(target - projected() - swide_t'(IDLE_LEAD) * swide_t'(m_freq));
    watch_wrap(wide_t'(target), 4000);

    do_reset(4);
    wait_cycles(100);
    target = swide_t'(TIME_SPAN) - swide_t'(2000) * swide_t'(NS_UNIT);
    queue_step(target - swide_t'(TIME_SPAN) - projected() - swide_t'(IDLE_LEAD) * swide_t'(m_freq));
    watch_wrap(wide_t'(target), 4000);
  endtask

  // Resets in mid-traffic, each followed by requests in the first cycle after reset
  task automatic test_reset();
    random_words = 1'b1;
    random_steps = 1'b1;
    random_locks = 1'b1;
    random_config = 1'b1;
    word_offer_pct = 100;
    step_offer_pct = 100;
    word_rate = 200;
    step_rate = 20;
    lock_rate = 20;
    random_upd_config();
    for (int i = 0; i < 12; i++) begin
      wait_cycles($urandom_range(100, 3000));
      random_words = 1'b0;
      random_steps = 1'b0;
      random_locks = 1'b0;
      do_reset($urandom_range(1, 5));
      // Queued with the release, so the drivers present them in the first cycle
      word_queue.push_back(random_word());
      random_step();
      if (i % 2 == 0) req_hold = $urandom_range(1, 20);
      random_words = 1'b1;
      random_steps = 1'b1;
      random_locks = 1'b1;
    end
    random_words  = 1'b0;
    random_steps  = 1'b0;
    random_locks  = 1'b0;
    random_config = 1'b0;
    wait_idle();
  endtask

  initial begin
    string name;
    int cycles;
    if (!$value$plusargs("test=%s", name)) name = "basic";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40_000;
    csr.tick_cfg = '0;
    default_config();
    ctl.freq = FREQ_NOM;
    ctl.step = '0;
    do_reset(4);
    wait_cycles(10);

    case (name)
      "basic": test_basic();
      "random": test_random(cycles);
      "rollover": test_rollover();
      "ns_wrap": test_ns_wrap();
      "lock": test_lock();
      "row7": test_row7();
      "events": test_events(cycles);
      "reset": test_reset();
      "reseed_config": test_reseed_config();
      "seconds_wrap": test_seconds_wrap();
      default: fail($sformatf("unknown test %s", name));
    endcase

    wait_cycles(20);

    // Each directed test must have reached the case it was written for
    case (name)
      "rollover":
      check(word_on_rollover > 0 && word_on_sec_carry > 0, "rollover cases not reached");
      "ns_wrap": check(ns_double_wrap > 0, "no step needed the 2e9 wrap");
      "lock": begin
        for (int gap = 1; gap <= BUS_LATENCY + 2; gap++) begin
          check(lock_gap_seen[gap] > 0, $sformatf("no lock request %0d cycles after an accept", gap
                ));
        end
      end
      "row7":
      check(pps_events >= 5 && grid_events >= 5 && step_on_boundary > 0 && skipped_boundaries > 0,
            "row 7 events not reached");
      "events": check(pps_events > 0 && tick_events > 0 && grid_events > 0, "no events reached");
      "reseed_config":
      check(change_in_reseed > 0 && grid_events > pps_events,
            "no change before a boundary inside a re-seed, or no grid point checked");
      "seconds_wrap": check(wraps_watched == 2 && seconds_wraps == 2, "seconds wraps not reached");
      "reset":
      check(first_cycle_words > 0 && first_cycle_steps > 0 && first_cycle_locks > 0,
            "no request in the first cycle after reset");
      default: ;
    endcase

    $display("cycles %0d, checks %0d, words %0d/%0d, steps %0d/%0d, grants %0d, predictions %0d",
             cycle_total, checks, words_applied, words_accepted, steps_applied, steps_accepted,
             grants, predictions);
    $display("events: pps %0d, tick %0d, grid %0d, upd %0d, skipped boundaries %0d", pps_events,
             tick_events, grid_events, upd_events, skipped_boundaries);
    $display("words on a rollover %0d (seconds carry %0d), steps with the 2e9 wrap %0d",
             word_on_rollover, word_on_sec_carry, ns_double_wrap);
    $display("steps landing on a second %0d", step_on_boundary);
    $display("boundaries inside a re-seed %0d, with a configuration change before them %0d",
             boundary_in_reseed, change_in_reseed);
    $write("lock requests by cycles since the last accept:");
    foreach (lock_gap_seen[i]) $write(" %0d", lock_gap_seen[i]);
    $display("");
    if (words_applied != words_accepted || steps_applied != steps_accepted) begin
      fail("a word or step was accepted but never applied");
    end
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
