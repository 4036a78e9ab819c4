// Count-adds owed after a structural change. Every level of the path that the
// change did not rewrite gets one, and a delete that cascades owes none until
// its last level.
module fx_update_modify_release
  import fx_pkg::*;
#(
    localparam int unsigned KindWidth = 2
) (
    input logic                   cascade,
    input logic [  MaxHeight-1:0] written,
    input logic [  KindWidth-1:0] kind,
    input logic [HeightWidth-1:0] height,

    output logic [MaxHeight-1:0] mod_slot_done_count
);

  localparam logic [KindWidth-1:0] KindOverwrite = 2'd0;

  always_comb begin
    for (int l = 0; l < MaxHeight; l++) begin
      mod_slot_done_count[l] = !cascade && (kind != KindOverwrite) &&
          (HeightWidth'(l) < height) && !written[l];
    end
  end

endmodule
