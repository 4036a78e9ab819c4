// Two stages of priority select over the compare vector, with the rank sum
// beside them. Keys in a node increase, so the compare vector is a run of
// ones from entry 0 and the selected entry is the one where the run ends.
// The first stage reduces each group of five entries, the second combines the
// groups and decides what the access does to its context. Both rank sums run
// through carry-save compressors into one prefix adder per stage.
module fx_search_select
  import fx_pkg::*;
  import fx_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                compare_valid_q,
    input fx_search_compared_t compare_q,


    output logic              update_valid,
    output fx_search_update_t update
);

  localparam int unsigned RankGroups = SelectGroups;

  fx_search_partial_t select_d;
  logic               select_valid_q;
  fx_search_partial_t select_q;

  // Stage one: one-hot select of entries s, s+1 and s-1 within each group
  always_comb begin
    logic           [  NodeEntries:0] run;
    logic           [NodeEntries-1:0] last;
    logic           [NodeEntries-1:0] following;
    logic           [NodeEntries-1:0] prior;
    logic                             internal;
    fx_count_t                        rank_operand[GroupEntries];
    fx_count_pair_t                   rank_first;
    fx_count_pair_t                   rank_second;
    fx_count_pair_t                   rank_third;

    run = {1'b0, compare_q.take};
    internal = compare_q.issue.level != '0;
    for (int i = 0; i < NodeEntries; i++) begin
      last[i] = run[i] && !run[i+1];
    end
    prior = {1'b0, last[NodeEntries-1:1]};
    following[0] = !run[0];
    for (int i = 1; i < NodeEntries; i++) begin
      following[i] = last[i-1];
    end

    select_d.issue = compare_q.issue;
    select_d.any = run[0];
    select_d.found = compare_q.found;
    select_d.header_ok = compare_q.header_ok;
    select_d.beyond = compare_q.beyond;
    select_d.right = compare_q.right;
    select_d.count = compare_q.count;
    select_d.seen = compare_q.seen;

    for (int g = 0; g < RankGroups; g++) begin
      select_d.pick[g] = '0;
      select_d.next[g] = '0;
      select_d.next_used[g] = 1'b0;
      select_d.left[g] = '0;
      select_d.index[g] = '0;
      for (int j = 0; j < GroupEntries; j++) begin
        int e;
        e = g * GroupEntries + j;
        select_d.pick[g] |= compare_q.entries[e] & {$bits(fx_entry_t) {last[e]}};
        select_d.next[g] |= compare_q.entries[e] & {$bits(fx_entry_t) {following[e]}};
        select_d.next_used[g] |= following[e] && compare_q.used[e];
        select_d.left[g] |= compare_q.entries[e].value[NodeIdWidth-1:0] & {NodeIdWidth{prior[e]}};
        select_d.index[g] |= EntryIdxWidth'(e) & {EntryIdxWidth{last[e]}};

        // Rank mask of entry e is the compare result of entry e+1
        rank_operand[j] = compare_q.entries[e].value[ValueWidth-1-:CountWidth] &
            {CountWidth{internal && run[e+1]}};
      end

      // Five counts to two, then one carry-propagate add
      rank_first = fx_count_compress(rank_operand[0], rank_operand[1], rank_operand[2]);
      rank_second = fx_count_compress(rank_first.sum, rank_first.carry, rank_operand[3]);
      rank_third = fx_count_compress(rank_second.sum, rank_second.carry, rank_operand[4]);
      select_d.rank[g] = fx_count_add(rank_third.sum, rank_third.carry);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= compare_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      select_q <= select_d;
    end
  end

  // Stage two: combine groups
  fx_entry_t                          pick;
  fx_entry_t                          next;
  logic                               next_used;
  logic           [  NodeIdWidth-1:0] left;
  logic           [EntryIdxWidth-1:0] index;
  fx_count_t                          rank;
  fx_count_pair_t                     rank_low;
  fx_count_pair_t                     rank_high;
  fx_count_pair_t                     rank_merge;
  fx_count_pair_t                     rank_pair;

  always_comb begin
    pick = '0;
    next = '0;
    next_used = 1'b0;
    left = '0;
    index = '0;
    for (int g = 0; g < RankGroups; g++) begin
      pick |= select_q.pick[g];
      next |= select_q.next[g];
      next_used |= select_q.next_used[g];
      left |= select_q.left[g];
      index |= select_q.index[g];
    end
  end

  // Six group ranks to two, then one carry-propagate add
  assign rank_low = fx_count_compress(select_q.rank[0], select_q.rank[1], select_q.rank[2]);
  assign rank_high = fx_count_compress(select_q.rank[3], select_q.rank[4], select_q.rank[5]);
  assign rank_merge = fx_count_compress(rank_low.sum, rank_low.carry, rank_high.sum);
  assign rank_pair = fx_count_compress(rank_merge.sum, rank_merge.carry, rank_high.carry);
  assign rank = fx_count_add(rank_pair.sum, rank_pair.carry);

  // Decision
  // The key and tree of the access are used by the compare stage only
  /* verilator lint_off UNUSEDSIGNAL */
  fx_search_issue_t issue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             internal_q;
  logic             counting;
  logic             failed_check;
  logic             last_check;

  assign issue = select_q.issue;
  assign internal_q = issue.level != '0;
  assign counting = issue.opcode == OpCount;
  assign update_valid = select_valid_q;

  // A key at or above the high fence with no right link fails its check as well
  assign failed_check = !select_q.header_ok || (select_q.beyond && (select_q.right == NodeNone));
  assign last_check = issue.checks == CheckWidth'(RestartLimit - 1);

  always_comb begin
    update.ctx = issue.ctx;
    update.action = ActResult;
    update.id = issue.id;
    update.level = issue.level;
    update.mode = issue.mode;
    update.alt_write = 1'b0;
    update.alt_id = left;
    update.alt_level = issue.level - LevelWidth'(1);
    update.path_write = select_q.header_ok && !select_q.beyond &&
        (issue.level < LevelWidth'(PathLevels));
    update.path_level = issue.level[1:0];
    update.seen = select_q.seen;
    update.path_publish = 1'b0;
    update.pass_write = 1'b0;
    update.pass_level = issue.level;
    update.pass_id = issue.id;
    update.pass_index = index;
    update.checks_next = issue.checks + CheckWidth'(1);
    update.fault = 1'b0;
    update.tally = 1'b0;
    update.status = StatusOk;
    update.key = '0;
    update.value = '0;
    update.amount = rank;

    if (failed_check && last_check) begin
      update.fault  = 1'b1;
      update.status = StatusMemError;
    end else if (failed_check) begin
      update.action = ActRestart;
    end else if (select_q.beyond) begin
      update.action = ActRight;
      update.id = select_q.right;

      // Every key of the node left behind lies below the descent key, so a
      // PRED falls back to that node and a COUNT adds its subtree count
      update.alt_write = issue.opcode == OpPred;
      update.alt_id = issue.id;
      update.alt_level = issue.level;
      update.tally = counting;
      update.amount = select_q.count;
    end else if (issue.mode == ModeHeader) begin
      update.value = ValueWidth'(select_q.count);
    end else if (internal_q) begin
      update.action = ActDescend;
      update.pass_write = (issue.opcode inside {OpInsert, OpDelete}) && (issue.mode == ModeKey);
      update.id = pick.value[NodeIdWidth-1:0];
      update.level = issue.level - LevelWidth'(1);
      update.tally = counting;

      // Deepest left neighbour of the PRED path
      update.alt_write = (issue.opcode == OpPred) && (issue.mode == ModeKey) && (index != '0);
    end else begin
      unique case (issue.opcode)
        OpSearch, OpInsert, OpDelete: begin
          update.path_publish = 1'b1;
          update.pass_write = issue.opcode != OpSearch;
          update.key = issue.op_key;
          if (select_q.found) begin
            update.value = pick.value;
          end else begin
            update.status = StatusNotFound;
          end
        end
        OpMin, OpMax: begin
          if (select_q.any) begin
            update.key   = pick.key;
            update.value = pick.value;
          end else begin
            update.status = StatusNotFound;
          end
        end
        OpSucc: begin
          if (issue.mode == ModeFirst) begin
            if (select_q.any) begin
              update.key   = pick.key;
              update.value = pick.value;
            end else begin
              update.status = StatusNotFound;
              update.key = issue.op_key;
            end
          end else if (next_used) begin
            update.key   = next.key;
            update.value = next.value;
          end else if (select_q.right != NodeNone) begin
            update.action = ActRight;
            update.id = select_q.right;
            update.mode = ModeFirst;
          end else begin
            update.status = StatusNotFound;
            update.key = issue.op_key;
          end
        end
        OpPred: begin
          if (select_q.any) begin
            update.key   = pick.key;
            update.value = pick.value;
          end else if (issue.alt_valid && (issue.mode == ModeKey)) begin
            update.action = ActDescend;
            update.id = issue.alt_id;
            update.level = issue.alt_level;
            update.mode = ModeLast;
          end else begin
            update.status = StatusNotFound;
            update.key = issue.op_key;
          end
        end
        OpCount: begin
          update.action = ActCount;
          update.tally  = 1'b1;
          update.amount = select_q.any ? CountWidth'(index) + CountWidth'(1) : '0;
        end
        default: begin
          update.status = StatusInvalid;
        end
      endcase
    end
  end

endmodule
