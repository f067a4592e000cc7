// Frames in flight, in grant order. Every entry remembers whether the gate of its VC has been
// seen closed since its grant, and the done strobe that pops it reports an overrun one cycle
// later if it was, or if the gate is closed in the done cycle itself.
module dnd_egress_selector_inflight
  import dnd_egress_pkg::*;
#(
    parameter  int NUM_VCS = MAX_VCS,
    localparam int INDEX_W = $clog2(NUM_VCS),
    localparam int COUNT_W = $clog2(INFLIGHT_DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst,
    input  logic               push,
    input  logic [INDEX_W-1:0] push_vc,
    input  logic               done,
    input  logic [NUM_VCS-1:0] gate,
    output logic [COUNT_W-1:0] count,
    output logic               full,
    output logic               overrun
);

  localparam int PTR_W = $clog2(INFLIGHT_DEPTH);

  logic [       INDEX_W-1:0] vc_q       [INFLIGHT_DEPTH];
  logic [INFLIGHT_DEPTH-1:0] occupied_q;
  logic [INFLIGHT_DEPTH-1:0] closed_q;
  logic [         PTR_W-1:0] read_q;
  logic [         PTR_W-1:0] write_q;
  logic [       COUNT_W-1:0] count_q;
  logic [INFLIGHT_DEPTH-1:0] closed_now;
  logic                      pop;

  always_comb begin
    for (int entry = 0; entry < INFLIGHT_DEPTH; entry++) begin
      closed_now[entry] = !gate[vc_q[entry]];
    end
  end

  // Done strobes with nothing in flight are ignored
  assign pop   = done && (count_q != '0);
  assign count = count_q;
  assign full  = count_q == COUNT_W'(INFLIGHT_DEPTH);

  always_ff @(posedge clk) begin
    if (rst) begin
      occupied_q <= '0;
      closed_q   <= '0;
      read_q     <= '0;
      write_q    <= '0;
      count_q    <= '0;
      overrun    <= 1'b0;
    end else begin
      closed_q <= closed_q | (closed_now & occupied_q);
      overrun  <= pop && (closed_q[read_q] || closed_now[read_q]);
      if (pop) begin
        occupied_q[read_q] <= 1'b0;
        read_q <= read_q + PTR_W'(1);
      end
      if (push) begin
        occupied_q[write_q] <= 1'b1;
        closed_q[write_q] <= 1'b0;
        write_q <= write_q + PTR_W'(1);
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      vc_q[write_q] <= push_vc;
    end
  end

endmodule
