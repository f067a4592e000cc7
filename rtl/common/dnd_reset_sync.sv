// Reset synchronizer wrapper, asserts at once and releases on the clock
module dnd_reset_sync #(
    parameter int STAGES = 3
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst
);

  logic [STAGES-1:0] sync_q;

  // The only asynchronous flops in the block, so that reset reaches every
  // synchronous reset input even while the clock is not yet running.
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst = !sync_q[STAGES-1];

endmodule
