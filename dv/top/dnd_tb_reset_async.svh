// Reset asserted between rising edges, included by tb_top after dnd_tb_tests.svh

localparam logic [31:0] IRQ_TX_REFUSED = 32'h0000_0100;
localparam int FAST_REGEN_RATE_LOG2 = 16;

// Port 0 offers while irq is high. Silent links leave every offer open to its last cycle,
// where the regenerator withdraws it and raises TX_REFUSED. A new grid rate takes effect
// at the next step or second, so a software step of 1 s starts the grid at once.
task automatic open_offer_with_irq(input string what);
  foreach (txs[p]) begin
    txs[p].commit_pct = 0.0;
    txs[p].refuse_pct = 0.0;
  end
  reg_write(REG_IRQ_ENABLE, IRQ_TX_REFUSED);
  program_regen(FAST_REGEN_RATE_LOG2, 8'((1 << NUM_PORTS) - 1));
  software_step_words(1, 0, 0, what);
endtask

// Drops rst_n at a falling edge of clk where irq, tx_valid[0] and the AXI response
// (bvalid for a write, rvalid for a read) are all high, and holds it for length cycles.
// A stream of register accesses keeps a response coming every few cycles.
task automatic reset_between_edges(input bit on_write, input int length);
  localparam int WAIT_LIMIT = 100_000;
  logic  [31:0] data;
  logic  [ 1:0] resp;
  bit           found = 1'b0;
  string        kind = on_write ? "write" : "read";

  fork
    forever begin
      if (on_write) u_axi.write(REG_IRQ_ENABLE, IRQ_TX_REFUSED, resp);
      else u_axi.read(REG_IRQ_STATUS, data, resp);
    end
  join_none

  for (int waited = 0; waited < WAIT_LIMIT && !found; waited++) begin
    @(negedge clk);
    found = irq && tx_valid[0] && (on_write ? s_axi_bvalid : s_axi_rvalid);
  end
  if (!found) begin
    give_up({"reset_async: no cycle with irq, an offer and a ", kind, " response"});
  end
  rst_n <= 1'b0;

  // The access in flight waits for a response that the reset discards
  disable fork;

  // No register has changed since rst_n fell, so this shows the outputs at that moment
  @(posedge clk);
  check(!irq && tx_valid == '0 && !s_axi_bvalid && !s_axi_rvalid, $sformatf(
        "reset_async: irq %0d, tx_valid %b, bvalid %0d, rvalid %0d after rst_n fell",
        irq,
        tx_valid,
        s_axi_bvalid,
        s_axi_rvalid
        ));

  repeat (length) begin
    @(negedge clk);
    check(!irq && tx_valid == '0 && !s_axi_bvalid && !s_axi_rvalid, $sformatf(
          "reset_async: irq %0d, tx_valid %b, bvalid %0d, rvalid %0d in reset",
          irq,
          tx_valid,
          s_axi_bvalid,
          s_axi_rvalid
          ));
  end

  @(posedge clk);
  clear_tx_counts();
  rst_n <= 1'b1;
  repeat (3) @(posedge clk);
  check_release();
  check_reset_registers();
  expect_reg(REG_IRQ_STATUS, 0, '1, "after a reset between edges");
  expect_reg(REG_IRQ_ENABLE, 0, '1, "after a reset between edges");
endtask

// Two resets between edges, one during a write response and one during a read response
task automatic test_reset_async();
  cycle_limit = 2_000_000;
  if (!REGEN_EN) give_up("reset_async needs the regenerator");
  apply_reset(8);
  check_release();
  open_offer_with_irq("reset_async, first step");
  reset_between_edges(1'b1, $urandom_range(1, 12));
  open_offer_with_irq("reset_async, second step");
  reset_between_edges(1'b0, $urandom_range(1, 12));
  finish_test();
endtask
