// Write decode, the read-write words, the staged low words and the command pulses.
// We decode the address while it is captured at the AW handshake and keep it as a one-hot
// block and offset, so the apply cycle only ANDs the held decode with the write enable.
// Every write, strobe and clear takes effect on the edge that ends the apply cycle. The
// blocks of ports that a smaller build leaves out decode as usual and store nothing.
module dnd_regs_write
  import dnd_pkg::*;
  import dnd_regs_pkg::*;
#(
    // The build's own port count overrides the package's shipped count on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS  = dnd_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter int AXI_ADDR_W = 12
) (
    input logic clk,
    input logic rst,

    // Address capture
    input logic                  wr_capture,
    input logic [AXI_ADDR_W-1:2] wr_capture_word,

    // Apply
    input  logic               wr_apply,
    input  data_t              wr_data,
    input  logic  [STRB_W-1:0] wr_strb,
    input  logic               step_busy,
    output logic               wr_error,

    // Register contents
    output data_t     [               GLOBAL_RW-1:0]              global_words,
    output data_t     [               NUM_PORTS-1:0][PORT_RW-1:0] port_words,
    output data_t                                                 free_low,
    output logic      [              UPD_FRAC_W-1:0]              upd_frac,
    output logic                                                  step_req,
    output logic                                                  pbo_clear,
    output irq_word_t                                             irq_clear,
    output logic      [counter_total(NUM_PORTS)-1:0]              counter_clear
);

  typedef struct packed {
    logic [DATA_W-3:0] reserved;
    logic              pbo_clear;
    logic              counter_clear;
  } command_word_t;

  localparam int COUNTERS = counter_total(NUM_PORTS);

  // TX_ENABLE bits of absent ports, REGEN_CTRL bits 7:0
  localparam data_t TX_ABSENT = DATA_W'({MAP_PORTS{1'b1}}) & ~DATA_W'({NUM_PORTS{1'b1}});

  // Map decode
  function automatic logic is_writable(word_t target);
    logic found;
    found = 1'b0;
    for (int index = 0; index < GLOBAL_RW; index++) begin
      found |= target == word(global_spec(index).addr);
    end
    for (int port = 0; port < MAP_PORTS; port++) begin
      for (int index = 0; index < PORT_RW; index++) begin
        found |= target == word(port_spec(port, index).addr);
      end
    end
    for (int index = 0; index < counter_total(MAP_PORTS); index++) begin
      found |= target == word(counter_addr(index));
    end
    found |= target == word(ADDR_COMMAND);
    found |= target == word(ADDR_IRQ_STATUS);
    found |= target == word(ADDR_FREE_FREQ_LO);
    found |= target == word(ADDR_UPD_FRAC);
    return found;
  endfunction

  function automatic logic is_step_word(word_t target);
    logic found;
    found = 1'b0;
    for (int index = RW_STEP_FRAC_LO; index <= RW_STEP_SEC_HI; index++) begin
      found |= target == word(global_spec(index).addr);
    end
    return found;
  endfunction

  function automatic logic selects(addr_t addr, logic [BLOCKS-1:0] block,
                                   logic [OFFSETS-1:0] offset);
    word_t target;
    target = word(addr);
    return block[target[WORD_W-1:OFFSET_W]] && offset[target[OFFSET_W-1:0]];
  endfunction

  function automatic data_t merge(data_t old_value, data_t new_value, data_t mask);
    return (new_value & mask) | (old_value & ~mask);
  endfunction

  function automatic data_t global_mask(int index);
    if (index == RW_REGEN_CTRL) begin
      return global_spec(index).mask & ~TX_ABSENT;
    end
    return global_spec(index).mask;
  endfunction

  // Addresses above the map
  logic capture_in_map;

  if (AXI_ADDR_W > MAP_W) begin : g_wide_addr
    assign capture_in_map = wr_capture_word[AXI_ADDR_W-1:MAP_W] == '0;
  end else if (AXI_ADDR_W == MAP_W) begin : g_map_addr
    assign capture_in_map = 1'b1;
  end else begin : g_narrow_addr
    $error("AXI_ADDR_W must be at least %0d", MAP_W);
  end

  // Decode held with the captured address
  word_t               capture_word;
  logic  [ BLOCKS-1:0] block_q;
  logic  [OFFSETS-1:0] offset_q;
  logic                writable_q;
  logic                step_word_q;
  logic                upd_int_word_q;

  assign capture_word = wr_capture_word[MAP_W-1:2];

  always_ff @(posedge clk) begin
    if (rst) begin
      block_q        <= '0;
      offset_q       <= '0;
      writable_q     <= 1'b0;
      step_word_q    <= 1'b0;
      upd_int_word_q <= 1'b0;
    end else if (wr_capture) begin
      block_q <= BLOCKS'(1) << capture_word[WORD_W-1:OFFSET_W];
      offset_q <= OFFSETS'(1) << capture_word[OFFSET_W-1:0];
      writable_q <= capture_in_map && is_writable(capture_word);
      step_word_q <= is_step_word(capture_word);
      upd_int_word_q <= capture_in_map && capture_word == word(global_spec(RW_UPD_INT).addr);
    end
  end

  // Apply
  data_t                      wr_mask;
  logic                       wr_take;
  logic          [BLOCKS-1:0] take_block;
  data_t                      wr_commands;
  data_t                      wr_clears;
  /* verilator lint_off UNUSEDSIGNAL */
  command_word_t              command;
  /* verilator lint_on UNUSEDSIGNAL */

  // An UPD_INT write whose merged value is out of range is refused. It needs no term in
  // wr_take, which fans out to every word: only the UPD_INT word and the UPD_FRAC commit,
  // the two that its address selects, also wait for upd_int_ok.
  data_t                      upd_int_new;
  logic                       upd_int_ok;

  assign upd_int_new = merge(global_words[RW_UPD_INT], wr_data, wr_mask) & global_mask(RW_UPD_INT);
  assign upd_int_ok = (upd_int_new == '0) ||
      ((upd_int_new >= UPD_INT_MIN) && (upd_int_new <= UPD_INT_MAX));

  assign wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign wr_error = !writable_q || (step_word_q && step_busy) || (upd_int_word_q && !upd_int_ok);
  assign wr_take = wr_apply && writable_q && !(step_word_q && step_busy) && |wr_strb;
  assign take_block = wr_take ? block_q : '0;

  assign wr_commands = selects(ADDR_COMMAND, take_block, offset_q) ? wr_data & wr_mask : '0;
  assign command = command_word_t'(wr_commands);
  assign wr_clears = selects(ADDR_IRQ_STATUS, take_block, offset_q) ? wr_data & wr_mask : '0;
  assign irq_clear = irq_word_t'(wr_clears);

  // Read-write words
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int index = 0; index < GLOBAL_RW; index++) begin
        global_words[index] <= global_spec(index).reset;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int index = 0; index < PORT_RW; index++) begin
          port_words[port][index] <= port_spec(port, index).reset;
        end
      end
    end else begin
      for (int index = 0; index < GLOBAL_RW; index++) begin
        if (selects(global_spec(index).addr, take_block, offset_q)) begin
          if (index != RW_UPD_INT || upd_int_ok) begin
            global_words[index] <= merge(global_words[index], wr_data, wr_mask) &
                global_mask(index);
          end
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int index = 0; index < PORT_RW; index++) begin
          if (selects(port_spec(port, index).addr, take_block, offset_q)) begin
            port_words[port][index] <= merge(port_words[port][index], wr_data, wr_mask) &
                port_spec(port, index).mask;
          end
        end
      end
    end
  end

  // Staged words, committed by the highest word of their group
  data_t                  free_low_stage_q;
  logic  [UPD_FRAC_W-1:0] upd_frac_stage_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      free_low         <= FREQ_NOM[DATA_W-1:0];
      free_low_stage_q <= FREQ_NOM[DATA_W-1:0];
      upd_frac         <= UPD_FRAC_RESET;
      upd_frac_stage_q <= UPD_FRAC_RESET;
    end else begin
      if (selects(ADDR_FREE_FREQ_LO, take_block, offset_q)) begin
        free_low_stage_q <= merge(free_low_stage_q, wr_data, wr_mask);
      end
      if (selects(global_spec(RW_FREE_FREQ_HI).addr, take_block, offset_q)) begin
        free_low <= free_low_stage_q;
      end
      if (selects(ADDR_UPD_FRAC, take_block, offset_q)) begin
        upd_frac_stage_q <= UPD_FRAC_W'(merge(DATA_W'(upd_frac_stage_q), wr_data, wr_mask));
      end
      if (selects(global_spec(RW_UPD_INT).addr, take_block, offset_q) && upd_int_ok) begin
        upd_frac <= upd_frac_stage_q;
      end
    end
  end

  // Command pulses
  always_ff @(posedge clk) begin
    if (rst) begin
      step_req  <= 1'b0;
      pbo_clear <= 1'b0;
    end else begin
      step_req  <= selects(global_spec(RW_STEP_SEC_HI).addr, take_block, offset_q);
      pbo_clear <= command.pbo_clear;
    end
  end

  // Counter clears, by their own word or all at once
  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      counter_clear[index] = command.counter_clear ||
          selects(counter_addr(index), take_block, offset_q);
    end
  end

endmodule
