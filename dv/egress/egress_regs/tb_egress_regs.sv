// Register and bus rules of the egress scheduler, with idle queues and links
module tb_egress_regs #(
    parameter int NUM_PORTS  = 8,
    parameter int NUM_VCS    = 8,
    parameter int LIST_DEPTH = 64
);

  import egress_schedule_pkg::*;

  localparam int AXI_ADDR_W = 14;
  localparam int HALF_PERIOD = 1;
  localparam int FRAME_LEN_W = dnd_egress_pkg::FRAME_LEN_W;
  localparam int VC_W = dnd_egress_pkg::VC_W;
  localparam int RATE_W = dnd_egress_pkg::RATE_W;

  // Clock, cycle count and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint cycle_limit = 2_000_000;

  always #HALF_PERIOD clk = ~clk;

  // rst_n falls at time zero in the NBA region, so the synchronizer sees an edge even
  // when the logic starts from random values
  initial rst_n <= 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    forever begin
      #(HALF_PERIOD * 2 * 4096);
      if (cycle >= cycle_limit) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: no end after %0d cycles", cycle_limit);
      end
    end
  end

  // Time bus like that of Dornoch-DPLL: 5/3 ns a cycle, kept in thirds of a ns. A test
  // asks for a jump by raising jump_requests; the bus is then invalid for jump_length
  // cycles while the time runs on.
  localparam longint START_SEC = 64'h0000_0012_3456_789A;
  localparam longint START_NS = 64'd999_000_000;

  logic              time_valid = 1'b0;
  logic [47:0]       time_sec = '0;
  logic [31:0]       time_ns = '0;
  longint            source_sec = START_SEC;
  longint            source_thirds = 3 * START_NS;
  int                jump_requests = 0;
  int                jump_length = 1;
  int                jumps_served = 0;
  int                invalid_left = 0;

  always @(posedge clk) begin
    if (jump_requests != jumps_served) begin
      jumps_served = jump_requests;
      invalid_left = jump_length;
    end
    source_thirds += 5;
    if (source_thirds >= 3 * SECOND_NS) begin
      source_thirds -= 3 * SECOND_NS;
      source_sec++;
    end
    time_valid <= invalid_left == 0;
    time_sec   <= 48'(source_sec);
    time_ns    <= 32'(source_thirds / 3);
    if (invalid_left > 0) invalid_left--;
  end

  // Idle queues and links
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                  head_valid = '0;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][FRAME_LEN_W-1:0] head_len = '0;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                  next_valid = '0;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][FRAME_LEN_W-1:0] next_len = '0;
  logic [NUM_PORTS-1:0]                               link_ready = '0;
  logic [NUM_PORTS-1:0]                               link_done = '0;
  logic [NUM_PORTS-1:0][RATE_W-1:0]                   link_rate = '0;

  logic [NUM_PORTS-1:0]                               grant_valid;
  logic [NUM_PORTS-1:0][VC_W-1:0]                     grant_vc;
  logic [NUM_PORTS-1:0]                               grant_drop;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                  gate_mask;
  logic                                               irq;

  // AXI4-Lite
  logic                  s_axi_awvalid;
  logic                  s_axi_awready;
  logic [AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [           2:0] s_axi_awprot;
  logic                  s_axi_wvalid;
  logic                  s_axi_wready;
  logic [          31:0] s_axi_wdata;
  logic [           3:0] s_axi_wstrb;
  logic                  s_axi_bvalid;
  logic                  s_axi_bready;
  logic [           1:0] s_axi_bresp;
  logic                  s_axi_arvalid;
  logic                  s_axi_arready;
  logic [AXI_ADDR_W-1:0] s_axi_araddr;
  logic [           2:0] s_axi_arprot;
  logic                  s_axi_rvalid;
  logic                  s_axi_rready;
  logic [          31:0] s_axi_rdata;
  logic [           1:0] s_axi_rresp;

  egress_axi_master #(
      .ADDR_W(AXI_ADDR_W)
  ) u_axi (
      .clk    (clk),
      .cycle  (cycle),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .awaddr (s_axi_awaddr),
      .awprot (s_axi_awprot),
      .wvalid (s_axi_wvalid),
      .wready (s_axi_wready),
      .wdata  (s_axi_wdata),
      .wstrb  (s_axi_wstrb),
      .bvalid (s_axi_bvalid),
      .bready (s_axi_bready),
      .bresp  (s_axi_bresp),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .araddr (s_axi_araddr),
      .arprot (s_axi_arprot),
      .rvalid (s_axi_rvalid),
      .rready (s_axi_rready),
      .rdata  (s_axi_rdata),
      .rresp  (s_axi_rresp)
  );

  dnd_egress_top #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_VCS   (NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_valid   (time_valid),
      .time_sec     (time_sec),
      .time_ns      (time_ns),
      .head_valid   (head_valid),
      .head_len     (head_len),
      .next_valid   (next_valid),
      .next_len     (next_len),
      .grant_valid  (grant_valid),
      .grant_vc     (grant_vc),
      .grant_drop   (grant_drop),
      .link_ready   (link_ready),
      .link_done    (link_done),
      .link_rate    (link_rate),
      .gate_mask    (gate_mask),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .irq          (irq)
  );

  // Idle queues get no grant and no drop
  int grants_seen = 0;

  always @(negedge clk) begin
    if (rst_n && grant_valid != '0) begin
      grants_seen++;
      if (grants_seen <= 10) $error("cycle %0d: grant_valid %b with idle queues", cycle, grant_valid);
    end
  end

  // irq of the last 64 cycles, by cycle number
  logic irq_ring[64];

  always @(negedge clk) irq_ring[cycle%64] = irq;

  `include "egress_regs_tests.svh"
  `include "egress_regs_stream_tests.svh"
  `include "egress_regs_cover_tests.svh"

endmodule
