// Per-port FIFOs of accepted messages and the oldest-first arbiter towards the servo.
// Every FIFO keeps its head in the RAM's read register, and the arbiter finds the oldest
// enqueue stamp over the heads in two pipeline stages, first within each half of the
// ports and then between the halves. We use a result only when it came from a snapshot in
// which every non-empty FIFO showed its head and which was taken after the last pop, so
// it is always the oldest message in the queue.
module dnd_merge_queue
  import dnd_pkg::*;
#(
    // The build's own port count overrides the package's shipped count on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter int FIFO_DEPTH = 8,
    parameter int STAMP_W = CYCLE_W
) (
    input logic                clk,
    input logic                rst,
          dnd_time_bus_if.user bus,
          dnd_rx_if.dst        rx [NUM_PORTS],
          dnd_queue_if.src     out
);

  localparam int ADDR_W = $clog2(FIFO_DEPTH);
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FIFO_DEPTH);
  localparam int INDEX_W = $clog2(NUM_PORTS);
  localparam int GROUP = NUM_PORTS / 2;

  localparam bit PORTS_POWER_OF_TWO = (NUM_PORTS & (NUM_PORTS - 1)) == 0;

  if (NUM_PORTS < 2 || NUM_PORTS > (1 << PORT_W) || !PORTS_POWER_OF_TWO) begin : g_bad_ports
    $error("dnd_merge_queue: NUM_PORTS must be a power of two from 2 to %0d", 1 << PORT_W);
  end

  if (FIFO_DEPTH < 2 || (FIFO_DEPTH & (FIFO_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("dnd_merge_queue: FIFO_DEPTH must be a power of two of at least 2");
  end

  if (STAMP_W < 2 || STAMP_W > CYCLE_W) begin : g_bad_stamp
    $error("dnd_merge_queue: STAMP_W must lie between 2 and %0d", CYCLE_W);
  end

  typedef struct packed {
    rx_msg_t            msg;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] port;
    logic [STAMP_W-1:0] stamp;
  } contender_t;

  // Stamp a is strictly older than stamp b, modulo 2^STAMP_W
  function automatic logic older_than(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] difference;
    difference = a - b;
    return difference[STAMP_W-1];
  endfunction

  // b wins only when strictly older, so the lower port keeps a tie
  function automatic contender_t older(input contender_t a, input contender_t b);
    if (b.valid && (!a.valid || older_than(b.stamp, a.stamp))) begin
      return b;
    end
    return a;
  endfunction

  entry_t                               head       [NUM_PORTS];
  logic    [NUM_PORTS-1:0]              head_valid;
  logic    [NUM_PORTS-1:0]              settled;
  logic    [NUM_PORTS-1:0]              pop;
  logic    [NUM_PORTS-1:0]              rx_valid;
  logic    [NUM_PORTS-1:0]              rx_ready;
  rx_msg_t                              rx_msg     [NUM_PORTS];
  logic    [NUM_PORTS-1:0]              staged;
  logic    [NUM_PORTS-1:0]              read;
  logic    [NUM_PORTS-1:0][COUNT_W-1:0] count;
  logic    [NUM_PORTS-1:0][COUNT_W-1:0] unread;
  logic                                 load;
  logic    [  INDEX_W-1:0]              load_port;

  // FIFOs
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_fifo
    logic   [ADDR_W-1:0] write_ptr;
    logic   [ADDR_W-1:0] read_ptr;
    logic                accept;
    entry_t              staged_entry;
    logic                shown;

    assign rx_valid[port] = rx[port].valid;
    assign rx_msg[port] = rx[port].msg;
    assign rx_ready[port] = !rst && (count[port] != FULL);
    assign rx[port].ready = rx_ready[port];
    assign accept = rx_valid[port] && rx_ready[port];
    assign read[port] = (unread[port] != '0) && (!head_valid[port] || pop[port]);
    assign head_valid[port] = shown;
    assign settled[port] = shown || (count[port] == '0);

    always_ff @(posedge clk) begin
      if (rst) begin
        count[port] <= '0;
      end else begin
        count[port] <= count[port] + COUNT_W'(accept) - COUNT_W'(pop[port]);
      end
    end

    // Stage the write so the port's decision does not reach into the RAM
    always_ff @(posedge clk) begin
      if (rst) begin
        staged[port] <= 1'b0;
      end else begin
        staged[port] <= accept;
      end
    end

    always_ff @(posedge clk) begin
      if (accept) begin
        staged_entry.msg   <= rx_msg[port];
        staged_entry.stamp <= bus.cycle[STAMP_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        write_ptr    <= '0;
        read_ptr     <= '0;
        unread[port] <= '0;
        shown        <= 1'b0;
      end else begin
        if (staged[port]) begin
          write_ptr <= write_ptr + ADDR_W'(1);
        end
        if (read[port]) begin
          read_ptr <= read_ptr + ADDR_W'(1);
        end
        unread[port] <= unread[port] + COUNT_W'(staged[port]) - COUNT_W'(read[port]);
        if (read[port]) begin
          shown <= 1'b1;
        end else if (pop[port]) begin
          shown <= 1'b0;
        end
      end
    end

    dnd_ram_1r1w #(
        .WIDTH($bits(entry_t)),
        .DEPTH(FIFO_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (staged[port]),
        .waddr(write_ptr),
        .wdata(staged_entry),
        .re   (read[port]),
        .raddr(read_ptr),
        .rdata(head[port])
    );

    assign pop[port] = load && (load_port == INDEX_W'(port));
  end

  // Arbiter, first stage: oldest of each half
  contender_t contender   [NUM_PORTS];
  contender_t group_best  [        2];
  contender_t group_reg   [        2];
  logic       snapshot_ok;
  logic       group_ok;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_contender
    assign contender[port] = '{
            valid: head_valid[port],
            port: INDEX_W'(port),
            stamp: head[port].stamp
        };
  end

  // Every pair of a half is compared at once, so the stage holds one compare and a select
  for (genvar group = 0; group < 2; group++) begin : g_group
    contender_t             member[GROUP];
    logic       [GROUP-1:0] wins;

    for (genvar index = 0; index < GROUP; index++) begin : g_member
      assign member[index] = contender[group*GROUP+index];
    end

    always_comb begin
      for (int index = 0; index < GROUP; index++) begin
        wins[index] = member[index].valid;
        for (int other = 0; other < GROUP; other++) begin
          if (other < index) begin
            wins[index] &= !member[other].valid ||
                older_than(member[index].stamp, member[other].stamp);
          end else if (other > index) begin
            wins[index] &= !member[other].valid ||
                !older_than(member[other].stamp, member[index].stamp);
          end
        end
      end
    end

    // Stamps more than 2^(STAMP_W-1) apart can leave three heads beating one another in a
    // ring. We then take the lowest valid port rather than stall the queue.
    always_comb begin
      logic found;
      group_best[group] = '0;
      found = 1'b0;
      for (int index = 0; index < GROUP; index++) begin
        if (wins[index] && !found) begin
          group_best[group] = member[index];
          found = 1'b1;
        end
      end
      for (int index = 0; index < GROUP; index++) begin
        if (member[index].valid && !found) begin
          group_best[group] = member[index];
          found = 1'b1;
        end
      end
    end
  end

  // A snapshot taken in a load cycle still shows the head being popped
  assign snapshot_ok = (&settled) && !load;

  always_ff @(posedge clk) begin
    if (rst) begin
      group_ok <= 1'b0;
    end else begin
      group_ok <= snapshot_ok;
    end
  end

  always_ff @(posedge clk) begin
    group_reg <= group_best;
  end

  // Second stage: oldest overall
  /* verilator lint_off UNUSEDSIGNAL */
  // The winning stamp itself is not needed past this stage
  contender_t               best;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     winner_valid;
  logic       [INDEX_W-1:0] winner_port;
  logic                     winner_ok;

  assign best = older(group_reg[0], group_reg[1]);

  always_ff @(posedge clk) begin
    if (rst) begin
      winner_ok <= 1'b0;
    end else begin
      winner_ok <= group_ok && !load;
    end
  end

  always_ff @(posedge clk) begin
    winner_valid <= best.valid;
    winner_port  <= best.port;
  end

  // Output register
  logic       out_valid;
  queue_msg_t out_data;

  assign load = winner_ok && winner_valid && (!out_valid || out.ready);
  assign load_port = winner_port;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (out.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data.port <= PORT_W'(winner_port);
      out_data.msg  <= head[winner_port].msg;
    end
  end

  assign out.valid = out_valid;
  assign out.data  = out_data;

endmodule
