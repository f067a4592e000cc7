// Register block: configuration of every unit, status, event counters and interrupt.
// We keep each writable register as a 32-bit word with a mask of its implemented bits and
// drive the configuration structs straight from those words. The write side decodes the
// address at the AW handshake, and reads go through a two-stage mux with snapshots for the
// wide values that the block changes by itself.
module dnd_regs
  import dnd_pkg::*;
  import dnd_regs_pkg::*;
#(
    // The build's own port count overrides the package's shipped count on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_PORTS  = dnd_pkg::NUM_PORTS,
    /* verilator lint_on VARHIDDEN */
    parameter bit DRIFT_EN   = 1'b1,
    parameter bit REGEN_EN   = 1'b1,
    parameter int AXI_ADDR_W = 12,
    parameter int COUNTER_W  = 32
) (
    input logic clk,
    input logic rst,

    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits 1:0 and the protection attributes are ignored
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           2:0] s_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [          31:0] s_axi_wdata,
    input  logic [           3:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [          31:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,

    dnd_time_bus_if.user bus,
    dnd_sel_if.monitor   sel,
    dnd_csr_if.regs      csr,

    output logic irq
);

  // Config word layouts
  localparam int FREQ_HI_W = FREQ_W - DATA_W;
  localparam int FRAC_HI_W = FRAC_W - DATA_W;
  localparam int SEC_HI_W = SEC_W - DATA_W;
  localparam int GAIN_SHIFT_W = GAIN_SHIFT_AMOUNT_W;
  localparam int GAIN_MANT_W = GAIN_MANTISSA_W;

  typedef struct packed {
    logic [DATA_W-3:0] reserved;
    logic              revertive;
    logic              servo_enable;
  } ctrl_word_t;

  typedef struct packed {
    logic [DATA_W-GAIN_SHIFT_W-GAIN_MANT_W-1:0] reserved;
    logic [GAIN_SHIFT_W-1:0]                    shift;
    logic [GAIN_MANT_W-1:0]                     mant;
  } gain_word_t;

  typedef struct packed {
    logic [11:0] reserved;
    logic [3:0]  run_len;
    logic [7:0]  warmup;
    logic [7:0]  k;
  } gate_ctrl_word_t;

  typedef struct packed {
    logic [7:0]        reserved;
    logic [QUAL_W-1:0] hysteresis;
    logic [QUAL_W-1:0] accept_quality;
    logic [7:0]        loss_count;
    logic [7:0]        qualify_count;
  } sel_ctrl_word_t;

  typedef struct packed {
    logic [15:0] wait_restore;
    logic [15:0] hold_off;
  } sel_timers_word_t;

  typedef struct packed {
    logic [3:0]           reserved_high;
    logic [ID_W-1:0]      identity;
    logic                 reserved_low;
    logic [LEAD_W-1:0]    lead;
    logic [CHAN_W-1:0]    channel;
    logic [MAP_PORTS-1:0] tx_enable;
  } regen_ctrl_word_t;

  typedef struct packed {
    logic [7:0]        babble_clear;
    logic [3:0]        bucket_depth;
    logic [3:0]        priority_level;
    logic [CHAN_W-1:0] channel;
    logic [6:0]        reserved;
    logic              enable;
  } port_ctrl_word_t;

  localparam int COUNTERS = counter_total(NUM_PORTS);

  // AXI front end
  logic                   wr_capture;
  logic                   wr_apply;
  data_t                  wr_data;
  logic  [    STRB_W-1:0] wr_strb;
  logic                   wr_error;
  logic                   rd_sample;
  logic  [AXI_ADDR_W-1:2] rd_word;
  data_t                  rd_data;
  logic                   rd_error;

  dnd_regs_axi #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_axi (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .wr_capture   (wr_capture),
      .wr_apply     (wr_apply),
      .wr_data      (wr_data),
      .wr_strb      (wr_strb),
      .wr_error     (wr_error),
      .rd_sample    (rd_sample),
      .rd_word      (rd_word),
      .rd_data      (rd_data),
      .rd_error     (rd_error)
  );

  // Write side
  data_t     [ GLOBAL_RW-1:0]              global_words;
  data_t     [ NUM_PORTS-1:0][PORT_RW-1:0] port_words;
  data_t                                   free_low;
  logic      [UPD_FRAC_W-1:0]              upd_frac;
  logic                                    step_req;
  logic                                    pbo_clear;
  irq_word_t                               irq_clear;
  logic      [  COUNTERS-1:0]              counter_clear;
  logic                                    step_busy;

  assign step_busy = step_req || csr.sw_step_busy;

  dnd_regs_write #(
      .NUM_PORTS (NUM_PORTS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_write (
      .clk            (clk),
      .rst            (rst),
      .wr_capture     (wr_capture),
      .wr_capture_word(s_axi_awaddr[AXI_ADDR_W-1:2]),
      .wr_apply       (wr_apply),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .step_busy      (step_busy),
      .wr_error       (wr_error),
      .global_words   (global_words),
      .port_words     (port_words),
      .free_low       (free_low),
      .upd_frac       (upd_frac),
      .step_req       (step_req),
      .pbo_clear      (pbo_clear),
      .irq_clear      (irq_clear),
      .counter_clear  (counter_clear)
  );

  // Configuration outputs, the reserved bits of each word left unread
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_word_t       ctrl;
  gate_ctrl_word_t  gate_ctrl;
  sel_ctrl_word_t   sel_ctrl;
  sel_timers_word_t sel_timers;
  regen_ctrl_word_t regen_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl       = ctrl_word_t'(global_words[RW_CTRL]);
  assign gate_ctrl  = gate_ctrl_word_t'(global_words[RW_GATE_CTRL]);
  assign sel_ctrl   = sel_ctrl_word_t'(global_words[RW_SEL_CTRL]);
  assign sel_timers = sel_timers_word_t'(global_words[RW_SEL_TIMERS]);
  assign regen_ctrl = regen_ctrl_word_t'(global_words[RW_REGEN_CTRL]);

  function automatic gain_t gain(data_t value);
    /* verilator lint_off UNUSEDSIGNAL */
    gain_word_t gain_word;
    /* verilator lint_on UNUSEDSIGNAL */
    gain_word = gain_word_t'(value);
    return '{mant: gain_word.mant, shift: gain_word.shift};
  endfunction

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      port_ctrl_word_t port_ctrl;
      /* verilator lint_on UNUSEDSIGNAL */
      port_ctrl = port_ctrl_word_t'(port_words[port][PRW_CTRL]);
      csr.port_cfg[port].enable = port_ctrl.enable;
      csr.port_cfg[port].channel = port_ctrl.channel;
      csr.port_cfg[port].rx_latency = port_words[port][PRW_RX_LATENCY];
      csr.port_cfg[port].path_delay = port_words[port][PRW_PATH_DELAY];
      csr.port_cfg[port].priority_level = port_ctrl.priority_level;
      csr.port_cfg[port].bucket_depth = port_ctrl.bucket_depth;
      csr.port_cfg[port].babble_clear = port_ctrl.babble_clear;
    end
  end

  assign csr.loop_cfg.servo_enable = ctrl.servo_enable;
  assign csr.loop_cfg.free_freq = {global_words[RW_FREE_FREQ_HI][FREQ_HI_W-1:0], free_low};
  assign csr.loop_cfg.kp_acq = gain(global_words[RW_KP_ACQ]);
  assign csr.loop_cfg.ki_acq = gain(global_words[RW_KI_ACQ]);
  assign csr.loop_cfg.kp_trk = gain(global_words[RW_KP_TRK]);
  assign csr.loop_cfg.ki_trk = gain(global_words[RW_KI_TRK]);
  assign csr.loop_cfg.clamp = global_words[RW_CLAMP][CLAMP_W-1:0];
  assign csr.loop_cfg.lock_thr = global_words[RW_LOCK_THR];
  assign csr.loop_cfg.lock_count = global_words[RW_LOCK_COUNT][15:0];
  assign csr.loop_cfg.unlock_thr = global_words[RW_UNLOCK_THR];
  assign csr.loop_cfg.unlock_count = global_words[RW_UNLOCK_COUNT][15:0];
  assign csr.loop_cfg.step_thr = global_words[RW_STEP_THR];

  assign csr.gate_cfg.k = gate_ctrl.k;
  assign csr.gate_cfg.warmup = gate_ctrl.warmup;
  assign csr.gate_cfg.run_len = gate_ctrl.run_len;
  assign csr.gate_cfg.floor = global_words[RW_GATE_FLOOR];
  assign csr.gate_cfg.run_tol = global_words[RW_GATE_TOL];
  assign csr.gate_cfg.d_init = global_words[RW_GATE_D_INIT];

  assign csr.hold_cfg.window_log2 = global_words[RW_HOLD_CTRL][4:0];
  assign csr.hold_cfg.max_drift = global_words[RW_HOLD_MAX_DRIFT];

  assign csr.sel_cfg.revertive = ctrl.revertive;
  assign csr.sel_cfg.qualify_count = sel_ctrl.qualify_count;
  assign csr.sel_cfg.loss_count = sel_ctrl.loss_count;
  assign csr.sel_cfg.accept_quality = sel_ctrl.accept_quality;
  assign csr.sel_cfg.hysteresis = sel_ctrl.hysteresis;
  assign csr.sel_cfg.hold_off = sel_timers.hold_off;
  assign csr.sel_cfg.wait_restore = sel_timers.wait_restore;

  assign csr.tick_cfg.upd_interval = global_words[RW_UPD_INT][29:0];
  assign csr.tick_cfg.upd_interval_frac = upd_frac;
  assign csr.tick_cfg.pps_width = global_words[RW_PPS_WIDTH][23:0];
  assign csr.tick_cfg.tick_period = global_words[RW_TICK_PERIOD][NS_W-1:0];
  assign csr.tick_cfg.regen_rate_log2 = global_words[RW_REGEN_RATE][RATE_LOG2_W-1:0];

  assign csr.regen_cfg.tx_enable = regen_ctrl.tx_enable;
  assign csr.regen_cfg.channel = regen_ctrl.channel;
  assign csr.regen_cfg.lead = regen_ctrl.lead;
  assign csr.regen_cfg.identity = regen_ctrl.identity;

  assign csr.sw_cmd.step_req = step_req;
  assign csr.sw_cmd.step.sec = {
    global_words[RW_STEP_SEC_HI][SEC_HI_W-1:0], global_words[RW_STEP_SEC_LO]
  };
  assign csr.sw_cmd.step.ns = global_words[RW_STEP_NS][NS_W-1:0];
  assign csr.sw_cmd.step.frac = {
    global_words[RW_STEP_FRAC_HI][FRAC_HI_W-1:0], global_words[RW_STEP_FRAC_LO]
  };
  assign csr.sw_cmd.pbo_clear = pbo_clear;

  // Event inputs, registered once
  rx_events_t                    rx_events_q      [NUM_PORTS];
  servo_events_t                 servo_events_q;
  logic                          tx_sent_q;
  logic          [NUM_PORTS-1:0] tx_commit_q;
  logic          [NUM_PORTS-1:0] tx_refuse_q;
  logic          [NUM_PORTS-1:0] failed_q;
  logic          [NUM_PORTS-1:0] failed_prev_q;
  logic          [NUM_PORTS-1:0] babbling_q;
  logic          [NUM_PORTS-1:0] babbling_prev_q;
  logic                          step_busy_prev_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        rx_events_q[port] <= '0;
      end
      servo_events_q   <= '0;
      tx_sent_q        <= 1'b0;
      tx_commit_q      <= '0;
      tx_refuse_q      <= '0;
      failed_q         <= '0;
      failed_prev_q    <= '0;
      babbling_q       <= '0;
      babbling_prev_q  <= '0;
      step_busy_prev_q <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        rx_events_q[port] <= csr.rx_events[port];
      end
      servo_events_q   <= csr.servo_events;
      tx_sent_q        <= csr.tx_sent;
      tx_commit_q      <= csr.tx_commit;
      tx_refuse_q      <= csr.tx_refuse;
      failed_q         <= csr.port_failed;
      failed_prev_q    <= failed_q;
      babbling_q       <= sel.babbling;
      babbling_prev_q  <= babbling_q;
      step_busy_prev_q <= step_busy;
    end
  end

  logic [NUM_PORTS-1:0] failed_rise;
  logic [NUM_PORTS-1:0] babbling_rise;

  assign failed_rise   = failed_q & ~failed_prev_q;
  assign babbling_rise = babbling_q & ~babbling_prev_q;

  // Event counters
  logic [COUNTERS-1:0]                counter_count;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_values;

  always_comb begin
    for (int index = 0; index < SERVO_EVENTS; index++) begin
      counter_count[index] = servo_events_q[SERVO_EVENTS-1-index];
    end
    counter_count[SERVO_EVENTS] = tx_sent_q;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < RX_EVENTS; index++) begin
        counter_count[GLOBAL_COUNTERS+port*PORT_COUNTERS+index] = rx_events_q[port][RX_EVENTS-1-index];
      end
      counter_count[GLOBAL_COUNTERS+port*PORT_COUNTERS+RX_EVENTS]   = tx_commit_q[port];
      counter_count[GLOBAL_COUNTERS+port*PORT_COUNTERS+RX_EVENTS+1] = tx_refuse_q[port];
      counter_count[GLOBAL_COUNTERS+port*PORT_COUNTERS+RX_EVENTS+2] = failed_rise[port];
    end
  end

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    dnd_regs_counter #(
        .COUNTER_W(COUNTER_W)
    ) u_counter (
        .clk  (clk),
        .rst  (rst),
        .count(counter_count[index]),
        .clear(counter_clear[index]),
        .value(counter_values[index])
    );
  end

  // Interrupt
  irq_word_t irq_set;

  always_comb begin
    irq_set                = '0;
    irq_set.select_change  = servo_events_q.select_change;
    irq_set.step           = servo_events_q.step;
    irq_set.holdover_entry = servo_events_q.holdover_entry;
    irq_set.lock_gained    = servo_events_q.lock_gained;
    irq_set.lock_lost      = servo_events_q.lock_lost;
    irq_set.real_step      = servo_events_q.real_step;
    irq_set.seconds_step   = servo_events_q.seconds_step;
    irq_set.port_failed    = |failed_rise;
    irq_set.tx_refused     = |tx_refuse_q;
    irq_set.babbling       = |babbling_rise;
    irq_set.sw_step_done   = step_busy_prev_q && !step_busy;
  end

  irq_word_t irq_status_q;
  logic      irq_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & global_words[RW_IRQ_ENABLE]);
    end
  end

  // Gated by rst as well, because rst asserts ahead of the clock
  assign irq = irq_q && !rst;

  // Read side
  dnd_regs_read #(
      .NUM_PORTS (NUM_PORTS),
      .DRIFT_EN  (DRIFT_EN),
      .REGEN_EN  (REGEN_EN),
      .AXI_ADDR_W(AXI_ADDR_W),
      .COUNTER_W (COUNTER_W)
  ) u_read (
      .clk           (clk),
      .rst           (rst),
      .rd_sample     (rd_sample),
      .rd_word       (rd_word),
      .rd_data       (rd_data),
      .rd_error      (rd_error),
      .global_words  (global_words),
      .port_words    (port_words),
      .free_low      (free_low),
      .upd_frac      (upd_frac),
      .irq_status    (irq_status_q),
      .counter_values(counter_values),
      .bus           (bus),
      .sel           (sel),
      .mode          (csr.mode),
      .src_valid     (csr.src_valid),
      .src_port      (csr.src_port),
      .own_quality   (csr.own_quality),
      .hold_fill     (csr.hold_fill),
      .step_busy     (step_busy),
      .port_failed   (csr.port_failed),
      .pbo           (csr.pbo)
  );

endmodule
