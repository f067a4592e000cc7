// Layout harness of dnd_reset_sync with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_reset_sync_pnr
  import dnd_pkg::*;
#(
    parameter int STAGES = 3
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst
);

  dnd_reset_sync #(
      .STAGES(STAGES)
  ) u_unit (
      .clk(clk),
      .rst_n_in(rst_n_in),
      .rst(rst)
  );

endmodule
