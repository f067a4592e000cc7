// Register block of one egress port: configuration, commands, the commit lock, event
// counters, interrupt causes and the first stage of the read mux. The bank parameters
// are kept per physical bank, so EDIT_* writes go to the bank that is not running and
// RUN_* reads show the running one. From an accepted COMMIT until the commit is refused,
// swapped in or cancelled, the port is busy and the edit bank and change time are locked.
module dnd_egress_regs_port
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS  = MAX_VCS,
    parameter int OFFSET_W = 6
) (
    input logic clk,
    input logic rst,

    // Write, applied in the cycle of wr_en unless wr_error is high
    input  logic                wr_en,
    input  logic [OFFSET_W-1:0] wr_offset,
    input  logic [        31:0] wr_data,
    input  logic [         3:0] wr_strb,
    output logic                wr_error,

    // Read, first mux stage
    input  logic                rd_sample,
    input  logic [OFFSET_W-1:0] rd_offset,
    output logic [        31:0] rd_data,
    output logic                rd_error,

    // Lock for the list window, and the interrupt line
    output logic busy,
    output logic irq_pending,

           dnd_egress_port_cfg_if.regs             cfg,
           dnd_egress_sel_cfg_if.regs              sel,
    output logic                       [SEC_W-1:0] change_sec
);

  localparam int SEC_LO_W = 32;
  localparam int SEC_HI_W = SEC_W - SEC_LO_W;

  // Word offsets in the block
  localparam logic [OFFSET_W-1:0] W_CTRL = OFFSET_W'(PREG_CTRL >> 2);
  localparam logic [OFFSET_W-1:0] W_STATUS = OFFSET_W'(PREG_STATUS >> 2);
  localparam logic [OFFSET_W-1:0] W_EDIT_CYCLE = OFFSET_W'(PREG_EDIT_CYCLE >> 2);
  localparam logic [OFFSET_W-1:0] W_EDIT_PHASE = OFFSET_W'(PREG_EDIT_PHASE >> 2);
  localparam logic [OFFSET_W-1:0] W_EDIT_LENGTH = OFFSET_W'(PREG_EDIT_LENGTH >> 2);
  localparam logic [OFFSET_W-1:0] W_EDIT_SHIFT = OFFSET_W'(PREG_EDIT_SHIFT >> 2);
  localparam logic [OFFSET_W-1:0] W_CHANGE_SEC_LO = OFFSET_W'(PREG_CHANGE_SEC_LO >> 2);
  localparam logic [OFFSET_W-1:0] W_CHANGE_SEC_HI = OFFSET_W'(PREG_CHANGE_SEC_HI >> 2);
  localparam logic [OFFSET_W-1:0] W_CHANGE_NS = OFFSET_W'(PREG_CHANGE_NS >> 2);
  localparam logic [OFFSET_W-1:0] W_RUN_CYCLE = OFFSET_W'(PREG_RUN_CYCLE >> 2);
  localparam logic [OFFSET_W-1:0] W_RUN_PHASE = OFFSET_W'(PREG_RUN_PHASE >> 2);
  localparam logic [OFFSET_W-1:0] W_RUN_LENGTH = OFFSET_W'(PREG_RUN_LENGTH >> 2);
  localparam logic [OFFSET_W-1:0] W_RUN_SHIFT = OFFSET_W'(PREG_RUN_SHIFT >> 2);
  localparam logic [OFFSET_W-1:0] W_SAFE_MASK = OFFSET_W'(PREG_SAFE_MASK >> 2);
  localparam logic [OFFSET_W-1:0] W_PRIORITY = OFFSET_W'(PREG_PRIORITY >> 2);
  localparam logic [OFFSET_W-1:0] W_OVERHEAD = OFFSET_W'(PREG_OVERHEAD >> 2);
  localparam logic [OFFSET_W-1:0] W_BYTE_TIME0 = OFFSET_W'(PREG_BYTE_TIME0 >> 2);
  localparam logic [OFFSET_W-1:0] W_IRQ_STATUS = OFFSET_W'(PREG_IRQ_STATUS >> 2);
  localparam logic [OFFSET_W-1:0] W_IRQ_ENABLE = OFFSET_W'(PREG_IRQ_ENABLE >> 2);
  localparam logic [OFFSET_W-1:0] W_DROPS = OFFSET_W'(PREG_DROPS >> 2);
  localparam logic [OFFSET_W-1:0] W_GRANTS0 = OFFSET_W'(PREG_GRANTS0 >> 2);

  // Counters, in the order of their words from DROPS, then one GRANTS per VC
  localparam int CNT_DROPS = 0;
  localparam int CNT_OVERRUNS = 1;
  localparam int CNT_JUMPS = 2;
  localparam int CNT_SWAPS = 3;
  localparam int CNT_REFUSED = 4;
  localparam int CNT_SHORT = 5;
  localparam int EVENT_COUNTERS = 6;
  localparam int COUNTERS = EVENT_COUNTERS + NUM_VCS;

  typedef struct packed {
    logic [17:0]        reserved_14;
    logic [ENTRY_W-1:0] entry;
    logic               reserved_7;
    logic               pending;
    logic               checking;
    logic               run_bank;
    logic               reserved_3;
    logic [2:0]         mode;
  } status_word_t;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] mask);
    return (new_value & mask) | (old_value & ~mask);
  endfunction

  // Write decode
  logic                enable;
  logic [        31:0] wr_mask;
  logic                ctrl_enable;
  logic                ctrl_commit;
  logic                ctrl_cancel;
  logic                is_ctrl;
  logic                is_locked;
  logic                is_read_only;
  logic                is_counter;
  logic                is_grants;
  logic                is_mapped;
  logic [OFFSET_W-1:0] grants_vc;

  assign wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign ctrl_enable = wr_strb[0] ? wr_data[CTRL_ENABLE] : enable;
  assign ctrl_commit = wr_strb[0] && wr_data[CTRL_COMMIT];
  assign ctrl_cancel = wr_strb[0] && wr_data[CTRL_CANCEL];

  assign grants_vc = wr_offset - W_GRANTS0;
  assign is_ctrl = wr_offset == W_CTRL;
  assign is_locked = wr_offset inside {W_EDIT_CYCLE, W_EDIT_PHASE, W_EDIT_LENGTH, W_EDIT_SHIFT,
                                       W_CHANGE_SEC_LO, W_CHANGE_SEC_HI, W_CHANGE_NS};
  assign is_read_only = wr_offset inside {W_STATUS, W_RUN_CYCLE, W_RUN_PHASE, W_RUN_LENGTH,
                                          W_RUN_SHIFT};
  assign is_counter = wr_offset >= W_DROPS && wr_offset < W_DROPS + OFFSET_W'(EVENT_COUNTERS);
  assign is_grants = wr_offset >= W_GRANTS0 && grants_vc < OFFSET_W'(NUM_VCS);
  assign is_mapped = is_ctrl || is_locked || is_counter || is_grants
      || wr_offset inside {W_SAFE_MASK, W_PRIORITY, W_OVERHEAD, W_IRQ_STATUS, W_IRQ_ENABLE}
      || (wr_offset >= W_BYTE_TIME0 && wr_offset < W_BYTE_TIME0 + OFFSET_W'(NUM_RATES));

  // A COMMIT needs ENABLE as this write leaves it, and no commit under way unless the
  // same write cancels it
  always_comb begin
    wr_error = 1'b0;
    if (!is_mapped || is_read_only) begin
      wr_error = 1'b1;
    end else if (is_locked) begin
      wr_error = busy;
    end else if (is_ctrl) begin
      wr_error = ctrl_commit && (!ctrl_enable || (busy && !ctrl_cancel));
    end
  end

  logic take;
  logic take_ctrl;

  assign take = wr_en && !wr_error;
  assign take_ctrl = take && is_ctrl;

  function automatic logic selects(logic enable_write, logic [OFFSET_W-1:0] offset,
                                   logic [OFFSET_W-1:0] target);
    return enable_write && offset == target;
  endfunction

  // Control and commands
  logic commit_q;
  logic commit_settle;
  logic cancel_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      enable        <= 1'b0;
      commit_q      <= 1'b0;
      commit_settle <= 1'b0;
      cancel_q      <= 1'b0;
    end else begin
      if (take_ctrl) begin
        enable <= ctrl_enable;
      end
      commit_q      <= take_ctrl && ctrl_commit;
      commit_settle <= commit_q;
      cancel_q      <= take_ctrl && ctrl_cancel;
    end
  end

  // Commit lock. A COMMIT that also cancels starts a fresh commit. A refusal or swap seen
  // in the two cycles after a COMMIT write belongs to the commit before, which a cancel
  // reached too late, so it must not release the new commit's lock.
  logic commit_ended;

  assign commit_ended = (cfg.refused || cfg.swap) && !commit_q && !commit_settle;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
    end else if (take_ctrl && ctrl_commit) begin
      busy <= 1'b1;
    end else if (take_ctrl && (ctrl_cancel || !ctrl_enable)) begin
      busy <= 1'b0;
    end else if (commit_ended || !enable) begin
      busy <= 1'b0;
    end
  end

  // Bank parameters and change time
  bank_param_t                   bank_q       [NUM_BANKS];
  logic        [      SEC_W-1:0] change_sec_q;
  logic        [       NS_W-1:0] change_ns_q;
  logic        [     MASK_W-1:0] safe_mask_q;
  logic        [ PRIORITY_W-1:0] priority_q   [  NUM_VCS];
  logic        [ OVERHEAD_W-1:0] overhead_q;
  logic        [BYTE_TIME_W-1:0] byte_time_q  [NUM_RATES];
  logic        [ NUM_CAUSES-1:0] irq_enable_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_q[bank] <= '0;
      end
      change_sec_q <= '0;
      change_ns_q  <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank[0] != cfg.run_bank) begin
          if (selects(take, wr_offset, W_EDIT_CYCLE)) begin
            bank_q[bank].cycle <= NS_W'(merge(32'(bank_q[bank].cycle), wr_data, wr_mask));
          end
          if (selects(take, wr_offset, W_EDIT_PHASE)) begin
            bank_q[bank].phase <= NS_W'(merge(32'(bank_q[bank].phase), wr_data, wr_mask));
          end
          if (selects(take, wr_offset, W_EDIT_LENGTH)) begin
            bank_q[bank].length <= LENGTH_W'(merge(32'(bank_q[bank].length), wr_data, wr_mask));
          end
          if (selects(take, wr_offset, W_EDIT_SHIFT)) begin
            bank_q[bank].run_shift <=
                RUN_SHIFT_W'(merge(32'(bank_q[bank].run_shift), wr_data, wr_mask));
          end
        end
      end
      if (selects(take, wr_offset, W_CHANGE_SEC_LO)) begin
        change_sec_q[SEC_LO_W-1:0] <= merge(change_sec_q[SEC_LO_W-1:0], wr_data, wr_mask);
      end
      if (selects(take, wr_offset, W_CHANGE_SEC_HI)) begin
        change_sec_q[SEC_W-1:SEC_LO_W] <=
            SEC_HI_W'(merge(32'(change_sec_q[SEC_W-1:SEC_LO_W]), wr_data, wr_mask));
      end
      if (selects(take, wr_offset, W_CHANGE_NS)) begin
        change_ns_q <= NS_W'(merge(32'(change_ns_q), wr_data, wr_mask));
      end
    end
  end

  // Selector configuration and interrupt enables
  logic [31:0] priority_word;
  logic [31:0] priority_written;

  always_comb begin
    priority_word = '0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      priority_word[4*vc+:PRIORITY_W] = priority_q[vc];
    end
  end

  assign priority_written = merge(priority_word, wr_data, wr_mask);

  always_ff @(posedge clk) begin
    if (rst) begin
      safe_mask_q  <= '0;
      overhead_q   <= '0;
      irq_enable_q <= '0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        priority_q[vc] <= '0;
      end
      for (int rate = 0; rate < NUM_RATES; rate++) begin
        byte_time_q[rate] <= '0;
      end
    end else begin
      if (selects(take, wr_offset, W_SAFE_MASK)) begin
        safe_mask_q <= MASK_W'(merge(32'(safe_mask_q), wr_data, wr_mask));
      end
      if (selects(take, wr_offset, W_PRIORITY)) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          priority_q[vc] <= priority_written[4*vc+:PRIORITY_W];
        end
      end
      if (selects(take, wr_offset, W_OVERHEAD)) begin
        overhead_q <= OVERHEAD_W'(merge(32'(overhead_q), wr_data, wr_mask));
      end
      for (int rate = 0; rate < NUM_RATES; rate++) begin
        if (selects(take, wr_offset, W_BYTE_TIME0 + OFFSET_W'(rate))) begin
          byte_time_q[rate] <= BYTE_TIME_W'(merge(32'(byte_time_q[rate]), wr_data, wr_mask));
        end
      end
      if (selects(take, wr_offset, W_IRQ_ENABLE)) begin
        irq_enable_q <= NUM_CAUSES'(merge(32'(irq_enable_q), wr_data, wr_mask));
      end
    end
  end

  // Outputs to the units
  assign cfg.enable = enable;
  assign cfg.safe_mask = safe_mask_q;
  assign cfg.change_ns = change_ns_q;
  assign cfg.commit_req = commit_q;
  assign cfg.cancel_req = cancel_q;
  assign change_sec = change_sec_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign cfg.bank[bank] = bank_q[bank];
  end

  assign sel.overhead = overhead_q;

  for (genvar rate = 0; rate < NUM_RATES; rate++) begin : g_rate
    assign sel.byte_time[rate] = byte_time_q[rate];
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    assign sel.vc_priority[vc] = priority_q[vc];
  end

  // Events. A jump counts once for each run of jump samples, whether the port engine
  // shows it for one cycle or for the whole run.
  logic jump_q;
  logic jump_event;

  always_ff @(posedge clk) begin
    if (rst) begin
      jump_q <= 1'b0;
    end else begin
      jump_q <= cfg.jump;
    end
  end

  assign jump_event = cfg.jump && !jump_q;

  // Event counters, cleared by a write with any strobe
  logic [COUNTERS-1:0]                counter_count;
  logic [COUNTERS-1:0][ LENGTH_W-1:0] counter_amount;
  logic [COUNTERS-1:0]                counter_clear;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_value;

  always_comb begin
    counter_count = '0;
    counter_count[CNT_DROPS] = sel.drop;
    counter_count[CNT_OVERRUNS] = sel.overrun;
    counter_count[CNT_JUMPS] = jump_event;
    counter_count[CNT_SWAPS] = cfg.swap;
    counter_count[CNT_REFUSED] = cfg.refused;
    counter_count[CNT_SHORT] = cfg.short_valid;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      counter_count[EVENT_COUNTERS+vc] = sel.granted[vc];
    end

    for (int index = 0; index < COUNTERS; index++) begin
      counter_amount[index] = LENGTH_W'(1);
    end
    counter_amount[CNT_SHORT] = cfg.short_count;

    for (int index = 0; index < EVENT_COUNTERS; index++) begin
      counter_clear[index] = selects(take, wr_offset, W_DROPS + OFFSET_W'(index)) && |wr_strb;
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      counter_clear[EVENT_COUNTERS+vc] = selects(take, wr_offset, W_GRANTS0 + OFFSET_W'(vc)) &&
          |wr_strb;
    end
  end

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    dnd_egress_regs_counter #(
        .COUNTER_W(COUNTER_W),
        .AMOUNT_W (LENGTH_W)
    ) u_counter (
        .clk   (clk),
        .rst   (rst),
        .count (counter_count[index]),
        .amount(counter_amount[index]),
        .clear (counter_clear[index]),
        .value (counter_value[index])
    );
  end

  // Sticky interrupt causes. A cause set in its clearing cycle stays set.
  logic [NUM_CAUSES-1:0] irq_set;
  logic [NUM_CAUSES-1:0] irq_clear;
  logic [NUM_CAUSES-1:0] irq_status_q;

  always_comb begin
    irq_set                = '0;
    irq_set[CAUSE_SWAP]    = cfg.swap;
    irq_set[CAUSE_REFUSED] = cfg.refused;
    irq_set[CAUSE_DROP]    = sel.drop;
    irq_set[CAUSE_OVERRUN] = sel.overrun;
    irq_set[CAUSE_JUMP]    = jump_event;
    irq_set[CAUSE_SHORT]   = cfg.short_valid && cfg.short_count != '0;
  end

  assign irq_clear = selects(take, wr_offset, W_IRQ_STATUS) ? NUM_CAUSES'(wr_data & wr_mask) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_pending = |(irq_status_q & irq_enable_q);

  // Read map
  logic         [           31:0] words     [2**OFFSET_W];
  logic         [2**OFFSET_W-1:0] readable;
  status_word_t                   status;
  bank_param_t                    edit_bank;
  bank_param_t                    run_bank;

  assign edit_bank = bank_q[!cfg.run_bank];
  assign run_bank  = bank_q[cfg.run_bank];

  always_comb begin
    status          = '0;
    status.mode     = cfg.mode;
    status.run_bank = cfg.run_bank;
    status.checking = cfg.checking;
    status.pending  = cfg.pending;
    status.entry    = (cfg.mode == MODE_RUNNING) ? cfg.entry : '0;
  end

  always_comb begin
    words = '{default: '0};
    readable = '0;

    words[W_CTRL] = 32'(enable);
    words[W_STATUS] = status;
    words[W_EDIT_CYCLE] = 32'(edit_bank.cycle);
    words[W_EDIT_PHASE] = 32'(edit_bank.phase);
    words[W_EDIT_LENGTH] = 32'(edit_bank.length);
    words[W_EDIT_SHIFT] = 32'(edit_bank.run_shift);
    words[W_CHANGE_SEC_LO] = change_sec_q[SEC_LO_W-1:0];
    words[W_CHANGE_SEC_HI] = 32'(change_sec_q[SEC_W-1:SEC_LO_W]);
    words[W_CHANGE_NS] = 32'(change_ns_q);
    words[W_RUN_CYCLE] = 32'(run_bank.cycle);
    words[W_RUN_PHASE] = 32'(run_bank.phase);
    words[W_RUN_LENGTH] = 32'(run_bank.length);
    words[W_RUN_SHIFT] = 32'(run_bank.run_shift);
    words[W_SAFE_MASK] = 32'(safe_mask_q);
    words[W_PRIORITY] = priority_word;
    words[W_OVERHEAD] = 32'(overhead_q);
    for (int rate = 0; rate < NUM_RATES; rate++) begin
      words[W_BYTE_TIME0+OFFSET_W'(rate)] = 32'(byte_time_q[rate]);
      readable[W_BYTE_TIME0+OFFSET_W'(rate)] = 1'b1;
    end
    words[W_IRQ_STATUS] = 32'(irq_status_q);
    words[W_IRQ_ENABLE] = 32'(irq_enable_q);
    for (int index = 0; index < EVENT_COUNTERS; index++) begin
      words[W_DROPS+OFFSET_W'(index)] = counter_value[index];
      readable[W_DROPS+OFFSET_W'(index)] = 1'b1;
    end
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      words[W_GRANTS0+OFFSET_W'(vc)] = counter_value[EVENT_COUNTERS+vc];
      readable[W_GRANTS0+OFFSET_W'(vc)] = 1'b1;
    end

    for (int offset = int'(W_CTRL); offset <= int'(W_OVERHEAD); offset++) begin
      readable[offset] = 1'b1;
    end
    readable[W_IRQ_STATUS] = 1'b1;
    readable[W_IRQ_ENABLE] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rd_sample) begin
      rd_data  <= words[rd_offset];
      rd_error <= !readable[rd_offset];
    end
  end

endmodule
