// Outputs that reset must hold low, from the moment rst_n falls
module dnd_top_reset_chk #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] tx_valid,
    input logic                 time_valid,
    input logic                 pps,
    input logic                 tick,
    input logic                 irq,
    input logic                 s_axi_awready,
    input logic                 s_axi_wready,
    input logic                 s_axi_arready,
    input logic                 s_axi_bvalid,
    input logic                 s_axi_rvalid
);

  logic quiet;

  assign quiet = (tx_valid == '0) && !time_valid && !pps && !tick && !irq && !s_axi_awready &&
      !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid;

  // The synchronizer sees no falling edge of rst_n at time zero, so the first edge is left out
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // rst_n may fall between rising edges, and no register can change before the next one,
  // so we sample on both edges
  a_reset_quiet_rise :
  assert property (@(posedge clk) started && !rst_n |-> quiet);

  a_reset_quiet_fall :
  assert property (@(negedge clk) started && !rst_n |-> quiet);

endmodule
