// One client of a list RAM port. gnt takes the request in that cycle. Read data follows
// with rvalid; a write is done in the cycle of its gnt.
interface dnd_egress_mem_if #(
    parameter int ADDR_W = 6,
    parameter int DATA_W = 64
);
  // A read-only client never writes and a write-only server has no grant to wait for, so
  // some instances leave these unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic              gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              rvalid;
  logic [DATA_W-1:0] rdata;

  modport client(output req, we, addr, wdata, input gnt, rvalid, rdata);
  modport server(input req, we, addr, wdata, output gnt, rvalid, rdata);
  modport monitor(input req, we, addr, wdata, gnt, rvalid, rdata);
endinterface
