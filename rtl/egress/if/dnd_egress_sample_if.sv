// Time unit to port engines. The flags of a sample follow its nanoseconds by one cycle.
interface dnd_egress_sample_if #(
    parameter int NUM_PORTS = dnd_egress_pkg::MAX_PORTS
);
  import dnd_egress_pkg::*;

  // Sample nanoseconds, stage 2
  logic                 valid;
  logic     [ NS_W-1:0] ns;

  // Flags of the same sample, stage 3
  logic                 jump;
  sec_cmp_t             sec_cmp   [NUM_PORTS];

  // Change time seconds of every port, from the registers
  logic     [SEC_W-1:0] change_sec[NUM_PORTS];

  modport time_unit(output valid, ns, jump, sec_cmp, input change_sec);
  modport port(input valid, ns, jump, sec_cmp);
  modport regs(output change_sec);
  modport monitor(input valid, ns, jump, sec_cmp, change_sec);
endinterface
