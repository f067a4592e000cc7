// Commit lock and command pulses of one egress port's registers
module dnd_egress_regs_port_chk (
    input logic clk,
    input logic rst,

    // A CTRL write as it applies
    input logic ctrl_write,
    input logic ctrl_error,
    input logic ctrl_enable,
    input logic ctrl_commit,
    input logic ctrl_cancel,

    input logic busy,
    input logic enable,
    input logic refused,
    input logic swap,
    input logic pending,
    input logic commit_req,
    input logic cancel_req,

    // What the lock keeps
    input dnd_egress_pkg::bank_param_t                             bank0,
    input dnd_egress_pkg::bank_param_t                             bank1,
    input logic                        [dnd_egress_pkg::SEC_W-1:0] change_sec,
    input logic                        [ dnd_egress_pkg::NS_W-1:0] change_ns
);

  logic ctrl_take;

  assign ctrl_take = ctrl_write && !ctrl_error;

  // COMMIT is refused on a disabled port and while a commit is under way, unless it cancels
  a_commit_disabled :
  assert property (@(posedge clk) disable iff (rst)
      ctrl_write && ctrl_commit && !ctrl_enable |-> ctrl_error);

  a_commit_busy :
  assert property (@(posedge clk) disable iff (rst)
      ctrl_write && ctrl_commit && busy && !ctrl_cancel |-> ctrl_error);

  a_cancel_okay :
  assert property (@(posedge clk) disable iff (rst)
      ctrl_write && ctrl_cancel && !ctrl_commit |-> !ctrl_error);

  // The lock is taken by an accepted COMMIT and released only by the commit's end
  a_busy_rise :
  assert property (@(posedge clk) disable iff (rst) !busy ##1 busy |-> $past(
      ctrl_take && ctrl_commit
  ));

  a_busy_fall :
  assert property (@(posedge clk) disable iff (rst) busy ##1 !busy |-> $past(
      refused || swap || !enable || (ctrl_take && (ctrl_cancel || !ctrl_enable))
  ));

  // The commit that owns the lock, from its COMMIT write to its own end. The commit unit
  // decides at the earliest in the cycle after the command and reports a cycle later, so a
  // refusal seen sooner is that of the commit before. A swap is the commit's own only when
  // its list became pending after the command, and one seen in the command's cycle was
  // decided before it.
  logic command_q;
  logic pending_q;
  logic own_pending;
  logic own_refused;
  logic own_swap;
  logic owner;

  always_ff @(posedge clk) begin
    if (rst) begin
      command_q   <= 1'b0;
      pending_q   <= 1'b0;
      own_pending <= 1'b0;
      owner       <= 1'b0;
    end else begin
      command_q <= commit_req;
      pending_q <= pending;
      if (commit_req || !pending) begin
        own_pending <= 1'b0;
      end else if (!pending_q) begin
        own_pending <= 1'b1;
      end
      if (ctrl_take && ctrl_commit) begin
        owner <= 1'b1;
      end else if (ctrl_take && (ctrl_cancel || !ctrl_enable)) begin
        owner <= 1'b0;
      end else if (!enable || own_refused || own_swap) begin
        owner <= 1'b0;
      end
    end
  end

  assign own_refused = refused && !commit_req && !command_q;
  assign own_swap = swap && own_pending && !commit_req;

  a_lock_held :
  assert property (@(posedge clk) disable iff (rst) owner |-> busy)
  else $error("regs: lock released while its commit is under way");

  a_lock_released :
  assert property (@(posedge clk) disable iff (rst) busy |-> owner)
  else $error("regs: lock held after its commit ended");

  a_refused_after_start :
  assert property (@(posedge clk) disable iff (rst) commit_req |=> !refused)
  else $error("regs: refusal reported in the cycle after the commit command");

  a_busy_enabled :
  assert property (@(posedge clk) disable iff (rst) busy && !enable |=> !busy);

  // Nothing the commit uses changes while it is under way
  a_locked_stable :
  assert property (@(posedge clk) disable iff (rst) busy |=> $stable(
      bank0
  ) && $stable(
      bank1
  ) && $stable(
      change_sec
  ) && $stable(
      change_ns
  ));

  // Commands are one-cycle pulses of accepted writes
  a_commit_pulse :
  assert property (@(posedge clk) disable iff (rst) commit_req == $past(ctrl_take && ctrl_commit));

  a_cancel_pulse :
  assert property (@(posedge clk) disable iff (rst) cancel_req == $past(ctrl_take && ctrl_cancel));

  a_commit_enabled :
  assert property (@(posedge clk) disable iff (rst) commit_req |-> enable && busy);

  // Cover points
  c_commit_with_cancel :
  cover property (@(posedge clk) disable iff (rst) commit_req && cancel_req);

  c_commit_meets_swap :
  cover property (@(posedge clk) disable iff (rst) commit_req && cancel_req ##[0:1] swap);

  c_commit_meets_refusal :
  cover property (@(posedge clk) disable iff (rst) commit_req && cancel_req && refused);

  c_refused_commit :
  cover property (@(posedge clk) disable iff (rst) ctrl_write && ctrl_commit && ctrl_error);

endmodule
