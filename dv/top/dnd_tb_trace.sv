// Per-update trace of the units inside dnd_top, and our time error against a master
module dnd_tb_trace #(
    parameter int NUM_PORTS = 8
) (
    input logic   clk,
    input logic   rst_n,
    input longint cycle
);

  import dnd_pkg::*;
  import dnd_tb_pkg::*;

  int                 file = 0;
  string              path;
  int                 lines = 0;

  // Port whose master is the reference of the time error, -1 for none
  int                 reference = -1;
  real                te_ps = 0.0;
  int                 te_count = 0;

  // Reset and release: the logic runs again three rising edges after rst_n rises
  int                 release_count = 0;
  bit                 running = 1'b0;

  // Write under way
  logic        [11:0] write_address;
  logic        [31:0] write_data;

  port_state_e        state_before      [NUM_PORTS];
  loop_mode_e         mode_before;
  logic               src_valid_before;
  logic        [ 2:0] src_port_before;
  logic        [ 2:0] hold_levels;

  function automatic string trace_path();
    string name;
    string directory;
    string build = "default";
    if ($value$plusargs("trace=%s", name)) return name;
    if (!$value$plusargs("test=%s", name)) name = "none";
    if (!tb_top.REGEN_EN) build = "noregen";
    else if (!tb_top.DRIFT_EN) build = "nodrift";
    if ($value$plusargs("build_dir=%s", directory)) begin
      return $sformatf("%s/top_%s_%s.trace", directory, name, build);
    end
    return $sformatf("top_%s_%s.trace", name, build);
  endfunction

  // A reset starts the trace again, so it always describes the run since the last reset
  function automatic void open_trace();
    if (file != 0) $fclose(file);
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot open the trace file %s", path);
    foreach (state_before[p]) state_before[p] = PORT_DISABLED;
    mode_before = MODE_FREE_RUN;
    src_valid_before = 1'b0;
    src_port_before = '0;
    hold_levels = '0;
  endfunction

  initial begin
    path = trace_path();
    open_trace();
  end

  final begin
    if (file != 0) $fclose(file);
  end

  int kinds[string];

  function automatic void emit(string text);
    string kind = text;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " ") begin
        kind = text.substr(0, i - 1);
        break;
      end
    end
    $fdisplay(file, "%0d %s", cycle, text);
    lines++;
    if (kinds.exists(kind)) kinds[kind]++;
    else kinds[kind] = 1;
  endfunction

  function automatic int count_of(string kind);
    return kinds.exists(kind) ? kinds[kind] : 0;
  endfunction

  // A field that its operation or event does not use may be undriven, so we write 0 for it
  function automatic string field_text(logic signed [63:0] value, bit used);
    if (!used && $isunknown(value)) return "0";
    return $sformatf("%0d", value);
  endfunction

  function automatic tb_time_t bus_time();
    tb_time_t now;
    now.sec = longint'(tb_top.dut.time_bus.now.sec);
    now.ns  = real'(tb_top.dut.time_bus.now.ns) + real'(tb_top.dut.time_bus.now.frac) / TWO_40;
    return now;
  endfunction

  // Address and data of a write are captured on their handshakes
  always @(posedge clk) begin
    if (tb_top.s_axi_awvalid && tb_top.s_axi_awready) write_address <= tb_top.s_axi_awaddr;
    if (tb_top.s_axi_wvalid && tb_top.s_axi_wready) write_data <= tb_top.s_axi_wdata;
    if (!rst_n) begin
      release_count <= 0;
      running <= 1'b0;
    end else if (!running) begin
      release_count <= release_count + 1;
      if (release_count == 2) running <= 1'b1;
    end
  end

  // Every signal is sampled in the middle of its cycle. A reset starts a new trace at the
  // first falling edge with rst_n low, which for a one-cycle reset comes before the rising
  // edge that stops the sampling.
  always @(negedge clk) begin
    if (!rst_n) begin
      if (lines > 0) begin
        open_trace();
        lines = 0;
        kinds.delete();
      end
    end else if (running) begin
      sample ();
    end
  end

  function automatic void sample ();
    if (tb_top.s_axi_bvalid && tb_top.s_axi_bready && tb_top.s_axi_bresp == 2'b00) begin
      emit($sformatf("CFG %s %0d", reg_name(int'(write_address)), write_data));
    end

    if (tb_top.dut.ticks.upd_tick) emit("TICK");

    if (tb_top.dut.time_bus.step_valid) begin
      emit($sformatf(
           "BUS_STEP %0d %0d %0d %0d",
           tb_top.dut.time_bus.epoch,
           $signed(
               tb_top.dut.time_bus.step.sec
           ),
           tb_top.dut.time_bus.step.ns,
           tb_top.dut.time_bus.step.frac
           ));
    end

    if (tb_top.dut.queue.valid && tb_top.dut.queue.ready) begin
      emit($sformatf(
           "MSG %0d %0d %0d %0d %0d %0d",
           tb_top.dut.queue.data.port,
           tb_top.dut.queue.data.msg.payload,
           tb_top.dut.queue.data.msg.stamp.sec,
           tb_top.dut.queue.data.msg.stamp.ns,
           tb_top.dut.queue.data.msg.stamp.frac,
           tb_top.dut.queue.data.msg.epoch
           ));
    end

    if (tb_top.dut.pd.resp_valid) begin
      emit($sformatf(
           "PD %0d %0d %0d", tb_top.dut.pd.resp_e, tb_top.dut.pd.resp_e_pbo, tb_top.dut.pd.resp_u));
    end

    if (tb_top.dut.gate.req_valid) begin
      emit($sformatf(
           "GREQ %0d %s %s",
           tb_top.dut.gate.req_op,
           field_text(
               64'(tb_top.dut.gate.req_port), tb_top.dut.gate.req_op != GATE_ADJUST
           ),
           field_text(
               tb_top.dut.gate.req_value, tb_top.dut.gate.req_op != GATE_RESTART
           )
           ));
    end

    if (tb_top.dut.gate.resp_valid) begin
      emit($sformatf(
           "GRSP %0d %0d %0d",
           tb_top.dut.gate.resp_accept,
           tb_top.dut.gate.resp_live,
           tb_top.dut.gate.resp_real_step
           ));
    end

    if (tb_top.dut.loop.req_valid) begin
      emit($sformatf(
           "LREQ %0d %0d %s %s",
           tb_top.dut.loop.req_op,
           tb_top.dut.loop.req_track,
           field_text(
               tb_top.dut.loop.req_u, tb_top.dut.loop.req_op == LOOP_UPDATE
           ),
           field_text(
               tb_top.dut.loop.req_load, tb_top.dut.loop.req_op == LOOP_LOAD
           )
           ));
    end

    if (tb_top.dut.loop.resp_valid) begin
      emit($sformatf(
           "LRSP %0d %0d %0d %0d",
           tb_top.dut.loop.resp_freq,
           tb_top.dut.loop.resp_integ,
           tb_top.dut.loop.resp_clamp_hi,
           tb_top.dut.loop.resp_clamp_lo
           ));
    end

    if (tb_top.dut.counter_ctl.freq_valid && tb_top.dut.counter_ctl.freq_ready) begin
      emit($sformatf("FREQ %0d", tb_top.dut.counter_ctl.freq));
    end

    if (tb_top.dut.counter_ctl.step_valid && tb_top.dut.counter_ctl.step_ready) begin
      emit($sformatf(
           "STEP %0d %0d %0d",
           $signed(
               tb_top.dut.counter_ctl.step.sec
           ),
           tb_top.dut.counter_ctl.step.ns,
           tb_top.dut.counter_ctl.step.frac
           ));
    end

    if (tb_top.dut.sel.upd_valid || tb_top.dut.sel.commit || tb_top.dut.sel.deselect) begin
      emit($sformatf(
           "SEL %0d %0d %0d %0d %0d %0d %0d",
           tb_top.dut.sel.upd_valid,
           tb_top.dut.sel.upd_port,
           tb_top.dut.sel.upd_live,
           tb_top.dut.sel.upd_quality,
           tb_top.dut.sel.upd_identity,
           tb_top.dut.sel.commit,
           tb_top.dut.sel.deselect
           ));
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tb_top.dut.sel.state[p] != state_before[p]) begin
        emit($sformatf("STATE %0d %0d", p, tb_top.dut.sel.state[p]));
        state_before[p] = tb_top.dut.sel.state[p];
      end
    end

    if (tb_top.dut.csr.mode != mode_before || tb_top.dut.csr.src_valid != src_valid_before ||
        tb_top.dut.csr.src_port != src_port_before) begin
      emit(
          $sformatf(
          "MODE %0d %0d %0d", tb_top.dut.csr.mode, tb_top.dut.csr.src_valid, tb_top.dut.csr.src_port
          ));
      mode_before = tb_top.dut.csr.mode;
      src_valid_before = tb_top.dut.csr.src_valid;
      src_port_before = tb_top.dut.csr.src_port;
    end

    if (tb_top.dut.hold.freeze || tb_top.dut.hold.clear || tb_top.dut.hold.est_valid) begin
      emit($sformatf(
           "HOLD %0d %0d %0d %s %0d",
           tb_top.dut.hold.freeze,
           tb_top.dut.hold.clear,
           tb_top.dut.hold.est_valid,
           field_text(
               tb_top.dut.hold.est, tb_top.dut.hold.est_valid
           ),
           tb_top.dut.hold.fill
           ));
    end

    if (tb_top.dut.hold.record != hold_levels[2] || tb_top.dut.hold.clamp_hi != hold_levels[1] ||
        tb_top.dut.hold.clamp_lo != hold_levels[0]) begin
      hold_levels = {tb_top.dut.hold.record, tb_top.dut.hold.clamp_hi, tb_top.dut.hold.clamp_lo};
      emit($sformatf("HLEVEL %0d %0d %0d", hold_levels[2], hold_levels[1], hold_levels[0]));
    end

    if (tb_top.dut.hold.sample_valid) emit($sformatf("HSAMP %0d", tb_top.dut.hold.sample));

    // Time error of our bus against the reference master, once per update and modulo 16 s,
    // because our seconds follow the master's only after the seconds check
    if (tb_top.dut.ticks.upd_tick && tb_top.dut.time_bus.valid && reference >= 0 &&
        links[reference] != null && links[reference].master != null) begin
      te_ps = diff_ps_mod16(bus_time(), links[reference].master.at(real'(cycle)));
      emit($sformatf("TE %0d %0d", longint'(te_ps), reference));
      te_count++;
    end
  endfunction

endmodule
