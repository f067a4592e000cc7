// Commit check and commit pass of one port. We check the edit bank's parameters, ask the
// remainder unit whether the cycle divides a second, then read the bank's entries once
// forward to find the effective list and twice backward to build the run table. The first
// backward pass leaves every VC's run from entry 0, which the second one carries across the
// cycle end while it writes each entry's row. One entry is handled per cycle in every pass.
module dnd_egress_commit
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS    = MAX_VCS,
    parameter int LIST_DEPTH = MAX_LIST_DEPTH
) (
    input logic                         clk,
    input logic                         rst,
          dnd_egress_port_cfg_if.commit cfg,
          dnd_egress_rem_if.client      rem,
          dnd_egress_mem_if.client      list_rd,
          dnd_egress_mem_if.client      table_wr,
          dnd_egress_commit_if.commit   out
);

  localparam int INDEX_W = $clog2(LIST_DEPTH);
  localparam int WORD_W = INDEX_W - 1;
  localparam int COUNT_W = INDEX_W + 2;
  localparam int REMAIN_W = NS_W + 2;
  localparam int RUN_NS_W = NS_W + 1;
  localparam logic [REMAIN_W-1:0] MIN_SPAN = REMAIN_W'(MIN_INTERVAL);

  typedef enum logic [2:0] {
    IDLE,
    CHECK,
    ASK,
    WAIT,
    FORWARD,
    BACKWARD
  } state_e;

  state_e                   state;
  state_e                   state_next;

  // Commit parameters
  logic                     bank;
  logic   [       NS_W-1:0] cycle;
  logic   [       NS_W-1:0] phase;
  logic   [   LENGTH_W-1:0] length;
  logic   [RUN_SHIFT_W-1:0] run_shift;
  logic   [    INDEX_W-1:0] final_index;
  logic                     params_bad;

  assign params_bad = (cycle < CYCLE_MIN) || (cycle > CYCLE_MAX) || (phase >= cycle)
      || (length == '0) || (length > LENGTH_W'(LIST_DEPTH));

  // Control
  logic start;
  logic abort;
  logic refuse;
  logic begin_forward;
  logic begin_backward;
  logic finish;
  logic found_last;
  logic row_valid;
  logic row_final;

  assign start = cfg.commit_req && cfg.enable;
  assign abort = cfg.cancel_req || !cfg.enable;

  // A swap in the start cycle turns the banks over one cycle after we took the parameters,
  // so we take them again from the new edit bank and check a cycle later
  logic retake;

  assign retake = state == CHECK && cfg.swap;

  always_comb begin
    state_next     = state;
    refuse         = 1'b0;
    begin_forward  = 1'b0;
    begin_backward = 1'b0;
    finish         = 1'b0;
    if (start) begin
      state_next = CHECK;
    end else if (abort) begin
      state_next = IDLE;
    end else begin
      case (state)
        CHECK: begin
          if (retake) begin
            state_next = CHECK;
          end else if (params_bad) begin
            refuse     = 1'b1;
            state_next = IDLE;
          end else begin
            state_next = ASK;
          end
        end
        ASK: begin
          if (rem.ack) begin
            state_next = WAIT;
          end
        end
        WAIT: begin
          if (rem.done) begin
            if (rem.remainder == '0) begin
              begin_forward = 1'b1;
              state_next    = FORWARD;
            end else begin
              refuse     = 1'b1;
              state_next = IDLE;
            end
          end
        end
        FORWARD: begin
          if (found_last) begin
            begin_backward = 1'b1;
            state_next     = BACKWARD;
          end
        end
        BACKWARD: begin
          if (row_valid && row_final) begin
            finish     = 1'b1;
            state_next = IDLE;
          end
        end
        default: state_next = IDLE;
      endcase
    end
  end

  // Every pipeline stage empties when a pass starts or the commit ends
  logic flush;

  assign flush = start || abort || begin_forward || begin_backward;

  logic checking;
  logic refused;
  logic pending_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      state         <= IDLE;
      checking      <= 1'b0;
      refused       <= 1'b0;
      pending_start <= 1'b0;
    end else begin
      state         <= state_next;
      checking      <= (state_next != IDLE) || refuse || finish;
      refused       <= refuse;
      pending_start <= finish;
    end
  end

  assign cfg.checking = checking;
  assign cfg.refused = refused;
  assign out.pending_start = pending_start;

  // Parameters of the edit bank, held from the commit
  always_ff @(posedge clk) begin
    if (rst) begin
      bank        <= 1'b0;
      cycle       <= '0;
      phase       <= '0;
      length      <= '0;
      run_shift   <= '0;
      final_index <= '0;
    end else begin
      if (start || retake) begin
        bank      <= !cfg.run_bank;
        cycle     <= cfg.bank[!cfg.run_bank].cycle;
        phase     <= cfg.bank[!cfg.run_bank].phase;
        length    <= cfg.bank[!cfg.run_bank].length;
        run_shift <= cfg.bank[!cfg.run_bank].run_shift;
      end
      if (state == CHECK) begin
        final_index <= INDEX_W'(length - LENGTH_W'(1));
      end
    end
  end

  // Remainder check, 10^9 mod C. A request already taken still completes after a cancel,
  // so its result is dropped and a new check waits for it before it asks.
  logic remainder_busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      remainder_busy <= 1'b0;
    end else if (rem.ack) begin
      remainder_busy <= 1'b1;
    end else if (rem.done) begin
      remainder_busy <= 1'b0;
    end
  end

  assign rem.req = (state == ASK) && !remainder_busy;
  assign rem.dividend = NS_PER_SEC;
  assign rem.divisor = cycle;

  // List reader. Reads run one word ahead of the entries, at most one in flight, so a word
  // is always used up by the time the next one arrives.
  logic                     reading;
  logic                     read_down;
  logic   [     WORD_W-1:0] read_word;
  logic   [     WORD_W-1:0] read_top;
  logic   [    COUNT_W-1:0] read_left;
  logic                     read_granted;
  logic   [LIST_WORD_W-1:0] word;
  logic                     word_valid;
  logic   [    INDEX_W-1:0] emit_index;
  logic   [    COUNT_W-1:0] emit_left;
  logic                     emit_round;
  logic                     emit;
  logic                     word_used;
  entry_t                   emit_entry;
  logic   [    INDEX_W-1:0] last;
  logic   [       NS_W-1:0] last_interval;

  assign reading = (state == FORWARD && !found_last) || state == BACKWARD;

  assign list_rd.req = reading && (read_left != '0) && !read_granted;
  assign list_rd.we = 1'b0;
  assign list_rd.addr = {bank, read_word};
  assign list_rd.wdata = '0;

  assign emit = reading && word_valid && (emit_left != '0);
  assign emit_entry = emit_index[0] ? word[LIST_WORD_W-1:ENTRY_BITS] : word[ENTRY_BITS-1:0];
  assign word_used = emit_index[0] == !read_down;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_down    <= 1'b0;
      read_word    <= '0;
      read_top     <= '0;
      read_left    <= '0;
      read_granted <= 1'b0;
      word         <= '0;
      word_valid   <= 1'b0;
      emit_index   <= '0;
      emit_left    <= '0;
      emit_round   <= 1'b0;
    end else begin
      read_granted <= list_rd.req && list_rd.gnt;

      if (begin_forward) begin
        read_down  <= 1'b0;
        read_word  <= '0;
        read_left  <= COUNT_W'((length + LENGTH_W'(1)) >> 1);
        word_valid <= 1'b0;
        emit_index <= '0;
        emit_left  <= COUNT_W'(length);
        emit_round <= 1'b0;
      end else if (begin_backward) begin
        read_down  <= 1'b1;
        read_word  <= last[INDEX_W-1:1];
        read_top   <= last[INDEX_W-1:1];
        read_left  <= (COUNT_W'(last[INDEX_W-1:1]) + COUNT_W'(1)) << 1;
        word_valid <= 1'b0;
        emit_index <= last;
        emit_left  <= (COUNT_W'(last) + COUNT_W'(1)) << 1;
        emit_round <= 1'b0;
      end else if (flush) begin
        read_left  <= '0;
        word_valid <= 1'b0;
        emit_left  <= '0;
      end else begin
        if (list_rd.req && list_rd.gnt) begin
          read_left <= read_left - COUNT_W'(1);
          if (!read_down) begin
            read_word <= read_word + WORD_W'(1);
          end else if (read_word == '0) begin
            read_word <= read_top;
          end else begin
            read_word <= read_word - WORD_W'(1);
          end
        end

        if (list_rd.rvalid && reading) begin
          word       <= list_rd.rdata;
          word_valid <= 1'b1;
        end else if (emit && word_used) begin
          word_valid <= 1'b0;
        end

        if (emit) begin
          emit_left <= emit_left - COUNT_W'(1);
          if (!read_down) begin
            emit_index <= emit_index + INDEX_W'(1);
          end else if (emit_index == '0) begin
            emit_index <= last;
            emit_round <= 1'b1;
          end else begin
            emit_index <= emit_index - INDEX_W'(1);
          end
        end
      end
    end
  end

  // Entry stage: lengthened interval, and the effective one for the backward passes
  logic                  entry_valid;
  logic [   INDEX_W-1:0] entry_index;
  logic [   NUM_VCS-1:0] entry_mask;
  logic [INTERVAL_W-1:0] entry_interval;
  logic [      NS_W-1:0] entry_span;
  logic                  entry_short;
  logic                  entry_round;
  logic                  emit_short;
  logic [INTERVAL_W-1:0] emit_interval;

  assign emit_short = emit_entry.interval < MIN_INTERVAL;
  assign emit_interval = emit_short ? MIN_INTERVAL : emit_entry.interval;

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid    <= 1'b0;
      entry_index    <= '0;
      entry_mask     <= '0;
      entry_interval <= '0;
      entry_span     <= '0;
      entry_short    <= 1'b0;
      entry_round    <= 1'b0;
    end else begin
      entry_valid    <= emit && !flush;
      entry_index    <= emit_index;
      entry_mask     <= emit_entry.mask[NUM_VCS-1:0];
      entry_interval <= emit_interval;
      entry_span     <= (emit_index == last) ? last_interval : NS_W'(emit_interval);
      entry_short    <= emit_short;
      entry_round    <= emit_round;
    end
  end

  // Forward pass. The time left in the cycle after entry k is kept three ways, so that the
  // cut (S + I' >= C) and the 32 ns rule (C - S - I' < 32) are each one sign bit.
  logic [REMAIN_W-1:0] cycle_left;
  logic [REMAIN_W-1:0] cut_left;
  logic [REMAIN_W-1:0] tail_left;
  logic [REMAIN_W-1:0] cycle_after;
  logic [REMAIN_W-1:0] cut_after;
  logic [REMAIN_W-1:0] tail_after;
  logic                is_final;
  logic                is_cut;
  logic                is_tail;
  logic [LENGTH_W-1:0] short_total;
  logic                tail_short;
  logic [ NUM_VCS-1:0] open_all;

  assign cycle_after = cycle_left - REMAIN_W'(entry_interval);
  assign cut_after = cut_left - REMAIN_W'(entry_interval);
  assign tail_after = tail_left - REMAIN_W'(entry_interval);
  assign is_final = entry_index == final_index;
  assign is_cut = cut_after[REMAIN_W-1];
  assign is_tail = tail_after[REMAIN_W-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle_left    <= '0;
      cut_left      <= '0;
      tail_left     <= '0;
      found_last    <= 1'b0;
      last          <= '0;
      last_interval <= '0;
      short_total   <= '0;
      tail_short    <= 1'b0;
      open_all      <= '0;
    end else begin
      if (state == CHECK) begin
        cycle_left <= REMAIN_W'(cycle);
        cut_left   <= REMAIN_W'(cycle) - REMAIN_W'(1);
        tail_left  <= REMAIN_W'(cycle) - MIN_SPAN;
      end else if (state == FORWARD && !found_last && entry_valid) begin
        cycle_left <= cycle_after;
        cut_left   <= cut_after;
        tail_left  <= tail_after;
      end

      if (begin_forward) begin
        found_last  <= 1'b0;
        short_total <= '0;
        tail_short  <= 1'b0;
        open_all    <= '1;
      end else if (state == FORWARD && !found_last && entry_valid) begin
        open_all <= open_all & entry_mask;
        short_total <= short_total + LENGTH_W'(entry_short);
        if (is_final || is_tail) begin
          found_last    <= 1'b1;
          tail_short    <= is_tail && !is_cut && !is_final;
          last          <= entry_index;
          last_interval <= cycle_left[NS_W-1:0];
        end
      end
    end
  end

  // Backward passes. The runs carry straight from the first pass into the second.
  logic [RUN_NS_W-1:0] run        [NUM_VCS];
  logic                step_valid;
  logic [ INDEX_W-1:0] step_index;
  logic                step_final;

  always_ff @(posedge clk) begin
    if (rst) begin
      run        <= '{default: '0};
      step_valid <= 1'b0;
      step_index <= '0;
      step_final <= 1'b0;
    end else begin
      if (begin_backward) begin
        run <= '{default: '0};
      end else if (state == BACKWARD && entry_valid) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          run[vc] <= entry_mask[vc] ? run[vc] + RUN_NS_W'(entry_span) : '0;
        end
      end
      step_valid <= state == BACKWARD && entry_valid && entry_round && !flush;
      step_index <= entry_index;
      step_final <= entry_index == '0;
    end
  end

  // Rows in run units, saturated, and the longest run of each VC
  logic [RUN_NS_W-1:0] scaled      [NUM_VCS];
  logic [   RUN_W-1:0] row         [NUM_VCS];
  logic [ INDEX_W-1:0] row_index;
  logic [   RUN_W-1:0] longest     [NUM_VCS];
  logic [   RUN_W-1:0] longest_next[NUM_VCS];

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      scaled[vc] = run[vc] >> run_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      row       <= '{default: '0};
      row_valid <= 1'b0;
      row_index <= '0;
      row_final <= 1'b0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (open_all[vc] || scaled[vc] > RUN_NS_W'(RUN_SAT)) begin
          row[vc] <= RUN_SAT;
        end else begin
          row[vc] <= scaled[vc][RUN_W-1:0];
        end
      end
      row_valid <= step_valid && !flush;
      row_index <= step_index;
      row_final <= step_final;
    end
  end

  assign table_wr.req  = state == BACKWARD && row_valid;
  assign table_wr.we   = 1'b1;
  assign table_wr.addr = {bank, row_index};

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_row
    assign table_wr.wdata[vc*RUN_W+:RUN_W] = row[vc];
    assign longest_next[vc] = (row[vc] > longest[vc]) ? row[vc] : longest[vc];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      longest <= '{default: '0};
    end else if (begin_backward) begin
      longest <= '{default: '0};
    end else if (table_wr.req) begin
      longest <= longest_next;
    end
  end

  // Results of a passed commit, for its own bank only
  logic                short_valid;
  logic [LENGTH_W-1:0] short_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        out.facts[b] <= '0;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          out.longest[b][vc] <= '0;
        end
      end
      short_valid <= 1'b0;
      short_count <= '0;
    end else begin
      short_valid <= finish;
      if (finish) begin
        out.facts[bank].last <= ENTRY_W'(last);
        out.facts[bank].last_interval <= last_interval;
        out.longest[bank] <= longest_next;
        short_count <= short_total + LENGTH_W'(tail_short);
      end
    end
  end

  assign cfg.short_valid = short_valid;
  assign cfg.short_count = short_count;

endmodule
