// Loop filter commands from the servo and the resulting frequency word
interface dnd_loop_if;
  import dnd_pkg::*;


  logic                      req_valid;
  loop_op_e                  req_op;
  logic                      req_track;
  logic signed [    U_W-1:0] req_u;
  logic signed [INTEG_W-1:0] req_load;

  logic                      resp_valid;
  logic        [ FREQ_W-1:0] resp_freq;
  logic signed [INTEG_W-1:0] resp_integ;
  logic                      resp_clamp_hi;
  logic                      resp_clamp_lo;

  modport servo(
      output req_valid, req_op, req_track, req_u, req_load,
      input resp_valid, resp_freq, resp_integ, resp_clamp_hi, resp_clamp_lo
  );
  modport filter(
      input req_valid, req_op, req_track, req_u, req_load,
      output resp_valid, resp_freq, resp_integ, resp_clamp_hi, resp_clamp_lo
  );
endinterface
