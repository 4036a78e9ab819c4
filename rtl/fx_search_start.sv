// First node of a descent, decided in the cycle the tree table entry arrives.
// A new pass starts at the root, or for a point lookup at the lowest cached
// path level whose fences hold the key. The second descent of COUNT keeps its
// total and starts at the root. Commands that need no node access finish here.
module fx_search_start
  import fx_pkg::*;
  import fx_search_pkg::*;
(
    input fx_search_command_t command,
    input fx_tree_read_t      tree_read,
    input fx_search_context_t ctx_q,

    output fx_search_context_t   ctx_d,
    output fx_search_ctx_state_e state_d
);

  // The pin bit matters to the cache only
  /* verilator lint_off UNUSEDSIGNAL */
  fx_tree_entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  fx_path_entry_t path;
  logic           empty;
  logic           usable;
  logic           point;

  assign entry  = tree_read.tree;
  assign path   = tree_read.path;
  assign empty  = entry.height == '0;
  assign usable = (path.version == entry.version) && (entry.busy == '0);
  assign point  = command.opcode inside {OpSearch, OpInsert, OpDelete};

  always_comb begin
    ctx_d = ctx_q;
    ctx_d.id = entry.root;
    ctx_d.level = LevelWidth'(entry.height - HeightWidth'(1));
    ctx_d.mode = ModeKey;
    ctx_d.alt_valid = 1'b0;
    state_d = empty ? CtxDone : CtxReady;

    if (ctx_q.lower) begin
      // Second COUNT descent, for the key below the lower bound
      ctx_d.status = StatusOk;
      ctx_d.result_key = '0;
      ctx_d.result_value = ValueWidth'(ctx_q.total);
    end else begin
      ctx_d.lower_pending = command.op_key != '0;
      ctx_d.total = '0;
      ctx_d.start_version = entry.version;
      ctx_d.start_busy = entry.busy != '0;
      ctx_d.top = LevelWidth'(entry.height - HeightWidth'(1));
      ctx_d.visited = '0;
      ctx_d.status = StatusNotFound;
      ctx_d.result_key = command.op_key;
      ctx_d.result_value = '0;

      // Lowest cached level whose fences hold the key
      if (point) begin
        for (int l = PathLevels - 1; l >= 0; l--) begin
          if (usable && path.levels[l].valid && (HeightWidth'(l) < entry.height) &&
              (path.levels[l].low_inf || !fx_key_less(command.op_key, path.levels[l].low_fence)) &&
              (path.levels[l].high_inf || fx_key_less(command.op_key, path.levels[l].high_fence))) begin
            ctx_d.id = path.levels[l].id;
            ctx_d.level = LevelWidth'(l);
          end
        end
      end

      // A cached level at the top is the root itself, so that path is whole too
      ctx_d.rooted = ctx_d.level == ctx_d.top;

      unique case (command.opcode)
        OpSearch, OpInsert, OpDelete, OpSucc: begin
        end
        OpMin, OpMax: begin
          ctx_d.mode = (command.opcode == OpMin) ? ModeFirst : ModeLast;
          ctx_d.result_key = '0;
        end
        OpPred: begin
          if (command.op_key == '0) begin
            state_d = CtxDone;
          end
        end
        OpCount: begin
          ctx_d.status = StatusOk;
          ctx_d.result_key = '0;
          if (fx_key_less(command.upper_key, command.op_key)) begin
            state_d = CtxDone;
          end else if ((command.op_key == '0) && (command.upper_key == '1)) begin
            ctx_d.mode = ModeHeader;
          end
        end
        default: begin
          state_d = CtxDone;
          ctx_d.status = StatusInvalid;
          ctx_d.result_key = '0;
        end
      endcase
    end
  end

endmodule
