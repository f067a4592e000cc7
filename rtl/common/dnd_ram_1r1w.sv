// One-read one-write memory wrapper with a registered read port. Up to 4,096 bits it is
// a flop array; above that it is tiled from the platform's register-file macros, 64 bits
// wide and 64 or 128 words deep. USE_MACRO also puts an array of exactly 4,096 bits on a
// macro. A read of the address being written returns the old data.
module dnd_ram_1r1w #(
    parameter  int WIDTH     = 32,
    parameter  int DEPTH     = 8,
    parameter  bit USE_MACRO = 1'b0,
    localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_LIMIT = 4096;
  localparam int MACRO_WIDTH = 64;
  localparam int SMALL_DEPTH = 64;
  localparam int LARGE_DEPTH = 128;
  localparam bit ON_MACRO = (WIDTH * DEPTH > FLOP_LIMIT)
      || (USE_MACRO && WIDTH * DEPTH == FLOP_LIMIT);

  if (!ON_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else if (DEPTH <= SMALL_DEPTH) begin : g_macro

    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED = COLUMNS * MACRO_WIDTH;
    localparam int MACRO_ADDR_W = $clog2(SMALL_DEPTH);

    logic [PADDED-1:0] wdata_padded;
    logic [PADDED-1:0] rdata_padded;
    logic [MACRO_ADDR_W-1:0] waddr_macro;
    logic [MACRO_ADDR_W-1:0] raddr_macro;

    assign wdata_padded = PADDED'(wdata);
    assign waddr_macro = MACRO_ADDR_W'(waddr);
    assign raddr_macro = MACRO_ADDR_W'(raddr);
    assign rdata = rdata_padded[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr_macro),
          .wdata_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr_macro),
          .rdata_out(rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

  end else begin : g_macro_large

    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED = COLUMNS * MACRO_WIDTH;
    localparam int MACRO_ADDR_W = $clog2(LARGE_DEPTH);

    logic [PADDED-1:0] wdata_padded;
    logic [PADDED-1:0] rdata_padded;
    logic [MACRO_ADDR_W-1:0] waddr_macro;
    logic [MACRO_ADDR_W-1:0] raddr_macro;

    if (DEPTH > LARGE_DEPTH) begin : g_depth_check
      $fatal(1, "dnd_ram_1r1w: depth %0d needs more than one macro row", DEPTH);
    end

    assign wdata_padded = PADDED'(wdata);
    assign waddr_macro = MACRO_ADDR_W'(waddr);
    assign raddr_macro = MACRO_ADDR_W'(raddr);
    assign rdata = rdata_padded[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr_macro),
          .wdata_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr_macro),
          .rdata_out(rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

  end

endmodule
