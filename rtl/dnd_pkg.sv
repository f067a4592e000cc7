// Shared widths, formats, broadcast layout and configuration types
package dnd_pkg;

  // Ports and clock
  localparam int NUM_PORTS = 8;
  localparam int PORT_W = 3;
  localparam int CYCLE_W = 16;
  localparam int EPOCH_W = 2;

  // Time of day. The counter keeps 30 bits of ns, and the outputs and registers show a
  // 32-bit field whose upper bits are zero.
  localparam int SEC_W = 48;
  localparam int NS_W = 30;
  localparam int NS_FIELD_W = 32;
  localparam int FRAC_W = 40;
  localparam int BUS_FRAC_W = 16;
  localparam logic [NS_W-1:0] NS_PER_SEC = 30'd1_000_000_000;

  // Frequency word, 2 integer bits of ns and 40 fraction bits
  localparam int FREQ_W = 42;
  localparam logic [FREQ_W-1:0] FREQ_NOM = 42'h1AA_AAAA_AAAB;
  localparam int CLAMP_W = 29;
  localparam logic [CLAMP_W-1:0] CLAMP_MAX = 29'd366_503_876;

  // Loop integrator, signed offset from FREQ_NOM with 32 fraction bits below the LSB
  localparam int INTEG_FRAC_W = 32;
  localparam int INTEG_W = 64;

  // Phase offset, signed ns modulo 16 s with 16 fraction bits
  localparam int OFS_FRAC_W = 16;
  localparam int OFS_NS_W = 34;
  localparam int OFS_W = OFS_NS_W + OFS_FRAC_W;

  // Loop input, saturated to +/-2^31 ns with 16 fraction bits
  localparam int U_W = 48;

  // Programmed distances (latency, path delay, thresholds), unsigned ns with 16 fraction bits
  localparam int DIST_W = 32;

  // Full-width build-out offset, signed seconds plus ns and the offset fraction
  localparam int PBO_SEC_W = SEC_W + 1;

  // Broadcast
  localparam int CHAN_W = 8;
  localparam int PAYLOAD_W = 64;
  localparam int SEQ_W = 10;
  localparam int ID_W = 4;
  localparam int QUAL_W = 4;
  localparam int CRC_W = 8;
  localparam logic [CRC_W-1:0] CRC_POLY = 8'h2F;
  localparam logic [CRC_W-1:0] CRC_INIT = 8'hFF;
  localparam logic [QUAL_W-1:0] QUAL_UNUSABLE = 4'd15;

  // Regenerator
  localparam int LEAD_W = 7;
  localparam int RATE_LOG2_W = 5;

  // Configuration fields
  localparam int PRIORITY_W = 4;
  localparam int BUCKET_W = 4;
  localparam int BABBLE_W = 8;
  localparam int GAIN_MANTISSA_W = 16;
  localparam int GAIN_SHIFT_AMOUNT_W = 6;
  localparam int LOCK_COUNT_W = 16;
  localparam int STEP_THR_W = 32;
  localparam int GATE_K_W = 8;
  localparam int WARMUP_W = 8;
  localparam int RUN_LEN_W = 4;
  localparam int WINDOW_LOG2_W = 5;
  localparam int DRIFT_W = 32;
  localparam int SEL_COUNT_W = 8;
  localparam int SEL_TIMER_W = 16;
  localparam int INTERVAL_W = 30;
  localparam int INTERVAL_FRAC_W = 16;
  localparam int PPS_WIDTH_W = 24;

  // Holdover ring fill, 0 to 32 blocks
  localparam int HOLD_FILL_W = 6;

  typedef enum logic [1:0] {
    MSG_TIME    = 2'd0,
    MSG_SECONDS = 2'd1,
    MSG_RSVD2   = 2'd2,
    MSG_RSVD3   = 2'd3
  } msg_type_e;

  typedef struct packed {
    msg_type_e         msg_type;
    logic [NS_W-1:0]   ns;
    logic [3:0]        sec_low;
    logic [SEQ_W-1:0]  seq;
    logic [ID_W-1:0]   identity;
    logic [QUAL_W-1:0] quality;
    logic [1:0]        reserved;
    logic [CRC_W-1:0]  check;
  } time_msg_t;

  typedef struct packed {
    msg_type_e        msg_type;
    logic [SEC_W-1:0] sec;
    logic [ID_W-1:0]  identity;
    logic [1:0]       reserved;
    logic [CRC_W-1:0] check;
  } seconds_msg_t;

  typedef enum logic [1:0] {
    MODE_FREE_RUN = 2'd0,
    MODE_ACQUIRE  = 2'd1,
    MODE_TRACK    = 2'd2,
    MODE_HOLDOVER = 2'd3
  } loop_mode_e;

  typedef enum logic [2:0] {
    PORT_DISABLED   = 3'd0,
    PORT_QUALIFYING = 3'd1,
    PORT_STANDBY    = 3'd2,
    PORT_SELECTED   = 3'd3,
    PORT_FAILED     = 3'd4,
    PORT_HOLD_OFF   = 3'd5
  } port_state_e;

  typedef enum logic [1:0] {
    GATE_SAMPLE  = 2'd0,
    GATE_RESTART = 2'd1,
    GATE_ADJUST  = 2'd2
  } gate_op_e;

  typedef enum logic [1:0] {
    LOOP_UPDATE = 2'd0,
    LOOP_LOAD   = 2'd1,
    LOOP_SWITCH = 2'd2
  } loop_op_e;

  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } time_t;

  // Normalized step, signed seconds with a non-negative ns and fraction
  typedef struct packed {
    logic signed [SEC_W-1:0] sec;
    logic [NS_W-1:0]         ns;
    logic [FRAC_W-1:0]       frac;
  } step_t;

  typedef struct packed {
    logic signed [PBO_SEC_W-1:0] sec;
    logic [NS_W-1:0]             ns;
    logic [OFS_FRAC_W-1:0]       frac;
  } pbo_t;

  // Arrival timestamp, full seconds with the upper fraction bits
  typedef struct packed {
    logic [SEC_W-1:0]      sec;
    logic [NS_W-1:0]       ns;
    logic [OFS_FRAC_W-1:0] frac;
  } stamp_t;

  // Accepted message as it leaves ingress
  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    stamp_t               stamp;
    logic [EPOCH_W-1:0]   epoch;
  } rx_msg_t;

  // Message as the merge queue hands it to the servo
  typedef struct packed {
    logic [PORT_W-1:0] port;
    rx_msg_t           msg;
  } queue_msg_t;

  // Ingress drop and event reasons, one pulse each
  typedef struct packed {
    logic framing;
    logic error_flag;
    logic bad_check;
    logic rate;
    logic duplicate;
    logic stale;
    logic far_ahead;
    logic resync;
    logic fifo_full;
    logic accepted;
  } rx_events_t;

  localparam int RX_EVENTS = $bits(rx_events_t);

  // Servo events, one pulse each
  typedef struct packed {
    logic epoch_drop;
    logic outlier;
    logic real_step;
    logic step;
    logic seconds_step;
    logic select_change;
    logic holdover_entry;
    logic lock_gained;
    logic lock_lost;
    logic clamp_hit;
  } servo_events_t;

  localparam int SERVO_EVENTS = $bits(servo_events_t);

  // Configuration, per port
  typedef struct packed {
    logic                  enable;
    logic [CHAN_W-1:0]     channel;
    logic [DIST_W-1:0]     rx_latency;
    logic [DIST_W-1:0]     path_delay;
    logic [PRIORITY_W-1:0] priority_level;
    logic [BUCKET_W-1:0]   bucket_depth;
    logic [BABBLE_W-1:0]   babble_clear;
  } port_cfg_t;

  typedef struct packed {
    logic [GAIN_MANTISSA_W-1:0]     mant;
    logic [GAIN_SHIFT_AMOUNT_W-1:0] shift;
  } gain_t;

  typedef struct packed {
    logic                    servo_enable;
    logic [FREQ_W-1:0]       free_freq;
    gain_t                   kp_acq;
    gain_t                   ki_acq;
    gain_t                   kp_trk;
    gain_t                   ki_trk;
    logic [CLAMP_W-1:0]      clamp;
    logic [DIST_W-1:0]       lock_thr;
    logic [LOCK_COUNT_W-1:0] lock_count;
    logic [DIST_W-1:0]       unlock_thr;
    logic [LOCK_COUNT_W-1:0] unlock_count;
    logic [STEP_THR_W-1:0]   step_thr;
  } loop_cfg_t;

  typedef struct packed {
    logic [GATE_K_W-1:0]  k;
    logic [WARMUP_W-1:0]  warmup;
    logic [RUN_LEN_W-1:0] run_len;
    logic [DIST_W-1:0]    floor;
    logic [DIST_W-1:0]    run_tol;
    logic [DIST_W-1:0]    d_init;
  } gate_cfg_t;

  typedef struct packed {
    logic [WINDOW_LOG2_W-1:0] window_log2;
    logic [DRIFT_W-1:0]       max_drift;
  } hold_cfg_t;

  typedef struct packed {
    logic                   revertive;
    logic [SEL_COUNT_W-1:0] qualify_count;
    logic [SEL_COUNT_W-1:0] loss_count;
    logic [QUAL_W-1:0]      accept_quality;
    logic [QUAL_W-1:0]      hysteresis;
    logic [SEL_TIMER_W-1:0] hold_off;
    logic [SEL_TIMER_W-1:0] wait_restore;
  } sel_cfg_t;

  typedef struct packed {
    logic [INTERVAL_W-1:0]      upd_interval;
    logic [INTERVAL_FRAC_W-1:0] upd_interval_frac;
    logic [PPS_WIDTH_W-1:0]     pps_width;
    logic [NS_W-1:0]            tick_period;
    logic [RATE_LOG2_W-1:0]     regen_rate_log2;
  } tick_cfg_t;

  typedef struct packed {
    logic [NUM_PORTS-1:0] tx_enable;
    logic [CHAN_W-1:0]    channel;
    logic [LEAD_W-1:0]    lead;
    logic [ID_W-1:0]      identity;
  } regen_cfg_t;

  // Software commands, one-cycle pulses from the register block
  typedef struct packed {
    logic  step_req;
    step_t step;
    logic  pbo_clear;
  } sw_cmd_t;

  // CRC-8, polynomial 0x2F, initial value 0xFF, MSB first over payload bits 63:8, no final XOR
  function automatic logic [CRC_W-1:0] crc8(input logic [PAYLOAD_W-1:CRC_W] data);
    logic [CRC_W-1:0] crc;
    crc = CRC_INIT;
    for (int i = PAYLOAD_W - 1; i >= CRC_W; i--) begin
      if (crc[CRC_W-1] ^ data[i]) begin
        crc = {crc[CRC_W-2:0], 1'b0} ^ CRC_POLY;
      end else begin
        crc = {crc[CRC_W-2:0], 1'b0};
      end
    end
    return crc;
  endfunction

endpackage
