// List accesses of the bus that meet in the list front end

function automatic logic [31:0] merge_strobes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobes);
  logic [31:0] result = old;
  for (int b = 0; b < 4; b++) if (strobes[b]) result[8*b+:8] = data[8*b+:8];
  return result;
endfunction

// A list write and a list read of the edit bank, the read started from four cycles before
// the write to four cycles after it, with full and partial strobes. Each read returns its
// entry as last written, and each write lands whole.
task automatic test_list_race();
  localparam logic [3:0] STROBES[3] = '{4'hF, 4'h5, 4'h8};
  int          port;
  logic [31:0] shadow[LIST_DEPTH];
  min_checks = 100;
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;

  port = NUM_PORTS - 1;
  for (int entry = 0; entry < LIST_DEPTH; entry++) begin
    shadow[entry] = $urandom;
    reg_write(list_addr(port, 1, entry), shadow[entry]);
  end

  for (int round = 0; round < 3; round++) begin
    for (int lead = -4; lead <= 4; lead++) begin
      foreach (STROBES[s]) begin
        int          write_entry;
        int          read_entry;
        logic [31:0] value;
        logic [31:0] data;
        logic [ 1:0] write_resp;
        logic [ 1:0] read_resp;
        write_entry = $urandom_range(LIST_DEPTH - 1, 0);
        read_entry = (write_entry + $urandom_range(LIST_DEPTH - 1, 1)) % LIST_DEPTH;
        value = $urandom;
        fork
          begin
            repeat (lead > 0 ? lead : 0) @(posedge clk);
            u_axi.write(list_addr(port, 1, write_entry), value, write_resp, STROBES[s]);
          end
          begin
            repeat (lead < 0 ? -lead : 0) @(posedge clk);
            u_axi.read(list_addr(port, 1, read_entry), data, read_resp);
          end
        join
        check(write_resp == OKAY && read_resp == OKAY, $sformatf(
              "write lead %0d: write answered %0d, read answered %0d", lead, write_resp,
              read_resp));
        check((data & ENTRY_BITS) == (shadow[read_entry] & ENTRY_BITS), $sformatf(
              "write lead %0d: entry %0d read 0x%08x beside a write of entry %0d, expected 0x%08x",
              lead, read_entry, data, write_entry, shadow[read_entry]));
        shadow[write_entry] = merge_strobes(shadow[write_entry], value, STROBES[s]);
        expect_reg(list_addr(port, 1, write_entry), shadow[write_entry], ENTRY_BITS,
                   $sformatf("entry written with strobes %b beside a read", STROBES[s]));
      end
    end
  end
  finish_test();
endtask

