// Tests of tb_egress_regs, selected with +test=NAME

// Register map
localparam int REG_ID = 'h0000;
localparam int REG_SIZES = 'h0004;
localparam int REG_IRQ_PORTS = 'h0008;
localparam int PORT_BLOCK = 'h0100;
localparam int LIST_WINDOW = 'h1000;
localparam int MAP_BYTES = 'h4000;

localparam int REG_CTRL = 'h00;
localparam int REG_STATUS = 'h04;
localparam int REG_EDIT_CYCLE = 'h08;
localparam int REG_EDIT_PHASE = 'h0C;
localparam int REG_EDIT_LENGTH = 'h10;
localparam int REG_EDIT_SHIFT = 'h14;
localparam int REG_CHANGE_SEC_LO = 'h18;
localparam int REG_CHANGE_SEC_HI = 'h1C;
localparam int REG_CHANGE_NS = 'h20;
localparam int REG_RUN_CYCLE = 'h24;
localparam int REG_RUN_PHASE = 'h28;
localparam int REG_RUN_LENGTH = 'h2C;
localparam int REG_RUN_SHIFT = 'h30;
localparam int REG_SAFE_MASK = 'h34;
localparam int REG_VC_PRIORITY = 'h38;
localparam int REG_OVERHEAD = 'h3C;
localparam int REG_BYTE_TIME0 = 'h40;
localparam int REG_IRQ_STATUS = 'h50;
localparam int REG_IRQ_ENABLE = 'h54;
localparam int REG_DROPS = 'h60;
localparam int REG_OVERRUNS = 'h64;
localparam int REG_JUMPS = 'h68;
localparam int REG_SWAPS = 'h6C;
localparam int REG_REFUSED = 'h70;
localparam int REG_SHORT = 'h74;
localparam int REG_GRANTS0 = 'h80;

localparam logic [31:0] ID_VALUE = 32'h4547_0100;
localparam logic [31:0] SIZES_VALUE = {9'd0, 7'(LIST_DEPTH), 4'd0, 4'(NUM_VCS), 4'd0, 4'(NUM_PORTS)};

localparam logic [31:0] CTRL_ENABLE = 32'h01;
localparam logic [31:0] CTRL_COMMIT = 32'h10;
localparam logic [31:0] CTRL_CANCEL = 32'h20;

localparam int MODE_DISABLED = 0;
localparam int MODE_IDLE = 1;
localparam int MODE_FIRST = 2;
localparam int MODE_RUNNING = 3;
localparam int MODE_SAFE_ANCHOR = 4;
localparam int MODE_SAFE_READY = 5;

localparam logic [31:0] STATUS_MODE = 32'h0000_0007;
localparam logic [31:0] STATUS_RUN_BANK = 32'h0000_0010;
localparam logic [31:0] STATUS_CHECKING = 32'h0000_0020;
localparam logic [31:0] STATUS_PENDING = 32'h0000_0040;
localparam logic [31:0] STATUS_FLAGS = STATUS_MODE | STATUS_RUN_BANK | STATUS_CHECKING | STATUS_PENDING;

localparam int CAUSE_SWAP = 0;
localparam int CAUSE_REFUSED = 1;
localparam int CAUSE_DROP = 2;
localparam int CAUSE_OVERRUN = 3;
localparam int CAUSE_JUMP = 4;
localparam int CAUSE_SHORT = 5;
localparam logic [31:0] CAUSES = 32'h3F;

localparam logic [1:0] OKAY = 2'b00;
localparam logic [1:0] SLVERR = 2'b10;

localparam logic [NUM_VCS-1:0] ALL_OPEN = '1;

// Bits the gate mask and the priorities hold for the VCs that exist
localparam logic [31:0] VC_MASK_BITS = 32'((64'd1 << NUM_VCS) - 1) << 24;
localparam logic [31:0] ENTRY_BITS = 32'h00FF_FFFF | VC_MASK_BITS;

function automatic logic [31:0] priority_bits();
  logic [31:0] bits = '0;
  for (int v = 0; v < NUM_VCS; v++) bits[4*v+:4] = 4'hF;
  return bits;
endfunction

int min_checks = 20;
int checks = 0;
int errors = 0;

function automatic void check(bit ok, string what);
  checks++;
  if (!ok) begin
    errors++;
    $error("cycle %0d: check failed: %s", cycle, what);
  end
endfunction

function automatic int port_reg(int port, int offset);
  return PORT_BLOCK + 'h100 * port + offset;
endfunction

function automatic int list_addr(int port, int bank, int entry);
  return LIST_WINDOW + 'h200 * port + 'h100 * bank + 4 * entry;
endfunction

// Register kinds of a port block offset
typedef enum int {
  KIND_UNMAPPED,
  KIND_RW,
  KIND_LOCKED,
  KIND_RO,
  KIND_CTRL,
  KIND_W1C,
  KIND_COUNTER
} kind_e;

