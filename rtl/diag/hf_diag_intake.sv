// ----------------------------------------------------------------------------
// hf_diag_intake.sv : diagnosis event arbitration and normalization
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_diag_intake
  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_march_pkg::*;
  import hf_diag_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Bank event FIFOs
    input  logic        [NumBanks-1:0] bank_event_valid_i,
    input  bank_event_t [NumBanks-1:0] bank_event_i,
    output logic        [NumBanks-1:0] bank_event_ready_o,

    // Element reports and boot events
    input  logic         march_event_valid_i,
    input  march_event_t march_event_i,
    output logic         march_event_ready_o,

    // Remap completions
    input  logic      [NumBanks-1:0] rep_done_valid_i,
    input  rep_done_t [NumBanks-1:0] rep_done_i,
    output logic      [NumBanks-1:0] rep_done_ready_o,

    // Software allocation
    input  logic       alloc_valid_i,
    input  alloc_req_t alloc_i,
    output logic       alloc_ready_o,

    // Scrub findings
    input  logic         scrub_event_valid_i,
    input  scrub_event_t scrub_event_i,
    output logic         scrub_event_ready_o,

    // Room in the CAM for events that may need a new entry
    input logic room_i,
    input logic march_room_i,

    // Registered event for the lookup stage, with its log record
    output logic        event_valid_o,
    output diag_event_t event_o,
    output log_rec_t    event_log_o
);

  typedef logic [NumSources-1:0] source_vec_t;
  typedef logic [WaitW-1:0] wait_t;

  // ==========================================================================
  // Requests
  // ==========================================================================

  // A source offers while it holds an event, and requests while it may also
  // be taken. The March and software requests wait for room in the CAM.
  source_vec_t offer;
  source_vec_t request;
  source_vec_t urgent;

  always_comb begin
    offer                        = '0;
    offer[NumBanks-1:0]          = bank_event_valid_i;
    offer[SrcMarch]              = march_event_valid_i;
    offer[SrcDoneBase+:NumBanks] = rep_done_valid_i;
    offer[SrcAlloc]              = alloc_valid_i;
    offer[SrcScrub]              = scrub_event_valid_i;

    request                      = offer;
    request[SrcMarch]            = march_event_valid_i && march_room_i;
    request[SrcAlloc]            = alloc_valid_i && room_i;

    urgent                       = '0;
    for (int b = 0; b < NumBanks; b++) begin
      urgent[b] = bank_event_valid_i[b] && (bank_event_i[b].status == EccUncorr);
    end
    urgent[SrcScrub] = scrub_event_valid_i && (scrub_event_i.kind == ScrubUncorr);
  end

  // ==========================================================================
  // Wait counters
  // ==========================================================================

  // Cycles each source has requested without a grant, saturating at
  // OverdueAfter. A source held back for room keeps its count.
  wait_t       [NumSources-1:0] wait_q;
  source_vec_t                  overdue;
  source_vec_t                  grant;

  for (genvar s = 0; s < NumSources; s++) begin : g_wait
    assign overdue[s] = request[s] && (wait_q[s] == wait_t'(OverdueAfter));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[s] <= '0;
      end else if (!offer[s] || grant[s]) begin
        wait_q[s] <= '0;
      end else if (request[s] && (wait_q[s] != wait_t'(OverdueAfter))) begin
        wait_q[s] <= wait_q[s] + wait_t'(1);
      end
    end
  end

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // Three levels, each a round robin: overdue sources, then uncorrectable
  // events, then every request. Each pointer is a mask of the requesters
  // after the last grant of its level.
  function automatic source_vec_t round_robin(source_vec_t members, source_vec_t after);
    source_vec_t upper;
    upper = members & after;
    return (|upper) ? (upper & (~upper + 1'b1)) : (members & (~members + 1'b1));
  endfunction

  source_vec_t overdue_mask_d, overdue_mask_q;
  source_vec_t urgent_mask_d, urgent_mask_q;
  source_vec_t all_mask_d, all_mask_q;
  source_vec_t overdue_grant;
  source_vec_t urgent_grant;
  source_vec_t all_grant;
  logic        overdue_any;
  logic        urgent_any;

  // The March goes first among overdue sources, because the reports of a
  // diagnostic pair lie on the path of the repair bound. It is overdue at
  // most once in OverdueAfter + 1 cycles, so the others keep their bound.
  source_vec_t march_only;

  assign march_only    = source_vec_t'(1) << SrcMarch;
  assign overdue_any   = |overdue;
  assign urgent_any    = |urgent;
  assign overdue_grant = overdue[SrcMarch] ? march_only : round_robin(overdue, overdue_mask_q);
  assign urgent_grant  = round_robin(urgent, urgent_mask_q);
  assign all_grant     = round_robin(request, all_mask_q);

  always_comb begin
    overdue_mask_d = overdue_mask_q;
    urgent_mask_d  = urgent_mask_q;
    all_mask_d     = all_mask_q;
    if (overdue_any) begin
      grant = overdue_grant;
      if (!overdue[SrcMarch]) begin
        overdue_mask_d = ~((overdue_grant << 1) - 1'b1);
      end
    end else if (urgent_any) begin
      grant         = urgent_grant;
      urgent_mask_d = ~((urgent_grant << 1) - 1'b1);
    end else begin
      grant = all_grant;
      if (|request) begin
        all_mask_d = ~((all_grant << 1) - 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overdue_mask_q <= '0;
      urgent_mask_q  <= '0;
      all_mask_q     <= '0;
    end else begin
      overdue_mask_q <= overdue_mask_d;
      urgent_mask_q  <= urgent_mask_d;
      all_mask_q     <= all_mask_d;
    end
  end

  assign bank_event_ready_o  = grant[NumBanks-1:0];
  assign march_event_ready_o = grant[SrcMarch];
  assign rep_done_ready_o    = grant[SrcDoneBase+:NumBanks];
  assign alloc_ready_o       = grant[SrcAlloc];
  assign scrub_event_ready_o = grant[SrcScrub];

  // ==========================================================================
  // Normalization
  // ==========================================================================

  diag_event_t [NumSources-1:0] candidate;
  log_rec_t    [NumSources-1:0] record;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_event
    logic uncorr;

    assign uncorr = (bank_event_i[b].status == EccUncorr);

    always_comb begin
      candidate[b]          = '0;
      candidate[b].kind     = uncorr ? EvUncorr : EvReadable;
      candidate[b].readable = !uncorr;
      candidate[b].bank     = bank_t'(b);
      candidate[b].row      = bank_event_i[b].row;
      candidate[b].phys     = bank_event_i[b].phys;

      record[b]             = '0;
      record[b].kind        = uncorr ? LogHostUe : LogHostCe;
      record[b].bank        = bank_t'(b);
      record[b].spare       = bank_event_i[b].phys[PhysRowW-1];
      record[b].row         = bank_event_i[b].row;
      record[b].syndrome    = bank_event_i[b].syndrome;
      if (bank_event_i[b].status == EccCorrected) begin
        record[b].bitpos = bank_event_i[b].bitpos;
      end
    end
  end

  // Element reports without a failing bit only arrive for diagnosis, and
  // boot reads carry no first-read status. The lowest failing bit of a
  // report is found after the intake register, from the event mask.
  logic march_boot;

  assign march_boot = (march_event_i.origin == MarchBoot);

  always_comb begin
    candidate[SrcMarch]          = '0;
    candidate[SrcMarch].bank     = march_event_i.bank;
    candidate[SrcMarch].row      = march_event_i.rpt.row;
    candidate[SrcMarch].phys     = march_event_i.rpt.phys;
    candidate[SrcMarch].mask     = march_event_i.rpt.fail_mask;
    candidate[SrcMarch].multi    = at_least_two(march_event_i.rpt.fail_mask);
    candidate[SrcMarch].pair_set = march_event_i.rpt.pair_set;
    candidate[SrcMarch].readable = (march_event_i.rpt.r1_status != EccUncorr);
    if (march_boot) begin
      candidate[SrcMarch].kind = EvBoot;
    end else if (march_event_i.rpt.diag) begin
      candidate[SrcMarch].kind = march_event_i.rpt.second ? EvDiagLast : EvDiag;
    end else if (|march_event_i.rpt.fail_mask) begin
      candidate[SrcMarch].kind = EvElement;
    end else begin
      candidate[SrcMarch].kind = EvReadable;
    end

    record[SrcMarch]       = '0;
    record[SrcMarch].kind  = march_boot ? LogBoot : LogMarch;
    record[SrcMarch].bank  = march_event_i.bank;
    record[SrcMarch].spare = !march_boot && march_event_i.rpt.phys[PhysRowW-1];
    record[SrcMarch].row   = march_event_i.rpt.row;
    record[SrcMarch].count = LogCountW'(march_event_i.rpt.fail_count);
  end

  // Completions log their outcome later and carry the entry for it
  for (genvar b = 0; b < NumBanks; b++) begin : g_done_event
    always_comb begin
      candidate[SrcDoneBase+b]         = '0;
      candidate[SrcDoneBase+b].kind    = EvDone;
      candidate[SrcDoneBase+b].bank    = bank_t'(b);
      candidate[SrcDoneBase+b].row     = rep_done_i[b].row;
      candidate[SrcDoneBase+b].phys    = phys_row_t'(rep_done_i[b].row);
      candidate[SrcDoneBase+b].outcome = rep_done_i[b].outcome;

      record[SrcDoneBase+b]            = '0;
      record[SrcDoneBase+b].kind       = LogNone;
      record[SrcDoneBase+b].bank       = bank_t'(b);
      record[SrcDoneBase+b].row        = rep_done_i[b].row;
      record[SrcDoneBase+b].entry      = rep_done_i[b].index;
    end
  end

  always_comb begin
    candidate[SrcAlloc]       = '0;
    candidate[SrcAlloc].kind  = EvAlloc;
    candidate[SrcAlloc].bank  = alloc_i.bank;
    candidate[SrcAlloc].row   = alloc_i.row;
    candidate[SrcAlloc].phys  = phys_row_t'(alloc_i.row);
    candidate[SrcAlloc].multi = alloc_i.multi;

    record[SrcAlloc]          = '0;
    record[SrcAlloc].kind     = LogNone;
    record[SrcAlloc].bank     = alloc_i.bank;
    record[SrcAlloc].row      = alloc_i.row;
  end

  // A scrub read found uncorrectable is diagnosed like a host read, a
  // recurring error asks for the same pair, a verified write-back is logged
  always_comb begin
    candidate[SrcScrub]          = '0;
    candidate[SrcScrub].bank     = scrub_event_i.bank;
    candidate[SrcScrub].row      = scrub_event_i.row;
    candidate[SrcScrub].phys     = scrub_event_i.phys;
    candidate[SrcScrub].readable = (scrub_event_i.kind != ScrubUncorr);

    record[SrcScrub]             = '0;
    record[SrcScrub].bank        = scrub_event_i.bank;
    record[SrcScrub].spare       = scrub_event_i.phys[PhysRowW-1];
    record[SrcScrub].row         = scrub_event_i.row;
    record[SrcScrub].syndrome    = scrub_event_i.syndrome;
    record[SrcScrub].bitpos      = scrub_event_i.bitpos;

    unique case (scrub_event_i.kind)
      ScrubUncorr: begin
        candidate[SrcScrub].kind = EvUncorr;
        record[SrcScrub].kind    = LogScrubUe;
        record[SrcScrub].bitpos  = '0;
      end
      ScrubRecur: begin
        candidate[SrcScrub].kind = EvRecur;
        record[SrcScrub].kind    = LogScrubRecur;
      end
      default: begin
        candidate[SrcScrub].kind = EvLogOnly;
        record[SrcScrub].kind    = LogScrubCe;
      end
    endcase
  end

  // AND-OR select by the one-hot grant
  diag_event_t selected;
  log_rec_t    selected_record;

  always_comb begin
    selected        = '0;
    selected_record = '0;
    for (int s = 0; s < NumSources; s++) begin
      selected        = selected | (candidate[s] & {$bits(diag_event_t) {grant[s]}});
      selected_record = selected_record | (record[s] & {$bits(log_rec_t) {grant[s]}});
    end
  end

  // ==========================================================================
  // Intake register
  // ==========================================================================

  logic        event_valid_q;
  diag_event_t event_q;
  log_rec_t    event_log_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= |grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      event_q     <= selected;
      event_log_q <= selected_record;
    end
  end

  assign event_valid_o = event_valid_q;
  assign event_o       = event_q;
  assign event_log_o   = event_log_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(GrantOneHot_A, $onehot0(grant))
  `HF_ASSERT(GrantRequested_A, (grant & ~request) == '0)
  `HF_ASSERT(WorkConserving_A, (|request) == (|grant))
  `HF_ASSERT(OverdueFirst_A, overdue_any |-> ((grant & overdue) != '0))
  `HF_ASSERT(MarchOverdueFirst_A, overdue[SrcMarch] |-> grant[SrcMarch])
  // An uncorrectable event is taken before any source that is not overdue
  `HF_ASSERT(UncorrFirst_A, urgent_any && !overdue_any |-> ((grant & urgent) != '0))

  // Every source with an event is taken within WaitBound cycles in which it
  // may be taken. The count is the testbench's own and not the design's.
  wait_t [NumSources-1:0] age_q;

  for (genvar s = 0; s < NumSources; s++) begin : g_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[s] <= '0;
      end else if (!offer[s] || grant[s]) begin
        age_q[s] <= '0;
      end else if (request[s] && (age_q[s] != wait_t'(WaitBound))) begin
        age_q[s] <= age_q[s] + wait_t'(1);
      end
    end

    `HF_ASSERT(WaitBounded_A, age_q[s] < wait_t'(WaitBound))
  end

  // The March, remap, software and scrub requesters hold their offer until
  // taken. Bank heads are exempt: an uncorrectable event may displace a
  // queued one.
  `HF_ASSERT(MarchHeld_A,
             (march_event_valid_i && !march_event_ready_o) |=> (march_event_valid_i && $stable
             (march_event_i)))
  `HF_ASSERT(AllocHeld_A, (alloc_valid_i && !alloc_ready_o) |=> (alloc_valid_i && $stable(alloc_i)))
  `HF_ASSERT(ScrubHeld_A,
             (scrub_event_valid_i && !scrub_event_ready_o) |=> (scrub_event_valid_i && $stable
             (scrub_event_i)))

  for (genvar b = 0; b < NumBanks; b++) begin : g_done_held
    `HF_ASSERT(DoneHeld_A,
               (rep_done_valid_i[b] && !rep_done_ready_o[b]) |=> (rep_done_valid_i[b] && $stable(
                   rep_done_i[b]
               )))
  end

  `HF_ASSERT_KNOWN(RequestKnown_A, request)
  `HF_ASSERT_KNOWN(EventValidKnown_A, event_valid_q)

  `HF_COVER(OverdueGrant_C, overdue_any && urgent_any)

endmodule : hf_diag_intake
