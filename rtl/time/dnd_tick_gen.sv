// 1PPS, programmable tick, regeneration grid and update-interval tick.
// We compare the time bus against one next-event value per output, split so that no
// compare is wider than the nanoseconds, and advance the value after each hit. Second
// boundaries are found from the seconds LSB. After a step we re-seed the next-event
// values from the new time plus a fixed lead with two small restoring dividers, and
// every event inside that lead is skipped. The update-interval tick only counts cycles.
module dnd_tick_gen
  import dnd_pkg::*;
(
    input logic                clk,
    input logic                rst,
          dnd_time_bus_if.user bus,
          dnd_csr_if.tick      csr,
          dnd_tick_if.gen      ticks
);

  // Events within this lead after a stepped time are skipped
  localparam int SKIP_LEAD_NS = 256;

  localparam int PERIOD_MIN = 8;
  localparam int RATE_MAX = 16;
  localparam int GRID_FRAC_W = 7;
  localparam int GRID_W = NS_W + GRID_FRAC_W;
  localparam int GRID_INDEX_W = RATE_MAX + 1;
  localparam int PPS_W = 24;
  localparam int UPD_W = 30;
  localparam int UPD_FRAC_W = 16;

  // 10^9 / 2^9, the odd factor of a second in ns
  localparam int GRID_DIV_W = 21;
  localparam logic [GRID_DIV_W-1:0] GRID_DIVISOR = GRID_DIV_W'(1_953_125);
  localparam int GRID_ITER = RATE_MAX;
  localparam int GRID_SPLIT = GRID_DIV_W;
  localparam int GRID_NEXT_SPLIT = 19;

  localparam int TICK_W = NS_W + 1;
  localparam int SEED_W = 32;
  localparam int COUNT_W = 6;

  // Re-seed schedule, in cycles after the one that handles the step
  localparam int TICK_ITER_LAST = NS_W;
  localparam int GRID_ITER_LAST = GRID_ITER;
  localparam int GRID_LOW_AT = GRID_ITER_LAST + 1;
  localparam int GRID_HIGH_AT = GRID_ITER_LAST + 2;
  localparam int GRID_SHIFT_AT = GRID_ITER_LAST + 3;
  localparam int TICK_SUM_AT = TICK_ITER_LAST + 1;
  localparam int LOAD_AT = TICK_ITER_LAST + 2;

  localparam logic signed [SEED_W-1:0] SEC_NS = SEED_W'(NS_PER_SEC);

  // Configuration after clamping
  logic [NS_W-1:0] cfg_period;
  logic [RATE_LOG2_W-1:0] cfg_rate;

  always_comb begin
    if (csr.tick_cfg.tick_period == '0) begin
      cfg_period = '0;
    end else if (csr.tick_cfg.tick_period < NS_W'(PERIOD_MIN)) begin
      cfg_period = NS_W'(PERIOD_MIN);
    end else begin
      cfg_period = csr.tick_cfg.tick_period;
    end
    if (csr.tick_cfg.regen_rate_log2 > RATE_LOG2_W'(RATE_MAX)) begin
      cfg_rate = RATE_LOG2_W'(RATE_MAX);
    end else begin
      cfg_rate = csr.tick_cfg.regen_rate_log2;
    end
  end

  // Latched period and rate
  logic [NS_W-1:0] period;
  logic [RATE_LOG2_W-1:0] rate;
  logic [GRID_W-1:0] grid_step;
  logic [GRID_INDEX_W-1:0] grid_count;

  assign grid_step  = GRID_W'(GRID_DIVISOR) << (RATE_MAX - int'(rate));
  assign grid_count = GRID_INDEX_W'(1) << rate;

  // Next-event state
  logic [NS_W-1:0] tick_target;
  logic tick_armed;
  logic tick_arm_at_wrap;
  logic tick_squash;
  logic [TICK_W-1:0] tick_next;

  logic [GRID_W-1:0] grid_target;
  logic [GRID_INDEX_W-1:0] grid_index;
  logic grid_armed;
  logic grid_arm_at_wrap;
  logic grid_squash;
  logic [GRID_NEXT_SPLIT-1:0] grid_next_low;
  logic grid_next_carry;
  logic [GRID_W-GRID_NEXT_SPLIT-1:0] grid_next_high;
  logic [GRID_W-1:0] grid_next;

  logic hold_wrap;

  // Compare stage, one cycle after the bus
  logic s1_valid;
  logic s1_first;
  logic s1_step;
  logic s1_wrap;
  logic s1_sec_lsb;
  logic s1_tick_ge;
  logic s1_grid_ns_gt;
  logic s1_grid_ns_eq;
  logic s1_grid_frac_ge;
  logic [NS_W-1:0] s1_seed_ns;
  logic signed [SEED_W-1:0] s1_seed_ns_wrap;
  logic [GRID_FRAC_W-1:0] s1_seed_frac;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
      s1_first <= 1'b0;
      s1_step <= 1'b0;
      s1_wrap <= 1'b0;
      s1_sec_lsb <= 1'b0;
      s1_tick_ge <= 1'b0;
      s1_grid_ns_gt <= 1'b0;
      s1_grid_ns_eq <= 1'b0;
      s1_grid_frac_ge <= 1'b0;
      s1_seed_ns <= '0;
      s1_seed_ns_wrap <= '0;
      s1_seed_frac <= '0;
    end else begin
      s1_valid <= bus.valid;
      s1_first <= bus.valid && !s1_valid;
      s1_step <= bus.valid && bus.step_valid;
      s1_wrap <= bus.valid && s1_valid && (bus.now.sec[0] != s1_sec_lsb);
      s1_sec_lsb <= bus.now.sec[0];
      s1_tick_ge <= bus.now.ns >= tick_target;
      s1_grid_ns_gt <= bus.now.ns > grid_target[GRID_W-1:GRID_FRAC_W];
      s1_grid_ns_eq <= bus.now.ns == grid_target[GRID_W-1:GRID_FRAC_W];
      s1_grid_frac_ge <= bus.now.frac[FRAC_W-1-:GRID_FRAC_W] >= grid_target[GRID_FRAC_W-1:0];
      s1_seed_ns <= bus.now.ns + NS_W'(SKIP_LEAD_NS);
      s1_seed_ns_wrap <= SEED_W'(bus.now.ns) + SEED_W'(SKIP_LEAD_NS) - SEC_NS;
      s1_seed_frac <= bus.now.frac[FRAC_W-1-:GRID_FRAC_W];
    end
  end

  // Event decisions
  logic boundary;
  logic held_wrap;
  logic tick_hit;
  logic grid_hit;
  logic seed_start;
  logic seed_load;
  logic seeding;

  assign boundary = s1_valid && !s1_step && (s1_first || (s1_wrap && !hold_wrap));
  assign held_wrap = s1_valid && !s1_step && !s1_first && s1_wrap && hold_wrap;
  assign seed_start = s1_valid && s1_step;
  assign tick_hit = s1_valid && !s1_step && !s1_first && !s1_wrap && tick_armed && !tick_squash
      && s1_tick_ge;
  assign grid_hit = s1_valid && !s1_step && !s1_first && !s1_wrap && grid_armed && !grid_squash
      && (s1_grid_ns_gt || (s1_grid_ns_eq && s1_grid_frac_ge));

  // Re-seed datapath
  logic [COUNT_W-1:0] seed_count;
  logic [TICK_W-1:0] tick_base;
  logic [NS_W-1:0] tick_dividend;
  logic [NS_W-1:0] tick_rem;
  logic [TICK_W-1:0] tick_seed;
  logic [GRID_W-1:0] grid_a;
  logic [GRID_ITER-1:0] grid_bits;
  logic [GRID_DIV_W-1:0] grid_rem;
  logic [GRID_ITER-1:0] grid_quot;
  logic [GRID_SPLIT:0] grid_seed_low;
  logic [GRID_W-1:0] grid_seed_base;
  logic [GRID_W-1:0] grid_seed;
  logic grid_seed_ok;

  logic [NS_W-1:0] start_ns;
  logic [GRID_W-1:0] start_a;
  logic [TICK_W-1:0] tick_trial;
  logic [GRID_DIV_W:0] grid_trial;
  logic tick_seed_ok;

  assign start_ns = (s1_seed_ns_wrap >= 0) ? s1_seed_ns_wrap[NS_W-1:0] : s1_seed_ns;
  assign start_a = {start_ns, s1_seed_frac} >> (RATE_MAX - int'(cfg_rate));
  assign tick_trial = {tick_rem, tick_dividend[NS_W-1]};
  assign grid_trial = {grid_rem, grid_bits[GRID_ITER-1]};
  assign seed_load = seeding && seed_count == COUNT_W'(LOAD_AT);
  assign tick_seed_ok = period != '0 && tick_seed < TICK_W'(NS_PER_SEC);

  always_ff @(posedge clk) begin
    if (rst) begin
      seeding <= 1'b0;
      seed_count <= '0;
    end else if (seed_start) begin
      seeding <= 1'b1;
      seed_count <= COUNT_W'(1);
    end else if (seed_load) begin
      seeding <= 1'b0;
      seed_count <= '0;
    end else if (seeding) begin
      seed_count <= seed_count + COUNT_W'(1);
    end
  end

  // Divider registers are written at the start of every re-seed, so they need no reset
  always_ff @(posedge clk) begin
    if (seed_start) begin
      tick_base <= TICK_W'(start_ns) + TICK_W'(cfg_period);
      tick_dividend <= start_ns;
      tick_rem <= '0;
      grid_a <= start_a;
      grid_rem <= start_a[GRID_W-1-:GRID_DIV_W];
      grid_bits <= start_a[GRID_ITER-1:0];
      grid_quot <= '0;
    end else if (seeding) begin
      // Tick remainder, one quotient bit a cycle
      if (seed_count <= COUNT_W'(TICK_ITER_LAST)) begin
        tick_dividend <= tick_dividend << 1;
        if (tick_trial >= TICK_W'(period)) begin
          tick_rem <= NS_W'(tick_trial - TICK_W'(period));
        end else begin
          tick_rem <= NS_W'(tick_trial);
        end
      end
      if (seed_count == COUNT_W'(TICK_SUM_AT)) begin
        tick_seed <= tick_base - TICK_W'(tick_rem);
      end

      // Grid remainder by the odd factor, then the next grid time
      if (seed_count <= COUNT_W'(GRID_ITER_LAST)) begin
        grid_bits <= grid_bits << 1;
        grid_quot <= {grid_quot[GRID_ITER-2:0], grid_trial >= (GRID_DIV_W + 1)'(GRID_DIVISOR)};
        if (grid_trial >= (GRID_DIV_W + 1)'(GRID_DIVISOR)) begin
          grid_rem <= GRID_DIV_W'(grid_trial - (GRID_DIV_W + 1)'(GRID_DIVISOR));
        end else begin
          grid_rem <= GRID_DIV_W'(grid_trial);
        end
      end
      if (seed_count == COUNT_W'(GRID_LOW_AT)) begin
        grid_seed_low <= (GRID_SPLIT + 1)'(grid_a[GRID_SPLIT-1:0]) - (GRID_SPLIT + 1)'(grid_rem)
            + (GRID_SPLIT + 1)'(GRID_DIVISOR);
      end
      if (seed_count == COUNT_W'(GRID_HIGH_AT)) begin
        grid_seed_base <= {
          grid_a[GRID_W-1:GRID_SPLIT] + (GRID_W - GRID_SPLIT)'(grid_seed_low[GRID_SPLIT]),
          grid_seed_low[GRID_SPLIT-1:0]
        };
      end
      if (seed_count == COUNT_W'(GRID_SHIFT_AT)) begin
        grid_seed <= grid_seed_base << (RATE_MAX - int'(rate));
        grid_seed_ok <= (GRID_INDEX_W'(grid_quot) + GRID_INDEX_W'(1)) < grid_count;
      end
    end
  end

  // Next-event values
  assign grid_next = {grid_next_high + (GRID_W - GRID_NEXT_SPLIT)'(grid_next_carry), grid_next_low};

  always_ff @(posedge clk) begin
    if (rst) begin
      tick_next <= '0;
      grid_next_low <= '0;
      grid_next_carry <= 1'b0;
      grid_next_high <= '0;
    end else begin
      tick_next <= TICK_W'(tick_target) + TICK_W'(period);
      {grid_next_carry, grid_next_low} <= (GRID_NEXT_SPLIT + 1)'(grid_target[GRID_NEXT_SPLIT-1:0])
          + (GRID_NEXT_SPLIT + 1)'(grid_step[GRID_NEXT_SPLIT-1:0]);
      grid_next_high <= grid_target[GRID_W-1:GRID_NEXT_SPLIT] + grid_step[GRID_W-1:GRID_NEXT_SPLIT];
    end
  end

  logic hold_after;
  assign hold_after = hold_wrap && !held_wrap;

  always_ff @(posedge clk) begin
    if (rst) begin
      period <= '0;
      rate <= '0;
      hold_wrap <= 1'b0;
      tick_target <= '0;
      tick_armed <= 1'b0;
      tick_arm_at_wrap <= 1'b0;
      tick_squash <= 1'b0;
      grid_target <= '0;
      grid_index <= '0;
      grid_armed <= 1'b0;
      grid_arm_at_wrap <= 1'b0;
      grid_squash <= 1'b0;
    end else begin
      tick_squash <= 1'b0;
      grid_squash <= 1'b0;

      if (seed_start) begin
        // Step: disarm and re-seed
        period <= cfg_period;
        rate <= cfg_rate;
        hold_wrap <= s1_seed_ns_wrap >= 0;
        tick_armed <= 1'b0;
        tick_arm_at_wrap <= 1'b0;
        grid_armed <= 1'b0;
        grid_arm_at_wrap <= 1'b0;
      end else if (boundary) begin
        // Start of a second
        period <= cfg_period;
        rate <= cfg_rate;
        tick_target <= cfg_period;
        tick_armed <= cfg_period != '0 && cfg_period < NS_PER_SEC;
        tick_squash <= 1'b1;
        grid_target <= GRID_W'(GRID_DIVISOR) << (RATE_MAX - int'(cfg_rate));
        grid_index <= GRID_INDEX_W'(1);
        grid_armed <= cfg_rate != '0;
        grid_squash <= 1'b1;
      end else begin
        if (held_wrap) begin
          hold_wrap <= 1'b0;
          if (!seeding) begin
            tick_armed <= tick_arm_at_wrap;
            grid_armed <= grid_arm_at_wrap;
          end
        end

        if (seed_load) begin
          tick_target <= NS_W'(tick_seed);
          tick_squash <= 1'b1;
          tick_armed <= !hold_after && tick_seed_ok;
          tick_arm_at_wrap <= hold_after && tick_seed_ok;
          grid_target <= grid_seed;
          grid_index <= GRID_INDEX_W'(grid_quot) + GRID_INDEX_W'(1);
          grid_squash <= 1'b1;
          grid_armed <= !hold_after && grid_seed_ok;
          grid_arm_at_wrap <= hold_after && grid_seed_ok;
        end

        if (tick_hit) begin
          tick_target <= NS_W'(tick_next);
          tick_armed  <= tick_next < TICK_W'(NS_PER_SEC);
          tick_squash <= 1'b1;
        end

        if (grid_hit) begin
          grid_target <= grid_next;
          grid_index  <= grid_index + GRID_INDEX_W'(1);
          grid_armed  <= grid_index + GRID_INDEX_W'(1) < grid_count;
          grid_squash <= 1'b1;
        end
      end
    end
  end

  // Outputs
  logic [PPS_W-1:0] pps_left;
  logic pps;
  logic tick;
  logic grid;

  always_ff @(posedge clk) begin
    if (rst) begin
      pps_left <= '0;
      pps <= 1'b0;
      tick <= 1'b0;
      grid <= 1'b0;
    end else begin
      if (boundary) begin
        pps_left <= csr.tick_cfg.pps_width;
        pps <= csr.tick_cfg.pps_width != '0;
      end else if (pps_left > PPS_W'(1)) begin
        pps_left <= pps_left - PPS_W'(1);
        pps <= 1'b1;
      end else begin
        pps_left <= '0;
        pps <= 1'b0;
      end
      tick <= (boundary && cfg_period != '0) || tick_hit;
      grid <= boundary || grid_hit;
    end
  end

  // Update-interval tick
  logic [UPD_W:0] upd_left;
  logic [UPD_FRAC_W-1:0] upd_acc;
  logic [UPD_FRAC_W:0] upd_acc_sum;
  logic upd_tick;

  assign upd_acc_sum = (UPD_FRAC_W + 1)'(upd_acc) + (UPD_FRAC_W + 1)'(csr.tick_cfg.upd_interval_frac);

  always_ff @(posedge clk) begin
    if (rst) begin
      upd_left <= '0;
      upd_acc  <= '0;
      upd_tick <= 1'b0;
    end else if (csr.tick_cfg.upd_interval == '0) begin
      upd_left <= '0;
      upd_acc  <= '0;
      upd_tick <= 1'b0;
    end else if (upd_left <= (UPD_W + 1)'(1)) begin
      upd_left <= (UPD_W + 1)'(csr.tick_cfg.upd_interval) + (UPD_W + 1)'(upd_acc_sum[UPD_FRAC_W]);
      upd_acc  <= upd_acc_sum[UPD_FRAC_W-1:0];
      upd_tick <= 1'b1;
    end else begin
      upd_left <= upd_left - (UPD_W + 1)'(1);
      upd_tick <= 1'b0;
    end
  end

  // Gated by rst as well, because rst asserts ahead of the clock
  assign ticks.pps = pps && !rst;
  assign ticks.tick = tick && !rst;
  assign ticks.grid = grid && !rst;
  assign ticks.upd_tick = upd_tick && !rst;

endmodule
