// Time-of-day counter and time bus publisher. We add the frequency word every cycle
// through a carry pipeline of five segments, each one cycle behind the one below, and feed
// each segment its slice of the word and of a pending step delayed to match, so both land
// on one logical cycle in every segment. Delay registers realign the segments for the bus.
// The launch lock holds off words and steps and grants a snapshot once none is in flight.
module dnd_time_counter
  import dnd_pkg::*;
#(
    parameter logic [NS_W-1:0] NS_ROLLOVER = NS_PER_SEC,
    parameter int SEC_COUNT_W = SEC_W
) (
    input logic                      clk,
    input logic                      rst,
          dnd_counter_ctl_if.counter ctl,
          dnd_lock_if.counter        lock,
          dnd_time_bus_if.counter    bus
);

  // Segment layout
  localparam int FRAC_LO_W = 20;
  localparam int FRAC_HI_W = FRAC_W - FRAC_LO_W;
  localparam int SEC_LO_W = SEC_COUNT_W / 2;
  localparam int SEC_HI_W = SEC_COUNT_W - SEC_LO_W;
  localparam int FREQ_INT_W = FREQ_W - FRAC_W;
  localparam int CARRY_W = 2;
  localparam int NS_SUM_W = NS_W + 2;

  // Pipeline depths, counted from the head segment
  localparam int LAST_SEG = 4;
  localparam int STEP_DEPTH = LAST_SEG + 1;
  localparam int BUS_LATENCY = 6;
  localparam int QUIET_W = 3;

  localparam logic signed [NS_SUM_W-1:0] ROLL_ONE = NS_SUM_W'(NS_ROLLOVER);
  localparam logic signed [NS_SUM_W-1:0] ROLL_TWO = NS_SUM_W'(NS_ROLLOVER) <<< 1;

  logic                        freq_accept;
  logic                        step_accept;
  logic                        ready;

  // Word and step delay lines, index k feeds segment k
  logic        [   FREQ_W-1:0] freq_line     [  LAST_SEG+1];
  step_t                       step_line     [STEP_DEPTH+1];
  logic                        step_flag     [STEP_DEPTH+1];

  // Nanosecond addends, one for each rollover count
  logic signed [ NS_SUM_W-1:0] ns_addend     [           3];

  // Segment state and the carries between them
  logic        [FRAC_LO_W-1:0] frac_lo;
  logic        [FRAC_HI_W-1:0] frac_hi;
  logic        [     NS_W-1:0] ns;
  logic        [ SEC_LO_W-1:0] sec_lo;
  logic        [ SEC_HI_W-1:0] sec_hi;
  logic        [  CARRY_W-1:0] carry_frac_lo;
  logic        [  CARRY_W-1:0] carry_frac_hi;
  logic        [  CARRY_W-1:0] carry_ns;
  logic        [  CARRY_W-1:0] carry_sec_lo;

  // Realignment of the lower segments
  logic        [FRAC_LO_W-1:0] frac_lo_align [    LAST_SEG];
  logic        [FRAC_HI_W-1:0] frac_hi_align [  LAST_SEG-1];
  logic        [     NS_W-1:0] ns_align      [  LAST_SEG-2];
  logic        [ SEC_LO_W-1:0] sec_lo_align;

  logic        [ LAST_SEG-1:0] valid_line;
  logic        [  CYCLE_W-1:0] cycle_count;
  logic        [  EPOCH_W-1:0] epoch;

  logic        [  QUIET_W-1:0] quiet;
  logic                        grant;
  logic                        lock_ready;

  // Handshakes
  assign ready = !rst && !lock.req && !grant;
  assign ctl.freq_ready = ready;
  assign ctl.step_ready = ready;
  assign freq_accept = ctl.freq_valid && ready;
  assign step_accept = ctl.step_valid && ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      freq_line[0] <= FREQ_NOM;
      step_line[0] <= '0;
      step_flag[0] <= 1'b0;
    end else begin
      if (freq_accept) begin
        freq_line[0] <= ctl.freq;
      end
      step_line[0] <= step_accept ? ctl.step : '0;
      step_flag[0] <= step_accept;
    end
  end

  // Before the first logical cycle the later segments see a zero word, so the history
  // behind time 0 is all zero and the realigned bus starts coherent.
  for (genvar k = 1; k <= LAST_SEG; k++) begin : g_freq_line
    always_ff @(posedge clk) begin
      if (rst) begin
        freq_line[k] <= '0;
      end else begin
        freq_line[k] <= freq_line[k-1];
      end
    end
  end

  for (genvar k = 1; k <= STEP_DEPTH; k++) begin : g_step_line
    always_ff @(posedge clk) begin
      if (rst) begin
        step_line[k] <= '0;
        step_flag[k] <= 1'b0;
      end else begin
        step_line[k] <= step_line[k-1];
        step_flag[k] <= step_flag[k-1];
      end
    end
  end

  // Nanosecond addends, formed one stage early
  always_ff @(posedge clk) begin
    if (rst) begin
      ns_addend[0] <= '0;
      ns_addend[1] <= -ROLL_ONE;
      ns_addend[2] <= -ROLL_TWO;
    end else begin
      ns_addend[0] <= NS_SUM_W'(freq_line[1][FREQ_W-1-:FREQ_INT_W]) + NS_SUM_W'(step_line[1].ns);
      ns_addend[1] <= NS_SUM_W'(freq_line[1][FREQ_W-1-:FREQ_INT_W]) + NS_SUM_W'(step_line[1].ns)
          - ROLL_ONE;
      ns_addend[2] <= NS_SUM_W'(freq_line[1][FREQ_W-1-:FREQ_INT_W]) + NS_SUM_W'(step_line[1].ns)
          - ROLL_TWO;
    end
  end

  // Carry pipeline
  logic        [FRAC_LO_W+CARRY_W-1:0] frac_lo_sum;
  logic        [FRAC_HI_W+CARRY_W-1:0] frac_hi_sum;
  logic signed [         NS_SUM_W-1:0] ns_sum      [3];
  logic        [ SEC_LO_W+CARRY_W-1:0] sec_lo_sum;

  assign frac_lo_sum = (FRAC_LO_W + CARRY_W)'(frac_lo)
      + (FRAC_LO_W + CARRY_W)'(freq_line[0][FRAC_LO_W-1:0])
      + (FRAC_LO_W + CARRY_W)'(step_line[0].frac[FRAC_LO_W-1:0]);

  assign frac_hi_sum = (FRAC_HI_W + CARRY_W)'(frac_hi)
      + (FRAC_HI_W + CARRY_W)'(freq_line[1][FRAC_W-1:FRAC_LO_W])
      + (FRAC_HI_W + CARRY_W)'(step_line[1].frac[FRAC_W-1:FRAC_LO_W])
      + (FRAC_HI_W + CARRY_W)'(carry_frac_lo);

  for (genvar k = 0; k < 3; k++) begin : g_ns_sum
    assign ns_sum[k] = NS_SUM_W'(ns) + ns_addend[k] + NS_SUM_W'(carry_frac_hi);
  end

  assign sec_lo_sum = (SEC_LO_W + CARRY_W)'(sec_lo)
      + (SEC_LO_W + CARRY_W)'(step_line[3].sec[SEC_LO_W-1:0])
      + (SEC_LO_W + CARRY_W)'(carry_ns);

  always_ff @(posedge clk) begin
    if (rst) begin
      frac_lo <= '0;
      frac_hi <= '0;
      ns <= '0;
      sec_lo <= '0;
      sec_hi <= '0;
      carry_frac_lo <= '0;
      carry_frac_hi <= '0;
      carry_ns <= '0;
      carry_sec_lo <= '0;
    end else begin
      {carry_frac_lo, frac_lo} <= frac_lo_sum;
      {carry_frac_hi, frac_hi} <= frac_hi_sum;

      if (ns_sum[2] >= 0) begin
        ns <= ns_sum[2][NS_W-1:0];
        carry_ns <= CARRY_W'(2);
      end else if (ns_sum[1] >= 0) begin
        ns <= ns_sum[1][NS_W-1:0];
        carry_ns <= CARRY_W'(1);
      end else begin
        ns <= ns_sum[0][NS_W-1:0];
        carry_ns <= CARRY_W'(0);
      end

      {carry_sec_lo, sec_lo} <= sec_lo_sum;
      sec_hi <= sec_hi + step_line[LAST_SEG].sec[SEC_COUNT_W-1:SEC_LO_W] + SEC_HI_W'(carry_sec_lo);
    end
  end

  // Realignment
  always_ff @(posedge clk) begin
    if (rst) begin
      frac_lo_align <= '{default: '0};
      frac_hi_align <= '{default: '0};
      ns_align <= '{default: '0};
      sec_lo_align <= '0;
    end else begin
      frac_lo_align[0] <= frac_lo;
      for (int i = 1; i < LAST_SEG; i++) begin
        frac_lo_align[i] <= frac_lo_align[i-1];
      end
      frac_hi_align[0] <= frac_hi;
      for (int i = 1; i < LAST_SEG - 1; i++) begin
        frac_hi_align[i] <= frac_hi_align[i-1];
      end
      ns_align[0] <= ns;
      for (int i = 1; i < LAST_SEG - 2; i++) begin
        ns_align[i] <= ns_align[i-1];
      end
      sec_lo_align <= sec_lo;
    end
  end

  // Bus valid, cycle count and epoch
  always_ff @(posedge clk) begin
    if (rst) begin
      valid_line <= '0;
      cycle_count <= '0;
      epoch <= '0;
    end else begin
      valid_line <= {valid_line[LAST_SEG-2:0], 1'b1};
      if (valid_line[LAST_SEG-1]) begin
        cycle_count <= cycle_count + CYCLE_W'(1);
      end
      if (step_flag[STEP_DEPTH-1]) begin
        epoch <= epoch + EPOCH_W'(1);
      end
    end
  end

  // Gated by rst as well, because rst asserts ahead of the clock
  assign bus.valid = valid_line[LAST_SEG-1] && !rst;
  assign bus.now.sec = SEC_W'({sec_hi, sec_lo_align});
  assign bus.now.ns = ns_align[LAST_SEG-3];
  assign bus.now.frac = {frac_hi_align[LAST_SEG-2], frac_lo_align[LAST_SEG-1]};
  assign bus.cycle = cycle_count;
  assign bus.freq = freq_line[LAST_SEG];
  assign bus.epoch = epoch;
  assign bus.step_valid = step_flag[STEP_DEPTH];
  assign bus.step = step_line[STEP_DEPTH];

  // Launch lock
  always_ff @(posedge clk) begin
    if (rst) begin
      quiet <= QUIET_W'(BUS_LATENCY);
    end else if (freq_accept || step_accept) begin
      quiet <= QUIET_W'(1);
    end else if (quiet != QUIET_W'(BUS_LATENCY)) begin
      quiet <= quiet + QUIET_W'(1);
    end
  end

  assign lock_ready = valid_line[LAST_SEG-1] && quiet == QUIET_W'(BUS_LATENCY);

  always_ff @(posedge clk) begin
    if (rst) begin
      grant <= 1'b0;
      lock.snap_time <= '0;
      lock.snap_freq <= '0;
      lock.snap_cycle <= '0;
    end else begin
      grant <= lock.req && (grant || lock_ready);
      if (lock.req && !grant && lock_ready) begin
        lock.snap_time  <= bus.now;
        lock.snap_freq  <= bus.freq;
        lock.snap_cycle <= bus.cycle;
      end
    end
  end

  assign lock.grant = grant && !rst;

endmodule
