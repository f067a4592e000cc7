// Entry sequencer of the port engine. It keeps the running list's current entry, the
// next one and the one after, and the pending list's entries 0 and 1, each with its
// effective interval and its runs in ns. When an entry starts, the one after next is
// read from the list RAM and the run table, one word and one row. A copy of the running
// list's entries 0 and 1 lets the list resume at entry 0 after a jump without a read.
module dnd_egress_port_seq
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS = 8,
    parameter int LIST_DEPTH = 64,
    localparam int INDEX_W = $clog2(LIST_DEPTH),
    localparam int REACH_W = WINDOW_W + 1
) (
    input logic clk,
    input logic rst,

    // The running list's bank, facts and run unit, and those of the pending list
    input logic                          run_bank,
    input bank_facts_t                   run_facts,
    input logic        [RUN_SHIFT_W-1:0] run_shift,
    input bank_facts_t                   pend_facts,
    input logic        [RUN_SHIFT_W-1:0] pend_shift,

    // Commands, each from one stage-3 decision
    input logic advance,
    input logic swap,
    input logic rewind,
    input logic pend_fetch,
    input logic pend_clear,
    input logic clear,

    dnd_egress_mem_if.client list_rd,
    dnd_egress_mem_if.client table_rd,

    // Running list
    output logic [ENTRY_W-1:0]              cur_index,
    output logic [NUM_VCS-1:0]              cur_mask,
    output logic [NUM_VCS-1:0]              next_mask,
    output logic [   NS_W-1:0]              next_span,
    output logic [NUM_VCS-1:0][REACH_W-1:0] next_reach,
    output logic [NUM_VCS-1:0][REACH_W-1:0] after_reach,
    output logic                            after_ready,

    // Pending list
    output logic [NUM_VCS-1:0]              pend_mask,
    output logic [   NS_W-1:0]              pend_span,
    output logic [NUM_VCS-1:0][REACH_W-1:0] pend_reach,
    output logic [NUM_VCS-1:0][REACH_W-1:0] pend_second_reach,
    output logic                            pend_ready
);

  // Runs saturate well above the largest window, so that a sample up to 16 ns past a
  // crossing still reads a saturated sum
  localparam logic [REACH_W-1:0] REACH_FAR = '1;

  typedef struct packed {
    logic [ENTRY_W-1:0] index;
    logic [NUM_VCS-1:0] mask;
    logic [NS_W-1:0]    span;
  } slot_t;

  typedef logic [NUM_VCS-1:0][REACH_W-1:0] reach_t;

  // Entry index after the given one, entry 0 after the last
  function automatic logic [ENTRY_W-1:0] follow(input logic [ENTRY_W-1:0] index,
                                                input logic [ENTRY_W-1:0] last);
    return (index == last) ? '0 : index + ENTRY_W'(1);
  endfunction

  // Entry from its list RAM word, with its effective interval
  function automatic slot_t unpack(input logic [ENTRY_W-1:0] index,
                                   input logic [LIST_WORD_W-1:0] word, input bank_facts_t facts);
    entry_t entry;
    slot_t  slot;
    entry = index[0] ? word[LIST_WORD_W-1:ENTRY_BITS] : word[ENTRY_BITS-1:0];
    slot.index = index;
    slot.mask = entry.mask[NUM_VCS-1:0];
    if (index == facts.last) begin
      slot.span = facts.last_interval;
    end else if (entry.interval < MIN_INTERVAL) begin
      slot.span = NS_W'(MIN_INTERVAL);
    end else begin
      slot.span = NS_W'(entry.interval);
    end
    return slot;
  endfunction

  // Runs of an entry in ns, 0 where the entry is closed
  function automatic reach_t reach(input logic [NUM_VCS*RUN_W-1:0] row,
                                   input logic [NUM_VCS-1:0] mask,
                                   input logic [RUN_SHIFT_W-1:0] shift);
    reach_t                              result;
    logic   [RUN_W+(1<<RUN_SHIFT_W)-2:0] scaled;
    for (int v = 0; v < NUM_VCS; v++) begin
      scaled = ($bits(scaled))'(row[RUN_W*v+:RUN_W]) << shift;
      if (!mask[v]) begin
        result[v] = '0;
      end else if (scaled >= ($bits(scaled))'(REACH_FAR)) begin
        result[v] = REACH_FAR;
      end else begin
        result[v] = REACH_W'(scaled);
      end
    end
    return result;
  endfunction

  // Slots
  logic [NUM_VCS-1:0] current_mask;
  slot_t following;
  slot_t after;
  slot_t first;
  slot_t second;
  slot_t start_first;
  slot_t start_second;
  reach_t following_reach;
  reach_t after_reach_q;
  reach_t first_reach;
  reach_t second_reach;
  reach_t start_first_reach;
  reach_t start_second_reach;
  logic after_ok;
  logic pend_ok;

  // Reads
  typedef enum logic [1:0] {
    TAG_NONE,
    TAG_AFTER,
    TAG_START,
    TAG_SECOND
  } tag_e;

  logic after_need;
  logic start_need;
  logic second_need;
  logic issue_after;
  logic issue_start;
  logic issue_second;
  logic run_change;
  logic pend_change;
  tag_e list_tag;
  tag_e table_tag;

  assign run_change = advance || swap || rewind || clear;
  assign pend_change = pend_fetch || pend_clear || swap || clear;

  // The entry after next goes first, the pending list's entries fit in between
  assign issue_after = after_need;
  assign issue_start = start_need && !after_need;
  assign issue_second = second_need && !start_need && !after_need;

  assign list_rd.req = issue_after || issue_start;
  assign list_rd.we = 1'b0;
  assign list_rd.wdata = '0;
  assign list_rd.addr = issue_after ? {run_bank, after.index[INDEX_W-1:1]} : {!run_bank, (INDEX_W - 1)'(0)};

  assign table_rd.req = issue_after || issue_start || issue_second;
  assign table_rd.we = 1'b0;
  assign table_rd.wdata = '0;

  always_comb begin
    if (issue_after) begin
      table_rd.addr = {run_bank, after.index[INDEX_W-1:0]};
    end else if (issue_start) begin
      table_rd.addr = {!run_bank, INDEX_W'(0)};
    end else begin
      table_rd.addr = {!run_bank, second.index[INDEX_W-1:0]};
    end
  end

  // A read whose slot changes before the data is back is dropped
  always_ff @(posedge clk) begin
    if (rst) begin
      list_tag  <= TAG_NONE;
      table_tag <= TAG_NONE;
    end else begin
      if (issue_after && !run_change) begin
        list_tag  <= TAG_AFTER;
        table_tag <= TAG_AFTER;
      end else if (issue_start && !pend_change) begin
        list_tag  <= TAG_START;
        table_tag <= TAG_START;
      end else if (issue_second && !pend_change) begin
        list_tag  <= TAG_NONE;
        table_tag <= TAG_SECOND;
      end else begin
        list_tag  <= TAG_NONE;
        table_tag <= TAG_NONE;
      end
    end
  end

  slot_t read_slot;
  slot_t read_first;
  slot_t read_second;

  assign read_slot   = unpack(after.index, list_rd.rdata, run_facts);
  assign read_first  = unpack('0, list_rd.rdata, pend_facts);
  assign read_second = unpack(second.index, list_rd.rdata, pend_facts);

  // Read flags and commands; a command in the cycle of the data wins
  always_ff @(posedge clk) begin
    if (rst) begin
      after_need  <= 1'b0;
      start_need  <= 1'b0;
      second_need <= 1'b0;
      after_ok    <= 1'b0;
      pend_ok     <= 1'b0;
    end else begin
      if (issue_after) begin
        after_need <= 1'b0;
      end
      if (issue_start) begin
        start_need <= 1'b0;
      end
      if (issue_second) begin
        second_need <= 1'b0;
      end
      if (list_rd.rvalid && list_tag == TAG_AFTER) begin
        after_ok <= 1'b1;
      end
      if (table_rd.rvalid && table_tag == TAG_SECOND) begin
        pend_ok <= 1'b1;
      end

      if (advance || swap) begin
        after_need <= 1'b1;
        after_ok   <= 1'b0;
      end
      if (swap) begin
        pend_ok <= 1'b0;
      end
      if (rewind) begin
        after_need <= 1'b0;
        after_ok   <= 1'b1;
      end
      if (pend_fetch) begin
        start_need  <= 1'b1;
        second_need <= 1'b1;
        pend_ok     <= 1'b0;
      end
      if (pend_clear || clear) begin
        start_need  <= 1'b0;
        second_need <= 1'b0;
        pend_ok     <= 1'b0;
      end
      if (clear) begin
        after_need <= 1'b0;
        after_ok   <= 1'b0;
      end
    end
  end

  // Slot contents, in the same order
  always_ff @(posedge clk) begin
    if (list_rd.rvalid && list_tag == TAG_AFTER) begin
      after         <= read_slot;
      after_reach_q <= reach(table_rd.rdata, read_slot.mask, run_shift);
    end
    if (list_rd.rvalid && list_tag == TAG_START) begin
      first       <= read_first;
      second      <= read_second;
      first_reach <= reach(table_rd.rdata, read_first.mask, pend_shift);
    end
    if (table_rd.rvalid && table_tag == TAG_SECOND) begin
      second_reach <= reach(table_rd.rdata, second.mask, pend_shift);
    end

    if (advance) begin
      current_mask    <= following.mask;
      following       <= after;
      following_reach <= after_reach_q;
      after.index     <= follow(after.index, run_facts.last);
    end
    if (swap) begin
      current_mask       <= first.mask;
      following          <= second;
      following_reach    <= second_reach;
      start_first        <= first;
      start_first_reach  <= first_reach;
      start_second       <= second;
      start_second_reach <= second_reach;
      after.index        <= follow(second.index, pend_facts.last);
    end
    if (rewind) begin
      following       <= start_first;
      following_reach <= start_first_reach;
      after           <= start_second;
      after_reach_q   <= start_second_reach;
    end
    if (pend_fetch) begin
      second.index <= follow('0, pend_facts.last);
    end
  end

  // The entry index shows in STATUS, so it starts at 0
  logic [ENTRY_W-1:0] cur_index_q;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      cur_index_q <= '0;
    end else if (swap) begin
      cur_index_q <= first.index;
    end else if (advance) begin
      cur_index_q <= following.index;
    end
  end

  assign cur_index = cur_index_q;
  assign cur_mask = current_mask;
  assign next_mask = following.mask;
  assign next_span = following.span;
  assign next_reach = following_reach;
  assign after_reach = after_reach_q;
  assign after_ready = after_ok;

  assign pend_mask = first.mask;
  assign pend_span = first.span;
  assign pend_reach = first_reach;
  assign pend_second_reach = second_reach;
  assign pend_ready = pend_ok;

endmodule
