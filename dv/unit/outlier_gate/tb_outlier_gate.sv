// Outlier gate unit bench, replays the model's vector file
module tb_outlier_gate #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
);
  import dnd_pkg::*;

  localparam string VectorBase = "dv/tests/cases/outlier_gate_vectors";
  localparam int ResponseTimeout = 400;
  localparam int MedianSettle = 4;
  localparam int WatchdogCycles = 2_000_000;
  localparam int MaxReports = 10;

  // Request to response, in cycles
  localparam int SampleLatency = 11;
  localparam int RestartLatency = 1;
  localparam int AdjustLatency = NUM_PORTS + 6;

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
      $display("MISMATCH line %0d: %s expected %0d seen %0d", line_number, what, expected, seen);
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

  task automatic read_median(input int port, output longint value);
    gate_if.mean_port <= PORT_W'(port);
    repeat (MedianSettle) @(posedge clk);
    value = longint'(gate_if.mean);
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

    if (!$value$plusargs("test=%s", test)) test = "all";
    check_latency = test == "latency";
    gate_if.req_valid = 1'b0;
    gate_if.req_op = GATE_SAMPLE;
    gate_if.req_port = '0;
    gate_if.req_value = '0;
    gate_if.mean_port = '0;
    csr_if.gate_cfg = '0;
    apply_reset();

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
        "X": apply_reset();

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
          repeat (2) @(posedge clk);
        end

        "Q": begin
          fields = $sscanf(line, "%s %d %d %d %d %d %d", kind, op, port, value, args[0], args[1],
                           args[2]);
          if (fields != 7) $fatal(1, "line %0d: unparsed", line_number);
          if (port >= NUM_PORTS) $fatal(1, "line %0d: no port %0d in the build", line_number, port);
          request(op, port, value, accept, live, real_step);
          if (op == GATE_SAMPLE) begin
            if (accept !== 1'(args[0])) mismatch("accept", args[0], longint'(accept));
            if (live !== 1'(args[1])) mismatch("live", args[1], longint'(live));
            if (real_step !== 1'(args[2])) mismatch("real_step", args[2], longint'(real_step));
            checks++;
          end
        end

        "M": begin
          if ($sscanf(line, "%s %d %d", kind, port, value) != 3) begin
            $fatal(1, "line %0d: unparsed", line_number);
          end
          if (port >= NUM_PORTS) $fatal(1, "line %0d: no port %0d in the build", line_number, port);
          read_median(port, median);
          if (median !== value) mismatch($sformatf("median of port %0d", port), value, median);
          checks++;
        end

        default: $fatal(1, "line %0d: unknown kind %s", line_number, kind);
      endcase
    end
    $fclose(fd);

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
