// Assertions on the egress time front end: latency, jump rule and seconds compares
module dnd_egress_time_chk
  import dnd_egress_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      time_valid,
    input logic     [     SEC_W-1:0] time_sec,
    input logic     [NS_FIELD_W-1:0] time_ns,
    input logic                      sample_valid,
    input logic     [      NS_W-1:0] sample_ns,
    input logic                      sample_jump,
    input sec_cmp_t                  sample_sec_cmp[NUM_PORTS],
    input logic     [     SEC_W-1:0] change_sec    [NUM_PORTS]
);

  localparam int SETTLE = 3;

  // Jump rule with the advance taken modulo 10^9 in full
  function automatic logic jump_rule(input logic valid, input logic prev_valid,
                                     input logic [NS_FIELD_W-1:0] ns,
                                     input logic [NS_FIELD_W-1:0] prev_ns);
    longint advance;
    if (!valid || !prev_valid || ns >= NS_FIELD_W'(NS_PER_SEC)) begin
      return 1'b1;
    end
    advance = (longint'(ns) - longint'(prev_ns)) % longint'(NS_PER_SEC);
    if (advance < 0) begin
      advance += longint'(NS_PER_SEC);
    end
    return advance > longint'(ADVANCE_MAX);
  endfunction

  function automatic sec_cmp_t seconds_rule(input logic [SEC_W-1:0] sec,
                                            input logic [SEC_W-1:0] change);
    longint   excess;
    sec_cmp_t result;
    excess = longint'(sec) - longint'(change);
    result.gt0 = excess > 0;
    result.eq0 = excess == 0;
    result.gt1 = excess > 1;
    result.eq1 = excess == 1;
    result.eqm1 = excess == -1;
    return result;
  endfunction

  // Pin history. A pin value taken while reset is asserted counts as not valid.
  logic                      valid_d       [      1:3];
  logic     [NS_FIELD_W-1:0] ns_d          [      1:3];
  logic     [     SEC_W-1:0] sec_d         [      1:2];
  logic     [     SEC_W-1:0] change_d      [NUM_PORTS] [1:2];
  logic                      jump_expected;
  sec_cmp_t                  cmp_expected  [NUM_PORTS];
  logic     [           1:0] settled;

  always_ff @(posedge clk) begin
    valid_d[1] <= !rst && time_valid;
    valid_d[2] <= !rst && valid_d[1];
    valid_d[3] <= !rst && valid_d[2];
    ns_d[1] <= time_ns;
    ns_d[2] <= ns_d[1];
    ns_d[3] <= ns_d[2];
    sec_d[1] <= time_sec;
    sec_d[2] <= sec_d[1];
    for (int port = 0; port < NUM_PORTS; port++) begin
      change_d[port][1]  <= change_sec[port];
      change_d[port][2]  <= change_d[port][1];
      cmp_expected[port] <= seconds_rule(sec_d[2], change_d[port][2]);
    end
    jump_expected <= rst || jump_rule(valid_d[2], valid_d[3], ns_d[2], ns_d[3]);
    if (rst) begin
      settled <= '0;
    end else if (settled != 2'(SETTLE)) begin
      settled <= settled + 2'd1;
    end
  end

  logic past_rst;
  always_ff @(posedge clk) begin
    past_rst <= rst;
  end

  // past_rst means nothing at the first edge, which has no cycle before it
  logic started = 1'b0;
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  a_reset :
  assert property (@(posedge clk) started && past_rst |-> sample_jump && !sample_valid)
  else $error("egress time: sample valid or no jump in reset");

  a_valid :
  assert property (@(posedge clk) disable iff (rst || past_rst) sample_valid == valid_d[2])
  else
    $error(
        "egress time: sample valid %0b, pins two cycles before %0b",
        $sampled(
            sample_valid
        ),
        $sampled(
            valid_d[2]
        )
    );

  a_ns :
  assert property (@(posedge clk) disable iff (rst || past_rst)
      sample_valid |-> sample_ns == ns_d[2][NS_W-1:0])
  else
    $error(
        "egress time: sample ns %0d, pins two cycles before %0d",
        $sampled(
            sample_ns
        ),
        $sampled(
            ns_d[2]
        )
    );

  a_jump :
  assert property (@(posedge clk) disable iff (rst || past_rst) sample_jump == jump_expected)
  else
    $error("egress time: jump %0b, expected %0b", $sampled(sample_jump), $sampled(jump_expected));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_seconds :
    assert property (@(posedge clk) disable iff (rst)
        settled == 2'(SETTLE) |-> sample_sec_cmp[port] == cmp_expected[port])
    else
      $error(
          "egress time: port %0d seconds compare %b, expected %b",
          port,
          $sampled(
              sample_sec_cmp[port]
          ),
          $sampled(
              cmp_expected[port]
          )
      );

    a_one_relation :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {sample_sec_cmp[port].eq0, sample_sec_cmp[port].eq1, sample_sec_cmp[port].eqm1}
    ) && (sample_sec_cmp[port].gt1 -> sample_sec_cmp[port].gt0) &&
        !(sample_sec_cmp[port].gt0 && (sample_sec_cmp[port].eq0 || sample_sec_cmp[port].eqm1)))
    else $error("egress time: port %0d seconds flags contradict", port);
  end

  // Cover points
  c_wrap_motion :
  cover property (@(posedge clk) disable iff (rst) sample_valid && !sample_jump && $past(
      sample_valid
  ) && sample_ns < $past(
      sample_ns
  ));

  c_advance_jump :
  cover property (@(posedge clk) disable iff (rst) $past(
      sample_valid
  ) && $past(
      sample_valid, 2
  ) && $past(
      sample_ns
  ) < NS_W'(NS_PER_SEC) && sample_jump);

  c_change_second :
  cover property (@(posedge clk) disable iff (rst) sample_sec_cmp[0].eq0);

endmodule
