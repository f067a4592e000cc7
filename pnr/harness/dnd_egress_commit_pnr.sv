// Layout harness of dnd_egress_commit with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_egress_commit_pnr
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS = MAX_VCS,
    parameter int LIST_DEPTH = MAX_LIST_DEPTH
) (
    input logic clk,
    input logic rst,
    input logic cfg_enable,
    input bank_param_t cfg_bank [NUM_BANKS],
    input logic cfg_commit_req,
    input logic cfg_cancel_req,
    input logic cfg_run_bank,
    input logic cfg_swap,
    output logic cfg_checking,
    output logic cfg_refused,
    output logic cfg_short_valid,
    output logic        [LENGTH_W-1:0] cfg_short_count,
    output logic rem_req,
    output logic [REM_W-1:0] rem_dividend,
    output logic [REM_W-1:0] rem_divisor,
    input logic rem_ack,
    input logic rem_done,
    input logic [REM_W-1:0] rem_remainder,
    output logic list_rd_req,
    output logic list_rd_we,
    output logic [(1 + $clog2(LIST_DEPTH / 2))-1:0] list_rd_addr,
    output logic [(LIST_WORD_W)-1:0] list_rd_wdata,
    input logic list_rd_gnt,
    input logic list_rd_rvalid,
    input logic [(LIST_WORD_W)-1:0] list_rd_rdata,
    output logic table_wr_req,
    output logic table_wr_we,
    output logic [(1 + $clog2(LIST_DEPTH))-1:0] table_wr_addr,
    output logic [(NUM_VCS * RUN_W)-1:0] table_wr_wdata,
    input logic table_wr_gnt,
    input logic table_wr_rvalid,
    input logic [(NUM_VCS * RUN_W)-1:0] table_wr_rdata,
    output logic out_pending_start,
    output bank_facts_t out_facts [NUM_BANKS],
    output logic        [RUN_W-1:0] out_longest [NUM_BANKS] [NUM_VCS]
);

  dnd_egress_port_cfg_if cfg ();
  assign cfg.enable = cfg_enable;
  assign cfg.bank = cfg_bank;
  assign cfg.commit_req = cfg_commit_req;
  assign cfg.cancel_req = cfg_cancel_req;
  assign cfg.run_bank = cfg_run_bank;
  assign cfg.swap = cfg_swap;
  assign cfg_checking = cfg.checking;
  assign cfg_refused = cfg.refused;
  assign cfg_short_valid = cfg.short_valid;
  assign cfg_short_count = cfg.short_count;

  dnd_egress_rem_if rem ();
  assign rem_req = rem.req;
  assign rem_dividend = rem.dividend;
  assign rem_divisor = rem.divisor;
  assign rem.ack = rem_ack;
  assign rem.done = rem_done;
  assign rem.remainder = rem_remainder;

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
  ) table_wr ();
  assign table_wr_req = table_wr.req;
  assign table_wr_we = table_wr.we;
  assign table_wr_addr = table_wr.addr;
  assign table_wr_wdata = table_wr.wdata;
  assign table_wr.gnt = table_wr_gnt;
  assign table_wr.rvalid = table_wr_rvalid;
  assign table_wr.rdata = table_wr_rdata;

  dnd_egress_commit_if #(
      .NUM_VCS(NUM_VCS)
  ) out ();
  assign out_pending_start = out.pending_start;
  assign out_facts = out.facts;
  assign out_longest = out.longest;

  dnd_egress_commit #(
      .NUM_VCS(NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .cfg(cfg.commit),
      .rem(rem.client),
      .list_rd(list_rd.client),
      .table_wr(table_wr.client),
      .out(out.commit)
  );

endmodule
