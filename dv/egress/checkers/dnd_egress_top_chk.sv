// Port rules of the egress scheduler
module dnd_egress_top_chk #(
    parameter int NUM_PORTS = 8,
    parameter int NUM_VCS   = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]                                  head_valid,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][dnd_egress_pkg::FRAME_LEN_W-1:0] head_len,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]                                  next_valid,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][dnd_egress_pkg::FRAME_LEN_W-1:0] next_len,

    input logic [NUM_PORTS-1:0]                           grant_valid,
    input logic [NUM_PORTS-1:0][dnd_egress_pkg::VC_W-1:0] grant_vc,
    input logic [NUM_PORTS-1:0]                           grant_drop,
    input logic [NUM_PORTS-1:0]                           link_ready,
    input logic [NUM_PORTS-1:0]                           link_done,
    input logic [NUM_PORTS-1:0][             NUM_VCS-1:0] gate_mask,

    input logic                                  s_axi_awvalid,
    input logic                                  s_axi_awready,
    input logic [dnd_egress_pkg::AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic                                  s_axi_wvalid,
    input logic                                  s_axi_wready,
    input logic [                          31:0] s_axi_wdata,
    input logic [                           3:0] s_axi_wstrb,
    input logic                                  s_axi_bvalid,
    input logic                                  s_axi_bready,
    input logic [                           1:0] s_axi_bresp,
    input logic                                  s_axi_arvalid,
    input logic                                  s_axi_arready,
    input logic [dnd_egress_pkg::AXI_ADDR_W-1:0] s_axi_araddr,
    input logic                                  s_axi_rvalid,
    input logic                                  s_axi_rready,
    input logic [                          31:0] s_axi_rdata,
    input logic [                           1:0] s_axi_rresp,
    input logic                                  irq
);

  localparam int IN_FLIGHT_MAX = dnd_egress_pkg::INFLIGHT_DEPTH;

  // Faults of the queues and links are flagged unless a fault-injection run turns them off
  bit neighbour_checks = 1'b1;

  initial begin
    if ($test$plusargs("egress_neighbour_faults_ok")) neighbour_checks = 1'b0;
  end

  // Reset as the logic sees it: from the fall of rst_n to the third rising edge after its
  // rise, which is the release edge of the synchronizer
  logic [1:0] release_edges = '0;
  logic       in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= '0;
    else if (release_edges != 2'd3) release_edges <= release_edges + 2'd1;
  end

  assign in_reset = !rst_n || release_edges != 2'd3;

  // disable iff acts on the values after the release edge, so each check also needs the
  // sampled state to be out of reset, or the release edge itself would be checked
  logic live;

  assign live = !in_reset;

  // A testbench that starts with rst_n low gives the synchronizer no falling edge, so the
  // first edge is left out
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic quiet;

  assign quiet = grant_valid == '0 && gate_mask == '0 && !s_axi_awready && !s_axi_wready &&
      !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid && !irq;

  // rst_n may fall between rising edges and the outputs must follow at once, so we also
  // sample on the falling edge
  a_reset_quiet_rise :
  assert property (@(posedge clk) started && in_reset |-> quiet);

  a_reset_quiet_fall :
  assert property (@(negedge clk) started && in_reset |-> quiet);

  // Every cause is clear after release, so irq is still low in the cycle that follows
  logic was_in_reset = 1'b1;

  always_ff @(posedge clk) begin
    was_in_reset <= in_reset;
  end

  a_irq_after_release :
  assert property (@(posedge clk) started && was_in_reset && !in_reset |-> !irq);

  a_irq_known :
  assert property (@(posedge clk) disable iff (in_reset) live |-> !$isunknown(irq));

  // Per port: grants, drops and frames in flight. With one grant_valid per port, at most one
  // grant or drop per cycle follows from the port shape and needs no assertion.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic taken;
    logic granted;
    int   in_flight;

    assign taken   = grant_valid[p];
    assign granted = grant_valid[p] && !grant_drop[p];

    // A done strobe with nothing in flight is ignored, as the block must ignore it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_flight <= 0;
      else if (in_reset) in_flight <= 0;
      else in_flight <= in_flight + int'(granted) - int'(link_done[p] && in_flight != 0);
    end

    a_grant_known :
    assert property (@(posedge clk) disable iff (in_reset) live |-> !$isunknown(
        grant_valid[p]
    ) && (!grant_valid[p] || !$isunknown(
        {grant_vc[p], grant_drop[p]}
    )));

    a_gate_known :
    assert property (@(posedge clk) disable iff (in_reset) live |-> !$isunknown(gate_mask[p]));

    a_grant_vc_range :
    assert property (@(posedge clk) disable iff (in_reset) live && taken |-> 32'(grant_vc[p]) < NUM_VCS);

    a_grant_head_valid :
    assert property (@(posedge clk) disable iff (in_reset) live && taken |-> head_valid[p][grant_vc[p]]);

    a_grant_link_ready :
    assert property (@(posedge clk) disable iff (in_reset) live && granted |-> link_ready[p]);

    a_grant_gate_open :
    assert property (@(posedge clk) disable iff (in_reset) live && granted |-> gate_mask[p][grant_vc[p]]);

    // grant_valid must not depend on link_done of the same cycle, so the count at the start
    // of the cycle decides
    a_grant_in_flight :
    assert property (@(posedge clk) disable iff (in_reset) live && granted |-> in_flight < IN_FLIGHT_MAX);

    a_in_flight_bound :
    assert property (@(posedge clk) disable iff (in_reset) live |-> in_flight <= IN_FLIGHT_MAX);

    // Neighbour faults
    a_done_in_flight :
    assert property (@(posedge clk) disable iff (in_reset || !neighbour_checks)
        live && link_done[p] |-> in_flight != 0);

    a_ready_in_flight :
    assert property (@(posedge clk) disable iff (in_reset || !neighbour_checks)
        live && link_ready[p] |-> in_flight < IN_FLIGHT_MAX);

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic                                   kept;
      logic                                   kept_q;
      logic [dnd_egress_pkg::FRAME_LEN_W-1:0] head_len_q;

      assign kept = head_valid[p][v] && !(grant_valid[p] && 32'(grant_vc[p]) == v);

      // The cycle before is kept in registers, because under Verilator 5.052 these two
      // checks written with |=> fail from the first grant on although the head is held
      always_ff @(posedge clk) begin
        kept_q     <= live && kept;
        head_len_q <= head_len[p][v];
      end

      a_head_held :
      assert property (@(posedge clk) disable iff (in_reset || !neighbour_checks)
          kept_q |-> head_valid[p][v]);

      a_head_len_stable :
      assert property (@(posedge clk) disable iff (in_reset || !neighbour_checks)
          kept_q |-> !head_valid[p][v] || head_len[p][v] == head_len_q);

      a_head_len_range :
      assert property (@(posedge clk) disable iff (in_reset || !neighbour_checks)
          live && head_valid[p][v] |-> head_len[p][v] != '0 &&
          32'(head_len[p][v]) <= dnd_egress_pkg::MAX_FRAME_LEN);

      a_next_len_range :
      assert property (@(posedge clk) disable iff (in_reset || !neighbour_checks)
          live && next_valid[p][v] |-> next_len[p][v] != '0 &&
          32'(next_len[p][v]) <= dnd_egress_pkg::MAX_FRAME_LEN);
    end
  end

  // AXI: requests taken and not yet answered
  int aw_open;
  int w_open;
  int ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else if (in_reset) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + int'(s_axi_awvalid && s_axi_awready) - int'(s_axi_bvalid && s_axi_bready);
      w_open <= w_open + int'(s_axi_wvalid && s_axi_wready) - int'(s_axi_bvalid && s_axi_bready);
      ar_open <= ar_open + int'(s_axi_arvalid && s_axi_arready) - int'(s_axi_rvalid && s_axi_rready);
    end
  end

  a_axi_outputs_known :
  assert property (@(posedge clk) disable iff (in_reset) live |-> !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid}
  ));

  // No response without a request whose handshakes are complete
  a_b_after_request :
  assert property (@(posedge clk) disable iff (in_reset) live && s_axi_bvalid |-> aw_open > 0 && w_open > 0);

  a_r_after_request :
  assert property (@(posedge clk) disable iff (in_reset) live && s_axi_rvalid |-> ar_open > 0);

  a_b_response_code :
  assert property (@(posedge clk) disable iff (in_reset)
      live && s_axi_bvalid |-> s_axi_bresp == 2'b00 || s_axi_bresp == 2'b10);

  a_r_response_code :
  assert property (@(posedge clk) disable iff (in_reset)
      live && s_axi_rvalid |-> s_axi_rresp == 2'b00 || s_axi_rresp == 2'b10);

  // Responses are held until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (in_reset)
      live && s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (in_reset)
      live && s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));

  // One write and one read at a time, each channel register ready while it is empty
  a_aw_one :
  assert property (@(posedge clk) disable iff (in_reset) live && s_axi_awvalid && s_axi_awready |-> aw_open == 0);

  a_w_one :
  assert property (@(posedge clk) disable iff (in_reset) live && s_axi_wvalid && s_axi_wready |-> w_open == 0);

  a_ar_one :
  assert property (@(posedge clk) disable iff (in_reset) live && s_axi_arvalid && s_axi_arready |-> ar_open == 0);

  a_aw_ready_empty :
  assert property (@(posedge clk) disable iff (in_reset) live && aw_open == 0 |-> s_axi_awready);

  a_w_ready_empty :
  assert property (@(posedge clk) disable iff (in_reset) live && w_open == 0 |-> s_axi_wready);

  a_ar_ready_empty :
  assert property (@(posedge clk) disable iff (in_reset) live && ar_open == 0 |-> s_axi_arready);

  // The master side: a request is held until it is taken
  a_aw_held :
  assert property (@(posedge clk) disable iff (in_reset)
      live && s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (in_reset)
      live && s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (in_reset)
      live && s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ));

endmodule
