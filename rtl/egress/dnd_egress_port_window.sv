// Windows of the port engine: for every VC, how long its gate stays open from a sample,
// as the engine knows it then. The window is the least of three terms, the running list
// (or the resumption), the next list start by swap and the pending change time. We add
// the runs in stage 3, take the least in stage 4 and show it in stage 5. A sample that
// starts an entry or a list uses the addends of the entry after, which are kept ready.
module dnd_egress_port_window
  import dnd_egress_pkg::*;
#(
    parameter  int NUM_VCS = 8,
    localparam int REACH_W = WINDOW_W + 1,
    localparam int AHEAD_W = WINDOW_W + 2
) (
    input logic clk,
    input logic rst,

    // Stage 2
    input logic [NS_W-1:0] ns,
    input logic [NS_W-1:0] change_ns,

    // Stage 3: the sample and what it does
    input logic                      same_second,
    input logic                      second_before,
    input logic                      second_after,
    input port_mode_e                mode_next,
    input logic                      fit_rise,
    input logic signed [AHEAD_W-1:0] run_ahead,
    input logic signed [AHEAD_W-1:0] pend_ahead,
    input logic                      swap,
    input logic                      run_step,
    input logic                      pend_step,
    input logic                      after_run_step,
    input logic                      after_swap,
    input logic                      after_pend_step,
    input logic                      after_run_load,
    input logic                      after_pend_load,
    input logic                      run_on,
    input logic                      run_valid_next,
    input logic                      pend_on,
    input logic                      pending_next,
    input logic                      pend_due,
    input logic                      pend_next_due,

    // Entries in hand
    input logic [   NS_W-1:0]              next_span,
    input logic [NUM_VCS-1:0][REACH_W-1:0] next_reach,
    input logic [NUM_VCS-1:0][REACH_W-1:0] after_reach,
    input logic [   NS_W-1:0]              pend_span,
    input logic [NUM_VCS-1:0][REACH_W-1:0] pend_reach,
    input logic [NUM_VCS-1:0][REACH_W-1:0] pend_second_reach,
    input logic [   NS_W-1:0]              pend_cycle,

    output logic [NUM_VCS-1:0][WINDOW_W-1:0] window
);

  localparam logic [NS_W:0] SECOND = {1'b0, NS_PER_SEC};
  localparam logic [REACH_W-1:0] REACH_FAR = '1;
  localparam logic [REACH_W-1:0] TERM_FAR = REACH_W'(1) << WINDOW_W;

  typedef logic [NUM_VCS-1:0][REACH_W-1:0] reach_t;

  // Interval plus run, saturated like the runs
  function automatic logic [REACH_W-1:0] extend(input logic [NS_W-1:0] span,
                                                input logic [REACH_W-1:0] run);
    logic [REACH_W:0] total;
    total = {1'b0, span[REACH_W-1:0]} + {1'b0, run};
    if (span[NS_W-1:REACH_W] != '0 || total >= {1'b0, REACH_FAR}) begin
      return REACH_FAR;
    end
    return total[REACH_W-1:0];
  endfunction

  // Lead plus run, at least 0 and saturated at 2^17
  function automatic logic [REACH_W-1:0] term(input logic signed [AHEAD_W-1:0] ahead,
                                              input logic [REACH_W-1:0] run);
    logic signed [AHEAD_W:0] total;
    total = {ahead[AHEAD_W-1], ahead} + {2'b00, run};
    if (total < 0) begin
      return '0;
    end else if (total >= $signed({2'b00, TERM_FAR})) begin
      return TERM_FAR;
    end
    return REACH_W'(total);
  endfunction

  // Addends for a sample that starts the next entry, the swapped-in list or the next
  // pending cycle, one cycle behind the entries
  reach_t step_reach;
  reach_t swap_reach;
  reach_t cycle_reach;

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      step_reach[v]  <= extend(next_span, after_reach[v]);
      swap_reach[v]  <= extend(pend_span, pend_second_reach[v]);
      cycle_reach[v] <= extend(pend_cycle, pend_reach[v]);
    end
  end

  // Change time, stage 2
  logic [NS_W:0] change_hi;
  logic [NS_W:0] change_lead;
  logic [NS_W:0] change_lead_hi;

  always_ff @(posedge clk) begin
    change_hi      <= {1'b0, change_ns} + SECOND;
    change_lead    <= {1'b0, change_ns} - {1'b0, ns};
    change_lead_hi <= change_hi - {1'b0, ns};
  end

  // Stage 3: which terms apply
  typedef enum logic [1:0] {
    FROM_CURRENT,
    FROM_NEXT,
    FROM_SWAP
  } source_e;

  source_e                   run_source;
  logic                      run_known;
  logic                      pend_known;
  logic                      pend_by_next;
  logic                      pend_at_change;
  logic                      change_near;
  logic                      change_past;
  logic                      run_use;
  logic                      pend_use;
  logic                      change_use;
  logic                      zero;
  logic                      open;
  logic signed [AHEAD_W-1:0] run_lead;
  logic        [REACH_W-1:0] change_term;

  assign run_known  = run_on && !after_run_load;
  assign pend_known = pend_on && !after_pend_load;

  always_comb begin
    if (swap) begin
      run_source = FROM_SWAP;
    end else if (run_step || after_run_step) begin
      run_source = FROM_NEXT;
    end else if (after_swap) begin
      run_source = FROM_SWAP;
    end else begin
      run_source = FROM_CURRENT;
    end
  end

  assign run_lead = (run_source == FROM_SWAP) ? pend_ahead : run_ahead;
  assign run_use = swap || mode_next == MODE_RUNNING
      || ((mode_next == MODE_SAFE_ANCHOR || mode_next == MODE_SAFE_READY) && run_known);

  assign pend_by_next = pend_step || after_pend_step;
  assign pend_at_change = pend_by_next ? pend_next_due : pend_due;
  assign pend_use = pending_next && !swap && pend_known && pend_at_change;

  // A change time less than 2^17 ns ahead, in this second or the next. One already passed
  // while the pending grid is still being anchored gives 0, because the swap may follow the
  // anchor within 32 ns.
  assign change_past = (same_second && change_lead[NS_W]) || second_after;
  assign change_near = (same_second && !change_lead[NS_W] && change_lead[NS_W-1:WINDOW_W] == '0)
      || (second_before && change_lead_hi[NS_W:WINDOW_W] == '0) || change_past;
  assign change_term = change_past ? '0 : REACH_W'(same_second ? change_lead[WINDOW_W-1:0] :
      change_lead_hi[WINDOW_W-1:0]);
  assign change_use = pending_next && !swap && change_near && !(pend_known && pend_at_change);

  // The resumption is unknown for the sample of its anchor, so nothing fits then
  assign zero = mode_next == MODE_SAFE_ANCHOR
      || (mode_next == MODE_SAFE_READY && run_valid_next && !run_known);
  assign open = mode_next == MODE_DISABLED || mode_next == MODE_IDLE;

  // Stage 3: sums
  reach_t               run_term_q;
  reach_t               pend_term_q;
  logic   [REACH_W-1:0] change_term_q;
  logic                 run_use_q;
  logic                 pend_use_q;
  logic                 change_use_q;
  logic                 zero_q;
  logic                 open_q;

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      unique case (run_source)
        FROM_NEXT: run_term_q[v] <= term(run_lead, step_reach[v]);
        FROM_SWAP: run_term_q[v] <= term(run_lead, swap_reach[v]);
        default:   run_term_q[v] <= term(run_lead, next_reach[v]);
      endcase
      pend_term_q[v] <= term(pend_ahead, pend_by_next ? cycle_reach[v] : pend_reach[v]);
    end
    change_term_q <= change_term;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      run_use_q    <= 1'b0;
      pend_use_q   <= 1'b0;
      change_use_q <= 1'b0;
      zero_q       <= 1'b0;
      open_q       <= 1'b1;
    end else begin
      run_use_q    <= run_use;
      pend_use_q   <= pend_use;
      change_use_q <= change_use;
      zero_q       <= zero;
      open_q       <= open;
    end
  end

  // Stage 4: the least term. When the fit check turns on, the window of the sample
  // before was formed without it, so it shows as 0.
  logic [NUM_VCS-1:0][REACH_W-1:0] least;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      least[v] = REACH_W'(WINDOW_SAT);
      if (run_use_q && run_term_q[v] < least[v]) begin
        least[v] = run_term_q[v];
      end
      if (pend_use_q && pend_term_q[v] < least[v]) begin
        least[v] = pend_term_q[v];
      end
      if (change_use_q && change_term_q < least[v]) begin
        least[v] = change_term_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      window <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (fit_rise || zero_q) begin
          window[v] <= '0;
        end else if (open_q) begin
          window[v] <= WINDOW_SAT;
        end else begin
          window[v] <= least[v][WINDOW_W-1:0];
        end
      end
    end
  end

endmodule
