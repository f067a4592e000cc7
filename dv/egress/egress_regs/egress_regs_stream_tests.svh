// Back-to-back AXI4-Lite streams against the register model of tb_egress_regs

// Expected contents by word address, the bits a read is compared on, and the response
logic [31:0] stream_model[int];
logic [31:0] stream_mask[int];

function automatic logic [31:0] strobe_bits(input logic [3:0] strobes);
  logic [31:0] bits = '0;
  for (int lane = 0; lane < 4; lane++) if (strobes[lane]) bits[8*lane+:8] = 8'hFF;
  return bits;
endfunction

function automatic bit is_list_entry(input int address);
  return address >= LIST_WINDOW && decode(address) == 1;
endfunction

// The response a write gets on DISABLED ports, where nothing is locked and bank 0 runs
function automatic logic [1:0] stream_write_resp(input int address);
  int word = address & ~3;
  if (decode(word) != 1) return SLVERR;
  if (word < PORT_BLOCK) return SLVERR;
  if (word < LIST_WINDOW) begin
    kind_e kind = port_kind(word % 'h100);
    return (kind == KIND_RO) ? SLVERR : OKAY;
  end
  return ((word / 'h100) % 2 == 0) ? SLVERR : OKAY;
endfunction

// Register model of one write, in the order the slave takes them
function automatic void stream_apply(input int address, input logic [31:0] data,
                                     input logic [3:0] strobes);
  int word = address & ~3;
  logic [31:0] lanes = strobe_bits(strobes);
  if (stream_write_resp(word) != OKAY || strobes == 4'h0) return;
  if (!stream_model.exists(word)) stream_model[word] = '0;
  if (is_list_entry(word)) begin
    stream_model[word] = (stream_model[word] & ~lanes) | (data & lanes);
    if (strobes == 4'hF) stream_mask[word] = ENTRY_BITS;
  end else begin
    int offset = word % 'h100;
    stream_model[word] = ((stream_model[word] & ~lanes) | (data & lanes)) & held_bits(offset);
    stream_mask[word] = '1;
  end
endfunction

// Queues a write and applies it to the model
function automatic void queue_write(input int address, input logic [31:0] data,
                                    input logic [3:0] strobes);
  u_axi.stream_write_addr.push_back(address);
  u_axi.stream_write_data.push_back(data);
  u_axi.stream_write_strb.push_back(strobes);
  stream_apply(address, data, strobes);
endfunction

function automatic void clear_streams();
  u_axi.stream_read_addr.delete();
  u_axi.stream_write_addr.delete();
  u_axi.stream_write_data.delete();
  u_axi.stream_write_strb.delete();
endfunction

// The responses of the last stream against the model: write responses, read responses
// and data, and the three-cycle minimum of a register read
function automatic void check_stream(input string why, input logic [1:0] write_resp[$]);
  check(u_axi.stream_errors == 0, $sformatf("%s: %0d AXI order errors", why, u_axi.stream_errors));
  foreach (u_axi.stream_write_addr[i]) begin
    check(u_axi.stream_write_resp[i] == write_resp[i], $sformatf(
          "%s: write %0d to %s answered %0d, expected %0d", why, i, reg_name(
          u_axi.stream_write_addr[i]), u_axi.stream_write_resp[i], write_resp[i]));
  end
  foreach (u_axi.stream_read_addr[i]) begin
    int word = u_axi.stream_read_addr[i] & ~3;
    logic [1:0] expected_resp = decode(word) == 1 ? OKAY : SLVERR;
    check(u_axi.stream_read_resp[i] == expected_resp, $sformatf(
          "%s: read %0d of %s answered %0d, expected %0d", why, i, reg_name(word),
          u_axi.stream_read_resp[i], expected_resp));
    if (expected_resp == OKAY && stream_mask.exists(word)) begin
      check((u_axi.stream_read_data[i] & stream_mask[word]) == (stream_model[word] & stream_mask[word]),
            $sformatf("%s: read %0d of %s gave 0x%08x, model 0x%08x under 0x%08x", why, i,
                      reg_name(word), u_axi.stream_read_data[i], stream_model[word],
                      stream_mask[word]));
    end
    if (decode(word) == 1 && !is_list_entry(word)) begin
      check(u_axi.stream_r_cycle[i] - u_axi.stream_ar_cycle[i] >= 3, $sformatf(
            "%s: read %0d of %s answered %0d cycles after its AR handshake", why, i,
            reg_name(word), u_axi.stream_r_cycle[i] - u_axi.stream_ar_cycle[i]));
    end
  end
endfunction

task automatic test_axi_back_to_back();
  localparam int RW_OFFSETS[15] = '{
      REG_SAFE_MASK, REG_VC_PRIORITY, REG_OVERHEAD, REG_BYTE_TIME0, REG_BYTE_TIME0 + 4,
      REG_BYTE_TIME0 + 8, REG_BYTE_TIME0 + 12, REG_IRQ_ENABLE, REG_EDIT_CYCLE, REG_EDIT_PHASE,
      REG_EDIT_LENGTH, REG_EDIT_SHIFT, REG_CHANGE_SEC_LO, REG_CHANGE_SEC_HI, REG_CHANGE_NS
  };
  int entries = LIST_DEPTH < 8 ? LIST_DEPTH : 8;
  int group_a[$];
  int group_b[$];
  int everything[$];
  logic [1:0] write_resp[$];
  min_checks = 200;
  apply_reset(4);
  foreach (run_bank[p]) run_bank[p] = 0;

  // Reset values of the registers the streams write, and the constants
  stream_model.delete();
  stream_mask.delete();
  stream_model[REG_ID] = ID_VALUE;
  stream_mask[REG_ID] = '1;
  stream_model[REG_SIZES] = SIZES_VALUE;
  stream_mask[REG_SIZES] = '1;
  stream_model[REG_IRQ_PORTS] = 0;
  stream_mask[REG_IRQ_PORTS] = '1;
  for (int port = 0; port < NUM_PORTS; port++) begin
    foreach (RW_OFFSETS[i]) begin
      stream_model[port_reg(port, RW_OFFSETS[i])] = 0;
      stream_mask[port_reg(port, RW_OFFSETS[i])] = '1;
    end
    stream_model[port_reg(port, REG_STATUS)] = 0;
    stream_mask[port_reg(port, REG_STATUS)] = '1;
    stream_model[port_reg(port, REG_RUN_CYCLE)] = 0;
    stream_mask[port_reg(port, REG_RUN_CYCLE)] = '1;
  end

  // Odd ports' registers and the edit-bank entries of even ports in group A, the rest in B
  for (int port = 0; port < NUM_PORTS; port++) begin
    foreach (RW_OFFSETS[i]) begin
      if (port % 2) group_a.push_back(port_reg(port, RW_OFFSETS[i]));
      else group_b.push_back(port_reg(port, RW_OFFSETS[i]));
    end
    for (int entry = 0; entry < entries; entry++) begin
      if (port % 2) group_b.push_back(list_addr(port, 1, entry));
      else group_a.push_back(list_addr(port, 1, entry));
    end
    if (LIST_DEPTH > entries) group_a.push_back(list_addr(port, 1, LIST_DEPTH - 1));
  end
  everything = {group_a, group_b};

  // Writes alone: every register and entry, then refused and unmapped writes in between
  clear_streams();
  foreach (everything[i]) queue_write(everything[i], $urandom, 4'hF);
  for (int port = 0; port < NUM_PORTS; port++) begin
    queue_write(port_reg(port, REG_STATUS), $urandom, 4'hF);
    queue_write(list_addr(port, 0, port % entries), $urandom, 4'hF);
    queue_write(port_reg(port, 'h58), $urandom, 4'hF);
    queue_write(port_reg(port, REG_RUN_CYCLE) + 2, $urandom, 4'h3);
    queue_write(everything[$urandom_range(0, everything.size() - 1)], $urandom, 4'(1 << (port % 4)));
  end
  queue_write(REG_ID, 32'h1, 4'hF);
  queue_write('h3FFC, 32'h2, 4'hF);
  write_resp.delete();
  foreach (u_axi.stream_write_addr[i]) write_resp.push_back(stream_write_resp(u_axi.stream_write_addr[i]));
  u_axi.stream();
  check_stream("writes back to back", write_resp);

  // Reads alone: everything, the constants and unmapped words, in a shuffled order
  clear_streams();
  foreach (everything[i]) u_axi.stream_read_addr.push_back(everything[i]);
  for (int port = 0; port < NUM_PORTS; port++) begin
    u_axi.stream_read_addr.push_back(port_reg(port, REG_STATUS));
    u_axi.stream_read_addr.push_back(port_reg(port, REG_RUN_CYCLE) + 1);
    u_axi.stream_read_addr.push_back(port_reg(port, 'h5C));
  end
  u_axi.stream_read_addr.push_back(REG_ID);
  u_axi.stream_read_addr.push_back(REG_SIZES + 3);
  u_axi.stream_read_addr.push_back(REG_IRQ_PORTS);
  u_axi.stream_read_addr.push_back('h000C);
  u_axi.stream_read_addr.shuffle();
  write_resp.delete();
  u_axi.stream();
  check_stream("reads back to back", write_resp);

  // Both at once: group B written, with lane strobes on some words, while group A is read
  clear_streams();
  foreach (group_b[i]) queue_write(group_b[i], $urandom, (i % 3 == 0) ? 4'(1 + i % 15) : 4'hF);
  foreach (group_a[i]) u_axi.stream_read_addr.push_back(group_a[i]);
  for (int i = 0; i < 3; i++) u_axi.stream_read_addr.push_back(REG_ID);
  write_resp.delete();
  foreach (u_axi.stream_write_addr[i]) write_resp.push_back(stream_write_resp(u_axi.stream_write_addr[i]));
  u_axi.stream();
  check_stream("reads and writes back to back", write_resp);

  // And every word read back once more
  clear_streams();
  foreach (everything[i]) u_axi.stream_read_addr.push_back(everything[i]);
  u_axi.stream_read_addr.shuffle();
  write_resp.delete();
  u_axi.stream();
  check_stream("read back after the mixed streams", write_resp);
  finish_test();
endtask