// Bus reads of the bank under its commit pass, CANCEL with COMMIT written from the cycle
// of a COMMIT to well after its refusal, and CANCEL at every stage of a commit. Each
// CANCEL with COMMIT is answered OKAY and restarts the check, so REFUSED counts the second
// commit and, when the first was refused before the cancel, the first too.
task automatic test_commit_races();
  int          port;
  int          refused;
  int          both = 0;
  logic [31:0] shadow[LIST_DEPTH];
  logic [31:0] status;
  logic [31:0] count;
  min_checks = 100;
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  port = 0;
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);

  // Reads under the pass
  for (int entry = 0; entry < LIST_DEPTH; entry++) begin
    shadow[entry] = {8'($urandom), 24'($urandom_range(400, 32))};
    reg_write(list_addr(port, 1, entry), shadow[entry]);
  end
  write_params(port, 1000, 0, LIST_DEPTH, 2);
  write_change(port, source_sec + 100_000, 0);
  commit(port);
  for (int entry = 0; entry < LIST_DEPTH && entry < 16; entry++) begin
    expect_reg(list_addr(port, 1, entry), shadow[entry], ENTRY_BITS, "edit bank read under its pass");
  end
  wait_pending(port, "list read under its pass");
  cancel(port);
  wait_status(port, STATUS_FLAGS, MODE_IDLE, CHECK_CYCLES, "cancel after the pass reads", status);

  // 3,000 ns does not divide a second, so the check refuses it in the remainder unit
  write_params(port, 3000, 0, 2, 0);
  reg_read(port_reg(port, REG_REFUSED), count);
  refused = int'(count);
  for (int delay = 0; delay <= 60; delay++) begin
    commit(port);
    repeat (delay) @(posedge clk);
    expect_write(port_reg(port, REG_CTRL), CTRL_ENABLE | CTRL_COMMIT | CTRL_CANCEL, OKAY,
                 $sformatf("CANCEL with COMMIT %0d cycles after COMMIT", delay));
    wait_check_done(port, "CANCEL with COMMIT against a refusal", status);
    check((status & STATUS_FLAGS) == MODE_IDLE, $sformatf(
          "STATUS 0x%08x after CANCEL with COMMIT %0d cycles after COMMIT", status, delay));
    reg_read(port_reg(port, REG_REFUSED), count);
    check(int'(count) == refused + 1 || int'(count) == refused + 2, $sformatf(
          "REFUSED went from %0d to %0d with CANCEL and COMMIT %0d cycles after COMMIT",
          refused, count, delay));
    if (int'(count) == refused + 2) both++;
    refused = int'(count);
    reg_write(port_reg(port, REG_IRQ_STATUS), CAUSES);
  end
  check(both > 0 && both < 61, $sformatf("%0d of 61 delays came after the refusal", both));

  // CANCEL from the COMMIT through the check and the pass to the pending list, which
  // leaves the port IDLE with its edit bank writable
  write_params(port, 1000, 0, LIST_DEPTH, 2);
  for (int delay = 0; delay <= 300; delay += 6) begin
    commit(port);
    repeat (delay) @(posedge clk);
    cancel(port);
    wait_status(port, STATUS_FLAGS, MODE_IDLE, CHECK_CYCLES,
                $sformatf("CANCEL %0d cycles after COMMIT", delay), status);
  end
  expect_reg(port_reg(port, REG_SWAPS), 0, '1, "no swap after the cancels");
  reg_write(port_reg(port, REG_EDIT_CYCLE), 2000);
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 2000, '1, "EDIT_CYCLE writable after the cancels");
  finish_test();
endtask

// Source time in ns since the start of its second, and the wait for a time of the source
function automatic longint source_now();
  return source_thirds / 3;
endfunction

task automatic wait_source(input longint sec, input longint ns);
  while (source_sec < sec || (source_sec == sec && source_now() < ns)) @(posedge clk);
endtask

// CANCEL with COMMIT written from about 12 cycles before the swap of a pending list to
// about 12 cycles after it. Written before the swap, it cancels the pending list and
// commits it again, so the port swaps once. Written at or after the swap, the cancel comes
// too late and the commit takes the bank just left, so the port swaps back to the old list
// at its next grid start.
task automatic test_commit_at_swap();
  int          port;
  int          once = 0;
  int          twice = 0;
  logic [31:0] status;
  logic [31:0] old_status;
  logic [31:0] after;
  logic [31:0] swaps;
  gate_list    first = simple_list(1000, 0, 2, 500, 8'h01);
  gate_list    second = simple_list(1000, 0, 2, 500, 8'h10);
  min_checks = 100;
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  port = NUM_PORTS - 1;
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  prepare(port, first, 2, 1'b0);
  commit(port);
  wait_swap(port, SWAP_CYCLES, "first list");

  for (int lead = -12; lead <= 12; lead++) begin
    longint sec;
    longint ns;
    int     bank_old;
    read_status(port, old_status);
    bank_old = (old_status & STATUS_RUN_BANK) != 0;
    reg_read(port_reg(port, REG_SWAPS), swaps);
    write_entries(port, bank_old ? first : second);
    write_params(port, 1000, 0, 2, 2);

    // A change time on a grid start 4 us ahead; the sample crossing it swaps
    sec = source_sec;
    ns = ((source_now() + 4000) / 1000) * 1000;
    if (ns >= SECOND_NS) begin
      ns -= SECOND_NS;
      sec++;
    end
    write_change(port, sec, ns);
    commit(port);
    wait_source(sec + (ns - lead * 5 / 3 < 0 ? -1 : 0), ns - lead * 5 / 3 < 0 ?
                ns - lead * 5 / 3 + SECOND_NS : ns - lead * 5 / 3);
    expect_write(port_reg(port, REG_CTRL), CTRL_ENABLE | CTRL_COMMIT | CTRL_CANCEL, OKAY,
                 $sformatf("CANCEL with COMMIT %0d cycles before the swap sample", lead));
    wait_status(port, STATUS_CHECKING | STATUS_PENDING | STATUS_MODE, MODE_RUNNING,
                SWAP_CYCLES, "after CANCEL with COMMIT near a swap", status);
    reg_read(port_reg(port, REG_SWAPS), after);
    if (after == swaps + 1) begin
      once++;
      check(((status & STATUS_RUN_BANK) != 0) != bank_old, $sformatf(
            "lead %0d: one swap, but RUN_BANK %0d", lead, (status & STATUS_RUN_BANK) != 0));
    end else if (after == swaps + 2) begin
      twice++;
      check(((status & STATUS_RUN_BANK) != 0) == bank_old, $sformatf(
            "lead %0d: two swaps, but RUN_BANK %0d", lead, (status & STATUS_RUN_BANK) != 0));
    end else begin
      check(1'b0, $sformatf("lead %0d: SWAPS went from %0d to %0d", lead, swaps, after));
    end
    run_bank[port] = (status & STATUS_RUN_BANK) != 0;
    reg_write(port_reg(port, REG_IRQ_STATUS), CAUSES);
  end
  $display("CANCEL with COMMIT near a swap: %0d runs with one swap, %0d with two", once, twice);
  check(once > 0 && twice > 0, "the writes did not straddle the swap");
  finish_test();
endtask
