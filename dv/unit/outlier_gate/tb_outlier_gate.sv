// Outlier gate unit bench: the model's vector file and directed warm-up runs, checked
// against a tracker model of its own
module tb_outlier_gate #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
);
  import dnd_pkg::*;

  localparam string VectorBase = "dv/tests/cases/outlier_gate_vectors";
  localparam int ResponseTimeout = 400;
  localparam int MeanSettle = 4;
  localparam int WatchdogCycles = 2_000_000;
  localparam int MaxReports = 10;

  // Request to response, in cycles
  localparam int SampleLatency = 11;
  localparam int RestartLatency = 1;
  localparam int AdjustLatency = NUM_PORTS + 6;

  // Offset format and the register defaults of the gate
  localparam longint Ns = 64'd65536;
  localparam longint OfsSpan = 64'd16_000_000_000 * Ns;
  localparam longint OfsHalf = OfsSpan / 2;
  localparam longint DistMax = 64'hFFFF_FFFF;
  localparam int WarmMax = 255;
  localparam int CountMax = 31;
  localparam int DefaultK = 16;
  localparam int DefaultWarmup = 16;
  localparam int DefaultRunLen = 4;
  localparam longint DefaultFloor = 20 * Ns;
  localparam longint DefaultTol = 50 * Ns;
  localparam longint DefaultDevInit = 4 * Ns;

  // Delayed-message runs: a message 3 us late among on-time ones within 1 ns, and the
  // largest distance of the mean from the on-time value
  localparam longint Delay = 3000 * Ns;
  localparam longint Jitter = Ns;
  localparam longint MeanTolerance = 2 * Ns;
  localparam int DelayedRunSamples = 40;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  dnd_gate_if gate_if ();
  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr_if ();

  dnd_outlier_gate #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk (clk),
      .rst (rst),
      .gate(gate_if.gate),
      .csr (csr_if.gate)
  );

  int cycles = 0;
  int checks = 0;
  int errors = 0;
  int requests = 0;
  int line_number = 0;
  string place = "";
  bit check_latency = 1'b0;

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycles);
    end
  end

  function automatic void mismatch(string what, longint expected, longint seen);
    errors++;
    if (errors <= MaxReports) begin
      $display("MISMATCH %s: %s expected %0d seen %0d", place, what, expected, seen);
    end
  endfunction

  task automatic apply_reset();
    gate_if.req_valid <= 1'b0;
    rst <= 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
  endtask

  function automatic int latency(int op);
    case (op)
      GATE_SAMPLE:  return SampleLatency;
      GATE_RESTART: return RestartLatency;
      default:      return AdjustLatency;
    endcase
  endfunction

  task automatic request(input int op, input int port, input longint value, output logic accept,
                         output logic live, output logic real_step);
    int waited;
    repeat ($urandom_range(0, 3)) @(posedge clk);
    gate_if.req_valid <= 1'b1;
    gate_if.req_op    <= gate_op_e'(op);
    gate_if.req_port  <= PORT_W'(port);
    gate_if.req_value <= OFS_W'(value);
    @(posedge clk);
    gate_if.req_valid <= 1'b0;
    waited = 0;
    while (!gate_if.resp_valid) begin
      if (waited == ResponseTimeout) begin
        $fatal(1, "line %0d: no gate response within %0d cycles", line_number, ResponseTimeout);
      end
      waited++;
      @(posedge clk);
    end
    if (check_latency && waited != latency(op)) begin
      mismatch($sformatf("latency of op %0d", op), latency(op), waited);
    end
    accept    = gate_if.resp_accept;
    live      = gate_if.resp_live;
    real_step = gate_if.resp_real_step;
    requests++;
  endtask

  task automatic read_mean(input int port, output longint value);
    gate_if.mean_port <= PORT_W'(port);
    repeat (MeanSettle) @(posedge clk);
    value = longint'(gate_if.mean);
  endtask

  // Tracker model
  int cfg_k;
  int cfg_warmup;
  int cfg_run_len;
  longint cfg_floor;
  longint cfg_tol;
  longint cfg_dev_init;

  longint ref_median[NUM_PORTS];
  longint ref_anchor[NUM_PORTS];
  longint ref_dev[NUM_PORTS];
  longint ref_mean[NUM_PORTS];
  int ref_count[NUM_PORTS];
  int ref_warm[NUM_PORTS];
  int ref_run[NUM_PORTS];
  bit ref_miss[NUM_PORTS];
  bit ref_known[NUM_PORTS];

  function automatic longint wrap(longint x);
    longint res = x % OfsSpan;
    if (res >= OfsHalf) res -= OfsSpan;
    else if (res < -OfsHalf) res += OfsSpan;
    return res;
  endfunction

  function automatic longint abs_value(longint x);
    return (x < 0) ? -x : x;
  endfunction

  function automatic longint min_value(longint x, longint y);
    return (x < y) ? x : y;
  endfunction

  function automatic longint max_value(longint x, longint y);
    return (x > y) ? x : y;
  endfunction

  function automatic void model_config(int k, int warmup, int run_len, longint floor, longint tol,
                                       longint dev_init);
    cfg_k = k;
    cfg_warmup = warmup;
    cfg_run_len = run_len;
    cfg_floor = floor;
    cfg_tol = tol;
    cfg_dev_init = dev_init;
  endfunction

  function automatic void model_reset();
    for (int port = 0; port < NUM_PORTS; port++) begin
      ref_warm[port]  = 0;
      ref_run[port]   = 0;
      ref_miss[port]  = 1'b0;
      ref_known[port] = 1'b0;
    end
  endfunction

  function automatic void model_restart(int port);
    ref_warm[port] = 0;
    ref_run[port]  = 0;
    ref_miss[port] = 1'b0;
  endfunction

  function automatic void model_adjust(longint delta);
    for (int port = 0; port < NUM_PORTS; port++) begin
      ref_median[port] = wrap(ref_median[port] - delta);
      ref_anchor[port] = wrap(ref_anchor[port] - delta);
      ref_mean[port]   = wrap(ref_mean[port] - delta);
    end
  endfunction

  function automatic void model_sample(int port, longint e, output bit accept, output bit live,
                                       output bit real_step);
    longint r = wrap(e - ref_median[port]);
    longint a = min_value(abs_value(r), DistMax);
    longint dev = ref_dev[port];
    longint thr = max_value(min_value((cfg_k * dev) >> 2, DistMax), cfg_floor);
    longint step;
    bit start = ref_warm[port] == 0;
    int shift;

    accept = 1'b1;
    live = 1'b1;
    real_step = 1'b0;
    if (start) begin
      ref_median[port] = e;
      dev = cfg_dev_init;
      ref_run[port] = 0;
      ref_miss[port] = 1'b0;
      ref_known[port] = 1'b1;
    end else begin
      accept = a <= thr;
      live   = accept;
      if (accept && ref_warm[port] < cfg_warmup) begin
        ref_median[port] = wrap(ref_median[port] + (r >>> 2));
        dev = dev + ((a - dev) >>> 2);
      end else begin
        step = min_value(a, max_value(dev >> 3, 1));
        if (r > 0) ref_median[port] = wrap(ref_median[port] + step);
        else if (r < 0) ref_median[port] = wrap(ref_median[port] - step);
        if (a > dev) dev = dev + max_value(dev >> 4, 1);
        else if (a < dev) dev = dev - (dev >> 4);
      end

      // Runs of rejected samples
      if (accept) begin
        ref_run[port]  = 0;
        ref_miss[port] = 1'b0;
      end else if (ref_run[port] == 0) begin
        ref_anchor[port] = e;
        ref_run[port] = 1;
        ref_miss[port] = 1'b0;
      end else if (abs_value(wrap(e - ref_anchor[port])) <= cfg_tol) begin
        live = 1'b1;
        ref_miss[port] = 1'b0;
        if (ref_run[port] + 1 >= cfg_run_len) begin
          real_step = 1'b1;
          ref_median[port] = e;
          dev = cfg_dev_init;
          ref_run[port] = 0;
        end else begin
          ref_run[port]++;
        end
      end else if (ref_run[port] < 2 || ref_miss[port]) begin
        ref_anchor[port] = e;
        ref_run[port] = 1;
        ref_miss[port] = 1'b0;
      end else begin
        ref_miss[port] = 1'b1;
      end
    end
    ref_dev[port]  = min_value(max_value(dev, 1), DistMax);
    ref_warm[port] = real_step ? 1 : (ref_warm[port] + 1 > WarmMax) ? WarmMax : ref_warm[port] + 1;

    // Offset mean
    if (start || real_step) begin
      ref_mean[port]  = e;
      ref_count[port] = 0;
    end else if (accept) begin
      shift = 0;
      while (shift < 5 && (ref_count[port] + 1) >> (shift + 1) != 0) shift++;
      ref_mean[port]  = wrap(ref_mean[port] + (wrap(e - ref_mean[port]) >>> shift));
      ref_count[port] = (ref_count[port] == CountMax) ? CountMax : ref_count[port] + 1;
    end
  endfunction

  // Directed sample, checked against the bench's model
  task automatic checked_sample(input int port, input longint e, output longint mean,
                                output logic accept, output logic live, output logic real_step);
    bit   ref_accept;
    bit   ref_live;
    bit   ref_real_step;

    request(GATE_SAMPLE, port, e, accept, live, real_step);
    model_sample(port, e, ref_accept, ref_live, ref_real_step);
    if (accept !== ref_accept) mismatch("accept", longint'(ref_accept), longint'(accept));
    if (live !== ref_live) mismatch("live", longint'(ref_live), longint'(live));
    if (real_step !== ref_real_step) begin
      mismatch("real_step", longint'(ref_real_step), longint'(real_step));
    end
    if (dut.median_rec[port] !== ref_median[port]) begin
      mismatch($sformatf("median of port %0d", port), ref_median[port], dut.median_rec[port]);
    end
    if (dut.dev_rec[port] !== ref_dev[port]) begin
      mismatch($sformatf("deviation of port %0d", port), ref_dev[port], dut.dev_rec[port]);
    end
    read_mean(port, mean);
    if (mean !== ref_mean[port]) begin
      mismatch($sformatf("mean of port %0d", port), ref_mean[port], mean);
    end
    checks++;
  endtask

  // Late messages at samples late_at, late_at + 1 and so on of a restarted record, each
  // off by its entry of delays, all either way. Every late message but a starting one
  // must be rejected. The mean must stay within MeanTolerance of the on-time value from
  // sample number from_sample on. step_at gives the first sample that completed a real
  // step, 0 for none.
  task automatic delayed_run(input int port, input int late_at, input longint delays[$],
                             input int from_sample, output int step_at);
    longint centre = wrap(longint'({$urandom(), $urandom()}));
    longint sign = ($urandom_range(0, 1) == 0) ? 1 : -1;
    longint mean;
    longint distance;
    longint worst = 0;
    bit     late;
    logic   accept;
    logic   live;
    logic   real_step;

    // An earlier life of the record, 5 us away
    for (int n = 1; n <= 20; n++) begin
      place = $sformatf("port %0d, earlier sample %0d", port, n);
      checked_sample(port, wrap(centre + 5000 * Ns), mean, accept, live, real_step);
    end
    request(GATE_RESTART, port, 0, accept, live, real_step);
    model_restart(port);

    step_at = 0;
    for (int n = 1; n <= DelayedRunSamples; n++) begin
      longint e = wrap(centre + longint'($urandom_range(0, 2 * Jitter)) - Jitter);
      late = n >= late_at && n < late_at + delays.size();
      if (late) e = wrap(e - sign * delays[n-late_at]);
      place = $sformatf("port %0d, %0d late from %0d, sample %0d", port, delays.size(), late_at, n);
      checked_sample(port, e, mean, accept, live, real_step);
      if (late && n > 1 && accept !== 1'b0) mismatch("accept of a late message", 0, accept);
      if (real_step === 1'b1 && step_at == 0) step_at = n;
      distance = abs_value(wrap(mean - centre));
      if (n >= from_sample) begin
        worst = max_value(worst, distance);
        if (distance > MeanTolerance) begin
          mismatch("distance of the mean from the on-time value", MeanTolerance, distance);
        end
      end
    end
    $display("%0d late from sample %0d on port %0d: mean at most %0d raw off from sample %0d on",
             delays.size(), late_at, port, worst, from_sample);
  endtask

  // Register defaults, with the given K and floor
  task automatic program_gate(input int k, input longint floor);
    csr_if.gate_cfg.k       <= 8'(k);
    csr_if.gate_cfg.warmup  <= 8'(DefaultWarmup);
    csr_if.gate_cfg.run_len <= 4'(DefaultRunLen);
    csr_if.gate_cfg.floor   <= DIST_W'(floor);
    csr_if.gate_cfg.run_tol <= DIST_W'(DefaultTol);
    csr_if.gate_cfg.d_init  <= DIST_W'(DefaultDevInit);
    model_config(k, DefaultWarmup, DefaultRunLen, floor, DefaultTol, DefaultDevInit);
    repeat (2) @(posedge clk);
  endtask

  task automatic delayed_runs(string test);
    int     burst_starts[] = '{2, 3, 4, 9, 10, 11, 12, 13};
    longint delays[$];
    int     step_at;

    apply_reset();
    model_reset();
    program_gate(DefaultK, DefaultFloor);

    // Late messages in warm-up, alone, two or three alike in a row, and bursts of four
    // whose delays never agree within the tolerance, the last one only 345 ns late. The
    // bursts start early in warm-up and within the source's own warm-up (9th message on).
    if (test inside {"warmup_delayed", "all", "latency"}) begin
      for (int late_at = 2; late_at < DefaultWarmup; late_at++) begin
        delayed_run(late_at % NUM_PORTS, late_at, '{Delay}, 1, step_at);
        if (step_at != 0) mismatch("sample of a real step", 0, step_at);
      end
      for (int late_count = 2; late_count < DefaultRunLen; late_count++) begin
        delays.delete();
        repeat (late_count) delays.push_back(Delay);
        for (int late_at = 2; late_at < DefaultWarmup; late_at += 7) begin
          delayed_run(late_at % NUM_PORTS, late_at, delays, 1, step_at);
          if (step_at != 0) mismatch("sample of a real step", 0, step_at);
        end
      end
      foreach (burst_starts[index]) begin
        delayed_run(burst_starts[index] % NUM_PORTS, burst_starts[index],
                    '{3853 * Ns, 3197 * Ns, 3600 * Ns, 345 * Ns}, 1, step_at);
        if (step_at != 0) mismatch("sample of a real step", 0, step_at);
      end
    end

    // A late first sample only holds the place. The on-time samples after it are rejected
    // and re-centre the record as a real step at the run length, whose sample is the mean
    // from then on.
    if (test inside {"first_delayed", "all", "latency"}) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        delayed_run(port, 1, '{Delay}, DefaultRunLen + 1, step_at);
        if (step_at != DefaultRunLen + 1) begin
          mismatch("sample of the real step", DefaultRunLen + 1, step_at);
        end
      end
    end
  endtask

  // Warm-up samples one below, at and one beyond thr, on either side of m, formed from the
  // bench's record. The sample is accepted exactly when it is within thr. The second pass
  // gives an odd K and floor.
  task automatic threshold_edges();
    longint mean;
    longint thr;
    longint offset;
    logic   accept;
    logic   live;
    logic   real_step;

    apply_reset();
    model_reset();
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 0) program_gate(DefaultK, DefaultFloor);
      else program_gate(13, DefaultFloor + 1);
      for (int port = 0; port < NUM_PORTS; port++) begin
        request(GATE_RESTART, port, 0, accept, live, real_step);
        model_restart(port);
        place = $sformatf("pass %0d, port %0d, start", pass, port);
        checked_sample(port, wrap(longint'({$urandom(), $urandom()})), mean, accept, live,
                       real_step);
        for (int n = 2; n < DefaultWarmup; n++) begin
          thr = max_value(min_value((cfg_k * ref_dev[port]) >> 2, DistMax), cfg_floor);
          offset = thr + longint'((n + port) % 3) - 1;
          place = $sformatf("pass %0d, port %0d, sample %0d", pass, port, n);
          checked_sample(port, wrap(ref_median[port] + (((n + pass) % 2 == 0) ? -offset : offset)),
                         mean, accept, live, real_step);
          if (accept !== (offset <= thr)) mismatch("accept at the threshold", offset <= thr, accept);
        end
      end
    end
  endtask

  // A real step of 1 us completed in warm-up, alone and with a message 3 us late inside
  // its run, which misses the anchor and leaves the run standing. The step's sample
  // becomes the mean, and the on-time samples at the new offset are accepted after it.
  task automatic warmup_steps();
    longint centre;
    longint e;
    longint mean;
    logic   accept;
    logic   live;
    logic   real_step;
    int     step_sample;

    apply_reset();
    model_reset();
    program_gate(DefaultK, DefaultFloor);
    for (int pass = 0; pass < 2; pass++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        centre = wrap(longint'({$urandom(), $urandom()}));
        request(GATE_RESTART, port, 0, accept, live, real_step);
        model_restart(port);
        for (int n = 1; n <= 3; n++) begin
          place = $sformatf("pass %0d, port %0d, on-time sample %0d", pass, port, n);
          checked_sample(port, wrap(centre + longint'($urandom_range(0, 2 * Jitter)) - Jitter),
                         mean, accept, live, real_step);
          if (accept !== 1'b1) mismatch("accept of an on-time sample", 1, accept);
        end

        centre = wrap(centre + 1000 * Ns);
        step_sample = DefaultRunLen + pass;
        for (int n = 1; n <= step_sample; n++) begin
          e = wrap(centre + longint'($urandom_range(0, 2 * Jitter)) - Jitter);
          if (pass == 1 && n == 3) e = wrap(e + 3000 * Ns);
          place = $sformatf("pass %0d, port %0d, step sample %0d", pass, port, n);
          checked_sample(port, e, mean, accept, live, real_step);
          if (accept !== 1'b0) mismatch("accept of a step sample", 0, accept);
          if (live !== (n > 1 && !(pass == 1 && n == 3))) begin
            mismatch("live of a step sample", n > 1 && !(pass == 1 && n == 3), live);
          end
          if (real_step !== (n == step_sample)) begin
            mismatch("real_step", n == step_sample, real_step);
          end
        end
        if (mean !== e) mismatch("mean after the real step", e, mean);

        for (int n = 1; n < DefaultWarmup; n++) begin
          place = $sformatf("pass %0d, port %0d, sample %0d after the step", pass, port, n);
          checked_sample(port, wrap(centre + longint'($urandom_range(0, 2 * Jitter)) - Jitter),
                         mean, accept, live, real_step);
          if (accept !== 1'b1) mismatch("accept after the step", 1, accept);
        end
      end
    end
  endtask

  initial begin
    int fd;
    string vector_file;
    int file_ports;
    string line;
    string kind;
    string name;
    string test;
    bit active;
    int fields;
    int op;
    int port;
    longint value;
    longint args[6];
    logic accept;
    logic live;
    logic real_step;
    longint median;
    longint mean;
    bit ref_accept;
    bit ref_live;
    bit ref_real_step;

    if (!$value$plusargs("test=%s", test)) test = "all";
    check_latency = test == "latency";
    gate_if.req_valid = 1'b0;
    gate_if.req_op = GATE_SAMPLE;
    gate_if.req_port = '0;
    gate_if.req_value = '0;
    gate_if.mean_port = '0;
    csr_if.gate_cfg = '0;
    model_config(0, 0, 0, 0, 0, 0);
    apply_reset();
    model_reset();

    // The eight-port file keeps its plain name
    vector_file = (NUM_PORTS == 8) ? {VectorBase, ".txt"} :
        $sformatf("%s_%0dports.txt", VectorBase, NUM_PORTS);
    fd = $fopen(vector_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_file);
    active = 1'b0;
    file_ports = 0;

    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      place = $sformatf("line %0d", line_number);
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s", kind) != 1) $fatal(1, "line %0d: unparsed", line_number);

      if (kind == "P") begin
        if ($sscanf(line, "%s %d", kind, file_ports) != 2) begin
          $fatal(1, "line %0d: unparsed", line_number);
        end
        if (file_ports != NUM_PORTS) begin
          $fatal(1, "%s is made for %0d ports, the build has %0d", vector_file, file_ports,
                 NUM_PORTS);
        end
        continue;
      end
      if (file_ports == 0) $fatal(1, "line %0d: no port count before the vectors", line_number);

      // Sections
      if (kind == "T") begin
        if ($sscanf(line, "%s %s", kind, name) != 2) $fatal(1, "line %0d: unparsed", line_number);
        active = (test == "all") || (test == "latency") || (test == name);
        continue;
      end
      if (!active) continue;

      case (kind)
        "X": begin
          apply_reset();
          model_reset();
        end

        "C": begin
          fields = $sscanf(
              line,
              "%s %d %d %d %d %d %d",
              kind,
              args[0],
              args[1],
              args[2],
              args[3],
              args[4],
              args[5]
          );
          if (fields != 7) $fatal(1, "line %0d: unparsed", line_number);
          @(posedge clk);
          csr_if.gate_cfg.k       <= 8'(args[0]);
          csr_if.gate_cfg.warmup  <= 8'(args[1]);
          csr_if.gate_cfg.run_len <= 4'(args[2]);
          csr_if.gate_cfg.floor   <= DIST_W'(args[3]);
          csr_if.gate_cfg.run_tol <= DIST_W'(args[4]);
          csr_if.gate_cfg.d_init  <= DIST_W'(args[5]);
          model_config(int'(args[0] & 'hFF), int'(args[1] & 'hFF), int'(args[2] & 'hF),
                       args[3] & DistMax, args[4] & DistMax, args[5] & DistMax);
          repeat (2) @(posedge clk);
        end

        "Q": begin
          fields = $sscanf(line, "%s %d %d %d %d %d %d", kind, op, port, value, args[0], args[1],
                           args[2]);
          if (fields != 7) $fatal(1, "line %0d: unparsed", line_number);
          if (port >= NUM_PORTS) $fatal(1, "line %0d: no port %0d in the build", line_number, port);
          request(op, port, value, accept, live, real_step);
          case (op)
            GATE_SAMPLE: begin
              if (accept !== 1'(args[0])) mismatch("accept", args[0], longint'(accept));
              if (live !== 1'(args[1])) mismatch("live", args[1], longint'(live));
              if (real_step !== 1'(args[2])) mismatch("real_step", args[2], longint'(real_step));

              // The bench's model must agree with the vector file
              model_sample(port, value, ref_accept, ref_live, ref_real_step);
              if (ref_accept != 1'(args[0])) mismatch("model accept", args[0], ref_accept);
              if (ref_live != 1'(args[1])) mismatch("model live", args[1], ref_live);
              if (ref_real_step != 1'(args[2])) mismatch("model real_step", args[2], ref_real_step);
              checks++;
            end
            GATE_RESTART: model_restart(port);
            default: model_adjust(value);
          endcase
        end

        "M": begin
          if ($sscanf(line, "%s %d %d", kind, port, value) != 3) begin
            $fatal(1, "line %0d: unparsed", line_number);
          end
          if (port >= NUM_PORTS) $fatal(1, "line %0d: no port %0d in the build", line_number, port);
          read_mean(port, mean);
          if (mean !== value) mismatch($sformatf("mean of port %0d", port), value, mean);
          if (!ref_known[port] || ref_mean[port] != value) begin
            mismatch($sformatf("model mean of port %0d", port), value, ref_mean[port]);
          end

          // The file has no medians, so the bench's model gives them
          median = longint'(dut.median_rec[port]);
          if (median !== ref_median[port]) begin
            mismatch($sformatf("median of port %0d", port), ref_median[port], median);
          end
          checks++;
        end

        default: $fatal(1, "line %0d: unknown kind %s", line_number, kind);
      endcase
    end
    $fclose(fd);

    if (test inside {"warmup_delayed", "first_delayed", "all", "latency"}) delayed_runs(test);
    if (test inside {"warmup_edge", "all", "latency"}) threshold_edges();
    if (test inside {"warmup_step", "all", "latency"}) warmup_steps();

    $display("outlier gate: test %s, %0d requests, %0d checks, %0d mismatches", test, requests,
             checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("outlier gate bench failed");
    end
    $finish;
  end

endmodule
