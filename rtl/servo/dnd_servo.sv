// Servo sequencer. We take one message at a time from the merge queue and walk it through
// the phase detector, the outlier gate, the selector's bookkeeping and, for the current
// source, the loop filter and the counter. Between two messages we run at most one
// boundary action (a step, a build-out, a mode change, a frequency load) and look again,
// so every change to the loop as a whole happens in one order.
module dnd_servo #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    dnd_time_bus_if.user bus,
    dnd_tick_if.user ticks,
    dnd_queue_if.dst queue,
    dnd_counter_ctl_if.servo ctl,
    dnd_pd_if.servo pd,
    dnd_gate_if.servo gate,
    dnd_loop_if.servo loop,
    dnd_hold_if.servo hold,
    dnd_sel_if.servo sel,
    dnd_csr_if.servo csr
);

  import dnd_pkg::*;
  import dnd_offset_pkg::*;

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_DISPATCH,
    ST_PD_WAIT,
    ST_GATE_WAIT,
    ST_ABS_LO,
    ST_ABS_HI,
    ST_ABS_CMP,
    ST_LOOP_WAIT,
    ST_FREQ_HAND,
    ST_SEC_MEDIAN,
    ST_SEC_START,
    ST_SEC_WAIT,
    ST_RESTART_WAIT,
    ST_STEP_NORM,
    ST_STEP_REQ,
    ST_STEP_EPOCH,
    ST_STEP_PBO,
    ST_ADJUST_WAIT,
    ST_COMMIT_CHECK,
    ST_MED_A,
    ST_MED_A_TAKE,
    ST_MED_B,
    ST_MED_B_TAKE,
    ST_BUILD_OUT,
    ST_CLEAR_WAIT,
    ST_FREE_LO,
    ST_FREE_HI,
    ST_FREE_LOAD
  } state_e;

  // Where a shared sub-sequence returns to
  typedef enum logic [2:0] {
    RET_IDLE,
    RET_LOCK,
    RET_REAL_STEP,
    RET_FIRST_STEP
  } return_e;

  typedef enum logic [1:0] {
    STEP_SERVO,
    STEP_SOFTWARE,
    STEP_SECONDS
  } step_kind_e;

  typedef enum logic [1:0] {
    COMMIT_FIRST,
    COMMIT_HOLDOVER,
    COMMIT_SWITCH
  } commit_kind_e;

  // The queue only carries ports below NUM_PORTS, so the low bits of a port number index
  // the per-port arrays of a smaller build.
  localparam int PORT_INDEX_W = $clog2(NUM_PORTS);

  state_e state;
  loop_mode_e mode;
  logic src_valid;
  logic [PORT_W-1:0] src_port;
  logic lock_count_en;
  logic lock_reached;
  logic unlock_reached;
  servo_events_t events;

  // Current message
  queue_msg_t msg;
  logic [PORT_INDEX_W-1:0] msg_index;
  logic [PORT_INDEX_W-1:0] queue_index;
  logic msg_epoch_ok;
  logic msg_port_enabled;
  /* verilator lint_off UNUSEDSIGNAL */
  // Sequence, check and reserved fields were screened by ingress
  time_msg_t msg_time;
  seconds_msg_t msg_seconds;
  time_msg_t queue_time;
  /* verilator lint_on UNUSEDSIGNAL */
  logic msg_is_source;
  logic signed [OFS_W-1:0] e_pbo_q;
  logic signed [U_W-1:0] u_q;
  logic take_time;
  logic update_tracked;
  logic update_pulse;
  logic [PORT_INDEX_W-1:0] update_index;

  // Pending work
  logic servo_step_pending;
  step_kind_e step_kind;
  logic signed [OFS_W-1:0] step_offset;
  logic signed [SEC_W-1:0] step_seconds;
  step_t step_q;
  logic signed [OFS_W-1:0] delta_q;

  // Sub-sequence state
  return_e loop_return;
  logic switch_outstanding;
  logic switch_early;
  return_e abs_return;
  commit_kind_e commit_kind;
  logic [PORT_W-1:0] new_port;
  logic signed [OFS_W-1:0] mean_a;
  logic signed [OFS_W-1:0] mean_b;
  logic signed [OFS_W-1:0] abs_in;
  logic abs_exceeds;
  logic signed [INTEG_W-1:0] integ_q;
  logic first_load;

  // Unit handshakes
  logic ofs_start;
  offset_op_e ofs_op;
  logic signed [OFS_W-1:0] ofs_a;
  logic signed [OFS_W-1:0] ofs_b;
  logic ofs_done;
  pbo_t pbo;
  logic signed [OFS_W-1:0] pbo16;
  step_t norm_step;
  logic signed [OFS_W-1:0] step_delta;
  logic sec_start;
  logic sec_done;
  logic sec_step;
  logic signed [SEC_W-1:0] sec_step_seconds;

  // Boundary decision
  logic active_mode;
  boundary_act_e action;
  logic take;
  logic [PORT_W-1:0] restart_port;
  step_t sw_step;
  logic signed [INTEG_W-1:0] est_q;
  logic signed [INTEG_W-1:0] free_load;

  dnd_servo_boundary #(
      .NUM_PORTS(NUM_PORTS)
  ) u_boundary (
      .clk               (clk),
      .rst               (rst),
      .idle              (state == ST_IDLE),
      .servo_step_pending(servo_step_pending),
      .mode              (mode),
      .src_valid         (src_valid),
      .src_port          (src_port),
      .servo_enable      (csr.loop_cfg.servo_enable),
      .free_freq         (csr.loop_cfg.free_freq),
      .sw_cmd            (csr.sw_cmd),
      .window_clear      (sel.window_clear),
      .sel_valid         (sel.sel_valid),
      .sel_port          (sel.sel_port),
      .prop_valid        (sel.prop_valid),
      .est_valid         (hold.est_valid),
      .est               (hold.est),
      .step_done         (state == ST_ADJUST_WAIT && gate.resp_valid),
      .free_lo_en        (state == ST_FREE_LO),
      .free_hi_en        (state == ST_FREE_HI),
      .action            (action),
      .take              (take),
      .restart_port      (restart_port),
      .sw_step           (sw_step),
      .sw_step_busy      (csr.sw_step_busy),
      .est_q             (est_q),
      .free_load         (free_load)
  );

  dnd_servo_lock u_lock (
      .clk           (clk),
      .rst           (rst),
      .mode          (mode),
      .u             (u_q),
      .lock_thr      (csr.loop_cfg.lock_thr),
      .unlock_thr    (csr.loop_cfg.unlock_thr),
      .lock_count    (csr.loop_cfg.lock_count),
      .unlock_count  (csr.loop_cfg.unlock_count),
      .sample_en     (state == ST_GATE_WAIT),
      .count_en      (lock_count_en),
      .quality_en    (state == ST_GATE_WAIT && gate.resp_valid && msg_is_source),
      .quality       (msg_time.quality),
      .hold_fill     (hold.fill),
      .abs_in        (abs_in),
      .abs_lo_en     (state == ST_ABS_LO),
      .abs_hi_en     (state == ST_ABS_HI),
      .step_thr      (csr.loop_cfg.step_thr),
      .step_exceeds  (abs_exceeds),
      .lock_reached  (lock_reached),
      .unlock_reached(unlock_reached),
      .own_quality   (csr.own_quality)
  );

  dnd_servo_offset u_offset (
      .clk       (clk),
      .rst       (rst),
      .start     (ofs_start),
      .op        (ofs_op),
      .operand_a (ofs_a),
      .operand_b (ofs_b),
      .step_in   (step_q),
      .done      (ofs_done),
      .pbo       (pbo),
      .pbo16     (pbo16),
      .norm_step (norm_step),
      .step_delta(step_delta)
  );

  dnd_servo_seconds u_seconds (
      .clk        (clk),
      .rst        (rst),
      .start      (sec_start),
      .stamp      (msg.msg.stamp),
      .path_delay (csr.port_cfg[msg_index].path_delay),
      .pbo        (pbo),
      .pbo16      (pbo16),
      .mean       (gate.mean),
      .carried_sec(msg_seconds.sec),
      .done       (sec_done),
      .step_req   (sec_step),
      .step_sec   (sec_step_seconds)
  );

  assign msg_index = msg.port[PORT_INDEX_W-1:0];
  assign queue_index = queue.data.port[PORT_INDEX_W-1:0];
  assign msg_time = time_msg_t'(msg.msg.payload);
  assign queue_time = time_msg_t'(queue.data.msg.payload);
  assign msg_seconds = seconds_msg_t'(msg.msg.payload);
  assign active_mode = mode == MODE_ACQUIRE || mode == MODE_TRACK;
  assign msg_is_source = src_valid && msg.port == src_port && active_mode;
  assign queue.ready = take;

  // A time message that passes the epoch and port checks goes straight to the detector
  assign take_time = queue.data.msg.epoch == bus.epoch &&
      sel.state[queue_index] != PORT_DISABLED &&
      queue_time.msg_type == MSG_TIME;

  // Lock blocks and unlock run: counted after an update, cleared on a mode change
  assign lock_count_en = state == ST_LOOP_WAIT && (loop.resp_valid || switch_early) &&
      loop_return == RET_LOCK;

  // The commit goes out in the cycle we read the proposal, because the selector takes the
  // proposal of the commit's own cycle and the proposal can change from one cycle to the next.
  assign sel.commit = state == ST_IDLE && action == ACT_COMMIT;

  // A port disabled while its message was in flight gets no update, because the selector
  // takes updates only for ports that are not DISABLED in the update's cycle.
  assign update_index = sel.upd_port[PORT_INDEX_W-1:0];
  assign sel.upd_valid = update_pulse && sel.state[update_index] != PORT_DISABLED;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
      mode <= MODE_FREE_RUN;
      src_valid <= 1'b0;
      src_port <= '0;
      servo_step_pending <= 1'b0;
      step_kind <= STEP_SERVO;
      events <= '0;
      loop_return <= RET_IDLE;
      switch_outstanding <= 1'b0;
      switch_early <= 1'b0;
      abs_return <= RET_IDLE;
      commit_kind <= COMMIT_FIRST;
      first_load <= 1'b0;
      hold.clamp_hi <= 1'b0;
      hold.clamp_lo <= 1'b0;
      pd.req_valid <= 1'b0;
      gate.req_valid <= 1'b0;
      loop.req_valid <= 1'b0;
      ctl.freq_valid <= 1'b0;
      ctl.step_valid <= 1'b0;
      update_pulse <= 1'b0;
      sel.deselect <= 1'b0;
      hold.sample_valid <= 1'b0;
      hold.freeze <= 1'b0;
      hold.clear <= 1'b0;
      ofs_start <= 1'b0;
      sec_start <= 1'b0;
    end else begin
      events <= '0;
      pd.req_valid <= 1'b0;
      gate.req_valid <= 1'b0;
      loop.req_valid <= 1'b0;
      update_pulse <= 1'b0;
      sel.deselect <= 1'b0;
      hold.sample_valid <= 1'b0;
      hold.freeze <= 1'b0;
      hold.clear <= 1'b0;
      ofs_start <= 1'b0;
      sec_start <= 1'b0;

      unique case (state)
        ST_IDLE: begin
          unique case (action)
            ACT_SERVO_STEP: begin
              servo_step_pending <= 1'b0;
              if (step_kind == STEP_SECONDS) begin
                step_q <= '{sec: step_seconds, ns: '0, frac: '0};
                ctl.step_valid <= 1'b1;
                state <= ST_STEP_REQ;
              end else begin
                ofs_start <= 1'b1;
                ofs_op <= OFS_NORMALIZE;
                ofs_a <= step_offset;
                ofs_b <= '0;
                delta_q <= step_offset;
                state <= ST_STEP_NORM;
              end
            end
            ACT_RESTART: begin
              gate.req_valid <= 1'b1;
              gate.req_op <= GATE_RESTART;
              gate.req_port <= restart_port;
              state <= ST_RESTART_WAIT;
            end
            ACT_SW_STEP: begin
              step_kind <= STEP_SOFTWARE;
              step_q <= sw_step;
              ctl.step_valid <= 1'b1;
              state <= ST_STEP_REQ;
            end
            ACT_PBO_CLEAR: begin
              ofs_start <= 1'b1;
              ofs_op <= OFS_CLEAR;
              state <= ST_CLEAR_WAIT;
            end
            ACT_DISABLE: begin
              sel.deselect <= src_valid;
              hold.clear <= mode == MODE_HOLDOVER || mode == MODE_TRACK;
              mode <= MODE_FREE_RUN;
              src_valid <= 1'b0;
              state <= ST_FREE_LO;
            end
            ACT_HOLDOVER: begin
              mode <= MODE_HOLDOVER;
              src_valid <= 1'b0;
              hold.freeze <= 1'b1;
              events.holdover_entry <= 1'b1;
            end
            ACT_COMMIT: begin
              new_port <= sel.prop_port;
              state <= ST_COMMIT_CHECK;
            end
            ACT_FREE_LOAD: begin
              state <= ST_FREE_LO;
            end
            ACT_HOLD_LOAD: begin
              loop.req_valid <= 1'b1;
              loop.req_op <= LOOP_LOAD;
              loop.req_load <= est_q;
              loop.req_track <= 1'b0;
              loop_return <= RET_IDLE;
              state <= ST_LOOP_WAIT;
            end
            ACT_FAIL_WAIT: begin
            end
            ACT_MESSAGE: begin
              if (queue.valid && queue.ready) begin
                msg <= queue.data;
                msg_epoch_ok <= queue.data.msg.epoch == bus.epoch;
                msg_port_enabled <= sel.state[queue_index] != PORT_DISABLED;
                if (take_time) begin
                  pd.req_valid <= 1'b1;
                  state <= ST_PD_WAIT;
                end else begin
                  state <= ST_DISPATCH;
                end
              end
            end
          endcase
        end

        // Drops and full-seconds messages
        ST_DISPATCH: begin
          state <= ST_IDLE;
          if (!msg_epoch_ok) begin
            events.epoch_drop <= 1'b1;
          end else if (msg_port_enabled && msg_seconds.msg_type == MSG_SECONDS && msg_is_source) begin
            gate.mean_port <= src_port;
            state <= ST_SEC_MEDIAN;
          end
        end

        ST_PD_WAIT: begin
          if (pd.resp_valid) begin
            e_pbo_q <= pd.resp_e_pbo;
            u_q <= pd.resp_u;
            gate.req_valid <= 1'b1;
            gate.req_op <= GATE_SAMPLE;
            gate.req_port <= msg.port;
            gate.req_value <= pd.resp_e;
            state <= ST_GATE_WAIT;
          end
        end

        ST_GATE_WAIT: begin
          if (gate.resp_valid) begin
            update_pulse <= 1'b1;
            sel.upd_port <= msg.port;
            sel.upd_live <= gate.resp_live;
            sel.upd_quality <= msg_time.quality;
            sel.upd_identity <= msg_time.identity;
            state <= ST_IDLE;
            if (msg_is_source && gate.resp_real_step) begin
              events.real_step <= 1'b1;
              abs_in <= e_pbo_q;
              abs_return <= RET_REAL_STEP;
              state <= ST_ABS_LO;
            end else if (msg_is_source && gate.resp_accept) begin
              update_tracked <= mode == MODE_TRACK;
              loop.req_valid <= 1'b1;
              loop.req_op <= LOOP_UPDATE;
              loop.req_track <= mode == MODE_TRACK;
              loop.req_u <= u_q;
              loop_return <= RET_LOCK;
              state <= ST_LOOP_WAIT;
            end else if (msg_is_source) begin
              events.outlier <= 1'b1;
            end
          end
        end

        // |x| > step threshold, in two segments
        ST_ABS_LO: begin
          state <= ST_ABS_HI;
        end

        ST_ABS_HI: begin
          state <= ST_ABS_CMP;
        end

        ST_ABS_CMP: begin
          state <= ST_IDLE;
          if (abs_exceeds) begin
            servo_step_pending <= 1'b1;
            step_kind <= STEP_SERVO;
            step_offset <= abs_in;
          end
          if (abs_return == RET_REAL_STEP) begin
            if (mode == MODE_TRACK) begin
              mode <= MODE_ACQUIRE;
              events.lock_lost <= 1'b1;
              hold.clear <= 1'b1;
              loop.req_valid <= 1'b1;
              loop.req_op <= LOOP_SWITCH;
              loop.req_track <= 1'b0;
              loop_return <= RET_IDLE;
              state <= ST_LOOP_WAIT;
            end
          end else begin
            first_load <= 1'b1;
            ofs_start <= 1'b1;
            ofs_op <= OFS_CLEAR;
            state <= ST_CLEAR_WAIT;
          end
        end

        // Loop filter response, then the word to the counter
        ST_LOOP_WAIT: begin
          if (loop.resp_valid || switch_early) begin
            switch_early <= 1'b0;
            switch_outstanding <= 1'b0;
            integ_q <= loop.resp_integ;
            hold.clamp_hi <= loop.resp_clamp_hi;
            hold.clamp_lo <= loop.resp_clamp_lo;
            events.clamp_hit <= loop.resp_clamp_hi || loop.resp_clamp_lo;
            ctl.freq_valid <= 1'b1;
            ctl.freq <= loop.resp_freq;
            loop_return <= RET_IDLE;
            state <= ST_FREQ_HAND;

            // Lock bookkeeping after an update
            if (loop_return == RET_LOCK) begin
              hold.sample_valid <= update_tracked;
              loop.req_op <= LOOP_SWITCH;
              if (mode == MODE_ACQUIRE) begin
                if (lock_reached) begin
                  mode <= MODE_TRACK;
                  events.lock_gained <= 1'b1;
                  loop.req_valid <= 1'b1;
                  loop.req_track <= 1'b1;
                  switch_outstanding <= 1'b1;
                end
              end else if (mode == MODE_TRACK) begin
                if (unlock_reached) begin
                  mode <= MODE_ACQUIRE;
                  events.lock_lost <= 1'b1;
                  hold.sample_valid <= 1'b0;
                  hold.clear <= 1'b1;
                  loop.req_valid <= 1'b1;
                  loop.req_track <= 1'b0;
                  switch_outstanding <= 1'b1;
                end
              end
            end
          end
        end

        // The switch runs while the counter takes the update's word. Its response fields hold
        // until the next response, so one that arrives during a long launch lock is only
        // flagged here and read in ST_LOOP_WAIT.
        ST_FREQ_HAND: begin
          if (loop.resp_valid && switch_outstanding) begin
            switch_early <= 1'b1;
          end
          if (ctl.freq_ready) begin
            ctl.freq_valid <= 1'b0;
            state <= switch_outstanding ? ST_LOOP_WAIT : ST_IDLE;
          end
        end

        // Seconds check on a full-seconds message from the source
        ST_SEC_MEDIAN: begin
          state <= ST_SEC_START;
        end

        ST_SEC_START: begin
          sec_start <= 1'b1;
          state <= ST_SEC_WAIT;
        end

        ST_SEC_WAIT: begin
          if (sec_done) begin
            state <= ST_IDLE;
            if (sec_step) begin
              servo_step_pending <= 1'b1;
              step_kind <= STEP_SECONDS;
              step_seconds <= sec_step_seconds;
            end
          end
        end

        ST_RESTART_WAIT: begin
          if (gate.resp_valid) begin
            state <= ST_IDLE;
          end
        end

        // Steps
        ST_STEP_NORM: begin
          if (ofs_done) begin
            step_q <= norm_step;
            ctl.step_valid <= 1'b1;
            state <= ST_STEP_REQ;
          end
        end

        ST_STEP_REQ: begin
          if (ctl.step_ready) begin
            ctl.step_valid <= 1'b0;
            events.step <= 1'b1;
            events.seconds_step <= step_kind == STEP_SECONDS;
            state <= ST_STEP_EPOCH;
          end
        end

        ST_STEP_EPOCH: begin
          if (bus.step_valid) begin
            if (step_kind == STEP_SECONDS) begin
              state <= ST_IDLE;
            end else if (step_kind == STEP_SOFTWARE) begin
              ofs_start <= 1'b1;
              ofs_op <= OFS_SUB_STEP;
              state <= ST_STEP_PBO;
            end else begin
              gate.req_valid <= 1'b1;
              gate.req_op <= GATE_ADJUST;
              gate.req_value <= delta_q;
              state <= ST_ADJUST_WAIT;
            end
          end
        end

        ST_STEP_PBO: begin
          if (ofs_done) begin
            gate.req_valid <= 1'b1;
            gate.req_op <= GATE_ADJUST;
            gate.req_value <= step_delta;
            state <= ST_ADJUST_WAIT;
          end
        end

        ST_ADJUST_WAIT: begin
          if (gate.resp_valid) begin
            state <= ST_IDLE;
          end
        end

        // Selection commit. A commit the selector did not take leaves the selection as it
        // was, and we go back to the boundary with nothing changed.
        ST_COMMIT_CHECK: begin
          state <= ST_IDLE;
          if (sel.sel_valid && sel.sel_port == new_port) begin
            events.select_change <= 1'b1;
            src_valid <= 1'b1;
            src_port <= new_port;
            gate.mean_port <= new_port;
            if (mode == MODE_FREE_RUN) begin
              commit_kind <= COMMIT_FIRST;
              mode <= MODE_ACQUIRE;
              state <= ST_MED_B;
            end else if (mode == MODE_HOLDOVER) begin
              commit_kind <= COMMIT_HOLDOVER;
              hold.clear <= 1'b1;
              mode <= MODE_ACQUIRE;
              state <= ST_MED_B;
            end else begin
              commit_kind <= COMMIT_SWITCH;
              gate.mean_port <= src_port;
              state <= ST_MED_A;
            end
          end
        end

        // Read o_A and o_B, then the build-out
        ST_MED_A: begin
          state <= ST_MED_A_TAKE;
        end

        ST_MED_A_TAKE: begin
          mean_a <= gate.mean;
          gate.mean_port <= new_port;
          state <= ST_MED_B;
        end

        ST_MED_B: begin
          state <= ST_MED_B_TAKE;
        end

        ST_MED_B_TAKE: begin
          mean_b <= gate.mean;
          if (commit_kind == COMMIT_FIRST) begin
            abs_in <= gate.mean;
            abs_return <= RET_FIRST_STEP;
            state <= ST_ABS_LO;
          end else begin
            state <= ST_BUILD_OUT;
          end
        end

        ST_BUILD_OUT: begin
          ofs_start <= 1'b1;
          ofs_op <= OFS_BUILD_OUT;
          ofs_a <= mean_b;
          ofs_b <= (commit_kind == COMMIT_HOLDOVER) ? pbo16 : mean_a;
          state <= ST_CLEAR_WAIT;
        end

        ST_CLEAR_WAIT: begin
          if (ofs_done) begin
            first_load <= 1'b0;
            state <= first_load ? ST_FREE_LO : ST_IDLE;
          end
        end

        // Free-run word into the integrator, (free_freq - F_nom) * 2^32 saturated
        ST_FREE_LO: begin
          state <= ST_FREE_HI;
        end

        ST_FREE_HI: begin
          state <= ST_FREE_LOAD;
        end

        ST_FREE_LOAD: begin
          loop.req_valid <= 1'b1;
          loop.req_op <= LOOP_LOAD;
          loop.req_track <= 1'b0;
          loop_return <= RET_IDLE;
          loop.req_load <= free_load;
          state <= ST_LOOP_WAIT;
        end

        default: state <= ST_IDLE;
      endcase

    end
  end

  assign csr.servo_events = events;
  assign csr.mode = mode;
  assign csr.src_valid = src_valid;
  assign csr.src_port = src_port;
  assign csr.pbo = pbo;
  assign csr.hold_fill = hold.fill;

  assign ctl.step = step_q;

  assign pd.req_sec_low = msg_time.sec_low;
  assign pd.req_ns = msg_time.ns;
  assign pd.req_path_delay = csr.port_cfg[msg_index].path_delay;
  assign pd.req_stamp = msg.msg.stamp;
  assign pd.req_pbo = pbo16;

  assign hold.record = mode == MODE_TRACK;
  assign hold.sample = integ_q;

endmodule
