// Holdover block accumulator. We sum the recorded integrator samples in three 32-bit
// limbs, each one cycle behind the one below with a registered carry, and close the
// block on its last update tick. Each limb snapshots and restarts on its own skewed
// cycle, so a sample on the closing cycle still lands in the closing block.
module dnd_holdover_block #(
    parameter  int LIMB_W       = 32,
    parameter  int COUNT_W      = 16,
    parameter  int BLOCK_TICK_W = 15,
    parameter  int BLOCK_LOG2_W = 4,
    localparam int SUM_W        = 3 * LIMB_W
) (
    input  logic                               clk,
    input  logic                               rst,
    input  logic                               clear,
    input  logic                               sample_valid,
    input  logic signed [dnd_pkg::INTEG_W-1:0] sample,
    input  logic                               tick,
    input  logic        [    BLOCK_LOG2_W-1:0] block_log2,
    output logic        [    BLOCK_TICK_W-1:0] tick_count,
    output logic                               closing,
    output logic                               block_valid,
    output logic        [           SUM_W-1:0] block_sum,
    output logic        [         COUNT_W-1:0] block_count,
    output logic signed [dnd_pkg::INTEG_W-1:0] block_sample
);

  logic [BLOCK_TICK_W-1:0] last_tick;
  logic                    close;
  logic                    take;
  logic [     COUNT_W-1:0] count_q;

  logic [      LIMB_W-1:0] limb0_q;
  logic [      LIMB_W-1:0] limb1_q;
  logic [      LIMB_W-1:0] limb2_q;
  logic                    carry0_q;
  logic                    carry1_q;
  logic [      LIMB_W-1:0] high_q;
  logic [      LIMB_W-1:0] extend_q;
  logic [      LIMB_W-1:0] extend2_q;
  logic                    close1_q;
  logic                    close2_q;
  logic [        LIMB_W:0] sum0;
  logic [        LIMB_W:0] sum1;
  logic [      LIMB_W-1:0] sum2;

  // Block boundary
  assign last_tick = BLOCK_TICK_W'((1 << block_log2) - 1);
  assign close = tick && (tick_count == last_tick);
  assign take = sample_valid && (count_q != '1);
  assign closing = close || close1_q || close2_q || block_valid;

  // Skewed limb sums
  assign sum0 = {1'b0, limb0_q} + {1'b0, take ? sample[LIMB_W-1:0] : LIMB_W'(0)};
  assign sum1 = {1'b0, limb1_q} + {1'b0, high_q} + (LIMB_W + 1)'(carry0_q);
  assign sum2 = limb2_q + extend2_q + LIMB_W'(carry1_q);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      tick_count  <= '0;
      count_q     <= '0;
      limb0_q     <= '0;
      limb1_q     <= '0;
      limb2_q     <= '0;
      carry0_q    <= 1'b0;
      carry1_q    <= 1'b0;
      high_q      <= '0;
      extend_q    <= '0;
      extend2_q   <= '0;
      close1_q    <= 1'b0;
      close2_q    <= 1'b0;
      block_valid <= 1'b0;
    end else begin
      // Tick and sample counts
      if (close) begin
        tick_count <= '0;
        count_q    <= '0;
      end else begin
        tick_count <= tick_count + BLOCK_TICK_W'(tick);
        count_q    <= count_q + COUNT_W'(take);
      end

      // Limb 0
      limb0_q     <= close ? '0 : sum0[LIMB_W-1:0];
      carry0_q    <= sum0[LIMB_W];
      high_q      <= take ? sample[2*LIMB_W-1:LIMB_W] : '0;
      extend_q    <= take ? {LIMB_W{sample[dnd_pkg::INTEG_W-1]}} : '0;
      close1_q    <= close;

      // Limb 1
      limb1_q     <= close1_q ? '0 : sum1[LIMB_W-1:0];
      carry1_q    <= sum1[LIMB_W];
      extend2_q   <= extend_q;
      close2_q    <= close1_q;

      // Limb 2
      limb2_q     <= close2_q ? '0 : sum2;
      block_valid <= close2_q;
    end
  end

  // Snapshot
  always_ff @(posedge clk) begin
    if (close) begin
      block_sum[LIMB_W-1:0] <= sum0[LIMB_W-1:0];
      block_count           <= count_q + COUNT_W'(take);
      block_sample          <= sample;
    end
    if (close1_q) begin
      block_sum[2*LIMB_W-1:LIMB_W] <= sum1[LIMB_W-1:0];
    end
    if (close2_q) begin
      block_sum[3*LIMB_W-1:2*LIMB_W] <= sum2;
    end
  end

endmodule
