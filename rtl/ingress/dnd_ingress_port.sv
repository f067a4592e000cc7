// Receive path of one port, from the link to its merge-queue FIFO.
// We run every broadcast down a fixed pipeline next to the timestamp subtraction of its
// strobe, so pairing, the checks and the final decision all work on stage registers.
// The token bucket and the sequence window are read, judged and written back in the one
// decision cycle, so a broadcast in the next cycle sees the state this one left.
module dnd_ingress_port
  import dnd_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Only the bound checker reports it
    parameter int PORT_ID = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int WINDOW  = 64
) (
    input  logic                                clk,
    input  logic                                rst,
    input  logic                                rx_valid,
    input  logic                [   CHAN_W-1:0] rx_channel,
    input  logic                [PAYLOAD_W-1:0] rx_payload,
    input  logic                                rx_error,
    input  logic                                rx_strobe,
    /* verilator lint_off UNUSEDSIGNAL */
    // Path delay and priority belong to the servo and the selector
    input  port_cfg_t                           cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                window_clear,
    output logic                                babbling,
    output rx_events_t                          events,
           dnd_time_bus_if.user                 bus,
           dnd_tick_if.user                     ticks,
           dnd_rx_if.src                        out
);

  // Stages from the input registers to the decision
  localparam int DECISION_STAGE = 5;

  localparam int LAT_NS_W = DIST_W - OFS_FRAC_W;
  localparam int SEC_HALF_W = SEC_W / 2;
  localparam int NS_DIFF_W = NS_W + 1;

  localparam int MAP_INDEX_W = $clog2(WINDOW);
  localparam logic [SEQ_W-1:0] WINDOW_SPAN = SEQ_W'(WINDOW);
  localparam logic [SEQ_W-1:0] FAR_LIMIT = SEQ_W'((1 << (SEQ_W - 1)) - 1);

  localparam int TOKEN_W = 4;
  localparam logic [TOKEN_W-1:0] DEPTH_MIN = TOKEN_W'(4);
  localparam logic [TOKEN_W-1:0] DEPTH_MAX = TOKEN_W'(8);
  localparam int QUIET_W = $bits(cfg.babble_clear);

  typedef enum logic [1:0] {
    STROBE_IDLE     = 2'd0,
    STROBE_PENDING  = 2'd1,
    STROBE_POISONED = 2'd2
  } strobe_state_e;

  // Input registers
  logic                  s1_valid;
  logic                  s1_strobe;
  logic                  s1_error;
  logic [    CHAN_W-1:0] s1_channel;
  logic [ PAYLOAD_W-1:0] s1_payload;
  logic [     SEC_W-1:0] s1_sec;
  logic [      NS_W-1:0] s1_ns;
  logic [OFS_FRAC_W-1:0] s1_frac;
  logic [   EPOCH_W-1:0] s1_epoch;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid  <= 1'b0;
      s1_strobe <= 1'b0;
    end else begin
      s1_valid  <= rx_valid;
      s1_strobe <= rx_strobe;
    end
  end

  always_ff @(posedge clk) begin
    s1_error   <= rx_error;
    s1_channel <= rx_channel;
    s1_payload <= rx_payload;
    s1_sec     <= bus.now.sec;
    s1_ns      <= bus.now.ns;
    s1_frac    <= bus.now.frac[FRAC_W-1-:OFS_FRAC_W];
    s1_epoch   <= bus.epoch;
  end

  // Fraction less latency, CRC, filter, seconds decrements
  logic                  s2_valid;
  logic                  s2_strobe;
  logic                  s2_error;
  logic                  s2_pass;
  logic [ PAYLOAD_W-1:0] s2_payload;
  logic [     CRC_W-1:0] s2_crc;
  logic [     SEC_W-1:0] s2_sec;
  logic [SEC_HALF_W-1:0] s2_sec_low_dec;
  logic [SEC_HALF_W-1:0] s2_sec_high_dec;
  logic                  s2_sec_low_zero;
  logic [      NS_W-1:0] s2_ns;
  logic [OFS_FRAC_W-1:0] s2_frac;
  logic                  s2_frac_borrow;
  logic [  LAT_NS_W-1:0] s2_lat_ns;
  logic [   EPOCH_W-1:0] s2_epoch;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid  <= 1'b0;
      s2_strobe <= 1'b0;
    end else begin
      s2_valid  <= s1_valid;
      s2_strobe <= s1_strobe;
    end
  end

  always_ff @(posedge clk) begin
    s2_error <= s1_error;
    s2_pass <= cfg.enable && (s1_channel == cfg.channel);
    s2_payload <= s1_payload;
    s2_crc <= crc8(s1_payload[PAYLOAD_W-1:CRC_W]);
    s2_sec <= s1_sec;
    s2_sec_low_dec <= s1_sec[SEC_HALF_W-1:0] - SEC_HALF_W'(1);
    s2_sec_high_dec <= s1_sec[SEC_W-1:SEC_HALF_W] - SEC_HALF_W'(1);
    s2_sec_low_zero <= (s1_sec[SEC_HALF_W-1:0] == '0);
    s2_ns <= s1_ns;
    {s2_frac_borrow, s2_frac} <= {1'b0, s1_frac} - {1'b0, cfg.rx_latency[OFS_FRAC_W-1:0]};
    s2_lat_ns <= cfg.rx_latency[DIST_W-1:OFS_FRAC_W];
    s2_epoch <= s1_epoch;
  end

  // Nanoseconds less latency, check field and type
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload seen as a time message, only some fields are read here
  time_msg_t                  s2_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       s3_valid;
  logic                       s3_strobe;
  logic                       s3_error;
  logic                       s3_pass;
  logic                       s3_check_ok;
  logic      [ PAYLOAD_W-1:0] s3_payload;
  logic      [     SEC_W-1:0] s3_sec;
  logic      [SEC_HALF_W-1:0] s3_sec_low_dec;
  logic      [SEC_HALF_W-1:0] s3_sec_high_dec;
  logic                       s3_sec_low_zero;
  logic      [ NS_DIFF_W-1:0] s3_ns_diff;
  logic      [OFS_FRAC_W-1:0] s3_frac;
  logic      [   EPOCH_W-1:0] s3_epoch;

  assign s2_view = time_msg_t'(s2_payload);

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid  <= 1'b0;
      s3_strobe <= 1'b0;
    end else begin
      s3_valid  <= s2_valid;
      s3_strobe <= s2_strobe;
    end
  end

  always_ff @(posedge clk) begin
    s3_error <= s2_error;
    s3_pass <= s2_pass;
    s3_check_ok <= (s2_crc == s2_view.check)
        && (s2_view.msg_type == MSG_TIME || s2_view.msg_type == MSG_SECONDS)
        && (s2_view.msg_type != MSG_TIME || s2_view.ns < NS_PER_SEC);
    s3_payload <= s2_payload;
    s3_sec <= s2_sec;
    s3_sec_low_dec <= s2_sec_low_dec;
    s3_sec_high_dec <= s2_sec_high_dec;
    s3_sec_low_zero <= s2_sec_low_zero;
    s3_ns_diff <= {1'b0, s2_ns} - NS_DIFF_W'(s2_lat_ns) - NS_DIFF_W'(s2_frac_borrow);
    s3_frac <= s2_frac;
    s3_epoch <= s2_epoch;
  end

  // Borrow a second when the nanoseconds went negative
  logic                   s4_valid;
  logic                   s4_strobe;
  logic                   s4_error;
  logic                   s4_pass;
  logic                   s4_check_ok;
  logic   [PAYLOAD_W-1:0] s4_payload;
  stamp_t                 s4_stamp;
  logic   [  EPOCH_W-1:0] s4_epoch;
  logic                   s3_borrow;

  assign s3_borrow = s3_ns_diff[NS_W];

  always_ff @(posedge clk) begin
    if (rst) begin
      s4_valid  <= 1'b0;
      s4_strobe <= 1'b0;
    end else begin
      s4_valid  <= s3_valid;
      s4_strobe <= s3_strobe;
    end
  end

  always_ff @(posedge clk) begin
    s4_error      <= s3_error;
    s4_pass       <= s3_pass;
    s4_check_ok   <= s3_check_ok;
    s4_payload    <= s3_payload;
    s4_epoch      <= s3_epoch;
    s4_stamp.frac <= s3_frac;
    if (s3_borrow) begin
      s4_stamp.ns <= s3_ns_diff[NS_W-1:0] + NS_PER_SEC;
      s4_stamp.sec[SEC_HALF_W-1:0] <= s3_sec_low_dec;
      s4_stamp.sec[SEC_W-1:SEC_HALF_W] <=
          s3_sec_low_zero ? s3_sec_high_dec : s3_sec[SEC_W-1:SEC_HALF_W];
    end else begin
      s4_stamp.ns  <= s3_ns_diff[NS_W-1:0];
      s4_stamp.sec <= s3_sec;
    end
  end

  // Strobe pairing
  strobe_state_e               strobe_state;
  strobe_state_e               strobe_next;
  stamp_t                      kept_stamp;
  logic          [EPOCH_W-1:0] kept_epoch;
  logic                        keep_stamp;
  logic                        paired;
  logic                        use_kept;
  logic                        framing;

  always_comb begin
    strobe_next = strobe_state;
    keep_stamp  = 1'b0;
    paired      = 1'b0;
    use_kept    = 1'b0;
    framing     = 1'b0;
    unique case (strobe_state)
      STROBE_PENDING: begin
        if (s4_valid) begin
          paired   = 1'b1;
          use_kept = 1'b1;
          if (s4_strobe) begin
            keep_stamp = 1'b1;
          end else begin
            strobe_next = STROBE_IDLE;
          end
        end else if (s4_strobe) begin
          framing     = 1'b1;
          strobe_next = STROBE_POISONED;
        end
      end
      STROBE_POISONED: begin
        if (s4_valid || s4_strobe) begin
          framing = 1'b1;
        end
        if (s4_valid && s4_strobe) begin
          keep_stamp  = 1'b1;
          strobe_next = STROBE_PENDING;
        end else if (s4_valid) begin
          strobe_next = STROBE_IDLE;
        end
      end
      default: begin
        if (s4_valid && s4_strobe) begin
          paired = 1'b1;
        end else if (s4_valid) begin
          framing = 1'b1;
        end else if (s4_strobe) begin
          keep_stamp  = 1'b1;
          strobe_next = STROBE_PENDING;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      strobe_state <= STROBE_IDLE;
    end else begin
      strobe_state <= strobe_next;
    end
  end

  always_ff @(posedge clk) begin
    if (keep_stamp) begin
      kept_stamp <= s4_stamp;
      kept_epoch <= s4_epoch;
    end
  end

  // Early drop reasons and the paired message
  logic    s5_framing;
  logic    s5_error;
  logic    s5_bad_check;
  logic    s5_live;
  rx_msg_t s5_msg;

  always_ff @(posedge clk) begin
    if (rst) begin
      s5_framing   <= 1'b0;
      s5_error     <= 1'b0;
      s5_bad_check <= 1'b0;
      s5_live      <= 1'b0;
    end else begin
      s5_framing   <= framing;
      s5_error     <= paired && s4_pass && s4_error;
      s5_bad_check <= paired && s4_pass && !s4_error && !s4_check_ok;
      s5_live      <= paired && s4_pass && !s4_error && s4_check_ok;
    end
  end

  always_ff @(posedge clk) begin
    s5_msg.payload <= s4_payload;
    s5_msg.stamp   <= use_kept ? kept_stamp : s4_stamp;
    s5_msg.epoch   <= use_kept ? kept_epoch : s4_epoch;
  end

  // Ticks and clears delayed to the decision, so that they act in input-cycle order
  logic [DECISION_STAGE-1:0] tick_delay;
  logic [DECISION_STAGE-1:0] clear_delay;
  logic                      tick_now;
  logic                      clear_now;

  always_ff @(posedge clk) begin
    if (rst) begin
      tick_delay  <= '0;
      clear_delay <= '0;
    end else begin
      tick_delay  <= {tick_delay[DECISION_STAGE-2:0], ticks.upd_tick};
      clear_delay <= {clear_delay[DECISION_STAGE-2:0], window_clear};
    end
  end

  assign tick_now  = tick_delay[DECISION_STAGE-1];
  assign clear_now = clear_delay[DECISION_STAGE-1];

  // Decision state
  logic      [TOKEN_W-1:0] tokens_used;
  logic      [QUIET_W-1:0] quiet_intervals;
  logic                    anchored;
  logic      [  SEQ_W-1:0] highest;
  logic      [ WINDOW-1:0] seen_map;
  logic      [   ID_W-1:0] anchor_id;
  logic                    candidate_valid;
  logic      [  SEQ_W-1:0] candidate;

  // Rate limiter
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload seen as a time message, only some fields are read here
  time_msg_t               s5_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    is_time;
  logic      [TOKEN_W-1:0] depth;
  logic      [TOKEN_W-1:0] used_now;
  logic                    token_ok;

  assign s5_view = time_msg_t'(s5_msg.payload);
  assign is_time = (s5_view.msg_type == MSG_TIME);

  always_comb begin
    depth = cfg.bucket_depth;
    if (cfg.bucket_depth < DEPTH_MIN) begin
      depth = DEPTH_MIN;
    end else if (cfg.bucket_depth > DEPTH_MAX) begin
      depth = DEPTH_MAX;
    end
  end

  assign used_now = tick_now ? '0 : tokens_used;
  assign token_ok = (used_now < depth);

  // Sequence window
  logic                   anchored_now;
  logic                   candidate_now;
  logic                   fresh;
  logic [      SEQ_W-1:0] ahead_by;
  logic [      SEQ_W-1:0] behind_by;
  logic [      SEQ_W-1:0] past_candidate;
  logic                   in_ahead;
  logic                   in_behind;
  logic                   seen;
  logic                   follows;
  logic [MAP_INDEX_W-1:0] ahead_index;
  logic [MAP_INDEX_W-1:0] behind_index;

  assign anchored_now = anchored && !clear_now;
  assign candidate_now = candidate_valid && !clear_now;
  assign fresh = !anchored_now || (s5_view.identity != anchor_id);

  assign ahead_by = s5_view.seq - highest;
  assign behind_by = highest - s5_view.seq;
  assign past_candidate = s5_view.seq - candidate;
  assign in_ahead = (ahead_by != '0) && (ahead_by <= WINDOW_SPAN);
  assign in_behind = (behind_by != '0) && (behind_by <= WINDOW_SPAN);
  assign ahead_index = MAP_INDEX_W'(ahead_by - SEQ_W'(1));
  assign behind_index = MAP_INDEX_W'(behind_by - SEQ_W'(1));
  assign seen = seen_map[behind_index];
  assign follows = candidate_now && (past_candidate != '0) && (past_candidate <= WINDOW_SPAN);

  // Outcome, in the order of the window rules
  logic take_anchor;
  logic take_move;
  logic take_late;
  logic take_resync;
  logic drop_duplicate;
  logic drop_far;
  logic drop_stale;
  logic offer;
  logic enqueue;
  logic window_seen;

  always_comb begin
    take_anchor    = 1'b0;
    take_move      = 1'b0;
    take_late      = 1'b0;
    take_resync    = 1'b0;
    drop_duplicate = 1'b0;
    drop_far       = 1'b0;
    drop_stale     = 1'b0;
    if (fresh) begin
      take_anchor = 1'b1;
    end else if (ahead_by == '0) begin
      drop_duplicate = 1'b1;
    end else if (in_ahead) begin
      take_move = 1'b1;
    end else if (in_behind) begin
      drop_duplicate = seen;
      take_late = !seen;
    end else if (follows) begin
      take_resync = 1'b1;
    end else if (ahead_by <= FAR_LIMIT) begin
      drop_far = 1'b1;
    end else begin
      drop_stale = 1'b1;
    end
  end

  assign window_seen = s5_live && token_ok && is_time;
  assign offer = s5_live && token_ok && (!is_time || !(drop_duplicate || drop_far || drop_stale));
  assign out.valid = offer;
  assign out.msg = s5_msg;
  assign enqueue = offer && out.ready;

  // Bucket
  always_ff @(posedge clk) begin
    if (rst) begin
      tokens_used <= '0;
    end else if (enqueue) begin
      tokens_used <= used_now + TOKEN_W'(1);
    end else begin
      tokens_used <= used_now;
    end
  end

  // Window
  always_ff @(posedge clk) begin
    if (rst) begin
      anchored        <= 1'b0;
      candidate_valid <= 1'b0;
    end else if (enqueue && is_time && (take_anchor || take_resync)) begin
      anchored        <= 1'b1;
      candidate_valid <= 1'b0;
    end else if (window_seen && !enqueue && drop_far) begin
      anchored        <= anchored_now;
      candidate_valid <= 1'b1;
    end else if (window_seen && (enqueue || drop_duplicate || drop_stale)) begin
      anchored        <= anchored_now;
      candidate_valid <= 1'b0;
    end else begin
      anchored        <= anchored_now;
      candidate_valid <= candidate_now;
    end
  end

  always_ff @(posedge clk) begin
    if (window_seen && drop_far) begin
      candidate <= s5_view.seq;
    end
    if (enqueue && is_time) begin
      if (take_anchor || take_resync) begin
        highest   <= s5_view.seq;
        seen_map  <= '0;
        anchor_id <= s5_view.identity;
      end else if (take_move) begin
        highest  <= s5_view.seq;
        seen_map <= WINDOW'({seen_map, 1'b1} << ahead_index);
      end else if (take_late) begin
        seen_map[behind_index] <= 1'b1;
      end
    end
  end

  // Babbling
  logic rate_drop;
  logic [QUIET_W:0] quiet_limit;

  assign rate_drop   = s5_live && !token_ok;
  assign quiet_limit = (cfg.babble_clear == '0) ? (QUIET_W + 1)'(1) : {1'b0, cfg.babble_clear};

  always_ff @(posedge clk) begin
    if (rst) begin
      babbling        <= 1'b0;
      quiet_intervals <= '0;
    end else if (rate_drop) begin
      babbling        <= 1'b1;
      quiet_intervals <= '0;
    end else if (tick_now && babbling) begin
      if ({1'b0, quiet_intervals} + (QUIET_W + 1)'(1) >= quiet_limit) begin
        babbling        <= 1'b0;
        quiet_intervals <= '0;
      end else begin
        quiet_intervals <= quiet_intervals + QUIET_W'(1);
      end
    end
  end

  // Events
  always_ff @(posedge clk) begin
    if (rst) begin
      events <= '0;
    end else begin
      events            <= '0;
      events.framing    <= s5_framing;
      events.error_flag <= s5_error;
      events.bad_check  <= s5_bad_check;
      events.rate       <= rate_drop;
      if (window_seen) begin
        events.duplicate <= drop_duplicate;
        events.stale     <= drop_stale;
        events.far_ahead <= drop_far;
      end
      events.fifo_full <= offer && !out.ready;
      events.accepted  <= enqueue;
      events.resync    <= enqueue && is_time && take_resync;
    end
  end

endmodule
