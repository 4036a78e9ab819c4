// Completion checks: fields and ring order at arrival, results by CSN replay per tree

class fx_scoreboard;
  fx_ref_model model;
  fx_tree_image images[NumTrees];

  bit [127:0] regs[NumRings][4];
  bit [31:0] last_csn[NumRings][NumTrees];
  bit seen_tree[NumRings][NumTrees];

  // Node ids whose reads answer with an error, and the nodes a SEARCH of them passes
  bit bad_nodes[bit [31:0]];

  fx_cmd pending[NumTrees][$];
  longint unsigned checked;
  longint unsigned completions;
  longint unsigned status_count[fx_status_e];
  longint unsigned op_count[bit [7:0]];
  longint unsigned composed;
  longint unsigned mem_errors_expected;

  // Coverage of what the checks saw
  bit [7:0] cov_opcode;
  fx_status_e cov_status;
  bit cov_compose;
  bit cov_result_write;
  int unsigned cov_ring;

  covergroup cg_cpl;
    cp_opcode: coverpoint cov_opcode {
      bins search = {OpSearch};
      bins pred = {OpPred};
      bins succ = {OpSucc};
      bins min = {OpMin};
      bins max = {OpMax};
      bins count = {OpCount};
      bins update[] = {OpInsert, OpDelete};
      bins scan_set[] = {OpScan, OpUnion, OpIntersect, OpDifference};
      bins unknown = {8'h00, [8'h0d:8'hff]};
    }
    cp_status: coverpoint cov_status {
      bins ok = {StatusOk};
      bins not_found = {StatusNotFound};
      bins invalid = {StatusInvalid};
      bins no_space = {StatusNoSpace};
      bins mem_error = {StatusMemError};
    }
    cp_ring: coverpoint cov_ring { bins ring[] = {[0:7]}; }
    cp_compose: coverpoint cov_compose;
    cp_result_write: coverpoint cov_result_write;
    x_op_status: cross cp_opcode, cp_status;
  endgroup

  function new(fx_ref_model model);
    this.model = model;
    cg_cpl = new();
    reset();
  endfunction

  function void reset();
    foreach (regs[r]) reset_ring(r);
    foreach (pending[t]) pending[t].delete();
    bad_nodes.delete();
  endfunction

  // Result registers clear on a ring's enable
  function void reset_ring(int unsigned ring);
    for (int i = 0; i < 4; i++) regs[ring][i] = '0;
    for (int t = 0; t < NumTrees; t++) begin
      last_csn[ring][t] = 0;
      seen_tree[ring][t] = 0;
    end
  endfunction

  local function void mismatch(fx_cmd c, string what, string expect_text);
    fx_report::error($sformatf("%s\n    command  %s\n    expected %s\n    actual   %s", what, c.sprint(),
                               expect_text, fx_cmd::cpl_sprint(c.cpl)));
  endfunction

  // Called in ring order as each completion is taken from its ring
  function void arrive(fx_cmd c, bit phase);
    fx_cpl_t cpl = c.cpl;
    key_t key;
    bit bad = fx_ref_model::decode(c.desc, regs[c.ring], key);

    completions++;
    c.invalid = bad;
    c.eff_key = key;
    foreach (c.desc.compose[i]) if (c.desc.compose[i].enable) begin
      composed++;
      break;
    end

    if (cpl.tag != c.desc.tag || cpl.opcode != c.desc.opcode)
      mismatch(c, "completion out of ring order or tag/opcode not copied", "the command's tag and opcode");
    if (cpl.phase != phase) mismatch(c, "phase bit", $sformatf("phase %0b", phase));
    if (cpl.reserved != 0) mismatch(c, "status bits 6:5 not zero", "zero");
    if (cpl.replaced && c.desc.opcode != OpInsert) mismatch(c, "replaced set", "replaced 0");

    if (bad) begin
      if (cpl.status != StatusInvalid || cpl.key != 0 || cpl.value != 0 || cpl.csn_a != 0 ||
          cpl.csn_b != 0 || cpl.csn_out != 0 || cpl.replaced)
        mismatch(c, "INVALID command", "status 3 key 0 value 0 csn 0/0/0");
      checked++;
    end else if (!fx_ref_model::modelled(c.desc.opcode)) begin
      mismatch(c, "valid command the model cannot predict", "a modelled opcode or an INVALID form");
    end else begin
      int unsigned t = c.desc.tree_a;
      if (!fx_is_set_op(c.desc.opcode) && (cpl.csn_b != 0 || cpl.csn_out != 0))
        mismatch(c, "csn_b or csn_out nonzero", "zero");
      if (seen_tree[c.ring][t] && cpl.csn_a < last_csn[c.ring][t])
        mismatch(c, "CSN fell in ring order", $sformatf("csn_a >= %0d", last_csn[c.ring][t]));
      seen_tree[c.ring][t] = 1;
      last_csn[c.ring][t] = cpl.csn_a;
      pending[t].push_back(c);
    end

    if (c.desc.flags.result_write) regs[c.ring][c.desc.flags.result_index] = {cpl.value, cpl.key};

    status_count[cpl.status]++;
    op_count[c.desc.opcode]++;
    cov_opcode = c.desc.opcode;
    cov_status = cpl.status;
    cov_compose = c.desc.compose[0].enable | c.desc.compose[1].enable | c.desc.compose[2].enable |
                  c.desc.compose[3].enable;
    cov_result_write = c.desc.flags.result_write;
    cov_ring = c.ring;
    cg_cpl.sample();
  endfunction

  local function bit expect_mem_error(fx_cmd c);
    bit [31:0] ids[$];
    if (bad_nodes.num() == 0 || images[c.desc.tree_a] == null) return 0;
    if (c.desc.opcode != OpSearch) return 0;
    images[c.desc.tree_a].path_of(c.eff_key, ids);
    foreach (ids[i]) if (bad_nodes.exists(ids[i])) return 1;
    return 0;
  endfunction

  // Replays everything that arrived, tree by tree in CSN order, writers ahead of readers
  function void replay();
    for (int t = 0; t < NumTrees; t++) begin
      if (pending[t].size() == 0) continue;
      pending[t].sort() with (2 * longint'(item.cpl.csn_a) +
                              ((fx_ref_model::is_writer(item.desc.opcode) && item.cpl.status == StatusOk) ? 0 : 1));
      for (int i = 0; i < pending[t].size(); i++) begin
        fx_cmd c = pending[t][i];
        fx_result_s r;
        bit writer = fx_ref_model::is_writer(c.desc.opcode);
        bit [31:0] expect_csn;

        if (expect_mem_error(c)) begin
          mem_errors_expected++;
          if (c.cpl.status != StatusMemError || c.cpl.key != 0 || c.cpl.value != 0 ||
              c.cpl.csn_a != model.csn[t])
            mismatch(c, "node read error not reported", $sformatf("status 5 key 0 value 0 csn_a %0d", model.csn[t]));
          checked++;
          continue;
        end

        r = model.execute(c.desc.opcode, t, c.eff_key, c.desc.upper_key, c.desc.value);
        expect_csn = model.csn[t];
        if (c.cpl.status != r.status || c.cpl.key != r.key || c.cpl.value != r.value ||
            c.cpl.replaced != r.replaced || c.cpl.csn_a != expect_csn)
          mismatch(c, $sformatf("result on tree %0d (composed key 0x%016h)", t, c.eff_key),
                   $sformatf("status %0d replaced %0b key 0x%016h value 0x%016h csn_a %0d", r.status,
                             r.replaced, r.key, r.value, expect_csn));
        if (writer && r.changed && c.cpl.csn_a != expect_csn)
          mismatch(c, "write CSN out of sequence", $sformatf("csn_a %0d", expect_csn));
        checked++;
      end
      pending[t].delete();
    end
  endfunction

  function void print_stats();
    $display("scoreboard: %0d completions, %0d checked, %0d with composed keys, %0d node read errors expected",
             completions, checked, composed, mem_errors_expected);
    foreach (op_count[op]) $display("  opcode 0x%02h: %0d", op, op_count[op]);
    foreach (status_count[s]) $display("  status %0d: %0d", s, status_count[s]);
    $display("  completion coverage %0.1f%%", cg_cpl.get_coverage());
  endfunction
endclass
