// ============================================================================
// bng_fv_list_model.sv : list handshake as the leaf sees it
// ============================================================================

// A SELECT is broadcast two cycles after it is accepted, a chained SELECT is
// ready only in the broadcast cycle, and every other operation is ready while
// no round is in flight. Survivors and metrics are left free by the harness.
module bng_fv_list_model
  import bng_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      dec_start_i,
    input  logic      req_valid_i,
    input  list_req_t req_i,
    output logic      req_ready_o,
    output logic      sel_valid_o,
    output logic      busy_o,
    output logic      first_o,
    output logic      chained_o,
    output logic      select_go_o
);

  logic busy_q;
  logic first_q;
  logic second_q;

  assign chained_o   = req_i.chain && (req_i.op == LIST_OP_SELECT);
  assign req_ready_o = chained_o ? second_q : !busy_q;
  assign select_go_o = req_valid_i && req_ready_o && (req_i.op == LIST_OP_SELECT);
  assign sel_valid_o = second_q;
  assign busy_o      = busy_q;
  assign first_o     = first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      first_q  <= select_go_o;
      second_q <= first_q;
      if (dec_start_i) begin
        busy_q <= 1'b0;
      end else if (select_go_o) begin
        busy_q <= 1'b1;
      end else if (second_q) begin
        busy_q <= 1'b0;
      end
    end
  end

endmodule
