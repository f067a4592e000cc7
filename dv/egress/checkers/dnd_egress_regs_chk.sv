// AXI4-Lite handshake rules at the egress register slave, and the commit lock as the bus
// sees it
module dnd_egress_regs_chk #(
    parameter int NUM_PORTS  = dnd_egress_pkg::MAX_PORTS,
    parameter int LIST_DEPTH = dnd_egress_pkg::MAX_LIST_DEPTH,
    parameter int AXI_ADDR_W = dnd_egress_pkg::AXI_ADDR_W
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
    input logic [ NUM_PORTS-1:0] port_busy,
    input logic [ NUM_PORTS-1:0] port_run_bank
);

  import dnd_egress_pkg::*;

  localparam logic [1:0] RESP_SLVERR = 2'b10;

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
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid, irq}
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

  // One write and one read at a time, and a response only for a request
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

  a_resp_legal :
  assert property (@(posedge clk) disable iff (rst)
      (s_axi_bvalid |-> s_axi_bresp inside {2'b00, 2'b10}) and
      (s_axi_rvalid |-> s_axi_rresp inside {2'b00, 2'b10}));

  // Commit lock. The write is judged in the first cycle that holds both its address and
  // its data, against the busy flags and running banks of that cycle.
  logic [AXI_ADDR_W-1:0] write_addr;
  logic [          31:0] write_data;
  logic [           3:0] write_strb;
  logic                  judged;
  logic                  expect_error;
  logic                  judge;
  logic                  locked;

  always_ff @(posedge clk) begin
    if (aw_done) begin
      write_addr <= s_axi_awaddr;
    end
    if (w_done) begin
      write_data <= s_axi_wdata;
      write_strb <= s_axi_wstrb;
    end
  end

  assign judge = aw_open && w_open && !judged;

  always_comb begin
    int                    port;
    int                    offset;
    int                    bank;
    int                    entry;
    logic [AXI_ADDR_W-1:0] relative;
    locked = 1'b0;
    if (write_addr >= PORT_BASE && write_addr < LIST_BASE) begin
      relative = write_addr - PORT_BASE;
      port = int'(relative >> PORT_STRIDE_LOG2);
      offset = int'(relative[PORT_STRIDE_LOG2-1:0]) & ~3;
      if (port < NUM_PORTS) begin
        if (offset >= int'(PREG_EDIT_CYCLE) && offset <= int'(PREG_CHANGE_NS)) begin
          locked = port_busy[port];
        end
        if (offset == int'(PREG_CTRL) && write_strb[0] && write_data[CTRL_COMMIT]
            && !write_data[CTRL_CANCEL]) begin
          locked = port_busy[port];
        end
      end
    end else if (write_addr >= LIST_BASE) begin
      relative = write_addr - LIST_BASE;
      port = int'(relative >> LIST_PORT_STRIDE_LOG2);
      bank = int'(relative[LIST_BANK_STRIDE_LOG2]);
      entry = int'(relative[LIST_BANK_STRIDE_LOG2-1:2]);
      if (port < NUM_PORTS && entry < LIST_DEPTH) begin
        locked = port_busy[port] || bank == int'(port_run_bank[port]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      judged       <= 1'b0;
      expect_error <= 1'b0;
    end else if (b_done) begin
      judged <= 1'b0;
    end else if (judge) begin
      judged       <= 1'b1;
      expect_error <= locked;
    end
  end

  a_locked_slverr :
  assert property (@(posedge clk) disable iff (rst)
      s_axi_bvalid && judged && expect_error |-> s_axi_bresp == RESP_SLVERR);

  // Cover points
  c_write_with_read :
  cover property (@(posedge clk) disable iff (rst) s_axi_awvalid && s_axi_wvalid && s_axi_arvalid);

  c_locked_write :
  cover property (@(posedge clk) disable iff (rst) s_axi_bvalid && judged && expect_error);

  c_b_stall :
  cover property (@(posedge clk) disable iff (rst) s_axi_bvalid && !s_axi_bready);

  c_r_stall :
  cover property (@(posedge clk) disable iff (rst) s_axi_rvalid && !s_axi_rready);

endmodule
