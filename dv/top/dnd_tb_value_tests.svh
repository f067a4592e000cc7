// Tests of register values outside their usual range, selected with +test=NAME

// Registers that the other tests do not name
localparam int REG_FREQ_LO = 'h038;
localparam int REG_FREQ_HI = 'h03C;
localparam int REG_LOCK_THR = 'h084;
localparam int REG_UNLOCK_THR = 'h08C;
localparam int REG_CNT_OUTLIER = 'h104;
localparam int REG_CNT_LOCK_GAINED = 'h11C;
localparam int REG_CNT_LOCK_LOST = 'h120;
localparam int REG_CNT_ACCEPTED = 'h34;

localparam longint FREQ_NOMINAL = 64'h1AA_AAAA_AAAB;
localparam longint CLAMP_LIMIT = 64'd366_503_876;
localparam longint SECOND_TIME_UNITS = 64'd1_000_000_000 * 64'd65_536;

// Values that act as others

function automatic int tick_period_in_force(int period);
  return (period >= 1 && period <= 7) ? 8 : period;
endfunction

function automatic int regen_rate_in_force(int rate);
  return rate > 16 ? 16 : rate;
endfunction

function automatic int lead_in_force(int lead);
  return lead < 16 ? 16 : (lead > 64 ? 64 : lead);
endfunction

function automatic int bucket_in_force(int depth);
  return depth < 4 ? 4 : (depth > 8 ? 8 : depth);
endfunction

function automatic int at_least_one(int count);
  return count == 0 ? 1 : count;
endfunction

function automatic int hold_window_in_force(int window);
  return window < 5 ? 5 : (window > 20 ? 20 : window);
endfunction

// Time event model
//
// We follow the tick generator and the regenerator from the time outputs alone: an event
// at time E falls on the first bus cycle c with T(c) >= E, pps and tick pulse from c + 2,
// and a grid event c gives an offer on port 0 in c + 11 (grant in c + 4, offer 7 cycles
// later) launching at the bus cycle of c + 3 plus the lead. Times are in 2^-16 ns.

typedef struct {
  longint      rise;
  logic [15:0] launch;
} offer_due_t;

bit         watch_on = 1'b0;
int         watch_period_reg = 1_000_000;
int         watch_width_reg = 600_000;
int         watch_rate_reg = 0;
int         watch_lead = 32;
bit         watch_offers = 1'b0;
longint     watch_offers_from = 0;

int         watch_period;
int         watch_width;
int         watch_rate;
bit         watch_prev_valid = 1'b0;
longint     watch_prev_sec;
longint     watch_prev_time;
longint     watch_quiet_until = 0;
longint     watch_pps_from = 0;
longint     watch_pps_to = 0;
longint     watch_earlier_to = 0;
longint     watch_tick_at                [$];
offer_due_t watch_offer_due              [$];
bit         watch_tx_before = 1'b0;

int         watch_tick_events = 0;
int         watch_ticks_seen = 0;
int         watch_pps_events = 0;
int         watch_pulse_cycles = 0;
int         watch_segments = 0;
int         watch_offers_checked = 0;
int         watch_seconds_offers = 0;
int         watch_faults = 0;

function automatic void watch_fault(string what);
  watch_faults++;
  if (watch_faults <= 20) $error("cycle %0d: %s", cycle, what);
endfunction

// Period, width and rate are read at each PPS event and each step
function automatic void watch_latch();
  watch_period = tick_period_in_force(watch_period_reg);
  watch_width  = watch_width_reg;
  watch_rate   = regen_rate_in_force(watch_rate_reg);
endfunction

