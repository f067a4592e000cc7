// Time front end of the egress scheduler. We register the time bus, show each sample's
// nanoseconds two cycles after the pins and classify it one cycle later: the jump flag and,
// for every port, the sample's seconds against that port's change time. The 48-bit seconds
// difference is split over the two stages, the low 32 bits with a borrow first.
module dnd_egress_time
  import dnd_egress_pkg::*;
#(
    parameter int NUM_PORTS = MAX_PORTS
) (
    input logic                                           clk,
    input logic                                           rst,
    input logic                                           time_valid,
    input logic                          [     SEC_W-1:0] time_sec,
    input logic                          [NS_FIELD_W-1:0] time_ns,
          dnd_egress_sample_if.time_unit                  sample
);

  localparam int SEC_LO_W = 32;
  localparam int SEC_HI_W = SEC_W - SEC_LO_W;
  localparam int DIFF_W = NS_FIELD_W + 1;
  localparam int STEP_BITS = 3;
  localparam int WRAPS = 5;

  // The advance is at most 7 when the signed difference is k - m * 10^9 with k in 0..7, and
  // because 10^9 is a multiple of 8 that only needs the bits above 2. With a 32-bit previous
  // value m runs up to 4, which only a faulty bus (nanoseconds at or above 10^9) reaches.
  typedef logic [DIFF_W-1:STEP_BITS] step_key_t;

  function automatic step_key_t wrap_key(input int wraps);
    return step_key_t'((-longint'(wraps) * longint'(NS_PER_SEC)) >>> STEP_BITS);
  endfunction

  // Stage 1: pins and change times
  logic                       valid_s1;
  logic      [     SEC_W-1:0] sec_s1;
  logic      [NS_FIELD_W-1:0] ns_s1;
  logic      [     SEC_W-1:0] change_s1     [NUM_PORTS];

  // Stage 2: sample, nanosecond difference and low seconds difference
  logic                       valid_s2;
  logic                       prev_valid_s2;
  logic      [NS_FIELD_W-1:0] ns_s2;
  logic                       over_s2;
  step_key_t                  advance_s2;
  logic      [  SEC_HI_W-1:0] sec_hi_s2;
  logic      [  SEC_HI_W-1:0] change_hi_s2  [NUM_PORTS];
  logic      [  SEC_LO_W-1:0] diff_lo_s2    [NUM_PORTS];
  logic      [ NUM_PORTS-1:0] borrow_s2;

  // Stage 3: flags
  logic                       jump_s3;
  sec_cmp_t                   sec_cmp_s3    [NUM_PORTS];

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_s1  <= 1'b0;
      sec_s1    <= '0;
      ns_s1     <= '0;
      change_s1 <= '{default: '0};
    end else begin
      valid_s1 <= time_valid;
      sec_s1   <= time_sec;
      ns_s1    <= time_ns;
      for (int port = 0; port < NUM_PORTS; port++) begin
        change_s1[port] <= sample.change_sec[port];
      end
    end
  end

  // Nanoseconds
  // The step bits of the difference take no part in the advance test
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DIFF_W-1:0] ns_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ns_difference = {1'b0, ns_s1} - {1'b0, ns_s2};

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_s2      <= 1'b0;
      prev_valid_s2 <= 1'b0;
      ns_s2         <= '0;
      over_s2       <= 1'b0;
      advance_s2    <= '0;
    end else begin
      valid_s2      <= valid_s1;
      prev_valid_s2 <= valid_s2;
      ns_s2         <= ns_s1;
      over_s2       <= ns_s1 >= NS_FIELD_W'(NS_PER_SEC);
      advance_s2    <= ns_difference[DIFF_W-1:STEP_BITS];
    end
  end

  assign sample.valid = valid_s2;
  assign sample.ns = ns_s2[NS_W-1:0];

  // Jump
  logic advance_ok;

  always_comb begin
    advance_ok = 1'b0;
    for (int wraps = 0; wraps < WRAPS; wraps++) begin
      if (advance_s2 == wrap_key(wraps)) begin
        advance_ok = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      jump_s3 <= 1'b1;
    end else begin
      jump_s3 <= !valid_s2 || !prev_valid_s2 || over_s2 || !advance_ok;
    end
  end

  assign sample.jump = jump_s3;

  // Seconds against each port's change time
  always_ff @(posedge clk) begin
    if (rst) begin
      sec_hi_s2 <= '0;
    end else begin
      sec_hi_s2 <= sec_s1[SEC_W-1:SEC_LO_W];
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [SEC_LO_W:0] low_diff;
    logic [SEC_HI_W:0] high_diff;
    logic              high_zero;
    logic              high_minus_one;
    logic              high_negative;
    logic              low_zero;
    logic              low_one;
    logic              low_at_most_one;
    logic              low_ones;

    assign low_diff = {1'b0, sec_s1[SEC_LO_W-1:0]} - {1'b0, change_s1[port][SEC_LO_W-1:0]};

    always_ff @(posedge clk) begin
      if (rst) begin
        diff_lo_s2[port]   <= '0;
        borrow_s2[port]    <= 1'b0;
        change_hi_s2[port] <= '0;
      end else begin
        diff_lo_s2[port]   <= low_diff[SEC_LO_W-1:0];
        borrow_s2[port]    <= low_diff[SEC_LO_W];
        change_hi_s2[port] <= change_s1[port][SEC_W-1:SEC_LO_W];
      end
    end

    assign high_diff = {1'b0, sec_hi_s2} - {1'b0, change_hi_s2[port]}
        - (SEC_HI_W + 1)'(borrow_s2[port]);
    assign high_zero = high_diff == '0;
    assign high_minus_one = &high_diff;
    assign high_negative = high_diff[SEC_HI_W];
    assign low_zero = diff_lo_s2[port] == '0;
    assign low_one = diff_lo_s2[port] == SEC_LO_W'(1);
    assign low_at_most_one = diff_lo_s2[port][SEC_LO_W-1:1] == '0;
    assign low_ones = &diff_lo_s2[port];

    always_ff @(posedge clk) begin
      if (rst) begin
        sec_cmp_s3[port] <= '0;
      end else begin
        sec_cmp_s3[port].gt0  <= !high_negative && !(high_zero && low_zero);
        sec_cmp_s3[port].eq0  <= high_zero && low_zero;
        sec_cmp_s3[port].gt1  <= !high_negative && !(high_zero && low_at_most_one);
        sec_cmp_s3[port].eq1  <= high_zero && low_one;
        sec_cmp_s3[port].eqm1 <= high_minus_one && low_ones;
      end
    end

    assign sample.sec_cmp[port] = sec_cmp_s3[port];
  end

endmodule
