// ============================================================================
// bng_fv_sched_enum.sv : job offer contract of the ue enumerator
// ============================================================================

`include "bng_fv.svh"

// A job is offered only while its occasion issues, into a free output, and
// carries that occasion and its buffer. An offered job stays valid and stable
// until accepted. The ownership proofs assume this contract (Assume = 1), and
// the enumerator proof and every simulation check it.
//
// The enumerator in turn relies on the scheduler: a start comes only while
// nothing issues or with a flush, and an occasion that issues with jobs left
// keeps issuing until it is flushed. The enumerator proof (BNG_FV_ENUM_ALONE)
// assumes these two rules, and the ownership proofs and every simulation
// check them on the scheduler (CheckEnv). The scan build ends an occasion at
// the 96th decode with jobs left, so the second rule (HeldRule) does not
// apply to it.
module bng_fv_sched_enum
  import bng_pkg::*;
#(
    parameter bit Assume   = 1'b0,
    parameter bit CheckEnv = 1'b1,
    parameter bit HeldRule = 1'b1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             start_i,
    input logic             issue_i,
    input logic             flush_i,
    input logic [OCC_W-1:0] run_occasion_i,
    input logic             run_buffer_i,
    input logic             job_valid_o,
    input job_t             job_o,
    input logic             job_ready_i,
    input logic             offer_o,
    input logic             remaining_o,

    // Jobs picked and not yet offered, for the proof helper only
    input logic             pipe_busy
);

  `BNG_FV_START_IN_RESET

  logic offer_ok;
  logic free_ok;

  logic issuing_q;
  logic start_ok;
  logic issue_ok;

  assign offer_ok = !offer_o || (issue_i && !flush_i && remaining_o);
  assign free_ok  = !offer_o || !job_valid_o || job_ready_i;
  assign start_ok = !start_i || flush_i || !issue_i;
  assign issue_ok = !HeldRule || !issuing_q || issue_i || flush_i;

  // Occasion issuing with jobs left in the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
    end else begin
      issuing_q <= issue_i && !flush_i && remaining_o;
    end
  end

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
`ifdef BNG_FV_ENUM_ALONE
    if (CheckEnv) begin : gen_environment
      StartWhenIdle :
      assume property (@(posedge clk_i) !rst_ni || start_ok);
      IssueHeld :
      assume property (@(posedge clk_i) !rst_ni || issue_ok);

      // A picked job waits only while its occasion issues, which induction
      // needs
      HelperPipeIssuing :
      assert property (@(posedge clk_i) !rst_ni || !pipe_busy || issue_i || flush_i);
    end
`else
    // The scheduler's side of the pair, proved with the enumerator free
    // within its contract. Neither rule reads an enumerator output of the
    // current cycle.
    if (CheckEnv) begin : gen_environment
      StartWhenIdle :
      assert property (@(posedge clk_i) !rst_ni || start_ok);
      IssueHeld :
      assert property (@(posedge clk_i) !rst_ni || issue_ok);
    end
    logic unused_pipe;
    assign unused_pipe = pipe_busy;
`endif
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
  if (CheckEnv) begin : gen_environment
    StartWhenIdle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start_ok)
    else $error("%m: StartWhenIdle failed");
    IssueHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_ok)
    else $error("%m: IssueHeld failed");
    HelperPipeIssuing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_busy |-> issue_i || flush_i)
    else $error("%m: HelperPipeIssuing failed");
  end else begin : gen_no_environment
    logic unused_environment;
    assign unused_environment = ^{start_ok, issue_ok, pipe_busy};
  end
  // Assume only selects the proof form
  logic unused_assume;
  assign unused_assume = Assume;
`endif

endmodule
