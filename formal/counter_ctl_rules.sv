// Rules of the free frequency word and step on dnd_counter_ctl_if
module counter_ctl_rules
  import dnd_pkg::*;
#(
    parameter logic [NS_W-1:0] NS_LIMIT = NS_W'(NS_PER_SEC)
) (
    input logic               clk,
    input logic               rst,
    input logic               freq_valid,
    input logic               freq_ready,
    input logic  [FREQ_W-1:0] freq,
    input logic               step_valid,
    input logic               step_ready,
    input step_t              step
);

  localparam logic [FREQ_W-1:0] FREQ_LO = FREQ_NOM - FREQ_W'(CLAMP_MAX);
  localparam logic [FREQ_W-1:0] FREQ_HI = FREQ_NOM + FREQ_W'(CLAMP_MAX);

  logic               freq_waiting;
  logic               step_waiting;
  logic  [FREQ_W-1:0] freq_held;
  step_t              step_held;

  always_ff @(posedge clk) begin
    freq_waiting <= !rst && freq_valid && !freq_ready;
    step_waiting <= !rst && step_valid && !step_ready;
    freq_held <= freq;
    step_held <= step;
  end

  // Word within the clamp, step below the rollover, both held while waiting
  always_comb begin
    assume (freq >= FREQ_LO && freq <= FREQ_HI);
    assume (step.ns < NS_LIMIT);
    if (freq_waiting) assume (freq_valid && freq == freq_held);
    if (step_waiting) assume (step_valid && step == step_held);
  end

endmodule