function automatic void watch_cycle();
  longint now = cycle;
  bit tick_event = 1'b0;
  bit grid_event = 1'b0;
  bit pps_event = 1'b0;
  bit tick_due = 1'b0;
  bit pps_due;
  bit rose;

  // Events of this bus cycle
  if (time_valid) begin
    longint seconds = longint'(time_sec);
    longint now_time = (longint'(time_ns) <<< 16) + longint'(time_frac);
    if (!watch_prev_valid) begin
      pps_event = 1'b1;
    end else begin
      longint advance = (seconds - watch_prev_sec) * SECOND_TIME_UNITS + now_time - watch_prev_time;
      if (advance < 64'd65_536 || advance >= 64'd262_144) begin
        // A step: nothing is compared until the re-seed is well past
        watch_latch();
        watch_quiet_until = now + 200;
      end else if (seconds != watch_prev_sec) begin
        pps_event = 1'b1;
      end else if (now >= watch_quiet_until) begin
        longint grid_units = 64'd1_953_125 <<< (25 - watch_rate);
        if (watch_period != 0) begin
          longint tick_units = longint'(watch_period) <<< 16;
          tick_event = now_time / tick_units != watch_prev_time / tick_units;
        end
        grid_event = now_time / grid_units != watch_prev_time / grid_units;
      end
    end
    if (pps_event) begin
      watch_latch();
      tick_event = watch_period != 0;
      grid_event = 1'b1;
      watch_pps_events++;
      watch_pulse_cycles = 0;
      watch_earlier_to = watch_pps_to;
      watch_pps_from = now + 2;
      watch_pps_to = now + 2 + watch_width;
    end
    if (tick_event) begin
      watch_tick_at.push_back(now + 2);
      watch_tick_events++;
    end
    if (grid_event && watch_offers && now >= watch_offers_from) begin
      watch_offer_due.push_back('{rise: now + 11, launch: time_cycle + 16'(3 + watch_lead)});
    end
    watch_prev_sec  = seconds;
    watch_prev_time = now_time;
  end
  watch_prev_valid = time_valid;

  // Tick and pps
  if (watch_tick_at.size() > 0 && watch_tick_at[0] == now) begin
    tick_due = 1'b1;
    void'(watch_tick_at.pop_front());
  end
  if (tick) watch_ticks_seen++;
  if (now >= watch_quiet_until + 2 && tick != tick_due) begin
    watch_fault($sformatf("tick %0d, expected %0d (period %0d)", tick, tick_due, watch_period));
  end
  // An earlier pulse runs on until the new count starts
  pps_due = (now >= watch_pps_from && now < watch_pps_to) ||
      (now < watch_pps_from && now < watch_earlier_to);
  if (pps && now >= watch_pps_from) watch_pulse_cycles++;
  if (pps != pps_due) watch_fault($sformatf("pps %0d, expected %0d", pps, pps_due));

  // Offers of time messages on port 0, and none on the other ports
  rose = tx_valid[0] && !watch_tx_before;
  watch_tx_before = tx_valid[0];
  if (tx_valid[NUM_PORTS-1:1] != '0) watch_fault("offer on a port that is not enabled");
  while (watch_offer_due.size() > 0 && watch_offer_due[0].rise < now) begin
    watch_fault($sformatf("no offer in cycle %0d", watch_offer_due[0].rise));
    void'(watch_offer_due.pop_front());
  end
  if (rose && tx_payload[0][63:62] == 2'd1) begin
    watch_seconds_offers++;
  end else if (rose) begin
    if (watch_offer_due.size() > 0 && watch_offer_due[0].rise == now) begin
      if (tx_launch[0] != watch_offer_due[0].launch) begin
        watch_fault($sformatf(
                    "offer launches at %0d, expected %0d (lead %0d)",
                    tx_launch[0],
                    watch_offer_due[0].launch,
                    watch_lead
                    ));
      end
      watch_offers_checked++;
      void'(watch_offer_due.pop_front());
    end else if (watch_offers && now >= watch_offers_from + 11 && now >= watch_quiet_until + 11)
    begin
      watch_fault("offer without a grid event");
    end
  end
endfunction

always @(negedge clk) begin
  if (watch_on) watch_cycle();
end

// One stretch across a second boundary: program the four values, step to 60 us before
// the next second, and follow the events until 40 us after it
task automatic tick_segment(input int period, input int width, input int rate, input int lead,
                            input string what);
  int tick_events;
  int ticks_seen;
  int pps_events;
  int offers = watch_offers_checked;
  int seconds_offers = watch_seconds_offers;
  int faults = watch_faults;
  longint boundary;
  int in_force = tick_period_in_force(period);

  reg_write(REG_TICK_PERIOD, period);
  reg_write(REG_PPS_WIDTH, width);
  reg_write(REG_REGEN_RATE, rate);
  reg_write(REG_REGEN_CTRL, {4'd0, 4'(OWN_IDENTITY), 1'b0, 7'(lead), 8'(OWN_CHANNEL), 8'h01});
  watch_period_reg = period;
  watch_width_reg = width;
  watch_rate_reg = rate;
  watch_lead = lead_in_force(lead);
  watch_offers = 1'b1;
  watch_offers_from = cycle + 20;
  expect_reg(REG_TICK_PERIOD, period, '1, {what, ": read back"});
  expect_reg(REG_REGEN_RATE, rate, '1, {what, ": read back"});
  expect_reg(REG_REGEN_CTRL, 32'(lead) << 16, 32'h007F_0000, {what, ": read back"});

  boundary = longint'(time_sec) + 1;
  software_step_words(0, 32'(999_940_000 - int'(time_ns) - 2000), 40'd0, what);
  check(longint'(time_sec) == boundary - 1 && time_ns > 999_900_000, $sformatf(
        "%s: step left the time at %0d s %0d ns", what, time_sec, time_ns));
  tick_events = watch_tick_events;
  ticks_seen  = watch_ticks_seen;
  pps_events  = watch_pps_events;
  while (!(longint'(time_sec) == boundary && time_ns >= 40_000)) @(negedge clk);

  tick_events = watch_tick_events - tick_events;
  ticks_seen = watch_ticks_seen - ticks_seen;
  pps_events = watch_pps_events - pps_events;
  offers = watch_offers_checked - offers;
  seconds_offers = watch_seconds_offers - seconds_offers;
  $display("%s: %0d ticks (%0d events), pps %0d cycles, %0d offers checked, %0d seconds offers",
           what, ticks_seen, tick_events, watch_pulse_cycles, offers, seconds_offers);
  check(watch_faults == faults, $sformatf("%s: %0d faults", what, watch_faults - faults));
  check(pps_events == 1, $sformatf("%s: %0d PPS events", what, pps_events));
  check(watch_pulse_cycles == width, $sformatf(
        "%s: pps high for %0d cycles, expected %0d", what, watch_pulse_cycles, width));
  // About 100 us of events, a tick every P ns and a grid event every 15.26 us
  if (in_force == 0) begin
    check(ticks_seen == 0, $sformatf("%s: %0d ticks with the tick disabled", what, ticks_seen));
  end else if (in_force < 1_000) begin
    check(tick_events >= 90_000 / in_force, $sformatf("%s: only %0d tick events", what, tick_events
          ));
  end else begin
    check(tick_events == 1, $sformatf("%s: %0d tick events, expected one", what, tick_events));
  end
  check(offers >= (regen_rate_in_force(rate) == 16 ? 6 : 3), $sformatf(
        "%s: only %0d offers checked", what, offers));
  // The first time message after reset is also the first of its second
  check(seconds_offers == (watch_segments == 0 ? 2 : 1), $sformatf(
        "%s: %0d full-seconds offers", what, seconds_offers));
  watch_segments++;
endtask

// TICK_PERIOD 0 and 1 to 7, PPS_WIDTH 0, REGEN_RATE above 16 and REGEN_CTRL.LEAD outside
// 16 to 64, against the same model run with values inside the ranges
task automatic test_value_ticks();
  cycle_limit = 3_000_000;
  foreach (txs[p]) begin
    txs[p].channel  = OWN_CHANNEL;
    txs[p].identity = OWN_IDENTITY;
  end
  watch_latch();
  watch_on = 1'b1;
  apply_reset(8);
  check_release();

  tick_segment(8, 40, 16, 16, "period 8, width 40, rate 16, lead 16");
  tick_segment(1, 0, 17, 3, "period 1, width 0, rate 17, lead 3");
  tick_segment(7, 1, 31, 100, "period 7, width 1, rate 31, lead 100");
  tick_segment(0, 3, 20, 0, "period 0, width 3, rate 20, lead 0");
  tick_segment(3, 2, 16, 127, "period 3, width 2, rate 16, lead 127");
  tick_segment(30'h3FFF_FFFF, 7, 15, 64, "period 2^30 - 1, width 7, rate 15, lead 64");
  tick_segment(300, 5, 16, 17, "period 300, width 5, rate 16, lead 17");
  watch_on = 1'b0;
  finish_test();
endtask

// Silent ports and the free-run word

// Counts of every port, read between two update ticks
task automatic read_port_counts(input int offset, output int counts[PORTS]);
  logic [31:0] data;
  for (int p = 0; p < NUM_PORTS; p++) begin
    reg_read(port_reg(p, offset), data);
    counts[p] = int'(data);
  end
endtask

// The free-run word is loaded through the loop clamp; the bus frequency word and the time
// outputs show the result
task automatic free_word_case(input logic [31:0] clamp, input longint offset,
                              input longint expected_offset, input string what);
  logic [41:0] word = 42'(FREQ_NOMINAL + offset);
  logic [41:0] expected = 42'(FREQ_NOMINAL + expected_offset);
  logic [31:0] low;
  logic [31:0] high;
  longint start_sec;
  longint start_time;
  longint advance;

  reg_write(REG_CLAMP, clamp);
  expect_reg(REG_CLAMP, clamp, '1, {what, ": CLAMP read back"});
  reg_write(REG_FREE_FREQ_LO, word[31:0]);
  reg_write(REG_FREE_FREQ_HI, 32'(word[41:32]));
  repeat (200) @(posedge clk);
  reg_read(REG_FREQ_LO, low);
  reg_read(REG_FREQ_HI, high);
  check({high[9:0], low} == expected && high[31:10] == '0, $sformatf(
        "%s: FREQ reads 0x%03x_%08x, expected 0x%011x", what, high, low, expected));

  // The word is in 2^-40 ns, so 2^16 cycles advance the time by word / 2^8 in 2^-16 ns,
  // give or take the fraction bits that the outputs drop
  @(negedge clk);
  start_sec  = longint'(time_sec);
  start_time = (longint'(time_ns) <<< 16) + longint'(time_frac);
  repeat (65_536) @(negedge clk);
  advance = (longint'(time_sec) - start_sec) * SECOND_TIME_UNITS +
      (longint'(time_ns) <<< 16) + longint'(time_frac) - start_time;
  check(advance >= longint'(expected) / 256 - 1 && advance <= longint'(expected) / 256 + 1,
        $sformatf(
        "%s: 65,536 cycles advanced the time by %0d, expected %0d",
        what,
        advance,
        longint'(expected) / 256
        ));
endtask

// Failures of silent ports over eight update intervals
task automatic silent_case(input int loss, input int hold_off, input int period, input string what);
  int earlier[PORTS];
  int later[PORTS];
  logic [31:0] data;
  reg_write(REG_SEL_CTRL, {8'd0, 4'd1, 4'd14, 8'(loss), 8'd8});
  reg_write(REG_SEL_TIMERS, {16'd64, 16'(hold_off)});
  wait_ticks(6);
  repeat (100) @(posedge clk);
  read_port_counts(REG_CNT_FAILURES, earlier);
  wait_ticks(8);
  repeat (100) @(posedge clk);
  read_port_counts(REG_CNT_FAILURES, later);
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(later[p] - earlier[p] == 8 / period, $sformatf(
          "%s: port %0d failed %0d times in 8 update intervals, expected %0d",
          what,
          p,
          later[p] - earlier[p],
          8 / period
          ));
  end
  // With no hold-off the port is back in QUALIFYING within its failure interval
  if (hold_off == 0) begin
    reg_read(port_reg(0, REG_PORT_STATUS), data);
    check(data[2:0] == 3'(PORT_QUALIFYING) && !data[5], $sformatf(
          "%s: PORT_STATUS reads 0x%08x after a failure", what, data));
  end
endtask

// CLAMP above 366,503,876, SEL_CTRL.LOSS 0, SEL_TIMERS.HOLD_OFF 0 and UPD_INT 0, with
// every port enabled and no master
task automatic test_value_silent();
  int stopped[PORTS];
  int held[PORTS];
  int restarted[PORTS];
  longint written;
  cycle_limit = 4_000_000;
  apply_reset(8);
  check_release();

  // Clamp of the free-run word
  free_word_case(32'h1FFF_FFFF, 500_000_000, CLAMP_LIMIT, "CLAMP 2^29 - 1, word +500,000,000");
  free_word_case(32'h1FFF_FFFF, -500_000_000, -CLAMP_LIMIT, "CLAMP 2^29 - 1, word -500,000,000");
  free_word_case(32'(CLAMP_LIMIT + 1), CLAMP_LIMIT + 1, CLAMP_LIMIT,
                 "CLAMP 366,503,877, word +366,503,877");
  free_word_case(32'h1FFF_FFFF, CLAMP_LIMIT, CLAMP_LIMIT, "CLAMP 2^29 - 1, word at the limit");
  free_word_case(32'h1FFF_FFFF, -(CLAMP_LIMIT - 1), -(CLAMP_LIMIT - 1),
                 "CLAMP 2^29 - 1, word inside the limit");
  free_word_case(32'd100_000_000, 500_000_000, 100_000_000, "CLAMP 100,000,000, word +500,000,000");
  free_word_case(32'h15D8_67C4, 0, 0, "reset clamp and word");

  // Loss and hold-off of silent ports
  for (int p = 0; p < NUM_PORTS; p++) begin
    reg_write(port_reg(p, REG_PORT_CTRL), {8'd8, 4'd8, 4'd0, 8'(TIME_CHANNEL), 7'd0, 1'b1});
  end
  silent_case(0, 0, 1, "LOSS 0, HOLD_OFF 0");
  silent_case(1, 0, 1, "LOSS 1, HOLD_OFF 0");
  silent_case(2, 0, 2, "LOSS 2, HOLD_OFF 0");
  silent_case(0, 1, 2, "LOSS 0, HOLD_OFF 1");
  silent_case(0, 3, 4, "LOSS 0, HOLD_OFF 3");

  // UPD_INT 0 stops the update tick, so a port that fails on every tick fails no more
  silent_case(0, 0, 1, "LOSS 0, HOLD_OFF 0 before UPD_INT 0");
  reg_write(REG_UPD_INT, 0);
  expect_reg(REG_UPD_INT, 0, '1, "UPD_INT 0 read back");
  repeat (100) @(posedge clk);
  read_port_counts(REG_CNT_FAILURES, stopped);
  repeat (60_000) @(posedge clk);
  read_port_counts(REG_CNT_FAILURES, held);
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(held[p] == stopped[p], $sformatf(
          "UPD_INT 0: port %0d failed %0d times in 60,000 cycles", p, held[p] - stopped[p]));
  end

  // The first tick comes in the cycle after the write that makes the interval nonzero,
  // and the next one an interval later
  reg_write(REG_UPD_FRAC, 32'h8C00);
  reg_write(REG_UPD_INT, 18_310);
  written = cycle;
  repeat (12) @(posedge clk);
  read_port_counts(REG_CNT_FAILURES, restarted);
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(restarted[p] == held[p] + 1, $sformatf(
          "UPD_INT back to 18,310: port %0d failed %0d times just after the write",
          p,
          restarted[p] - held[p]
          ));
  end
  while (cycle < written + 17_900) @(posedge clk);
  expect_reg(port_reg(0, REG_CNT_FAILURES), held[0] + 1, '1,
             "UPD_INT back to 18,310: before the second tick");
  while (cycle < written + 18_700) @(posedge clk);
  expect_reg(port_reg(0, REG_CNT_FAILURES), held[0] + 2, '1,
             "UPD_INT back to 18,310: after the second tick");
  finish_test();
endtask

// Update interval range

// Cycles between the next count + 1 update ticks, or 0 for a gap over limit cycles
task automatic upd_tick_gaps(input int count, input longint limit, output longint gaps[$]);
  longint last = -1;
  longint start = cycle;
  gaps.delete();
  while (gaps.size() < count) begin
    @(posedge clk);
    if (dut.ticks.upd_tick) begin
      if (last >= 0) gaps.push_back(cycle - last);
      last = cycle;
      start = cycle;
    end else if (cycle - start > limit) begin
      gaps.push_back(0);
      start = cycle;
    end
  end
endtask

task automatic expect_upd_gaps(input longint interval, input string why);
  longint gaps[$];
  upd_tick_gaps(3, interval + 100, gaps);
  foreach (gaps[i]) begin
    check(gaps[i] == interval, $sformatf(
          "upd_range: %s: update ticks %0d cycles apart, expected %0d", why, gaps[i], interval));
  end
endtask

// A refused UPD_INT write: SLVERR, and UPD_INT, the committed UPD_FRAC and the tick stay
task automatic upd_refused(input logic [31:0] data, input logic [3:0] strobes,
                           input logic [31:0] in_force, input string why);
  reg_write(REG_UPD_FRAC, 32'h0000_4000);
  expect_write(REG_UPD_INT, data, RESP_SLVERR, {"upd_range: ", why}, strobes);
  expect_read(REG_UPD_INT, in_force, RESP_OKAY, {"upd_range: ", why});
  expect_read(REG_UPD_FRAC, 0, RESP_OKAY, {"upd_range: UPD_FRAC not committed by ", why});
endtask

task automatic upd_taken(input logic [31:0] data, input logic [3:0] strobes,
                         input logic [31:0] in_force, input string why);
  reg_write(REG_UPD_FRAC, 0);
  expect_write(REG_UPD_INT, data, RESP_OKAY, {"upd_range: ", why}, strobes);
  expect_read(REG_UPD_INT, in_force, RESP_OKAY, {"upd_range: ", why});
endtask

// UPD_INT outside 0 and 9,155 to 600,000,000 cycles, written as whole words, through byte
// strobes and with bits 31:30 set: SLVERR, nothing changes, and the update tick keeps the
// interval in force
task automatic test_upd_range();
  localparam int REFUSED_COUNT = 9;
  localparam logic [31:0] REFUSED[REFUSED_COUNT] = '{
      32'd1,
      32'd2,
      32'd1_023,
      32'd1_024,
      32'd9_154,
      32'd600_000_001,
      32'h3FFF_FFFF,
      32'hFFFF_FFFF,
      32'h4000_0001
  };
  cycle_limit = 2_000_000;
  apply_reset(8);
  check_release();
  expect_reg(REG_UPD_INT, 18_310, '1, "upd_range: after reset");

  // The lowest interval in force, with no fraction
  upd_taken(32'd9_155, 4'hF, 32'd9_155, "9,155");
  expect_read(REG_UPD_FRAC, 0, RESP_OKAY, "upd_range: UPD_FRAC committed by 9,155");
  // The tick generator reads the interval at each pulse, so the first gap may be the old one
  wait_ticks(2);
  expect_upd_gaps(9_155, "UPD_INT 9,155");

  // Whole words out of range, and bits 31:30 ignored before the range is taken
  foreach (REFUSED[i]) begin
    upd_refused(REFUSED[i], 4'hF, 32'd9_155, $sformatf("0x%08x", REFUSED[i]));
  end
  expect_upd_gaps(9_155, "after the refused writes");

  // Byte strobes merge with the value in force (9,155 = 0x23C3) before the range is taken
  upd_refused(32'h0000_0000, 4'b0010, 32'd9_155, "byte 1 of 0 (195)");
  upd_refused(32'h0000_0000, 4'b0001, 32'd9_155, "byte 0 of 0 (8,960)");
  upd_taken(32'h0000_00FF, 4'b0001, 32'h0000_23FF, "byte 0 of 0xFF (9,215)");
  upd_taken(32'h00FF_0000, 4'b0100, 32'h00FF_23FF, "byte 2 of 0xFF (16,720,895)");
  upd_refused(32'h3F00_0000, 4'b1000, 32'h00FF_23FF, "byte 3 of 0x3F (1,073,685,503)");
  upd_refused(32'h2300_0000, 4'b1000, 32'h00FF_23FF, "byte 3 of 0x23 (603,923,455)");
  upd_taken(32'h2000_0000, 4'b1000, 32'h20FF_23FF, "byte 3 of 0x20 (553,591,807)");
  upd_taken(32'hC000_0000 | 32'd18_310, 4'hF, 32'd18_310, "18,310 with bits 31:30 set");
  expect_write(REG_UPD_INT, 32'd1, RESP_OKAY, "upd_range: no strobe", 4'b0000);
  expect_read(REG_UPD_INT, 32'd18_310, RESP_OKAY, "upd_range: no strobe");

  // The upper end, then 0, which stops the tick, and a refused write while it is stopped
  upd_taken(32'd600_000_000, 4'hF, 32'd600_000_000, "600,000,000");
  upd_taken(32'd0, 4'hF, 32'd0, "0");
  upd_refused(32'd5, 4'hF, 32'd0, "5 while the tick is stopped");
  begin
    longint gaps[$];
    upd_tick_gaps(1, 20_000, gaps);
    check(gaps[0] == 0, "upd_range: update tick while UPD_INT is 0");
  end
  upd_taken(32'd9_156, 4'hF, 32'd9_156, "9,156 after 0");
  expect_upd_gaps(9_156, "UPD_INT 9,156");
  finish_test();
endtask

// Floods

// Reads that start this many cycles after an update tick fall where no port of the flood
// takes a token (the first D messages of an interval come within about 6,000 cycles) or
// has a rate drop (none before its fifth message, about 2,900 cycles in)
localparam int AFTER_TOKENS = 9_000;
localparam int BEFORE_DROPS = 100;

// PORT_CTRL.BUCKET_DEPTH outside 4 to 8 and PORT_CTRL.BABBLE_CLEAR 0, on eight ports that
// carry the same flood of 25 time messages per update interval
task automatic test_value_flood();
  localparam int DEPTHS[8] = '{0, 2, 3, 4, 8, 9, 15, 6};
  localparam int CLEARS[8] = '{0, 1, 2, 8, 0, 1, 3, 0};
  localparam int INTERVALS = 16;
  localparam int WATCHED = 14;
  int accepted_before[PORTS];
  int accepted_after[PORTS];
  int rate_before[PORTS];
  int rate_now[PORTS];
  int last_drop[PORTS];
  int cleared_at[PORTS];
  logic [31:0] data;
  cycle_limit = 3_000_000;
  if (NUM_PORTS != 8) give_up($sformatf("value_flood built with %0d ports", NUM_PORTS));
  apply_reset(8);
  check_release();

  for (int p = 0; p < NUM_PORTS; p++) begin
    reg_write(port_reg(p, REG_PORT_CTRL), {
              8'(CLEARS[p]), 4'(DEPTHS[p]), 4'd0, 8'(TIME_CHANNEL), 7'd0, 1'b1});
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    start_master(p, START_SEC, START_NS, 40.0, 0.0, p + 1);
    links[p].other_per_update  = 0.0;
    links[p].babble_per_update = 24;
  end
  wait_ticks(4);

  // Tokens: every interval takes exactly the bucket depth in force
  repeat (AFTER_TOKENS) @(posedge clk);
  read_port_counts(REG_CNT_ACCEPTED, accepted_before);
  wait_ticks(INTERVALS);
  repeat (AFTER_TOKENS) @(posedge clk);
  read_port_counts(REG_CNT_ACCEPTED, accepted_after);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int expected = INTERVALS * bucket_in_force(DEPTHS[p]);
    $display("port %0d, BUCKET_DEPTH %0d: %0d accepted in %0d intervals", p, DEPTHS[p],
             accepted_after[p] - accepted_before[p], INTERVALS);
    check(accepted_after[p] - accepted_before[p] == expected, $sformatf(
          "BUCKET_DEPTH %0d: port %0d accepted %0d messages in %0d intervals, expected %0d",
          DEPTHS[p],
          p,
          accepted_after[p] - accepted_before[p],
          INTERVALS,
          expected
          ));
    reg_read(port_reg(p, REG_PORT_STATUS), data);
    check(data[4], $sformatf("port %0d not babbling during the flood", p));
  end

  // Babbling: the flood stops, and each port clears on the N-th tick after its last drop
  foreach (links[p]) if (links[p] != null) links[p].babble_per_update = 0;
  read_port_counts(REG_CNT_RATE, rate_before);
  for (int p = 0; p < NUM_PORTS; p++) begin
    last_drop[p]  = -1;
    cleared_at[p] = -1;
  end
  for (int interval = 0; interval < WATCHED; interval++) begin
    wait_ticks(1);
    repeat (BEFORE_DROPS) @(posedge clk);
    read_port_counts(REG_CNT_RATE, rate_now);
    for (int p = 0; p < NUM_PORTS; p++) begin
      reg_read(port_reg(p, REG_PORT_STATUS), data);
      if (rate_now[p] != rate_before[p]) last_drop[p] = interval;
      rate_before[p] = rate_now[p];
      if (!data[4] && cleared_at[p] < 0) cleared_at[p] = interval;
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    // A drop seen at watch tick i came before tick i, the first tick to follow it
    int expected = last_drop[p] + at_least_one(CLEARS[p]) - 1;
    $display("port %0d, BABBLE_CLEAR %0d: last drop before watch tick %0d, clear at tick %0d", p,
             CLEARS[p], last_drop[p], cleared_at[p]);
    check(last_drop[p] >= 0 && last_drop[p] < 3, $sformatf(
          "port %0d: last rate drop before tick %0d of the watch", p, last_drop[p]));
    check(cleared_at[p] == expected, $sformatf(
          "BABBLE_CLEAR %0d: port %0d cleared at tick %0d of the watch, expected %0d",
          CLEARS[p],
          p,
          cleared_at[p],
          expected
          ));
  end
  finish_test();
endtask

// Loop values with a master

// Returns 1,000 cycles after the next time message reaches the port
task automatic after_message(input int port);
  do @(posedge clk); while (!(rx_valid[port] && rx_channel[port] == 8'(TIME_CHANNEL)));
  repeat (1_000) @(posedge clk);
endtask

typedef struct {
  int gained;
  int lost;
  int accepted;
  int outliers;
  int real_steps;
} loop_counts_t;

task automatic read_loop_counts(output loop_counts_t counts);
  logic [31:0] data;
  reg_read(REG_CNT_LOCK_GAINED, data);
  counts.gained = int'(data);
  reg_read(REG_CNT_LOCK_LOST, data);
  counts.lost = int'(data);
  reg_read(port_reg(0, REG_CNT_ACCEPTED), data);
  counts.accepted = int'(data);
  reg_read(REG_CNT_OUTLIER, data);
  counts.outliers = int'(data);
  reg_read(REG_CNT_REAL_STEP, data);
  counts.real_steps = int'(data);
endtask

// With every sample under the lock threshold, within its sixteenth and over the unlock
// threshold, a lock comes on the second block of n = max(count, 1) samples in ACQUIRE and
// a loss after n samples in TRACK, so 2 mode changes come in every 3n samples that reach
// the loop
task automatic toggle_case(input int count, input string what);
  loop_counts_t earlier;
  loop_counts_t later;
  int samples;
  int changes;
  int period = 3 * at_least_one(count);
  int low;
  int high;
  reg_write(REG_LOCK_COUNT, count);
  reg_write(REG_UNLOCK_COUNT, count);
  repeat (4) after_message(0);
  read_loop_counts(earlier);
  repeat (24) after_message(0);
  read_loop_counts(later);
  samples = (later.accepted - earlier.accepted) - (later.outliers - earlier.outliers) -
      (later.real_steps - earlier.real_steps);
  changes = (later.gained - earlier.gained) + (later.lost - earlier.lost);
  low = 2 * (samples / period);
  high = 2 * ((samples + period - 1) / period);
  $display("%s: %0d samples, %0d locks gained, %0d lost", what, samples,
           later.gained - earlier.gained, later.lost - earlier.lost);
  check(samples >= 20, $sformatf("%s: only %0d samples reached the loop", what, samples));
  check(changes >= low && changes <= high, $sformatf(
        "%s: %0d mode changes in %0d samples, %0d to %0d expected", what, changes, samples, low,
        high));
  check((later.gained - earlier.gained) - (later.lost - earlier.lost) inside {-1, 0, 1}, $sformatf(
        "%s: %0d gained against %0d lost",
        what,
        later.gained - earlier.gained,
        later.lost - earlier.lost
        ));
endtask

// A master step of 5 us, and the outliers counted until the gate finds the real step
task automatic run_case(input int run_len, input real step_ns, output int outliers);
  loop_counts_t earlier;
  loop_counts_t current;
  bit reached;
  string what = $sformatf("RUN_LEN %0d", run_len);
  reg_write(REG_GATE_CTRL, {12'd0, 4'(run_len), 8'd16, 8'd16});
  wait_mode(MODE_TRACK, 2000, reached);
  wait_ticks(32);
  after_message(0);
  read_loop_counts(earlier);
  links[0].master.step(real'(cycle), step_ns);
  for (int message = 0; message < 12; message++) begin
    after_message(0);
    read_loop_counts(current);
    if (current.real_steps != earlier.real_steps) break;
  end
  outliers = current.outliers - earlier.outliers;
  $display("%s: real step after %0d outliers", what, outliers);
  check(current.real_steps == earlier.real_steps + 1, $sformatf(
        "%s: %0d real steps after the master step", what, current.real_steps - earlier.real_steps));
endtask

// SEL_CTRL.QUALIFY 0, LOCK_COUNT and UNLOCK_COUNT 0 and GATE_CTRL.RUN_LEN 0 and 1
task automatic test_value_loop();
  bit locked;
  int outliers[4];
  cycle_limit = 16_000_000;
  apply_reset(8);
  check_release();
  program_common();

  // A qualify count of 0 acts as 1, so the first live update qualifies the port
  reg_write(REG_SEL_CTRL, 32'h001E_0400);
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  links[0].other_per_update = 0.0;
  program_port(0, 0);
  u_trace.reference = 0;
  after_message(0);
  expect_reg(port_reg(0, REG_CNT_ACCEPTED), 1, '1, "QUALIFY 0: first message");
  expect_reg(port_reg(0, REG_PORT_STATUS), PORT_STANDBY, 32'h7, "QUALIFY 0: first message");

  // and a count of 2 on the second
  reg_write(REG_SEL_CTRL, 32'h001E_0402);
  start_master(1, START_SEC, START_NS + 300.0, 40.0, 0.0, 3);
  links[1].other_per_update = 0.0;
  program_port(1, 1);
  after_message(1);
  expect_reg(port_reg(1, REG_CNT_ACCEPTED), 1, '1, "QUALIFY 2: first message");
  expect_reg(port_reg(1, REG_PORT_STATUS), PORT_QUALIFYING, 32'h7, "QUALIFY 2: first message");
  after_message(1);
  expect_reg(port_reg(1, REG_CNT_ACCEPTED), 2, '1, "QUALIFY 2: second message");
  expect_reg(port_reg(1, REG_PORT_STATUS), PORT_STANDBY, 32'h7, "QUALIFY 2: second message");
  reg_write(port_reg(1, REG_PORT_CTRL), 0);
  links[1].send = 1'b0;
  reg_write(REG_SEL_CTRL, 32'h001E_0408);

  // A lock count of 0 acts as 1, blocks of one sample
  reg_write(REG_LOCK_COUNT, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("value_loop: no lock on port 0");
  expect_reg(REG_CNT_LOCK_GAINED, 1, '1, "LOCK_COUNT 0: locks gained");

  // Every sample under a lock threshold of 32,767 ns, within its sixteenth, and over an
  // unlock threshold of 0
  reg_write(REG_LOCK_THR, 32'h7FFF_FFFF);
  reg_write(REG_UNLOCK_THR, 0);
  toggle_case(0, "LOCK_COUNT and UNLOCK_COUNT 0");
  toggle_case(1, "LOCK_COUNT and UNLOCK_COUNT 1");
  toggle_case(2, "LOCK_COUNT and UNLOCK_COUNT 2");
  reg_write(REG_LOCK_THR, 32'h0014_0000);
  reg_write(REG_UNLOCK_THR, 32'h0064_0000);
  reg_write(REG_LOCK_COUNT, 16);
  reg_write(REG_UNLOCK_COUNT, 4);

  // Run lengths 0 and 1 find the real step on the same sample as 2, and 3 one sample later
  for (int run_len = 0; run_len < 4; run_len++) begin
    run_case(run_len, (run_len % 2 == 0) ? 5_000.0 : -5_000.0, outliers[run_len]);
  end
  check(outliers[0] == outliers[2] && outliers[1] == outliers[2], $sformatf(
        "RUN_LEN 0, 1 and 2 gave %0d, %0d and %0d outliers", outliers[0], outliers[1], outliers[2]
        ));
  check(outliers[3] == outliers[2] + 1, $sformatf(
        "RUN_LEN 3 gave %0d outliers, RUN_LEN 2 %0d", outliers[3], outliers[2]));
  reg_write(REG_GATE_CTRL, 32'h0004_1010);
  wait_mode(MODE_TRACK, 2000, locked);
  check_te_span(32, TRACK_LIMIT_PS, "value_loop tracking");
  finish_test();
endtask

// The holdover window outside 5 to 20: blocks of 2^(window - 5) ticks fill the ring
task automatic hold_case(input int window, input int ticks);
  logic [31:0] first;
  logic [31:0] last;
  bit reached;
  int block = 1 << (hold_window_in_force(window) - 5);
  int expected = ticks / block;
  string what = $sformatf("HOLD_CTRL %0d", window);
  reg_write(REG_CTRL, 0);
  wait_mode(MODE_FREE_RUN, 4, reached);
  reg_write(REG_HOLD_CTRL, window);
  expect_reg(REG_HOLD_CTRL, window, '1, {what, ": read back"});
  reg_write(REG_CTRL, 1);
  wait_mode(MODE_TRACK, 2000, reached);
  if (!reached) give_up({what, ": no lock"});
  // A closed block reaches the ring up to 140 cycles after its tick
  wait_ticks(1);
  repeat (400) @(posedge clk);
  reg_read(REG_STATUS, first);
  wait_ticks(ticks);
  repeat (400) @(posedge clk);
  reg_read(REG_STATUS, last);
  $display("%s: HOLD_FILL %0d, then %0d after %0d ticks", what, first[21:16], last[21:16], ticks);
  check(last[1:0] == MODE_TRACK, {what, ": left TRACK"});
  check(int'(last[21:16]) - int'(first[21:16]) == expected, $sformatf(
        "%s: HOLD_FILL went from %0d to %0d in %0d ticks, expected %0d more",
        what,
        first[21:16],
        last[21:16],
        ticks,
        expected
        ));
endtask

// HOLD_CTRL below 5 and above 20
task automatic test_value_hold();
  bit locked;
  cycle_limit = 30_000_000;
  apply_reset(8);
  check_release();
  start_master(0, START_SEC, START_NS, 40.0, 0.0, 1);
  u_trace.reference = 0;
  program_common();
  program_port(0, 0);
  reg_write(REG_CTRL, 1);
  lock_on(0, locked);
  if (!locked) give_up("value_hold: no lock on port 0");
  hold_case(0, 8);
  hold_case(4, 8);
  hold_case(6, 8);
  hold_case(21, 64);
  hold_case(31, 64);
  finish_test();
endtask