function automatic kind_e port_kind(int offset);
  case (offset)
    REG_CTRL: return KIND_CTRL;
    REG_STATUS, REG_RUN_CYCLE, REG_RUN_PHASE, REG_RUN_LENGTH, REG_RUN_SHIFT: return KIND_RO;
    REG_EDIT_CYCLE, REG_EDIT_PHASE, REG_EDIT_LENGTH, REG_EDIT_SHIFT: return KIND_LOCKED;
    REG_CHANGE_SEC_LO, REG_CHANGE_SEC_HI, REG_CHANGE_NS: return KIND_LOCKED;
    REG_SAFE_MASK, REG_VC_PRIORITY, REG_OVERHEAD, REG_IRQ_ENABLE: return KIND_RW;
    REG_IRQ_STATUS: return KIND_W1C;
    REG_DROPS, REG_OVERRUNS, REG_JUMPS, REG_SWAPS, REG_REFUSED, REG_SHORT: return KIND_COUNTER;
    default: begin
      if (offset >= REG_BYTE_TIME0 && offset <= REG_BYTE_TIME0 + 'hC && offset % 4 == 0) return KIND_RW;
      if (offset >= REG_GRANTS0 && offset < REG_GRANTS0 + 4 * NUM_VCS && offset % 4 == 0) begin
        return KIND_COUNTER;
      end
      return KIND_UNMAPPED;
    end
  endcase
endfunction

// Bits a writable register holds
function automatic logic [31:0] held_bits(int offset);
  case (offset)
    REG_CTRL: return 32'h1;
    REG_EDIT_CYCLE, REG_EDIT_PHASE, REG_CHANGE_NS: return 32'h3FFF_FFFF;
    REG_EDIT_LENGTH: return 32'h7F;
    REG_EDIT_SHIFT: return 32'hF;
    REG_CHANGE_SEC_LO: return 32'hFFFF_FFFF;
    REG_CHANGE_SEC_HI: return 32'hFFFF;
    REG_SAFE_MASK: return 32'hFF;
    REG_VC_PRIORITY: return 32'h7777_7777 & priority_bits();
    REG_OVERHEAD: return 32'hFFFF;
    REG_IRQ_ENABLE: return CAUSES;
    default: return (offset >= REG_BYTE_TIME0 && offset <= REG_BYTE_TIME0 + 'hC) ? 32'hFFFF : 32'h0;
  endcase
endfunction

// Bits that a read-back can be compared on
function automatic logic [31:0] compare_bits(int offset);
  return 32'hFFFF_FFFF;
endfunction

// 1 mapped, 0 unmapped, -1 not settled (list entries at or above LIST_DEPTH)
function automatic int decode(int address);
  int word = address & ~3;
  if (word < PORT_BLOCK) return (word == REG_ID || word == REG_SIZES || word == REG_IRQ_PORTS) ? 1 : 0;
  if (word < LIST_WINDOW) begin
    int port = (word - PORT_BLOCK) / 'h100;
    if (port >= NUM_PORTS) return 0;
    return port_kind(word % 'h100) == KIND_UNMAPPED ? 0 : 1;
  end
  begin
    int port = (word - LIST_WINDOW) / 'h200;
    int entry = (word % 'h100) / 4;
    if (port >= NUM_PORTS) return 0;
    return entry < LIST_DEPTH ? 1 : -1;
  end
endfunction

localparam string PORT_NAMES[64] = '{
    "CTRL", "STATUS", "EDIT_CYCLE", "EDIT_PHASE", "EDIT_LENGTH", "EDIT_SHIFT", "CHANGE_SEC_LO",
    "CHANGE_SEC_HI", "CHANGE_NS", "RUN_CYCLE", "RUN_PHASE", "RUN_LENGTH", "RUN_SHIFT", "SAFE_MASK",
    "VC_PRIORITY", "OVERHEAD", "BYTE_TIME0", "BYTE_TIME1", "BYTE_TIME2", "BYTE_TIME3",
    "IRQ_STATUS", "IRQ_ENABLE", "", "", "DROPS", "OVERRUNS", "JUMPS", "SWAPS", "REFUSED", "SHORT",
    "", "", "GRANTS0", "GRANTS1", "GRANTS2", "GRANTS3", "GRANTS4", "GRANTS5", "GRANTS6", "GRANTS7",
    "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", "", ""
};

function automatic string reg_name(int address);
  int word = address & ~3;
  if (word == REG_ID) return "ID";
  if (word == REG_SIZES) return "SIZES";
  if (word == REG_IRQ_PORTS) return "IRQ_PORTS";
  if (word >= PORT_BLOCK && word < LIST_WINDOW) begin
    int port = (word - PORT_BLOCK) / 'h100;
    int offset = word % 'h100;
    if (PORT_NAMES[offset/4] != "") return $sformatf("%s[%0d]", PORT_NAMES[offset/4], port);
  end
  if (word >= LIST_WINDOW) begin
    return $sformatf("LIST[%0d][%0d][%0d]", (word - LIST_WINDOW) / 'h200, (word / 'h100) % 2,
                     (word % 'h100) / 4);
  end
  return $sformatf("0x%04x", address);
endfunction

// Register access

task automatic expect_write(input int address, input logic [31:0] data, input logic [1:0] expected,
                            input string why, input logic [3:0] strobes = 4'hF,
                            input logic [2:0] prot = 3'b000);
  logic [1:0] resp;
  u_axi.write(address, data, resp, strobes, prot);
  check(resp == expected, $sformatf("%s: write of 0x%08x to %s with strobes %b answered %0d, expected %0d",
                                    why, data, reg_name(address), strobes, resp, expected));
endtask

task automatic reg_write(input int address, input logic [31:0] data, input logic [3:0] strobes = 4'hF);
  expect_write(address, data, OKAY, "register write", strobes);
endtask

task automatic reg_read(input int address, output logic [31:0] data);
  logic [1:0] resp;
  u_axi.read(address, data, resp);
  check(resp == OKAY, $sformatf("read of %s answered %0d", reg_name(address), resp));
endtask

task automatic expect_read(input int address, input logic [31:0] expected, input logic [31:0] mask,
                           input logic [1:0] expected_resp, input string why,
                           input logic [2:0] prot = 3'b000);
  logic [31:0] data;
  logic [ 1:0] resp;
  u_axi.read(address, data, resp, prot);
  check(resp == expected_resp, $sformatf("%s: read of %s answered %0d, expected %0d", why, reg_name(
        address), resp, expected_resp));
  if (expected_resp == OKAY) begin
    check((data & mask) == (expected & mask), $sformatf(
          "%s: %s read 0x%08x, expected 0x%08x under mask 0x%08x", why, reg_name(address), data,
          expected, mask));
  end
endtask

task automatic expect_reg(input int address, input logic [31:0] expected, input logic [31:0] mask,
                          input string why);
  expect_read(address, expected, mask, OKAY, why);
endtask

task automatic read_status(input int port, output logic [31:0] status);
  reg_read(port_reg(port, REG_STATUS), status);
endtask

// Reset, held for a number of cycles; returns on the release edge, so the caller runs in
// the first cycle after release
task automatic apply_reset(input int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
endtask

// Every register of the map at its reset value
task automatic check_reset_registers(input string why);
  expect_reg(REG_ID, ID_VALUE, '1, why);
  expect_reg(REG_SIZES, SIZES_VALUE, '1, why);
  expect_reg(REG_IRQ_PORTS, 0, '1, why);
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int offset = 0; offset < 'h100; offset += 4) begin
      if (port_kind(offset) != KIND_UNMAPPED) expect_reg(port_reg(port, offset), 0, '1, why);
    end
  end
  check(irq == 1'b0, $sformatf("%s: irq high", why));
endtask

// Gate outputs of every port
task automatic check_gates(input logic [NUM_VCS-1:0] expected, input int port, input string why);
  @(negedge clk);
  check(gate_mask[port] == expected, $sformatf("%s: gate_mask[%0d] %b, expected %b", why, port,
                                                gate_mask[port], expected));
endtask

task automatic check_all_open(input string why);
  for (int port = 0; port < NUM_PORTS; port++) check_gates(ALL_OPEN, port, why);
endtask

// Schedules

// A list of equal entries with masks counting up from first_mask
function automatic gate_list simple_list(longint cycle_ns, longint phase, int count, longint interval,
                                         logic [7:0] first_mask = 8'h01);
  gate_list list = new(cycle_ns, phase);
  for (int k = 0; k < count; k++) list.add(8'(first_mask + k), interval);
  list.build();
  return list;
endfunction

// The physical bank software edits, known from the swaps the test has seen
int run_bank[NUM_PORTS];

function automatic int edit_bank(int port);
  return 1 - run_bank[port];
endfunction

// Every entry of a bank that software can write, so that later reads compare known values
task automatic fill_bank(input int port, input int bank, input logic [31:0] seed);
  for (int entry = 0; entry < LIST_DEPTH; entry++) begin
    reg_write(list_addr(port, bank, entry), seed ^ (32'(entry) * 32'h0101_0A0B));
  end
endtask

task automatic write_entries(input int port, input gate_list list);
  int count = list.length() < LIST_DEPTH ? list.length() : LIST_DEPTH;
  for (int k = 0; k < count; k++) begin
    reg_write(list_addr(port, edit_bank(port), k), entry_word(list.masks[k], int'(list.intervals[k])));
  end
endtask

task automatic write_params(input int port, input longint cycle_ns, input longint phase,
                            input int length, input int shift);
  reg_write(port_reg(port, REG_EDIT_CYCLE), 32'(cycle_ns));
  reg_write(port_reg(port, REG_EDIT_PHASE), 32'(phase));
  reg_write(port_reg(port, REG_EDIT_LENGTH), 32'(length));
  reg_write(port_reg(port, REG_EDIT_SHIFT), 32'(shift));
endtask

task automatic write_change(input int port, input longint sec, input longint ns);
  reg_write(port_reg(port, REG_CHANGE_SEC_LO), sec[31:0]);
  reg_write(port_reg(port, REG_CHANGE_SEC_HI), 32'(sec[47:32]));
  reg_write(port_reg(port, REG_CHANGE_NS), 32'(ns));
endtask

// The edit bank, its parameters and a change time
task automatic prepare(input int port, input gate_list list, input int shift, input bit far);
  write_entries(port, list);
  write_params(port, list.cycle_ns, list.phase, list.length(), shift);
  if (far) write_change(port, source_sec + 100_000, 0);
  else write_change(port, 0, 0);
endtask

task automatic commit(input int port);
  expect_write(port_reg(port, REG_CTRL), CTRL_ENABLE | CTRL_COMMIT, OKAY, "COMMIT");
endtask

task automatic cancel(input int port);
  expect_write(port_reg(port, REG_CTRL), CTRL_ENABLE | CTRL_CANCEL, OKAY, "CANCEL");
endtask

// Poll STATUS until the masked fields read value
task automatic wait_status(input int port, input logic [31:0] mask, input logic [31:0] value,
                           input int max_cycles, input string why, output logic [31:0] status);
  longint start = cycle;
  do begin
    read_status(port, status);
  end while ((status & mask) != value && cycle - start < max_cycles);
  check((status & mask) == value, $sformatf("%s: STATUS[%0d] 0x%08x after %0d cycles, waited for 0x%08x under 0x%08x",
                                            why, port, status, cycle - start, value, mask));
endtask

localparam int CHECK_CYCLES = 4000;
localparam int SWAP_CYCLES = 8000;

task automatic wait_check_done(input int port, input string why, output logic [31:0] status);
  wait_status(port, STATUS_CHECKING, 0, CHECK_CYCLES, why, status);
endtask

task automatic wait_pending(input int port, input string why);
  logic [31:0] status;
  wait_status(port, STATUS_CHECKING | STATUS_PENDING, STATUS_PENDING, CHECK_CYCLES, why, status);
endtask

// A swap flips RUN_BANK
task automatic wait_swap(input int port, input int max_cycles, input string why);
  logic [31:0] status;
  wait_status(port, STATUS_MODE | STATUS_PENDING | STATUS_RUN_BANK,
              MODE_RUNNING | (edit_bank(port) << 4), max_cycles, why, status);
  run_bank[port] = edit_bank(port);
endtask

task automatic clear_causes(input int port);
  reg_write(port_reg(port, REG_IRQ_STATUS), CAUSES);
endtask

// irq is registered, so it follows IRQ_STATUS and IRQ_ENABLE a cycle later
task automatic check_irq(input bit expected, input string why);
  repeat (2) @(posedge clk);
  @(negedge clk);
  check(irq == expected, $sformatf("%s: irq %0d, expected %0d", why, irq, expected));
endtask

task automatic finish_test();
  check(grants_seen == 0, $sformatf("%0d cycles with a grant on idle queues", grants_seen));
  $display("checks: %0d, failed: %0d, AXI writes %0d, reads %0d", checks, errors, u_axi.writes,
           u_axi.reads);
  if (errors == 0 && checks >= min_checks) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED");
    if (checks < min_checks) $error("only %0d checks ran", checks);
  end
  $finish;
endtask

// Tests

task automatic test_reset_values();
  apply_reset(8);
  check_reset_registers("after reset");
  check_all_open("DISABLED ports after reset");
  check(grant_valid == '0, "grant after reset");
  finish_test();
endtask

task automatic test_id_sizes();
  apply_reset(4);
  for (int low = 0; low < 4; low++) begin
    expect_read(REG_ID + low, ID_VALUE, '1, OKAY, $sformatf("ID at byte %0d", low), 3'(low * 2 + 1));
    expect_read(REG_SIZES + low, SIZES_VALUE, '1, OKAY, $sformatf("SIZES at byte %0d", low), 3'b111);
  end
  expect_write(REG_ID, 32'hFFFF_FFFF, SLVERR, "ID is read-only");
  expect_write(REG_SIZES, 32'h0, SLVERR, "SIZES is read-only");
  expect_write(REG_ID, 32'hFFFF_FFFF, SLVERR, "ID with no strobe", 4'h0);
  expect_reg(REG_ID, ID_VALUE, '1, "after writes");
  expect_reg(REG_SIZES, SIZES_VALUE, '1, "after writes");
  finish_test();
endtask

task automatic test_ro_unmapped();
  int unmapped = 0;
  int unsettled = 0;
  apply_reset(4);

  // Read-only registers
  expect_write(REG_IRQ_PORTS, 32'hFFFF_FFFF, SLVERR, "IRQ_PORTS is read-only");
  for (int port = 0; port < NUM_PORTS; port++) begin
    foreach (PORT_NAMES[i]) begin
      if (port_kind(4 * i) == KIND_RO) begin
        expect_write(port_reg(port, 4 * i), 32'hFFFF_FFFF, SLVERR, "read-only register");
        expect_write(port_reg(port, 4 * i), 32'hFFFF_FFFF, SLVERR, "read-only register, no strobe", 4'h0);
      end
    end
  end

  // Every word of the map, read
  for (int address = 0; address < MAP_BYTES; address += 4) begin
    int state = decode(address);
    if (state < 0) begin
      unsettled++;
      continue;
    end
    if (state == 0) begin
      unmapped++;
      expect_read(address, 0, 0, SLVERR, "unmapped address");
    end else begin
      expect_read(address, 0, 0, OKAY, "mapped address");
    end
  end

  // Every unmapped word, written with and without strobes
  for (int address = 0; address < MAP_BYTES; address += 4) begin
    if (decode(address) == 0) begin
      expect_write(address | (address >> 4) & 3, 32'hFFFF_FFFF, SLVERR, "unmapped address");
      if (address % 64 == 0) expect_write(address, 32'hFFFF_FFFF, SLVERR, "unmapped, no strobe", 4'h0);
    end
  end
  $display("%0d unmapped words, %0d list words above LIST_DEPTH left out", unmapped, unsettled);

  // Nothing changed
  check_reset_registers("after writes to read-only and unmapped addresses");
  finish_test();
endtask

task automatic strobe_register(input int port, input int offset);
  int address = port_reg(port, offset);
  logic [31:0] held = held_bits(offset);
  reg_write(address, 32'h0);
  for (int lane = 0; lane < 4; lane++) begin
    logic [31:0] lane_bits = 32'hFF << (8 * lane);
    reg_write(address, 32'hFFFF_FFFF, 4'(1 << lane));
    expect_reg(address, lane_bits & held, compare_bits(offset), $sformatf("strobe %0d", lane));
    reg_write(address, 32'h0, 4'hF);
  end
  reg_write(address, 32'hA5C3_5A3C & held);
  reg_write(address, 32'hFFFF_FFFF, 4'h0);
  expect_reg(address, 32'hA5C3_5A3C & held, compare_bits(offset), "no strobe");
  reg_write(address, 32'hFFFF_FFFF);
  expect_reg(address, held, compare_bits(offset), "all ones");
endtask

task automatic test_byte_strobes();
  int port = NUM_PORTS - 1;
  int entry = list_addr(port, 1, LIST_DEPTH - 1);
  apply_reset(4);

  foreach (PORT_NAMES[i]) begin
    if (port_kind(4 * i) inside {KIND_RW, KIND_LOCKED}) strobe_register(port, 4 * i);
  end

  // A list entry of the edit bank holds all of its bits
  reg_write(entry, 32'h0);
  for (int lane = 0; lane < 4; lane++) begin
    reg_write(entry, 32'hFFFF_FFFF, 4'(1 << lane));
    expect_reg(entry, (32'hFF << (8 * lane)), ENTRY_BITS, $sformatf("list entry, strobe %0d", lane));
    reg_write(entry, 32'h0);
  end
  reg_write(entry, 32'h1234_5678);
  reg_write(entry, 32'hFFFF_FFFF, 4'h0);
  expect_reg(entry, 32'h1234_5678, ENTRY_BITS, "list entry, no strobe");

  // CTRL: ENABLE lives in byte 0
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE, 4'hE);
  expect_reg(port_reg(port, REG_STATUS), MODE_DISABLED, STATUS_FLAGS, "ENABLE outside the strobes");
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE, 4'h1);
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE, STATUS_FLAGS, "ENABLE in byte 0");
  expect_reg(port_reg(port, REG_CTRL), CTRL_ENABLE, '1, "CTRL after ENABLE");

  // A counter clears on any strobe and keeps its count with none; IRQ_STATUS clears by lane
  write_params(port, 999, 0, 1, 0);
  write_change(port, 0, 0);
  reg_write(port_reg(port, REG_IRQ_ENABLE), 32'h0);
  commit(port);
  begin
    logic [31:0] status;
    wait_check_done(port, "refused commit", status);
  end
  expect_reg(port_reg(port, REG_REFUSED), 1, '1, "refused commit");
  reg_write(port_reg(port, REG_REFUSED), 32'hFFFF_FFFF, 4'h0);
  expect_reg(port_reg(port, REG_REFUSED), 1, '1, "counter written with no strobe");
  reg_write(port_reg(port, REG_REFUSED), 32'h0, 4'h8);
  expect_reg(port_reg(port, REG_REFUSED), 0, '1, "counter written in byte 3 only");
  expect_reg(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_REFUSED, CAUSES, "refused cause");
  reg_write(port_reg(port, REG_IRQ_STATUS), 32'hFFFF_FFFF, 4'hE);
  expect_reg(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_REFUSED, CAUSES, "W1C outside byte 0");
  reg_write(port_reg(port, REG_IRQ_STATUS), 32'h0, 4'hF);
  expect_reg(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_REFUSED, CAUSES, "W1C of zeros");
  reg_write(port_reg(port, REG_IRQ_STATUS), 32'hFFFF_FFFF, 4'h1);
  expect_reg(port_reg(port, REG_IRQ_STATUS), 0, '1, "W1C in byte 0");
  finish_test();
endtask

task automatic test_list_window();
  logic [31:0] earlier[LIST_DEPTH];
  gate_list list = simple_list(1000, 0, 2, 500, 8'h03);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;

  for (int port = 0; port < NUM_PORTS; port++) begin
    if (port != 0 && port != NUM_PORTS - 1) continue;

    // The running bank after reset is bank 0, on a DISABLED port and an enabled one alike
    for (int enabled = 0; enabled < 2; enabled++) begin
      if (enabled) reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
      // Entries are not reset, so these may read unknown and are compared as they are
      for (int entry = 0; entry < LIST_DEPTH; entry++) begin
        logic [31:0] later;
        reg_read(list_addr(port, 0, entry), earlier[entry]);
        expect_write(list_addr(port, 0, entry), 32'hA5A5_0000 | 32'(entry), SLVERR, "running bank entry");
        reg_read(list_addr(port, 0, entry), later);
        check(later === earlier[entry], $sformatf("running bank entry %0d read 0x%08x after a refused write, 0x%08x before",
                                                  entry, later, earlier[entry]));
      end
      for (int entry = 0; entry < LIST_DEPTH; entry++) begin
        reg_write(list_addr(port, 1, entry), {8'(entry * 37 + port), 24'(entry * 40_503 + enabled)});
      end
      for (int entry = 0; entry < LIST_DEPTH; entry++) begin
        expect_reg(list_addr(port, 1, entry), {8'(entry * 37 + port), 24'(entry * 40_503 + enabled)},
                   ENTRY_BITS, "edit bank entry");
      end
    end

    // After a swap the banks change roles
    prepare(port, list, 0, 1'b0);
    commit(port);
    wait_swap(port, SWAP_CYCLES, "first list");
    for (int entry = 0; entry < LIST_DEPTH; entry++) begin
      logic [31:0] expected = entry < list.length() ? entry_word(list.masks[entry], int'(list.intervals[entry])) :
          {8'(entry * 37 + port), 24'(entry * 40_503 + 1)};
      expect_write(list_addr(port, 1, entry), ~expected, SLVERR, "bank 1 running");
      expect_reg(list_addr(port, 1, entry), expected, ENTRY_BITS, "bank 1 running");
    end
    for (int entry = 0; entry < LIST_DEPTH; entry++) begin
      reg_write(list_addr(port, 0, entry), 32'(entry) << 3);
      expect_reg(list_addr(port, 0, entry), 32'(entry) << 3, ENTRY_BITS, "bank 0 now the edit bank");
    end
  end
  finish_test();
endtask

// Locked registers and entries refuse writes and keep their values
task automatic check_locked(input int port, input string why);
  localparam int LOCKED[7] = '{REG_EDIT_CYCLE, REG_EDIT_PHASE, REG_EDIT_LENGTH, REG_EDIT_SHIFT,
                               REG_CHANGE_SEC_LO, REG_CHANGE_SEC_HI, REG_CHANGE_NS};
  logic [31:0] value;
  foreach (LOCKED[i]) begin
    reg_read(port_reg(port, LOCKED[i]), value);
    expect_write(port_reg(port, LOCKED[i]), ~value, SLVERR, why);
    expect_write(port_reg(port, LOCKED[i]), ~value, SLVERR, {why, ", one strobe"}, 4'h1);
    expect_reg(port_reg(port, LOCKED[i]), value, '1, why);
  end
  for (int entry = 0; entry < LIST_DEPTH; entry += (LIST_DEPTH > 4 ? 7 : 1)) begin
    reg_read(list_addr(port, edit_bank(port), entry), value);
    expect_write(list_addr(port, edit_bank(port), entry), ~value, SLVERR, {why, ", edit bank entry"});
    expect_reg(list_addr(port, edit_bank(port), entry), value, '1, {why, ", edit bank entry"});
  end
endtask

task automatic check_unlocked(input int port, input string why);
  reg_write(port_reg(port, REG_EDIT_SHIFT), 32'h5);
  expect_reg(port_reg(port, REG_EDIT_SHIFT), 32'h5, '1, why);
  reg_write(port_reg(port, REG_CHANGE_NS), 32'h1234);
  expect_reg(port_reg(port, REG_CHANGE_NS), 32'h1234, '1, why);
  reg_write(list_addr(port, edit_bank(port), 0), 32'h0100_0400);
  expect_reg(list_addr(port, edit_bank(port), 0), 32'h0100_0400, ENTRY_BITS, why);
endtask

task automatic test_locks();
  int port = NUM_PORTS - 1;
  logic [31:0] status;
  gate_list list = simple_list(1000, 20, 2, 500);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  fill_bank(port, edit_bank(port), 32'h1234_5678);
  prepare(port, list, 3, 1'b1);
  commit(port);

  // In check: the commit pass alone takes about 200 cycles
  read_status(port, status);
  check(status[5] && !status[6], $sformatf("STATUS 0x%08x right after COMMIT, CHECKING expected", status));
  expect_write(port_reg(port, REG_EDIT_CYCLE), 32'd2000, SLVERR, "EDIT_CYCLE in check");
  expect_write(list_addr(port, edit_bank(port), 1), 32'h0, SLVERR, "edit bank entry in check");
  expect_write(port_reg(port, REG_CHANGE_SEC_LO), 32'h0, SLVERR, "CHANGE_SEC_LO in check");
  read_status(port, status);
  check(status[5] || status[6], $sformatf("STATUS 0x%08x, commit no longer in check or pending", status));
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 32'd1000, '1, "EDIT_CYCLE kept in check");
  expect_reg(list_addr(port, edit_bank(port), 1), entry_word(list.masks[1], 500), ENTRY_BITS,
             "entry kept in check");

  // Pending: the port is FIRST, the registers stay locked and the others stay writable
  wait_pending(port, "commit with a far change time");
  expect_reg(port_reg(port, REG_STATUS), MODE_FIRST | STATUS_PENDING, '1, "pending first list");
  check_locked(port, "pending");
  reg_write(port_reg(port, REG_SAFE_MASK), 32'h3C);
  reg_write(port_reg(port, REG_OVERHEAD), 32'h1F);
  reg_write(port_reg(port, REG_BYTE_TIME0 + 4), 32'h180);
  reg_write(port_reg(port, REG_IRQ_ENABLE), 32'h3F);
  reg_write(port_reg(port, REG_VC_PRIORITY), 32'h1);
  expect_reg(port_reg(port, REG_SAFE_MASK), 32'h3C, '1, "SAFE_MASK written while pending");
  for (int entry = 0; entry < LIST_DEPTH; entry += (LIST_DEPTH > 4 ? 9 : 1)) begin
    expect_write(list_addr(port, run_bank[port], entry), 32'h0, SLVERR, "running bank entry while pending");
  end

  // A cancel unlocks, with the contents kept
  cancel(port);
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE, '1, "after CANCEL");
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 32'd1000, '1, "EDIT_CYCLE after CANCEL");
  expect_reg(port_reg(port, REG_EDIT_PHASE), 32'd20, '1, "EDIT_PHASE after CANCEL");
  expect_reg(port_reg(port, REG_EDIT_SHIFT), 32'd3, '1, "EDIT_SHIFT after CANCEL");
  expect_reg(list_addr(port, edit_bank(port), 1), entry_word(list.masks[1], 500), ENTRY_BITS,
             "entry after CANCEL");
  check_unlocked(port, "after CANCEL");
  expect_reg(port_reg(port, REG_SWAPS), 0, '1, "no swap");
  expect_reg(port_reg(port, REG_REFUSED), 0, '1, "no refusal");
  finish_test();
endtask

task automatic test_commit_disabled();
  int port = 0;
  logic [31:0] status;
  gate_list list = simple_list(1000, 0, 2, 500);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  prepare(port, list, 0, 1'b1);
  expect_write(port_reg(port, REG_CTRL), CTRL_COMMIT, SLVERR, "COMMIT on a DISABLED port");
  expect_reg(port_reg(port, REG_STATUS), MODE_DISABLED, STATUS_FLAGS, "after COMMIT on a DISABLED port");
  expect_reg(port_reg(port, REG_CTRL), 0, '1, "CTRL after COMMIT on a DISABLED port");
  expect_reg(port_reg(port, REG_REFUSED), 0, '1, "a bus refusal is no refused commit");
  expect_reg(port_reg(port, REG_IRQ_STATUS), 0, '1, "a bus refusal sets no cause");
  check_unlocked(port, "after COMMIT on a DISABLED port");
  check_all_open("DISABLED");

  // ENABLE and COMMIT in one write enable the port and start the commit
  prepare(port, list, 0, 1'b1);
  commit(port);
  read_status(port, status);
  check((status & (STATUS_MODE | STATUS_CHECKING | STATUS_PENDING)) != MODE_DISABLED && (status[5] || status[6]),
        $sformatf("ENABLE and COMMIT to a DISABLED port: STATUS 0x%08x", status));
  wait_pending(port, "ENABLE and COMMIT in one write");
  cancel(port);

  // COMMIT with ENABLE clear on an enabled port is refused and changes nothing
  expect_write(port_reg(port, REG_CTRL), CTRL_COMMIT, SLVERR, "COMMIT clearing ENABLE");
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE, '1, "after COMMIT clearing ENABLE");
  expect_reg(port_reg(port, REG_CTRL), CTRL_ENABLE, '1, "CTRL after COMMIT clearing ENABLE");
  reg_write(port_reg(port, REG_CTRL), 0);

  // Clearing ENABLE cancels a pending commit and keeps the banks
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  prepare(port, list, 2, 1'b1);
  commit(port);
  wait_pending(port, "commit before the disable");
  reg_write(port_reg(port, REG_CTRL), 0);
  expect_reg(port_reg(port, REG_STATUS), MODE_DISABLED, STATUS_FLAGS, "disabled while pending");
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 32'd1000, '1, "EDIT_CYCLE after the disable");
  expect_reg(port_reg(port, REG_EDIT_SHIFT), 32'd2, '1, "EDIT_SHIFT after the disable");
  check_unlocked(port, "after the disable");

  // And one in check
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  prepare(port, list, 2, 1'b1);
  commit(port);
  reg_write(port_reg(port, REG_CTRL), 0);
  read_status(port, status);
  check((status & STATUS_FLAGS) == MODE_DISABLED, $sformatf("disabled in check: STATUS 0x%08x", status));
  repeat (CHECK_CYCLES) @(posedge clk);
  expect_reg(port_reg(port, REG_STATUS), MODE_DISABLED, STATUS_FLAGS, "long after the disable in check");
  expect_reg(port_reg(port, REG_SWAPS), 0, '1, "no swap after the disable");
  check_unlocked(port, "after the disable in check");
  finish_test();
endtask

task automatic test_commit_cancel();
  int port = NUM_PORTS - 1;
  logic [31:0] status;
  gate_list list = simple_list(2000, 100, 2, 700);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  fill_bank(port, edit_bank(port), 32'h0F0F_3C3C);
  prepare(port, list, 1, 1'b1);
  commit(port);

  // COMMIT alone while in check is refused
  expect_write(port_reg(port, REG_CTRL), CTRL_ENABLE | CTRL_COMMIT, SLVERR, "second COMMIT in check");
  wait_pending(port, "first commit");
  expect_write(port_reg(port, REG_CTRL), CTRL_ENABLE | CTRL_COMMIT, SLVERR, "second COMMIT while pending");
  expect_reg(port_reg(port, REG_STATUS), MODE_FIRST | STATUS_PENDING, '1,
             "still pending after the refused COMMIT");

  // COMMIT with CANCEL starts afresh
  expect_write(port_reg(port, REG_CTRL), CTRL_ENABLE | CTRL_COMMIT | CTRL_CANCEL, OKAY,
               "COMMIT with CANCEL while pending");
  read_status(port, status);
  check(status[5] && !status[6], $sformatf("STATUS 0x%08x after COMMIT with CANCEL, CHECKING expected", status));
  expect_write(port_reg(port, REG_EDIT_LENGTH), 32'd1, SLVERR, "EDIT_LENGTH after COMMIT with CANCEL");
  expect_write(port_reg(port, REG_CTRL), CTRL_ENABLE | CTRL_COMMIT | CTRL_CANCEL, OKAY,
               "COMMIT with CANCEL in check");
  wait_pending(port, "restarted commit");
  expect_reg(port_reg(port, REG_CTRL), CTRL_ENABLE, '1, "COMMIT and CANCEL read as zero");
  expect_reg(port_reg(port, REG_REFUSED), 0, '1, "no refusal");
  expect_reg(port_reg(port, REG_SWAPS), 0, '1, "no swap");
  expect_reg(port_reg(port, REG_EDIT_LENGTH), 32'd2, '1, "EDIT_LENGTH kept");
  check_locked(port, "restarted commit");
  cancel(port);
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE, STATUS_FLAGS, "after CANCEL");
  finish_test();
endtask

task automatic test_cancel_alone();
  int port = 0;
  gate_list first = simple_list(1000, 0, 2, 500, 8'h11);
  gate_list second = simple_list(2000, 0, 2, 1000, 8'h21);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;

  // Nothing to cancel, DISABLED and IDLE
  expect_write(port_reg(port, REG_CTRL), CTRL_CANCEL, OKAY, "CANCEL on a DISABLED port");
  expect_reg(port_reg(port, REG_STATUS), MODE_DISABLED, STATUS_FLAGS, "CANCEL on a DISABLED port");
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  write_params(port, 3000, 7, 3, 4);
  cancel(port);
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE, STATUS_FLAGS, "CANCEL on an IDLE port");
  expect_reg(port_reg(port, REG_CTRL), CTRL_ENABLE, '1, "CTRL after CANCEL");
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 32'd3000, '1, "EDIT_CYCLE after CANCEL");
  expect_reg(port_reg(port, REG_EDIT_LENGTH), 32'd3, '1, "EDIT_LENGTH after CANCEL");

  // Cancel of a first list, then a running list with a second one pending
  prepare(port, first, 0, 1'b1);
  commit(port);
  wait_pending(port, "first list");
  cancel(port);
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE, STATUS_FLAGS, "first list cancelled");
  prepare(port, first, 0, 1'b0);
  commit(port);
  wait_swap(port, SWAP_CYCLES, "first list");
  prepare(port, second, 1, 1'b1);
  commit(port);
  wait_pending(port, "second list");
  expect_reg(port_reg(port, REG_STATUS), MODE_RUNNING | STATUS_PENDING | STATUS_RUN_BANK,
             STATUS_FLAGS, "second list pending");
  cancel(port);
  expect_reg(port_reg(port, REG_STATUS), MODE_RUNNING | STATUS_RUN_BANK, STATUS_FLAGS,
             "second list cancelled");
  expect_reg(port_reg(port, REG_RUN_CYCLE), 32'd1000, '1, "running list kept");
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 32'd2000, '1, "edit bank kept");
  expect_reg(port_reg(port, REG_SWAPS), 1, '1, "one swap");
  check_unlocked(port, "after the cancel of the second list");
  finish_test();
endtask

// One commit that the check refuses
task automatic refuse(input int port, input longint cycle_ns, input longint phase, input int length,
                      input int expected_mode, input string why, inout int refused);
  logic [31:0] status;
  logic [31:0] earlier;
  gate_list list = simple_list(cycle_ns < 1000 ? 1000 : cycle_ns, 0, length < 1 ? 1 : length, 40);
  reg_read(port_reg(port, REG_STATUS), earlier);
  write_entries(port, list);
  write_params(port, cycle_ns, phase, length, 0);
  write_change(port, 0, 0);
  commit(port);
  wait_check_done(port, why, status);
  refused++;
  check((status & STATUS_FLAGS) == (expected_mode | (earlier & STATUS_RUN_BANK)), $sformatf(
        "%s: STATUS 0x%08x after the refusal, was 0x%08x", why, status, earlier));
  expect_reg(port_reg(port, REG_REFUSED), refused, '1, why);
  expect_reg(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_REFUSED, CAUSES, why);
  expect_reg(REG_IRQ_PORTS, 1 << port, '1, why);
  check_irq(1'b1, why);
  reg_write(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_REFUSED);
  expect_reg(port_reg(port, REG_IRQ_STATUS), 0, CAUSES, {why, ", after W1C"});
  expect_reg(REG_IRQ_PORTS, 0, '1, {why, ", after W1C"});
  check_irq(1'b0, {why, ", after W1C"});
  reg_write(port_reg(port, REG_EDIT_CYCLE), 32'(cycle_ns));
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 32'(cycle_ns), '1, {why, ", EDIT_CYCLE writable"});
endtask

// A refused commit with no interrupt checks
task automatic refuse_quiet(input int port, inout int refused);
  logic [31:0] status;
  write_params(port, 1000, 0, 0, 0);
  commit(port);
  wait_check_done(port, "N zero", status);
  refused++;
  expect_reg(port_reg(port, REG_REFUSED), refused, '1, "N zero");
endtask

// One commit that the check passes; it is cancelled once pending
task automatic accept(input int port, input gate_list list, input string why, inout int short_total);
  write_entries(port, list);
  write_params(port, list.cycle_ns, list.phase, list.length(), 0);
  write_change(port, source_sec + 100_000, 0);
  clear_causes(port);
  commit(port);
  wait_pending(port, why);
  short_total += list.short_count;
  expect_reg(port_reg(port, REG_SHORT), short_total, '1, $sformatf("%s, %0d short intervals",
                                                                    why, list.short_count));
  expect_reg(port_reg(port, REG_IRQ_STATUS), list.short_count > 0 ? 1 << CAUSE_SHORT : 0, CAUSES, why);
  cancel(port);
endtask

task automatic test_refused();
  int refused = 0;
  int short_total = 0;
  int port = NUM_PORTS - 1;
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  reg_write(port_reg(port, REG_IRQ_ENABLE), 1 << CAUSE_REFUSED);

  refuse(port, 999, 0, 1, MODE_IDLE, "C below 1 us", refused);
  refuse(port, 0, 0, 1, MODE_IDLE, "C zero", refused);
  refuse(port, 1_000_000_001, 0, 1, MODE_IDLE, "C above 1 s", refused);
  refuse(port, 30'h3FFF_FFFF, 0, 1, MODE_IDLE, "C at its largest", refused);
  refuse(port, 1000, 1000, 1, MODE_IDLE, "P equal to C", refused);
  refuse(port, 125_000, 200_000, 1, MODE_IDLE, "P above C", refused);
  refuse(port, 1000, 0, 0, MODE_IDLE, "N zero", refused);
  refuse(port, 1000, 0, LIST_DEPTH + 1, MODE_IDLE, "N above LIST_DEPTH", refused);
  refuse(port, 1000, 0, 127, MODE_IDLE, "N at its largest", refused);
  refuse(port, 1024, 0, 1, MODE_IDLE, "C of 1,024 ns", refused);
  refuse(port, 3000, 0, 1, MODE_IDLE, "C of 3 us", refused);
  refuse(port, 999_999_999, 5, 1, MODE_IDLE, "C one below 1 s", refused);
  expect_reg(port_reg(port, REG_SWAPS), 0, '1, "no swap after refusals");

  // irq is registered: high in the cycle after the enabling write's bvalid, low in the
  // cycle after the clearing write's bvalid. The ring is read a cycle later, because it is
  // written on the same falling edge.
  reg_write(port_reg(port, REG_IRQ_ENABLE), 0);
  refuse_quiet(port, refused);
  reg_write(port_reg(port, REG_IRQ_ENABLE), 1 << CAUSE_REFUSED);
  repeat (2) @(negedge clk);
  check(irq_ring[u_axi.b_cycle%64] == 1'b0 && irq_ring[(u_axi.b_cycle+1)%64] == 1'b1, $sformatf(
        "irq %0d in the bvalid cycle of IRQ_ENABLE and %0d in the next, 0 and 1 expected",
        irq_ring[u_axi.b_cycle%64], irq_ring[(u_axi.b_cycle+1)%64]));
  reg_write(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_REFUSED);
  repeat (2) @(negedge clk);
  check(irq_ring[u_axi.b_cycle%64] == 1'b1 && irq_ring[(u_axi.b_cycle+1)%64] == 1'b0, $sformatf(
        "irq %0d in the bvalid cycle of the W1C and %0d in the next, 1 and 0 expected",
        irq_ring[u_axi.b_cycle%64], irq_ring[(u_axi.b_cycle+1)%64]));

  // The edges of the range pass
  accept(port, simple_list(1000, 999, LIST_DEPTH, 40), "C of 1 us, P = C - 1, N = LIST_DEPTH",
         short_total);
  accept(port, simple_list(1_000_000_000, 0, 1, 1000), "C of 1 s", short_total);
  accept(port, simple_list(15_625_000, 15_624_999, 2, 7_000_000), "C of 15.625 ms", short_total);
  expect_reg(port_reg(port, REG_REFUSED), refused, '1, "passed commits");

  // A refusal on a running port leaves the list running
  begin
    gate_list list = simple_list(2000, 0, 2, 1000);
    prepare(port, list, 0, 1'b0);
    commit(port);
    wait_swap(port, SWAP_CYCLES, "list before the refusal");
  end
  clear_causes(port);
  refuse(port, 1000, 2000, 2, MODE_RUNNING, "P above C on a running port", refused);
  expect_reg(port_reg(port, REG_RUN_CYCLE), 2000, '1, "running list after the refusal");
  expect_reg(port_reg(port, REG_RUN_LENGTH), 2, '1, "running list after the refusal");
  expect_reg(port_reg(port, REG_SWAPS), 1, '1, "one swap");

  // Port 0 stays out of it
  expect_reg(port_reg(0, REG_REFUSED), 0, '1, "port 0");
  finish_test();
endtask

task automatic test_short();
  int port = 0;
  int short_total = 0;
  gate_list list;
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);

  // The two examples of the list rules
  if (LIST_DEPTH >= 40) begin
    list = simple_list(1000, 0, 8, 130);
    check(list.started == 8 && list.lengths[7] == 90 && list.short_count == 0,
          "model: eight entries of 130 ns");
    accept(port, list, "eight entries of 130 ns", short_total);
    list = new(1000, 0);
    for (int k = 0; k < 40; k++) list.add(8'(k), k % 2 ? 39 : 32);
    list.build();
    check(list.started == 28 && list.lengths[27] == 45 && list.short_count == 1,
          "model: 32 and 39 ns alternating");
    accept(port, list, "32 and 39 ns alternating", short_total);
  end

  // Lengthened entries, an entry not started, and one skipped by the cut
  list = new(1000, 0);
  list.add(8'h1, 5);
  list.add(8'h2, 31);
  list.add(8'h3, 32);
  list.add(8'h4, 900);
  list.build();
  check(list.short_count == 2, "model: two lengthened entries");
  accept(port, list, "5, 31, 32 and 900 ns", short_total);
  list = new(1000, 0);
  list.add(8'h1, 40);
  list.add(8'h2, 945);
  list.add(8'h3, 100);
  list.build();
  check(list.short_count == 1 && list.started == 2, "model: an entry not started");
  accept(port, list, "40, 945 and 100 ns", short_total);
  list = new(1000, 0);
  list.add(8'h1, 10);
  list.add(8'h2, 100);
  list.add(8'h3, 850);
  list.add(8'h4, 20);
  list.build();
  check(list.short_count == 2 && list.started == 3, "model: lengthened and not started");
  accept(port, list, "10, 100, 850 and 20 ns", short_total);
  list = new(2000, 0);
  list.add(8'h1, 2000);
  list.add(8'h2, 10);
  list.build();
  check(list.short_count == 0 && list.started == 1, "model: cut list");
  accept(port, list, "2000 and 10 ns", short_total);

  // A last entry below 32 ns counts although it runs to the cycle end
  list = new(1000, 0);
  list.add(8'h1, 40);
  list.add(8'h2, 10);
  list.build();
  check(list.short_count == 1 && list.started == 2 && list.lengths[1] == 960, "model: short last entry");
  accept(port, list, "40 and 10 ns", short_total);
  list = new(1000, 0);
  list.add(8'h1, 950);
  list.add(8'h2, 10);
  list.add(8'h3, 100);
  list.build();
  check(list.short_count == 2 && list.started == 2, "model: short entry that ends the list");
  accept(port, list, "950, 10 and 100 ns", short_total);

  // The counter clears on a write
  reg_write(port_reg(port, REG_SHORT), 0);
  expect_reg(port_reg(port, REG_SHORT), 0, '1, "SHORT after a clear");
  finish_test();
endtask

// A jump on a running port, through SAFE_ANCHOR back to RUNNING
task automatic ride_jump(input int port, input int length);
  logic [31:0] status;
  jump_length = length;
  jump_requests++;
  wait_status(port, STATUS_MODE, MODE_SAFE_ANCHOR, 200, "jump", status);
  wait_status(port, STATUS_MODE, MODE_RUNNING, SWAP_CYCLES, "resumption after a jump", status);
endtask

task automatic test_counter_clear();
  int port = 0;
  int refused = 0;
  gate_list list = simple_list(1000, 0, 2, 500);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  reg_write(port_reg(port, REG_IRQ_ENABLE), 1 << CAUSE_REFUSED);

  for (int i = 0; i < 3; i++) refuse(port, 1000, 0, 0, MODE_IDLE, "N zero", refused);
  reg_write(port_reg(port, REG_REFUSED), 32'hFFFF_FFFF, 4'h0);
  expect_reg(port_reg(port, REG_REFUSED), 3, '1, "REFUSED written with no strobe");
  reg_write(port_reg(port, REG_REFUSED), 32'h1234_5678, 4'h2);
  expect_reg(port_reg(port, REG_REFUSED), 0, '1, "REFUSED cleared");

  // A swap, a jump, and the counters that idle queues never move
  prepare(port, list, 0, 1'b0);
  commit(port);
  wait_swap(port, SWAP_CYCLES, "list");
  expect_reg(port_reg(port, REG_SWAPS), 1, '1, "one swap");
  ride_jump(port, 30);
  expect_reg(port_reg(port, REG_JUMPS), 1, '1, "one jump");
  for (int offset = REG_DROPS; offset <= REG_SHORT; offset += 4) begin
    reg_write(port_reg(port, offset), 32'h0, 4'h1);
    expect_reg(port_reg(port, offset), 0, '1, "counter cleared");
  end
  for (int vc = 0; vc < NUM_VCS; vc++) begin
    reg_write(port_reg(port, REG_GRANTS0 + 4 * vc), 32'hFFFF_FFFF);
    expect_reg(port_reg(port, REG_GRANTS0 + 4 * vc), 0, '1, "GRANTS cleared");
  end
  finish_test();
endtask

// Gate outputs against the running list, L = 4 cycles after each bus sample
localparam int GATE_LATENCY = 4;

task automatic follow_list(input int port, input gate_list list, input int cycles, input string why);
  longint history[GATE_LATENCY + 1];
  int wrong = 0;
  int seen[logic [7:0]];
  for (int i = 0; i <= GATE_LATENCY; i++) begin
    @(negedge clk);
    for (int j = GATE_LATENCY; j > 0; j--) history[j] = history[j-1];
    history[0] = longint'(time_ns);
  end
  repeat (cycles) begin
    logic [NUM_VCS-1:0] expected;
    @(negedge clk);
    for (int j = GATE_LATENCY; j > 0; j--) history[j] = history[j-1];
    history[0] = longint'(time_ns);
    expected = NUM_VCS'(list.mask_at(history[GATE_LATENCY]));
    seen[list.mask_at(history[GATE_LATENCY])] = 1;
    if (gate_mask[port] != expected) begin
      wrong++;
      if (wrong <= 5) begin
        $error("cycle %0d: %s: gate_mask[%0d] %b, expected %b for %0d ns four samples before", cycle,
               why, port, gate_mask[port], expected, history[GATE_LATENCY]);
      end
    end
  end
  check(wrong == 0, $sformatf("%s: %0d of %0d cycles with the wrong gate mask", why, wrong, cycles));
  check(seen.num() == list.started, $sformatf("%s: %0d of %0d entries ran", why, seen.num(), list.started));
endtask

task automatic test_run_after_swap();
  int port = NUM_PORTS - 1;
  logic [31:0] status;
  gate_list first = new(1000, 100);
  gate_list second = new(2000, 0);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  first.add(8'h11, 300);
  first.add(8'h22, 300);
  first.add(8'h44, 400);
  first.build();
  second.add(8'h01, 1500);
  second.add(8'h02, 400);
  second.build();
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);

  // First swap
  prepare(port, first, 2, 1'b0);
  commit(port);
  wait_swap(port, SWAP_CYCLES, "first list");
  expect_reg(port_reg(port, REG_RUN_CYCLE), 1000, '1, "after the first swap");
  expect_reg(port_reg(port, REG_RUN_PHASE), 100, '1, "after the first swap");
  expect_reg(port_reg(port, REG_RUN_LENGTH), 3, '1, "after the first swap");
  expect_reg(port_reg(port, REG_RUN_SHIFT), 2, '1, "after the first swap");
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 0, '1, "edit bank after the first swap");
  expect_reg(port_reg(port, REG_EDIT_PHASE), 0, '1, "edit bank after the first swap");
  expect_reg(port_reg(port, REG_EDIT_LENGTH), 0, '1, "edit bank after the first swap");
  expect_reg(port_reg(port, REG_EDIT_SHIFT), 0, '1, "edit bank after the first swap");
  expect_reg(port_reg(port, REG_SWAPS), 1, '1, "after the first swap");
  expect_reg(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_SWAP, CAUSES, "after the first swap");
  read_status(port, status);
  check(status[13:8] < 3, $sformatf("STATUS.ENTRY %0d of a three-entry list", status[13:8]));
  follow_list(port, first, 1500, "first list");

  // Second swap, from bank 0
  clear_causes(port);
  prepare(port, second, 1, 1'b0);
  commit(port);
  wait_swap(port, SWAP_CYCLES, "second list");
  expect_reg(port_reg(port, REG_STATUS), MODE_RUNNING, STATUS_FLAGS, "after the second swap");
  expect_reg(port_reg(port, REG_RUN_CYCLE), 2000, '1, "after the second swap");
  expect_reg(port_reg(port, REG_RUN_PHASE), 0, '1, "after the second swap");
  expect_reg(port_reg(port, REG_RUN_LENGTH), 2, '1, "after the second swap");
  expect_reg(port_reg(port, REG_RUN_SHIFT), 1, '1, "after the second swap");
  expect_reg(port_reg(port, REG_EDIT_CYCLE), 1000, '1, "edit bank after the second swap");
  expect_reg(port_reg(port, REG_EDIT_PHASE), 100, '1, "edit bank after the second swap");
  expect_reg(port_reg(port, REG_EDIT_LENGTH), 3, '1, "edit bank after the second swap");
  expect_reg(port_reg(port, REG_EDIT_SHIFT), 2, '1, "edit bank after the second swap");
  expect_reg(port_reg(port, REG_SWAPS), 2, '1, "after the second swap");
  expect_reg(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_SWAP, CAUSES, "after the second swap");
  expect_write(list_addr(port, 0, 0), 32'h0, SLVERR, "bank 0 running again");
  reg_write(list_addr(port, 1, 0), 32'h0F00_0100);
  follow_list(port, second, 2500, "second list");
  finish_test();
endtask

// Bus samples and one port's gates, one entry per cycle
bit rec_valid[$];
longint rec_ns[$];
logic [NUM_VCS-1:0] rec_gate[$];

task automatic record_gates(input int port, input int cycles);
  rec_valid.delete();
  rec_ns.delete();
  rec_gate.delete();
  repeat (cycles) begin
    @(negedge clk);
    rec_valid.push_back(time_valid);
    rec_ns.push_back(longint'(time_ns));
    rec_gate.push_back(gate_mask[port]);
  end
endtask

// The list up to L cycles after the first jump sample, SAFE_MASK from then on, and entry 0
// of the list L cycles after the first sample at or past a grid start
function automatic void check_jump_gates(gate_list list, logic [7:0] safe);
  int first = -1;
  int resumed = -1;
  for (int i = 0; i < rec_valid.size(); i++) begin
    if (!rec_valid[i]) begin
      first = i;
      break;
    end
  end
  check(first > GATE_LATENCY && first + GATE_LATENCY < rec_gate.size(), $sformatf(
        "jump sample at record index %0d", first));
  if (first <= GATE_LATENCY || first + GATE_LATENCY >= rec_gate.size()) return;
  check(rec_gate[first+GATE_LATENCY-1] == NUM_VCS'(list.mask_at(rec_ns[first-1])), $sformatf(
        "gate %b L - 1 cycles after the jump sample, list mask %b expected",
        rec_gate[first+GATE_LATENCY-1], NUM_VCS'(list.mask_at(rec_ns[first-1]))));
  check(rec_gate[first+GATE_LATENCY] == NUM_VCS'(safe), $sformatf(
        "gate %b L cycles after the jump sample, SAFE_MASK %b expected", rec_gate[first+GATE_LATENCY],
        NUM_VCS'(safe)));
  for (int i = first + GATE_LATENCY; i < rec_gate.size(); i++) begin
    if (rec_gate[i] != NUM_VCS'(safe)) begin
      resumed = i;
      break;
    end
  end
  check(resumed > 0, "no resumption after the jump");
  if (resumed < 0) return;
  check(rec_gate[resumed] == NUM_VCS'(list.masks[0]), $sformatf(
        "resumed with gate %b, entry 0 mask %b expected", rec_gate[resumed], NUM_VCS'(list.masks[0])));
  check(list.offset_of(rec_ns[resumed-GATE_LATENCY]) < 8 && list.offset_of(
        rec_ns[resumed-GATE_LATENCY-1]) >= list.cycle_ns - 8, $sformatf(
        "resumption L cycles after samples at %0d and %0d ns of the cycle, a grid start expected between",
        list.offset_of(rec_ns[resumed-GATE_LATENCY-1]), list.offset_of(rec_ns[resumed-GATE_LATENCY])));
  $display("jump at record index %0d, SAFE_MASK until %0d, resumed at a grid start", first, resumed);
endfunction

task automatic test_status_fields();
  int port = 0;
  logic [31:0] status;
  logic [7:0] safe = 8'hA5;
  bit saw_anchor = 1'b0;
  bit saw_ready = 1'b0;
  longint start;
  gate_list list = new(100_000, 0);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;
  list.add(8'h0F, 50_000);
  list.add(8'hF0, 50_000);
  list.build();
  expect_reg(port_reg(port, REG_STATUS), 0, '1, "DISABLED");
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE, '1, "IDLE");
  reg_write(port_reg(port, REG_SAFE_MASK), 32'(safe));
  reg_write(port_reg(port, REG_IRQ_ENABLE), 1 << CAUSE_JUMP);

  // A jump on an IDLE port is ignored
  jump_length = 5;
  jump_requests++;
  repeat (1000) @(posedge clk);
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE, '1, "IDLE after a jump");
  expect_reg(port_reg(port, REG_JUMPS), 0, '1, "IDLE ignores jumps");

  prepare(port, list, 0, 1'b0);
  commit(port);
  read_status(port, status);
  check((status & (STATUS_CHECKING | STATUS_PENDING | STATUS_RUN_BANK)) == STATUS_CHECKING,
        $sformatf("STATUS 0x%08x right after COMMIT", status));
  wait_pending(port, "first list");
  expect_reg(port_reg(port, REG_STATUS), MODE_FIRST | STATUS_PENDING, STATUS_FLAGS, "FIRST");
  wait_swap(port, 80_000, "first list");
  read_status(port, status);
  check(status[13:8] == list.entry_at(longint'(time_ns)) || status[13:8] == list.entry_at(
        longint'(time_ns) - 20), $sformatf("STATUS.ENTRY %0d at %0d ns", status[13:8], time_ns));

  // A jump of 40 samples: SAFE_ANCHOR while it lasts, SAFE_READY, then RUNNING again
  clear_causes(port);
  jump_length = 40;
  fork
    record_gates(port, 75_000);
    begin
      repeat (20) @(negedge clk);
      jump_requests++;
      start = cycle;
      do begin
        read_status(port, status);
        if (status[2:0] == MODE_SAFE_ANCHOR) saw_anchor = 1'b1;
        if (status[2:0] == MODE_SAFE_READY) saw_ready = 1'b1;
        if (status[2:0] != MODE_RUNNING) begin
          check(status[13:8] == 0, $sformatf("STATUS.ENTRY %0d in mode %0d", status[13:8], status[2:0]));
        end
      end while (!(saw_anchor && status[2:0] == MODE_RUNNING) && cycle - start < 75_000);
    end
  join
  check(saw_anchor && saw_ready, $sformatf("modes after a jump: SAFE_ANCHOR %0d, SAFE_READY %0d",
                                           saw_anchor, saw_ready));
  check_jump_gates(list, safe);
  expect_reg(port_reg(port, REG_STATUS), MODE_RUNNING | STATUS_RUN_BANK, STATUS_FLAGS, "resumed");
  expect_reg(port_reg(port, REG_JUMPS), 1, '1, "one run of jump samples");
  expect_reg(port_reg(port, REG_IRQ_STATUS), 1 << CAUSE_JUMP, CAUSES, "JUMP cause");
  check_irq(1'b1, "JUMP enabled");

  // Disable: DISABLED, all gates open within four cycles of bvalid
  reg_write(port_reg(port, REG_CTRL), 0);
  repeat (3) @(negedge clk);
  check_gates(ALL_OPEN, port, "four cycles after the disable");
  expect_reg(port_reg(port, REG_STATUS), MODE_DISABLED | STATUS_RUN_BANK, '1, "disabled");
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  expect_reg(port_reg(port, REG_STATUS), MODE_IDLE | STATUS_RUN_BANK, '1, "enabled again");
  finish_test();
endtask

task automatic test_first_cycle();
  int aw_edges;
  int w_edges;
  int ar_edges;
  logic [1:0] write_resp;
  logic [31:0] read_data;
  logic [1:0] read_resp;
  min_checks = 5;
  apply_reset(4);
  reg_write(port_reg(0, REG_SAFE_MASK), 32'hFF);
  apply_reset(6);
  u_axi.present_write(port_reg(0, REG_SAFE_MASK), 32'h5A);
  u_axi.present_read(REG_ID);
  @(negedge clk);
  check(s_axi_awready && s_axi_wready && s_axi_arready, $sformatf(
        "first cycle after release: awready %0d wready %0d arready %0d", s_axi_awready, s_axi_wready,
        s_axi_arready));
  u_axi.complete(1'b1, 1'b1, aw_edges, w_edges, ar_edges, write_resp, read_data, read_resp);
  check(aw_edges == 1 && w_edges == 1 && ar_edges == 1, $sformatf(
        "requests of the first cycle taken after %0d, %0d and %0d edges", aw_edges, w_edges, ar_edges));
  check(write_resp == OKAY && read_resp == OKAY && read_data == ID_VALUE, $sformatf(
        "first cycle: write %0d, read %0d of 0x%08x", write_resp, read_resp, read_data));
  expect_reg(port_reg(0, REG_SAFE_MASK), 32'h5A, '1, "written in the first cycle");
  finish_test();
endtask

// Reset with rst_n falling between clock edges
task automatic reset_between_edges(input int cycles);
  @(negedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
  foreach (run_bank[p]) run_bank[p] = 0;
endtask

task automatic test_reset_mid_commit();
  int port = NUM_PORTS - 1;
  logic [31:0] data;
  logic [1:0] resp;
  gate_list list = simple_list(1000, 0, 2, 500);
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;

  // In check
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  prepare(port, list, 1, 1'b1);
  commit(port);
  reset_between_edges(5);
  check_reset_registers("reset during the check");
  check_all_open("after the reset during the check");

  // Pending, with a read response held back at the moment of the reset
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  prepare(port, list, 1, 1'b1);
  commit(port);
  wait_pending(port, "before the reset");
  u_axi.r_delay = 1000;
  fork
    u_axi.read(port_reg(port, REG_STATUS), data, resp);
  join_none
  while (!s_axi_rvalid) @(negedge clk);
  repeat (3) @(negedge clk);
  rst_n <= 1'b0;
  disable fork;
  u_axi.r_delay = 0;
  u_axi.abandon();
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
  check_reset_registers("reset while pending");

  // The block runs a commit to its swap afterwards
  reg_write(port_reg(port, REG_CTRL), CTRL_ENABLE);
  prepare(port, list, 1, 1'b0);
  commit(port);
  wait_swap(port, SWAP_CYCLES, "commit after the resets");
  expect_reg(port_reg(port, REG_SWAPS), 1, '1, "commit after the resets");
  finish_test();
endtask

task automatic test_bus_backpressure();
  int port = 0;
  apply_reset(4);
  for (int round = 0; round < 12; round++) begin
    logic [31:0] value = 32'(round * 32'h0101_0101 + 32'h10);
    u_axi.b_delay = round % 4;
    u_axi.r_delay = (round * 3) % 5;
    u_axi.w_lag = round % 5 - 2;
    reg_write(port_reg(port, REG_OVERHEAD), value);
    reg_write(port_reg(NUM_PORTS - 1, REG_SAFE_MASK) + round % 4, value);
    expect_reg(port_reg(port, REG_OVERHEAD) + 3 - round % 4, value & 32'hFFFF, '1, "OVERHEAD");
    expect_reg(port_reg(NUM_PORTS - 1, REG_SAFE_MASK), value & 32'hFF, '1, "SAFE_MASK");
    expect_read(REG_ID, ID_VALUE, '1, OKAY, "ID under back-pressure");
    check(u_axi.r_cycle - u_axi.ar_cycle >= 3, $sformatf("rvalid %0d cycles after the AR handshake",
                                                         u_axi.r_cycle - u_axi.ar_cycle));
    expect_read('h3FFC, 0, 0, SLVERR, "unmapped under back-pressure");
    expect_write('h3FF8, value, SLVERR, "unmapped under back-pressure");
  end
  u_axi.b_delay = 0;
  u_axi.r_delay = 0;
  u_axi.w_lag = 0;
  finish_test();
endtask

initial begin
  string name;
  if (!$value$plusargs("test=%s", name)) name = "reset_values";
  $display("test %s, NUM_PORTS %0d, NUM_VCS %0d, LIST_DEPTH %0d", name, NUM_PORTS, NUM_VCS,
           LIST_DEPTH);
  case (name)
    "list_race": test_list_race();
    "commit_races": test_commit_races();
    "commit_at_swap": test_commit_at_swap();
    "reset_values": test_reset_values();
    "axi_back_to_back": test_axi_back_to_back();
    "id_sizes": test_id_sizes();
    "ro_unmapped": test_ro_unmapped();
    "byte_strobes": test_byte_strobes();
    "list_window": test_list_window();
    "locks": test_locks();
    "commit_disabled": test_commit_disabled();
    "commit_cancel": test_commit_cancel();
    "cancel_alone": test_cancel_alone();
    "refused": test_refused();
    "short": test_short();
    "counter_clear": test_counter_clear();
    "run_after_swap": test_run_after_swap();
    "status_fields": test_status_fields();
    "first_cycle": test_first_cycle();
    "reset_mid_commit": test_reset_mid_commit();
    "bus_backpressure": test_bus_backpressure();
    default: begin
      $display("TEST FAILED");
      $fatal(1, "unknown test %s", name);
    end
  endcase
end
