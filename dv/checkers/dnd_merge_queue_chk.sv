// Assertions for the merge queue: occupancy, handshake and message conservation
module dnd_merge_queue_chk
  import dnd_pkg::*;
#(
    // The bound unit's port count overrides the package's shipped count on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter int FIFO_DEPTH = 8,
    localparam int COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic       [NUM_PORTS-1:0]              rx_valid,
    input logic       [NUM_PORTS-1:0]              rx_ready,
    input rx_msg_t                                 rx_msg    [NUM_PORTS],
    input logic       [NUM_PORTS-1:0]              write,
    input logic       [NUM_PORTS-1:0]              read,
    input logic       [NUM_PORTS-1:0]              staged,
    input logic       [NUM_PORTS-1:0]              head_valid,
    input logic       [NUM_PORTS-1:0]              pop,
    input logic       [NUM_PORTS-1:0][COUNT_W-1:0] count,
    input logic       [NUM_PORTS-1:0][COUNT_W-1:0] unread,
    input logic                                    out_valid,
    input logic                                    out_ready,
    input queue_msg_t                              out_data
);

  localparam int TALLY_W = 32;

  // Conservation: everything taken in is held or has gone out
  logic [TALLY_W-1:0] taken_in;
  logic [TALLY_W-1:0] given_out;
  logic [TALLY_W-1:0] held;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_in  <= '0;
      given_out <= '0;
    end else begin
      taken_in  <= taken_in + TALLY_W'($countones(rx_valid & rx_ready));
      given_out <= given_out + TALLY_W'(out_valid && out_ready);
    end
  end

  always_comb begin
    held = TALLY_W'(out_valid);
    for (int port = 0; port < NUM_PORTS; port++) held += TALLY_W'(count[port]);
  end

  a_conserved :
  assert property (@(posedge clk) disable iff (rst) taken_in - given_out == held)
  else $error("merge queue: %0d taken in, %0d given out, %0d held", taken_in, given_out, held);

  // Order: messages leave in the order of acceptance, by cycle and then by port, each once
  queue_msg_t accepted     [$];
  queue_msg_t expected;
  logic       any_accepted;

  always_ff @(posedge clk) begin
    if (rst) begin
      accepted.delete();
    end else begin
      if (out_valid && out_ready && (accepted.size() != 0)) begin
        void'(accepted.pop_front());
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rx_valid[port] && rx_ready[port]) begin
          accepted.push_back('{port: PORT_W'(port), msg: rx_msg[port]});
        end
      end
    end
  end

  always_comb begin
    any_accepted = accepted.size() != 0;
    expected = any_accepted ? accepted[0] : '0;
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (rst)
      (out_valid && out_ready) |-> (any_accepted && out_data == expected))
  else
    $error("merge queue: port %0d message left out of order, or was never accepted", out_data.port);

  a_no_accept_in_reset :
  assert property (@(posedge clk) rst |-> rx_ready == '0)
  else $error("merge queue: ready in reset");

  a_stable :
  assert property (@(posedge clk) disable iff (rst)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )))
  else $error("merge queue: output changed or dropped while held");

  logic reset_q;

  always_ff @(posedge clk) begin
    reset_q <= rst;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_bound :
    assert property (@(posedge clk) disable iff (rst) count[port] <= COUNT_W'(FIFO_DEPTH))
    else $error("merge queue: port %0d holds more than %0d", port, FIFO_DEPTH);

    // Ready is gated by reset itself, so the edge on which reset falls is left out
    a_ready_is_not_full :
    assert property (@(posedge clk) disable iff (rst || reset_q)
        rx_ready[port] == (count[port] != COUNT_W'(FIFO_DEPTH)))
    else $error("merge queue: port %0d ready does not follow its occupancy", port);

    a_no_write_when_full :
    assert property (@(posedge clk) disable iff (rst)
        write[port] |-> unread[port] < COUNT_W'(FIFO_DEPTH))
    else $error("merge queue: port %0d RAM written while full", port);

    a_no_read_when_empty :
    assert property (@(posedge clk) disable iff (rst) read[port] |-> unread[port] != '0)
    else $error("merge queue: port %0d RAM read while empty", port);

    a_split :
    assert property (@(posedge clk) disable iff (rst)
        count[port] == unread[port] + COUNT_W'(staged[port]) + COUNT_W'(head_valid[port]))
    else $error("merge queue: port %0d occupancy does not add up", port);

    a_pop_head :
    assert property (@(posedge clk) disable iff (rst) pop[port] |-> head_valid[port])
    else $error("merge queue: port %0d popped with no head", port);
  end

  a_one_pop :
  assert property (@(posedge clk) disable iff (rst) $onehot0(pop))
  else $error("merge queue: more than one pop in a cycle");

  // Cover points
  logic [NUM_PORTS-1:0] full;
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) full[p] = count[p] == COUNT_W'(FIFO_DEPTH);
  end

  c_fifo_full :
  cover property (@(posedge clk) disable iff (rst) full != '0);

  c_all_ports_write :
  cover property (@(posedge clk) disable iff (rst) &write);

  c_out_stall :
  cover property (@(posedge clk) disable iff (rst) out_valid && !out_ready);

endmodule
