// Per-port configuration and commands from the registers, status and events back
interface dnd_egress_port_cfg_if;
  import dnd_egress_pkg::*;

  // Registers to port engine and commit unit
  logic                       enable;
  // SAFE_MASK keeps eight bits, and a build with fewer VCs reads only its own
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  MASK_W-1:0] safe_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_param_t                bank        [NUM_BANKS];
  logic        [    NS_W-1:0] change_ns;
  logic                       commit_req;
  logic                       cancel_req;

  // Port engine to registers
  logic                       run_bank;
  port_mode_e                 mode;
  logic        [ ENTRY_W-1:0] entry;
  logic                       pending;
  logic                       swap;
  logic                       jump;

  // Commit unit to registers
  logic                       checking;
  logic                       refused;
  logic                       short_valid;
  logic        [LENGTH_W-1:0] short_count;

  modport regs(
      output enable, safe_mask, bank, change_ns, commit_req, cancel_req,
      input run_bank, mode, entry, pending, swap, jump, checking, refused, short_valid, short_count
  );
  modport port(
      input enable, safe_mask, bank, change_ns, cancel_req,
      output run_bank, mode, entry, pending, swap, jump
  );
  modport commit(
      input enable, bank, commit_req, cancel_req, run_bank, swap,
      output checking, refused, short_valid, short_count
  );
  modport monitor(
      input enable, safe_mask, bank, change_ns, commit_req, cancel_req,
      input run_bank, mode, entry, pending, swap, jump, checking, refused, short_valid, short_count
  );
endinterface
