// ============================================================================
// bng_cover_crc.sv : path flag cover points of the distributed CRC
// ============================================================================

module bng_cover_crc
  import bng_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     sel_valid_i,
    input logic [L-1:0]             sel_active_i,
    input logic [L-1:0][SLOT_W-1:0] sel_parent_i,
    input logic [L-1:0]             flag_i,
    input logic                     all_flagged_i
);

  logic flagged_survives;
  logic clean_survives;

  always_comb begin
    flagged_survives = 1'b0;
    clean_survives   = 1'b0;
    for (int i = 0; i < L; i++) begin
      if (sel_active_i[i] && flag_i[sel_parent_i[i]]) flagged_survives = 1'b1;
      if (sel_active_i[i] && !flag_i[sel_parent_i[i]]) clean_survives = 1'b1;
    end
  end

  FlaggedPathCompetes :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sel_valid_i && flagged_survives && clean_survives);

  AllPathsFlagged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) all_flagged_i);

endmodule
