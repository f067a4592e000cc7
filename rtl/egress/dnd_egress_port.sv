// Egress port engine. It runs one port's gate control list on the time of day: every
// sample is compared with the end of the current entry and with the next start of the
// pending grid, so a crossing changes the gate four cycles after the sample was at the
// pins. Grids are found by anchors in the shared remainder unit, after a commit and
// after every jump, and the engine tells the selector how long each VC stays open.
module dnd_egress_port
  import dnd_egress_pkg::*;
#(
    parameter int PORT_INDEX = 0,
    parameter int NUM_PORTS  = 8,
    parameter int NUM_VCS    = 8,
    parameter int LIST_DEPTH = 64
) (
    input logic clk,
    input logic rst,

    dnd_egress_sample_if.port   sample,
    dnd_egress_port_cfg_if.port cfg,
    dnd_egress_commit_if.port   commit,
    dnd_egress_rem_if.client    rem_run,
    dnd_egress_rem_if.client    rem_pend,
    dnd_egress_mem_if.client    list_rd,
    dnd_egress_mem_if.client    table_rd,
    dnd_egress_gate_if.port     gate
);

  localparam int REACH_W = WINDOW_W + 1;
  localparam int AHEAD_W = WINDOW_W + 2;

  if (PORT_INDEX < 0 || PORT_INDEX >= NUM_PORTS) begin : g_bad_index
    $error("dnd_egress_port: PORT_INDEX must lie below NUM_PORTS");
  end

  // Sample in stage 3
  logic     [NS_W-1:0] ns_late;
  logic                valid_late;
  logic                jump;
  logic                ordinary;
  sec_cmp_t            seconds;

  always_ff @(posedge clk) begin
    ns_late <= sample.ns;
    if (rst) begin
      valid_late <= 1'b0;
    end else begin
      valid_late <= sample.valid;
    end
  end

  assign jump = sample.jump;
  assign ordinary = valid_late && !jump;
  assign seconds = sample.sec_cmp[PORT_INDEX];

  // Port state
  port_mode_e  mode;
  logic        run_bank;
  logic        pending;
  logic        run_valid;
  logic        run_on;
  logic        pend_on;
  logic        jump_seen;

  // Parameters and facts of the running and pending lists
  bank_param_t run_param;
  bank_param_t pend_param;
  bank_facts_t run_facts;
  bank_facts_t pend_facts;

  assign run_param  = cfg.bank[run_bank];
  assign pend_param = cfg.bank[!run_bank];
  assign run_facts  = commit.facts[run_bank];
  assign pend_facts = commit.facts[!run_bank];

  // Entries in hand
  logic        [ENTRY_W-1:0]              cur_index;
  logic        [NUM_VCS-1:0]              cur_mask;
  logic        [NUM_VCS-1:0]              next_mask;
  logic        [   NS_W-1:0]              next_span;
  logic        [NUM_VCS-1:0][REACH_W-1:0] next_reach;
  logic        [NUM_VCS-1:0][REACH_W-1:0] after_reach;
  logic                                   after_ready;
  logic        [NUM_VCS-1:0]              pend_mask;
  logic        [   NS_W-1:0]              pend_span;
  logic        [NUM_VCS-1:0][REACH_W-1:0] pend_reach;
  logic        [NUM_VCS-1:0][REACH_W-1:0] pend_second_reach;
  logic                                   pend_ready;

  // Watches: the end of the current entry or the resumption, and the next pending start
  logic                                   run_load;
  logic        [   NS_W-1:0]              run_load_target;
  logic        [     NS_W:0]              run_load_target_hi;
  logic                                   run_load_skip;
  logic        [   NS_W-1:0]              run_target;
  logic                                   run_hit;
  logic signed [AHEAD_W-1:0]              run_ahead;
  logic                                   run_below;
  logic                                   run_above;
  logic                                   pend_load;
  logic        [   NS_W-1:0]              pend_load_target;
  logic        [     NS_W:0]              pend_load_target_hi;
  logic                                   pend_load_skip;
  logic        [   NS_W-1:0]              pend_target;
  logic                                   pend_hit;
  logic                                   pend_below;
  logic                                   pend_above;
  logic signed [AHEAD_W-1:0]              pend_ahead;

  dnd_egress_port_watch u_run_watch (
      .clk           (clk),
      .rst           (rst),
      .ns            (sample.ns),
      .ordinary      (ordinary),
      .active        (run_on),
      .load          (run_load),
      .load_target   (run_load_target),
      .load_target_hi(run_load_target_hi),
      .load_skip     (run_load_skip),
      .target        (run_target),
      .hit           (run_hit),
      .below         (run_below),
      .above         (run_above),
      .ahead         (run_ahead)
  );

  dnd_egress_port_watch u_pend_watch (
      .clk           (clk),
      .rst           (rst),
      .ns            (sample.ns),
      .ordinary      (ordinary),
      .active        (pend_on),
      .load          (pend_load),
      .load_target   (pend_load_target),
      .load_target_hi(pend_load_target_hi),
      .load_skip     (pend_load_skip),
      .target        (pend_target),
      .hit           (pend_hit),
      .below         (pend_below),
      .above         (pend_above),
      .ahead         (pend_ahead)
  );

  // Values a crossing loads, kept ready: the end of the next entry, the end of the
  // pending list's entry 0 and the pending grid start after the next one
  logic [NS_W-1:0] run_next_end;
  logic [  NS_W:0] run_next_end_hi;
  logic [NS_W-1:0] pend_first_end;
  logic [  NS_W:0] pend_first_end_hi;
  logic [NS_W-1:0] pend_next_start;
  logic [  NS_W:0] pend_next_start_hi;

  dnd_egress_port_time_add u_run_next_end (
      .clk   (clk),
      .base  (run_target),
      .addend(next_span),
      .sum   (run_next_end),
      .sum_hi(run_next_end_hi)
  );

  dnd_egress_port_time_add u_pend_first_end (
      .clk   (clk),
      .base  (pend_target),
      .addend(pend_span),
      .sum   (pend_first_end),
      .sum_hi(pend_first_end_hi)
  );

  dnd_egress_port_time_add u_pend_next_start (
      .clk   (clk),
      .base  (pend_target),
      .addend(pend_param.cycle),
      .sum   (pend_next_start),
      .sum_hi(pend_next_start_hi)
  );

  // Pending starts against the change time. The seconds of a start ahead are those of
  // the sample, plus one when its ns lie below the sample's.
  logic pend_ns_due;
  logic pend_next_ns_due;
  logic pend_next_below;
  logic pend_due;
  logic pend_next_due;
  logic swap_due;

  always_ff @(posedge clk) begin
    pend_ns_due      <= pend_target >= cfg.change_ns;
    pend_next_ns_due <= pend_next_start >= cfg.change_ns;
    pend_next_below  <= pend_next_start < sample.ns;
  end

  assign pend_due = pend_below ? (seconds.gt0 || seconds.eq0 || (seconds.eqm1 && pend_ns_due))
      : (seconds.gt0 || (seconds.eq0 && pend_ns_due));
  assign pend_next_due = pend_next_below
      ? (seconds.gt0 || seconds.eq0 || (seconds.eqm1 && pend_next_ns_due))
      : (seconds.gt0 || (seconds.eq0 && pend_next_ns_due));

  // A crossed start lies in the sample's second, or in the one before when the sample's
  // ns have wrapped below it
  assign swap_due = pend_above ? (seconds.gt1 || (seconds.eq1 && pend_ns_due))
      : (seconds.gt0 || (seconds.eq0 && pend_ns_due));

  // Anchors
  logic            run_want;
  logic            pend_want;
  logic            run_grid_done;
  logic [NS_W-1:0] run_grid_target;
  logic [  NS_W:0] run_grid_target_hi;
  logic            run_grid_skip;
  logic            pend_grid_done;
  logic [NS_W-1:0] pend_grid_target;
  logic [  NS_W:0] pend_grid_target_hi;
  logic            pend_grid_skip;

  assign run_want = cfg.enable && run_valid && !run_on
      && (mode == MODE_SAFE_ANCHOR || mode == MODE_SAFE_READY);
  assign pend_want = cfg.enable && pending && pend_ready && !pend_on;

  dnd_egress_port_grid u_run_grid (
      .clk      (clk),
      .rst      (rst),
      .want     (run_want),
      .ns       (sample.ns),
      .ns_late  (ns_late),
      .ordinary (ordinary),
      .jump     (jump),
      .cycle    (run_param.cycle),
      .phase    (run_param.phase),
      .rem      (rem_run),
      .done     (run_grid_done),
      .target   (run_grid_target),
      .target_hi(run_grid_target_hi),
      .skip     (run_grid_skip)
  );

  dnd_egress_port_grid u_pend_grid (
      .clk      (clk),
      .rst      (rst),
      .want     (pend_want),
      .ns       (sample.ns),
      .ns_late  (ns_late),
      .ordinary (ordinary),
      .jump     (jump),
      .cycle    (pend_param.cycle),
      .phase    (pend_param.phase),
      .rem      (rem_pend),
      .done     (pend_grid_done),
      .target   (pend_grid_target),
      .target_hi(pend_grid_target_hi),
      .skip     (pend_grid_skip)
  );

  // Next state, formed after the decisions
  port_mode_e mode_next;
  logic       pending_next;
  logic       run_valid_next;
  logic       run_on_next;
  logic       pend_on_next;
  logic       anchored;

  // Stage 3 decisions. A swap wins over an entry crossing in the same sample, and
  // clearing ENABLE wins over everything.
  logic       has_list;
  logic       jump_hit;
  logic       jump_event;
  logic       swap;
  logic       run_step;
  logic       pend_step;
  logic       run_anchor_load;
  logic       pend_anchor_load;
  logic       cancel;

  assign has_list = mode inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY};
  assign jump_hit = jump && has_list && (run_valid_next || pending_next);
  assign jump_event = jump_hit && !jump_seen;
  assign swap = cfg.enable && pend_hit && swap_due;
  assign run_step = cfg.enable && run_hit && !swap;
  assign pend_step = cfg.enable && pend_hit && !swap_due;
  assign cancel = cfg.cancel_req && !swap;
  assign run_anchor_load = run_grid_done && !swap;
  assign pend_anchor_load = pend_grid_done && !cancel;

  // Watch loads
  always_comb begin
    run_load           = swap || run_step || run_anchor_load;
    run_load_target    = run_grid_target;
    run_load_target_hi = run_grid_target_hi;
    run_load_skip      = run_grid_skip;
    if (swap) begin
      run_load_target    = pend_first_end;
      run_load_target_hi = pend_first_end_hi;
      run_load_skip      = 1'b0;
    end else if (run_step) begin
      run_load_target    = run_next_end;
      run_load_target_hi = run_next_end_hi;
      run_load_skip      = 1'b0;
    end
  end

  always_comb begin
    pend_load           = pend_step || pend_anchor_load;
    pend_load_target    = pend_grid_target;
    pend_load_target_hi = pend_grid_target_hi;
    pend_load_skip      = pend_grid_skip;
    if (pend_step) begin
      pend_load_target    = pend_next_start;
      pend_load_target_hi = pend_next_start_hi;
      pend_load_skip      = 1'b0;
    end
  end

  // Next state and mode
  assign pending_next = cfg.enable && !swap && !cfg.cancel_req && (pending || commit.pending_start);
  assign run_valid_next = cfg.enable && (run_valid || swap);
  assign run_on_next = cfg.enable && !jump && (run_on || swap || run_anchor_load);
  assign pend_on_next = cfg.enable && !jump && !swap && !cancel && (pend_on || pend_anchor_load);
  assign anchored = (!run_valid_next || run_on_next) && (!pending_next || pend_on_next);

  always_comb begin
    if (!cfg.enable) begin
      mode_next = MODE_DISABLED;
    end else if (jump_hit) begin
      mode_next = MODE_SAFE_ANCHOR;
    end else if (swap || run_step) begin
      mode_next = MODE_RUNNING;
    end else begin
      unique case (mode)
        MODE_DISABLED, MODE_IDLE, MODE_FIRST: begin
          mode_next = pending_next ? MODE_FIRST : MODE_IDLE;
        end
        MODE_SAFE_ANCHOR: begin
          if (!run_valid_next && !pending_next) begin
            mode_next = MODE_IDLE;
          end else if (anchored) begin
            mode_next = MODE_SAFE_READY;
          end else begin
            mode_next = MODE_SAFE_ANCHOR;
          end
        end
        MODE_SAFE_READY: begin
          mode_next = (!run_valid_next && !pending_next) ? MODE_IDLE : MODE_SAFE_READY;
        end
        default: mode_next = mode;
      endcase
    end
  end

  // Gate of the next cycle
  logic [NUM_VCS-1:0] gate_next;

  always_comb begin
    unique case (mode_next)
      MODE_RUNNING: begin
        if (swap) begin
          gate_next = pend_mask;
        end else if (run_step) begin
          gate_next = next_mask;
        end else begin
          gate_next = cur_mask;
        end
      end
      MODE_SAFE_ANCHOR, MODE_SAFE_READY: gate_next = cfg.safe_mask[NUM_VCS-1:0];
      default: gate_next = '1;
    endcase
  end

  // State registers
  logic [NUM_VCS-1:0] gate_q;
  logic               swap_q;
  logic               jump_q;
  logic               after_run_step;
  logic               after_swap;
  logic               after_pend_step;
  logic               after_run_load;
  logic               after_pend_load;

  always_ff @(posedge clk) begin
    if (rst) begin
      mode            <= MODE_DISABLED;
      run_bank        <= 1'b0;
      pending         <= 1'b0;
      run_valid       <= 1'b0;
      run_on          <= 1'b0;
      pend_on         <= 1'b0;
      jump_seen       <= 1'b0;
      gate_q          <= '0;
      swap_q          <= 1'b0;
      jump_q          <= 1'b0;
      after_run_step  <= 1'b0;
      after_swap      <= 1'b0;
      after_pend_step <= 1'b0;
      after_run_load  <= 1'b0;
      after_pend_load <= 1'b0;
    end else begin
      mode            <= mode_next;
      pending         <= pending_next;
      run_valid       <= run_valid_next;
      run_on          <= run_on_next;
      pend_on         <= pend_on_next;
      jump_seen       <= jump && (jump_seen || jump_hit);
      gate_q          <= gate_next;
      swap_q          <= swap;
      jump_q          <= jump_event;
      after_run_step  <= run_step;
      after_swap      <= swap;
      after_pend_step <= pend_step;
      after_run_load  <= run_anchor_load;
      after_pend_load <= pend_anchor_load;
      if (swap) begin
        run_bank <= !run_bank;
      end
    end
  end

  // Entries
  dnd_egress_port_seq #(
      .NUM_VCS   (NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_seq (
      .clk              (clk),
      .rst              (rst),
      .run_bank         (run_bank),
      .run_facts        (run_facts),
      .run_shift        (run_param.run_shift),
      .pend_facts       (pend_facts),
      .pend_shift       (pend_param.run_shift),
      .advance          (run_step),
      .swap             (swap),
      .rewind           (jump_hit && run_valid),
      .pend_fetch       (cfg.enable && commit.pending_start && !pending && !cfg.cancel_req),
      .pend_clear       (cfg.cancel_req),
      .clear            (!cfg.enable),
      .list_rd          (list_rd),
      .table_rd         (table_rd),
      .cur_index        (cur_index),
      .cur_mask         (cur_mask),
      .next_mask        (next_mask),
      .next_span        (next_span),
      .next_reach       (next_reach),
      .after_reach      (after_reach),
      .after_ready      (after_ready),
      .pend_mask        (pend_mask),
      .pend_span        (pend_span),
      .pend_reach       (pend_reach),
      .pend_second_reach(pend_second_reach),
      .pend_ready       (pend_ready)
  );

  // Drops hold from a list start at the gate for four more cycles, while the selector's
  // drop limits move to the longest runs of the list that the gate shows
  localparam int DROP_HOLD = 5;
  localparam int HOLD_W = $clog2(DROP_HOLD + 1);

  logic              list_start;
  logic [HOLD_W-1:0] drop_hold;

  assign list_start = swap || (run_step && mode inside {MODE_SAFE_ANCHOR, MODE_SAFE_READY});

  always_ff @(posedge clk) begin
    if (rst) begin
      drop_hold <= '0;
    end else if (list_start) begin
      drop_hold <= HOLD_W'(DROP_HOLD);
    end else if (drop_hold != '0) begin
      drop_hold <= drop_hold - HOLD_W'(1);
    end
  end

  // Windows
  logic fit_now;
  logic fit_next;
  logic [NUM_VCS-1:0][WINDOW_W-1:0] window;

  assign fit_now  = mode inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_READY};
  assign fit_next = mode_next inside {MODE_FIRST, MODE_RUNNING, MODE_SAFE_READY};

  // The selector's fit flags of the first cycle with the fit check were formed without it,
  // so grants hold in that cycle
  logic fit_first;

  always_ff @(posedge clk) begin
    if (rst) begin
      fit_first <= 1'b0;
    end else begin
      fit_first <= fit_next && !fit_now;
    end
  end

  dnd_egress_port_window #(
      .NUM_VCS(NUM_VCS)
  ) u_window (
      .clk              (clk),
      .rst              (rst),
      .ns               (sample.ns),
      .change_ns        (cfg.change_ns),
      .same_second      (seconds.eq0),
      .second_before    (seconds.eqm1),
      .second_after     (seconds.gt0),
      .mode_next        (mode_next),
      .fit_rise         (fit_next && !fit_now),
      .run_ahead        (run_ahead),
      .pend_ahead       (pend_ahead),
      .swap             (swap),
      .run_step         (run_step),
      .pend_step        (pend_step),
      .after_run_step   (after_run_step),
      .after_swap       (after_swap),
      .after_pend_step  (after_pend_step),
      .after_run_load   (after_run_load),
      .after_pend_load  (after_pend_load),
      .run_on           (run_on),
      .run_valid_next   (run_valid_next),
      .pend_on          (pend_on),
      .pending_next     (pending_next),
      .pend_due         (pend_due),
      .pend_next_due    (pend_next_due),
      .next_span        (next_span),
      .next_reach       (next_reach),
      .after_reach      (after_reach),
      .pend_span        (pend_span),
      .pend_reach       (pend_reach),
      .pend_second_reach(pend_second_reach),
      .pend_cycle       (pend_param.cycle),
      .window           (window)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The running watch never meets the change time, the list length is in the bank facts,
  // and the ready flag of the entry after next is for the bound checker
  logic unused;
  assign unused = ^{run_below, run_above, run_param.length, pend_param.length, after_ready};
  /* verilator lint_on UNUSEDSIGNAL */

  // Outputs
  assign cfg.mode = mode;
  assign cfg.run_bank = run_bank;
  assign cfg.entry = (mode == MODE_RUNNING) ? cur_index : '0;
  assign cfg.pending = pending;
  assign cfg.swap = swap_q;
  assign cfg.jump = jump_q;

  assign gate.gate = gate_q;
  assign gate.grant_en = mode != MODE_SAFE_ANCHOR && !fit_first;
  assign gate.fit_en = fit_now;
  assign gate.drop_en = run_valid && mode inside {MODE_RUNNING, MODE_SAFE_ANCHOR, MODE_SAFE_READY}
      && drop_hold == '0;
  assign gate.run_shift = run_param.run_shift;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    assign gate.window[v]  = window[v];
    assign gate.longest[v] = commit.longest[run_bank][v];
  end

endmodule
