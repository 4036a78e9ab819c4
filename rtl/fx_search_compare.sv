// Compare stage of the search pipeline. The node of a hit is compared
// against the access's key in all 30 entries at once, and the header is
// checked for tree, level, dead flag and fences. The compare vector and the
// node's entries are registered for the select stages.
module fx_search_compare
  import fx_pkg::*;
  import fx_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             rsp_valid,
    // The requester is known from the access fields kept beside the cache
    /* verilator lint_off UNUSEDSIGNAL */
    input fx_node_rsp_t     rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input fx_search_issue_t rsp_issue,

    output logic                compare_valid_q,
    output fx_search_compared_t compare_q
);

  // Reserved bytes and padding of the header are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  fx_node_header_t     header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                internal;
  logic                key_mode;
  logic                low_ok;
  logic                high_ok;
  logic                hit;
  fx_search_compared_t compare_d;

  assign header   = rsp.node.header;
  assign internal = rsp_issue.level != '0;
  assign key_mode = rsp_issue.mode == ModeKey;
  assign hit      = rsp_valid && (rsp.outcome == RspHit);

  // Fences
  assign low_ok   = header.flags.low_inf || !fx_key_less(rsp_issue.key, header.low_fence);
  assign high_ok  = header.flags.high_inf || fx_key_less(rsp_issue.key, header.high_fence);

  always_comb begin
    logic [NodeEntries-1:0] equal;
    logic [NodeEntries-1:0] below;

    compare_d.issue = rsp_issue;
    compare_d.entries = rsp.node.entries;
    compare_d.right = header.right;
    compare_d.count = header.count;
    compare_d.header_ok = (header.tree == rsp_issue.tree) && (header.level == rsp_issue.level) &&
        !header.flags.dead && (!key_mode || low_ok);
    compare_d.beyond = key_mode && !high_ok;

    // Path record of this node
    compare_d.seen.valid = 1'b1;
    compare_d.seen.id = rsp_issue.id;
    compare_d.seen.low_inf = header.flags.low_inf;
    compare_d.seen.high_inf = header.flags.high_inf;
    compare_d.seen.low_fence = header.low_fence;
    compare_d.seen.high_fence = header.high_fence;

    // Entry compares
    for (int i = 0; i < NodeEntries; i++) begin
      compare_d.used[i] = FillWidth'(i) < header.fill;
      below[i] = !fx_key_less(rsp_issue.key, rsp.node.entries[i].key);
      equal[i] = rsp.node.entries[i].key == rsp_issue.key;
    end

    // Entry 0 of an internal node stands for minus infinity
    unique case (rsp_issue.mode)
      ModeKey: begin
        compare_d.take = compare_d.used & below;
        compare_d.take[0] = compare_d.used[0] && (below[0] || internal);
      end
      ModeFirst: begin
        compare_d.take = '0;
        compare_d.take[0] = compare_d.used[0];
      end
      default: compare_d.take = compare_d.used;
    endcase

    compare_d.found = |(equal & compare_d.used);
  end

  // Stage register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= hit;
    end
  end

  always_ff @(posedge clk) begin
    if (hit) begin
      compare_q <= compare_d;
    end
  end

endmodule
