// Read map, snapshots and the two-stage read mux.
// The first stage registers one word of every 32-word block in the sample cycle, the
// second picks the block. The low word of a time, frequency or PBO group is read live and
// copies the rest of its group into a snapshot in the same sample cycle. The blocks of
// ports that a smaller build leaves out stay in the map and read as zero.
module dnd_regs_read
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

    // Read request and result
    input  logic                   rd_sample,
    input  logic  [AXI_ADDR_W-1:2] rd_word,
    output data_t                  rd_data,
    output logic                   rd_error,

    // Register contents
    input data_t     [               GLOBAL_RW-1:0]                global_words,
    input data_t     [               NUM_PORTS-1:0][  PORT_RW-1:0] port_words,
    input data_t                                                   free_low,
    input logic      [              UPD_FRAC_W-1:0]                upd_frac,
    input irq_word_t                                               irq_status,
    input logic      [counter_total(NUM_PORTS)-1:0][COUNTER_W-1:0] counter_values,

    // Live state
          dnd_time_bus_if.user                 bus,
          dnd_sel_if.monitor                   sel,
    input loop_mode_e                          mode,
    input logic                                src_valid,
    input logic                [   PORT_W-1:0] src_port,
    input logic                [   QUAL_W-1:0] own_quality,
    input logic                [          5:0] hold_fill,
    input logic                                step_busy,
    input logic                [NUM_PORTS-1:0] port_failed,
    input pbo_t                                pbo
);

  // Read-only word layouts
  localparam int FRAC_HI_W = FRAC_W - DATA_W;
  localparam int FREQ_HI_W = FREQ_W - DATA_W;
  localparam int PBO_SEC_HI_W = PBO_SEC_W - DATA_W;
  localparam int FILL_W = HOLD_FILL_W;
  localparam int COUNTERS = counter_total(NUM_PORTS);

  typedef struct packed {
    logic [6:0]        reserved_24;
    logic              step_busy;
    logic [1:0]        reserved_22;
    logic [FILL_W-1:0] hold_fill;
    logic [QUAL_W-1:0] own_quality;
    logic              reserved_11;
    logic [PORT_W-1:0] src_port;
    logic [2:0]        reserved_5;
    logic              src_valid;
    logic [1:0]        reserved_2;
    loop_mode_e        mode;
  } status_word_t;

  typedef struct packed {
    logic [19:0]       reserved_12;
    logic [QUAL_W-1:0] quality;
    logic [1:0]        reserved_6;
    logic              failed;
    logic              babbling;
    logic              reserved_3;
    port_state_e       state;
  } port_status_word_t;

  typedef struct packed {
    logic               valid;
    logic [12:0]        reserved;
    logic [EPOCH_W-1:0] epoch;
    logic [CYCLE_W-1:0] cycle;
  } time_info_word_t;

  typedef struct packed {
    logic [19:0] reserved_12;
    logic [3:0]  num_ports;
    logic [5:0]  reserved_2;
    logic        regen_en;
    logic        drift_en;
  } build_word_t;

  // Snapshots, without the low word that is read live
  typedef struct packed {
    logic [SEC_W-1:0]     sec;
    logic [NS_W-1:0]      ns;
    logic [FRAC_HI_W-1:0] frac_high;
    logic [CYCLE_W-1:0]   cycle;
    logic [EPOCH_W-1:0]   epoch;
    logic                 valid;
  } time_snapshot_t;

  typedef struct packed {
    logic signed [PBO_SEC_W-1:0] sec;
    logic [NS_W-1:0]             ns;
  } pbo_snapshot_t;

  time_snapshot_t                 time_snap_q;
  logic           [FREQ_HI_W-1:0] freq_snap_q;
  pbo_snapshot_t                  pbo_snap_q;

  // Addresses above the map
  logic                           rd_in_map;

  if (AXI_ADDR_W > MAP_W) begin : g_wide_addr
    assign rd_in_map = rd_word[AXI_ADDR_W-1:MAP_W] == '0;
  end else if (AXI_ADDR_W == MAP_W) begin : g_map_addr
    assign rd_in_map = 1'b1;
  end else begin : g_narrow_addr
    $error("AXI_ADDR_W must be at least %0d", MAP_W);
  end

  word_t map_word;

  assign map_word = rd_word[MAP_W-1:2];

  // Read map
  data_t                           map_data     [MAP_WORDS];
  logic            [MAP_WORDS-1:0] map_readable;

  status_word_t                    status;
  time_info_word_t                 time_info;
  build_word_t                     build;

  always_comb begin
    status             = '0;
    status.mode        = mode;
    status.src_valid   = src_valid;
    status.src_port    = src_port;
    status.own_quality = own_quality;
    status.hold_fill   = hold_fill;
    status.step_busy   = step_busy;

    time_info          = '0;
    time_info.valid    = time_snap_q.valid;
    time_info.epoch    = time_snap_q.epoch;
    time_info.cycle    = time_snap_q.cycle;

    build              = '0;
    build.drift_en     = DRIFT_EN;
    build.regen_en     = REGEN_EN;
    build.num_ports    = 4'(NUM_PORTS);
  end

  always_comb begin
    map_data = '{default: '0};
    map_readable = '0;

    // Identity, commands and status
    map_data[word(ADDR_ID)] = ID_VALUE;
    map_data[word(ADDR_BUILD)] = build;
    map_data[word(ADDR_STATUS)] = status;
    map_data[word(ADDR_IRQ_STATUS)] = irq_status;
    map_readable[word(ADDR_ID)] = 1'b1;
    map_readable[word(ADDR_BUILD)] = 1'b1;
    map_readable[word(ADDR_COMMAND)] = 1'b1;
    map_readable[word(ADDR_STATUS)] = 1'b1;
    map_readable[word(ADDR_IRQ_STATUS)] = 1'b1;

    // Snapshots, low words live
    map_data[word(ADDR_TIME_FRAC_LO)] = bus.now.frac[DATA_W-1:0];
    map_data[word(ADDR_TIME_FRAC_HI)] = DATA_W'(time_snap_q.frac_high);
    map_data[word(ADDR_TIME_NS)] = DATA_W'(time_snap_q.ns);
    map_data[word(ADDR_TIME_SEC_LO)] = time_snap_q.sec[DATA_W-1:0];
    map_data[word(ADDR_TIME_SEC_HI)] = DATA_W'(time_snap_q.sec[SEC_W-1:DATA_W]);
    map_data[word(ADDR_TIME_INFO)] = time_info;
    map_data[word(ADDR_FREQ_LO)] = bus.freq[DATA_W-1:0];
    map_data[word(ADDR_FREQ_HI)] = DATA_W'(freq_snap_q);
    map_data[word(ADDR_PBO_FRAC)] = DATA_W'(pbo.frac);
    map_data[word(ADDR_PBO_NS)] = DATA_W'(pbo_snap_q.ns);
    map_data[word(ADDR_PBO_SEC_LO)] = pbo_snap_q.sec[DATA_W-1:0];
    map_data[word(ADDR_PBO_SEC_HI)] = DATA_W'(signed'(pbo_snap_q.sec[PBO_SEC_W-1-:PBO_SEC_HI_W]));
    for (
        addr_t addr = ADDR_TIME_FRAC_LO; addr <= ADDR_PBO_SEC_HI; addr += addr_t'(BYTES_PER_WORD)
    ) begin
      map_readable[word(addr)] = 1'b1;
    end

    // Configuration
    for (int index = 0; index < GLOBAL_RW; index++) begin
      map_data[word(global_spec(index).addr)] = global_words[index];
      map_readable[word(global_spec(index).addr)] = 1'b1;
    end
    map_data[word(ADDR_FREE_FREQ_LO)] = free_low;
    map_data[word(ADDR_UPD_FRAC)] = DATA_W'(upd_frac);
    map_readable[word(ADDR_FREE_FREQ_LO)] = 1'b1;
    map_readable[word(ADDR_UPD_FRAC)] = 1'b1;

    // Ports
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_status_word_t port_status;
      port_status = '0;
      port_status.state = sel.state[port];
      port_status.babbling = sel.babbling[port];
      port_status.failed = port_failed[port];
      port_status.quality = sel.quality[port];
      map_data[word(port_status_addr(port))] = port_status;
      map_readable[word(port_status_addr(port))] = 1'b1;
      for (int index = 0; index < PORT_RW; index++) begin
        map_data[word(port_spec(port, index).addr)] = port_words[port][index];
        map_readable[word(port_spec(port, index).addr)] = 1'b1;
      end
    end
    for (int port = NUM_PORTS; port < MAP_PORTS; port++) begin
      map_readable[word(port_status_addr(port))] = 1'b1;
      for (int index = 0; index < PORT_RW; index++) begin
        map_readable[word(port_spec(port, index).addr)] = 1'b1;
      end
    end

    // Counters
    for (int index = 0; index < COUNTERS; index++) begin
      map_data[word(counter_addr(index))] = DATA_W'(counter_values[index]);
      map_readable[word(counter_addr(index))] = 1'b1;
    end
    for (int index = COUNTERS; index < counter_total(MAP_PORTS); index++) begin
      map_readable[word(counter_addr(index))] = 1'b1;
    end
  end

  // Snapshot capture on the low-word read
  logic rd_take;

  assign rd_take = rd_sample && rd_in_map;

  always_ff @(posedge clk) begin
    if (rst) begin
      time_snap_q <= '0;
      freq_snap_q <= '0;
      pbo_snap_q  <= '0;
    end else begin
      if (rd_take && map_word == word(ADDR_TIME_FRAC_LO)) begin
        time_snap_q <= '{
            sec: bus.now.sec,
            ns: bus.now.ns,
            frac_high: bus.now.frac[FRAC_W-1:DATA_W],
            cycle: bus.cycle,
            epoch: bus.epoch,
            valid: bus.valid
        };
      end
      if (rd_take && map_word == word(ADDR_FREQ_LO)) begin
        freq_snap_q <= bus.freq[FREQ_W-1:DATA_W];
      end
      if (rd_take && map_word == word(ADDR_PBO_FRAC)) begin
        pbo_snap_q <= '{sec: pbo.sec, ns: pbo.ns};
      end
    end
  end

  // Read mux, first stage inside each block
  // We gather each block's words into an array of its own and index only that by the
  // offset, because an index over the whole map becomes a shift too wide for the
  // equivalence proof.
  logic  [OFFSET_W-1:0] rd_offset;
  data_t                block_data_q     [BLOCKS];
  logic  [  BLOCKS-1:0] block_readable_q;
  logic  [ BLOCK_W-1:0] block_q;
  logic                 in_map_q;

  assign rd_offset = map_word[OFFSET_W-1:0];

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    data_t               block_words    [OFFSETS];
    logic  [OFFSETS-1:0] block_readable;

    always_comb begin
      for (int offset = 0; offset < OFFSETS; offset++) begin
        block_words[offset]    = map_data[word_t'(block*OFFSETS+offset)];
        block_readable[offset] = map_readable[word_t'(block*OFFSETS+offset)];
      end
    end

    always_ff @(posedge clk) begin
      if (rd_sample) begin
        block_data_q[block]     <= block_words[rd_offset];
        block_readable_q[block] <= block_readable[rd_offset];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_sample) begin
      block_q  <= map_word[WORD_W-1:OFFSET_W];
      in_map_q <= rd_in_map;
    end
  end

  // Second stage across blocks
  logic miss;

  assign miss     = !in_map_q || !block_readable_q[block_q];
  assign rd_data  = miss ? '0 : block_data_q[block_q];
  assign rd_error = miss;

endmodule
