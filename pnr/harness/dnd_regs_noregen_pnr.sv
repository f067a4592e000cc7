// Layout harness of dnd_regs with its interface ports brought out flat.
// Parameters of the noregen build: REGEN_EN = 0.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_regs_noregen_pnr
  import dnd_pkg::*;
  import dnd_regs_pkg::*;
#(
    parameter int NUM_PORTS  = dnd_pkg::NUM_PORTS,
    parameter bit DRIFT_EN   = 1'b1,
    parameter bit REGEN_EN   = 0,
    parameter int AXI_ADDR_W = 12,
    parameter int COUNTER_W  = 32
) (
    input logic clk,
    input logic rst,
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [2:0] s_axi_awprot,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    input logic [31:0] s_axi_wdata,
    input logic [3:0] s_axi_wstrb,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    output logic [1:0] s_axi_bresp,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [2:0] s_axi_arprot,
    output logic s_axi_rvalid,
    input logic s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic irq,
    input logic bus_valid,
    input time_t bus_now,
    input logic [CYCLE_W-1:0] bus_cycle,
    input logic [FREQ_W-1:0] bus_freq,
    input logic [EPOCH_W-1:0] bus_epoch,
    input logic bus_step_valid,
    input step_t bus_step,
    input logic sel_upd_valid,
    input logic [PORT_W-1:0] sel_upd_port,
    input logic sel_upd_live,
    input logic [QUAL_W-1:0] sel_upd_quality,
    input logic [ID_W-1:0] sel_upd_identity,
    input logic sel_commit,
    input logic sel_deselect,
    input logic sel_prop_valid,
    input logic [PORT_W-1:0] sel_prop_port,
    input logic sel_sel_valid,
    input logic [PORT_W-1:0] sel_sel_port,
    input port_state_e sel_state[NUM_PORTS],
    input logic [QUAL_W-1:0] sel_quality[NUM_PORTS],
    input logic [NUM_PORTS-1:0] sel_window_clear,
    input logic [NUM_PORTS-1:0] sel_babbling,
    output port_cfg_t csr_port_cfg[NUM_PORTS],
    output loop_cfg_t csr_loop_cfg,
    output gate_cfg_t csr_gate_cfg,
    output hold_cfg_t csr_hold_cfg,
    output sel_cfg_t csr_sel_cfg,
    output tick_cfg_t csr_tick_cfg,
    output regen_cfg_t csr_regen_cfg,
    output sw_cmd_t csr_sw_cmd,
    input logic csr_sw_step_busy,
    input rx_events_t csr_rx_events[NUM_PORTS],
    input servo_events_t csr_servo_events,
    input loop_mode_e csr_mode,
    input logic csr_src_valid,
    input logic [PORT_W-1:0] csr_src_port,
    input pbo_t csr_pbo,
    input logic [QUAL_W-1:0] csr_own_quality,
    input logic [5:0] csr_hold_fill,
    input logic [NUM_PORTS-1:0] csr_port_failed,
    input logic csr_tx_sent,
    input logic [NUM_PORTS-1:0] csr_tx_commit,
    input logic [NUM_PORTS-1:0] csr_tx_refuse
);

  dnd_time_bus_if bus ();
  assign bus.valid = bus_valid;
  assign bus.now = bus_now;
  assign bus.cycle = bus_cycle;
  assign bus.freq = bus_freq;
  assign bus.epoch = bus_epoch;
  assign bus.step_valid = bus_step_valid;
  assign bus.step = bus_step;

  dnd_sel_if #(.NUM_PORTS(NUM_PORTS)) sel ();
  assign sel.upd_valid = sel_upd_valid;
  assign sel.upd_port = sel_upd_port;
  assign sel.upd_live = sel_upd_live;
  assign sel.upd_quality = sel_upd_quality;
  assign sel.upd_identity = sel_upd_identity;
  assign sel.commit = sel_commit;
  assign sel.deselect = sel_deselect;
  assign sel.prop_valid = sel_prop_valid;
  assign sel.prop_port = sel_prop_port;
  assign sel.sel_valid = sel_sel_valid;
  assign sel.sel_port = sel_sel_port;
  assign sel.state = sel_state;
  assign sel.quality = sel_quality;
  assign sel.window_clear = sel_window_clear;
  assign sel.babbling = sel_babbling;

  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  assign csr_port_cfg = csr.port_cfg;
  assign csr_loop_cfg = csr.loop_cfg;
  assign csr_gate_cfg = csr.gate_cfg;
  assign csr_hold_cfg = csr.hold_cfg;
  assign csr_sel_cfg = csr.sel_cfg;
  assign csr_tick_cfg = csr.tick_cfg;
  assign csr_regen_cfg = csr.regen_cfg;
  assign csr_sw_cmd = csr.sw_cmd;
  assign csr.sw_step_busy = csr_sw_step_busy;
  assign csr.rx_events = csr_rx_events;
  assign csr.servo_events = csr_servo_events;
  assign csr.mode = csr_mode;
  assign csr.src_valid = csr_src_valid;
  assign csr.src_port = csr_src_port;
  assign csr.pbo = csr_pbo;
  assign csr.own_quality = csr_own_quality;
  assign csr.hold_fill = csr_hold_fill;
  assign csr.port_failed = csr_port_failed;
  assign csr.tx_sent = csr_tx_sent;
  assign csr.tx_commit = csr_tx_commit;
  assign csr.tx_refuse = csr_tx_refuse;

  dnd_regs #(
      .NUM_PORTS (NUM_PORTS),
      .DRIFT_EN  (DRIFT_EN),
      .REGEN_EN  (REGEN_EN),
      .AXI_ADDR_W(AXI_ADDR_W),
      .COUNTER_W (COUNTER_W)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .irq(irq),
      .bus(bus.user),
      .sel(sel.monitor),
      .csr(csr.regs)
  );

endmodule
