// Formal harness: each commit swaps the banks at most once, and only at a start of the
// pending grid at or after the change time, on the port engine

// The time stays in a stretch of WINDOW ns that begins START cycle times into the second.
// Every time we meet is then a small offset from that beginning, and its place on a grid is
// that offset less the phase, modulo the cycle time, which the solver reduces with a few
// subtractions. A free beginning made the induction too slow, so each task fixes one.
module egress_swap_harness
  import dnd_egress_pkg::*;
#(
    parameter  int VCS      = 2,
    parameter  int DEPTH    = 4,
    parameter  int CYCLE    = 1000,
    parameter  int WINDOW   = 2048,
    parameter  int REACH    = 4096,
    parameter  int START    = 999_998,
    localparam int OFFSET_W = $clog2(WINDOW),
    localparam int PHASE_W  = $clog2(CYCLE),
    localparam int TABLE_W  = VCS * RUN_W
) (
    input logic clk,
    input logic rst,

    // Samples: ns past the stretch's beginning, and seconds past the change time's less two
    input logic                time_valid,
    input logic [OFFSET_W-1:0] offset,
    input logic [         2:0] second,

    // Registers
    input logic                                  enable,
    input logic [   MASK_W-1:0]                  safe_mask,
    input logic [NUM_BANKS-1:0][    PHASE_W-1:0] phase,
    input logic [NUM_BANKS-1:0][   LENGTH_W-1:0] length,
    input logic [NUM_BANKS-1:0][RUN_SHIFT_W-1:0] run_shift,
    input logic [     NS_W-1:0]                  change_ns,
    input logic                                  commit_write,
    input logic                                  refuse,
    input logic                                  cancel_req,

    // Commit unit
    input logic                                            pending_start,
    input bank_facts_t [NUM_BANKS-1:0]                     facts,
    input logic        [NUM_BANKS-1:0][VCS-1:0][RUN_W-1:0] longest,

    // List RAM and remainder unit
    input logic [LIST_WORD_W-1:0] list_data,
    input logic [    TABLE_W-1:0] table_data,
    input logic                   run_ack,
    input logic                   run_done,
    input logic [    PHASE_W-1:0] run_remainder,
    input logic                   pend_ack,
    input logic                   pend_done
);

  localparam logic [NS_W-1:0] SECOND = NS_PER_SEC;
  localparam logic [NS_W-1:0] CYCLE_NS = NS_W'(CYCLE);
  localparam int LIST_ADDR_W = 1 + $clog2(DEPTH / 2);
  localparam int TABLE_ADDR_W = 1 + $clog2(DEPTH);
  localparam int PAST_W = $clog2(REACH) + 1;

  typedef enum logic [3:0] {
    IDLE,
    OFFSET,
    REDUCE,
    REQUEST,
    WAIT,
    ADD,
    WRAP,
    COMPARE,
    CHECK
  } grid_state_e;

  dnd_egress_sample_if #(.NUM_PORTS(1)) sample ();
  dnd_egress_port_cfg_if cfg ();
  dnd_egress_commit_if #(.NUM_VCS(VCS)) commit ();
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
  dnd_egress_gate_if #(.NUM_VCS(VCS)) gate ();

  // Reset in the first cycle, free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (rst);
  end

  // Offsets and times of day
  localparam logic [NS_W-1:0] BASE = NS_W'(START * CYCLE);

  if (START < 0 || START >= 1_000_000_000 / CYCLE) begin : g_bad_start
    $error("egress_swap_harness: START must lie within the second");
  end

  always_comb begin
    assume (second <= 3'd4);
  end

  function automatic logic [NS_W-1:0] time_ns(input logic [NS_W-1:0] origin,
                                              input logic [OFFSET_W-1:0] past);
    logic [NS_W:0] sum;
    sum = {1'b0, origin} + (NS_W + 1)'(past);
    return (sum >= {1'b0, SECOND}) ? NS_W'(sum - {1'b0, SECOND}) : sum[NS_W-1:0];
  endfunction

  function automatic logic [NS_W-1:0] past_base(input logic [NS_W-1:0] ns,
                                                input logic [NS_W-1:0] origin);
    return (ns >= origin) ? ns - origin : ns + SECOND - origin;
  endfunction

  // Place of an offset on a grid, the offset less the phase modulo the cycle time
  function automatic logic [PHASE_W-1:0] place(input logic [PAST_W-1:0] past,
                                               input logic [PHASE_W-1:0] grid_phase);
    logic [PAST_W:0] value;
    value = (PAST_W + 1)'(past) + (PAST_W + 1)'(CYCLE) - (PAST_W + 1)'(grid_phase);
    for (int step = 0; step < REACH / CYCLE + 2; step++) begin
      if (value >= (PAST_W + 1)'(CYCLE)) value = value - (PAST_W + 1)'(CYCLE);
    end
    return PHASE_W'(value);
  endfunction

  function automatic logic ordinary(input logic now_valid, input logic [OFFSET_W-1:0] now,
                                    input logic earlier_valid, input logic [OFFSET_W-1:0] earlier);
    return now_valid && earlier_valid && now >= earlier && now - earlier <= OFFSET_W'(ADVANCE_MAX);
  endfunction

  // Samples. The engine sees a sample's ns in stage 2 and its class one cycle later, as the
  // time front end gives them: a jump unless the sample and the one before are valid and it
  // is 0 to 7 ns later, and its seconds against the change time.
  localparam int HISTORY = 3;

  logic        [HISTORY-1:0]               valid_at;
  logic        [HISTORY-1:0][OFFSET_W-1:0] offset_at;
  logic        [HISTORY-1:0][         2:0] second_at;
  logic signed [        3:0]               late_second;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_at <= '0;
    end else begin
      valid_at <= {valid_at[HISTORY-2:0], time_valid};
    end
    offset_at <= {offset_at[HISTORY-2:0], offset};
    second_at <= {second_at[HISTORY-2:0], second};
  end

  assign late_second = $signed({1'b0, second_at[0]}) - 4'sd2;

  assign sample.valid = time_valid;
  assign sample.ns = time_ns(BASE, offset);
  assign sample.jump = !ordinary(valid_at[0], offset_at[0], valid_at[1], offset_at[1]);
  assign sample.sec_cmp[0] = '{
          gt0: late_second > 4'sd0,
          eq0: late_second == 4'sd0,
          gt1: late_second > 4'sd1,
          eq1: late_second == 4'sd1,
          eqm1: late_second == -4'sd1
      };
  assign sample.change_sec[0] = '0;

  // Registers. Both banks run on CYCLE.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign cfg.bank[bank] = '{
            cycle: CYCLE_NS,
            phase: NS_W'(phase[bank]),
            length: length[bank],
            run_shift: run_shift[bank]
        };
    assign commit.facts[bank] = facts[bank];
    for (genvar v = 0; v < VCS; v++) begin : g_vc
      assign commit.longest[bank][v] = longest[bank][v];
    end
  end

  assign cfg.enable = enable;
  assign cfg.safe_mask = safe_mask;
  assign cfg.change_ns = change_ns;
  assign cfg.cancel_req = cancel_req;
  assign cfg.commit_req = commit_write;
  assign cfg.checking = 1'b0;
  assign cfg.refused = 1'b0;
  assign cfg.short_valid = 1'b0;
  assign cfg.short_count = '0;
  assign commit.pending_start = pending_start;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      assume (phase[bank] < PHASE_W'(CYCLE));
      assume (int'(facts[bank].last) < DEPTH);
    end
    assume (change_ns < SECOND);
  end

  // A commit locks the edit bank's parameters and the change time from its COMMIT write
  // until it is refused, cancelled or swapped in. Its check takes at least LOCK_MIN cycles,
  // and a passed check starts the pending change once. A swap seen at the write or in the
  // cycle after it belongs to the commit before, as in the register block, and keeps the
  // new commit's lock.
  localparam int LOCK_MIN = 4;

  logic       locked;
  logic       passed;
  logic [2:0] lock_age;
  logic       commit_write_q;
  logic       swapped_in;

  assign swapped_in = cfg.swap && !commit_write && !commit_write_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      locked         <= 1'b0;
      passed         <= 1'b0;
      lock_age       <= '0;
      commit_write_q <= 1'b0;
    end else begin
      locked <= enable && (commit_write || (locked && !cancel_req && !refuse && !swapped_in));
      passed <= !commit_write && (passed || pending_start);
      commit_write_q <= commit_write;
      lock_age <= commit_write ? '0 : (lock_age == '1 ? lock_age : lock_age + 3'd1);
    end
  end

  always_comb begin
    if (commit_write) assume (enable && (!locked || cancel_req));
    if (refuse) assume (locked && !passed && !pending_start);
    if (pending_start) begin
      assume (enable && locked && !passed && !cancel_req && lock_age >= 3'(LOCK_MIN));
    end
  end

  // The running bank's parameters never change, the edit bank's only while unlocked
  logic [NUM_BANKS-1:0][PHASE_W-1:0] phase_q;
  logic [     NS_W-1:0]              change_ns_q;

  always_ff @(posedge clk) begin
    phase_q     <= phase;
    change_ns_q <= change_ns;
  end

  always_comb begin
    if (started) begin
      assume (phase[cfg.run_bank] == phase_q[cfg.run_bank]);
      if (locked || commit_write) begin
        assume (phase[!cfg.run_bank] == phase_q[!cfg.run_bank]);
        assume (change_ns == change_ns_q);
      end
    end
  end

  // List RAM, read in the cycle of the request with free data a cycle later
  logic list_read_q;
  logic table_read_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      list_read_q  <= 1'b0;
      table_read_q <= 1'b0;
    end else begin
      list_read_q  <= list_rd.req;
      table_read_q <= table_rd.req;
    end
  end

  assign list_rd.gnt     = list_rd.req;
  assign list_rd.rvalid  = list_read_q;
  assign list_rd.rdata   = list_data;
  assign table_rd.gnt    = table_rd.req;
  assign table_rd.rvalid = table_read_q;
  assign table_rd.rdata  = table_data;

  // Remainder unit: a request waits a free time for its ack and its result. A dividend of
  // the pending grid is the offset of a sample less a phase, so its remainder is that
  // offset's, less the phase, reduced by the cycle time, because the stretch begins at a
  // multiple of the cycle time. The running grid gets any remainder below the cycle time.
  logic            run_busy;
  logic            pend_busy;
  logic [NS_W-1:0] pend_dividend;
  logic [NS_W-1:0] pend_past;
  logic [NS_W-1:0] pend_remainder;

  assign rem_run.ack = rem_run.req && !run_busy && run_ack;
  assign rem_run.done = run_busy && run_done;
  assign rem_run.remainder = NS_W'(run_remainder);
  assign rem_pend.ack = rem_pend.req && !pend_busy && pend_ack;
  assign rem_pend.done = pend_busy && pend_done;
  assign rem_pend.remainder = pend_remainder;

  assign pend_past = past_base(pend_dividend, BASE);

  always_comb begin
    if (pend_past >= SECOND - CYCLE_NS) begin
      pend_remainder = pend_past - (SECOND - CYCLE_NS);
    end else begin
      pend_remainder = NS_W'(place(PAST_W'(pend_past), '0));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      run_busy  <= 1'b0;
      pend_busy <= 1'b0;
    end else begin
      run_busy  <= rem_run.ack || (run_busy && !run_done);
      pend_busy <= rem_pend.ack || (pend_busy && !pend_done);
    end
    if (rem_pend.ack) begin
      pend_dividend <= rem_pend.dividend;
    end
  end

  always_comb begin
    assume (run_remainder < PHASE_W'(CYCLE));
  end

  // Design
  dnd_egress_port #(
      .PORT_INDEX(0),
      .NUM_PORTS (1),
      .NUM_VCS   (VCS),
      .LIST_DEPTH(DEPTH)
  ) dut (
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

  // The crossing sample in stage 3, the one before it, and the grid start crossed. That
  // start lies in the sample's second, or in the second before when the sample's ns have
  // wrapped past it.
  logic        [PHASE_W-1:0] pend_phase;
  logic                      crossing_ordinary;
  logic                      earlier_ordinary;
  logic        [PHASE_W-1:0] crossing_place;
  logic        [PHASE_W-1:0] earlier_place;
  logic        [   NS_W-1:0] crossing_ns;
  logic        [   NS_W-1:0] start_ns;
  logic                      wrapped;
  logic signed [        3:0] start_second;
  logic                      at_change;

  assign pend_phase = phase[!cfg.run_bank];
  assign crossing_ordinary = ordinary(valid_at[0], offset_at[0], valid_at[1], offset_at[1]);
  assign earlier_ordinary = ordinary(valid_at[1], offset_at[1], valid_at[2], offset_at[2]);
  assign crossing_place = place(PAST_W'(offset_at[0]), pend_phase);
  assign earlier_place = place(PAST_W'(offset_at[1]), pend_phase);
  assign crossing_ns = time_ns(BASE, offset_at[0]);
  assign wrapped = crossing_ns < NS_W'(crossing_place);
  assign start_ns = wrapped ? crossing_ns + SECOND - NS_W'(crossing_place)
      : crossing_ns - NS_W'(crossing_place);
  assign start_second = late_second - $signed({3'b0, wrapped});
  assign at_change = start_second > 4'sd0 || (start_second == 4'sd0 && start_ns >= change_ns);

  // The property, at the engine's swap decision
  always_comb begin
    if (started && !rst && dut.swap) begin
      assert (dut.pending);
      assert (crossing_ordinary && earlier_ordinary);
      assert (crossing_place <= PHASE_W'(ADVANCE_MAX) && earlier_place > PHASE_W'(ADVANCE_MAX));
      assert (at_change);
    end
  end

  // The banks change exactly after a swap decision, and a swap ends the pending change
  logic run_bank_q;
  logic swap_q;
  logic counted;

  always_ff @(posedge clk) begin
    run_bank_q <= cfg.run_bank;
    swap_q     <= dut.swap && !rst;
    counted    <= started && !rst;
  end

  always_comb begin
    if (counted && !rst) begin
      assert ((cfg.run_bank != run_bank_q) == swap_q);
      if (swap_q) assert (!dut.pending);
    end
  end

  // Lemmas on the pending grid's anchor and watch
  grid_state_e            grid_state;
  logic        [NS_W-1:0] watch_past;
  logic        [NS_W-1:0] sample_past;
  logic        [NS_W-1:0] dividend_past;
  logic        [NS_W-1:0] add_past;
  logic        [  NS_W:0] phase_off;

  assign grid_state = grid_state_e'(dut.u_pend_grid.state);
  assign watch_past = past_base(dut.u_pend_watch.target, BASE);
  assign sample_past = past_base(dut.u_pend_grid.sample_ns, BASE);
  assign dividend_past = past_base(dut.u_pend_grid.dividend, BASE);
  assign add_past = past_base(dut.u_pend_grid.base, BASE);
  logic [NS_W-1:0] sample_ns_q;
  logic [NS_W-1:0] next_start;
  logic [  NS_W:0] wrap_start;
  logic [NS_W-1:0] wrap_past;
  logic [NS_W-1:0] grid_past;

  always_ff @(posedge clk) begin
    sample_ns_q <= sample.ns;
  end

  assign next_start = (dut.u_pend_watch.target >= SECOND - CYCLE_NS)
      ? dut.u_pend_watch.target - (SECOND - CYCLE_NS) : dut.u_pend_watch.target + CYCLE_NS;
  assign wrap_start = (dut.u_pend_grid.sum >= {1'b0, SECOND})
      ? dut.u_pend_grid.sum - {1'b0, SECOND} : dut.u_pend_grid.sum;
  assign wrap_past = past_base(NS_W'(wrap_start), BASE);
  assign grid_past = past_base(dut.u_pend_grid.target, BASE);

  assign phase_off = (dut.u_pend_grid.sample_ns >= NS_W'(pend_phase))
      ? {1'b0, dut.u_pend_grid.sample_ns} - (NS_W + 1)'(pend_phase)
      : {1'b0, dut.u_pend_grid.sample_ns} + {1'b0, SECOND} - (NS_W + 1)'(pend_phase);

  always_comb begin
    if (started) begin
      assert (!dut.pend_on || dut.pending);
      assert (!dut.pending || (locked && passed));
      assert (pend_busy == (grid_state == WAIT));
      assert (!dut.u_pend_grid.dropped || grid_state == WAIT);
      if (pend_busy) assert (pend_dividend == dut.u_pend_grid.dividend);

      if (dut.pend_on) begin
        assert (dut.u_pend_watch.target < SECOND);
        assert ({1'b0, dut.u_pend_watch.target} + {1'b0, SECOND} == dut.u_pend_watch.target_hi);
        assert (watch_past < NS_W'(REACH));
        assert (place(PAST_W'(watch_past), pend_phase) == '0);
      end

      // The next start is ready whenever the watch can be crossed
      if (dut.pend_on && dut.u_pend_watch.armed) begin
        assert (dut.u_pend_next_start.sum == next_start);
        assert ({1'b0, dut.u_pend_next_start.sum} + {1'b0, SECOND} == dut.u_pend_next_start.sum_hi);
      end

      // The anchor's sample, and its offset from the phase
      if (grid_state != IDLE) begin
        assert (dut.u_pend_grid.sample_ns < SECOND && sample_past < NS_W'(WINDOW));
      end

      if (grid_state == REDUCE) begin
        assert ({1'b0, dut.u_pend_grid.sample_ns} - dut.u_pend_grid.offset < (NS_W + 1)'(CYCLE));
        if (dut.pending) begin
          assert (dut.u_pend_grid.offset == {1'b0, dut.u_pend_grid.sample_ns}
              - (NS_W + 1)'(pend_phase));
        end
      end

      if (grid_state == REQUEST || grid_state == WAIT) begin
        assert (dut.u_pend_grid.divisor == CYCLE_NS);
        assert (dut.u_pend_grid.dividend < SECOND);
        assert (dividend_past < NS_W'(WINDOW) || dividend_past >= SECOND - CYCLE_NS);
        if (!dut.u_pend_grid.dropped && dut.pending) begin
          assert ({1'b0, dut.u_pend_grid.dividend} == phase_off);
        end
      end

      if (grid_state == WRAP && dut.pending) begin
        assert (wrap_start < {1'b0, SECOND} && wrap_past < NS_W'(WINDOW + 32 + CYCLE));
        assert (place(PAST_W'(wrap_past), pend_phase) == '0);
      end

      if ((grid_state == COMPARE || grid_state == CHECK) && dut.pending) begin
        assert (dut.u_pend_grid.target < SECOND && grid_past < NS_W'(WINDOW + 32 + CYCLE));
        assert ({1'b0, dut.u_pend_grid.target} + {1'b0, SECOND} == dut.u_pend_grid.target_hi);
        assert (place(PAST_W'(grid_past), pend_phase) == '0);
      end

      if (grid_state == CHECK) begin
        assert (dut.u_pend_grid.lead ==
                $signed({1'b0, dut.u_pend_grid.target}) - $signed({1'b0, sample_ns_q}));
      end

      if (grid_state == ADD && dut.pending) begin
        assert (dut.u_pend_grid.base < SECOND && add_past < NS_W'(WINDOW + 32));
        assert (dut.u_pend_grid.addend != '0 && dut.u_pend_grid.addend <= CYCLE_NS);
        assert (place(PAST_W'(add_past + dut.u_pend_grid.addend), pend_phase) == '0);
      end
    end
  end

  // A jump or a withdrawn want restarts the pending anchor. After one, the anchor is idle or
  // waits for a remainder that it will drop, and never goes on with the old sample.
  logic restarted;

  always_ff @(posedge clk) begin
    if (rst || grid_state == IDLE) begin
      restarted <= 1'b0;
    end else begin
      restarted <= restarted || dut.u_pend_grid.restart;
    end
  end

  always_comb begin
    if (started && !rst && restarted && grid_state != IDLE) begin
      assert (grid_state == WAIT && dut.u_pend_grid.dropped);
    end
  end

  // A swap, and one whose grid start lies in the second before the crossing sample
  always_comb begin
    if (started && !rst) begin
      cover (dut.swap);
      cover (dut.swap && wrapped);
    end
  end

endmodule
