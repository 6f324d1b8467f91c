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
    // Room in the CAM for events that may need a new entry
    input  logic       room_i,
    input  logic       march_room_i,

    // Registered event for the lookup stage
    output logic        event_valid_o,
    output diag_event_t event_o
);

  typedef logic [NumSources-1:0] source_vec_t;

  // ==========================================================================
  // Requests
  // ==========================================================================

  source_vec_t                request;
  logic        [NumBanks-1:0] uncorr_request;

  always_comb begin
    request                        = '0;
    request[NumBanks-1:0]          = bank_event_valid_i;
    request[SrcMarch]              = march_event_valid_i && march_room_i;
    request[SrcDoneBase+:NumBanks] = rep_done_valid_i;
    request[SrcAlloc]              = alloc_valid_i && room_i;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_uncorr
    assign uncorr_request[b] = bank_event_valid_i[b] && (bank_event_i[b].status == EccUncorr);
  end

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // Uncorrectable bank heads go first, round robin among banks; the rest
  // share one round robin. Each pointer is a mask of the requesters after
  // the last grant.
  logic [NumBanks-1:0] uncorr_mask_d, uncorr_mask_q;
  logic [NumBanks-1:0] uncorr_masked;
  logic [NumBanks-1:0] uncorr_grant;
  source_vec_t all_mask_d, all_mask_q;
  source_vec_t all_masked;
  source_vec_t all_grant;
  source_vec_t grant;
  logic        uncorr_any;

  assign uncorr_any    = |uncorr_request;
  assign uncorr_masked = uncorr_request & uncorr_mask_q;
  assign all_masked    = request & all_mask_q;

  always_comb begin
    uncorr_grant = (|uncorr_masked) ? (uncorr_masked & (~uncorr_masked + 1'b1))
                                    : (uncorr_request & (~uncorr_request + 1'b1));
    all_grant = (|all_masked) ? (all_masked & (~all_masked + 1'b1)) : (request & (~request + 1'b1));
  end

  always_comb begin
    grant = all_grant;
    if (uncorr_any) begin
      grant               = '0;
      grant[NumBanks-1:0] = uncorr_grant;
    end
  end

  // Pointer masks: every requester above the granted one
  always_comb begin
    uncorr_mask_d = uncorr_mask_q;
    all_mask_d    = all_mask_q;
    if (uncorr_any) begin
      uncorr_mask_d = ~((uncorr_grant << 1) - 1'b1);
    end else if (|request) begin
      all_mask_d = ~((all_grant << 1) - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_mask_q <= '0;
      all_mask_q    <= '0;
    end else begin
      uncorr_mask_q <= uncorr_mask_d;
      all_mask_q    <= all_mask_d;
    end
  end

  assign bank_event_ready_o  = grant[NumBanks-1:0];
  assign march_event_ready_o = grant[SrcMarch];
  assign rep_done_ready_o    = grant[SrcDoneBase+:NumBanks];
  assign alloc_ready_o       = grant[SrcAlloc];

  // ==========================================================================
  // Normalization
  // ==========================================================================

  diag_event_t [NumSources-1:0] candidate;
  diag_event_t                  selected;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_event
    always_comb begin
      candidate[b]          = '0;
      candidate[b].kind     = (bank_event_i[b].status == EccUncorr) ? EvUncorr : EvReadable;
      candidate[b].readable = (bank_event_i[b].status != EccUncorr);
      candidate[b].bank     = bank_t'(b);
      candidate[b].row      = bank_event_i[b].row;
      candidate[b].phys     = bank_event_i[b].phys;
    end
  end

  // Element reports without a failing bit only arrive for diagnosis, and
  // boot reads carry no first-read status
  always_comb begin
    candidate[SrcMarch]          = '0;
    candidate[SrcMarch].bank     = march_event_i.bank;
    candidate[SrcMarch].row      = march_event_i.rpt.row;
    candidate[SrcMarch].phys     = march_event_i.rpt.phys;
    candidate[SrcMarch].mask     = march_event_i.rpt.fail_mask;
    candidate[SrcMarch].multi    = at_least_two(march_event_i.rpt.fail_mask);
    candidate[SrcMarch].pair_set = march_event_i.rpt.pair_set;
    candidate[SrcMarch].readable = (march_event_i.rpt.r1_status != EccUncorr);
    if (march_event_i.origin == MarchBoot) begin
      candidate[SrcMarch].kind = EvBoot;
    end else if (march_event_i.rpt.diag) begin
      candidate[SrcMarch].kind = march_event_i.rpt.second ? EvDiagLast : EvDiag;
    end else if (|march_event_i.rpt.fail_mask) begin
      candidate[SrcMarch].kind = EvElement;
    end else begin
      candidate[SrcMarch].kind = EvReadable;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_done_event
    always_comb begin
      candidate[SrcDoneBase+b]         = '0;
      candidate[SrcDoneBase+b].kind    = EvDone;
      candidate[SrcDoneBase+b].bank    = bank_t'(b);
      candidate[SrcDoneBase+b].row     = rep_done_i[b].row;
      candidate[SrcDoneBase+b].phys    = phys_row_t'(rep_done_i[b].row);
      candidate[SrcDoneBase+b].outcome = rep_done_i[b].outcome;
    end
  end

  always_comb begin
    candidate[SrcAlloc]       = '0;
    candidate[SrcAlloc].kind  = EvAlloc;
    candidate[SrcAlloc].bank  = alloc_i.bank;
    candidate[SrcAlloc].row   = alloc_i.row;
    candidate[SrcAlloc].phys  = phys_row_t'(alloc_i.row);
    candidate[SrcAlloc].multi = alloc_i.multi;
  end

  // AND-OR select by the one-hot grant
  always_comb begin
    selected = '0;
    for (int s = 0; s < NumSources; s++) begin
      selected = selected | (candidate[s] & {$bits(diag_event_t) {grant[s]}});
    end
  end

  // ==========================================================================
  // Intake register
  // ==========================================================================

  logic        event_valid_q;
  diag_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= |grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      event_q <= selected;
    end
  end

  assign event_valid_o = event_valid_q;
  assign event_o       = event_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(GrantOneHot_A, $onehot0(grant))
  `HF_ASSERT(GrantRequested_A, (grant & ~request) == '0)
  `HF_ASSERT(WorkConserving_A, (|request) == (|grant))
  // An uncorrectable head is taken before any other source
  `HF_ASSERT(UncorrFirst_A, uncorr_any |-> ((grant[NumBanks-1:0] & uncorr_request) != '0))

  // The March, remap and software requesters hold their offer until taken.
  // Bank heads are exempt: an uncorrectable event may displace a queued one.
  `HF_ASSERT(MarchHeld_A,
             (march_event_valid_i && !march_event_ready_o) |=> (march_event_valid_i && $stable
             (march_event_i)))
  `HF_ASSERT(AllocHeld_A, (alloc_valid_i && !alloc_ready_o) |=> (alloc_valid_i && $stable(alloc_i)))

  for (genvar b = 0; b < NumBanks; b++) begin : g_done_held
    `HF_ASSERT(DoneHeld_A,
               (rep_done_valid_i[b] && !rep_done_ready_o[b]) |=> (rep_done_valid_i[b] && $stable(
                   rep_done_i[b]
               )))
  end

  `HF_ASSERT_KNOWN(RequestKnown_A, request)
  `HF_ASSERT_KNOWN(EventValidKnown_A, event_valid_q)

endmodule : hf_diag_intake
