// AXI4-Lite master of the egress scheduler testbench
module dnd_egress_tb_axi #(
    parameter int ADDR_W = 14
) (
    input  logic              clk,
    input  longint            cycle,
    output logic              awvalid,
    input  logic              awready,
    output logic [ADDR_W-1:0] awaddr,
    output logic [       2:0] awprot,
    output logic              wvalid,
    input  logic              wready,
    output logic [      31:0] wdata,
    output logic [       3:0] wstrb,
    input  logic              bvalid,
    output logic              bready,
    input  logic [       1:0] bresp,
    output logic              arvalid,
    input  logic              arready,
    output logic [ADDR_W-1:0] araddr,
    output logic [       2:0] arprot,
    input  logic              rvalid,
    output logic              rready,
    input  logic [      31:0] rdata,
    input  logic [       1:0] rresp
);

  // A request that never completes ends the run
  localparam int RESPONSE_LIMIT = 2000;

  int writes = 0;
  int reads = 0;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b1;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b1;
  end

  // Each task returns in the posedge that ends the response cycle. The cycle numbers are
  // those of the falling-edge samples: taken is the cycle of the later address or data
  // handshake, answered the cycle of bvalid.
  task automatic write(input int address, input logic [31:0] data, output logic [1:0] resp,
                       output longint taken, output longint answered,
                       input logic [3:0] strobes = 4'hF, input logic [2:0] prot = 3'b000);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int waited = 0;
    awvalid <= 1'b1;
    awaddr  <= ADDR_W'(address);
    awprot  <= prot;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strobes;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        address_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        data_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI write to 0x%04x not accepted", address);
    end
    taken = cycle;
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI write to 0x%04x got no response", address);
    end while (!bvalid);
    answered = cycle;
    resp = bresp;
    writes++;
  endtask

  task automatic read(input int address, output logic [31:0] data, output logic [1:0] resp,
                      input logic [2:0] prot = 3'b000);
    int waited = 0;
    arvalid <= 1'b1;
    araddr  <= ADDR_W'(address);
    arprot  <= prot;
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI read of 0x%04x not accepted", address);
    end while (!arready);
    arvalid <= 1'b0;
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI read of 0x%04x got no data", address);
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    reads++;
  endtask

  // Write placed in the coming cycle, for the first cycle after a reset. ready_seen is
  // awready and wready of that first cycle.
  task automatic write_now(input int address, input logic [31:0] data, output logic [1:0] resp,
                           output longint taken, output longint answered,
                           output bit ready_seen);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int waited = 0;
    awvalid <= 1'b1;
    awaddr  <= ADDR_W'(address);
    awprot  <= 3'b000;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    @(posedge clk);
    ready_seen = awready && wready;
    if (awready) begin
      address_done = 1'b1;
      awvalid <= 1'b0;
    end
    if (wready) begin
      data_done = 1'b1;
      wvalid <= 1'b0;
    end
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        address_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        data_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI write to 0x%04x not accepted", address);
    end
    taken = cycle;
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI write to 0x%04x got no response", address);
    end while (!bvalid);
    answered = cycle;
    resp = bresp;
    writes++;
  endtask

  // Read with the cycles of its AR handshake and of rvalid, numbered as in write
  task automatic read_timed(input int address, output logic [31:0] data, output logic [1:0] resp,
                            output longint taken, output longint answered);
    int waited = 0;
    arvalid <= 1'b1;
    araddr  <= ADDR_W'(address);
    arprot  <= 3'b000;
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI read of 0x%04x not accepted", address);
    end while (!arready);
    taken = cycle;
    arvalid <= 1'b0;
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI read of 0x%04x got no data", address);
    end while (!rvalid);
    answered = cycle;
    data = rdata;
    resp = rresp;
    reads++;
  endtask

endmodule
