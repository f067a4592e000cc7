// Formal harness: no grant on a VC whose gate is closed, at the outputs of the top at two
// ports and two VCs
module egress_gate_top_harness
  import dnd_egress_pkg::*;
#(
    parameter int PORTS = 2,
    parameter int VCS   = 2,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                  time_valid,
    input logic [     SEC_W-1:0] time_sec,
    input logic [NS_FIELD_W-1:0] time_ns,

    input logic [PORTS-1:0][VCS-1:0]                  head_valid,
    input logic [PORTS-1:0][VCS-1:0][FRAME_LEN_W-1:0] head_len,
    input logic [PORTS-1:0][VCS-1:0]                  next_valid,
    input logic [PORTS-1:0][VCS-1:0][FRAME_LEN_W-1:0] next_len,

    input logic [PORTS-1:0]             link_ready,
    input logic [PORTS-1:0]             link_done,
    input logic [PORTS-1:0][RATE_W-1:0] link_rate,

    input logic                  s_axi_awvalid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [           2:0] s_axi_awprot,
    input logic                  s_axi_wvalid,
    input logic [          31:0] s_axi_wdata,
    input logic [           3:0] s_axi_wstrb,
    input logic                  s_axi_bready,
    input logic                  s_axi_arvalid,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [           2:0] s_axi_arprot,
    input logic                  s_axi_rready
);

  logic [PORTS-1:0]           grant_valid;
  logic [PORTS-1:0][VC_W-1:0] grant_vc;
  logic [PORTS-1:0]           grant_drop;
  logic [PORTS-1:0][ VCS-1:0] gate_mask;

  dnd_egress_top #(
      .NUM_PORTS (PORTS),
      .NUM_VCS   (VCS),
      .LIST_DEPTH(DEPTH)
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
      .s_axi_awready(),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .irq          ()
  );

  // Reset in the first cycle, free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // A grant names an existing VC whose gate is open at gate_mask in the grant cycle, and
  // its link is ready
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      if (grant_valid[p] && !grant_drop[p]) begin
        assert (int'(grant_vc[p]) < VCS);
        assert (gate_mask[p][grant_vc[p][$clog2(VCS)-1:0]]);
        assert (link_ready[p]);
      end
    end
  end

  // A grant at the outputs after reset
  always_comb begin
    if (started) cover (grant_valid[0] && !grant_drop[0]);
  end

endmodule
