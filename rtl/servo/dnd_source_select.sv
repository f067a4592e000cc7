// We run one qualification state machine per port on the updates the servo hands us, the
// update-interval tick and the babbling flags. The best STANDBY port, or in revertive mode
// a port that has beaten the selected one for the whole wait-to-restore time, is proposed
// one stage later, and the servo's commit swaps the two port states in a single cycle.
module dnd_source_select
  import dnd_pkg::*;
#(
    // The build's own port count overrides the package's shipped count on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic             clk,
    input logic             rst,
          dnd_tick_if.user  ticks,
          dnd_sel_if.select sel,
          dnd_csr_if.select csr
);

  localparam int RUN_W = 8;
  localparam int TIMER_W = 16;
  localparam int PRIO_W = 4;
  localparam int KEY_W = QUAL_W + PRIO_W + PORT_W;
  localparam int HYST_KEY_W = KEY_W + 1;
  localparam int LEVELS = $clog2(NUM_PORTS);
  localparam int LEAVES = 1 << LEVELS;
  localparam int INDEX_W = (NUM_PORTS > 1) ? LEVELS : 1;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
  } sel_tag_t;

  // Port records
  port_state_e                  state_q          [NUM_PORTS];
  port_state_e                  state_d          [NUM_PORTS];
  logic        [    QUAL_W-1:0] quality_q        [NUM_PORTS];
  logic        [      ID_W-1:0] identity_q       [NUM_PORTS];
  logic        [ NUM_PORTS-1:0] identity_known_q;
  logic        [     RUN_W-1:0] qualify_run_q    [NUM_PORTS];
  logic        [     RUN_W-1:0] missed_q         [NUM_PORTS];
  logic        [ NUM_PORTS-1:0] live_seen_q;
  logic        [   TIMER_W-1:0] hold_count_q     [NUM_PORTS];
  logic        [   TIMER_W-1:0] restore_count_q  [NUM_PORTS];
  logic        [ NUM_PORTS-1:0] window_clear_q;

  // Revertive pipeline and proposal
  logic        [ NUM_PORTS-1:0] beats_q;
  sel_tag_t                     beats_tag_q;
  logic        [ NUM_PORTS-1:0] eligible_q;
  sel_tag_t                     eligible_tag_q;
  logic                         prop_valid_q;
  logic        [   INDEX_W-1:0] prop_port_q;
  sel_tag_t                     prop_tag_q;

  // Per-cycle decisions
  logic        [ NUM_PORTS-1:0] upd_here;
  logic        [ NUM_PORTS-1:0] live_here;
  logic        [ NUM_PORTS-1:0] bad_update;
  logic        [ NUM_PORTS-1:0] lost;
  logic        [ NUM_PORTS-1:0] active;
  logic        [ NUM_PORTS-1:0] fault;
  logic        [ NUM_PORTS-1:0] leaving;
  logic        [ NUM_PORTS-1:0] standby;
  logic        [ NUM_PORTS-1:0] selected;
  logic        [ NUM_PORTS-1:0] restore_run;
  logic        [     RUN_W-1:0] qualify_limit;
  logic        [     RUN_W-1:0] loss_limit;
  logic                         prop_shown;
  logic                         commit_take;
  sel_tag_t                     current_tag;
  logic        [     KEY_W-1:0] rank_key         [NUM_PORTS];
  logic        [HYST_KEY_W-1:0] selected_key;
  logic        [ NUM_PORTS-1:0] candidates;
  logic                         best_valid;
  logic        [   INDEX_W-1:0] best_port;

  assign qualify_limit = (csr.sel_cfg.qualify_count == '0) ? RUN_W'(1) : csr.sel_cfg.qualify_count;
  assign loss_limit    = (csr.sel_cfg.loss_count == '0) ? RUN_W'(1) : csr.sel_cfg.loss_count;

  // Faults and events per port
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      upd_here[p] = sel.upd_valid && (sel.upd_port == PORT_W'(p));
      live_here[p] = upd_here[p] && sel.upd_live;
      bad_update[p] = upd_here[p] && ((sel.upd_quality > csr.sel_cfg.accept_quality) ||
                                      (identity_known_q[p] && (sel.upd_identity != identity_q[p])));
      active[p] = (state_q[p] == PORT_QUALIFYING) || (state_q[p] == PORT_STANDBY) ||
          (state_q[p] == PORT_SELECTED);
      lost[p] = ticks.upd_tick && !live_seen_q[p] && !live_here[p] &&
          ({1'b0, missed_q[p]} + (RUN_W + 1)'(1) >= {1'b0, loss_limit});
      fault[p] = active[p] && (sel.babbling[p] || bad_update[p] || lost[p]);
      leaving[p] = !csr.port_cfg[p].enable || fault[p];
      standby[p] = state_q[p] == PORT_STANDBY;
      selected[p] = state_q[p] == PORT_SELECTED;
      rank_key[p] = {quality_q[p], csr.port_cfg[p].priority_level, PORT_W'(p)};
    end
  end

  // Selection as seen by the outputs
  always_comb begin
    current_tag  = '0;
    selected_key = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (selected[p]) begin
        current_tag.valid = 1'b1;
        current_tag.port = current_tag.port | PORT_W'(p);
        selected_key = selected_key | {1'b0, rank_key[p]};
      end
    end
  end

  assign prop_shown = prop_valid_q && (state_q[prop_port_q] == PORT_STANDBY) &&
      (prop_tag_q == current_tag);

  // A commit is only taken for a port that stays STANDBY this cycle.
  assign commit_take = sel.commit && prop_shown && !leaving[prop_port_q];

  // Next state
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      state_d[p] = state_q[p];
      unique case (state_q[p])
        PORT_DISABLED: state_d[p] = PORT_QUALIFYING;
        PORT_QUALIFYING: begin
          if (fault[p]) begin
            state_d[p] = PORT_FAILED;
          end else if (live_here[p] &&
                       ({1'b0, qualify_run_q[p]} + (RUN_W + 1)'(1) >= {1'b0, qualify_limit})) begin
            state_d[p] = PORT_STANDBY;
          end
        end
        PORT_STANDBY: begin
          if (fault[p]) begin
            state_d[p] = PORT_FAILED;
          end else if (commit_take && (prop_port_q == INDEX_W'(p))) begin
            state_d[p] = PORT_SELECTED;
          end
        end
        PORT_SELECTED: begin
          if (fault[p]) begin
            state_d[p] = PORT_FAILED;
          end else if (commit_take || sel.deselect) begin
            state_d[p] = PORT_STANDBY;
          end
        end
        PORT_FAILED: state_d[p] = PORT_HOLD_OFF;
        PORT_HOLD_OFF: begin
          if (!(sel.babbling[p] || bad_update[p]) &&
              ((csr.sel_cfg.hold_off == '0) ||
               (ticks.upd_tick &&
                ({1'b0, hold_count_q[p]} + (TIMER_W + 1)'(1) >= {1'b0, csr.sel_cfg.hold_off})))) begin
            state_d[p] = PORT_QUALIFYING;
          end
        end
        default: state_d[p] = PORT_DISABLED;
      endcase
      if (!csr.port_cfg[p].enable) begin
        state_d[p] = PORT_DISABLED;
      end
    end
  end

  // Port records
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst) begin
        state_q[p] <= PORT_DISABLED;
        quality_q[p] <= QUAL_UNUSABLE;
        identity_q[p] <= '0;
        identity_known_q[p] <= 1'b0;
        qualify_run_q[p] <= '0;
        missed_q[p] <= '0;
        live_seen_q[p] <= 1'b0;
        hold_count_q[p] <= '0;
        window_clear_q[p] <= 1'b0;
      end else begin
        state_q[p] <= state_d[p];
        window_clear_q[p] <= (state_d[p] == PORT_QUALIFYING) && (state_q[p] != PORT_QUALIFYING);

        // Last quality and identity
        if (state_q[p] == PORT_DISABLED) begin
          identity_known_q[p] <= 1'b0;
        end else if (upd_here[p]) begin
          quality_q[p] <= sel.upd_quality;
          identity_q[p] <= sel.upd_identity;
          identity_known_q[p] <= 1'b1;
        end

        // Qualification run
        if (state_q[p] != PORT_QUALIFYING) begin
          qualify_run_q[p] <= '0;
        end else if (upd_here[p]) begin
          qualify_run_q[p] <= !sel.upd_live ? '0 :
              (qualify_run_q[p] == RUN_MAX) ? RUN_MAX : qualify_run_q[p] + RUN_W'(1);
        end

        // Missed intervals
        if (!active[p]) begin
          missed_q[p] <= '0;
          live_seen_q[p] <= 1'b0;
        end else if (ticks.upd_tick) begin
          live_seen_q[p] <= 1'b0;
          if (live_seen_q[p] || live_here[p]) begin
            missed_q[p] <= '0;
          end else if (missed_q[p] != RUN_MAX) begin
            missed_q[p] <= missed_q[p] + RUN_W'(1);
          end
        end else if (live_here[p]) begin
          live_seen_q[p] <= 1'b1;
        end

        // Hold-off time
        if ((state_q[p] != PORT_HOLD_OFF) || sel.babbling[p] || bad_update[p]) begin
          hold_count_q[p] <= '0;
        end else if (ticks.upd_tick && (hold_count_q[p] != TIMER_MAX)) begin
          hold_count_q[p] <= hold_count_q[p] + TIMER_W'(1);
        end
      end
    end
  end

  // Revertive check, one stage behind the states
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst) begin
        beats_q[p] <= 1'b0;
      end else begin
        beats_q[p] <= standby[p] && current_tag.valid &&
            ({{1'b0, quality_q[p]} + {1'b0, csr.sel_cfg.hysteresis},
              rank_key[p][KEY_W-QUAL_W-1:0]} < selected_key);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      beats_tag_q <= '0;
    end else begin
      beats_tag_q <= current_tag;
    end
  end

  // Wait-to-restore
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      restore_run[p] = beats_q[p] && (beats_tag_q == current_tag);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst || !restore_run[p]) begin
        restore_count_q[p] <= '0;
        eligible_q[p] <= 1'b0;
      end else begin
        if (ticks.upd_tick && (restore_count_q[p] != TIMER_MAX)) begin
          restore_count_q[p] <= restore_count_q[p] + TIMER_W'(1);
        end
        eligible_q[p] <= csr.sel_cfg.revertive && (restore_count_q[p] >= csr.sel_cfg.wait_restore);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      eligible_tag_q <= '0;
    end else begin
      eligible_tag_q <= current_tag;
    end
  end

  // Proposal candidates
  always_comb begin
    if (!current_tag.valid) begin
      candidates = standby;
    end else if (csr.sel_cfg.revertive && (eligible_tag_q == current_tag)) begin
      candidates = eligible_q;
    end else begin
      candidates = '0;
    end
  end

  // Best candidate, a comparison tree padded to a power of two
  always_comb begin
    logic             node_valid[LEVELS+1][LEAVES];
    logic [KEY_W-1:0] node_key  [LEVELS+1][LEAVES];
    for (int level = 0; level <= LEVELS; level++) begin
      for (int i = 0; i < LEAVES; i++) begin
        node_valid[level][i] = 1'b0;
        node_key[level][i]   = '0;
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      node_valid[0][i] = candidates[i];
      node_key[0][i]   = rank_key[i];
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < (LEAVES >> (level + 1)); i++) begin
        if (node_valid[level][2*i+1] &&
            (!node_valid[level][2*i] || (node_key[level][2*i+1] < node_key[level][2*i]))) begin
          node_valid[level+1][i] = 1'b1;
          node_key[level+1][i]   = node_key[level][2*i+1];
        end else begin
          node_valid[level+1][i] = node_valid[level][2*i];
          node_key[level+1][i]   = node_key[level][2*i];
        end
      end
    end
    best_valid = node_valid[LEVELS][0];
    best_port  = node_key[LEVELS][0][INDEX_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      prop_valid_q <= 1'b0;
      prop_port_q  <= '0;
      prop_tag_q   <= '0;
    end else begin
      prop_valid_q <= best_valid;
      prop_port_q  <= best_port;
      prop_tag_q   <= current_tag;
    end
  end

  // Outputs
  assign sel.prop_valid = prop_shown;
  assign sel.prop_port = PORT_W'(prop_port_q);
  assign sel.sel_valid = current_tag.valid;
  assign sel.sel_port = current_tag.port;
  assign sel.window_clear = window_clear_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      sel.state[p] = state_q[p];
      sel.quality[p] = quality_q[p];
      csr.port_failed[p] = state_q[p] == PORT_FAILED;
    end
  end

endmodule
