// Formal harness of the source selector at two ports
module select_harness
  import dnd_pkg::*;
#(
    parameter int PORTS = 2
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   upd_valid,
    input logic      [PORT_W-1:0] upd_port,
    input logic                   upd_live,
    input logic      [QUAL_W-1:0] upd_quality,
    input logic      [  ID_W-1:0] upd_identity,
    input logic                   commit,
    input logic                   deselect,
    input logic      [ PORTS-1:0] babbling,
    input logic                   upd_tick,
    input port_cfg_t [ PORTS-1:0] port_cfg,
    input sel_cfg_t               sel_cfg
);

  dnd_tick_if ticks ();
  dnd_sel_if #(.NUM_PORTS(PORTS)) sel ();
  dnd_csr_if #(.NUM_PORTS(PORTS)) csr ();

  // Stimulus
  assign ticks.pps = 1'b0;
  assign ticks.tick = 1'b0;
  assign ticks.grid = 1'b0;
  assign ticks.upd_tick = upd_tick;

  assign sel.upd_valid = upd_valid;
  assign sel.upd_port = upd_port;
  assign sel.upd_live = upd_live;
  assign sel.upd_quality = upd_quality;
  assign sel.upd_identity = upd_identity;
  assign sel.commit = commit;
  assign sel.deselect = deselect;
  assign sel.babbling = babbling;

  for (genvar port = 0; port < PORTS; port++) begin : g_cfg
    assign csr.port_cfg[port] = port_cfg[port];
  end
  assign csr.sel_cfg = sel_cfg;

  dnd_source_select #(
      .NUM_PORTS(PORTS)
  ) dut (
      .clk  (clk),
      .rst  (rst),
      .ticks(ticks),
      .sel  (sel),
      .csr  (csr)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst == !started);
  end

  // Updates name an existing port that is not DISABLED
  always_comb begin
    if (upd_valid) begin
      assume (upd_port < PORT_W'(PORTS));
      assume (sel.state[upd_port[$clog2(PORTS)-1:0]] != PORT_DISABLED);
    end
  end

  // At most one port SELECTED
  logic [PORTS-1:0] selected;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      selected[port] = sel.state[port] == PORT_SELECTED;
    end
  end

  always_comb begin
    if (started) begin
      assert ((selected & (selected - PORTS'(1))) == '0);
    end
  end

  // Switchover, a taken commit that moves the selection to the other port
  logic              commit_q;
  logic              was_valid;
  logic [PORT_W-1:0] was_port;

  always_ff @(posedge clk) begin
    commit_q  <= commit && !rst;
    was_valid <= sel.sel_valid && !rst;
    was_port  <= sel.sel_port;
  end

  always_comb begin
    if (started && !rst) begin
      cover (commit_q && was_valid && sel.sel_valid && (sel.sel_port != was_port));
    end
  end

endmodule
