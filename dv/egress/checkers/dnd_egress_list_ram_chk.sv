// List RAM arbitration, the bus write's read and write pair, and read timing
module dnd_egress_list_ram_chk (
    input logic clk,
    input logic rst,

    input logic engine_req,
    input logic engine_gnt,
    input logic engine_rvalid,
    input logic pass_req,
    input logic pass_gnt,
    input logic pass_rvalid,
    input logic host_req,
    input logic host_we,
    input logic host_gnt,
    input logic host_rvalid,
    input logic host_fetch,
    input logic host_store,
    input logic table_rd_gnt,
    input logic table_rd_rvalid
);

  logic host_read;

  assign host_read = host_gnt && !host_we;

  // One list read per cycle, in priority order
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {engine_gnt, pass_gnt, host_read, host_fetch}
  ));

  a_engine_never_waits :
  assert property (@(posedge clk) disable iff (rst) engine_req |-> engine_gnt);

  a_pass_after_engine :
  assert property (@(posedge clk) disable iff (rst) pass_gnt |-> pass_req && !engine_req);

  a_pass_served :
  assert property (@(posedge clk) disable iff (rst) pass_req && !engine_req |-> pass_gnt);

  a_host_read_last :
  assert property (@(posedge clk) disable iff (rst)
      host_read || host_fetch |-> host_req && !engine_req && !pass_req);

  // A bus write is its word's read, then the write in the very next cycle
  a_store_follows_fetch :
  assert property (@(posedge clk) disable iff (rst) host_fetch |=> host_store);

  a_store_after_fetch :
  assert property (@(posedge clk) disable iff (rst) host_store |-> $past(host_fetch));

  a_host_write_gnt :
  assert property (@(posedge clk) disable iff (rst) host_gnt && host_we |-> host_store);

  // Read data one cycle after the grant, and only then
  a_engine_rvalid :
  assert property (@(posedge clk) disable iff (rst) engine_gnt |=> engine_rvalid);

  a_engine_rvalid_gnt :
  assert property (@(posedge clk) disable iff (rst) engine_rvalid |-> $past(engine_gnt));

  a_pass_rvalid :
  assert property (@(posedge clk) disable iff (rst) pass_gnt |=> pass_rvalid);

  a_pass_rvalid_gnt :
  assert property (@(posedge clk) disable iff (rst) pass_rvalid |-> $past(pass_gnt));

  a_host_rvalid :
  assert property (@(posedge clk) disable iff (rst) host_read |=> host_rvalid);

  a_host_rvalid_gnt :
  assert property (@(posedge clk) disable iff (rst) host_rvalid |-> $past(host_read));

  a_table_rvalid :
  assert property (@(posedge clk) disable iff (rst) table_rd_rvalid == $past(table_rd_gnt));

  // The bus holds its request until the grant
  a_host_holds :
  assert property (@(posedge clk) disable iff (rst) host_req && !host_gnt |=> host_req && $stable(
      host_we
  ));

  // Cover points
  c_host_waits :
  cover property (@(posedge clk) disable iff (rst) host_req && !host_gnt && pass_req);

  c_engine_during_store :
  cover property (@(posedge clk) disable iff (rst) host_store && engine_gnt);

endmodule
