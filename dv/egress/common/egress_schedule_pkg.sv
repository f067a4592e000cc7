// Gate control lists as they run, from the egress specification's list rules
package egress_schedule_pkg;

  localparam longint SECOND_NS = 64'd1_000_000_000;
  localparam longint MIN_INTERVAL = 32;

  function automatic logic [31:0] entry_word(logic [7:0] mask, int interval);
    return {mask, 24'(interval)};
  endfunction

  // One list: the entries software writes, and the effective list that follows from them
  class gate_list;
    longint      cycle_ns;
    longint      phase;
    logic  [7:0] masks[$];
    longint      intervals[$];

    // Effective list
    int          started;
    longint      starts[$];
    longint      lengths[$];
    int          short_count;

    function new(longint cycle_ns, longint phase);
      this.cycle_ns = cycle_ns;
      this.phase = phase;
    endfunction

    function void add(logic [7:0] mask, longint interval);
      masks.push_back(mask);
      intervals.push_back(interval);
    endfunction

    function int length();
      return masks.size();
    endfunction

    function void build();
      longint start = 0;
      int n = masks.size();
      starts.delete();
      lengths.delete();
      short_count = 0;
      for (int k = 0; k < n; k++) begin
        longint stretched = intervals[k] < MIN_INTERVAL ? MIN_INTERVAL : intervals[k];
        bit lengthened = intervals[k] < MIN_INTERVAL;
        starts.push_back(start);
        if (lengthened) short_count++;
        if (k == n - 1 || start + stretched >= cycle_ns) begin
          lengths.push_back(cycle_ns - start);
          break;
        end
        if (cycle_ns - (start + stretched) < MIN_INTERVAL) begin
          lengths.push_back(cycle_ns - start);
          short_count++;
          break;
        end
        lengths.push_back(stretched);
        start += stretched;
      end
      started = starts.size();
    endfunction

    // Position of a time of day in the cycle, in ns from the cycle start
    function longint offset_of(longint ns);
      longint offset = (ns - phase) % cycle_ns;
      if (offset < 0) offset += cycle_ns;
      return offset;
    endfunction

    function int entry_at(longint ns);
      longint offset = offset_of(ns);
      for (int k = started - 1; k > 0; k--) begin
        if (offset >= starts[k]) return k;
      end
      return 0;
    endfunction

    function logic [7:0] mask_at(longint ns);
      return masks[entry_at(ns)];
    endfunction
  endclass

endpackage
