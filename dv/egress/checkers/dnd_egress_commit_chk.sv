// Assertions on a port's commit unit: check outcome, the span of CHECKING, where the pass
// reads and writes, and the run table, facts and short count against a model of the pass
// that works from the words the unit reads
module dnd_egress_commit_chk
  import dnd_egress_pkg::*;
#(
    parameter int NUM_VCS    = MAX_VCS,
    parameter int LIST_DEPTH = MAX_LIST_DEPTH,
    localparam int INDEX_W = $clog2(LIST_DEPTH),
    localparam int TABLE_W = NUM_VCS * RUN_W
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          enable,
    input bank_param_t                   bank_param   [NUM_BANKS],
    input logic                          commit_req,
    input logic                          cancel_req,
    input logic                          run_bank,
    input logic                          checking,
    input logic                          refused,
    input logic                          short_valid,
    input logic        [   LENGTH_W-1:0] short_count,
    input logic                          rem_req,
    input logic        [      REM_W-1:0] rem_dividend,
    input logic        [      REM_W-1:0] rem_divisor,
    input logic                          rem_ack,
    input logic                          rem_done,
    input logic        [      REM_W-1:0] rem_remainder,
    input logic                          list_req,
    input logic                          list_we,
    input logic        [    INDEX_W-1:0] list_addr,
    input logic                          list_gnt,
    input logic                          list_rvalid,
    input logic        [LIST_WORD_W-1:0] list_rdata,
    input logic                          table_req,
    input logic                          table_we,
    input logic        [      INDEX_W:0] table_addr,
    input logic        [    TABLE_W-1:0] table_wdata,
    input logic                          table_gnt,
    input logic                          pending_start,
    input bank_facts_t                   facts        [NUM_BANKS],
    input logic        [      RUN_W-1:0] longest      [NUM_BANKS][NUM_VCS]
);

  typedef logic [NUM_VCS-1:0][RUN_W-1:0] row_t;

  // The commit as the registers see it. A commit takes the edit bank as it stands after a
  // swap in the cycle of the command, so the bank is sampled a cycle after it, while the
  // lock keeps the parameters still.
  logic        live;
  logic        taking;
  logic        bank;
  bank_param_t param;
  logic        params_ok;
  logic        divides;
  logic        asked;
  logic        answered_zero;

  always_ff @(posedge clk) begin
    if (rst) begin
      taking <= 1'b0;
    end else begin
      taking <= commit_req && enable;
    end
    if (taking) begin
      bank  <= !run_bank;
      param <= bank_param[!run_bank];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      live          <= 1'b0;
      asked         <= 1'b0;
      answered_zero <= 1'b0;
    end else begin
      if (commit_req && enable) begin
        live          <= 1'b1;
        asked         <= 1'b0;
        answered_zero <= 1'b0;
      end else if (cancel_req || !enable || refused || pending_start) begin
        live <= 1'b0;
      end else begin
        if (rem_ack) begin
          asked <= 1'b1;
        end
        if (rem_done && asked) begin
          answered_zero <= rem_remainder == '0;
        end
      end
    end
  end

  assign params_ok = param.cycle >= CYCLE_MIN && param.cycle <= CYCLE_MAX
      && param.phase < param.cycle && param.length != '0
      && param.length <= LENGTH_W'(LIST_DEPTH);
  assign divides = param.cycle != '0 && (NS_PER_SEC % param.cycle) == '0;

  // Entries as read by the pass
  entry_t                  shadow       [LIST_DEPTH];
  logic   [LIST_DEPTH-1:0] known;
  logic                    read_pending;
  logic   [   INDEX_W-2:0] read_word;
  logic                    shadow_dirty;

  always_ff @(posedge clk) begin
    shadow_dirty <= 1'b0;
    if (rst || (commit_req && enable)) begin
      known        <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= list_req && list_gnt;
      if (list_req && list_gnt) begin
        read_word <= list_addr[INDEX_W-2:0];
      end
      if (list_rvalid && read_pending) begin
        for (int half = 0; half < 2; half++) begin
          if (!known[2*read_word+half]
              || shadow[2*read_word+half] != list_rdata[half*ENTRY_BITS+:ENTRY_BITS]) begin
            shadow_dirty <= 1'b1;
          end
          shadow[2*read_word+half] <= list_rdata[half*ENTRY_BITS+:ENTRY_BITS];
          known[2*read_word+half]  <= 1'b1;
        end
      end
    end
  end

  // Model of the pass, straight from the effective-list and run-table rules
  int              model_last;
  logic [NS_W-1:0] model_last_interval;
  int              model_short;
  logic            model_complete;
  row_t            model_row           [LIST_DEPTH];
  row_t            model_longest;

  always_ff @(posedge clk) begin
    if (shadow_dirty) begin : model
      longint cycle_ns;
      longint start;
      longint span[LIST_DEPTH];
      longint run_ns;
      longint lengthened;
      int last;
      int short_count_model;
      int entry;
      logic complete;
      logic open_all[NUM_VCS];
      logic stop;
      logic [RUN_W-1:0] stored;

      cycle_ns = longint'(param.cycle);
      start = 0;
      last = -1;
      short_count_model = 0;
      complete = 1'b1;
      for (int k = 0; k < LIST_DEPTH; k++) begin
        span[k] = 0;
        if (last < 0 && k < int'(param.length)) begin
          if (!known[k]) begin
            complete = 1'b0;
          end
          lengthened = longint'(shadow[k].interval);
          if (shadow[k].interval < MIN_INTERVAL) begin
            lengthened = longint'(MIN_INTERVAL);
            short_count_model++;
          end
          if (k == int'(param.length) - 1 || start + lengthened >= cycle_ns) begin
            last = k;
          end else if (cycle_ns - (start + lengthened) < longint'(MIN_INTERVAL)) begin
            last = k;
            short_count_model++;
          end
          if (last == k) begin
            span[k] = cycle_ns - start;
          end else begin
            span[k] = lengthened;
            start += lengthened;
          end
        end
      end

      for (int vc = 0; vc < NUM_VCS; vc++) begin
        open_all[vc] = 1'b1;
        for (int k = 0; k <= last; k++) begin
          if (!shadow[k].mask[vc]) begin
            open_all[vc] = 1'b0;
          end
        end
        model_longest[vc] = '0;
      end

      for (int k = 0; k < LIST_DEPTH; k++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (k > last) begin
            stored = '0;
          end else if (open_all[vc]) begin
            stored = RUN_SAT;
          end else begin
            run_ns = 0;
            entry  = k;
            stop   = 1'b0;
            for (int step = 0; step <= last; step++) begin
              if (!stop) begin
                if (shadow[entry].mask[vc]) begin
                  run_ns += span[entry];
                  entry = (entry == last) ? 0 : entry + 1;
                end else begin
                  stop = 1'b1;
                end
              end
            end
            run_ns = run_ns >> param.run_shift;
            stored = (run_ns > longint'(RUN_SAT)) ? RUN_SAT : RUN_W'(run_ns);
          end
          model_row[k][vc] = stored;
          if (k <= last && stored > model_longest[vc]) begin
            model_longest[vc] = stored;
          end
        end
      end

      model_last = last;
      model_last_interval = (last >= 0) ? NS_W'(span[last]) : '0;
      model_short = short_count_model;
      model_complete = complete && last >= 0;
    end
  end

  // Pass reads: each word that holds one of the list's N entries at most three times, and
  // no other word, so at most 3 * ceil(N / 2) reads a commit
  localparam int WORDS = LIST_DEPTH / 2;

  logic [1:0] word_reads[WORDS];
  int         pass_reads;
  logic       word_in_list;
  logic       word_spent;

  always_ff @(posedge clk) begin
    if (rst || (commit_req && enable)) begin
      foreach (word_reads[w]) word_reads[w] <= '0;
      pass_reads <= 0;
    end else if (list_req && list_gnt) begin
      if (word_reads[list_addr[INDEX_W-2:0]] != 2'd3) begin
        word_reads[list_addr[INDEX_W-2:0]] <= word_reads[list_addr[INDEX_W-2:0]] + 2'd1;
      end
      pass_reads <= pass_reads + 1;
    end
  end

  assign word_in_list = int'(list_addr[INDEX_W-2:0]) < (int'(param.length) + 1) / 2;
  assign word_spent   = word_reads[list_addr[INDEX_W-2:0]] == 2'd3;

  a_pass_read_count :
  assert property (@(posedge clk) disable iff (rst)
      list_req && list_gnt |-> word_in_list && !word_spent)
  else
    $error(
        "commit: pass read %0d of word %0d, a list of %0d entries (%0d reads so far)",
        $sampled(
            word_reads[list_addr[INDEX_W-2:0]]
        ) + 1,
        $sampled(
            list_addr[INDEX_W-2:0]
        ),
        $sampled(
            param.length
        ),
        $sampled(
            pass_reads
        )
    );

  // Rows written in this commit
  logic [LIST_DEPTH-1:0] written;

  always_ff @(posedge clk) begin
    if (rst || (commit_req && enable)) begin
      written <= '0;
    end else if (table_req) begin
      written[table_addr[INDEX_W-1:0]] <= 1'b1;
    end
  end

  function automatic logic [LIST_DEPTH-1:0] rows_upto(input int last);
    logic [LIST_DEPTH-1:0] rows;
    rows = '0;
    for (int k = 0; k < LIST_DEPTH; k++) begin
      rows[k] = k <= last;
    end
    return rows;
  endfunction

  // CHECKING runs from the cycle after the commit through its outcome
  a_checking :
  assert property (@(posedge clk) disable iff (rst) checking == live)
  else
    $error(
        "commit: CHECKING %0b while the commit is %s",
        $sampled(
            checking
        ),
        $sampled(
            live
        ) ? "live" : "over"
    );

  a_refused :
  assert property (@(posedge clk) disable iff (rst) refused |-> live && !(params_ok && divides))
  else
    $error(
        "commit: refused C %0d P %0d N %0d, which passes the check",
        $sampled(
            param.cycle
        ),
        $sampled(
            param.phase
        ),
        $sampled(
            param.length
        )
    );

  a_passed :
  assert property (@(posedge clk) disable iff (rst)
      pending_start |-> live && params_ok && divides && answered_zero)
  else
    $error(
        "commit: pending start for C %0d P %0d N %0d without a passing check",
        $sampled(
            param.cycle
        ),
        $sampled(
            param.phase
        ),
        $sampled(
            param.length
        )
    );

  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) !(refused && pending_start))
  else $error("commit: refused and passed at once");

  a_short_with_start :
  assert property (@(posedge clk) disable iff (rst) short_valid == pending_start)
  else $error("commit: short count not given with the pending start");

  a_ask :
  assert property (@(posedge clk) disable iff (rst)
      rem_req |-> live && params_ok && rem_dividend == NS_PER_SEC && rem_divisor == param.cycle)
  else $error("commit: remainder request outside a check or with the wrong operands");

  a_read_in_pass :
  assert property (@(posedge clk) disable iff (rst)
      list_req |-> live && answered_zero && !list_we && list_addr[INDEX_W-1] == bank)
  else $error("commit: list read outside the pass or of the wrong bank");

  a_write_in_pass :
  assert property (@(posedge clk) disable iff (rst)
      table_req |-> live && answered_zero && table_we && table_gnt && table_addr[INDEX_W] == bank
      && bank == !run_bank)
  else $error("commit: table write outside the pass or to a bank that is not the edit bank");

  a_row :
  assert property (@(posedge clk) disable iff (rst)
      table_req |-> model_complete && int'(table_addr[INDEX_W-1:0]) <= model_last
      && table_wdata == model_row[table_addr[INDEX_W-1:0]])
  else
    $error(
        "commit: row %0d written as %h, model %h (last %0d)",
        $sampled(
            table_addr[INDEX_W-1:0]
        ),
        $sampled(
            table_wdata
        ),
        $sampled(
            model_row[table_addr[INDEX_W-1:0]]
        ),
        $sampled(
            model_last
        )
    );

  a_all_rows :
  assert property (@(posedge clk) disable iff (rst)
      pending_start |-> model_complete && (written & rows_upto(
      model_last
  )) == rows_upto(
      model_last
  ))
  else
    $error(
        "commit: pass ended with rows %b of 0 to %0d written",
        $sampled(
            written
        ),
        $sampled(
            model_last
        )
    );

  a_facts :
  assert property (@(posedge clk) disable iff (rst)
      pending_start |-> int'(facts[bank].last) == model_last
      && facts[bank].last_interval == model_last_interval)
  else
    $error(
        "commit: facts last %0d interval %0d, model %0d and %0d",
        $sampled(
            facts[bank].last
        ),
        $sampled(
            facts[bank].last_interval
        ),
        $sampled(
            model_last
        ),
        $sampled(
            model_last_interval
        )
    );

  a_short :
  assert property (@(posedge clk) disable iff (rst)
      short_valid |-> int'(short_count) == model_short)
  else $error("commit: short count %0d, model %0d", $sampled(short_count), $sampled(model_short));

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    a_longest :
    assert property (@(posedge clk) disable iff (rst)
        pending_start |-> longest[bank][vc] == model_longest[vc])
    else
      $error(
          "commit: VC %0d longest run %0d, model %0d",
          vc,
          $sampled(
              longest[bank][vc]
          ),
          $sampled(
              model_longest[vc]
          )
      );
  end

  // Facts of a bank change only when a commit of that bank passes
  logic past_rst;
  always_ff @(posedge clk) begin
    past_rst <= rst;
  end

  row_t                        longest_packed[NUM_BANKS];
  row_t                        longest_before[NUM_BANKS];
  bank_facts_t                 facts_before  [NUM_BANKS];
  logic        [NUM_BANKS-1:0] bank_changed;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        longest_packed[b][vc] = longest[b][vc];
      end
      bank_changed[b] = facts[b] != facts_before[b] || longest_packed[b] != longest_before[b];
    end
  end

  always_ff @(posedge clk) begin
    facts_before   <= facts;
    longest_before <= longest_packed;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_facts_hold :
    assert property (@(posedge clk) disable iff (rst || past_rst)
        bank_changed[b] |-> pending_start && bank == 1'(b))
    else $error("commit: facts of bank %0d changed outside its own pass", b);
  end

  // Neighbour rule: a commit only starts on an idle unit unless the same write cancels
  a_commit_alone :
  assert property (@(posedge clk) disable iff (rst) commit_req && enable |-> !live || cancel_req)
  else $error("commit: commit request while a commit is live, without a cancel");

  // Cover points
  c_refused_params :
  cover property (@(posedge clk) disable iff (rst) refused && !params_ok);

  c_refused_remainder :
  cover property (@(posedge clk) disable iff (rst) refused && params_ok);

  c_passed :
  cover property (@(posedge clk) disable iff (rst) pending_start);

  c_short :
  cover property (@(posedge clk) disable iff (rst) short_valid && short_count != '0);

  c_cancel_in_pass :
  cover property (@(posedge clk) disable iff (rst) cancel_req && live && answered_zero);

  c_cancel_while_asked :
  cover property (@(posedge clk) disable iff (rst) cancel_req && live && asked && !answered_zero);

  c_read_held :
  cover property (@(posedge clk) disable iff (rst) list_req && !list_gnt);

endmodule
