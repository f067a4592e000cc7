// Register map geometry, addresses and the tables of writable words
package dnd_regs_pkg;
  import dnd_pkg::*;

  // Map geometry
  localparam int DATA_W = 32;
  localparam int MAP_W = 12;
  localparam int WORD_W = MAP_W - 2;
  localparam int MAP_WORDS = 2 ** WORD_W;
  localparam int OFFSET_W = 5;
  localparam int OFFSETS = 2 ** OFFSET_W;
  localparam int BLOCK_W = WORD_W - OFFSET_W;
  localparam int BLOCKS = 2 ** BLOCK_W;
  localparam int BYTES_PER_WORD = DATA_W / 8;
  localparam int STRB_W = BYTES_PER_WORD;

  typedef logic [MAP_W-1:0] addr_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [DATA_W-1:0] data_t;

  // Fixed addresses
  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_BUILD = 12'h004;
  localparam addr_t ADDR_COMMAND = 12'h008;
  localparam addr_t ADDR_STATUS = 12'h010;
  localparam addr_t ADDR_IRQ_STATUS = 12'h014;
  localparam addr_t ADDR_TIME_FRAC_LO = 12'h020;
  localparam addr_t ADDR_TIME_FRAC_HI = 12'h024;
  localparam addr_t ADDR_TIME_NS = 12'h028;
  localparam addr_t ADDR_TIME_SEC_LO = 12'h02C;
  localparam addr_t ADDR_TIME_SEC_HI = 12'h030;
  localparam addr_t ADDR_TIME_INFO = 12'h034;
  localparam addr_t ADDR_FREQ_LO = 12'h038;
  localparam addr_t ADDR_FREQ_HI = 12'h03C;
  localparam addr_t ADDR_PBO_FRAC = 12'h040;
  localparam addr_t ADDR_PBO_NS = 12'h044;
  localparam addr_t ADDR_PBO_SEC_LO = 12'h048;
  localparam addr_t ADDR_PBO_SEC_HI = 12'h04C;
  localparam addr_t ADDR_FREE_FREQ_LO = 12'h064;
  localparam addr_t ADDR_UPD_FRAC = 12'h0B8;
  localparam addr_t ADDR_COUNTERS = 12'h100;
  localparam addr_t ADDR_PORTS = 12'h400;
  localparam addr_t PORT_STRIDE = 12'h080;
  localparam addr_t PORT_STATUS_OFFSET = 12'h00C;
  localparam addr_t PORT_COUNTERS_OFFSET = 12'h010;

  localparam data_t ID_VALUE = 32'h444E_4401;

  // Staged low words
  localparam int UPD_FRAC_W = 16;
  localparam logic [UPD_FRAC_W-1:0] UPD_FRAC_RESET = 16'h8C00;

  // Update interval in force: 0 (no update tick) or 9,155 to 600,000,000 whole cycles,
  // 65,536 to 1 updates per second; a write of any other value gets SLVERR
  localparam data_t UPD_INT_MIN = 32'd9_155;
  localparam data_t UPD_INT_MAX = 32'd600_000_000;

  // Plain read-write words
  typedef struct packed {
    addr_t addr;
    data_t mask;
    data_t reset;
  } rw_spec_t;

  typedef enum int {
    RW_CTRL,
    RW_IRQ_ENABLE,
    RW_STEP_FRAC_LO,
    RW_STEP_FRAC_HI,
    RW_STEP_NS,
    RW_STEP_SEC_LO,
    RW_STEP_SEC_HI,
    RW_FREE_FREQ_HI,
    RW_KP_ACQ,
    RW_KI_ACQ,
    RW_KP_TRK,
    RW_KI_TRK,
    RW_CLAMP,
    RW_LOCK_THR,
    RW_LOCK_COUNT,
    RW_UNLOCK_THR,
    RW_UNLOCK_COUNT,
    RW_STEP_THR,
    RW_GATE_CTRL,
    RW_GATE_FLOOR,
    RW_GATE_TOL,
    RW_GATE_D_INIT,
    RW_HOLD_CTRL,
    RW_HOLD_MAX_DRIFT,
    RW_SEL_CTRL,
    RW_SEL_TIMERS,
    RW_UPD_INT,
    RW_PPS_WIDTH,
    RW_TICK_PERIOD,
    RW_REGEN_RATE,
    RW_REGEN_CTRL,
    GLOBAL_RW
  } global_rw_e;

  typedef enum int {
    PRW_CTRL,
    PRW_RX_LATENCY,
    PRW_PATH_DELAY,
    PORT_RW
  } port_rw_e;

  // The map keeps a block for every port of the shipped count
  localparam int MAP_PORTS = NUM_PORTS;

  // Counters, the global ones first, then a block per port
  localparam int GLOBAL_COUNTERS = SERVO_EVENTS + 1;
  localparam int PORT_COUNTERS = RX_EVENTS + 3;

  typedef struct packed {
    logic [DATA_W-12:0] reserved;
    logic               sw_step_done;
    logic               babbling;
    logic               tx_refused;
    logic               port_failed;
    logic               seconds_step;
    logic               real_step;
    logic               lock_lost;
    logic               lock_gained;
    logic               holdover_entry;
    logic               step;
    logic               select_change;
  } irq_word_t;

  // The map helpers take whole ints for loop indices and drop the byte bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rw_spec_t global_spec(int index);
    case (index)
      RW_CTRL:           return '{12'h00C, 32'h0000_0003, 32'h0000_0000};
      RW_IRQ_ENABLE:     return '{12'h018, 32'h0000_07FF, 32'h0000_0000};
      RW_STEP_FRAC_LO:   return '{12'h050, 32'hFFFF_FFFF, 32'h0000_0000};
      RW_STEP_FRAC_HI:   return '{12'h054, 32'h0000_00FF, 32'h0000_0000};
      RW_STEP_NS:        return '{12'h058, 32'h3FFF_FFFF, 32'h0000_0000};
      RW_STEP_SEC_LO:    return '{12'h05C, 32'hFFFF_FFFF, 32'h0000_0000};
      RW_STEP_SEC_HI:    return '{12'h060, 32'h0000_FFFF, 32'h0000_0000};
      RW_FREE_FREQ_HI:   return '{12'h068, 32'h0000_03FF, DATA_W'(FREQ_NOM[FREQ_W-1:DATA_W])};
      RW_KP_ACQ:         return '{12'h070, 32'h003F_FFFF, 32'h0000_0000};
      RW_KI_ACQ:         return '{12'h074, 32'h003F_FFFF, 32'h0000_0000};
      RW_KP_TRK:         return '{12'h078, 32'h003F_FFFF, 32'h0000_0000};
      RW_KI_TRK:         return '{12'h07C, 32'h003F_FFFF, 32'h0000_0000};
      RW_CLAMP:          return '{12'h080, 32'h1FFF_FFFF, DATA_W'(CLAMP_MAX)};
      RW_LOCK_THR:       return '{12'h084, 32'hFFFF_FFFF, 32'h0014_0000};
      RW_LOCK_COUNT:     return '{12'h088, 32'h0000_FFFF, 32'd16};
      RW_UNLOCK_THR:     return '{12'h08C, 32'hFFFF_FFFF, 32'h0064_0000};
      RW_UNLOCK_COUNT:   return '{12'h090, 32'h0000_FFFF, 32'd4};
      RW_STEP_THR:       return '{12'h094, 32'hFFFF_FFFF, 32'd1000};
      RW_GATE_CTRL:      return '{12'h098, 32'h000F_FFFF, 32'h0004_1010};
      RW_GATE_FLOOR:     return '{12'h09C, 32'hFFFF_FFFF, 32'h0014_0000};
      RW_GATE_TOL:       return '{12'h0A0, 32'hFFFF_FFFF, 32'h0032_0000};
      RW_GATE_D_INIT:    return '{12'h0A4, 32'hFFFF_FFFF, 32'h0004_0000};
      RW_HOLD_CTRL:      return '{12'h0A8, 32'h0000_001F, 32'd13};
      RW_HOLD_MAX_DRIFT: return '{12'h0AC, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
      RW_SEL_CTRL:       return '{12'h0B0, 32'h00FF_FFFF, 32'h001E_0408};
      RW_SEL_TIMERS:     return '{12'h0B4, 32'hFFFF_FFFF, 32'h0040_0020};
      RW_UPD_INT:        return '{12'h0BC, 32'h3FFF_FFFF, 32'd18310};
      RW_PPS_WIDTH:      return '{12'h0C0, 32'h00FF_FFFF, 32'd600000};
      RW_TICK_PERIOD:    return '{12'h0C4, 32'h3FFF_FFFF, 32'd1000000};
      RW_REGEN_RATE:     return '{12'h0C8, 32'h0000_001F, 32'd0};
      default:           return '{12'h0CC, 32'h0F7F_FFFF, 32'h0020_0000};
    endcase
  endfunction

  function automatic rw_spec_t port_spec(int port, int index);
    rw_spec_t spec;
    case (index)
      PRW_CTRL:       spec = '{12'h000, 32'hFFFF_FF01, 32'h0880_0000};
      PRW_RX_LATENCY: spec = '{12'h004, 32'hFFFF_FFFF, 32'h0000_0000};
      default:        spec = '{12'h008, 32'hFFFF_FFFF, 32'h0000_0000};
    endcase
    spec.addr = spec.addr + ADDR_PORTS + addr_t'(port) * PORT_STRIDE;
    return spec;
  endfunction

  function automatic addr_t port_status_addr(int port);
    return ADDR_PORTS + addr_t'(port) * PORT_STRIDE + PORT_STATUS_OFFSET;
  endfunction

  function automatic addr_t counter_addr(int index);
    int port;
    int slot;
    if (index < GLOBAL_COUNTERS) begin
      return ADDR_COUNTERS + addr_t'(BYTES_PER_WORD * index);
    end
    port = (index - GLOBAL_COUNTERS) / PORT_COUNTERS;
    slot = (index - GLOBAL_COUNTERS) % PORT_COUNTERS;
    return ADDR_PORTS + addr_t'(port) * PORT_STRIDE + PORT_COUNTERS_OFFSET +
        addr_t'(BYTES_PER_WORD * slot);
  endfunction

  function automatic int counter_total(int ports);
    return GLOBAL_COUNTERS + ports * PORT_COUNTERS;
  endfunction

  function automatic word_t word(addr_t addr);
    return addr[MAP_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
