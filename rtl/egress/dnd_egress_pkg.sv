// Egress scheduler widths, formats, modes and register map
package dnd_egress_pkg;

  // The checkers and testbenches take their constants from here too, so the RTL leaves
  // some unread
  /* verilator lint_off UNUSEDPARAM */

  // Largest sizes the formats and the register map hold; the shipped build uses all of them
  localparam int MAX_PORTS = 8;
  localparam int MAX_VCS = 8;
  localparam int MAX_LIST_DEPTH = 64;
  localparam int PORT_W = 3;
  localparam int VC_W = 3;
  localparam int ENTRY_W = 6;
  localparam int LENGTH_W = 7;
  localparam int NUM_BANKS = 2;

  // Time bus
  localparam int SEC_W = 48;
  localparam int NS_W = 30;
  localparam int NS_FIELD_W = 32;
  localparam logic [NS_W-1:0] NS_PER_SEC = 30'd1_000_000_000;
  localparam int ADVANCE_MAX = 7;

  // Cycle times, phases and list entries
  localparam logic [NS_W-1:0] CYCLE_MIN = 30'd1_000;
  localparam logic [NS_W-1:0] CYCLE_MAX = 30'd1_000_000_000;
  localparam int MASK_W = 8;
  localparam int INTERVAL_W = 24;
  localparam int ENTRY_BITS = MASK_W + INTERVAL_W;
  localparam logic [INTERVAL_W-1:0] MIN_INTERVAL = 24'd32;

  typedef struct packed {
    logic [MASK_W-1:0]     mask;
    logic [INTERVAL_W-1:0] interval;
  } entry_t;

  // Two entries share one list RAM word, the even entry in the low half
  localparam int LIST_WORD_W = 2 * ENTRY_BITS;

  // Run table, one 8-bit run per VC and entry, in units of 2^RUN_SHIFT ns
  localparam int RUN_W = 8;
  localparam logic [RUN_W-1:0] RUN_SAT = 8'd255;
  localparam int RUN_SHIFT_W = 4;

  // Windows seen by the selector, in whole ns, saturated
  localparam int WINDOW_W = 17;
  localparam logic [WINDOW_W-1:0] WINDOW_SAT = '1;

  // Frames and durations. A duration is in units of 1/256 ns.
  localparam int FRAME_LEN_W = 9;
  localparam int MAX_FRAME_LEN = 256;
  localparam int BYTE_TIME_W = 16;
  localparam int BYTE_FRAC_W = 8;
  localparam int OVERHEAD_W = 16;
  localparam int DURATION_W = 26;
  localparam int NUM_RATES = 4;
  localparam int RATE_W = 2;
  localparam int PRIORITY_W = 3;
  localparam int INFLIGHT_DEPTH = 4;

  // The fit check takes the largest ordinary motion of the time over the cycles from the
  // bus sample it uses to the grant off every window
  localparam int FIT_MARGIN_NS = 64;

  // A head is dropped when its duration, the fit margin, this lag and one run unit together
  // exceed its VC's longest run. The lag covers an entry's first window, which comes from a
  // sample up to 7 ns past the entry's start and stays in use for up to eight cycles.
  localparam int DROP_LAG_NS = 32;

  // Gate change at the outputs, in cycles after the first bus value at or past the start
  localparam int GATE_LATENCY = 4;

  // Remainder unit, one quotient bit per cycle
  localparam int REM_W = 30;

  // Counters
  localparam int COUNTER_W = 32;

  typedef enum logic [2:0] {
    MODE_DISABLED    = 3'd0,
    MODE_IDLE        = 3'd1,
    MODE_FIRST       = 3'd2,
    MODE_RUNNING     = 3'd3,
    MODE_SAFE_ANCHOR = 3'd4,
    MODE_SAFE_READY  = 3'd5
  } port_mode_e;

  // Interrupt causes, one bit each in a port's IRQ_STATUS and IRQ_ENABLE
  localparam int CAUSE_SWAP = 0;
  localparam int CAUSE_REFUSED = 1;
  localparam int CAUSE_DROP = 2;
  localparam int CAUSE_OVERRUN = 3;
  localparam int CAUSE_JUMP = 4;
  localparam int CAUSE_SHORT = 5;
  localparam int NUM_CAUSES = 6;

  // Register map, byte addresses
  localparam int AXI_ADDR_W = 14;
  localparam logic [AXI_ADDR_W-1:0] REG_ID = 14'h0000;
  localparam logic [AXI_ADDR_W-1:0] REG_SIZES = 14'h0004;
  localparam logic [AXI_ADDR_W-1:0] REG_IRQ_PORTS = 14'h0008;
  localparam logic [31:0] ID_VALUE = 32'h4547_0100;

  // Port register blocks
  localparam logic [AXI_ADDR_W-1:0] PORT_BASE = 14'h0100;
  localparam int PORT_STRIDE_LOG2 = 8;
  localparam logic [7:0] PREG_CTRL = 8'h00;
  localparam logic [7:0] PREG_STATUS = 8'h04;
  localparam logic [7:0] PREG_EDIT_CYCLE = 8'h08;
  localparam logic [7:0] PREG_EDIT_PHASE = 8'h0C;
  localparam logic [7:0] PREG_EDIT_LENGTH = 8'h10;
  localparam logic [7:0] PREG_EDIT_SHIFT = 8'h14;
  localparam logic [7:0] PREG_CHANGE_SEC_LO = 8'h18;
  localparam logic [7:0] PREG_CHANGE_SEC_HI = 8'h1C;
  localparam logic [7:0] PREG_CHANGE_NS = 8'h20;
  localparam logic [7:0] PREG_RUN_CYCLE = 8'h24;
  localparam logic [7:0] PREG_RUN_PHASE = 8'h28;
  localparam logic [7:0] PREG_RUN_LENGTH = 8'h2C;
  localparam logic [7:0] PREG_RUN_SHIFT = 8'h30;
  localparam logic [7:0] PREG_SAFE_MASK = 8'h34;
  localparam logic [7:0] PREG_PRIORITY = 8'h38;
  localparam logic [7:0] PREG_OVERHEAD = 8'h3C;
  localparam logic [7:0] PREG_BYTE_TIME0 = 8'h40;
  localparam logic [7:0] PREG_IRQ_STATUS = 8'h50;
  localparam logic [7:0] PREG_IRQ_ENABLE = 8'h54;
  localparam logic [7:0] PREG_DROPS = 8'h60;
  localparam logic [7:0] PREG_OVERRUNS = 8'h64;
  localparam logic [7:0] PREG_JUMPS = 8'h68;
  localparam logic [7:0] PREG_SWAPS = 8'h6C;
  localparam logic [7:0] PREG_REFUSED = 8'h70;
  localparam logic [7:0] PREG_SHORT = 8'h74;
  localparam logic [7:0] PREG_GRANTS0 = 8'h80;

  // CTRL fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_COMMIT = 4;
  localparam int CTRL_CANCEL = 5;

  // STATUS fields
  localparam int STATUS_MODE_LSB = 0;
  localparam int STATUS_RUN_BANK = 4;
  localparam int STATUS_CHECKING = 5;
  localparam int STATUS_PENDING = 6;
  localparam int STATUS_ENTRY_LSB = 8;

  // List window: port p, physical bank b, entry e at LIST_BASE + p*0x200 + b*0x100 + e*4
  localparam logic [AXI_ADDR_W-1:0] LIST_BASE = 14'h1000;
  localparam int LIST_PORT_STRIDE_LOG2 = 9;
  localparam int LIST_BANK_STRIDE_LOG2 = 8;

  // Bank parameters as software writes them
  typedef struct packed {
    logic [NS_W-1:0]        cycle;
    logic [NS_W-1:0]        phase;
    logic [LENGTH_W-1:0]    length;
    logic [RUN_SHIFT_W-1:0] run_shift;
  } bank_param_t;

  // Seconds of a bus sample against a port's change time, e = sample seconds - change seconds
  typedef struct packed {
    logic gt0;
    logic eq0;
    logic gt1;
    logic eq1;
    logic eqm1;
  } sec_cmp_t;

  // Bank facts found by the commit pass
  typedef struct packed {
    logic [ENTRY_W-1:0] last;
    logic [NS_W-1:0]    last_interval;
  } bank_facts_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
