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

  localparam int unsigned NumPairs = DiagEntries * (DiagEntries - 1) / 2;

  // Position of the age bit of entries i < j
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * DiagEntries - ((i * (i + 1)) >> 1) + j - i - 1;
  endfunction

  // Events that make an entry when their key is not in the CAM
  function automatic logic creates_entry(event_kind_e kind, code_t mask);
    unique case (kind)
      EvUncorr, EvRecur, EvAlloc: return 1'b1;
      EvElement, EvPair, EvBoot:  return |mask;
      default:                    return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Entries and age
  // ==========================================================================

  entry_ctl_t   [DiagEntries-1:0] ctl_q;
  entry_data_t  [DiagEntries-1:0] data_q;
  logic         [   NumPairs-1:0] age_q;  // entry i older than entry j, for i < j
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

    for (genvar j = 0; j < DiagEntries; j++) begin : g_older
      if (j < i) begin : g_lower
        assign older_than[i][j] = age_q[pair_index(j, i)];
      end else if (j > i) begin : g_upper
        assign older_than[i][j] = !age_q[pair_index(i, j)];
      end else begin : g_self
        assign older_than[i][j] = 1'b0;
      end
    end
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

  // A flag set in one epoch of the free-running counter is cleared when the
  // next epoch ends, between 65,537 and 131,072 cycles later. One epoch bit
  // per entry replaces a counter per entry.
  logic       [HoldOffW-1:0] holdoff_q;
  logic                      epoch_q;
  logic                      epoch_d;
  logic                      epoch_end;
  entry_vec_t                expire;

  assign epoch_end = (holdoff_q == '1);
  assign epoch_d   = epoch_q ^ epoch_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q <= '0;
      epoch_q   <= 1'b0;
    end else begin
      holdoff_q <= holdoff_q + 1'b1;
      epoch_q   <= epoch_d;
    end
  end

  for (genvar i = 0; i < DiagEntries; i++) begin : g_expire
    assign expire[i] = epoch_end && ctl_q[i].flagged && (ctl_q[i].epoch != epoch_q);
  end

  // The March and software stall rather than defer a word: their requests
  // are taken only while enough replaceable entries remain for them and for
  // the events already on the way. Unrepaired records count as replaceable
  // only once many of them pile up, so that a few are never displaced and
  // counted twice, and many can never stall the March for good.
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

  // Merge with the bits already proven on the same physical row
  logic  same_row;
  code_t base_mask;
  code_t merged_mask;
  logic  merged_any;
  logic  merged_two;
  logic  base_two;
  logic  new_bits;
  logic  room;
  logic  creates;

  assign same_row    = update_hit_q && (old_data.phys == update_event_q.phys);
  assign base_mask   = same_row ? old_data.mask : '0;
  assign merged_mask = base_mask | update_event_q.mask;
  assign merged_any  = |merged_mask;
  assign merged_two  = at_least_two(merged_mask);
  assign base_two    = at_least_two(base_mask);
  assign new_bits    = |(update_event_q.mask & ~base_mask);
  assign room        = |update_slot_q;
  assign creates     = creates_entry(update_event_q.kind, update_event_q.mask);

  logic        update_write;
  logic        requeue;
  logic        wake;
  entry_ctl_t  next_ctl;
  entry_data_t next_data;
  logic        repaired;
  logic        unrepaired;
  logic        deferred;
  logic        home_multi;
  logic        fault_set;
  diag_class_e report_cls;
  logic        report_wait;
  diag_state_e need_state;

  // Class after a report, for an entry that is not unrepaired
  always_comb begin
    if (merged_two) begin
      report_cls = DiagHardMulti;
    end else if (old_ctl.cls == DiagHardMulti) begin
      report_cls = DiagHardMulti;
    end else if (old_ctl.cls == DiagUncorr && report_wait) begin
      report_cls = DiagUncorr;
    end else if (merged_any) begin
      report_cls = DiagHardSingle;
    end else begin
      report_cls = old_ctl.cls;
    end
  end

  // A word that still reads uncorrectable is not moved: its repair waits for
  // a read or element that finds it readable, unless the pair is listed
  assign need_state = (update_event_q.readable || merged_two) ? StPending : StHeld;

  // The read repeats the error that flagged the word
  logic same_syndrome;

  assign same_syndrome = (update_syndrome_q == old_data.syndrome);

  // Diagnosis still owes the verdict on this entry
  assign report_wait = (old_ctl.state == StDiagWant)
                    || (old_ctl.state == StDiagWait && update_event_q.kind != EvPair);

  always_comb begin
    update_write  = 1'b0;
    requeue       = 1'b0;
    wake          = 1'b0;
    allocate      = 1'b0;
    release_entry = 1'b0;
    next_ctl      = old_ctl;
    next_data     = old_data;
    repaired      = 1'b0;
    unrepaired    = 1'b0;
    deferred      = 1'b0;
    home_multi    = 1'b0;
    fault_set     = 1'b0;

    if (update_valid_q && !update_hit_q && creates) begin
      // New entry
      if (room) begin
        allocate            = 1'b1;
        update_write        = 1'b1;
        next_ctl.valid      = 1'b1;
        next_ctl.forced     = 1'b0;
        next_ctl.sent_multi = 1'b0;
        next_ctl.counted    = 1'b0;
        next_ctl.flagged    = 1'b0;
        next_data.bank      = update_event_q.bank;
        next_data.row       = update_event_q.row;
        next_data.phys      = update_event_q.phys;
        next_data.mask      = update_event_q.mask;
        next_data.syndrome  = update_syndrome_q;
        unique case (update_event_q.kind)
          EvUncorr, EvRecur: begin
            next_ctl.cls   = DiagUncorr;
            next_ctl.state = StDiagWant;
          end
          EvAlloc: begin
            next_ctl.cls    = update_event_q.multi ? DiagHardMulti : DiagHardSingle;
            next_ctl.state  = StPending;
            next_ctl.forced = 1'b1;
          end
          default: begin
            next_ctl.cls   = update_event_q.multi ? DiagHardMulti : DiagHardSingle;
            next_ctl.state = need_state;
          end
        endcase
      end else begin
        deferred = 1'b1;
      end
      fault_set = merged_two && !update_event_q.pair_set;

    end else if (update_valid_q && update_hit_q) begin
      unique case (update_event_q.kind)

        // Read uncorrectable: diagnose again unless a diagnosis or a
        // multi-fault repair is under way, or a pair found no bit, the word
        // has not read correctable since, the syndrome is the flag's and the
        // hold-off runs. A read merged with a readable one in the bank
        // queue counts as seen readable.
        EvUncorr: begin
          if ((old_ctl.state == StIdle && old_ctl.cls != DiagUnrepaired
               && !(old_ctl.flagged && same_syndrome && !update_event_q.readable))
              || (old_ctl.state == StPending && old_ctl.cls == DiagHardSingle
                  && !old_ctl.forced)) begin
            update_write       = 1'b1;
            requeue            = 1'b1;
            next_ctl.state     = StDiagWant;
            next_ctl.cls       = (old_ctl.cls == DiagHardMulti) ? DiagHardMulti : DiagUncorr;
            next_ctl.flagged   = 1'b0;
            next_data.phys     = update_event_q.phys;
            next_data.mask     = base_mask;
            next_data.syndrome = update_syndrome_q;
          end
        end

        // The word reads correctable again: a held repair can go, and a
        // flagged word has been rewritten
        EvReadable: begin
          if (old_ctl.state == StHeld && update_event_q.readable) begin
            update_write   = 1'b1;
            next_ctl.state = StPending;
          end
          if (old_ctl.flagged && update_event_q.readable) begin
            update_write = 1'b1;
            next_ctl.flagged = 1'b0;
          end
        end

        // A verified scrub write-back: a flagged word has been rewritten
        EvLogOnly: begin
          if (old_ctl.flagged) begin
            update_write     = 1'b1;
            next_ctl.flagged = 1'b0;
          end
        end

        // Recurring scrub error: an idle word is diagnosed again, a held
        // repair can go because the word read correctable, and anything
        // under way already covers it
        EvRecur: begin
          if (old_ctl.state == StIdle && old_ctl.cls != DiagUnrepaired) begin
            update_write       = 1'b1;
            requeue            = 1'b1;
            next_ctl.flagged   = 1'b0;
            next_ctl.state     = StDiagWant;
            next_ctl.cls       = (old_ctl.cls == DiagHardMulti) ? DiagHardMulti : DiagUncorr;
            next_data.phys     = update_event_q.phys;
            next_data.mask     = base_mask;
            next_data.syndrome = update_syndrome_q;
          end else if (old_ctl.state == StHeld) begin
            update_write   = 1'b1;
            next_ctl.state = StPending;
          end
        end

        // Reports merge into the mask of the physical row. The merged report
        // of a pair gives the verdict the entry waits for.
        EvElement, EvPair, EvBoot: begin
          update_write   = 1'b1;
          next_data.phys = update_event_q.phys;
          next_data.mask = merged_mask;
          fault_set      = merged_two && !base_two && !update_event_q.pair_set;
          if (old_ctl.cls != DiagUnrepaired) begin
            next_ctl.cls = report_cls;
          end
          if (merged_any) begin
            next_ctl.flagged = 1'b0;
          end
          unique case (old_ctl.state)
            StIdle: begin
              if (old_ctl.cls != DiagUnrepaired && new_bits) begin
                wake           = 1'b1;
                next_ctl.state = need_state;
              end
            end
            StDiagWant: begin
              if (merged_two) begin
                next_ctl.state = StPending;
              end
            end
            StDiagWait: begin
              if (update_event_q.kind == EvPair) begin
                next_ctl.state   = merged_any ? need_state : StIdle;
                next_ctl.flagged = !merged_any;
                next_ctl.epoch   = epoch_d;
              end
            end
            StHeld: begin
              if (update_event_q.readable || (merged_two && !base_two)) begin
                next_ctl.state = StPending;
              end
            end
            default: begin
            end
          endcase
        end

        // Completion of the repair that is out for this entry. A completion
        // carries the home row as its physical row, so base_two holds only
        // for two bits proven on the home row, never for a class that
        // software gave.
        EvDone: begin
          update_write = 1'b1;
          unique case (update_event_q.outcome)
            RepRepaired: begin
              release_entry  = 1'b1;
              next_ctl.valid = 1'b0;
              repaired       = 1'b1;
              home_multi     = base_two && !old_ctl.sent_multi;
            end
            RepUnrepaired: begin
              if (old_ctl.sent_multi) begin
                next_ctl.cls     = DiagUnrepaired;
                next_ctl.state   = StIdle;
                next_ctl.counted = 1'b1;
                unrepaired       = !old_ctl.counted;
              end else if (old_ctl.cls == DiagHardMulti) begin
                next_ctl.state = StPending;
              end else begin
                next_ctl.state = StIdle;
              end
            end
            RepIgnored: begin
              release_entry  = 1'b1;
              next_ctl.valid = 1'b0;
              home_multi     = base_two;
            end
            // The locked read was uncorrectable and nothing moved
            RepAborted: begin
              next_ctl.state = StHeld;
            end
            default: begin
            end
          endcase
        end

        // Software allocation
        EvAlloc: begin
          if (old_ctl.state == StIdle || old_ctl.state == StPending) begin
            update_write     = 1'b1;
            wake             = (old_ctl.state == StIdle);
            next_ctl.forced  = 1'b1;
            next_ctl.flagged = 1'b0;
            next_ctl.state   = StPending;
            if (update_event_q.multi) begin
              next_ctl.cls = DiagHardMulti;
            end else if (old_ctl.cls != DiagHardMulti) begin
              next_ctl.cls = DiagHardSingle;
            end
          end
        end

        default: begin
        end
      endcase

    end else if (update_valid_q && update_event_q.kind == EvDone) begin
      // Entry gone, which the assertions rule out; the count still follows
      repaired = (update_event_q.outcome == RepRepaired);
    end
  end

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
  // replacement choice needs no adder tree. The two ways in and out are
  // decoded from the event rather than from next_ctl, which keeps the
  // counter off the merge logic; RecordCount_A checks the two against
  // each other.
  logic old_record;
  logic record_in;
  logic record_out;

  assign old_record = old_ctl.valid && (old_ctl.state == StIdle) && (old_ctl.cls == DiagUnrepaired);
  assign record_in = update_valid_q && update_hit_q && (update_event_q.kind == EvDone)
                  && (update_event_q.outcome == RepUnrepaired) && old_ctl.sent_multi;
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

  // A new entry, one that asks for a pair again, and an idle entry woken by
  // a new finding become the youngest, so that pairs and repairs of a bank
  // are served in the order their findings were taken
  logic renew;

  assign renew = allocate || requeue || wake;
  assign renew_o = renew ? update_slot_q : '0;

  // An entry that keeps its age and turns pending at this edge, which a
  // registered age check of dispatch has not seen yet
  assign settle_o = update_write && !renew && next_ctl.valid && (next_ctl.state == StPending);
  assign settle_multi_o = (next_ctl.cls == DiagHardMulti);
  assign update_slot_o = update_slot_q;

  for (genvar i = 0; i < DiagEntries; i++) begin : g_age_row
    for (genvar j = i + 1; j < DiagEntries; j++) begin : g_age_col
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          age_q[pair_index(i, j)] <= 1'b0;
        end else if (renew && update_slot_q[j]) begin
          age_q[pair_index(i, j)] <= 1'b1;
        end else if (renew && update_slot_q[i]) begin
          age_q[pair_index(i, j)] <= 1'b0;
        end
      end
    end
  end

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

  // Age of each flag, kept for the assertions only
  localparam int unsigned HoldOffLength = 1 << HoldOffW;
  localparam int unsigned FlagAgeW = HoldOffW + 2;

  typedef logic [FlagAgeW-1:0] flag_age_t;

  entry_vec_t flag_vec;
  flag_age_t  flag_age_q[DiagEntries];

  for (genvar i = 0; i < DiagEntries; i++) begin : g_flag_age
    assign flag_vec[i] = ctl_q[i].valid && ctl_q[i].flagged;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flag_age_q[i] <= '0;
      end else if (!flag_vec[i]) begin
        flag_age_q[i] <= flag_age_t'(1);
      end else if (flag_age_q[i] != '1) begin
        flag_age_q[i] <= flag_age_q[i] + 1'b1;
      end
    end

    // The hold-off ends between 65,537 and 131,072 cycles after the flag
    `HF_ASSERT(HoldOffShort_A, expire[i] |-> flag_age_q[i] > flag_age_t'(HoldOffLength))
    `HF_ASSERT(HoldOffLong_A, flag_vec[i] |-> flag_age_q[i] <= flag_age_t'(2 * HoldOffLength))
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_busy
    for (genvar i = 0; i < DiagEntries; i++) begin : g_entry_busy
      assign busy_in_bank[b][i] = busy_vec[i] && (data_q[i].bank == bank_t'(b));
    end
    assign bank_busy_twice[b] = |(busy_in_bank[b] & (busy_in_bank[b] - 1'b1));
  end

  // A renewed entry is younger than every other entry
  for (genvar i = 0; i < DiagEntries; i++) begin : g_renew
    `HF_ASSERT(RenewYoungest_A, renew_o[i] |=> &(older_than[i] | (entry_vec_t'(1) << i)))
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
  `HF_ASSERT(
      PairReportWaited_A,
      update_valid_q && (update_event_q.kind == EvPair) |-> update_hit_q && old_ctl.state == StDiagWait)
  // Every finding lands in an entry or is deferred, never counted unrepaired
  `HF_ASSERT(FindingKept_A, update_valid_q && creates |-> update_hit_q || allocate || deferred)
  `HF_ASSERT(UnrepairedOnlyDone_A, update_valid_q && unrepaired |-> update_event_q.kind == EvDone)
  `HF_ASSERT(RecordCount_A, record_count_q == count_members(record_vec))
  `HF_ASSERT(RecordStep_A, !(record_in && record_out))
  `HF_ASSERT(
      RecordReplacedMany_A,
      allocate && |(update_slot_q & record_vec) |-> record_count_q >= entry_count_t'(RecordsKept))
  `HF_ASSERT(
      DoneFindsBusy_A,
      update_valid_q && update_event_q.kind == EvDone |-> update_hit_q && old_ctl.state == StBusy)
  `HF_ASSERT(AllocateIntoClaim_A, allocate |-> $onehot(update_slot_q))
  // A flag is held by an idle entry only, so the expiry never meets a
  // dispatch or a pair pick
  `HF_ASSERT(FlagIdle_A, (flag_vec & ~idle_vec) == '0)
  `HF_ASSERT_KNOWN(SlotKnown_A, update_slot_q)
  `HF_ASSERT_KNOWN(ValidKnown_A, valid_vec)

  `HF_COVER(CamFull_C, &valid_vec)
  `HF_COVER(ForwardHit_C, event_valid_i && allocate && forward_match)
  `HF_COVER(ReplaceIdle_C, allocate && |(update_slot_q & idle_vec))
  `HF_COVER(ReplacePending_C, allocate && |(update_slot_q & pending_vec))
  `HF_COVER(Deferred_C, update_valid_q && deferred)
  `HF_COVER(RecordReplaced_C, allocate && |(update_slot_q & record_vec))
  `HF_COVER(
      FlagHeld_C,
      update_valid_q && update_hit_q && update_event_q.kind == EvUncorr && old_ctl.flagged && same_syndrome)
  `HF_COVER(FlagOtherSyndrome_C, requeue && old_ctl.flagged && !same_syndrome)
  `HF_COVER(FlagExpired_C, |expire)
  `HF_COVER(IdleWoken_C, wake && next_ctl.state == StPending)
  `HF_COVER(HeldSettled_C, settle_o && old_ctl.state == StHeld)

`ifdef HF_FORMAL
  KeyOnce_F :
  assert property (@(posedge clk_i) !rst_ni || !key_duplicate);
  OneRepairPerBank_F :
  assert property (@(posedge clk_i) !rst_ni || !(|bank_busy_twice));
`endif

endmodule : hf_diag_cam
