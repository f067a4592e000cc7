// Layout harness of dnd_merge_queue with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_merge_queue_pnr
  import dnd_pkg::*;
#(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS,
    parameter int FIFO_DEPTH = 8,
    parameter int STAMP_W = CYCLE_W
) (
    input logic clk,
    input logic rst,
    input logic bus_valid,
    input time_t bus_now,
    input logic [CYCLE_W-1:0] bus_cycle,
    input logic [FREQ_W-1:0] bus_freq,
    input logic [EPOCH_W-1:0] bus_epoch,
    input logic bus_step_valid,
    input step_t bus_step,
    input logic rx_valid[NUM_PORTS],
    input rx_msg_t rx_msg[NUM_PORTS],
    output logic rx_ready[NUM_PORTS],
    output logic out_valid,
    output queue_msg_t out_data,
    input logic out_ready
);

  dnd_time_bus_if bus ();
  assign bus.valid = bus_valid;
  assign bus.now = bus_now;
  assign bus.cycle = bus_cycle;
  assign bus.freq = bus_freq;
  assign bus.epoch = bus_epoch;
  assign bus.step_valid = bus_step_valid;
  assign bus.step = bus_step;

  dnd_rx_if rx[NUM_PORTS] ();
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_rx_valid
    assign rx[index].valid = rx_valid[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_rx_msg
    assign rx[index].msg = rx_msg[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_rx_ready
    assign rx_ready[index] = rx[index].ready;
  end

  dnd_queue_if out ();
  assign out_valid = out.valid;
  assign out_data  = out.data;
  assign out.ready = out_ready;

  dnd_merge_queue #(
      .NUM_PORTS(NUM_PORTS),
      .FIFO_DEPTH(FIFO_DEPTH),
      .STAMP_W(STAMP_W)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .bus(bus.user),
      .rx (rx),
      .out(out.src)
  );

endmodule
