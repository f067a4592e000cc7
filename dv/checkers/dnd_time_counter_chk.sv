// Assertions on the time counter's handshakes, launch lock and time bus
module dnd_time_counter_chk
  import dnd_pkg::*;
#(
    parameter logic [NS_W-1:0] NS_ROLLOVER = NS_PER_SEC
) (
    input logic                clk,
    input logic                rst,
    input logic                freq_valid,
    input logic                freq_ready,
    input logic  [ FREQ_W-1:0] freq,
    input logic                step_valid,
    input logic                step_ready,
    input step_t               step,
    input logic                req,
    input logic                grant,
    input time_t               snap_time,
    input logic  [ FREQ_W-1:0] snap_freq,
    input logic  [CYCLE_W-1:0] snap_cycle,
    input logic                bus_valid,
    input time_t               bus_now,
    input logic  [CYCLE_W-1:0] bus_cycle,
    input logic  [ FREQ_W-1:0] bus_freq,
    input logic  [EPOCH_W-1:0] bus_epoch,
    input logic                bus_step_valid,
    input step_t               bus_step
);

  localparam int BUS_LATENCY = 6;
  localparam int QUIET_W = 4;

  // Time of the next cycle from this one and its frequency word
  function automatic time_t advance(input time_t now, input logic [FREQ_W-1:0] word);
    logic [FRAC_W:0] frac_sum;
    logic [NS_W+1:0] ns_sum;
    time_t next;
    frac_sum = {1'b0, now.frac} + {1'b0, word[FRAC_W-1:0]};
    ns_sum = (NS_W + 2)'(now.ns) + (NS_W + 2)'(word[FREQ_W-1:FRAC_W]) + (NS_W + 2)'(frac_sum[FRAC_W]);
    next.frac = frac_sum[FRAC_W-1:0];
    next.sec = now.sec;
    if (ns_sum >= (NS_W + 2)'(NS_ROLLOVER)) begin
      next.ns  = NS_W'(ns_sum - (NS_W + 2)'(NS_ROLLOVER));
      next.sec = now.sec + SEC_W'(1);
    end else begin
      next.ns = NS_W'(ns_sum);
    end
    return next;
  endfunction

  // disable iff sees rst after the clock edge, so the release cycle is masked as well
  logic past_rst;
  always_ff @(posedge clk) begin
    past_rst <= rst;
  end

  // Cycles since the last accepted word or step, saturating
  logic [QUIET_W-1:0] quiet;
  always_ff @(posedge clk) begin
    if (rst) begin
      quiet <= QUIET_W'(BUS_LATENCY + 1);
    end else if ((freq_valid && freq_ready) || (step_valid && step_ready)) begin
      quiet <= QUIET_W'(1);
    end else if (quiet <= QUIET_W'(BUS_LATENCY)) begin
      quiet <= quiet + QUIET_W'(1);
    end
  end

  // Handshakes
  a_freq_hold :
  assert property (@(posedge clk) disable iff (rst || past_rst)
    freq_valid && !freq_ready |=> freq_valid && $stable(
      freq
  ));
  a_step_hold :
  assert property (@(posedge clk) disable iff (rst || past_rst)
    step_valid && !step_ready |=> step_valid && $stable(
      step
  ));
  a_ready_in_reset :
  assert property (@(posedge clk) rst |-> !freq_ready && !step_ready && !grant && !bus_valid);

  // Launch lock
  a_no_accept_in_lock :
  assert property (@(posedge clk) disable iff (rst || past_rst) req || grant |-> !freq_ready && !step_ready);
  a_grant_needs_req :
  assert property (@(posedge clk) disable iff (rst || past_rst) grant |-> $past(req));
  a_grant_falls :
  assert property (@(posedge clk) disable iff (rst || past_rst) !req |=> !grant);
  a_grant_quiet :
  assert property (@(posedge clk) disable iff (rst || past_rst) grant && !$past(
      grant
  ) |-> quiet > QUIET_W'(BUS_LATENCY));
  a_snap_of_bus :
  assert property (@(posedge clk) disable iff (rst || past_rst) grant && !$past(
      grant
  ) |-> snap_time == $past(
      bus_now
  ) && snap_freq == $past(
      bus_freq
  ) && snap_cycle == $past(
      bus_cycle
  ) && $past(
      bus_valid
  ));
  a_snap_stable :
  assert property (@(posedge clk) disable iff (rst || past_rst) grant && $past(
      grant
  ) |-> $stable(
      snap_time
  ) && $stable(
      snap_freq
  ) && $stable(
      snap_cycle
  ));

  // Time bus
  a_valid_stays :
  assert property (@(posedge clk) disable iff (rst || past_rst) $past(bus_valid) |-> bus_valid);
  a_cycle_counts :
  assert property (@(posedge clk) disable iff (rst || past_rst) bus_valid && $past(
      bus_valid
  ) |-> bus_cycle == $past(
      bus_cycle
  ) + CYCLE_W'(1));
  a_ns_range :
  assert property (@(posedge clk) disable iff (rst || past_rst) bus_valid |-> bus_now.ns < NS_ROLLOVER);
  // The seconds wrap from 2^48 - 1 to 0 is the one way back without a step
  a_monotonic :
  assert property (@(posedge clk) disable iff (rst || past_rst) bus_valid && $past(
      bus_valid
  ) && !bus_step_valid |-> bus_now >= $past(
      bus_now
  ) || ($past(
      bus_now.sec
  ) == '1 && bus_now.sec == '0));
  a_advance :
  assert property (@(posedge clk) disable iff (rst || past_rst) bus_valid && $past(
      bus_valid
  ) && !bus_step_valid |-> bus_now == advance(
      $past(bus_now), $past(bus_freq)
  ));
  a_epoch_with_step :
  assert property (@(posedge clk) disable iff (rst || past_rst) bus_valid && $past(
      bus_valid
  ) |-> bus_epoch == $past(
      bus_epoch
  ) + EPOCH_W'(bus_step_valid));
  a_step_in_valid :
  assert property (@(posedge clk) disable iff (rst || past_rst) bus_step_valid |-> bus_valid);

  // Every step on the bus was accepted on the handshake a bus latency earlier
  a_step_commanded :
  assert property (@(posedge clk) disable iff (rst || past_rst) bus_step_valid |-> $past(
      step_valid && step_ready, BUS_LATENCY
  ) && bus_step == $past(
      step, BUS_LATENCY
  ));

  // Cover points
  c_word_at_rollover :
  cover property (@(posedge clk) disable iff (rst || past_rst) bus_valid && $past(
      bus_valid
  ) && bus_freq != $past(
      bus_freq
  ) && advance(
      bus_now, bus_freq
  ).sec != bus_now.sec);

  c_step_taken :
  cover property (@(posedge clk) disable iff (rst || past_rst) step_valid && step_ready);

  c_lock_granted :
  cover property (@(posedge clk) disable iff (rst || past_rst) grant && !$past(grant));

endmodule
