// ----------------------------------------------------------------------------
// hf_diag_cam.sv : diagnosis CAM with lookup and update stages
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_diag_cam
  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_diag_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Event from the intake register, with the syndrome of its read
    input logic        event_valid_i,
    input diag_event_t event_i,
    input syndrome_t   event_syndrome_i,

    // Entry view for dispatch
    output entry_vec_t                   pending_o,
    output entry_vec_t                   multi_o,
    output entry_vec_t                   forced_o,
    output entry_vec_t                   spare_o,
    output entry_vec_t                   diag_want_o,
    output entry_vec_t                   diag_run_o,
    output entry_vec_t                   renew_o,
    output logic                         settle_o,
    output logic                         settle_multi_o,
    output entry_vec_t                   update_slot_o,
    output bank_t      [DiagEntries-1:0] entry_bank_o,
    output row_t       [DiagEntries-1:0] entry_row_o,
    output entry_vec_t [DiagEntries-1:0] older_than_o,
    output entry_vec_t                   hold_o,
    output entry_vec_t                   pair_hold_o,
    output logic                         single_hold_o,

    // Room for an event that may need a new entry, registered
    output logic room_o,
    output logic march_room_o,

    // Picks from dispatch, applied at the next edge
    input entry_vec_t dispatch_i,
    input entry_vec_t diag_pick_i,

    // Completion taken this cycle (frees the bank for dispatch)
    output logic  done_valid_o,
    output bank_t done_bank_o,

    // Results, registered pulses
    output logic      repaired_o,
    output logic      unrepaired_o,
    output logic      deferred_o,
    output bank_t     unrepaired_bank_o,
    output row_t      unrepaired_row_o,
    output logic      home_multi_o,
    output bank_t     home_multi_bank_o,
    output row_t      home_multi_row_o,
    output logic      fault_set_o,
    output bank_t     fault_set_bank_o,
    output phys_row_t fault_set_row_o,
    output code_t     fault_set_mask_o
);

  // ==========================================================================
  // Entries and age
  // ==========================================================================

  entry_ctl_t   [DiagEntries-1:0] ctl_q;
  entry_data_t  [DiagEntries-1:0] data_q;
  entry_vec_t   [DiagEntries-1:0] older_than;

  entry_vec_t                     valid_vec;
  entry_vec_t                     idle_vec;
  entry_vec_t                     pending_vec;
  entry_vec_t                     multi_vec;
  entry_vec_t                     forced_vec;
  entry_vec_t                     busy_vec;
  entry_vec_t                     held_vec;
  entry_vec_t                     unrepaired_vec;
  entry_vec_t                     diag_want_vec;
  entry_vec_t                     record_vec;
  entry_count_t                   record_count_q;

  for (genvar i = 0; i < DiagEntries; i++) begin : g_view
    assign valid_vec[i]      = ctl_q[i].valid;
    assign idle_vec[i]       = ctl_q[i].valid && (ctl_q[i].state == StIdle);
    assign pending_vec[i]    = ctl_q[i].valid && (ctl_q[i].state == StPending);
    assign busy_vec[i]       = ctl_q[i].valid && (ctl_q[i].state == StBusy);
    assign held_vec[i]       = ctl_q[i].valid && (ctl_q[i].state == StHeld);
    assign unrepaired_vec[i] = ctl_q[i].cls == DiagUnrepaired;
    assign multi_vec[i]      = ctl_q[i].cls == DiagHardMulti;

    assign pending_o[i]      = pending_vec[i];
    assign multi_o[i]        = multi_vec[i];
    assign forced_vec[i]     = ctl_q[i].valid && ctl_q[i].forced;
    assign forced_o[i]       = forced_vec[i];
    assign spare_o[i]        = data_q[i].phys[PhysRowW-1];
    assign diag_want_vec[i]  = ctl_q[i].valid && (ctl_q[i].state == StDiagWant);
    assign record_vec[i]     = idle_vec[i] && unrepaired_vec[i];
    assign diag_want_o[i]    = diag_want_vec[i];
    assign diag_run_o[i]     = ctl_q[i].valid && (ctl_q[i].state == StDiagWait);
    assign entry_bank_o[i]   = data_q[i].bank;
    assign entry_row_o[i]    = data_q[i].row;
  end

  assign older_than_o = older_than;

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  // Update-stage registers, read here to forward its write
  logic        update_valid_q;
  diag_event_t update_event_q;
  syndrome_t   update_syndrome_q;
  logic        update_hit_q;
  entry_vec_t  update_slot_q;

  // Update-stage decisions, from the update logic below
  logic        allocate;
  logic        release_entry;
  entry_vec_t  update_changed;

  entry_vec_t  key_match;
  entry_vec_t  lookup_hit;
  logic        forward_match;
  entry_vec_t  free_vec;
  entry_vec_t  idle_free;
  entry_vec_t  single_pending;
  entry_vec_t  unrepaired_free;
  entry_vec_t  victim;
  entry_vec_t  claim;
  logic        lookup_any;
  logic        event_creates;

  for (genvar i = 0; i < DiagEntries; i++) begin : g_match
    assign key_match[i] = ctl_q[i].valid
                       && (data_q[i].bank == event_i.bank)
                       && (data_q[i].row == event_i.row);
  end

  // A slot that the update stage allocates or frees this cycle answers
  // with its new contents, to avoid a duplicate key on back-to-back events.
  assign forward_match  = (update_event_q.bank == event_i.bank)
                        && (update_event_q.row == event_i.row);
  assign update_changed = (allocate || release_entry) ? update_slot_q : '0;
  assign lookup_hit     = (key_match & ~update_changed)
                        | ((allocate && forward_match) ? update_slot_q : '0);
  assign lookup_any = |lookup_hit;

  // Replacement order: free, oldest idle, oldest pending or held single,
  // then oldest unrepaired record. Each unrepaired record keeps its word
  // from being counted again, so records are replaced only while at least
  // RecordsKept of them are held, not counting one under update.
  logic records_many;

  assign free_vec = ~valid_vec & ~update_slot_q;
  assign idle_free = idle_vec & ~unrepaired_vec & ~update_slot_q;
  assign single_pending = (pending_vec | held_vec) & ~multi_vec & ~forced_vec & ~update_slot_q;
  assign unrepaired_free = idle_vec & unrepaired_vec & ~update_slot_q;
  assign records_many = (record_count_q > entry_count_t'(RecordsKept))
                     || ((record_count_q == entry_count_t'(RecordsKept))
                         && !(|(update_slot_q & record_vec)));

  always_comb begin
    if (|free_vec) begin
      victim = lowest_of(free_vec);
    end else if (|idle_free) begin
      victim = oldest_of(idle_free, older_than);
    end else if (|single_pending) begin
      victim = oldest_of(single_pending, older_than);
    end else if (records_many) begin
      victim = oldest_of(unrepaired_free, older_than);
    end else begin
      victim = '0;
    end
  end

  assign event_creates = event_valid_i && creates_entry(event_i.kind, event_i.mask);
  assign claim = (event_creates && !lookup_any) ? victim : '0;

  // Dispatch leaves alone the slot being updated by an event that can
  // rewrite a pending entry and, while a new entry may displace a pending
  // single, every pending single. Pair picks leave alone only a slot that a
  // report is merged into, the one event that changes an entry waiting for
  // a pair. The holds are decoded from the registered event kind, so that
  // no merge or compare feeds the dispatch, and other events of the word
  // never hold it back.
  logic update_report;
  logic update_rewrites;

  assign update_report = update_event_q.kind inside {EvElement, EvPair, EvBoot};
  assign update_rewrites = update_report || (update_event_q.kind == EvAlloc);

  assign hold_o = update_slot_q & ({DiagEntries{update_rewrites}}
                | ({DiagEntries{update_event_q.kind == EvUncorr}} & ~multi_vec));
  assign pair_hold_o = update_slot_q & {DiagEntries{update_report}};
  assign single_hold_o = event_creates && !(|free_vec) && !(|idle_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      update_hit_q   <= 1'b0;
      update_slot_q  <= '0;
    end else begin
      update_valid_q <= event_valid_i;
      update_hit_q   <= event_valid_i && lookup_any;
      update_slot_q  <= !event_valid_i ? '0 : lookup_any ? lookup_hit : claim;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_valid_i) begin
      update_event_q    <= event_i;
      update_syndrome_q <= event_syndrome_i;
    end
  end

  // ==========================================================================
  // Hold-off of flagged words
  // ==========================================================================

  logic       epoch_d;
  entry_vec_t expire;
  entry_vec_t flagged_vec;
  entry_vec_t epoch_vec;

  for (genvar i = 0; i < DiagEntries; i++) begin : g_flag
    assign flagged_vec[i] = ctl_q[i].flagged;
    assign epoch_vec[i]   = ctl_q[i].epoch;
  end

  hf_diag_holdoff u_holdoff (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_vec),
      .flagged_i   (flagged_vec),
      .flag_epoch_i(epoch_vec),
      .epoch_o     (epoch_d),
      .expire_o    (expire)
  );

  // ==========================================================================
  // Room for new entries
  // ==========================================================================

  // The March and software stall rather than defer a word: their requests
  // are taken only while enough replaceable entries remain for them and for
  // the events already on the way. Unrepaired records count as replaceable
  // only once many of them pile up, so that a few are never displaced and
  // counted twice, and many can never stall the March for good. The flag
  // of cycle t comes from the entries of cycle t-1, which leave out the
  // events granted in the four cycles before t, so an event granted in t
  // finds an entry with more than four open, unless a waiting single-fault
  // repair is dispatched or unrepaired records are replaced down to 15 in
  // those cycles. The report or request is then deferred.
  localparam int unsigned EventsInFlight = 4;

  entry_vec_t open_vec;
  entry_vec_t march_wait_vec;
  logic       enough_room;
  logic       room_q;
  logic       march_room_q;

  assign open_vec = (~valid_vec | idle_vec | ((pending_vec | held_vec) & ~multi_vec & ~forced_vec))
                  & ~record_vec;
  assign enough_room = (count_members(
      open_vec
  ) > entry_count_t'(EventsInFlight)) || (record_count_q >= entry_count_t'(RecordsKept));

  // A held multi-fault word waits for an element report that may sit behind
  // a stalled one on the same port, so the March stall is lifted while one
  // exists. A report may then find no room and is deferred. Pair reports
  // have a port of their own and never wait for room.
  assign march_wait_vec = held_vec & multi_vec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q       <= 1'b0;
      march_room_q <= 1'b0;
    end else begin
      room_q       <= enough_room;
      march_room_q <= enough_room || (|march_wait_vec);
    end
  end

  assign room_o       = room_q;
  assign march_room_o = march_room_q;

  // ==========================================================================
  // Update stage
  // ==========================================================================

  entry_ctl_t  old_ctl;
  entry_data_t old_data;

  always_comb begin
    old_ctl  = '0;
    old_data = '0;
    for (int i = 0; i < DiagEntries; i++) begin
      old_ctl  = old_ctl | (ctl_q[i] & {$bits(entry_ctl_t) {update_slot_q[i]}});
      old_data = old_data | (data_q[i] & {$bits(entry_data_t) {update_slot_q[i]}});
    end

    // A flag that expires in this cycle no longer holds a read back
    old_ctl.flagged = old_ctl.flagged && !(|(expire & update_slot_q));
  end


  logic        update_write;
  logic        renew;
  entry_ctl_t  next_ctl;
  entry_data_t next_data;
  logic        repaired;
  logic        unrepaired;
  logic        deferred;
  logic        home_multi;
  logic        fault_set;
  code_t       merged_mask;
  logic        record_in;

  hf_diag_merge u_merge (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .update_valid_i   (update_valid_q),
      .update_hit_i     (update_hit_q),
      .update_event_i   (update_event_q),
      .update_syndrome_i(update_syndrome_q),
      .old_ctl_i        (old_ctl),
      .old_data_i       (old_data),
      .claimed_i        (|update_slot_q),
      .epoch_i          (epoch_d),
      .write_o          (update_write),
      .allocate_o       (allocate),
      .release_o        (release_entry),
      .renew_o          (renew),
      .next_ctl_o       (next_ctl),
      .next_data_o      (next_data),
      .repaired_o       (repaired),
      .unrepaired_o     (unrepaired),
      .deferred_o       (deferred),
      .home_multi_o     (home_multi),
      .fault_set_o      (fault_set),
      .merged_mask_o    (merged_mask),
      .record_in_o      (record_in)
  );

  assign done_valid_o = update_valid_q && (update_event_q.kind == EvDone);
  assign done_bank_o  = update_event_q.bank;

  // ==========================================================================
  // Entry registers
  // ==========================================================================

  for (genvar i = 0; i < DiagEntries; i++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctl_q[i] <= '0;
      end else if (update_write && update_slot_q[i]) begin
        ctl_q[i] <= next_ctl;
      end else if (dispatch_i[i]) begin
        ctl_q[i].state      <= StBusy;
        ctl_q[i].sent_multi <= (ctl_q[i].cls == DiagHardMulti);
      end else if (diag_pick_i[i]) begin
        ctl_q[i].state <= StDiagWait;
      end else if (expire[i]) begin
        ctl_q[i].flagged <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (update_write && update_slot_q[i]) begin
        data_q[i] <= next_data;
      end
    end
  end

  // Unrepaired records held, kept beside the entries so that the
  // replacement choice needs no adder tree. RecordCount_A checks the count
  // against the entries.
  logic old_record;
  logic record_out;

  assign old_record = old_ctl.valid && (old_ctl.state == StIdle) && (old_ctl.cls == DiagUnrepaired);
  assign record_out = old_record && (allocate || (update_valid_q && update_hit_q
                                                  && (update_event_q.kind == EvAlloc)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_count_q <= '0;
    end else if (record_in) begin
      record_count_q <= record_count_q + 1'b1;
    end else if (record_out) begin
      record_count_q <= record_count_q - 1'b1;
    end
  end

  // ==========================================================================
  // Age order
  // ==========================================================================

  hf_diag_age u_age (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .renew_i     (renew),
      .slot_i      (update_slot_q),
      .older_than_o(older_than)
  );

  assign renew_o = renew ? update_slot_q : '0;

  // An entry that keeps its age and turns pending at this edge, which a
  // registered age check of dispatch has not seen yet
  assign settle_o = update_write && !renew && next_ctl.valid && (next_ctl.state == StPending);
  assign settle_multi_o = (next_ctl.cls == DiagHardMulti);
  assign update_slot_o = update_slot_q;

  // ==========================================================================
  // Result registers
  // ==========================================================================

  logic      repaired_q;
  logic      unrepaired_q;
  logic      deferred_q;
  logic      home_multi_q;
  logic      fault_set_q;
  bank_t     result_bank_q;
  row_t      result_row_q;
  phys_row_t fault_row_q;
  code_t     fault_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repaired_q   <= 1'b0;
      unrepaired_q <= 1'b0;
      deferred_q   <= 1'b0;
      home_multi_q <= 1'b0;
      fault_set_q  <= 1'b0;
    end else begin
      repaired_q   <= update_valid_q && repaired;
      unrepaired_q <= update_valid_q && unrepaired;
      deferred_q   <= update_valid_q && deferred;
      home_multi_q <= update_valid_q && home_multi;
      fault_set_q  <= update_valid_q && fault_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_valid_q) begin
      result_bank_q <= update_event_q.bank;
      result_row_q  <= update_event_q.row;
      fault_row_q   <= update_event_q.phys;
      fault_mask_q  <= merged_mask;
    end
  end

  assign repaired_o        = repaired_q;
  assign unrepaired_o      = unrepaired_q;
  assign deferred_o        = deferred_q;
  assign unrepaired_bank_o = result_bank_q;
  assign unrepaired_row_o  = result_row_q;
  assign home_multi_o      = home_multi_q;
  assign home_multi_bank_o = result_bank_q;
  assign home_multi_row_o  = result_row_q;
  assign fault_set_o       = fault_set_q;
  assign fault_set_bank_o  = result_bank_q;
  assign fault_set_row_o   = fault_row_q;
  assign fault_set_mask_o  = fault_mask_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic                      key_duplicate;
  entry_vec_t [NumBanks-1:0] busy_in_bank;
  logic       [NumBanks-1:0] bank_busy_twice;

  always_comb begin
    key_duplicate = 1'b0;
    for (int i = 0; i < DiagEntries; i++) begin
      for (int j = i + 1; j < DiagEntries; j++) begin
        if (ctl_q[i].valid && ctl_q[j].valid
            && data_q[i].bank == data_q[j].bank && data_q[i].row == data_q[j].row) begin
          key_duplicate = 1'b1;
        end
      end
    end
  end

  // A flag is held by an idle entry only, so the expiry never meets a
  // dispatch or a pair pick
  entry_vec_t flag_vec;

  assign flag_vec = valid_vec & flagged_vec;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_busy
    for (genvar i = 0; i < DiagEntries; i++) begin : g_entry_busy
      assign busy_in_bank[b][i] = busy_vec[i] && (data_q[i].bank == bank_t'(b));
    end
    assign bank_busy_twice[b] = |(busy_in_bank[b] & (busy_in_bank[b] - 1'b1));
  end

  `HF_ASSERT(KeyOnce_A, !key_duplicate)
  `HF_ASSERT(OneRepairPerBank_A, !(|bank_busy_twice))
  `HF_ASSERT(LookupOneHot_A, $onehot0(lookup_hit))
  `HF_ASSERT(ClaimOneHot_A, $onehot0(claim))
  `HF_ASSERT(SlotOneHot_A, $onehot0(update_slot_q))
  `HF_ASSERT(DispatchPending_A, (dispatch_i & ~pending_vec) == '0)
  `HF_ASSERT(DispatchNotHeld_A, ((dispatch_i | diag_pick_i) & claim) == '0)
  // A pick never meets a write of its entry at the same edge
  `HF_ASSERT(DispatchNotRewritten_A, update_write |-> (dispatch_i & update_slot_q) == '0)
  `HF_ASSERT(PairPickNotRewritten_A, update_write |-> (diag_pick_i & update_slot_q) == '0)
  `HF_ASSERT(RecordCount_A, record_count_q == count_members(record_vec))
  `HF_ASSERT(RecordStep_A, !(record_in && record_out))
  `HF_ASSERT(
      RecordReplacedMany_A,
      allocate && |(update_slot_q & record_vec) |-> record_count_q >= entry_count_t'(RecordsKept))
  `HF_ASSERT(AllocateIntoClaim_A, allocate |-> $onehot(update_slot_q))
  `HF_ASSERT(FlagIdle_A, (flag_vec & ~idle_vec) == '0)
  // A held repair that resumes is renewed, never settled with its age
  `HF_ASSERT(SettleNotHeld_A, settle_o |-> old_ctl.state != StHeld)
  `HF_ASSERT_KNOWN(SlotKnown_A, update_slot_q)
  `HF_ASSERT_KNOWN(ValidKnown_A, valid_vec)

  `HF_COVER(CamFull_C, &valid_vec)
  `HF_COVER(ForwardHit_C, event_valid_i && allocate && forward_match)
  `HF_COVER(ReplaceIdle_C, allocate && |(update_slot_q & idle_vec))
  `HF_COVER(ReplacePending_C, allocate && |(update_slot_q & pending_vec))
  `HF_COVER(Deferred_C, update_valid_q && deferred)
  `HF_COVER(RecordReplaced_C, allocate && |(update_slot_q & record_vec))

`ifdef HF_FORMAL
  KeyOnce_F :
  assert property (@(posedge clk_i) !rst_ni || !key_duplicate);
  OneRepairPerBank_F :
  assert property (@(posedge clk_i) !rst_ni || !(|bank_busy_twice));
`endif

endmodule : hf_diag_cam
