// Expected gates of one egress port, followed on the time bus the port sees
package egress_system_pkg;

  import egress_schedule_pkg::*;

  localparam real BUS_CYCLE_NS = 5.0 / 3.0;
  localparam int GATE_LATENCY = 4;
  localparam longint ADVANCE_MAX = 7;

  typedef struct {
    bit     valid;
    longint sec;
    longint ns;
  } sample_t;

  // Nanoseconds of a - b, wrapped into [-5e8, 5e8)
  function automatic real wrap_ns(real difference);
    real half = real'(SECOND_NS) / 2.0;
    while (difference >= half) difference -= real'(SECOND_NS);
    while (difference < -half) difference += real'(SECOND_NS);
    return difference;
  endfunction

  function automatic longint advance_of(sample_t now, sample_t prior);
    longint advance = now.ns - prior.ns;
    if (advance < 0) advance += SECOND_NS;
    return advance;
  endfunction

  // A jump sample: invalid, after an invalid one, out of range or advancing by more than 7
  function automatic bit is_jump(sample_t now, sample_t prior);
    return !now.valid || !prior.valid || now.ns >= SECOND_NS || advance_of(now, prior) > ADVANCE_MAX;
  endfunction

  function automatic bit earlier_than(sample_t point, longint sec, longint ns);
    return point.sec < sec || (point.sec == sec && point.ns < ns);
  endfunction

  typedef enum int {
    FOLLOW_OPEN,
    FOLLOW_RUNNING,
    FOLLOW_SAFE
  } follow_e;

  class gate_follower;
    int          port;
    int          num_vcs;
    gate_list    list;
    logic  [7:0] safe;
    follow_e     state = FOLLOW_OPEN;

    // Swap of the first list
    bit          swap_armed = 1'b0;
    longint      swap_sec;
    longint      swap_ns;

    // Resumption after a jump: the grid start the anchor finds, or the one after it when
    // the first lies inside the time the anchors may take
    bit          anchoring = 1'b0;
    longint      resume_first;
    bit          resume_second_allowed;
    longint      anchor_ns;

    // Results
    int          compared = 0;
    int          mismatches = 0;
    int          swaps = 0;
    int          jumps = 0;
    int          resumptions = 0;
    int          edges = 0;
    real         worst_error_ns = 0.0;
    real         error_sum_ns = 0.0;
    int          over_bound = 0;
    real         bound_ns;
    longint      last_resumption_cycle = -1;

    function new(int port, int num_vcs, gate_list list, logic [7:0] safe, longint anchor_ns,
                 real bound_ns);
      this.port = port;
      this.num_vcs = num_vcs;
      this.list = list;
      this.safe = safe;
      this.anchor_ns = anchor_ns;
      this.bound_ns = bound_ns;
    endfunction

    function logic [7:0] visible(logic [7:0] mask);
      return mask & 8'((16'd1 << num_vcs) - 1);
    endfunction

    function void arm_swap(longint sec, longint ns);
      longint offset = list.offset_of(ns);
      swap_armed = 1'b1;
      swap_sec = sec;
      swap_ns = offset == 0 ? ns : ns + list.cycle_ns - offset;
      if (swap_ns >= SECOND_NS) begin
        swap_ns -= SECOND_NS;
        swap_sec++;
      end
    endfunction

    // Grid start at or after a time, in ns of the second
    function longint grid_after(longint ns);
      longint offset = list.offset_of(ns);
      longint start = offset == 0 ? ns : ns + list.cycle_ns - offset;
      return start % SECOND_NS;
    endfunction

    function bit crossed(sample_t now, sample_t prior, longint point);
      real ahead_prior = wrap_ns(real'(point - prior.ns));
      real ahead_now = wrap_ns(real'(point - now.ns));
      return ahead_prior > 0.0 && ahead_now <= 0.0;
    endfunction

    // The gate of an entry start, L cycles after the sample that crossed it, against the
    // true time of that cycle
    function void measure(sample_t now, int entry, real true_ns, longint cycle);
      longint start = now.ns - (list.offset_of(now.ns) - list.starts[entry]);
      real error = wrap_ns(true_ns - real'(GATE_LATENCY) * BUS_CYCLE_NS - real'(start));
      real size = error < 0.0 ? -error : error;
      edges++;
      error_sum_ns += error;
      if (size > worst_error_ns) worst_error_ns = size;
      if (size > bound_ns) begin
        over_bound++;
        if (over_bound <= 5) begin
          $error("cycle %0d: port %0d entry %0d scheduled at %0d ns shows %.3f ns off the true time",
                 cycle, port, entry, start, error);
        end
      end
    endfunction

    // One step: the bus sample L cycles back and the one before it, whether it was a jump,
    // the gate now, and the true time now (master time plus the commanded steps)
    function void step(sample_t now, sample_t prior, bit jump, logic [7:0] gate, real true_ns,
                       longint cycle);
      logic [7:0] expected;
      int entry_now = list.entry_at(now.ns);
      int entry_prior = list.entry_at(prior.ns);

      case (state)
        FOLLOW_OPEN: begin
          expected = 8'hFF;
          if (swap_armed && !jump && earlier_than(prior, swap_sec, swap_ns) && !earlier_than(now, swap_sec, swap_ns)) begin
            state = FOLLOW_RUNNING;
            swap_armed = 1'b0;
            swaps++;
            expected = list.masks[entry_now];
            measure(now, entry_now, true_ns, cycle);
          end
        end
        FOLLOW_RUNNING: begin
          if (jump) begin
            state = FOLLOW_SAFE;
            anchoring = 1'b1;
            jumps++;
            expected = safe;
          end else begin
            expected = list.masks[entry_now];
            if (entry_now != entry_prior && visible(list.masks[entry_now]) != visible(
                list.masks[entry_prior])) begin
              measure(now, entry_now, true_ns, cycle);
            end
          end
        end
        default: begin
          expected = safe;
          if (jump) begin
            anchoring = 1'b1;
          end else begin
            if (anchoring) begin
              // First ordinary sample: the anchors run from here
              anchoring = 1'b0;
              resume_first = grid_after(now.ns + MIN_INTERVAL);
              resume_second_allowed = wrap_ns(real'(resume_first - now.ns)) <
                  real'(anchor_ns + MIN_INTERVAL);
            end
            if (crossed(now, prior, resume_first) || (resume_second_allowed && crossed(
                now, prior, (resume_first + list.cycle_ns) % SECOND_NS))) begin
              // At the first grid start the port may still be anchoring only where the
              // second one is allowed
              if (visible(gate) == visible(list.masks[0]) || !resume_second_allowed ||
                  !crossed(now, prior, resume_first)) begin
                state = FOLLOW_RUNNING;
                resumptions++;
                last_resumption_cycle = cycle;
                expected = list.masks[0];
                check_entry_zero(now);
                measure(now, 0, true_ns, cycle);
              end else begin
                resume_first = (resume_first + list.cycle_ns) % SECOND_NS;
                resume_second_allowed = 1'b0;
              end
            end
          end
        end
      endcase

      compared++;
      if (visible(gate) != visible(expected)) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("cycle %0d: port %0d gate_mask %b, expected %b (state %s, sample %0d s %0d ns)",
                 cycle, port, visible(gate), visible(expected), state.name(), now.sec, now.ns);
        end
      end
    endfunction

    function void check_entry_zero(sample_t now);
      if (list.entry_at(now.ns) != 0) begin
        mismatches++;
        $error("port %0d resumed at %0d ns, in entry %0d", port, now.ns, list.entry_at(now.ns));
      end
    endfunction
  endclass

endpackage
