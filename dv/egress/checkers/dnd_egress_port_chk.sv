// Assertions for one egress port engine
module dnd_egress_port_chk
  import dnd_egress_pkg::*;
#(
    parameter int PORT_INDEX = 0,
    parameter int NUM_PORTS = 8,
    parameter int NUM_VCS = 8,
    parameter int LIST_DEPTH = 64,
    localparam int LIST_ADDR_W = 1 + $clog2(LIST_DEPTH / 2),
    localparam int TABLE_ADDR_W = 1 + $clog2(LIST_DEPTH)
) (
    input logic clk,
    input logic rst,

    // Mode and outputs
    input port_mode_e                   mode,
    input logic                         enable,
    input logic       [    NUM_VCS-1:0] gate,
    input logic       [    NUM_VCS-1:0] safe_mask,
    input logic       [    NUM_VCS-1:0] cur_mask,
    input logic                         grant_en,
    input logic                         fit_en,
    input logic                         drop_en,
    input logic       [      RUN_W-1:0] longest   [NUM_VCS],
    input logic       [RUN_SHIFT_W-1:0] run_shift,
    input logic                         swap_pulse,
    input logic                         jump_pulse,

    // Lists
    input logic pending,
    input logic pending_start,
    input logic run_valid,
    input logic run_bank,

    // Seconds of the stage-3 sample, and the pending grid and change time it is compared with
    input sec_cmp_t            seconds,
    input logic     [NS_W-1:0] pend_cycle,
    input logic     [NS_W-1:0] pend_phase,
    input logic     [NS_W-1:0] change_ns,

    // Decisions in stage 3
    input logic            jump,
    input logic            ordinary,
    input logic [NS_W-1:0] ns_late,
    input logic            swap,
    input logic            run_step,
    input logic            after_ready,
    input logic            run_load,
    input logic            pend_load,
    input logic            run_anchor_load,
    input logic            pend_anchor_load,

    // Watches
    input logic            run_on,
    input logic            pend_on,
    input logic [NS_W-1:0] run_target,
    input logic [NS_W-1:0] pend_target,
    input logic            run_skip,
    input logic            pend_skip,

    // RAM reads
    input logic                    list_req,
    input logic                    list_we,
    input logic                    list_gnt,
    input logic                    list_rvalid,
    input logic [ LIST_ADDR_W-1:0] list_addr,
    input logic                    table_req,
    input logic                    table_we,
    input logic                    table_gnt,
    input logic                    table_rvalid,
    input logic [TABLE_ADDR_W-1:0] table_addr,

    // Anchors and remainder requests of the running and the pending grid
    input logic             run_want,
    input logic             pend_want,
    input logic             run_rem_req,
    input logic             run_rem_ack,
    input logic             run_rem_done,
    input logic [REM_W-1:0] run_rem_dividend,
    input logic [REM_W-1:0] run_rem_divisor,
    input logic             pend_rem_req,
    input logic             pend_rem_ack,
    input logic             pend_rem_done,
    input logic [REM_W-1:0] pend_rem_dividend,
    input logic [REM_W-1:0] pend_rem_divisor
);

  logic safe_mode;
  logic list_mode;

  assign safe_mode = mode inside {MODE_SAFE_ANCHOR, MODE_SAFE_READY};
  assign list_mode = mode inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY};

  // Modes and gates
  a_mode_legal :
  assert property (@(posedge clk) disable iff (rst) mode <= MODE_SAFE_READY)
  else $error("port %0d: mode %0d has no meaning", PORT_INDEX, mode);

  a_gate_open :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && mode inside {MODE_DISABLED, MODE_IDLE, MODE_FIRST} |-> gate == '1)
  else $error("port %0d: gate %b not open in mode %0d", PORT_INDEX, gate, mode);

  a_gate_safe :
  assert property (@(posedge clk) disable iff (rst) safe_mode |-> gate == $past(
      safe_mask[NUM_VCS-1:0]
  ))
  else $error("port %0d: gate %b is not SAFE_MASK", PORT_INDEX, gate);

  a_gate_running :
  assert property (@(posedge clk) disable iff (rst) mode == MODE_RUNNING |-> gate == cur_mask)
  else $error("port %0d: gate %b is not the current entry's %b", PORT_INDEX, gate, cur_mask);

  a_grant_anchor :
  assert property (@(posedge clk) disable iff (rst) grant_en == (mode != MODE_SAFE_ANCHOR
      && !(fit_en && !$past(fit_en))))
  else $error("port %0d: grant_en %b in mode %0d", PORT_INDEX, grant_en, mode);

  a_fit_mode :
  assert property (@(posedge clk) disable iff (rst)
      fit_en == (mode inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_READY}))
  else $error("port %0d: fit_en %b in mode %0d", PORT_INDEX, fit_en, mode);

  a_drop_list :
  assert property (@(posedge clk) disable iff (rst) drop_en |-> run_valid && mode != MODE_FIRST)
  else $error("port %0d: drops without a running list", PORT_INDEX);

  // No drop in the cycle of a list start at the gate and the four after it, and the
  // longest runs and run unit change only with a swap
  logic                              resume;
  logic                              same_list;
  logic [    NUM_VCS-1:0][RUN_W-1:0] longest_packed;
  logic [    NUM_VCS-1:0][RUN_W-1:0] longest_q;
  logic [RUN_SHIFT_W-1:0]            run_shift_q;

  assign resume = run_step && safe_mode;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      longest_packed[v] = longest[v];
    end
  end

  always_ff @(posedge clk) begin
    same_list   <= run_valid && !swap;
    longest_q   <= longest_packed;
    run_shift_q <= run_shift;
  end

  a_drop_hold :
  assert property (@(posedge clk) disable iff (rst) swap || resume |=> !drop_en [* 5])
  else $error("port %0d: drop within four cycles of a list start", PORT_INDEX);

  a_longest_switch :
  assert property (@(posedge clk) disable iff (rst)
      run_valid && same_list |-> longest_packed == longest_q && run_shift == run_shift_q)
  else $error("port %0d: longest runs or run unit changed without a swap", PORT_INDEX);

  a_pending_passed :
  assert property (@(posedge clk) disable iff (rst) $rose(pending) |-> $past(pending_start))
  else $error("port %0d: pending without a passed check", PORT_INDEX);

  a_pending_enabled :
  assert property (@(posedge clk) disable iff (rst) pending |-> $past(enable) && list_mode)
  else $error("port %0d: pending on a port that is not enabled", PORT_INDEX);

  a_swap_pending :
  assert property (@(posedge clk) disable iff (rst) swap |-> pending)
  else $error("port %0d: swap with nothing pending", PORT_INDEX);

  a_run_bank_swap :
  assert property (@(posedge clk) disable iff (rst) $changed(run_bank) |-> $past(swap))
  else $error("port %0d: RUN_BANK changed without a swap", PORT_INDEX);

  a_swap_pulse :
  assert property (@(posedge clk) disable iff (rst) swap_pulse |=> !swap_pulse)
  else $error("port %0d: swap pulse longer than a cycle", PORT_INDEX);

  a_jump_pulse :
  assert property (@(posedge clk) disable iff (rst) jump_pulse |=> !jump_pulse)
  else $error("port %0d: jump pulse longer than a cycle", PORT_INDEX);

  // A swap comes at the first ordinary sample at or past a start of the pending grid, with
  // that start at or after the change time. The start lies in the sample's second, or in
  // the second before when the sample's ns have wrapped past it.
  longint            place_now;
  longint            place_before;
  longint            start_ns;
  logic   [NS_W-1:0] ns_late_q;
  logic              ordinary_q;
  logic              start_due;

  always_ff @(posedge clk) begin
    ns_late_q  <= ns_late;
    ordinary_q <= ordinary;
  end

  function automatic longint grid_place(input logic [NS_W-1:0] ns, input logic [NS_W-1:0] phase,
                                        input logic [NS_W-1:0] cycle);
    return (cycle == '0) ? 0 :
        (longint'(ns) - longint'(phase) + longint'(NS_PER_SEC)) % longint'(cycle);
  endfunction

  always_comb begin
    place_now = grid_place(ns_late, pend_phase, pend_cycle);
    place_before = grid_place(ns_late_q, pend_phase, pend_cycle);
    start_ns = (longint'(ns_late) - place_now + longint'(NS_PER_SEC)) % longint'(NS_PER_SEC);
    if (longint'(ns_late) < place_now) begin
      start_due = seconds.gt1 || (seconds.eq1 && start_ns >= longint'(change_ns));
    end else begin
      start_due = seconds.gt0 || (seconds.eq0 && start_ns >= longint'(change_ns));
    end
  end

  a_swap_on_grid :
  assert property (@(posedge clk) disable iff (rst)
      swap |-> ordinary && ordinary_q && (place_now <= ADVANCE_MAX) && (place_before > ADVANCE_MAX))
  else
    $error(
        "port %0d: swap at %0d ns, %0d ns past the pending grid, the sample before %0d ns past",
        PORT_INDEX,
        ns_late,
        place_now,
        place_before
    );

  a_swap_change_time :
  assert property (@(posedge clk) disable iff (rst) swap |-> start_due)
  else
    $error("port %0d: swap at a grid start of %0d ns before the change time", PORT_INDEX, start_ns);

  a_swap_once :
  assert property (@(posedge clk) disable iff (rst) swap |=> !pending)
  else $error("port %0d: still pending after its swap", PORT_INDEX);

  // Watches
  a_load_not_jump :
  assert property (@(posedge clk) disable iff (rst) (run_load || pend_load) |-> !jump)
  else $error("port %0d: a watch was loaded by a jump sample", PORT_INDEX);

  // A skipped crossing is spent by the first sample measured against the new target that
  // lies at it or up to 16 ns past it
  function automatic logic reached(input logic [NS_W-1:0] ns, input logic [NS_W-1:0] target);
    logic [NS_W:0] past;
    past = (ns >= target) ? {1'b0, ns} - {1'b0, target} : {1'b0, ns} + NS_PER_SEC - {1'b0, target};
    return past <= (NS_W + 1)'(16);
  endfunction

  logic run_load_q;
  logic pend_load_q;
  logic run_reached;
  logic pend_reached;
  logic run_skip_due;
  logic pend_skip_due;

  always_ff @(posedge clk) begin
    run_load_q  <= run_load;
    pend_load_q <= pend_load;
  end

  assign run_reached = reached(ns_late, run_target);
  assign pend_reached = reached(ns_late, pend_target);
  assign run_skip_due = run_reached && run_skip && run_on && ordinary && !run_load && !run_load_q;
  assign pend_skip_due = pend_reached && pend_skip && pend_on && ordinary && !pend_load
      && !pend_load_q;

  a_run_skip_spent :
  assert property (@(posedge clk) disable iff (rst) run_skip_due |=> !run_skip)
  else $error("port %0d: running watch still skips past its target", PORT_INDEX);

  a_pend_skip_spent :
  assert property (@(posedge clk) disable iff (rst) pend_skip_due |=> !pend_skip)
  else $error("port %0d: pending watch still skips past its target", PORT_INDEX);

  a_step_ready :
  assert property (@(posedge clk) disable iff (rst) run_step |-> after_ready)
  else $error("port %0d: entry crossed before the one after next was read", PORT_INDEX);

  // RAM reads: the engine has read priority, reads only, and reads the edit bank only
  // for the pending list's entries 0 and 1
  a_list_read_only :
  assert property (@(posedge clk) disable iff (rst) list_req |-> !list_we && list_gnt)
  else $error("port %0d: list RAM request not a granted read", PORT_INDEX);

  a_table_read_only :
  assert property (@(posedge clk) disable iff (rst) table_req |-> !table_we && table_gnt)
  else $error("port %0d: run table request not a granted read", PORT_INDEX);

  a_list_rvalid :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> list_rvalid == $past(list_req))
  else $error("port %0d: list RAM data not in the cycle after the read", PORT_INDEX);

  a_table_rvalid :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> table_rvalid == $past(
      table_req
  ))
  else $error("port %0d: run table data not in the cycle after the read", PORT_INDEX);

  a_list_budget :
  assert property (@(posedge clk) disable iff (rst) list_req && $past(
      list_req
  ) |-> !$past(
      list_req, 2
  ))
  else $error("port %0d: three list reads in a row", PORT_INDEX);

  a_list_edit_bank :
  assert property (@(posedge clk) disable iff (rst)
      list_req && list_addr[LIST_ADDR_W-1] != run_bank
      |-> pending && list_addr[LIST_ADDR_W-2:0] == '0)
  else $error("port %0d: list read of the edit bank at %h", PORT_INDEX, list_addr);

  a_table_edit_bank :
  assert property (@(posedge clk) disable iff (rst)
      table_req && table_addr[TABLE_ADDR_W-1] != run_bank
      |-> pending && table_addr[TABLE_ADDR_W-2:0] <= (TABLE_ADDR_W - 1)'(1))
  else $error("port %0d: run table read of the edit bank at %h", PORT_INDEX, table_addr);

  // Remainder requests: operands held until the ack unless a restart withdraws them, one
  // in flight, and a grid anchored only from the remainder of a request acked after its
  // last restart
  logic run_restart;
  logic pend_restart;
  logic run_in_flight;
  logic run_result;
  logic run_stale;
  logic pend_in_flight;
  logic pend_result;
  logic pend_stale;

  assign run_restart  = jump || !run_want;
  assign pend_restart = jump || !pend_want;

  always_ff @(posedge clk) begin
    if (rst) begin
      run_in_flight  <= 1'b0;
      run_result     <= 1'b0;
      run_stale      <= 1'b0;
      pend_in_flight <= 1'b0;
      pend_result    <= 1'b0;
      pend_stale     <= 1'b0;
    end else begin
      if (run_rem_req && run_rem_ack) begin
        run_in_flight <= 1'b1;
        run_result    <= 1'b0;
      end else if (run_rem_done) begin
        run_in_flight <= 1'b0;
        run_result    <= 1'b1;
      end
      if (run_restart) begin
        run_stale <= 1'b1;
      end else if (run_rem_req && run_rem_ack) begin
        run_stale <= 1'b0;
      end
      if (pend_rem_req && pend_rem_ack) begin
        pend_in_flight <= 1'b1;
        pend_result    <= 1'b0;
      end else if (pend_rem_done) begin
        pend_in_flight <= 1'b0;
        pend_result    <= 1'b1;
      end
      if (pend_restart) begin
        pend_stale <= 1'b1;
      end else if (pend_rem_req && pend_rem_ack) begin
        pend_stale <= 1'b0;
      end
    end
  end

  a_run_rem_hold :
  assert property (@(posedge clk) disable iff (rst)
      run_rem_req && !run_rem_ack && !run_restart
      |=> run_rem_req && $stable(
      run_rem_dividend
  ) && $stable(
      run_rem_divisor
  ))
  else $error("port %0d: running-grid remainder request changed before its ack", PORT_INDEX);

  a_pend_rem_hold :
  assert property (@(posedge clk) disable iff (rst)
      pend_rem_req && !pend_rem_ack && !pend_restart
      |=> pend_rem_req && $stable(
      pend_rem_dividend
  ) && $stable(
      pend_rem_divisor
  ))
  else $error("port %0d: pending-grid remainder request changed before its ack", PORT_INDEX);

  a_run_rem_withdraw :
  assert property (@(posedge clk) disable iff (rst)
      run_rem_req && !run_rem_ack && run_restart |=> !run_rem_req)
  else $error("port %0d: running-grid remainder request kept over a restart", PORT_INDEX);

  a_pend_rem_withdraw :
  assert property (@(posedge clk) disable iff (rst)
      pend_rem_req && !pend_rem_ack && pend_restart |=> !pend_rem_req)
  else $error("port %0d: pending-grid remainder request kept over a restart", PORT_INDEX);

  a_run_rem_operands :
  assert property (@(posedge clk) disable iff (rst)
      run_rem_req |-> run_rem_dividend < NS_PER_SEC && run_rem_divisor >= CYCLE_MIN
      && run_rem_divisor <= CYCLE_MAX && !run_in_flight)
  else $error("port %0d: running-grid remainder request out of range", PORT_INDEX);

  a_pend_rem_operands :
  assert property (@(posedge clk) disable iff (rst)
      pend_rem_req |-> pend_rem_dividend < NS_PER_SEC && pend_rem_divisor >= CYCLE_MIN
      && pend_rem_divisor <= CYCLE_MAX && !pend_in_flight)
  else $error("port %0d: pending-grid remainder request out of range", PORT_INDEX);

  a_run_anchor_ack :
  assert property (@(posedge clk) disable iff (rst) run_anchor_load |-> run_result && !run_stale)
  else $error("port %0d: running grid anchored without a remainder", PORT_INDEX);

  a_pend_anchor_ack :
  assert property (@(posedge clk) disable iff (rst) pend_anchor_load |-> pend_result && !pend_stale)
  else $error("port %0d: pending grid anchored without a remainder", PORT_INDEX);

  // Every anchor ends within 2 * NUM_PORTS * 40 cycles of the jump or the want that
  // starts it
  localparam int ANCHOR_MAX = 2 * NUM_PORTS * 40;
  localparam int AGE_W = $clog2(ANCHOR_MAX + 1);

  logic [AGE_W-1:0] run_age;
  logic [AGE_W-1:0] pend_age;

  always_ff @(posedge clk) begin
    if (rst || run_restart) begin
      run_age <= '0;
    end else if (run_age != AGE_W'(ANCHOR_MAX)) begin
      run_age <= run_age + AGE_W'(1);
    end
    if (rst || pend_restart) begin
      pend_age <= '0;
    end else if (pend_age != AGE_W'(ANCHOR_MAX)) begin
      pend_age <= pend_age + AGE_W'(1);
    end
  end

  a_run_anchor_bound :
  assert property (@(posedge clk) disable iff (rst) run_want |-> run_age < AGE_W'(ANCHOR_MAX))
  else $error("port %0d: running-grid anchor not done within %0d cycles", PORT_INDEX, ANCHOR_MAX);

  a_pend_anchor_bound :
  assert property (@(posedge clk) disable iff (rst) pend_want |-> pend_age < AGE_W'(ANCHOR_MAX))
  else $error("port %0d: pending-grid anchor not done within %0d cycles", PORT_INDEX, ANCHOR_MAX);

  // Cover points
  c_first_swap :
  cover property (@(posedge clk) disable iff (rst) swap && mode == MODE_FIRST);

  c_running_swap :
  cover property (@(posedge clk) disable iff (rst) swap && mode == MODE_RUNNING);

  c_safe_swap :
  cover property (@(posedge clk) disable iff (rst) swap && safe_mode);

  c_resume :
  cover property (@(posedge clk) disable iff (rst) run_step && safe_mode);

  c_jump :
  cover property (@(posedge clk) disable iff (rst) jump_pulse);

  c_cancel :
  cover property (@(posedge clk) disable iff (rst) $fell(pending) && !$past(swap) && $past(enable));

  c_swap_with_step :
  cover property (@(posedge clk) disable iff (rst) swap && run_step);

endmodule
