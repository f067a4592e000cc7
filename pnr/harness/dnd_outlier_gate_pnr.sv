// Layout harness of dnd_outlier_gate with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_outlier_gate_pnr
  import dnd_pkg::*;
#(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    input logic gate_req_valid,
    input gate_op_e gate_req_op,
    input logic [PORT_W-1:0] gate_req_port,
    input logic signed [OFS_W-1:0] gate_req_value,
    input logic [PORT_W-1:0] gate_mean_port,
    output logic gate_resp_valid,
    output logic gate_resp_accept,
    output logic gate_resp_live,
    output logic gate_resp_real_step,
    output logic signed [OFS_W-1:0] gate_mean,
    input gate_cfg_t csr_gate_cfg
);

  dnd_gate_if gate ();
  assign gate.req_valid = gate_req_valid;
  assign gate.req_op = gate_req_op;
  assign gate.req_port = gate_req_port;
  assign gate.req_value = gate_req_value;
  assign gate.mean_port = gate_mean_port;
  assign gate_resp_valid = gate.resp_valid;
  assign gate_resp_accept = gate.resp_accept;
  assign gate_resp_live = gate.resp_live;
  assign gate_resp_real_step = gate.resp_real_step;
  assign gate_mean = gate.mean;

  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  assign csr.gate_cfg = csr_gate_cfg;

  dnd_outlier_gate #(
      .NUM_PORTS(NUM_PORTS)
  ) u_unit (
      .clk (clk),
      .rst (rst),
      .gate(gate.gate),
      .csr (csr.gate)
  );

endmodule
