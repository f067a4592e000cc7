// Transmit link of one port: answers our offers and checks every launched broadcast
module dnd_tb_tx #(
    parameter int PORT = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tx_valid,
    input  logic [ 7:0] tx_channel,
    input  logic [63:0] tx_payload,
    input  logic [15:0] tx_launch,
    output logic        tx_commit,
    output logic        tx_refuse,
    input  logic        time_valid,
    input  logic [47:0] time_sec,
    input  logic [31:0] time_ns,
    input  logic [15:0] time_cycle
);

  import dnd_tb_pkg::*;

  // Own random stream of the port, so that ports do not draw alike
  logic [31:0] random_state;

  initial random_state = $urandom ^ (32'h9E37_79B9 * (PORT + 1)) | 32'd1;

  function automatic logic [31:0] draw32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int draw_range(int low, int high);
    return low + int'(draw32() % 32'(high - low + 1));
  endfunction

  typedef enum int {
    ANSWER_COMMIT,
    ANSWER_REFUSE,
    ANSWER_SILENCE
  } answer_e;

  typedef struct {
    logic [15:0] launch;
    logic [63:0] payload;
  } launch_t;

  launch_t        launches              [$];

  // Offer and answer of the cycles just before
  logic           valid_before = 1'b0;
  answer_e        answer;
  int             answer_delay;
  bit             answer_pending = 1'b0;
  bit             answer_driven = 1'b0;
  bit             answer_commit = 1'b0;
  bit             taken_before = 1'b0;

  int             expect_seq = 0;
  bit             seconds_due = 1'b0;
  bit             seen_time = 1'b0;
  int             last_sec_low = -1;
  logic    [47:0] last_bus_sec = '0;

  initial begin
    tx_commit = 1'b0;
    tx_refuse = 1'b0;
  end

  function automatic void check_offer(tx_cfg cfg);
    logic [63:0] payload = tx_payload;
    string where = $sformatf("port %0d offer launch %0d payload %016x", PORT, tx_launch, payload);
    cfg.offers++;
    check(tx_channel == 8'(cfg.channel), {where, ": channel"});
    check(check_of(payload) == payload[7:0], {where, ": check field"});
    check(payload[63:62] <= 2'd1, {where, ": type"});
    if (payload[63:62] == 2'd0) begin
      cfg.time_offers++;
      check(payload[17:14] == 4'(cfg.identity), {where, ": identity"});
      check(payload[9:8] == 2'd0, {where, ": reserved bits"});
      check(payload[27:18] == 10'(expect_seq), $sformatf(
            "%s: sequence, expected %0d", where, expect_seq));
      if (cfg.expect_quality >= 0) begin
        check(payload[13:10] == 4'(cfg.expect_quality), $sformatf(
              "%s: quality, expected %0d", where, cfg.expect_quality));
      end
      expect_seq = (int'(payload[27:18]) + 1) % 1024;
      // A step by whole multiples of 16 s keeps the low seconds, so the bus seconds at the
      // offer count too
      seconds_due = (int'(payload[31:28]) != last_sec_low) || time_sec != last_bus_sec ||
          !seen_time;
      seen_time = 1'b1;
      last_sec_low = int'(payload[31:28]);
      last_bus_sec = time_sec;
    end else begin
      cfg.seconds_offers++;
      check(payload[13:10] == 4'(cfg.identity), {where, ": identity"});
      check(payload[9:8] == 2'd0, {where, ": reserved bits"});
      check(seconds_due, {where, ": full-seconds message not after the first of a second"});
      seconds_due = 1'b0;
    end
  endfunction

  function automatic void check_launch(launch_t sent);
    logic [63:0] payload = sent.payload;
    string where = $sformatf(
        "port %0d launch at cycle %0d payload %016x, bus %0d s %0d ns",
        PORT,
        sent.launch,
        payload,
        time_sec,
        time_ns
    );
    check(time_valid, {where, ": time bus not valid"});
    if (payload[63:62] == 2'd0) begin
      check({2'b00, payload[61:32]} == time_ns && payload[31:28] == time_sec[3:0], {
            where, ": time message differs from the bus at its launch"});
    end else begin
      check({payload[61:32], payload[31:28], payload[27:18], payload[17:14]} == time_sec, {
            where, ": full-seconds message differs from the bus at its launch"});
    end
  endfunction

  function automatic bit busy();
    return tx_valid || valid_before || answer_pending || answer_driven || taken_before ||
        launches.size() > 0;
  endfunction

  // The port sleeps until an offer opens or reset asserts
  initial begin
    forever begin
      if (!busy()) @(posedge tx_valid or negedge rst_n);
      @(posedge clk);
      step();
    end
  end

  // Every input is taken as it was in the cycle that just ended
  function automatic void step();
    tx_cfg cfg = txs[PORT];
    bit rose = tx_valid && !valid_before;
    bit taken = answer_driven && tx_valid;
    bit next_commit;
    bit next_refuse;

    if (!rst_n) begin
      expect_seq = 0;
      seen_time = 1'b0;
      last_sec_low = -1;
      seconds_due = 1'b0;
      launches.delete();
      answer_pending = 1'b0;
      taken = 1'b0;
    end

    // Launch check on the bus
    if (time_valid) begin
      for (int i = launches.size() - 1; i >= 0; i--) begin
        if (launches[i].launch == time_cycle) begin
          check_launch(launches[i]);
          launches.delete(i);
          if (cfg != null) cfg.launches++;
        end
      end
    end

    // Outcome of the answer we drove, and offers closed without one
    if (taken && cfg != null) begin
      if (answer_commit) begin
        launches.push_back('{launch: tx_launch, payload: tx_payload});
        cfg.commits++;
      end else begin
        cfg.refusals++;
      end
    end
    if (rst_n && cfg != null) begin
      if (valid_before && !tx_valid && !taken_before) cfg.withdrawals++;
      if (taken_before) check(!tx_valid, $sformatf("port %0d: offer open after its answer", PORT));
    end
    taken_before = taken;

    // New offer
    if (rose && rst_n && cfg != null) begin
      automatic real draw = real'(draw32()) / 4294967296.0 * 100.0;
      check_offer(cfg);
      answer_pending = 1'b1;
      answer_delay   = draw_range(0, 6);
      if (draw < cfg.commit_pct) answer = ANSWER_COMMIT;
      else if (draw < cfg.commit_pct + cfg.refuse_pct) answer = ANSWER_REFUSE;
      else answer = ANSWER_SILENCE;
    end
    if (!tx_valid || taken) answer_pending = 1'b0;

    // Drive the answer for this cycle, with one assignment per output
    answer_driven = 1'b0;
    next_commit   = 1'b0;
    next_refuse   = 1'b0;
    if (answer_pending) begin
      if (answer == ANSWER_SILENCE) begin
        answer_pending = 1'b0;
      end else if (answer_delay == 0) begin
        next_commit = answer == ANSWER_COMMIT;
        next_refuse = answer == ANSWER_REFUSE;
        answer_driven = 1'b1;
        answer_commit = answer == ANSWER_COMMIT;
        answer_pending = 1'b0;
      end else begin
        answer_delay--;
      end
    end
    tx_commit <= next_commit;
    tx_refuse <= next_refuse;

    // tx_valid can be unknown before the first clock edge, and no offer is open in reset
    valid_before = rst_n && tx_valid;
  endfunction

endmodule
