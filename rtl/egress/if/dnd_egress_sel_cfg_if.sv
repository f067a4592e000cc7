// Per-port selector configuration from the registers, grant events back
interface dnd_egress_sel_cfg_if #(
    parameter int NUM_VCS = dnd_egress_pkg::MAX_VCS
);
  import dnd_egress_pkg::*;

  logic [BYTE_TIME_W-1:0] byte_time  [NUM_RATES];
  logic [ OVERHEAD_W-1:0] overhead;
  logic [ PRIORITY_W-1:0] vc_priority[  NUM_VCS];

  logic [    NUM_VCS-1:0] granted;
  logic                   drop;
  logic                   overrun;

  modport regs(output byte_time, overhead, vc_priority, input granted, drop, overrun);
  modport selector(input byte_time, overhead, vc_priority, output granted, drop, overrun);
  modport monitor(input byte_time, overhead, vc_priority, granted, drop, overrun);
endinterface
