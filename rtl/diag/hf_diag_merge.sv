// ----------------------------------------------------------------------------
// hf_diag_merge.sv : diagnosis entry merge of the update stage
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_diag_merge
  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_diag_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Event in the update stage and the entry it reads
    input logic        update_valid_i,
    input logic        update_hit_i,
    input diag_event_t update_event_i,
    input syndrome_t   update_syndrome_i,
    input entry_ctl_t  old_ctl_i,
    input entry_data_t old_data_i,
    input logic        claimed_i,
    input logic        epoch_i,

    // Entry written back
    output logic        write_o,
    output logic        allocate_o,
    output logic        release_o,
    output logic        renew_o,
    output entry_ctl_t  next_ctl_o,
    output entry_data_t next_data_o,

    // Results
    output logic  repaired_o,
    output logic  unrepaired_o,
    output logic  deferred_o,
    output logic  home_multi_o,
    output logic  fault_set_o,
    output code_t merged_mask_o,
    output logic  record_in_o
);

  // ==========================================================================
  // Merge
  // ==========================================================================

  // Merge with the bits already proven on the same physical row
  logic  same_row;
  code_t base_mask;
  code_t merged_mask;
  logic  merged_any;
  logic  merged_two;
  logic  base_two;
  logic  new_bits;
  logic  creates;

  assign same_row    = update_hit_i && (old_data_i.phys == update_event_i.phys);
  assign base_mask   = same_row ? old_data_i.mask : '0;
  assign merged_mask = base_mask | update_event_i.mask;
  assign merged_any  = |merged_mask;
  assign merged_two  = at_least_two(merged_mask);
  assign base_two    = at_least_two(base_mask);
  assign new_bits    = |(update_event_i.mask & ~base_mask);
  assign creates     = creates_entry(update_event_i.kind, update_event_i.mask);

  logic        update_write;
  logic        requeue;
  logic        wake;
  logic        resume;
  logic        allocate;
  logic        release_entry;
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
    end else if (old_ctl_i.cls == DiagHardMulti) begin
      report_cls = DiagHardMulti;
    end else if (old_ctl_i.cls == DiagUncorr && report_wait) begin
      report_cls = DiagUncorr;
    end else if (merged_any) begin
      report_cls = DiagHardSingle;
    end else begin
      report_cls = old_ctl_i.cls;
    end
  end

  // A word that still reads uncorrectable is not moved: its repair waits for
  // a read or element that finds it readable, unless the pair is listed
  assign need_state = (update_event_i.readable || merged_two) ? StPending : StHeld;

  // The read repeats the error that flagged the word
  logic same_syndrome;

  assign same_syndrome = (update_syndrome_i == old_data_i.syndrome);

  // Diagnosis still owes the verdict on this entry
  assign report_wait = (old_ctl_i.state == StDiagWant)
                    || (old_ctl_i.state == StDiagWait && update_event_i.kind != EvPair);

  always_comb begin
    update_write  = 1'b0;
    requeue       = 1'b0;
    wake          = 1'b0;
    resume        = 1'b0;
    allocate      = 1'b0;
    release_entry = 1'b0;
    next_ctl      = old_ctl_i;
    next_data     = old_data_i;
    repaired      = 1'b0;
    unrepaired    = 1'b0;
    deferred      = 1'b0;
    home_multi    = 1'b0;
    fault_set     = 1'b0;

    if (update_valid_i && !update_hit_i && creates) begin
      // New entry
      if (claimed_i) begin
        allocate            = 1'b1;
        update_write        = 1'b1;
        next_ctl.valid      = 1'b1;
        next_ctl.forced     = 1'b0;
        next_ctl.sent_multi = 1'b0;
        next_ctl.counted    = 1'b0;
        next_ctl.flagged    = 1'b0;
        next_data.bank      = update_event_i.bank;
        next_data.row       = update_event_i.row;
        next_data.phys      = update_event_i.phys;
        next_data.mask      = update_event_i.mask;
        next_data.syndrome  = update_syndrome_i;
        unique case (update_event_i.kind)
          EvUncorr, EvRecur: begin
            next_ctl.cls   = DiagUncorr;
            next_ctl.state = StDiagWant;
          end
          EvAlloc: begin
            next_ctl.cls    = update_event_i.multi ? DiagHardMulti : DiagHardSingle;
            next_ctl.state  = StPending;
            next_ctl.forced = 1'b1;
          end
          default: begin
            next_ctl.cls   = update_event_i.multi ? DiagHardMulti : DiagHardSingle;
            next_ctl.state = need_state;
          end
        endcase
      end else begin
        deferred = 1'b1;
      end
      fault_set = merged_two && !update_event_i.pair_set;

    end else if (update_valid_i && update_hit_i) begin
      unique case (update_event_i.kind)

        // Read uncorrectable: diagnose again unless a diagnosis or a
        // multi-fault repair is under way, or a pair found no bit, the word
        // has not read correctable since, the syndrome is the flag's and the
        // hold-off runs. A read merged with a readable one in the bank
        // queue counts as seen readable.
        EvUncorr: begin
          if ((old_ctl_i.state == StIdle && old_ctl_i.cls != DiagUnrepaired
               && !(old_ctl_i.flagged && same_syndrome && !update_event_i.readable))
              || (old_ctl_i.state == StPending && old_ctl_i.cls == DiagHardSingle
                  && !old_ctl_i.forced)) begin
            update_write       = 1'b1;
            requeue            = 1'b1;
            next_ctl.state     = StDiagWant;
            next_ctl.cls       = (old_ctl_i.cls == DiagHardMulti) ? DiagHardMulti : DiagUncorr;
            next_ctl.flagged   = 1'b0;
            next_data.phys     = update_event_i.phys;
            next_data.mask     = base_mask;
            next_data.syndrome = update_syndrome_i;
          end
        end

        // The word reads correctable again: a held repair can go, and a
        // flagged word has been rewritten
        EvReadable: begin
          if (old_ctl_i.state == StHeld && update_event_i.readable) begin
            update_write   = 1'b1;
            resume         = 1'b1;
            next_ctl.state = StPending;
          end
          if (old_ctl_i.flagged && update_event_i.readable) begin
            update_write = 1'b1;
            next_ctl.flagged = 1'b0;
          end
        end

        // A verified scrub write-back: a flagged word has been rewritten
        EvLogOnly: begin
          if (old_ctl_i.flagged) begin
            update_write     = 1'b1;
            next_ctl.flagged = 1'b0;
          end
        end

        // Recurring scrub error: an idle word is diagnosed again, a held
        // repair can go because the word read correctable, and anything
        // under way already covers it
        EvRecur: begin
          if (old_ctl_i.state == StIdle && old_ctl_i.cls != DiagUnrepaired) begin
            update_write       = 1'b1;
            requeue            = 1'b1;
            next_ctl.flagged   = 1'b0;
            next_ctl.state     = StDiagWant;
            next_ctl.cls       = (old_ctl_i.cls == DiagHardMulti) ? DiagHardMulti : DiagUncorr;
            next_data.phys     = update_event_i.phys;
            next_data.mask     = base_mask;
            next_data.syndrome = update_syndrome_i;
          end else if (old_ctl_i.state == StHeld) begin
            update_write   = 1'b1;
            resume         = 1'b1;
            next_ctl.state = StPending;
          end
        end

        // Reports merge into the mask of the physical row. The merged report
        // of a pair gives the verdict the entry waits for.
        EvElement, EvPair, EvBoot: begin
          update_write   = 1'b1;
          next_data.phys = update_event_i.phys;
          next_data.mask = merged_mask;
          fault_set      = merged_two && !base_two && !update_event_i.pair_set;
          if (old_ctl_i.cls != DiagUnrepaired) begin
            next_ctl.cls = report_cls;
          end
          if (merged_any) begin
            next_ctl.flagged = 1'b0;
          end
          unique case (old_ctl_i.state)
            StIdle: begin
              if (old_ctl_i.cls != DiagUnrepaired && new_bits) begin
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
              if (update_event_i.kind == EvPair) begin
                next_ctl.state   = merged_any ? need_state : StIdle;
                next_ctl.flagged = !merged_any;
                next_ctl.epoch   = epoch_i;
              end
            end
            StHeld: begin
              if (update_event_i.readable || (merged_two && !base_two)) begin
                resume         = 1'b1;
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
          unique case (update_event_i.outcome)
            RepRepaired: begin
              release_entry  = 1'b1;
              next_ctl.valid = 1'b0;
              repaired       = 1'b1;
              home_multi     = base_two && !old_ctl_i.sent_multi;
            end
            RepUnrepaired: begin
              if (old_ctl_i.sent_multi) begin
                next_ctl.cls     = DiagUnrepaired;
                next_ctl.state   = StIdle;
                next_ctl.counted = 1'b1;
                unrepaired       = !old_ctl_i.counted;
              end else if (old_ctl_i.cls == DiagHardMulti) begin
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
          if (old_ctl_i.state == StIdle || old_ctl_i.state == StPending) begin
            update_write     = 1'b1;
            wake             = (old_ctl_i.state == StIdle);
            next_ctl.forced  = 1'b1;
            next_ctl.flagged = 1'b0;
            next_ctl.state   = StPending;
            if (update_event_i.multi) begin
              next_ctl.cls = DiagHardMulti;
            end else if (old_ctl_i.cls != DiagHardMulti) begin
              next_ctl.cls = DiagHardSingle;
            end
          end
        end

        default: begin
        end
      endcase

    end else if (update_valid_i && update_event_i.kind == EvDone) begin
      // Entry gone, which the assertions rule out; the count still follows
      repaired = (update_event_i.outcome == RepRepaired);
    end
  end

  // A new entry, one that asks for a pair again, and an entry woken from
  // idle or from a held repair become the youngest, so that pairs and
  // repairs of a bank are served in the order their findings were taken.
  // A held repair that kept its age could become pending right after a
  // later word's pair report and go ahead of that word's repair.
  assign renew_o = allocate || requeue || wake || resume;

  assign write_o = update_write;
  assign allocate_o = allocate;
  assign release_o = release_entry;
  assign next_ctl_o = next_ctl;
  assign next_data_o = next_data;
  assign repaired_o = repaired;
  assign unrepaired_o = unrepaired;
  assign deferred_o = deferred;
  assign home_multi_o = home_multi;
  assign fault_set_o = fault_set;
  assign merged_mask_o = merged_mask;

  // An unrepaired record is made only by a multi-fault repair reported
  // unrepaired. It is decoded from the event rather than from next_ctl,
  // which keeps the record counter off the merge logic.
  assign record_in_o = update_valid_i && update_hit_i && (update_event_i.kind == EvDone)
                    && (update_event_i.outcome == RepUnrepaired) && old_ctl_i.sent_multi;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(
      PairReportWaited_A,
      update_valid_i && (update_event_i.kind == EvPair) |-> update_hit_i && old_ctl_i.state == StDiagWait)
  // Every finding lands in an entry or is deferred, never counted unrepaired
  `HF_ASSERT(FindingKept_A, update_valid_i && creates |-> update_hit_i || allocate || deferred)
  `HF_ASSERT(UnrepairedOnlyDone_A, update_valid_i && unrepaired |-> update_event_i.kind == EvDone)
  `HF_ASSERT(
      DoneFindsBusy_A,
      update_valid_i && update_event_i.kind == EvDone |-> update_hit_i && old_ctl_i.state == StBusy)

  `HF_COVER(
      FlagHeld_C,
      update_valid_i && update_hit_i && update_event_i.kind == EvUncorr && old_ctl_i.flagged && same_syndrome)
  `HF_COVER(FlagOtherSyndrome_C, requeue && old_ctl_i.flagged && !same_syndrome)
  `HF_COVER(IdleWoken_C, wake && next_ctl.state == StPending)
  `HF_COVER(HeldResumed_C, resume)

endmodule : hf_diag_merge
