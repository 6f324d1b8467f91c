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
    input  logic        [NumBanks-1:0]      bank_event_valid_i,
    input  bank_event_t [NumBanks-1:0]      bank_event_i,
    output logic        [NumBanks-1:0]      bank_event_ready_o,
    input  head_next_t  [NumBanks-1:0][1:0] bank_event_next_i,

    // Element reports and boot events
    input  logic               march_event_valid_i,
    input  march_event_t       march_event_i,
    output logic               march_event_ready_o,
    input  logic         [1:0] march_event_next_i,

    // Merged reports of diagnostic pairs, taken in the cycle they are
    // offered, each announced one cycle ahead
    input logic         pair_event_next_i,
    input logic         pair_event_valid_i,
    input march_event_t pair_event_i,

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

  // The arbiter grants in one cycle and the granted source is taken in the
  // next, from the take register, so that no ready depends on a valid of the
  // same cycle. The bank queues and the March announce their offer of the
  // next cycle for both outcomes of this cycle's take, and they request on
  // that announcement, so that an event is taken in the first cycle it is
  // offered and a source can be taken in every cycle. A bank head is taken
  // as it is then. The other sources hold their offer until taken, so a granted
  // one still offers when it is taken, and one under its take offers the
  // event that leaves, so it requests again in the cycle after. A pair report
  // is announced one cycle ahead and taken in the cycle it is offered.
  //
  // A source offers while it holds an event, and requests while it may also
  // be taken. The March and software requests wait for room in the CAM. A
  // pair report always finds its entry, which waits for it.
  source_vec_t offered;
  source_vec_t offer;
  source_vec_t request;
  source_vec_t urgent;
  source_vec_t grant;
  source_vec_t take_q;
  head_next_t [NumBanks-1:0] bank_next;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_next[b] = bank_event_next_i[b][take_q[b]];
    end

    offered                        = '0;
    offered[NumBanks-1:0]          = bank_event_valid_i;
    offered[SrcMarch]              = march_event_valid_i;
    offered[SrcDoneBase+:NumBanks] = rep_done_valid_i;
    offered[SrcAlloc]              = alloc_valid_i;
    offered[SrcScrub]              = scrub_event_valid_i;
    offered[SrcPair]               = pair_event_valid_i;

    offer                          = offered & ~take_q;
    for (int b = 0; b < NumBanks; b++) begin
      offer[b] = bank_next[b].valid;
    end
    offer[SrcMarch]   = march_event_next_i[take_q[SrcMarch]];
    offer[SrcPair]    = pair_event_next_i;

    request           = offer;
    request[SrcMarch] = offer[SrcMarch] && march_room_i;
    request[SrcAlloc] = offer[SrcAlloc] && room_i;

    urgent            = '0;
    for (int b = 0; b < NumBanks; b++) begin
      urgent[b] = bank_next[b].uncorr;
    end
    urgent[SrcScrub] = offer[SrcScrub] && (scrub_event_i.kind == ScrubUncorr);
  end

  // ==========================================================================
  // Wait counters
  // ==========================================================================

  // Cycles each source has requested without a grant, saturating at
  // OverdueAfter. A source held back for room keeps its count.
  wait_t       [NumSources-1:0] wait_q;
  source_vec_t                  overdue;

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

  // Pair reports first, then three levels, each a round robin: overdue
  // sources, then uncorrectable events, then every request. Each pointer is
  // a mask of the requesters after the last grant of its level.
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

  source_vec_t pair_only;

  assign pair_only     = source_vec_t'(1) << SrcPair;
  assign overdue_any   = |overdue;
  assign urgent_any    = |urgent;
  assign overdue_grant = round_robin(overdue, overdue_mask_q);
  assign urgent_grant  = round_robin(urgent, urgent_mask_q);
  assign all_grant     = round_robin(request, all_mask_q);

  always_comb begin
    overdue_mask_d = overdue_mask_q;
    urgent_mask_d  = urgent_mask_q;
    all_mask_d     = all_mask_q;
    if (request[SrcPair]) begin
      grant = pair_only;
    end else if (overdue_any) begin
      grant          = overdue_grant;
      overdue_mask_d = ~((overdue_grant << 1) - 1'b1);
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

  // The sources granted in the last cycle are taken in this one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
    end else begin
      take_q <= grant;
    end
  end

  assign bank_event_ready_o  = take_q[NumBanks-1:0];
  assign march_event_ready_o = take_q[SrcMarch];
  assign rep_done_ready_o    = take_q[SrcDoneBase+:NumBanks];
  assign alloc_ready_o       = take_q[SrcAlloc];
  assign scrub_event_ready_o = take_q[SrcScrub];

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

  // Pass reports carry a failing bit, and boot reads carry no first-read
  // status. A pair report may have none. The lowest failing bit of a report
  // is found after the intake register, from the event mask.
  logic march_boot;

  assign march_boot = (march_event_i.origin == MarchBoot);

  always_comb begin
    candidate[SrcMarch]          = '0;
    candidate[SrcMarch].kind     = march_boot ? EvBoot : EvElement;
    candidate[SrcMarch].bank     = march_event_i.bank;
    candidate[SrcMarch].row      = march_event_i.rpt.row;
    candidate[SrcMarch].phys     = march_event_i.rpt.phys;
    candidate[SrcMarch].mask     = march_event_i.rpt.fail_mask;
    candidate[SrcMarch].multi    = at_least_two(march_event_i.rpt.fail_mask);
    candidate[SrcMarch].pair_set = march_event_i.rpt.pair_set;
    candidate[SrcMarch].readable = (march_event_i.rpt.r1_status != EccUncorr);

    record[SrcMarch]             = '0;
    record[SrcMarch].kind        = march_boot ? LogBoot : LogMarch;
    record[SrcMarch].bank        = march_event_i.bank;
    record[SrcMarch].spare       = !march_boot && march_event_i.rpt.phys[PhysRowW-1];
    record[SrcMarch].row         = march_event_i.rpt.row;
    record[SrcMarch].count       = LogCountW'(march_event_i.rpt.fail_count);
  end

  always_comb begin
    candidate[SrcPair]          = '0;
    candidate[SrcPair].kind     = EvPair;
    candidate[SrcPair].bank     = pair_event_i.bank;
    candidate[SrcPair].row      = pair_event_i.rpt.row;
    candidate[SrcPair].phys     = pair_event_i.rpt.phys;
    candidate[SrcPair].mask     = pair_event_i.rpt.fail_mask;
    candidate[SrcPair].multi    = at_least_two(pair_event_i.rpt.fail_mask);
    candidate[SrcPair].pair_set = pair_event_i.rpt.pair_set;
    candidate[SrcPair].readable = (pair_event_i.rpt.r1_status != EccUncorr);

    record[SrcPair]             = '0;
    record[SrcPair].kind        = LogMarch;
    record[SrcPair].bank        = pair_event_i.bank;
    record[SrcPair].spare       = pair_event_i.rpt.phys[PhysRowW-1];
    record[SrcPair].row         = pair_event_i.rpt.row;
    record[SrcPair].count       = LogCountW'(pair_event_i.rpt.fail_count);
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

  // AND-OR select by the one-hot take
  diag_event_t selected;
  log_rec_t    selected_record;

  always_comb begin
    selected        = '0;
    selected_record = '0;
    for (int s = 0; s < NumSources; s++) begin
      selected        = selected | (candidate[s] & {$bits(diag_event_t) {take_q[s]}});
      selected_record = selected_record | (record[s] & {$bits(log_rec_t) {take_q[s]}});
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
      event_valid_q <= |take_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|take_q) begin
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
  `HF_ASSERT(PairFirst_A, request[SrcPair] |-> grant[SrcPair])
  // A granted source still offers when it is taken, and a pair report comes
  // exactly when announced
  `HF_ASSERT(TakeOffered_A, (take_q & ~offered) == '0)
  `HF_ASSERT(PairAsAnnounced_A, pair_event_valid_i == take_q[SrcPair])
  `HF_ASSERT(PairFromElement_A, pair_event_valid_i |-> pair_event_i.origin == MarchElement)
  `HF_ASSERT(OverdueFirst_A, overdue_any && !request[SrcPair] |-> ((grant & overdue) != '0))
  // An uncorrectable event is taken before any source that is not overdue
  `HF_ASSERT(UncorrFirst_A,
             urgent_any && !overdue_any && !request[SrcPair] |-> ((grant & urgent) != '0))

  // Every source with an event is granted after at most WaitMax cycles and
  // taken in the cycle after, unless it has been held back for room in a
  // cycle of its wait: such a wait has no bound. The count is the
  // testbench's own and not the design's.
`ifndef SYNTHESIS
`ifndef HF_NO_SVA
  for (genvar s = 0; s < NumSources; s++) begin : g_age
    wait_t age_q;
    logic  held_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q  <= '0;
        held_q <= 1'b0;
      end else if (!offer[s] || grant[s]) begin
        age_q  <= '0;
        held_q <= 1'b0;
      end else begin
        if (age_q != wait_t'(WaitBound)) begin
          age_q <= age_q + wait_t'(1);
        end
        if (!request[s]) begin
          held_q <= 1'b1;
        end
      end
    end

    `HF_ASSERT(WaitBounded_A, held_q || age_q < wait_t'(WaitBound))
  end
`endif
`endif

  // An uncorrectable event at the head of its bank queue is taken at most
  // TakeWaitMax cycles after it reached the head, whatever the other sources
  // offer: granted after at most WaitMax cycles and taken in the cycle after
`ifndef SYNTHESIS
`ifndef HF_NO_SVA
  for (genvar b = 0; b < NumBanks; b++) begin : g_ue_wait
    wait_t ue_wait_q;
    logic  ue_head;

    assign ue_head = bank_event_valid_i[b] && (bank_event_i[b].status == EccUncorr);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ue_wait_q <= '0;
      end else if (!ue_head || take_q[b]) begin
        ue_wait_q <= '0;
      end else if (ue_wait_q != wait_t'(TakeWaitMax + 1)) begin
        ue_wait_q <= ue_wait_q + wait_t'(1);
      end
    end

    `HF_ASSERT(UeIntakeBound_A, ue_wait_q <= wait_t'(TakeWaitMax))
  end

  // The wait bound counts on pair reports of one bank being PairSpacing
  // cycles apart or more
  typedef logic [$clog2(PairSpacing + 1)-1:0] spacing_t;

  for (genvar b = 0; b < NumBanks; b++) begin : g_pair_spacing
    logic     pair_seen_q;
    spacing_t since_q;
    logic     pair_taken;

    assign pair_taken = take_q[SrcPair] && (pair_event_i.bank == bank_t'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_seen_q <= 1'b0;
        since_q     <= '0;
      end else if (pair_taken) begin
        pair_seen_q <= 1'b1;
        since_q     <= '0;
      end else if (since_q != spacing_t'(PairSpacing)) begin
        since_q <= since_q + spacing_t'(1);
      end
    end

    `HF_ASSERT(PairSpacing_A, pair_taken && pair_seen_q |-> since_q >= spacing_t'(PairSpacing - 1))
  end
`endif
`endif

  // The March, remap, software and scrub requesters hold their offer until
  // taken. Bank heads stay valid but are exempt from holding their event: an
  // uncorrectable event may displace a queued one.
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

  for (genvar b = 0; b < NumBanks; b++) begin : g_head_held
    `HF_ASSERT(HeadHeld_A,
               (bank_event_valid_i[b] && !bank_event_ready_o[b]) |=> bank_event_valid_i[b])
  end

  `HF_ASSERT_KNOWN(RequestKnown_A, request)
  `HF_ASSERT_KNOWN(TakeKnown_A, take_q)
  `HF_ASSERT_KNOWN(EventValidKnown_A, event_valid_q)

  `HF_COVER(OverdueGrant_C, overdue_any && urgent_any)

endmodule : hf_diag_intake
