// Unit testbench of dnd_regenerator with a behavioural time counter and link models
module tb_regenerator;
  import dnd_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam longint NS_SEC = 64'd1_000_000_000;
  localparam longint FRAC_ONE = 64'd1 << FRAC_W;
  localparam int BUS_DELAY = 3;
  localparam int OFFER_DELAY = 7;

  typedef enum int {
    LINK_COMMIT,
    LINK_REFUSE,
    LINK_SILENT
  } link_action_e;

  typedef struct {
    longint sec;
    longint ns;
    longint frac;
  } model_time_t;

  logic clk;
  logic rst;

  dnd_time_bus_if bus ();
  dnd_tick_if ticks ();
  dnd_lock_if lock ();
  dnd_csr_if csr ();

  logic [NUM_PORTS-1:0] tx_valid;
  logic [NUM_PORTS-1:0][CHAN_W-1:0] tx_channel;
  logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] tx_payload;
  logic [NUM_PORTS-1:0][CYCLE_W-1:0] tx_launch;
  logic [NUM_PORTS-1:0] tx_commit;
  logic [NUM_PORTS-1:0] tx_refuse;

  dnd_regenerator u_dut (
      .clk       (clk),
      .rst       (rst),
      .bus       (bus.user),
      .ticks     (ticks.user),
      .lock      (lock.regen),
      .csr       (csr.regen),
      .tx_valid  (tx_valid),
      .tx_channel(tx_channel),
      .tx_payload(tx_payload),
      .tx_launch (tx_launch),
      .tx_commit (tx_commit),
      .tx_refuse (tx_refuse)
  );

  int checks;
  int errors;
  int cycle_count;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle_count);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s (cycle %0d)", what, cycle_count);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Behavioural time counter with the launch lock
  // ---------------------------------------------------------------------------------------
  model_time_t now;
  longint unsigned freq;
  logic [CYCLE_W-1:0] cycle16;
  int since_freq_change;
  int grant_wait;
  int snap_age_max;
  int stale_pct;
  int stale_age_min;
  int stale_age_max;
  bit granted;
  bit freq_wander;
  bit freq_wide;
  model_time_t history[1 << CYCLE_W];
  longint unsigned freq_history[1 << CYCLE_W];
  int jump_request;
  int jump_seconds;
  bit edge_mode;

  function automatic model_time_t advance(input model_time_t t, input longint unsigned f);
    model_time_t r;
    r = t;
    r.frac = r.frac + longint'(f);
    r.ns = r.ns + (r.frac >> FRAC_W);
    r.frac = r.frac & (FRAC_ONE - 1);
    if (r.ns >= NS_SEC) begin
      r.ns  = r.ns - NS_SEC;
      r.sec = r.sec + 1;
    end
    return r;
  endfunction

  task automatic publish();
    bus.valid <= 1'b1;
    bus.cycle <= cycle16;
    bus.now.sec <= SEC_W'(now.sec);
    bus.now.ns <= NS_W'(now.ns);
    bus.now.frac <= FRAC_W'(now.frac);
    bus.freq <= FREQ_W'(freq);
    history[cycle16] = now;
    freq_history[cycle16] = freq;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      now = '{sec: 64'd1_700_000_000, ns: 64'd999_990_000, frac: 64'd12345};
      freq = FREQ_NOM;
      cycle16 = '0;
      since_freq_change = 0;
      grant_wait = 0;
      granted = 0;
      lock.grant <= 1'b0;
      bus.valid <= 1'b0;
      bus.epoch <= '0;
      bus.step_valid <= 1'b0;
      bus.step <= '0;
      publish();
    end else begin
      // Frequency words and steps only while no lock is requested or held
      if (!lock.req && !granted) begin
        if (freq_wide && $urandom_range(0, 15) == 0) begin
          freq = {$urandom(), $urandom()} & ((64'd1 << FREQ_W) - 1);
          since_freq_change = 0;
        end else if (freq_wander && $urandom_range(0, 15) == 0) begin
          freq = FREQ_NOM + longint'($urandom_range(0, 2 * CLAMP_MAX)) - longint'(CLAMP_MAX);
          since_freq_change = 0;
        end
        if (jump_request != 0) begin
          now.ns = NS_SEC - jump_request;
          jump_request = 0;
          since_freq_change = 0;
        end
        if (jump_seconds != 0) begin
          now.sec = now.sec + jump_seconds;
          jump_seconds = 0;
          since_freq_change = 0;
        end
      end
      now = advance(now, freq);
      cycle16++;
      since_freq_change++;
      publish();

      // Grant a bus delay after the last change, as the counter does, so within its D cycles
      // of the request. The snapshot is of a recent cycle, or with stale_pct of a cycle
      // stale_age_min to stale_age_max cycles back, and never of one before the last change.
      if (granted && !lock.req) begin
        granted = 0;
        lock.grant <= 1'b0;
      end else if (!granted && lock.req) begin
        if (grant_wait > 0) grant_wait--;
        else if (since_freq_change > BUS_DELAY) begin
          int age;
          int age_limit;
          logic [CYCLE_W-1:0] snap;
          age_limit = since_freq_change - BUS_DELAY - 1;
          if (stale_pct > 0 && $urandom_range(0, 99) < stale_pct && age_limit >= stale_age_min)
            age = $urandom_range(stale_age_min, stale_age_max < age_limit ? stale_age_max : age_limit);
          else age = $urandom_range(0, snap_age_max < age_limit ? snap_age_max : age_limit);
          snap = cycle16 - CYCLE_W'(age);
          // Carry edges: place the snapshot so that T(L) lands within a unit of a fraction
          // and a nanosecond rollover
          if (edge_mode) begin
            longint unsigned product;
            product = longint'(lead_clamp(csr.regen_cfg.lead)) * freq;
            age = 0;
            snap = cycle16;
            now.frac = (FRAC_ONE - (product & (FRAC_ONE - 1)) + longint'($urandom_range(0, 2)) -
                        1) & (FRAC_ONE - 1);
            now.ns = NS_SEC - 1 - longint'(product >> FRAC_W) + longint'($urandom_range(0, 2)) - 1;
            publish();
          end
          granted = 1;
          lock.grant <= 1'b1;
          lock.snap_cycle <= snap;
          lock.snap_time.sec <= SEC_W'(history[snap].sec);
          lock.snap_time.ns <= NS_W'(history[snap].ns);
          lock.snap_time.frac <= FRAC_W'(history[snap].frac);
          lock.snap_freq <= FREQ_W'(freq_history[snap]);
          grant_wait = $urandom_range(0, 3);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Link models and scoreboard
  // ---------------------------------------------------------------------------------------
  int link_commit_pct;
  int link_refuse_pct;
  bit link_noise;
  link_action_e action[NUM_PORTS];
  int answer_at[NUM_PORTS];
  bit open_offer[NUM_PORTS];
  bit expect_commit_pulse[NUM_PORTS];
  bit expect_refuse_pulse[NUM_PORTS];
  logic [CYCLE_W-1:0] offer_launch[NUM_PORTS];

  // Answers outside the open offer, {commit, refuse} for one cycle with tx_valid low
  typedef enum int {
    LATE_COMMIT_AT_LAUNCH,
    LATE_REFUSE_AT_LAUNCH,
    LATE_BOTH_AT_LAUNCH,
    LATE_COMMIT_TWICE,
    LATE_COMMIT_THEN_REFUSE,
    LATE_REFUSE_THEN_COMMIT,
    LATE_REFUSE_TWICE,
    LATE_LAST_OPEN_THEN_COMMIT,
    LATE_LAST_OPEN,
    LATE_CASES
  } late_case_e;

  bit late_links;
  late_case_e late_case[NUM_PORTS];
  logic [1:0] stray[NUM_PORTS];
  logic [1:0] stray_after_answer[NUM_PORTS];
  logic [1:0] stray_after_withdrawal[NUM_PORTS];
  int late_done[LATE_CASES];
  int offers_made[NUM_PORTS];
  int commits_made[NUM_PORTS];
  int commit_pulses[NUM_PORTS];
  int refuse_pulses[NUM_PORTS];

  int grant_cycle;
  bit req_last;
  bit grant_last;
  logic [CYCLE_W-1:0] expected_launch;
  int expected_lead;
  regen_cfg_t broadcast_cfg;
  logic [QUAL_W-1:0] quality_at_build;

  int sent_count;
  int committed_count;
  int refused_count;
  int withdrawn_count;
  int seconds_count;
  int time_checked;
  int dropped_by_reset;
  int late_count;
  int seq_expected;
  bit seconds_expected;
  longint last_time_sec;
  bit last_time_valid;

  typedef struct {
    logic [CYCLE_W-1:0]   launch;
    logic [PAYLOAD_W-1:0] payload;
  } pending_t;
  pending_t pending[$];

  function automatic int lead_clamp(input int lead);
    return lead < 16 ? 16 : lead > 64 ? 64 : lead;
  endfunction

  // Decode a broadcast and check it against the model, once the bus reaches its launch cycle
  task automatic check_launch_time(input pending_t item);
    model_time_t t;
    msg_type_e   kind;
    t = history[item.launch];
    kind = msg_type_e'(item.payload[PAYLOAD_W-1-:2]);
    check(item.payload[CRC_W-1:0] == crc8(item.payload[PAYLOAD_W-1:CRC_W]), "check field");
    if (kind == MSG_TIME) begin
      time_msg_t m;
      m = item.payload;
      check(m.ns == NS_W'(t.ns) && m.sec_low == 4'(t.sec), $sformatf(
            "time message carries %0d.%09d (low seconds), launch time %0d.%09d",
            m.sec_low,
            m.ns,
            t.sec,
            t.ns
            ));
      check(m.reserved == '0, "reserved bits");
    end else begin
      seconds_msg_t m;
      m = item.payload;
      check(kind == MSG_SECONDS, "message type");
      check(m.sec == SEC_W'(t.sec), $sformatf(
            "seconds message carries %0d, launch second %0d", m.sec, t.sec));
      check(m.reserved == '0, "reserved bits");
    end
    time_checked++;
  endtask

  // A broadcast has been built: check its fields and the message order
  task automatic on_sent();
    logic [PAYLOAD_W-1:0] payload;
    msg_type_e kind;
    payload = tx_payload[0];
    kind = msg_type_e'(payload[PAYLOAD_W-1-:2]);
    sent_count++;
    check(
        tx_launch[0] == expected_launch, $sformatf(
        "launch %0d, expected snap_cycle + %0d = %0d", tx_launch[0], expected_lead, expected_launch
        ));
    check(cycle_count == grant_cycle + OFFER_DELAY, "offer seven cycles after the grant");
    for (int p = 1; p < NUM_PORTS; p++)
      check(tx_payload[p] == payload && tx_launch[p] == tx_launch[0],
            "same broadcast on every port");
    for (int p = 0; p < NUM_PORTS; p++) check(tx_channel[p] == broadcast_cfg.channel, "channel");
    if (seconds_expected) begin
      seconds_msg_t m;
      m = payload;
      check(kind == MSG_SECONDS, "full-seconds message after the first time message of a second");
      check(m.identity == broadcast_cfg.identity, "identity of the full-seconds message");
      seconds_expected = 0;
      seconds_count++;
    end else begin
      time_msg_t m;
      m = payload;
      check(kind == MSG_TIME, "time message");
      check(m.seq == SEQ_W'(seq_expected), $sformatf(
            "sequence %0d, expected %0d", m.seq, seq_expected % (1 << SEQ_W)));
      check(m.identity == broadcast_cfg.identity, "identity");
      check(m.quality == quality_at_build, "quality");
      seq_expected++;
    end
    pending.push_back('{launch: tx_launch[0], payload: payload});
  endtask

  // Seconds of each time message, taken from the model at its launch cycle
  task automatic track_seconds(input pending_t item);
    if (msg_type_e'(item.payload[PAYLOAD_W-1-:2]) == MSG_TIME) begin
      longint sec;
      sec = history[item.launch].sec;
      if (!last_time_valid || sec != last_time_sec) seconds_expected = 1;
      last_time_sec   = sec;
      last_time_valid = 1;
    end
  endtask

  // Everything is checked in the middle of the cycle, then the links answer for the next edge
  bit scoreboard_on;
  always @(negedge clk) begin
    int roll;
    bit late_build;
    if (!rst && scoreboard_on) begin
      // Lock phase seen by the counter
      if (lock.req && lock.grant && !grant_last) begin
        grant_cycle = cycle_count;
        expected_lead = lead_clamp(broadcast_cfg.lead);
        expected_launch = lock.snap_cycle + CYCLE_W'(expected_lead);
      end
      if (lock.req && !req_last) broadcast_cfg = csr.regen_cfg;
      if (cycle_count == grant_cycle + 5) quality_at_build = csr.own_quality;

      // Launch-time check when the bus reaches the launch cycle
      while (pending.size() > 0 && bus.cycle == pending[0].launch) begin
        pending_t item;
        item = pending.pop_front();
        check_launch_time(item);
        track_seconds(item);
      end

      // A build that is not ready in time counts a refusal on every port at once
      late_build = csr.tx_sent && !(CYCLE_W'(tx_launch[0] - bus.cycle) inside {[1 : 64]});
      if (late_build) begin
        late_count++;
        for (int p = 0; p < NUM_PORTS; p++) expect_refuse_pulse[p] = broadcast_cfg.tx_enable[p];
      end

      // Answers of the last edge
      for (int p = 0; p < NUM_PORTS; p++) begin
        check(csr.tx_commit[p] == expect_commit_pulse[p], $sformatf("csr.tx_commit[%0d]", p));
        check(csr.tx_refuse[p] == expect_refuse_pulse[p], $sformatf(
              "csr.tx_refuse[%0d] %0b, expected %0b", p, csr.tx_refuse[p], expect_refuse_pulse[p]));
        if (csr.tx_commit[p]) committed_count++;
        if (csr.tx_refuse[p]) refused_count++;
        commit_pulses[p] += csr.tx_commit[p];
        refuse_pulses[p] += csr.tx_refuse[p];
        expect_commit_pulse[p] = 0;
        expect_refuse_pulse[p] = 0;
      end

      // New broadcast
      if (csr.tx_sent) begin
        on_sent();
        if (late_build) begin
          pending_t item;
          item = pending.pop_back();
          check_launch_time(item);
          track_seconds(item);
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (broadcast_cfg.tx_enable[p] && !late_build) begin
            check(tx_valid[p], $sformatf("offer on enabled port %0d", p));
            open_offer[p] = 1;
            offer_launch[p] = tx_launch[0];
            answer_at[p] = $urandom_range(0, int'(CYCLE_W'(tx_launch[0] - bus.cycle)) + 1);
            roll = $urandom_range(0, 99);
            action[p] = roll < link_commit_pct ? LINK_COMMIT :
                roll < link_commit_pct + link_refuse_pct ? LINK_REFUSE : LINK_SILENT;
            offers_made[p]++;
            if (late_links) plan_late(p, int'(CYCLE_W'(tx_launch[0] - bus.cycle)));
          end
        end
      end

      // Offers
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!open_offer[p]) begin
          check(!tx_valid[p], $sformatf("no offer on port %0d", p));
        end else begin
          check(tx_valid[p], $sformatf("offer held on port %0d", p));
          check(bus.cycle != offer_launch[p], "no offer at the launch cycle");
        end
      end

      // Link answers for the coming edge
      tx_commit = '0;
      tx_refuse = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (open_offer[p]) begin
          if (answer_at[p] == 0 && action[p] != LINK_SILENT) begin
            if (action[p] == LINK_COMMIT) begin
              tx_commit[p] = 1;
              tx_refuse[p] = $urandom_range(0, 9) == 0;
              expect_commit_pulse[p] = 1;
              commits_made[p]++;
            end else begin
              tx_refuse[p] = 1;
              expect_refuse_pulse[p] = 1;
            end
            if (late_links && bus.cycle == offer_launch[p] - 1 && action[p] == LINK_COMMIT &&
                late_case[p] == LATE_LAST_OPEN)
              late_done[LATE_LAST_OPEN]++;
            stray[p] = stray_after_answer[p];
            open_offer[p] = 0;
          end else if (bus.cycle == offer_launch[p] - 1) begin
            expect_refuse_pulse[p] = 1;
            withdrawn_count++;
            stray[p] = stray_after_withdrawal[p];
            open_offer[p] = 0;
          end
          answer_at[p]--;
        end else if (stray[p] != 2'b00) begin
          // Offer closed in this cycle, so the answer must be ignored
          check(!tx_valid[p], $sformatf("offer closed on port %0d before the stray answer", p));
          if (late_case[p] <= LATE_BOTH_AT_LAUNCH || late_case[p] == LATE_LAST_OPEN_THEN_COMMIT)
            check(bus.cycle == offer_launch[p], "stray answer in the launch cycle");
          {tx_commit[p], tx_refuse[p]} = stray[p];
          late_done[late_case[p]]++;
          stray[p] = 2'b00;
        end else if (link_noise) begin
          tx_commit[p] = $urandom_range(0, 3) == 0;
          tx_refuse[p] = $urandom_range(0, 3) == 0;
        end
      end

      req_last   = lock.req;
      grant_last = lock.grant;
    end
  end

  // Lock held from the request until the build is done and the bus has reached or passed
  // the launch cycle (L - bus.cycle zero or negative modulo 2^16), and released in the next
  // cycle, with the frequency unchanged
  logic [CYCLE_W-1:0] lock_launch;
  logic [CYCLE_W-1:0] lock_ahead;
  bit lock_reached;
  bit lock_due;
  bit lock_req_last;
  int passed_count;
  always @(negedge clk) begin
    if (rst || !scoreboard_on) begin
      lock_req_last = 0;
      lock_reached = 0;
      lock_due = 0;
    end else begin
      // A new request; this block keeps its own copy of req, since req_last is written by
      // another block at the same edge
      if (lock.req && !lock_req_last) begin
        lock_reached = 0;
        lock_due = 0;
      end
      if (lock.req && lock_due) begin
        check(0, "lock held after the build was done and the launch cycle reached");
        lock_due = 0;
      end
      if (lock.req && lock.grant && cycle_count > grant_cycle) begin
        lock_launch = expected_launch;
        lock_ahead  = lock_launch - bus.cycle;
        if (lock_ahead == 0 || lock_ahead[CYCLE_W-1]) begin
          if (!lock_reached && cycle_count < grant_cycle + OFFER_DELAY) passed_count++;
          lock_reached = 1;
        end
        lock_due = lock_reached && cycle_count >= grant_cycle + OFFER_DELAY;
      end
      if (!lock.req && lock_req_last)
        check(lock_reached, "lock released only after the launch cycle");
      if (!lock.req) lock_due = 0;
      lock_req_last = lock.req;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------
  // One case per port and broadcast, rotating so that every port meets every case
  function automatic void plan_late(input int p, input int window);
    late_case[p] = late_case_e'((p + sent_count) % LATE_CASES);
    stray_after_answer[p] = 2'b00;
    stray_after_withdrawal[p] = 2'b00;
    action[p] = LINK_SILENT;
    answer_at[p] = $urandom_range(0, window - 2);
    case (late_case[p])
      LATE_COMMIT_AT_LAUNCH: stray_after_withdrawal[p] = 2'b10;
      LATE_REFUSE_AT_LAUNCH: stray_after_withdrawal[p] = 2'b01;
      LATE_BOTH_AT_LAUNCH:   stray_after_withdrawal[p] = 2'b11;
      LATE_COMMIT_TWICE: begin
        action[p] = LINK_COMMIT;
        stray_after_answer[p] = 2'b10;
      end
      LATE_COMMIT_THEN_REFUSE: begin
        action[p] = LINK_COMMIT;
        stray_after_answer[p] = 2'b01;
      end
      LATE_REFUSE_THEN_COMMIT: begin
        action[p] = LINK_REFUSE;
        stray_after_answer[p] = 2'b10;
      end
      LATE_REFUSE_TWICE: begin
        action[p] = LINK_REFUSE;
        stray_after_answer[p] = 2'b01;
      end
      LATE_LAST_OPEN_THEN_COMMIT: begin
        action[p] = LINK_COMMIT;
        answer_at[p] = window - 1;
        stray_after_answer[p] = 2'b10;
      end
      default: begin
        action[p] = LINK_COMMIT;
        answer_at[p] = window - 1;
      end
    endcase
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic grid();
    ticks.grid = 1;
    @(negedge clk);
    ticks.grid = 0;
  endtask

  task automatic do_reset();
    rst = 1;
    tx_commit = '0;
    tx_refuse = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      open_offer[p] = 0;
      stray[p] = 2'b00;
      stray_after_answer[p] = 2'b00;
      stray_after_withdrawal[p] = 2'b00;
      expect_commit_pulse[p] = 0;
      expect_refuse_pulse[p] = 0;
    end
    dropped_by_reset += pending.size();
    pending.delete();
    seq_expected = 0;
    seconds_expected = 0;
    last_time_valid = 0;
    req_last = 0;
    grant_last = 0;
    grant_cycle = -100;
    repeat (3) @(negedge clk);
    rst = 0;
  endtask

  task automatic configure(input int lead, input logic [NUM_PORTS-1:0] ports);
    csr.regen_cfg.lead = LEAD_W'(lead);
    csr.regen_cfg.tx_enable = ports;
    csr.regen_cfg.channel = CHAN_W'($urandom_range(0, 255));
    csr.regen_cfg.identity = ID_W'($urandom_range(0, 15));
    csr.own_quality = QUAL_W'($urandom_range(0, 15));
  endtask

  // Grid events at a spacing well above the broadcast length, with a second boundary
  // every few events
  task automatic run_grid(input int events, input int spacing);
    for (int i = 0; i < events; i++) begin
      if (i % 5 == 2) jump_request = $urandom_range(200, 2000);
      if (i % 7 == 4) jump_seconds = 16;
      if ($urandom_range(0, 3) == 0) csr.own_quality = QUAL_W'($urandom_range(0, 15));
      grid();
      idle(spacing + $urandom_range(0, 40));
    end
    idle(200);
  endtask

  task automatic test_lead(input int lead);
    configure(lead, '1);
    link_commit_pct = 50;
    link_refuse_pct = 25;
    run_grid(60, 250);
  endtask

  task automatic test_lead_range();
    configure(3, 8'b0000_0101);
    link_commit_pct = 100;
    link_refuse_pct = 0;
    run_grid(10, 250);
    configure(100, 8'b1010_0000);
    run_grid(10, 250);
    configure(0, 8'b0000_0001);
    run_grid(6, 250);
    configure(127, 8'b0000_0001);
    run_grid(6, 250);
    configure(65, 8'b0000_0001);
    run_grid(6, 250);
    configure(15, 8'b0000_0001);
    run_grid(6, 250);
  endtask

  task automatic test_answers();
    configure(40, '1);
    link_commit_pct = 30;
    link_refuse_pct = 30;
    link_noise = 1;
    run_grid(60, 250);
  endtask

  task automatic test_silent();
    configure(16, 8'b1111_0000);
    link_commit_pct = 0;
    link_refuse_pct = 0;
    run_grid(20, 250);
    check(withdrawn_count == 4 * sent_count, "every unanswered offer withdrawn");
  endtask

  task automatic test_busy_grid();
    // A grid event during a broadcast waits for the lock; one with no enabled port is ignored
    configure(64, '1);
    link_commit_pct = 60;
    link_refuse_pct = 20;
    for (int i = 0; i < 20; i++) begin
      jump_request = (i % 3 == 0) ? 300 : 0;
      grid();
      idle($urandom_range(2, 60));
      grid();
      idle(400);
    end
    begin
      int sent_before = sent_count;
      csr.regen_cfg.tx_enable = '0;
      grid();
      idle(300);
      check(sent_count == sent_before, "grid event ignored with no port enabled");
    end
  endtask

  task automatic test_late_answer();
    late_links = 1;
    configure(16, '1);
    run_grid(45, 250);
    configure(48, '1);
    run_grid(27, 250);
    idle(100);
    for (int k = 0; k < LATE_CASES; k++)
      check(late_done[k] >= 4, $sformatf(
            "late answer case %s seen %0d times", late_case_e'(k), late_done[k]));
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(commit_pulses[p] + refuse_pulses[p] == offers_made[p], $sformatf(
            "port %0d gave %0d pulses for %0d offers",
            p,
            commit_pulses[p] + refuse_pulses[p],
            offers_made[p]
            ));
      check(commit_pulses[p] == commits_made[p], $sformatf(
            "port %0d counted %0d commits, the link made %0d", p, commit_pulses[p], commits_made[p]
            ));
    end
  endtask

  // Snapshots older than their lead, through the lock ports: L has passed before the build
  // is done, or is reached during it or just after it. Each such broadcast is counted in
  // tx_sent and refused on every enabled port without an offer, and the lock is released
  // once the build is done and L reached or passed, long before the 65,536 cycles after
  // which bus.cycle would equal L again. Fresh snapshots come in between.
  task automatic test_late_snapshot();
    freq_wander = 0;
    idle(33_000);
    for (int round = 0; round < 2; round++) begin
      int lead = round == 0 ? 16 : 64;
      configure(lead, round == 0 ? '1 : 8'b0101_1010);
      link_commit_pct = 60;
      link_refuse_pct = 20;
      for (int i = 0; i < 40; i++) begin
        stale_pct = 70;
        // Near the launch cycle for a third of the events, far past it for the others
        if (i % 3 == 0) begin
          stale_age_min = lead - 9;
          stale_age_max = lead + 3;
        end else begin
          stale_age_min = lead + 4;
          stale_age_max = 32_000;
        end
        grid();
        idle(250 + $urandom_range(0, 40));
      end
      stale_pct = 0;
      idle(200);
    end
    check(passed_count >= 20, $sformatf(
          "%0d broadcasts with the launch cycle passed during their build", passed_count));
  endtask

  task automatic test_reset_midrun();
    configure(32, '1);
    link_commit_pct = 40;
    link_refuse_pct = 30;
    run_grid(10, 250);
    grid();
    idle(12);
    scoreboard_on = 0;
    rst = 1;
    idle(1);
    check(tx_valid == '0 && !lock.req, "transmit ports idle and lock dropped in reset");
    do_reset();
    scoreboard_on = 1;
    grid();
    run_grid(10, 250);
  endtask

  initial begin
    checks = 0;
    errors = 0;
    cycle_count = 0;
    sent_count = 0;
    committed_count = 0;
    refused_count = 0;
    withdrawn_count = 0;
    seconds_count = 0;
    time_checked = 0;
    dropped_by_reset = 0;
    late_count = 0;
    scoreboard_on = 0;
    link_noise = 0;
    late_links = 0;
    for (int k = 0; k < LATE_CASES; k++) late_done[k] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      offers_made[p]   = 0;
      commits_made[p]  = 0;
      commit_pulses[p] = 0;
      refuse_pulses[p] = 0;
    end
    freq_wander = 1;
    stale_pct = 0;
    stale_age_min = 0;
    stale_age_max = 0;
    passed_count = 0;
    lock_due = 0;
    jump_request = 0;
    jump_seconds = 0;
    edge_mode = $test$plusargs("edge");
    ticks.grid = 0;
    ticks.pps = 0;
    ticks.tick = 0;
    ticks.upd_tick = 0;
    csr.regen_cfg = '0;
    csr.own_quality = '0;

    // Check-field vectors of the specification
    check(crc8(56'h0) == 8'h95, "CRC-8 of zero");
    check(crc8(56'h12_3456_789A_BCDE) == 8'hCF, "CRC-8 example");

    if (!$value$plusargs("test=%s", test_name)) test_name = "lead_min";
    if (!$value$plusargs("snap_age=%d", snap_age_max)) snap_age_max = 0;
    freq_wide = $test$plusargs("wide_freq");
    do_reset();
    scoreboard_on = 1;
    case (test_name)
      "lead_min": test_lead(16);
      "lead_max": test_lead(64);
      "lead_range": test_lead_range();
      "answers": test_answers();
      "silent": test_silent();
      "busy_grid": test_busy_grid();
      "reset_midrun": test_reset_midrun();
      "late_answer": test_late_answer();
      "late_snapshot": test_late_snapshot();
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    idle(100);
    check(pending.size() == 0, "every broadcast reached its launch cycle");
    $display(
        "%0d broadcasts (%0d full-seconds, %0d late), %0d commits, %0d refusals, %0d withdrawn",
        sent_count, seconds_count, late_count, committed_count, refused_count, withdrawn_count);
    if ($test$plusargs("expect_late")) check(late_count > 0, "late builds seen");
    check(sent_count >= 10 && time_checked + dropped_by_reset == sent_count && seconds_count > 0,
          "broadcasts and launch times checked");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
