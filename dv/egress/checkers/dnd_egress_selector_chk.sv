// Assertions for the frame selector: grant and drop rules, frames in flight, events, fit,
// rank and work conservation, and the faults of its neighbours
module dnd_egress_selector_chk
  import dnd_egress_pkg::*;
#(
    parameter  int NUM_VCS          = MAX_VCS,
    // Fault-injection tests clear this, or run with +egress_no_neighbour_checks
    parameter  bit NEIGHBOUR_CHECKS = 1'b1,
    localparam int COUNT_W          = $clog2(INFLIGHT_DEPTH + 1)
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic [    NUM_VCS-1:0]                  head_valid,
    input logic [    NUM_VCS-1:0][FRAME_LEN_W-1:0] head_len,
    input logic [    NUM_VCS-1:0]                  next_valid,
    input logic [    NUM_VCS-1:0][FRAME_LEN_W-1:0] next_len,
    input logic                                    grant_valid,
    input logic [       VC_W-1:0]                  grant_vc,
    input logic                                    grant_drop,
    input logic                                    link_ready,
    input logic                                    link_done,
    input logic [     RATE_W-1:0]                  link_rate,
    input logic [    NUM_VCS-1:0]                  gate_mask,
    input logic                                    grant_en,
    input logic                                    fit_en,
    input logic                                    drop_en,
    input logic [   WINDOW_W-1:0]                  window        [  NUM_VCS],
    input logic [      RUN_W-1:0]                  longest       [  NUM_VCS],
    input logic [RUN_SHIFT_W-1:0]                  run_shift,
    input logic [BYTE_TIME_W-1:0]                  byte_time     [NUM_RATES],
    input logic [ OVERHEAD_W-1:0]                  overhead,
    input logic [ PRIORITY_W-1:0]                  vc_priority   [  NUM_VCS],
    input logic [    NUM_VCS-1:0]                  granted,
    input logic                                    drop,
    input logic                                    overrun,
    input logic [    COUNT_W-1:0]                  inflight_count
);

  localparam int INDEX_W = $clog2(NUM_VCS);
  localparam int AGE_MAX = 7;
  localparam int QUIET_MAX = 15;

  // Durations in 1/256 ns, as the specification writes them
  function automatic longint duration(input int len, input logic [BYTE_TIME_W-1:0] per_byte,
                                      input logic [OVERHEAD_W-1:0] extra);
    return longint'(len) * longint'(per_byte) + 256 * longint'(extra);
  endfunction

  function automatic bit fits(input longint frame_duration, input logic [WINDOW_W-1:0] room);
    return frame_duration + 256 * FIT_MARGIN_NS <= 256 * longint'(room);
  endfunction

  bit neighbour_checks;

  initial begin
    neighbour_checks = NEIGHBOUR_CHECKS && !$test$plusargs("egress_no_neighbour_checks");
  end

  // Inputs of earlier cycles
  logic                                    took_q;
  logic [       VC_W-1:0]                  took_vc_q;
  logic [    NUM_VCS-1:0]                  took_vc;
  logic [    NUM_VCS-1:0]                  head_valid_q;
  logic [    NUM_VCS-1:0]                  next_valid_q;
  logic [    NUM_VCS-1:0][FRAME_LEN_W-1:0] head_len_q;
  logic [    NUM_VCS-1:0]                  gate_q;
  logic                                    grant_en_q;
  logic                                    drop_en_q;
  logic                                    fit_en_q;
  logic                                    fit_en_q2;
  logic [     RATE_W-1:0]                  rate_q           [        4];
  logic [   WINDOW_W-1:0]                  window_q         [  NUM_VCS];
  logic [   WINDOW_W-1:0]                  window_q2        [  NUM_VCS];
  logic [BYTE_TIME_W-1:0]                  byte_time_q      [NUM_RATES];
  logic [ OVERHEAD_W-1:0]                  overhead_q;
  logic [ PRIORITY_W-1:0]                  vc_priority_q    [  NUM_VCS];
  logic [      RUN_W-1:0]                  longest_q        [  NUM_VCS];
  logic [RUN_SHIFT_W-1:0]                  run_shift_q;
  int                                      warm;
  int                                      quiet;
  int                                      cfg_quiet;
  logic                                    cfg_changed;
  logic                                    runs_changed;
  logic                                    settings_changed;

  always_comb begin
    cfg_changed  = overhead != overhead_q;
    runs_changed = run_shift != run_shift_q;
    for (int rate = 0; rate < NUM_RATES; rate++) begin
      cfg_changed |= byte_time[rate] != byte_time_q[rate];
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      cfg_changed |= vc_priority[v] != vc_priority_q[v];
      runs_changed |= longest[v] != longest_q[v];
    end
    settings_changed = cfg_changed || runs_changed;
    took_vc = '0;
    if (took_q) took_vc[took_vc_q] = 1'b1;
  end

  always_ff @(posedge clk) begin
    head_len_q <= head_len;
    window_q <= window;
    window_q2 <= window_q;
    byte_time_q <= byte_time;
    overhead_q <= overhead;
    vc_priority_q <= vc_priority;
    longest_q <= longest;
    run_shift_q <= run_shift;
    rate_q[0] <= link_rate;
    for (int k = 1; k < 4; k++) rate_q[k] <= rate_q[k-1];
    gate_q <= gate_mask;
    grant_en_q <= grant_en;
    drop_en_q <= drop_en;
    fit_en_q <= fit_en;
    fit_en_q2 <= fit_en_q;
    took_vc_q <= grant_vc;
    if (rst) begin
      took_q <= 1'b0;
      head_valid_q <= '0;
      next_valid_q <= '0;
      warm <= 0;
      quiet <= 0;
      cfg_quiet <= 0;
    end else begin
      took_q <= grant_valid;
      head_valid_q <= head_valid;
      next_valid_q <= next_valid;
      if (warm < QUIET_MAX) warm <= warm + 1;
      quiet <= settings_changed ? 0 : (quiet < QUIET_MAX ? quiet + 1 : quiet);
      cfg_quiet <= cfg_changed ? 0 : (cfg_quiet < QUIET_MAX ? cfg_quiet + 1 : cfg_quiet);
    end
  end

  // Rate the same in this cycle and the two or four before it
  logic rate_steady2;
  logic rate_steady4;
  logic [BYTE_TIME_W-1:0] byte_time_now;

  assign rate_steady2  = (rate_q[0] == link_rate) && (rate_q[1] == link_rate);
  assign rate_steady4  = rate_steady2 && (rate_q[2] == link_rate) && (rate_q[3] == link_rate);
  assign byte_time_now = byte_time[link_rate];

  // Frame ages: cycles in a row that the frame now at the head or second place has been seen
  int age_head[NUM_VCS];
  int age_next[NUM_VCS];
  int age_head_q[NUM_VCS];
  int age_next_q[NUM_VCS];
  int fault_quiet[NUM_VCS];
  logic [NUM_VCS-1:0] head_fault;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      int prior;
      prior = took_vc[v] ? age_next_q[v] : age_head_q[v];
      age_head[v] = !head_valid[v] ? 0 : (prior == 0 ? 1 : (prior < AGE_MAX ? prior + 1 : prior));
      age_next[v] = !next_valid[v] ? 0 :
          (took_vc[v] ? 1 : (age_next_q[v] < AGE_MAX ? age_next_q[v] + 1 : age_next_q[v]));
      head_fault[v] = head_valid_q[v] && !took_vc[v] &&
          (!head_valid[v] || (head_len[v] != head_len_q[v]));
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (rst) begin
        age_head_q[v]  <= 0;
        age_next_q[v]  <= 0;
        fault_quiet[v] <= 0;
      end else begin
        age_head_q[v] <= age_head[v];
        age_next_q[v] <= age_next[v];
        fault_quiet[v] <= head_fault[v] ? 0 :
            (fault_quiet[v] < QUIET_MAX ? fault_quiet[v] + 1 : fault_quiet[v]);
      end
    end
  end

  // Frames in flight, modelled apart from the design. The model holds more than four, so that
  // a grant into a full design is reported by the rules above and not lost here.
  localparam int MODEL_DEPTH = 2 * INFLIGHT_DEPTH;

  logic [       VC_W-1:0] flight_vc     [MODEL_DEPTH];
  logic [MODEL_DEPTH-1:0] flight_closed;
  int                     count_m;
  logic                   pop_m;
  logic                   overrun_now;
  logic                   overrun_exp;
  logic [    NUM_VCS-1:0] granted_exp;
  logic                   drop_exp;

  assign pop_m       = link_done && (count_m != 0);
  assign overrun_now = pop_m && (flight_closed[0] || !gate_mask[flight_vc[0]]);

  always_ff @(posedge clk) begin
    if (rst) begin
      count_m <= 0;
      flight_closed <= '0;
      overrun_exp <= 1'b0;
      granted_exp <= '0;
      drop_exp <= 1'b0;
    end else begin
      logic [       VC_W-1:0] vcs    [MODEL_DEPTH];
      logic [MODEL_DEPTH-1:0] closed;
      int                     count;
      vcs = flight_vc;
      closed = flight_closed;
      count = count_m;
      for (int entry = 0; entry < count; entry++) begin
        if (!gate_mask[vcs[entry]]) closed[entry] = 1'b1;
      end
      if (pop_m) begin
        for (int entry = 0; entry + 1 < MODEL_DEPTH; entry++) begin
          vcs[entry] = vcs[entry+1];
          closed[entry] = closed[entry+1];
        end
        count = count - 1;
      end
      if (grant_valid && !grant_drop && (count < MODEL_DEPTH)) begin
        vcs[count] = grant_vc;
        closed[count] = 1'b0;
        count = count + 1;
      end
      flight_vc <= vcs;
      flight_closed <= closed;
      count_m <= count;
      overrun_exp <= overrun_now;
      granted_exp <= '0;
      if (grant_valid && !grant_drop) granted_exp[grant_vc] <= 1'b1;
      drop_exp <= grant_valid && grant_drop;
    end
  end

  // Round robin: the VC taken last, VC 0 first after reset
  logic [INDEX_W-1:0] last_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_taken <= INDEX_W'(NUM_VCS - 1);
    end else if (grant_valid) begin
      last_taken <= INDEX_W'(grant_vc);
    end
  end

  // Plainly eligible VCs: the head was in place in the cycle before, the gate open in both
  // cycles and a 256-byte frame fit the window that the design compares two cycles ahead
  logic               calm;
  logic [NUM_VCS-1:0] steady;
  logic [NUM_VCS-1:0] outranks;
  logic [NUM_VCS-1:0] head_seen_q;

  always_comb begin
    calm = (warm >= 5) && (quiet >= 4) && !settings_changed && link_ready && grant_en &&
        grant_en_q && (count_m < 4) && rate_steady2 && (drop_en == drop_en_q) &&
        (gate_mask == gate_q);
    for (int v = 0; v < NUM_VCS; v++) begin
      head_seen_q[v] = took_vc[v] ? next_valid_q[v] : head_valid_q[v];
      if (head_seen_q[v] && !head_valid[v]) calm = 1'b0;
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      steady[v] = head_valid[v] && head_seen_q[v] && gate_mask[v] && gate_q[v] &&
          (head_len[v] != '0) && (int'(head_len[v]) <= MAX_FRAME_LEN) &&
          (!fit_en_q2 || fits(duration(MAX_FRAME_LEN, byte_time_now, overhead), window_q2[v]));
      outranks[v] = {vc_priority[v], last_taken - INDEX_W'(v)} >
          {vc_priority[grant_vc], last_taken - INDEX_W'(grant_vc)};
    end
  end

  // Grants and drops
  a_grant_rules :
  assert property (@(posedge clk) disable iff (rst)
      (grant_valid && !grant_drop) |->
          link_ready && gate_mask[grant_vc] && head_valid[grant_vc] && grant_en && (count_m < 4))
  else
    $error(
        "selector: grant of VC %0d without link_ready, open gate, head, grant_en or room", grant_vc
    );

  a_drop_rules :
  assert property (@(posedge clk) disable iff (rst)
      (grant_valid && grant_drop) |-> drop_en && head_valid[grant_vc])
  else $error("selector: drop of VC %0d without drop_en or head", grant_vc);

  a_vc_range :
  assert property (@(posedge clk) disable iff (rst) grant_valid |-> int'(grant_vc) < NUM_VCS)
  else $error("selector: grant of VC %0d, only %0d VCs", grant_vc, NUM_VCS);

  a_one_take_per_head :
  assert property (@(posedge clk) disable iff (rst)
      (grant_valid && took_q && (grant_vc == took_vc_q)) |-> next_valid_q[grant_vc])
  else $error("selector: VC %0d taken twice from one head", grant_vc);

  // Frames in flight and events
  a_inflight_count :
  assert property (@(posedge clk) disable iff (rst)
      (int'(inflight_count) == count_m) && (count_m <= INFLIGHT_DEPTH))
  else $error("selector: %0d frames in flight, %0d expected", inflight_count, count_m);

  a_overrun :
  assert property (@(posedge clk) disable iff (rst) overrun == overrun_exp)
  else $error("selector: overrun %0b, %0b expected", overrun, overrun_exp);

  a_granted :
  assert property (@(posedge clk) disable iff (rst) granted == granted_exp)
  else $error("selector: granted %b, %b expected", granted, granted_exp);

  a_drop_event :
  assert property (@(posedge clk) disable iff (rst) drop == drop_exp)
  else $error("selector: drop event %0b, %0b expected", drop, drop_exp);

  // Longest runs that changed while drop_en stayed low from the change through the four
  // cycles after, as the port does at a list start. Drops after such a change must follow the
  // new runs at once.
  logic runs_held_q;
  int   runs_hold_left;
  logic runs_held;

  assign runs_held = runs_held_q && (runs_hold_left == 0);

  always_ff @(posedge clk) begin
    if (rst) begin
      runs_held_q <= 1'b0;
      runs_hold_left <= 0;
    end else if (runs_changed) begin
      runs_held_q <= !drop_en;
      runs_hold_left <= 4;
    end else if (runs_hold_left > 0) begin
      runs_held_q <= runs_held_q && !drop_en;
      runs_hold_left <= runs_hold_left - 1;
    end
  end

  // Fit: the exact duration for a frame seen four cycles before the grant with the rate
  // unchanged since, a 256-byte frame otherwise, against the window of two cycles before.
  // A drop is due when the exact duration plus the fit margin, the lag and one run unit
  // exceeds the longest run.
  logic   granted_fits;
  logic   drop_due;
  longint head_duration;
  longint worst_duration;
  longint drop_need;
  longint run_limit;

  always_comb begin
    head_duration = duration(int'(head_len[grant_vc]), byte_time_now, overhead);
    worst_duration = duration(MAX_FRAME_LEN, byte_time_now, overhead);
    drop_need = head_duration + 256 * longint'(FIT_MARGIN_NS + DROP_LAG_NS) +
        (longint'(256) << run_shift);
    run_limit = longint'(longest[grant_vc]) << (run_shift + 8);
    granted_fits = fits(
      (age_head[grant_vc] >= 5) && rate_steady4 ? head_duration : worst_duration,
      window_q2[grant_vc]
    );
    drop_due = (age_head[grant_vc] >= 5) && rate_steady4 && (longest[grant_vc] != '0) &&
        (longest[grant_vc] != RUN_SAT) && (drop_need > run_limit);
  end

  a_fit :
  assert property (@(posedge clk) disable iff (rst)
      (grant_valid && !grant_drop && fit_en_q2 && (warm >= 6) && (quiet >= 6) &&
       !settings_changed && (fault_quiet[grant_vc] >= 6) && rate_steady2) |-> granted_fits)
  else
    $error(
        "selector: VC %0d frame of %0d bytes granted beyond its window of %0d ns",
        grant_vc,
        head_len[grant_vc],
        window_q2[grant_vc]
    );

  a_drop_reason :
  assert property (@(posedge clk) disable iff (rst)
      (grant_valid && grant_drop && (warm >= 6) && (cfg_quiet >= 6) && ((quiet >= 6) || runs_held)
       && !settings_changed && (fault_quiet[grant_vc] >= 6)) |-> drop_due)
  else
    $error(
        "selector: VC %0d frame of %0d bytes dropped without cause",
        $sampled(
            grant_vc
        ),
        $sampled(
            head_len[grant_vc]
        )
    );

  // Rank and work conservation while nothing else moves
  a_conserving :
  assert property (@(posedge clk) disable iff (rst) (calm && (steady != '0)) |-> grant_valid)
  else $error("selector: VCs %b eligible and the link ready, but no grant", steady);

  a_rank :
  assert property (@(posedge clk) disable iff (rst)
      (grant_valid && calm) |-> (steady & outranks) == '0)
  else $error("selector: VC %0d taken ahead of VCs %b", grant_vc, steady & outranks);

  // Progress: the VC ranked first in the cycle before goes as soon as it can. The ranking
  // uses the exact fit rule, the window of two cycles before the grant and a frame's own
  // duration once it has been in place for five cycles at one rate.
  logic               rank_valid;
  logic [INDEX_W-1:0] rank_vc;
  logic               rank_drop;
  logic               rank_valid_q;
  logic [INDEX_W-1:0] rank_vc_q;
  logic               rank_drop_q;
  logic               top_can_go;
  logic               faults_quiet;

  always_comb begin
    int                            count_next;
    logic [           INDEX_W-1:0] last_next;
    logic [PRIORITY_W+INDEX_W-1:0] best;
    count_next = count_m - int'(pop_m) + int'(grant_valid && !grant_drop);
    last_next = grant_valid ? INDEX_W'(grant_vc) : last_taken;
    rank_valid = 1'b0;
    rank_vc = '0;
    rank_drop = 1'b0;
    best = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      logic                            taken_now;
      logic                            frame_valid;
      logic                            own;
      logic                            due;
      logic                            contender;
      longint                          frame_duration;
      logic   [PRIORITY_W+INDEX_W-1:0] key;
      taken_now = grant_valid && int'(grant_vc) == v;
      frame_valid = taken_now ? next_valid[v] : head_valid[v];
      own = ((taken_now ? age_next[v] : age_head[v]) >= 4) && (rate_q[0] == link_rate) &&
          (rate_q[1] == link_rate) && (rate_q[2] == link_rate);
      frame_duration =
          duration(int'(taken_now ? next_len[v] : head_len[v]), byte_time_now, overhead);
      due = own && (longest[v] != '0) && (longest[v] != RUN_SAT) &&
          (frame_duration + 256 * longint'(FIT_MARGIN_NS + DROP_LAG_NS) +
           (longint'(256) << run_shift) > (longint'(longest[v]) << (run_shift + 8)));
      contender = (drop_en && frame_valid && due) || (grant_en && gate_mask[v] && frame_valid &&
          (!fit_en_q || fits(own ? frame_duration : worst_duration, window_q[v])) &&
          (count_next < INFLIGHT_DEPTH));
      key = {vc_priority[v], INDEX_W'(last_next - INDEX_W'(v))};
      if (contender && (!rank_valid || key > best)) begin
        rank_valid = 1'b1;
        rank_vc = INDEX_W'(v);
        rank_drop = drop_en && frame_valid && due;
        best = key;
      end
    end
    faults_quiet = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (fault_quiet[v] < 6) faults_quiet = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    rank_valid_q <= rank_valid && !rst;
    rank_vc_q    <= rank_vc;
    rank_drop_q  <= rank_drop;
  end

  assign top_can_go = rank_valid_q && head_valid[rank_vc_q] && rate_steady2 && (rank_drop_q ?
      drop_en : grant_en && gate_mask[rank_vc_q] && link_ready && (count_m < INFLIGHT_DEPTH));

  a_top_goes :
  assert property (@(posedge clk) disable iff (rst)
      ((warm >= 6) && (quiet >= 4) && !settings_changed && faults_quiet && top_can_go) |->
          grant_valid && (int'(grant_vc) == int'(rank_vc_q)) && (grant_drop == rank_drop_q))
  else
    $error(
        "selector: VC %0d ranked first and free to go, but %s",
        rank_vc_q,
        grant_valid ? "another went" : "nothing went"
    );

  a_top_only :
  assert property (@(posedge clk) disable iff (rst)
      ((warm >= 6) && (quiet >= 4) && !settings_changed && faults_quiet && grant_valid) |->
          top_can_go && (int'(grant_vc) == int'(rank_vc_q)) && (grant_drop == rank_drop_q))
  else
    $error(
        "selector: VC %0d %s, but VC %0d ranked first%s",
        grant_vc,
        grant_drop ? "dropped" : "granted",
        rank_vc_q,
        rank_valid_q ? "" : " and none was eligible"
    );

  // Faults of the neighbours
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    a_head_held :
    assert property (@(posedge clk) disable iff (rst || !neighbour_checks)
        (head_valid_q[v] && !took_vc[v]) |-> head_valid[v])
    else $error("selector: VC %0d head_valid fell without a grant or drop", v);

    a_head_len_held :
    assert property (@(posedge clk) disable iff (rst || !neighbour_checks)
        (head_valid_q[v] && head_valid[v] && !took_vc[v]) |-> head_len[v] == head_len_q[v])
    else $error("selector: VC %0d head_len changed under head_valid", v);

    a_head_len_range :
    assert property (@(posedge clk) disable iff (rst || !neighbour_checks)
        head_valid[v] |-> (head_len[v] != '0) && (int'(head_len[v]) <= MAX_FRAME_LEN))
    else $error("selector: VC %0d head_len %0d out of range", v, head_len[v]);
  end

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (rst || !neighbour_checks) link_done |-> count_m != 0)
  else $error("selector: link_done with no frame in flight");

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (rst || !neighbour_checks)
      link_ready |-> count_m < INFLIGHT_DEPTH)
  else $error("selector: link_ready with four frames in flight");

  // Cover points
  c_same_vc_twice :
  cover property (@(posedge clk) disable iff (rst)
      grant_valid && !grant_drop && took_q && (grant_vc == took_vc_q));

  c_drop :
  cover property (@(posedge clk) disable iff (rst) grant_valid && grant_drop);

  c_overrun :
  cover property (@(posedge clk) disable iff (rst) overrun);

  c_four_in_flight :
  cover property (@(posedge clk) disable iff (rst) count_m == INFLIGHT_DEPTH);

  c_grant_and_done :
  cover property (@(posedge clk) disable iff (rst) grant_valid && !grant_drop && pop_m);

endmodule
