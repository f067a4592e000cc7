// Commit unit to port engine: the start of a pending change and what the commit pass
// found in each bank
interface dnd_egress_commit_if #(
    parameter int NUM_VCS = dnd_egress_pkg::MAX_VCS
);
  import dnd_egress_pkg::*;

  logic                    pending_start;
  bank_facts_t             facts         [NUM_BANKS];
  logic        [RUN_W-1:0] longest       [NUM_BANKS] [NUM_VCS];

  modport commit(output pending_start, facts, longest);
  modport port(input pending_start, facts, longest);
  modport monitor(input pending_start, facts, longest);
endinterface
