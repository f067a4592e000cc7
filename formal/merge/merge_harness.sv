// Formal harness of the ingress ports and the merge queue, with one tagged message

// We split the proof in two. The progress task proves from reset, on free arrivals and
// under the servo rule below, that every message leaves within WAIT_LIMIT cycles. The
// prove and cover tasks take that bound as an assumption, with the ingress ports in
// front, while they prove the order, the contents and the lemmas on the queue.
`ifdef PROGRESS_TASK
`define WAIT_CHECK(expr) assert (expr)
`define TAG_CHECK(expr)
`else
`define WAIT_CHECK(expr) assume (expr)
`define TAG_CHECK(expr) assert (expr)
`endif

module merge_harness
  import dnd_pkg::*;
#(
    parameter int PORTS = 2,
    parameter int FIFO_DEPTH = 2,
    parameter int STAMP_W = 7,
    parameter int WINDOW = 8,
    parameter int SERVICE = 4,
    parameter int GAP = 8,
    parameter int WAIT_LIMIT = 43,
    localparam int PICK_W = $clog2(PORTS)
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic      [  PORTS-1:0]                rx_valid,
    input logic      [  PORTS-1:0][   CHAN_W-1:0] rx_channel,
    input logic      [  PORTS-1:0][PAYLOAD_W-1:0] rx_payload,
    input logic      [  PORTS-1:0]                rx_error,
    input logic      [  PORTS-1:0]                rx_strobe,
    input port_cfg_t [  PORTS-1:0]                port_cfg,
    input logic      [  PORTS-1:0]                window_clear,
    input logic                                   upd_tick,
    input time_t                                  now,
    input logic      [EPOCH_W-1:0]                epoch,
    input logic                                   out_ready,
    input logic                                   pick,
    input logic      [ PICK_W-1:0]                pick_port
);

  localparam int ADDR_W = $clog2(FIFO_DEPTH);
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int HELD_W = $clog2(PORTS * FIFO_DEPTH + 2);
  localparam int SLOTS = FIFO_DEPTH + 1;
  localparam int SLOT_W = $clog2(SLOTS + 1);
  localparam logic [STAMP_W-1:0] AGE_LIMIT = STAMP_W'((1 << (STAMP_W - 1)) - 1);
  localparam int SERVICE_W = $clog2(SERVICE + 1);

  if (WAIT_LIMIT > int'(AGE_LIMIT)) begin : g_bad_limit
    $error("merge_harness: WAIT_LIMIT must lie below 2^(STAMP_W-1)");
  end

  typedef struct packed {
    rx_msg_t            msg;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  dnd_time_bus_if bus ();
  dnd_tick_if ticks ();
  dnd_rx_if rx_path[PORTS] ();
  dnd_queue_if queue ();

  // Time bus, with the cycle count running from any start value
  logic [CYCLE_W-1:0] cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + CYCLE_W'(1);
  end

  assign bus.valid = 1'b1;
  assign bus.now = now;
  assign bus.cycle = cycle;
  assign bus.freq = FREQ_NOM;
  assign bus.epoch = epoch;
  assign bus.step_valid = 1'b0;
  assign bus.step = '0;

  assign ticks.pps = 1'b0;
  assign ticks.tick = 1'b0;
  assign ticks.grid = 1'b0;
  assign ticks.upd_tick = upd_tick;

  // Design
`ifdef PROGRESS_TASK
  // Arrivals go straight to the queue in any pattern, a superset of what the ports offer.
  // Their contents do not matter here.
  for (genvar port = 0; port < PORTS; port++) begin : g_arrival
    assign rx_path[port].valid = rx_valid[port];
    assign rx_path[port].msg   = '0;
  end
