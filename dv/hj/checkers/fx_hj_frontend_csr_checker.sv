// Interrupt status checks of the register block
module fx_hj_frontend_csr_checker #(
    parameter int unsigned IntBits = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [IntBits-1:0] int_set,
    input logic [IntBits-1:0] int_clear,
    input logic [IntBits-1:0] int_status_q
);

  // A bit set by the engine in the cycle of its write-1-to-clear stays set
  for (genvar bit_index = 0; bit_index < IntBits; bit_index++) begin : g_bit
    assert_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        int_set[bit_index] |=> int_status_q[bit_index]);
    assert_clear_takes :
    assert property (@(posedge clk) disable iff (!rst_n)
        int_clear[bit_index] && !int_set[bit_index] |=> !int_status_q[bit_index]);
    cover_clear_meets_set :
    cover property (@(posedge clk) disable iff (!rst_n) int_set[bit_index] && int_clear[bit_index]);
  end

endmodule

bind fx_hj_frontend_csr fx_hj_frontend_csr_checker #(
    .IntBits(IntBits)
) u_csr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .int_set     (int_set),
    .int_clear   (int_clear),
    .int_status_q(int_status_q)
);
