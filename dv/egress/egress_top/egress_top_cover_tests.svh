// Top-level tests added for coverage

// Two steps of the time a few cycles apart, the second from 1 to 48 cycles after the
// first, so that the restart of every port's anchors meets each cycle of the remainder
// unit's service, including the one in which it takes a request that is then withdrawn
task automatic test_jump_restarts();
  int jumps_before;
  initial_reset();
  clock_time.set_time(6000, 0);
  run(16);
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_setup(p, $urandom & 32'h7777_7777, 8'h30, 10, 128, 128, 128, 128);
    enable_port(p);
    lists.cycle = 1_000;
    lists.phase = 61 * p;
    lists.length = 2;
    lists.shift = 2;
    lists.set_entry(0, 8'hFF, 500);
    lists.set_entry(1, 8'h0F, 500);
    write_list(p);
    commit_at(p, clock_time.now_abs() + 8 * US);
    for (int v = 0; v < NUM_VCS; v++) begin
      traffic[p].load[v] = 10;
      traffic[p].max_len[v] = 48;
      traffic[p].depth[v] = 4;
    end
  end
  run_us(15);
  model.flush(cycle);
  jumps_before = model.jump_ends.size();

  for (int offset = 1; offset <= 48; offset++) begin
    $display("cycle %0d: steps %0d cycles apart", cycle, offset);
    clock_time.step_ns(20_000 + 1_000 * offset);
    run(offset);
    clock_time.step_ns(-1_500);
    run_us(4);
  end
  model.flush(cycle);
  // At offset 1 the two jump samples are consecutive and count as one jump
  require(model.jump_ends.size() == jumps_before + 95, $sformatf(
          "96 steps gave %0d jumps, 95 expected", model.jump_ends.size() - jumps_before));
  for (int p = 0; p < NUM_PORTS; p++) begin
    require(model.settled_port(p) && model.state(p).resumed_at > model.jump_ends[$],
            $sformatf("port %0d shows no resumption after the last jump", p));
  end
  run_us(20);
  end_test();
endtask
