// ----------------------------------------------------------------------------
// hf_diag.sv : fault diagnosis, repair policy and dispatch
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_diag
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

    // Diagnostic pairs, one per bank
    output logic [NumBanks-1:0] pair_valid_o,
    output row_t [NumBanks-1:0] pair_row_o,
    input  logic [NumBanks-1:0] pair_ready_i,

    // Software allocation
    input  logic       alloc_valid_i,
    input  alloc_req_t alloc_i,
    output logic       alloc_ready_o,

    // Scrub findings
    input  logic         scrub_event_valid_i,
    input  scrub_event_t scrub_event_i,
    output logic         scrub_event_ready_o,

    // Repair commands and completions
    output logic      [NumBanks-1:0] rep_valid_o,
    output rep_req_t  [NumBanks-1:0] rep_o,
    input  logic      [NumBanks-1:0] rep_ready_i,
    input  logic      [NumBanks-1:0] rep_done_valid_i,
    input  rep_done_t [NumBanks-1:0] rep_done_i,
    output logic      [NumBanks-1:0] rep_done_ready_o,

    // Home row of a mapped word found multi-fault
    output logic [NumBanks-1:0] home_multi_valid_o,
    output row_t                home_multi_row_o,

    // Fault-table set
    output logic         [NumBanks-1:0] fault_set_valid_o,
    output fault_entry_t                fault_set_o,

    // Results
    output logic repair_done_o,
    output logic unrepaired_o,
    output logic deferred_o,

    // Error-log records, port 0 ahead of port 1
    output logic     [LogPorts-1:0] log_valid_o,
    output log_rec_t [LogPorts-1:0] log_o
);

  // ==========================================================================
  // Intake
  // ==========================================================================

  logic        event_valid;
  diag_event_t event_data;
  log_rec_t    event_log;
  logic        room;
  logic        march_room;

  hf_diag_intake u_intake (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bank_event_valid_i (bank_event_valid_i),
      .bank_event_i       (bank_event_i),
      .bank_event_ready_o (bank_event_ready_o),
      .bank_event_next_i  (bank_event_next_i),
      .march_event_valid_i(march_event_valid_i),
      .march_event_i      (march_event_i),
      .march_event_ready_o(march_event_ready_o),
      .march_event_next_i (march_event_next_i),
      .pair_event_next_i  (pair_event_next_i),
      .pair_event_valid_i (pair_event_valid_i),
      .pair_event_i       (pair_event_i),
      .rep_done_valid_i   (rep_done_valid_i),
      .rep_done_i         (rep_done_i),
      .rep_done_ready_o   (rep_done_ready_o),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_i            (alloc_i),
      .alloc_ready_o      (alloc_ready_o),
      .scrub_event_valid_i(scrub_event_valid_i),
      .scrub_event_i      (scrub_event_i),
      .scrub_event_ready_o(scrub_event_ready_o),
      .room_i             (room),
      .march_room_i       (march_room),
      .event_valid_o      (event_valid),
      .event_o            (event_data),
      .event_log_o        (event_log)
  );

  // Two marks beside the intake register: a bank event that absorbed a
  // readable read of its row, and a scrub report that stands for a host
  // read handed over by a bank queue. Both are sampled with the take, so
  // they follow the event into the lookup stage.
  logic        [NumBanks-1:0] bank_readable;
  logic                       readable_q;
  logic                       handover_q;
  diag_event_t                cam_event;

  for (genvar b = 0; b < NumBanks; b++) begin : g_readable
    assign bank_readable[b] = bank_event_i[b].readable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readable_q <= 1'b0;
      handover_q <= 1'b0;
    end else begin
      readable_q <= |(bank_event_ready_o & bank_readable);
      handover_q <= scrub_event_ready_o && scrub_event_i.handover;
    end
  end

  // An uncorrectable event marked readable clears a flag like a corrected
  // read of the word would
  always_comb begin
    cam_event = event_data;
    if (readable_q) begin
      cam_event.readable = 1'b1;
    end
  end

  // ==========================================================================
  // CAM
  // ==========================================================================

  entry_vec_t                   pending;
  entry_vec_t                   multi;
  entry_vec_t                   forced;
  entry_vec_t                   spare;
  entry_vec_t                   diag_want;
  entry_vec_t                   diag_run;
  entry_vec_t                   renew;
  logic                         settle;
  logic                         settle_multi;
  entry_vec_t                   update_slot;
  bank_t      [DiagEntries-1:0] entry_bank;
  row_t       [DiagEntries-1:0] entry_row;
  entry_vec_t [DiagEntries-1:0] older_than;
  entry_vec_t                   hold;
  entry_vec_t                   pair_hold;
  logic                         single_hold;
  logic       [   NumBanks-1:0] bank_hold;
  entry_vec_t                   dispatch;
  entry_vec_t                   diag_pick;
  logic                         done_valid;
  bank_t                        done_bank;
  logic                         repaired;
  logic                         unrepaired;
  bank_t                        unrepaired_bank;
  row_t                         unrepaired_row;
  logic                         deferred;
  logic                         home_multi;
  bank_t                        home_multi_bank;
  row_t                         home_multi_row;
  logic                         fault_set;
  bank_t                        fault_set_bank_id;
  phys_row_t                    fault_set_row;
  code_t                        fault_set_mask;

  hf_diag_cam u_cam (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .event_valid_i    (event_valid),
      .event_i          (cam_event),
      .event_syndrome_i (event_log.syndrome),
      .pending_o        (pending),
      .multi_o          (multi),
      .forced_o         (forced),
      .spare_o          (spare),
      .diag_want_o      (diag_want),
      .diag_run_o       (diag_run),
      .renew_o          (renew),
      .settle_o         (settle),
      .settle_multi_o   (settle_multi),
      .update_slot_o    (update_slot),
      .entry_bank_o     (entry_bank),
      .entry_row_o      (entry_row),
      .older_than_o     (older_than),
      .hold_o           (hold),
      .pair_hold_o      (pair_hold),
      .single_hold_o    (single_hold),
      .room_o           (room),
      .march_room_o     (march_room),
      .dispatch_i       (dispatch),
      .diag_pick_i      (diag_pick),
      .done_valid_o     (done_valid),
      .done_bank_o      (done_bank),
      .repaired_o       (repaired),
      .unrepaired_o     (unrepaired),
      .unrepaired_bank_o(unrepaired_bank),
      .unrepaired_row_o (unrepaired_row),
      .deferred_o       (deferred),
      .home_multi_o     (home_multi),
      .home_multi_bank_o(home_multi_bank),
      .home_multi_row_o (home_multi_row),
      .fault_set_o      (fault_set),
      .fault_set_bank_o (fault_set_bank_id),
      .fault_set_row_o  (fault_set_row),
      .fault_set_mask_o (fault_set_mask)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  logic                pair_done;
  logic [NumBanks-1:0] rep_busy;
  logic [NumBanks-1:0] pair_busy;

  assign pair_done = pair_event_valid_i;

  hf_diag_dispatch u_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .policy_i         (policy_i),
      .boot_done_i      (boot_done_i),
      .pending_i        (pending),
      .multi_i          (multi),
      .forced_i         (forced),
      .spare_i          (spare),
      .diag_want_i      (diag_want),
      .diag_run_i       (diag_run),
      .renew_i          (renew),
      .settle_i         (settle),
      .settle_multi_i   (settle_multi),
      .update_slot_i    (update_slot),
      .entry_bank_i     (entry_bank),
      .entry_row_i      (entry_row),
      .older_than_i     (older_than),
      .hold_i           (hold),
      .pair_hold_i      (pair_hold),
      .single_hold_i    (single_hold),
      .bank_hold_i      (bank_hold),
      .done_valid_i     (done_valid),
      .done_bank_i      (done_bank),
      .pair_done_valid_i(pair_done),
      .pair_done_bank_i (pair_event_i.bank),
      .dispatch_o       (dispatch),
      .diag_pick_o      (diag_pick),
      .rep_valid_o      (rep_valid_o),
      .rep_o            (rep_o),
      .rep_ready_i      (rep_ready_i),
      .rep_busy_o       (rep_busy),
      .pair_valid_o     (pair_valid_o),
      .pair_row_o       (pair_row_o),
      .pair_ready_i     (pair_ready_i),
      .pair_busy_o      (pair_busy)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // The pair is the two lowest proven bits, p below q
  logic         [NumBanks-1:0] fault_set_valid_q;
  fault_entry_t                fault_set_q;
  logic         [NumBanks-1:0] fault_set_bank;
  logic         [NumBanks-1:0] home_multi_bank_hot;

  always_comb begin
    fault_set_bank                       = '0;
    fault_set_bank[fault_set_bank_id]    = fault_set;
    home_multi_bank_hot                  = '0;
    home_multi_bank_hot[home_multi_bank] = home_multi;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_set_valid_q <= '0;
    end else begin
      fault_set_valid_q <= fault_set_bank;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fault_set) begin
      fault_set_q.row   <= fault_set_row;
      fault_set_q.bit_p <= lowest_bit(fault_set_mask);
      fault_set_q.bit_q <= second_lowest_bit(fault_set_mask);
    end
  end

  assign bank_hold          = fault_set_bank | fault_set_valid_q;
  assign fault_set_valid_o  = fault_set_valid_q;
  assign fault_set_o        = fault_set_q;
  assign home_multi_valid_o = home_multi_bank_hot;
  assign home_multi_row_o   = home_multi_row;

  assign repair_done_o      = repaired;
  assign unrepaired_o       = unrepaired;
  assign deferred_o         = deferred;

  // ==========================================================================
  // Error log
  // ==========================================================================

  // The record of each event follows it through the lookup and update
  // stages, so that it leaves on port 0 in the cycle in which its outcome
  // (repaired, unrepaired or deferred) leaves on port 1. Records therefore
  // leave in intake order, and one event has at most one outcome.
  logic     update_log_valid_q;
  log_rec_t update_log_q;
  logic     result_log_valid_q;
  log_rec_t result_log_q;
  log_rec_t event_record;
  logic     outcome;
  log_rec_t outcome_record;

  // Reports carry their lowest failing bit, found here off the intake path.
  // A handed-over host read is logged as the host read it is.
  always_comb begin
    event_record = event_log;
    if (event_log.kind == LogMarch || event_log.kind == LogBoot) begin
      event_record.bitpos = (|event_data.mask) ? lowest_bit(event_data.mask) : '0;
    end
    if (handover_q) begin
      event_record.kind = LogHostUe;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_log_valid_q <= 1'b0;
      result_log_valid_q <= 1'b0;
    end else begin
      update_log_valid_q <= event_valid;
      result_log_valid_q <= update_log_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_valid) begin
      update_log_q <= event_record;
    end
    if (update_log_valid_q) begin
      result_log_q <= update_log_q;
    end
  end

  assign outcome = repaired || unrepaired || deferred;

  always_comb begin
    outcome_record      = '0;
    outcome_record.bank = result_log_q.bank;
    outcome_record.row  = result_log_q.row;
    if (repaired) begin
      outcome_record.kind  = LogRepaired;
      outcome_record.entry = result_log_q.entry;
    end else if (unrepaired) begin
      outcome_record.kind = LogUnrepaired;
    end else begin
      outcome_record.kind = LogDeferred;
    end
  end

  assign log_valid_o[0] = result_log_valid_q && (result_log_q.kind != LogNone);
  assign log_o[0]       = result_log_q;
  assign log_valid_o[1] = outcome;
  assign log_o[1]       = outcome_record;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(FaultPairOrdered_A, |fault_set_valid_o |-> fault_set_o.bit_p < fault_set_o.bit_q)
  `HF_ASSERT_KNOWN(FaultSetKnown_A, fault_set_valid_o)
  `HF_ASSERT_KNOWN(HomeMultiKnown_A, home_multi_valid_o)
  `HF_ASSERT_KNOWN(ResultKnown_A, {repair_done_o, unrepaired_o, deferred_o})
  `HF_ASSERT_KNOWN(LogValidKnown_A, log_valid_o)
  // The marks belong to the event in the intake register
  `HF_ASSERT(
      ReadableOfEvent_A,
      readable_q |-> event_valid && (event_data.kind == EvUncorr) && (event_log.kind == LogHostUe))
  `HF_ASSERT(
      HandoverOfEvent_A,
      handover_q |-> event_valid && (event_data.kind == EvUncorr) && (event_log.kind == LogScrubUe))
  // One outcome an event, in the cycle after its update stage
  `HF_ASSERT(OneOutcome_A, $onehot0({repaired, unrepaired, deferred}))
  `HF_ASSERT(OutcomeOfEvent_A, outcome |-> result_log_valid_q)
  `HF_ASSERT(OutcomeWord_A,
             outcome |-> result_log_q.bank == unrepaired_bank && result_log_q.row == unrepaired_row)

  // A merged pair report with two or more bits has its repair command
  // accepted at most DispatchMax cycles after the take, when no older entry
  // of its bank wants or runs a pair and no repair of its bank is pending
  // ahead of it (older, dispatched or offered). The entry that runs the
  // bank's pair is the report's own. The report sits in the intake register
  // one cycle after the take. The count is the testbench's own.
`ifndef SYNTHESIS
`ifndef HF_NO_SVA
  localparam int unsigned DispatchW = $clog2(DispatchMax + 2);

  typedef logic [DispatchW-1:0] dispatch_age_t;

  logic [NumBanks-1:0] work_ahead_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : g_dispatch_bound
    logic          armed_q;
    dispatch_age_t age_q;
    logic          report_multi;
    entry_vec_t    in_bank;
    entry_vec_t    ahead;

    for (genvar i = 0; i < DiagEntries; i++) begin : g_entry
      assign in_bank[i] = (entry_bank[i] == bank_t'(b));
    end

    always_comb begin
      ahead = '0;
      for (int i = 0; i < DiagEntries; i++) begin
        if (diag_run[i] && in_bank[i]) begin
          ahead = ahead | older_than[i];
        end
      end
    end

    assign work_ahead_bank[b] = |(ahead & in_bank & (pending | diag_want | diag_run));
    assign report_multi = event_valid && (event_data.kind == EvPair) && event_data.multi
                       && (event_data.bank == bank_t'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q <= 1'b0;
        age_q   <= '0;
      end else if (report_multi) begin
        armed_q <= !rep_busy[b] && !rep_valid_o[b] && !work_ahead_bank[b];
        age_q   <= dispatch_age_t'(2);
      end else if (rep_valid_o[b] && rep_ready_i[b]) begin
        armed_q <= 1'b0;
      end else if (age_q != '1) begin
        age_q <= age_q + dispatch_age_t'(1);
      end
    end

    `HF_ASSERT(
        DispatchBound_A,
        armed_q && !(rep_valid_o[b] && rep_ready_i[b]) |-> age_q < dispatch_age_t'(DispatchMax))
    `HF_ASSERT(
        DispatchBoundAt_A,
        armed_q && rep_valid_o[b] && rep_ready_i[b] |-> age_q <= dispatch_age_t'(DispatchMax))
  end
`endif
`endif

  `HF_ASSERT(PairOnlyToFreeBank_A, (pair_valid_o & ~pair_busy) == '0)

endmodule : hf_diag
