// Time-aware egress scheduler. Every port runs a gate control list on the time bus of
// Dornoch-DPLL, and its frame selector grants the head of one virtual channel at a time
// when the channel's gate is open and the frame ends before the gate closes. Lists are
// edited in a second bank and swap in at a programmed change time.
module dnd_egress_top #(
    parameter int NUM_PORTS  = 8,
    parameter int NUM_VCS    = 8,
    parameter int LIST_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    // Time bus of Dornoch-DPLL
    input logic                                  time_valid,
    input logic [     dnd_egress_pkg::SEC_W-1:0] time_sec,
    input logic [dnd_egress_pkg::NS_FIELD_W-1:0] time_ns,

    // VC queue heads
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]                                  head_valid,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][dnd_egress_pkg::FRAME_LEN_W-1:0] head_len,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]                                  next_valid,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][dnd_egress_pkg::FRAME_LEN_W-1:0] next_len,

    // Grants
    output logic [NUM_PORTS-1:0]                           grant_valid,
    output logic [NUM_PORTS-1:0][dnd_egress_pkg::VC_W-1:0] grant_vc,
    output logic [NUM_PORTS-1:0]                           grant_drop,

    // Links
    input logic [NUM_PORTS-1:0]                             link_ready,
    input logic [NUM_PORTS-1:0]                             link_done,
    input logic [NUM_PORTS-1:0][dnd_egress_pkg::RATE_W-1:0] link_rate,

    // Gates
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] gate_mask,

    // AXI4-Lite slave
    input  logic                                  s_axi_awvalid,
    output logic                                  s_axi_awready,
    input  logic [dnd_egress_pkg::AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [                           2:0] s_axi_awprot,
    input  logic                                  s_axi_wvalid,
    output logic                                  s_axi_wready,
    input  logic [                          31:0] s_axi_wdata,
    input  logic [                           3:0] s_axi_wstrb,
    output logic                                  s_axi_bvalid,
    input  logic                                  s_axi_bready,
    output logic [                           1:0] s_axi_bresp,
    input  logic                                  s_axi_arvalid,
    output logic                                  s_axi_arready,
    input  logic [dnd_egress_pkg::AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [                           2:0] s_axi_arprot,
    output logic                                  s_axi_rvalid,
    input  logic                                  s_axi_rready,
    output logic [                          31:0] s_axi_rdata,
    output logic [                           1:0] s_axi_rresp,
    output logic                                  irq
);

  import dnd_egress_pkg::*;

  localparam bit PORTS_OK = NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS
      && (NUM_PORTS & (NUM_PORTS - 1)) == 0;
  localparam bit VCS_OK = NUM_VCS >= 2 && NUM_VCS <= MAX_VCS && (NUM_VCS & (NUM_VCS - 1)) == 0;
  localparam bit DEPTH_OK = LIST_DEPTH >= 4 && LIST_DEPTH <= MAX_LIST_DEPTH
      && (LIST_DEPTH & (LIST_DEPTH - 1)) == 0;

  if (!PORTS_OK || !VCS_OK || !DEPTH_OK) begin : g_bad_size
    $error(
        "dnd_egress_top: NUM_PORTS and NUM_VCS must be powers of two from 2 to 8, LIST_DEPTH from 4 to 64"
    );
  end

  localparam int LIST_WORDS = LIST_DEPTH / 2;
  localparam int LIST_ADDR_W = 1 + $clog2(LIST_WORDS);
  localparam int TABLE_ADDR_W = 1 + $clog2(LIST_DEPTH);
  localparam int TABLE_W = NUM_VCS * RUN_W;
  localparam int HOST_ADDR_W = 1 + $clog2(LIST_DEPTH);
  localparam int NUM_CLIENTS = 3 * NUM_PORTS;

  logic rst;

  dnd_egress_sample_if #(.NUM_PORTS(NUM_PORTS)) sample ();
  dnd_egress_rem_if rem[NUM_CLIENTS] ();
  dnd_egress_port_cfg_if port_cfg[NUM_PORTS] ();
  dnd_egress_commit_if #(.NUM_VCS(NUM_VCS)) commit[NUM_PORTS] ();
  dnd_egress_gate_if #(.NUM_VCS(NUM_VCS)) gates[NUM_PORTS] ();
  dnd_egress_sel_cfg_if #(.NUM_VCS(NUM_VCS)) sel_cfg[NUM_PORTS] ();
  dnd_egress_mem_if #(
      .ADDR_W(LIST_ADDR_W),
      .DATA_W(LIST_WORD_W)
  ) engine_rd[NUM_PORTS] ();
  dnd_egress_mem_if #(
      .ADDR_W(LIST_ADDR_W),
      .DATA_W(LIST_WORD_W)
  ) pass_rd[NUM_PORTS] ();
  dnd_egress_mem_if #(
      .ADDR_W(HOST_ADDR_W),
      .DATA_W(ENTRY_BITS)
  ) host[NUM_PORTS] ();
  dnd_egress_mem_if #(
      .ADDR_W(TABLE_ADDR_W),
      .DATA_W(TABLE_W)
  ) table_wr[NUM_PORTS] ();
  dnd_egress_mem_if #(
      .ADDR_W(TABLE_ADDR_W),
      .DATA_W(TABLE_W)
  ) table_rd[NUM_PORTS] ();

  // Reset
  dnd_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n_in(rst_n),
      .rst     (rst)
  );

  // Time front end and the shared remainder unit
  dnd_egress_time #(
      .NUM_PORTS(NUM_PORTS)
  ) u_time (
      .clk       (clk),
      .rst       (rst),
      .time_valid(time_valid),
      .time_sec  (time_sec),
      .time_ns   (time_ns),
      .sample    (sample.time_unit)
  );

  dnd_egress_remainder #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_remainder (
      .clk    (clk),
      .rst    (rst),
      .clients(rem)
  );

  // Ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic selector_grant;

    dnd_egress_port #(
        .PORT_INDEX(port),
        .NUM_PORTS (NUM_PORTS),
        .NUM_VCS   (NUM_VCS),
        .LIST_DEPTH(LIST_DEPTH)
    ) u_port (
        .clk     (clk),
        .rst     (rst),
        .sample  (sample.port),
        .cfg     (port_cfg[port].port),
        .commit  (commit[port].port),
        .rem_run (rem[3*port].client),
        .rem_pend(rem[3*port+1].client),
        .list_rd (engine_rd[port].client),
        .table_rd(table_rd[port].client),
        .gate    (gates[port].port)
    );

    dnd_egress_commit #(
        .NUM_VCS   (NUM_VCS),
        .LIST_DEPTH(LIST_DEPTH)
    ) u_commit (
        .clk     (clk),
        .rst     (rst),
        .cfg     (port_cfg[port].commit),
        .rem     (rem[3*port+2].client),
        .list_rd (pass_rd[port].client),
        .table_wr(table_wr[port].client),
        .out     (commit[port].commit)
    );

    dnd_egress_list_ram #(
        .NUM_VCS   (NUM_VCS),
        .LIST_DEPTH(LIST_DEPTH)
    ) u_list_ram (
        .clk     (clk),
        .rst     (rst),
        .engine  (engine_rd[port].server),
        .pass    (pass_rd[port].server),
        .host    (host[port].server),
        .table_wr(table_wr[port].server),
        .table_rd(table_rd[port].server)
    );

    dnd_egress_selector #(
        .NUM_VCS(NUM_VCS)
    ) u_selector (
        .clk        (clk),
        .rst        (rst),
        .head_valid (head_valid[port]),
        .head_len   (head_len[port]),
        .next_valid (next_valid[port]),
        .next_len   (next_len[port]),
        .grant_valid(selector_grant),
        .grant_vc   (grant_vc[port]),
        .grant_drop (grant_drop[port]),
        .link_ready (link_ready[port]),
        .link_done  (link_done[port]),
        .link_rate  (link_rate[port]),
        .gate       (gates[port].selector),
        .cfg        (sel_cfg[port].selector)
    );

    // Gates show closed and no grant goes out from the moment rst_n falls
    assign grant_valid[port] = selector_grant && !rst;
    assign gate_mask[port]   = gates[port].gate & {NUM_VCS{!rst}};
  end

  // Registers
  dnd_egress_regs #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_VCS   (NUM_VCS),
      .LIST_DEPTH(LIST_DEPTH)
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
      .irq          (irq),
      .port_cfg     (port_cfg),
      .sel_cfg      (sel_cfg),
      .sample       (sample.regs),
      .host         (host)
  );

endmodule
