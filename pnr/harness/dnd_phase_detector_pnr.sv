// Layout harness of dnd_phase_detector with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_phase_detector_pnr
  import dnd_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic pd_req_valid,
    input logic [3:0] pd_req_sec_low,
    input logic [NS_W-1:0] pd_req_ns,
    input logic [DIST_W-1:0] pd_req_path_delay,
    input stamp_t pd_req_stamp,
    input logic signed [OFS_W-1:0] pd_req_pbo,
    output logic pd_resp_valid,
    output logic signed [OFS_W-1:0] pd_resp_e,
    output logic signed [OFS_W-1:0] pd_resp_e_pbo,
    output logic signed [U_W-1:0] pd_resp_u
);

  dnd_pd_if pd ();
  assign pd.req_valid = pd_req_valid;
  assign pd.req_sec_low = pd_req_sec_low;
  assign pd.req_ns = pd_req_ns;
  assign pd.req_path_delay = pd_req_path_delay;
  assign pd.req_stamp = pd_req_stamp;
  assign pd.req_pbo = pd_req_pbo;
  assign pd_resp_valid = pd.resp_valid;
  assign pd_resp_e = pd.resp_e;
  assign pd_resp_e_pbo = pd.resp_e_pbo;
  assign pd_resp_u = pd.resp_u;

  dnd_phase_detector u_unit (
      .clk(clk),
      .rst(rst),
      .pd (pd.detector)
  );

endmodule
