// AXI4-Lite slave front end of the egress registers. AW, W and AR each have a one-entry
// holding register. A write starts in the cycle after both AW and W are held and a read
// in the cycle after its AR handshake. The back end reports when each is done, which for
// a register is at once and for a list entry when the list RAM has served it, and the
// response follows in the next cycle.
module dnd_egress_regs_axi (
    input logic clk,
    input logic rst,

    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,

    // Write
    output logic        wr_capture,
    output logic        wr_start,
    output logic [31:0] wr_data,
    output logic [ 3:0] wr_strb,
    input  logic        wr_done,
    input  logic        wr_error,

    // Read
    output logic        rd_capture,
    output logic        rd_sample,
    input  logic        rd_done,
    input  logic [31:0] rd_data,
    input  logic        rd_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic aw_held;
  logic w_held;
  logic wr_active;
  logic rd_busy;
  logic bvalid_q;
  logic rvalid_q;
  logic b_taken;
  logic r_taken;

  // Each entry is freed by its response, so one write and one read are outstanding at most
  assign s_axi_awready = !rst && !aw_held;
  assign s_axi_wready  = !rst && !w_held;
  assign s_axi_arready = !rst && !rd_busy;

  // Gated by rst as well, because rst asserts ahead of the clock
  assign s_axi_bvalid  = bvalid_q && !rst;
  assign s_axi_rvalid  = rvalid_q && !rst;

  assign b_taken       = bvalid_q && s_axi_bready;
  assign r_taken       = rvalid_q && s_axi_rready;

  // Write address and data
  assign wr_capture    = s_axi_awvalid && s_axi_awready;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (wr_capture) begin
        aw_held <= 1'b1;
      end else if (b_taken) begin
        aw_held <= 1'b0;
      end

      if (s_axi_wvalid && s_axi_wready) begin
        w_held <= 1'b1;
      end else if (b_taken) begin
        w_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axi_wvalid && s_axi_wready) begin
      wr_data <= s_axi_wdata;
      wr_strb <= s_axi_wstrb;
    end
  end

  // Write in progress until the back end is done
  assign wr_start = aw_held && w_held && !wr_active && !bvalid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_active <= 1'b0;
    end else if (wr_done) begin
      wr_active <= 1'b0;
    end else if (wr_start) begin
      wr_active <= 1'b1;
    end
  end

  // Write response
  always_ff @(posedge clk) begin
    if (rst) begin
      bvalid_q    <= 1'b0;
      s_axi_bresp <= RESP_OKAY;
    end else if (wr_done) begin
      bvalid_q    <= 1'b1;
      s_axi_bresp <= wr_error ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // Read address, held until the response is taken
  assign rd_capture = s_axi_arvalid && s_axi_arready;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_busy   <= 1'b0;
      rd_sample <= 1'b0;
    end else begin
      if (rd_capture) begin
        rd_busy <= 1'b1;
      end else if (r_taken) begin
        rd_busy <= 1'b0;
      end
      rd_sample <= rd_capture;
    end
  end

  // Read response
  always_ff @(posedge clk) begin
    if (rst) begin
      rvalid_q    <= 1'b0;
      s_axi_rdata <= '0;
      s_axi_rresp <= RESP_OKAY;
    end else if (rd_done) begin
      rvalid_q    <= 1'b1;
      s_axi_rdata <= rd_data;
      s_axi_rresp <= rd_error ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_rready) begin
      rvalid_q <= 1'b0;
    end
  end

endmodule
