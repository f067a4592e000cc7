// Cover points of one egress port engine: the port modes, swaps and jumps
module dnd_egress_port_cov
  import dnd_egress_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
    input port_mode_e               mode,
    input logic                     swap,
    input logic                     run_hit,
    input logic       [ENTRY_W-1:0] cur_index,
    input logic       [ENTRY_W-1:0] last_index,
    input logic                     jump_event,
    input logic                     pend_want
);

  // Entry into each mode of the mode table
  c_mode_disabled :
  cover property (@(posedge clk) disable iff (rst) mode == MODE_DISABLED && $past(
      mode
  ) != MODE_DISABLED);

  c_mode_idle :
  cover property (@(posedge clk) disable iff (rst) mode == MODE_IDLE && $past(mode) != MODE_IDLE);

  c_mode_first :
  cover property (@(posedge clk) disable iff (rst) mode == MODE_FIRST && $past(mode) != MODE_FIRST);

  c_mode_running :
  cover property (@(posedge clk) disable iff (rst) mode == MODE_RUNNING && $past(
      mode
  ) != MODE_RUNNING);

  c_mode_safe_anchor :
  cover property (@(posedge clk) disable iff (rst) mode == MODE_SAFE_ANCHOR && $past(
      mode
  ) != MODE_SAFE_ANCHOR);

  c_mode_safe_ready :
  cover property (@(posedge clk) disable iff (rst) mode == MODE_SAFE_READY && $past(
      mode
  ) != MODE_SAFE_READY);

  // Swap on the sample that also ends the running list's cycle
  c_swap_on_cycle_end :
  cover property (@(posedge clk) disable iff (rst)
      swap && run_hit && mode == MODE_RUNNING && cur_index == last_index);

  // A new run of jump samples while an anchor is still open
  c_jump_in_anchor :
  cover property (@(posedge clk) disable iff (rst) jump_event && mode == MODE_SAFE_ANCHOR);

  c_jump_in_pending_anchor :
  cover property (@(posedge clk) disable iff (rst) jump_event && mode == MODE_RUNNING && pend_want);

endmodule
