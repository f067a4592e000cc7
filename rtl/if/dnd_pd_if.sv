// Phase detector request and result
interface dnd_pd_if;
  import dnd_pkg::*;

  logic                     req_valid;
  logic        [       3:0] req_sec_low;
  logic        [  NS_W-1:0] req_ns;
  logic        [DIST_W-1:0] req_path_delay;
  stamp_t                   req_stamp;
  logic signed [ OFS_W-1:0] req_pbo;

  logic                     resp_valid;
  logic signed [ OFS_W-1:0] resp_e;
  logic signed [ OFS_W-1:0] resp_e_pbo;
  logic signed [   U_W-1:0] resp_u;

  modport servo(
      output req_valid, req_sec_low, req_ns, req_path_delay, req_stamp, req_pbo,
      input resp_valid, resp_e, resp_e_pbo, resp_u
  );
  modport detector(
      input req_valid, req_sec_low, req_ns, req_path_delay, req_stamp, req_pbo,
      output resp_valid, resp_e, resp_e_pbo, resp_u
  );
endinterface
