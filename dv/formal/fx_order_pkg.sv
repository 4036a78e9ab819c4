// Conflict rule of the ordering section of the interface specification,
// written apart from the dispatcher's own compare for its checkers
package fx_order_pkg;
  import fx_pkg::*;

  // Class of one named tree, as the ordering rules of the interface define it
  typedef enum logic [2:0] {
    UseNone,
    UsePointRead,
    UsePointWrite,
    UseTreeRead,
    UseTreeWrite
  } use_e;

  typedef struct packed {
    use_e use_a;
    use_e use_b;
    use_e use_out;
    logic [TreeIdWidth-1:0] tree_a;
    logic [TreeIdWidth-1:0] tree_b;
    logic [TreeIdWidth-1:0] tree_out;
    logic [KeyWidth-1:0] key;
  } access_t;

  function automatic access_t access_of(input fx_op_t op);
    access_t access;
    access.use_a = UseNone;
    access.use_b = UseNone;
    access.use_out = UseNone;
    access.tree_a = op.tree_a;
    access.tree_b = op.tree_b;
    access.tree_out = op.tree_out;
    access.key = op.key;
    if (!op.invalid) begin
      case (op.opcode)
        OpSearch: access.use_a = UsePointRead;
        OpInsert, OpDelete: access.use_a = UsePointWrite;
        OpPred, OpSucc, OpMin, OpMax, OpCount, OpScan: access.use_a = UseTreeRead;
        OpUnion, OpIntersect, OpDifference: begin
          access.use_a   = UseTreeRead;
          access.use_b   = UseTreeRead;
          access.use_out = UseTreeWrite;
        end
        default: access.use_a = UseNone;
      endcase
    end
    return access;
  endfunction

  function automatic logic uses_conflict(input use_e first, input use_e second,
                                         input logic same_key);
    logic first_writes;
    logic second_writes;
    first_writes  = (first == UsePointWrite) || (first == UseTreeWrite);
    second_writes = (second == UsePointWrite) || (second == UseTreeWrite);
    if ((first == UseNone) || (second == UseNone)) begin
      return 1'b0;
    end
    if ((first == UseTreeWrite) || (second == UseTreeWrite)) begin
      return 1'b1;
    end
    if ((first == UseTreeRead) || (second == UseTreeRead)) begin
      return first_writes || second_writes;
    end
    return same_key && (first_writes || second_writes);
  endfunction

  function automatic logic accesses_conflict(input access_t first, input access_t second);
    use_e first_use[3];
    use_e second_use[3];
    logic [TreeIdWidth-1:0] first_tree[3];
    logic [TreeIdWidth-1:0] second_tree[3];
    logic conflict;
    first_use = '{first.use_a, first.use_b, first.use_out};
    second_use = '{second.use_a, second.use_b, second.use_out};
    first_tree = '{first.tree_a, first.tree_b, first.tree_out};
    second_tree = '{second.tree_a, second.tree_b, second.tree_out};
    conflict = 1'b0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        if ((first_tree[i] == second_tree[j]) && uses_conflict(
                first_use[i], second_use[j], first.key == second.key
            )) begin
          conflict = 1'b1;
        end
      end
    end
    return conflict;
  endfunction

endpackage
