// Loop filter unit bench, replays the model's vectors and checks each answer against its own
// reference as well
module tb_loop_filter;
  import dnd_pkg::*;

  localparam string VectorFile = "dv/tests/cases/loop_filter_vectors.txt";
  localparam int ResponseTimeout = 400;
  localparam int WatchdogCycles = 2_000_000;
  localparam int MaxReports = 10;

  // Request to response, in cycles
  localparam int UpdateLatency = 13;
  localparam int LoadLatency = 5;
  localparam int SwitchLatency = 13;

  localparam longint PropLimit = 64'sd1 << 40;
  localparam longint IntegMax = 64'sh7FFF_FFFF_FFFF_FFFF;
  localparam longint IntegMin = -64'sh7FFF_FFFF_FFFF_FFFF - 1;
  localparam longint FreqNom = longint'(FREQ_NOM);
  localparam longint ClampMax = longint'(CLAMP_MAX);
  localparam longint Ns = 64'sd1 << 16;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  dnd_loop_if loop_if ();
  dnd_csr_if csr_if ();

  dnd_loop_filter dut (
      .clk (clk),
      .rst (rst),
      .loop(loop_if.filter),
      .csr (csr_if.filter)
  );

  string test;
  int cycles = 0;
  int checks = 0;
  int errors = 0;
  int line_number = 0;
  string place = "";
  bit directed = 1'b0;
  int directed_requests = 0;

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycles);
    end
  end

  function automatic void compare(string what, longint expected, longint seen);
    checks++;
    if (expected != seen) begin
      errors++;
      if (errors <= MaxReports) begin
        $display("MISMATCH %s: %s expected %0d seen %0d", place, what, expected, seen);
      end
    end
  endfunction

  // Reference model
  gain_t ref_kp[2];
  gain_t ref_ki[2];
  longint ref_clamp;
  longint ref_integ;
  longint ref_u_last;
  longint ref_freq;
  bit ref_hi;
  bit ref_lo;

  function automatic void ref_reset();
    ref_integ  = 0;
    ref_u_last = 0;
  endfunction

  function automatic longint prop_term(longint u, gain_t kp);
    logic [63:0] magnitude;
    logic [63:0] term;
    magnitude = u < 0 ? -u : u;
    term = (magnitude * 64'(kp.mant)) >> kp.shift;
    if (term > PropLimit) term = PropLimit;
    return u < 0 ? -longint'(term) : longint'(term);
  endfunction

  function automatic longint integ_term(longint u, gain_t ki);
    logic [ 63:0] magnitude;
    logic [127:0] term;
    magnitude = u < 0 ? -u : u;
    term = ((128'(magnitude) * 128'(ki.mant)) << 32) >> ki.shift;
    if (u < 0) return (term > 128'(IntegMax)) ? IntegMin : -longint'(term);
    return (term > 128'(IntegMax)) ? IntegMax : longint'(term);
  endfunction

  function automatic longint add_saturated(longint a, longint b);
    logic signed [64:0] sum;
    sum = 65'(a) + 65'(b);
    if (sum > 65'(IntegMax)) return IntegMax;
    if (sum < 65'(IntegMin)) return IntegMin;
    return longint'(sum);
  endfunction

  function automatic void ref_limit(longint unclamped);
    ref_hi   = unclamped > FreqNom + ref_clamp;
    ref_lo   = unclamped < FreqNom - ref_clamp;
    ref_freq = ref_hi ? FreqNom + ref_clamp : ref_lo ? FreqNom - ref_clamp : unclamped;
  endfunction

  function automatic void ref_request(int op, int track, longint u, longint load);
    longint p;
    longint delta;
    longint integ_next;
    longint limit;
    case (op)
      LOOP_UPDATE: begin
        p = prop_term(u, ref_kp[track]);
        delta = integ_term(u, ref_ki[track]);
        integ_next = add_saturated(ref_integ, delta);
        ref_limit(FreqNom + (integ_next >>> 32) + p);
        if (!((ref_hi && delta > 0) || (ref_lo && delta < 0))) ref_integ = integ_next;
        ref_u_last = u;
      end
      LOOP_LOAD: begin
        limit = ref_clamp << 32;
        ref_integ = load > limit ? limit : load < -limit ? -limit : load;
        ref_u_last = 0;
        ref_freq = FreqNom + (ref_integ >>> 32);
        ref_hi = load > limit;
        ref_lo = load < -limit;
      end
      default: ref_limit(FreqNom + (ref_integ >>> 32) + prop_term(ref_u_last, ref_kp[track]));
    endcase
  endfunction

  function automatic int expected_latency(int op);
    case (op)
      LOOP_UPDATE: return UpdateLatency;
      LOOP_LOAD:   return LoadLatency;
      default:     return SwitchLatency;
    endcase
  endfunction

  function automatic gain_t to_gain(longint mant, longint shift);
    gain_t gain;
    gain.mant  = 16'(mant);
    gain.shift = 6'(shift);
    return gain;
  endfunction

  task automatic apply_reset();
    loop_if.req_valid <= 1'b0;
    rst <= 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    ref_reset();
  endtask

  task automatic configure(gain_t kp_acq, gain_t ki_acq, gain_t kp_trk, gain_t ki_trk,
                           longint clamp);
    ref_kp = '{kp_acq, kp_trk};
    ref_ki = '{ki_acq, ki_trk};
    ref_clamp = clamp > ClampMax ? ClampMax : clamp;
    @(posedge clk);
    csr_if.loop_cfg.kp_acq <= kp_acq;
    csr_if.loop_cfg.ki_acq <= ki_acq;
    csr_if.loop_cfg.kp_trk <= kp_trk;
    csr_if.loop_cfg.ki_trk <= ki_trk;
    csr_if.loop_cfg.clamp  <= CLAMP_W'(clamp);
    repeat (2) @(posedge clk);
  endtask

  // Latencies seen by the latency run, by operation
  bit latency_seen[int][int];

  // One request, checked against the reference model
  task automatic request(int op, int track, longint u, longint load);
    int   waited;
    logic known;
    if (directed) place = $sformatf("%s request %0d", test, ++directed_requests);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    loop_if.req_valid <= 1'b1;
    loop_if.req_op    <= loop_op_e'(op);
    loop_if.req_track <= 1'(track);
    loop_if.req_u     <= U_W'(u);
    loop_if.req_load  <= INTEG_W'(load);
    @(posedge clk);
    loop_if.req_valid <= 1'b0;
    waited = 0;
    while (!loop_if.resp_valid) begin
      if (waited == ResponseTimeout) begin
        $fatal(1, "%s: no loop response within %0d cycles", place, ResponseTimeout);
      end
      waited++;
      @(posedge clk);
    end
    known = ^{loop_if.resp_freq, loop_if.resp_integ, loop_if.resp_clamp_hi, loop_if.resp_clamp_lo};
    if (known === 1'bx) compare("response known", 1, 0);
    if (test == "latency") begin
      compare("latency", expected_latency(op), waited);
      latency_seen[op][waited] = 1'b1;
    end

    ref_request(op, track, u, load);
    compare("reference freq", ref_freq, longint'(loop_if.resp_freq));
    compare("reference integ", ref_integ, longint'(loop_if.resp_integ));
    compare("reference clamp_hi", longint'(ref_hi), longint'(loop_if.resp_clamp_hi));
    compare("reference clamp_lo", longint'(ref_lo), longint'(loop_if.resp_clamp_lo));
  endtask

  // Switches by new set, sign of the last input and F on the clamp
  int hold_seen [2][2][2];
  int zero_seen;

  // A switch keeps I and forms F from P of the last input with the new Kp. We work F out
  // here from the previous response as well. req_u carries a value the switch must ignore.
  task automatic hold_switch(int track);
    longint integ_before;
    longint unclamped;
    longint expected_freq;
    integ_before = longint'(loop_if.resp_integ);
    unclamped = FreqNom + (integ_before >>> 32) + prop_term(ref_u_last, ref_kp[track]);
    expected_freq = unclamped > FreqNom + ref_clamp ? FreqNom + ref_clamp :
        unclamped < FreqNom - ref_clamp ? FreqNom - ref_clamp : unclamped;
    request(LOOP_SWITCH, track, -1234 * Ns - 1, 0);
    compare("integ kept by the switch", integ_before, longint'(loop_if.resp_integ));
    compare("switch freq from the last input", expected_freq, longint'(loop_if.resp_freq));
    if (ref_u_last != 0) begin
      hold_seen[track][ref_u_last<0][ref_hi||ref_lo]++;
    end else if ((integ_before >>> 32) != 0) begin
      zero_seen++;
    end
  endtask

  task automatic switch_hold();
    longint fraction;
    longint level[3];
    longint sign;
    gain_t kp_acq;
    gain_t ki_acq;
    gain_t kp_trk;
    gain_t ki_trk;

    directed = 1'b1;
    fraction = 64'h89AB_CDEF;
    kp_acq = to_gain(16'hC000, 16);
    ki_acq = to_gain(16'h8000, 30);
    kp_trk = to_gain(16'h3000, 20);
    ki_trk = to_gain(16'h8000, 34);
    hold_seen = '{default: 0};
    zero_seen = 0;
    apply_reset();
    configure(kp_acq, ki_acq, kp_trk, ki_trk, ClampMax);
    hold_switch(1);
    hold_switch(0);

    // P of 308 ns is about 1.5·10^7 with the ACQUIRE Kp and 2.4·10^5 with the TRACK Kp, so
    // the three levels of I keep F off the clamp, on it with either set, and on it with the
    // ACQUIRE set only. The update of -7 ns gives the last input the other sign.
    level = '{1000, ClampMax - 1000, ClampMax - 1_000_000};
    for (int negative = 0; negative < 2; negative++) begin
      sign = negative ? -1 : 1;
      foreach (level[i]) begin
        for (int start = 0; start < 2; start++) begin
          request(LOOP_LOAD, 0, 0, sign * ((level[i] << 32) | fraction));
          hold_switch(1 - start);
          repeat (4) request(LOOP_UPDATE, start, sign * 300 * Ns, 0);
          request(LOOP_UPDATE, start, sign * 308 * Ns, 0);
          hold_switch(1 - start);
          hold_switch(1 - start);
          hold_switch(start);
          request(LOOP_UPDATE, 1 - start, -sign * 7 * Ns, 0);
          hold_switch(start);
          hold_switch(1 - start);
        end
      end
    end

    // Kp of both sets rewritten just before a switch
    request(LOOP_UPDATE, 0, 90 * Ns, 0);
    kp_trk = to_gain(16'h5000, 19);
    configure(kp_acq, ki_acq, kp_trk, ki_trk, ClampMax);
    hold_switch(1);
    kp_acq = to_gain(16'h9000, 17);
    configure(kp_acq, ki_acq, kp_trk, ki_trk, ClampMax);
    hold_switch(0);

    // P saturated at 2^40 with one set and 0 with the other, the last input at both ends of
    // its range, and I saturated by the update before
    configure(to_gain(16'hFFFF, 0), ki_acq, to_gain(0, 0), ki_trk, ClampMax);
    request(LOOP_LOAD, 0, 0, (64'sd5 << 32) | fraction);
    request(LOOP_UPDATE, 0, -(64'sd1 << 47), 0);
    hold_switch(1);
    hold_switch(0);
    request(LOOP_UPDATE, 0, (64'sd1 << 47) - 1, 0);
    hold_switch(1);
    hold_switch(0);
    request(LOOP_UPDATE, 1, -(64'sd1 << 30), 0);
    hold_switch(0);
    hold_switch(1);

    foreach (hold_seen[track, negative, clamped]) begin
      if (hold_seen[track][negative][clamped] == 0) begin
        $display("switch_hold: no switch to set %0d with last input %s and F %s the clamp", track,
                 negative ? "< 0" : "> 0", clamped ? "on" : "off");
        compare("switch_hold case seen", 1, 0);
      end
    end
    if (zero_seen == 0) compare("switch_hold switch after a load with I off zero", 1, 0);
  endtask

  initial begin
    int fd;
    string line;
    string kind;
    string name;
    bit active;
    int fields;
    int op;
    int track;
    longint u;
    longint load;
    longint args[9];
    loop_op_e operation;

    if (!$value$plusargs("test=%s", test)) test = "all";
    loop_if.req_valid = 1'b0;
    loop_if.req_op = LOOP_UPDATE;
    loop_if.req_track = 1'b0;
    loop_if.req_u = '0;
    loop_if.req_load = '0;
    csr_if.loop_cfg = '0;
    ref_kp = '{'0, '0};
    ref_ki = '{'0, '0};
    ref_clamp = 0;
    apply_reset();

    fd = $fopen(VectorFile, "r");
    if (fd == 0) $fatal(1, "cannot open %s", VectorFile);
    active = 1'b0;

    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      place = $sformatf("line %0d", line_number);
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s", kind) != 1) $fatal(1, "line %0d: unparsed", line_number);

      // Sections
      if (kind == "T") begin
        if ($sscanf(line, "%s %s", kind, name) != 2) $fatal(1, "line %0d: unparsed", line_number);
        active = (test == "all") || (test == "latency") || (test == name);
        continue;
      end
      if (!active) continue;

      case (kind)
        "X": apply_reset();

        "C": begin
          fields = $sscanf(
              line,
              "%s %d %d %d %d %d %d %d %d %d",
              kind,
              args[0],
              args[1],
              args[2],
              args[3],
              args[4],
              args[5],
              args[6],
              args[7],
              args[8]
          );
          if (fields != 10) $fatal(1, "line %0d: unparsed", line_number);
          configure(to_gain(args[0], args[1]), to_gain(args[2], args[3]), to_gain(args[4], args[5]),
                    to_gain(args[6], args[7]), args[8]);
        end

        "Q": begin
          fields = $sscanf(
              line,
              "%s %d %d %d %d %d %d %d %d",
              kind,
              op,
              track,
              u,
              load,
              args[0],
              args[1],
              args[2],
              args[3]
          );
          if (fields != 9) $fatal(1, "line %0d: unparsed", line_number);
          request(op, track, u, load);
          compare("freq", args[0], longint'(loop_if.resp_freq));
          compare("integ", args[1], longint'(loop_if.resp_integ));
          compare("clamp_hi", args[2], longint'(loop_if.resp_clamp_hi));
          compare("clamp_lo", args[3], longint'(loop_if.resp_clamp_lo));
        end

        default: $fatal(1, "line %0d: unknown kind %s", line_number, kind);
      endcase
    end
    $fclose(fd);

    if (test inside {"switch_hold", "all", "latency"}) switch_hold();

    if (test == "latency") begin
      foreach (latency_seen[op, waited]) begin
        operation = loop_op_e'(op);
        $display("latency: %s answered in %0d cycles", operation.name(), waited);
      end
    end

    $display("loop filter: test %s, %0d checks, %0d mismatches", test, checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("loop filter bench failed");
    end
    $finish;
  end

endmodule
