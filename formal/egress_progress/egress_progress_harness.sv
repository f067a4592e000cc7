// Formal harness: the eligible top-ranked VC goes as soon as it can, on the frame selector
// at two VCs

// We rank the VCs in the harness from the specification's rules, one cycle ahead like the
// selector, and check the selector's grant or drop of the next cycle against the winner.
module egress_progress_harness
  import dnd_egress_pkg::*;
#(
    parameter int VCS = 2
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic [        VCS-1:0]                  head_valid,
    input logic [        VCS-1:0][FRAME_LEN_W-1:0] head_len,
    input logic [        VCS-1:0]                  next_valid,
    input logic [        VCS-1:0][FRAME_LEN_W-1:0] next_len,
    input logic                                    link_ready,
    input logic                                    link_done,
    input logic [     RATE_W-1:0]                  link_rate,
    input logic [        VCS-1:0]                  gate_open,
    input logic                                    grant_en,
    input logic                                    fit_en,
    input logic                                    drop_en,
    input logic [        VCS-1:0][   WINDOW_W-1:0] window,
    input logic [        VCS-1:0][      RUN_W-1:0] longest,
    input logic [RUN_SHIFT_W-1:0]                  run_shift,
    input logic [  NUM_RATES-1:0][BYTE_TIME_W-1:0] byte_time,
    input logic [ OVERHEAD_W-1:0]                  overhead,
    input logic [        VCS-1:0][ PRIORITY_W-1:0] vc_priority
);

  localparam int INDEX_W = $clog2(VCS);
  localparam int COUNT_W = $clog2(INFLIGHT_DEPTH + 1);
  localparam int AGE_W = 3;
  localparam int QUIET_W = 3;
  localparam int TIME_W = 28;
  localparam int RUN_NS_W = RUN_W + (1 << RUN_SHIFT_W) - 1;
  localparam int PRODUCT_W = FRAME_LEN_W + BYTE_TIME_W + 1;

  dnd_egress_gate_if #(.NUM_VCS(VCS)) gate ();
  dnd_egress_sel_cfg_if #(.NUM_VCS(VCS)) cfg ();

  assign gate.gate = gate_open;
  assign gate.grant_en = grant_en;
  assign gate.fit_en = fit_en;
  assign gate.drop_en = drop_en;
  assign gate.run_shift = run_shift;
  assign cfg.overhead = overhead;

  for (genvar v = 0; v < VCS; v++) begin : g_vc
    assign gate.window[v] = window[v];
    assign gate.longest[v] = longest[v];
    assign cfg.vc_priority[v] = vc_priority[v];
  end

  for (genvar rate = 0; rate < NUM_RATES; rate++) begin : g_rate
    assign cfg.byte_time[rate] = byte_time[rate];
  end

  logic            grant_valid;
  logic [VC_W-1:0] grant_vc;
  logic            grant_drop;

  dnd_egress_selector #(
      .NUM_VCS(VCS)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .head_valid (head_valid),
      .head_len   (head_len),
      .next_valid (next_valid),
      .next_len   (next_len),
      .grant_valid(grant_valid),
      .grant_vc   (grant_vc),
      .grant_drop (grant_drop),
      .link_ready (link_ready),
      .link_done  (link_done),
      .link_rate  (link_rate),
      .gate       (gate.selector),
      .cfg        (cfg.selector)
  );

  // Reset in the first cycle, free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (rst);
  end

  // Takes as the queues and the link see them; the top holds grants low in reset
  logic               take;
  logic [INDEX_W-1:0] take_vc;
  logic [    VCS-1:0] taken;

  assign take    = grant_valid && !rst;
  assign take_vc = grant_vc[INDEX_W-1:0];
  assign taken   = take ? VCS'(1) << take_vc : '0;

  // Queue rules: lengths of 1 to 256 bytes, a head stays with its length until taken, the
  // second frame moves up when the head goes, and there is no second frame without a head
  logic [VCS-1:0]                  head_valid_q;
  logic [VCS-1:0][FRAME_LEN_W-1:0] head_len_q;
  logic [VCS-1:0]                  next_valid_q;
  logic [VCS-1:0][FRAME_LEN_W-1:0] next_len_q;
  logic [VCS-1:0]                  taken_q;

  always_ff @(posedge clk) begin
    head_valid_q <= head_valid;
    head_len_q   <= head_len;
    next_valid_q <= next_valid;
    next_len_q   <= next_len;
    taken_q      <= taken;
  end

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      if (head_valid[v]) assume (head_len[v] != '0 && int'(head_len[v]) <= MAX_FRAME_LEN);
      if (next_valid[v]) assume (next_len[v] != '0 && int'(next_len[v]) <= MAX_FRAME_LEN);
      if (next_valid[v]) assume (head_valid[v]);
      if (started) begin
        if (taken_q[v] && next_valid_q[v]) begin
          assume (head_valid[v] && head_len[v] == next_len_q[v]);
        end
        if (!taken_q[v] && head_valid_q[v]) begin
          assume (head_valid[v] && head_len[v] == head_len_q[v]);
        end
        if (!taken_q[v] && next_valid_q[v]) begin
          assume (next_valid[v] && next_len[v] == next_len_q[v]);
        end
      end
    end
  end

  // Frames in flight and the VC taken last
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] in_flight_next;
  logic [INDEX_W-1:0] last;
  logic [INDEX_W-1:0] last_next;

  assign in_flight_next = in_flight - COUNT_W'(link_done && in_flight != '0)
      + COUNT_W'(take && !grant_drop);
  assign last_next = take ? take_vc : last;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
      last      <= INDEX_W'(VCS - 1);
    end else begin
      in_flight <= in_flight_next;
      last      <= last_next;
    end
  end

  // Frame ages: the cycles that the frame now in place has been seen as head or second
  // frame, 1 in the cycle it is first seen. A change of link_rate makes every frame first
  // seen, and so does the first cycle after reset.
  logic [RATE_W-1:0]            rate_q;
  logic [RATE_W-1:0]            rate_q2;
  logic                         rate_change;
  logic [   VCS-1:0][AGE_W-1:0] age_head;
  logic [   VCS-1:0][AGE_W-1:0] age_next;
  logic [   VCS-1:0][AGE_W-1:0] age_head_q;
  logic [   VCS-1:0][AGE_W-1:0] age_next_q;

  assign rate_change = link_rate != rate_q;

  function automatic logic [AGE_W-1:0] older(input logic [AGE_W-1:0] age);
    return (age == '1) ? age : age + AGE_W'(1);
  endfunction

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      if (rst || rate_change) begin
        age_head[v] = AGE_W'(head_valid[v]);
        age_next[v] = AGE_W'(next_valid[v]);
      end else begin
        age_head[v] = !head_valid[v] ? '0 : older(taken_q[v] ? age_next_q[v] : age_head_q[v]);
        age_next[v] = !next_valid[v] ? '0 : (taken_q[v] ? AGE_W'(1) : older(age_next_q[v]));
      end
    end
  end

  always_ff @(posedge clk) begin
    rate_q     <= link_rate;
    rate_q2    <= rate_q;
    age_head_q <= rst ? '0 : age_head;
    age_next_q <= rst ? '0 : age_next;
  end

  // Settings: BYTE_TIME and OVERHEAD apply from the fifth cycle after a change, VC_PRIORITY
  // from the second. The specification gives no cycle for the longest runs and the run
  // unit, so we claim nothing in the four cycles after they change.
  logic [    QUIET_W-1:0]                  warm;
  logic [    QUIET_W-1:0]                  byte_quiet;
  logic [    QUIET_W-1:0]                  priority_quiet;
  logic [    QUIET_W-1:0]                  run_quiet;
  logic [  NUM_RATES-1:0][BYTE_TIME_W-1:0] byte_time_q;
  logic [ OVERHEAD_W-1:0]                  overhead_q;
  logic [        VCS-1:0][ PRIORITY_W-1:0] vc_priority_q;
  logic [        VCS-1:0][      RUN_W-1:0] longest_q;
  logic [RUN_SHIFT_W-1:0]                  run_shift_q;

  function automatic logic [QUIET_W-1:0] count_up(input logic [QUIET_W-1:0] value);
    return (value == '1) ? value : value + QUIET_W'(1);
  endfunction

  always_ff @(posedge clk) begin
    byte_time_q <= byte_time;
    overhead_q <= overhead;
    vc_priority_q <= vc_priority;
    longest_q <= longest;
    run_shift_q <= run_shift;
    warm <= rst ? '0 : count_up(warm);
    byte_quiet <= (byte_time != byte_time_q || overhead != overhead_q) ? '0 : count_up(byte_quiet);
    priority_quiet <= (vc_priority != vc_priority_q) ? '0 : count_up(priority_quiet);
    run_quiet <= (longest != longest_q || run_shift != run_shift_q) ? '0 : count_up(run_quiet);
  end

  logic settled;

  assign settled = warm >= QUIET_W'(6) && byte_quiet >= QUIET_W'(4)
      && byte_time == byte_time_q && overhead == overhead_q
      && priority_quiet >= QUIET_W'(1) && vc_priority == vc_priority_q
      && run_quiet >= QUIET_W'(3) && longest == longest_q && run_shift == run_shift_q;

  // Durations in 1/256 ns. The fit check of a grant in cycle g uses the window of g - 2,
  // and a frame's own duration only if it has been in place since g - 4. Under the settled
  // settings the length and byte time of g - 4 are those of every cycle up to g.
  logic [VCS-1:0][WINDOW_W-1:0] window_q;
  logic                         fit_en_q;

  always_ff @(posedge clk) begin
    window_q <= window;
    fit_en_q <= fit_en;
  end

  // The selector registers the lengths and the byte time a cycle before it multiplies them.
  // We assert that those registers hold the lengths of the frames at the head and second
  // place and the byte time of the link rate, all of the cycle before, and then multiply
  // the same registers, so that the solver shares the selector's multiplier instead of
  // proving two multipliers equal.
  logic                                    rst_q;
  logic [        VCS-1:0][FRAME_LEN_W-1:0] head_len_seen;
  logic [        VCS-1:0][FRAME_LEN_W-1:0] next_len_seen;
  logic [BYTE_TIME_W-1:0]                  byte_time_seen;

  always_ff @(posedge clk) begin
    rst_q <= rst;
    for (int v = 0; v < VCS; v++) begin
      head_len_seen[v] <= taken[v] ? next_len[v] : head_len[v];
    end
    next_len_seen  <= next_len;
    byte_time_seen <= byte_time[link_rate];
  end

  logic [VCS-1:0][PRODUCT_W-1:0]                head_product;
  logic [VCS-1:0][PRODUCT_W-1:0]                next_product;
  logic [    1:0][      VCS-1:0][PRODUCT_W-1:0] head_product_q;
  logic [    1:0][      VCS-1:0][PRODUCT_W-1:0] next_product_q;
  logic [    1:0][      VCS-1:0]                taken_history;

  for (genvar v = 0; v < VCS; v++) begin : g_product
    always_comb begin
      if (started && !rst_q) begin
        assert (dut.g_vc[v].u_duration.head_len_q == head_len_seen[v]);
        assert (dut.g_vc[v].u_duration.next_len_q == next_len_seen[v]);
      end
    end

    assign head_product[v] = PRODUCT_W'(dut.g_vc[v].u_duration.head_len_q)
        * PRODUCT_W'(dut.byte_time_q);
    assign next_product[v] = PRODUCT_W'(dut.g_vc[v].u_duration.next_len_q)
        * PRODUCT_W'(dut.byte_time_q);
  end

  always_comb begin
    if (started && !rst_q) assert (dut.byte_time_q == byte_time_seen);
  end

  always_ff @(posedge clk) begin
    head_product_q <= {head_product_q[0], head_product};
    next_product_q <= {next_product_q[0], next_product};
    taken_history  <= {taken_history[0], taken};
  end

  logic [BYTE_TIME_W-1:0] per_byte;
  logic [     TIME_W-1:0] extra;
  logic [     TIME_W-1:0] worst;

  assign per_byte = byte_time[link_rate];
  assign extra    = TIME_W'(overhead) << BYTE_FRAC_W;
  assign worst    = (TIME_W'(per_byte) << 8) + extra;

  // A drop is due when the duration, the fit margin, the window lag and one run unit
  // together exceed the longest run
  logic [RUN_NS_W-1:0] drop_margin;

  assign drop_margin = RUN_NS_W'(FIT_MARGIN_NS + DROP_LAG_NS) + (RUN_NS_W'(1) << run_shift);

  // Contenders of the ranking cycle, for a grant or drop in the next cycle. The frame that
  // will be the head then is the second frame of a VC taken now.
  logic [VCS-1:0]               frame_valid;
  logic [VCS-1:0]               own;
  logic [VCS-1:0][  TIME_W-1:0] frame_time;
  logic [VCS-1:0][  TIME_W-1:0] fit_time;
  logic [VCS-1:0][  TIME_W-1:0] room;
  logic [VCS-1:0][RUN_NS_W-1:0] run_ns;
  logic [VCS-1:0]               fits;
  logic [VCS-1:0]               due;
  logic [VCS-1:0]               drop_ok;
  logic [VCS-1:0]               grant_ok;
  logic [VCS-1:0]               at_window_end;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      frame_valid[v] = taken[v] ? next_valid[v] : head_valid[v];
      own[v] = (taken[v] ? age_next[v] : age_head[v]) >= AGE_W'(4);
      // A frame in place since g - 4 was at the head in g - 3 if its VC has not been taken
      // since, and second if it has been taken once
      frame_time[v] = TIME_W'((taken[v] || taken_history[0][v] || taken_history[1][v])
          ? next_product_q[1][v] : head_product_q[1][v]) + extra;
      fit_time[v] = (own[v] ? frame_time[v] : worst) + TIME_W'(FIT_MARGIN_NS << BYTE_FRAC_W);
      room[v] = TIME_W'(window_q[v]) << BYTE_FRAC_W;
      fits[v] = !fit_en_q || fit_time[v] <= room[v];
      run_ns[v] = RUN_NS_W'(longest[v]) << run_shift;
      due[v] = own[v] && longest[v] != '0 && longest[v] != RUN_SAT
          && (TIME_W + 16)'(frame_time[v]) + ((TIME_W + 16)'(drop_margin) << BYTE_FRAC_W)
          > ((TIME_W + 16)'(run_ns[v]) << BYTE_FRAC_W);
      drop_ok[v] = drop_en && frame_valid[v] && due[v];
      grant_ok[v] = grant_en && gate_open[v] && frame_valid[v] && fits[v]
          && in_flight_next != COUNT_W'(INFLIGHT_DEPTH);
      at_window_end[v] = own[v] && fit_en_q && fit_time[v] == room[v];
    end
  end

  // Highest priority wins, then the first VC after the one taken last
  logic                          winner_valid;
  logic [           INDEX_W-1:0] winner;
  logic [PRIORITY_W+INDEX_W-1:0] best_key;

  always_comb begin
    winner_valid = 1'b0;
    winner = '0;
    best_key = '0;
    for (int v = 0; v < VCS; v++) begin
      logic [PRIORITY_W+INDEX_W-1:0] key;
      key = {vc_priority[v], INDEX_W'(last_next - INDEX_W'(v))};
      if ((drop_ok[v] || grant_ok[v]) && (!winner_valid || key > best_key)) begin
        winner_valid = 1'b1;
        winner = INDEX_W'(v);
        best_key = key;
      end
    end
  end

  logic               winner_valid_q;
  logic [INDEX_W-1:0] winner_q;
  logic               winner_drop_q;
  logic               winner_end_q;

  always_ff @(posedge clk) begin
    winner_valid_q <= winner_valid && !rst;
    winner_q       <= winner;
    winner_drop_q  <= drop_ok[winner];
    winner_end_q   <= at_window_end[winner];
  end

  // The winner goes if its head is still there, a grant only through an open gate to a
  // ready link with room in flight, and neither in the cycle of a rate change or the next
  logic rate_steady;
  logic can_go;

  assign rate_steady = link_rate == rate_q && rate_q == rate_q2;
  assign can_go = winner_valid_q && head_valid[winner_q] && rate_steady && (winner_drop_q ?
      drop_en : grant_en && gate_open[winner_q] && link_ready
      && in_flight != COUNT_W'(INFLIGHT_DEPTH));

  always_comb begin
    if (started && !rst && settled) begin
      if (can_go) begin
        assert (grant_valid && take_vc == winner_q && grant_drop == winner_drop_q);
      end
      if (grant_valid) begin
        assert (can_go && take_vc == winner_q && grant_drop == winner_drop_q);
      end
    end
  end

  // The selector's frames in flight and round-robin pointer agree with ours
  always_comb begin
    if (started) begin
      assert (in_flight <= COUNT_W'(INFLIGHT_DEPTH));
      assert (dut.u_inflight.count_q == in_flight);
      assert (dut.last_q == last);
    end
  end

  // A frame that fills its window to the end, granted under its own duration, and a drop
  always_comb begin
    if (started && !rst) begin
      cover (settled && grant_valid && !grant_drop && winner_end_q);
      cover (settled && grant_valid && grant_drop);
    end
  end

endmodule
