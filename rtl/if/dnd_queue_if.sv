// Oldest-first message stream from the merge queue to the servo
interface dnd_queue_if;
  import dnd_pkg::*;

  logic       valid;
  logic       ready;
  queue_msg_t data;

  modport src(output valid, data, input ready);
  modport dst(input valid, data, output ready);
endinterface
