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
  logic            insert_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_seen_q <= 1'b0;
      early_mask_q <= '0;
      insert_q <= 1'b0;
    end else begin
      if (start) begin
        early_seen_q <= 1'b0;
        insert_q <= insert;
      end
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
      done_valid && insert_q && !done_fault |-> early_seen_q && (early_mask_q == done_count));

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
    .tree_update(u_tree.change_valid),
    .start(slot_mod_start && fresh),
    .insert(slot_mod_kind == 2'd1),
    .read_request(mod_req_valid),
    .early_valid(mod_slot_count_early_valid),
    .early_mask(mod_slot_count_early),
    .done_valid(mod_slot_done_valid),
    .done_count(mod_slot_done_count)
);

// Order of the registered tree table change against the events that other
// readers of the tree table can see, attached to the update engine
module fx_update_tree_order_checker
  import fx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 change_valid,
    input fx_tree_update_t                      change,
    input logic                                 upd_cache_tree_update_valid,
    input fx_tree_update_t                      upd_cache_tree_update,
    input logic                                 upd_cache_tree_read_valid,
    input logic            [   TreeIdWidth-1:0] upd_cache_tree_read_tree,
    input logic            [NumUpdateSlots-1:0] grant_tree,
    input logic            [NumUpdateSlots-1:0] tlatch_held_local,
    input logic            [NumUpdateSlots-1:0] tlatch_held_named,
    input logic                                 upd_mem_free_valid,
    input logic                                 mod_write_valid,
    input logic                                 mod_done_valid,
    input logic            [               2:0] token_slot,
    input logic            [NumUpdateSlots-1:0] tlatch_release,
    input logic            [NumUpdateSlots-1:0] grant_result
);

  // A change begun at the node cache port and not yet ended there
  logic port_open_q;
  logic port_end;
  logic change_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else if (upd_cache_tree_update_valid) begin
      if (upd_cache_tree_update.begin_change) port_open_q <= 1'b1;
      if (upd_cache_tree_update.end_change) port_open_q <= 1'b0;
    end
  end

  assign port_end = upd_cache_tree_update_valid && upd_cache_tree_update.end_change;
  assign change_pending = change_valid || (port_open_q && !port_end);

  // The port shows exactly the change of the previous cycle
  a_tree_update_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      change_valid |=> upd_cache_tree_update_valid && upd_cache_tree_update == $past(change));
  a_tree_update_made :
  assert property (@(posedge clk) disable iff (!rst_n)
      !change_valid |=> !upd_cache_tree_update_valid);

  // A table read asked in the cycle a change is still in the register would miss it.
  // Only a local or named shared holder beside a local change may read that tree
  // then, and the local change writes no node of its path.
  a_no_tree_read_past_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      change_valid && upd_cache_tree_read_valid && upd_cache_tree_read_tree == change.tree |->
      tlatch_held_local[token_slot] && !change.set_root && !grant_tree[token_slot] &&
      ((grant_tree & (tlatch_held_local | tlatch_held_named)) == grant_tree));

  // Images and frees of the change reach the node cache and the limbo no sooner than
  // the table change made before them
  a_write_after_change :
  assert property (@(posedge clk) disable iff (!rst_n) change_valid |-> !mod_write_valid);
  a_free_after_change :
  assert property (@(posedge clk) disable iff (!rst_n) change_valid |-> !upd_mem_free_valid);

  // The changing slot ends, lets go of its exclusive latch and completes only once the
  // end of the change is at the port
  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) change_pending |-> !mod_done_valid);
  a_release_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      change_pending |-> !tlatch_release[token_slot] && !grant_result[token_slot]);

endmodule

bind fx_update fx_update_tree_order_checker u_fx_update_tree_order_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .change_valid               (u_modify.u_tree.change_valid),
    .change                     (u_modify.u_tree.change),
    .upd_cache_tree_update_valid(upd_cache_tree_update_valid),
    .upd_cache_tree_update      (upd_cache_tree_update),
    .upd_cache_tree_read_valid  (upd_cache_tree_read_valid),
    .upd_cache_tree_read_tree   (upd_cache_tree_read_tree),
    .grant_tree                 (grant_tree),
    .tlatch_held_local          (tlatch_held_local),
    .tlatch_held_named          (tlatch_held_named),
    .upd_mem_free_valid         (upd_mem_free_valid),
    .mod_write_valid            (mod_write_valid),
    .mod_done_valid             (mod_done_valid),
    .token_slot                 (u_modify.slot_q),
    .tlatch_release             (tlatch_release),
    .grant_result               (grant_result)
);
