// Unit testbench of dnd_source_select against a cycle model of its specification
module tb_source_select;
  import dnd_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int NONE = -1;

  logic clk;
  logic rst;

  dnd_tick_if ticks ();
  dnd_sel_if sel ();
  dnd_csr_if csr ();

  dnd_source_select u_dut (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks.user),
      .sel  (sel.select),
      .csr  (csr.select)
  );

  int checks;
  int errors;
  int cycle_count;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Watchdog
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
  // Cycle model of the specification
  // ---------------------------------------------------------------------------------------
  port_state_e m_state[NUM_PORTS];
  int m_quality[NUM_PORTS];
  int m_identity[NUM_PORTS];
  bit m_known[NUM_PORTS];
  int m_qualify[NUM_PORTS];
  int m_missed[NUM_PORTS];
  bit m_live[NUM_PORTS];
  int m_hold[NUM_PORTS];
  bit m_window_clear[NUM_PORTS];
  int m_restore[NUM_PORTS];
  bit m_beat_last[NUM_PORTS];
  int m_beat_tag;
  bit m_eligible[NUM_PORTS];
  int m_eligible_tag;
  bit m_prop_valid;
  int m_prop_port;
  int m_prop_tag;
  int seen_commits;
  int seen_reverts;
  int seen_failures;
  int seen_losses;

  function automatic int rank(input int p, input int extra);
    return ((m_quality[p] + extra) << (4 + PORT_W)) |
        (int'(csr.port_cfg[p].priority_level) << PORT_W) | p;
  endfunction

  function automatic int model_selected();
    for (int p = 0; p < NUM_PORTS; p++) if (m_state[p] == PORT_SELECTED) return p;
    return NONE;
  endfunction

  function automatic bit model_shown();
    return m_prop_valid && m_state[m_prop_port] == PORT_STANDBY && m_prop_tag == model_selected();
  endfunction

  function automatic int limit(input int value);
    return (value == 0) ? 1 : value;
  endfunction

  task automatic model_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      m_state[p] = PORT_DISABLED;
      m_quality[p] = QUAL_UNUSABLE;
      m_identity[p] = 0;
      m_known[p] = 0;
      m_qualify[p] = 0;
      m_missed[p] = 0;
      m_live[p] = 0;
      m_hold[p] = 0;
      m_window_clear[p] = 0;
      m_restore[p] = 0;
      m_beat_last[p] = 0;
      m_eligible[p] = 0;
    end
    m_beat_tag = NONE;
    m_eligible_tag = NONE;
    m_prop_valid = 0;
    m_prop_port = 0;
    m_prop_tag = NONE;
  endtask

  task automatic model_step();
    sel_cfg_t cfg;
    port_state_e next[NUM_PORTS];
    bit upd[NUM_PORTS], live[NUM_PORTS], bad[NUM_PORTS], active[NUM_PORTS];
    bit fault[NUM_PORTS], leaving[NUM_PORTS], beat_now[NUM_PORTS], run[NUM_PORTS];
    int current;
    bit take;
    int best;
    cfg = csr.sel_cfg;
    current = model_selected();

    for (int p = 0; p < NUM_PORTS; p++) begin
      upd[p] = sel.upd_valid && sel.upd_port == p;
      live[p] = upd[p] && sel.upd_live;
      bad[p] = upd[p] && (sel.upd_quality > cfg.accept_quality ||
                          (m_known[p] && sel.upd_identity != m_identity[p]));
      active[p] = m_state[p] inside {PORT_QUALIFYING, PORT_STANDBY, PORT_SELECTED};
      fault[p] = active[p] && (sel.babbling[p] || bad[p] ||
                               (ticks.upd_tick && !m_live[p] && !live[p] &&
                                m_missed[p] + 1 >= limit(cfg.loss_count)));
      leaving[p] = !csr.port_cfg[p].enable || fault[p];
    end
    take = sel.commit && model_shown() && !leaving[m_prop_port];
    if (take) seen_commits++;
    if (take && current != NONE && !leaving[current]) seen_reverts++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fault[p] && csr.port_cfg[p].enable) seen_failures++;
      if (fault[p] && ticks.upd_tick && !m_live[p] && !live[p] && m_missed[p] + 1 >= limit(
              cfg.loss_count
          ))
        seen_losses++;
    end

    // States
    for (int p = 0; p < NUM_PORTS; p++) begin
      next[p] = m_state[p];
      case (m_state[p])
        PORT_DISABLED: next[p] = PORT_QUALIFYING;
        PORT_QUALIFYING:
        if (fault[p]) next[p] = PORT_FAILED;
        else if (live[p] && m_qualify[p] + 1 >= limit(cfg.qualify_count)) next[p] = PORT_STANDBY;
        PORT_STANDBY:
        if (fault[p]) next[p] = PORT_FAILED;
        else if (take && m_prop_port == p) next[p] = PORT_SELECTED;
        PORT_SELECTED:
        if (fault[p]) next[p] = PORT_FAILED;
        else if (take || sel.deselect) next[p] = PORT_STANDBY;
        PORT_FAILED: next[p] = PORT_HOLD_OFF;
        PORT_HOLD_OFF:
        if (!(sel.babbling[p] || bad[p]) &&
            (cfg.hold_off == 0 || (ticks.upd_tick && m_hold[p] + 1 >= cfg.hold_off)))
          next[p] = PORT_QUALIFYING;
        default: next[p] = PORT_DISABLED;
      endcase
      if (!csr.port_cfg[p].enable) next[p] = PORT_DISABLED;
    end

    // Revertive pipeline
    for (int p = 0; p < NUM_PORTS; p++) begin
      beat_now[p] = m_state[p] == PORT_STANDBY && current != NONE &&
          rank(p, cfg.hysteresis) < rank(current, 0);
      run[p] = m_beat_last[p] && m_beat_tag == current;
    end

    // Proposal for the next cycle
    best = NONE;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit candidate;
      if (current == NONE) candidate = m_state[p] == PORT_STANDBY;
      else if (cfg.revertive && m_eligible_tag == current) candidate = m_eligible[p];
      else candidate = 0;
      if (candidate && (best == NONE || rank(p, 0) < rank(best, 0))) best = p;
    end

    // Records
    for (int p = 0; p < NUM_PORTS; p++) begin
      m_window_clear[p] = next[p] == PORT_QUALIFYING && m_state[p] != PORT_QUALIFYING;
      if (m_state[p] == PORT_DISABLED) m_known[p] = 0;
      else if (upd[p]) begin
        m_quality[p]  = sel.upd_quality;
        m_identity[p] = sel.upd_identity;
        m_known[p]    = 1;
      end
      if (m_state[p] != PORT_QUALIFYING) m_qualify[p] = 0;
      else if (upd[p]) m_qualify[p] = sel.upd_live ? m_qualify[p] + 1 : 0;
      if (!active[p]) begin
        m_missed[p] = 0;
        m_live[p]   = 0;
      end else if (ticks.upd_tick) begin
        m_missed[p] = (m_live[p] || live[p]) ? 0 : m_missed[p] + 1;
        m_live[p]   = 0;
      end else if (live[p]) m_live[p] = 1;
      if (m_state[p] != PORT_HOLD_OFF || sel.babbling[p] || bad[p]) m_hold[p] = 0;
      else if (ticks.upd_tick) m_hold[p] = m_hold[p] + 1;
      m_eligible[p] = run[p] && cfg.revertive && m_restore[p] >= cfg.wait_restore;
      if (!run[p]) m_restore[p] = 0;
      else if (ticks.upd_tick && m_restore[p] < 65535) m_restore[p] = m_restore[p] + 1;
      m_beat_last[p] = beat_now[p];
    end
    m_eligible_tag = current;
    m_beat_tag = current;
    m_prop_valid = best != NONE;
    if (best != NONE) m_prop_port = best;
    m_prop_tag = current;
    for (int p = 0; p < NUM_PORTS; p++) m_state[p] = next[p];
  endtask

  always @(posedge clk) begin
    if (rst) model_reset();
    else model_step();
  end

  // Compare with the design in the middle of every cycle
  bit compare_on;
  always @(negedge clk) begin
    if (compare_on && !rst) begin
      int current;
      bit shown;
      current = model_selected();
      shown   = model_shown();
      for (int p = 0; p < NUM_PORTS; p++) begin
        check(sel.state[p] == m_state[p], $sformatf(
              "port %0d state %s, model %s", p, sel.state[p].name(), m_state[p].name()));
        check(sel.quality[p] == m_quality[p], $sformatf("port %0d quality", p));
        check(sel.window_clear[p] == m_window_clear[p], $sformatf("port %0d window_clear", p));
        check(csr.port_failed[p] == (m_state[p] == PORT_FAILED), $sformatf("port %0d port_failed", p
              ));
      end
      check(sel.sel_valid == (current != NONE), "sel_valid");
      if (current != NONE) check(sel.sel_port == current, "sel_port");
      check(sel.prop_valid == shown, $sformatf("prop_valid %0b, model %0b", sel.prop_valid, shown));
      if (shown)
        check(sel.prop_port == m_prop_port, $sformatf(
              "prop_port %0d, model %0d", sel.prop_port, m_prop_port));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------
  int port_identity[NUM_PORTS];

  task automatic clear_inputs();
    ticks.upd_tick = 0;
    ticks.pps = 0;
    ticks.tick = 0;
    ticks.grid = 0;
    sel.upd_valid = 0;
    sel.upd_port = '0;
    sel.upd_live = 0;
    sel.upd_quality = '0;
    sel.upd_identity = '0;
    sel.commit = 0;
    sel.deselect = 0;
  endtask

  task automatic configure(input bit revertive, input int qualify, input int loss, input int accept,
                           input int hysteresis, input int hold_off, input int wait_restore);
    csr.sel_cfg.revertive = revertive;
    csr.sel_cfg.qualify_count = 8'(qualify);
    csr.sel_cfg.loss_count = 8'(loss);
    csr.sel_cfg.accept_quality = QUAL_W'(accept);
    csr.sel_cfg.hysteresis = QUAL_W'(hysteresis);
    csr.sel_cfg.hold_off = 16'(hold_off);
    csr.sel_cfg.wait_restore = 16'(wait_restore);
  endtask

  task automatic do_reset();
    rst = 1;
    clear_inputs();
    sel.babbling = '0;
    repeat (3) @(negedge clk);
    rst = 0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One cycle of inputs, starting at a falling edge
  task automatic drive(input bit tick, input int port, input bit live, input int quality,
                       input int identity, input bit commit = 0, input bit deselect = 0);
    ticks.upd_tick = tick;
    sel.upd_valid = port != NONE;
    sel.upd_port = PORT_W'(port == NONE ? 0 : port);
    sel.upd_live = live;
    sel.upd_quality = QUAL_W'(quality);
    sel.upd_identity = ID_W'(identity);
    sel.commit = commit;
    sel.deselect = deselect;
    @(negedge clk);
    clear_inputs();
  endtask

  task automatic update(input int port, input int quality, input bit live = 1);
    drive(0, port, live, quality, port_identity[port]);
  endtask

  task automatic tick();
    drive(1, NONE, 0, 0, 0);
  endtask

  task automatic commit();
    drive(0, NONE, 0, 0, 0, 1);
  endtask

  task automatic expect_state(input int port, input port_state_e state, input string what);
    check(sel.state[port] == state, $sformatf(
          "%s: port %0d is %s, expected %s", what, port, sel.state[port].name(), state.name()));
  endtask

  task automatic set_port(input int port, input bit enable, input int priority_level);
    csr.port_cfg[port].enable = enable;
    csr.port_cfg[port].priority_level = 4'(priority_level);
  endtask

  // Enable a port and qualify it with live updates of the given quality
  task automatic bring_up(input int port, input int quality, input int priority_level);
    set_port(port, 1, priority_level);
    idle(2);
    for (int i = 0; i < limit(csr.sel_cfg.qualify_count); i++) update(port, quality);
    expect_state(port, PORT_STANDBY, "bring_up");
  endtask

  task automatic keep_alive(input int quality[NUM_PORTS]);
    for (int p = 0; p < NUM_PORTS; p++)
      if (csr.port_cfg[p].enable && quality[p] >= 0) update(p, quality[p]);
  endtask

  // Wait for the proposal and commit it
  task automatic commit_proposal(input int expected);
    int waited = 0;
    while (!sel.prop_valid && waited < 8) begin
      idle(1);
      waited++;
    end
    check(sel.prop_valid && sel.prop_port == expected, $sformatf(
          "proposal %0b/%0d, expected %0d", sel.prop_valid, sel.prop_port, expected));
    commit();
    expect_state(expected, PORT_SELECTED, "commit");
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  task automatic test_transitions();
    int q[NUM_PORTS];
    configure(0, 3, 4, 8, 0, 2, 0);
    set_port(0, 1, 0);
    @(negedge clk);
    expect_state(0, PORT_QUALIFYING, "enable");
    check(sel.window_clear[0], "window_clear on entry to QUALIFYING");
    idle(1);
    check(!sel.window_clear[0], "window_clear is one cycle");

    // Qualification needs consecutive live updates
    update(0, 2);
    update(0, 2);
    update(0, 2, 0);
    expect_state(0, PORT_QUALIFYING, "non-live update restarts qualification");
    update(0, 2);
    update(0, 2);
    expect_state(0, PORT_QUALIFYING, "one short of qualify_count");
    update(0, 2);
    expect_state(0, PORT_STANDBY, "qualify_count live updates");

    // Selection and deselect
    commit_proposal(0);
    drive(0, NONE, 0, 0, 0, 0, 1);
    expect_state(0, PORT_STANDBY, "deselect");
    commit_proposal(0);

    // Quality fault
    update(0, 9);
    expect_state(0, PORT_FAILED, "unacceptable quality");
    check(csr.port_failed[0], "port_failed pulse");
    idle(1);
    expect_state(0, PORT_HOLD_OFF, "FAILED lasts one cycle");
    check(!sel.sel_valid, "no selection after failure");

    // Hold-off of two ticks, restarted by babbling
    tick();
    expect_state(0, PORT_HOLD_OFF, "hold-off after one tick");
    sel.babbling[0] = 1;
    tick();
    sel.babbling[0] = 0;
    expect_state(0, PORT_HOLD_OFF, "babbling restarts hold-off");
    tick();
    expect_state(0, PORT_HOLD_OFF, "hold-off restarted");
    tick();
    expect_state(0, PORT_QUALIFYING, "hold-off over");
    check(sel.window_clear[0], "window_clear after hold-off");

    // Identity change
    for (int i = 0; i < 3; i++) update(0, 2);
    expect_state(0, PORT_STANDBY, "requalified");
    port_identity[0] = 5;
    update(0, 2);
    expect_state(0, PORT_FAILED, "identity change");
    idle(1);

    // Babbling in STANDBY
    tick();
    tick();
    for (int i = 0; i < 3; i++) update(0, 2);
    expect_state(0, PORT_STANDBY, "requalified after identity change");
    sel.babbling[0] = 1;
    idle(1);
    sel.babbling[0] = 0;
    expect_state(0, PORT_FAILED, "babbling");

    // Disable from each state
    idle(1);
    set_port(0, 0, 0);
    idle(1);
    expect_state(0, PORT_DISABLED, "disable in HOLD_OFF");
    bring_up(0, 2, 0);
    commit_proposal(0);
    set_port(0, 0, 0);
    idle(1);
    expect_state(0, PORT_DISABLED, "disable while SELECTED");
    check(!sel.sel_valid && !csr.port_failed[0], "disable is not a failure");
    set_port(0, 1, 0);
    idle(2);
    port_identity[0] = 9;
    update(0, 2);
    expect_state(0, PORT_QUALIFYING, "identity forgotten while disabled");
    set_port(0, 0, 0);
    idle(1);
    expect_state(0, PORT_DISABLED, "disable in QUALIFYING");
  endtask

  task automatic test_loss_exact();
    configure(0, 1, 3, 8, 0, 100, 0);
    bring_up(1, 2, 0);
    commit_proposal(1);
    tick();
    update(1, 2);
    tick();
    tick();
    tick();
    expect_state(1, PORT_SELECTED, "two missed intervals");
    // A non-live update does not count against loss but does not keep the port either
    update(1, 2, 0);
    tick();
    expect_state(1, PORT_FAILED, "loss on the third missed interval");
    idle(1);

    // A live update in the tick's own cycle keeps the port
    set_port(1, 0, 0);
    idle(1);
    bring_up(1, 2, 0);
    tick();
    tick();
    drive(1, 1, 1, 2, port_identity[1]);
    tick();
    tick();
    expect_state(1, PORT_STANDBY, "live update in the tick cycle");
    tick();
    expect_state(1, PORT_FAILED, "loss counted from the tick-cycle update");
    idle(1);

    // The interval cut short by entering QUALIFYING counts as a full one
    set_port(1, 0, 0);
    idle(1);
    set_port(1, 1, 0);
    idle(1);
    tick();
    tick();
    expect_state(1, PORT_QUALIFYING, "QUALIFYING, two missed intervals");
    tick();
    expect_state(1, PORT_FAILED, "loss in QUALIFYING");
  endtask

  task automatic test_ranking();
    configure(0, 1, 50, 10, 0, 100, 0);
    bring_up(5, 3, 2);
    bring_up(2, 3, 2);
    bring_up(6, 3, 1);
    bring_up(7, 4, 0);
    idle(2);
    check(sel.prop_valid && sel.prop_port == 6, "lower priority_level wins a quality tie");
    set_port(6, 0, 1);
    idle(3);
    check(sel.prop_valid && sel.prop_port == 2, "lower port wins a full tie");
    update(7, 1);
    idle(2);
    check(sel.prop_valid && sel.prop_port == 7, "better quality wins over priority");
    commit_proposal(7);
    update(2, 0);
    idle(4);
    check(!sel.prop_valid, "non-revertive: no proposal while a port is selected");
  endtask

  task automatic test_revertive();
    int wait_ticks = 4;
    configure(1, 1, 200, 10, 1, 100, wait_ticks);
    bring_up(4, 5, 0);
    commit_proposal(4);
    bring_up(3, 4, 1);
    for (int i = 0; i < 6; i++) tick();
    check(!sel.prop_valid, "one quality step better with a worse priority is within hysteresis");
    set_port(3, 1, 0);
    // Port 3 now beats port 4 by one step and the port number: wait the full time
    idle(2);
    for (int i = 0; i < wait_ticks; i++) begin
      for (int c = 0; c < 3; c++) begin
        check(!sel.prop_valid, $sformatf("no revert before the full wait (tick %0d)", i));
        idle(1);
      end
      tick();
    end
    check(!sel.prop_valid, "proposal not before three cycles after the last tick");
    idle(1);
    check(!sel.prop_valid, "proposal not before three cycles after the last tick");
    idle(1);
    check(sel.prop_valid && sel.prop_port == 3, "revert proposal three cycles after the tick");
    commit_proposal(3);
    expect_state(4, PORT_STANDBY, "old selection back to STANDBY");

    // A better port that loses its lead in the middle of the wait starts again
    update(4, 1);
    idle(2);
    tick();
    tick();
    update(4, 5);
    idle(2);
    update(4, 1);
    idle(2);
    for (int i = 0; i < wait_ticks - 1; i++) tick();
    idle(4);
    check(!sel.prop_valid, "wait restarted after the lead was lost");
    tick();
    idle(3);
    check(sel.prop_valid && sel.prop_port == 4, "revert after a full uninterrupted wait");
  endtask

  task automatic test_nonrevertive();
    configure(0, 1, 200, 10, 0, 100, 0);
    bring_up(0, 6, 3);
    commit_proposal(0);
    bring_up(1, 0, 0);
    for (int i = 0; i < 10; i++) begin
      tick();
      check(!sel.prop_valid, "non-revertive keeps the worse selection");
    end
    update(0, 12);
    expect_state(0, PORT_FAILED, "failure of the selected port");
    idle(1);
    check(sel.prop_valid && sel.prop_port == 1, "failover proposal two cycles after the fault");
    commit();
    expect_state(1, PORT_SELECTED, "failover commit");
  endtask

  task automatic test_commit_swap();
    configure(1, 1, 200, 10, 0, 100, 0);
    bring_up(2, 4, 0);
    commit_proposal(2);
    bring_up(6, 1, 0);
    idle(4);
    check(sel.prop_valid && sel.prop_port == 6, "revert proposal with no wait");
    commit();
    expect_state(6, PORT_SELECTED, "swap: new port");
    expect_state(2, PORT_STANDBY, "swap: old port in the same cycle");

    // A commit in the cycle the selected port fails
    update(2, 0);
    idle(4);
    check(sel.prop_valid && sel.prop_port == 2, "proposal back to port 2");
    drive(0, 6, 1, 14, port_identity[6], 1);
    expect_state(6, PORT_FAILED, "selected port fails in the commit cycle");
    expect_state(2, PORT_SELECTED, "the commit is still taken");
  endtask

  task automatic test_prop_withdrawn();
    configure(0, 1, 200, 10, 0, 100, 0);
    bring_up(3, 2, 0);
    bring_up(4, 5, 0);
    idle(1);
    check(sel.prop_valid && sel.prop_port == 3, "best standby proposed");
    // The proposed port fails in the commit cycle: nothing is selected
    drive(0, 3, 1, 12, port_identity[3], 1);
    expect_state(3, PORT_FAILED, "proposed port fails");
    check(!sel.sel_valid, "commit not taken for a failing port");
    check(!sel.prop_valid, "proposal withdrawn with its port");
    idle(1);
    check(sel.prop_valid && sel.prop_port == 4, "next best proposed");
    // Disabled in the commit cycle
    set_port(4, 0, 0);
    commit();
    expect_state(4, PORT_DISABLED, "proposed port disabled");
    check(!sel.sel_valid && !sel.prop_valid, "commit not taken for a disabled port");

    // Revertive: the selected port must stay when the proposed port fails in the commit cycle
    csr.sel_cfg.revertive = 1;
    bring_up(5, 6, 0);
    commit_proposal(5);
    set_port(3, 0, 0);
    idle(1);
    bring_up(3, 2, 0);
    idle(3);
    check(sel.prop_valid && sel.prop_port == 3, "revert proposal of port 3");
    drive(0, 3, 1, 12, port_identity[3], 1);
    expect_state(3, PORT_FAILED, "proposed port fails in the commit cycle");
    expect_state(5, PORT_SELECTED, "selected port kept");
  endtask

  // Servo-like random traffic
  task automatic random_run(input int cycles);
    int q[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) begin
      q[p] = $urandom_range(0, 6);
      set_port(p, $urandom_range(0, 3) != 0, $urandom_range(0, 15));
      port_identity[p] = $urandom_range(0, 15);
    end
    for (int c = 0; c < cycles; c++) begin
      int port;
      int roll;
      bit tick_v, commit_v, deselect_v;
      port = NONE;
      roll = $urandom_range(0, 99);
      if (roll < 30) begin
        port = $urandom_range(0, NUM_PORTS - 1);
        if ($urandom_range(0, 199) == 0) port_identity[port] = $urandom_range(0, 15);
        if ($urandom_range(0, 99) < 3) q[port] = $urandom_range(0, 15);
      end
      tick_v = $urandom_range(0, 24) == 0;
      commit_v = sel.prop_valid && $urandom_range(0, 9) == 0;
      deselect_v = $urandom_range(0, 1999) == 0;
      if ($urandom_range(0, 999) == 0) sel.babbling[$urandom_range(0, NUM_PORTS-1)] ^= 1'b1;
      if ($urandom_range(0, 599) == 0) begin
        int p = $urandom_range(0, NUM_PORTS - 1);
        set_port(p, !csr.port_cfg[p].enable, csr.port_cfg[p].priority_level);
      end
      if ($urandom_range(0, 2999) == 0) csr.sel_cfg.revertive ^= 1'b1;
      if (port != NONE) begin
        drive(tick_v, port, $urandom_range(0, 19) != 0, q[port], port_identity[port], commit_v,
              deselect_v);
      end else begin
        drive(tick_v, NONE, 0, 0, 0, commit_v, deselect_v);
      end
    end
  endtask

  task automatic test_random();
    configure($urandom_range(0, 1), $urandom_range(0, 4), $urandom_range(1, 5), 10, $urandom_range(
              0, 2), $urandom_range(0, 4), $urandom_range(0, 5));
    random_run(30_000);
    $display("commits %0d, revertive swaps %0d, failures %0d, losses %0d", seen_commits,
             seen_reverts, seen_failures, seen_losses);
    check(seen_commits > 10 && seen_failures > 10 && seen_losses > 0,
          "random run exercised selection");
  endtask

  task automatic test_reset_midrun();
    configure(1, 2, 3, 10, 0, 2, 1);
    random_run(3000);
    rst = 1;
    idle(2);
    for (int p = 0; p < NUM_PORTS; p++) expect_state(p, PORT_DISABLED, "in reset");
    check(!sel.sel_valid && !sel.prop_valid && sel.window_clear == '0, "outputs idle in reset");
    sel.babbling = '0;
    rst = 0;
    // An update in the first cycle after reset is seen by a port enabled from then on
    for (int p = 0; p < NUM_PORTS; p++) set_port(p, 0, p);
    set_port(5, 1, 0);
    idle(1);
    expect_state(5, PORT_QUALIFYING, "first cycle after reset");
    update(5, 3);
    update(5, 3);
    expect_state(5, PORT_STANDBY, "qualified after reset");
    random_run(3000);
  endtask

  initial begin
    int seed;
    checks = 0;
    errors = 0;
    seen_commits = 0;
    seen_reverts = 0;
    seen_failures = 0;
    seen_losses = 0;
    cycle_count = 0;
    compare_on = 0;
    rst = 1;
    clear_inputs();
    sel.babbling = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      csr.port_cfg[p]  = '0;
      port_identity[p] = p;
    end
    configure(0, 1, 1, 15, 0, 0, 0);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    do_reset();
    compare_on = 1;
    case (test_name)
      "transitions": test_transitions();
      "loss_exact": test_loss_exact();
      "ranking": test_ranking();
      "revertive": test_revertive();
      "nonrevertive": test_nonrevertive();
      "commit_swap": test_commit_swap();
      "prop_withdrawn": test_prop_withdrawn();
      "reset_midrun": test_reset_midrun();
      "random": test_random();
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase
    idle(4);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 100) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
