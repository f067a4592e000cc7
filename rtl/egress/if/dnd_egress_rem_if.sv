// One client of the shared remainder unit. The request holds its operands until ack, which
// samples them, or until the client withdraws it. done carries the remainder for one cycle.
interface dnd_egress_rem_if;
  import dnd_egress_pkg::*;

  logic             req;
  logic [REM_W-1:0] dividend;
  logic [REM_W-1:0] divisor;
  logic             ack;
  logic             done;
  logic [REM_W-1:0] remainder;

  modport client(output req, dividend, divisor, input ack, done, remainder);
  modport unit(input req, dividend, divisor, output ack, done, remainder);
  modport monitor(input req, dividend, divisor, ack, done, remainder);
endinterface
