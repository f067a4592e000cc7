// Layout harness of dnd_egress_list_ram with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_egress_list_ram_pnr
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS = MAX_VCS,
    parameter int LIST_DEPTH = MAX_LIST_DEPTH
) (
    input logic clk,
    input logic rst,
    input logic engine_req,
    input logic engine_we,
    input logic [(1 + $clog2(LIST_DEPTH / 2))-1:0] engine_addr,
    input logic [(LIST_WORD_W)-1:0] engine_wdata,
    output logic engine_gnt,
    output logic engine_rvalid,
    output logic [(LIST_WORD_W)-1:0] engine_rdata,
    input logic pass_req,
    input logic pass_we,
    input logic [(1 + $clog2(LIST_DEPTH / 2))-1:0] pass_addr,
    input logic [(LIST_WORD_W)-1:0] pass_wdata,
    output logic pass_gnt,
    output logic pass_rvalid,
    output logic [(LIST_WORD_W)-1:0] pass_rdata,
    input logic host_req,
    input logic host_we,
    input logic [(1 + $clog2(LIST_DEPTH))-1:0] host_addr,
    input logic [(ENTRY_BITS)-1:0] host_wdata,
    output logic host_gnt,
    output logic host_rvalid,
    output logic [(ENTRY_BITS)-1:0] host_rdata,
    input logic table_wr_req,
    input logic table_wr_we,
    input logic [(1 + $clog2(LIST_DEPTH))-1:0] table_wr_addr,
    input logic [(NUM_VCS * RUN_W)-1:0] table_wr_wdata,
    output logic table_wr_gnt,
    output logic table_wr_rvalid,
    output logic [(NUM_VCS * RUN_W)-1:0] table_wr_rdata,
    input logic table_rd_req,
    input logic table_rd_we,
    input logic [(1 + $clog2(LIST_DEPTH))-1:0] table_rd_addr,
    input logic [(NUM_VCS * RUN_W)-1:0] table_rd_wdata,
    output logic table_rd_gnt,
    output logic table_rd_rvalid,
    output logic [(NUM_VCS * RUN_W)-1:0] table_rd_rdata
);

  dnd_egress_mem_if #(
      .ADDR_W(1 + $clog2(LIST_DEPTH / 2)),
      .DATA_W(LIST_WORD_W)
  ) engine ();
  assign engine.req = engine_req;
  assign engine.we = engine_we;
  assign engine.addr = engine_addr;
  assign engine.wdata = engine_wdata;
  assign engine_gnt = engine.gnt;
  assign engine_rvalid = engine.rvalid;
  assign engine_rdata = engine.rdata;

  dnd_egress_mem_if #(
      .ADDR_W(1 + $clog2(LIST_DEPTH / 2)),
      .DATA_W(LIST_WORD_W)
  ) pass ();
  assign pass.req = pass_req;
  assign pass.we = pass_we;
  assign pass.addr = pass_addr;
  assign pass.wdata = pass_wdata;
  assign pass_gnt = pass.gnt;
  assign pass_rvalid = pass.rvalid;
  assign pass_rdata = pass.rdata;

  dnd_egress_mem_if #(
      .ADDR_W(1 + $clog2(LIST_DEPTH)),
      .DATA_W(ENTRY_BITS)
  ) host ();
  assign host.req = host_req;
  assign host.we = host_we;
  assign host.addr = host_addr;
  assign host.wdata = host_wdata;
  assign host_gnt = host.gnt;
  assign host_rvalid = host.rvalid;
  assign host_rdata = host.rdata;

  dnd_egress_mem_if #(
      .ADDR_W(1 + $clog2(LIST_DEPTH)),
      .DATA_W(NUM_VCS * RUN_W)
  ) table_wr ();
  assign table_wr.req = table_wr_req;
  assign table_wr.we = table_wr_we;
  assign table_wr.addr = table_wr_addr;
  assign table_wr.wdata = table_wr_wdata;
  assign table_wr_gnt = table_wr.gnt;
  assign table_wr_rvalid = table_wr.rvalid;
  assign table_wr_rdata = table_wr.rdata;

  dnd_egress_mem_if #(
      .ADDR_W(1 + $clog2(LIST_DEPTH)),
      .DATA_W(NUM_VCS * RUN_W)
  ) table_rd ();
  assign table_rd.req = table_rd_req;
  assign table_rd.we = table_rd_we;
  assign table_rd.addr = table_rd_addr;
  assign table_rd.wdata = table_rd_wdata;
  assign table_rd_gnt = table_rd.gnt;
  assign table_rd_rvalid = table_rd.rvalid;
  assign table_rd_rdata = table_rd.rdata;

  dnd_egress_list_ram #(
      .NUM_VCS(NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .engine(engine.server),
      .pass(pass.server),
      .host(host.server),
      .table_wr(table_wr.server),
      .table_rd(table_rd.server)
  );

endmodule
