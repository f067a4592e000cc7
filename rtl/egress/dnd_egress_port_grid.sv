// Anchor of one grid. We hand (ns - P) mod 10^9 of an ordinary sample to the shared
// remainder unit, whose remainder r places the sample in its cycle, so ns - r + C is the
// first grid start after it. Whole cycles are then added until the start lies at least
// 32 ns ahead of the current sample. A jump restarts the anchor and withdraws a request
// not yet acked, while a remainder already in service is still collected and then dropped.
module dnd_egress_port_grid
  import dnd_egress_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic want,

    // Sample nanoseconds in stage 2, the same sample and its class in stage 3
    input logic [NS_W-1:0] ns,
    input logic [NS_W-1:0] ns_late,
    input logic            ordinary,
    input logic            jump,

    input logic [NS_W-1:0] cycle,
    input logic [NS_W-1:0] phase,

    dnd_egress_rem_if.client rem,

    output logic            done,
    output logic [NS_W-1:0] target,
    output logic [  NS_W:0] target_hi,
    output logic            skip
);

  localparam logic [NS_W:0] SECOND = {1'b0, NS_PER_SEC};
  localparam int LEAD_MIN = 32;

  // Leads of a start over the sample, as target - ns before the wrap is taken off
  localparam logic signed [NS_W:0] LEAD_LOW = (NS_W + 1)'(LEAD_MIN);
  localparam logic signed [NS_W:0] LEAD_HIGH = (NS_W + 1)'(1 << (NS_W - 1));
  localparam logic signed [NS_W:0] WRAP_LOW = LEAD_LOW - $signed(SECOND);
  localparam logic signed [NS_W:0] WRAP_HIGH = LEAD_HIGH - $signed(SECOND);

  typedef enum logic [3:0] {
    IDLE,
    OFFSET,
    REDUCE,
    REQUEST,
    WAIT,
    ADD,
    WRAP,
    COMPARE,
    CHECK
  } state_e;

  state_e                 state;
  logic                   dropped;
  logic        [NS_W-1:0] sample_ns;
  logic        [  NS_W:0] offset;
  logic        [NS_W-1:0] dividend;
  logic        [NS_W-1:0] divisor;
  logic        [NS_W-1:0] base;
  logic        [NS_W-1:0] addend;
  logic        [  NS_W:0] sum;
  logic signed [  NS_W:0] lead;
  logic                   restart;
  logic                   full_second;
  logic                   lead_ok;
  logic                   lead_short;
  logic                   found;

  assign restart = jump || !want;
  assign full_second = cycle == CYCLE_MAX;

  // A start between 32 ns and 2^29 ns ahead is taken. Every grid start we try lies at
  // most C + 31 ns ahead, and below 2^29 for every C but 10^9, which takes the first
  // start and skips its crossing when it is less than 32 ns ahead.
  assign lead_ok = (lead >= LEAD_LOW && lead < LEAD_HIGH) || (lead >= WRAP_LOW && lead < WRAP_HIGH);
  assign lead_short = (lead >= 0 && lead < LEAD_LOW) || lead < WRAP_LOW;
  assign found = full_second || lead_ok;

  assign done = state == CHECK && !restart && found;
  assign skip = full_second && lead_short;

  assign rem.req = state == REQUEST;
  assign rem.dividend = dividend;
  assign rem.divisor = divisor;

  always_ff @(posedge clk) begin
    if (rst) begin
      state   <= IDLE;
      dropped <= 1'b0;
    end else begin
      unique case (state)
        IDLE: begin
          if (want && ordinary) begin
            state <= OFFSET;
          end
        end
        OFFSET:  state <= restart ? IDLE : REDUCE;
        REDUCE:  state <= restart ? IDLE : REQUEST;
        // A restart withdraws the request, but one acked in the same cycle is already
        // in service and its remainder must still be collected
        REQUEST: begin
          if (rem.ack) begin
            state   <= WAIT;
            dropped <= restart;
          end else if (restart) begin
            state <= IDLE;
          end
        end
        WAIT: begin
          if (rem.done) begin
            state   <= (dropped || restart) ? IDLE : ADD;
            dropped <= 1'b0;
          end else if (restart) begin
            dropped <= 1'b1;
          end
        end
        ADD:     state <= restart ? IDLE : WRAP;
        WRAP:    state <= restart ? IDLE : COMPARE;
        COMPARE: state <= restart ? IDLE : CHECK;
        CHECK:   state <= (restart || found) ? IDLE : ADD;
        default: state <= IDLE;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (state == IDLE) begin
      sample_ns <= ns_late;
    end
    if (state == OFFSET) begin
      offset <= {1'b0, sample_ns} - {1'b0, phase};
    end
    if (state == REDUCE) begin
      dividend <= offset[NS_W] ? NS_W'(offset + SECOND) : offset[NS_W-1:0];
      divisor  <= cycle;
    end
    if (state == WAIT) begin
      base   <= sample_ns;
      addend <= cycle - rem.remainder;
    end
    if (state == ADD) begin
      sum <= {1'b0, base} + {1'b0, addend};
    end
    if (state == WRAP) begin
      target    <= (sum >= SECOND) ? NS_W'(sum - SECOND) : sum[NS_W-1:0];
      target_hi <= (sum >= SECOND) ? sum : sum + SECOND;
    end
    if (state == COMPARE) begin
      lead <= $signed({1'b0, target}) - $signed({1'b0, ns});
    end
    if (state == CHECK) begin
      base   <= target;
      addend <= cycle;
    end
  end

endmodule
