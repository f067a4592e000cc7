// Bus access to the list entries of every port through the ports' host clients. One
// access runs at a time, and a write waiting beside a read goes first. A write that does
// not set every strobe reads its entry first and writes the merged entry.
module dnd_egress_regs_list
  import dnd_egress_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS,
    parameter int HOST_ADDR_W = 7,
    localparam int SELECT_W = $clog2(NUM_PORTS)
) (
    input logic clk,
    input logic rst,

    // Write, held from the launch until done
    input  logic                   wr_launch,
    input  logic [   SELECT_W-1:0] wr_port,
    input  logic [HOST_ADDR_W-1:0] wr_addr,
    input  logic [           31:0] wr_data,
    input  logic [            3:0] wr_strb,
    output logic                   wr_done,

    // Read, held from the launch until done
    input  logic                   rd_launch,
    input  logic [   SELECT_W-1:0] rd_port,
    input  logic [HOST_ADDR_W-1:0] rd_addr,
    output logic                   rd_done,
    output logic [           31:0] rd_data,

    // Host clients
    output logic [  NUM_PORTS-1:0]       host_req,
    output logic                         host_we,
    output logic [HOST_ADDR_W-1:0]       host_addr,
    output logic [           31:0]       host_wdata,
    input  logic [  NUM_PORTS-1:0]       host_gnt,
    input  logic [  NUM_PORTS-1:0]       host_rvalid,
    input  logic [  NUM_PORTS-1:0][31:0] host_rdata
);

  typedef enum logic [1:0] {
    LIST_IDLE,
    LIST_FETCH,
    LIST_WRITE,
    LIST_READ
  } list_state_e;

  list_state_e                state_q;
  logic                       req_q;
  logic        [SELECT_W-1:0] port_q;
  logic                       wr_waiting_q;
  logic                       rd_waiting_q;
  logic                       wr_go;
  logic                       rd_go;
  logic                       full_strobe;
  logic                       gnt;
  logic                       rvalid;
  logic        [        31:0] rdata;
  logic        [        31:0] wr_mask;

  assign wr_go       = wr_launch || wr_waiting_q;
  assign rd_go       = rd_launch || rd_waiting_q;
  assign full_strobe = &wr_strb;
  assign wr_mask     = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  assign gnt         = host_gnt[port_q];
  assign rvalid      = host_rvalid[port_q];
  assign rdata       = host_rdata[port_q];

  // Sequence
  always_ff @(posedge clk) begin
    if (rst) begin
      state_q      <= LIST_IDLE;
      req_q        <= 1'b0;
      wr_waiting_q <= 1'b0;
      rd_waiting_q <= 1'b0;
    end else begin
      case (state_q)
        LIST_IDLE: begin
          if (wr_go) begin
            state_q <= full_strobe ? LIST_WRITE : LIST_FETCH;
            req_q   <= 1'b1;
          end else if (rd_go) begin
            state_q <= LIST_READ;
            req_q   <= 1'b1;
          end
        end
        LIST_FETCH: begin
          if (gnt) begin
            req_q <= 1'b0;
          end
          if (rvalid) begin
            state_q <= LIST_WRITE;
            req_q   <= 1'b1;
          end
        end
        LIST_WRITE: begin
          if (gnt) begin
            state_q <= LIST_IDLE;
            req_q   <= 1'b0;
          end
        end
        default: begin
          if (gnt) begin
            req_q <= 1'b0;
          end
          if (rvalid) begin
            state_q <= LIST_IDLE;
          end
        end
      endcase

      if (wr_launch && !(state_q == LIST_IDLE)) begin
        wr_waiting_q <= 1'b1;
      end else if (state_q == LIST_IDLE) begin
        wr_waiting_q <= 1'b0;
      end

      if (rd_launch && !(state_q == LIST_IDLE && !wr_go)) begin
        rd_waiting_q <= 1'b1;
      end else if (state_q == LIST_IDLE && !wr_go) begin
        rd_waiting_q <= 1'b0;
      end
    end
  end

  // Request contents, loaded when the access starts or the fetched entry returns
  always_ff @(posedge clk) begin
    if (state_q == LIST_IDLE) begin
      if (wr_go) begin
        port_q     <= wr_port;
        host_we    <= full_strobe;
        host_addr  <= wr_addr;
        host_wdata <= wr_data;
      end else begin
        port_q    <= rd_port;
        host_we   <= 1'b0;
        host_addr <= rd_addr;
      end
    end else if (state_q == LIST_FETCH && rvalid) begin
      host_we    <= 1'b1;
      host_wdata <= (wr_data & wr_mask) | (rdata & ~wr_mask);
    end
  end

  always_comb begin
    host_req = '0;
    host_req[port_q] = req_q;
  end

  assign wr_done = state_q == LIST_WRITE && gnt;
  assign rd_done = state_q == LIST_READ && rvalid;
  assign rd_data = rdata;

endmodule
