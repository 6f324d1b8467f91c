// ----------------------------------------------------------------------------
// hf_diag_dispatch.sv : repair dispatch and diagnostic pair requests
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_diag_dispatch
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

    // Controls
    input policy_e policy_i,
    input logic    boot_done_i,

    // Entry view from the CAM
    input entry_vec_t                   pending_i,
    input entry_vec_t                   multi_i,
    input entry_vec_t                   forced_i,
    input entry_vec_t                   spare_i,
    input entry_vec_t                   diag_want_i,
    input entry_vec_t                   diag_run_i,
    input entry_vec_t                   renew_i,
    input logic                         settle_i,
    input logic                         settle_multi_i,
    input entry_vec_t                   update_slot_i,
    input bank_t      [DiagEntries-1:0] entry_bank_i,
    input row_t       [DiagEntries-1:0] entry_row_i,
    input entry_vec_t [DiagEntries-1:0] older_than_i,
    input entry_vec_t                   hold_i,
    input entry_vec_t                   pair_hold_i,
    input logic                         single_hold_i,
    input logic       [   NumBanks-1:0] bank_hold_i,

    // Completion taken by the CAM, and pair report taken by the intake
    input logic  done_valid_i,
    input bank_t done_bank_i,
    input logic  pair_done_valid_i,
    input bank_t pair_done_bank_i,

    // Picks, applied by the CAM at the next edge
    output entry_vec_t dispatch_o,
    output entry_vec_t diag_pick_o,

    // Repair commands
    output logic     [NumBanks-1:0] rep_valid_o,
    output rep_req_t [NumBanks-1:0] rep_o,
    input  logic     [NumBanks-1:0] rep_ready_i,
    output logic     [NumBanks-1:0] rep_busy_o,

    // Diagnostic pairs, one per bank
    output logic [NumBanks-1:0] pair_valid_o,
    output row_t [NumBanks-1:0] pair_row_o,
    input  logic [NumBanks-1:0] pair_ready_i,
    output logic [NumBanks-1:0] pair_busy_o
);

  // ==========================================================================
  // Entries by bank
  // ==========================================================================

  entry_vec_t [NumBanks-1:0] in_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : g_in_bank
    for (genvar i = 0; i < DiagEntries; i++) begin : g_entry
      assign in_bank[b][i] = (entry_bank_i[i] == bank_t'(b));
    end
  end

  // ==========================================================================
  // Repair dispatch
  // ==========================================================================

  // A bank stays busy from dispatch until the CAM takes its completion
  logic [NumBanks-1:0] busy_d, busy_q;
  logic [NumBanks-1:0] pair_busy_d, pair_busy_q;
  entry_vec_t bank_free;
  entry_vec_t eligible;
  entry_vec_t candidate;
  entry_vec_t choice;
  entry_vec_t choice_q;
  entry_vec_t pick;
  logic       single_allowed;

  // Policy and the boot hold act on single-fault words only. They are
  // registered here, so a change applies from the decision after next.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_allowed <= 1'b0;
    end else begin
      single_allowed <= (policy_i == PolicySpareWhileLast) && boot_done_i;
    end
  end

  // A bank also waits while a fault-table set of its own is on the way, so
  // that the migration reads through the new pair, and while it runs a pair.
  // An entry that turns multi-fault keeps its age, so it can be older than a
  // pair picked while it was a single-fault entry, and its chain would then
  // wait behind both elements of that pair.
  for (genvar i = 0; i < DiagEntries; i++) begin : g_candidate
    assign bank_free[i] = !busy_q[entry_bank_i[i]] && !pair_busy_q[entry_bank_i[i]] &&
                          !bank_hold_i[entry_bank_i[i]];
  end

  // A repair waits while an older entry of its bank wants or runs a pair.
  // The compare is registered to keep it off the choice. An entry asks for
  // a pair only as the youngest, so the register can only be stale for an
  // entry renewed at the last edge, which sits out one cycle.
  entry_vec_t pair_active;
  entry_vec_t pair_older;
  entry_vec_t pair_older_q;

  assign pair_active = diag_want_i | diag_run_i;

  for (genvar i = 0; i < DiagEntries; i++) begin : g_pair_older
    assign pair_older[i] = |(pair_active & older_than_i[i] & in_bank[entry_bank_i[i]]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_older_q <= '0;
    end else begin
      pair_older_q <= pair_older | renew_i;
    end
  end

  assign eligible = forced_i | multi_i | {DiagEntries{single_allowed}};
  assign candidate = pending_i & eligible & bank_free & ~hold_i & ~pair_older_q
                   & ~(single_hold_i ? ~multi_i : '0);

  // Each bank chooses its oldest candidate, multi-fault first, in one cycle
  // and dispatches it in the next, which keeps the age compare and the
  // command multiplexer in separate cycles. A choice that is no longer a
  // candidate then is dropped, and the entry being tried is left out of the
  // next choice.
  always_comb begin
    entry_vec_t members;
    entry_vec_t multi_members;
    choice = '0;
    for (int b = 0; b < NumBanks; b++) begin
      members       = candidate & ~choice_q & in_bank[b];
      multi_members = members & multi_i;
      choice        = choice | oldest_of((|multi_members) ? multi_members : members, older_than_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_q <= '0;
    end else begin
      choice_q <= choice;
    end
  end

  assign pick = choice_q & candidate;

  // Row and class of each bank's command are selected by the registered
  // choice, which equals the pick whenever there is one, so that the
  // candidate check only gates them
  logic     [NumBanks-1:0] pick_bank;
  rep_req_t [NumBanks-1:0] pick_req;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pick_bank[b] = |(pick & in_bank[b]);
      pick_req[b]  = '0;
      for (int i = 0; i < DiagEntries; i++) begin
        pick_req[b].row = pick_req[b].row | (entry_row_i[i] & {RowW{choice_q[i] && in_bank[b][i]}});
      end
      pick_req[b].multi  = |(pick & in_bank[b] & multi_i);
      pick_req[b].rehome = |(pick & in_bank[b] & spare_i & ~forced_i);
    end
  end

  assign dispatch_o = pick;

  // Command registers, one per bank
  logic [NumBanks-1:0] rep_valid_d, rep_valid_q;
  rep_req_t [NumBanks-1:0] rep_q;

  always_comb begin
    busy_d      = busy_q;
    rep_valid_d = rep_valid_q & ~rep_ready_i;
    if (done_valid_i) begin
      busy_d[done_bank_i] = 1'b0;
    end
    busy_d      = busy_d | pick_bank;
    rep_valid_d = rep_valid_d | pick_bank;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      rep_valid_q <= '0;
    end else begin
      busy_q      <= busy_d;
      rep_valid_q <= rep_valid_d;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_rep
    always_ff @(posedge clk_i) begin
      if (pick_bank[b]) begin
        rep_q[b] <= pick_req[b];
      end
    end
  end

  assign rep_valid_o = rep_valid_q;
  assign rep_o       = rep_q;
  assign rep_busy_o  = busy_q;

  // ==========================================================================
  // Diagnostic pairs
  // ==========================================================================

  // Each bank runs one pair at a time, from the pick until the intake takes
  // its merged report. The oldest entry of a bank that wants a pair is
  // chosen a cycle ahead of its request, as for repairs, and a picked entry
  // leaves the wanted set at once.
  logic [NumBanks-1:0] pair_valid_d, pair_valid_q;
  row_t       [NumBanks-1:0] pair_row_q;
  entry_vec_t                pair_free;
  entry_vec_t                diag_candidate;
  entry_vec_t                diag_choice;
  entry_vec_t                diag_choice_q;
  entry_vec_t                diag_pick;
  logic       [NumBanks-1:0] diag_pick_bank;
  row_t       [NumBanks-1:0] diag_pick_row;

  // A pair also waits while its bank runs a repair, and while an older
  // entry of its bank runs a pair or has a multi-fault repair pending.
  // Single-fault repairs are left out because they give way to every
  // multi-fault repair and may wait for room or policy for long. Every
  // repair dispatched is older than the entries that want a pair, so the
  // bank's busy flag stands for it. The age check is registered as for
  // repairs and built from the next cycle's view: a renewed entry counts
  // every such entry of its bank, and an entry that turns pending with its
  // age kept counts for the younger entries of its bank.
  entry_vec_t                repair_ahead;
  entry_vec_t                repair_older;
  entry_vec_t                repair_older_d;
  entry_vec_t                repair_older_q;
  entry_vec_t                slot_older;
  logic                      settle_ahead;

  // The slot compare uses registers only, and the late settle decision of
  // the update stage gates its result
  assign repair_ahead = diag_run_i | (pending_i & multi_i);
  assign settle_ahead = settle_i && settle_multi_i;

  for (genvar i = 0; i < DiagEntries; i++) begin : g_repair_older
    assign slot_older[i] = |(update_slot_i & older_than_i[i] & in_bank[entry_bank_i[i]]);
    assign repair_older_d[i] = renew_i[i]
                             ? |(repair_ahead & in_bank[entry_bank_i[i]] & ~renew_i)
                             : (|(repair_ahead & older_than_i[i] & in_bank[entry_bank_i[i]]))
                               || (settle_ahead && slot_older[i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_older_q <= '0;
    end else begin
      repair_older_q <= repair_older_d;
    end
  end

  for (genvar i = 0; i < DiagEntries; i++) begin : g_pair_free
    assign pair_free[i] = !pair_busy_q[entry_bank_i[i]] && !busy_q[entry_bank_i[i]];
  end

  assign diag_candidate = diag_want_i & pair_free & ~repair_older_q;

  always_comb begin
    diag_choice = '0;
    for (int b = 0; b < NumBanks; b++) begin
      diag_choice = diag_choice | oldest_of(diag_candidate & in_bank[b], older_than_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_choice_q <= '0;
    end else begin
      diag_choice_q <= diag_choice;
    end
  end

  // Only a report merged into the entry in this cycle can change its state
  // at the same edge, so only that passes it over
  assign diag_pick = diag_choice_q & diag_candidate & ~pair_hold_i;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      diag_pick_bank[b] = |(diag_pick & in_bank[b]);
      diag_pick_row[b]  = '0;
      for (int i = 0; i < DiagEntries; i++) begin
        diag_pick_row[b] = diag_pick_row[b] | (entry_row_i[i] & {RowW{diag_choice_q[i] && in_bank[b][i]}});
      end
    end
  end

  always_comb begin
    pair_busy_d  = pair_busy_q | diag_pick_bank;
    pair_valid_d = (pair_valid_q & ~pair_ready_i) | diag_pick_bank;
    if (pair_done_valid_i) begin
      pair_busy_d[pair_done_bank_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_busy_q  <= '0;
      pair_valid_q <= '0;
    end else begin
      pair_busy_q  <= pair_busy_d;
      pair_valid_q <= pair_valid_d;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_pair
    always_ff @(posedge clk_i) begin
      if (diag_pick_bank[b]) begin
        pair_row_q[b] <= diag_pick_row[b];
      end
    end
  end

  assign diag_pick_o  = diag_pick;
  assign pair_valid_o = pair_valid_q;
  assign pair_row_o   = pair_row_q;
  assign pair_busy_o  = pair_busy_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NumBanks-1:0] pick_twice;
  logic [NumBanks-1:0] diag_pick_twice;

  for (genvar i = 0; i < DiagEntries; i++) begin : g_repair_older_now
    assign repair_older[i] = |(repair_ahead & older_than_i[i] & in_bank[entry_bank_i[i]]);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_one_per_bank
    assign pick_twice[b]      = !$onehot0(pick & in_bank[b]);
    assign diag_pick_twice[b] = !$onehot0(diag_pick & in_bank[b]);
  end

  `HF_ASSERT(PickOnePerBank_A, pick_twice == '0)
  `HF_ASSERT(PickBankFree_A, (pick_bank & busy_q) == '0)
  `HF_ASSERT(CommandWhileBusy_A, (rep_valid_q & ~busy_q) == '0)
  `HF_ASSERT(RepairAfterOlderPair_A, (pick & pair_older) == '0)
  `HF_ASSERT(RepairNotBesidePair_A, (pick_bank & pair_busy_q) == '0)
  `HF_ASSERT(DoneWhileBusy_A, done_valid_i |-> busy_q[done_bank_i] && !rep_valid_q[done_bank_i])
  `HF_ASSERT(DiagPickOnePerBank_A, diag_pick_twice == '0)
  `HF_ASSERT(PairAfterOlderRepair_A,
             ((diag_pick & repair_older) == '0) && ((diag_pick_bank & busy_q) == '0))
  `HF_ASSERT(PairPickBankFree_A, (diag_pick_bank & pair_busy_q) == '0)
  `HF_ASSERT(PairWhileBusy_A, (pair_valid_q & ~pair_busy_q) == '0)
  `HF_ASSERT(PairDoneWhileBusy_A,
             pair_done_valid_i |-> pair_busy_q[pair_done_bank_i] && !pair_valid_q[pair_done_bank_i])

  for (genvar b = 0; b < NumBanks; b++) begin : g_multi_first
    `HF_ASSERT(MultiFirst_A,
               |(candidate & multi_i & ~choice_q & in_bank[b]) |-> |(choice & multi_i & in_bank[b]))
  end

  // Pairs are served in request order within a bank, so an entry that wants
  // one is picked before PairWaitBound pairs of other entries of its bank.
  // A pick chosen while a report was merged into the entry passed it over
  // and is not counted. The count is the testbench's own.
  typedef logic [PairWaitW-1:0] pair_wait_t;

  pair_wait_t [DiagEntries-1:0] pairs_passed_q;
  entry_vec_t                   passed_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_over_q <= '0;
    end else begin
      passed_over_q <= pair_hold_i;
    end
  end

  for (genvar i = 0; i < DiagEntries; i++) begin : g_pair_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pairs_passed_q[i] <= '0;
      end else if (!diag_want_i[i]) begin
        pairs_passed_q[i] <= '0;
      end else if (|(diag_pick & in_bank[entry_bank_i[i]]) && !diag_pick[i] && !passed_over_q[i]
                   && (pairs_passed_q[i] != pair_wait_t'(PairWaitBound))) begin
        pairs_passed_q[i] <= pairs_passed_q[i] + pair_wait_t'(1);
      end
    end

    `HF_ASSERT(PairWaitBounded_A, pairs_passed_q[i] < pair_wait_t'(PairWaitBound))
  end

  // An entry of a bank with no pair pending and no repair ahead of it is
  // picked, and its pair offered, at most PairIssueMax cycles after the
  // intake took the event that asked for it. A repair that comes ahead
  // while it waits ends the count. The entry shows the request PairAskDelay cycles after the take.
  // The count is the testbench's own.
`ifndef SYNTHESIS
`ifndef HF_NO_SVA
  localparam int unsigned PairAskDelay = 3;
  localparam int unsigned IssueW = $clog2(PairIssueMax + 2);

  typedef logic [IssueW-1:0] issue_age_t;

  entry_vec_t want_q;
  entry_vec_t issue_armed_q;
  issue_age_t [DiagEntries-1:0] issue_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= '0;
    end else begin
      want_q <= diag_want_i;
    end
  end

  for (genvar i = 0; i < DiagEntries; i++) begin : g_issue
    logic bank_clear;
    logic repair_first;

    assign repair_first = busy_q[entry_bank_i[i]] || repair_older[i];
    assign bank_clear = !pair_busy_q[entry_bank_i[i]] && !repair_first
                     && !(|(diag_want_i & in_bank[entry_bank_i[i]] & ~(entry_vec_t'(1) << i)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issue_armed_q[i] <= 1'b0;
        issue_age_q[i]   <= '0;
      end else if (diag_want_i[i] && !want_q[i]) begin
        issue_armed_q[i] <= bank_clear;
        issue_age_q[i]   <= issue_age_t'(PairAskDelay + 1);
      end else if (!diag_want_i[i] || repair_first) begin
        issue_armed_q[i] <= 1'b0;
      end else if (issue_age_q[i] != '1) begin
        issue_age_q[i] <= issue_age_q[i] + issue_age_t'(1);
      end
    end

    // The pair leaves the register one cycle after the pick
    `HF_ASSERT(PairIssueBound_A,
               issue_armed_q[i] && diag_want_i[i] |-> issue_age_q[i] + issue_age_t'(1) <=
               issue_age_t'(PairIssueMax))
  end
`endif
`endif

  for (genvar b = 0; b < NumBanks; b++) begin : g_rep_held
    `HF_ASSERT(RepHeld_A, rep_valid_o[b] && !rep_ready_i[b] |=> rep_valid_o[b] && $stable(rep_o[b]))
    `HF_ASSERT(PairHeld_A,
               pair_valid_o[b] && !pair_ready_i[b] |=> pair_valid_o[b] && $stable(pair_row_o[b]))
  end

  `HF_ASSERT_KNOWN(RepValidKnown_A, rep_valid_o)
  `HF_ASSERT_KNOWN(PairValidKnown_A, pair_valid_o)

  `HF_COVER(AllBanksBusy_C, &busy_q)
  `HF_COVER(PairsInTwoBanks_C, $countones(pair_busy_q) > 1)
  `HF_COVER(PairPassedOver_C, |(diag_want_i & passed_over_q & ~diag_pick) && |diag_pick)
  `HF_COVER(RepairWaitsForPair_C, |(pending_i & eligible & pair_older_q & ~hold_i))
  `HF_COVER(PairWaitsForRepair_C, |(diag_want_i & repair_older_q & ~pair_free))
  `HF_COVER(PairWaitsForRepairPending_C, |(diag_want_i & repair_older_q & pair_free))
  `HF_COVER(SingleHeldByPolicy_C, |(pending_i & ~multi_i & ~forced_i) && !single_allowed)

endmodule : hf_diag_dispatch
