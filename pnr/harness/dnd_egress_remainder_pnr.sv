// Layout harness of dnd_egress_remainder with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_egress_remainder_pnr
  import dnd_egress_pkg::*;
#(
    parameter int NUM_CLIENTS = 3 * MAX_PORTS
) (
    input logic clk,
    input logic rst,
    input logic clients_req [NUM_CLIENTS],
    input logic [REM_W-1:0] clients_dividend [NUM_CLIENTS],
    input logic [REM_W-1:0] clients_divisor [NUM_CLIENTS],
    output logic clients_ack [NUM_CLIENTS],
    output logic clients_done [NUM_CLIENTS],
    output logic [REM_W-1:0] clients_remainder [NUM_CLIENTS]
);

  dnd_egress_rem_if clients [NUM_CLIENTS]();
  for (genvar index = 0; index < NUM_CLIENTS; index++) begin : g_clients_req
    assign clients[index].req = clients_req[index];
  end
  for (genvar index = 0; index < NUM_CLIENTS; index++) begin : g_clients_dividend
    assign clients[index].dividend = clients_dividend[index];
  end
  for (genvar index = 0; index < NUM_CLIENTS; index++) begin : g_clients_divisor
    assign clients[index].divisor = clients_divisor[index];
  end
  for (genvar index = 0; index < NUM_CLIENTS; index++) begin : g_clients_ack
    assign clients_ack[index] = clients[index].ack;
  end
  for (genvar index = 0; index < NUM_CLIENTS; index++) begin : g_clients_done
    assign clients_done[index] = clients[index].done;
  end
  for (genvar index = 0; index < NUM_CLIENTS; index++) begin : g_clients_remainder
    assign clients_remainder[index] = clients[index].remainder;
  end

  dnd_egress_remainder #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .clients(clients)
  );

endmodule
