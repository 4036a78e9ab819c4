// Leaf edits that change no structure, and the node write port that they share
// with the structural engine. A leaf edit is made on the read response itself
// and held in one image register. Its write can leave in the next cycle, when
// the slot accepts it, so a new leaf edit can start every cycle. The structural
// engine has the node datapath to itself.
module fx_update_edit
  import fx_pkg::*;
  import fx_update_pkg::*;
#(
    localparam int unsigned Slots = NumUpdateSlots,
    localparam int unsigned SlotWidth = $clog2(NumUpdateSlots)
) (
    input logic clk,
    input logic rst_n,

    // Leaf reads of slots waiting for their edit image
    input  logic                                          cache_upd_rsp_valid,
    input  fx_node_rsp_t                                  cache_upd_rsp,
    input  logic         [    Slots-1:0]                  slot_edit_wait,
    input  logic                                          slot_edit_go,
    input  logic         [    Slots-1:0]                  slot_edit_remove,
    input  logic         [    Slots-1:0]                  slot_edit_expect_found,
    input  logic         [    Slots-1:0][TreeIdWidth-1:0] slot_edit_tree,
    input  logic         [    Slots-1:0][   KeyWidth-1:0] slot_edit_key,
    input  logic         [    Slots-1:0][ ValueWidth-1:0] slot_edit_value,
    input  logic         [    Slots-1:0][NodeIdWidth-1:0] slot_edit_leaf,
    output logic                                          edit_slot_accepted,
    output logic                                          edit_slot_presence_bad,
    output logic                                          edit_slot_done_valid,
    output logic         [SlotWidth-1:0]                  edit_slot_done_slot,

    // Datapath port of the structural engine
    input  logic              mod_edit_cmd_valid,
    input  fx_update_cmd_t    mod_edit_cmd,
    output logic              edit_mod_cmd_ready,
    output logic              edit_mod_result_valid,
    output logic              edit_mod_result_next,
    output logic              edit_mod_first_final,
    output fx_update_result_t edit_mod_result,
    input  logic              mod_edit_result_ready,
    input  logic              mod_edit_write_valid,
    input  fx_node_write_t    mod_edit_write,
    output logic              edit_mod_write_ready,

    output logic           upd_cache_write_valid,
    output fx_node_write_t upd_cache_write,
    input  logic           cache_upd_write_ready
);

  logic                              is_update;
  logic            [  SlotWidth-1:0] response_slot;
  logic                              response_remove;
  logic            [  FillWidth-1:0] response_fill;
  fx_node_t                          response_node;
  // The count and padding are rebuilt, and a leaf edit never uses the spare
  // entry or the old value
  /* verilator lint_off UNUSEDSIGNAL */
  fx_node_header_t                   response_header;
  fx_entry_t       [EditEntries-1:0] response_edited;
  logic            [ ValueWidth-1:0] response_found_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              response_found;
  logic                              capture;
  logic                              leaf_free;

  logic                              candidate_q;
  logic                              found_q;
  logic                              owned_q;
  logic            [  SlotWidth-1:0] leaf_slot_q;
  logic            [NodeIdWidth-1:0] leaf_id_q;
  fx_node_t                          leaf_image_q;
  logic                              edit_fire;
  logic                              leaf_write_fire;
  logic                              leaf_port;
  logic                              holding;
  logic                              owned_d;
  logic                              mod_waiting_q;

  // Leaf edit on the response
  assign is_update = cache_upd_rsp.requester[RequesterWidth-1:SlotWidth] ==
      (RequesterWidth - SlotWidth)'(RequesterUpdateBase >> SlotWidth);
  assign response_slot = cache_upd_rsp.requester[SlotWidth-1:0];
  assign response_remove = slot_edit_remove[response_slot];
  assign response_header = cache_upd_rsp.node.header;

  fx_update_datapath_edit u_leaf_edit (
      .entries    (cache_upd_rsp.node.entries),
      .fill       (response_header.fill),
      .edit       (response_remove ? EditLeafRemove : EditLeafPut),
      .key        (slot_edit_key[response_slot]),
      .value      (slot_edit_value[response_slot]),
      .index      ('0),
      .index_count('0),
      .child_key  ('0),
      .child_id   ('0),
      .child_count('0),
      .edited     (response_edited),
      .edited_fill(response_fill),
      .found      (response_found),
      .found_value(response_found_value)
  );

  always_comb begin
    response_node.entries = response_edited[NodeEntries-1:0];
    response_node.header = fx_update_header(
      response_header.low_fence,
      response_header.flags.low_inf,
      response_header.high_fence,
      response_header.flags.high_inf,
      response_header.right,
      response_header.level,
      response_fill,
      response_header.tree,
      1'b0
    );
    response_node.header.count = CountWidth'(response_fill);
    response_node = fx_update_trim(response_node);
  end

  // The register takes a new leaf unless an accepted edit is still left in it
  // after this cycle
  assign edit_fire = candidate_q && slot_edit_go;
  assign holding = owned_q || edit_fire;
  assign owned_d = holding && !leaf_write_fire;
  assign leaf_free = !owned_d;
  assign capture = cache_upd_rsp_valid && is_update && slot_edit_wait[response_slot] &&
      (cache_upd_rsp.outcome == RspHit) && leaf_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= 1'b0;
      found_q     <= 1'b0;
      owned_q     <= 1'b0;
      leaf_slot_q <= '0;
      leaf_id_q   <= '0;
    end else begin
      candidate_q <= capture;
      if (capture) found_q <= response_found;
      owned_q <= owned_d;
      if (capture) leaf_slot_q <= response_slot;
      if (edit_fire) leaf_id_q <= slot_edit_leaf[leaf_slot_q];
    end
  end

  always_ff @(posedge clk) begin
    if (capture) leaf_image_q <= response_node;
  end

  // An edit offered in the cycle after its response is taken or dropped, and a
  // dropped one reads the leaf again
  assign edit_slot_accepted = edit_fire;

  // The key's presence in a captured leaf must match pass one, which the key hazard keeps
  assign edit_slot_presence_bad = candidate_q && (found_q != slot_edit_expect_found[leaf_slot_q]);

  // Node datapath of the structural engine
  fx_update_datapath u_datapath (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_dp_cmd_valid   (mod_edit_cmd_valid),
      .ctrl_dp_cmd         (mod_edit_cmd),
      .dp_ctrl_cmd_ready   (edit_mod_cmd_ready),
      .dp_ctrl_result_valid(edit_mod_result_valid),
      .dp_ctrl_result_next (edit_mod_result_next),
      .dp_ctrl_first_final (edit_mod_first_final),
      .dp_ctrl_result      (edit_mod_result),
      .ctrl_dp_result_ready(mod_edit_result_ready)
  );

  // Leaf writes go ahead of structural writes, except one already offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod_waiting_q <= 1'b0;
    end else begin
      mod_waiting_q <= mod_edit_write_valid && !leaf_port && !cache_upd_write_ready;
    end
  end

  // An accepted edit can be written in the cycle it is accepted
  assign leaf_port = holding && !mod_waiting_q;
  assign leaf_write_fire = leaf_port && cache_upd_write_ready;
  assign upd_cache_write_valid = leaf_port || mod_edit_write_valid;
  always_comb begin
    upd_cache_write = mod_edit_write;
    if (leaf_port) begin
      upd_cache_write.id   = owned_q ? leaf_id_q : slot_edit_leaf[leaf_slot_q];
      upd_cache_write.node = leaf_image_q;
    end
  end
  assign edit_mod_write_ready = cache_upd_write_ready && !leaf_port;

  // The tree of a leaf comes from its own header
  logic unused_tree;
  assign unused_tree = ^slot_edit_tree;

  assign edit_slot_done_valid = leaf_write_fire;
  assign edit_slot_done_slot = leaf_slot_q;

endmodule