`else
  logic       [PORTS-1:0] babbling;
  rx_events_t             events   [PORTS];

  for (genvar port = 0; port < PORTS; port++) begin : g_ingress
    dnd_ingress_port #(
        .PORT_ID(port),
        .WINDOW (WINDOW)
    ) u_ingress_port (
        .clk         (clk),
        .rst         (rst),
        .rx_valid    (rx_valid[port]),
        .rx_channel  (rx_channel[port]),
        .rx_payload  (rx_payload[port]),
        .rx_error    (rx_error[port]),
        .rx_strobe   (rx_strobe[port]),
        .cfg         (port_cfg[port]),
        .window_clear(window_clear[port]),
        .babbling    (babbling[port]),
        .events      (events[port]),
        .bus         (bus),
        .ticks       (ticks),
        .out         (rx_path[port])
    );
  end
`endif

  dnd_merge_queue #(
      .NUM_PORTS (PORTS),
      .FIFO_DEPTH(FIFO_DEPTH),
      .STAMP_W   (STAMP_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .bus(bus),
      .rx (rx_path),
      .out(queue)
  );

  assign queue.ready = out_ready;

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst == !started);
  end

`ifdef PROGRESS_TASK
  // The servo takes one message at a time and is back for the next within 64 cycles of
  // the handshake (doc/sections/servo.rst, Cycle budget). Scaled down to the narrowed
  // queue, a presented message is taken by its SERVICE-th cycle on out.valid.
  logic [SERVICE_W-1:0] presented;

  always_ff @(posedge clk) begin
    if (rst || !queue.valid || queue.ready) begin
      presented <= '0;
    end else begin
      presented <= presented + SERVICE_W'(1);
    end
  end

  always_comb begin
    if (started && !rst && queue.valid && presented == SERVICE_W'(SERVICE - 1)) begin
      assume (out_ready);
    end
  end
`endif

  // Messages in and out
  logic    [PORTS-1:0] accept;
  logic    [PORTS-1:0] full;
  rx_msg_t             offered    [PORTS];
  logic                leave;
  logic    [PORTS-1:0] leave_from;
  logic    [ HELD_W:0] arrivals;
  logic    [ HELD_W:0] held;

  for (genvar port = 0; port < PORTS; port++) begin : g_accept
    assign accept[port]     = rx_path[port].valid && rx_path[port].ready;
    assign offered[port]    = rx_path[port].msg;
    assign full[port]       = !rx_path[port].ready;
    assign leave_from[port] = leave && (queue.data.port == PORT_W'(port));
  end

  assign leave = queue.valid && queue.ready;

  always_comb begin
    arrivals = '0;
    for (int port = 0; port < PORTS; port++) begin
      arrivals += (HELD_W + 1)'(accept[port]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      held <= held + arrivals - (HELD_W + 1)'(leave);
    end
  end

  // Enqueue stamps of the messages each port has in the queue, oldest first, kept from the
  // two handshakes alone
  logic [STAMP_W-1:0] stamp_now;
  logic [STAMP_W-1:0] queued_stamp     [PORTS] [SLOTS];
  logic [STAMP_W-1:0] queued_stamp_next[PORTS] [SLOTS];
  logic [ SLOT_W-1:0] queued           [PORTS];
  logic [ SLOT_W-1:0] queued_after_pop [PORTS];
  logic [ SLOT_W-1:0] queued_next      [PORTS];

  assign stamp_now = cycle[STAMP_W-1:0];

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      queued_stamp_next[port] = queued_stamp[port];
      queued_after_pop[port]  = queued[port];
      if (leave_from[port]) begin
        for (int slot = 0; slot < SLOTS - 1; slot++) begin
          queued_stamp_next[port][slot] = queued_stamp[port][slot+1];
        end
        queued_after_pop[port] = queued[port] - SLOT_W'(1);
      end
      queued_next[port] = queued_after_pop[port];
      if (accept[port]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (SLOT_W'(slot) == queued_after_pop[port]) begin
            queued_stamp_next[port][slot] = stamp_now;
          end
        end
        queued_next[port] = queued_after_pop[port] + SLOT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rst) begin
        queued[port] <= '0;
      end else begin
        queued[port] <= queued_next[port];
      end
      queued_stamp[port] <= queued_stamp_next[port];
    end
  end

  function automatic logic [STAMP_W-1:0] age(input logic [STAMP_W-1:0] stamp);
    return stamp_now - stamp;
  endfunction

  // Every queued message leaves within WAIT_LIMIT cycles of its enqueue. The limit lies
  // below 2^(STAMP_W-1), so this also gives the order rule of the queue its condition.
  always_comb begin
    if (started && !rst) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (SLOT_W'(slot) < queued[port]) begin
            `WAIT_CHECK(age(queued_stamp[port][slot]) <= STAMP_W'(WAIT_LIMIT));
          end
        end
      end
    end
  end

  // Tag one accepted message, chosen freely, and count the messages ahead of it
  logic                  tag_pending;
  logic                  tag_done;
  logic    [ PICK_W-1:0] tag_port;
  rx_msg_t               tag_msg;
  logic    [STAMP_W-1:0] tag_stamp;
  logic    [ SLOT_W-1:0] tag_index;
  logic    [   HELD_W:0] ahead;
  logic                  take_tag;
  logic                  tag_leaves;
  logic    [   HELD_W:0] lower_ports;

  assign take_tag   = started && !rst && pick && accept[pick_port] && !tag_pending && !tag_done;
  assign tag_leaves = tag_pending && leave && (ahead == '0);

  always_comb begin
    lower_ports = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (port < int'(pick_port)) begin
        lower_ports += (HELD_W + 1)'(accept[port]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_pending <= 1'b0;
      tag_done    <= 1'b0;
    end else if (take_tag) begin
      tag_pending <= 1'b1;
      tag_port    <= pick_port;
      tag_msg     <= offered[pick_port];
      tag_stamp   <= stamp_now;
      tag_index   <= queued_after_pop[pick_port];
      ahead       <= held - (HELD_W + 1)'(leave) + lower_ports;
    end else if (tag_leaves) begin
      tag_pending <= 1'b0;
      tag_done    <= 1'b1;
    end else if (tag_pending && leave) begin
      ahead <= ahead - (HELD_W + 1)'(1);
      if (leave_from[tag_port]) begin
        tag_index <= tag_index - SLOT_W'(1);
      end
    end
  end

  // Properties
  always_comb begin
    if (started && !rst) begin
      assert (!queue.valid || held != '0);
      if (tag_pending) begin
        `TAG_CHECK(ahead < held);
      end
      if (tag_leaves) begin
        `TAG_CHECK(queue.data.port == PORT_W'(tag_port));
        `TAG_CHECK(queue.data.msg == tag_msg);
      end
    end
  end

  // Lemmas for the induction. They read the queue's registers by hierarchical name and
  // are proved along with the properties above, which alone are not inductive.
  logic   [ADDR_W-1:0] write_ptr   [PORTS];
  logic   [ADDR_W-1:0] read_ptr    [PORTS];
  logic                shown       [PORTS];
  entry_t              staged_entry[PORTS];
  entry_t              head        [PORTS];
  entry_t              ram         [PORTS] [FIFO_DEPTH];
  entry_t              in_fifo     [PORTS] [FIFO_DEPTH];
  logic   [ PORTS-1:0] out_from;

  for (genvar port = 0; port < PORTS; port++) begin : g_view
    assign write_ptr[port]    = dut.g_fifo[port].write_ptr;
    assign read_ptr[port]     = dut.g_fifo[port].read_ptr;
    assign shown[port]        = dut.g_fifo[port].shown;
    assign staged_entry[port] = entry_t'(dut.g_fifo[port].staged_entry);
    assign head[port]         = entry_t'(dut.head[port]);
    assign out_from[port]     = queue.valid && (queue.data.port == PORT_W'(port));
    for (genvar slot = 0; slot < FIFO_DEPTH; slot++) begin : g_slot
      assign ram[port][slot] = entry_t'(dut.g_fifo[port].u_ram.g_flops.mem[slot]);
    end
  end

  // The FIFO of each port in order: head register, unread RAM words, staged write
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int position = 0; position < FIFO_DEPTH; position++) begin
        int unsigned behind_head;
        behind_head = position - int'(shown[port]);
        if (shown[port] && position == 0) begin
          in_fifo[port][position] = head[port];
        end else if (behind_head < int'(dut.unread[port])) begin
          in_fifo[port][position] = ram[port][ADDR_W'(read_ptr[port]+ADDR_W'(behind_head))];
        end else begin
          in_fifo[port][position] = staged_entry[port];
        end
      end
    end
  end

  function automatic logic before_tag(input int port, input int slot);
    logic [STAMP_W-1:0] slot_age;
    logic [STAMP_W-1:0] tag_age;
    slot_age = age(queued_stamp[port][slot]);
    tag_age  = age(tag_stamp);
    if (port == int'(tag_port)) begin
      return SLOT_W'(slot) < tag_index;
    end
    return (slot_age > tag_age) || ((slot_age == tag_age) && (port < int'(tag_port)));
  endfunction

  // Oldest shown head among ports first to first + number - 1, the lower port on a tie
  function automatic logic oldest_valid(input int first, input int number);
    logic found;
    found = 1'b0;
    for (int port = first; port < first + number; port++) begin
      found |= shown[port];
    end
    return found;
  endfunction

  function automatic logic [PICK_W-1:0] oldest_port(input int first, input int number);
    logic               found;
    logic [ PICK_W-1:0] best;
    logic [STAMP_W-1:0] best_age;
    found    = 1'b0;
    best     = '0;
    best_age = '0;
    for (int port = first; port < first + number; port++) begin
      if (shown[port] && (!found || age(head[port].stamp) > best_age)) begin
        found    = 1'b1;
        best     = PICK_W'(port);
        best_age = age(head[port].stamp);
      end
    end
    return best;
  endfunction

  logic [HELD_W:0] ahead_found;
  logic [HELD_W:0] fifo_total;
  logic [HELD_W:0] queued_total;

  always_comb begin
    ahead_found  = '0;
    fifo_total   = (HELD_W + 1)'(queue.valid);
    queued_total = '0;
    for (int port = 0; port < PORTS; port++) begin
      fifo_total += (HELD_W + 1)'(dut.count[port]);
      queued_total += (HELD_W + 1)'(queued[port]);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (SLOT_W'(slot) < queued[port] && before_tag(port, slot)) begin
          ahead_found += (HELD_W + 1)'(1);
        end
      end
    end
  end

  always_comb begin
    if (started && !rst) begin
      assert (fifo_total == held);
      assert (queued_total == held);
      if (queue.valid) begin
        assert (queue.data.port < PORT_W'(PORTS));
      end

      for (int port = 0; port < PORTS; port++) begin
        assert (dut.count[port] <= COUNT_W'(FIFO_DEPTH));
        assert (dut.unread[port] <= COUNT_W'(FIFO_DEPTH));
        assert (int'(dut.count[port]) ==
                int'(dut.unread[port]) + int'(dut.staged[port]) + int'(shown[port]));
        assert (ADDR_W'(write_ptr[port] - read_ptr[port]) == ADDR_W'(dut.unread[port]));
        assert (queued[port] == SLOT_W'(dut.count[port]) + SLOT_W'(out_from[port]));

        // Ages along the path: staged 1, unread RAM words 2 or more, head 3 or more
        if (dut.staged[port]) begin
          assert (age(staged_entry[port].stamp) == STAMP_W'(1));
        end
        if (shown[port]) begin
          assert (age(head[port].stamp) >= STAMP_W'(3));
        end else begin
          assert (dut.unread[port] <= COUNT_W'(1));
          if (dut.unread[port] != '0) begin
            assert (age(ram[port][read_ptr[port]].stamp) == STAMP_W'(2));
          end
        end
        if (dut.group_ok && !shown[port]) begin
          assert (dut.unread[port] == '0);
        end

        for (int position = 0; position < FIFO_DEPTH; position++) begin
          if (COUNT_W'(position) < dut.count[port]) begin
            assert (in_fifo[port][position].stamp ==
                    queued_stamp[port][position+int'(out_from[port])]);
          end
        end

        for (int slot = 0; slot + 1 < SLOTS; slot++) begin
          if (SLOT_W'(slot + 1) < queued[port]) begin
            assert (age(queued_stamp[port][slot]) > age(queued_stamp[port][slot+1]));
          end
        end
      end

      // The output register holds the oldest message in the queue
      if (queue.valid) begin
        for (int port = 0; port < PORTS; port++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (SLOT_W'(slot) < queued[port] && !(out_from[port] && slot == 0)) begin
              assert ((age(queued_stamp[queue.data.port[PICK_W-1:0]][0]) >
                       age(queued_stamp[port][slot])) ||
                      ((age(queued_stamp[queue.data.port[PICK_W-1:0]][0]) ==
                        age(queued_stamp[port][slot])) && (int'(queue.data.port) < port)));
            end
          end
        end
      end

      // Snapshots of the arbiter match the heads they were taken from
      if (dut.group_ok) begin
        for (int group = 0; group < 2; group++) begin
          assert (dut.group_reg[group].valid == oldest_valid(group * PORTS / 2, PORTS / 2));
          if (dut.group_reg[group].valid) begin
            assert (dut.group_reg[group].port == oldest_port(group * PORTS / 2, PORTS / 2));
            assert (dut.group_reg[group].stamp == head[dut.group_reg[group].port].stamp);
          end
        end
      end
      if (dut.winner_ok) begin
        assert (dut.winner_valid == oldest_valid(0, PORTS));
        if (dut.winner_valid) begin
          assert (dut.winner_port == oldest_port(0, PORTS));
        end
      end

      // The tag, where it is held
      if (tag_pending) begin
        `TAG_CHECK(tag_index < queued[tag_port]);
        `TAG_CHECK(queued_stamp[tag_port][tag_index] == tag_stamp);
        `TAG_CHECK(ahead == ahead_found);
        if (out_from[tag_port] && tag_index == '0) begin
          `TAG_CHECK(queue.data.msg == tag_msg);
        end else begin
          `TAG_CHECK(in_fifo[tag_port][tag_index-SLOT_W'(out_from[tag_port])].msg == tag_msg);
        end
      end
    end
  end

`ifdef PROGRESS_TASK
  // Lemma for the progress task. A message alone in the queue leaves within 11 cycles and
  // every message ahead of it adds at most GAP, so its age plus GAP per message ahead
  // stays within WAIT_LIMIT, which is 11 + 4 GAP with at most four ahead.
  function automatic logic precedes(input int port, input int slot, input int other_port,
                                    input int other_slot);
    logic [STAMP_W-1:0] slot_age;
    logic [STAMP_W-1:0] other_age;
    slot_age  = age(queued_stamp[port][slot]);
    other_age = age(queued_stamp[other_port][other_slot]);
    if (port == other_port) begin
      return slot < other_slot;
    end
    return (slot_age > other_age) || ((slot_age == other_age) && (port < other_port));
  endfunction

  logic [HELD_W:0] ahead_of[PORTS][SLOTS];

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        ahead_of[port][slot] = '0;
        for (int other_port = 0; other_port < PORTS; other_port++) begin
          for (int other_slot = 0; other_slot < SLOTS; other_slot++) begin
            if (SLOT_W'(other_slot) < queued[other_port] && precedes(
                    other_port, other_slot, port, slot
                )) begin
              ahead_of[port][slot] += (HELD_W + 1)'(1);
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (started && !rst) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (SLOT_W'(slot) < queued[port]) begin
            assert (int'(age(queued_stamp[port][slot])) + int'(ahead_of[port][slot]) * GAP <=
                    WAIT_LIMIT);
          end
        end
      end
    end
  end
`endif

  // A full FIFO while the tag waits, then the tag leaves
  logic full_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      full_seen <= 1'b0;
    end else if (tag_pending && (full != '0)) begin
      full_seen <= 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      cover (tag_leaves && full_seen);
    end
  end

`ifdef PROGRESS_TASK
  // A message taken in the last cycle the servo may hold it, with every FIFO full
  always_comb begin
    if (started && !rst) begin
      cover (leave && presented == SERVICE_W'(SERVICE - 1) && full == '1);
    end
  end
`endif

endmodule
