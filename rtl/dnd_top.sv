// Dornoch-DPLL time-distribution engine. A receive path per port (eight in the shipped
// build) timestamps and screens time broadcasts into a merge queue; the servo turns them
// into frequency words and steps for the time counter, and the regenerator sends our own
// time on every transmit port.
module dnd_top #(
    parameter int NUM_PORTS  = 8,
    parameter bit DRIFT_EN   = 1'b1,
    parameter bit REGEN_EN   = 1'b1,
    parameter int AXI_ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Receive ports
    input logic [NUM_PORTS-1:0]                         rx_valid,
    input logic [NUM_PORTS-1:0][   dnd_pkg::CHAN_W-1:0] rx_channel,
    input logic [NUM_PORTS-1:0][dnd_pkg::PAYLOAD_W-1:0] rx_payload,
    input logic [NUM_PORTS-1:0]                         rx_error,
    input logic [NUM_PORTS-1:0]                         rx_strobe,

    // Transmit ports
    output logic [NUM_PORTS-1:0]                         tx_valid,
    output logic [NUM_PORTS-1:0][   dnd_pkg::CHAN_W-1:0] tx_channel,
    output logic [NUM_PORTS-1:0][dnd_pkg::PAYLOAD_W-1:0] tx_payload,
    output logic [NUM_PORTS-1:0][  dnd_pkg::CYCLE_W-1:0] tx_launch,
    input  logic [NUM_PORTS-1:0]                         tx_commit,
    input  logic [NUM_PORTS-1:0]                         tx_refuse,

    // AXI4-Lite slave
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [          31:0] s_axi_wdata,
    input  logic [           3:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           2:0] s_axi_arprot,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [          31:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,

    // Time outputs
    output logic                           time_valid,
    output logic [     dnd_pkg::SEC_W-1:0] time_sec,
    output logic [dnd_pkg::NS_FIELD_W-1:0] time_ns,
    output logic [dnd_pkg::BUS_FRAC_W-1:0] time_frac,
    output logic [   dnd_pkg::CYCLE_W-1:0] time_cycle,
    output logic                           pps,
    output logic                           tick,
    output logic                           irq
);

  import dnd_pkg::*;

  // The register map and the package types have room for the shipped eight ports
  if (NUM_PORTS < 2 || NUM_PORTS > dnd_pkg::NUM_PORTS || (NUM_PORTS & (NUM_PORTS - 1)) != 0)
  begin : g_bad_port_count
    $error("NUM_PORTS must be a power of two from 2 to %0d", dnd_pkg::NUM_PORTS);
  end

  logic rst;

  dnd_time_bus_if time_bus ();
  dnd_counter_ctl_if counter_ctl ();
  dnd_lock_if lock ();
  dnd_tick_if ticks ();
  dnd_rx_if rx_path[NUM_PORTS] ();
  dnd_queue_if queue ();
  dnd_sel_if #(.NUM_PORTS(NUM_PORTS)) sel ();
  dnd_pd_if pd ();
  dnd_gate_if gate ();
  dnd_loop_if loop ();
  dnd_hold_if hold ();
  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();

  // Reset
  dnd_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n_in(rst_n),
      .rst     (rst)
  );

  // Time base
  dnd_time_counter u_time_counter (
      .clk (clk),
      .rst (rst),
      .ctl (counter_ctl.counter),
      .lock(lock.counter),
      .bus (time_bus.counter)
  );

  dnd_tick_gen u_tick_gen (
      .clk  (clk),
      .rst  (rst),
      .bus  (time_bus.user),
      .csr  (csr.tick),
      .ticks(ticks.gen)
  );

  assign time_valid = time_bus.valid;
  assign time_sec   = time_bus.now.sec;
  assign time_ns    = NS_FIELD_W'(time_bus.now.ns);
  assign time_frac  = time_bus.now.frac[FRAC_W-1-:BUS_FRAC_W];
  assign time_cycle = time_bus.cycle;
  assign pps        = ticks.pps;
  assign tick       = ticks.tick;

  // Receive paths
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    dnd_ingress_port #(
        .PORT_ID(port)
    ) u_ingress_port (
        .clk         (clk),
        .rst         (rst),
        .rx_valid    (rx_valid[port]),
        .rx_channel  (rx_channel[port]),
        .rx_payload  (rx_payload[port]),
        .rx_error    (rx_error[port]),
        .rx_strobe   (rx_strobe[port]),
        .cfg         (csr.port_cfg[port]),
        .window_clear(sel.window_clear[port]),
        .babbling    (sel.babbling[port]),
        .events      (csr.rx_events[port]),
        .bus         (time_bus.user),
        .ticks       (ticks.user),
        .out         (rx_path[port].src)
    );
  end

  dnd_merge_queue #(
      .NUM_PORTS(NUM_PORTS)
  ) u_merge_queue (
      .clk(clk),
      .rst(rst),
      .bus(time_bus.user),
      .rx (rx_path),
      .out(queue.src)
  );

  // Servo and its units
  dnd_servo #(
      .NUM_PORTS(NUM_PORTS)
  ) u_servo (
      .clk  (clk),
      .rst  (rst),
      .bus  (time_bus.user),
      .ticks(ticks.user),
      .queue(queue.dst),
      .ctl  (counter_ctl.servo),
      .pd   (pd.servo),
      .gate (gate.servo),
      .loop (loop.servo),
      .hold (hold.servo),
      .sel  (sel.servo),
      .csr  (csr.servo)
  );

  dnd_phase_detector u_phase_detector (
      .clk(clk),
      .rst(rst),
      .pd (pd.detector)
  );

  dnd_outlier_gate #(
      .NUM_PORTS(NUM_PORTS)
  ) u_outlier_gate (
      .clk (clk),
      .rst (rst),
      .gate(gate.gate),
      .csr (csr.gate)
  );

  dnd_loop_filter u_loop_filter (
      .clk (clk),
      .rst (rst),
      .loop(loop.filter),
      .csr (csr.filter)
  );

  dnd_holdover #(
      .DRIFT_EN(DRIFT_EN)
  ) u_holdover (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks.user),
      .hold (hold.holdover),
      .csr  (csr.holdover)
  );

  dnd_source_select #(
      .NUM_PORTS(NUM_PORTS)
  ) u_source_select (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks.user),
      .sel  (sel.select),
      .csr  (csr.select)
  );

  // Regenerator, or idle transmit ports
  if (REGEN_EN) begin : g_regen
    dnd_regenerator #(
        .NUM_PORTS(NUM_PORTS)
    ) u_regenerator (
        .clk       (clk),
        .rst       (rst),
        .bus       (time_bus.user),
        .ticks     (ticks.user),
        .lock      (lock.regen),
        .csr       (csr.regen),
        .tx_valid  (tx_valid),
        .tx_channel(tx_channel),
        .tx_payload(tx_payload),
        .tx_launch (tx_launch),
        .tx_commit (tx_commit),
        .tx_refuse (tx_refuse)
    );
  end else begin : g_no_regen
    assign tx_valid      = '0;
    assign tx_channel    = '0;
    assign tx_payload    = '0;
    assign tx_launch     = '0;
    assign lock.req      = 1'b0;
    assign csr.tx_sent   = 1'b0;
    assign csr.tx_commit = '0;
    assign csr.tx_refuse = '0;

    // Without the regenerator the link answers, the lock grant and the grid go nowhere
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_regen;
    assign unused_regen = ^{
        tx_commit,
        tx_refuse,
        lock.grant,
        lock.snap_time,
        lock.snap_freq,
        lock.snap_cycle,
        ticks.grid,
        csr.regen_cfg
    };
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Registers
  dnd_regs #(
      .NUM_PORTS (NUM_PORTS),
      .DRIFT_EN  (DRIFT_EN),
      .REGEN_EN  (REGEN_EN),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_regs (
      .clk          (clk),
      .rst          (rst),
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
      .bus          (time_bus.user),
      .sel          (sel.monitor),
      .csr          (csr.regs),
      .irq          (irq)
  );

endmodule
