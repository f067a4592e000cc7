// AXI4-Lite handshake rules at the register slave
module dnd_regs_chk #(
    parameter int NUM_PORTS  = dnd_pkg::NUM_PORTS,
    parameter int AXI_ADDR_W = 12
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [          31:0] s_axi_wdata,
    input logic [           3:0] s_axi_wstrb,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,
    input logic [          31:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  irq,
    input logic [          29:0] upd_interval
);

  logic aw_done;
  logic w_done;
  logic b_done;
  logic ar_done;
  logic r_done;

  assign aw_done = s_axi_awvalid && s_axi_awready;
  assign w_done  = s_axi_wvalid && s_axi_wready;
  assign b_done  = s_axi_bvalid && s_axi_bready;
  assign ar_done = s_axi_arvalid && s_axi_arready;
  assign r_done  = s_axi_rvalid && s_axi_rready;

  // Outstanding transactions
  logic aw_open;
  logic w_open;
  logic ar_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_done) begin
        aw_open <= 1'b1;
      end else if (b_done) begin
        aw_open <= 1'b0;
      end
      if (w_done) begin
        w_open <= 1'b1;
      end else if (b_done) begin
        w_open <= 1'b0;
      end
      if (ar_done) begin
        ar_open <= 1'b1;
      end else if (r_done) begin
        ar_open <= 1'b0;
      end
    end
  end

  // Nothing ready, no response and no interrupt in reset
  a_reset_not_ready :
  assert property (@(posedge clk) rst |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);

  a_reset_no_response :
  assert property (@(posedge clk) rst |-> !s_axi_bvalid && !s_axi_rvalid);

  a_reset_no_irq :
  assert property (@(posedge clk) rst |-> !irq);

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid}
  ));

  // Requests held until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ));

  // Responses held until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));

  // One outstanding transaction per channel
  a_aw_single :
  assert property (@(posedge clk) disable iff (rst) aw_done |-> !aw_open);

  a_w_single :
  assert property (@(posedge clk) disable iff (rst) w_done |-> !w_open);

  a_ar_single :
  assert property (@(posedge clk) disable iff (rst) ar_done |-> !ar_open);

  a_b_after_request :
  assert property (@(posedge clk) disable iff (rst) s_axi_bvalid |-> aw_open && w_open);

  a_r_after_request :
  assert property (@(posedge clk) disable iff (rst) s_axi_rvalid |-> ar_open);

  // Blocks of ports the build leaves out read as zero
  localparam logic [AXI_ADDR_W-1:0] ABSENT_FIRST = AXI_ADDR_W'(dnd_regs_pkg::ADDR_PORTS) +
      AXI_ADDR_W'(NUM_PORTS) * AXI_ADDR_W'(dnd_regs_pkg::PORT_STRIDE);
  localparam logic [AXI_ADDR_W-1:0] ABSENT_END = AXI_ADDR_W'(dnd_regs_pkg::ADDR_PORTS) +
      AXI_ADDR_W'(dnd_regs_pkg::MAP_PORTS) * AXI_ADDR_W'(dnd_regs_pkg::PORT_STRIDE);

  logic absent_read;

  always_ff @(posedge clk) begin
    if (rst) begin
      absent_read <= 1'b0;
    end else if (ar_done) begin
      absent_read <= s_axi_araddr >= ABSENT_FIRST && s_axi_araddr < ABSENT_END;
    end
  end

  a_absent_port_zero :
  assert property (@(posedge clk) disable iff (rst) s_axi_rvalid && absent_read |-> s_axi_rdata == '0);

  a_resp_legal :
  assert property (@(posedge clk) disable iff (rst)
      (s_axi_bvalid |-> s_axi_bresp inside {2'b00, 2'b10}) and
      (s_axi_rvalid |-> s_axi_rresp inside {2'b00, 2'b10}));

  // The update interval in force is 0 or 9,155 to 600,000,000 cycles, whatever is written
  a_upd_interval_range :
  assert property (@(posedge clk) disable iff (rst)
      upd_interval == '0 || (upd_interval >= 30'd9_155 && upd_interval <= 30'd600_000_000));

  // Cover points
  c_write_with_read :
  cover property (@(posedge clk) disable iff (rst) s_axi_awvalid && s_axi_wvalid && s_axi_arvalid);

  c_b_stall :
  cover property (@(posedge clk) disable iff (rst) s_axi_bvalid && !s_axi_bready);

  c_r_stall :
  cover property (@(posedge clk) disable iff (rst) s_axi_rvalid && !s_axi_rready);

  c_partial_strobe :
  cover property (@(posedge clk) disable iff (rst)
      s_axi_wvalid && s_axi_wready && s_axi_wstrb != 4'hf && s_axi_wstrb != 4'h0);

endmodule
