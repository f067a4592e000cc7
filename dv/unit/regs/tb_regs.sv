// Register block testbench with its own register model
module tb_regs #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS,
    parameter bit DRIFT_EN  = 1'b1,
    parameter bit REGEN_EN  = 1'b1
);
  import dnd_pkg::*;

  localparam int NARROW_W = 4;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // BUILD from the build options
  localparam logic [31:0] BUILD_VALUE = 32'(NUM_PORTS) << 8 | 32'(REGEN_EN) << 1 | 32'(DRIFT_EN);

  // Register model kinds
  typedef enum int {
    K_NONE,
    K_CONST,
    K_RW,
    K_STEP,
    K_STAGE,
    K_W1C,
    K_WO,
    K_RC,
    K_STATUS,
    K_PORT_STATUS,
    K_SNAP_LO,
    K_SNAP,
    K_ABSENT
  } kind_e;

  typedef struct {
    kind_e       kind;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_info_t;

  // Addresses from the register map
  localparam int A_ID = 'h000;
  localparam int A_BUILD = 'h004;
  localparam int A_COMMAND = 'h008;
  localparam int A_CTRL = 'h00C;
  localparam int A_STATUS = 'h010;
  localparam int A_IRQ_STATUS = 'h014;
  localparam int A_IRQ_ENABLE = 'h018;
  localparam int A_TIME_FRAC_LO = 'h020;
  localparam int A_TIME_FRAC_HI = 'h024;
  localparam int A_TIME_NS = 'h028;
  localparam int A_TIME_SEC_LO = 'h02C;
  localparam int A_TIME_SEC_HI = 'h030;
  localparam int A_TIME_INFO = 'h034;
  localparam int A_FREQ_LO = 'h038;
  localparam int A_FREQ_HI = 'h03C;
  localparam int A_PBO_FRAC = 'h040;
  localparam int A_PBO_NS = 'h044;
  localparam int A_PBO_SEC_LO = 'h048;
  localparam int A_PBO_SEC_HI = 'h04C;
  localparam int A_STEP_FRAC_LO = 'h050;
  localparam int A_STEP_FRAC_HI = 'h054;
  localparam int A_STEP_NS = 'h058;
  localparam int A_STEP_SEC_LO = 'h05C;
  localparam int A_STEP_SEC_HI = 'h060;
  localparam int A_FREE_FREQ_LO = 'h064;
  localparam int A_FREE_FREQ_HI = 'h068;
  localparam int A_KP_ACQ = 'h070;
  localparam int A_KI_ACQ = 'h074;
  localparam int A_KP_TRK = 'h078;
  localparam int A_KI_TRK = 'h07C;
  localparam int A_CLAMP = 'h080;
  localparam int A_LOCK_THR = 'h084;
  localparam int A_LOCK_COUNT = 'h088;
  localparam int A_UNLOCK_THR = 'h08C;
  localparam int A_UNLOCK_COUNT = 'h090;
  localparam int A_STEP_THR = 'h094;
  localparam int A_GATE_CTRL = 'h098;
  localparam int A_GATE_FLOOR = 'h09C;
  localparam int A_GATE_TOL = 'h0A0;
  localparam int A_GATE_D_INIT = 'h0A4;
  localparam int A_HOLD_CTRL = 'h0A8;
  localparam int A_HOLD_MAX_DRIFT = 'h0AC;
  localparam int A_SEL_CTRL = 'h0B0;
  localparam int A_SEL_TIMERS = 'h0B4;
  localparam int A_UPD_FRAC = 'h0B8;
  localparam int A_UPD_INT = 'h0BC;
  localparam int A_PPS_WIDTH = 'h0C0;
  localparam int A_TICK_PERIOD = 'h0C4;
  localparam int A_REGEN_RATE = 'h0C8;
  localparam int A_REGEN_CTRL = 'h0CC;
  localparam int A_COUNTERS = 'h100;
  localparam int GLOBAL_COUNTERS = 11;
  localparam int A_PORTS = 'h400;
  localparam int PORT_STRIDE = 'h80;
  localparam int PORT_COUNTERS = 13;
  localparam int MAP_PORTS = 8;
  localparam logic [31:0] PORT_BITS = 32'((1 << NUM_PORTS) - 1);

  localparam int IRQ_SELECT_CHANGE = 0;
  localparam int IRQ_STEP = 1;
  localparam int IRQ_HOLDOVER_ENTRY = 2;
  localparam int IRQ_LOCK_GAINED = 3;
  localparam int IRQ_LOCK_LOST = 4;
  localparam int IRQ_REAL_STEP = 5;
  localparam int IRQ_SECONDS_STEP = 6;
  localparam int IRQ_PORT_FAILED = 7;
  localparam int IRQ_TX_REFUSED = 8;
  localparam int IRQ_BABBLING = 9;
  localparam int IRQ_SW_STEP_DONE = 10;

  function automatic int port_addr(int port, int offset);
    return A_PORTS + PORT_STRIDE * port + offset;
  endfunction

  function automatic reg_info_t reg_info(int addr);
    int offset;
    if (addr >= A_PORTS + NUM_PORTS * PORT_STRIDE && addr < A_PORTS + MAP_PORTS * PORT_STRIDE) begin
      offset = (addr - A_PORTS) % PORT_STRIDE;
      case (offset)
        'h00, 'h04, 'h08: return '{K_ABSENT, 32'h0, 32'h0};
        'h0C: return '{K_PORT_STATUS, 32'h0, 32'h0};
        default:
        if (offset >= 'h10 && offset <= 'h40) return '{K_RC, 32'h0, 32'h0};
        else return '{K_NONE, 32'h0, 32'h0};
      endcase
    end
    if (addr >= A_PORTS && addr < A_PORTS + NUM_PORTS * PORT_STRIDE) begin
      offset = (addr - A_PORTS) % PORT_STRIDE;
      case (offset)
        'h00: return '{K_RW, 32'hFFFF_FF01, 32'h0880_0000};
        'h04, 'h08: return '{K_RW, 32'hFFFF_FFFF, 32'h0};
        'h0C: return '{K_PORT_STATUS, 32'h0, 32'h0};
        default:
        if (offset >= 'h10 && offset <= 'h40) return '{K_RC, 32'h0, 32'h0};
        else return '{K_NONE, 32'h0, 32'h0};
      endcase
    end
    if (addr >= A_COUNTERS && addr < A_COUNTERS + 4 * GLOBAL_COUNTERS) begin
      return '{K_RC, 32'h0, 32'h0};
    end
    case (addr)
      A_ID: return '{K_CONST, 32'h0, 32'h444E_4401};
      A_BUILD: return '{K_CONST, 32'h0, BUILD_VALUE};
      A_COMMAND: return '{K_WO, 32'h3, 32'h0};
      A_CTRL: return '{K_RW, 32'h3, 32'h0};
      A_STATUS: return '{K_STATUS, 32'h0, 32'h0};
      A_IRQ_STATUS: return '{K_W1C, 32'h7FF, 32'h0};
      A_IRQ_ENABLE: return '{K_RW, 32'h7FF, 32'h0};
      A_TIME_FRAC_LO, A_FREQ_LO, A_PBO_FRAC: return '{K_SNAP_LO, 32'h0, 32'h0};
      A_TIME_FRAC_HI, A_TIME_NS, A_TIME_SEC_LO, A_TIME_SEC_HI, A_TIME_INFO, A_FREQ_HI,
      A_PBO_NS, A_PBO_SEC_LO, A_PBO_SEC_HI:
      return '{K_SNAP, 32'h0, 32'h0};
      A_STEP_FRAC_LO: return '{K_STEP, 32'hFFFF_FFFF, 32'h0};
      A_STEP_FRAC_HI: return '{K_STEP, 32'hFF, 32'h0};
      A_STEP_NS: return '{K_STEP, 32'h3FFF_FFFF, 32'h0};
      A_STEP_SEC_LO: return '{K_STEP, 32'hFFFF_FFFF, 32'h0};
      A_STEP_SEC_HI: return '{K_STEP, 32'hFFFF, 32'h0};
      A_FREE_FREQ_LO: return '{K_STAGE, 32'hFFFF_FFFF, 32'hAAAA_AAAB};
      A_FREE_FREQ_HI: return '{K_RW, 32'h3FF, 32'h1AA};
      A_KP_ACQ, A_KI_ACQ, A_KP_TRK, A_KI_TRK: return '{K_RW, 32'h003F_FFFF, 32'h0};
      A_CLAMP: return '{K_RW, 32'h1FFF_FFFF, 32'd366_503_876};
      A_LOCK_THR: return '{K_RW, 32'hFFFF_FFFF, 32'd20 << 16};
      A_LOCK_COUNT: return '{K_RW, 32'hFFFF, 32'd16};
      A_UNLOCK_THR: return '{K_RW, 32'hFFFF_FFFF, 32'd100 << 16};
      A_UNLOCK_COUNT: return '{K_RW, 32'hFFFF, 32'd4};
      A_STEP_THR: return '{K_RW, 32'hFFFF_FFFF, 32'd1000};
      A_GATE_CTRL: return '{K_RW, 32'h000F_FFFF, {12'd0, 4'd4, 8'd16, 8'd16}};
      A_GATE_FLOOR: return '{K_RW, 32'hFFFF_FFFF, 32'd20 << 16};
      A_GATE_TOL: return '{K_RW, 32'hFFFF_FFFF, 32'd50 << 16};
      A_GATE_D_INIT: return '{K_RW, 32'hFFFF_FFFF, 32'd4 << 16};
      A_HOLD_CTRL: return '{K_RW, 32'h1F, 32'd13};
      A_HOLD_MAX_DRIFT: return '{K_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
      A_SEL_CTRL: return '{K_RW, 32'h00FF_FFFF, {8'd0, 4'd1, 4'd14, 8'd4, 8'd8}};
      A_SEL_TIMERS: return '{K_RW, 32'hFFFF_FFFF, {16'd64, 16'd32}};
      A_UPD_FRAC: return '{K_STAGE, 32'hFFFF, 32'h8C00};
      A_UPD_INT: return '{K_RW, 32'h3FFF_FFFF, 32'd18310};
      A_PPS_WIDTH: return '{K_RW, 32'h00FF_FFFF, 32'd600_000};
      A_TICK_PERIOD: return '{K_RW, 32'h3FFF_FFFF, 32'd1_000_000};
      A_REGEN_RATE: return '{K_RW, 32'h1F, 32'd0};
      A_REGEN_CTRL:
      return '{K_RW, 32'h0F7F_FF00 | PORT_BITS, {4'd0, 4'd0, 1'b0, 7'd32, 8'd0, 8'd0}};
      default: return '{K_NONE, 32'h0, 32'h0};
    endcase
  endfunction

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst;
  longint cyc = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // AXI master
  logic        awvalid;
  logic [11:0] awaddr;
  logic        wvalid;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bready;
  logic        arvalid;
  logic [11:0] araddr;
  logic        rready;
  logic awready, wready, bvalid, arready, rvalid, irq;
  logic [1:0] bresp, rresp;
  logic [31:0] rdata;
  logic awready_n, wready_n, bvalid_n, arready_n, rvalid_n, irq_n;
  logic [1:0] bresp_n, rresp_n;
  logic [31:0] rdata_n;
  logic use_narrow = 1'b0;

  // Interfaces, the narrow instance sees the same inputs
  dnd_time_bus_if bus ();
  dnd_sel_if #(.NUM_PORTS(NUM_PORTS)) sel ();
  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr_n ();

  // Bus model, a new value every cycle as a function of the cycle count
  function automatic time_t bus_time(longint c);
    time_t t;
    t.sec  = 48'(c * 64'h0000_9E37_79B9) ^ 48'h1234_5678_9ABC;
    t.ns   = 30'((c * 7919) % 1_000_000_000);
    t.frac = 40'(c * 64'h0000_A5A5_5A5B) ^ 40'h00_FF00_FF00;
    return t;
  endfunction

  function automatic logic [FREQ_W-1:0] bus_freq(longint c);
    return 42'(c * 64'h0003_1415_9265) ^ 42'h1AA_AAAA_AAAB;
  endfunction

  function automatic pbo_t pbo_value(longint c);
    pbo_t p;
    p.sec  = 49'(c * 64'h0000_2718_2818_2845) ^ (c[2] ? 49'h1_0000_0000_0000 : 49'h0);
    p.ns   = 30'((c * 104729) % 1_000_000_000);
    p.frac = 16'(c * 40503);
    return p;
  endfunction

  assign bus.now = bus_time(cyc);
  assign bus.cycle = 16'(cyc * 3);
  assign bus.freq = bus_freq(cyc);
  assign bus.epoch = 2'(cyc >> 1);
  assign bus.valid = cyc[0] ^ cyc[3];
  assign bus.step_valid = 1'b0;
  assign bus.step = '0;

  // Status and event inputs
  rx_events_t rx_events[NUM_PORTS];
  servo_events_t servo_events;
  logic sw_step_busy;
  loop_mode_e mode;
  logic src_valid;
  logic [PORT_W-1:0] src_port;
  logic [QUAL_W-1:0] own_quality;
  logic [5:0] hold_fill;
  logic [NUM_PORTS-1:0] port_failed;
  logic tx_sent;
  logic [NUM_PORTS-1:0] tx_commit;
  logic [NUM_PORTS-1:0] tx_refuse;
  logic [NUM_PORTS-1:0] babbling;
  port_state_e port_state[NUM_PORTS];
  logic [QUAL_W-1:0] port_quality[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_inputs
    assign csr.rx_events[p]   = rx_events[p];
    assign csr_n.rx_events[p] = rx_events[p];
    assign sel.state[p]       = port_state[p];
    assign sel.quality[p]     = port_quality[p];
  end

  assign csr.servo_events = servo_events;
  assign csr.sw_step_busy = sw_step_busy;
  assign csr.mode = mode;
  assign csr.src_valid = src_valid;
  assign csr.src_port = src_port;
  assign csr.pbo = pbo_value(cyc);
  assign csr.own_quality = own_quality;
  assign csr.hold_fill = hold_fill;
  assign csr.port_failed = port_failed;
  assign csr.tx_sent = tx_sent;
  assign csr.tx_commit = tx_commit;
  assign csr.tx_refuse = tx_refuse;
  assign csr_n.servo_events = servo_events;
  assign csr_n.sw_step_busy = sw_step_busy;
  assign csr_n.mode = mode;
  assign csr_n.src_valid = src_valid;
  assign csr_n.src_port = src_port;
  assign csr_n.pbo = pbo_value(cyc);
  assign csr_n.own_quality = own_quality;
  assign csr_n.hold_fill = hold_fill;
  assign csr_n.port_failed = port_failed;
  assign csr_n.tx_sent = tx_sent;
  assign csr_n.tx_commit = tx_commit;
  assign csr_n.tx_refuse = tx_refuse;
  assign sel.babbling = babbling;
  assign sel.upd_valid = 1'b0;
  assign sel.upd_port = '0;
  assign sel.upd_live = 1'b0;
  assign sel.upd_quality = '0;
  assign sel.upd_identity = '0;
  assign sel.commit = 1'b0;
  assign sel.deselect = 1'b0;
  assign sel.prop_valid = 1'b0;
  assign sel.prop_port = '0;
  assign sel.sel_valid = 1'b0;
  assign sel.sel_port = '0;
  assign sel.window_clear = '0;

  // Devices under test
  dnd_regs #(
      .NUM_PORTS(NUM_PORTS),
      .DRIFT_EN (DRIFT_EN),
      .REGEN_EN (REGEN_EN)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awaddr (awaddr),
      .s_axi_awprot (3'b000),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_araddr (araddr),
      .s_axi_arprot (3'b000),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .bus          (bus.user),
      .sel          (sel.monitor),
      .csr          (csr.regs),
      .irq          (irq)
  );

  dnd_regs #(
      .NUM_PORTS(NUM_PORTS),
      .DRIFT_EN (DRIFT_EN),
      .REGEN_EN (REGEN_EN),
      .COUNTER_W(NARROW_W)
  ) u_dut_narrow (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready_n),
      .s_axi_awaddr (awaddr),
      .s_axi_awprot (3'b000),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready_n),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_bvalid (bvalid_n),
      .s_axi_bready (bready),
      .s_axi_bresp  (bresp_n),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready_n),
      .s_axi_araddr (araddr),
      .s_axi_arprot (3'b000),
      .s_axi_rvalid (rvalid_n),
      .s_axi_rready (rready),
      .s_axi_rdata  (rdata_n),
      .s_axi_rresp  (rresp_n),
      .bus          (bus.user),
      .sel          (sel.monitor),
      .csr          (csr_n.regs),
      .irq          (irq_n)
  );

  // Checks
  int checks = 0;
  int failures = 0;

  function automatic void check(logic ok, string what);
    checks++;
    if (ok !== 1'b1) begin
      failures++;
      $error("check failed at cycle %0d: %s", cyc, what);
    end
  endfunction

  // Both instances must shake hands alike
  always @(posedge clk) begin
    if (!rst && {awready, wready, bvalid, arready, rvalid, irq, bresp, rresp} !==
        {awready_n, wready_n, bvalid_n, arready_n, rvalid_n, irq_n, bresp_n, rresp_n}) begin
      failures++;
      $error("cycle %0d: the narrow-counter instance differs in handshake or response", cyc);
    end
  end

  // Command pulse monitor
  int step_pulses = 0;
  int pbo_pulses = 0;
  longint step_pulse_cyc;
  longint pbo_pulse_cyc;
  step_t step_at_pulse;

  always @(posedge clk) begin
    if (!rst && csr.sw_cmd.step_req === 1'b1) begin
      step_pulses++;
      step_pulse_cyc = cyc;
      step_at_pulse  = csr.sw_cmd.step;
    end
    if (!rst && csr.sw_cmd.pbo_clear === 1'b1) begin
      pbo_pulses++;
      pbo_pulse_cyc = cyc;
    end
  end

  // Servo model, busy from the cycle after a step request until released
  logic servo_hold_busy = 1'b0;

  always @(posedge clk) begin
    if (!rst && csr.sw_cmd.step_req === 1'b1 && servo_hold_busy) sw_step_busy <= 1'b1;
  end

  // Master tasks
  int max_delay = 0;
  int resp_delay = 0;

  function automatic int pick_delay(int limit);
    return limit == 0 ? 0 : $urandom_range(limit, 0);
  endfunction

  task automatic axi_write(input int addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, output longint b_rise, input int aw_delay = -1,
                           input int w_delay = -1);
    if (aw_delay < 0) aw_delay = pick_delay(max_delay);
    if (w_delay < 0) w_delay = pick_delay(max_delay);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = 12'(addr);
        do @(posedge clk); while (awready !== 1'b1);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 12'hXXX;
      end
      begin
        repeat (w_delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        do @(posedge clk); while (wready !== 1'b1);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = 'x;
        wstrb  = 'x;
      end
      begin
        do @(posedge clk); while (bvalid !== 1'b1);
        b_rise = cyc;
        repeat (pick_delay(resp_delay)) @(negedge clk);
        @(negedge clk);
        bready = 1'b1;
        do @(posedge clk); while (bvalid !== 1'b1);
        resp = bresp;
        @(negedge clk);
        bready = 1'b0;
      end
    join
  endtask

  task automatic axi_read(input int addr, output logic [31:0] data, output logic [1:0] resp,
                          output longint ar_cyc, input int ar_delay = -1);
    if (ar_delay < 0) ar_delay = pick_delay(max_delay);
    repeat (ar_delay) @(negedge clk);
    arvalid = 1'b1;
    araddr  = 12'(addr);
    do @(posedge clk); while (arready !== 1'b1);
    ar_cyc = cyc;
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 12'hXXX;
    do @(posedge clk); while (rvalid !== 1'b1);
    repeat (pick_delay(resp_delay)) @(negedge clk);
    @(negedge clk);
    rready = 1'b1;
    @(posedge clk);
    data = use_narrow ? rdata_n : rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_ok(input int addr, input logic [31:0] data);
    logic [1:0] resp;
    longint b_rise;
    axi_write(addr, data, 4'hF, resp, b_rise);
    check(resp == OKAY, $sformatf("write 0x%03x answered 0x%0x", addr, resp));
    model_write(addr, data, 4'hF, resp);
  endtask

  task automatic read_expect(input int addr, input logic [31:0] expected,
                             input logic [1:0] resp_expected, input string what);
    logic [31:0] data;
    logic [1:0] resp;
    longint ar_cyc;
    axi_read(addr, data, resp, ar_cyc);
    check(resp == resp_expected && data === expected, $sformatf(
          "%s: read 0x%03x gave 0x%08x/%0d, expected 0x%08x/%0d",
          what,
          addr,
          data,
          resp,
          expected,
          resp_expected
          ));
  endtask

  // Counter model, updated from the inputs of each cycle
  longint expected_count[int];
  logic counting = 1'b0;

  // Register model
  logic [31:0] model[int];
  logic [31:0] stage_free_low;
  logic [31:0] stage_upd_frac;
  logic [31:0] model_irq;
  logic [31:0] snap[int];
  logic model_step_done_pending;

  function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] data,
                                               logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  function automatic void model_reset();
    model.delete();
    snap.delete();
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      reg_info_t info = reg_info(addr);
      if (info.kind inside {K_RW, K_STEP, K_STAGE}) model[addr] = info.reset;
    end
    stage_free_low = 32'hAAAA_AAAB;
    stage_upd_frac = 32'h8C00;
    model_irq = '0;
    model_step_done_pending = 1'b0;
  endfunction

  // An UPD_INT write answers SLVERR unless the value it would leave is 0 or 9,155 to
  // 600,000,000
  function automatic logic [1:0] model_resp_write(int addr, logic step_busy,
                                                  logic [31:0] data = '0, logic [3:0] strb = '0);
    reg_info_t info = reg_info(addr & 'hFFC);
    if (info.kind inside {K_NONE, K_CONST, K_STATUS, K_PORT_STATUS, K_SNAP_LO, K_SNAP})
      return SLVERR;
    if (info.kind == K_STEP && step_busy) return SLVERR;
    if ((addr & 'hFFC) == A_UPD_INT) begin
      logic [31:0] value = strobe_merge(model[A_UPD_INT], data, strb) & info.mask;
      if (value != 0 && (value < 32'd9_155 || value > 32'd600_000_000)) return SLVERR;
    end
    return OKAY;
  endfunction

  // Applies a write that the block answered with resp, after checking resp separately
  function automatic void model_write(int addr, logic [31:0] data, logic [3:0] strb,
                                      logic [1:0] resp);
    reg_info_t info;
    addr = addr & 'hFFC;
    info = reg_info(addr);
    if (resp != OKAY || strb == 4'h0) return;
    case (info.kind)
      K_RW, K_STEP: begin
        model[addr] = strobe_merge(model[addr], data, strb) & info.mask;
        if (addr == A_FREE_FREQ_HI) model[A_FREE_FREQ_LO] = stage_free_low;
        if (addr == A_UPD_INT) model[A_UPD_FRAC] = stage_upd_frac;
        if (addr == A_STEP_SEC_HI) model_step_done_pending = 1'b1;
      end
      K_STAGE: begin
        if (addr == A_FREE_FREQ_LO) stage_free_low = strobe_merge(stage_free_low, data, strb);
        else stage_upd_frac = strobe_merge(stage_upd_frac, data, strb) & info.mask;
      end
      K_W1C: model_irq = model_irq & ~(strobe_merge(32'h0, data, strb));
      K_RC: expected_count[addr] = 0;
      K_WO: if (strb[0] && data[0]) expected_count.delete();
      default: ;
    endcase
  endfunction

  function automatic logic [31:0] status_word();
    return {
      7'd0,
      sw_step_busy,
      2'd0,
      hold_fill,
      own_quality,
      1'b0,
      src_port,
      3'd0,
      src_valid,
      2'd0,
      2'(mode)
    };
  endfunction

  function automatic logic [31:0] port_status_word(int port);
    return {
      20'd0, port_quality[port], 2'd0, port_failed[port], babbling[port], 1'b0, 3'(port_state[port])
    };
  endfunction

  // Snapshot words from the bus model at one cycle
  function automatic void take_snapshot(int low_addr, longint c);
    time_t t = bus_time(c);
    logic [FREQ_W-1:0] f = bus_freq(c);
    pbo_t p = pbo_value(c);
    case (low_addr)
      A_TIME_FRAC_LO: begin
        snap[A_TIME_FRAC_LO] = t.frac[31:0];
        snap[A_TIME_FRAC_HI] = 32'(t.frac[39:32]);
        snap[A_TIME_NS] = 32'(t.ns);
        snap[A_TIME_SEC_LO] = t.sec[31:0];
        snap[A_TIME_SEC_HI] = 32'(t.sec[47:32]);
        snap[A_TIME_INFO] = {cyc_valid(c), 13'd0, 2'(c >> 1), 16'(c * 3)};
      end
      A_FREQ_LO: begin
        snap[A_FREQ_LO] = f[31:0];
        snap[A_FREQ_HI] = 32'(f[41:32]);
      end
      default: begin
        snap[A_PBO_FRAC] = 32'(p.frac);
        snap[A_PBO_NS] = 32'(p.ns);
        snap[A_PBO_SEC_LO] = p.sec[31:0];
        snap[A_PBO_SEC_HI] = {{15{p.sec[48]}}, p.sec[48:32]};
      end
    endcase
  endfunction

  function automatic logic cyc_valid(longint c);
    return c[0] ^ c[3];
  endfunction

  // Expected read of one address with its AR handshake in cycle ar_cyc
  function automatic logic [31:0] model_read(int addr, longint ar_cyc, output logic [1:0] resp);
    reg_info_t info;
    addr = addr & 'hFFC;
    info = reg_info(addr);
    resp = OKAY;
    case (info.kind)
      K_NONE: begin
        resp = SLVERR;
        return 32'h0;
      end
      K_CONST: return info.reset;
      K_RW, K_STEP, K_STAGE: return model[addr];
      K_W1C: return model_irq;
      K_WO: return 32'h0;
      K_RC: begin
        if (!expected_count.exists(addr)) return 32'h0;
        return expected_count[addr] > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(expected_count[addr]);
      end
      K_STATUS: return status_word();
      K_PORT_STATUS: begin
        int port = (addr - A_PORTS) / PORT_STRIDE;
        return port < NUM_PORTS ? port_status_word(port) : 32'h0;
      end
      K_ABSENT: return 32'h0;
      K_SNAP_LO: begin
        take_snapshot(addr, ar_cyc + 1);
        return snap[addr];
      end
      default: return snap.exists(addr) ? snap[addr] : 32'h0;
    endcase
  endfunction

  // Configuration outputs against the model
  function automatic void check_cfg();
    logic [31:0] w;
    check(csr.loop_cfg.servo_enable == model[A_CTRL][0], "servo_enable");
    check(csr.sel_cfg.revertive == model[A_CTRL][1], "revertive");
    check(csr.loop_cfg.free_freq == {model[A_FREE_FREQ_HI][9:0], model[A_FREE_FREQ_LO]},
          "free_freq");
    check({csr.loop_cfg.kp_acq.shift, csr.loop_cfg.kp_acq.mant} == model[A_KP_ACQ][21:0], "kp_acq");
    check({csr.loop_cfg.ki_acq.shift, csr.loop_cfg.ki_acq.mant} == model[A_KI_ACQ][21:0], "ki_acq");
    check({csr.loop_cfg.kp_trk.shift, csr.loop_cfg.kp_trk.mant} == model[A_KP_TRK][21:0], "kp_trk");
    check({csr.loop_cfg.ki_trk.shift, csr.loop_cfg.ki_trk.mant} == model[A_KI_TRK][21:0], "ki_trk");
    check(csr.loop_cfg.clamp == model[A_CLAMP][28:0], "clamp");
    check(csr.loop_cfg.lock_thr == model[A_LOCK_THR], "lock_thr");
    check(csr.loop_cfg.lock_count == model[A_LOCK_COUNT][15:0], "lock_count");
    check(csr.loop_cfg.unlock_thr == model[A_UNLOCK_THR], "unlock_thr");
    check(csr.loop_cfg.unlock_count == model[A_UNLOCK_COUNT][15:0], "unlock_count");
    check(csr.loop_cfg.step_thr == model[A_STEP_THR], "step_thr");
    w = model[A_GATE_CTRL];
    check(
        csr.gate_cfg.k == w[7:0] && csr.gate_cfg.warmup == w[15:8] &&
          csr.gate_cfg.run_len == w[19:16],
        "gate_ctrl");
    check(csr.gate_cfg.floor == model[A_GATE_FLOOR], "gate floor");
    check(csr.gate_cfg.run_tol == model[A_GATE_TOL], "gate tolerance");
    check(csr.gate_cfg.d_init == model[A_GATE_D_INIT], "gate d_init");
    check(csr.hold_cfg.window_log2 == model[A_HOLD_CTRL][4:0], "window_log2");
    check(csr.hold_cfg.max_drift == model[A_HOLD_MAX_DRIFT], "max_drift");
    w = model[A_SEL_CTRL];
    check(
        csr.sel_cfg.qualify_count == w[7:0] && csr.sel_cfg.loss_count == w[15:8] &&
          csr.sel_cfg.accept_quality == w[19:16] && csr.sel_cfg.hysteresis == w[23:20],
        "sel_ctrl");
    w = model[A_SEL_TIMERS];
    check(csr.sel_cfg.hold_off == w[15:0] && csr.sel_cfg.wait_restore == w[31:16], "sel_timers");
    check(csr.tick_cfg.upd_interval == model[A_UPD_INT][29:0], "upd_interval");
    check(csr.tick_cfg.upd_interval_frac == model[A_UPD_FRAC][15:0], "upd_interval_frac");
    check(csr.tick_cfg.pps_width == model[A_PPS_WIDTH][23:0], "pps_width");
    check(csr.tick_cfg.tick_period == model[A_TICK_PERIOD][29:0], "tick_period");
    check(csr.tick_cfg.regen_rate_log2 == model[A_REGEN_RATE][4:0], "regen_rate_log2");
    w = model[A_REGEN_CTRL];
    check(
        csr.regen_cfg.tx_enable == w[7:0] && csr.regen_cfg.channel == w[15:8] &&
          csr.regen_cfg.lead == w[22:16] && csr.regen_cfg.identity == w[27:24],
        "regen_ctrl");
    check(csr.sw_cmd.step.frac == {model[A_STEP_FRAC_HI][7:0], model[A_STEP_FRAC_LO]}, "step frac");
    check(csr.sw_cmd.step.ns == model[A_STEP_NS][29:0], "step ns");
    check(csr.sw_cmd.step.sec == {model[A_STEP_SEC_HI][15:0], model[A_STEP_SEC_LO]}, "step sec");
    for (int p = 0; p < NUM_PORTS; p++) begin
      w = model[port_addr(p, 'h00)];
      check(
          csr.port_cfg[p].enable == w[0] && csr.port_cfg[p].channel == w[15:8] &&
            csr.port_cfg[p].priority_level == w[19:16] && csr.port_cfg[p].bucket_depth == w[23:20] &&
            csr.port_cfg[p].babble_clear == w[31:24],
          $sformatf("port %0d ctrl", p));
      check(csr.port_cfg[p].rx_latency == model[port_addr(p, 'h04)], $sformatf("port %0d latency", p
            ));
      check(csr.port_cfg[p].path_delay == model[port_addr(p, 'h08)], $sformatf("port %0d delay", p
            ));
    end
  endfunction

  // Every mapped and a sample of unmapped addresses
  int all_addrs[$];

  function automatic void collect_addrs();
    all_addrs.delete();
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      if (reg_info(addr).kind != K_NONE) all_addrs.push_back(addr);
    end
  endfunction

  task automatic idle_inputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_events[p] = '0;
      port_state[p] = PORT_DISABLED;
      port_quality[p] = '0;
    end
    servo_events = '0;
    sw_step_busy = 1'b0;
    mode = MODE_FREE_RUN;
    src_valid = 1'b0;
    src_port = '0;
    own_quality = 4'd15;
    hold_fill = '0;
    port_failed = '0;
    tx_sent = 1'b0;
    tx_commit = '0;
    tx_refuse = '0;
    babbling = '0;
  endtask

  task automatic apply_reset(int cycles = 5);
    @(negedge clk);
    rst = 1'b1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      check(!awready && !wready && !arready && !bvalid && !rvalid && !irq, "quiet in reset");
    end
    @(negedge clk);
    rst = 1'b0;
    model_reset();
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    logic [1:0] resp;
    longint ar_cyc;
    check_cfg();
    check(csr.sw_cmd.step_req == 1'b0 && csr.sw_cmd.pbo_clear == 1'b0, "no command in reset state");
    foreach (all_addrs[i]) begin
      logic [31:0] expected;
      logic [ 1:0] resp_expected;
      axi_read(all_addrs[i], data, resp, ar_cyc);
      expected = model_read(all_addrs[i], ar_cyc, resp_expected);
      // Low snapshot words are live, the others still hold their zero reset
      check(resp == resp_expected && data === expected, $sformatf(
            "reset read 0x%03x gave 0x%08x/%0d, expected 0x%08x", all_addrs[i], data, resp, expected
            ));
    end
  endtask

  task automatic random_access(int count);
    for (int n = 0; n < count; n++) begin
      int addr;
      logic [31:0] data;
      logic [3:0] strb;
      logic [1:0] resp;
      logic [1:0] resp_expected;
      logic [31:0] expected;
      longint stamp;
      if ($urandom_range(9, 0) < 7) addr = all_addrs[$urandom_range(all_addrs.size()-1, 0)];
      else addr = $urandom_range('hFFF, 0) & 'hFFC;
      addr = addr | $urandom_range(3, 0);
      if ($urandom_range(1, 0) == 1) begin
        data = $urandom();
        strb = $urandom_range(1, 0) == 1 ? 4'hF : 4'($urandom_range(15, 0));
        // Keep away from counter clears and commands of all counters, the step and PBO pulses
        // are allowed and checked by their own tests
        resp_expected = model_resp_write(addr, 1'b0, data, strb);
        axi_write(addr, data, strb, resp, stamp);
        check(resp == resp_expected, $sformatf(
              "write 0x%03x strb %x answered %0d, expected %0d", addr, strb, resp, resp_expected));
        model_write(addr, data, strb, resp);
        if ((addr & 'hFFC) == A_STEP_SEC_HI && resp == OKAY && strb != 0) begin
          // The step pulse ends one cycle after the write, so the done cause follows
          model_irq[IRQ_SW_STEP_DONE] = 1'b1;
        end
        @(negedge clk);
        check_cfg();
      end else begin
        axi_read(addr, data, resp, stamp);
        expected = model_read(addr, stamp, resp_expected);
        check(resp == resp_expected && data === expected, $sformatf(
              "read 0x%03x gave 0x%08x/%0d, expected 0x%08x/%0d",
              addr,
              data,
              resp,
              expected,
              resp_expected
              ));
      end
    end
  endtask

  task automatic test_rw_random();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_state[p]   = port_state_e'($urandom_range(5, 0));
      port_quality[p] = 4'($urandom());
    end
    babbling = 8'($urandom());
    port_failed = 8'($urandom());
    mode = loop_mode_e'($urandom_range(3, 0));
    src_valid = 1'b1;
    src_port = 3'($urandom());
    own_quality = 4'($urandom());
    hold_fill = 6'($urandom_range(32, 0));
    expected_count.delete();
    counting = 1'b1;
    repeat (4) @(negedge clk);
    // Events in the first cycles after the inputs change are not counted as causes here
    model_irq[IRQ_BABBLING] = |babbling;
    model_irq[IRQ_PORT_FAILED] = |port_failed;
    max_delay = 3;
    resp_delay = 3;
    random_access(3000);
    counting = 1'b0;
  endtask

  task automatic test_axi_protocol();
    int unmapped[] = '{'h01C, 'h06C, 'h0D0, 'h0FC, 'h12C, 'h3FC, 'h444, 'h47C, 'h7FC};
    int read_only[] = '{A_ID, A_BUILD, A_STATUS, A_TIME_FRAC_HI, A_FREQ_LO, A_PBO_SEC_HI, 'h40C};
    logic [31:0] data;
    logic [1:0] resp;
    longint b_rise;
    longint ar_cyc;
    // AW first, W first, both together, long gaps
    for (int skew = -6; skew <= 6; skew++) begin
      logic [31:0] value = $urandom();
      axi_write(A_STEP_THR, value, 4'hF, resp, b_rise, skew < 0 ? 0 : skew, skew < 0 ? -skew : 0);
      check(resp == OKAY, "skewed write OKAY");
      model_write(A_STEP_THR, value, 4'hF, resp);
      read_expect(A_STEP_THR, value, OKAY, $sformatf("skew %0d", skew));
    end

    // B and R held under backpressure
    resp_delay = 12;
    for (int n = 0; n < 8; n++) begin
      logic [31:0] value = $urandom();
      write_ok(A_GATE_FLOOR, value);
      read_expect(A_GATE_FLOOR, value, OKAY, "backpressure");
    end
    resp_delay = 0;

    // A second write offered while the first response is held waits for it
    begin
      logic [1:0] resp2;
      longint b_rise2;
      logic [31:0] first = 32'h0000_1111;
      logic [31:0] second = 32'h0000_2222;
      resp_delay = 0;
      fork
        begin
          awvalid = 1'b1;
          awaddr  = 12'(A_LOCK_COUNT);
          wvalid  = 1'b1;
          wdata   = first;
          wstrb   = 4'hF;
          do @(posedge clk); while (!(awready && wready));
          @(negedge clk);
          awvalid = 1'b1;
          awaddr  = 12'(A_UNLOCK_COUNT);
          wvalid  = 1'b1;
          wdata   = second;
          do @(posedge clk); while (!awready);
          @(negedge clk);
          awvalid = 1'b0;
          wvalid  = 1'b0;
        end
        begin
          do @(posedge clk); while (!bvalid);
          repeat (10) begin
            @(posedge clk);
            check(bvalid && !awready && !wready, "no second write taken while B is held");
          end
          @(negedge clk);
          bready = 1'b1;
          @(posedge clk);
          @(negedge clk);
          bready = 1'b0;
          do @(posedge clk); while (!bvalid);
          @(negedge clk);
          bready = 1'b1;
          @(posedge clk);
          @(negedge clk);
          bready = 1'b0;
        end
      join
      model_write(A_LOCK_COUNT, first, 4'hF, OKAY);
      model_write(A_UNLOCK_COUNT, second, 4'hF, OKAY);
      read_expect(A_LOCK_COUNT, first, OKAY, "first of two queued writes");
      read_expect(A_UNLOCK_COUNT, second, OKAY, "second of two queued writes");
    end

    // Unmapped, read-only and out-of-range word errors
    foreach (unmapped[i]) begin
      int addr = unmapped[i];
      axi_write(addr, 32'hFFFF_FFFF, 4'hF, resp, b_rise);
      check(resp == SLVERR, $sformatf("write 0x%03x SLVERR", addr));
      read_expect(addr, 32'h0, SLVERR, "unmapped read");
    end
    foreach (read_only[i]) begin
      int addr = read_only[i];
      axi_write(addr, 32'h5A5A_5A5A, 4'hF, resp, b_rise);
      check(resp == SLVERR, $sformatf("read-only write 0x%03x SLVERR", addr));
    end
    read_expect(A_ID, 32'h444E_4401, OKAY, "ID after write attempt");

    // Zero strobes change nothing
    axi_write(A_LOCK_THR, 32'h1234_5678, 4'h0, resp, b_rise);
    check(resp == OKAY, "zero-strobe write OKAY");
    read_expect(A_LOCK_THR, model[A_LOCK_THR], OKAY, "zero-strobe write kept value");

    // Write and read on one register with all handshakes in one cycle
    for (int n = 0; n < 4; n++) begin
      logic [31:0] old_value = model[A_TICK_PERIOD];
      logic [31:0] value = $urandom() & 32'h3FFF_FFFF;
      fork
        axi_write(A_TICK_PERIOD, value, 4'hF, resp, b_rise, 0, 0);
        axi_read(A_TICK_PERIOD, data, resp, ar_cyc, 0);
      join
      check(data == old_value, $sformatf(
            "same-cycle read gave 0x%08x, expected old 0x%08x", data, old_value));
      model_write(A_TICK_PERIOD, value, 4'hF, OKAY);
      read_expect(A_TICK_PERIOD, value, OKAY, "after same-cycle write");
    end

    // A read issued one cycle after the write's AW and W sees the new value
    begin
      logic [31:0] value = 32'h0012_3456;
      fork
        axi_write(A_PPS_WIDTH, value, 4'hF, resp, b_rise, 0, 0);
        axi_read(A_PPS_WIDTH, data, resp, ar_cyc, 1);
      join
      check(b_rise <= ar_cyc + 1, "ordering case timing");
      check(data == value, $sformatf("read one cycle after gave 0x%08x", data));
      model_write(A_PPS_WIDTH, value, 4'hF, OKAY);
    end

    // Requests waiting through reset are taken in the first cycle after it
    @(negedge clk);
    rst = 1'b1;
    repeat (3) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = 12'(A_HOLD_MAX_DRIFT);
    wvalid  = 1'b1;
    wdata   = 32'h0000_BEEF;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = 12'(A_CLAMP);
    @(posedge clk);
    check(!awready && !wready && !arready, "no ready while reset held");
    @(negedge clk);
    rst = 1'b0;
    model_reset();
    @(posedge clk);
    check(awready && wready && arready, "ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == OKAY, "first-cycle write OKAY");
    do @(posedge clk); while (!rvalid);
    check(rresp == OKAY && rdata == 32'd366_503_876, "first-cycle read gives CLAMP reset value");
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    model_write(A_HOLD_MAX_DRIFT, 32'h0000_BEEF, 4'hF, OKAY);
    read_expect(A_HOLD_MAX_DRIFT, 32'h0000_BEEF, OKAY, "first-cycle write landed");
  endtask

  task automatic test_reset_traffic();
    logic [1:0] resp;
    longint b_rise;
    max_delay  = 2;
    resp_delay = 2;
    random_access(200);
    // Reset with a write half presented and a read in flight
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = 12'(A_CTRL);
    arvalid = 1'b1;
    araddr  = 12'(A_ID);
    @(negedge clk);
    arvalid = 1'b0;
    awvalid = 1'b0;
    rst = 1'b1;
    repeat (4) begin
      @(posedge clk);
      check(!bvalid && !rvalid && !awready && !wready && !arready, "reset drops traffic");
    end
    @(negedge clk);
    rst = 1'b0;
    model_reset();
    // A write now only completes with its own AW
    @(negedge clk);
    wvalid = 1'b1;
    wdata  = 32'h3;
    wstrb  = 4'hF;
    do @(posedge clk); while (!wready);
    @(negedge clk);
    wvalid = 1'b0;
    repeat (6) begin
      @(posedge clk);
      check(!bvalid && !wready, "W held alone, no response");
    end
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = 12'(A_CTRL);
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    bready  = 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == OKAY, "write after reset OKAY");
    @(negedge clk);
    bready = 1'b0;
    model_write(A_CTRL, 32'h3, 4'hF, OKAY);
    read_expect(A_CTRL, 32'h3, OKAY, "W data held until its AW came");
    test_reset_values();
    random_access(300);
  endtask

  task automatic test_snapshot();
    logic [31:0] data;
    logic [1:0] resp;
    longint ar_cyc;
    max_delay  = 4;
    resp_delay = 3;
    for (int n = 0; n < 40; n++) begin
      int group[$];
      case (n % 3)
        0:
        group = '{
            A_TIME_FRAC_LO,
            A_TIME_FRAC_HI,
            A_TIME_NS,
            A_TIME_SEC_LO,
            A_TIME_SEC_HI,
            A_TIME_INFO
        };
        1: group = '{A_FREQ_LO, A_FREQ_HI};
        default: group = '{A_PBO_FRAC, A_PBO_NS, A_PBO_SEC_LO, A_PBO_SEC_HI};
      endcase
      axi_read(group[0], data, resp, ar_cyc);
      take_snapshot(group[0], ar_cyc + 1);
      check(resp == OKAY && data == snap[group[0]], $sformatf("low word 0x%03x live", group[0]));
      group.shuffle();
      foreach (group[i]) begin
        logic [ 1:0] resp_expected;
        logic [31:0] expected;
        if (reg_info(group[i]).kind == K_SNAP_LO) continue;
        repeat ($urandom_range(20, 0)) @(negedge clk);
        axi_read(group[i], data, resp, ar_cyc);
        expected = model_read(group[i], ar_cyc, resp_expected);
        check(resp == OKAY && data == expected, $sformatf(
              "snapshot 0x%03x gave 0x%08x, expected 0x%08x", group[i], data, expected));
      end
    end
  endtask

  task automatic test_step();
    int step_words[] = '{A_STEP_FRAC_LO, A_STEP_NS, A_STEP_SEC_HI};
    logic [1:0] resp;
    longint b_rise;
    step_t value;
    int pulses;
    max_delay = 2;
    resp_delay = 2;
    servo_hold_busy = 1'b1;
    for (int n = 0; n < 6; n++) begin
      value.sec = 48'($urandom()) << 16 ^ 48'($urandom());
      value.ns = 30'($urandom_range(999_999_999, 0));
      value.frac = {8'($urandom()), 32'($urandom())};
      pulses = step_pulses;
      write_ok(A_STEP_FRAC_LO, value.frac[31:0]);
      write_ok(A_STEP_FRAC_HI, 32'(value.frac[39:32]));
      write_ok(A_STEP_NS, 32'(value.ns));
      write_ok(A_STEP_SEC_LO, value.sec[31:0]);
      repeat (5) @(negedge clk);
      check(step_pulses == pulses, "no step before the last word");
      // Partial strobes on the last word still commit
      axi_write(A_STEP_SEC_HI, 32'(value.sec[47:32]), n == 3 ? 4'h1 : 4'hF, resp, b_rise);
      check(resp == OKAY, "step commit OKAY");
      if (n == 3) value.sec[47:40] = model[A_STEP_SEC_HI][15:8];
      model_write(A_STEP_SEC_HI, 32'(value.sec[47:32]), n == 3 ? 4'h1 : 4'hF, resp);
      @(negedge clk);
      check(step_pulses == pulses + 1, "exactly one step pulse");
      check(step_pulse_cyc == b_rise, $sformatf(
            "step pulse in cycle %0d, bvalid rose in %0d", step_pulse_cyc, b_rise));
      check(step_at_pulse == value, "step value with the pulse");
      check(sw_step_busy == 1'b1, "servo model took the step");
      read_expect(A_STATUS, status_word(), OKAY, "status shows step busy");
      foreach (step_words[i]) begin
        int addr = step_words[i];
        axi_write(addr, 32'h0, 4'hF, resp, b_rise);
        check(resp == SLVERR, "step write while busy SLVERR");
      end
      check(step_pulses == pulses + 1, "no pulse from a busy write");
      check(csr.sw_cmd.step == value, "step held while busy");
      read_expect(A_STEP_NS, 32'(value.ns), OKAY, "busy write ignored");
      read_expect(A_IRQ_STATUS, model_irq, OKAY, "no done cause while busy");
      @(negedge clk);
      sw_step_busy = 1'b0;
      repeat (3) @(negedge clk);
      model_irq[IRQ_SW_STEP_DONE] = 1'b1;
      read_expect(A_IRQ_STATUS, model_irq, OKAY, "done cause after busy falls");
      write_ok(A_IRQ_STATUS, 32'h7FF);
      model_irq = '0;
      read_expect(A_IRQ_STATUS, 32'h0, OKAY, "done cause cleared");
    end

    servo_hold_busy = 1'b0;

    // STEP_NS bits 31:30 are ignored and read as zero
    write_ok(A_STEP_NS, 32'hC000_0000 | 32'd123_456_789);
    read_expect(A_STEP_NS, 32'd123_456_789, OKAY, "STEP_NS bits 31:30 ignored");
    check(csr.sw_cmd.step.ns == 30'd123_456_789, "step ns from bits 29:0");

    // PBO clear pulse and a zero-strobe step commit
    pulses = pbo_pulses;
    axi_write(A_COMMAND, 32'h2, 4'hF, resp, b_rise);
    @(negedge clk);
    check(resp == OKAY && pbo_pulses == pulses + 1 && pbo_pulse_cyc == b_rise, "PBO clear pulse");
    axi_write(A_COMMAND, 32'h2, 4'hE, resp, b_rise);
    @(negedge clk);
    check(pbo_pulses == pulses + 1, "no PBO clear without the strobe of its byte");
    pulses = step_pulses;
    axi_write(A_STEP_SEC_HI, 32'h0, 4'h0, resp, b_rise);
    @(negedge clk);
    check(resp == OKAY && step_pulses == pulses, "zero-strobe step write makes no pulse");
    read_expect(A_COMMAND, 32'h0, OKAY, "COMMAND reads zero");
  endtask


  function automatic int counter_addr(int index);
    if (index < GLOBAL_COUNTERS) return A_COUNTERS + 4 * index;
    index -= GLOBAL_COUNTERS;
    return port_addr(index / PORT_COUNTERS, 'h10 + 4 * (index % PORT_COUNTERS));
  endfunction

  localparam int COUNTERS = GLOBAL_COUNTERS + NUM_PORTS * PORT_COUNTERS;
  localparam int CLEAR_PORT = NUM_PORTS > 5 ? 5 : NUM_PORTS - 1;
  logic [NUM_PORTS-1:0] failed_before = '0;

  always @(posedge clk) begin
    if (rst) begin
      failed_before <= '0;
    end else begin
      failed_before <= port_failed;
      if (counting) begin
        for (int j = 0; j < SERVO_EVENTS; j++) begin
          if (servo_events[SERVO_EVENTS-1-j]) expected_count[counter_addr(j)]++;
        end
        if (tx_sent) expected_count[counter_addr(SERVO_EVENTS)]++;
        for (int p = 0; p < NUM_PORTS; p++) begin
          automatic int base = GLOBAL_COUNTERS + p * PORT_COUNTERS;
          for (int j = 0; j < RX_EVENTS; j++) begin
            if (rx_events[p][RX_EVENTS-1-j]) expected_count[counter_addr(base+j)]++;
          end
          if (tx_commit[p]) expected_count[counter_addr(base+RX_EVENTS)]++;
          if (tx_refuse[p]) expected_count[counter_addr(base+RX_EVENTS+1)]++;
          if (port_failed[p] && !failed_before[p]) expected_count[counter_addr(base+RX_EVENTS+2)]++;
        end
      end
    end
  end

  task automatic random_events(int cycles, int percent);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx_events[p] = rx_events_t'(RX_EVENTS'($urandom()) & RX_EVENTS'($urandom()) &
                                   ($urandom_range(99, 0) < percent ? '1 : '0));
      end
      servo_events = servo_events_t'(SERVO_EVENTS'($urandom()) & SERVO_EVENTS'($urandom()) &
                                     ($urandom_range(99, 0) < percent ? '1 : '0));
      tx_sent = $urandom_range(99, 0) < percent;
      tx_commit = 8'($urandom()) & ($urandom_range(99, 0) < percent ? 8'hFF : 8'h00);
      tx_refuse = 8'($urandom()) & ($urandom_range(99, 0) < percent ? 8'hFF : 8'h00);
      port_failed = $urandom_range(99, 0) < percent ? 8'($urandom()) : port_failed;
    end
    @(negedge clk);
    idle_events();
  endtask

  task automatic idle_events();
    for (int p = 0; p < NUM_PORTS; p++) rx_events[p] = '0;
    servo_events = '0;
    tx_sent = 1'b0;
    tx_commit = '0;
    tx_refuse = '0;
  endtask

  task automatic check_counters(string what);
    logic [31:0] data;
    logic [1:0] resp;
    longint ar_cyc;
    for (int i = 0; i < COUNTERS; i++) begin
      int addr = counter_addr(i);
      longint expected = expected_count.exists(addr) ? expected_count[addr] : 0;
      logic [31:0] saturated = expected > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(expected);
      logic [31:0] narrow = expected > 15 ? 32'd15 : 32'(expected);
      use_narrow = 1'b0;
      axi_read(addr, data, resp, ar_cyc);
      check(resp == OKAY && data == saturated, $sformatf(
            "%s: counter 0x%03x read %0d, expected %0d", what, addr, data, saturated));
      use_narrow = 1'b1;
      axi_read(addr, data, resp, ar_cyc);
      check(resp == OKAY && data == narrow, $sformatf(
            "%s: narrow counter 0x%03x read %0d, expected %0d", what, addr, data, narrow));
      use_narrow = 1'b0;
    end
  endtask

  task automatic test_counters();
    logic [1:0] resp;
    longint b_rise;
    int addr;
    expected_count.delete();
    counting   = 1'b1;
    max_delay  = 1;
    resp_delay = 1;
    check_counters("after reset");

    // Few events, below the narrow limit, then many, past it
    random_events(3, 10);
    repeat (3) @(negedge clk);
    check_counters("few events");
    random_events(400, 60);
    repeat (3) @(negedge clk);
    check_counters("many events");

    // Single clears by any value
    for (int n = 0; n < 20; n++) begin
      addr = counter_addr($urandom_range(COUNTERS - 1, 0));
      axi_write(addr, $urandom(), 4'($urandom_range(15, 1)), resp, b_rise);
      check(resp == OKAY, "counter clear OKAY");
      expected_count[addr] = 0;
    end
    check_counters("after clears");

    // Clear with an event every cycle, so one lands in the clearing cycle
    counting = 1'b0;
    begin
      longint first_cycle;
      longint clear_rise;
      logic [31:0] data;
      longint ar_cyc;
      logic [1:0] resp2;
      // Events every cycle on one counter, from first_cycle for 60 cycles
      @(negedge clk);
      first_cycle = cyc;
      fork
        begin
          for (int n = 0; n < 60; n++) begin
            rx_events[CLEAR_PORT].duplicate = 1'b1;
            @(negedge clk);
          end
          rx_events[CLEAR_PORT].duplicate = 1'b0;
        end
        begin
          repeat (20) @(negedge clk);
          axi_write(counter_addr(GLOBAL_COUNTERS + CLEAR_PORT * PORT_COUNTERS + 4), 32'h0, 4'hF,
                    resp2, clear_rise, 0, 0);
        end
      join
      repeat (3) @(negedge clk);
      axi_read(counter_addr(GLOBAL_COUNTERS + CLEAR_PORT * PORT_COUNTERS + 4), data, resp2, ar_cyc);
      // Input cycles first_cycle .. first_cycle + 59 had events, the clear took effect on the
      // edge before bvalid, counting the event of input cycle clear_rise - 2 after the clear
      check(data == 32'(first_cycle + 59 - (clear_rise - 2) + 1), $sformatf(
            "clear with an event: read %0d, expected %0d",
            data,
            first_cycle + 59 - (clear_rise - 2) + 1
            ));
      expected_count[counter_addr(GLOBAL_COUNTERS+CLEAR_PORT*PORT_COUNTERS+4)] =
          first_cycle + 59 - (clear_rise - 2) + 1;
    end
    counting = 1'b1;

    // Clear all through COMMAND, with nothing counting
    random_events(50, 50);
    repeat (3) @(negedge clk);
    axi_write(A_COMMAND, 32'h1, 4'h1, resp, b_rise);
    check(resp == OKAY, "clear all OKAY");
    expected_count.delete();
    check_counters("after clear all");
    counting = 1'b0;
  endtask

  task automatic test_irq();
    logic [1:0] resp;
    longint b_rise;
    max_delay  = 1;
    resp_delay = 1;
    read_expect(A_IRQ_STATUS, 32'h0, OKAY, "no cause after reset");

    // Each cause alone
    for (int bit_index = 0; bit_index <= IRQ_BABBLING; bit_index++) begin
      @(negedge clk);
      case (bit_index)
        IRQ_SELECT_CHANGE: servo_events.select_change = 1'b1;
        IRQ_STEP: servo_events.step = 1'b1;
        IRQ_HOLDOVER_ENTRY: servo_events.holdover_entry = 1'b1;
        IRQ_LOCK_GAINED: servo_events.lock_gained = 1'b1;
        IRQ_LOCK_LOST: servo_events.lock_lost = 1'b1;
        IRQ_REAL_STEP: servo_events.real_step = 1'b1;
        IRQ_SECONDS_STEP: servo_events.seconds_step = 1'b1;
        IRQ_PORT_FAILED: port_failed[$urandom_range(NUM_PORTS-1, 0)] = 1'b1;
        IRQ_TX_REFUSED: tx_refuse[$urandom_range(NUM_PORTS-1, 0)] = 1'b1;
        default: babbling[$urandom_range(NUM_PORTS-1, 0)] = 1'b1;
      endcase
      @(negedge clk);
      idle_events();
      repeat (3) @(negedge clk);
      check(irq == 1'b0, "masked cause keeps irq low");
      read_expect(A_IRQ_STATUS, 32'(1) << bit_index, OKAY, $sformatf("cause %0d", bit_index));
      // A level that stays high sets the cause once
      write_ok(A_IRQ_STATUS, 32'h7FF);
      read_expect(A_IRQ_STATUS, 32'h0, OKAY, $sformatf("cause %0d cleared", bit_index));
      port_failed = '0;
      babbling = '0;
      repeat (3) @(negedge clk);
    end

    // Mask and the irq line
    write_ok(A_IRQ_ENABLE, 32'(1) << IRQ_LOCK_LOST);
    @(negedge clk);
    servo_events.lock_gained = 1'b1;
    @(negedge clk);
    servo_events.lock_gained = 1'b0;
    repeat (4) @(negedge clk);
    check(irq == 1'b0, "disabled cause leaves irq low");
    write_ok(A_IRQ_ENABLE, 32'h7FF);
    @(posedge clk);
    @(posedge clk);
    check(irq == 1'b1, "enabling a pending cause raises irq");
    // Start the write on a falling edge, so that no simulator sees wvalid rise with the
    // clock edge that the irq check waited for
    @(negedge clk);
    write_ok(A_IRQ_STATUS, 32'(1) << IRQ_LOCK_GAINED);
    @(posedge clk);
    @(posedge clk);
    check(irq == 1'b0, "clearing the cause drops irq");

    // Partial strobes clear only their bytes
    @(negedge clk);
    servo_events = '1;
    tx_refuse = 8'h01;
    @(negedge clk);
    idle_events();
    repeat (3) @(negedge clk);
    read_expect(A_IRQ_STATUS, 32'h17F, OKAY, "servo and tx causes");
    axi_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'h2, resp, b_rise);
    read_expect(A_IRQ_STATUS, 32'h07F, OKAY, "byte 1 cleared only");
    check(irq == 1'b1, "irq with pending enabled causes");

    // A single pulse registered in the clearing cycle stays set. With AW and W taken in
    // cycle h the clear is applied on the edge ending h + 1, where the event of input
    // cycle h is registered, and bvalid rises in h + 2.
    write_ok(A_IRQ_STATUS, 32'h7FF);
    model_irq = '0;
    begin
      longint pulse_cyc;
      @(negedge clk);
      fork
        axi_write(A_IRQ_STATUS, 32'(1) << IRQ_LOCK_LOST, 4'hF, resp, b_rise, 0, 0);
        begin
          pulse_cyc = cyc;
          servo_events.lock_lost = 1'b1;
          @(negedge clk);
          servo_events.lock_lost = 1'b0;
        end
      join
      check(b_rise == pulse_cyc + 2, $sformatf(
            "pulse timing, bvalid %0d pulse %0d", b_rise, pulse_cyc));
      repeat (3) @(negedge clk);
      read_expect(A_IRQ_STATUS, 32'(1) << IRQ_LOCK_LOST, OKAY, "pulse in the clearing cycle stays");
      write_ok(A_IRQ_STATUS, 32'h7FF);
      read_expect(A_IRQ_STATUS, 32'h0, OKAY, "cleared after the pulse");
      servo_events.real_step   = 1'b1;
      servo_events.lock_gained = 1'b1;
      @(negedge clk);
      idle_events();
      repeat (3) @(negedge clk);
    end

    // A cause held high while it is cleared stays set
    fork
      begin
        for (int n = 0; n < 30; n++) begin
          @(negedge clk);
          servo_events.real_step = 1'b1;
        end
        @(negedge clk);
        servo_events.real_step = 1'b0;
      end
      begin
        repeat (5) @(negedge clk);
        axi_write(A_IRQ_STATUS, 32'(1) << IRQ_REAL_STEP, 4'hF, resp, b_rise, 0, 0);
      end
    join
    repeat (3) @(negedge clk);
    read_expect(A_IRQ_STATUS, 32'h028, OKAY, "cause set in the clearing cycle stays");
    write_ok(A_IRQ_STATUS, 32'h7FF);
    repeat (2) @(negedge clk);
    check(irq == 1'b0, "irq low with nothing pending");
    read_expect(A_IRQ_STATUS, 32'h0, OKAY, "all cleared");
  endtask

  // Blocks of ports the build leaves out answer as usual, read zero and keep nothing
  task automatic test_absent_ports();
    logic [1:0] resp;
    longint b_rise;
    if (NUM_PORTS == MAP_PORTS) begin
      failures++;
      $error("absent_ports needs a build with fewer than %0d ports", MAP_PORTS);
      return;
    end
    max_delay  = 1;
    resp_delay = 1;
    for (int p = NUM_PORTS; p < MAP_PORTS; p++) begin
      for (int offset = 0; offset < PORT_STRIDE; offset += 4) begin
        int addr = port_addr(p, offset);
        logic [1:0] resp_expected = (offset <= 'h40 && offset != 'h0C) ? OKAY : SLVERR;
        axi_write(addr, 32'hFFFF_FFFF, 4'hF, resp, b_rise);
        check(resp == resp_expected, $sformatf(
              "absent port write 0x%03x answered %0d, expected %0d", addr, resp, resp_expected));
        read_expect(addr, 32'h0, offset <= 'h40 ? OKAY : SLVERR, "absent port read");
      end
    end
    @(negedge clk);
    check_cfg();
    write_ok(A_REGEN_CTRL, 32'hFFFF_FFFF);
    read_expect(A_REGEN_CTRL, 32'h0F7F_FF00 | PORT_BITS, OKAY, "TX_ENABLE of absent ports");
    read_expect(A_BUILD, BUILD_VALUE, OKAY, "BUILD port count");
  endtask

  // Run
  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rw_random";
    idle_inputs();
    collect_addrs();
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    rst = 1'b1;
    apply_reset(6);
    case (test_name)
      "reset_values": test_reset_values();
      "rw_random": test_rw_random();
      "axi_protocol": test_axi_protocol();
      "reset_traffic": test_reset_traffic();
      "snapshot": test_snapshot();
      "step": test_step();
      "counters": test_counters();
      "irq": test_irq();
      "absent_ports": test_absent_ports();
      default: begin
        failures++;
        $error("unknown test %s", test_name);
      end
    endcase
    repeat (5) @(negedge clk);
    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED (%s, %0d checks)", test_name, checks);
    end else begin
      $display("TEST FAILED (%s, %0d failures of %0d checks)", test_name, failures, checks);
    end
    $finish;
  end

endmodule
