// Flat-port shell around the outlier gate for equivalence runs
module eq_outlier_gate
  import dnd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     req_valid,
    input  gate_op_e                 req_op,
    input  logic        [PORT_W-1:0] req_port,
    input  logic signed [ OFS_W-1:0] req_value,
    input  logic        [PORT_W-1:0] mean_port,
    input  gate_cfg_t                gate_cfg,
    output logic                     resp_valid,
    output logic                     resp_accept,
    output logic                     resp_live,
    output logic                     resp_real_step,
    output logic signed [ OFS_W-1:0] mean
);

  dnd_gate_if gate ();
  dnd_csr_if csr ();

  assign gate.req_valid = req_valid;
  assign gate.req_op = req_op;
  assign gate.req_port = req_port;
  assign gate.req_value = req_value;
  assign gate.mean_port = mean_port;
  assign csr.gate_cfg = gate_cfg;

  dnd_outlier_gate u_dut (
      .clk (clk),
      .rst (rst),
      .gate(gate.gate),
      .csr (csr.gate)
  );

  assign resp_valid = gate.resp_valid;
  assign resp_accept = gate.resp_accept;
  assign resp_live = gate.resp_live;
  assign resp_real_step = gate.resp_real_step;
  assign mean = gate.mean;

endmodule
