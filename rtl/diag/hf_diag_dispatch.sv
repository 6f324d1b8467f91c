// ----------------------------------------------------------------------------
// hf_diag_dispatch.sv : repair dispatch and diagnostic element requests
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
    input bank_t      [DiagEntries-1:0] entry_bank_i,
    input row_t       [DiagEntries-1:0] entry_row_i,
    input entry_vec_t [DiagEntries-1:0] older_than_i,
    input entry_vec_t                   hold_i,
    input logic                         single_hold_i,
    input logic       [   NumBanks-1:0] bank_hold_i,

    // Completion taken by the CAM
    input logic  done_valid_i,
    input bank_t done_bank_i,

    // Picks, applied by the CAM at the next edge
    output entry_vec_t dispatch_o,
    output entry_vec_t diag_pick_o,

    // Repair commands
    output logic     [NumBanks-1:0] rep_valid_o,
    output rep_req_t [NumBanks-1:0] rep_o,
    input  logic     [NumBanks-1:0] rep_ready_i,

    // Diagnostic element pair
    output logic      diag_req_valid_o,
    output diag_req_t diag_req_o,
    input  logic      diag_req_ready_i
);

  // ==========================================================================
  // Repair dispatch
  // ==========================================================================

  // A bank stays busy from dispatch until the CAM takes its completion
  logic [NumBanks-1:0] busy_d, busy_q;
  entry_vec_t bank_free;
  entry_vec_t eligible;
  entry_vec_t candidate;
  entry_vec_t multi_candidate;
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
  // that the migration reads through the new pair
  for (genvar i = 0; i < DiagEntries; i++) begin : g_candidate
    assign bank_free[i] = !busy_q[entry_bank_i[i]] && !bank_hold_i[entry_bank_i[i]];
  end

  assign eligible = forced_i | multi_i | {DiagEntries{single_allowed}};
  assign candidate = pending_i & eligible & bank_free & ~hold_i & ~(single_hold_i ? ~multi_i : '0);

  // The oldest candidate is chosen in one cycle and dispatched in the next,
  // which keeps the age compare and the command multiplexer in separate
  // cycles. A choice that is no longer a candidate then is dropped, and the
  // entry being tried is left out of the next choice.
  assign multi_candidate = candidate & multi_i & ~choice_q;
  assign choice = oldest_of(
      (|multi_candidate) ? multi_candidate : (candidate & ~choice_q), older_than_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_q <= '0;
    end else begin
      choice_q <= choice;
    end
  end

  assign pick = choice_q & candidate;

  // Bank and row are selected by the registered choice, which equals the
  // pick whenever there is one, so that the candidate check only gates them
  bank_t    pick_bank;
  rep_req_t pick_req;

  always_comb begin
    pick_bank = '0;
    pick_req  = '0;
    for (int i = 0; i < DiagEntries; i++) begin
      pick_bank    = pick_bank | (entry_bank_i[i] & {BankW{choice_q[i]}});
      pick_req.row = pick_req.row | (entry_row_i[i] & {RowW{choice_q[i]}});
    end
    pick_req.multi  = |(pick & multi_i);
    pick_req.rehome = |(pick & spare_i & ~forced_i);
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
    if (|pick) begin
      busy_d[pick_bank]      = 1'b1;
      rep_valid_d[pick_bank] = 1'b1;
    end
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
      if (|pick && pick_bank == bank_t'(b)) begin
        rep_q[b] <= pick_req;
      end
    end
  end

  assign rep_valid_o = rep_valid_q;
  assign rep_o       = rep_q;

  // ==========================================================================
  // Diagnostic requests
  // ==========================================================================

  // Chosen a cycle ahead of the request, as for repairs. A picked entry
  // leaves the wanted set at once, so no entry is requested twice.
  entry_vec_t diag_candidate;
  entry_vec_t diag_choice_q;
  entry_vec_t diag_pick;
  logic       diag_valid_q;
  diag_req_t  diag_req_q;
  diag_req_t  diag_pick_req;

  assign diag_candidate = diag_want_i & ~hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_choice_q <= '0;
    end else begin
      diag_choice_q <= oldest_of(diag_candidate, older_than_i);
    end
  end

  assign diag_pick = diag_valid_q ? '0 : (diag_choice_q & diag_candidate);

  always_comb begin
    diag_pick_req = '0;
    for (int i = 0; i < DiagEntries; i++) begin
      diag_pick_req.bank = diag_pick_req.bank | (entry_bank_i[i] & {BankW{diag_choice_q[i]}});
      diag_pick_req.row  = diag_pick_req.row | (entry_row_i[i] & {RowW{diag_choice_q[i]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_valid_q <= 1'b0;
    end else if (|diag_pick) begin
      diag_valid_q <= 1'b1;
    end else if (diag_req_ready_i) begin
      diag_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|diag_pick) begin
      diag_req_q <= diag_pick_req;
    end
  end

  assign diag_pick_o      = diag_pick;
  assign diag_req_valid_o = diag_valid_q;
  assign diag_req_o       = diag_req_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(PickOneHot_A, $onehot0(pick))
  `HF_ASSERT(ChoiceOneHot_A, $onehot0(choice))
  `HF_ASSERT(PickBankFree_A, |pick |-> !busy_q[pick_bank])
  `HF_ASSERT(CommandWhileBusy_A, (rep_valid_q & ~busy_q) == '0)
  `HF_ASSERT(DoneWhileBusy_A, done_valid_i |-> busy_q[done_bank_i] && !rep_valid_q[done_bank_i])
  `HF_ASSERT(MultiFirst_A, |(candidate & multi_i & ~choice_q) |-> |(choice & multi_i))
  `HF_ASSERT(DiagPickOneHot_A, $onehot0(diag_pick))

  // Pairs are served in request order, so an entry that wants one is picked
  // before PairWaitBound pairs of other entries. A pick chosen while the
  // entry was under update passed it over and is not counted. The count is
  // the testbench's own.
  typedef logic [PairWaitW-1:0] pair_wait_t;

  pair_wait_t [DiagEntries-1:0] pairs_passed_q;
  entry_vec_t                   passed_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_over_q <= '0;
    end else begin
      passed_over_q <= hold_i;
    end
  end

  for (genvar i = 0; i < DiagEntries; i++) begin : g_pair_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pairs_passed_q[i] <= '0;
      end else if (!diag_want_i[i]) begin
        pairs_passed_q[i] <= '0;
      end else if (|diag_pick && !diag_pick[i] && !passed_over_q[i]
                   && (pairs_passed_q[i] != pair_wait_t'(PairWaitBound))) begin
        pairs_passed_q[i] <= pairs_passed_q[i] + pair_wait_t'(1);
      end
    end

    `HF_ASSERT(PairWaitBounded_A, pairs_passed_q[i] < pair_wait_t'(PairWaitBound))
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_rep_held
    `HF_ASSERT(RepHeld_A, rep_valid_o[b] && !rep_ready_i[b] |=> rep_valid_o[b] && $stable(rep_o[b]))
  end

  `HF_ASSERT(DiagReqHeld_A, diag_req_valid_o && !diag_req_ready_i |=> diag_req_valid_o && $stable
                            (diag_req_o))
  `HF_ASSERT_KNOWN(RepValidKnown_A, rep_valid_o)
  `HF_ASSERT_KNOWN(DiagValidKnown_A, diag_req_valid_o)

  `HF_COVER(AllBanksBusy_C, &busy_q)
  `HF_COVER(PairPassedOver_C, |(diag_want_i & passed_over_q & ~diag_pick) && |diag_pick)
  `HF_COVER(SingleHeldByPolicy_C, |(pending_i & ~multi_i & ~forced_i) && !single_allowed)

endmodule : hf_diag_dispatch
