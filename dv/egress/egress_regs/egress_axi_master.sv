// AXI4-Lite master with response back-pressure and channel skew, for the egress registers
module egress_axi_master #(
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
  localparam int RESPONSE_LIMIT = 4000;

  // Cycles that bready and rready stay low once the response is shown, and the cycles
  // that W trails AW (negative: AW trails W)
  int b_delay = 0;
  int r_delay = 0;
  int w_lag = 0;

  // Cycles of the last handshakes, as counted by the testbench
  longint aw_cycle;
  longint w_cycle;
  longint b_cycle;
  longint ar_cycle;
  longint r_cycle;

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

  // Both tasks drive from the cycle after the posedge the caller last waited on. A ready
  // that is lowered is lowered at the start of a request and raised at a later edge,
  // because Verilator keeps only the first of two assignments in one time step.
  task automatic write(input int address, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strobes = 4'hF, input logic [2:0] prot = 3'b000);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int aw_at = w_lag < 0 ? -w_lag : 0;
    int w_at = w_lag > 0 ? w_lag : 0;
    int step = 0;
    int shown = 0;
    if (b_delay > 0) bready <= 1'b0;
    while (!(aw_done && w_done)) begin
      if (step == aw_at) begin
        awvalid <= 1'b1;
        awaddr  <= ADDR_W'(address);
        awprot  <= prot;
      end
      if (step == w_at) begin
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strobes;
      end
      @(posedge clk);
      step++;
      if (awvalid && awready) begin
        aw_done  = 1'b1;
        aw_cycle = cycle;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done  = 1'b1;
        w_cycle = cycle;
        wvalid <= 1'b0;
      end
      if (step > RESPONSE_LIMIT) $fatal(1, "AXI write to 0x%04x not accepted", address);
    end
    forever begin
      @(posedge clk);
      step++;
      if (bvalid && bready) break;
      if (bvalid && !bready && ++shown >= b_delay) bready <= 1'b1;
      if (step > RESPONSE_LIMIT) $fatal(1, "AXI write to 0x%04x got no response", address);
    end
    b_cycle = cycle;
    resp = bresp;
    writes++;
  endtask

  task automatic read(input int address, output logic [31:0] data, output logic [1:0] resp,
                      input logic [2:0] prot = 3'b000);
    int step = 0;
    int shown = 0;
    if (r_delay > 0) rready <= 1'b0;
    arvalid <= 1'b1;
    araddr  <= ADDR_W'(address);
    arprot  <= prot;
    do begin
      @(posedge clk);
      if (++step > RESPONSE_LIMIT) $fatal(1, "AXI read of 0x%04x not accepted", address);
    end while (!arready);
    ar_cycle = cycle;
    arvalid <= 1'b0;
    forever begin
      @(posedge clk);
      step++;
      if (rvalid && rready) break;
      if (rvalid && !rready && ++shown >= r_delay) rready <= 1'b1;
      if (step > RESPONSE_LIMIT) $fatal(1, "AXI read of 0x%04x got no data", address);
    end
    r_cycle = cycle;
    data = rdata;
    resp = rresp;
    reads++;
  endtask

  // Requests placed in an exact cycle, for the cycles around a reset; complete() then
  // takes them through their handshakes
  task automatic present_write(input int address, input logic [31:0] data);
    awvalid <= 1'b1;
    awaddr  <= ADDR_W'(address);
    awprot  <= 3'b000;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
  endtask

  task automatic present_read(input int address);
    arvalid <= 1'b1;
    araddr  <= ADDR_W'(address);
    arprot  <= 3'b000;
  endtask

  // Edges counted from the call to each address handshake, and the two responses
  task automatic complete(input bit with_write, input bit with_read, output int aw_edges,
                          output int w_edges, output int ar_edges, output logic [1:0] write_resp,
                          output logic [31:0] read_data, output logic [1:0] read_resp);
    bit aw_done = !with_write;
    bit w_done = !with_write;
    bit b_done = !with_write;
    bit ar_done = !with_read;
    bit r_done = !with_read;
    int waited = 0;
    aw_edges = -1;
    w_edges = -1;
    ar_edges = -1;
    write_resp = 2'bxx;
    read_data = 'x;
    read_resp = 2'bxx;
    while (!(aw_done && w_done && b_done && ar_done && r_done)) begin
      @(posedge clk);
      waited++;
      if (!aw_done && awvalid && awready) begin
        aw_done  = 1'b1;
        aw_edges = waited;
        awvalid <= 1'b0;
      end
      if (!w_done && wvalid && wready) begin
        w_done  = 1'b1;
        w_edges = waited;
        wvalid <= 1'b0;
      end
      if (!b_done && aw_edges >= 0 && w_edges >= 0 && waited > aw_edges && waited > w_edges &&
          bvalid) begin
        b_done = 1'b1;
        write_resp = bresp;
        writes++;
      end
      if (!ar_done && arvalid && arready) begin
        ar_done  = 1'b1;
        ar_edges = waited;
        arvalid <= 1'b0;
      end
      if (!r_done && ar_edges >= 0 && waited > ar_edges && rvalid) begin
        r_done = 1'b1;
        read_data = rdata;
        read_resp = rresp;
        reads++;
      end
      if (waited > RESPONSE_LIMIT) $fatal(1, "AXI requests placed around a reset never completed");
    end
  endtask

  // Drop whatever is under way, for a reset in the middle of a request
  task automatic abandon();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b1;
    rready  <= 1'b1;
  endtask

  // Streams of back-to-back requests. Each channel shows its next beat in the cycle after
  // the handshake of the one before, and bready and rready stay high from the start, so
  // every response meets a ready that has been high for cycles. The response threads check
  // the AXI4-Lite order: a read response only after its own AR handshake, a write response
  // only after both its AW and W handshakes, and nothing beyond the requests made.
  int          stream_read_addr [$];
  logic [31:0] stream_read_data [$];
  logic [ 1:0] stream_read_resp [$];
  longint      stream_ar_cycle  [$];
  longint      stream_r_cycle   [$];

  int          stream_write_addr[$];
  logic [31:0] stream_write_data[$];
  logic [ 3:0] stream_write_strb[$];
  logic [ 1:0] stream_write_resp[$];
  longint      stream_aw_cycle  [$];
  longint      stream_w_cycle   [$];
  longint      stream_b_cycle   [$];

  int          stream_errors = 0;
  bit          stream_open = 1'b0;

  function automatic void stream_error(string text);
    stream_errors++;
    $error("cycle %0d: AXI stream: %s", cycle, text);
  endfunction

  task automatic stream_ar();
    foreach (stream_read_addr[i]) begin
      int waited = 0;
      arvalid <= 1'b1;
      araddr  <= ADDR_W'(stream_read_addr[i]);
      arprot  <= 3'(i);
      do begin
        @(posedge clk);
        if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI stream read %0d not accepted", i);
      end while (!arready);
      stream_ar_cycle.push_back(cycle);
    end
    arvalid <= 1'b0;
  endtask

  task automatic stream_r();
    int waited = 0;
    while (stream_r_cycle.size() < stream_read_addr.size()) begin
      int index = stream_r_cycle.size();
      @(posedge clk);
      if (rvalid && !rready) stream_error("rready low in a read stream");
      if (rvalid && rready) begin
        if (index >= stream_ar_cycle.size() || stream_ar_cycle[index] >= cycle) begin
          stream_error($sformatf("read response %0d before its AR handshake", index));
        end
        stream_read_data.push_back(rdata);
        stream_read_resp.push_back(rresp);
        stream_r_cycle.push_back(cycle);
        waited = 0;
      end
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI stream read %0d got no data", index);
    end
  endtask

  task automatic stream_aw();
    foreach (stream_write_addr[i]) begin
      int waited = 0;
      awvalid <= 1'b1;
      awaddr  <= ADDR_W'(stream_write_addr[i]);
      awprot  <= 3'(7 - i % 8);
      do begin
        @(posedge clk);
        if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI stream write address %0d not accepted", i);
      end while (!awready);
      stream_aw_cycle.push_back(cycle);
    end
    awvalid <= 1'b0;
  endtask

  task automatic stream_w();
    foreach (stream_write_data[i]) begin
      int waited = 0;
      wvalid <= 1'b1;
      wdata  <= stream_write_data[i];
      wstrb  <= stream_write_strb[i];
      do begin
        @(posedge clk);
        if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI stream write data %0d not accepted", i);
      end while (!wready);
      stream_w_cycle.push_back(cycle);
    end
    wvalid <= 1'b0;
  endtask

  task automatic stream_b();
    int waited = 0;
    while (stream_b_cycle.size() < stream_write_addr.size()) begin
      int index = stream_b_cycle.size();
      @(posedge clk);
      if (bvalid && !bready) stream_error("bready low in a write stream");
      if (bvalid && bready) begin
        if (index >= stream_aw_cycle.size() || stream_aw_cycle[index] >= cycle
            || index >= stream_w_cycle.size() || stream_w_cycle[index] >= cycle) begin
          stream_error($sformatf("write response %0d before its AW and W handshakes", index));
        end
        stream_write_resp.push_back(bresp);
        stream_b_cycle.push_back(cycle);
        waited = 0;
      end
      if (++waited > RESPONSE_LIMIT) $fatal(1, "AXI stream write %0d got no response", index);
    end
  endtask

  // A response with no request open, outside the streams' own counting
  always @(posedge clk) begin
    // The stream's own thread may take the last response at this same edge
    if (stream_open && rvalid && stream_r_cycle.size() >= stream_read_addr.size()
        && (stream_r_cycle.size() == 0 || stream_r_cycle[$] != cycle)) begin
      stream_error("read response with no read open");
    end
    if (stream_open && bvalid && stream_b_cycle.size() >= stream_write_addr.size()
        && (stream_b_cycle.size() == 0 || stream_b_cycle[$] != cycle)) begin
      stream_error("write response with no write open");
    end
  end

  // Runs the queued reads and writes at once, then watches quiet_cycles more for a stray
  // response. The caller fills stream_read_addr, stream_write_addr, stream_write_data and
  // stream_write_strb.
  task automatic stream(input int quiet_cycles = 16);
    stream_read_data.delete();
    stream_read_resp.delete();
    stream_ar_cycle.delete();
    stream_r_cycle.delete();
    stream_write_resp.delete();
    stream_aw_cycle.delete();
    stream_w_cycle.delete();
    stream_b_cycle.delete();
    if (stream_write_data.size() != stream_write_addr.size()
        || stream_write_strb.size() != stream_write_addr.size()) begin
      $fatal(1, "AXI stream: %0d write addresses, %0d data and %0d strobes", stream_write_addr.size(),
             stream_write_data.size(), stream_write_strb.size());
    end
    bready <= 1'b1;
    rready <= 1'b1;
    @(posedge clk);
    stream_open = 1'b1;
    fork
      stream_ar();
      stream_r();
      stream_aw();
      stream_w();
      stream_b();
    join
    repeat (quiet_cycles) @(posedge clk);
    stream_open = 1'b0;
    reads += stream_read_addr.size();
    writes += stream_write_addr.size();
  endtask

endmodule
