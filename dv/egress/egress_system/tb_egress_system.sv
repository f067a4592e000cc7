// Dornoch-DPLL driving the egress scheduler's time inputs, on one clock
module tb_egress_system #(
    parameter int NUM_PORTS   = 8,
    parameter int EGRESS_PORTS = 8,
    parameter int NUM_VCS     = 8,
    parameter int LIST_DEPTH  = 64
);

  import dnd_pkg::*;
  import dnd_tb_pkg::*;
  import egress_schedule_pkg::*;
  import egress_system_pkg::*;

  localparam int AXI_ADDR_W = 12;
  localparam int EGRESS_ADDR_W = dnd_egress_pkg::AXI_ADDR_W;
  localparam int FRAME_LEN_W = dnd_egress_pkg::FRAME_LEN_W;
  localparam int VC_W = dnd_egress_pkg::VC_W;
  localparam int RATE_W = dnd_egress_pkg::RATE_W;

  // Clock, cycle count and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint cycle_limit = 1_000_000;

  always #HALF_PERIOD clk = ~clk;

  // rst_n falls at time zero in the NBA region, so the synchronizers see an edge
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

  // Dornoch-DPLL: receive links, transmit links and its register master
  logic [NUM_PORTS-1:0]                rx_valid;
  logic [NUM_PORTS-1:0][   CHAN_W-1:0] rx_channel;
  logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] rx_payload;
  logic [NUM_PORTS-1:0]                rx_error;
  logic [NUM_PORTS-1:0]                rx_strobe;
  logic [NUM_PORTS-1:0]                tx_valid;
  logic [NUM_PORTS-1:0][   CHAN_W-1:0] tx_channel;
  logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] tx_payload;
  logic [NUM_PORTS-1:0][  CYCLE_W-1:0] tx_launch;
  logic [NUM_PORTS-1:0]                tx_commit;
  logic [NUM_PORTS-1:0]                tx_refuse;

  logic                                time_valid;
  logic [SEC_W-1:0]                    time_sec;
  logic [TIME_NS_W-1:0]                time_ns;
  logic [BUS_FRAC_W-1:0]               time_frac;
  logic [CYCLE_W-1:0]                  time_cycle;
  logic                                pps;
  logic                                tick;
  logic                                irq;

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

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    dnd_tb_link #(
        .PORT(port)
    ) u_link (
        .clk       (clk),
        .cycle     (cycle),
        .rx_valid  (rx_valid[port]),
        .rx_channel(rx_channel[port]),
        .rx_payload(rx_payload[port]),
        .rx_error  (rx_error[port]),
        .rx_strobe (rx_strobe[port])
    );

    dnd_tb_tx #(
        .PORT(port)
    ) u_tx (
        .clk       (clk),
        .rst_n     (rst_n),
        .tx_valid  (tx_valid[port]),
        .tx_channel(tx_channel[port]),
        .tx_payload(tx_payload[port]),
        .tx_launch (tx_launch[port]),
        .tx_commit (tx_commit[port]),
        .tx_refuse (tx_refuse[port]),
        .time_valid(time_valid),
        .time_sec  (time_sec),
        .time_ns   (time_ns),
        .time_cycle(time_cycle)
    );
  end

  dnd_tb_axi #(
      .ADDR_W(AXI_ADDR_W)
  ) u_axi (
      .clk    (clk),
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

  dnd_top #(
      .NUM_PORTS (NUM_PORTS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_valid     (rx_valid),
      .rx_channel   (rx_channel),
      .rx_payload   (rx_payload),
      .rx_error     (rx_error),
      .rx_strobe    (rx_strobe),
      .tx_valid     (tx_valid),
      .tx_channel   (tx_channel),
      .tx_payload   (tx_payload),
      .tx_launch    (tx_launch),
      .tx_commit    (tx_commit),
      .tx_refuse    (tx_refuse),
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
      .time_valid   (time_valid),
      .time_sec     (time_sec),
      .time_ns      (time_ns),
      .time_frac    (time_frac),
      .time_cycle   (time_cycle),
      .pps          (pps),
      .tick         (tick),
      .irq          (irq)
  );

  // Egress scheduler on the same clock and reset, with idle queues and ready links
  logic [EGRESS_PORTS-1:0][NUM_VCS-1:0]                  head_valid = '0;
  logic [EGRESS_PORTS-1:0][NUM_VCS-1:0][FRAME_LEN_W-1:0] head_len = '0;
  logic [EGRESS_PORTS-1:0][NUM_VCS-1:0]                  next_valid = '0;
  logic [EGRESS_PORTS-1:0][NUM_VCS-1:0][FRAME_LEN_W-1:0] next_len = '0;
  logic [EGRESS_PORTS-1:0]                               link_ready = '1;
  logic [EGRESS_PORTS-1:0]                               link_done = '0;
  logic [EGRESS_PORTS-1:0][RATE_W-1:0]                   link_rate = '0;
  logic [EGRESS_PORTS-1:0]                               grant_valid;
  logic [EGRESS_PORTS-1:0][VC_W-1:0]                     grant_vc;
  logic [EGRESS_PORTS-1:0]                               grant_drop;
  logic [EGRESS_PORTS-1:0][NUM_VCS-1:0]                  gate_mask;
  logic                                                  egress_irq;

  logic                     e_axi_awvalid;
  logic                     e_axi_awready;
  logic [EGRESS_ADDR_W-1:0] e_axi_awaddr;
  logic [              2:0] e_axi_awprot;
  logic                     e_axi_wvalid;
  logic                     e_axi_wready;
  logic [             31:0] e_axi_wdata;
  logic [              3:0] e_axi_wstrb;
  logic                     e_axi_bvalid;
  logic                     e_axi_bready;
  logic [              1:0] e_axi_bresp;
  logic                     e_axi_arvalid;
  logic                     e_axi_arready;
  logic [EGRESS_ADDR_W-1:0] e_axi_araddr;
  logic [              2:0] e_axi_arprot;
  logic                     e_axi_rvalid;
  logic                     e_axi_rready;
  logic [             31:0] e_axi_rdata;
  logic [              1:0] e_axi_rresp;

  dnd_tb_axi #(
      .ADDR_W(EGRESS_ADDR_W)
  ) u_egress_axi (
      .clk    (clk),
      .awvalid(e_axi_awvalid),
      .awready(e_axi_awready),
      .awaddr (e_axi_awaddr),
      .awprot (e_axi_awprot),
      .wvalid (e_axi_wvalid),
      .wready (e_axi_wready),
      .wdata  (e_axi_wdata),
      .wstrb  (e_axi_wstrb),
      .bvalid (e_axi_bvalid),
      .bready (e_axi_bready),
      .bresp  (e_axi_bresp),
      .arvalid(e_axi_arvalid),
      .arready(e_axi_arready),
      .araddr (e_axi_araddr),
      .arprot (e_axi_arprot),
      .rvalid (e_axi_rvalid),
      .rready (e_axi_rready),
      .rdata  (e_axi_rdata),
      .rresp  (e_axi_rresp)
  );

  dnd_egress_top #(
      .NUM_PORTS (EGRESS_PORTS),
      .NUM_VCS   (NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
  ) u_egress (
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
      .s_axi_awvalid(e_axi_awvalid),
      .s_axi_awready(e_axi_awready),
      .s_axi_awaddr (e_axi_awaddr),
      .s_axi_awprot (e_axi_awprot),
      .s_axi_wvalid (e_axi_wvalid),
      .s_axi_wready (e_axi_wready),
      .s_axi_wdata  (e_axi_wdata),
      .s_axi_wstrb  (e_axi_wstrb),
      .s_axi_bvalid (e_axi_bvalid),
      .s_axi_bready (e_axi_bready),
      .s_axi_bresp  (e_axi_bresp),
      .s_axi_arvalid(e_axi_arvalid),
      .s_axi_arready(e_axi_arready),
      .s_axi_araddr (e_axi_araddr),
      .s_axi_arprot (e_axi_arprot),
      .s_axi_rvalid (e_axi_rvalid),
      .s_axi_rready (e_axi_rready),
      .s_axi_rdata  (e_axi_rdata),
      .s_axi_rresp  (e_axi_rresp),
      .irq          (egress_irq)
  );

  // Idle queues get no grant
  int grants_seen = 0;

  always @(negedge clk) begin
    if (rst_n && grant_valid != '0) begin
      grants_seen++;
      if (grants_seen <= 10) $error("cycle %0d: grant_valid %b with idle queues", cycle, grant_valid);
    end
  end

  `include "egress_system_tests.svh"

endmodule
