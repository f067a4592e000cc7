// One time watch of the port engine. It holds a target time of day and, for every
// sample, says whether the sample crosses it and how far ahead it lies. A crossing
// disarms the watch until a fresh sample lies outside the crossing range, so a target
// reloaded with the same nanoseconds (a one-second cycle) is next crossed a second later.
module dnd_egress_port_watch
  import dnd_egress_pkg::*;
#(
    localparam int AHEAD_W = WINDOW_W + 2
) (
    input logic clk,
    input logic rst,

    // Sample nanoseconds in stage 2, the sample's class in stage 3
    input logic [NS_W-1:0] ns,
    input logic            ordinary,

    input logic            active,
    input logic            load,
    input logic [NS_W-1:0] load_target,
    input logic [  NS_W:0] load_target_hi,
    input logic            load_skip,

    output logic [NS_W-1:0] target,

    // Stage 3
    output logic                      hit,
    output logic                      below,
    output logic                      above,
    output logic signed [AHEAD_W-1:0] ahead
);

  // Distances from 10^9 - 16 up are samples 1 to 16 ns past the target. The sample
  // after a crossing lies up to 14 ns past it and still needs its distance.
  localparam int PAST_W = 4;
  localparam logic [NS_W-PAST_W-1:0] PAST_TAG =
      (NS_W - PAST_W)'((NS_PER_SEC - NS_W'(1 << PAST_W)) >> PAST_W);
  localparam logic signed [AHEAD_W-1:0] AHEAD_FAR = AHEAD_W'(1) << WINDOW_W;

  logic [  NS_W:0] target_hi;
  logic [  NS_W:0] lead_low;
  logic [NS_W-1:0] lead_high;
  logic [NS_W-1:0] distance;
  logic            behind;
  logic            armed;
  logic            skip;
  logic            stale;
  logic            recent;

  // Stage 2: distance to the target modulo one second
  assign lead_low  = {1'b0, target} - {1'b0, ns};
  assign lead_high = NS_W'(target_hi - {1'b0, ns});

  always_ff @(posedge clk) begin
    distance <= lead_low[NS_W] ? lead_high : lead_low[NS_W-1:0];
    behind   <= lead_low[NS_W];
  end

  // Stage 3: classify
  logic at_target;
  logic just_past;
  logic in_range;
  logic beyond;
  logic crossed;
  logic skip_spent;

  assign at_target = distance == '0;
  assign just_past = distance[NS_W-1:PAST_W] == PAST_TAG;
  assign in_range = at_target || (just_past && distance[PAST_W-1:0] > PAST_W'(8));
  assign beyond = !just_past && (distance[NS_W-1:WINDOW_W] != '0);
  assign crossed = active && armed && ordinary && in_range;

  // The crossing that skip stands for can come before the watch is armed, while the
  // samples are still stale, so the first fresh sample at or just past the target spends
  // the skip too. Otherwise the skip would eat the crossing a second later.
  assign skip_spent = active && skip && ordinary && !stale && (at_target || just_past);

  assign hit = crossed && !skip;
  assign below = behind;
  assign above = !behind && !at_target;

  // A target just behind the sample is really a second ahead, except on the crossing
  // sample and the one after it, which the engine reads against the crossed target
  logic behind_ok;

  assign behind_ok = recent || (armed && in_range);

  always_comb begin
    if (skip || beyond || ((at_target || just_past) && !behind_ok)) begin
      ahead = AHEAD_FAR;
    end else if (just_past) begin
      ahead = {{(AHEAD_W - PAST_W) {1'b1}}, distance[PAST_W-1:0]};
    end else begin
      ahead = AHEAD_W'(distance[WINDOW_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      target    <= load_target;
      target_hi <= load_target_hi;
    end
  end

  // The sample after a load was measured against the old target, so it never arms
  always_ff @(posedge clk) begin
    if (rst) begin
      armed  <= 1'b0;
      skip   <= 1'b0;
      stale  <= 1'b0;
      recent <= 1'b0;
    end else begin
      stale  <= load;
      recent <= load || hit;
      if (load) begin
        armed <= 1'b0;
        skip  <= load_skip;
      end else if (crossed || skip_spent) begin
        armed <= 1'b0;
        skip  <= 1'b0;
      end else if (active && ordinary && !stale && !in_range) begin
        armed <= 1'b1;
      end
    end
  end

endmodule
