// Register block of the egress scheduler: the AXI4-Lite slave, one register block per
// port, the global registers, the list window and the interrupt line. We decode each
// address when its handshake captures it. Register reads go through two mux stages, one
// inside every port block and one across the blocks, and list entries are read and
// written through each port's host client of the list RAM.
module dnd_egress_regs
  import dnd_egress_pkg::*;
#(
    parameter int NUM_PORTS  = MAX_PORTS,
    parameter int NUM_VCS    = MAX_VCS,
    parameter int LIST_DEPTH = MAX_LIST_DEPTH
) (
    input logic clk,
    input logic rst,

    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // The protection attributes are ignored
    input  logic [           2:0] s_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [          31:0] s_axi_wdata,
    input  logic [           3:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [          31:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  irq,

    dnd_egress_port_cfg_if.regs port_cfg[NUM_PORTS],
    dnd_egress_sel_cfg_if.regs  sel_cfg [NUM_PORTS],
    dnd_egress_sample_if.regs   sample,
    dnd_egress_mem_if.client    host    [NUM_PORTS]
);

  localparam int OFFSET_W = PORT_STRIDE_LOG2 - 2;
  localparam int ENTRY_SEL_W = $clog2(LIST_DEPTH);
  localparam int HOST_ADDR_W = 1 + ENTRY_SEL_W;
  localparam int SELECT_W = $clog2(NUM_PORTS);
  localparam logic [AXI_ADDR_W-1:0] PORT_END = PORT_BASE + AXI_ADDR_W'(MAX_PORTS << PORT_STRIDE_LOG2);
  localparam logic [AXI_ADDR_W-1:0] LIST_END = LIST_BASE
      + AXI_ADDR_W'(MAX_PORTS << LIST_PORT_STRIDE_LOG2);

  // Global words
  localparam logic [OFFSET_W-1:0] G_ID = OFFSET_W'(REG_ID >> 2);
  localparam logic [OFFSET_W-1:0] G_SIZES = OFFSET_W'(REG_SIZES >> 2);
  localparam logic [OFFSET_W-1:0] G_IRQ_PORTS = OFFSET_W'(REG_IRQ_PORTS >> 2);

  typedef struct packed {
    logic                global_block;
    logic                port_block;
    logic                list;
    logic                present;
    logic [PORT_W-1:0]   port;
    logic                bank;
    logic [OFFSET_W-1:0] offset;
  } decode_t;

  // Address decode, with the word in a block or the list entry as offset
  function automatic decode_t decode(logic [AXI_ADDR_W-1:0] addr);
    decode_t                  result;
    logic    [AXI_ADDR_W-1:0] relative;
    result = '0;
    if (addr < PORT_BASE) begin
      result.global_block = 1'b1;
      result.present = 1'b1;
      result.offset = addr[PORT_STRIDE_LOG2-1:2];
    end else if (addr < PORT_END) begin
      relative = addr - PORT_BASE;
      result.port_block = 1'b1;
      result.port = relative[PORT_STRIDE_LOG2+:PORT_W];
      result.present = int'(result.port) < NUM_PORTS;
      result.offset = relative[PORT_STRIDE_LOG2-1:2];
    end else if (addr >= LIST_BASE && addr < LIST_END) begin
      relative = addr - LIST_BASE;
      result.list = 1'b1;
      result.port = relative[LIST_PORT_STRIDE_LOG2+:PORT_W];
      result.bank = relative[LIST_BANK_STRIDE_LOG2];
      result.offset = relative[LIST_BANK_STRIDE_LOG2-1:2];
      result.present = int'(result.port) < NUM_PORTS && int'(result.offset) < LIST_DEPTH;
    end
    return result;
  endfunction

  // AXI front end
  logic        wr_capture;
  logic        wr_start;
  logic [31:0] wr_data;
  logic [ 3:0] wr_strb;
  logic        wr_done;
  logic        wr_error;
  logic        rd_capture;
  logic        rd_sample;
  logic        rd_done;
  logic [31:0] rd_data;
  logic        rd_error;

  dnd_egress_regs_axi u_axi (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .wr_capture   (wr_capture),
      .wr_start     (wr_start),
      .wr_data      (wr_data),
      .wr_strb      (wr_strb),
      .wr_done      (wr_done),
      .wr_error     (wr_error),
      .rd_capture   (rd_capture),
      .rd_sample    (rd_sample),
      .rd_done      (rd_done),
      .rd_data      (rd_data),
      .rd_error     (rd_error)
  );

  // Decodes held with their addresses
  decode_t wr_decode;
  decode_t rd_decode;

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_decode <= '0;
      rd_decode <= '0;
    end else begin
      if (wr_capture) begin
        wr_decode <= decode(s_axi_awaddr);
      end
      if (rd_capture) begin
        rd_decode <= decode(s_axi_araddr);
      end
    end
  end

  // Port blocks
  logic [NUM_PORTS-1:0]       port_wr_error;
  logic [NUM_PORTS-1:0][31:0] port_rd_data;
  logic [NUM_PORTS-1:0]       port_rd_error;
  logic [NUM_PORTS-1:0]       port_busy;
  logic [NUM_PORTS-1:0]       port_run_bank;
  logic [NUM_PORTS-1:0]       irq_pending;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [SEC_W-1:0] change_sec;

    dnd_egress_regs_port #(
        .NUM_VCS (NUM_VCS),
        .OFFSET_W(OFFSET_W)
    ) u_port (
        .clk        (clk),
        .rst        (rst),
        .wr_en      (wr_start && wr_decode.port_block && wr_decode.port == PORT_W'(port)),
        .wr_offset  (wr_decode.offset),
        .wr_data    (wr_data),
        .wr_strb    (wr_strb),
        .wr_error   (port_wr_error[port]),
        .rd_sample  (rd_sample),
        .rd_offset  (rd_decode.offset),
        .rd_data    (port_rd_data[port]),
        .rd_error   (port_rd_error[port]),
        .busy       (port_busy[port]),
        .irq_pending(irq_pending[port]),
        .cfg        (port_cfg[port]),
        .sel        (sel_cfg[port]),
        .change_sec (change_sec)
    );

    assign sample.change_sec[port] = change_sec;
    assign port_run_bank[port] = port_cfg[port].run_bank;
  end

  // Writes. Entries of the running bank, and of the edit bank while busy, are refused.
  logic [SELECT_W-1:0] wr_select;
  logic                list_locked;
  logic                list_wr_launch;
  logic                list_wr_done;

  assign wr_select   = SELECT_W'(wr_decode.port);
  assign list_locked = port_busy[wr_select] || wr_decode.bank == port_run_bank[wr_select];

  always_comb begin
    if (!wr_decode.present || wr_decode.global_block) begin
      wr_error = 1'b1;
    end else if (wr_decode.port_block) begin
      wr_error = port_wr_error[wr_select];
    end else if (wr_decode.list) begin
      wr_error = list_locked;
    end else begin
      wr_error = 1'b1;
    end
  end

  assign list_wr_launch = wr_start && wr_decode.list && !wr_error && |wr_strb;
  assign wr_done = (wr_start && !list_wr_launch) || list_wr_done;

  // Reads
  logic list_rd_launch;
  logic list_rd_done;
  logic [31:0] list_rd_data;
  logic rd_stage_q;

  assign list_rd_launch = rd_sample && rd_decode.list && rd_decode.present;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_stage_q <= 1'b0;
    end else begin
      rd_stage_q <= rd_sample && !list_rd_launch;
    end
  end

  // Global words, first stage
  logic [31:0] global_data_q;
  logic        global_error_q;
  logic [31:0] sizes;

  always_comb begin
    sizes        = '0;
    sizes[3:0]   = 4'(NUM_PORTS);
    sizes[11:8]  = 4'(NUM_VCS);
    sizes[22:16] = 7'(LIST_DEPTH);
  end

  always_ff @(posedge clk) begin
    if (rd_sample) begin
      global_error_q <= 1'b0;
      case (rd_decode.offset)
        G_ID: global_data_q <= ID_VALUE;
        G_SIZES: global_data_q <= sizes;
        G_IRQ_PORTS: global_data_q <= 32'(irq_pending);
        default: begin
          global_data_q  <= '0;
          global_error_q <= 1'b1;
        end
      endcase
    end
  end

  // Second stage across the blocks
  logic [SELECT_W-1:0] rd_select;
  logic [31:0] block_data;
  logic block_error;

  assign rd_select = SELECT_W'(rd_decode.port);

  always_comb begin
    block_data  = '0;
    block_error = 1'b1;
    if (rd_decode.present && rd_decode.global_block) begin
      block_data  = global_data_q;
      block_error = global_error_q;
    end else if (rd_decode.present && rd_decode.port_block) begin
      block_data  = port_rd_data[rd_select];
      block_error = port_rd_error[rd_select];
    end
    if (block_error) begin
      block_data = '0;
    end
  end

  assign rd_done  = rd_stage_q || list_rd_done;
  assign rd_data  = list_rd_done ? list_rd_data : block_data;
  assign rd_error = !list_rd_done && block_error;

  // List window
  logic [  NUM_PORTS-1:0]       host_req;
  logic                         host_we;
  logic [HOST_ADDR_W-1:0]       host_addr;
  logic [           31:0]       host_wdata;
  logic [  NUM_PORTS-1:0]       host_gnt;
  logic [  NUM_PORTS-1:0]       host_rvalid;
  logic [  NUM_PORTS-1:0][31:0] host_rdata;

  dnd_egress_regs_list #(
      .NUM_PORTS  (NUM_PORTS),
      .HOST_ADDR_W(HOST_ADDR_W)
  ) u_list (
      .clk        (clk),
      .rst        (rst),
      .wr_launch  (list_wr_launch),
      .wr_port    (wr_select),
      .wr_addr    ({wr_decode.bank, ENTRY_SEL_W'(wr_decode.offset)}),
      .wr_data    (wr_data),
      .wr_strb    (wr_strb),
      .wr_done    (list_wr_done),
      .rd_launch  (list_rd_launch),
      .rd_port    (rd_select),
      .rd_addr    ({rd_decode.bank, ENTRY_SEL_W'(rd_decode.offset)}),
      .rd_done    (list_rd_done),
      .rd_data    (list_rd_data),
      .host_req   (host_req),
      .host_we    (host_we),
      .host_addr  (host_addr),
      .host_wdata (host_wdata),
      .host_gnt   (host_gnt),
      .host_rvalid(host_rvalid),
      .host_rdata (host_rdata)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_host
    assign host[port].req   = host_req[port];
    assign host[port].we    = host_we;
    assign host[port].addr  = host_addr;
    assign host[port].wdata = host_wdata;
    assign host_gnt[port]   = host[port].gnt;
    assign host_rvalid[port] = host[port].rvalid;
    assign host_rdata[port] = host[port].rdata;
  end

  // Interrupt
  logic irq_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |irq_pending;
    end
  end

  // Gated by rst as well, because rst asserts ahead of the clock
  assign irq = irq_q && !rst;

endmodule
