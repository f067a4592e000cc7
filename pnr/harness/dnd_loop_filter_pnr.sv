// Layout harness of dnd_loop_filter with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_loop_filter_pnr
  import dnd_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic loop_req_valid,
    input loop_op_e loop_req_op,
    input logic loop_req_track,
    input logic signed [U_W-1:0] loop_req_u,
    input logic signed [INTEG_W-1:0] loop_req_load,
    output logic loop_resp_valid,
    output logic [FREQ_W-1:0] loop_resp_freq,
    output logic signed [INTEG_W-1:0] loop_resp_integ,
    output logic loop_resp_clamp_hi,
    output logic loop_resp_clamp_lo,
    input loop_cfg_t csr_loop_cfg
);

  dnd_loop_if loop ();
  assign loop.req_valid = loop_req_valid;
  assign loop.req_op = loop_req_op;
  assign loop.req_track = loop_req_track;
  assign loop.req_u = loop_req_u;
  assign loop.req_load = loop_req_load;
  assign loop_resp_valid = loop.resp_valid;
  assign loop_resp_freq = loop.resp_freq;
  assign loop_resp_integ = loop.resp_integ;
  assign loop_resp_clamp_hi = loop.resp_clamp_hi;
  assign loop_resp_clamp_lo = loop.resp_clamp_lo;

  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  assign csr.loop_cfg = csr_loop_cfg;

  dnd_loop_filter u_unit (
      .clk (clk),
      .rst (rst),
      .loop(loop.filter),
      .csr (csr.filter)
  );

endmodule
