// Leaf edits that change no structure, and the node datapath that they share
// with the structural engine. The leaf image of a slot goes from its read
// response through one register into the datapath, so edits of different
// slots overlap one per cycle. The read is either the leaf visit of the
// descent or a read of the latched leaf. Edit commands take the datapath
// ahead of the structural engine, and the result at the datapath output owns
// the node write port.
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
    input  logic         [    Slots-1:0][TreeIdWidth-1:0] slot_edit_tree,
    input  logic         [    Slots-1:0][   KeyWidth-1:0] slot_edit_key,
    input  logic         [    Slots-1:0][ ValueWidth-1:0] slot_edit_value,
    input  logic         [    Slots-1:0][NodeIdWidth-1:0] slot_edit_leaf,
    output logic                                          edit_slot_accepted,
    output logic                                          edit_slot_done_valid,
    output logic         [SlotWidth-1:0]                  edit_slot_done_slot,

    // Datapath port of the structural engine
    input  logic              mod_edit_cmd_valid,
    input  fx_update_cmd_t    mod_edit_cmd,
    output logic              edit_mod_cmd_ready,
    output logic              edit_mod_result_valid,
    output fx_update_result_t edit_mod_result,
    input  logic              mod_edit_result_ready,
    input  logic              mod_edit_write_valid,
    input  fx_node_write_t    mod_edit_write,
    output logic              edit_mod_write_ready,

    output logic           upd_cache_write_valid,
    output fx_node_write_t upd_cache_write,
    input  logic           cache_upd_write_ready
);

  logic                              image_valid_q;
  logic              [SlotWidth-1:0] image_slot_q;
  fx_node_t                          image_q;
  logic              [    Slots-1:0] flight_q;

  logic                              is_update;
  logic              [SlotWidth-1:0] response_slot;
  logic                              capture;
  fx_update_cmd_t                    edit_cmd;
  logic                              edit_offer;
  logic                              edit_fire;
  logic              [    Slots-1:0] edit_fire_onehot;
  logic              [    Slots-1:0] edit_done_onehot;

  fx_update_cmd_t                    dp_cmd;
  logic                              dp_cmd_valid;
  logic                              dp_cmd_ready;
  logic                              dp_result_valid;
  fx_update_result_t                 dp_result;
  logic                              dp_result_ready;
  logic                              edit_result;
  logic                              edit_write;

  // Leaf image capture
  assign is_update = cache_upd_rsp.requester[RequesterWidth-1:SlotWidth] ==
      (RequesterWidth - SlotWidth)'(RequesterUpdateBase >> SlotWidth);
  assign response_slot = cache_upd_rsp.requester[SlotWidth-1:0];
  assign capture = cache_upd_rsp_valid && is_update && slot_edit_wait[response_slot] &&
      (cache_upd_rsp.outcome == RspHit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_valid_q <= 1'b0;
      image_slot_q  <= '0;
    end else begin
      image_valid_q <= capture;
      if (capture) image_slot_q <= response_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) image_q <= cache_upd_rsp.node;
  end

  // Edit command, offered once in the cycle after the read response
  always_comb begin
    edit_cmd.op = '0;
    edit_cmd.op.slot = SlotIdWidth'(image_slot_q);
    edit_cmd.op.edit = slot_edit_remove[image_slot_q] ? EditLeafRemove : EditLeafPut;
    edit_cmd.op.step = StepNone;
    edit_cmd.op.parent_mode = ParentNone;
    edit_cmd.op.tree = slot_edit_tree[image_slot_q];
    edit_cmd.op.key = slot_edit_key[image_slot_q];
    edit_cmd.op.value = slot_edit_value[image_slot_q];
    edit_cmd.op.node_id = slot_edit_leaf[image_slot_q];
    edit_cmd.node = image_q;
    edit_cmd.sibling = '0;
    edit_cmd.parent = '0;
  end

  // An edit that finds the datapath stalled is dropped, and its slot reads the leaf again
  assign edit_offer = image_valid_q && slot_edit_go;
  assign edit_fire = edit_offer && dp_cmd_ready;
  assign edit_slot_accepted = edit_fire;
  assign edit_mod_cmd_ready = dp_cmd_ready && !edit_offer;
  assign dp_cmd_valid = edit_offer || mod_edit_cmd_valid;
  assign dp_cmd = edit_offer ? edit_cmd : mod_edit_cmd;

  fx_update_datapath u_datapath (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_dp_cmd_valid   (dp_cmd_valid),
      .ctrl_dp_cmd         (dp_cmd),
      .dp_ctrl_cmd_ready   (dp_cmd_ready),
      .dp_ctrl_result_valid(dp_result_valid),
      .dp_ctrl_result      (dp_result),
      .ctrl_dp_result_ready(dp_result_ready)
  );

  // Slots with an edit in the datapath
  assign edit_result = dp_result_valid && flight_q[SlotWidth'(dp_result.slot)];
  assign edit_write = edit_result && dp_result.images[ImageFirst].write;
  assign edit_fire_onehot = edit_fire ? (Slots'(1) << image_slot_q) : '0;
  assign edit_done_onehot = (edit_result && dp_result_ready) ?
      (Slots'(1) << SlotWidth'(dp_result.slot)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= (flight_q & ~edit_done_onehot) | edit_fire_onehot;
    end
  end

  // Results and writes
  assign edit_mod_result_valid = dp_result_valid && !edit_result;
  assign edit_mod_result = dp_result;
  assign dp_result_ready = edit_result ? (!edit_write || cache_upd_write_ready) :
      mod_edit_result_ready;

  assign upd_cache_write_valid = edit_write || mod_edit_write_valid;
  always_comb begin
    upd_cache_write = mod_edit_write;
    if (edit_result) begin
      upd_cache_write.id   = dp_result.images[ImageFirst].id;
      upd_cache_write.node = dp_result.images[ImageFirst].node;
    end
  end
  assign edit_mod_write_ready = cache_upd_write_ready && !edit_result;

  assign edit_slot_done_valid = edit_result && dp_result_ready;
  assign edit_slot_done_slot  = SlotWidth'(dp_result.slot);

endmodule
