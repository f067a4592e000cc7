// List RAM and run table of one port. The list RAM holds two entries per word and has one
// read port, which goes to the port engine first, then to the commit pass, then to the
// bus, and one write port that only the bus uses. A bus write replaces one entry, so we
// read its word when the read port is free and write the merged word in the next cycle.
module dnd_egress_list_ram
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS    = MAX_VCS,
    parameter int LIST_DEPTH = MAX_LIST_DEPTH
) (
    input logic clk,
    input logic rst,

    // List words, read only
    dnd_egress_mem_if.server engine,
    dnd_egress_mem_if.server pass,

    // List entries
    dnd_egress_mem_if.server host,

    // Run table
    dnd_egress_mem_if.server table_wr,
    dnd_egress_mem_if.server table_rd
);

  localparam int LIST_WORDS = NUM_BANKS * (LIST_DEPTH / 2);
  localparam int WORD_ADDR_W = $clog2(LIST_WORDS);
  localparam int TABLE_ROWS = NUM_BANKS * LIST_DEPTH;
  localparam int TABLE_ADDR_W = $clog2(TABLE_ROWS);
  localparam int TABLE_W = NUM_VCS * RUN_W;

  // Read port, engine first
  logic                   host_free;
  logic                   host_read;
  logic                   host_fetch;
  logic                   host_store;
  logic                   store_q;
  logic                   ram_re;
  logic [WORD_ADDR_W-1:0] ram_raddr;
  logic [WORD_ADDR_W-1:0] host_word;
  logic                   host_half;

  assign host_word  = host.addr[WORD_ADDR_W:1];
  assign host_half  = host.addr[0];

  assign host_free  = !engine.req && !pass.req;
  assign host_read  = host.req && !host.we && host_free;
  assign host_fetch = host.req && host.we && host_free && !store_q;
  assign host_store = store_q && host.req && host.we;

  assign engine.gnt = engine.req;
  assign pass.gnt   = pass.req && !engine.req;
  assign host.gnt   = host_read || host_store;

  assign ram_re     = engine.req || pass.req || host_read || host_fetch;

  always_comb begin
    if (engine.req) begin
      ram_raddr = engine.addr;
    end else if (pass.req) begin
      ram_raddr = pass.addr;
    end else begin
      ram_raddr = host_word;
    end
  end

  // Owner of the word at the RAM output
  logic engine_q;
  logic pass_q;
  logic host_q;
  logic half_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      engine_q <= 1'b0;
      pass_q   <= 1'b0;
      host_q   <= 1'b0;
      store_q  <= 1'b0;
    end else begin
      engine_q <= engine.gnt;
      pass_q   <= pass.gnt;
      host_q   <= host_read;
      store_q  <= host_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (host_read) begin
      half_q <= host_half;
    end
  end

  // List RAM
  logic [LIST_WORD_W-1:0] ram_rdata;
  logic [LIST_WORD_W-1:0] ram_wdata;

  assign ram_wdata = host_half ? {host.wdata, ram_rdata[ENTRY_BITS-1:0]}
                               : {ram_rdata[LIST_WORD_W-1:ENTRY_BITS], host.wdata};

  dnd_ram_1r1w #(
      .WIDTH    (LIST_WORD_W),
      .DEPTH    (LIST_WORDS),
      .USE_MACRO(1'b1)
  ) u_list (
      .clk  (clk),
      .we   (host_store),
      .waddr(host_word),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  assign engine.rvalid = engine_q;
  assign engine.rdata  = ram_rdata;
  assign pass.rvalid   = pass_q;
  assign pass.rdata    = ram_rdata;
  assign host.rvalid   = host_q;
  assign host.rdata    = half_q ? ram_rdata[LIST_WORD_W-1:ENTRY_BITS] : ram_rdata[ENTRY_BITS-1:0];

  // Run table, one row per entry
  logic table_rd_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      table_rd_q <= 1'b0;
    end else begin
      table_rd_q <= table_rd.req;
    end
  end

  dnd_ram_1r1w #(
      .WIDTH    (TABLE_W),
      .DEPTH    (TABLE_ROWS),
      .USE_MACRO(1'b1)
  ) u_table (
      .clk  (clk),
      .we   (table_wr.req),
      .waddr(TABLE_ADDR_W'(table_wr.addr)),
      .wdata(TABLE_W'(table_wr.wdata)),
      .re   (table_rd.req),
      .raddr(TABLE_ADDR_W'(table_rd.addr)),
      .rdata(table_rd.rdata)
  );

  assign table_wr.gnt    = table_wr.req;
  assign table_wr.rvalid = 1'b0;
  assign table_wr.rdata  = '0;
  assign table_rd.gnt    = table_rd.req;
  assign table_rd.rvalid = table_rd_q;

endmodule
