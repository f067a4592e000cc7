// We send our own time broadcasts. Each grid event takes the launch lock, picks the launch
// cycle L = snap_cycle + lead and computes T(L) = T_snap + lead * F_snap in a short pipeline
// of 32-bit segments. The message is then offered on every enabled port until the link
// answers or cycle L arrives, and the first time message of a second is followed by a
// full-seconds message under a lock of its own.
module dnd_regenerator
  import dnd_pkg::*;
#(
    // The build's own port count overrides the package's shipped count on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter logic [NS_W-1:0] NS_ROLLOVER = NS_PER_SEC,
    parameter logic [LEAD_W-1:0] LEAD_MIN = LEAD_W'(16),
    parameter logic [LEAD_W-1:0] LEAD_MAX = LEAD_W'(64)
) (
    input  logic                                               clk,
    input  logic                                               rst,
           dnd_time_bus_if.user                                bus,
           dnd_tick_if.user                                    ticks,
           dnd_lock_if.regen                                   lock,
           dnd_csr_if.regen                                    csr,
    output logic                [NUM_PORTS-1:0]                tx_valid,
    output logic                [NUM_PORTS-1:0][   CHAN_W-1:0] tx_channel,
    output logic                [NUM_PORTS-1:0][PAYLOAD_W-1:0] tx_payload,
    output logic                [NUM_PORTS-1:0][  CYCLE_W-1:0] tx_launch,
    input  logic                [NUM_PORTS-1:0]                tx_commit,
    input  logic                [NUM_PORTS-1:0]                tx_refuse
);

  localparam int DIGIT_W = 16;
  localparam int SEG_W = 32;
  localparam int TOP_DIGIT_W = FREQ_W - 2 * DIGIT_W;
  localparam int PART_W = DIGIT_W + LEAD_W;
  localparam int TOP_PART_W = TOP_DIGIT_W + LEAD_W;
  localparam int MID_W = PART_W + 1;
  localparam int PROD_HI_W = TOP_PART_W + 1;
  localparam int FRAC_HI_W = FRAC_W - SEG_W;
  localparam int SEC_HI_W = SEC_W - SEG_W;
  localparam int BUILD_STAGES = 6;

  typedef enum logic [1:0] {
    LOCK_IDLE,
    LOCK_WAIT,
    LOCK_HOLD,
    LOCK_RELEASE
  } lock_state_e;

  lock_state_e                      lock_state_q;
  logic                             req_q;
  logic                             grid_pending_q;
  logic                             seconds_due_q;
  logic                             grid_event;
  logic                             start;
  logic                             start_seconds;
  logic                             granted;
  logic                             launch_due;
  logic                             build_idle;

  // Broadcast settings, taken when the lock is requested
  msg_type_e                        kind_q;
  logic         [    NUM_PORTS-1:0] ports_q;
  logic         [       CHAN_W-1:0] channel_q;
  logic         [         ID_W-1:0] identity_q;
  logic         [       LEAD_W-1:0] lead_q;
  logic         [       LEAD_W-1:0] lead_clamped;

  // Build pipeline
  logic         [ BUILD_STAGES-1:0] stage_q;
  logic         [      CYCLE_W-1:0] launch_q;
  logic         [      CYCLE_W-1:0] last_offer_q;
  logic         [       PART_W-1:0] part0_q;
  logic         [       PART_W-1:0] part1_q;
  logic         [   TOP_PART_W-1:0] part2_q;
  logic         [        MID_W-1:0] mid_q;
  logic         [    PROD_HI_W-1:0] prod_hi_q;
  logic         [          SEG_W:0] frac_lo_q;
  logic         [          SEG_W:0] sec_lo_inc_q;
  logic         [     SEC_HI_W-1:0] sec_hi_inc_q;
  logic         [      FRAC_HI_W:0] frac_hi_sum;
  logic                             frac_carry_q;
  logic         [         NS_W-1:0] ns_plain_q;
  logic         [         NS_W-1:0] ns_carry_q;
  logic         [         NS_W-1:0] ns_sum_q;
  logic         [           NS_W:0] ns_less_q;
  logic         [        SEC_W-1:0] sec_q;
  logic         [PAYLOAD_W-1:CRC_W] body_q;
  logic                             new_second;
  logic         [      CYCLE_W-1:0] remaining;
  logic                             late;

  // Sequence and seconds tracking
  logic         [        SEQ_W-1:0] sequence_q;
  logic         [        SEC_W-1:0] last_sec_q;
  logic                             last_sec_valid_q;

  // Offers
  logic         [    NUM_PORTS-1:0] offer_q;
  logic         [    NUM_PORTS-1:0] answered_commit_q;
  logic         [    NUM_PORTS-1:0] answered_refuse_q;
  logic                             sent_q;
  logic         [    PAYLOAD_W-1:0] payload_q;

  // Message layouts. Their check field stays unused because the next stage fills it in.
  /* verilator lint_off UNUSEDSIGNAL */
  time_msg_t                        time_msg;
  seconds_msg_t                     seconds_msg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lock sequencing
  assign grid_event = ticks.grid && (csr.regen_cfg.tx_enable[NUM_PORTS-1:0] != '0);
  assign start_seconds = seconds_due_q;
  assign start = (lock_state_q == LOCK_IDLE) && !lock.grant &&
      (seconds_due_q || grid_pending_q || grid_event);
  assign granted = (lock_state_q == LOCK_WAIT) && lock.grant;
  assign build_idle = !granted && (stage_q == '0);

  assign lead_clamped = (csr.regen_cfg.lead < LEAD_MIN) ? LEAD_MIN :
      (csr.regen_cfg.lead > LEAD_MAX) ? LEAD_MAX : csr.regen_cfg.lead;

  always_ff @(posedge clk) begin
    if (rst) begin
      lock_state_q <= LOCK_IDLE;
      req_q <= 1'b0;
      grid_pending_q <= 1'b0;
      seconds_due_q <= 1'b0;
    end else begin
      unique case (lock_state_q)
        LOCK_IDLE: begin
          if (start) begin
            lock_state_q <= LOCK_WAIT;
            req_q <= 1'b1;
          end
        end
        LOCK_WAIT: begin
          if (lock.grant) begin
            lock_state_q <= LOCK_HOLD;
          end
        end
        LOCK_HOLD: begin
          // Keep the lock until bus cycle L, or a late snapshot's L has passed, and until the
          // build no longer reads the snapshot.
          if (launch_due && build_idle) begin
            lock_state_q <= LOCK_RELEASE;
            req_q <= 1'b0;
          end
        end
        LOCK_RELEASE: begin
          if (!lock.grant) begin
            lock_state_q <= LOCK_IDLE;
          end
        end
        default: lock_state_q <= LOCK_IDLE;
      endcase

      // Pending work
      if (start && start_seconds) begin
        seconds_due_q <= 1'b0;
      end else if (stage_q[BUILD_STAGES-1] && (kind_q == MSG_TIME) && new_second) begin
        seconds_due_q <= 1'b1;
      end
      if (grid_event) begin
        grid_pending_q <= !(start && !start_seconds && !grid_pending_q);
      end else if (start && !start_seconds) begin
        grid_pending_q <= 1'b0;
      end
    end
  end

  // Settings of the broadcast
  always_ff @(posedge clk) begin
    if (start) begin
      kind_q <= start_seconds ? MSG_SECONDS : MSG_TIME;
      ports_q <= csr.regen_cfg.tx_enable[NUM_PORTS-1:0];
      channel_q <= csr.regen_cfg.channel;
      identity_q <= csr.regen_cfg.identity;
      lead_q <= lead_clamped;
    end
  end

  // Stage valids
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[BUILD_STAGES-2:0], granted};
    end
  end

  // Partial products of lead * F and the seconds plus one
  always_ff @(posedge clk) begin
    if (granted) begin
      part0_q <= lock.snap_freq[DIGIT_W-1:0] * lead_q;
      part1_q <= lock.snap_freq[2*DIGIT_W-1:DIGIT_W] * lead_q;
      part2_q <= lock.snap_freq[FREQ_W-1:2*DIGIT_W] * lead_q;
      sec_lo_inc_q <= {1'b0, lock.snap_time.sec[SEG_W-1:0]} + (SEG_W + 1)'(1);
      launch_q <= lock.snap_cycle + CYCLE_W'(lead_q);
    end
  end

  // Middle digit of the product and upper seconds
  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      mid_q <= MID_W'(part0_q[PART_W-1:DIGIT_W]) + MID_W'(part1_q);
      sec_hi_inc_q <= lock.snap_time.sec[SEC_W-1:SEG_W] + SEC_HI_W'(sec_lo_inc_q[SEG_W]);
      last_offer_q <= launch_q - CYCLE_W'(1);
    end
  end

  // Upper product and lower fraction sum
  always_ff @(posedge clk) begin
    if (stage_q[1]) begin
      prod_hi_q <= PROD_HI_W'(part2_q) + PROD_HI_W'(mid_q[MID_W-1:DIGIT_W]);
      frac_lo_q <= {1'b0, lock.snap_time.frac[SEG_W-1:0]} +
          {1'b0, mid_q[DIGIT_W-1:0], part0_q[DIGIT_W-1:0]};
    end
  end

  // Fraction carry, and the nanoseconds with and without it
  assign frac_hi_sum = {1'b0, lock.snap_time.frac[FRAC_W-1:SEG_W]} +
      {1'b0, prod_hi_q[FRAC_HI_W-1:0]} + (FRAC_HI_W + 1)'(frac_lo_q[SEG_W]);

  always_ff @(posedge clk) begin
    if (stage_q[2]) begin
      frac_carry_q <= frac_hi_sum[FRAC_HI_W];
      ns_plain_q   <= lock.snap_time.ns + NS_W'(prod_hi_q[PROD_HI_W-1:FRAC_HI_W]);
      ns_carry_q   <= lock.snap_time.ns + NS_W'(prod_hi_q[PROD_HI_W-1:FRAC_HI_W]) + NS_W'(1);
    end
  end

  // Nanosecond rollover
  always_ff @(posedge clk) begin
    if (stage_q[3]) begin
      ns_sum_q  <= frac_carry_q ? ns_carry_q : ns_plain_q;
      ns_less_q <= {1'b0, frac_carry_q ? ns_carry_q : ns_plain_q} - {1'b0, NS_ROLLOVER};
    end
  end

  // Message body
  always_comb begin
    logic [ NS_W-1:0] ns;
    logic [SEC_W-1:0] sec;
    ns = ns_less_q[NS_W] ? ns_sum_q : ns_less_q[NS_W-1:0];
    sec = ns_less_q[NS_W] ? lock.snap_time.sec : {sec_hi_inc_q, sec_lo_inc_q[SEG_W-1:0]};

    time_msg = '0;
    time_msg.msg_type = MSG_TIME;
    time_msg.ns = ns;
    time_msg.sec_low = sec[$bits(time_msg.sec_low)-1:0];
    time_msg.seq = sequence_q;
    time_msg.identity = identity_q;
    time_msg.quality = csr.own_quality;

    seconds_msg = '0;
    seconds_msg.msg_type = MSG_SECONDS;
    seconds_msg.sec = sec;
    seconds_msg.identity = identity_q;
  end

  always_ff @(posedge clk) begin
    if (stage_q[4]) begin
      body_q <= (kind_q == MSG_TIME) ? time_msg[PAYLOAD_W-1:CRC_W] : seconds_msg[PAYLOAD_W-1:CRC_W];
      sec_q <= ns_less_q[NS_W] ? lock.snap_time.sec : {sec_hi_inc_q, sec_lo_inc_q[SEG_W-1:0]};
    end
  end

  // Check field and offer. remaining is L - bus.cycle modulo 2^16, so it is zero at L and
  // has its sign bit set once L has passed.
  assign remaining = launch_q - bus.cycle;
  assign launch_due = (remaining == '0) || remaining[CYCLE_W-1];
  assign late = (remaining < CYCLE_W'(2)) || (remaining > CYCLE_W'(LEAD_MAX));
  assign new_second = !last_sec_valid_q || (sec_q != last_sec_q);

  always_ff @(posedge clk) begin
    if (stage_q[BUILD_STAGES-1]) begin
      payload_q <= {body_q, crc8(body_q)};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sequence_q <= '0;
      last_sec_q <= '0;
      last_sec_valid_q <= 1'b0;
    end else if (stage_q[BUILD_STAGES-1] && (kind_q == MSG_TIME)) begin
      sequence_q <= sequence_q + SEQ_W'(1);
      last_sec_q <= sec_q;
      last_sec_valid_q <= 1'b1;
    end
  end

  // Offers and answers
  always_ff @(posedge clk) begin
    if (rst) begin
      offer_q <= '0;
      answered_commit_q <= '0;
      answered_refuse_q <= '0;
      sent_q <= 1'b0;
    end else begin
      sent_q <= stage_q[BUILD_STAGES-1];
      for (int p = 0; p < NUM_PORTS; p++) begin
        answered_commit_q[p] <= 1'b0;
        answered_refuse_q[p] <= 1'b0;
        if (stage_q[BUILD_STAGES-1]) begin
          offer_q[p] <= ports_q[p] && !late;
          answered_refuse_q[p] <= ports_q[p] && late;
        end else if (offer_q[p]) begin
          if (tx_commit[p]) begin
            offer_q[p] <= 1'b0;
            answered_commit_q[p] <= 1'b1;
          end else if (tx_refuse[p] || (bus.cycle == last_offer_q)) begin
            offer_q[p] <= 1'b0;
            answered_refuse_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  // Outputs, tx_valid gated by rst as well, because rst asserts ahead of the clock
  assign lock.req = req_q;
  assign tx_valid = offer_q & {NUM_PORTS{!rst}};
  assign csr.tx_sent = sent_q;
  assign csr.tx_commit = answered_commit_q;
  assign csr.tx_refuse = answered_refuse_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_channel[p] = channel_q;
      tx_payload[p] = payload_q;
      tx_launch[p]  = launch_q;
    end
  end

endmodule
