// Loop filter unit bench, replays the model's vector file
module tb_loop_filter;
  import dnd_pkg::*;

  localparam string VectorFile = "dv/tests/cases/loop_filter_vectors.txt";
  localparam int ResponseTimeout = 400;
  localparam int WatchdogCycles = 2_000_000;
  localparam int MaxReports = 10;

  // Request to response, in cycles
  localparam int UpdateLatency = 13;
  localparam int LoadLatency = 5;
  localparam int SwitchLatency = 11;
  // switch when Kp of the current set differs from the Kp of the kept P and u_last != 0
  localparam int SwitchKpLatency = 14;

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

  int cycles = 0;
  int checks = 0;
  int errors = 0;
  int line_number = 0;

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
        $display("MISMATCH line %0d: %s expected %0d seen %0d", line_number, what, expected, seen);
      end
    end
  endfunction

  task automatic apply_reset();
    loop_if.req_valid <= 1'b0;
    rst <= 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
  endtask

  // Kept P: Kp (mant, shift) it was formed with, last input and current gain set
  longint kp_cfg[2][2];
  longint kept_kp[2];
  longint u_last;
  int cur_track;

  function automatic void latency_reset();
    kept_kp = '{-1, -1};
    u_last = 0;
    cur_track = 0;
  endfunction

  // Expected latency of a request, with the gains as configured
  function automatic int expected_latency(int op, int track, longint u);
    int cycles;
    case (op)
      LOOP_UPDATE: begin
        cycles = UpdateLatency;
        kept_kp = kp_cfg[track];
        u_last = u;
        cur_track = track;
      end
      LOOP_LOAD: begin
        cycles = LoadLatency;
        kept_kp = '{-1, -1};
        u_last = 0;
      end
      default: begin
        cycles = SwitchLatency;
        if (u_last != 0 && (kp_cfg[cur_track][0] != kept_kp[0] ||
                            kp_cfg[cur_track][1] != kept_kp[1])) begin
          cycles = SwitchKpLatency;
        end
        kept_kp = kp_cfg[track];
        cur_track = track;
      end
    endcase
    return cycles;
  endfunction

  function automatic gain_t to_gain(longint mant, longint shift);
    gain_t gain;
    gain.mant  = 16'(mant);
    gain.shift = 6'(shift);
    return gain;
  endfunction

  initial begin
    int fd;
    string line;
    string kind;
    string name;
    string test;
    bit active;
    int fields;
    int waited;
    int latency;
    int op;
    int track;
    longint u;
    longint load;
    longint args[9];
    logic known;

    if (!$value$plusargs("test=%s", test)) test = "all";
    loop_if.req_valid = 1'b0;
    loop_if.req_op = LOOP_UPDATE;
    loop_if.req_track = 1'b0;
    loop_if.req_u = '0;
    loop_if.req_load = '0;
    csr_if.loop_cfg = '0;
    kp_cfg = '{'{0, 0}, '{0, 0}};
    latency_reset();
    apply_reset();

    fd = $fopen(VectorFile, "r");
    if (fd == 0) $fatal(1, "cannot open %s", VectorFile);
    active = 1'b0;

    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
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
        "X": begin
          apply_reset();
          latency_reset();
        end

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
          kp_cfg[0] = '{args[0], args[1]};
          kp_cfg[1] = '{args[4], args[5]};
          @(posedge clk);
          csr_if.loop_cfg.kp_acq <= to_gain(args[0], args[1]);
          csr_if.loop_cfg.ki_acq <= to_gain(args[2], args[3]);
          csr_if.loop_cfg.kp_trk <= to_gain(args[4], args[5]);
          csr_if.loop_cfg.ki_trk <= to_gain(args[6], args[7]);
          csr_if.loop_cfg.clamp  <= CLAMP_W'(args[8]);
          repeat (2) @(posedge clk);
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
          latency = expected_latency(op, track, u);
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
              $fatal(1, "line %0d: no loop response within %0d cycles", line_number,
                     ResponseTimeout);
            end
            waited++;
            @(posedge clk);
          end
          known = ^{loop_if.resp_freq, loop_if.resp_integ, loop_if.resp_clamp_hi,
                    loop_if.resp_clamp_lo};
          if (known === 1'bx) compare("response known", 1, 0);
          if (test == "latency") begin
            compare("latency", latency, waited);
          end
          compare("freq", args[0], longint'(loop_if.resp_freq));
          compare("integ", args[1], longint'(loop_if.resp_integ));
          compare("clamp_hi", args[2], longint'(loop_if.resp_clamp_hi));
          compare("clamp_lo", args[3], longint'(loop_if.resp_clamp_lo));
        end

        default: $fatal(1, "line %0d: unknown kind %s", line_number, kind);
      endcase
    end
    $fclose(fd);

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
