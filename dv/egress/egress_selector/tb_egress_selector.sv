// Unit testbench of the egress frame selector against its reference model
module tb_egress_selector #(
    parameter int NUM_VCS = 8
);
  import dnd_egress_pkg::*;

  localparam int LOG = 64;
  localparam int MAX_ERRORS = 20;
  localparam int CHECK_FROM = 4;
  localparam int PULSE_SLACK = 2;
  localparam int CFG_SETTLE = 5;
  localparam int RUN_AGE = 3;
  localparam int QUEUE_MAX = 8;
  localparam longint MARGIN = longint'(64) << 8;
  localparam longint DROP_LAG = longint'(32) << 8;
  localparam longint NS_UNIT = 256;

  typedef enum int {
    OUT_NONE,
    OUT_GRANT,
    OUT_DROP
  } out_e;

  typedef struct {
    out_e kind;
    int   vc;
  } choice_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = !clk;

  logic [NUM_VCS-1:0] head_valid;
  logic [NUM_VCS-1:0][FRAME_LEN_W-1:0] head_len;
  logic [NUM_VCS-1:0] next_valid;
  logic [NUM_VCS-1:0][FRAME_LEN_W-1:0] next_len;
  logic grant_valid;
  logic [VC_W-1:0] grant_vc;
  logic grant_drop;
  logic link_ready;
  logic link_done;
  logic [RATE_W-1:0] link_rate;

  dnd_egress_gate_if #(.NUM_VCS(NUM_VCS)) gate ();
  dnd_egress_sel_cfg_if #(.NUM_VCS(NUM_VCS)) cfg ();

  dnd_egress_selector #(
      .NUM_VCS(NUM_VCS)
  ) u_selector (
      .clk        (clk),
      .rst        (rst),
      .head_valid (head_valid),
      .head_len   (head_len),
      .next_valid (next_valid),
      .next_len   (next_len),
      .grant_valid(grant_valid),
      .grant_vc   (grant_vc),
      .grant_drop (grant_drop),
      .link_ready (link_ready),
      .link_done  (link_done),
      .link_rate  (link_rate),
      .gate       (gate.selector),
      .cfg        (cfg.selector)
  );

  // Bookkeeping
  int cycle = 0;
  int cycle_limit = 200_000;
  int failures = 0;
  longint checks = 0;
  string test;
  int grants_total = 0;
  int drops_total = 0;
  int overruns_total = 0;
  int grants_by_vc[MAX_VCS];
  int exact_cycles = 0;
  int loose_cycles = 0;
  int ready_full_cycles = 0;
  int stray_dones = 0;
  int heads_withdrawn = 0;
  int trace_from = -1;
  int trace_to = -1;

  function automatic void fail(input string what);
    failures++;
    $error("cycle %0d: %s", cycle, what);
    if (failures >= MAX_ERRORS) begin
      $display("TEST FAILED: %s, %0d errors", test, failures);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void expect_that(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Inputs and outputs of the last LOG cycles
  bit r_hv[LOG][MAX_VCS];
  int r_hl[LOG][MAX_VCS];
  int r_hid[LOG][MAX_VCS];
  bit r_nv[LOG][MAX_VCS];
  int r_nl[LOG][MAX_VCS];
  int r_nid[LOG][MAX_VCS];
  bit r_ready[LOG];
  bit r_done[LOG];
  int r_rate[LOG];
  bit r_gate[LOG][MAX_VCS];
  bit r_grant_en[LOG];
  bit r_fit_en[LOG];
  bit r_drop_en[LOG];
  longint r_window[LOG][MAX_VCS];
  int r_longest[LOG][MAX_VCS];
  int r_shift[LOG];
  longint r_byte_time[LOG][NUM_RATES];
  longint r_overhead[LOG];
  int r_prio[LOG][MAX_VCS];
  int r_inflight[LOG];
  out_e r_out[LOG];
  int r_out_vc[LOG];

  function automatic int at(input int c);
    return c & (LOG - 1);
  endfunction

  // Queues: frames per VC as length and identity
  int q_len[MAX_VCS][$];
  int q_id[MAX_VCS][$];
  int frame_id = 0;
  int hidden_until[MAX_VCS];
  int arrive_pct[MAX_VCS];
  int backlog[MAX_VCS];
  int len_max = 256;
  int len_min = 1;

  // Link
  int link_ready_pct = 100;
  int link_delay_min = 1;
  int link_delay_max = 8;
  int link_due[$];
  bit fault_ready_full = 1'b0;
  int fault_done_pct = 0;

  // Gates: open time left per VC in ns, and the mode enables
  longint now_ns = 0;
  int now_acc = 0;
  longint open_left[MAX_VCS];
  longint closed_left[MAX_VCS];
  longint open_min = 200;
  longint open_max = 6000;
  longint closed_max = 2000;
  int window_slack_max = 40;
  bit sh_grant_en = 1'b1;
  bit sh_fit_en = 1'b1;
  bit sh_drop_en = 1'b0;
  int sh_longest[MAX_VCS];
  int sh_shift = 0;
  bit always_open = 1'b0;
  bit long_window = 1'b0;
  longint window_fixed[MAX_VCS];

  // Registers
  longint sh_byte_time[NUM_RATES];
  longint sh_overhead = 0;
  int sh_prio[MAX_VCS];
  int sh_rate = 0;

  // Model state
  int last_vc;
  int fl_vc[$];
  bit fl_closed[$];
  int seen_since[int];
  choice_t cands[$];
  int exp_granted[MAX_VCS][$];
  int exp_drop[$];
  int exp_overrun[$];
  bit taken[int];

  function automatic longint duration(input int len, input int c);
    int i;
    i = at(c);
    return longint'(len) * r_byte_time[i][r_rate[i]] + (r_overhead[i] << BYTE_FRAC_W);
  endfunction

  function automatic longint duration_cfg(input int len, input int rate, input int c);
    int i;
    i = at(c);
    return longint'(len) * r_byte_time[i][rate] + (r_overhead[i] << BYTE_FRAC_W);
  endfunction

  // Fit margin, window lag and one run unit
  function automatic longint drop_margin(input int shift);
    return MARGIN + DROP_LAG + ((longint'(1) << shift) << BYTE_FRAC_W);
  endfunction

  function automatic bit rate_hold(input int g);
    return r_rate[at(g)] != r_rate[at(g-1)] || r_rate[at(g-1)] != r_rate[at(g-2)];
  endfunction

  function automatic bit same_cfg(input int a, input int b);
    if (r_overhead[at(a)] != r_overhead[at(b)]) return 1'b0;
    for (int k = 0; k < NUM_RATES; k++) if (r_byte_time[at(a)][k] != r_byte_time[at(b)][k]) return 1'b0;
    for (int v = 0; v < NUM_VCS; v++) if (r_prio[at(a)][v] != r_prio[at(b)][v]) return 1'b0;
    return 1'b1;
  endfunction

  // What VC v may do in cycle r + 1 as ranked in cycle r, under one reading of the timing
  function automatic out_e vc_kind(input int r, input int v, input int cfg_cycle,
                                   input bit fit_late, input bit full_excludes,
                                   input int run_cycle);
    int i;
    int ic;
    int il;
    int inflight_next;
    bit valid;
    int len;
    int id;
    bit own;
    longint own_dur;
    longint used_dur;
    bit drop_ok;
    bit fit_ok;
    bit fit_on;
    i = at(r);
    ic = at(cfg_cycle);
    il = at(run_cycle);
    inflight_next = r_inflight[i] + (r_out[i] == OUT_GRANT ? 1 : 0)
        - (r_done[i] && r_inflight[i] > 0 ? 1 : 0);

    // A VC that goes in cycle r shows its second frame next
    if (r_out[i] != OUT_NONE && r_out_vc[i] == v) begin
      valid = r_nv[i][v];
      len = r_nl[i][v];
      id = r_nid[i][v];
    end else begin
      valid = r_hv[i][v];
      len = r_hl[i][v];
      id = r_hid[i][v];
    end
    if (!valid) return OUT_NONE;
    own = seen_since.exists(id) && seen_since[id] <= r - 3;
    own_dur = longint'(len) * r_byte_time[ic][r_rate[i]] + (r_overhead[ic] << BYTE_FRAC_W);
    used_dur = own ? own_dur
        : longint'(MAX_FRAME_LEN) * r_byte_time[ic][r_rate[i]] + (r_overhead[ic] << BYTE_FRAC_W);
    drop_ok = r_drop_en[i] && own && r_longest[il][v] != 0 && r_longest[il][v] != RUN_SAT
        && own_dur + drop_margin(r_shift[il])
        > ((longint'(r_longest[il][v]) << r_shift[il]) << BYTE_FRAC_W);
    if (drop_ok) return OUT_DROP;
    fit_on = fit_late ? r_fit_en[at(r-1)] : r_fit_en[i];
    fit_ok = !fit_on || used_dur + MARGIN <= (r_window[at(r-1)][v] << BYTE_FRAC_W);
    if (r_gate[i][v] && r_grant_en[i] && fit_ok && (!full_excludes || inflight_next < 4))
      return OUT_GRANT;
    return OUT_NONE;
  endfunction

  function automatic bit same_runs(input int a, input int b);
    if (r_shift[at(a)] != r_shift[at(b)]) return 1'b0;
    for (int v = 0; v < NUM_VCS; v++) if (r_longest[at(a)][v] != r_longest[at(b)][v]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit same_durations(input int a, input int b);
    if (r_overhead[at(a)] != r_overhead[at(b)]) return 1'b0;
    for (int k = 0; k < NUM_RATES; k++) if (r_byte_time[at(a)][k] != r_byte_time[at(b)][k]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit same_priorities(input int a, input int b);
    for (int v = 0; v < NUM_VCS; v++) if (r_prio[at(a)][v] != r_prio[at(b)][v]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void add_choice(input out_e kind, input int vc);
    choice_t c;
    c.kind = kind;
    c.vc = kind == OUT_NONE ? -1 : vc;
    foreach (cands[k]) if (cands[k].kind == c.kind && cands[k].vc == c.vc) return;
    cands.push_back(c);
  endfunction

  // Every winner that an open point of the timing allows: fit_en of the ranking cycle or of
  // the window's, and a full in-flight queue in the ranking or only at the grant. Durations
  // within CFG_SETTLE cycles of a register change and longest runs up to RUN_AGE old may
  // differ from VC to VC, so a VC may win while every VC above it can still be ineligible.
  function automatic void rank_all(input int r);
    int dur_cycles[$];
    int run_cycles[$];
    int prio_cycles[$];
    cands.delete();
    for (int age = 0; age <= CFG_SETTLE; age++)
      if (age == 0 || !same_durations(r - age, r - age + 1)) dur_cycles.push_back(r - age);
    for (int age = 0; age <= RUN_AGE; age++)
      if (age == 0 || !same_runs(r - age, r - age + 1)) run_cycles.push_back(r - age);
    for (int age = 0; age <= CFG_SETTLE; age++)
      if (age == 0 || !same_priorities(r - age, r - age + 1)) prio_cycles.push_back(r - age);
    foreach (prio_cycles[p]) begin
      for (int late = 0; late < 2; late++) begin
        if (late && r_fit_en[at(r)] == r_fit_en[at(r-1)]) continue;
        for (int full = 0; full < 2; full++) begin
          bit stopped;
          stopped = 1'b0;
          for (int level = 7; level >= 0 && !stopped; level--) begin
            for (int step = 1; step <= NUM_VCS && !stopped; step++) begin
              int v;
              bit every;
              v = (last_vc + step) % NUM_VCS;
              if (r_prio[at(prio_cycles[p])][v] != level) continue;
              every = 1'b1;
              foreach (dur_cycles[d]) begin
                foreach (run_cycles[u]) begin
                  out_e kind;
                  kind = vc_kind(r, v, dur_cycles[d], late, full, run_cycles[u]);
                  if (kind == OUT_NONE) every = 1'b0;
                  else add_choice(kind, v);
                end
              end
              if (every) stopped = 1'b1;
            end
          end
          if (!stopped) add_choice(OUT_NONE, -1);
        end
      end
    end
  endfunction

  function automatic string out_text(input out_e kind, input int vc);
    case (kind)
      OUT_GRANT: return $sformatf("grant of VC %0d", vc);
      OUT_DROP: return $sformatf("drop of VC %0d", vc);
      default: return "nothing";
    endcase
  endfunction

  // Check of cycle g's output against the winners ranked in g - 1
  function automatic void check_output(input int g);
    int i;
    out_e allowed_kind[$];
    int allowed_vc[$];
    bit ok;
    string text;
    i = at(g);
    foreach (cands[k]) begin
      out_e kind;
      int v;
      kind = OUT_NONE;
      v = cands[k].vc;
      // The go rule names neither enable of the grant cycle, so a winner may or may not
      // still go in the cycle its enable falls
      if (cands[k].kind == OUT_DROP && r_hv[i][v] && !rate_hold(g)) begin
        kind = OUT_DROP;
        if (!r_drop_en[i]) begin
          allowed_kind.push_back(OUT_NONE);
          allowed_vc.push_back(-1);
        end
      end
      if (cands[k].kind == OUT_GRANT && r_hv[i][v] && r_gate[i][v] && r_ready[i]
          && r_inflight[i] < 4 && !rate_hold(g)) begin
        kind = OUT_GRANT;
        if (!r_grant_en[i]) begin
          allowed_kind.push_back(OUT_NONE);
          allowed_vc.push_back(-1);
        end
      end
      allowed_kind.push_back(kind);
      allowed_vc.push_back(kind == OUT_NONE ? -1 : v);
    end
    if (cands.size() == 0) begin
      allowed_kind.push_back(OUT_NONE);
      allowed_vc.push_back(-1);
    end
    ok = 1'b0;
    text = "";
    foreach (allowed_kind[k]) begin
      if (allowed_kind[k] == r_out[i] && (r_out[i] == OUT_NONE || allowed_vc[k] == r_out_vc[i]))
        ok = 1'b1;
      text = {text, k ? " or " : "", out_text(allowed_kind[k], allowed_vc[k])};
    end
    checks++;
    begin
      bit several;
      several = 1'b0;
      foreach (allowed_kind[k])
        if (allowed_kind[k] != allowed_kind[0] || allowed_vc[k] != allowed_vc[0]) several = 1'b1;
      if (several) loose_cycles++;
      else exact_cycles++;
    end
    if (!ok) fail($sformatf("%s, expected %s", out_text(r_out[i], r_out_vc[i]), text));
  endfunction

  // Rules that hold for every grant and drop, whatever the ranking
  function automatic void check_rules(input int g);
    int i;
    int v;
    int id;
    i = at(g);
    if (r_out[i] == OUT_NONE) return;
    v = r_out_vc[i];
    id = r_hid[i][v];
    expect_that(v < NUM_VCS && r_hv[i][v], $sformatf("%s without a head", out_text(r_out[i], v)));
    expect_that(!taken.exists(id), $sformatf("frame %0d of VC %0d taken twice", id, v));
    taken[id] = 1'b1;
    if (r_out[i] == OUT_GRANT) begin
      bit fits;
      expect_that(r_ready[i], $sformatf("grant of VC %0d without link_ready", v));
      expect_that(r_inflight[i] < 4, $sformatf("grant of VC %0d with four frames in flight", v));
      expect_that(r_gate[i][v], $sformatf("grant of VC %0d on a closed gate", v));
      if (r_fit_en[at(g-1)] && r_fit_en[at(g-2)] && same_cfg(g - CFG_SETTLE, g)) begin
        fits = 1'b0;
        for (int k = 1; k <= 3; k++)
          if (duration(r_hl[i][v], g) + MARGIN <= (r_window[at(g-k)][v] << BYTE_FRAC_W)) fits = 1'b1;
        expect_that(fits, $sformatf("grant of VC %0d, %0d bytes, fits none of the windows %0d %0d %0d",
                                    v, r_hl[i][v], r_window[at(g-1)][v], r_window[at(g-2)][v],
                                    r_window[at(g-3)][v]));
      end
    end
  endfunction

  // Frames in flight, overruns and the round-robin pointer after cycle g
  function automatic void update_state(input int g);
    int i;
    i = at(g);
    if (r_ready[i] && r_inflight[i] >= INFLIGHT_DEPTH) ready_full_cycles++;
    if (r_done[i] && fl_vc.size() == 0) stray_dones++;
    for (int v = 0; v < NUM_VCS; v++)
      if (r_hv[at(g-1)][v] && !r_hv[i][v] && !(r_out[at(g-1)] != OUT_NONE && r_out_vc[at(g-1)] == v))
        heads_withdrawn++;
    foreach (fl_vc[k]) if (!r_gate[i][fl_vc[k]]) fl_closed[k] = 1'b1;
    if (r_done[i] && fl_vc.size() > 0) begin
      if (fl_closed[0]) begin
        exp_overrun.push_back(g);
        overruns_total++;
      end
      void'(fl_vc.pop_front());
      void'(fl_closed.pop_front());
    end
    if (r_out[i] == OUT_GRANT) begin
      fl_vc.push_back(r_out_vc[i]);
      fl_closed.push_back(1'b0);
      exp_granted[r_out_vc[i]].push_back(g);
      grants_total++;
      grants_by_vc[r_out_vc[i]]++;
    end
    if (r_out[i] == OUT_DROP) begin
      exp_drop.push_back(g);
      drops_total++;
    end
    if (r_out[i] != OUT_NONE) last_vc = r_out_vc[i];
  endfunction

  function automatic void match_pulse(input bit seen, inout int due[$], input string what);
    if (seen) begin
      if (due.size() > 0 && due[0] >= cycle - PULSE_SLACK) void'(due.pop_front());
      else fail($sformatf("%s pulse without its event", what));
    end
    while (due.size() > 0 && due[0] < cycle - PULSE_SLACK) begin
      fail($sformatf("no %s pulse for the event of cycle %0d", what, due[0]));
      void'(due.pop_front());
    end
  endfunction

  function automatic void check_events();
    for (int v = 0; v < NUM_VCS; v++)
      match_pulse(cfg.granted[v] === 1'b1, exp_granted[v], $sformatf("granted[%0d]", v));
    match_pulse(cfg.drop === 1'b1, exp_drop, "drop");
    match_pulse(cfg.overrun === 1'b1, exp_overrun, "overrun");
  endfunction

  // Frames first seen, as head or second frame, and kept in place since
  function automatic void track_frames(input int c);
    int i;
    int live[int];
    bit rate_change;
    i = at(c);
    rate_change = c > 0 && r_rate[i] != r_rate[at(c-1)];
    for (int v = 0; v < NUM_VCS; v++) begin
      if (r_hv[i][v]) live[r_hid[i][v]] = 1;
      if (r_nv[i][v]) live[r_nid[i][v]] = 1;
    end
    foreach (seen_since[id]) if (!live.exists(id)) seen_since.delete(id);
    foreach (live[id]) if (!seen_since.exists(id) || rate_change) seen_since[id] = c;
  endfunction

  // Stimulus of cycle c
  function automatic void add_frame(input int v);
    frame_id++;
    q_len[v].push_back($urandom_range(len_max, len_min));
    q_id[v].push_back(frame_id);
  endfunction

  task automatic drive_queues(input int c);
    int i;
    i = at(c);
    // Queue pops for the previous cycle's grant or drop
    if (c > 1 && r_out[at(c-1)] != OUT_NONE) begin
      int v;
      v = r_out_vc[at(c-1)];
      if (q_len[v].size() > 0) begin
        void'(q_len[v].pop_front());
        void'(q_id[v].pop_front());
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (q_len[v].size() < QUEUE_MAX && $urandom_range(999) < arrive_pct[v]) add_frame(v);
      while (q_len[v].size() < backlog[v]) add_frame(v);
      r_hv[i][v] = q_len[v].size() > 0 && c >= hidden_until[v];
      r_hl[i][v] = q_len[v].size() > 0 ? q_len[v][0] : $urandom_range(256, 1);
      r_hid[i][v] = q_len[v].size() > 0 && r_hv[i][v] ? q_id[v][0] : -1;
      r_nv[i][v] = q_len[v].size() > 1 && c >= hidden_until[v];
      r_nl[i][v] = q_len[v].size() > 1 ? q_len[v][1] : $urandom_range(256, 1);
      r_nid[i][v] = q_len[v].size() > 1 && r_nv[i][v] ? q_id[v][1] : -2;
      head_valid[v] = r_hv[i][v];
      head_len[v] = FRAME_LEN_W'(r_hl[i][v]);
      next_valid[v] = r_nv[i][v];
      next_len[v] = FRAME_LEN_W'(r_nl[i][v]);
    end
    for (int v = NUM_VCS; v < MAX_VCS; v++) begin
      r_hv[i][v] = 1'b0;
      r_nv[i][v] = 1'b0;
    end
  endtask

  task automatic drive_link(input int c);
    int i;
    bit done;
    i = at(c);
    if (c > 1 && r_out[at(c-1)] == OUT_GRANT) begin
      int due;
      due = c - 1 + $urandom_range(link_delay_max, link_delay_min);
      if (link_due.size() > 0 && due <= link_due[$]) due = link_due[$] + 1;
      link_due.push_back(due);
    end
    link_ready = $urandom_range(99) < link_ready_pct
        && (fault_ready_full || link_due.size() < INFLIGHT_DEPTH);
    done = link_due.size() > 0 && link_due[0] <= c;
    if (done) void'(link_due.pop_front());
    else if (link_due.size() == 0 && fault_done_pct > 0 && $urandom_range(99) < fault_done_pct)
      done = 1'b1;
    link_done = done;
    link_rate = RATE_W'(sh_rate);
    r_done[i] = done;
    r_ready[i] = link_ready;
    r_rate[i] = sh_rate;
  endtask

  task automatic drive_gates(input int c);
    int i;
    int step;
    i = at(c);
    now_acc += 5;
    step = now_acc / 3;
    now_acc %= 3;
    now_ns += step;
    for (int v = 0; v < NUM_VCS; v++) begin
      longint w;
      if (always_open) begin
        open_left[v] = long_window ? 1_000_000 : open_max;
        closed_left[v] = 0;
      end
      if (open_left[v] > 0) begin
        open_left[v] -= step;
        if (open_left[v] <= 0) closed_left[v] = $urandom_range(int'(closed_max), 1);
      end else begin
        closed_left[v] -= step;
        if (closed_left[v] <= 0) open_left[v] = $urandom_range(int'(open_max), int'(open_min));
      end
      r_gate[i][v] = open_left[v] > 0;
      w = open_left[v] - $urandom_range(window_slack_max, 0);
      if (window_fixed[v] >= 0) w = window_fixed[v];
      if (!r_gate[i][v]) w = $urandom_range(2000, 0);
      if (w < 0) w = 0;
      if (w > WINDOW_SAT) w = WINDOW_SAT;
      r_window[i][v] = w;
      r_longest[i][v] = sh_longest[v];
      gate.window[v] = WINDOW_W'(w);
      gate.longest[v] = RUN_W'(sh_longest[v]);
    end
    for (int v = 0; v < NUM_VCS; v++) gate.gate[v] = r_gate[i][v];
    gate.grant_en = sh_grant_en;
    gate.fit_en = sh_fit_en;
    gate.drop_en = sh_drop_en;
    gate.run_shift = RUN_SHIFT_W'(sh_shift);
    r_grant_en[i] = sh_grant_en;
    r_fit_en[i] = sh_fit_en;
    r_drop_en[i] = sh_drop_en;
    r_shift[i] = sh_shift;
  endtask

  task automatic drive_cfg(input int c);
    int i;
    i = at(c);
    for (int k = 0; k < NUM_RATES; k++) begin
      cfg.byte_time[k] = BYTE_TIME_W'(sh_byte_time[k]);
      r_byte_time[i][k] = sh_byte_time[k];
    end
    cfg.overhead = OVERHEAD_W'(sh_overhead);
    r_overhead[i] = sh_overhead;
    for (int v = 0; v < NUM_VCS; v++) begin
      cfg.vc_priority[v] = PRIORITY_W'(sh_prio[v]);
      r_prio[i][v] = sh_prio[v];
    end
  endtask

  function automatic void trace(input int c);
    int i;
    string heads;
    i = at(c);
    heads = "";
    for (int v = 0; v < NUM_VCS; v++)
      heads = {heads, $sformatf(" %0d:%s%0d/%0d,%0d%s w%0d L%0d p%0d", v, r_hv[i][v] ? "" : "-",
                                r_hl[i][v], r_hid[i][v], r_nid[i][v], r_gate[i][v] ? "o" : "c", r_window[i][v],
                                r_longest[i][v], r_prio[i][v])};
    $display("%0d: %s en %0b%0b%0b sh %0d rdy %0b done %0b fl %0d last %0d |%s", c,
             out_text(r_out[i], r_out_vc[i]), r_grant_en[i], r_fit_en[i], r_drop_en[i],
             r_shift[i], r_ready[i], r_done[i], r_inflight[i], last_vc, heads);
  endfunction

  // Every cycle's stimulus, observation and checks. The test program changes the shadows
  // between cycles and waits with tick().
  bit cycles_on = 1'b0;

  always begin : cycle_loop
    int i;
    @(posedge clk);
    if (cycles_on) begin
      #1;
      cycle++;
      i = at(cycle);
      drive_queues(cycle);
      drive_link(cycle);
      drive_gates(cycle);
      drive_cfg(cycle);
      r_inflight[i] = fl_vc.size();
      track_frames(cycle);
      #2;
      if (grant_valid === 1'b1) begin
        r_out[i] = grant_drop === 1'b1 ? OUT_DROP : OUT_GRANT;
        r_out_vc[i] = int'(grant_vc);
      end else begin
        r_out[i] = OUT_NONE;
        r_out_vc[i] = -1;
      end
      if (rst) begin
        r_out[i] = OUT_NONE;
      end else if (cycle >= CHECK_FROM) begin
        expect_that(!$isunknown(grant_valid), "grant_valid unknown");
        check_output(cycle);
        check_rules(cycle);
        check_events();
      end
      if (cycle >= trace_from && cycle <= trace_to) trace(cycle);
      update_state(cycle);
      rank_all(cycle);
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

  task automatic reset_block();
    for (int v = 0; v < MAX_VCS; v++) begin
      q_len[v].delete();
      q_id[v].delete();
      hidden_until[v] = 0;
      arrive_pct[v] = 0;
      backlog[v] = 0;
      open_left[v] = 0;
      closed_left[v] = 1;
      sh_longest[v] = 0;
      sh_prio[v] = 0;
      window_fixed[v] = -1;
      grants_by_vc[v] = 0;
    end
    for (int k = 0; k < NUM_RATES; k++) sh_byte_time[k] = 256 * (k + 1);
    sh_overhead = 20;
    last_vc = NUM_VCS - 1;
    fl_vc.delete();
    fl_closed.delete();
    link_due.delete();
    for (int c = 0; c < LOG; c++) begin
      r_out[c] = OUT_NONE;
      r_rate[c] = 0;
      r_inflight[c] = 0;
      r_overhead[c] = 20;
      for (int k = 0; k < NUM_RATES; k++) r_byte_time[c][k] = 256 * (k + 1);
      for (int v = 0; v < MAX_VCS; v++) r_prio[c][v] = 0;
    end
    rst = 1'b1;
    run(4);
    rst = 1'b0;
    last_vc = NUM_VCS - 1;
    fl_vc.delete();
    fl_closed.delete();
    cands.delete();
  endtask

  // Waits until the queues are empty and nothing is in flight
  task automatic drain(input int limit);
    int start;
    bit busy;
    start = cycle;
    for (int v = 0; v < NUM_VCS; v++) begin
      arrive_pct[v] = 0;
      backlog[v] = 0;
    end
    do begin
      busy = link_due.size() > 0;
      for (int v = 0; v < NUM_VCS; v++) if (q_len[v].size() > 0) busy = 1'b1;
      if (busy) tick();
      if (cycle - start > limit) begin
        fail($sformatf("queues not drained within %0d cycles", limit));
        return;
      end
    end while (busy);
  endtask

  `include "egress_selector_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    head_valid = '0;
    next_valid = '0;
    head_len = '0;
    next_len = '0;
    link_ready = 1'b0;
    link_done = 1'b0;
    link_rate = '0;
    cycles_on = 1'b1;
    reset_block();
    run_test(test);
    run(20);
    $display("%s: %0d cycles, %0d grants, %0d drops, %0d overruns, %0d cycles checked exactly, %0d with a choice of readings",
             test, cycle, grants_total, drops_total, overruns_total, exact_cycles, loose_cycles);
    $display("%s: %0d heads withdrawn, %0d done strobes with nothing in flight, %0d ready cycles with four in flight",
             test, heads_withdrawn, stray_dones, ready_full_cycles);
    if (failures == 0) $display("TEST PASSED: %s, %0d checks", test, checks);
    else $display("TEST FAILED: %s, %0d errors", test, failures);
    $finish;
  end

endmodule
