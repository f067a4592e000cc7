// Top-level testbench of dnd_egress_top
module tb_egress_top #(
    parameter int NUM_PORTS  = 8,
    parameter int NUM_VCS    = 8,
    parameter int LIST_DEPTH = 64
);

  import dnd_egress_pkg::*;
  import dnd_egress_tb_pkg::*;

  localparam int HALF_PERIOD = 4;

  // Clock, cycle count and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint cycle_limit = 400_000;

  always #HALF_PERIOD clk = ~clk;

  // rst_n falls at time zero in the NBA region, so that the synchronizer clears before
  // the first clock edge even when the logic starts from random values
  initial rst_n <= 1'b0;

  // Watchdog
  initial begin
    forever begin
      #(HALF_PERIOD * 2 * 4096);
      if (cycle >= cycle_limit) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: no end after %0d cycles", cycle_limit);
      end
    end
  end

  // Time bus
  logic                                 time_valid = 1'b0;
  logic [SEC_W-1:0]                     time_sec = '0;
  logic [NS_FIELD_W-1:0]                time_ns = '0;

  // Queues, links and grants
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                  head_valid = '0;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][FRAME_LEN_W-1:0] head_len = '0;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                  next_valid = '0;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][FRAME_LEN_W-1:0] next_len = '0;
  logic [NUM_PORTS-1:0]                               grant_valid;
  logic [NUM_PORTS-1:0][VC_W-1:0]                     grant_vc;
  logic [NUM_PORTS-1:0]                               grant_drop;
  logic [NUM_PORTS-1:0]                               link_ready = '0;
  logic [NUM_PORTS-1:0]                               link_done = '0;
  logic [NUM_PORTS-1:0][RATE_W-1:0]                   link_rate = '0;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                  gate_mask;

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
  logic                  irq;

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

  dnd_egress_tb_axi #(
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

  // Reset as the logic sees it: from rst_n low to the third rising edge after it rises
  bit logic_in_reset = 1'b1;
  int release_edges = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logic_in_reset <= 1'b1;
      release_edges  <= 0;
    end else if (logic_in_reset) begin
      release_edges <= release_edges + 1;
      if (release_edges == 2) logic_in_reset <= 1'b0;
    end
  end

  // Testbench objects
  egress_model model;
  time_source clock_time;
  port_traffic traffic[NUM_PORTS];
  list_maker lists;
  int tb_errors = 0;

  initial begin
    model = new(NUM_PORTS, NUM_VCS, LIST_DEPTH);
    clock_time = new();
    lists = new(NUM_VCS, LIST_DEPTH);
    for (int p = 0; p < NUM_PORTS; p++) traffic[p] = new(p, NUM_VCS);
  end

  function automatic void tb_error(string text);
    tb_errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Falling edge: sample the cycle, feed the model, work out the next cycle's inputs
  always @(negedge clk) begin
    cycle_record r;
    bit quiet;
    r = new();
    quiet = !rst_n || logic_in_reset;
    cycle++;
    r.cycle = cycle;
    r.in_reset = quiet;
    r.time_valid = time_valid;
    r.sec = longint'(time_sec);
    r.ns = longint'(time_ns);
    r.irq = irq;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        r.head_valid[p][v] = head_valid[p][v];
        r.head_len[p][v] = int'(head_len[p][v]);
        r.head_age[p][v] = traffic[p].age(v, cycle);
        r.gate[p][v] = gate_mask[p][v];
      end
      r.link_ready[p] = link_ready[p];
      r.link_done[p] = link_done[p];
      r.link_rate[p] = int'(link_rate[p]);
      r.inflight[p] = traffic[p].inflight_now;
      r.grant_valid[p] = grant_valid[p];
      r.grant_vc[p] = int'(grant_vc[p]);
      r.grant_drop[p] = grant_drop[p];
    end
    if (quiet && (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid))
      tb_error($sformatf("AXI ready or response high in reset (aw %b w %b ar %b b %b r %b)",
                         s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid));
    if (quiet && irq) tb_error("irq high in reset");
    for (int p = 0; p < NUM_PORTS; p++)
      traffic[p].observe(cycle, quiet, grant_valid[p], int'(grant_vc[p]), grant_drop[p]);
    clock_time.advance();
    model.push(r);
  end

  always @(posedge clk) begin
    time_valid <= clock_time.out_valid;
    time_sec   <= SEC_W'(clock_time.out_sec);
    time_ns    <= NS_FIELD_W'(clock_time.out_ns);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        head_valid[p][v] <= traffic[p].head_valid[v];
        head_len[p][v]   <= FRAME_LEN_W'(traffic[p].head_len[v]);
        next_valid[p][v] <= traffic[p].next_valid[v];
        next_len[p][v]   <= FRAME_LEN_W'(traffic[p].next_len[v]);
      end
      link_ready[p] <= traffic[p].link_ready;
      link_done[p]  <= traffic[p].link_done;
      link_rate[p]  <= RATE_W'(traffic[p].rate);
    end
  end

  `include "egress_top_tests.svh"
  `include "egress_top_review_tests.svh"
  `include "egress_top_wait_tests.svh"
  `include "egress_top_cover_tests.svh"

endmodule
