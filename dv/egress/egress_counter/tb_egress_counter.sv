// Unit testbench of the saturating event counter of the egress registers
module tb_egress_counter #(
    parameter int COUNTER_W = 4,
    parameter int AMOUNT_W  = 3
);

  localparam longint FULL = (longint'(1) << COUNTER_W) - 1;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = !clk;

  logic                 count = 1'b0;
  logic [ AMOUNT_W-1:0] amount = '0;
  logic                 clear = 1'b0;
  logic [COUNTER_W-1:0] value;

  dnd_egress_regs_counter #(
      .COUNTER_W(COUNTER_W),
      .AMOUNT_W (AMOUNT_W)
  ) u_counter (
      .clk   (clk),
      .rst   (rst),
      .count (count),
      .amount(amount),
      .clear (clear),
      .value (value)
  );

  string  test;
  int     cycle = 0;
  int     cycle_limit = 20_000;
  int     checks = 0;
  int     failures = 0;
  int     saturated = 0;
  longint expected = 0;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= cycle_limit) begin
      $display("TEST FAILED: %s, watchdog at %0d cycles", test, cycle);
      $fatal(1, "watchdog");
    end
  end

  // Reference: reset and clear give 0, clear wins over an event, a count adds and holds
  // at all ones
  function automatic longint next_value(longint now, bit in_reset, bit do_clear, bit do_count,
                                        longint add);
    if (in_reset || do_clear) return 0;
    if (do_count) return (now + add > FULL) ? FULL : now + add;
    return now;
  endfunction

  // Drives one cycle, then checks the value after the edge
  task automatic step(input bit do_rst, input bit do_clear, input bit do_count, input longint add);
    rst    <= do_rst;
    clear  <= do_clear;
    count  <= do_count;
    amount <= AMOUNT_W'(add);
    @(posedge clk);
    expected = next_value(expected, do_rst, do_clear, do_count, add);
    #1;
    checks++;
    if (longint'(value) != expected) begin
      failures++;
      if (failures <= 10) $error("cycle %0d: value %0d, expected %0d", cycle, value, expected);
    end
    if (expected == FULL && do_count && !do_clear && !do_rst) saturated++;
  endtask

  function automatic longint random_amount();
    return longint'($urandom_range(0, (1 << AMOUNT_W) - 1));
  endfunction

  // Counts to the top and on, then clears, with a reset in the middle
  task automatic run_saturate();
    for (int round = 0; round < 4; round++) begin
      while (expected < FULL) step(1'b0, 1'b0, 1'b1, random_amount());
      repeat (8) step(1'b0, 1'b0, 1'b1, random_amount());
      step(1'b0, 1'b1, 1'b1, random_amount());
      repeat (3) step(1'b0, 1'b0, 1'b1, 1);
      if (round == 2) step(1'b1, 1'b0, 1'b1, random_amount());
    end
  endtask

  // Random events, amounts, clears and resets
  task automatic run_random();
    repeat (5000) begin
      step($urandom_range(0, 199) == 0, $urandom_range(0, 49) == 0, $urandom_range(0, 3) != 0,
           random_amount());
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "saturate";
    repeat (3) @(posedge clk);
    step(1'b1, 1'b0, 1'b0, 0);
    case (test)
      "saturate": run_saturate();
      "random":   run_random();
      default: begin
        failures++;
        $error("unknown test %s", test);
      end
    endcase
    if (FULL <= 255 && saturated == 0) begin
      failures++;
      $error("the counter never reached all ones");
    end
    $display("%s: %0d cycles, %0d checks, %0d counts at all ones", test, cycle, checks, saturated);
    if (failures == 0) $display("TEST PASSED: %s, %0d checks", test, checks);
    else $display("TEST FAILED: %s, %0d errors", test, failures);
    $finish;
  end

endmodule
