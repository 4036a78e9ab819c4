// Hazard records and compare functions of the dispatcher
package fx_dispatch_pkg;
  import fx_pkg::*;

  // Hazard entry, one class per named tree
  typedef struct packed {
    fx_class_e class_a;
    fx_class_e class_b;
    fx_class_e class_out;
    logic [TreeIdWidth-1:0] tree_a;
    logic [TreeIdWidth-1:0] tree_b;
    logic [TreeIdWidth-1:0] tree_out;
  } fx_hazard_t;

  // Result of a context, from the engine that finished it
  typedef struct packed {
    fx_status_e status;
    logic changed;
    logic replaced;
    logic [KeyWidth-1:0] key;
    logic [ValueWidth-1:0] value;
  } fx_result_entry_t;

  // Op fields that only the engines read, kept in the start ports' RAMs
  typedef struct packed {
    logic [KeyWidth-1:0] upper_key;
    logic [ValueWidth-1:0] value;
    logic [AxiAddrWidth-1:0] out_addr;
    logic [31:0] max_count;
  } fx_op_data_t;

  // Op fields kept in flops for the start payloads and the retire record
  typedef struct packed {
    logic [RingIdWidth-1:0] ring;
    logic [TagWidth-1:0] tag;
    logic [7:0] opcode;
    logic result_write;
    logic [ResultIdxWidth-1:0] result_index;
  } fx_op_info_t;

  // Lookup result that the update start carries
  typedef struct packed {
    logic found;
    logic [ValueWidth-1:0] value;
  } fx_lookup_t;

  function automatic fx_hazard_t fx_hazard_of(
      input logic invalid, input logic [7:0] opcode, input logic [TreeIdWidth-1:0] tree_a,
      input logic [TreeIdWidth-1:0] tree_b, input logic [TreeIdWidth-1:0] tree_out);
    fx_hazard_t hazard;
    hazard.tree_a = tree_a;
    hazard.tree_b = tree_b;
    hazard.tree_out = tree_out;
    hazard.class_a = ClassNone;
    hazard.class_b = ClassNone;
    hazard.class_out = ClassNone;
    if (!invalid) begin
      hazard.class_a = fx_class_a(opcode);
      if (fx_is_set_op(opcode)) begin
        hazard.class_b   = ClassTreeRead;
        hazard.class_out = ClassTreeWrite;
      end
    end
    return hazard;
  endfunction

  function automatic logic fx_class_writes(input fx_class_e op_class);
    return (op_class == ClassPointWrite) || (op_class == ClassTreeWrite);
  endfunction

  // Conflict of two classes on one tree
  function automatic logic fx_class_conflict(input fx_class_e first, input fx_class_e second,
                                             input logic key_equal);
    logic conflict;
    conflict = 1'b0;
    if ((first != ClassNone) && (second != ClassNone)) begin
      if ((first == ClassTreeWrite) || (second == ClassTreeWrite)) begin
        conflict = 1'b1;
      end else if ((first == ClassTreeRead) || (second == ClassTreeRead)) begin
        conflict = fx_class_writes(first) || fx_class_writes(second);
      end else begin
        conflict = key_equal && (fx_class_writes(first) || fx_class_writes(second));
      end
    end
    return conflict;
  endfunction

  function automatic logic fx_hazard_conflict(input fx_hazard_t first, input fx_hazard_t second,
                                              input logic key_equal);
    logic conflict;
    fx_class_e first_class[3];
    fx_class_e second_class[3];
    logic [TreeIdWidth-1:0] first_tree[3];
    logic [TreeIdWidth-1:0] second_tree[3];
    first_class = '{first.class_a, first.class_b, first.class_out};
    second_class = '{second.class_a, second.class_b, second.class_out};
    first_tree = '{first.tree_a, first.tree_b, first.tree_out};
    second_tree = '{second.tree_a, second.tree_b, second.tree_out};
    conflict = 1'b0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        if (first_tree[i] == second_tree[j]) begin
          conflict |= fx_class_conflict(first_class[i], second_class[j], key_equal);
        end
      end
    end
    return conflict;
  endfunction

endpackage
