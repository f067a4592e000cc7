// Phase detector protocol and result ranges
module dnd_phase_detector_chk (
    input logic clk,
    input logic rst,
    input logic req_valid,
    input logic resp_valid,
    input logic signed [dnd_pkg::OFS_W-1:0] resp_e,
    input logic signed [dnd_pkg::OFS_W-1:0] resp_e_pbo,
    input logic signed [dnd_pkg::U_W-1:0] resp_u
);
  import dnd_pkg::*;

  localparam int LATENCY = 8;
  localparam logic signed [OFS_W-1:0] OFS_HALF = 50'sd8_000_000_000 <<< OFS_FRAC_W;

  a_latency :
  assert property (@(posedge clk) disable iff (rst) req_valid |-> ##LATENCY resp_valid);

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (rst) req_valid |=> !req_valid [* LATENCY]);

  a_e_range :
  assert property (@(posedge clk) disable iff (rst)
      resp_valid |-> resp_e >= -OFS_HALF && resp_e < OFS_HALF && resp_e_pbo >= -OFS_HALF &&
      resp_e_pbo < OFS_HALF);

  // u is e_pbo when it fits in U_W signed bits, else the limit on its side
  logic u_fits;
  logic signed [U_W-1:0] u_limit;
  assign u_fits  = resp_e_pbo == OFS_W'(signed'(resp_e_pbo[U_W-1:0]));
  assign u_limit = resp_e_pbo < 0 ? {1'b1, {(U_W - 1) {1'b0}}} : {1'b0, {(U_W - 1) {1'b1}}};

  a_u_saturation :
  assert property (@(posedge clk) disable iff (rst)
      resp_valid |-> (u_fits ? OFS_W'(resp_u) == resp_e_pbo : resp_u == u_limit));

  // Cover points
  c_u_saturated :
  cover property (@(posedge clk) disable iff (rst) resp_valid && !u_fits);

endmodule
