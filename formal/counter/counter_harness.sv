// Formal harness: the time never runs backward except by a commanded step
module counter_harness
  import dnd_pkg::*;
#(
    parameter logic [NS_W-1:0] NS_ROLLOVER = NS_W'(16),
    parameter int SEC_COUNT_W = 8
) (
    input logic               clk,
    input logic               rst,
    input logic               freq_valid,
    input logic  [FREQ_W-1:0] freq,
    input logic               step_valid,
    input step_t              step,
    input logic               req
);

  localparam int BUS_LATENCY = 6;

  dnd_counter_ctl_if ctl ();
  dnd_lock_if lock ();
  dnd_time_bus_if bus ();

  assign ctl.freq_valid = freq_valid;
  assign ctl.freq = freq;
  assign ctl.step_valid = step_valid;
  assign ctl.step = step;
  assign lock.req = req;

  dnd_time_counter #(
      .NS_ROLLOVER(NS_ROLLOVER),
      .SEC_COUNT_W(SEC_COUNT_W)
  ) u_time_counter (
      .clk (clk),
      .rst (rst),
      .ctl (ctl.counter),
      .lock(lock.counter),
      .bus (bus.counter)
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
      .NS_LIMIT(NS_ROLLOVER)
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

  // Accepted steps, delayed to the bus
  logic  accept_line[BUS_LATENCY];
  step_t amount_line[BUS_LATENCY];
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < BUS_LATENCY; i++) begin
        accept_line[i] <= 1'b0;
        amount_line[i] <= '0;
      end
    end else begin
      accept_line[0] <= step_valid && ctl.step_ready;
      amount_line[0] <= step;
      for (int i = 1; i < BUS_LATENCY; i++) begin
        accept_line[i] <= accept_line[i-1];
        amount_line[i] <= amount_line[i-1];
      end
    end
  end

  // Bus of the previous cycle
  logic  last_valid;
  time_t last_now;
  always_ff @(posedge clk) begin
    last_valid <= !rst && bus.valid;
    last_now   <= bus.now;
  end

  logic seconds_wrap;
  assign seconds_wrap = (last_now.sec == SEC_W'({SEC_COUNT_W{1'b1}})) && (bus.now.sec == '0);

  // Properties
  always_comb begin
    if (!rst && bus.valid && last_valid && !bus.step_valid) begin
      assert (bus.now >= last_now || seconds_wrap);
    end
    if (!rst) begin
      assert (bus.step_valid == accept_line[BUS_LATENCY-1]);
    end
    if (!rst && bus.step_valid) begin
      assert (bus.step == amount_line[BUS_LATENCY-1]);
    end
    if (!rst && bus.valid) begin
      assert (bus.now.ns < NS_ROLLOVER);
    end
  end

  always_comb begin
    cover (!rst && bus.valid && last_valid && bus.step_valid);
  end

endmodule
