// Per-port FIFOs of accepted messages and the oldest-first arbiter towards the servo.
// Every FIFO keeps its head in the RAM's read register, and the arbiter takes the minimum
// enqueue stamp over the eight heads in two pipeline stages. We use a result only when it
// came from a snapshot in which every non-empty FIFO showed its head and which was taken
// after the last pop, so it is always the oldest message in the queue.
module dnd_merge_queue
  import dnd_pkg::*;
#(
    // The build's own port count overrides the package's shipped count on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic                clk,
    input logic                rst,
          dnd_time_bus_if.user bus,
          dnd_rx_if.dst        rx [NUM_PORTS],
          dnd_queue_if.src     out
);

  localparam int FIFO_DEPTH = 8;
  localparam int ADDR_W = $clog2(FIFO_DEPTH);
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FIFO_DEPTH);
  localparam int GROUP = NUM_PORTS / 2;

  typedef struct packed {
    rx_msg_t            msg;
    logic [CYCLE_W-1:0] stamp;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic [CYCLE_W-1:0] stamp;
  } contender_t;

  // b wins only when strictly older, so the lower port keeps a tie
  function automatic contender_t older(input contender_t a, input contender_t b);
    logic [CYCLE_W-1:0] difference;
    difference = b.stamp - a.stamp;
    if (b.valid && (!a.valid || difference[CYCLE_W-1])) begin
      return b;
    end
    return a;
  endfunction

  entry_t                 head       [NUM_PORTS];
  logic   [NUM_PORTS-1:0] head_valid;
  logic   [NUM_PORTS-1:0] settled;
  logic   [NUM_PORTS-1:0] pop;
  logic                   load;
  logic   [   PORT_W-1:0] load_port;

  // FIFOs
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_fifo
    logic   [COUNT_W-1:0] count;
    logic   [COUNT_W-1:0] unread;
    logic   [ ADDR_W-1:0] write_ptr;
    logic   [ ADDR_W-1:0] read_ptr;
    logic                 accept;
    logic                 staged;
    entry_t               staged_entry;
    logic                 read;
    logic                 shown;

    assign rx[port].ready = !rst && (count != FULL);
    assign accept = rx[port].valid && rx[port].ready;
    assign read = (unread != '0) && (!head_valid[port] || pop[port]);
    assign head_valid[port] = shown;
    assign settled[port] = shown || (count == '0);

    always_ff @(posedge clk) begin
      if (rst) begin
        count <= '0;
      end else begin
        count <= count + COUNT_W'(accept) - COUNT_W'(pop[port]);
      end
    end

    // Stage the write so the port's decision does not reach into the RAM
    always_ff @(posedge clk) begin
      if (rst) begin
        staged <= 1'b0;
      end else begin
        staged <= accept;
      end
    end

    always_ff @(posedge clk) begin
      if (accept) begin
        staged_entry.msg   <= rx[port].msg;
        staged_entry.stamp <= bus.cycle;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        write_ptr <= '0;
        read_ptr  <= '0;
        unread    <= '0;
        shown     <= 1'b0;
      end else begin
        if (staged) begin
          write_ptr <= write_ptr + ADDR_W'(1);
        end
        if (read) begin
          read_ptr <= read_ptr + ADDR_W'(1);
        end
        unread <= unread + COUNT_W'(staged) - COUNT_W'(read);
        if (read) begin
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
        .we   (staged),
        .waddr(write_ptr),
        .wdata(staged_entry),
        .re   (read),
        .raddr(read_ptr),
        .rdata(head[port])
    );

    assign pop[port] = load && (load_port == PORT_W'(port));
  end

  // Arbiter, first stage: oldest of each group of four
  contender_t contender   [NUM_PORTS];
  contender_t group_best  [        2];
  contender_t group_reg   [        2];
  logic       snapshot_ok;
  logic       group_ok;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_contender
    assign contender[port] = '{
            valid: head_valid[port],
            port: PORT_W'(port),
            stamp: head[port].stamp
        };
  end

  for (genvar group = 0; group < 2; group++) begin : g_group
    contender_t pair_low;
    contender_t pair_high;

    assign pair_low = older(contender[group*GROUP], contender[group*GROUP+1]);
    assign pair_high = older(contender[group*GROUP+2], contender[group*GROUP+3]);
    assign group_best[group] = older(pair_low, pair_high);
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
  contender_t              best;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    winner_valid;
  logic       [PORT_W-1:0] winner_port;
  logic                    winner_ok;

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
      out_data.port <= winner_port;
      out_data.msg  <= head[winner_port].msg;
    end
  end

  assign out.valid = out_valid;
  assign out.data  = out_data;

endmodule
