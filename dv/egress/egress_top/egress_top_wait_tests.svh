// List window access time against the bound of the specification's list window section

// T = 10 + R + ceil((10 + R) / 15) cycles, with R = 3 * ceil(N / 2) the reads of a commit
// pass of N entries in the wait, and N = 0 when there is none
function automatic int list_wait_limit(input int pass_entries);
  int reads = 3 * ((pass_entries + 1) / 2);
  return 10 + reads + (10 + reads + 14) / 15;
endfunction

int wait_accesses = 0;
int wait_over = 0;
int wait_worst[string];

function automatic void note_wait(input string kind, input int address, input longint taken,
                                  input longint answered, input int limit);
  int waited = int'(answered - taken);
  wait_accesses++;
  if (!wait_worst.exists(kind) || waited > wait_worst[kind]) wait_worst[kind] = waited;
  if (waited > limit) begin
    wait_over++;
    tb_error($sformatf("%s of 0x%04x answered %0d cycles after its handshake, bound %0d", kind,
                       address, waited, limit));
  end
endfunction

task automatic timed_write(input int address, input logic [31:0] data, input string kind,
                           input int limit, output logic [1:0] resp);
  longint taken, answered;
  u_axi.write(address, data, resp, taken, answered);
  model.bus_write(taken, answered, address, data, 4'hF, resp);
  note_wait(kind, address, taken, answered, limit);
endtask

task automatic timed_read(input int address, input string kind, input int limit);
  logic [31:0] data;
  logic [ 1:0] resp;
  longint taken, answered;
  int expected_resp;
  bit [31:0] value;
  bit [31:0] known;
  u_axi.read_timed(address, data, resp, taken, answered);
  note_wait(kind, address, taken, answered, limit);
  model.flush(cycle);
  model.expect_read(address, expected_resp, value, known);
  if (expected_resp != 3 && int'(resp) != expected_resp)
    tb_error($sformatf("%s of 0x%04x answered %0d, expected %0d", kind, address, resp,
                       expected_resp));
  else if (resp == 2'b00 && ((data ^ value) & known) != 0)
    tb_error($sformatf("%s of 0x%04x gave 0x%08x, model 0x%08x under 0x%08x", kind, address, data,
                       value, known));
endtask

// Entries of 32 to 39 ns on a 2 us cycle, so that the engine reads a word every 20 cycles
// or so
function automatic void short_entry_list(input int length);
  lists.cycle = 2_000;
  lists.phase = 0;
  lists.length = length;
  lists.shift = 0;
  for (int k = 0; k < length; k++) lists.set_entry(k, 8'($urandom) | 8'h01, $urandom_range(32, 39));
endfunction

task automatic write_list_timed(input int p, input int limit);
  logic [1:0] resp;
  int bank;
  model.flush(cycle);
  bank = model.edit_bank(p);
  for (int k = 0; k < lists.length; k++) begin
    timed_write(entry_addr(p, bank, k), lists.words[k], "edit-bank write", limit, resp);
    if (resp != 2'b00) tb_error($sformatf("edit-bank entry %0d of port %0d refused", k, p));
  end
  reg_write(preg(p, PREG_EDIT_CYCLE), 32'(lists.cycle));
  reg_write(preg(p, PREG_EDIT_PHASE), 32'(lists.phase));
  reg_write(preg(p, PREG_EDIT_LENGTH), lists.length);
  reg_write(preg(p, PREG_EDIT_SHIFT), lists.shift);
endtask

// Accesses of port p, whose commit of pass_entries is in check, and of port q, which only
// runs its list, until STATUS of p shows the check and the pass over
task automatic access_during_commit(input int p, input int q, input int pass_entries);
  logic [31:0] status;
  logic [ 1:0] resp;
  int limit = list_wait_limit(pass_entries);
  int quiet = list_wait_limit(0);
  int rounds = 0;
  longint give_up = cycle + 2 * NUM_PORTS * 40 + 2_000;
  do begin
    int entry = $urandom_range(0, LIST_DEPTH - 1);
    timed_read(entry_addr(p, $urandom_range(0, 1), entry), "read in a commit", limit);
    timed_write(entry_addr(p, model.edit_bank(p), entry), $urandom, "locked write in a commit",
                limit, resp);
    if (resp != 2'b10) tb_error($sformatf("write to the locked edit bank of port %0d answered %0d", p, resp));
    timed_read(entry_addr(p, $urandom_range(0, 1), LIST_DEPTH - 1 - entry), "read in a commit",
               limit);
    timed_write(entry_addr(q, model.edit_bank(q), entry), $urandom, "edit-bank write", quiet, resp);
    if (resp != 2'b00) tb_error($sformatf("edit-bank entry %0d of port %0d refused", entry, q));
    timed_read(entry_addr(q, model.edit_bank(q), entry), "read beside a commit", quiet);
    rounds++;
    reg_read(preg(p, PREG_STATUS), status);
  end while (status[STATUS_CHECKING] && cycle < give_up);
  if (status[STATUS_CHECKING]) tb_error($sformatf("port %0d still checking a commit of %0d entries", p,
                                                  pass_entries));
  $display("commit of %0d entries: %0d rounds of accesses, bound %0d cycles", pass_entries, rounds,
           limit);
endtask

task automatic test_list_wait_bound();
  int p = 0;
  int q = 1;
  int sizes[$] = '{1, 2, 3, 4, 16, LIST_DEPTH};
  logic [1:0] resp;
  initial_reset();
  clock_time.set_time(4000, 0);
  run(16);

  // Both ports run lists of short entries
  for (int port = 0; port < 2; port++) begin
    port_setup(port, 32'h7654_3210, 8'h00, 0, 64, 64, 64, 64);
    enable_port(port);
    short_entry_list(LIST_DEPTH);
    write_list(port);
    commit_at(port, clock_time.now_abs() + 4 * US);
  end
  run_us(10);
  wait_commits();

  // The engines alone
  for (int i = 0; i < 40; i++) begin
    int entry = $urandom_range(0, LIST_DEPTH - 1);
    int port = i % 2;
    timed_write(entry_addr(port, model.edit_bank(port), entry), $urandom, "edit-bank write",
                list_wait_limit(0), resp);
    timed_read(entry_addr(port, $urandom_range(0, 1), entry), "read beside the engine",
               list_wait_limit(0));
  end

  // Commits of growing lists on port p, each swapping in before the next
  foreach (sizes[i]) begin
    if (sizes[i] > LIST_DEPTH || (i > 0 && sizes[i] <= sizes[i-1])) continue;
    short_entry_list(sizes[i]);
    write_list_timed(p, list_wait_limit(0));
    reg_write(preg(p, PREG_CHANGE_SEC_LO), 32'(clock_time.now_abs() / NS_PER_S));
    reg_write(preg(p, PREG_CHANGE_SEC_HI), 32'((clock_time.now_abs() / NS_PER_S) >> 32));
    reg_write(preg(p, PREG_CHANGE_NS), 32'(clock_time.now_abs() % NS_PER_S));
    reg_write(preg(p, PREG_CTRL), CTRL_GO);
    access_during_commit(p, q, sizes[i]);
    wait_commits();
  end

  foreach (wait_worst[kind]) $display("longest wait, %s: %0d cycles", kind, wait_worst[kind]);
  $display("list accesses timed: %0d, over the bound: %0d", wait_accesses, wait_over);
  if (wait_accesses < 100) tb_error($sformatf("only %0d list accesses timed", wait_accesses));
  need_grants = 0;
  end_test(5);
endtask
