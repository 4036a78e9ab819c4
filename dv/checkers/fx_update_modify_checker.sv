// Assertions of the update engine's structural engine, attached with bind
module fx_update_modify_checker
  import fx_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cascade_node_read,
    input logic                  sibling_ok,
    input logic                  done_fault,
    input logic [LevelWidth-1:0] level,
    input logic                  change_open,
    input logic                  sweep,
    input logic                  node_write,
    input logic                  tree_update,
    input logic                  start,
    input logic                  insert,
    input logic                  read_request,
    input logic                  early_valid,
    input logic [ MaxHeight-1:0] early_mask,
    input logic                  done_valid,
    input logic [ MaxHeight-1:0] done_count
);

  // Every sibling of a cascade was checked before the first write, and nothing that the
  // cascade writes can change it, so it must still pass at its own level
  a_cascade_sibling_good :
  assert property (@(posedge clk) disable iff (!rst_n) cascade_node_read |-> sibling_ok);

  // A failed sibling check ends a change before its first write
  a_fault_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_fault |-> (level == '0) && !change_open);

  a_sweep_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !node_write && !tree_update);

  // An insert hands over its count-adds exactly once, at its last level's
  // first write, with the mask that the end of the change owes, and makes
  // no read after that
  logic            early_seen_q;
  logic [MaxHeight-1:0] early_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_seen_q <= 1'b0;
      early_mask_q <= '0;
    end else begin
      if (start) early_seen_q <= 1'b0;
      if (early_valid) begin
        early_seen_q <= 1'b1;
        early_mask_q <= early_mask;
      end
    end
  end

  a_early_once :
  assert property (@(posedge clk) disable iff (!rst_n) early_valid |-> !early_seen_q && insert);
  a_early_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) early_seen_q |-> !read_request);
  a_early_matches_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && insert && !done_fault |-> early_seen_q && (early_mask_q == done_count));

endmodule

bind fx_update_modify fx_update_modify_checker u_fx_update_modify_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cascade_node_read(mod_req_valid && (read_target == 2'd0) && plan_rebalance_q &&
                       (level_q != '0)),
    .sibling_ok(sibling_ok),
    .done_fault(mod_slot_done_valid && mod_slot_done_fault),
    .level(level_q),
    .change_open(change_open_q),
    .sweep(sweep_q),
    .node_write(mod_edit_write_valid),
    .tree_update(upd_cache_tree_update_valid),
    .start(slot_mod_start && (state_q == ModIdle)),
    .insert(slot_mod_kind == 2'd1),
    .read_request(mod_req_valid),
    .early_valid(mod_slot_count_early_valid),
    .early_mask(mod_slot_count_early),
    .done_valid(mod_slot_done_valid),
    .done_count(mod_slot_done_count)
);
