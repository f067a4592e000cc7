// Receive link of one port: a master on its own time, the path, and the link faults
module dnd_tb_link #(
    parameter int PORT = 0
) (
    input  logic          clk,
    input  longint        cycle,
    output logic          rx_valid,
    output logic   [ 7:0] rx_channel,
    output logic   [63:0] rx_payload,
    output logic          rx_error,
    output logic          rx_strobe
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

  // We plan messages this many cycles ahead of their launch, so that the unrelated
  // traffic placed into gaps never lands on a timed message that is not yet planned.
  localparam int LOOKAHEAD = 256;
  localparam int SETTINGS_POLL = 128;

  typedef struct {
    longint      strobe;
    int          gap;
    logic [63:0] payload;
    logic [7:0]  channel;
    bit          error;
    bit          timed;
  } packet_t;

  packet_t pending        [$];
  packet_t active;
  bit      busy = 0;
  longint  valid_cycle;

  bit      planning = 0;
  longint  grid_sec;
  int      grid_index;
  real     next_launch;
  longint  next_other = 0;
  bit      driving = 1'b0;

  initial begin
    rx_valid   = 1'b0;
    rx_channel = '0;
    rx_payload = '0;
    rx_error   = 1'b0;
    rx_strobe  = 1'b0;
  end

  function automatic real uniform(real low, real high);
    return low + (high - low) * (real'(draw32()) / 4294967296.0);
  endfunction

  function automatic void insert(packet_t packet);
    int at = pending.size();
    while (at > 0 && pending[at-1].strobe > packet.strobe) at--;
    pending.insert(at, packet);
  endfunction

  // A timed message leaves the master at launch and reaches the port after the path
  function automatic void place(link_cfg cfg, logic [63:0] payload, real launch, real extra_ns,
                                bit error);
    packet_t packet;
    real arrival = launch + (cfg.path_delay_ns + extra_ns) / CYCLE_NS;
    packet.strobe = longint'($floor(arrival + cfg.rx_latency_ns / CYCLE_NS + 0.5));
    packet.gap = draw_range(cfg.valid_gap_min, cfg.valid_gap_max);
    packet.payload = payload;
    packet.channel = 8'(cfg.channel);
    packet.error = error;
    packet.timed = 1'b1;
    if (packet.strobe >= cfg.outage_from && packet.strobe < cfg.outage_to) begin
      cfg.lost++;
      return;
    end
    insert(packet);
  endfunction

  function automatic void plan_start(link_cfg cfg, longint now);
    tb_time_t start = cfg.master.at(real'(now + LOOKAHEAD + 1));
    real interval = cfg.interval_ns();
    grid_sec   = start.sec;
    grid_index = int'($ceil(start.ns / interval));
    if (grid_index >= (1 << cfg.rate_log2)) begin
      grid_sec++;
      grid_index = 0;
    end
    next_launch = cfg.master.cycle_at(grid_sec, $floor(real'(grid_index) * interval));
  endfunction

  // Time message of the current grid point, its faults, and the seconds message
  function automatic void plan_message(link_cfg cfg);
    real interval = cfg.interval_ns();
    int unsigned ns = int'($floor(real'(grid_index) * interval));
    int seq = cfg.seq_next;
    logic [63:0] payload;
    real draw = uniform(0.0, 100.0);
    real extra = uniform(-cfg.jitter_ns, cfg.jitter_ns);
    bit error = 1'b0;
    bit delayed = 1'b0;

    cfg.seq_next = (seq + 1) % 1024;
    payload = time_payload(ns, grid_sec, seq, cfg.identity, cfg.quality);
    cfg.sent_time++;
    if (cfg.on_time_next > 0) begin
      cfg.on_time_next--;
    end else if (draw < cfg.delay_pct) begin
      // A message drawn for delay past the run limit leaves on time
      if (cfg.delay_run_limit == 0 || cfg.delay_run < cfg.delay_run_limit) begin
        extra += uniform(cfg.delay_min_ns, cfg.delay_max_ns);
        cfg.delayed++;
        delayed = 1'b1;
      end
    end else if (draw < cfg.delay_pct + cfg.error_pct) begin
      error = 1'b1;
      cfg.errored++;
    end else if (draw < cfg.delay_pct + cfg.error_pct + cfg.duplicate_pct) begin
      place(cfg, payload, next_launch, extra + uniform(1000.0, 3000.0), 1'b0);
      cfg.duplicated++;
    end else if (draw < cfg.delay_pct + cfg.error_pct + cfg.duplicate_pct + cfg.bad_check_pct) begin
      payload[7:0] ^= 8'(1 << draw_range(0, 7));
      cfg.bad_checks++;
    end
    cfg.delay_run = delayed ? cfg.delay_run + 1 : 0;
    place(cfg, payload, next_launch, extra, error);

    if (grid_index == 0 && cfg.seconds_enable) begin
      real launch = cfg.master.cycle_at(grid_sec, $floor(interval / 2.0));
      place(cfg, seconds_payload(grid_sec, cfg.identity), launch, uniform(
            -cfg.jitter_ns, cfg.jitter_ns), 1'b0);
      cfg.sent_seconds++;
    end

    // Babbling: extra time messages between the grid points, each with its own time
    for (int extra_index = 1; extra_index <= cfg.babble_per_update; extra_index++) begin
      real launch = next_launch + real'(extra_index) * interval / CYCLE_NS /
          real'(cfg.babble_per_update + 1);
      tb_time_t told = cfg.master.at(launch);
      place(cfg, time_payload(
            int'($floor(told.ns)), told.sec, cfg.seq_next, cfg.identity, cfg.quality), launch, 0.0,
            1'b0);
      cfg.seq_next = (cfg.seq_next + 1) % 1024;
      cfg.sent_babble++;
    end

    grid_index++;
    if (grid_index >= (1 << cfg.rate_log2)) begin
      grid_index = 0;
      grid_sec++;
    end
    next_launch = cfg.master.cycle_at(grid_sec, $floor(real'(grid_index) * interval));
  endfunction

  // Unrelated traffic fills gaps where no planned packet starts. We draw the gap to the
  // next candidate instead of a chance per cycle, which keeps an idle link cheap.
  function automatic void plan_other(link_cfg cfg, longint now);
    packet_t packet;
    real mean = cfg.interval_ns() / CYCLE_NS / cfg.other_per_update;
    next_other = now + 1 + longint'(-mean * $ln(1.0 - uniform(0.0, 0.999999)));
    if (now >= cfg.outage_from && now < cfg.outage_to) return;
    packet.gap = draw_range(cfg.valid_gap_min, cfg.valid_gap_max);
    foreach (pending[i]) begin
      if (pending[i].strobe <= now + packet.gap + 1) return;
    end
    packet.strobe  = now;
    packet.payload = {draw32(), draw32()};
    packet.channel = 8'(cfg.channel + draw_range(1, 255));
    packet.error   = 1'(draw_range(0, 1));
    packet.timed   = 1'b0;
    insert(packet);
    cfg.sent_other++;
  endfunction

  function automatic void service(link_cfg cfg, longint now);
    bit valid_now = 1'b0;
    bit next_strobe;
    bit next_valid;
    bit next_error;
    driving = 1'b0;

    if (cfg.send && cfg.master != null) begin
      if (!planning) begin
        plan_start(cfg, now);
        planning = 1'b1;
      end
      while (next_launch <= real'(now + LOOKAHEAD)) plan_message(cfg);
    end else begin
      planning = 1'b0;
    end
    if (cfg.other_per_update > 0.0 && !busy && now >= next_other) plan_other(cfg, now);

    next_strobe = 1'b0;
    next_valid  = 1'b0;
    next_error  = 1'b0;
    if (busy && valid_cycle == now) begin
      next_valid = 1'b1;
      next_error = active.error;
      rx_channel <= active.channel;
      rx_payload <= active.payload;
      busy = 1'b0;
      valid_now = 1'b1;
      driving = 1'b1;
    end
    if (!busy && pending.size() > 0 && pending[0].strobe <= now) begin
      active = pending.pop_front();
      if (active.timed && active.strobe < now) cfg.bumped++;
      next_strobe = 1'b1;
      driving = 1'b1;
      if (active.gap == 0 && !valid_now) begin
        next_valid = 1'b1;
        next_error = active.error;
        rx_channel <= active.channel;
        rx_payload <= active.payload;
      end else begin
        busy = 1'b1;
        valid_cycle = now + (active.gap == 0 ? 1 : active.gap);
      end
    end

    // Only changes are driven, which keeps the simulator from waking the ports. Each
    // output takes at most one assignment per time step, because Verilator keeps the
    // first of two.
    if (rx_strobe != next_strobe) rx_strobe <= next_strobe;
    if (rx_valid != next_valid) rx_valid <= next_valid;
    if (rx_error != next_error) rx_error <= next_error;
  endfunction

  // The next cycle with work to do. The link sleeps in between, and looks at its settings
  // at least every SETTINGS_POLL cycles so that a test can start it at any time.
  function automatic longint next_wake(link_cfg cfg, longint now);
    longint wake = now + SETTINGS_POLL;
    if (driving) return now + 1;
    if (cfg == null) return wake;
    if (cfg.other_per_update > 0.0) wake = min_of(wake, next_other);
    if (planning) wake = min_of(wake, longint'($floor(next_launch)) - LOOKAHEAD);
    if (busy) wake = min_of(wake, valid_cycle);
    if (pending.size() > 0) wake = min_of(wake, pending[0].strobe);
    return min_of(max_of(wake, now + 1), now + SETTINGS_POLL);
  endfunction

  function automatic longint min_of(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint max_of(longint a, longint b);
    return a > b ? a : b;
  endfunction

  initial begin
    forever begin
      longint now;
      longint wake;
      @(posedge clk);
      now = cycle + 1;
      if (links[PORT] != null) service(links[PORT], now);
      wake = next_wake(links[PORT], now);
      if (wake > now + 1) #(HALF_PERIOD * (2 * (wake - now) - 1));
    end
  end

endmodule
