// AXI4-Lite slave front end with one-entry AW, W and AR holding registers
module dnd_regs_axi #(
    parameter int AXI_ADDR_W = 12
) (
    input logic clk,
    input logic rst,

    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [          31:0] s_axi_wdata,
    input  logic [           3:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits 1:0 are ignored, every access is a whole word
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [          31:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,

    // Register access
    output logic                  wr_capture,
    output logic                  wr_apply,
    output logic [          31:0] wr_data,
    output logic [           3:0] wr_strb,
    input  logic                  wr_error,
    output logic                  rd_sample,
    output logic [AXI_ADDR_W-1:2] rd_word,
    input  logic [          31:0] rd_data,
    input  logic                  rd_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic aw_held;
  logic w_held;
  logic ar_held;
  logic rd_stage;
  logic bvalid_q;
  logic rvalid_q;

  // Each entry is freed by its response, so one write and one read are outstanding at most
  assign s_axi_awready = !rst && !aw_held;
  assign s_axi_wready  = !rst && !w_held;
  assign s_axi_arready = !rst && !ar_held && !rd_stage && !rvalid_q;

  // Gated by rst as well, because rst asserts ahead of the clock
  assign s_axi_bvalid  = bvalid_q && !rst;
  assign s_axi_rvalid  = rvalid_q && !rst;

  // Write address and data
  always_ff @(posedge clk) begin
    if (rst) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        aw_held <= 1'b1;
      end else if (bvalid_q && s_axi_bready) begin
        aw_held <= 1'b0;
      end

      if (s_axi_wvalid && s_axi_wready) begin
        w_held <= 1'b1;
      end else if (bvalid_q && s_axi_bready) begin
        w_held <= 1'b0;
      end
    end
  end

  // The write side decodes and holds the address from this pulse
  assign wr_capture = s_axi_awvalid && s_axi_awready;

  always_ff @(posedge clk) begin
    if (s_axi_wvalid && s_axi_wready) begin
      wr_data <= s_axi_wdata;
      wr_strb <= s_axi_wstrb;
    end
  end

  assign wr_apply = aw_held && w_held && !bvalid_q;

  // Write response
  always_ff @(posedge clk) begin
    if (rst) begin
      bvalid_q    <= 1'b0;
      s_axi_bresp <= RESP_OKAY;
    end else if (wr_apply) begin
      bvalid_q    <= 1'b1;
      s_axi_bresp <= wr_error ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // Read address, then two mux stages
  always_ff @(posedge clk) begin
    if (rst) begin
      ar_held  <= 1'b0;
      rd_stage <= 1'b0;
    end else begin
      ar_held  <= s_axi_arvalid && s_axi_arready;
      rd_stage <= rd_sample;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready) begin
      rd_word <= s_axi_araddr[AXI_ADDR_W-1:2];
    end
  end

  assign rd_sample = ar_held;

  // Read response
  always_ff @(posedge clk) begin
    if (rst) begin
      rvalid_q    <= 1'b0;
      s_axi_rdata <= '0;
      s_axi_rresp <= RESP_OKAY;
    end else if (rd_stage) begin
      rvalid_q    <= 1'b1;
      s_axi_rdata <= rd_data;
      s_axi_rresp <= rd_error ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_rready) begin
      rvalid_q <= 1'b0;
    end
  end

endmodule
