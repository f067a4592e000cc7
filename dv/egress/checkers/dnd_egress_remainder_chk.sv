// Assertions on the shared remainder unit: handshake, one request at a time, latency,
// result and round-robin order
module dnd_egress_remainder_chk
  import dnd_egress_pkg::*;
#(
    parameter int NUM_CLIENTS = 3 * MAX_PORTS
) (
    input logic                   clk,
    input logic                   rst,
    input logic [NUM_CLIENTS-1:0] req,
    input logic [      REM_W-1:0] dividend [NUM_CLIENTS],
    input logic [      REM_W-1:0] divisor  [NUM_CLIENTS],
    input logic [NUM_CLIENTS-1:0] ack,
    input logic [NUM_CLIENTS-1:0] done,
    input logic [      REM_W-1:0] remainder
);

  localparam int LATENCY_MAX = 40;
  localparam int WAIT_MAX = NUM_CLIENTS * LATENCY_MAX;
  localparam int AGE_W = $clog2(WAIT_MAX + 2);

  function automatic int index_of(input logic [NUM_CLIENTS-1:0] onehot);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (onehot[client]) begin
        return client;
      end
    end
    return 0;
  endfunction

  // Clients that come strictly after the last one served and before the new one
  function automatic logic [NUM_CLIENTS-1:0] passed_over(input int last, input int taken);
    logic [NUM_CLIENTS-1:0] between;
    int client;
    between = '0;
    client  = (last + 1) % NUM_CLIENTS;
    while (client != taken) begin
      between[client] = 1'b1;
      client = (client + 1) % NUM_CLIENTS;
    end
    return between;
  endfunction

  // Request in service
  logic                   busy;
  logic [NUM_CLIENTS-1:0] serving;
  logic [      REM_W-1:0] served_dividend;
  logic [      REM_W-1:0] served_divisor;
  logic [      AGE_W-1:0] age;
  int                     last_served;
  logic [NUM_CLIENTS-1:0] req_before;
  logic [      REM_W-1:0] expected;

  always_ff @(posedge clk) begin
    req_before <= rst ? '0 : req;
    if (rst) begin
      busy        <= 1'b0;
      serving     <= '0;
      age         <= '0;
      last_served <= NUM_CLIENTS - 1;
    end else if (ack != '0) begin
      busy            <= 1'b1;
      serving         <= ack;
      served_dividend <= dividend[index_of(ack)];
      served_divisor  <= divisor[index_of(ack)];
      age             <= '0;
      last_served     <= index_of(ack);
    end else if (done != '0) begin
      busy <= 1'b0;
    end else if (busy && age != AGE_W'(WAIT_MAX + 1)) begin
      age <= age + AGE_W'(1);
    end
  end

  assign expected = (served_divisor == '0) ? served_dividend : served_dividend % served_divisor;

  a_ack_with_req :
  assert property (@(posedge clk) disable iff (rst) (ack & ~req) == '0)
  else $error("remainder: ack %b without a request", $sampled(ack));

  a_ack_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(ack))
  else $error("remainder: more than one ack");

  a_one_in_service :
  assert property (@(posedge clk) disable iff (rst) ack != '0 |-> !busy)
  else $error("remainder: ack while a request is in service");

  a_done_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(done))
  else $error("remainder: done on more than one client");

  a_done_served :
  assert property (@(posedge clk) disable iff (rst) done != '0 |-> busy && done == serving)
  else
    $error(
        "remainder: done %b, but serving %b (busy %0b)",
        $sampled(
            done
        ),
        $sampled(
            serving
        ),
        $sampled(
            busy
        )
    );

  a_done_in_time :
  assert property (@(posedge clk) disable iff (rst) busy |-> age < AGE_W'(LATENCY_MAX))
  else $error("remainder: no done within %0d cycles of the ack", LATENCY_MAX);

  a_done_value :
  assert property (@(posedge clk) disable iff (rst) done != '0 |-> remainder == expected)
  else
    $error(
        "remainder: %0d mod %0d gave %0d, expected %0d",
        $sampled(
            served_dividend
        ),
        $sampled(
            served_divisor
        ),
        $sampled(
            remainder
        ),
        $sampled(
            expected
        )
    );

  // The pick is made on the requests of the cycle before the ack
  a_round_robin :
  assert property (@(posedge clk) disable iff (rst) ack != '0 |-> (req_before & passed_over(
      last_served, index_of(ack)
  )) == '0)
  else
    $error(
        "remainder: client %0d taken out of turn after %0d",
        index_of(
            $sampled(ack)
        ),
        $sampled(
            last_served
        )
    );

  // A request held without a break is taken within one turn of every client
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    logic [AGE_W-1:0] waiting;

    always_ff @(posedge clk) begin
      if (rst || !req[client] || ack[client]) begin
        waiting <= '0;
      end else if (waiting != AGE_W'(WAIT_MAX + 1)) begin
        waiting <= waiting + AGE_W'(1);
      end
    end

    a_served_in_turn :
    assert property (@(posedge clk) disable iff (rst) waiting <= AGE_W'(WAIT_MAX))
    else $error("remainder: client %0d waited over %0d cycles", client, WAIT_MAX);
  end

  // Cover points
  c_zero_divisor :
  cover property (@(posedge clk) disable iff (rst) done != '0 && served_divisor == '0);

  c_all_waiting :
  cover property (@(posedge clk) disable iff (rst) &req);

  c_dropped_request :
  cover property (@(posedge clk) disable iff (rst) (req_before & ~req & ~ack & ~$past(ack)) != '0);

endmodule
