// Top-level testbench classes: master clocks, link settings, payloads and statistics
package dnd_tb_pkg;

  localparam int PORTS = 8;
  localparam int TIME_NS_W = 32;
  localparam real CYCLE_NS = 5.0 / 3.0;
  localparam int HALF_PERIOD = 1;
  localparam real NS_PER_SEC = 1.0e9;
  localparam real TWO_16 = 65536.0;
  localparam real TWO_40 = 1099511627776.0;
  localparam longint unsigned OFFSET_SPAN_PS = 64'd16_000_000_000_000;

  // Broadcast check, CRC-8 x^8 + x^5 + x^3 + x^2 + x + 1 over bits 63:8, MSB first
  function automatic logic [7:0] check_of(logic [63:0] payload);
    logic [7:0] crc = 8'hFF;
    for (int i = 63; i >= 8; i--) begin
      logic feedback = crc[7] ^ payload[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc ^= 8'h2F;
    end
    return crc;
  endfunction

  function automatic logic [63:0] time_payload(int unsigned ns, longint unsigned sec, int seq,
                                               int identity, int quality);
    logic [63:0] payload = '0;
    payload[63:62] = 2'd0;
    payload[61:32] = ns[29:0];
    payload[31:28] = sec[3:0];
    payload[27:18] = seq[9:0];
    payload[17:14] = identity[3:0];
    payload[13:10] = quality[3:0];
    payload[7:0]   = check_of(payload);
    return payload;
  endfunction

  function automatic logic [63:0] seconds_payload(longint unsigned sec, int identity);
    logic [63:0] payload = '0;
    payload[63:62] = 2'd1;
    payload[61:32] = sec[47:18];
    payload[31:28] = sec[17:14];
    payload[27:18] = sec[13:4];
    payload[17:14] = sec[3:0];
    payload[13:10] = identity[3:0];
    payload[7:0]   = check_of(payload);
    return payload;
  endfunction

  // Time as whole seconds and a real nanosecond part, normalized to [0, 10^9)
  typedef struct {
    longint sec;
    real    ns;
  } tb_time_t;

  function automatic tb_time_t normalize(longint sec, real ns);
    tb_time_t result;
    longint   carry = longint'($floor(ns / NS_PER_SEC));
    result.sec = sec + carry;
    result.ns  = ns - real'(carry) * NS_PER_SEC;
    if (result.ns >= NS_PER_SEC) begin
      result.sec += 1;
      result.ns -= NS_PER_SEC;
    end
    if (result.ns < 0.0) begin
      result.sec -= 1;
      result.ns += NS_PER_SEC;
    end
    return result;
  endfunction

  // a - b in ps, as whole seconds and a picosecond remainder of the same sign
  function automatic real diff_ps_sub(tb_time_t a, tb_time_t b, output longint dsec);
    real ps = (a.ns - b.ns) * 1000.0;
    dsec = a.sec - b.sec;
    if (dsec > 0 && ps < 0.0) begin
      dsec -= 1;
      ps += 1.0e12;
    end else if (dsec < 0 && ps > 0.0) begin
      dsec += 1;
      ps -= 1.0e12;
    end
    return ps;
  endfunction

  // Difference a - b in ps, wrapped modulo 16 s into [-8 s, 8 s)
  function automatic real diff_ps_mod16(tb_time_t a, tb_time_t b);
    longint dsec = a.sec - b.sec;
    longint wrapped = ((dsec % 16) + 16) % 16;
    real ps = real'(wrapped) * 1.0e12 + (a.ns - b.ns) * 1000.0;
    while (ps >= 8.0e12) ps -= 16.0e12;
    while (ps < -8.0e12) ps += 16.0e12;
    return ps;
  endfunction

  // Signed decimal of dsec * 10^12 + ps without overflowing 64 bits
  function automatic string ps_string(longint dsec, real ps);
    longint sub = longint'(ps);
    if (dsec == 0) return $sformatf("%0d", sub);
    if (dsec > 0) return $sformatf("%0d%012d", dsec, sub);
    return $sformatf("-%0d%012d", -dsec, -sub);
  endfunction

  // A master's own time against the testbench cycle count: a frequency offset and a ramp
  // from a base cycle. Steps and rate changes rebase it so that the model stays continuous.
  class master_clock;
    longint base_sec;
    real    base_ns;
    real    base_cycle;
    real    ppm;
    real    ramp_ppm_s;

    function new(longint sec, real ns, real cycle, real offset_ppm, real ramp);
      tb_time_t start = normalize(sec, ns);
      base_sec   = start.sec;
      base_ns    = start.ns;
      base_cycle = cycle;
      ppm        = offset_ppm;
      ramp_ppm_s = ramp;
    endfunction

    // Master nanoseconds elapsed since the base for a span of true nanoseconds
    function real elapsed(real span_ns);
      return span_ns * (1.0 + ppm * 1.0e-6) + 0.5 * ramp_ppm_s * 1.0e-15 * span_ns * span_ns;
    endfunction

    function tb_time_t at(real cycle);
      return normalize(base_sec, base_ns + elapsed((cycle - base_cycle) * CYCLE_NS));
    endfunction

    // The real cycle at which this master reads the given time
    function real cycle_at(longint sec, real ns);
      real target = real'(sec - base_sec) * NS_PER_SEC + ns - base_ns;
      real span = target / (1.0 + ppm * 1.0e-6);
      for (int i = 0; i < 4; i++) begin
        real rate = 1.0 + ppm * 1.0e-6 + ramp_ppm_s * 1.0e-15 * span;
        span = span - (elapsed(span) - target) / rate;
      end
      return base_cycle + span / CYCLE_NS;
    endfunction

    function void rebase(real cycle);
      tb_time_t now = at(cycle);
      ppm        = ppm + ramp_ppm_s * 1.0e-9 * (cycle - base_cycle) * CYCLE_NS;
      base_sec   = now.sec;
      base_ns    = now.ns;
      base_cycle = cycle;
    endfunction

    function void step(real cycle, real delta_ns);
      tb_time_t moved;
      rebase(cycle);
      moved    = normalize(base_sec, base_ns + delta_ns);
      base_sec = moved.sec;
      base_ns  = moved.ns;
    endfunction

    function void set_rate(real cycle, real offset_ppm, real ramp);
      rebase(cycle);
      ppm        = offset_ppm;
      ramp_ppm_s = ramp;
    endfunction
  endclass

  // Link and master behaviour of one receive port, with its fault shares in percent
  class link_cfg;
    bit          send              = 0;
    master_clock master;
    int          rate_log2         = 15;
    int          channel           = 8'h20;
    int          identity          = 1;
    int          quality           = 2;
    int          seq_next          = 0;
    real         path_delay_ns     = 500.0;
    real         rx_latency_ns     = 200.0;
    real         jitter_ns         = 8.0;
    int          valid_gap_min     = 2;
    int          valid_gap_max     = 12;
    real         delay_pct         = 0.0;
    real         delay_min_ns      = 300.0;
    real         delay_max_ns      = 4000.0;
    // Longest run of delayed time messages, 0 for no limit
    int          delay_run_limit   = 0;
    // Time messages still to leave with no fault
    int          on_time_next      = 0;
    real         error_pct         = 0.0;
    real         duplicate_pct     = 0.0;
    real         bad_check_pct     = 0.0;
    real         other_per_update  = 2.0;
    int          babble_per_update = 0;
    longint      outage_from       = -1;
    longint      outage_to         = -1;
    bit          seconds_enable    = 1;

    // Counts
    int          sent_time         = 0;
    int          sent_seconds      = 0;
    int          sent_other        = 0;
    int          sent_babble       = 0;
    int          delayed           = 0;
    int          delay_run         = 0;
    int          errored           = 0;
    int          duplicated        = 0;
    int          bad_checks        = 0;
    int          bumped            = 0;
    int          lost              = 0;

    function real interval_ns();
      return NS_PER_SEC / real'(longint'(1) << rate_log2);
    endfunction
  endclass

  link_cfg links[PORTS];

  // Transmit side of one port: answer shares in percent, the rest is silence
  class tx_cfg;
    real commit_pct = 70.0;
    real refuse_pct = 20.0;
    int channel = 8'h21;
    int identity = 5;
    int expect_quality = -1;

    // Counts
    int offers = 0;
    int commits = 0;
    int refusals = 0;
    int withdrawals = 0;
    int launches = 0;
    int time_offers = 0;
    int seconds_offers = 0;
  endclass

  tx_cfg txs[PORTS];

  // Check and error counts of the whole run
  int checks = 0;
  int errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

  // Programmed 16.16 ns distance of a real number of ns
  function automatic logic [31:0] dist_of(real ns);
    return 32'(longint'(ns * TWO_16));
  endfunction

  // Gain register value (mant in 15:0, shift in 21:16) nearest to a real gain
  function automatic logic [31:0] gain_word(real gain);
    int  shift = 0;
    real scaled = gain;
    if (gain <= 0.0) return '0;
    while (scaled * 2.0 < 65535.5 && shift < 63) begin
      scaled *= 2.0;
      shift++;
    end
    return {10'd0, 6'(shift), 16'(longint'(scaled))};
  endfunction

  // Register map
  localparam int REG_ID = 'h000;
  localparam int REG_BUILD = 'h004;
  localparam int REG_CTRL = 'h00C;
  localparam int REG_STATUS = 'h010;
  localparam int REG_IRQ_STATUS = 'h014;
  localparam int REG_IRQ_ENABLE = 'h018;
  localparam int REG_TIME_FRAC_LO = 'h020;
  localparam int REG_TIME_FRAC_HI = 'h024;
  localparam int REG_TIME_NS = 'h028;
  localparam int REG_TIME_SEC_LO = 'h02C;
  localparam int REG_TIME_SEC_HI = 'h030;
  localparam int REG_PBO_FRAC = 'h040;
  localparam int REG_PBO_NS = 'h044;
  localparam int REG_PBO_SEC_LO = 'h048;
  localparam int REG_PBO_SEC_HI = 'h04C;
  localparam int REG_STEP_FRAC_LO = 'h050;
  localparam int REG_STEP_FRAC_HI = 'h054;
  localparam int REG_STEP_NS = 'h058;
  localparam int REG_STEP_SEC_LO = 'h05C;
  localparam int REG_STEP_SEC_HI = 'h060;
  localparam int REG_FREE_FREQ_LO = 'h064;
  localparam int REG_FREE_FREQ_HI = 'h068;
  localparam int REG_KP_ACQ = 'h070;
  localparam int REG_KI_ACQ = 'h074;
  localparam int REG_KP_TRK = 'h078;
  localparam int REG_KI_TRK = 'h07C;
  localparam int REG_CLAMP = 'h080;
  localparam int REG_LOCK_COUNT = 'h088;
  localparam int REG_UNLOCK_COUNT = 'h090;
  localparam int REG_GATE_CTRL = 'h098;
  localparam int REG_HOLD_CTRL = 'h0A8;
  localparam int REG_SEL_CTRL = 'h0B0;
  localparam int REG_SEL_TIMERS = 'h0B4;
  localparam int REG_UPD_FRAC = 'h0B8;
  localparam int REG_UPD_INT = 'h0BC;
  localparam int REG_PPS_WIDTH = 'h0C0;
  localparam int REG_TICK_PERIOD = 'h0C4;
  localparam int REG_REGEN_RATE = 'h0C8;
  localparam int REG_REGEN_CTRL = 'h0CC;
  localparam int REG_CNT_REAL_STEP = 'h108;
  localparam int REG_CNT_SECONDS_STEP = 'h110;
  localparam int REG_CNT_TX_SENT = 'h128;
  localparam int REG_PORT_BASE = 'h400;
  localparam int REG_PORT_STRIDE = 'h80;
  localparam int REG_PORT_CTRL = 'h00;
  localparam int REG_RX_LATENCY = 'h04;
  localparam int REG_PATH_DELAY = 'h08;
  localparam int REG_PORT_STATUS = 'h0C;
  localparam int REG_CNT_FRAMING = 'h10;
  localparam int REG_CNT_ERROR_FLAG = 'h14;
  localparam int REG_CNT_BAD_CHECK = 'h18;
  localparam int REG_CNT_RATE = 'h1C;
  localparam int REG_CNT_DUPLICATE = 'h20;
  localparam int REG_CNT_STALE = 'h24;
  localparam int REG_CNT_TX_COMMIT = 'h38;
  localparam int REG_CNT_TX_REFUSE = 'h3C;
  localparam int REG_CNT_FAILURES = 'h40;

  function automatic int port_reg(int port, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * port + offset;
  endfunction

  localparam string GLOBAL_NAMES[75] = '{
      "ID",
      "BUILD",
      "COMMAND",
      "CTRL",
      "STATUS",
      "IRQ_STATUS",
      "IRQ_ENABLE",
      "",
      "TIME_FRAC_LO",
      "TIME_FRAC_HI",
      "TIME_NS",
      "TIME_SEC_LO",
      "TIME_SEC_HI",
      "TIME_INFO",
      "FREQ_LO",
      "FREQ_HI",
      "PBO_FRAC",
      "PBO_NS",
      "PBO_SEC_LO",
      "PBO_SEC_HI",
      "STEP_FRAC_LO",
      "STEP_FRAC_HI",
      "STEP_NS",
      "STEP_SEC_LO",
      "STEP_SEC_HI",
      "FREE_FREQ_LO",
      "FREE_FREQ_HI",
      "",
      "KP_ACQ",
      "KI_ACQ",
      "KP_TRK",
      "KI_TRK",
      "CLAMP",
      "LOCK_THR",
      "LOCK_COUNT",
      "UNLOCK_THR",
      "UNLOCK_COUNT",
      "STEP_THR",
      "GATE_CTRL",
      "GATE_FLOOR",
      "GATE_TOL",
      "GATE_D_INIT",
      "HOLD_CTRL",
      "HOLD_MAX_DRIFT",
      "SEL_CTRL",
      "SEL_TIMERS",
      "UPD_FRAC",
      "UPD_INT",
      "PPS_WIDTH",
      "TICK_PERIOD",
      "REGEN_RATE",
      "REGEN_CTRL",
      "",
      "",
      "",
      "",
      "",
      "",
      "",
      "",
      "",
      "",
      "",
      "",
      "CNT_EPOCH_DROP",
      "CNT_OUTLIER",
      "CNT_REAL_STEP",
      "CNT_STEP",
      "CNT_SECONDS_STEP",
      "CNT_SELECT",
      "CNT_HOLDOVER",
      "CNT_LOCK_GAINED",
      "CNT_LOCK_LOST",
      "CNT_CLAMP_HIT",
      "CNT_TX_SENT"
  };

  localparam string PORT_NAMES[17] = '{
      "PORT_CTRL",
      "RX_LATENCY",
      "PATH_DELAY",
      "PORT_STATUS",
      "CNT_FRAMING",
      "CNT_ERROR_FLAG",
      "CNT_BAD_CHECK",
      "CNT_RATE",
      "CNT_DUPLICATE",
      "CNT_STALE",
      "CNT_FAR_AHEAD",
      "CNT_RESYNC",
      "CNT_FIFO_FULL",
      "CNT_ACCEPTED",
      "CNT_TX_COMMIT",
      "CNT_TX_REFUSE",
      "CNT_FAILURES"
  };

  // Register name for the trace, a port register as NAME[port]
  function automatic string reg_name(int address);
    int word = (address & 'hFFF) >> 2;
    if (address >= REG_PORT_BASE) begin
      int port = (address - REG_PORT_BASE) / REG_PORT_STRIDE;
      int offset = ((address - REG_PORT_BASE) % REG_PORT_STRIDE) >> 2;
      if (offset < 17) return $sformatf("%s[%0d]", PORT_NAMES[offset], port);
      return $sformatf("UNMAPPED_%03X", address);
    end
    if (word < 75 && GLOBAL_NAMES[word] != "") return GLOBAL_NAMES[word];
    return $sformatf("UNMAPPED_%03X", address);
  endfunction

  // Time error statistics of a measurement window
  class te_stats;
    int total = 0;
    int in_limit = 0;
    real worst = 0.0;
    real sum = 0.0;
    real limit_ps;

    function new(real limit);
      limit_ps = limit;
    endfunction

    function void add(real te_ps);
      total++;
      sum += te_ps;
      if (te_ps <= limit_ps && te_ps >= -limit_ps) in_limit++;
      if (te_ps > worst || -te_ps > worst) worst = te_ps < 0.0 ? -te_ps : te_ps;
    endfunction

    function real share();
      return total == 0 ? 0.0 : real'(in_limit) / real'(total);
    endfunction
  endclass

endpackage
