// Unit testbench of the egress port engine against its reference model
module tb_egress_port #(
    parameter int NUM_VCS    = 8,
    parameter int LIST_DEPTH = 64,
    parameter int NUM_PORTS  = 4,
    parameter int PORT_INDEX = 2
);
  import dnd_egress_pkg::*;
  import egress_port_model_pkg::*;

  localparam int LIST_WORDS = LIST_DEPTH / 2;
  localparam int LIST_ADDR_W = 1 + $clog2(LIST_WORDS);
  localparam int TABLE_ADDR_W = 1 + $clog2(LIST_DEPTH);
  localparam int TABLE_W = NUM_VCS * RUN_W;

  // The model steps a cycle this many cycles late, so that it sees the samples and commands
  // that follow a completion or a swap
  localparam int MODEL_LAG = 28;
  localparam int MAX_ERRORS = 20;
  localparam int MAX_HYPOTHESES = 160;
  localparam int CHECK_FROM = 12;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = !clk;

  dnd_egress_sample_if #(.NUM_PORTS(NUM_PORTS)) sample ();
  dnd_egress_port_cfg_if cfg ();
  dnd_egress_commit_if #(.NUM_VCS(NUM_VCS)) commit ();
  dnd_egress_rem_if rem_run ();
  dnd_egress_rem_if rem_pend ();
  dnd_egress_mem_if #(
      .ADDR_W(LIST_ADDR_W),
      .DATA_W(LIST_WORD_W)
  ) list_rd ();
  dnd_egress_mem_if #(
      .ADDR_W(TABLE_ADDR_W),
      .DATA_W(TABLE_W)
  ) table_rd ();
  dnd_egress_gate_if #(.NUM_VCS(NUM_VCS)) gate ();

  dnd_egress_port #(
      .PORT_INDEX(PORT_INDEX),
      .NUM_PORTS (NUM_PORTS),
      .NUM_VCS   (NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_port (
      .clk     (clk),
      .rst     (rst),
      .sample  (sample.port),
      .cfg     (cfg.port),
      .commit  (commit.port),
      .rem_run (rem_run.client),
      .rem_pend(rem_pend.client),
      .list_rd (list_rd.client),
      .table_rd(table_rd.client),
      .gate    (gate.port)
  );

  // List RAM and run table of both banks
  logic [LIST_WORD_W-1:0] list_mem[2*LIST_WORDS];
  logic [TABLE_W-1:0] table_mem[2*LIST_DEPTH];

  assign list_rd.gnt = list_rd.req;
  assign table_rd.gnt = table_rd.req;

  always_ff @(posedge clk) begin
    list_rd.rvalid <= list_rd.req && !list_rd.we;
    if (list_rd.req) list_rd.rdata <= list_mem[list_rd.addr];
    else list_rd.rdata <= {$urandom, $urandom};
    table_rd.rvalid <= table_rd.req && !table_rd.we;
    if (table_rd.req) table_rd.rdata <= table_mem[table_rd.addr];
    else table_rd.rdata <= TABLE_W'({$urandom, $urandom});
  end

  // Remainder unit shared by both clients, with waits that stand for the other clients
  int rem_wait_max = 30;
  int rem_lat_min = 1;
  int rem_lat_max = 39;

  typedef enum int {
    REM_IDLE,
    REM_ACK,
    REM_WORK
  } rem_state_e;

  rem_state_e rem_state;
  bit rem_offer_run;
  bit rem_offer_pend;
  bit rem_who;
  bit rem_last;
  int rem_wait;
  int rem_left;
  logic [REM_W-1:0] rem_value;

  // A client may withdraw its request until the unit takes it, so the ack offered in a cycle
  // only goes out while the request is still there
  assign rem_run.ack  = rem_offer_run && rem_run.req;
  assign rem_pend.ack = rem_offer_pend && rem_pend.req;

  always_ff @(posedge clk) begin
    rem_offer_run <= 1'b0;
    rem_offer_pend <= 1'b0;
    rem_run.done <= 1'b0;
    rem_pend.done <= 1'b0;
    if (rst) begin
      rem_state <= REM_IDLE;
      rem_wait <= 0;
      rem_last <= 1'b0;
      rem_run.remainder <= '0;
      rem_pend.remainder <= '0;
    end else begin
      case (rem_state)
        REM_IDLE: begin
          if (rem_wait > 0) begin
            rem_wait <= rem_wait - 1;
          end else if (rem_run.req || rem_pend.req) begin
            bit pick;
            pick = rem_run.req && rem_pend.req ? !rem_last : rem_pend.req;
            rem_who <= pick;
            if (pick) rem_offer_pend <= 1'b1;
            else rem_offer_run <= 1'b1;
            rem_state <= REM_ACK;
          end
        end
        REM_ACK: begin
          logic [REM_W-1:0] dividend;
          logic [REM_W-1:0] divisor;
          dividend = rem_who ? rem_pend.dividend : rem_run.dividend;
          divisor = rem_who ? rem_pend.divisor : rem_run.divisor;
          rem_value <= divisor == 0 ? '0 : dividend % divisor;
          rem_left <= $urandom_range(rem_lat_max - 1, rem_lat_min - 1);
          if (rem_who ? rem_pend.ack : rem_run.ack) rem_state <= REM_WORK;
          else rem_state <= REM_IDLE;
        end
        default: begin
          if (rem_left == 0) begin
            if (rem_who) begin
              rem_pend.done <= 1'b1;
              rem_pend.remainder <= rem_value;
            end else begin
              rem_run.done <= 1'b1;
              rem_run.remainder <= rem_value;
            end
            rem_last <= rem_who;
            rem_wait <= $urandom_range(rem_wait_max, 0);
            rem_state <= REM_IDLE;
          end else begin
            rem_left <= rem_left - 1;
          end
        end
      endcase
    end
  end

  // Bookkeeping
  int cycle = 0;
  int cycle_limit = 400_000;
  int failures = 0;
  longint checks = 0;
  int list_reads = 0;
  int table_reads = 0;
  int list_id = 0;
  string test;

  port_log plog;
  port_model hyps[$];

  // With +model_only the tests follow the model instead of the port, for dry runs of the model
  bit model_only = 1'b0;
  bit trace_model = 1'b0;
  string trace_last = "";

  function automatic port_mode_e port_mode();
    return model_only ? hyps[0].mode : cfg.mode;
  endfunction

  function automatic logic port_bank();
    return model_only ? hyps[0].run_bank : cfg.run_bank;
  endfunction

  function automatic logic port_pending();
    return model_only ? hyps[0].pend != null : cfg.pending;
  endfunction

  function automatic void fail(input string what);
    failures++;
    $error("%s", what);
    if (failures >= MAX_ERRORS) begin
      $display("TEST FAILED: %s, %0d errors", test, failures);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void expect_that(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Register shadows, applied in the next cycle
  bit sh_enable = 1'b0;
  logic [MASK_W-1:0] sh_safe = '0;
  bank_param_t sh_bank[NUM_BANKS];
  longint sh_change_sec = 0;
  longint sh_change_ns = 0;
  bit sh_cancel = 1'b0;
  bit sh_pstart = 1'b0;
  sched_list sh_plist;
  bank_facts_t sh_facts[NUM_BANKS];
  logic [RUN_W-1:0] sh_longest[NUM_BANKS][NUM_VCS];

  // Time source
  longint gen_sec = 1000;
  longint gen_ns = 0;
  int gen_acc = 0;
  bit gen_prev_valid = 1'b0;
  longint gen_prev_bus = 0;
  bit gen_prev_bad = 1'b0;
  int req_invalid = 0;
  bit req_jump = 1'b0;
  longint req_jump_sec = 0;
  longint req_jump_ns = 0;
  int req_extra = 0;
  bit req_bad_ns = 1'b0;
  longint req_sec_step = 0;
  int req_hold = 0;
  int noise_pct = 0;
  bit prev_jump = 1'b1;
  sec_cmp_t prev_cmp;

  function automatic sec_cmp_t compare_sec(input longint sec, input longint change);
    sec_cmp_t flags;
    longint e;
    e = sec - change;
    flags.gt0 = e > 0;
    flags.eq0 = e == 0;
    flags.gt1 = e > 1;
    flags.eq1 = e == 1;
    flags.eqm1 = e == -1;
    return flags;
  endfunction

  // Next sample of the time bus, logged for cycle c
  task automatic drive_time(input int c);
    int i;
    int adv;
    bit valid;
    bit bad;
    longint bus_ns;
    bit jump;
    longint step;
    i = plog.at(c);

    gen_acc += 5;
    adv = gen_acc / 3;
    gen_acc = gen_acc % 3;
    if (req_hold > 0) begin
      adv = 0;
      req_hold--;
    end else if (noise_pct > 0 && $urandom_range(99) < noise_pct) begin
      adv = $urandom_range(7, 0);
    end
    adv += req_extra;
    if (adv > MOTION_MAX) adv = MOTION_MAX;
    req_extra = 0;
    gen_ns += adv;
    if (gen_ns >= NS_SEC) begin
      gen_ns -= NS_SEC;
      gen_sec++;
    end
    gen_sec += req_sec_step;
    plog.sec_step[i] = req_sec_step != 0;
    req_sec_step = 0;
    if (req_jump) begin
      gen_sec = req_jump_sec;
      gen_ns = req_jump_ns;
      req_jump = 1'b0;
    end
    valid = req_invalid == 0;
    if (req_invalid > 0) req_invalid--;
    bad = req_bad_ns;
    req_bad_ns = 1'b0;
    bus_ns = bad ? NS_SEC + $urandom_range(1000, 0) : gen_ns;
    step = wrap_ns(bus_ns - gen_prev_bus);
    jump = !valid || !gen_prev_valid || bad || gen_prev_bad || step > MOTION_MAX;

    plog.smp_valid[i] = valid;
    plog.smp_jump[i] = jump;
    plog.smp_sec[i] = gen_sec;
    plog.smp_ns[i] = bus_ns;
    plog.cum[i] = (c > 0 ? plog.cum[plog.at(c-1)] : 0) + (jump ? 0 : step);
    plog.last_jump[i] = jump ? c : (c > 0 ? plog.last_jump[plog.at(c-1)] : -1);
    plog.last_cycle = c;

    sample.valid = valid;
    sample.ns = bus_ns[NS_W-1:0];
    sample.jump = prev_jump;
    for (int p = 0; p < NUM_PORTS; p++) sample.sec_cmp[p] = sec_cmp_t'(5'($urandom));
    sample.sec_cmp[PORT_INDEX] = prev_cmp;
    for (int p = 0; p < NUM_PORTS; p++) sample.change_sec[p] = SEC_W'(sh_change_sec);

    prev_jump = jump;
    prev_cmp = compare_sec(gen_sec, sh_change_sec);
    gen_prev_valid = valid;
    gen_prev_bus = bus_ns;
    gen_prev_bad = bad;
  endtask

  // Register and commit inputs of cycle c
  task automatic drive_regs(input int c);
    int i;
    i = plog.at(c);
    cfg.enable = sh_enable;
    cfg.safe_mask = sh_safe;
    for (int b = 0; b < NUM_BANKS; b++) begin
      cfg.bank[b] = sh_bank[b];
      commit.facts[b] = sh_facts[b];
      for (int v = 0; v < NUM_VCS; v++) commit.longest[b][v] = sh_longest[b][v];
    end
    cfg.change_ns = NS_W'(sh_change_ns);
    cfg.cancel_req = sh_cancel;
    cfg.commit_req = 1'b0;
    commit.pending_start = sh_pstart;

    plog.enable[i] = sh_enable;
    plog.cancel[i] = sh_cancel;
    plog.safe_mask[i] = sh_safe;
    plog.pstart[i] = sh_pstart;
    plog.plist[i] = sh_pstart ? sh_plist : null;
    plog.pchg_sec[i] = sh_change_sec;
    plog.pchg_ns[i] = sh_change_ns;
    sh_cancel = 1'b0;
    sh_pstart = 1'b0;
  endtask

  // Remainder handshakes as the port sees them
  bit rem_waiting[2];
  int rem_rise[2];
  int rem_withdrawn = 0;
  longint rem_op_dividend[2];
  longint rem_op_divisor[2];
  int rem_op_rise[2];
  int rem_op_ack[2];

  task automatic observe_rem(input int c, input int client, input logic req, input logic ack,
                             input logic done, input logic [REM_W-1:0] dividend,
                             input logic [REM_W-1:0] divisor);
    int i;
    i = plog.at(c);
    plog.done[client][i] = 1'b0;
    if (rem_waiting[client] && !req) begin
      rem_waiting[client] = 1'b0;
      rem_withdrawn++;
    end
    if (req && !rem_waiting[client]) begin
      rem_waiting[client] = 1'b1;
      rem_rise[client] = c;
    end
    if (req && ack) begin
      rem_waiting[client] = 1'b0;
      rem_op_dividend[client] = dividend;
      rem_op_divisor[client] = divisor;
      rem_op_rise[client] = rem_rise[client];
      rem_op_ack[client] = c;
      expect_that(dividend < NS_SEC, $sformatf("cycle %0d: dividend %0d not below 10^9", c,
                                               dividend));
      expect_that(divisor >= CYCLE_MIN && divisor <= CYCLE_MAX && NS_SEC % divisor == 0,
                  $sformatf("cycle %0d: divisor %0d is no cycle time", c, divisor));
    end
    if (done) begin
      plog.done[client][i] = 1'b1;
      plog.dividend[client][i] = rem_op_dividend[client];
      plog.divisor[client][i] = rem_op_divisor[client];
      plog.rise[client][i] = rem_op_rise[client];
      plog.ack[client][i] = rem_op_ack[client];
    end
  endtask

  // In dry runs the testbench asks for the anchors that the model waits on
  int dry_ack[2] = '{-1, -1};
  int dry_done[2] = '{-1, -1};

  task automatic dry_anchor(input int c, input int client);
    int i;
    anchor_e state;
    sched_list grid;
    i = plog.at(c);
    state = client == CLIENT_RUN ? hyps[0].run_anchor : hyps[0].pend_anchor;
    grid = client == CLIENT_RUN ? hyps[0].run : hyps[0].pend;
    if (dry_ack[client] < 0 && state == ANCHOR_WAIT && !hyps[0].in_jump) begin
      rem_op_rise[client] = c;
      dry_ack[client] = c + $urandom_range(rem_wait_max, 0);
    end
    if (c == dry_ack[client]) begin
      rem_op_ack[client] = c;
      rem_op_divisor[client] = grid == null ? 1 : grid.cycle;
      rem_op_dividend[client] = grid == null ? 0 : wrap_ns(plog.smp_ns[i] - grid.phase);
      dry_done[client] = c + $urandom_range(rem_lat_max + 1, rem_lat_min + 1);
    end
    if (c == dry_done[client]) begin
      plog.done[client][i] = 1'b1;
      plog.dividend[client][i] = rem_op_dividend[client];
      plog.divisor[client][i] = rem_op_divisor[client];
      plog.rise[client][i] = rem_op_rise[client];
      plog.ack[client][i] = rem_op_ack[client];
      dry_ack[client] = -1;
      dry_done[client] = -1;
    end
  endtask

  task automatic observe(input int c);
    int i;
    i = plog.at(c);
    plog.gate[i] = gate.gate;
    plog.mode[i] = int'(cfg.mode);
    plog.entry[i] = int'(cfg.entry);
    plog.pending[i] = cfg.pending;
    plog.run_bank[i] = cfg.run_bank;
    plog.swap[i] = cfg.swap === 1'b1;
    plog.jump[i] = cfg.jump === 1'b1;
    plog.grant_en[i] = gate.grant_en;
    plog.fit_en[i] = gate.fit_en;
    plog.drop_en[i] = gate.drop_en;
    plog.run_shift[i] = int'(gate.run_shift);
    for (int v = 0; v < MAX_VCS; v++) begin
      plog.window[i][v] = v < NUM_VCS ? longint'(gate.window[v]) : 0;
      plog.longest[i][v] = v < NUM_VCS ? int'(gate.longest[v]) : 0;
    end
    observe_rem(c, CLIENT_RUN, rem_run.req, rem_run.ack, rem_run.done, rem_run.dividend,
                rem_run.divisor);
    observe_rem(c, CLIENT_PEND, rem_pend.req, rem_pend.ack, rem_pend.done, rem_pend.dividend,
                rem_pend.divisor);
    if (model_only) begin
      dry_anchor(c, CLIENT_RUN);
      dry_anchor(c, CLIENT_PEND);
    end
    if (list_rd.req === 1'b1) begin
      list_reads++;
      expect_that(!list_rd.we, $sformatf("cycle %0d: port engine writes the list RAM", c));
    end
    if (table_rd.req === 1'b1) begin
      table_reads++;
      expect_that(!table_rd.we, $sformatf("cycle %0d: port engine writes the run table", c));
    end
    if (c >= CHECK_FROM) begin
      expect_that(!$isunknown(gate.gate) && !$isunknown(cfg.mode) && !$isunknown(gate.grant_en)
                  && !$isunknown(gate.fit_en) && !$isunknown(gate.drop_en),
                  $sformatf("cycle %0d: unknown gate or mode", c));
    end
  endtask

  // Model: every hypothesis steps, forks where the port may take either way, and
  // survives only while the port matches it
  function automatic void model_step(input int s);
    port_model grown[$];
    port_model live[$];
    string seen[$];
    foreach (hyps[h]) begin
      port_model work[$];
      hyps[h].resume_phase = 0;
      work.push_back(hyps[h]);
      while (work.size() > 0) begin
        port_model m;
        m = work.pop_front();
        m.step(s, m.resume_phase);
        foreach (m.forks[f]) work.push_back(m.forks[f]);
        m.forks.delete();
        grown.push_back(m);
      end
    end
    if (grown.size() > MAX_HYPOTHESES) begin
      $display("TEST FAILED: %s, %0d model hypotheses at cycle %0d", test, grown.size(), s);
      $fatal(1, "model hypotheses overflow");
    end
    foreach (grown[h]) begin
      grown[h].check(s);
      if (!grown[h].failed) live.push_back(grown[h]);
      else if (trace_model)
        $display("model %0d: hypothesis (%s) out: %s", s,
                 grown[h].choices.size() ? grown[h].choices[$] : "none", grown[h].errors[0]);
    end
    if (live.size() == 0) begin
      port_model m;
      m = grown[0];
      foreach (m.errors[k]) fail(m.errors[k]);
      if (grown.size() > 1) begin
        for (int h = 1; h < grown.size(); h++) begin
          foreach (grown[h].errors[k])
            $display("  other hypothesis (%s): %s",
                     grown[h].choices.size() ? grown[h].choices[$] : "none", grown[h].errors[k]);
        end
      end
      m.errors.delete();
      m.failed = 1'b0;
      live.push_back(m);
    end
    hyps.delete();
    foreach (live[h]) begin
      string key;
      bit dup;
      key = live[h].signature(s);
      dup = 1'b0;
      foreach (seen[k]) if (seen[k] == key) dup = 1'b1;
      if (!dup) begin
        seen.push_back(key);
        hyps.push_back(live[h]);
      end
    end
    if (trace_model) begin
      string line;
      line = $sformatf("%s entry %0d gate %b pending %0b bank %0d anchors %s/%s hypotheses %0d",
                       hyps[0].mode.name(), hyps[0].entry, hyps[0].gate, hyps[0].pend != null,
                       hyps[0].run_bank, hyps[0].run_anchor.name(), hyps[0].pend_anchor.name(),
                       hyps.size());
      if (line != trace_last)
        $display("model %0d ns %0d.%09d: %s", s, plog.smp_sec[plog.at(s)], plog.smp_ns[plog.at(s)],
                 line);
      trace_last = line;
    end
  endfunction

  // Every cycle's stimulus, observation and model step. The test program changes the
  // shadows and requests between cycles and waits with tick().
  bit cycles_on = 1'b0;

  always begin : cycle_loop
    @(posedge clk);
    if (cycles_on) begin
      #1;
      cycle++;
      drive_time(cycle);
      drive_regs(cycle);
      #2;
      observe(cycle);
      if (cycle > MODEL_LAG) model_step(cycle - MODEL_LAG);
      if (cycle > cycle_limit) begin
        $display("TEST FAILED: %s, watchdog at %0d cycles", test, cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  task automatic tick();
    @(posedge clk);
    #4;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  // Waits on the port's own status; a wait that runs out fails the test
  task automatic wait_mode(input port_mode_e mode, input int limit);
    int start;
    start = cycle;
    while (port_mode() !== mode) begin
      if (cycle - start > limit) begin
        fail($sformatf("cycle %0d: no %s within %0d cycles", cycle, mode.name(), limit));
        return;
      end
      tick();
    end
  endtask

  task automatic wait_swap(input int limit);
    int start;
    bit bank;
    start = cycle;
    bank = port_bank();
    while (port_bank() === bank) begin
      if (cycle - start > limit) begin
        fail($sformatf("cycle %0d: no swap within %0d cycles", cycle, limit));
        return;
      end
      tick();
    end
  endtask

  task automatic wait_idle_commit(input int limit);
    int start;
    start = cycle;
    while (port_pending() === 1'b1) begin
      if (cycle - start > limit) begin
        fail($sformatf("cycle %0d: commit still pending after %0d cycles", cycle, limit));
        return;
      end
      tick();
    end
  endtask

  // Lists
  function automatic sched_list new_list(input longint cycle_ns, input longint phase, input int length,
                                         input int shift);
    sched_list l;
    list_id++;
    l = new(list_id, NUM_VCS, cycle_ns, phase, length, shift);
    return l;
  endfunction

  function automatic logic [MASK_W-1:0] random_mask();
    logic [MASK_W-1:0] m;
    m = MASK_W'($urandom);
    // Keep one VC open in most entries, so that some runs cross entries
    if ($urandom_range(3) != 0) m[0] = 1'b1;
    return m;
  endfunction

  function automatic sched_list random_list(input longint cycle_ns, input int length);
    sched_list l;
    longint left;
    int n;
    n = length > LIST_DEPTH ? LIST_DEPTH : length;
    l = new_list(cycle_ns, $urandom_range(int'(cycle_ns - 1), 0), n, $urandom_range(4, 0));
    left = cycle_ns;
    for (int k = 0; k < n; k++) begin
      longint span;
      case ($urandom_range(9))
        0: span = $urandom_range(31, 0);
        1: span = $urandom_range(40, 32);
        default: span = $urandom_range(int'(2 * cycle_ns / n) + 40, 20);
      endcase
      l.set_entry(k, random_mask(), span);
    end
    return l;
  endfunction

  // Edit bank contents and the commit unit's pending start
  task automatic commit_list(input sched_list l, input longint change_sec, input longint change_ns);
    int b;
    int waited;
    bank_param_t p;
    waited = 0;
    while ((port_pending() === 1'b1 || port_mode() === MODE_DISABLED) && waited < MODEL_LAG + 4) begin
      tick();
      waited++;
    end
    if (port_pending() === 1'b1 || port_mode() === MODE_DISABLED) begin
      fail($sformatf("cycle %0d: testbench commits while pending or disabled", cycle));
      return;
    end
    b = port_bank() ? 0 : 1;
    l.build();
    for (int k = 0; k < LIST_DEPTH; k++) begin
      logic [ENTRY_BITS-1:0] word;
      word = k < l.length ? l.entry_word(k) : ENTRY_BITS'($urandom);
      list_mem[b*LIST_WORDS+k/2][ENTRY_BITS*(k%2)+:ENTRY_BITS] = word;
      table_mem[b*LIST_DEPTH+k] = k <= l.last ? TABLE_W'(l.table_row(k)) : TABLE_W'({$urandom, $urandom});
    end
    p.cycle = NS_W'(l.cycle);
    p.phase = NS_W'(l.phase);
    p.length = LENGTH_W'(l.length);
    p.run_shift = RUN_SHIFT_W'(l.shift);
    sh_bank[b] = p;
    sh_facts[b].last = ENTRY_W'(l.last);
    sh_facts[b].last_interval = NS_W'(l.span[l.last]);
    for (int v = 0; v < NUM_VCS; v++) sh_longest[b][v] = RUN_W'(l.longest[v]);
    sh_change_sec = change_sec;
    sh_change_ns = change_ns;
    run($urandom_range(6, 2));
    sh_pstart = 1'b1;
    sh_plist = l;
    tick();
  endtask

  // Software edits of the edit bank while no commit is pending
  task automatic scribble_edit_bank();
    int b;
    if (port_pending() === 1'b1) return;
    b = port_bank() ? 0 : 1;
    for (int w = 0; w < LIST_WORDS; w++) list_mem[b*LIST_WORDS+w] = {$urandom, $urandom};
    sh_bank[b].cycle = NS_W'($urandom);
    sh_bank[b].phase = NS_W'($urandom);
    sh_bank[b].length = LENGTH_W'($urandom);
    sh_bank[b].run_shift = RUN_SHIFT_W'($urandom);
    sh_change_ns = $urandom_range(999_999_999, 0);
  endtask

  task automatic cancel();
    sh_cancel = 1'b1;
    tick();
  endtask

  task automatic set_enable(input bit on);
    sh_enable = on;
    tick();
  endtask

  // Time requests, taken by the next sample
  task automatic time_jump(input longint sec, input longint ns);
    req_jump = 1'b1;
    req_jump_sec = sec;
    req_jump_ns = ns;
    tick();
  endtask

  task automatic time_jump_by(input longint delta);
    longint t;
    t = gen_ns + delta;
    time_jump(gen_sec + (t >= 0 ? t / NS_SEC : -1 + (t + 1) / NS_SEC), wrap_ns(t));
  endtask

  task automatic time_invalid(input int cycles);
    req_invalid = cycles;
    tick();
  endtask

  task automatic time_bad_ns();
    req_bad_ns = 1'b1;
    tick();
  endtask

  task automatic time_sec_step(input longint delta);
    req_sec_step = delta;
    tick();
  endtask

  // Time that lies ns_ahead past the latest sample
  function automatic void time_ahead(input longint ns_ahead, output longint sec, output longint ns);
    longint t;
    t = gen_ns + ns_ahead;
    sec = gen_sec + (t >= 0 ? t / NS_SEC : -1 + (t + 1) / NS_SEC);
    ns = wrap_ns(t);
  endfunction

  // First grid start at least min_ahead past the latest sample
  function automatic void grid_start_ahead(input sched_list l, input longint min_ahead,
                                           output longint sec, output longint ns);
    longint t;
    longint r;
    t = gen_ns + min_ahead;
    r = (l.phase - t) % l.cycle;
    if (r < 0) r += l.cycle;
    time_ahead(min_ahead + r, sec, ns);
  endfunction

  // Runs until the latest sample lies at offset from a time, then one more cycle
  task automatic run_until_near(input longint sec, input longint ns, input longint offset,
                                input int limit);
    int start;
    start = cycle;
    while (gen_sec < sec || (gen_sec == sec && gen_ns < ns + offset)) begin
      if (cycle - start > limit) begin
        fail($sformatf("cycle %0d: time did not reach %0d.%09d", cycle, sec, ns));
        return;
      end
      tick();
    end
  endtask

  task automatic reset_block();
    plog = new(NUM_VCS);
    hyps.delete();
    begin
      port_model m;
      m = new(plog, NUM_VCS, model_only ? 1 << 30 : CHECK_FROM);
      hyps.push_back(m);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      sh_bank[b] = '0;
      sh_facts[b] = '0;
      for (int v = 0; v < NUM_VCS; v++) sh_longest[b][v] = '0;
    end
    for (int w = 0; w < 2 * LIST_WORDS; w++) list_mem[w] = {$urandom, $urandom};
    for (int k = 0; k < 2 * LIST_DEPTH; k++) table_mem[k] = TABLE_W'({$urandom, $urandom});
    sh_safe = MASK_W'($urandom);
    gen_sec = 48'h1234_5678_9A;
    gen_ns = $urandom_range(999_000_000, 0);
    prev_cmp = '0;
    rst = 1'b1;
    run(4);
    rst = 1'b0;
    run(6);
  endtask

  // Waits for the model to finish the last cycles, then the counts that need the whole run
  task automatic finish();
    port_model m;
    int bound;
    run(MODEL_LAG + 12);
    m = hyps[0];
    bound = m.entries_started + 2 * m.list_events + 4;
    expect_that(list_reads <= bound,
                $sformatf("list RAM reads %0d above one per started entry (%0d entries, %0d list starts)",
                          list_reads, m.entries_started, m.list_events));
    expect_that(table_reads <= 2 * m.entries_started + 4 * m.list_events + 4,
                $sformatf("run table reads %0d for %0d started entries", table_reads,
                          m.entries_started));
    foreach (m.choices[k]) $display("model choice: %s", m.choices[k]);
    $display("%s: %0d cycles, %0d gate checks, %0d window checks (%0d from an earlier sample's time), %0d window bounds, %0d swaps, %0d resumptions, %0d entries, %0d list reads, %0d hypotheses at the end",
             test, cycle, m.gate_checks, m.window_checks, m.rebased_windows, m.window_bounds, m.swaps,
             m.resumptions, m.entries_started, list_reads, hyps.size());
    $display("%s: %0d drop hold checks, %0d longest run checks, %0d at a swap to other runs, %0d remainder requests withdrawn",
             test, m.hold_checks, m.run_checks, m.run_switches, rem_withdrawn);
  endtask

  `include "egress_port_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "single_list";
    void'($value$plusargs("cycles=%d", cycle_limit));
    model_only = $test$plusargs("model_only");
    trace_model = $test$plusargs("trace_model");
    sample.valid = 1'b0;
    sample.ns = '0;
    sample.jump = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      sample.sec_cmp[p] = '0;
      sample.change_sec[p] = '0;
    end
    cycles_on = 1'b1;
    reset_block();
    run_test(test);
    finish();
    if (failures == 0) $display("TEST PASSED: %s, %0d checks", test, checks);
    else $display("TEST FAILED: %s, %0d errors", test, failures);
    $finish;
  end

endmodule
