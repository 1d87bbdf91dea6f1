// ============================================================================
// bng_fv_sched_enum.sv : job offer contract of the ue enumerator
// ============================================================================

`include "bng_fv.svh"

// A job is offered only while its occasion issues, into a free output, and
// carries that occasion and its buffer. An offered job stays valid and stable
// until accepted. The ownership proof assumes this contract (Assume = 1), and
// the enumerator proof and every simulation check it.
module bng_fv_sched_enum
  import bng_pkg::*;
#(
    parameter bit Assume = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             issue_i,
    input logic             flush_i,
    input logic [OCC_W-1:0] run_occasion_i,
    input logic             run_buffer_i,
    input logic             job_valid_o,
    input job_t             job_o,
    input logic             job_ready_i,
    input logic             offer_o,
    input logic             remaining_o
);

  logic offer_ok;
  logic free_ok;

  assign offer_ok = !offer_o || (issue_i && !flush_i && remaining_o);
  assign free_ok  = !offer_o || !job_valid_o || job_ready_i;

`ifdef BNG_FORMAL
  logic             prev_offer_q;
  logic             prev_held_q;
  job_t             prev_job_q;
  logic [OCC_W-1:0] prev_occasion_q;
  logic             prev_buffer_q;
  logic             valid_ok;
  logic             held_ok;
  logic             run_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_offer_q <= 1'b0;
      prev_held_q  <= 1'b0;
    end else begin
      prev_offer_q <= offer_o;
      prev_held_q  <= job_valid_o && !job_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_job_q      <= job_o;
    prev_occasion_q <= run_occasion_i;
    prev_buffer_q   <= run_buffer_i;
  end

  assign valid_ok = job_valid_o == (prev_offer_q || prev_held_q);
  assign held_ok = !prev_held_q || job_o == prev_job_q;
  assign run_ok   = !prev_offer_q || (job_o.occasion == prev_occasion_q &&
                                      job_o.buffer == prev_buffer_q);

  if (Assume) begin : gen_assume
    OfferWhileIssuing :
    assume property (@(posedge clk_i) !rst_ni || offer_ok);
    OfferIntoFreeOutput :
    assume property (@(posedge clk_i) !rst_ni || free_ok);
    ValidFromOffer :
    assume property (@(posedge clk_i) !rst_ni || valid_ok);
    HeldUntilAccepted :
    assume property (@(posedge clk_i) !rst_ni || held_ok);
    JobOfRunningOccasion :
    assume property (@(posedge clk_i) !rst_ni || run_ok);
  end else begin : gen_assert
    OfferWhileIssuing :
    assert property (@(posedge clk_i) !rst_ni || offer_ok);
    OfferIntoFreeOutput :
    assert property (@(posedge clk_i) !rst_ni || free_ok);
    ValidFromOffer :
    assert property (@(posedge clk_i) !rst_ni || valid_ok);
    HeldUntilAccepted :
    assert property (@(posedge clk_i) !rst_ni || held_ok);
    JobOfRunningOccasion :
    assert property (@(posedge clk_i) !rst_ni || run_ok);
  end
`else
  OfferWhileIssuing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_ok)
  else $error("%m: OfferWhileIssuing failed");
  OfferIntoFreeOutput :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_ok)
  else $error("%m: OfferIntoFreeOutput failed");
  ValidFromOffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_o |=> job_valid_o)
  else $error("%m: ValidFromOffer failed");
  ValidOnlyFromOffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!offer_o && !(job_valid_o && !job_ready_i)) |=> !job_valid_o)
  else $error("%m: ValidOnlyFromOffer failed");
  HeldUntilAccepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (job_valid_o && !job_ready_i) |=> job_valid_o && $stable(
      job_o
  ))
  else $error("%m: HeldUntilAccepted failed");
  JobOfRunningOccasion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_o |=> job_o.occasion == $past(
      run_occasion_i
  ) && job_o.buffer == $past(
      run_buffer_i
  ))
  else $error("%m: JobOfRunningOccasion failed");
  // Assume only selects the proof form
  logic unused_assume;
  assign unused_assume = Assume;
`endif

endmodule
