// Formal harness: no grant on a VC whose gate is closed, on the frame selector at two VCs
module egress_gate_harness
  import dnd_egress_pkg::*;
#(
    parameter int VCS = 2
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic [        VCS-1:0]                  head_valid,
    input logic [        VCS-1:0][FRAME_LEN_W-1:0] head_len,
    input logic [        VCS-1:0]                  next_valid,
    input logic [        VCS-1:0][FRAME_LEN_W-1:0] next_len,
    input logic                                    link_ready,
    input logic                                    link_done,
    input logic [     RATE_W-1:0]                  link_rate,
    input logic [        VCS-1:0]                  gate_open,
    input logic                                    grant_en,
    input logic                                    fit_en,
    input logic                                    drop_en,
    input logic [        VCS-1:0][   WINDOW_W-1:0] window,
    input logic [        VCS-1:0][      RUN_W-1:0] longest,
    input logic [RUN_SHIFT_W-1:0]                  run_shift,
    input logic [  NUM_RATES-1:0][BYTE_TIME_W-1:0] byte_time,
    input logic [ OVERHEAD_W-1:0]                  overhead,
    input logic [        VCS-1:0][ PRIORITY_W-1:0] vc_priority
);

  dnd_egress_gate_if #(.NUM_VCS(VCS)) gate ();
  dnd_egress_sel_cfg_if #(.NUM_VCS(VCS)) cfg ();

  // Port engine and registers, free in every cycle
  assign gate.gate = gate_open;
  assign gate.grant_en = grant_en;
  assign gate.fit_en = fit_en;
  assign gate.drop_en = drop_en;
  assign gate.run_shift = run_shift;
  assign cfg.overhead = overhead;

  for (genvar v = 0; v < VCS; v++) begin : g_vc
    assign gate.window[v] = window[v];
    assign gate.longest[v] = longest[v];
    assign cfg.vc_priority[v] = vc_priority[v];
  end

  for (genvar rate = 0; rate < NUM_RATES; rate++) begin : g_rate
    assign cfg.byte_time[rate] = byte_time[rate];
  end

  logic            grant_valid;
  logic [VC_W-1:0] grant_vc;
  logic            grant_drop;

  dnd_egress_selector #(
      .NUM_VCS(VCS)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .head_valid (head_valid),
      .head_len   (head_len),
      .next_valid (next_valid),
      .next_len   (next_len),
      .grant_valid(grant_valid),
      .grant_vc   (grant_vc),
      .grant_drop (grant_drop),
      .link_ready (link_ready),
      .link_done  (link_done),
      .link_rate  (link_rate),
      .gate       (gate.selector),
      .cfg        (cfg.selector)
  );

  // Reset in the first cycle, free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (rst);
  end

  // A grant names an existing VC whose gate is open in the grant cycle
  logic granting;

  assign granting = grant_valid && !grant_drop;

  always_comb begin
    if (started && granting) begin
      assert (int'(grant_vc) < VCS);
      assert (gate_open[grant_vc[$clog2(VCS)-1:0]]);
    end
  end

  // A grant under the fit check in the last cycle its gate is open
  logic            granted_q;
  logic [VC_W-1:0] granted_vc_q;
  logic            fit_en_q;

  always_ff @(posedge clk) begin
    granted_q    <= started && !rst && granting;
    granted_vc_q <= grant_vc;
    fit_en_q     <= fit_en;
  end

  always_comb begin
    if (started && !rst) begin
      cover (granted_q && fit_en_q && !gate_open[granted_vc_q[$clog2(VCS)-1:0]]);
    end
  end

endmodule
