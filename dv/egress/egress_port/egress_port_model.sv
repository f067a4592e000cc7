// Reference model of one port engine for tb_egress_port
package egress_port_model_pkg;
  import dnd_egress_pkg::*;

  localparam longint NS_SEC = 1_000_000_000;
  localparam longint WINDOW_MAX = (longint'(1) << 17) - 1;
  localparam longint MIN_AHEAD = 32;
  localparam longint MIN_SPAN = 32;
  localparam longint MOTION_MAX = 7;
  localparam int LOG_SIZE = 1024;
  localparam int HIST = 16;

  // Cycles that status outputs and pulses may lag the sample or command that causes them
  localparam int SLACK = 6;
  localparam int PULSE_SLACK = 5;

  // Cycles that we allow from a remainder completion to the end of its anchor. Until then the
  // port may still show the windows and mode of the anchor in progress, and the grid start it
  // finds is that of the sample current when it ends.
  localparam int SETTLE = 24;
  localparam int DROP_HOLD = 4;

  localparam int CLIENT_RUN = 0;
  localparam int CLIENT_PEND = 1;

  typedef enum int {
    ANCHOR_NONE,
    ANCHOR_WAIT,
    ANCHOR_DONE
  } anchor_e;

  // Step phases, in the order the model applies them within one cycle
  localparam int PH_ENABLE = 0;
  localparam int PH_PSTART = 1;
  localparam int PH_DONE_RUN = 2;
  localparam int PH_DONE_PEND = 3;
  localparam int PH_SAMPLE = 4;
  localparam int PH_CANCEL = 5;
  localparam int PH_FINISH = 6;
  localparam int NUM_PHASES = 7;

  function automatic longint wrap_ns(input longint value);
    longint r;
    r = value % NS_SEC;
    if (r < 0) r += NS_SEC;
    return r;
  endfunction

  // Distance from ns to the first start of the grid that lies at least 32 ns ahead
  function automatic longint grid_offset(input longint ns, input longint cycle,
                                         input longint phase);
    longint r;
    r = (phase - (ns + MIN_AHEAD)) % cycle;
    if (r < 0) r += cycle;
    return MIN_AHEAD + r;
  endfunction

  function automatic bit fit_mode(input port_mode_e mode);
    return mode == MODE_FIRST || mode == MODE_RUNNING || mode == MODE_SAFE_READY;
  endfunction

  // Time as seconds and nanoseconds; at or past is the usual order
  function automatic bit time_ge(input longint a_sec, input longint a_ns, input longint b_sec,
                                 input longint b_ns);
    if (a_sec != b_sec) return a_sec > b_sec;
    return a_ns >= b_ns;
  endfunction

  // One list as committed: the entries as written and the effective list that follows
  class sched_list;
    int id;
    int num_vcs;
    longint cycle;
    longint phase;
    int length;
    int shift;
    logic [MASK_W-1:0] mask[MAX_LIST_DEPTH];
    longint interval[MAX_LIST_DEPTH];

    int last;
    int short_count;
    longint start[MAX_LIST_DEPTH];
    longint span[MAX_LIST_DEPTH];
    longint run_ns[MAX_LIST_DEPTH][MAX_VCS];
    bit endless[MAX_VCS];
    int stored[MAX_LIST_DEPTH][MAX_VCS];
    int longest[MAX_VCS];

    function new(input int id, input int num_vcs, input longint cycle, input longint phase,
                 input int length, input int shift);
      this.id = id;
      this.num_vcs = num_vcs;
      this.cycle = cycle;
      this.phase = phase;
      this.length = length;
      this.shift = shift;
      for (int k = 0; k < MAX_LIST_DEPTH; k++) begin
        mask[k] = '0;
        interval[k] = 0;
      end
    endfunction

    function void set_entry(input int k, input logic [MASK_W-1:0] entry_mask,
                            input longint entry_interval);
      mask[k] = entry_mask;
      interval[k] = entry_interval;
    endfunction

    // Effective list, runs and longest runs
    function void build();
      longint begin_ns;
      longint length_ns;
      longint acc;
      begin_ns = 0;
      short_count = 0;
      last = length - 1;
      for (int k = 0; k < MAX_LIST_DEPTH; k++) begin
        start[k] = 0;
        span[k] = 0;
      end
      for (int k = 0; k < length; k++) begin
        length_ns = interval[k] < MIN_SPAN ? longint'(MIN_SPAN) : interval[k];
        start[k] = begin_ns;
        if (interval[k] < MIN_SPAN) short_count++;
        if (k == length - 1 || begin_ns + length_ns >= cycle) begin
          last = k;
          span[k] = cycle - begin_ns;
          break;
        end
        if (cycle - (begin_ns + length_ns) < MIN_SPAN) begin
          last = k;
          span[k] = cycle - begin_ns;
          short_count++;
          break;
        end
        span[k] = length_ns;
        begin_ns += length_ns;
      end

      // Walk the ring backwards twice so that every run ends at a closed entry
      for (int v = 0; v < MAX_VCS; v++) begin
        endless[v] = 1'b1;
        for (int k = 0; k <= last; k++) if (!mask[k][v]) endless[v] = 1'b0;
        for (int k = 0; k < MAX_LIST_DEPTH; k++) begin
          run_ns[k][v] = 0;
          stored[k][v] = 0;
        end
        acc = 0;
        if (!endless[v]) begin
          for (int i = 2 * (last + 1) - 1; i >= 0; i--) begin
            int k;
            k = i % (last + 1);
            acc = mask[k][v] ? span[k] + acc : 0;
            if (i <= last) run_ns[k][v] = acc;
          end
        end
        longest[v] = 0;
        for (int k = 0; k <= last; k++) begin
          if (endless[v]) stored[k][v] = RUN_SAT;
          else if ((run_ns[k][v] >> shift) >= RUN_SAT) stored[k][v] = RUN_SAT;
          else stored[k][v] = int'(run_ns[k][v] >> shift);
          if (stored[k][v] > longest[v]) longest[v] = stored[k][v];
        end
      end
    endfunction

    function logic [ENTRY_BITS-1:0] entry_word(input int k);
      return {mask[k], interval[k][INTERVAL_W-1:0]};
    endfunction

    function logic [MAX_VCS*RUN_W-1:0] table_row(input int k);
      logic [MAX_VCS*RUN_W-1:0] row;
      row = '0;
      for (int v = 0; v < MAX_VCS; v++) row[RUN_W*v+:RUN_W] = RUN_W'(stored[k][v]);
      return row;
    endfunction

    // Open time from the start of entry k as the port reads it from the run table
    function longint table_run(input int k, input int v);
      if (!mask[k][v]) return 0;
      return longint'(stored[k][v]) << shift;
    endfunction

    function int next_entry(input int k);
      return k == last ? 0 : k + 1;
    endfunction

    // Offset of the start that follows entry k within its cycle
    function longint end_of(input int k);
      return k == last ? cycle : start[k+1];
    endfunction
  endclass

  // What the port saw and showed in every cycle, kept for LOG_SIZE cycles
  class port_log;
    int num_vcs;
    int last_cycle;

    // Sample on sample.ns in the cycle; its flags follow one cycle later
    bit smp_valid[LOG_SIZE];
    bit smp_jump[LOG_SIZE];
    longint smp_sec[LOG_SIZE];
    longint smp_ns[LOG_SIZE];
    longint cum[LOG_SIZE];
    int last_jump[LOG_SIZE];
    bit sec_step[LOG_SIZE];

    // Commands and commits as the port saw them
    bit enable[LOG_SIZE];
    bit cancel[LOG_SIZE];
    logic [MASK_W-1:0] safe_mask[LOG_SIZE];
    bit pstart[LOG_SIZE];
    sched_list plist[LOG_SIZE];
    longint pchg_sec[LOG_SIZE];
    longint pchg_ns[LOG_SIZE];

    // Remainder completions by client
    bit done[2][LOG_SIZE];
    longint dividend[2][LOG_SIZE];
    longint divisor[2][LOG_SIZE];
    int rise[2][LOG_SIZE];
    int ack[2][LOG_SIZE];

    // Port outputs
    logic [MASK_W-1:0] gate[LOG_SIZE];
    int mode[LOG_SIZE];
    int entry[LOG_SIZE];
    bit pending[LOG_SIZE];
    bit run_bank[LOG_SIZE];
    bit swap[LOG_SIZE];
    bit jump[LOG_SIZE];
    bit grant_en[LOG_SIZE];
    bit fit_en[LOG_SIZE];
    bit drop_en[LOG_SIZE];
    longint window[LOG_SIZE][MAX_VCS];
    int longest[LOG_SIZE][MAX_VCS];
    int run_shift[LOG_SIZE];

    function new(input int num_vcs);
      this.num_vcs = num_vcs;
      last_cycle = -1;
    endfunction

    function int at(input int cycle);
      return cycle & (LOG_SIZE - 1);
    endfunction

    // Latest sample at or before a cycle whose ns is the one given
    function int find_sample(input longint ns, input int latest, input int depth);
      for (int c = latest; c >= 0 && c > latest - depth; c--) begin
        if (smp_valid[at(c)] && smp_ns[at(c)] == ns) return c;
      end
      return -1;
    endfunction
  endclass

  // One hypothesis of the port's state; points where the port may take either way fork it
  class port_model;
    port_log log;
    int num_vcs;
    logic [MASK_W-1:0] vc_bits;
    int check_from;

    port_mode_e mode;
    bit run_bank;
    sched_list run;
    sched_list pend;
    int entry;
    longint cycle_cum;
    longint next_cum;
    anchor_e run_anchor;
    anchor_e pend_anchor;
    int run_epoch;
    bit run_epoch_jump;
    int pend_epoch;
    bit pend_epoch_jump;
    longint resume_cum;
    longint pend_cum;
    int settle_until[2];
    bit settle_ready[2];
    longint change_sec;
    longint change_ns;
    bit in_jump;
    int disable_hold;
    int cancel_spent;
    logic [MASK_W-1:0] gate;

    // Per-step results
    bit time_event;
    bit jump_event;
    bit list_start;
    longint event_cum;
    int loose_until;
    int reach_cut;
    int resume_phase;

    int swap_due[$];
    int jump_due[$];

    logic [MASK_W-1:0] h_gate[HIST];
    port_mode_e h_mode[HIST];
    int h_entry[HIST];
    bit h_pending[HIST];
    bit h_bounded[HIST];
    bit h_bank[HIST];
    bit h_start[HIST];
    sched_list h_run[HIST];
    longint h_win[HIST][MAX_VCS];
    bit h_wdef[HIST][MAX_VCS];
    bit h_alt[HIST];
    port_mode_e h_mode_alt[HIST];
    longint h_win_alt[HIST][3][MAX_VCS];
    logic [MASK_W-1:0] h_safe[HIST];

    // Reach of windows in cumulative ns, checked when the VC closes
    longint reach[MAX_VCS];
    longint model_reach[MAX_VCS];
    int close_at[MAX_VCS];
    bit close_check[MAX_VCS];
    longint close_cum[MAX_VCS];

    int entries_started;
    int list_events;
    int swaps;
    int resumptions;
    int window_checks;
    int window_bounds;
    int rebased_windows;
    int gate_checks;
    int hold_checks;
    int run_checks;
    int run_switches;

    string errors[$];
    string choices[$];
    bit failed;
    port_model forks[$];

    function new(input port_log log, input int num_vcs, input int check_from);
      this.log = log;
      this.num_vcs = num_vcs;
      this.check_from = check_from;
      vc_bits = MASK_W'((1 << num_vcs) - 1);
      mode = MODE_DISABLED;
      run_bank = 1'b0;
      run = null;
      pend = null;
      entry = 0;
      run_anchor = ANCHOR_NONE;
      pend_anchor = ANCHOR_NONE;
      in_jump = 1'b1;
      settle_until[0] = -1;
      settle_until[1] = -1;
      settle_ready[0] = 1'b0;
      settle_ready[1] = 1'b0;
      disable_hold = -1;
      cancel_spent = -1;
      gate = vc_bits;
      loose_until = -100;
      reach_cut = -100;
      resume_phase = 0;
      for (int i = 0; i < HIST; i++) begin
        h_gate[i] = vc_bits;
        h_mode[i] = MODE_DISABLED;
        h_entry[i] = 0;
        h_pending[i] = 1'b0;
        h_bounded[i] = 1'b0;
        h_bank[i] = 1'b0;
        h_start[i] = 1'b0;
        h_run[i] = null;
        h_safe[i] = '0;
        h_alt[i] = 1'b0;
        h_mode_alt[i] = MODE_DISABLED;
        for (int v = 0; v < MAX_VCS; v++) begin
          h_win[i][v] = 0;
          h_wdef[i][v] = 1'b0;
        end
      end
      for (int v = 0; v < MAX_VCS; v++) begin
        reach[v] = 0;
        model_reach[v] = 0;
        close_at[v] = -1;
        close_check[v] = 1'b0;
        close_cum[v] = 0;
      end
      entries_started = 0;
      list_events = 0;
      swaps = 0;
      resumptions = 0;
      window_checks = 0;
      window_bounds = 0;
      rebased_windows = 0;
      gate_checks = 0;
      hold_checks = 0;
      run_checks = 0;
      run_switches = 0;
      failed = 1'b0;
    endfunction

    function port_model clone(input int phase, input string choice);
      port_model copy;
      copy = new this;
      copy.forks.delete();
      copy.resume_phase = phase;
      copy.choices.push_back(choice);
      return copy;
    endfunction

    function void fail(input string what);
      failed = 1'b1;
      errors.push_back(what);
    endfunction

    function int hi(input int step);
      return step % HIST;
    endfunction

    // State and the history that later checks read; hypotheses with the same signature
    // behave alike from here on
    function string signature(input int s);
      string key;
      key = $sformatf(
          "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h %0d %0d %0d %0d %0d",
          mode, run_bank, run == null ? -1 : run.id, pend == null ? -1 : pend.id, entry,
          cycle_cum, next_cum, run_anchor, pend_anchor, resume_cum, pend_cum, in_jump,
          disable_hold, cancel_spent, loose_until, gate, swap_due.size(), jump_due.size(),
          change_ns, settle_until[0], settle_until[1]);
      for (int j = s - SLACK - 2; j <= s; j++) begin
        key = {key, $sformatf(" %0d %h %0d %0d %0d %0d", h_mode[hi(j)], h_gate[hi(j)],
                              h_entry[hi(j)], h_pending[hi(j)], h_bank[hi(j)], h_start[hi(j)])};
        if (j >= s - 3) for (int v = 0; v < num_vcs; v++) key = {key, $sformatf(" %0d", h_win[hi(j)][v])};
      end
      return key;
    endfunction

    // One cycle of the port: the commands of cycle s and the sample on sample.ns in s
    function void step(input int s, input int from_phase);
      for (int phase = from_phase; phase < NUM_PHASES; phase++) begin
        case (phase)
          PH_ENABLE: do_enable(s);
          PH_PSTART: do_pstart(s);
          PH_DONE_RUN: do_done(s, CLIENT_RUN);
          PH_DONE_PEND: do_done(s, CLIENT_PEND);
          PH_SAMPLE: do_sample(s);
          PH_CANCEL: do_cancel(s);
          default: do_finish(s);
        endcase
      end
    endfunction

    function void begin_step();
      time_event = 1'b0;
      jump_event = 1'b0;
      list_start = 1'b0;
      event_cum = 0;
    endfunction

    // Enable
    function void go_disabled(input int s);
      reach_cut = s;
      settle_until[0] = -1;
      settle_until[1] = -1;
      mode = MODE_DISABLED;
      run = null;
      pend = null;
      run_anchor = ANCHOR_NONE;
      pend_anchor = ANCHOR_NONE;
      disable_hold = -1;
    endfunction

    function void do_enable(input int s);
      port_model alt;
      begin_step();
      if (!log.enable[log.at(s)]) begin
        if (mode != MODE_DISABLED && (disable_hold < 0 || s >= disable_hold)) begin
          if (disable_hold < 0 && swap_within(s, s + 2)) begin
            alt = clone(PH_PSTART, $sformatf("swap before the disable of cycle %0d", s));
            alt.disable_hold = s + 3;
            forks.push_back(alt);
          end
          go_disabled(s);
        end
      end else begin
        disable_hold = -1;
        if (mode == MODE_DISABLED) begin
          mode = MODE_IDLE;
          reach_cut = s;
        end
      end
    endfunction

    // Pending start
    function void do_pstart(input int s);
      int i;
      i = log.at(s);
      if (!log.pstart[i] || mode == MODE_DISABLED) return;
      reach_cut = s;
      pend = log.plist[i];
      change_sec = log.pchg_sec[i];
      change_ns = log.pchg_ns[i];
      pend_anchor = ANCHOR_WAIT;
      pend_epoch = s;
      pend_epoch_jump = 1'b0;
      settle_until[CLIENT_PEND] = -1;
      list_events++;
      if (mode == MODE_IDLE) mode = MODE_FIRST;
    endfunction

    // Remainder completions
    function void do_done(input int s, input int client);
      int i;
      int x;
      int verdict;
      sched_list grid;
      longint found[$];
      longint offset;
      port_model alt;
      i = log.at(s);
      if (!log.done[client][i]) return;
      if (client == CLIENT_RUN && run_anchor != ANCHOR_WAIT) return;
      if (client == CLIENT_PEND && pend_anchor != ANCHOR_WAIT) return;
      grid = client == CLIENT_RUN ? run : pend;
      if (log.divisor[client][i] != grid.cycle) return;
      x = log.find_sample(wrap_ns(log.dividend[client][i] + grid.phase), log.ack[client][i],
                          LOG_SIZE - 64);
      if (x < 0 || x <= log.last_jump[i] || log.smp_jump[log.at(x)]) return;

      // 2: taken, 1: a request raised before the anchor restarted may or may not count
      verdict = 2;
      if (client == CLIENT_RUN) begin
        if (log.rise[client][i] <= run_epoch + 1) verdict = 1;
      end else if (pend_epoch_jump) begin
        if (log.rise[client][i] <= pend_epoch + 1) verdict = 1;
      end else if (log.rise[client][i] < pend_epoch) begin
        verdict = 1;
      end
      if (verdict == 1) begin
        alt = clone(client == CLIENT_RUN ? PH_DONE_PEND : PH_SAMPLE,
                    $sformatf("remainder of an older request ignored in cycle %0d", s));
        forks.push_back(alt);
      end

      // One hypothesis for each grid start the port may find, from the samples current in
      // the cycles it may take to end the anchor
      for (int c = s - 1; c <= s + SETTLE; c++) begin
        int j;
        bit seen;
        j = log.at(c);
        if (c > log.last_cycle || log.smp_jump[j]) continue;
        offset = grid_offset(log.smp_ns[j], grid.cycle, grid.phase);
        seen = 1'b0;
        foreach (found[f]) if (found[f] == log.cum[j] + offset) seen = 1'b1;
        if (!seen) found.push_back(log.cum[j] + offset);
      end
      if (found.size() == 0) return;
      for (int f = 1; f < found.size(); f++) begin
        alt = clone(client == CLIENT_RUN ? PH_DONE_PEND : PH_SAMPLE,
                    $sformatf("anchor of cycle %0d found a later grid start", s));
        alt.anchor_done(client, found[f]);
        alt.settle_until[client] = s + SETTLE;
        forks.push_back(alt);
      end
      anchor_done(client, found[0]);
      settle_until[client] = s + SETTLE;
    endfunction

    function void anchor_done(input int client, input longint at_cum);
      list_events++;
      settle_ready[client] = mode == MODE_SAFE_ANCHOR;
      if (client == CLIENT_RUN) begin
        run_anchor = ANCHOR_DONE;
        resume_cum = at_cum;
      end else begin
        pend_anchor = ANCHOR_DONE;
        pend_cum = at_cum;
      end
      anchors_check();
    endfunction

    function void anchors_check();
      if (mode != MODE_SAFE_ANCHOR) return;
      if (run != null && run_anchor != ANCHOR_DONE) return;
      if (pend != null && pend_anchor != ANCHOR_DONE) return;
      mode = MODE_SAFE_READY;
    endfunction

    // Samples
    function void do_sample(input int s);
      int i;
      i = log.at(s);
      if (log.smp_jump[i]) begin
        if (mode inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY}) begin
          if (!in_jump) jump_due.push_back(s);
          mode = MODE_SAFE_ANCHOR;
          jump_event = 1'b1;
          settle_until[0] = -1;
          settle_until[1] = -1;
          if (run != null) begin
            run_anchor = ANCHOR_WAIT;
            run_epoch = s;
            run_epoch_jump = 1'b1;
          end
          if (pend != null) begin
            pend_anchor = ANCHOR_WAIT;
            pend_epoch = s;
            pend_epoch_jump = 1'b1;
          end
        end
        in_jump = 1'b1;
        return;
      end
      in_jump = 1'b0;

      // A step of whole seconds moves the change time against the grids
      if (log.sec_step[i]) reach_cut = s;
      if (!(mode inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY})) return;
      motion(s);
    endfunction

    // Whether the pending list would swap on one of the samples s1 to s2
    function bit swap_within(input int s1, input int s2);
      longint target;
      if (pend == null || pend_anchor != ANCHOR_DONE) return 1'b0;
      if (!(mode inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY}))
        return 1'b0;
      target = pend_cum;
      for (int c = s1; c <= s2 && c <= log.last_cycle; c++) begin
        int j;
        j = log.at(c);
        if (log.smp_jump[j]) return 1'b0;
        if (log.cum[j] >= target) return swap_due_at(c, target);
      end
      return 1'b0;
    endfunction

    // Whether the pending-grid start crossed by sample c is at or past the change time
    function bit swap_due_at(input int c, input longint target);
      int j;
      longint start_ns;
      longint start_sec;
      j = log.at(c);
      start_ns = wrap_ns(log.smp_ns[j] - (log.cum[j] - target));
      start_sec = log.smp_sec[j] - (log.smp_ns[j] < start_ns ? 1 : 0);
      return time_ge(start_sec, start_ns, change_sec, change_ns);
    endfunction

    function bit command_near(input int s, input int first, input int last, input bit is_cancel);
      for (int c = first; c <= last && c <= log.last_cycle; c++) begin
        int j;
        j = log.at(c);
        if (is_cancel && log.cancel[j] && c != cancel_spent) return 1'b1;
        if (!is_cancel && !log.enable[j]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void motion(input int s);
      int i;
      port_model alt;
      i = log.at(s);
      if (pend != null && pend_anchor == ANCHOR_DONE && log.cum[i] >= pend_cum) begin
        if (swap_due_at(s, pend_cum)) begin
          if (command_near(s, s, s + 2, 1'b1)) begin
              alt = clone(PH_CANCEL, $sformatf("cancel before the swap of cycle %0d", s));
              for (int c = s; c <= s + 2; c++) begin
                if (alt.cancel_spent < 0 && log.cancel[log.at(c)]) alt.cancel_spent = c;
              end
              alt.apply_cancel(s);
              alt.pend_motion_done(s);
              forks.push_back(alt);
            end
            if (command_near(s, s + 1, s + 2, 1'b0)) begin
              alt = clone(PH_CANCEL, $sformatf("disable before the swap of cycle %0d", s));
              alt.go_disabled(s);
              forks.push_back(alt);
            end
            do_swap(s, pend_cum);
            return;
        end
        pend_cum += pend.cycle;
      end
      pend_motion_done(s);
    endfunction

    // Motion after the pending grid is done with this sample
    function void pend_motion_done(input int s);
      int i;
      port_model alt;
      i = log.at(s);
      case (mode)
        MODE_RUNNING: begin
          if (log.cum[i] >= next_cum) begin
            time_event = 1'b1;
            event_cum = next_cum;
            entries_started++;
            if (entry == run.last) begin
              entry = 0;
              cycle_cum = next_cum;
            end else begin
              entry++;
            end
            next_cum = cycle_cum + run.end_of(entry);
          end
        end
        MODE_SAFE_READY, MODE_SAFE_ANCHOR: begin
          if (run != null && run_anchor == ANCHOR_DONE && log.cum[i] >= resume_cum)
            do_resume(s);
        end
        default: ;
      endcase
    endfunction

    function void do_swap(input int s, input longint at_cum);
      run = pend;
      pend = null;
      run_bank = !run_bank;
      pend_anchor = ANCHOR_NONE;
      run_anchor = ANCHOR_NONE;
      mode = MODE_RUNNING;
      entry = 0;
      cycle_cum = at_cum;
      next_cum = at_cum + run.end_of(0);
      time_event = 1'b1;
      event_cum = at_cum;
      swap_due.push_back(s);
      list_start = 1'b1;
      entries_started++;
      list_events++;
      swaps++;
    endfunction

    function void do_resume(input int s);
      mode = MODE_RUNNING;
      entry = 0;
      cycle_cum = resume_cum;
      next_cum = resume_cum + run.end_of(0);
      run_anchor = ANCHOR_NONE;
      time_event = 1'b1;
      event_cum = resume_cum;
      list_start = 1'b1;
      entries_started++;
      list_events++;
      resumptions++;
    endfunction

    // Cancel
    function void apply_cancel(input int s);
      if (pend == null) return;
      reach_cut = s;
      pend = null;
      pend_anchor = ANCHOR_NONE;
      settle_until[CLIENT_PEND] = -1;
      if (mode == MODE_FIRST) mode = MODE_IDLE;
      if ((mode == MODE_SAFE_ANCHOR || mode == MODE_SAFE_READY) && run == null) mode = MODE_IDLE;
      anchors_check();
    endfunction

    function void do_cancel(input int s);
      port_model alt;
      if (!log.cancel[log.at(s)] || cancel_spent == s) return;
      if (pend == null) return;
      if (swap_within(s + 1, s + 2)) begin
        alt = clone(PH_FINISH, $sformatf("swap before the cancel of cycle %0d", s));
        forks.push_back(alt);
      end
      apply_cancel(s);
    endfunction

    // Gates, windows and history
    function logic [MASK_W-1:0] gate_of(input int s);
      case (mode)
        MODE_RUNNING: return run.mask[entry] & vc_bits;
        MODE_SAFE_ANCHOR, MODE_SAFE_READY: return log.safe_mask[log.at(s)] & vc_bits;
        default: return vc_bits;
      endcase
    endfunction

    // The windows of sample s, and whether it gives any
    function void windows(input int s, output longint win[MAX_VCS], output bit wdef[MAX_VCS],
                          output bit bounded);
      int i;
      longint here;
      longint term;
      longint ahead_ns;
      longint start_ns;
      longint start_sec;
      longint diff_sec;
      bit lists;
      bit pend_due;
      bit change_near;
      longint change_left;
      i = log.at(s);
      here = log.cum[i];
      lists = mode inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY};
      bounded = fit_mode(mode) && !log.smp_jump[i];
      pend_due = 1'b0;
      change_near = 1'b0;
      change_left = 0;

      // An unanchored pending grid counts as starting before the change time
      if (pend != null) begin
        if (pend_anchor == ANCHOR_DONE) begin
          ahead_ns = pend_cum - here;
          start_ns = wrap_ns(log.smp_ns[i] + ahead_ns);
          start_sec = log.smp_sec[i] + (log.smp_ns[i] + ahead_ns) / NS_SEC;
          pend_due = time_ge(start_sec, start_ns, change_sec, change_ns);
        end
        if (!pend_due) begin
          diff_sec = change_sec - log.smp_sec[i];
          if (diff_sec <= 1) begin
            change_left = diff_sec * NS_SEC + change_ns - log.smp_ns[i];
            if (change_left < 0) change_left = 0;
            change_near = change_left < (longint'(1) << 17);
          end
        end
      end

      for (int v = 0; v < MAX_VCS; v++) begin
        win[v] = WINDOW_MAX;
        wdef[v] = lists && v < num_vcs;
        if (!wdef[v]) continue;
        if (mode == MODE_SAFE_ANCHOR || log.smp_jump[i]) begin
          win[v] = 0;
          continue;
        end
        if (mode == MODE_RUNNING) begin
          term = (next_cum - here) + run.table_run(run.next_entry(entry), v);
          if (term < win[v]) win[v] = term;
        end
        if (pend_due) begin
          term = (pend_cum - here) + pend.table_run(0, v);
          if (term < win[v]) win[v] = term;
        end else if (change_near && change_left < win[v]) begin
          win[v] = change_left;
        end
        if (mode == MODE_SAFE_READY && run != null) begin
          if (run_anchor == ANCHOR_DONE) begin
            term = (resume_cum - here) + run.table_run(0, v);
            if (term < win[v]) win[v] = term;
          end else begin
            wdef[v] = 1'b0;
          end
        end
        if (win[v] > WINDOW_MAX) win[v] = WINDOW_MAX;
      end
    endfunction

    function void do_finish(input int s);
      int i;
      int h;
      logic [MASK_W-1:0] prior;
      longint win[MAX_VCS];
      bit wdef[MAX_VCS];
      bit bounded;
      i = log.at(s);
      h = hi(s);
      prior = h_gate[hi(s+HIST-1)];
      gate = gate_of(s);
      if (gate != prior && !time_event && !jump_event) loose_until = s + SLACK;
      windows(s, win, wdef, bounded);

      for (int v = 0; v < num_vcs; v++) begin
        if (prior[v] && !gate[v]) begin
          bit timed;
          timed = time_event && !jump_event;
          if (timed && model_reach[v] > event_cum)
            fail($sformatf(
                 "model: VC %0d window reached %0d ns past its close in cycle %0d",
                 v, model_reach[v] - event_cum, s));
          model_reach[v] = 0;
          close_at[v] = s + 1;
          close_check[v] = timed;
          close_cum[v] = event_cum;
        end
        if (jump_event || reach_cut == s) model_reach[v] = 0;
        if (gate[v] && wdef[v] && win[v] + log.cum[i] > model_reach[v])
          model_reach[v] = win[v] + log.cum[i];
      end

      h_gate[h] = gate;
      h_mode[h] = mode;
      h_entry[h] = entry;
      h_pending[h] = pend != null;
      h_bounded[h] = bounded;
      h_bank[h] = run_bank;
      h_start[h] = list_start;
      h_run[h] = run;
      h_safe[h] = log.safe_mask[i];
      for (int v = 0; v < MAX_VCS; v++) begin
        h_win[h][v] = win[v];
        h_wdef[h][v] = wdef[v];
      end

      // The same sample with any of the anchors that are still settling not yet ended. The
      // windows may follow the mode by a few cycles, so the mode stays as it is for them.
      h_alt[h] = 1'b0;
      h_mode_alt[h] = mode;
      if (settle_until[0] >= s || settle_until[1] >= s) begin
        anchor_e keep_run;
        anchor_e keep_pend;
        longint alt_win[MAX_VCS];
        bit alt_def[MAX_VCS];
        bit alt_bounded;
        keep_run = run_anchor;
        keep_pend = pend_anchor;
        h_alt[h] = 1'b1;
        for (int client = 0; client < 2; client++) begin
          if (settle_until[client] >= s && settle_ready[client] && mode == MODE_SAFE_READY)
            h_mode_alt[h] = MODE_SAFE_ANCHOR;
        end
        for (int subset = 1; subset <= 3; subset++) begin
          if (subset[CLIENT_RUN] && settle_until[CLIENT_RUN] >= s && run_anchor == ANCHOR_DONE)
            run_anchor = ANCHOR_WAIT;
          if (subset[CLIENT_PEND] && settle_until[CLIENT_PEND] >= s && pend_anchor == ANCHOR_DONE)
            pend_anchor = ANCHOR_WAIT;
          windows(s, alt_win, alt_def, alt_bounded);
          for (int v = 0; v < MAX_VCS; v++) h_win_alt[h][subset-1][v] = alt_def[v] ? alt_win[v] : -1;
          run_anchor = keep_run;
          pend_anchor = keep_pend;
        end
      end
    endfunction

    // Checks of the port outputs of cycle c against this hypothesis
    // Whether a list started on one of the samples first to last
    function bit started(input int first, input int last);
      for (int j = first; j <= last; j++) if (h_start[hi(j)]) return 1'b1;
      return 1'b0;
    endfunction

    function bit in_modes(input int first, input int last, input port_mode_e m);
      for (int j = first; j <= last; j++) if (h_mode[hi(j)] != m) return 1'b0;
      return 1'b1;
    endfunction

    function void check(input int c);
      int i;
      logic [MASK_W-1:0] seen_gate;
      bit ok;
      bit flags_ok;
      bit first_fit;
      bit fresh;
      i = log.at(c);
      if (c < check_from) return;

      // Gate
      seen_gate = log.gate[i] & vc_bits;
      gate_checks++;
      if (c - 2 <= loose_until) begin
        ok = 1'b0;
        for (int j = c - 8; j <= c; j++) if (h_gate[hi(j)] == seen_gate) ok = 1'b1;
        if (!ok)
          fail($sformatf("cycle %0d: gate %b matches no gate of samples %0d to %0d", c,
                         seen_gate, c - 8, c));
      end else if (seen_gate != h_gate[hi(c-2)]) begin
        fail($sformatf("cycle %0d: gate %b, expected %b for the sample of cycle %0d (%s)", c,
                       seen_gate, h_gate[hi(c-2)], c - 2, h_mode[hi(c-2)].name()));
      end

      // Status within the slack
      ok = 1'b0;
      for (int j = c - SLACK; j <= c; j++) begin
        if (int'(h_mode[hi(j)]) == log.mode[i]) ok = 1'b1;
        if (h_alt[hi(j)] && int'(h_mode_alt[hi(j)]) == log.mode[i]) ok = 1'b1;
      end
      if (!ok)
        fail($sformatf("cycle %0d: mode %0d, expected %s", c, log.mode[i],
                       h_mode[hi(c-2)].name()));
      ok = 1'b0;
      for (int j = c - SLACK; j <= c; j++) if (h_pending[hi(j)] == log.pending[i]) ok = 1'b1;
      if (!ok) fail($sformatf("cycle %0d: pending %0b", c, log.pending[i]));
      ok = 1'b0;
      for (int j = c - SLACK; j <= c; j++) if (h_bank[hi(j)] == log.run_bank[i]) ok = 1'b1;
      if (!ok) fail($sformatf("cycle %0d: run_bank %0b", c, log.run_bank[i]));
      ok = 1'b1;
      for (int j = c - SLACK; j <= c; j++) if (h_mode[hi(j)] == MODE_RUNNING) ok = 1'b0;
      if (ok && log.entry[i] != 0)
        fail($sformatf("cycle %0d: entry %0d outside RUNNING", c, log.entry[i]));
      if (log.mode[i] == MODE_RUNNING && in_modes(c - SLACK, c, MODE_RUNNING)) begin
        ok = 1'b0;
        for (int j = c - SLACK; j <= c; j++) if (h_entry[hi(j)] == log.entry[i]) ok = 1'b1;
        if (!ok)
          fail($sformatf("cycle %0d: entry %0d, expected %0d", c, log.entry[i],
                         h_entry[hi(c-2)]));
      end

      // Grant, fit and drop enables. Grants hold in the first cycle of the fit check.
      first_fit = log.fit_en[i] && c > check_from && !log.fit_en[log.at(c - 1)];
      if (first_fit && log.grant_en[i])
        fail($sformatf("cycle %0d: grant_en high in the first cycle of the fit check", c));
      flags_ok = 1'b0;
      for (int jj = 2 * (c - SLACK); jj <= 2 * c + 1; jj++) begin
        port_mode_e m;
        bit want_grant;
        bit want_fit;
        bit want_drop;
        int j;
        j = jj / 2;
        if (jj % 2 && !h_alt[hi(j)]) continue;
        m = jj % 2 ? h_mode_alt[hi(j)] : h_mode[hi(j)];
        want_grant = m != MODE_SAFE_ANCHOR;
        want_fit = fit_mode(m);
        want_drop = m inside {MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY}
            && h_run[hi(j)] != null && !started(j - DROP_HOLD, j);
        if (log.grant_en[i] == (want_grant && !first_fit)
            && (m == MODE_SAFE_ANCHOR || log.fit_en[i] == want_fit)
            && log.drop_en[i] == want_drop)
          flags_ok = 1'b1;
      end
      if (!flags_ok)
        fail($sformatf("cycle %0d: grant_en %0b fit_en %0b drop_en %0b in %s", c,
                       log.grant_en[i], log.fit_en[i], log.drop_en[i], h_mode[hi(c-2)].name()));
      if (in_modes(c - 2, c, MODE_SAFE_ANCHOR) && log.grant_en[i])
        fail($sformatf("cycle %0d: grant_en high while SAFE_MASK shows in SAFE_ANCHOR", c));

      // Drops held from a list start at the gates through the four cycles after, and given
      // again in the cycle after that
      if (started(c - 2 - DROP_HOLD, c - 2)) begin
        hold_checks++;
        if (log.drop_en[i])
          fail($sformatf("cycle %0d: drop_en high within %0d cycles of a list start at the gates",
                         c, DROP_HOLD));
      end else if (h_start[hi(c-3-DROP_HOLD)]) begin
        ok = 1'b1;
        for (int j = c - SLACK; j <= c; j++) begin
          if (h_mode[hi(j)] != MODE_RUNNING || h_run[hi(j)] != h_run[hi(c-2)]) ok = 1'b0;
          if (h_alt[hi(j)]) ok = 1'b0;
        end
        if (ok) begin
          hold_checks++;
          if (!log.drop_en[i])
            fail($sformatf("cycle %0d: drop_en still low %0d cycles after a list start at the gates",
                           c, DROP_HOLD + 1));
        end
      end

      // Longest runs of the running list, which change with the gates at a list start
      if (c - 2 > loose_until) begin
        if (h_run[hi(c-2)] != null
            && h_mode[hi(c-2)] inside {MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY})
        begin
          run_checks++;
          if (h_start[hi(c-2)] && h_run[hi(c-3)] != null) begin
            bit differ;
            differ = h_run[hi(c-3)].shift != h_run[hi(c-2)].shift;
            for (int v = 0; v < num_vcs; v++)
              if (h_run[hi(c-3)].longest[v] != h_run[hi(c-2)].longest[v]) differ = 1'b1;
            if (differ) run_switches++;
          end
          if (log.run_shift[i] != h_run[hi(c-2)].shift)
            fail($sformatf("cycle %0d: run_shift %0d, expected %0d of the list at the gates", c,
                           log.run_shift[i], h_run[hi(c-2)].shift));
          for (int v = 0; v < num_vcs; v++) begin
            if (log.longest[i][v] != h_run[hi(c-2)].longest[v])
              fail($sformatf("cycle %0d: longest[%0d] %0d, expected %0d of the list at the gates",
                             c, v, log.longest[i][v], h_run[hi(c-2)].longest[v]));
          end
        end
      end else begin
        ok = 1'b1;
        for (int j = c - SLACK; j <= c; j++) begin
          if (h_run[hi(j)] != run || run == null) ok = 1'b0;
          if (!(h_mode[hi(j)] inside {MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY})) ok = 1'b0;
        end
        if (ok) begin
          if (log.run_shift[i] != run.shift)
            fail($sformatf("cycle %0d: run_shift %0d, expected %0d", c, log.run_shift[i],
                           run.shift));
          for (int v = 0; v < num_vcs; v++) begin
            if (log.longest[i][v] != run.longest[v])
              fail($sformatf("cycle %0d: longest[%0d] %0d, expected %0d", c, v,
                             log.longest[i][v], run.longest[v]));
          end
        end
      end

      // Windows: the value of one of the three samples before, and never past the close. The
      // first windows after the fit check turns on, also in SAFE_READY, may still be 0. A
      // window may also be measured from the time of an earlier of those samples, which only
      // makes it shorter than that sample's own.
      fresh = 1'b0;
      for (int j = c - SLACK - 2; j <= c; j++) begin
        if (!fit_mode(h_mode[hi(j)])) fresh = 1'b1;
        if (h_alt[hi(j)] && !fit_mode(h_mode_alt[hi(j)])) fresh = 1'b1;
      end
      for (int v = 0; v < num_vcs; v++) begin
        bit all_open;
        all_open = seen_gate[v];
        for (int j = c - 3; j <= c - 1; j++) begin
          if (!h_wdef[hi(j)][v] || !h_gate[hi(j)][v]) all_open = 1'b0;
        end
        if (all_open) begin
          window_checks++;
          ok = fresh && log.window[i][v] == 0;
          for (int j = c - 3; j <= c - 1; j++) begin
            if (h_win[hi(j)][v] == log.window[i][v]) ok = 1'b1;
            for (int a = 0; a < 3; a++)
              if (h_alt[hi(j)] && h_win_alt[hi(j)][a][v] == log.window[i][v]) ok = 1'b1;
          end
          for (int j = c - 3; j <= c - 1; j++) begin
            if (!ok && h_win[hi(j)][v] != 0 && h_win[hi(j)][v] != WINDOW_MAX) begin
              for (int b = c - 3; b < j; b++) begin
                longint rebased;
                rebased = h_win[hi(j)][v] + log.cum[log.at(j)] - log.cum[log.at(b)];
                if (rebased > WINDOW_MAX) rebased = WINDOW_MAX;
                if (rebased == log.window[i][v]) begin
                  ok = 1'b1;
                  rebased_windows++;
                end
              end
            end
          end
          if (!ok)
            fail($sformatf(
                 "cycle %0d: window[%0d] %0d, expected %0d, %0d or %0d (samples of cycles %0d to %0d, %s)",
                 c, v, log.window[i][v], h_win[hi(c-1)][v], h_win[hi(c-2)][v],
                 h_win[hi(c-3)][v], c - 3, c - 1, h_mode[hi(c-1)].name()));
        end
        if (reach_cut >= c - 3) reach[v] = 0;
        else if (seen_gate[v] && log.grant_en[i] && log.fit_en[i] && h_gate[hi(c-2)][v]
            && log.last_jump[i] < c - 3 && h_bounded[hi(c-3)] && h_bounded[hi(c-2)]
            && h_bounded[hi(c-1)] && h_bounded[hi(c)])
        begin
          window_bounds++;
          if (log.window[i][v] + log.cum[log.at(c-3)] > reach[v])
            reach[v] = log.window[i][v] + log.cum[log.at(c-3)];
        end
        if (close_at[v] == c) begin
          if (close_check[v] && reach[v] > close_cum[v])
            fail($sformatf("cycle %0d: a window of VC %0d reached %0d ns past its close", c, v,
                           reach[v] - close_cum[v]));
          reach[v] = 0;
          close_at[v] = -1;
        end
        if (log.last_jump[i] >= c - 3) reach[v] = 0;
      end

      // Swap and jump pulses
      if (log.swap[i]) begin
        ok = 1'b0;
        foreach (swap_due[k]) begin
          if (!ok && swap_due[k] >= c - PULSE_SLACK && swap_due[k] <= c) begin
            swap_due.delete(k);
            ok = 1'b1;
            break;
          end
        end
        if (!ok) fail($sformatf("cycle %0d: swap pulse without a swap", c));
      end
      while (swap_due.size() > 0 && swap_due[0] < c - PULSE_SLACK) begin
        fail($sformatf("cycle %0d: no swap pulse for the swap at the sample of cycle %0d", c,
                       swap_due[0]));
        void'(swap_due.pop_front());
      end
      if (log.jump[i]) begin
        ok = 1'b0;
        foreach (jump_due[k]) begin
          if (!ok && jump_due[k] >= c - PULSE_SLACK && jump_due[k] <= c) begin
            jump_due.delete(k);
            ok = 1'b1;
            break;
          end
        end
        if (!ok) fail($sformatf("cycle %0d: jump pulse without a new run of jump samples", c));
      end
      while (jump_due.size() > 0 && jump_due[0] < c - PULSE_SLACK) begin
        fail($sformatf("cycle %0d: no jump pulse for the jump at the sample of cycle %0d", c,
                       jump_due[0]));
        void'(jump_due.pop_front());
      end
    endfunction
  endclass

endpackage
