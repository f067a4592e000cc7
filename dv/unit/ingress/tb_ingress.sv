// Eight ingress ports and the merge queue against a cycle model of the ingress section
module tb_ingress;
  import dnd_pkg::*;

  localparam int MAX_CYCLES = 32768;
  localparam int WATCHDOG_MARGIN = 4000;
  localparam int DRAIN = 2000;
  localparam int EVENT_DELAY = 6;
  localparam int DECIDE_DELAY = 5;
  localparam int FIFO_DEPTH = 8;
  localparam int SEQ_SPAN = 1024;
  localparam int WINDOW = 64;
  localparam longint SUB_PER_SEC = 64'd1_000_000_000 * 65536;
  localparam longint BUS_STEP = 109227;  // 5/3 ns in 2^-16 ns
  localparam logic [CHAN_W-1:0] TIME_CHANNEL = 8'h2A;

  // Event kinds as indices for counting
  localparam int EV_FRAMING = 0;
  localparam int EV_ERROR = 1;
  localparam int EV_CHECK = 2;
  localparam int EV_RATE = 3;
  localparam int EV_DUPLICATE = 4;
  localparam int EV_STALE = 5;
  localparam int EV_FAR = 6;
  localparam int EV_RESYNC = 7;
  localparam int EV_FULL = 8;
  localparam int EV_ACCEPTED = 9;
  localparam int EV_KINDS = 10;

  typedef struct {
    bit                 strobe;
    bit                 valid;
    bit                 error;
    bit [CHAN_W-1:0]    channel;
    bit [PAYLOAD_W-1:0] payload;
  } slot_t;

  typedef struct {
    int      port;
    rx_msg_t msg;
    int      frame;
  } expect_t;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst;
  logic [NUM_PORTS-1:0] rx_valid;
  logic [NUM_PORTS-1:0][CHAN_W-1:0] rx_channel;
  logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] rx_payload;
  logic [NUM_PORTS-1:0] rx_error;
  logic [NUM_PORTS-1:0] rx_strobe;
  port_cfg_t port_cfg[NUM_PORTS];
  logic [NUM_PORTS-1:0] window_clear;
  logic [NUM_PORTS-1:0] babbling;
  rx_events_t events[NUM_PORTS];

  dnd_time_bus_if bus ();
  dnd_tick_if ticks ();
  dnd_rx_if rx_path[NUM_PORTS] ();
  dnd_queue_if queue ();

  always #5 clk = ~clk;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    dnd_ingress_port #(
        .PORT_ID(port)
    ) u_port (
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
        .bus         (bus.user),
        .ticks       (ticks.user),
        .out         (rx_path[port].src)
    );
  end

  dnd_merge_queue u_queue (
      .clk(clk),
      .rst(rst),
      .bus(bus.user),
      .rx (rx_path),
      .out(queue.src)
  );

  // Stimulus script, one slot per port and cycle
  slot_t script[NUM_PORTS][MAX_CYCLES];
  bit tick_script[MAX_CYCLES];
  bit clear_script[NUM_PORTS][MAX_CYCLES];
  bit rst_script[MAX_CYCLES];
  bit ready_script[MAX_CYCLES];
  bit [EPOCH_W-1:0] epoch_script[MAX_CYCLES];
  int run_cycles;

  // Bus history
  longint bus_sub[MAX_CYCLES];
  bit [SEC_W-1:0] bus_sec[MAX_CYCLES];
  bit [EPOCH_W-1:0] bus_epoch[MAX_CYCLES];
  longint sub_now;
  bit [SEC_W-1:0] sec_now;
  bit [CYCLE_W-1:0] cycle_offset;

  // Reference model state
  typedef enum int {
    ST_IDLE,
    ST_PENDING,
    ST_POISONED
  } strobe_state_t;

  strobe_state_t m_strobe[NUM_PORTS];
  stamp_t m_kept_stamp[NUM_PORTS];
  bit [EPOCH_W-1:0] m_kept_epoch[NUM_PORTS];
  int m_used[NUM_PORTS];
  bit m_babbling[NUM_PORTS];
  int m_quiet[NUM_PORTS];
  bit m_anchored[NUM_PORTS];
  int m_high[NUM_PORTS];
  bit m_seen[NUM_PORTS][SEQ_SPAN];
  int m_identity[NUM_PORTS];
  bit m_cand_valid[NUM_PORTS];
  int m_cand[NUM_PORTS];
  int m_enqueued[NUM_PORTS];
  int m_presented[NUM_PORTS];
  rx_events_t m_events[NUM_PORTS][MAX_CYCLES];
  expect_t expected[$];
  int last_reset;

  // Tallies
  int checks;
  int errors;
  int seen_kind[NUM_PORTS][EV_KINDS];
  int sent_good[NUM_PORTS];
  int delivered[NUM_PORTS];
  int babble_rises[NUM_PORTS];
  int babble_falls[NUM_PORTS];
  int babble_rise_at[NUM_PORTS];
  int babble_fall_at[NUM_PORTS];
  bit m_babble_prev[NUM_PORTS];
  string test_name;

  // Independent CRC-8, bytewise MSB first
  function automatic bit [7:0] check_of(bit [PAYLOAD_W-1:0] payload);
    bit [7:0] crc;
    crc = 8'hFF;
    for (int b = 7; b >= 1; b--) begin
      crc = crc ^ payload[b*8+:8];
      repeat (8) crc = crc[7] ? ((crc << 1) ^ 8'h2F) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic bit [PAYLOAD_W-1:0] time_payload(int seq, int identity, int ns = 123_456_789,
                                                      int sec_low = 5, int quality = 2);
    bit [PAYLOAD_W-1:0] p;
    p = '0;
    p[63:62] = 2'd0;
    p[61:32] = 30'(ns);
    p[31:28] = 4'(sec_low);
    p[27:18] = 10'(seq);
    p[17:14] = 4'(identity);
    p[13:10] = 4'(quality);
    p[7:0] = check_of(p);
    return p;
  endfunction

  function automatic bit [PAYLOAD_W-1:0] seconds_payload(longint sec, int identity);
    bit [PAYLOAD_W-1:0] p;
    p = '0;
    p[63:62] = 2'd1;
    p[61:14] = 48'(sec);
    p[13:10] = 4'(identity);
    p[7:0] = check_of(p);
    return p;
  endfunction

  function automatic bit [PAYLOAD_W-1:0] with_type(bit [PAYLOAD_W-1:0] p, int kind);
    p[63:62] = 2'(kind);
    p[7:0]   = check_of(p);
    return p;
  endfunction

  // Script writers
  int next_free[NUM_PORTS];
  int last_lead[NUM_PORTS];

  function automatic void clear_script_all();
    for (int c = 0; c < MAX_CYCLES; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        script[p][c] = '{default: 0};
        clear_script[p][c] = 0;
      end
      tick_script[c]  = 0;
      rst_script[c]   = 0;
      ready_script[c] = 1;
      epoch_script[c] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      next_free[p] = 20;
      last_lead[p] = 1;
    end
  endfunction

  function automatic void put_strobe(int p, int c);
    if (c < MAX_CYCLES) script[p][c].strobe = 1;
  endfunction

  function automatic void put_valid(int p, int c, bit [PAYLOAD_W-1:0] payload,
                                    bit [CHAN_W-1:0] channel = TIME_CHANNEL, bit error = 0);
    if (c < MAX_CYCLES) begin
      script[p][c].valid   = 1;
      script[p][c].payload = payload;
      script[p][c].channel = channel;
      script[p][c].error   = error;
    end
  endfunction

  // A legal broadcast: strobe at or before valid, never two strobes before a delivery
  function automatic int send(int p, int gap, int lead, bit [PAYLOAD_W-1:0] payload,
                              bit [CHAN_W-1:0] channel = TIME_CHANNEL, bit error = 0);
    int strobe_at;
    int valid_at;
    strobe_at = next_free[p] + gap + ((last_lead[p] == 0 || lead == 0) ? 1 : 0);
    valid_at  = strobe_at + lead;
    put_strobe(p, strobe_at);
    put_valid(p, valid_at, payload, channel, error);
    next_free[p] = valid_at;
    last_lead[p] = lead;
    return valid_at;
  endfunction

  // Bus time and stamps
  function automatic void stamp_of(int c, int p, output stamp_t stamp);
    longint sub;
    bit [SEC_W-1:0] sec;
    sub = bus_sub[c%MAX_CYCLES] - longint'(port_cfg[p].rx_latency);
    sec = bus_sec[c%MAX_CYCLES];
    if (sub < 0) begin
      sub += SUB_PER_SEC;
      sec = sec - 1;
    end
    stamp.sec  = sec;
    stamp.ns   = NS_W'(sub >>> 16);
    stamp.frac = 16'(sub);
  endfunction

  function automatic int depth_of(int p);
    int d;
    d = port_cfg[p].bucket_depth;
    return (d < 4) ? 4 : (d > 8) ? 8 : d;
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      m_strobe[p] = ST_IDLE;
      m_used[p] = 0;
      m_babbling[p] = 0;
      m_quiet[p] = 0;
      m_anchored[p] = 0;
      m_cand_valid[p] = 0;
      m_enqueued[p] = 0;
      m_presented[p] = 0;
    end
    expected.delete();
  endfunction

  function automatic void anchor(int p, int seq, int identity);
    m_anchored[p] = 1;
    m_high[p] = seq;
    for (int i = 0; i < SEQ_SPAN; i++) m_seen[p][i] = 0;
    m_seen[p][seq]  = 1;
    m_identity[p]   = identity;
    m_cand_valid[p] = 0;
  endfunction

  // One port, one input cycle; called when that cycle's decision is due
  function automatic void model_frame(int p, int f);
    slot_t s;
    rx_events_t ev;
    bit paired;
    bit use_kept;
    stamp_t stamp;
    bit [EPOCH_W-1:0] epoch;
    bit [1:0] kind;
    int seq;
    int identity;
    int d;
    int occupancy;
    int outcome;  // 0 anchor, 1 move, 2 late, 3 resync, 4 seconds
    bit offer;
    int slot;

    slot = f % MAX_CYCLES;
    s = script[p][slot];
    ev = '0;
    paired = 0;
    use_kept = 0;

    // Ticks and clears act first
    if (clear_script[p][slot]) begin
      m_anchored[p]   = 0;
      m_cand_valid[p] = 0;
    end
    if (tick_script[slot]) begin
      m_used[p] = 0;
      if (m_babbling[p]) begin
        m_quiet[p]++;
        if (m_quiet[p] >= ((port_cfg[p].babble_clear == 0) ? 1 : port_cfg[p].babble_clear)) begin
          m_babbling[p] = 0;
          m_quiet[p] = 0;
        end
      end
    end

    // Strobe pairing, row by row from the state table
    case (m_strobe[p])
      ST_IDLE: begin
        if (s.valid && s.strobe) paired = 1;
        else if (s.valid) ev.framing = 1;
        else if (s.strobe) m_strobe[p] = ST_PENDING;
      end
      ST_PENDING: begin
        if (s.valid) begin
          paired   = 1;
          use_kept = 1;
          if (!s.strobe) m_strobe[p] = ST_IDLE;
        end else if (s.strobe) begin
          ev.framing  = 1;
          m_strobe[p] = ST_POISONED;
        end
      end
      default: begin
        if (s.valid || s.strobe) ev.framing = 1;
        if (s.valid && s.strobe) m_strobe[p] = ST_PENDING;
        else if (s.valid) m_strobe[p] = ST_IDLE;
      end
    endcase
    if (use_kept) begin
      stamp = m_kept_stamp[p];
      epoch = m_kept_epoch[p];
    end else begin
      stamp_of(f, p, stamp);
      epoch = bus_epoch[slot];
    end
    if (m_strobe[p] == ST_PENDING && s.strobe) begin
      stamp_of(f, p, m_kept_stamp[p]);
      m_kept_epoch[p] = bus_epoch[slot];
    end

    // Filter and checks
    offer   = 0;
    outcome = -1;
    if (paired && port_cfg[p].enable && s.channel == port_cfg[p].channel) begin
      kind = s.payload[63:62];
      if (s.error) ev.error_flag = 1;
      else if (check_of(
              s.payload
          ) != s.payload[7:0] || kind > 1 || (kind == 0 && s.payload[61:32] >= 1_000_000_000))
        ev.bad_check = 1;
      else if (m_used[p] >= depth_of(p)) begin
        ev.rate = 1;
        m_babbling[p] = 1;
        m_quiet[p] = 0;
      end else if (kind == 1) begin
        outcome = 4;
      end else begin
        seq = s.payload[27:18];
        identity = s.payload[17:14];
        d = (seq - m_high[p] + SEQ_SPAN) % SEQ_SPAN;
        if (!m_anchored[p] || identity != m_identity[p]) outcome = 0;
        else if (d == 0) ev.duplicate = 1;
        else if (d <= WINDOW) outcome = 1;
        else if (d >= SEQ_SPAN - WINDOW) begin
          if (m_seen[p][seq]) ev.duplicate = 1;
          else outcome = 2;
        end else if (m_cand_valid[p] && ((seq - m_cand[p] + SEQ_SPAN) % SEQ_SPAN) >= 1 &&
                     ((seq - m_cand[p] + SEQ_SPAN) % SEQ_SPAN) <= WINDOW)
          outcome = 3;
        else if (d <= SEQ_SPAN / 2 - 1) ev.far_ahead = 1;
        else ev.stale = 1;
        if (ev.far_ahead) begin
          m_cand_valid[p] = 1;
          m_cand[p] = seq;
        end else if (ev.duplicate || ev.stale) begin
          m_cand_valid[p] = 0;
        end
      end
      if (outcome >= 0) begin
        // Occupancy as seen in the decision cycle
        occupancy = m_enqueued[p] - m_presented[p];
        if (occupancy >= FIFO_DEPTH) begin
          ev.fifo_full = 1;
        end else begin
          ev.accepted = 1;
          ev.resync   = (outcome == 3);
          m_used[p]++;
          m_enqueued[p]++;
          case (outcome)
            0, 3: anchor(p, seq, identity);
            1: begin
              for (int i = 1; i <= d; i++) m_seen[p][(m_high[p]+i)%SEQ_SPAN] = 0;
              m_seen[p][seq] = 1;
              m_high[p] = seq;
              m_cand_valid[p] = 0;
            end
            2: begin
              m_seen[p][seq]  = 1;
              m_cand_valid[p] = 0;
            end
            default: ;
          endcase
          expected.push_back('{port: p, msg: '{payload: s.payload, stamp: stamp, epoch: epoch},
                             frame: f});
        end
      end
    end
    m_events[p][(f+EVENT_DELAY)%MAX_CYCLES] = ev;
  endfunction

  // Drive inputs for cycle c on the falling edge
  int cyc;
  bit [EPOCH_W-1:0] epoch_now;

  function automatic void drive(int c);
    bit in_script;
    int slot;
    in_script = (c < run_cycles);
    slot = c % MAX_CYCLES;
    rst = in_script ? rst_script[slot] : 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_valid[p] = in_script ? script[p][slot].valid : 1'b0;
      rx_strobe[p] = in_script ? script[p][slot].strobe : 1'b0;
      rx_channel[p] = in_script ? script[p][slot].channel : $urandom();
      rx_payload[p] = in_script ? script[p][slot].payload : {$urandom(), $urandom()};
      rx_error[p] = in_script ? script[p][slot].error : 1'b0;
      window_clear[p] = in_script ? clear_script[p][slot] : 1'b0;
      if (!rx_valid[p]) begin
        rx_channel[p] = $urandom();
        rx_payload[p] = {$urandom(), $urandom()};
        rx_error[p]   = $urandom();
      end
    end
    ticks.upd_tick = in_script ? tick_script[slot] : 1'b0;
    queue.ready = (in_script ? ready_script[slot] : 1'b1) && !rst;
    if (in_script) epoch_now = epoch_script[slot];

    // Time bus model
    bus_sub[slot] = sub_now;
    bus_sec[slot] = sec_now;
    bus_epoch[slot] = epoch_now;
    bus.valid = !rst;
    bus.now.sec = sec_now;
    bus.now.ns = NS_W'(sub_now >>> 16);
    bus.now.frac = {16'(sub_now), 24'($urandom())};
    bus.cycle = CYCLE_W'(c) + cycle_offset;
    bus.epoch = epoch_now;
    bus.freq = '0;
    bus.step_valid = 1'b0;
    bus.step = '0;
    sub_now += BUS_STEP;
    if (sub_now >= SUB_PER_SEC) begin
      sub_now -= SUB_PER_SEC;
      sec_now++;
    end
  endfunction

  // Compare and advance on the rising edge at the end of cycle c
  bit out_shown;
  bit out_prev_valid;
  bit out_prev_taken;
  queue_msg_t out_prev_data;

  function automatic void fail(string what);
    errors++;
    $error("[%0d] %s", cyc, what);
  endfunction

  function automatic void observe(int c);
    int f;
    rx_events_t ev;
    rx_events_t exp_ev;
    expect_t head;

    // Queue output
    if (queue.valid && !rst) begin
      if (out_prev_valid && !out_prev_taken && queue.data != out_prev_data)
        fail("queue data changed while held");
      if (!out_prev_valid || out_prev_taken) begin
        if (expected.size() == 0) begin
          fail($sformatf("unexpected message from port %0d", queue.data.port));
        end else begin
          head = expected[0];
          checks++;
          m_presented[queue.data.port]++;
          if (queue.data.port != PORT_W'(head.port) || queue.data.msg != head.msg)
            fail($sformatf(
                 "queue gave port %0d payload %h stamp %0d.%09d+%h ep %0d, expected port %0d payload %h stamp %0d.%09d+%h ep %0d (frame %0d)",
                 queue.data.port,
                 queue.data.msg.payload,
                 queue.data.msg.stamp.sec,
                 queue.data.msg.stamp.ns,
                 queue.data.msg.stamp.frac,
                 queue.data.msg.epoch,
                 head.port,
                 head.msg.payload,
                 head.msg.stamp.sec,
                 head.msg.stamp.ns,
                 head.msg.stamp.frac,
                 head.msg.epoch,
                 head.frame
                 ));
        end
      end
      if (queue.ready && expected.size() != 0) begin
        delivered[expected[0].port]++;
        void'(expected.pop_front());
      end
    end
    out_prev_valid = queue.valid && !rst;
    out_prev_taken = queue.ready;
    out_prev_data  = queue.data;

    // Events and babbling
    for (int p = 0; p < NUM_PORTS; p++) begin
      ev = events[p];
      exp_ev = m_events[p][c%MAX_CYCLES];
      m_events[p][c%MAX_CYCLES] = '0;
      if (c > 0 && ev != exp_ev)
        fail($sformatf("port %0d events %b, expected %b (frame %0d)", p, ev, exp_ev, c - EVENT_DELAY
             ));
      if (ev != '0) begin
        checks++;
        for (int k = 0; k < EV_KINDS; k++) if (ev[k]) seen_kind[p][EV_KINDS-1-k]++;
      end
      if (c > 0 && babbling[p] !== m_babbling[p])
        fail($sformatf("port %0d babbling %b, expected %b", p, babbling[p], m_babbling[p]));
      if (c > 0 && babbling[p] && !m_babble_prev[p]) begin
        babble_rises[p]++;
        babble_rise_at[p] = c;
      end
      if (c > 0 && !babbling[p] && m_babble_prev[p]) begin
        babble_falls[p]++;
        babble_fall_at[p] = c;
      end
      m_babble_prev[p] = babbling[p];
    end

    // Reset discards everything in flight
    if (rst) begin
      model_reset();
      last_reset = c;
      for (int p = 0; p < NUM_PORTS; p++)
      for (int k = c + 1; k <= c + EVENT_DELAY; k++) m_events[p][k%MAX_CYCLES] = '0;
    end else begin
      f = c - DECIDE_DELAY;
      if (f >= 0 && f > last_reset && f < run_cycles)
        for (int p = 0; p < NUM_PORTS; p++) model_frame(p, f);
    end
  endfunction


  // Configuration
  function automatic void config_default();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].enable = 1'b1;
      port_cfg[p].channel = TIME_CHANNEL;
      port_cfg[p].rx_latency = 32'h0190_C000 + 32'(p) * 32'h0001_2345;
      port_cfg[p].path_delay = 32'h0000_1000;
      port_cfg[p].bucket_depth = 4'd8;
      port_cfg[p].babble_clear = 8'd2;
    end
  endfunction

  function automatic void ticks_every(int period, int first = 0);
    for (int c = first; c < MAX_CYCLES; c += period) tick_script[c] = 1;
  endfunction

  // Tests
  int seq_of[NUM_PORTS];

  function automatic int good(int p, int gap, int lead, int identity = 1);
    int v;
    v = send(p, gap, lead, time_payload(seq_of[p], identity));
    seq_of[p] = (seq_of[p] + 1) % SEQ_SPAN;
    sent_good[p]++;
    return v;
  endfunction

  function automatic void test_smoke();
    run_cycles = 4000;
    ticks_every(300);
    for (int p = 0; p < NUM_PORTS; p++) begin
      seq_of[p] = p * 100;
      while (next_free[p] < run_cycles - 300) begin
        void'(good(p, $urandom_range(45, 80), $urandom_range(0, 3)));
        if ($urandom_range(0, 9) == 0) begin
          void'(send(p, 2, 1, seconds_payload(48'h1234_5678 + p, 1)));
          sent_good[p]++;
        end
      end
    end
  endfunction

  function automatic void test_drops();
    bit [PAYLOAD_W-1:0] pl;
    run_cycles = 3000;
    ticks_every(400, 10);
    // Port 0: error flag; port 1: check; port 2: types; port 3: ns range
    for (int i = 0; i < 6; i++) begin
      void'(good(0, 20, 1));
      pl = time_payload(seq_of[0], 1);
      void'(send(0, 5, 2, pl, TIME_CHANNEL, 1));
      void'(good(1, 20, 1));
      pl = time_payload(seq_of[1], 1);
      pl[40] ^= 1'b1;
      void'(send(1, 5, 0, pl));
      pl = time_payload(seq_of[1], 1);
      pl[3] ^= 1'b1;
      void'(send(1, 5, 0, pl));
      void'(good(2, 20, 1));
      void'(send(2, 5, 1, with_type(time_payload(seq_of[2], 1), 2 + i % 2)));
      void'(good(3, 20, 1));
      void'(send(3, 5, 1, time_payload(seq_of[3], 1, 1_000_000_000 + i)));
      void'(send(3, 5, 1, time_payload(seq_of[3], 1, 30'h3FFF_FFFF)));
    end
    // Port 4: duplicate, late, stale, and both edges of the window
    seq_of[4] = 500;
    for (int i = 0; i < 3; i++) begin
      void'(good(4, 40, 1));
      void'(send(4, 40, 1, time_payload(seq_of[4] - 1, 1)));
      seq_of[4] += 2;
      void'(good(4, 40, 1));
      void'(send(4, 40, 1, time_payload(seq_of[4] - 2, 1)));
      void'(send(4, 40, 1, time_payload(seq_of[4] - 2, 1)));
      void'(send(4, 40, 1, time_payload(seq_of[4] - 201, 1)));
      void'(send(4, 40, 1, time_payload(seq_of[4] - 66, 1)));
      void'(send(4, 40, 1, time_payload(seq_of[4] - 65, 1)));
    end
    // Port 5: far ahead, alone and confirmed
    for (int i = 0; i < 3; i++) begin
      void'(good(5, 20, 1));
      void'(send(5, 20, 1, time_payload((seq_of[5] + 65 + 100 * i) % SEQ_SPAN, 1)));
      void'(good(5, 20, 1));
    end
    void'(send(5, 20, 1, time_payload((seq_of[5] + 510) % SEQ_SPAN, 1)));
    void'(send(5, 20, 1, time_payload((seq_of[5] + 510 + 64) % SEQ_SPAN, 1)));
    seq_of[5] = (seq_of[5] + 510 + 65) % SEQ_SPAN;
    void'(good(5, 20, 1));
    // Port 6: rate, with the depth below the minimum
    port_cfg[6].bucket_depth = 4'd1;
    for (int i = 0; i < 12; i++) void'(good(6, 2, 1));
    next_free[6] = 1000;
    port_cfg[6].babble_clear = 8'd0;
    for (int i = 0; i < 12; i++) void'(good(6, 2, 1));
    // Port 7: other channels and full-seconds messages, then FIFO full further below
    for (int i = 0; i < 10; i++) begin
      void'(send(7, 10, 1, time_payload(seq_of[7], 1), TIME_CHANNEL + 1));
      void'(send(7, 10, 1, seconds_payload(48'hABCD_0000 + i, 1)));
      void'(good(7, 10, 1));
    end
    // FIFO full on port 7 with the servo stalled
    for (int c = 1500; c < 2200; c++) ready_script[c] = 0;
    next_free[7] = 1500;
    for (int i = 0; i < 30; i++) begin
      void'(good(7, 20, 1));
      if (i % 7 == 6) begin
        seq_of[7] = (seq_of[7] + SEQ_SPAN - 1) % SEQ_SPAN;
        void'(good(7, 20, 1));
      end
    end
  endfunction

  function automatic void test_all_ports();
    run_cycles = 6000;
    ticks_every(40);
    for (int burst = 0; burst < 40; burst++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        next_free[p] = 100 + burst * 120;
        last_lead[p] = 1;
        for (int i = 0; i < 3; i++) void'(good(p, (i == 0) ? 0 : 1, (burst + i) % 3));
      end
    end
  endfunction

  function automatic void test_back_to_back();
    int v;
    run_cycles = 12000;
    ticks_every(12);
    for (int p = 0; p < NUM_PORTS; p++) port_cfg[p].babble_clear = 8'd3;
    for (int round = 0; round < 120; round++) begin
      int lead;
      lead = round % 2;
      // Valid every cycle on port 2: ahead, duplicate of the previous, late fill, seconds
      void'(good(2, 60, lead));
      void'(send(2, 0, lead, time_payload((seq_of[2] + SEQ_SPAN - 1) % SEQ_SPAN, 1)));
      seq_of[2] = (seq_of[2] + 2) % SEQ_SPAN;
      void'(good(2, 0, lead));
      void'(send(2, 0, lead, time_payload((seq_of[2] + SEQ_SPAN - 2) % SEQ_SPAN, 1)));
      void'(send(2, 0, lead, time_payload((seq_of[2] + SEQ_SPAN - 2) % SEQ_SPAN, 1)));
      void'(send(2, 0, lead, seconds_payload(48'd77 + round, 1)));
      void'(send(2, 0, lead, time_payload((seq_of[2] + 100) % SEQ_SPAN, 1)));
      v = send(2, 0, lead, time_payload((seq_of[2] + 101) % SEQ_SPAN, 1));
      seq_of[2] = (seq_of[2] + 102) % SEQ_SPAN;
      // Port 5 at one per cycle with lead 1, so every strobe meets the previous valid
      next_free[5] = next_free[2] - 8;
      void'(good(5, 0, 1));
      for (int i = 0; i < 9; i++) void'(good(5, 0, 1));
    end
  endfunction

  function automatic void test_babble();
    run_cycles = 9000;
    ticks_every(500, 3);
    for (int p = 0; p < NUM_PORTS; p++) begin
      seq_of[p] = 10 * p;
      if (p == 3) continue;
      while (next_free[p] < run_cycles - 400) void'(good(p, $urandom_range(70, 120), 1));
    end
    port_cfg[3].babble_clear = 8'd3;
    next_free[3] = 200;
    for (int i = 0; i < 3000; i++) void'(good(3, 0, (i % 5 == 0) ? 0 : 1));
    // Then quiet, then one burst that trips the bucket again briefly
    next_free[3] = 6500;
    for (int i = 0; i < 20; i++) void'(good(3, 0, 1));
  endfunction

  function automatic void test_fifo_full();
    run_cycles = 12000;
    ticks_every(100, 7);
    for (int c = 500; c < 4500; c++) ready_script[c] = 0;
    for (int c = 6000; c < 9000; c++) ready_script[c] = (c % 3 == 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      seq_of[p] = 1000 - 5 * p;
      while (next_free[p] < run_cycles - 1500) void'(good(p, $urandom_range(5, 40), 1));
    end
  endfunction

  function automatic void test_framing();
    int t;
    run_cycles = 3000;
    ticks_every(50);
    for (int p = 0; p < NUM_PORTS; p++) seq_of[p] = 3;
    t = 100;
    for (int round = 0; round < 10; round++, t += 150) begin
      // Port 0: valid alone
      put_valid(0, t, time_payload(seq_of[0], 1));
      next_free[0] = t + 5;
      void'(good(0, 0, 2));
      // Port 1: two strobes then two valids
      put_strobe(1, t);
      put_strobe(1, t + 2);
      put_valid(1, t + 4, time_payload(seq_of[1]++, 1));
      put_valid(1, t + 6, time_payload(seq_of[1]++, 1));
      next_free[1] = t + 8;
      void'(good(1, 0, 1));
      // Port 2: a valid and the next strobe together, then a second strobe on some rounds
      put_strobe(2, t);
      put_strobe(2, t + 3);
      put_valid(2, t + 3, time_payload(seq_of[2]++, 1));
      put_strobe(2, t + 3 + round % 3);
      put_valid(2, t + 6, time_payload(seq_of[2]++, 1));
      next_free[2] = t + 8;
      void'(good(2, 0, 0));
      // Port 3: poisoned, then valid and strobe together, the strobe is kept
      put_strobe(3, t);
      put_strobe(3, t + 1);
      put_strobe(3, t + 2);
      put_strobe(3, t + 4);
      put_valid(3, t + 4, time_payload(seq_of[3]++, 1));
      put_valid(3, t + 5, time_payload(seq_of[3]++, 1));
      next_free[3] = t + 6;
      void'(good(3, 0, 1));
      // Port 4: valid alone on another channel, still a framing drop
      put_valid(4, t, time_payload(seq_of[4], 1), TIME_CHANNEL + 3);
      next_free[4] = t + 2;
      void'(good(4, 0, 1));
      // Port 5: normal traffic with leads up to 5 cycles
      next_free[5] = t;
      for (int i = 0; i < 6; i++) void'(good(5, 0, i));
    end
  endfunction

  function automatic void test_review_outage();
    run_cycles = 5000;
    ticks_every(60);
    // Port 0: outage of 656 updates, stale until the window is cleared
    seq_of[0] = 100;
    for (int i = 0; i < 20; i++) void'(good(0, 20, 1));
    seq_of[0] = (seq_of[0] + 656) % SEQ_SPAN;
    for (int i = 0; i < 20; i++) void'(good(0, 20, 1));
    clear_script[0][next_free[0]+10] = 1;
    next_free[0] += 10;
    for (int i = 0; i < 20; i++) void'(good(0, 20, 1));
    // Port 1: outage of 300 updates, far ahead then resync
    seq_of[1] = 900;
    for (int i = 0; i < 20; i++) void'(good(1, 20, 1));
    seq_of[1] = (seq_of[1] + 300) % SEQ_SPAN;
    for (int i = 0; i < 20; i++) void'(good(1, 20, 1));
    // Port 2: clear in the same cycle as a valid, and a clear between two messages
    seq_of[2] = 0;
    for (int i = 0; i < 10; i++) void'(good(2, 20, 1));
    clear_script[2][next_free[2]+21] = 1;
    void'(send(2, 20, 1, time_payload(3, 1)));
    void'(send(2, 20, 1, time_payload(3, 1)));
    void'(send(2, 20, 1, time_payload(2, 1)));
    seq_of[2] = 4;
    for (int i = 0; i < 10; i++) void'(good(2, 20, 1));
  endfunction

  function automatic void test_review_restart();
    run_cycles = 5000;
    ticks_every(60);
    // Port 0: restart at sequence 0 with a new identity
    seq_of[0] = 300;
    for (int i = 0; i < 20; i++) void'(good(0, 20, 1, 1));
    seq_of[0] = 0;
    for (int i = 0; i < 20; i++) void'(good(0, 20, 1, 2));
    // Port 1: same identity from 600, sequence 0 is far ahead and 1 confirms it
    seq_of[1] = 580;
    for (int i = 0; i < 20; i++) void'(good(1, 20, 1, 1));
    seq_of[1] = 0;
    for (int i = 0; i < 20; i++) void'(good(1, 20, 1, 1));
    // Port 2: same identity from 300, stale until the window is cleared
    seq_of[2] = 280;
    for (int i = 0; i < 20; i++) void'(good(2, 20, 1, 1));
    seq_of[2] = 0;
    for (int i = 0; i < 10; i++) void'(good(2, 20, 1, 1));
    clear_script[2][next_free[2]+5] = 1;
    for (int i = 0; i < 10; i++) void'(good(2, 20, 1, 1));
    // Port 3: identity flips back and forth
    seq_of[3] = 40;
    for (int i = 0; i < 10; i++) void'(good(3, 20, 1, 4));
    for (int i = 0; i < 10; i++) void'(good(3, 20, 1, (i % 2) ? 4 : 5));
  endfunction

  function automatic void test_review_far_once();
    run_cycles = 4000;
    ticks_every(60);
    // Port 0: one far-ahead sequence with a valid check, then normal traffic
    seq_of[0] = 10;
    for (int i = 0; i < 10; i++) void'(good(0, 20, 1));
    void'(send(0, 20, 1, time_payload((seq_of[0] + 400) % SEQ_SPAN, 1)));
    for (int i = 0; i < 10; i++) void'(good(0, 20, 1));
    // The candidate is gone, so a follower of it is only far ahead
    void'(send(0, 20, 1, time_payload((seq_of[0] + 300) % SEQ_SPAN, 1)));
    void'(send(0, 20, 1, time_payload((seq_of[0] + 2) % SEQ_SPAN, 1)));
    void'(send(0, 20, 1, time_payload((seq_of[0] + 303) % SEQ_SPAN, 1)));
    for (int i = 0; i < 10; i++) void'(good(0, 20, 1));
    // Port 1: far ahead, a full-seconds message in between, then the follower
    seq_of[1] = 1000;
    for (int i = 0; i < 10; i++) void'(good(1, 20, 1));
    void'(send(1, 20, 1, time_payload((seq_of[1] + 200) % SEQ_SPAN, 1)));
    void'(send(1, 20, 1, seconds_payload(48'd9, 1)));
    seq_of[1] = (seq_of[1] + 264) % SEQ_SPAN;
    for (int i = 0; i < 10; i++) void'(good(1, 20, 1));
    // Port 2: a far-ahead pair 65 apart does not resync
    seq_of[2] = 0;
    for (int i = 0; i < 10; i++) void'(good(2, 20, 1));
    void'(send(2, 20, 1, time_payload(200, 1)));
    void'(send(2, 20, 1, time_payload(265, 1)));
    void'(send(2, 20, 1, time_payload(266, 1)));
    seq_of[2] = 267;
    for (int i = 0; i < 10; i++) void'(good(2, 20, 1));
  endfunction

  function automatic void test_reset_mid();
    run_cycles = 6000;
    ticks_every(70);
    for (int p = 0; p < NUM_PORTS; p++) begin
      seq_of[p] = 50 * p;
      while (next_free[p] < run_cycles - 200)
      void'(good(p, $urandom_range(8, 40), $urandom_range(0, 3)));
    end
    for (int c = 1500; c < 1504; c++) rst_script[c] = 1;
    for (int c = 3700; c < 3701; c++) rst_script[c] = 1;
    for (int c = 4000; c < 4010; c++) begin
      rst_script[c] = 1;
      for (int p = 0; p < NUM_PORTS; p++) script[p][c] = '{default: 0};
    end
    for (int c = 3200; c < 3400; c++) ready_script[c] = 0;
    // First cycle after each reset: strobe and valid together on every port
    for (int p = 0; p < NUM_PORTS; p++) begin
      script[p][1504] = '{
          strobe: 1,
          valid: 1,
          error: 0,
          channel: TIME_CHANNEL,
          payload: time_payload(seq_of[p] + 900, 7)
      };
      script[p][4011] = '{
          strobe: 1,
          valid: 1,
          error: 0,
          channel: TIME_CHANNEL,
          payload: time_payload(seq_of[p] + 901, 7)
      };
      // A strobe just before the reset and its valid in the first cycle after it
      script[p][3999].strobe = 1;
      script[p][3999].valid = 0;
      script[p][4010] = '{
          strobe: 0,
          valid: 1,
          error: 0,
          channel: TIME_CHANNEL,
          payload: time_payload(seq_of[p] + 902, 7)
      };
    end
  endfunction

  function automatic void test_random();
    int density;
    run_cycles   = 30000;
    cycle_offset = CYCLE_W'($urandom());
    for (int c = 0; c < run_cycles; c++) begin
      tick_script[c]  = ($urandom_range(0, 149) == 0);
      ready_script[c] = ($urandom_range(0, 3) != 0);
      if (c > 0) epoch_script[c] = epoch_script[c-1] + (($urandom_range(0, 2999) == 0) ? 1 : 0);
      if ($urandom_range(0, 19999) == 0) rst_script[c] = 1;
      for (int p = 0; p < NUM_PORTS; p++) clear_script[p][c] = ($urandom_range(0, 7999) == 0);
    end
    for (int c = 8000; c < 10000; c++) ready_script[c] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p].bucket_depth = 4'($urandom_range(0, 15));
      port_cfg[p].babble_clear = 8'($urandom_range(0, 4));
      port_cfg[p].rx_latency = $urandom();
      seq_of[p] = $urandom_range(0, SEQ_SPAN - 1);
      density = $urandom_range(1, 30);
      while (next_free[p] < run_cycles - 100) begin
        int r;
        bit [PAYLOAD_W-1:0] pl;
        r = $urandom_range(0, 99);
        pl = time_payload(
            seq_of[p],
            1 + (p % 2),
            $urandom_range(
                0, 999_999_999
            ),
            $urandom_range(
                0, 15
            ),
            $urandom_range(
                0, 15)
        );
        if (r < 60) begin
          void'(send(p, $urandom_range(0, density), $urandom_range(0, 3), pl));
          seq_of[p] = (seq_of[p] + 1) % SEQ_SPAN;
        end else if (r < 65) void'(send(p, $urandom_range(0, density), 1, pl, TIME_CHANNEL, 1));
        else if (r < 68) begin
          pl[$urandom_range(0, 63)] ^= 1'b1;
          void'(send(p, $urandom_range(0, density), 1, pl));
        end else if (r < 74)
          void'(send(
              p,
              $urandom_range(
                  0, density
              ),
              1,
              time_payload(
                  (seq_of[p] + SEQ_SPAN - $urandom_range(1, 80)) % SEQ_SPAN, 1 + (p % 2))
          ));
        else if (r < 76)
          void'(send(
              p,
              $urandom_range(
                  0, density
              ),
              1,
              time_payload(
                  (seq_of[p] + $urandom_range(60, 700)) % SEQ_SPAN, 1 + (p % 2))
          ));
        else if (r < 78) begin
          seq_of[p] = (seq_of[p] + $urandom_range(2, 600)) % SEQ_SPAN;
        end else if (r < 80)
          void'(send(p, $urandom_range(0, density), 1, pl, TIME_CHANNEL ^ 8'h10));
        else if (r < 84)
          void'(send(
              p,
              $urandom_range(
                  0, density
              ),
              $urandom_range(
                  0, 2
              ),
              seconds_payload(
                  {$urandom(), $urandom()}, 1)
          ));
        else if (r < 85) begin
          put_valid(p, next_free[p] + 2, pl);
          next_free[p] += 3;
          last_lead[p] = 0;
        end else if (r < 86) begin
          put_strobe(p, next_free[p] + 1);
          next_free[p] += 2;
          last_lead[p] = 0;
        end else if (r < 87) begin
          seq_of[p] = 0;
        end else begin
          void'(send(p, 0, 0, pl));
          seq_of[p] = (seq_of[p] + 1) % SEQ_SPAN;
        end
      end
    end
  endfunction

  // Rate slip against a fast master, with the stimulus streamed through the script ring
  localparam int SLIP_INTERVAL = 200;
  localparam int SLIP_INTERVALS = 25_000;
  localparam int SLIP_PER_SECOND = 64;
  localparam int SLIP_DUPLICATE_EVERY = 7;
  localparam int SLIP_LOOKAHEAD = 1000;
  localparam int SLIP_RETIRE = 16;
  localparam int SLIP_TARGET = 9;
  localparam int FLOOD_FIRST = 20;
  localparam int FLOOD_BURST_FIRST = 24;
  localparam int FLOOD_BURST_LAST = 33;
  localparam int FLOOD_LAST = 45;
  localparam int FLOOD_EARLY = SLIP_INTERVAL / 4;
  localparam int FLOOD_LATE = 3 * SLIP_INTERVAL / 4;
  localparam int FLOOD_EXTRA_STEP = 10;

  bit streaming;
  bit slip_port[NUM_PORTS];
  bit flood_port[NUM_PORTS];
  int slip_ppm[NUM_PORTS];
  longint slip_start[NUM_PORTS];
  int slip_index[NUM_PORTS];
  int slip_due[NUM_PORTS];
  int slip_last[NUM_PORTS];
  longint slip_second[NUM_PORTS];
  int slip_time_sent[NUM_PORTS];
  int slip_seconds_sent[NUM_PORTS];
  int slip_duplicates_sent[NUM_PORTS];
  int flood_sent[NUM_PORTS];

  function automatic int slip_valid_at(int p, int k);
    return int'(slip_start[p] + longint'(k) * SLIP_INTERVAL * (1_000_000 - slip_ppm[p]) / 1_000_000);
  endfunction

  // Time message at v, full-seconds message at v + 3, duplicate at v + 6, each with lead 1
  function automatic void plan_slip(int p, int x, int slot);
    int rel;
    int seq;
    bit seconds_due;
    bit duplicate_due;
    rel = x - slip_due[p];
    seq = slip_index[p] % SEQ_SPAN;
    seconds_due = (slip_index[p] % SLIP_PER_SECOND) == 0;
    duplicate_due = (slip_index[p] % SLIP_DUPLICATE_EVERY) == SLIP_DUPLICATE_EVERY - 1;
    if (rel == -1 || (rel == 2 && seconds_due) || (rel == 5 && duplicate_due))
      script[p][slot].strobe = 1;
    if (rel == 0) begin
      script[p][slot] = '{0, 1, 0, TIME_CHANNEL, time_payload(seq, 3)};
      slip_time_sent[p]++;
      slip_last[p] = x;
    end
    if (rel == 3 && seconds_due) begin
      script[p][slot] = '{0, 1, 0, TIME_CHANNEL, seconds_payload(slip_second[p]++, 3)};
      slip_seconds_sent[p]++;
    end
    if (rel == 6) begin
      if (duplicate_due) begin
        script[p][slot] = '{0, 1, 0, TIME_CHANNEL, time_payload(seq, 3)};
        slip_duplicates_sent[p]++;
      end
      slip_index[p]++;
      slip_due[p] = slip_valid_at(p, slip_index[p]);
    end
  endfunction

  // Two messages per interval, and depth + 1 during the burst
  function automatic bit flood_at(int p, int x);
    int interval;
    int offset;
    interval = x / SLIP_INTERVAL;
    offset   = x % SLIP_INTERVAL;
    if (interval < FLOOD_FIRST || interval > FLOOD_LAST) return 0;
    if (offset == FLOOD_EARLY || offset == FLOOD_LATE) return 1;
    return interval >= FLOOD_BURST_FIRST && interval <= FLOOD_BURST_LAST &&
        offset > FLOOD_EARLY && offset < FLOOD_EARLY + FLOOD_EXTRA_STEP * depth_of(
        p
    ) && (offset - FLOOD_EARLY) % FLOOD_EXTRA_STEP == 0;
  endfunction

  function automatic void plan_flood(int p, int x, int slot);
    if (flood_at(p, x + 1)) script[p][slot].strobe = 1;
    if (flood_at(p, x)) begin
      script[p][slot].valid = 1;
      script[p][slot].channel = TIME_CHANNEL;
      script[p][slot].payload = time_payload(seq_of[p], 1);
      seq_of[p] = (seq_of[p] + 1) % SEQ_SPAN;
      flood_sent[p]++;
    end
  endfunction

  function automatic void stream_plan(int x);
    int slot;
    slot = x % MAX_CYCLES;
    tick_script[slot] = (x % SLIP_INTERVAL) == 0;
    if (x >= run_cycles - 50) return;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (slip_port[p]) plan_slip(p, x, slot);
      if (flood_port[p]) plan_flood(p, x, slot);
    end
  endfunction

  function automatic void stream_retire(int x);
    int slot;
    slot = x % MAX_CYCLES;
    for (int p = 0; p < NUM_PORTS; p++) begin
      script[p][slot] = '{default: 0};
      clear_script[p][slot] = 0;
    end
    tick_script[slot]  = 0;
    rst_script[slot]   = 0;
    ready_script[slot] = 1;
    epoch_script[slot] = 0;
  endfunction

  function automatic void stream_step(int c);
    if (c >= SLIP_RETIRE) stream_retire(c - SLIP_RETIRE);
    stream_plan(c + SLIP_LOOKAHEAD);
  endfunction

  function automatic void test_rate_slip();
    int start[NUM_PORTS];
    // Ports 0 and 1 run at 400 ppm rather than 40 ppm, so a slip of ten whole intervals
    // (more than the deepest bucket) builds up in 25,000 intervals instead of 250,000.
    // Ports 2 and 3 stay at 40 ppm and slip by one interval.
    run_cycles = SLIP_INTERVAL * SLIP_INTERVALS;
    streaming = 1;
    start = '{37, 141, 90, 199, 0, 0, 0, 0};
    slip_ppm = '{400, 400, 40, 40, 0, 0, 0, 0};
    for (int c = 0; c < MAX_CYCLES; c++) tick_script[c] = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      slip_port[p] = (p < 4);
      flood_port[p] = (p == 4 || p == 5);
      slip_start[p] = start[p];
      slip_index[p] = 0;
      slip_due[p] = start[p];
      slip_last[p] = -1;
      slip_second[p] = 48'h0000_6543_2100;
      slip_time_sent[p] = 0;
      slip_seconds_sent[p] = 0;
      slip_duplicates_sent[p] = 0;
      flood_sent[p] = 0;
      seq_of[p] = 100 * p;
    end
    // Depth 4 and 8 as programmed, and as the out-of-range values 0 and 15
    port_cfg[0].bucket_depth = 4'd4;
    port_cfg[1].bucket_depth = 4'd8;
    port_cfg[2].bucket_depth = 4'd0;
    port_cfg[3].bucket_depth = 4'd15;
    port_cfg[4].bucket_depth = 4'd4;
    port_cfg[5].bucket_depth = 4'd8;
    port_cfg[4].babble_clear = 8'd3;
    port_cfg[5].babble_clear = 8'd2;
    for (int x = 0; x < SLIP_LOOKAHEAD; x++) stream_plan(x);
  endfunction

  function automatic void rate_slip_checks();
    int slip;
    int bursts;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!slip_port[p]) continue;
      slip = slip_time_sent[p] - 1 - (slip_last[p] - int'(slip_start[p])) / SLIP_INTERVAL;
      $display("port %0d: %0d time, %0d full-seconds, %0d duplicates, slip %0d intervals", p,
               slip_time_sent[p], slip_seconds_sent[p], slip_duplicates_sent[p], slip);
      if (slip_ppm[p] >= 400) require(slip >= SLIP_TARGET, "slip of several intervals");
      require(seen_kind[p][EV_RATE] == 0, "no rate drop from a fast master");
      require(babble_rises[p] == 0, "babbling stays low");
      require(seen_kind[p][EV_ACCEPTED] == slip_time_sent[p] + slip_seconds_sent[p],
              "every message accepted once");
      require(seen_kind[p][EV_DUPLICATE] == slip_duplicates_sent[p] && slip_duplicates_sent[p] > 0,
              "duplicates dropped as duplicates");
      require(delivered[p] == seen_kind[p][EV_ACCEPTED], "every accepted message delivered");
    end
    bursts = FLOOD_BURST_LAST - FLOOD_BURST_FIRST + 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!flood_port[p]) continue;
      $display("port %0d: %0d sent, babbling from %0d to %0d", p, flood_sent[p], babble_rise_at[p],
               babble_fall_at[p]);
      require(seen_kind[p][EV_RATE] == bursts, "one rate drop per burst interval");
      require(seen_kind[p][EV_ACCEPTED] == flood_sent[p] - bursts, "flood accepted");
      require(babble_rises[p] == 1 && babble_falls[p] == 1, "babbling rises and clears once");
      require(babble_rise_at[p] == FLOOD_BURST_FIRST * SLIP_INTERVAL + FLOOD_LATE + EVENT_DELAY,
              "babbling rises six cycles after the first rate drop");
      require(
          babble_fall_at[p] == (FLOOD_BURST_LAST + port_cfg[p].babble_clear) * SLIP_INTERVAL +
                  EVENT_DELAY,
          "babbling falls six cycles after the clearing tick");
    end
  endfunction

  // Test-specific expectations on what was exercised
  function automatic void require(bit condition, string what);
    checks++;
    if (!condition) fail($sformatf("test %s did not exercise: %s", test_name, what));
  endfunction

  function automatic int total(int kind);
    int sum;
    sum = 0;
    for (int p = 0; p < NUM_PORTS; p++) sum += seen_kind[p][kind];
    return sum;
  endfunction

  function automatic void final_checks();
    case (test_name)
      "smoke":
      for (int p = 0; p < NUM_PORTS; p++) require(delivered[p] == sent_good[p], "clean delivery");
      "drops": begin
        require(seen_kind[0][EV_ERROR] == 6, "error flags");
        require(seen_kind[1][EV_CHECK] == 12, "check errors");
        require(seen_kind[2][EV_CHECK] == 6, "reserved types");
        require(seen_kind[3][EV_CHECK] == 12, "ns range");
        require(seen_kind[4][EV_DUPLICATE] >= 6 && seen_kind[4][EV_STALE] >= 6,
                "duplicates and stale");
        require(seen_kind[5][EV_FAR] >= 4 && seen_kind[5][EV_RESYNC] == 1, "far ahead and resync");
        require(seen_kind[6][EV_RATE] == 16, "rate drops at depth 4");
        require(seen_kind[7][EV_FULL] > 0, "FIFO full");
        require(babble_rises[6] == 2 && babble_falls[6] == 2, "babbling rises and clears");
      end
      "all_ports": require(total(EV_ACCEPTED) > 800 && total(EV_FULL) == 0, "simultaneous traffic");
      "back_to_back": begin
        require(seen_kind[2][EV_DUPLICATE] > 100 && seen_kind[2][EV_RESYNC] > 50,
                "forwarded window");
        require(total(EV_RATE) > 0 && seen_kind[5][EV_ACCEPTED] > 500, "back-to-back bucket");
      end
      "babble": begin
        require(seen_kind[3][EV_RATE] > 2000 && babble_rises[3] == 2 && babble_falls[3] == 2,
                "flooding port");
        for (int p = 0; p < NUM_PORTS; p++)
        if (p != 3) require(delivered[p] == sent_good[p] && babble_rises[p] == 0, "clean ports");
      end
      "fifo_full": require(total(EV_FULL) > 100, "FIFO full drops");
      "framing": require(total(EV_FRAMING) >= 80, "framing faults");
      "review_outage": begin
        require(seen_kind[0][EV_STALE] == 20 && seen_kind[0][EV_ACCEPTED] == 40, "outage cleared");
        require(seen_kind[1][EV_FAR] == 1 && seen_kind[1][EV_RESYNC] == 1, "outage resync");
      end
      "review_restart": begin
        require(seen_kind[0][EV_ACCEPTED] == 40, "new identity");
        require(seen_kind[1][EV_FAR] == 1 && seen_kind[1][EV_RESYNC] == 1, "same identity resync");
        require(seen_kind[2][EV_STALE] == 10 && seen_kind[2][EV_ACCEPTED] == 30,
                "same identity clear");
      end
      "review_far_once": begin
        require(seen_kind[0][EV_FAR] == 3 && seen_kind[0][EV_RESYNC] == 0, "far ahead once");
        require(seen_kind[1][EV_RESYNC] == 1, "resync across a seconds message");
        require(seen_kind[2][EV_FAR] == 2 && seen_kind[2][EV_RESYNC] == 1, "65 apart");
      end
      "reset_mid":
      require(total(EV_FRAMING) >= 8 && total(EV_ACCEPTED) > 1000 && total(EV_FULL) > 0,
              "reset traffic");
      "random":
      require(total(EV_ACCEPTED) > 1000 && total(EV_FULL) > 0 && total(EV_RATE) > 0, "random mix");
      "rate_slip": rate_slip_checks();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endfunction

  initial begin
    int seed;
    checks = 0;
    errors = 0;
    last_reset = -1;
    cycle_offset = 16'hFF00;
    sec_now = 48'h0000_0100_0000;
    sub_now = 64'd200 * 65536;
    epoch_now = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";

    // The two worked examples of the check field
    if (check_of(64'h0) != 8'h95 || check_of(64'h1234_5678_9ABC_DE00) != 8'hCF)
      $fatal(1, "reference CRC does not match the specification's examples");

    clear_script_all();
    config_default();
    for (int p = 0; p < NUM_PORTS; p++) begin
      sent_good[p] = 0;
      delivered[p] = 0;
      babble_rises[p] = 0;
      babble_falls[p] = 0;
      babble_rise_at[p] = -1;
      babble_fall_at[p] = -1;
      m_babble_prev[p] = 0;
      for (int k = 0; k < EV_KINDS; k++) seen_kind[p][k] = 0;
      for (int c = 0; c < MAX_CYCLES; c++) m_events[p][c] = '0;
    end
    model_reset();
    for (int c = 0; c < 8; c++) rst_script[c] = 1;

    case (test_name)
      "smoke": test_smoke();
      "drops": test_drops();
      "all_ports": test_all_ports();
      "back_to_back": test_back_to_back();
      "babble": test_babble();
      "fifo_full": test_fifo_full();
      "framing": test_framing();
      "review_outage": test_review_outage();
      "review_restart": test_review_restart();
      "review_far_once": test_review_far_once();
      "reset_mid": test_reset_mid();
      "random": test_random();
      "rate_slip": test_rate_slip();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    out_prev_valid = 0;
    out_prev_taken = 0;
    cyc = 0;
    drive(0);
    while (cyc < run_cycles + DRAIN) begin
      @(posedge clk);
      observe(cyc);
      cyc++;
      @(negedge clk);
      if (streaming) stream_step(cyc);
      drive(cyc);
    end

    if (expected.size() != 0)
      fail($sformatf("%0d accepted messages never came out", expected.size()));
    final_checks();
    for (int p = 0; p < NUM_PORTS; p++)
    $display(
        "port %0d: framing %0d error %0d check %0d rate %0d dup %0d stale %0d far %0d resync %0d full %0d accepted %0d",
        p,
        seen_kind[p][0],
        seen_kind[p][1],
        seen_kind[p][2],
        seen_kind[p][3],
        seen_kind[p][4],
        seen_kind[p][5],
        seen_kind[p][6],
        seen_kind[p][7],
        seen_kind[p][8],
        seen_kind[p][9]
    );
    $display("checks %0d, errors %0d, accepted %0d, delivered %0d", checks, errors, total(
             EV_ACCEPTED), delivered.sum());
    if (errors == 0 && checks > 100) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #1;
    if (run_cycles <= 0) $fatal(1, "watchdog: no run length for test %s", test_name);
    repeat (run_cycles + DRAIN + WATCHDOG_MARGIN) @(posedge clk);
    $fatal(1, "watchdog: test %s ran past %0d cycles", test_name,
           run_cycles + DRAIN + WATCHDOG_MARGIN);
  end

endmodule
