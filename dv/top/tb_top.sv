// Top-level testbench of dnd_top
`ifdef DND_BUILD_NODRIFT
`define DND_TB_DRIFT_EN 1'b0
`else
`define DND_TB_DRIFT_EN 1'b1
`endif

`ifdef DND_BUILD_NOREGEN
`define DND_TB_REGEN_EN 1'b0
`else
`define DND_TB_REGEN_EN 1'b1
`endif

module tb_top #(
    parameter int NUM_PORTS = 8,
    parameter bit DRIFT_EN  = `DND_TB_DRIFT_EN,
    parameter bit REGEN_EN  = `DND_TB_REGEN_EN
);

  import dnd_pkg::*;
  import dnd_tb_pkg::*;

  localparam int AXI_ADDR_W = 12;

  // Clock, cycle count and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint cycle_limit = 1_000_000;

  always #HALF_PERIOD clk = ~clk;

  // rst_n falls at time zero in the NBA region, once every process waits on its event
  // control, so the synchronizer clears before the first clock edge even when the logic
  // starts from random values. Starting low would give it no edge to see.
  initial rst_n <= 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog, looked at every 4,096 cycles
  initial begin
    forever begin
      #(HALF_PERIOD * 2 * 4096);
      if (cycle >= cycle_limit) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: no end after %0d cycles", cycle_limit);
      end
    end
  end

  // Receive side: link models, plus direct drive for exact reset cases
  logic [ NUM_PORTS-1:0]                link_valid;
  logic [ NUM_PORTS-1:0][   CHAN_W-1:0] link_channel;
  logic [ NUM_PORTS-1:0][PAYLOAD_W-1:0] link_payload;
  logic [ NUM_PORTS-1:0]                link_error;
  logic [ NUM_PORTS-1:0]                link_strobe;

  logic [ NUM_PORTS-1:0]                direct_valid = '0;
  logic [ NUM_PORTS-1:0]                direct_strobe = '0;
  logic [ PAYLOAD_W-1:0]                direct_payload = '0;
  logic [    CHAN_W-1:0]                direct_channel = '0;

  logic [ NUM_PORTS-1:0]                rx_valid;
  logic [ NUM_PORTS-1:0][   CHAN_W-1:0] rx_channel;
  logic [ NUM_PORTS-1:0][PAYLOAD_W-1:0] rx_payload;
  logic [ NUM_PORTS-1:0]                rx_error;
  logic [ NUM_PORTS-1:0]                rx_strobe;

  // Transmit side
  logic [ NUM_PORTS-1:0]                tx_valid;
  logic [ NUM_PORTS-1:0][   CHAN_W-1:0] tx_channel;
  logic [ NUM_PORTS-1:0][PAYLOAD_W-1:0] tx_payload;
  logic [ NUM_PORTS-1:0][  CYCLE_W-1:0] tx_launch;
  logic [ NUM_PORTS-1:0]                tx_commit;
  logic [ NUM_PORTS-1:0]                tx_refuse;

  // AXI4-Lite
  logic                                 s_axi_awvalid;
  logic                                 s_axi_awready;
  logic [AXI_ADDR_W-1:0]                s_axi_awaddr;
  logic [           2:0]                s_axi_awprot;
  logic                                 s_axi_wvalid;
  logic                                 s_axi_wready;
  logic [          31:0]                s_axi_wdata;
  logic [           3:0]                s_axi_wstrb;
  logic                                 s_axi_bvalid;
  logic                                 s_axi_bready;
  logic [           1:0]                s_axi_bresp;
  logic                                 s_axi_arvalid;
  logic                                 s_axi_arready;
  logic [AXI_ADDR_W-1:0]                s_axi_araddr;
  logic [           2:0]                s_axi_arprot;
  logic                                 s_axi_rvalid;
  logic                                 s_axi_rready;
  logic [          31:0]                s_axi_rdata;
  logic [           1:0]                s_axi_rresp;

  // Time outputs
  logic                                 time_valid;
  logic [     SEC_W-1:0]                time_sec;
  logic [ TIME_NS_W-1:0]                time_ns;
  logic [BUS_FRAC_W-1:0]                time_frac;
  logic [   CYCLE_W-1:0]                time_cycle;
  logic                                 pps;
  logic                                 tick;
  logic                                 irq;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    dnd_tb_link #(
        .PORT(port)
    ) u_link (
        .clk       (clk),
        .cycle     (cycle),
        .rx_valid  (link_valid[port]),
        .rx_channel(link_channel[port]),
        .rx_payload(link_payload[port]),
        .rx_error  (link_error[port]),
        .rx_strobe (link_strobe[port])
    );

    assign rx_valid[port]   = link_valid[port] | direct_valid[port];
    assign rx_strobe[port]  = link_strobe[port] | direct_strobe[port];
    assign rx_channel[port] = direct_valid[port] ? direct_channel : link_channel[port];
    assign rx_payload[port] = direct_valid[port] ? direct_payload : link_payload[port];
    assign rx_error[port]   = link_error[port] & ~direct_valid[port];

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
      .DRIFT_EN  (DRIFT_EN),
      .REGEN_EN  (REGEN_EN),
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

  dnd_tb_trace #(
      .NUM_PORTS(NUM_PORTS)
  ) u_trace (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // Reset as the logic sees it: from the first edge with rst_n low to the third rising
  // edge after rst_n rises
  bit logic_in_reset = 1'b0;
  int release_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      logic_in_reset <= 1'b1;
      release_edges  <= 0;
    end else if (logic_in_reset) begin
      release_edges <= release_edges + 1;
      if (release_edges == 2) logic_in_reset <= 1'b0;
    end
  end

  // Nothing may be accepted or offered while the logic is in reset
  longint reset_cycles = 0;
  int reset_violations = 0;

  always @(negedge clk) begin
    if (logic_in_reset) begin
      reset_cycles++;
      if (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid) begin
        reset_violations++;
        $error("cycle %0d: AXI ready or response high in reset (aw %b w %b ar %b b %b r %b)",
               cycle, s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid);
      end
      if (tx_valid != '0 || time_valid || pps || tick || irq) begin
        reset_violations++;
        $error("cycle %0d: output high in reset (tx_valid %b time_valid %b pps %b tick %b irq %b)",
               cycle, tx_valid, time_valid, pps, tick, irq);
      end
    end
  end

  // Strobe pairing of every receive port, from the ingress table, for the framing count
  // expected since the last release. The logic forgets every strobe while it is in reset.
  typedef enum int {
    PAIR_IDLE,
    PAIR_PENDING,
    PAIR_POISONED
  } pairing_e;

  pairing_e pairing[NUM_PORTS];
  int framing_expected[NUM_PORTS];

  always @(negedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (logic_in_reset) begin
        pairing[port] = PAIR_IDLE;
        framing_expected[port] = 0;
      end else if (rx_valid[port] || rx_strobe[port]) begin
        case (pairing[port])
          PAIR_IDLE: begin
            if (!rx_strobe[port]) framing_expected[port]++;
            else if (!rx_valid[port]) pairing[port] = PAIR_PENDING;
          end
          PAIR_PENDING: begin
            if (!rx_valid[port]) begin
              framing_expected[port]++;
              pairing[port] = PAIR_POISONED;
            end else if (!rx_strobe[port]) begin
              pairing[port] = PAIR_IDLE;
            end
          end
          default: begin
            framing_expected[port]++;
            if (!rx_strobe[port]) pairing[port] = PAIR_IDLE;
            else if (rx_valid[port]) pairing[port] = PAIR_PENDING;
          end
        endcase
      end
    end
  end

  // The nanoseconds of a valid time bus stay below 10^9, so the two upper bits read zero
  longint bus_cycles = 0;
  int bus_violations = 0;

  always @(negedge clk) begin
    if (time_valid) begin
      bus_cycles++;
      if (time_ns[TIME_NS_W-1:TIME_NS_W-2] != 2'b00 || time_ns >= TIME_NS_W'(1_000_000_000)) begin
        bus_violations++;
        if (bus_violations <= 10) $error("cycle %0d: time_ns reads 0x%08x", cycle, time_ns);
      end
    end
  end

  // Without the regenerator every transmit output stays zero
  int idle_violations = 0;

  if (!REGEN_EN) begin : g_idle_check
    always @(tx_valid, tx_channel, tx_payload, tx_launch) begin
      if (tx_valid != '0 || tx_channel != '0 || tx_payload != '0 || tx_launch != '0) begin
        idle_violations++;
        $error("cycle %0d: transmit outputs not idle without the regenerator", cycle);
      end
    end
  end

  `include "dnd_tb_tests.svh"
  `include "dnd_tb_reset_async.svh"
  `include "dnd_tb_value_tests.svh"
  `include "dnd_tb_buildout_tests.svh"
  `include "dnd_tb_servo_tests.svh"
  `include "dnd_tb_warmup_tests.svh"
  `include "dnd_tb_lock_tests.svh"
  `include "dnd_tb_standby_tests.svh"

endmodule
