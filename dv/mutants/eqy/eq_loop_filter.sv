// Flat-port shell around the loop filter for equivalence runs
module eq_loop_filter
  import dnd_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst,
    input  logic                      req_valid,
    input  loop_op_e                  req_op,
    input  logic                      req_track,
    input  logic signed [    U_W-1:0] req_u,
    input  logic signed [INTEG_W-1:0] req_load,
    input  loop_cfg_t                 loop_cfg,
    output logic                      resp_valid,
    output logic        [ FREQ_W-1:0] resp_freq,
    output logic signed [INTEG_W-1:0] resp_integ,
    output logic                      resp_clamp_hi,
    output logic                      resp_clamp_lo
);

  dnd_loop_if loop ();
  dnd_csr_if csr ();

  assign loop.req_valid = req_valid;
  assign loop.req_op = req_op;
  assign loop.req_track = req_track;
  assign loop.req_u = req_u;
  assign loop.req_load = req_load;
  assign csr.loop_cfg = loop_cfg;

  dnd_loop_filter u_dut (
      .clk (clk),
      .rst (rst),
      .loop(loop.filter),
      .csr (csr.filter)
  );

  assign resp_valid = loop.resp_valid;
  assign resp_freq = loop.resp_freq;
  assign resp_integ = loop.resp_integ;
  assign resp_clamp_hi = loop.resp_clamp_hi;
  assign resp_clamp_lo = loop.resp_clamp_lo;

endmodule
