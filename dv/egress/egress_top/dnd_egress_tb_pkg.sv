// Reference model, time source, queues and links of the egress scheduler testbench
package dnd_egress_tb_pkg;

  import dnd_egress_pkg::*;

  localparam longint NS_PER_S = 64'd1_000_000_000;
  localparam int GATE_L = GATE_LATENCY;
  localparam longint WINDOW_LIMIT = (64'd1 << WINDOW_W) - 1;
  localparam longint FOREVER = 64'h1FFF_FFFF_FFFF_FFFF;
  localparam longint NO_CHECK = -1;
  localparam longint UNKNOWN = -2;
  localparam int MIN_GAP = 32;

  // Bounds the model allows for work it cannot see. The remainder unit takes at most
  // 40 cycles a request; the commit pass is given as about 200 cycles, and the model
  // allows 512 before it counts a commit late.
  localparam int REM_CYCLES = 40;
  localparam int PASS_CYCLES = 512;

  // Work conservation slack: a VC counts as surely eligible only with 8 ns to spare over
  // the fit margin, and as possibly eligible down to 8 ns below it
  localparam int SLACK_NS = 8;

  // Durations use the link_rate of the grant cycle; a change holds grants for two cycles
  localparam int RATE_CYCLES = 0;
  localparam int RATE_HOLD = 2;

  // A frame in place this many cycles is checked with its own duration
  localparam int SEEN_CYCLES = 4;

  // Records wait this many cycles before the model takes them, so that every bus write
  // is known before the first cycle it may act on
  localparam int LAG = 32;
  localparam int FLUSH_LAG = 6;
  localparam int HIST = 32;
  localparam int RING = 16;

  localparam int MAX_SHOWN = 25;

  function automatic longint mod_pos(longint a, longint m);
    longint r = a % m;
    return r < 0 ? r + m : r;
  endfunction

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Time from ns to the nanosecond position at, reading both within one second
  function automatic longint ahead(longint ns, longint at);
    return mod_pos(at - ns, NS_PER_S);
  endfunction

  function automatic longint add_run(longint a, longint b);
    if (a >= FOREVER || b >= FOREVER) return FOREVER;
    return a + b;
  endfunction

  function automatic string mode_name(port_mode_e mode);
    case (mode)
      MODE_DISABLED: return "DISABLED";
      MODE_IDLE: return "IDLE";
      MODE_FIRST: return "FIRST";
      MODE_RUNNING: return "RUNNING";
      MODE_SAFE_ANCHOR: return "SAFE_ANCHOR";
      MODE_SAFE_READY: return "SAFE_READY";
      default: return "?";
    endcase
  endfunction

  // Effective list, run table and longest runs of one committed bank
  class gate_list;
    int num_vcs;
    longint cycle;
    longint phase;
    int length;
    int shift;
    int count;
    int shorts;
    longint start[MAX_LIST_DEPTH];
    longint span[MAX_LIST_DEPTH];
    bit [MAX_VCS-1:0] mask[MAX_LIST_DEPTH];
    longint run[MAX_LIST_DEPTH][MAX_VCS];
    int units[MAX_LIST_DEPTH][MAX_VCS];
    bit endless[MAX_VCS];
    int longest[MAX_VCS];
    longint best[MAX_VCS];

    function new(int num_vcs);
      this.num_vcs = num_vcs;
    endfunction

    function void build(bit [31:0] words[MAX_LIST_DEPTH], longint c, longint p, int n, int sh);
      longint s = 0;
      longint interval;
      longint used;
      bit [MAX_VCS-1:0] vcs = '0;
      for (int v = 0; v < num_vcs; v++) vcs[v] = 1'b1;
      cycle = c;
      phase = p;
      length = n;
      shift = sh;
      count = 0;
      shorts = 0;

      // Effective intervals
      for (int k = 0; k < n; k++) begin
        interval = longint'(words[k][23:0]);
        used = interval < MIN_GAP ? MIN_GAP : interval;
        if (interval < MIN_GAP) shorts++;
        start[k] = s;
        mask[k] = words[k][31:24] & vcs;
        count = k + 1;
        if (k == n - 1 || s + used >= c) begin
          span[k] = c - s;
          break;
        end
        if (c - (s + used) < MIN_GAP) begin
          span[k] = c - s;
          shorts++;
          break;
        end
        span[k] = used;
        s += used;
      end

      // Runs, walked backwards from an entry that closes the VC
      for (int v = 0; v < num_vcs; v++) begin
        int closed = -1;
        for (int k = 0; k < count; k++) if (!mask[k][v]) closed = k;
        endless[v] = closed < 0;
        longest[v] = 0;
        best[v] = 0;
        if (endless[v]) begin
          for (int k = 0; k < count; k++) begin
            run[k][v] = FOREVER;
            units[k][v] = 255;
          end
          longest[v] = 255;
          best[v] = WINDOW_LIMIT;
          continue;
        end
        run[closed][v] = 0;
        for (int i = 1; i < count; i++) begin
          int k = (closed - i + count) % count;
          int next = (k + 1) % count;
          run[k][v] = mask[k][v] ? span[k] + run[next][v] : 0;
        end
        for (int k = 0; k < count; k++) begin
          longint stored = run[k][v] >> shift;
          units[k][v] = stored > 255 ? 255 : int'(stored);
          if (units[k][v] > longest[v]) longest[v] = units[k][v];
        end
        for (int k = 0; k < count; k++) begin
          int next = (k + 1) % count;
          longint w;
          if (!mask[k][v]) continue;
          w = span[k] + (mask[next][v] ? stored_ns(next, v) : 0);
          best[v] = max2(best[v], min2(w, WINDOW_LIMIT));
        end
      end
    endfunction

    function longint stored_ns(int k, int v);
      return longint'(units[k][v]) << shift;
    endfunction

    function longint longest_ns(int v);
      return longint'(longest[v]) << shift;
    endfunction

    // A head is due for a drop when its duration and the drop margin (fit margin, window
    // lag and one run unit) exceed the longest run of its VC
    function bit drops(int v);
      return longest[v] != 0 && longest[v] != 255;
    endfunction

    function bit due(int v, longint duration);
      longint margin = FIT_MARGIN_NS + DROP_LAG_NS + (longint'(1) << shift);
      return drops(v) && duration + (margin << 8) > (longest_ns(v) << 8);
    endfunction

    function longint offset(longint ns);
      return mod_pos(ns - phase, cycle);
    endfunction

    function int entry_at(longint off);
      int low = 0;
      int high = count - 1;
      while (low < high) begin
        int mid = (low + high + 1) / 2;
        if (start[mid] <= off) low = mid;
        else high = mid - 1;
      end
      return low;
    endfunction

    function bit [MAX_VCS-1:0] mask_at(longint ns);
      return mask[entry_at(offset(ns))];
    endfunction

    // First grid start at least 32 ns past ns, as a nanosecond position
    function longint found_after(longint ns);
      longint from = mod_pos(ns + MIN_GAP, NS_PER_S);
      longint off = offset(from);
      return mod_pos(from + (off == 0 ? 0 : cycle - off), NS_PER_S);
    endfunction

    // Time from ns until the gate of v closes when the list keeps running
    function longint close_after(longint ns, int v);
      longint off = offset(ns);
      int k = entry_at(off);
      int next = (k + 1) % count;
      if (!mask[k][v]) return 0;
      if (endless[v]) return FOREVER;
      return start[k] + span[k] - off + (mask[next][v] ? run[next][v] : 0);
    endfunction

    // The window the specification gives for a sample in this list. It does not ask for
    // v to be open in the current entry, so a VC about to open has the rest of the entry
    // before its run.
    function longint window_at(longint ns, int v);
      longint off = offset(ns);
      int k = entry_at(off);
      int next = (k + 1) % count;
      return start[k] + span[k] - off + (mask[next][v] ? stored_ns(next, v) : 0);
    endfunction

    // Gate of v from a list start on: how long it stays open, exact and as stored
    function longint first_run(int v);
      return mask[0][v] ? run[0][v] : 0;
    endfunction

    function longint first_stored(int v);
      return mask[0][v] ? stored_ns(0, v) : 0;
    endfunction

    function string describe();
      string text = $sformatf("C %0d P %0d N %0d shift %0d started %0d short %0d:", cycle, phase,
                              length, shift, count, shorts);
      for (int k = 0; k < count && k < 8; k++)
        text = {text, $sformatf(" [%0d %0d %02x]", start[k], span[k], mask[k])};
      if (count > 8) text = {text, " ..."};
      return text;
    endfunction
  endclass

  // One cycle of the ports as the testbench saw it at the falling edge
  class cycle_record;
    longint cycle;
    bit in_reset;
    bit time_valid;
    longint sec;
    longint ns;
    bit [MAX_VCS-1:0] head_valid[MAX_PORTS];
    int head_len[MAX_PORTS][MAX_VCS];
    longint head_age[MAX_PORTS][MAX_VCS];
    bit [MAX_PORTS-1:0] link_ready;
    bit [MAX_PORTS-1:0] link_done;
    int link_rate[MAX_PORTS];
    int inflight[MAX_PORTS];
    bit [MAX_VCS-1:0] gate[MAX_PORTS];
    bit [MAX_PORTS-1:0] grant_valid;
    bit [MAX_PORTS-1:0] grant_drop;
    int grant_vc[MAX_PORTS];
    bit irq;

    // Filled in by the model
    bit jump;
    longint advance;
    bit [MAX_PORTS-1:0] settled;
    bit [MAX_VCS-1:0] sure[MAX_PORTS];
    bit [MAX_VCS-1:0] maybe[MAX_PORTS];
    bit [MAX_VCS-1:0] must_drop[MAX_PORTS];
    int last_served[MAX_PORTS];
  endclass

  // One reading of a port's state. The model keeps every reading that the outputs seen
  // so far allow, because anchors and ENABLE writes finish at times the ports do not show.
  class port_state;
    int num_vcs;
    int num_ports;
    port_mode_e mode;
    bit in_jump;
    int run_bank;
    gate_list running;
    gate_list pending;
    longint change_abs;

    // Commit: 0 none, 1 in check, pass or anchor, 2 pending grid anchored
    int commit;
    longint commit_from;
    longint commit_deadline;
    longint pend_found;
    longint pend_found_abs;
    bit pend_crossed;

    // Running grid after a jump: 0 nothing to anchor, 1 anchoring, 2 anchored
    int anchor;
    longint anchor_deadline;
    longint run_found;

    int swaps;
    int jumps;
    bit [NUM_CAUSES-1:0] causes;
    longint resumed_at;
    longint swapped_at;

    bit [MAX_VCS-1:0] gate_at[RING];
    port_mode_e mode_at[RING];
    gate_list list_at[RING];
    // Windows of each sample: the largest and the smallest the port may have had
    longint window_hi[RING][MAX_VCS];
    longint window_lo[RING][MAX_VCS];
    string death;

    function new(int num_ports, int num_vcs);
      this.num_ports = num_ports;
      this.num_vcs = num_vcs;
      mode = MODE_DISABLED;
      run_bank = 0;
      death = "";
      resumed_at = -1;
      swapped_at = -1;
      for (int i = 0; i < RING; i++) begin
        gate_at[i] = '0;
        mode_at[i] = MODE_DISABLED;
        list_at[i] = null;
        for (int v = 0; v < MAX_VCS; v++) begin
          window_hi[i][v] = UNKNOWN;
          window_lo[i][v] = UNKNOWN;
        end
      end
    endfunction

    function port_state copy();
      port_state c = new(num_ports, num_vcs);
      c.mode = mode;
      c.in_jump = in_jump;
      c.run_bank = run_bank;
      c.running = running;
      c.pending = pending;
      c.change_abs = change_abs;
      c.commit = commit;
      c.commit_from = commit_from;
      c.commit_deadline = commit_deadline;
      c.pend_found = pend_found;
      c.pend_found_abs = pend_found_abs;
      c.pend_crossed = pend_crossed;
      c.anchor = anchor;
      c.anchor_deadline = anchor_deadline;
      c.run_found = run_found;
      c.swaps = swaps;
      c.jumps = jumps;
      c.causes = causes;
      c.resumed_at = resumed_at;
      c.swapped_at = swapped_at;
      c.gate_at = gate_at;
      c.mode_at = mode_at;
      c.list_at = list_at;
      c.window_hi = window_hi;
      c.window_lo = window_lo;
      c.death = death;
      return c;
    endfunction

    // Readings that behave the same from now on, where this one allows every output that
    // the other allows. A pending grid found before the change time swaps at the same start
    // whatever start it found.
    function bit covers(port_state o);
      longint mine = pend_found_abs;
      longint theirs = o.pend_found_abs;
      if (mode != o.mode || in_jump != o.in_jump || run_bank != o.run_bank) return 0;
      if (running != o.running || pending != o.pending || change_abs != o.change_abs) return 0;
      if (commit != o.commit || anchor != o.anchor) return 0;
      if (commit == 2) begin
        if (mine <= change_abs) mine = change_abs;
        if (theirs <= change_abs) theirs = change_abs;
        if (mine != theirs) return 0;
        if (pend_crossed != o.pend_crossed && !(pend_found_abs <= change_abs &&
                                                o.pend_found_abs <= change_abs))
          return 0;
      end
      if (anchor == 2 && run_found != o.run_found) return 0;
      if (swaps != o.swaps || jumps != o.jumps || causes != o.causes) return 0;
      if (gate_at != o.gate_at || list_at != o.list_at) return 0;

      // An anchor that finished earlier only allows more, because SAFE_READY takes grants
      // that SAFE_ANCHOR refuses. After a jump both readings are in SAFE_ANCHOR again, so
      // the one whose anchor finished first is the one to keep.
      for (int i = 0; i < RING; i++) begin
        port_mode_e a = mode_at[i] == MODE_SAFE_ANCHOR ? MODE_SAFE_READY : mode_at[i];
        port_mode_e b = o.mode_at[i] == MODE_SAFE_ANCHOR ? MODE_SAFE_READY : o.mode_at[i];
        if (a != b) return 0;
        if (mode_at[i] == MODE_SAFE_ANCHOR && o.mode_at[i] == MODE_SAFE_READY) return 0;
      end
      return 1;
    endfunction

    function bit has_list();
      return running != null || commit != 0;
    endfunction

    function void disable_port();
      mode = MODE_DISABLED;
      running = null;
      pending = null;
      commit = 0;
      anchor = 0;
    endfunction

    function void cancel();
      if (commit == 0) return;
      commit = 0;
      pending = null;
      if (mode == MODE_FIRST) mode = MODE_IDLE;
      else if ((mode == MODE_SAFE_ANCHOR || mode == MODE_SAFE_READY) && running == null)
        mode = MODE_IDLE;
    endfunction

    function void start_commit(gate_list list, longint change, longint from, longint deadline);
      pending = list;
      change_abs = change;
      commit = 1;
      commit_from = from;
      commit_deadline = deadline;
      pend_crossed = 0;
      if (mode == MODE_IDLE) mode = MODE_FIRST;
    endfunction

    function void finish_anchor(longint ns);
      run_found = running.found_after(ns);
      anchor = 2;
    endfunction

    function void finish_pending(longint sec, longint ns);
      pend_found = pending.found_after(ns);
      pend_found_abs = sec * NS_PER_S + ns + ahead(ns, pend_found);
      pend_crossed = 0;
      commit = 2;
    endfunction

    function void swap(longint s);
      running = pending;
      pending = null;
      commit = 0;
      run_bank ^= 1;
      swaps++;
      causes[CAUSE_SWAP] = 1'b1;
      mode = MODE_RUNNING;
      anchor = 0;
      swapped_at = s;
    endfunction

    // Pending-grid start ahead of a sample, in ns, with the swap it brings
    function longint next_pending(longint ns);
      longint off;
      if (!pend_crossed) return ahead(ns, pend_found);
      off = pending.offset(ns);
      return off == 0 ? pending.cycle : pending.cycle - off;
    endfunction

    function longint time_to_swap(longint sec, longint ns);
      longint first = next_pending(ns);
      longint to_change = change_abs - (sec * NS_PER_S + ns);
      longint steps;
      if (to_change <= first) return first;
      steps = (to_change - first + pending.cycle - 1) / pending.cycle;
      return first + steps * pending.cycle;
    endfunction

    // One sample of the time bus
    function void step(longint s, longint sec, longint ns, bit jump, longint advance,
                       bit [MAX_VCS-1:0] safe_mask);
      bit [MAX_VCS-1:0] all = '0;
      bit [MAX_VCS-1:0] gate;
      for (int v = 0; v < num_vcs; v++) all[v] = 1'b1;

      if (mode != MODE_DISABLED && mode != MODE_IDLE) begin
        if (jump) begin
          if (!in_jump) begin
            jumps++;
            causes[CAUSE_JUMP] = 1'b1;
          end
          mode = MODE_SAFE_ANCHOR;
          if (running != null) begin
            anchor = 1;
            anchor_deadline = s + 2 * num_ports * REM_CYCLES;
          end
          if (commit != 0) begin
            commit = 1;
            pend_crossed = 0;
            commit_deadline = max2(commit_deadline, s + 2 * num_ports * REM_CYCLES);
          end
        end else begin
          bit swapped = 0;
          if (commit == 2) begin
            longint start_ns = -1;
            if (!pend_crossed) begin
              if (ahead(pend_found, ns) < advance) begin
                pend_crossed = 1;
                start_ns = pend_found;
              end
            end else begin
              longint off = pending.offset(ns);
              if (off < advance) start_ns = mod_pos(ns - off, NS_PER_S);
            end
            if (start_ns >= 0) begin
              longint start_abs = (sec - (ns < start_ns ? 1 : 0)) * NS_PER_S + start_ns;
              if (start_abs >= change_abs) begin
                swap(s);
                swapped = 1;
              end
            end
          end
          if (!swapped && anchor == 2 && ahead(run_found, ns) < advance) begin
            mode = MODE_RUNNING;
            anchor = 0;
            resumed_at = s;
          end
          if (mode == MODE_SAFE_ANCHOR && anchor != 1 && commit != 1) mode = MODE_SAFE_READY;
        end
        in_jump = jump;
      end else begin
        in_jump = jump;
      end

      case (mode)
        MODE_RUNNING: gate = running.mask_at(ns);
        MODE_SAFE_ANCHOR, MODE_SAFE_READY: gate = safe_mask;
        default: gate = all;
      endcase
      gate_at[s%RING] = gate & all;
      mode_at[s%RING] = mode;
      list_at[s%RING] = running;
      for (int v = 0; v < num_vcs; v++) begin
        if (jump) begin
          window_hi[s%RING][v] = UNKNOWN;
          window_lo[s%RING][v] = UNKNOWN;
        end else begin
          window_of(v, sec, ns, window_lo[s%RING][v], window_hi[s%RING][v]);
        end
      end
    endfunction

    // Window of the specification for VC v at a sample
    // A commit in check or pass leaves the windows alone; while its grid is anchored only
    // the change-time term applies. The model cannot tell the two apart, so lo takes the
    // term and hi does not.
    function void window_of(int v, longint sec, longint ns, output longint lo, output longint hi);
      longint w;
      longint to_change = change_abs - (sec * NS_PER_S + ns);
      longint change_term = to_change <= 0 ? 0 : (to_change < (64'd1 << WINDOW_W) ? to_change :
                                                   WINDOW_LIMIT);
      case (mode)
        MODE_DISABLED, MODE_IDLE: begin
          lo = NO_CHECK;
          hi = NO_CHECK;
          return;
        end
        MODE_SAFE_ANCHOR: begin
          lo = 0;
          hi = 0;
          return;
        end
        MODE_RUNNING: w = running.window_at(ns, v);
        MODE_FIRST: begin
          if (commit != 2) begin
            lo = change_term;
            hi = NO_CHECK;
            return;
          end
          w = WINDOW_LIMIT;
        end
        MODE_SAFE_READY: begin
          if (running != null && anchor == 2) w = ahead(ns, run_found) + running.first_stored(v);
          else w = WINDOW_LIMIT;
        end
        default: begin
          lo = UNKNOWN;
          hi = UNKNOWN;
          return;
        end
      endcase
      w = min2(w, WINDOW_LIMIT);
      lo = w;
      hi = w;
      if (commit == 2) begin
        longint first = next_pending(ns);
        if (first >= to_change) w = min2(w, first + pending.first_stored(v));
        else if (to_change > 0 && to_change < (64'd1 << WINDOW_W)) w = min2(w, to_change);
        lo = min2(w, WINDOW_LIMIT);
        hi = lo;
      end else if (commit == 1) begin
        lo = min2(w, change_term);
      end
    endfunction

    // When the gate of v closes after a grant, in the schedule this reading knows
    function longint close_of(int v, longint sec, longint ns, bit [MAX_VCS-1:0] safe_mask);
      longint d;
      case (mode)
        MODE_RUNNING: d = running.close_after(ns, v);
        MODE_FIRST: d = FOREVER;
        MODE_SAFE_READY: begin
          if (!safe_mask[v]) d = 0;
          else if (running != null && anchor == 2)
            d = add_run(ahead(ns, run_found), running.first_run(v));
          else d = FOREVER;
        end
        MODE_SAFE_ANCHOR: d = 0;
        default: return FOREVER;
      endcase
      if (commit == 2) begin
        longint to_swap = time_to_swap(sec, ns);
        if (to_swap < d) d = add_run(to_swap, pending.first_run(v));
      end
      return d;
    endfunction
  endclass

  // A bus write as the model applies it
  class bus_event;
    longint taken;
    longint answered;
    longint at;
    int address;
    bit [31:0] data;
    bit [3:0] strobes;
    bit [1:0] resp;
    bit done;
  endclass

  // Frame in flight for the overrun count
  class flight;
    int vc;
    longint granted;
    bit closed;
  endclass

  class egress_model;
    int num_ports;
    int num_vcs;
    int list_depth;
    bit [MAX_VCS-1:0] all_vcs;

    // Registers
    bit enable[MAX_PORTS];
    bit [31:0] safe_mask[MAX_PORTS];
    bit [31:0] vc_priority[MAX_PORTS];
    bit [31:0] overhead[MAX_PORTS];
    bit [31:0] byte_time[MAX_PORTS][NUM_RATES];
    bit [31:0] irq_enable[MAX_PORTS];
    bit [31:0] bank_cycle[MAX_PORTS][2];
    bit [31:0] bank_phase[MAX_PORTS][2];
    bit [31:0] bank_length[MAX_PORTS][2];
    bit [31:0] bank_shift[MAX_PORTS][2];
    bit [31:0] bank_entry[MAX_PORTS][2][MAX_LIST_DEPTH];
    bit entry_written[MAX_PORTS][2][MAX_LIST_DEPTH];
    bit [31:0] change_lo[MAX_PORTS];
    bit [31:0] change_hi[MAX_PORTS];
    bit [31:0] change_ns[MAX_PORTS];
    gate_list run_params[MAX_PORTS];
    longint refuse_until[MAX_PORTS];

    // Counts that follow from what the outputs did
    longint drops[MAX_PORTS];
    longint overruns[MAX_PORTS];
    longint refused[MAX_PORTS];
    longint shorts[MAX_PORTS];
    longint grants[MAX_PORTS][MAX_VCS];
    bit [NUM_CAUSES-1:0] causes[MAX_PORTS];
    flight flights[MAX_PORTS][$];
    int last_served[MAX_PORTS];

    port_state hyps[MAX_PORTS][$];

    // Cycles
    cycle_record waiting[$];
    cycle_record hist[$];
    bus_event events[$];
    longint processed;
    bit in_reset;
    longint release_cycle;
    bit prev_valid;
    longint prev_ns;
    longint last_jump;
    longint quiet_from[MAX_PORTS];
    longint quiet_until[MAX_PORTS];
    longint rate_changed[MAX_PORTS];
    longint disable_from[MAX_PORTS];
    longint disable_to[MAX_PORTS];

    // Results
    int errors;
    longint gate_checks;
    longint grant_checks;
    longint fit_checks;
    longint tight_checks;
    longint drop_checks;
    longint work_checks;
    longint rate_checks;
    longint rank_checks;
    longint swaps_seen;
    longint jump_ends[$];

    function new(int num_ports, int num_vcs, int list_depth);
      this.num_ports = num_ports;
      this.num_vcs = num_vcs;
      this.list_depth = list_depth;
      all_vcs = '0;
      for (int v = 0; v < num_vcs; v++) all_vcs[v] = 1'b1;
      in_reset = 1;
      processed = -1;
      last_jump = -1000000;
      reset_state();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= MAX_SHOWN) $error("model: %s", text);
      else if (errors == MAX_SHOWN + 1) $display("model: further errors are counted, not shown");
    endfunction

    function void reset_state();
      for (int p = 0; p < MAX_PORTS; p++) begin
        port_state h = new(num_ports, num_vcs);
        enable[p] = 0;
        safe_mask[p] = 0;
        vc_priority[p] = 0;
        overhead[p] = 0;
        irq_enable[p] = 0;
        change_lo[p] = 0;
        change_hi[p] = 0;
        change_ns[p] = 0;
        for (int r = 0; r < NUM_RATES; r++) byte_time[p][r] = 0;
        for (int b = 0; b < 2; b++) begin
          bank_cycle[p][b] = 0;
          bank_phase[p][b] = 0;
          bank_length[p][b] = 0;
          bank_shift[p][b] = 0;
          for (int e = 0; e < MAX_LIST_DEPTH; e++) entry_written[p][b][e] = 0;
        end
        refuse_until[p] = -1;
        drops[p] = 0;
        overruns[p] = 0;
        refused[p] = 0;
        shorts[p] = 0;
        causes[p] = '0;
        for (int v = 0; v < MAX_VCS; v++) grants[p][v] = 0;
        flights[p].delete();
        last_served[p] = num_vcs - 1;
        hyps[p].delete();
        hyps[p].push_back(h);
        quiet_from[p] = -1;
        quiet_until[p] = -1;
        rate_changed[p] = -1000;
        disable_from[p] = -1;
        disable_to[p] = -1;
      end
    endfunction

    // Feeding

    function void push(cycle_record r);
      waiting.push_back(r);
      while (waiting.size() > LAG) process(waiting.pop_front());
    endfunction

    function void flush(longint now);
      while (waiting.size() > 0 && waiting[0].cycle <= now - FLUSH_LAG) process(waiting.pop_front());
    endfunction

    function void bus_write(longint taken, longint answered, int address, bit [31:0] data,
                            bit [3:0] strobes, bit [1:0] resp);
      bus_event e = new();
      e.taken = taken;
      e.answered = answered;
      e.at = taken - 3;
      e.address = address & ~3;
      e.data = data;
      e.strobes = strobes;
      e.resp = resp;
      if (e.at <= processed && !in_reset) begin
        error($sformatf("write to 0x%04x taken in cycle %0d reached the model after cycle %0d",
                        address, taken, processed));
      end
      events.push_back(e);
    endfunction

    function int prio(int p, int v);
      return int'((vc_priority[p] >> (4 * v)) & 7);
    endfunction

    function longint duration(int p, int len, int rate);
      return longint'(len) * longint'(byte_time[p][rate][15:0]) + (longint'(overhead[p][15:0]) << 8);
    endfunction

    // Cycles since a frame was first seen; a link_rate change makes every frame new
    function longint age_of(int p, int v, cycle_record r);
      return min2(r.head_age[p][v], r.cycle - rate_changed[p]);
    endfunction

    function int edit_bank(int p);
      return hyps[p][0].run_bank ^ 1;
    endfunction

    function port_state state(int p);
      return hyps[p][0];
    endfunction

    function bit settled_port(int p);
      return hyps[p].size() == 1;
    endfunction

    function cycle_record back(int k);
      if (k >= hist.size()) return null;
      return hist[hist.size() - 1 - k];
    endfunction

    // Cycles

    function void process(cycle_record r);
      longint t = r.cycle;
      processed = t;
      hist.push_back(r);
      if (hist.size() > HIST) void'(hist.pop_front());

      if (r.in_reset) begin
        check_reset_quiet(r);
        if (!in_reset) reset_state();
        in_reset = 1;
        prev_valid = 0;
        return;
      end
      if (in_reset) begin
        in_reset = 0;
        release_cycle = t;
        reset_state();
      end

      // Sample class
      r.advance = 0;
      if (!r.time_valid || !prev_valid || r.ns >= NS_PER_S) r.jump = 1;
      else begin
        r.advance = mod_pos(r.ns - prev_ns, NS_PER_S);
        r.jump = r.advance > ADVANCE_MAX;
      end
      prev_valid = r.time_valid;
      prev_ns = r.ns;
      if (r.jump) begin
        if (last_jump != t - 1) jump_ends.push_back(t);
        last_jump = t;
      end

      for (int p = 0; p < num_ports; p++) begin
        cycle_record earlier = back(1);
        if (earlier != null && !earlier.in_reset && earlier.link_rate[p] != r.link_rate[p])
          rate_changed[p] = t;
      end

      apply_events(t);
      for (int p = 0; p < num_ports; p++) process_port(p, r);
    endfunction

    function void check_reset_quiet(cycle_record r);
      for (int p = 0; p < num_ports; p++) begin
        if (r.gate[p] != '0)
          error($sformatf("cycle %0d: port %0d gate_mask %02x in reset", r.cycle, p, r.gate[p]));
        if (r.grant_valid[p])
          error($sformatf("cycle %0d: port %0d grant_valid high in reset", r.cycle, p));
      end
    endfunction

    // Port of one cycle: every reading steps, then the outputs prune them
    function void process_port(int p, cycle_record r);
      longint t = r.cycle;
      port_state out[$];
      port_state later[$];
      port_state alive[$];
      port_state unique_states[$];

      for (int i = 0; i < hyps[p].size(); i++) begin
        port_state cands[$];
        int n;
        cands.push_back(hyps[p][i]);

        // ENABLE cleared: the port goes DISABLED in one of these samples
        if (disable_from[p] >= 0 && t >= disable_from[p]) begin
          n = cands.size();
          for (int j = 0; j < n; j++) begin
            if (cands[j].mode == MODE_DISABLED) continue;
            if (t >= disable_to[p]) cands[j].disable_port();
            else begin
              port_state c = cands[j].copy();
              c.disable_port();
              cands.push_back(c);
            end
          end
        end

        // Anchors may finish in any ordinary sample up to their bound
        if (!r.jump) begin
          n = cands.size();
          for (int j = 0; j < n; j++) begin
            if (cands[j].anchor != 1) continue;
            if (t >= cands[j].anchor_deadline) cands[j].finish_anchor(r.ns);
            else begin
              port_state c = cands[j].copy();
              c.finish_anchor(r.ns);
              cands.push_back(c);
            end
          end
          n = cands.size();
          for (int j = 0; j < n; j++) begin
            if (cands[j].commit != 1 || t < cands[j].commit_from || cands[j].in_jump) continue;
            if (t >= cands[j].commit_deadline) cands[j].finish_pending(r.sec, r.ns);
            else begin
              port_state c = cands[j].copy();
              c.finish_pending(r.sec, r.ns);
              cands.push_back(c);
            end
          end
        end

        // New readings go after the old ones
        foreach (cands[j]) begin
          cands[j].step(t, r.sec, r.ns, r.jump, r.advance, safe_mask[p][MAX_VCS-1:0]);
          if (j == 0) out.push_back(cands[j]);
          else later.push_back(cands[j]);
        end
      end
      foreach (later[i]) out.push_back(later[i]);
      if (disable_from[p] >= 0 && t >= disable_to[p]) begin
        disable_from[p] = -1;
        disable_to[p] = -1;
      end

      // Outputs against every reading
      foreach (out[i]) begin
        check_gate(p, out[i], r);
        if (r.grant_valid[p]) check_grant(p, out[i], r, i == 0);
      end
      if (r.grant_valid[p]) grant_checks++;
      if (t - GATE_L >= release_cycle) gate_checks++;

      foreach (out[i]) if (out[i].death == "") alive.push_back(out[i]);
      if (alive.size() == 0) begin
        error($sformatf("cycle %0d: port %0d: %s", t, p, out[0].death));
        foreach (out[i])
          if (i > 0 && i < 4 && out[i].death != out[0].death)
            $display("model:   other reading of port %0d: %s", p, out[i].death);
        out[0].death = "";
        alive.push_back(out[0]);
      end
      // A reading covered by another is dropped, and one that covers a kept reading
      // takes its place
      foreach (alive[i]) begin
        bit kept = 1;
        foreach (unique_states[j]) begin
          if (!kept) break;
          if (unique_states[j].covers(alive[i])) kept = 0;
          else if (alive[i].covers(unique_states[j])) begin
            unique_states[j] = alive[i];
            kept = 0;
          end
        end
        if (kept) unique_states.push_back(alive[i]);
      end
      hyps[p] = unique_states;
      if (hyps[p].size() == 1 && hyps[p][0].swapped_at == t) swaps_seen++;

      r.last_served[p] = last_served[p];
      if (r.grant_valid[p]) last_served[p] = r.grant_vc[p];
      port_checks(p, r);
      track_flights(p, r);
      selection_checks(p, r);
    endfunction

    function void check_gate(int p, port_state h, cycle_record r);
      longint t = r.cycle;
      bit [MAX_VCS-1:0] seen = r.gate[p] & all_vcs;
      bit [MAX_VCS-1:0] want;
      if (t - GATE_L < release_cycle) begin
        if (seen != '0 && seen != all_vcs && h.death == "")
          h.death = $sformatf("gate_mask %02x after release, expected closed or all open", seen);
        return;
      end
      want = h.gate_at[(t-GATE_L)%RING];
      if (seen != want && h.death == "") begin
        cycle_record sample = back(GATE_L);
        h.death = $sformatf("gate_mask %02x, expected %02x (%s at sample %0d, time %0d.%09d)",
                            seen, want, mode_name(h.mode_at[(t-GATE_L)%RING]), t - GATE_L,
                            sample == null ? 0 : sample.sec, sample == null ? 0 : sample.ns);
      end
    endfunction

    // Durations over the rates of the last cycles
    function void durations(int p, int len, output longint shortest, output longint longest);
      shortest = FOREVER;
      longest = 0;
      for (int k = 0; k <= RATE_CYCLES; k++) begin
        cycle_record b = back(k);
        longint d;
        if (b == null) continue;
        d = duration(p, len, b.link_rate[p]);
        shortest = min2(shortest, d);
        longest = max2(longest, d);
      end
    endfunction

    function void check_grant(int p, port_state h, cycle_record r, bit primary);
      longint t = r.cycle;
      int v = r.grant_vc[p];
      int len = r.head_len[p][v];
      longint shortest;
      longint longest;
      bit jumped = 0;
      if (v >= num_vcs) return;
      durations(p, len, shortest, longest);
      for (int k = 0; k <= GATE_L; k++) begin
        cycle_record b = back(k);
        if (b != null && b.jump) jumped = 1;
      end

      // Drops follow the list that gate_mask shows, and none comes in the four cycles
      // after gate_mask starts to show a new list
      if (r.grant_drop[p]) begin
        port_mode_e m = h.mode_at[(t-GATE_L)%RING];
        gate_list list = h.list_at[(t-GATE_L)%RING];
        bit legal = list != null && list.due(v, longest) &&
            (m == MODE_RUNNING || m == MODE_SAFE_ANCHOR || m == MODE_SAFE_READY);
        bit started = (h.swapped_at >= t - 2 * GATE_L + 1 && h.swapped_at <= t - GATE_L) ||
            (h.resumed_at >= t - 2 * GATE_L + 1 && h.resumed_at <= t - GATE_L);
        if (!legal && h.death == "")
          h.death = $sformatf("drop of VC %0d (%0d bytes, %0d/256 ns) that the list gate_mask shows keeps (%s)",
                              v, len, longest, mode_name(m));
        else if (started && h.death == "")
          h.death = $sformatf("drop of VC %0d within four cycles of a list start at gate_mask (swap at sample %0d, resumption at %0d)",
                              v, h.swapped_at, h.resumed_at);
        return;
      end

      begin
        bit allowed = 0;
        for (int k = 0; k <= GATE_L; k++)
          if (h.mode_at[(t-k)%RING] != MODE_SAFE_ANCHOR) allowed = 1;
        if (!allowed && h.death == "") begin
          h.death = $sformatf("grant of VC %0d in SAFE_ANCHOR", v);
          return;
        end
      end
      if (jumped) return;

      // Fit rule: one of the windows the selector may have used holds the frame and margin
      begin
        longint best = -1;
        bit open_check = 0;
        longint need = shortest;
        if (age_of(p, v, r) < SEEN_CYCLES) need = max2(need, duration(p, MAX_FRAME_LEN, r.link_rate[p]));
        for (int k = 2; k <= 10; k++) begin
          longint w = h.window_hi[(t-k)%RING][v];
          if (w == NO_CHECK || w == UNKNOWN) open_check = 1;
          else best = max2(best, w);
        end
        if (!open_check && need + (FIT_MARGIN_NS << 8) > (best << 8) && h.death == "") begin
          h.death = $sformatf({"grant of VC %0d (%0d bytes, in place %0d cycles, checked as %0d/256 ns) ",
                               "with windows of at most %0d ns in cycles %0d to %0d (%s)"}, v, len,
                              age_of(p, v, r), need, best, t - 10, t - 2, mode_name(h.mode));
          if ($test$plusargs("debug")) dump(p, h, v, v);
          return;
        end
      end

      begin
        longint close = h.close_of(v, r.sec, r.ns, safe_mask[p][MAX_VCS-1:0]);
        if (close >= FOREVER) return;
        if (shortest > (close << 8)) begin
          if (h.death == "")
            h.death = $sformatf({"grant of VC %0d (%0d bytes, %0d/256 ns) at %0d.%09d ends %0d/256 ns ",
                                 "after its gate closes (%s)"}, v, len, shortest, r.sec, r.ns,
                                shortest - (close << 8), mode_name(h.mode));
        end else if (primary) begin
          fit_checks++;
          if ((close << 8) - shortest < (2000 << 8)) tight_checks++;
        end
      end
    endfunction

    // With +debug, the last cycles of a port around a failed check
    function void dump(int p, port_state h, int v, int w);
      longint t = processed;
      $display("debug: port %0d %s, commit %0d, anchor %0d", p, mode_name(h.mode), h.commit, h.anchor);
      if (h.running != null) $display("debug: %s", h.running.describe());
      for (int k = 0; k <= 10; k++) begin
        cycle_record b = back(k);
        if (b == null) break;
        $display("debug: t-%0d ns %0d gate %02x heads %02x ready %0d grant %0d/%0d sure %02x maybe %02x | VC %0d len %0d age %0d window %0d..%0d | VC %0d len %0d age %0d window %0d..%0d",
                 k, b.ns, b.gate[p], b.head_valid[p], b.link_ready[p],
                 b.grant_valid[p], b.grant_vc[p], b.sure[p], b.maybe[p], v, b.head_len[p][v],
                 b.head_age[p][v], h.window_lo[(t-k)%RING][v], h.window_hi[(t-k)%RING][v], w,
                 b.head_len[p][w], b.head_age[p][w], h.window_lo[(t-k)%RING][w],
                 h.window_hi[(t-k)%RING][w]);
      end
    endfunction

    // Checks that need no reading of the port
    function void port_checks(int p, cycle_record r);
      longint t = r.cycle;
      int v = r.grant_vc[p];
      if (!r.grant_valid[p]) return;
      if (v >= num_vcs) begin
        error($sformatf("cycle %0d: port %0d grant of VC %0d, only %0d VCs", t, p, v, num_vcs));
        return;
      end
      if (!r.head_valid[p][v])
        error($sformatf("cycle %0d: port %0d %s of VC %0d without head_valid", t, p,
                        r.grant_drop[p] ? "drop" : "grant", v));
      if (t - rate_changed[p] < RATE_HOLD)
        error($sformatf("cycle %0d: port %0d %s of VC %0d within two cycles of a link_rate change",
                        t, p, r.grant_drop[p] ? "drop" : "grant", v));
      if (r.grant_drop[p]) begin
        drops[p]++;
        causes[p][CAUSE_DROP] = 1'b1;
        drop_checks++;
        if (age_of(p, v, r) < SEEN_CYCLES)
          error($sformatf("cycle %0d: port %0d drop of VC %0d %0d cycles after its frame was first seen",
                          t, p, v, age_of(p, v, r)));
        return;
      end
      grants[p][v]++;
      if (!r.link_ready[p])
        error($sformatf("cycle %0d: port %0d grant of VC %0d without link_ready", t, p, v));
      if (!r.gate[p][v])
        error($sformatf("cycle %0d: port %0d grant of VC %0d on a closed gate (%02x)", t, p, v,
                        r.gate[p]));
      if (r.inflight[p] >= INFLIGHT_DEPTH)
        error($sformatf("cycle %0d: port %0d grant with %0d frames in flight", t, p, r.inflight[p]));
    endfunction

    // Frames in flight and their overruns
    function void track_flights(int p, cycle_record r);
      for (int i = 0; i < flights[p].size(); i++) if (!r.gate[p][flights[p][i].vc]) flights[p][i].closed = 1;
      if (r.link_done[p] && flights[p].size() > 0) begin
        flight f = flights[p].pop_front();
        if (f.closed) begin
          overruns[p]++;
          causes[p][CAUSE_OVERRUN] = 1'b1;
        end
      end
      if (r.grant_valid[p] && !r.grant_drop[p]) begin
        flight f = new();
        f.vc = r.grant_vc[p];
        f.granted = r.cycle;
        f.closed = 0;
        flights[p].push_back(f);
      end
    endfunction

    // Eligibility as the model can be sure of it, then work conservation and rank
    function bit port_settled(int p, cycle_record r);
      longint t = r.cycle;
      port_state h;
      if (hyps[p].size() != 1) return 0;
      if (t < release_cycle + HIST) return 0;
      if (t - last_jump < HIST) return 0;
      if (quiet_until[p] >= 0 && t >= quiet_from[p] && t <= quiet_until[p]) return 0;
      if (t - rate_changed[p] <= SEEN_CYCLES + 4) return 0;
      h = hyps[p][0];
      for (int k = 1; k < RING - 2; k++) begin
        if (h.mode_at[(t-k)%RING] != h.mode || h.list_at[(t-k)%RING] != h.running) return 0;
      end
      if (h.mode == MODE_FIRST && h.commit != 2) return 0;
      return 1;
    endfunction

    function bit ahead_in_turn(int p, int u, int v, cycle_record r);
      int last = r.last_served[p];
      return (u - last - 1 + num_vcs) % num_vcs < (v - last - 1 + num_vcs) % num_vcs;
    endfunction

    function void selection_checks(int p, cycle_record r);
      longint t = r.cycle;
      port_state h = hyps[p][0];
      cycle_record r1 = back(1);
      cycle_record r2 = back(2);
      r.settled[p] = port_settled(p, r);
      r.sure[p] = '0;
      r.maybe[p] = '0;
      r.must_drop[p] = '0;
      if (r.settled[p]) begin
        for (int v = 0; v < num_vcs; v++) begin
          longint wmin = FOREVER;
          longint wmax = -FOREVER;
          bit no_check = 0;
          bit checked = 0;
          bit unknown = 0;
          longint d = duration(p, r.head_len[p][v], r.link_rate[p]);
          longint full = duration(p, MAX_FRAME_LEN, r.link_rate[p]);
          longint need;
          bit dropping = 0;
          if (!r.head_valid[p][v]) continue;
          if (h.running != null && h.running.due(v, d) &&
              (h.mode == MODE_RUNNING || h.mode == MODE_SAFE_ANCHOR || h.mode == MODE_SAFE_READY))
            dropping = 1;
          if (dropping) begin
            r.maybe[p][v] = 1'b1;
            if (age_of(p, v, r) >= SEEN_CYCLES) r.must_drop[p][v] = 1'b1;
            continue;
          end
          if (!r.gate[p][v] || h.mode == MODE_SAFE_ANCHOR) continue;
          for (int k = 0; k <= 8; k++) begin
            longint low = h.window_lo[(t-k)%RING][v];
            longint high = h.window_hi[(t-k)%RING][v];
            if (low == UNKNOWN || high == UNKNOWN) unknown = 1;
            else if (low == NO_CHECK && high == NO_CHECK) no_check = 1;
            else if (low == NO_CHECK || high == NO_CHECK) unknown = 1;
            else begin
              checked = 1;
              wmin = min2(wmin, low);
              wmax = max2(wmax, high);
            end
          end
          if (unknown) begin
            r.maybe[p][v] = 1'b1;
            continue;
          end
          // The port holds grants in the first cycle of the fit check, so a head is sure
          // only while every window it may be judged by is without the check
          if (no_check) begin
            r.maybe[p][v] = 1'b1;
            if (r.head_age[p][v] >= 1 && !checked) r.sure[p][v] = 1'b1;
            continue;
          end
          if (d + ((FIT_MARGIN_NS - SLACK_NS) << 8) <= (wmax << 8)) r.maybe[p][v] = 1'b1;
          need = age_of(p, v, r) >= SEEN_CYCLES ? d : max2(d, full);

          // The selector ranks one cycle ahead, so a frame first seen in this cycle cannot
          // have been ranked yet
          if (r.head_age[p][v] >= 1 && need + ((FIT_MARGIN_NS + SLACK_NS) << 8) <= (wmin << 8))
            r.sure[p][v] = 1'b1;
        end
      end

      // Rank: nothing of lower priority goes while a higher VC has been surely eligible
      if (r.grant_valid[p] && r1 != null && r2 != null && r.settled[p] && r1.settled[p] &&
          r2.settled[p]) begin
        int w = r.grant_vc[p];
        rank_checks++;
        // The ranking takes the frames in flight of the cycle it ranks for, so with four in
        // flight no grant is eligible and a drop of lower rank may go
        for (int v = 0; v < num_vcs; v++) begin
          bit held = r.sure[p][v] & r1.sure[p][v] & r2.sure[p][v] &
              (r.inflight[p] < INFLIGHT_DEPTH);
          bit dropping = r.must_drop[p][v] & r1.must_drop[p][v] & r2.must_drop[p][v];
          if ((held || dropping) && prio(p, v) > prio(p, w))
            error($sformatf("cycle %0d: port %0d %s of VC %0d (priority %0d) while VC %0d (priority %0d) is %s",
                            t, p, r.grant_drop[p] ? "drop" : "grant", w, prio(p, w), v,
                            prio(p, v), held ? "eligible" : "due for a drop"));
          if ((held || dropping) && prio(p, v) > prio(p, w) && $test$plusargs("debug"))
            dump(p, h, v, w);
        end
      end

      // Rate: the winner ranked in the cycle before goes when the link is ready, so a ready
      // link gets a grant in every cycle while a VC stays eligible
      if (r1 != null && r2 != null && r.settled[p] && r1.settled[p] && r2.settled[p] &&
          r.link_ready[p] && r.inflight[p] <= 2) begin
        bit [MAX_VCS-1:0] held = r.sure[p] & r1.sure[p] & r2.sure[p];
        int top_sure = -1;
        bit clear_top = 1;
        for (int v = 0; v < num_vcs; v++) if (held[v] && prio(p, v) > top_sure) top_sure = prio(p, v);
        // A winner that may lose its head or gate in the grant cycle leaves the cycle empty
        for (int u = 0; u < num_vcs; u++)
          if ((r1.maybe[p][u] | r.maybe[p][u]) && !(r1.sure[p][u] & r.sure[p][u]) &&
              prio(p, u) >= top_sure)
            clear_top = 0;
        if (held != '0 && clear_top) begin
          rate_checks++;
          if (!r.grant_valid[p])
            error($sformatf("cycle %0d: port %0d link ready and VCs %02x eligible since cycle t-2, no grant",
                            t, p, held));
        end
      end

      // Work conservation over cycles t-2 to t for a top-ranked VC
      if (r1 != null && r2 != null && r.settled[p] && r1.settled[p] && r2.settled[p]) begin
        for (int v = 0; v < num_vcs; v++) begin
          bit waiting_grant = r2.sure[p][v] & r1.sure[p][v] & r.sure[p][v] & r2.link_ready[p] &
              (r2.inflight[p] <= 2);
          bit waiting_drop = r2.must_drop[p][v] & r1.must_drop[p][v] & r.must_drop[p][v];
          bit top = 1;
          bit served = 0;
          if (!waiting_grant && !waiting_drop) continue;
          // Equal priorities take turns after the last VC granted or dropped
          for (int u = 0; u < num_vcs; u++) begin
            if (u == v || !(r2.maybe[p][u] | r1.maybe[p][u] | r.maybe[p][u])) continue;
            if (prio(p, u) > prio(p, v)) top = 0;
            if (prio(p, u) == prio(p, v) && (ahead_in_turn(p, u, v, r2) || ahead_in_turn(p, u, v, r1) ||
                                             ahead_in_turn(p, u, v, r)))
              top = 0;
          end
          if (!top) continue;
          if (r2.grant_valid[p] && prio(p, r2.grant_vc[p]) >= prio(p, v)) served = 1;
          if (r1.grant_valid[p] && prio(p, r1.grant_vc[p]) >= prio(p, v)) served = 1;
          if (r.grant_valid[p] && prio(p, r.grant_vc[p]) >= prio(p, v)) served = 1;

          // A link that falls again without a grant leaves nothing to check
          if (!served && waiting_grant && !waiting_drop && !(r1.link_ready[p] && r.link_ready[p]))
            continue;

          // A drop waits behind a grant of equal or higher rank that waits for link_ready
          if (!served && waiting_drop &&
              !(r2.link_ready[p] && r1.link_ready[p] && r.link_ready[p])) begin
            bit rival = 0;
            for (int u = 0; u < num_vcs; u++)
              if (u != v && (r2.maybe[p][u] | r1.maybe[p][u] | r.maybe[p][u]) &&
                  prio(p, u) >= prio(p, v))
                rival = 1;
            if (rival) continue;
          end
          work_checks++;
          if (!served) begin
            error($sformatf("cycle %0d: port %0d VC %0d %s and top-ranked since cycle %0d, nothing served",
                            t, p, v, waiting_grant ? "eligible with link_ready" : "due for a drop", t - 2));
            if (waiting_drop && h.running != null)
              $display("model:   head %0d bytes, %0d/256 ns, longest run %0d units of %0d ns",
                       r.head_len[p][v], duration(p, r.head_len[p][v], r.link_rate[p]),
                       h.running.longest[v], 1 << h.running.shift);
            if ($test$plusargs("debug")) dump(p, h, v, v);
          end
        end
      end
    endfunction

    // Bus writes

    function void quiet(int p, longint from, longint last);
      if (quiet_until[p] < from - 1 || quiet_until[p] < 0) quiet_from[p] = from;
      else quiet_from[p] = min2(quiet_from[p], from);
      quiet_until[p] = max2(quiet_until[p], last);
    endfunction

    function void apply_events(longint t);
      foreach (events[i]) if (!events[i].done && events[i].at <= t) apply(events[i], t);
      while (events.size() > 0 && events[0].done) void'(events.pop_front());
    endfunction

    // 0 OKAY, 2 SLVERR, 3 either
    function int expect_locked(int p, longint t);
      int locked = 0;
      int free = 0;
      for (int i = 0; i < hyps[p].size(); i++) if (hyps[p][i].commit != 0) locked++; else free++;
      if (t <= refuse_until[p]) return 3;
      if (locked > 0 && free > 0) return 3;
      return locked > 0 ? 2 : 0;
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobes, bit [31:0] field);
      bit [31:0] result = old;
      for (int b = 0; b < 4; b++) if (strobes[b]) result[8*b+:8] = data[8*b+:8];
      return result & field;
    endfunction

    function void answer(bus_event e, int expected, string what);
      if (expected == 3) return;
      if (int'(e.resp) != expected)
        error($sformatf("write of 0x%08x to 0x%04x (%s) answered %0d, expected %0d", e.data,
                        e.address, what, e.resp, expected));
    endfunction

    function void apply(bus_event e, longint t);
      int a = e.address;
      e.done = 1;
      if (a < 'h100) begin
        answer(e, 2, "global register");
        return;
      end
      if (a < 'h1000) begin
        int p = (a - 'h100) >> 8;
        int offset = a & 'hFF;
        if (p >= num_ports) begin
          answer(e, 2, "port above NUM_PORTS");
          return;
        end
        quiet(p, e.taken - 4, e.answered + HIST);
        port_write(p, offset, e, t);
        return;
      end
      if (a < 'h2000) begin
        int p = (a - 'h1000) >> 9;
        int bank = (a >> 8) & 1;
        int entry = (a & 'hFF) >> 2;
        int expected;
        if (p >= num_ports) begin
          answer(e, 2, "list of a port above NUM_PORTS");
          return;
        end
        if (entry >= list_depth) begin
          answer(e, 3, "entry above LIST_DEPTH");
          return;
        end
        expected = expect_locked(p, t);
        begin
          int on_running = 0;
          int on_edit = 0;
          for (int i = 0; i < hyps[p].size(); i++) if (hyps[p][i].run_bank == bank) on_running++; else on_edit++;
          if (on_running > 0 && on_edit == 0) expected = 2;
          else if (on_running > 0) expected = 3;
        end
        answer(e, expected, "list entry");
        if (e.resp == 2'b00) begin
          bank_entry[p][bank][entry] = merge(bank_entry[p][bank][entry], e.data, e.strobes, '1);
          entry_written[p][bank][entry] = 1;
        end
        return;
      end
      answer(e, 2, "beyond the map");
    endfunction

    function void port_write(int p, int offset, bus_event e, longint t);
      int edit = edit_bank(p);
      bit ok = e.resp == 2'b00;
      case (offset)
        PREG_CTRL: ctrl_write(p, e, t);
        PREG_STATUS, PREG_RUN_CYCLE, PREG_RUN_PHASE, PREG_RUN_LENGTH, PREG_RUN_SHIFT:
          answer(e, 2, "read-only register");
        PREG_EDIT_CYCLE, PREG_EDIT_PHASE, PREG_EDIT_LENGTH, PREG_EDIT_SHIFT,
        PREG_CHANGE_SEC_LO, PREG_CHANGE_SEC_HI, PREG_CHANGE_NS: begin
          answer(e, expect_locked(p, t), "locked register");
          if (!ok) return;
          case (offset)
            PREG_EDIT_CYCLE: bank_cycle[p][edit] = merge(bank_cycle[p][edit], e.data, e.strobes, 32'h3FFF_FFFF);
            PREG_EDIT_PHASE: bank_phase[p][edit] = merge(bank_phase[p][edit], e.data, e.strobes, 32'h3FFF_FFFF);
            PREG_EDIT_LENGTH: bank_length[p][edit] = merge(bank_length[p][edit], e.data, e.strobes, 32'h7F);
            PREG_EDIT_SHIFT: bank_shift[p][edit] = merge(bank_shift[p][edit], e.data, e.strobes, 32'hF);
            PREG_CHANGE_SEC_LO: change_lo[p] = merge(change_lo[p], e.data, e.strobes, '1);
            PREG_CHANGE_SEC_HI: change_hi[p] = merge(change_hi[p], e.data, e.strobes, 32'hFFFF);
            default: change_ns[p] = merge(change_ns[p], e.data, e.strobes, 32'h3FFF_FFFF);
          endcase
        end
        PREG_SAFE_MASK: begin
          answer(e, 0, "SAFE_MASK");
          if (ok) safe_mask[p] = merge(safe_mask[p], e.data, e.strobes, 32'hFF);
        end
        PREG_PRIORITY: begin
          answer(e, 0, "VC_PRIORITY");
          if (ok) vc_priority[p] = merge(vc_priority[p], e.data, e.strobes, priority_fields());
        end
        PREG_OVERHEAD: begin
          answer(e, 0, "OVERHEAD");
          if (ok) overhead[p] = merge(overhead[p], e.data, e.strobes, 32'hFFFF);
        end
        PREG_BYTE_TIME0, PREG_BYTE_TIME0 + 4, PREG_BYTE_TIME0 + 8, PREG_BYTE_TIME0 + 12: begin
          int rate = (offset - PREG_BYTE_TIME0) >> 2;
          answer(e, 0, "BYTE_TIME");
          if (ok) byte_time[p][rate] = merge(byte_time[p][rate], e.data, e.strobes, 32'hFFFF);
        end
        PREG_IRQ_STATUS: begin
          bit [31:0] cleared = merge(0, e.data, e.strobes, '1);
          answer(e, 0, "IRQ_STATUS");
          if (ok) begin
            causes[p] &= ~cleared[NUM_CAUSES-1:0];
            for (int i = 0; i < hyps[p].size(); i++) hyps[p][i].causes &= ~cleared[NUM_CAUSES-1:0];
          end
        end
        PREG_IRQ_ENABLE: begin
          answer(e, 0, "IRQ_ENABLE");
          if (ok) irq_enable[p] = merge(irq_enable[p], e.data, e.strobes, 32'h3F);
        end
        PREG_DROPS, PREG_OVERRUNS, PREG_JUMPS, PREG_SWAPS, PREG_REFUSED, PREG_SHORT: begin
          answer(e, 0, "counter");
          if (ok && e.strobes != 0) begin
            case (offset)
              PREG_DROPS: drops[p] = 0;
              PREG_OVERRUNS: overruns[p] = 0;
              PREG_JUMPS: for (int i = 0; i < hyps[p].size(); i++) hyps[p][i].jumps = 0;
              PREG_SWAPS: for (int i = 0; i < hyps[p].size(); i++) hyps[p][i].swaps = 0;
              PREG_REFUSED: refused[p] = 0;
              default: shorts[p] = 0;
            endcase
          end
        end
        default: begin
          if (offset >= PREG_GRANTS0 && offset < PREG_GRANTS0 + 4 * num_vcs) begin
            answer(e, 0, "GRANTS");
            if (ok && e.strobes != 0) grants[p][(offset-PREG_GRANTS0)>>2] = 0;
          end else begin
            answer(e, 2, "unmapped port offset");
          end
        end
      endcase
    endfunction

    function bit [31:0] priority_fields();
      bit [31:0] fields = '0;
      for (int v = 0; v < num_vcs; v++) fields[4*v+:3] = 3'b111;
      return fields;
    endfunction

    function bit refuses(int p, int bank);
      longint c = bank_cycle[p][bank];
      longint ph = bank_phase[p][bank];
      int n = bank_length[p][bank];
      if (c < 1000 || c > NS_PER_S) return 1;
      if (ph >= c) return 1;
      if (n == 0 || n > list_depth) return 1;
      if (NS_PER_S % c != 0) return 1;
      return 0;
    endfunction

    function void ctrl_write(int p, bus_event e, longint t);
      bit touched = e.strobes[0];
      bit new_enable = touched ? e.data[CTRL_ENABLE] : enable[p];
      bit commit = touched & e.data[CTRL_COMMIT];
      bit cancel = touched & e.data[CTRL_CANCEL];
      int expected = 0;
      // COMMIT is checked against ENABLE as the same write leaves it
      if (commit) begin
        if (!new_enable) expected = 2;
        else if (!cancel) expected = expect_locked(p, t);
        else if (t <= refuse_until[p]) expected = 3;
      end
      answer(e, expected, "CTRL");
      if (e.resp != 2'b00) return;

      if (enable[p] && !new_enable) begin
        disable_from[p] = e.taken - 3;
        disable_to[p] = e.answered;
        quiet(p, e.taken - 4, e.answered + HIST);
      end
      if (!enable[p] && new_enable) begin
        for (int i = 0; i < hyps[p].size(); i++) if (hyps[p][i].mode == MODE_DISABLED) hyps[p][i].mode = MODE_IDLE;
      end
      enable[p] = new_enable;
      if (cancel) for (int i = 0; i < hyps[p].size(); i++) hyps[p][i].cancel();
      if (commit && new_enable) begin
        int bank = edit_bank(p);
        if (refuses(p, bank)) begin
          refused[p]++;
          causes[p][CAUSE_REFUSED] = 1'b1;
          refuse_until[p] = e.answered + 2 * num_ports * REM_CYCLES + 8;
        end else begin
          gate_list list = new(num_vcs);
          bit [31:0] words[MAX_LIST_DEPTH];
          longint change = (longint'(change_hi[p][15:0]) << 32 | longint'(change_lo[p])) *
              NS_PER_S + longint'(change_ns[p]);
          for (int k = 0; k < MAX_LIST_DEPTH; k++) words[k] = bank_entry[p][bank][k];
          for (int k = 0; k < bank_length[p][bank] && k < list_depth; k++)
            if (!entry_written[p][bank][k])
              error($sformatf("port %0d commits bank %0d with entry %0d never written", p, bank, k));
          list.build(words, bank_cycle[p][bank], bank_phase[p][bank], bank_length[p][bank],
                     bank_shift[p][bank]);
          shorts[p] += list.shorts;
          if (list.shorts > 0) causes[p][CAUSE_SHORT] = 1'b1;
          for (int i = 0; i < hyps[p].size(); i++)
            hyps[p][i].start_commit(list, change, e.taken,
                                    e.answered + 4 * num_ports * REM_CYCLES + PASS_CYCLES);
        end
      end
    endfunction

    // Register reads

    // Expected value and the bits that are certain; resp 3 when either answer fits
    function void expect_read(int address, output int resp, output bit [31:0] value,
                              output bit [31:0] known);
      int a = address & ~3;
      resp = 0;
      value = 0;
      known = '1;
      if (a == REG_ID) value = ID_VALUE;
      else if (a == REG_SIZES) value = num_ports | (num_vcs << 8) | (list_depth << 16);
      else if (a == REG_IRQ_PORTS) begin
        for (int p = 0; p < num_ports; p++) if ((port_causes(p) & irq_enable[p][NUM_CAUSES-1:0]) != 0) value[p] = 1;
        if (!consensus_all()) known = 0;
      end else if (a < 'h100) resp = 2;
      else if (a < 'h1000) begin
        int p = (a - 'h100) >> 8;
        if (p >= num_ports) resp = 2;
        else port_read(p, a & 'hFF, resp, value, known);
      end else if (a < 'h2000) begin
        int p = (a - 'h1000) >> 9;
        int bank = (a >> 8) & 1;
        int entry = (a & 'hFF) >> 2;
        if (p >= num_ports) resp = 2;
        else if (entry >= list_depth) begin
          resp = 3;
          known = 0;
        end else begin
          value = bank_entry[p][bank][entry];
          if (!entry_written[p][bank][entry]) known = 0;
        end
      end else resp = 2;
    endfunction

    function bit consensus_all();
      for (int p = 0; p < num_ports; p++) if (hyps[p].size() != 1) return 0;
      return 1;
    endfunction

    function bit [NUM_CAUSES-1:0] port_causes(int p);
      return causes[p] | hyps[p][0].causes;
    endfunction

    function longint saturate(longint count);
      return count > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : count;
    endfunction

    function void port_read(int p, int offset, output int resp, output bit [31:0] value,
                            output bit [31:0] known);
      port_state h = hyps[p][0];
      int edit = h.run_bank ^ 1;
      int run = h.run_bank;
      bit single = hyps[p].size() == 1;
      resp = 0;
      value = 0;
      known = '1;
      case (offset)
        PREG_CTRL: value = enable[p];
        PREG_STATUS: begin
          value[2:0] = h.mode;
          value[STATUS_RUN_BANK] = h.run_bank[0];
          value[STATUS_PENDING] = h.commit == 2;
          known = 32'h0000_0017;
          if (h.commit != 1) known |= (32'h1 << STATUS_CHECKING) | (32'h1 << STATUS_PENDING);
          else if (h.mode == MODE_FIRST) known[2:0] = 3'b000;
          if (!single) known = 0;
        end
        PREG_EDIT_CYCLE: value = bank_cycle[p][edit];
        PREG_EDIT_PHASE: value = bank_phase[p][edit];
        PREG_EDIT_LENGTH: value = bank_length[p][edit];
        PREG_EDIT_SHIFT: value = bank_shift[p][edit];
        PREG_CHANGE_SEC_LO: value = change_lo[p];
        PREG_CHANGE_SEC_HI: value = change_hi[p];
        PREG_CHANGE_NS: value = change_ns[p];
        PREG_RUN_CYCLE: value = bank_cycle[p][run];
        PREG_RUN_PHASE: value = bank_phase[p][run];
        PREG_RUN_LENGTH: value = bank_length[p][run];
        PREG_RUN_SHIFT: value = bank_shift[p][run];
        PREG_SAFE_MASK: value = safe_mask[p];
        PREG_PRIORITY: begin
          value = vc_priority[p];
        end
        PREG_OVERHEAD: value = overhead[p];
        PREG_BYTE_TIME0: value = byte_time[p][0];
        PREG_BYTE_TIME0 + 4: value = byte_time[p][1];
        PREG_BYTE_TIME0 + 8: value = byte_time[p][2];
        PREG_BYTE_TIME0 + 12: value = byte_time[p][3];
        PREG_IRQ_STATUS: begin
          value = port_causes(p);
          if (!single) known = 0;
        end
        PREG_IRQ_ENABLE: value = irq_enable[p];
        PREG_DROPS: value = saturate(drops[p]);
        PREG_OVERRUNS: value = saturate(overruns[p]);
        PREG_JUMPS: begin
          value = saturate(h.jumps);
          if (!single) known = 0;
        end
        PREG_SWAPS: begin
          value = saturate(h.swaps);
          if (!single) known = 0;
        end
        PREG_REFUSED: value = saturate(refused[p]);
        PREG_SHORT: value = saturate(shorts[p]);
        default: begin
          if (offset >= PREG_GRANTS0 && offset < PREG_GRANTS0 + 4 * num_vcs)
            value = saturate(grants[p][(offset-PREG_GRANTS0)>>2]);
          else resp = 2;
        end
      endcase
    endfunction

    // Heads that the specification leaves waiting for good: a closed VC, a head too long
    // for every window of its VC, and one that only the fit margin keeps out
    function bit may_wait(int p, int v, int len, int rate);
      port_state h = hyps[p][0];
      longint d = duration(p, len, rate);
      gate_list list = h.running;
      case (h.mode)
        MODE_DISABLED, MODE_IDLE: return 0;
        MODE_RUNNING: ;
        default: return 1;
      endcase
      if (list.longest[v] == 0) return 1;
      if (d + ((FIT_MARGIN_NS + SLACK_NS) << 8) > (list.best[v] << 8)) return 1;
      return 0;
    endfunction
  endclass

  // Time bus of Dornoch-DPLL: 5/3 ns a cycle with the fraction carried, plus offsets
  class time_source;
    longint sec;
    longint ns;
    longint frac;
    longint increment;
    bit valid;
    int invalid_left;
    longint step_ns_pending;
    longint step_sec_pending;
    bit bad_ns_pending;

    bit out_valid;
    longint out_sec;
    longint out_ns;

    function new();
      sec = 1_000_000;
      ns = 0;
      frac = 0;
      valid = 1;
      set_ppb(0);
    endfunction

    // Frequency offset in parts per 10^9
    function void set_ppb(longint ppb);
      real per_cycle = (5.0 / 3.0) * (1.0 + real'(ppb) * 1.0e-9);
      increment = longint'(per_cycle * 4294967296.0);
    endfunction

    function void set_time(longint s, longint n);
      sec = s;
      ns = n;
      frac = 0;
    endfunction

    function void step_ns(longint delta);
      step_ns_pending += delta;
    endfunction

    function void step_sec(longint delta);
      step_sec_pending += delta;
    endfunction

    function void lose(int cycles);
      invalid_left = cycles;
    endfunction

    function void bad_ns();
      bad_ns_pending = 1;
    endfunction

    function void advance();
      frac += increment;
      ns += frac >>> 32;
      frac &= 64'hFFFF_FFFF;
      ns += step_ns_pending;
      sec += step_sec_pending;
      step_ns_pending = 0;
      step_sec_pending = 0;
      while (ns >= NS_PER_S) begin
        ns -= NS_PER_S;
        sec++;
      end
      while (ns < 0) begin
        ns += NS_PER_S;
        sec--;
      end
      out_sec = sec;
      out_ns = ns;
      out_valid = 1;
      if (invalid_left > 0) begin
        invalid_left--;
        out_valid = 0;
        out_ns = longint'($urandom);
        out_sec = longint'($urandom);
      end else if (bad_ns_pending) begin
        bad_ns_pending = 0;
        out_ns = NS_PER_S + longint'($urandom_range(0, 1000));
      end
    endfunction

    function longint now_abs();
      return sec * NS_PER_S + ns;
    endfunction
  endclass

  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_LOW = 2;

  // VC queues and link of one port
  class port_traffic;
    int port;
    int num_vcs;
    int queue[MAX_VCS][$];
    longint seen[MAX_VCS][$];
    int load[MAX_VCS];
    int min_len[MAX_VCS];
    int max_len[MAX_VCS];
    int depth[MAX_VCS];
    int backlog[MAX_VCS];
    bit stopped;

    int ready_mode;
    int ready_percent;
    int retry_percent;
    longint retry_cycles;
    int rate;
    int byte_time[NUM_RATES];
    int overhead;
    longint done_at[$];
    longint busy_until;
    longint last_done;

    int errors;
    longint sent;
    longint dropped;
    longint sent_vc[MAX_VCS];

    bit [MAX_VCS-1:0] head_valid;
    int head_len[MAX_VCS];
    bit [MAX_VCS-1:0] next_valid;
    int next_len[MAX_VCS];
    bit link_ready;
    bit link_done;
    int inflight_now;

    function new(int port, int num_vcs);
      this.port = port;
      this.num_vcs = num_vcs;
      ready_mode = READY_ALWAYS;
      for (int v = 0; v < MAX_VCS; v++) begin
        load[v] = 0;
        min_len[v] = 1;
        max_len[v] = MAX_FRAME_LEN;
        depth[v] = 8;
        backlog[v] = 0;
        sent_vc[v] = 0;
      end
      for (int r = 0; r < NUM_RATES; r++) byte_time[r] = 256;
    endfunction

    function void add(int v, int len, longint t);
      queue[v].push_back(len);
      seen[v].push_back(queue[v].size() <= 2 ? t + 1 : FOREVER);
    endfunction

    function void clear_link();
      done_at.delete();
      busy_until = 0;
      last_done = 0;
    endfunction

    function int pending_frames();
      int total = 0;
      for (int v = 0; v < num_vcs; v++) total += queue[v].size();
      return total;
    endfunction

    function longint duration(int len);
      return longint'(len) * byte_time[rate] + (longint'(overhead) << 8);
    endfunction

    // Cycle t as it was sampled; sets the inputs of cycle t + 1
    function void observe(longint t, bit in_reset, bit grant_valid, int grant_vc, bit grant_drop);
      if (in_reset) clear_link();
      if (link_done && done_at.size() > 0) void'(done_at.pop_front());
      if (grant_valid && !in_reset) begin
        if (grant_vc >= num_vcs || queue[grant_vc].size() == 0) begin
          errors++;
          $error("port %0d: %s of VC %0d in cycle %0d with an empty queue", port,
                 grant_drop ? "drop" : "grant", grant_vc, t);
        end else begin
          void'(queue[grant_vc].pop_front());
          void'(seen[grant_vc].pop_front());
          if (seen[grant_vc].size() >= 2 && seen[grant_vc][1] == FOREVER) seen[grant_vc][1] = t + 1;
          if (grant_drop) dropped++;
          else begin
            longint cycles = (duration(head_len[grant_vc]) * 3 + 5 * 256 - 1) / (5 * 256);
            longint start = max2(t, busy_until);
            longint done;
            if (cycles < 1) cycles = 1;
            busy_until = start + cycles;
            done = start + cycles;
            if (retry_percent > 0 && $urandom_range(0, 99) < retry_percent)
              done += longint'($urandom_range(0, int'(retry_cycles)));
            done = max2(done, last_done + 1);
            last_done = done;
            done_at.push_back(done);
            sent++;
            sent_vc[grant_vc]++;
          end
        end
      end

      // Arrivals
      for (int v = 0; v < num_vcs; v++) begin
        if (stopped) break;
        if (queue[v].size() >= depth[v]) continue;
        if (queue[v].size() < backlog[v] || (load[v] > 0 && $urandom_range(0, 999) < load[v]))
          add(v, $urandom_range(min_len[v], max_len[v]), t);
      end

      // Inputs of the next cycle
      for (int v = 0; v < num_vcs; v++) begin
        head_valid[v] = queue[v].size() > 0;
        head_len[v] = head_valid[v] ? queue[v][0] : 0;
        next_valid[v] = queue[v].size() > 1;
        next_len[v] = next_valid[v] ? queue[v][1] : 0;
      end
      inflight_now = done_at.size();
      link_done = done_at.size() > 0 && done_at[0] <= t + 1;
      case (ready_mode)
        READY_ALWAYS: link_ready = 1;
        READY_RANDOM: link_ready = $urandom_range(0, 99) < ready_percent;
        default: link_ready = 0;
      endcase
      // The link can start a frame only once the one before is on the wire
      if (busy_until > t + 1 || done_at.size() >= INFLIGHT_DEPTH) link_ready = 0;
    endfunction

    function longint age(int v, longint t);
      if (seen[v].size() == 0) return 0;
      return t - seen[v][0];
    endfunction
  endclass

  // Lists for the tests
  class list_maker;
    int num_vcs;
    int list_depth;
    bit [31:0] words[MAX_LIST_DEPTH];
    longint cycle;
    longint phase;
    int length;
    int shift;

    function new(int num_vcs, int list_depth);
      this.num_vcs = num_vcs;
      this.list_depth = list_depth;
    endfunction

    function bit [7:0] random_mask();
      bit [7:0] m = 8'($urandom);
      if ($urandom_range(0, 3) == 0) m = 8'hFF;
      return m;
    endfunction

    // Random entries that cover about the cycle, with a shift that lets 255 units hold
    // the longest frame of the port
    function void random_list(longint c, longint longest_frame_ns);
      longint total = 0;
      cycle = c;
      phase = longint'($urandom_range(0, 999)) * (c / 1000);
      length = $urandom_range(1, list_depth);
      for (int k = 0; k < length; k++) begin
        longint share = c / length;
        longint interval = longint'($urandom_range(int'(share / 2), int'(share * 3 / 2))) + 1;
        if ($urandom_range(0, 19) == 0 && k != length - 1) interval = $urandom_range(8, 40);
        words[k] = {random_mask(), 24'(interval)};
        total += interval;
      end
      shift = 0;
      while ((longint'(255) << shift) < longest_frame_ns + 200 && shift < 15) shift++;
      if ($urandom_range(0, 3) == 0 && shift > 0) shift--;
    endfunction

    function void set_entry(int k, bit [7:0] mask, longint interval);
      words[k] = {mask, 24'(interval)};
    endfunction
  endclass

endpackage
