// AXI4-Lite master for the register block
module dnd_tb_axi #(
    parameter int ADDR_W = 12
) (
    input  logic              clk,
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

  // A request that never completes ends the run through the watchdog
  localparam int RESPONSE_LIMIT = 2000;

  int writes = 0;
  int reads = 0;
  int failures = 0;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
  end

  // Both tasks start driving in the cycle after the posedge the caller last waited on
  task automatic write(input int address, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strobes = 4'hF);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int waited = 0;
    awvalid <= 1'b1;
    awaddr  <= ADDR_W'(address);
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strobes;
    bready  <= 1'b1;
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
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI write to 0x%03x not accepted", address);
    end
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI write to 0x%03x got no response", address);
    end while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
    writes++;
  endtask

  task automatic read(input int address, output logic [31:0] data, output logic [1:0] resp);
    int waited = 0;
    arvalid <= 1'b1;
    araddr  <= ADDR_W'(address);
    rready  <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI read of 0x%03x not accepted", address);
    end while (!arready);
    arvalid <= 1'b0;
    do begin
      @(posedge clk);
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI read of 0x%03x got no data", address);
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
    reads++;
  endtask

endmodule
