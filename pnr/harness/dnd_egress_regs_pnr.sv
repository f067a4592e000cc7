// Layout harness of dnd_egress_regs with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_egress_regs_pnr
  import dnd_egress_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    parameter int NUM_VCS = MAX_VCS,
    parameter int LIST_DEPTH = MAX_LIST_DEPTH
) (
    input logic clk,
    input logic rst,
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [ 2:0] s_axi_awprot,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    input logic [ 31:0] s_axi_wdata,
    input logic [ 3:0] s_axi_wstrb,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [ 2:0] s_axi_arprot,
    output logic s_axi_rvalid,
    input logic s_axi_rready,
    output logic [ 31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic irq,
    output logic port_cfg_enable [NUM_PORTS],
    output logic        [  MASK_W-1:0] port_cfg_safe_mask [NUM_PORTS],
    output bank_param_t port_cfg_bank [NUM_PORTS] [NUM_BANKS],
    output logic        [    NS_W-1:0] port_cfg_change_ns [NUM_PORTS],
    output logic port_cfg_commit_req [NUM_PORTS],
    output logic port_cfg_cancel_req [NUM_PORTS],
    input logic port_cfg_run_bank [NUM_PORTS],
    input port_mode_e port_cfg_mode [NUM_PORTS],
    input logic        [ ENTRY_W-1:0] port_cfg_entry [NUM_PORTS],
    input logic port_cfg_pending [NUM_PORTS],
    input logic port_cfg_swap [NUM_PORTS],
    input logic port_cfg_jump [NUM_PORTS],
    input logic port_cfg_checking [NUM_PORTS],
    input logic port_cfg_refused [NUM_PORTS],
    input logic port_cfg_short_valid [NUM_PORTS],
    input logic        [LENGTH_W-1:0] port_cfg_short_count [NUM_PORTS],
    output logic [BYTE_TIME_W-1:0] sel_cfg_byte_time [NUM_PORTS] [NUM_RATES],
    output logic [ OVERHEAD_W-1:0] sel_cfg_overhead [NUM_PORTS],
    output logic [ PRIORITY_W-1:0] sel_cfg_vc_priority [NUM_PORTS] [  NUM_VCS],
    input logic [    NUM_VCS-1:0] sel_cfg_granted [NUM_PORTS],
    input logic sel_cfg_drop [NUM_PORTS],
    input logic sel_cfg_overrun [NUM_PORTS],
    output logic     [SEC_W-1:0] sample_change_sec [NUM_PORTS],
    output logic host_req [NUM_PORTS],
    output logic host_we [NUM_PORTS],
    output logic [(1 + $clog2(LIST_DEPTH))-1:0] host_addr [NUM_PORTS],
    output logic [(ENTRY_BITS)-1:0] host_wdata [NUM_PORTS],
    input logic host_gnt [NUM_PORTS],
    input logic host_rvalid [NUM_PORTS],
    input logic [(ENTRY_BITS)-1:0] host_rdata [NUM_PORTS]
);

  dnd_egress_port_cfg_if port_cfg [NUM_PORTS]();
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_enable
    assign port_cfg_enable[index] = port_cfg[index].enable;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_safe_mask
    assign port_cfg_safe_mask[index] = port_cfg[index].safe_mask;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_bank
    assign port_cfg_bank[index] = port_cfg[index].bank;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_change_ns
    assign port_cfg_change_ns[index] = port_cfg[index].change_ns;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_commit_req
    assign port_cfg_commit_req[index] = port_cfg[index].commit_req;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_cancel_req
    assign port_cfg_cancel_req[index] = port_cfg[index].cancel_req;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_run_bank
    assign port_cfg[index].run_bank = port_cfg_run_bank[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_mode
    assign port_cfg[index].mode = port_cfg_mode[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_entry
    assign port_cfg[index].entry = port_cfg_entry[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_pending
    assign port_cfg[index].pending = port_cfg_pending[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_swap
    assign port_cfg[index].swap = port_cfg_swap[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_jump
    assign port_cfg[index].jump = port_cfg_jump[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_checking
    assign port_cfg[index].checking = port_cfg_checking[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_refused
    assign port_cfg[index].refused = port_cfg_refused[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_short_valid
    assign port_cfg[index].short_valid = port_cfg_short_valid[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port_cfg_short_count
    assign port_cfg[index].short_count = port_cfg_short_count[index];
  end

  dnd_egress_sel_cfg_if #(
      .NUM_VCS(NUM_VCS)
  ) sel_cfg [NUM_PORTS]();
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_sel_cfg_byte_time
    assign sel_cfg_byte_time[index] = sel_cfg[index].byte_time;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_sel_cfg_overhead
    assign sel_cfg_overhead[index] = sel_cfg[index].overhead;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_sel_cfg_vc_priority
    assign sel_cfg_vc_priority[index] = sel_cfg[index].vc_priority;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_sel_cfg_granted
    assign sel_cfg[index].granted = sel_cfg_granted[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_sel_cfg_drop
    assign sel_cfg[index].drop = sel_cfg_drop[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_sel_cfg_overrun
    assign sel_cfg[index].overrun = sel_cfg_overrun[index];
  end

  dnd_egress_sample_if #(
      .NUM_PORTS(NUM_PORTS)
  ) sample ();
  assign sample_change_sec = sample.change_sec;

  dnd_egress_mem_if #(
      .ADDR_W(1 + $clog2(LIST_DEPTH)),
      .DATA_W(ENTRY_BITS)
  ) host [NUM_PORTS]();
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_host_req
    assign host_req[index] = host[index].req;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_host_we
    assign host_we[index] = host[index].we;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_host_addr
    assign host_addr[index] = host[index].addr;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_host_wdata
    assign host_wdata[index] = host[index].wdata;
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_host_gnt
    assign host[index].gnt = host_gnt[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_host_rvalid
    assign host[index].rvalid = host_rvalid[index];
  end
  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_host_rdata
    assign host[index].rdata = host_rdata[index];
  end

  dnd_egress_regs #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_VCS(NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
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
      .port_cfg(port_cfg),
      .sel_cfg(sel_cfg),
      .sample(sample.regs),
      .host(host)
  );

endmodule
