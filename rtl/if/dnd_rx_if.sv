// One ingress port into its merge-queue FIFO; ready low means the FIFO is full
interface dnd_rx_if;
  import dnd_pkg::*;

  logic    valid;
  logic    ready;
  rx_msg_t msg;

  modport src(output valid, msg, input ready);
  modport dst(input valid, msg, output ready);
endinterface
