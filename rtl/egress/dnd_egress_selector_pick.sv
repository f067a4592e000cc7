// Priority pick with round robin among equal priorities. The VC just after last goes first,
// so we give every VC a turn number that is highest there and reduce the keys in a tree.
module dnd_egress_selector_pick
  import dnd_egress_pkg::*;
#(
    parameter  int NUM_VCS = MAX_VCS,
    localparam int INDEX_W = $clog2(NUM_VCS)
) (
    input  logic [   NUM_VCS-1:0] eligible,
    input  logic [   NUM_VCS-1:0] drop,
    input  logic [PRIORITY_W-1:0] vc_priority[NUM_VCS],
    input  logic [   INDEX_W-1:0] last,
    output logic                  valid,
    output logic [   INDEX_W-1:0] vc,
    output logic                  winner_drop
);

  typedef struct packed {
    logic                  eligible;
    logic [PRIORITY_W-1:0] level;
    logic [INDEX_W-1:0]    turn;
    logic                  drop;
    logic [INDEX_W-1:0]    vc;
  } contender_t;

  localparam int KEY_W = 1 + PRIORITY_W + INDEX_W;

  contender_t node[NUM_VCS];

  // Reduction tree, node 0 ends up with the winner. Keys never tie, because turns differ.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      node[v].eligible = eligible[v];
      node[v].level = vc_priority[v];
      node[v].turn = last - INDEX_W'(v);
      node[v].drop = drop[v];
      node[v].vc = INDEX_W'(v);
    end
    for (int step = 1; step < NUM_VCS; step = step * 2) begin
      for (int left = 0; left + step < NUM_VCS; left = left + 2 * step) begin
        if (node[left+step][$bits(
                contender_t
            )-1-:KEY_W] > node[left][$bits(
                contender_t
            )-1-:KEY_W]) begin
          node[left] = node[left+step];
        end
      end
    end
  end

  assign valid       = node[0].eligible;
  assign vc          = node[0].vc;
  assign winner_drop = node[0].drop;

endmodule
