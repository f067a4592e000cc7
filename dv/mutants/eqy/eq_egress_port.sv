// Flat-port shell around the egress port engine for equivalence runs, at the narrow sizes
module eq_egress_port
  import dnd_egress_pkg::*;
#(
    parameter  int PORT_INDEX   = 0,
    parameter  int NUM_PORTS    = 2,
    parameter  int NUM_VCS      = 2,
    parameter  int LIST_DEPTH   = 4,
    localparam int LIST_ADDR_W  = 1 + $clog2(LIST_DEPTH / 2),
    localparam int TABLE_ADDR_W = 1 + $clog2(LIST_DEPTH),
    localparam int TABLE_W      = NUM_VCS * RUN_W
) (
    input logic clk,
    input logic rst,

    // Sample
    input logic                     sample_valid,
    input logic     [     NS_W-1:0] sample_ns,
    input logic                     sample_jump,
    input sec_cmp_t [NUM_PORTS-1:0] sample_sec_cmp,

    // Configuration
    input logic                        cfg_enable,
    input logic        [   MASK_W-1:0] cfg_safe_mask,
    input bank_param_t [NUM_BANKS-1:0] cfg_bank,
    input logic        [     NS_W-1:0] cfg_change_ns,
    input logic                        cfg_cancel_req,

    // Commit
    input logic                                                commit_pending_start,
    input bank_facts_t [NUM_BANKS-1:0]                         commit_facts,
    input logic        [NUM_BANKS-1:0][NUM_VCS-1:0][RUN_W-1:0] commit_longest,

    // Remainder unit
    input logic             rem_run_ack,
    input logic             rem_run_done,
    input logic [REM_W-1:0] rem_run_remainder,
    input logic             rem_pend_ack,
    input logic             rem_pend_done,
    input logic [REM_W-1:0] rem_pend_remainder,

    // Memories
    input logic                   list_gnt,
    input logic                   list_rvalid,
    input logic [LIST_WORD_W-1:0] list_rdata,
    input logic                   table_gnt,
    input logic                   table_rvalid,
    input logic [    TABLE_W-1:0] table_rdata,

    // State
    output logic                     cfg_run_bank,
    output port_mode_e               cfg_mode,
    output logic       [ENTRY_W-1:0] cfg_entry,
    output logic                     cfg_pending,
    output logic                     cfg_swap,
    output logic                     cfg_jump,

    // Remainder requests
    output logic             rem_run_req,
    output logic [REM_W-1:0] rem_run_dividend,
    output logic [REM_W-1:0] rem_run_divisor,
    output logic             rem_pend_req,
    output logic [REM_W-1:0] rem_pend_dividend,
    output logic [REM_W-1:0] rem_pend_divisor,

    // Memory requests
    output logic                    list_req,
    output logic                    list_we,
    output logic [ LIST_ADDR_W-1:0] list_addr,
    output logic [ LIST_WORD_W-1:0] list_wdata,
    output logic                    table_req,
    output logic                    table_we,
    output logic [TABLE_ADDR_W-1:0] table_addr,
    output logic [     TABLE_W-1:0] table_wdata,

    // Gate
    output logic [    NUM_VCS-1:0]               gate_gate,
    output logic                                 gate_grant_en,
    output logic                                 gate_fit_en,
    output logic                                 gate_drop_en,
    output logic [    NUM_VCS-1:0][WINDOW_W-1:0] gate_window,
    output logic [    NUM_VCS-1:0][   RUN_W-1:0] gate_longest,
    output logic [RUN_SHIFT_W-1:0]               gate_run_shift
);

  dnd_egress_sample_if #(.NUM_PORTS(NUM_PORTS)) sample_bus ();
  dnd_egress_port_cfg_if cfg_bus ();
  dnd_egress_commit_if #(.NUM_VCS(NUM_VCS)) commit_bus ();
  dnd_egress_rem_if rem_run_bus ();
  dnd_egress_rem_if rem_pend_bus ();
  dnd_egress_mem_if #(
      .ADDR_W(LIST_ADDR_W),
      .DATA_W(LIST_WORD_W)
  ) list_bus ();
  dnd_egress_mem_if #(
      .ADDR_W(TABLE_ADDR_W),
      .DATA_W(TABLE_W)
  ) table_bus ();
  dnd_egress_gate_if #(.NUM_VCS(NUM_VCS)) gate_bus ();

  // Inputs
  assign sample_bus.valid = sample_valid;
  assign sample_bus.ns = sample_ns;
  assign sample_bus.jump = sample_jump;
  assign cfg_bus.enable = cfg_enable;
  assign cfg_bus.safe_mask = cfg_safe_mask;
  assign cfg_bus.change_ns = cfg_change_ns;
  assign cfg_bus.cancel_req = cfg_cancel_req;
  assign commit_bus.pending_start = commit_pending_start;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign sample_bus.sec_cmp[port] = sample_sec_cmp[port];
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign cfg_bus.bank[bank] = cfg_bank[bank];
    assign commit_bus.facts[bank] = commit_facts[bank];
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign commit_bus.longest[bank][v] = commit_longest[bank][v];
    end
  end

  assign rem_run_bus.ack = rem_run_ack;
  assign rem_run_bus.done = rem_run_done;
  assign rem_run_bus.remainder = rem_run_remainder;
  assign rem_pend_bus.ack = rem_pend_ack;
  assign rem_pend_bus.done = rem_pend_done;
  assign rem_pend_bus.remainder = rem_pend_remainder;
  assign list_bus.gnt = list_gnt;
  assign list_bus.rvalid = list_rvalid;
  assign list_bus.rdata = list_rdata;
  assign table_bus.gnt = table_gnt;
  assign table_bus.rvalid = table_rvalid;
  assign table_bus.rdata = table_rdata;

  dnd_egress_port #(
      .PORT_INDEX(PORT_INDEX),
      .NUM_PORTS (NUM_PORTS),
      .NUM_VCS   (NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst     (rst),
      .sample  (sample_bus.port),
      .cfg     (cfg_bus.port),
      .commit  (commit_bus.port),
      .rem_run (rem_run_bus.client),
      .rem_pend(rem_pend_bus.client),
      .list_rd (list_bus.client),
      .table_rd(table_bus.client),
      .gate    (gate_bus.port)
  );

  // Outputs
  assign cfg_run_bank = cfg_bus.run_bank;
  assign cfg_mode = cfg_bus.mode;
  assign cfg_entry = cfg_bus.entry;
  assign cfg_pending = cfg_bus.pending;
  assign cfg_swap = cfg_bus.swap;
  assign cfg_jump = cfg_bus.jump;

  assign rem_run_req = rem_run_bus.req;
  assign rem_run_dividend = rem_run_bus.dividend;
  assign rem_run_divisor = rem_run_bus.divisor;
  assign rem_pend_req = rem_pend_bus.req;
  assign rem_pend_dividend = rem_pend_bus.dividend;
  assign rem_pend_divisor = rem_pend_bus.divisor;

  assign list_req = list_bus.req;
  assign list_we = list_bus.we;
  assign list_addr = list_bus.addr;
  assign list_wdata = list_bus.wdata;
  assign table_req = table_bus.req;
  assign table_we = table_bus.we;
  assign table_addr = table_bus.addr;
  assign table_wdata = table_bus.wdata;

  assign gate_gate = gate_bus.gate;
  assign gate_grant_en = gate_bus.grant_en;
  assign gate_fit_en = gate_bus.fit_en;
  assign gate_drop_en = gate_bus.drop_en;
  assign gate_run_shift = gate_bus.run_shift;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    assign gate_window[v]  = gate_bus.window[v];
    assign gate_longest[v] = gate_bus.longest[v];
  end

endmodule
