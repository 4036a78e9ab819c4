// Sum of two or more operands, modulo 2^Width. The operands are folded one by one
// through carry-save steps, so the last ones in the list reach the result
// through the fewest gates and should be the late arriving ones. A Kogge-Stone
// tree adds the final pair, because synthesis builds a plain sum as a ripple
// chain that does not fit the cycle behind an address or count input.
module fx_memory_sum #(
    parameter int unsigned Width = 48,
    parameter int unsigned Count = 2
) (
    input  logic [Width-1:0] operand[Count],
    output logic [Width-1:0] sum
);

  logic [Width-1:0] pair_sum;
  logic [Width-1:0] pair_carry;

  // Carry-save chain
  always_comb begin
    pair_sum   = operand[0];
    pair_carry = operand[1];
    for (int index = 2; index < Count; index++) begin
      logic [Width-1:0] majority;
      majority   = (pair_sum & pair_carry) | (pair_sum & operand[index]) |
          (pair_carry & operand[index]);
      pair_sum = pair_sum ^ pair_carry ^ operand[index];
      pair_carry = majority << 1;
    end
  end

  // Prefix adder
  always_comb begin
    logic [Width-1:0] generate_bits;
    logic [Width-1:0] propagate_bits;
    logic [Width-1:0] generate_next;
    logic [Width-1:0] propagate_next;
    generate_bits  = pair_sum & pair_carry;
    propagate_bits = pair_sum ^ pair_carry;
    for (int span = 1; span < Width; span = span * 2) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        if (bit_index >= span) begin
          generate_next[bit_index] = generate_bits[bit_index] |
              (propagate_bits[bit_index] & generate_bits[bit_index-span]);
          propagate_next[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
        end else begin
          generate_next[bit_index]  = generate_bits[bit_index];
          propagate_next[bit_index] = propagate_bits[bit_index];
        end
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    sum = pair_sum ^ pair_carry ^ {generate_bits[Width-2:0], 1'b0};
  end

endmodule
