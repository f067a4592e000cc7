// Layout harness of dnd_egress_time with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_egress_time_pnr
  import dnd_egress_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic clk,
    input logic rst,
    input logic time_valid,
    input logic [ SEC_W-1:0] time_sec,
    input logic [NS_FIELD_W-1:0] time_ns,
    output logic sample_valid,
    output logic     [ NS_W-1:0] sample_ns,
    output logic sample_jump,
    output sec_cmp_t sample_sec_cmp [NUM_PORTS],
    input logic     [SEC_W-1:0] sample_change_sec [NUM_PORTS]
);

  dnd_egress_sample_if #(
      .NUM_PORTS(NUM_PORTS)
  ) sample ();
  assign sample_valid = sample.valid;
  assign sample_ns = sample.ns;
  assign sample_jump = sample.jump;
  assign sample_sec_cmp = sample.sec_cmp;
  assign sample.change_sec = sample_change_sec;

  dnd_egress_time #(
      .NUM_PORTS(NUM_PORTS)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .time_valid(time_valid),
      .time_sec(time_sec),
      .time_ns(time_ns),
      .sample(sample.time_unit)
  );

endmodule
