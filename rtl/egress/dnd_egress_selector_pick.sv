// Priority pick with round robin among equal priorities. The VC just after last goes first,
// so we give every VC a turn number that is highest there. Priorities and turns come from
// registers early in the cycle, while the eligible bits come late from the queues and the
// link, so we rank every pair of VCs ahead and let the eligible VC win that no other
// eligible VC outranks.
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

  localparam int RANK_W = PRIORITY_W + INDEX_W;

  // Pairwise ranks. Ranks never tie, because turns differ.
  logic [ RANK_W-1:0] rank        [NUM_VCS];
  logic [NUM_VCS-1:0] outranked_by[NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      rank[v] = {vc_priority[v], last - INDEX_W'(v)};
      outranked_by[v] = '0;
    end
    for (int high = 1; high < NUM_VCS; high++) begin
      for (int low = 0; low < high; low++) begin
        outranked_by[low][high] = rank[high] > rank[low];
        outranked_by[high][low] = !outranked_by[low][high];
      end
    end
  end

  // Winner among the eligible VCs, or the top rank when none is eligible
  logic [NUM_VCS-1:0] eligible_winner;
  logic [NUM_VCS-1:0] top_rank;
  logic [NUM_VCS-1:0] winner;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      eligible_winner[v] = eligible[v] && ((eligible & outranked_by[v]) == '0);
      top_rank[v] = outranked_by[v] == '0;
    end
  end

  assign valid  = eligible != '0;
  assign winner = valid ? eligible_winner : top_rank;

  always_comb begin
    vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (winner[v]) begin
        vc = vc | INDEX_W'(v);
      end
    end
  end

  assign winner_drop = (winner & drop) != '0;

endmodule
