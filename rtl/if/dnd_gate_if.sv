// Outlier gate commands from the servo and the tracker results
interface dnd_gate_if;
  import dnd_pkg::*;


  logic                     req_valid;
  gate_op_e                 req_op;
  logic        [PORT_W-1:0] req_port;
  logic signed [ OFS_W-1:0] req_value;

  logic                     resp_valid;
  logic                     resp_accept;
  logic                     resp_live;
  logic                     resp_real_step;

  logic        [PORT_W-1:0] mean_port;
  logic signed [ OFS_W-1:0] mean;

  modport servo(
      output req_valid, req_op, req_port, req_value, mean_port,
      input resp_valid, resp_accept, resp_live, resp_real_step, mean
  );
  modport gate(
      input req_valid, req_op, req_port, req_value, mean_port,
      output resp_valid, resp_accept, resp_live, resp_real_step, mean
  );
endinterface
