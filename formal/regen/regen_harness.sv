// Formal harness: every committed broadcast carries the bus time of its launch cycle

// We split the proof in two tasks to keep each induction short. The lock task proves the
// lemmas on the counter and the lock phases alone, and the prove task takes them as
// assumptions while it proves the build, the offers and the property.
`ifdef LOCK_TASK
`define LOCK_CHECK(expr) assert (expr)
`define BUILD_CHECK(expr)
`else
`define LOCK_CHECK(expr) assume (expr)
`define BUILD_CHECK(expr) assert (expr)
`endif

module regen_harness
  import dnd_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int SEC_COUNT_W = 8,
    parameter logic [LEAD_W-1:0] LEAD_MIN = LEAD_W'(10),
    parameter logic [LEAD_W-1:0] LEAD_MAX = LEAD_W'(12)
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       freq_valid,
    input logic       [   FREQ_W-1:0] freq,
    input logic                       step_valid,
    input step_t                      step,
    input logic                       grid,
    input regen_cfg_t                 regen_cfg,
    input logic       [   QUAL_W-1:0] own_quality,
    input logic       [NUM_PORTS-1:0] tx_commit,
    input logic       [NUM_PORTS-1:0] tx_refuse
);

  dnd_counter_ctl_if ctl ();
  dnd_lock_if lock ();
  dnd_time_bus_if bus ();
  dnd_tick_if ticks ();
  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();

  logic [NUM_PORTS-1:0]                tx_valid;
  logic [NUM_PORTS-1:0][   CHAN_W-1:0] tx_channel;
  logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] tx_payload;
  logic [NUM_PORTS-1:0][  CYCLE_W-1:0] tx_launch;

  assign ctl.freq_valid = freq_valid;
  assign ctl.freq = freq;
  assign ctl.step_valid = step_valid;
  assign ctl.step = step;
  assign ticks.pps = 1'b0;
  assign ticks.tick = 1'b0;
  assign ticks.grid = grid;
  assign ticks.upd_tick = 1'b0;
  assign csr.regen_cfg = regen_cfg;
  assign csr.own_quality = own_quality;

  dnd_time_counter #(
      .SEC_COUNT_W(SEC_COUNT_W)
  ) u_time_counter (
      .clk (clk),
      .rst (rst),
      .ctl (ctl.counter),
      .lock(lock.counter),
      .bus (bus.counter)
  );

  dnd_regenerator #(
      .NUM_PORTS(NUM_PORTS),
      .LEAD_MIN (LEAD_MIN),
      .LEAD_MAX (LEAD_MAX)
  ) u_regenerator (
      .clk       (clk),
      .rst       (rst),
      .bus       (bus.user),
      .ticks     (ticks.user),
      .lock      (lock.regen),
      .csr       (csr.regen),
      .tx_valid  (tx_valid),
      .tx_channel(tx_channel),
      .tx_payload(tx_payload),
      .tx_launch (tx_launch),
      .tx_commit (tx_commit),
      .tx_refuse (tx_refuse)
  );

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) assume (rst);
  end

  // Interface rules
  counter_ctl_rules #(
      .NS_LIMIT(NS_PER_SEC)
  ) u_rules (
      .clk       (clk),
      .rst       (rst),
      .freq_valid(freq_valid),
      .freq_ready(ctl.freq_ready),
      .freq      (freq),
      .step_valid(step_valid),
      .step_ready(ctl.step_ready),
      .step      (step)
  );

  // Lock phases, in the encoding of the regenerator
  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_WAIT,
    PHASE_HOLD,
    PHASE_RELEASE
  } lock_phase_e;

  // Time of the snapshot advanced by a whole-word amount, seconds modulo the narrowed count
  localparam int COUNT_W = $clog2(int'(LEAD_MAX) + 2);
  localparam int AMOUNT_W = FREQ_W + COUNT_W;
  localparam int SEC_LOW_W = 4;

  function automatic time_t add_time(input time_t base, input logic [AMOUNT_W-1:0] amount);
    logic [FRAC_W:0] frac_sum;
    logic [NS_W:0] ns_sum;
    time_t result;
    frac_sum = {1'b0, base.frac} + {1'b0, amount[FRAC_W-1:0]};
    ns_sum = (NS_W + 1)'(base.ns) + (NS_W + 1)'(amount[AMOUNT_W-1:FRAC_W]) +
        (NS_W + 1)'(frac_sum[FRAC_W]);
    result.frac = frac_sum[FRAC_W-1:0];
    result.sec = base.sec;
    result.ns = ns_sum[NS_W-1:0];
    if (ns_sum >= (NS_W + 1)'(NS_PER_SEC)) begin
      result.ns  = NS_W'(ns_sum - (NS_W + 1)'(NS_PER_SEC));
      result.sec = SEC_W'(SEC_COUNT_W'(base.sec + SEC_W'(1)));
    end
    return result;
  endfunction

  // Payload as the launch-cycle time gives it
  function automatic logic payload_of(input logic [PAYLOAD_W-1:0] payload, input time_t at);
    time_msg_t    time_msg;
    seconds_msg_t seconds_msg;
    time_msg = payload;
    seconds_msg = payload;
    if (time_msg.msg_type == MSG_TIME) begin
      return time_msg.ns == at.ns && time_msg.sec_low == at.sec[SEC_LOW_W-1:0];
    end
    if (seconds_msg.msg_type == MSG_SECONDS) begin
      return seconds_msg.sec[SEC_COUNT_W-1:0] == at.sec[SEC_COUNT_W-1:0];
    end
    return 1'b0;
  endfunction

  // Product of the lead and the snapshot word, as the build holds it
  localparam int PRODUCT_W = FREQ_W + LEAD_W + 1;

  logic [PRODUCT_W-1:0] product;
  assign product = {
    u_regenerator.prod_hi_q, u_regenerator.mid_q[15:0], u_regenerator.part0_q[15:0]
  };

  // Committed offers
  logic  [NUM_PORTS-1:0]                pending;
  logic  [NUM_PORTS-1:0][PAYLOAD_W-1:0] pending_payload;
  logic  [NUM_PORTS-1:0][  CYCLE_W-1:0] pending_launch;
  logic  [NUM_PORTS-1:0]                at_launch;
  logic  [NUM_PORTS-1:0]                at_launch_seconds;

  // Lock window as the ports show it
  logic                                 last_grant;
  logic  [ AMOUNT_W-1:0]                advanced_q;
  logic  [ AMOUNT_W-1:0]                advanced;
  logic  [  CYCLE_W-1:0]                since_snap;
  logic  [  CYCLE_W-1:0]                lead;
  time_t                                at_launch_time;

  always_ff @(posedge clk) begin
    last_grant <= !rst && lock.grant;
    advanced_q <= advanced + AMOUNT_W'(lock.snap_freq);
  end

  assign advanced = last_grant ? advanced_q : AMOUNT_W'(lock.snap_freq);
  assign since_snap = bus.cycle - lock.snap_cycle;
  assign lead = tx_launch[0] - lock.snap_cycle;
  assign at_launch_time = add_time(lock.snap_time, AMOUNT_W'(product));

  // Lemmas: under the lock the bus runs on from the snapshot with the snapshot word
  always_comb begin
    if (!rst && lock.grant) begin
      `LOCK_CHECK(bus.valid && !bus.step_valid);
      `LOCK_CHECK(bus.freq == lock.snap_freq);
      `LOCK_CHECK(since_snap >= CYCLE_W'(1) && since_snap <= CYCLE_W'(LEAD_MAX) + CYCLE_W'(1));
      `LOCK_CHECK(advanced == AMOUNT_W'(since_snap[COUNT_W-1:0]) * AMOUNT_W'(lock.snap_freq));
      `LOCK_CHECK(bus.now == add_time(lock.snap_time, advanced));
      `LOCK_CHECK(lock.snap_time.ns < NS_PER_SEC);
    end
    if (!rst && bus.valid) `LOCK_CHECK(bus.now.ns < NS_PER_SEC);
  end

  // Lemmas: the lock phases of the regenerator against the grant and the launch cycle
  lock_phase_e lock_phase;
  assign lock_phase = lock_phase_e'(u_regenerator.lock_state_q);

  always_comb begin
    if (!rst) begin
      `LOCK_CHECK(u_regenerator.req_q == (lock_phase == PHASE_WAIT || lock_phase == PHASE_HOLD));
      if (lock_phase == PHASE_IDLE) `LOCK_CHECK(!lock.grant);
      if (lock_phase != PHASE_IDLE) begin
        `LOCK_CHECK(u_regenerator.lead_q >= LEAD_MIN && u_regenerator.lead_q <= LEAD_MAX);
      end
      if (lock_phase == PHASE_WAIT && lock.grant)
        `LOCK_CHECK(!last_grant && since_snap == CYCLE_W'(1));
      if (lock_phase == PHASE_HOLD) begin
        `LOCK_CHECK(lock.grant && last_grant);
        `LOCK_CHECK(lead >= CYCLE_W'(LEAD_MIN) && lead <= CYCLE_W'(LEAD_MAX));
        `LOCK_CHECK(since_snap <= lead);
      end
      if (lock_phase == PHASE_RELEASE && lock.grant) `LOCK_CHECK(since_snap == lead + CYCLE_W'(1));
    end
  end

  // Lemmas: the build runs under the lock on the product of the lead and the snapshot word
  always_comb begin
    if (!rst) begin
      `BUILD_CHECK((u_regenerator.stage_q & (u_regenerator.stage_q - 1'b1)) == '0);
      if (u_regenerator.stage_q != '0) `BUILD_CHECK(lock_phase == PHASE_HOLD);
      if (lock_phase == PHASE_HOLD) `BUILD_CHECK(u_regenerator.lead_q == lead[LEAD_W-1:0]);
      if (u_regenerator.stage_q[5:2] != '0 || tx_valid != '0 || pending != '0) begin
        `BUILD_CHECK(product == PRODUCT_W'(lead[COUNT_W-1:0]) * PRODUCT_W'(lock.snap_freq));
      end
    end
  end

  // Committed offers wait for their launch cycle

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [CYCLE_W-1:0] offer_ahead;
    logic [CYCLE_W-1:0] pending_ahead;

    assign at_launch[p] = pending[p] && (bus.cycle == pending_launch[p]);
    assign at_launch_seconds[p] = at_launch[p] && (pending_payload[p][PAYLOAD_W-1-:2] == MSG_SECONDS);
    assign offer_ahead = tx_launch[p] - bus.cycle;
    assign pending_ahead = pending_launch[p] - bus.cycle;

    always_ff @(posedge clk) begin
      if (rst) begin
        pending[p] <= 1'b0;
      end else if (tx_valid[p] && tx_commit[p]) begin
        pending[p] <= 1'b1;
      end else if (at_launch[p]) begin
        pending[p] <= 1'b0;
      end
      if (tx_valid[p] && tx_commit[p]) begin
        pending_payload[p] <= tx_payload[p];
        pending_launch[p]  <= tx_launch[p];
      end
    end

    always_comb begin
      // The property
      if (!rst && at_launch[p]) begin
        `BUILD_CHECK(bus.valid && payload_of(pending_payload[p], bus.now));
      end

      // Lemmas: offers and commits stay within the lock and the lead
      if (!rst && tx_valid[p]) begin
        `BUILD_CHECK(lock.grant && last_grant && u_regenerator.stage_q == '0);
        `BUILD_CHECK(u_regenerator.last_offer_q == tx_launch[p] - CYCLE_W'(1));
        `BUILD_CHECK(offer_ahead >= CYCLE_W'(1) && offer_ahead <= CYCLE_W'(LEAD_MAX));
        `BUILD_CHECK(payload_of(tx_payload[p], at_launch_time));
      end
      if (!rst && pending[p]) begin
        `BUILD_CHECK(lock.grant && last_grant);
        `BUILD_CHECK(pending_launch[p] == tx_launch[0]);
        `BUILD_CHECK(pending_ahead <= CYCLE_W'(LEAD_MAX));
        `BUILD_CHECK(payload_of(pending_payload[p], at_launch_time));
      end
    end
  end

  always_comb begin
    cover (!rst && at_launch[0] && !at_launch_seconds[0]);
    cover (!rst && |at_launch_seconds);
  end

endmodule
