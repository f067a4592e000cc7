// Frame selector of one port. We rank the VCs a cycle ahead and hold the winner in a candidate
// register, which the grant cycle only qualifies with the live link_ready, head_valid and gate.
// Two picks run side by side every cycle, one for the case that the candidate goes now (its
// VC then shows its second frame) and one for the case that it stays, so that a ready link
// can take a grant in every cycle, also from the same VC. Fit needs are formed per frame in a
// short pipeline, and a frame whose need is not formed yet fits only if a 256-byte frame does.
module dnd_egress_selector
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS = MAX_VCS
) (
    input  logic                                                         clk,
    input  logic                                                         rst,
    input  logic                          [NUM_VCS-1:0]                  head_valid,
    input  logic                          [NUM_VCS-1:0][FRAME_LEN_W-1:0] head_len,
    input  logic                          [NUM_VCS-1:0]                  next_valid,
    input  logic                          [NUM_VCS-1:0][FRAME_LEN_W-1:0] next_len,
    output logic                                                         grant_valid,
    output logic                          [   VC_W-1:0]                  grant_vc,
    output logic                                                         grant_drop,
    input  logic                                                         link_ready,
    input  logic                                                         link_done,
    input  logic                          [ RATE_W-1:0]                  link_rate,
           dnd_egress_gate_if.selector                                   gate,
           dnd_egress_sel_cfg_if.selector                                cfg
);

  localparam int INDEX_W = $clog2(NUM_VCS);
  localparam int NEED_W = FRAME_LEN_W + BYTE_TIME_W - BYTE_FRAC_W + 1;
  localparam int MARGIN_W = OVERHEAD_W + 1;
  localparam int COUNT_W = $clog2(INFLIGHT_DEPTH + 1);
  localparam int RUN_NS_W = RUN_W + (1 << RUN_SHIFT_W) - 1;
  localparam logic [NEED_W-1:0] NEED_MAX = '1;

  // Overhead and worst-case needs, one stage behind the registers
  logic [MARGIN_W-1:0] overhead_margin_q;
  logic [  NEED_W-1:0] worst_need_q      [NUM_RATES];

  always_ff @(posedge clk) begin
    overhead_margin_q <= MARGIN_W'(cfg.overhead) + MARGIN_W'(FIT_MARGIN_NS);
    for (int rate = 0; rate < NUM_RATES; rate++) begin
      worst_need_q[rate] <= NEED_W'(cfg.byte_time[rate]) + NEED_W'(cfg.overhead) +
          NEED_W'(FIT_MARGIN_NS);
    end
  end

  // Drop limits in two stages, the longest run less one unit and then less the lag,
  // saturated at 0. A need (duration plus fit margin) above its limit drops the head. A VC
  // that must keep its frames gets the largest need as its limit, which no need exceeds.
  // A longest run reaches grant_valid four cycles after gate.longest shows it. The port holds
  // drop_en low from a list start at gate_mask through the four cycles after, so no drop uses
  // the limits of the list before.
  logic [RUN_NS_W-1:0] run_less_unit  [NUM_VCS];
  logic [RUN_NS_W-1:0] run_less_unit_q[NUM_VCS];
  logic [ NUM_VCS-1:0] droppable_q;
  logic [  RUN_NS_W:0] limit_diff     [NUM_VCS];
  logic [  NEED_W-1:0] drop_limit_q   [NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      run_less_unit[v] = RUN_NS_W'(gate.longest[v] - RUN_W'(1)) << gate.run_shift;
      limit_diff[v] = {1'b0, run_less_unit_q[v]} - (RUN_NS_W + 1)'(DROP_LAG_NS);
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      run_less_unit_q[v] <= run_less_unit[v];
      droppable_q[v] <= (gate.longest[v] != '0) && (gate.longest[v] != RUN_SAT);
      if (!droppable_q[v]) begin
        drop_limit_q[v] <= NEED_MAX;
      end else if (limit_diff[v][RUN_NS_W]) begin
        drop_limit_q[v] <= '0;
      end else if (limit_diff[v][RUN_NS_W-1:NEED_W] != '0) begin
        drop_limit_q[v] <= NEED_MAX;
      end else begin
        drop_limit_q[v] <= limit_diff[v][NEED_W-1:0];
      end
    end
  end

  // Link rate. Grants and drops hold in the cycle of a change and the next, so that every flag
  // they use was formed with the byte time of the grant cycle.
  logic [RATE_W-1:0] rate_q;
  logic              rate_same;
  logic              rate_same_q;
  logic              rate_steady;

  assign rate_same   = link_rate == rate_q;
  assign rate_steady = rate_same && rate_same_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      rate_q      <= '0;
      rate_same_q <= 1'b0;
    end else begin
      rate_q      <= link_rate;
      rate_same_q <= rate_same;
    end
  end

  // A 256-byte frame fits
  logic [NUM_VCS-1:0] any_fit_q;

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (rst) begin
        any_fit_q[v] <= 1'b0;
      end else begin
        any_fit_q[v] <= !gate.fit_en || (worst_need_q[link_rate] <= NEED_W'(gate.window[v]));
      end
    end
  end

  // Candidate and grant
  logic                   cand_valid_q;
  logic [    INDEX_W-1:0] cand_vc_q;
  logic                   cand_drop_q;
  logic [    INDEX_W-1:0] last_q;
  logic                   inflight_full;
  logic [    COUNT_W-1:0] inflight_count;
  logic                   take_grant;
  logic                   take_drop;
  logic                   take;
  logic [    NUM_VCS-1:0] take_vc;
  logic [BYTE_TIME_W-1:0] byte_time_q;

  assign take_grant = cand_valid_q && !cand_drop_q && link_ready && head_valid[cand_vc_q] &&
      gate.gate[cand_vc_q] && gate.grant_en && !inflight_full && rate_steady;
  assign take_drop = cand_valid_q && cand_drop_q && head_valid[cand_vc_q] && gate.drop_en &&
      rate_steady;
  assign take = take_grant || take_drop;
  assign take_vc = take ? NUM_VCS'(1) << cand_vc_q : '0;

  assign grant_valid = take;
  assign grant_vc = VC_W'(cand_vc_q);
  assign grant_drop = take_drop;

  // Fit needs per VC
  logic [NUM_VCS-1:0] head_known;
  logic [NUM_VCS-1:0] head_fit;
  logic [NUM_VCS-1:0] head_drop;
  logic [NUM_VCS-1:0] next_known;
  logic [NUM_VCS-1:0] next_fit;
  logic [NUM_VCS-1:0] next_drop;

  // Byte time of the link rate, registered beside the lengths in the duration units
  always_ff @(posedge clk) begin
    byte_time_q <= cfg.byte_time[link_rate];
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    dnd_egress_selector_duration u_duration (
        .clk            (clk),
        .rst            (rst),
        .head_valid     (head_valid[v]),
        .head_len       (head_len[v]),
        .next_valid     (next_valid[v]),
        .next_len       (next_len[v]),
        .take           (take_vc[v]),
        .byte_time      (byte_time_q),
        .overhead_margin(overhead_margin_q),
        .rate_same      (rate_same),
        .fit_en         (gate.fit_en),
        .window         (gate.window[v]),
        .drop_limit     (drop_limit_q[v]),
        .head_known     (head_known[v]),
        .head_fit       (head_fit[v]),
        .head_drop      (head_drop[v]),
        .next_known     (next_known[v]),
        .next_fit       (next_fit[v]),
        .next_drop      (next_drop[v])
    );
  end

  // Frames in flight
  dnd_egress_selector_inflight #(
      .NUM_VCS(NUM_VCS)
  ) u_inflight (
      .clk    (clk),
      .rst    (rst),
      .push   (take_grant),
      .push_vc(cand_vc_q),
      .done   (link_done),
      .gate   (gate.gate),
      .count  (inflight_count),
      .full   (inflight_full),
      .overrun(cfg.overrun)
  );

  // Eligibility in the next cycle, for the candidate staying and for it going now. A grant
  // would fill the last place in flight unless a done pops one in the same cycle.
  logic               pop;
  logic               full_if_stay;
  logic               full_if_take;
  logic [NUM_VCS-1:0] head_grant_ok;
  logic [NUM_VCS-1:0] head_drop_ok;
  logic [NUM_VCS-1:0] next_grant_ok;
  logic [NUM_VCS-1:0] next_drop_ok;
  logic [NUM_VCS-1:0] stay_eligible;
  logic [NUM_VCS-1:0] stay_drop;
  logic [NUM_VCS-1:0] take_eligible;
  logic [NUM_VCS-1:0] take_drop_vc;

  assign pop = link_done && (inflight_count != '0);
  assign full_if_stay = inflight_full && !pop;
  assign full_if_take = cand_drop_q ? full_if_stay :
      (inflight_count == COUNT_W'(INFLIGHT_DEPTH - 1)) && !pop;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      head_grant_ok[v] = gate.grant_en && head_valid[v] && gate.gate[v] &&
          (head_known[v] ? head_fit[v] : any_fit_q[v]);
      next_grant_ok[v] = gate.grant_en && next_valid[v] && gate.gate[v] &&
          (next_known[v] ? next_fit[v] : any_fit_q[v]);
      head_drop_ok[v] = gate.drop_en && head_valid[v] && head_known[v] && head_drop[v];
      next_drop_ok[v] = gate.drop_en && next_valid[v] && next_known[v] && next_drop[v];

      stay_eligible[v] = head_drop_ok[v] || (head_grant_ok[v] && !full_if_stay);
      stay_drop[v] = head_drop_ok[v];
      if (cand_vc_q == INDEX_W'(v)) begin
        take_eligible[v] = next_drop_ok[v] || (next_grant_ok[v] && !full_if_take);
        take_drop_vc[v]  = next_drop_ok[v];
      end else begin
        take_eligible[v] = head_drop_ok[v] || (head_grant_ok[v] && !full_if_take);
        take_drop_vc[v]  = head_drop_ok[v];
      end
    end
  end

  logic               stay_valid;
  logic [INDEX_W-1:0] stay_vc;
  logic               stay_is_drop;
  logic               take_valid;
  logic [INDEX_W-1:0] take_pick_vc;
  logic               take_is_drop;

  dnd_egress_selector_pick #(
      .NUM_VCS(NUM_VCS)
  ) u_pick_stay (
      .eligible   (stay_eligible),
      .drop       (stay_drop),
      .vc_priority(cfg.vc_priority),
      .last       (last_q),
      .valid      (stay_valid),
      .vc         (stay_vc),
      .winner_drop(stay_is_drop)
  );

  dnd_egress_selector_pick #(
      .NUM_VCS(NUM_VCS)
  ) u_pick_take (
      .eligible   (take_eligible),
      .drop       (take_drop_vc),
      .vc_priority(cfg.vc_priority),
      .last       (cand_vc_q),
      .valid      (take_valid),
      .vc         (take_pick_vc),
      .winner_drop(take_is_drop)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      cand_valid_q <= 1'b0;
      cand_vc_q    <= '0;
      cand_drop_q  <= 1'b0;
      last_q       <= INDEX_W'(NUM_VCS - 1);
    end else if (take) begin
      cand_valid_q <= take_valid;
      cand_vc_q    <= take_pick_vc;
      cand_drop_q  <= take_is_drop;
      last_q       <= cand_vc_q;
    end else begin
      cand_valid_q <= stay_valid;
      cand_vc_q    <= stay_vc;
      cand_drop_q  <= stay_is_drop;
    end
  end

  // Events to the counters, one cycle after the grant or drop
  always_ff @(posedge clk) begin
    if (rst) begin
      cfg.granted <= '0;
      cfg.drop    <= 1'b0;
    end else begin
      cfg.granted <= take_grant ? NUM_VCS'(1) << cand_vc_q : '0;
      cfg.drop    <= take_drop;
    end
  end

endmodule
