// Servo handshakes, one request at a time on each unit, mode invariants and the lock rule
module dnd_servo_chk #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    input logic freq_valid,
    input logic freq_ready,
    input logic [dnd_pkg::FREQ_W-1:0] freq,
    input logic step_valid,
    input logic step_ready,
    input dnd_pkg::step_t step,
    input logic queue_valid,
    input logic queue_ready,
    input logic idle,
    input logic pd_req,
    input logic pd_resp,
    input logic gate_req,
    input dnd_pkg::gate_op_e gate_op,
    input logic [dnd_pkg::PORT_W-1:0] gate_port,
    input logic gate_resp,
    input logic loop_req,
    input logic loop_resp,
    input logic upd_valid,
    input logic [dnd_pkg::PORT_W-1:0] upd_port,
    input logic commit,
    input logic deselect,
    input logic prop_valid,
    input logic sel_valid,
    input logic [dnd_pkg::PORT_W-1:0] sel_port,
    input dnd_pkg::loop_mode_e mode,
    input logic src_valid,
    input logic [dnd_pkg::PORT_W-1:0] src_port,
    input logic record,
    input logic sample_valid,
    input logic freeze,
    input logic clear,
    input dnd_pkg::pbo_t pbo,
    input logic lock_sample,
    input logic lock_count_en,
    input logic signed [dnd_pkg::U_W-1:0] u,
    input logic [dnd_pkg::DIST_W-1:0] lock_thr,
    input logic [dnd_pkg::LOCK_COUNT_W-1:0] lock_count,
    input logic [dnd_pkg::LOCK_COUNT_W-1:0] block_count,
    input logic signed [dnd_pkg::DIST_W+dnd_pkg::LOCK_COUNT_W:0] block_sum,
    input logic block_passed
);
  import dnd_pkg::FREQ_W;
  import dnd_pkg::NS_PER_SEC;
  import dnd_pkg::GATE_ADJUST;
  import dnd_pkg::MODE_ACQUIRE;
  import dnd_pkg::MODE_TRACK;
  import dnd_pkg::MODE_HOLDOVER;
  import dnd_pkg::loop_mode_e;

  localparam int SERVICE_LIMIT = 64;
  localparam int WORST_MESSAGE = 51;
  // The lock decision is read five cycles or more after the last gate request cycle
  localparam int LOCK_SETTLE = 5;

  logic pd_busy;
  logic gate_busy;
  logic loop_busy;
  logic in_message;
  int   message_cycles;

  always_ff @(posedge clk) begin
    if (rst) begin
      pd_busy <= 1'b0;
      gate_busy <= 1'b0;
      loop_busy <= 1'b0;
      in_message <= 1'b0;
      message_cycles <= 0;
    end else begin
      pd_busy   <= pd_req || (pd_busy && !pd_resp);
      gate_busy <= gate_req || (gate_busy && !gate_resp);
      loop_busy <= loop_req || (loop_busy && !loop_resp);
      if (queue_valid && queue_ready) begin
        in_message <= 1'b1;
        message_cycles <= 1;
      end else if (in_message) begin
        if (idle) begin
          in_message <= 1'b0;
        end
        if (!(freq_valid && !freq_ready)) begin
          message_cycles <= message_cycles + 1;
        end
      end
    end
  end

  // Lock rule of the specification on 64-bit integers. u and the lock registers are taken
  // at the gate request, and every count_en in ACQUIRE takes that sample into the block.
  loop_mode_e mode_q;
  longint lock_u;
  longint sampled_thr;
  longint sampled_count;
  longint u_size;
  longint block_size;
  longint next_sum;
  int ref_count;
  longint ref_sum;
  logic ref_passed;
  logic ref_joins;
  logic ref_ends;
  logic ref_pass;
  logic ref_lock;
  int block_limit;
  int since_sample;

  assign u_size = (lock_u < 0) ? -lock_u : lock_u;
  assign block_size = (sampled_count == 0) ? 1 : sampled_count;
  assign next_sum = ref_sum + lock_u;
  assign ref_joins = u_size < sampled_thr;
  assign ref_ends = longint'(ref_count) + 1 >= block_size;
  assign ref_pass = 16 * ((next_sum < 0) ? -next_sum : next_sum) <= block_size * sampled_thr;
  assign ref_lock = ref_joins && ref_ends && ref_pass && ref_passed;

  always_ff @(posedge clk) begin
    if (lock_sample) begin
      lock_u <= longint'(u);
      sampled_thr <= longint'(lock_thr);
      sampled_count <= longint'(lock_count);
    end
    if (rst) begin
      mode_q <= dnd_pkg::MODE_FREE_RUN;
      ref_count <= 0;
      ref_sum <= 0;
      ref_passed <= 1'b0;
      block_limit <= 1;
      since_sample <= LOCK_SETTLE;
    end else begin
      mode_q <= mode;
      if (lock_sample) begin
        since_sample <= 1;
      end else if (since_sample < LOCK_SETTLE) begin
        since_sample <= since_sample + 1;
      end
      if (mode != mode_q) begin
        ref_count <= 0;
        ref_sum <= 0;
        ref_passed <= 1'b0;
      end else if (lock_count_en && mode == MODE_ACQUIRE) begin
        block_limit <= int'(block_size);
        if (!ref_joins) begin
          ref_count <= 0;
          ref_sum <= 0;
          ref_passed <= 1'b0;
        end else if (ref_ends) begin
          ref_count <= 0;
          ref_sum <= 0;
          ref_passed <= ref_pass;
        end else begin
          ref_count <= ref_count + 1;
          ref_sum   <= next_sum;
        end
      end
    end
  end

  // Counter handshakes hold their data
  a_freq_hold :
  assert property (@(posedge clk) disable iff (rst)
      freq_valid && !freq_ready |=> freq_valid && $stable(
      freq
  ));

  a_step_hold :
  assert property (@(posedge clk) disable iff (rst)
      step_valid && !step_ready |=> step_valid && $stable(
      step
  ));

  a_step_normalized :
  assert property (@(posedge clk) disable iff (rst) step_valid |-> step.ns < NS_PER_SEC);

  // One outstanding request per unit
  a_pd_single :
  assert property (@(posedge clk) disable iff (rst) pd_req |-> !pd_busy);

  a_gate_single :
  assert property (@(posedge clk) disable iff (rst) gate_req |-> !gate_busy);

  a_loop_single :
  assert property (@(posedge clk) disable iff (rst) loop_req |-> !loop_busy);

  // Nothing taken from the queue while a unit or the counter is busy
  a_take_idle :
  assert property (@(posedge clk) disable iff (rst)
      queue_ready |-> !pd_busy && !gate_busy && !loop_busy && !freq_valid && !step_valid);

  // A time message goes to the detector in the cycle after its queue transfer, so each
  // request has exactly one transfer of its own and no message is processed twice.
  a_pd_after_transfer :
  assert property (@(posedge clk) disable iff (rst) pd_req |-> $past(queue_valid && queue_ready));

  // Message budget. message_cycles is the distance from the queue transfer, less the cycles
  // in which a word waited on freq_ready, so in the cycle the servo is back at the boundary
  // it is the message's service time.
  a_message_budget :
  assert property (@(posedge clk) disable iff (rst) in_message |-> message_cycles <= SERVICE_LIMIT);

  // Selector commands
  // Build-out, software steps and clears are boundary actions, never inside a message
  a_pbo_at_boundary :
  assert property (@(posedge clk) disable iff (rst) in_message |-> $stable(pbo))
  else $error("servo: PBO changed while a message was in flight");

  a_commit_proposed :
  assert property (@(posedge clk) disable iff (rst) commit |-> prop_valid);

  a_commit_or_deselect :
  assert property (@(posedge clk) disable iff (rst) !(commit && deselect));

  // A selection exists only through a commit the servo has taken, so back at the boundary
  // the servo's source is the selected port
  a_source_is_selected :
  assert property (@(posedge clk) disable iff (rst)
      idle && sel_valid |-> src_valid && src_port == sel_port);

  // Mode invariants
  a_source_in_loop_modes :
  assert property (@(posedge clk) disable iff (rst)
      src_valid |-> mode == MODE_ACQUIRE || mode == MODE_TRACK);

  a_record_in_track :
  assert property (@(posedge clk) disable iff (rst) record == (mode == MODE_TRACK));

  a_sample_in_track :
  assert property (@(posedge clk) disable iff (rst) sample_valid |-> record);

  a_freeze_on_holdover :
  assert property (@(posedge clk) disable iff (rst) freeze |-> mode == MODE_HOLDOVER && $past(
      mode
  ) != MODE_HOLDOVER);

  a_clear_not_in_track :
  assert property (@(posedge clk) disable iff (rst) clear |-> mode != MODE_TRACK);

  // Only ports of the build are named. ADJUST carries no port.
  a_source_port_built :
  assert property (@(posedge clk) disable iff (rst) src_valid |-> int'(src_port) < NUM_PORTS);

  a_gate_port_built :
  assert property (@(posedge clk) disable iff (rst)
      gate_req && gate_op != GATE_ADJUST |-> int'(gate_port) < NUM_PORTS);

  a_update_port_built :
  assert property (@(posedge clk) disable iff (rst) upd_valid |-> int'(upd_port) < NUM_PORTS);

  // Lock rule
  a_track_on_lock :
  assert property (@(posedge clk) disable iff (rst) mode == MODE_TRACK && $past(
      mode
  ) != MODE_TRACK |-> $past(
      mode == MODE_ACQUIRE && lock_count_en && ref_lock
  ))
  else $error("servo: TRACK entered without a lock decision");

  a_lock_taken :
  assert property (@(posedge clk) disable iff (rst)
      lock_count_en && mode == MODE_ACQUIRE && mode == mode_q && ref_lock |=> mode == MODE_TRACK);

  a_block_below_size :
  assert property (@(posedge clk) disable iff (rst) int'(block_count) < block_limit);

  a_block_follows_rule :
  assert property (@(posedge clk) disable iff (rst)
      int'(block_count) == ref_count && longint'(block_sum) == ref_sum &&
      block_passed == ref_passed);

  a_lock_settled :
  assert property (@(posedge clk) disable iff (rst) lock_count_en |-> since_sample >= LOCK_SETTLE);

  // Cover points
  c_track_locked :
  cover property (@(posedge clk) disable iff (rst) mode == MODE_TRACK && $past(
      mode
  ) == MODE_ACQUIRE);

  c_holdover_entered :
  cover property (@(posedge clk) disable iff (rst) freeze);

  c_source_committed :
  cover property (@(posedge clk) disable iff (rst) commit);

  c_source_deselected :
  cover property (@(posedge clk) disable iff (rst) deselect);

  c_time_stepped :
  cover property (@(posedge clk) disable iff (rst) step_valid && step_ready);

  c_pbo_moved :
  cover property (@(posedge clk) disable iff (rst) !$stable(pbo));

  c_word_waits :
  cover property (@(posedge clk) disable iff (rst) freq_valid && !freq_ready);

  // An accepted sample that changes the lock, the longest message
  c_worst_message :
  cover property (@(posedge clk) disable iff (rst)
      in_message && idle && message_cycles == WORST_MESSAGE);

endmodule
