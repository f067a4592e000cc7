// Fails the run when a control output is unknown at any falling clock edge after the
// first reset pulse has ended.
module dnd_gate_known_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] controls
);

  bit  reset_seen = 1'b0;
  int  checks = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen = 1'b1;
    end else if (reset_seen) begin
      checks++;
      if ($isunknown(controls)) begin
        $error("control outputs unknown after reset: %b", controls);
      end
    end
  end

  final begin
    if (checks == 0) begin
      $error("no control output was checked after reset");
    end else begin
      $display("control outputs known in %0d cycles after reset", checks);
    end
  end

endmodule
