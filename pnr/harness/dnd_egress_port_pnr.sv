// Layout harness of dnd_egress_port with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_egress_port_pnr
  import dnd_egress_pkg::*;
#(
    parameter int PORT_INDEX = 0,
    parameter int NUM_PORTS = 8,
    parameter int NUM_VCS = 8,
    parameter int LIST_DEPTH = 64
) (
    input logic clk,
    input logic rst,
    input logic sample_valid,
    input logic     [ NS_W-1:0] sample_ns,
    input logic sample_jump,
    input sec_cmp_t sample_sec_cmp [NUM_PORTS],
    input logic cfg_enable,
    input logic        [  MASK_W-1:0] cfg_safe_mask,
    input bank_param_t cfg_bank [NUM_BANKS],
    input logic        [    NS_W-1:0] cfg_change_ns,
    input logic cfg_cancel_req,
    output logic cfg_run_bank,
    output port_mode_e cfg_mode,
    output logic        [ ENTRY_W-1:0] cfg_entry,
    output logic cfg_pending,
    output logic cfg_swap,
    output logic cfg_jump,
    input logic commit_pending_start,
    input bank_facts_t commit_facts [NUM_BANKS],
    input logic        [RUN_W-1:0] commit_longest [NUM_BANKS] [NUM_VCS],
    output logic rem_run_req,
    output logic [REM_W-1:0] rem_run_dividend,
    output logic [REM_W-1:0] rem_run_divisor,
    input logic rem_run_ack,
    input logic rem_run_done,
    input logic [REM_W-1:0] rem_run_remainder,
    output logic rem_pend_req,
    output logic [REM_W-1:0] rem_pend_dividend,
    output logic [REM_W-1:0] rem_pend_divisor,
    input logic rem_pend_ack,
    input logic rem_pend_done,
    input logic [REM_W-1:0] rem_pend_remainder,
    output logic list_rd_req,
    output logic list_rd_we,
    output logic [(1 + $clog2(LIST_DEPTH / 2))-1:0] list_rd_addr,
    output logic [(LIST_WORD_W)-1:0] list_rd_wdata,
    input logic list_rd_gnt,
    input logic list_rd_rvalid,
    input logic [(LIST_WORD_W)-1:0] list_rd_rdata,
    output logic table_rd_req,
    output logic table_rd_we,
    output logic [(1 + $clog2(LIST_DEPTH))-1:0] table_rd_addr,
    output logic [(NUM_VCS * RUN_W)-1:0] table_rd_wdata,
    input logic table_rd_gnt,
    input logic table_rd_rvalid,
    input logic [(NUM_VCS * RUN_W)-1:0] table_rd_rdata,
    output logic [    NUM_VCS-1:0] gate_gate,
    output logic gate_grant_en,
    output logic gate_fit_en,
    output logic gate_drop_en,
    output logic [   WINDOW_W-1:0] gate_window [NUM_VCS],
    output logic [      RUN_W-1:0] gate_longest [NUM_VCS],
    output logic [RUN_SHIFT_W-1:0] gate_run_shift
);

  dnd_egress_sample_if #(
      .NUM_PORTS(NUM_PORTS)
  ) sample ();
  assign sample.valid = sample_valid;
  assign sample.ns = sample_ns;
  assign sample.jump = sample_jump;
  assign sample.sec_cmp = sample_sec_cmp;

  dnd_egress_port_cfg_if cfg ();
  assign cfg.enable = cfg_enable;
  assign cfg.safe_mask = cfg_safe_mask;
  assign cfg.bank = cfg_bank;
  assign cfg.change_ns = cfg_change_ns;
  assign cfg.cancel_req = cfg_cancel_req;
  assign cfg_run_bank = cfg.run_bank;
  assign cfg_mode = cfg.mode;
  assign cfg_entry = cfg.entry;
  assign cfg_pending = cfg.pending;
  assign cfg_swap = cfg.swap;
  assign cfg_jump = cfg.jump;

  dnd_egress_commit_if #(
      .NUM_VCS(NUM_VCS)
  ) commit ();
  assign commit.pending_start = commit_pending_start;
  assign commit.facts = commit_facts;
  assign commit.longest = commit_longest;

  dnd_egress_rem_if rem_run ();
  assign rem_run_req = rem_run.req;
  assign rem_run_dividend = rem_run.dividend;
  assign rem_run_divisor = rem_run.divisor;
  assign rem_run.ack = rem_run_ack;
  assign rem_run.done = rem_run_done;
  assign rem_run.remainder = rem_run_remainder;

  dnd_egress_rem_if rem_pend ();
  assign rem_pend_req = rem_pend.req;
  assign rem_pend_dividend = rem_pend.dividend;
  assign rem_pend_divisor = rem_pend.divisor;
  assign rem_pend.ack = rem_pend_ack;
  assign rem_pend.done = rem_pend_done;
  assign rem_pend.remainder = rem_pend_remainder;

  dnd_egress_mem_if #(
      .ADDR_W(1 + $clog2(LIST_DEPTH / 2)),
      .DATA_W(LIST_WORD_W)
  ) list_rd ();
  assign list_rd_req = list_rd.req;
  assign list_rd_we = list_rd.we;
  assign list_rd_addr = list_rd.addr;
  assign list_rd_wdata = list_rd.wdata;
  assign list_rd.gnt = list_rd_gnt;
  assign list_rd.rvalid = list_rd_rvalid;
  assign list_rd.rdata = list_rd_rdata;

  dnd_egress_mem_if #(
      .ADDR_W(1 + $clog2(LIST_DEPTH)),
      .DATA_W(NUM_VCS * RUN_W)
  ) table_rd ();
  assign table_rd_req = table_rd.req;
  assign table_rd_we = table_rd.we;
  assign table_rd_addr = table_rd.addr;
  assign table_rd_wdata = table_rd.wdata;
  assign table_rd.gnt = table_rd_gnt;
  assign table_rd.rvalid = table_rd_rvalid;
  assign table_rd.rdata = table_rd_rdata;

  dnd_egress_gate_if #(
      .NUM_VCS(NUM_VCS)
  ) gate ();
  assign gate_gate = gate.gate;
  assign gate_grant_en = gate.grant_en;
  assign gate_fit_en = gate.fit_en;
  assign gate_drop_en = gate.drop_en;
  assign gate_window = gate.window;
  assign gate_longest = gate.longest;
  assign gate_run_shift = gate.run_shift;

  dnd_egress_port #(
      .PORT_INDEX(PORT_INDEX),
      .NUM_PORTS(NUM_PORTS),
      .NUM_VCS(NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .sample(sample.port),
      .cfg(cfg.port),
      .commit(commit.port),
      .rem_run(rem_run.client),
      .rem_pend(rem_pend.client),
      .list_rd(list_rd.client),
      .table_rd(table_rd.client),
      .gate(gate.port)
  );

endmodule
