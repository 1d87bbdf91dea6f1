// ============================================================================
// bng_cover_rntirec.sv : scan margin filter cover points
// ============================================================================

module bng_cover_rntirec (
    input logic clk_i,
    input logic rst_ni,
    input logic result_fire_i,
    input logic detected_i,
    input logic negative_i,
    input logic passed_i
);

  ScanReported :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_fire_i && passed_i);

  ScanBelowThreshold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_fire_i && detected_i && !passed_i);

  // The best unflagged path lies above a flagged one, and must not be reported
  ScanNegativeMargin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_fire_i && detected_i && negative_i);

endmodule
