// Time of day plus an interval, modulo one second, in two stages
module dnd_egress_port_time_add
  import dnd_egress_pkg::*;
(
    input  logic            clk,
    input  logic [NS_W-1:0] base,
    input  logic [NS_W-1:0] addend,
    output logic [NS_W-1:0] sum,
    output logic [  NS_W:0] sum_hi
);

  localparam logic [NS_W:0] SECOND = {1'b0, NS_PER_SEC};

  // The sum less one second is formed beside the sum, and its sign tells the wrap, so that
  // the second stage has the wrap from a register and no compare ahead of its adder
  logic [  NS_W:0] raw;
  // Only the sign is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NS_W+1:0] less_second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            over;

  always_ff @(posedge clk) begin
    raw         <= {1'b0, base} + {1'b0, addend};
    less_second <= {2'b00, base} + {2'b00, addend} - {1'b0, SECOND};
  end

  assign over = !less_second[NS_W+1];

  // The sum again one second later, so that a watch can subtract without a wrap
  always_ff @(posedge clk) begin
    sum    <= over ? NS_W'(raw - SECOND) : raw[NS_W-1:0];
    sum_hi <= over ? raw : raw + SECOND;
  end

endmodule
