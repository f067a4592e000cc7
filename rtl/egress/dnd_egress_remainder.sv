// Shared remainder unit for the anchors and the commit checks of all ports. One request is
// served at a time, picked round-robin from the client after the one served last. The
// division is restoring shift-and-subtract, one dividend bit per cycle. We skip the leading
// dividend bits that cannot reach the divisor, so a divisor of 1,000 or more finishes in at
// most 21 steps and a full round of every client stays within the anchor bound.
module dnd_egress_remainder
  import dnd_egress_pkg::*;
#(
    parameter int NUM_CLIENTS = 3 * MAX_PORTS
) (
    input logic                  clk,
    input logic                  rst,
          dnd_egress_rem_if.unit clients[NUM_CLIENTS]
);

  localparam int CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
  localparam int STEP_W = $clog2(REM_W + 1);
  localparam int TOP_W = $clog2(REM_W);

  typedef enum logic [1:0] {
    IDLE,
    TAKE,
    LOAD,
    DIVIDE
  } state_e;

  state_e                   state;

  // Client signals as vectors
  logic   [NUM_CLIENTS-1:0] req;
  logic   [      REM_W-1:0] dividend_in[NUM_CLIENTS];
  logic   [      REM_W-1:0] divisor_in [NUM_CLIENTS];
  logic   [NUM_CLIENTS-1:0] ack;
  logic   [NUM_CLIENTS-1:0] done;
  logic   [      REM_W-1:0] remainder;

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    assign req[client] = clients[client].req;
    assign dividend_in[client] = clients[client].dividend;
    assign divisor_in[client] = clients[client].divisor;
    assign clients[client].ack = ack[client];
    assign clients[client].done = done[client];
    assign clients[client].remainder = remainder;
  end

  // Round-robin pick
  logic [   CLIENT_W-1:0] last;
  logic [NUM_CLIENTS-1:0] after_last;
  logic [NUM_CLIENTS-1:0] ahead;
  logic [NUM_CLIENTS-1:0] candidates;
  logic [NUM_CLIENTS-1:0] pick;
  logic [NUM_CLIENTS-1:0] chosen;
  logic [   CLIENT_W-1:0] chosen_index;

  assign after_last[0] = 1'b0;

  for (genvar client = 1; client < NUM_CLIENTS; client++) begin : g_after
    assign after_last[client] = CLIENT_W'(client) > last;
  end

  assign ahead = req & after_last;
  assign candidates = (ahead != '0) ? ahead : req;
  assign pick = candidates & (~candidates + NUM_CLIENTS'(1));

  always_comb begin
    chosen_index = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (chosen[client]) begin
        chosen_index |= CLIENT_W'(client);
      end
    end
  end

  // Operands of the chosen client
  logic [REM_W-1:0] dividend_pick;
  logic [REM_W-1:0] divisor_pick;

  always_comb begin
    dividend_pick = '0;
    divisor_pick  = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (chosen[client]) begin
        dividend_pick |= dividend_in[client];
        divisor_pick |= divisor_in[client];
      end
    end
  end

  // The chosen client may have dropped its request since the pick
  assign ack = (state == TAKE) ? (chosen & req) : '0;

  // Divider
  logic [      REM_W-1:0] dividend;
  logic [      REM_W-1:0] divisor;
  logic [      REM_W-1:0] partial;
  logic [      REM_W-1:0] bits_left;
  logic [     STEP_W-1:0] steps;
  logic [NUM_CLIENTS-1:0] serving;

  // Highest set bit of the divisor, 0 for a divisor of 0 or 1
  logic [      TOP_W-1:0] top;

  always_comb begin
    top = '0;
    for (int bit_index = 1; bit_index < REM_W; bit_index++) begin
      if (divisor[bit_index]) begin
        top = TOP_W'(bit_index);
      end
    end
  end

  // The first dividend bits below the divisor's top bit cannot make a subtraction
  logic [2*REM_W-1:0] aligned;

  assign aligned = {{REM_W{1'b0}}, dividend} << top;

  logic [REM_W:0] trial;
  logic [REM_W:0] difference;

  assign trial = {partial, bits_left[REM_W-1]};
  assign difference = trial - {1'b0, divisor};

  always_ff @(posedge clk) begin
    if (rst) begin
      state     <= IDLE;
      last      <= CLIENT_W'(NUM_CLIENTS - 1);
      chosen    <= '0;
      serving   <= '0;
      dividend  <= '0;
      divisor   <= '0;
      partial   <= '0;
      bits_left <= '0;
      steps     <= '0;
      done      <= '0;
      remainder <= '0;
    end else begin
      done <= '0;

      case (state)
        IDLE: begin
          if (req != '0) begin
            chosen <= pick;
            state  <= TAKE;
          end
        end

        TAKE: begin
          if ((chosen & req) != '0) begin
            dividend <= dividend_pick;
            divisor  <= divisor_pick;
            serving  <= chosen;
            last     <= chosen_index;
            state    <= LOAD;
          end else begin
            state <= IDLE;
          end
        end

        LOAD: begin
          partial   <= aligned[2*REM_W-1:REM_W];
          bits_left <= aligned[REM_W-1:0];
          steps     <= STEP_W'(REM_W) - STEP_W'(top);
          state     <= DIVIDE;
        end

        DIVIDE: begin
          partial   <= difference[REM_W] ? trial[REM_W-1:0] : difference[REM_W-1:0];
          bits_left <= bits_left << 1;
          steps     <= steps - STEP_W'(1);
          if (steps == STEP_W'(1)) begin
            done      <= serving;
            remainder <= difference[REM_W] ? trial[REM_W-1:0] : difference[REM_W-1:0];
            state     <= IDLE;
          end
        end

        default: state <= IDLE;
      endcase
    end
  end

endmodule
