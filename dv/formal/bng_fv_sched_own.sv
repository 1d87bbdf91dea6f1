// ============================================================================
// bng_fv_sched_own.sv : CCE store buffer ownership in the scheduler
// ============================================================================

`include "bng_fv.svh"

// A buffer is taken only by an occasion start decided on it, stays owned
// while that start takes effect, while its occasion issues, while rate
// recovery offers or reads a job of it and while it is held after a SCAN_LIMIT
// end, and is released in the cycle after the last of these ends. The hold is
// followed here from its rules, so the scheduler's own hold flag is used only
// by a proof helper.
module bng_fv_sched_own
  import bng_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            go_i,
    input logic                            go_buffer_i,
    input logic                            go_reuse_i,
    input logic                            abort_i,
    input logic [ NUM_BUFS-1:0]            discard_i,
    input logic                            go_full_o,
    input logic [ NUM_BUFS-1:0]            owned_o,
    input logic [ NUM_BUFS-1:0]            valid_i,
    input logic [ NUM_BUFS-1:0]            filling_i,
    input logic [ NUM_BUFS-1:0]            fill_start_i,
    input logic                            job_valid_o,
    input logic                            job_buffer,
    input logic                            job_ready_i,
    input logic [ NUM_BUFS-1:0]            rr_reading_i,
    input logic                            rr_idle_i,
    input logic [NUM_CORES-1:0]            result_valid_i,
    input logic [NUM_CORES-1:0]            result_ready_i,
    input logic [NUM_CORES-1:0][OCC_W-1:0] result_occasion,

    // Occasion state, named in the specification as the running occasion
    input logic                start_d,
    input logic                start,
    input logic                pend_valid_q,
    input logic                pend_buffer_q,
    input logic                pend_reuse_q,
    input logic                run_valid_q,
    input logic                limit_end,
    input logic                run_buffer_q,
    input logic [NUM_BUFS-1:0] held_q,
    input logic [   OCC_W-1:0] head_occ,
    input logic [         3:0] outstanding_q,
    input logic                enum_offer,

    // End-record state, for the issue helpers only
    input logic             issue,
    input logic             end_valid_o,
    input logic [OCC_W-1:0] occasion_o,
    input logic [OCC_W-1:0] run_occ_q,
    input logic [      3:0] open_q,
    input logic             drain_valid_q,
    input logic [OCC_W-1:0] drain_occ_q,
    input logic [      7:0] end_full
);

  `BNG_FV_START_IN_RESET

  // ==========================================================================
  // Per-buffer events and their previous cycle
  // ==========================================================================

  logic [NUM_BUFS-1:0] start_on;
  logic [NUM_BUFS-1:0] starting_on;
  logic [NUM_BUFS-1:0] running_on;
  logic [NUM_BUFS-1:0] offered_on;
  logic [NUM_BUFS-1:0] accepted_on;
  logic [NUM_BUFS-1:0] unclaimed;
  logic [NUM_BUFS-1:0] limit_on;
  logic [NUM_BUFS-1:0] fresh_go_on;
  logic [NUM_BUFS-1:0] hold_next;
  logic [NUM_BUFS-1:0] hold_q;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BUFS; b++) begin
      start_on[b]    = start_d && pend_buffer_q == 1'(b);
      starting_on[b] = start && pend_buffer_q == 1'(b);
      running_on[b]  = run_valid_q && run_buffer_q == 1'(b);
      offered_on[b]  = job_valid_o && job_buffer == 1'(b);
      accepted_on[b] = offered_on[b] && job_ready_i;
      unclaimed[b]   = !start_on[b] && !starting_on[b] && !running_on[b] && !offered_on[b] &&
                       rr_idle_i && !hold_q[b];
    end
  end

  // ==========================================================================
  // Hold after a SCAN_LIMIT end
  // ==========================================================================

  // The hold begins when an occasion on the buffer ends with SCAN_LIMIT, and
  // ends when an occasion starts on the buffer, at a DISCARD of it, or once a
  // GO without REUSE for it is pending, which also keeps a hold from beginning.
  always_comb begin
    for (int unsigned b = 0; b < NUM_BUFS; b++) begin
      limit_on[b] = limit_end && run_buffer_q == 1'(b);
      if (go_i) begin
        fresh_go_on[b] = !go_reuse_i && go_buffer_i == 1'(b);
      end else begin
        fresh_go_on[b] = pend_valid_q && !abort_i && !start_d && !pend_reuse_q &&
                         pend_buffer_q == 1'(b);
      end
      hold_next[b] = (hold_q[b] || limit_on[b]) && !starting_on[b] && !discard_i[b] &&
                     !fresh_go_on[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_next;
    end
  end

`ifdef BNG_FORMAL
  logic [NUM_BUFS-1:0] prev_owned_q;
  logic [NUM_BUFS-1:0] prev_start_q;
  logic [NUM_BUFS-1:0] prev_reading_q;
  logic [NUM_BUFS-1:0] prev_accepted_q;
  logic [NUM_BUFS-1:0] prev_unclaimed_q;
  logic                prev_go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_owned_q     <= '0;
      prev_start_q     <= '0;
      prev_reading_q   <= '0;
      prev_accepted_q  <= '0;
      prev_unclaimed_q <= '0;
      prev_go_q        <= 1'b0;
    end else begin
      prev_owned_q     <= owned_o;
      prev_start_q     <= start_on;
      prev_reading_q   <= rr_reading_i;
      prev_accepted_q  <= accepted_on;
      prev_unclaimed_q <= unclaimed;
      prev_go_q        <= go_i;
    end
  end
`endif

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Register file: GO writes at least two cycles apart, never refused, never
  // with ABORT. Rate recovery: a buffer is read from the cycle after a job for
  // it is accepted. Cores: only jobs of the head occasion report, and never
  // more than were issued.
  logic [NUM_CORES-1:0] report_of_head;
  logic [          2:0] reports;

  always_comb begin
    reports = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      report_of_head[core] = !(result_valid_i[core] && result_ready_i[core]) ||
                             result_occasion[core] == head_occ;
      reports += 3'(result_valid_i[core] && result_ready_i[core]);
    end
  end

`ifdef BNG_FORMAL
  GoApart :
  assume property (@(posedge clk_i) !rst_ni || !go_i || !prev_go_q);
  GoNotRefused :
  assume property (@(posedge clk_i) !rst_ni || !go_i || !go_full_o);
  GoNotWithAbort :
  assume property (@(posedge clk_i) !rst_ni || !go_i || !abort_i);
  ReadAfterAccept :
  assume property (@(posedge clk_i) !rst_ni || &(~rr_reading_i | prev_reading_q | prev_accepted_q));
  IdleNotReading :
  assume property (@(posedge clk_i) !rst_ni || !rr_idle_i || rr_reading_i == '0);
  ReportsOfHead :
  assume property (@(posedge clk_i) !rst_ni || &report_of_head);
  ReportsIssued :
  assume property (@(posedge clk_i) !rst_ni || 5'(reports) <= 5'(outstanding_q) + 5'(enum_offer));
`else
  GoApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_i |=> !go_i)
  else $error("%m: GoApart failed");
  GoNotRefused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_i |-> !go_full_o)
  else $error("%m: GoNotRefused failed");
  GoNotWithAbort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_i |-> !abort_i)
  else $error("%m: GoNotWithAbort failed");
  for (genvar b = 0; b < NUM_BUFS; b++) begin : gen_environment
    ReadAfterAccept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (rr_reading_i[b] && !$past(
        rr_reading_i[b]
    )) |-> $past(
        accepted_on[b]
    ))
    else $error("%m: ReadAfterAccept failed");
  end
  IdleNotReading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rr_idle_i |-> rr_reading_i == '0)
  else $error("%m: IdleNotReading failed");
  ReportsOfHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &report_of_head)
  else $error("%m: ReportsOfHead failed");
  ReportsIssued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   5'(reports) <= 5'(outstanding_q) + 5'(enum_offer))
  else $error("%m: ReportsIssued failed");
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  // End slots of occasions past the last GO are empty
  logic [7:0] full_open;

  always_comb begin
    for (int unsigned i = 0; i < 8; i++) begin
      full_open[i] = 4'(i) < open_q || !end_full[3'(head_occ[2:0] + 3'(i))];
    end
  end

`ifdef BNG_FORMAL
  TakenOnlyAtStart :
  assert property (@(posedge clk_i) !rst_ni || &(~owned_o | prev_owned_q | prev_start_q));
  RunKeepsOwned :
  assert property (@(posedge clk_i) !rst_ni || &(~running_on | owned_o));
  OfferKeepsOwned :
  assert property (@(posedge clk_i) !rst_ni || &(~offered_on | owned_o));
  ReadKeepsOwned :
  assert property (@(posedge clk_i) !rst_ni || &(~rr_reading_i | owned_o));
  StartNotIntoFill :
  assert property (@(posedge clk_i) !rst_ni ||
                   &(~(start_on | starting_on) | ~(filling_i | fill_start_i)));
  ReleasedNextCycle :
  assert property (@(posedge clk_i) !rst_ni || &(~prev_unclaimed_q | ~owned_o));
  HeldKeepsOwned :
  assert property (@(posedge clk_i) !rst_ni || &(~hold_q | owned_o));
  HeldStaysEmpty :
  assert property (@(posedge clk_i) !rst_ni || &(~hold_q | ~valid_i));

  // The scheduler's hold flag follows the same rules, and a start consumes
  // the valid flag of its buffer, which induction needs
  HelperHold :
  assert property (@(posedge clk_i) !rst_ni || held_q == hold_q);
  HelperStartConsumesValid :
  assert property (@(posedge clk_i) !rst_ni || &(~(starting_on | running_on) | ~valid_i));

  // The record of an issuing occasion is not yet written, and a pending GO
  // has a later number than the running occasion, which IssueHeld needs
  HelperIssueUnwritten :
  assert property (@(posedge clk_i) !rst_ni || !issue || !end_valid_o);
  HelperPendingAfterRun :
  assert property (@(posedge clk_i) !rst_ni || !pend_valid_q || !run_valid_q ||
                   occasion_o != run_occ_q);
  HelperOpenCount :
  assert property (@(posedge clk_i) !rst_ni || OCC_W'(open_q) == occasion_o - head_occ + OCC_W'(1));
  HelperRunOpen :
  assert property (@(posedge clk_i) !rst_ni || !run_valid_q ||
                   run_occ_q - head_occ < OCC_W'(open_q));
  HelperRunUnwritten :
  assert property (@(posedge clk_i) !rst_ni || !run_valid_q || !end_full[run_occ_q[2:0]]);
  HelperPendingUnwritten :
  assert property (@(posedge clk_i) !rst_ni || !(pend_valid_q || start) ||
                   !end_full[occasion_o[2:0]]);
  HelperFullOpen :
  assert property (@(posedge clk_i) !rst_ni || &full_open);
  HelperDrainAtHead :
  assert property (@(posedge clk_i) !rst_ni || !drain_valid_q ||
                   (drain_occ_q == head_occ && !end_valid_o && open_q != '0));
  HelperOpenRange :
  assert property (@(posedge clk_i) !rst_ni || (open_q < 4'd7 || (open_q == 4'd7 && go_full_o)));
  HelperStartAlone :
  assert property (@(posedge clk_i) !rst_ni || !start || !pend_valid_q);
  HelperDrainFirst :
  assert property (@(posedge clk_i) !rst_ni || !drain_valid_q ||
                   ((!run_valid_q || run_occ_q != drain_occ_q) &&
                    (!(pend_valid_q || start) || occasion_o != drain_occ_q)));
  HelperPendingOpen :
  assert property (@(posedge clk_i) !rst_ni || !(pend_valid_q || start) || open_q != '0);
`else
  for (genvar b = 0; b < NUM_BUFS; b++) begin : gen_properties
    TakenOnlyAtStart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (owned_o[b] && !$past(
        owned_o[b]
    )) |-> $past(
        start_on[b]
    ))
    else $error("%m: TakenOnlyAtStart failed");
    RunKeepsOwned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) running_on[b] |-> owned_o[b])
    else $error("%m: RunKeepsOwned failed");
    OfferKeepsOwned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) offered_on[b] |-> owned_o[b])
    else $error("%m: OfferKeepsOwned failed");
    ReadKeepsOwned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rr_reading_i[b] |-> owned_o[b])
    else $error("%m: ReadKeepsOwned failed");
    StartNotIntoFill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (start_on[b] || starting_on[b]) |-> !filling_i[b] && !fill_start_i[b])
    else $error("%m: StartNotIntoFill failed");
    ReleasedNextCycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unclaimed[b] |=> !owned_o[b])
    else $error("%m: ReleasedNextCycle failed");
    HeldKeepsOwned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q[b] |-> owned_o[b])
    else $error("%m: HeldKeepsOwned failed");
    HeldStaysEmpty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q[b] |-> !valid_i[b])
    else $error("%m: HeldStaysEmpty failed");
  end
  HelperHold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == hold_q)
  else $error("%m: HelperHold failed");
  HelperStartConsumesValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((starting_on | running_on) & valid_i) == '0)
  else $error("%m: HelperStartConsumesValid failed");
  HelperIssueUnwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !end_valid_o)
  else $error("%m: HelperIssueUnwritten failed");
  HelperPendingAfterRun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pend_valid_q && run_valid_q) |-> occasion_o != run_occ_q)
  else $error("%m: HelperPendingAfterRun failed");
  HelperOpenCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   OCC_W'(open_q) == occasion_o - head_occ + OCC_W'(1))
  else $error("%m: HelperOpenCount failed");
  HelperRunOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_valid_q |-> run_occ_q - head_occ < OCC_W'(open_q))
  else $error("%m: HelperRunOpen failed");
  HelperRunUnwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_valid_q |-> !end_full[run_occ_q[2:0]])
  else $error("%m: HelperRunUnwritten failed");
  HelperPendingUnwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pend_valid_q || start) |-> !end_full[occasion_o[2:0]])
  else $error("%m: HelperPendingUnwritten failed");
  HelperFullOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &full_open)
  else $error("%m: HelperFullOpen failed");
  HelperDrainAtHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_valid_q |-> drain_occ_q == head_occ && !end_valid_o && open_q != '0)
  else $error("%m: HelperDrainAtHead failed");
  HelperOpenRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_q < 4'd7 || (open_q == 4'd7 && go_full_o))
  else $error("%m: HelperOpenRange failed");
  HelperStartAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !pend_valid_q)
  else $error("%m: HelperStartAlone failed");
  HelperDrainFirst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drain_valid_q |-> (!run_valid_q || run_occ_q != drain_occ_q) &&
                   (!(pend_valid_q || start) || occasion_o != drain_occ_q))
  else $error("%m: HelperDrainFirst failed");
  HelperPendingOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pend_valid_q || start) |-> open_q != '0)
  else $error("%m: HelperPendingOpen failed");
`endif

endmodule
