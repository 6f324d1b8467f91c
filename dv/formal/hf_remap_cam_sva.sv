// ----------------------------------------------------------------------------
// hf_remap_cam_sva.sv : remap CAM contract, lookup and pointer checks
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_remap_cam_sva
  import hf_pkg::*;
  import hf_remap_pkg::*;
#(
    parameter int unsigned NumLookup  = 1,
    parameter int unsigned NumEntries = NumSpares
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input remap_entry_t [NumEntries-1:0] entry_i,
    input ptr_t                          rc2f_i,
    input ptr_t                          rc1f_i,
    input logic                          settled_i,
    // verilator lint_off UNUSEDSIGNAL
    // The cancellable flag of a command is not part of the contract
    input cam_cmd_t                      cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          fire_i,
    input logic                          retire_valid_i,
    input spare_t                        retire_index_i,
    input row_t         [ NumLookup-1:0] lookup_row_i,
    input remap_hit_t   [ NumLookup-1:0] lookup_i
);

  localparam int unsigned EntryW = $clog2(NumEntries);

  // Up to NumEntries + 1 pointer steps before the table is full or settled
  localparam int unsigned SettleLimit = NumEntries + 1;
  localparam int unsigned SettleW = $clog2(SettleLimit + 2);

  // ==========================================================================
  // Entry classes
  // ==========================================================================

  logic [NumEntries-1:0] valid;
  logic [NumEntries-1:0] single;
  logic [NumEntries-1:0] retired;
  logic [NumEntries-1:0] state_undefined;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      valid[i]           = (entry_i[i].state == EntValid);
      single[i]          = valid[i] && !entry_i[i].multi;
      retired[i]         = (entry_i[i].state == EntRetired);
      state_undefined[i] = (entry_i[i].state > EntRetired);
    end
  end

  // ==========================================================================
  // Command contract
  // ==========================================================================

  // The control allocates a free entry at the pointer of the class, for a
  // row that has no entry unless it re-homes that entry. It frees or skips a
  // single-fault entry only while no entry is free and no cancellable
  // single-fault entry lies below it, frees only a cancellable one, and
  // reports home-row tests on single-fault entries. It names entries of this
  // table only.
  logic full;
  logic no_free;
  logic op_index_free;
  logic op_index_single;
  logic op_index_cancellable;
  logic old_same_row;
  logic index_out_of_range;
  logic valid_row_taken;
  logic victim_not_lowest;
  logic op_undefined;

  assign full = (rc2f_i > rc1f_i);
  assign no_free = (valid | retired) == '1;
  assign op_index_free = (entry_i[cmd_i.index[EntryW-1:0]].state == EntFree);
  assign op_index_single = single[cmd_i.index[EntryW-1:0]];
  assign op_index_cancellable = op_index_single && entry_i[cmd_i.index[EntryW-1:0]].cancellable;
  assign old_same_row    = valid[cmd_i.old_index[EntryW-1:0]] &&
                           (entry_i[cmd_i.old_index[EntryW-1:0]].row == cmd_i.row);

  always_comb begin
    index_out_of_range = (32'(cmd_i.index) >= NumEntries) ||
                         (cmd_i.old_valid && (32'(cmd_i.old_index) >= NumEntries)) ||
                         (retire_valid_i && (32'(retire_index_i) >= NumEntries));
    valid_row_taken = 1'b0;
    victim_not_lowest = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      if (valid[i] && (entry_i[i].row == cmd_i.row) &&
          !(cmd_i.old_valid && (cmd_i.old_index == spare_t'(i)))) begin
        valid_row_taken = 1'b1;
      end
      if (single[i] && entry_i[i].cancellable && (spare_t'(i) < cmd_i.index)) begin
        victim_not_lowest = 1'b1;
      end
    end
    op_undefined = 1'b0;
  end

  logic valid_broken;
  logic cancel_broken;
  logic home_broken;
  logic contract_broken;

  assign valid_broken = (cmd_i.op == CamValid) &&
                        ((ptr_t'(cmd_i.index) != (cmd_i.multi ? rc2f_i : rc1f_i)) ||
                         !op_index_free || full || valid_row_taken ||
                         (cmd_i.old_valid && !old_same_row));
  assign cancel_broken = ((cmd_i.op == CamFree) || (cmd_i.op == CamSkip)) &&
                         (!op_index_single || !no_free || victim_not_lowest ||
                          ((cmd_i.op == CamFree) && !op_index_cancellable));
  assign home_broken = ((cmd_i.op == CamHomePass) || (cmd_i.op == CamHomeFail)) && !op_index_single;
  assign contract_broken = fire_i && (index_out_of_range || op_undefined || valid_broken ||
                                      cancel_broken || home_broken);

  // ==========================================================================
  // Lookup
  // ==========================================================================

  // Each port must return exactly the valid entry that holds its row
  logic   [NumLookup-1:0] found;
  spare_t [NumLookup-1:0] found_index;
  logic   [NumLookup-1:0] lookup_wrong;

  always_comb begin
    for (int k = 0; k < NumLookup; k++) begin
      found[k]       = 1'b0;
      found_index[k] = '0;
      for (int i = NumEntries - 1; i >= 0; i--) begin
        if (valid[i] && (entry_i[i].row == lookup_row_i[k])) begin
          found[k]       = 1'b1;
          found_index[k] = spare_t'(i);
        end
      end
      lookup_wrong[k] = (lookup_i[k].hit != found[k]) ||
                        (found[k] && (lookup_i[k].index != found_index[k]));
    end
  end

  // ==========================================================================
  // Retired entries and pointer settling
  // ==========================================================================

  logic [NumEntries-1:0] retired_q;
  logic [SettleW-1:0] unsettled_q;
  logic pointer_pending;

  // Only a cancellation frees a valid entry and only a re-home retires one
  logic [NumEntries-1:0] released;
  logic [NumEntries-1:0] valid_q;
  logic [NumEntries-1:0] released_q;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      released[i] = fire_i && (((cmd_i.op == CamFree) && (cmd_i.index == spare_t'(i))) ||
                               ((cmd_i.op == CamValid) && cmd_i.old_valid &&
                                (cmd_i.old_index == spare_t'(i))));
    end
  end

  // Pointer updates held by the control stop the pointer steps
  assign pointer_pending = (cmd_i.op == CamValid) || (cmd_i.op == CamFree) || (cmd_i.op == CamSkip);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q   <= '0;
      valid_q     <= '0;
      released_q  <= '0;
      unsettled_q <= '0;
    end else begin
      retired_q <= retired;
      valid_q <= valid;
      released_q <= released;
      unsettled_q <= (settled_i || pointer_pending) ? '0 :
                     (unsettled_q == SettleW'(SettleLimit + 1)) ? unsettled_q : unsettled_q + 1'b1;
    end
  end

  logic   mapping_lost;

  // A victim that joins the multi region leaves the pointers crossed by
  // exactly one, and a cancellation leaves both on the freed entry
  logic   skip_q;
  logic   free_q;
  spare_t op_index_q;
  logic   skip_wrong;
  logic   free_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q     <= 1'b0;
      free_q     <= 1'b0;
      op_index_q <= '0;
    end else begin
      skip_q     <= fire_i && (cmd_i.op == CamSkip);
      free_q     <= fire_i && (cmd_i.op == CamFree);
      op_index_q <= cmd_i.index;
    end
  end

  assign skip_wrong = skip_q && ((rc1f_i != ptr_t'(op_index_q)) ||
                                 (rc2f_i != ptr_t'(op_index_q) + ptr_t'(1)));
  assign free_wrong = free_q && ((rc1f_i != ptr_t'(op_index_q)) || (rc2f_i != ptr_t'(op_index_q)) ||
                                 (entry_i[op_index_q[EntryW-1:0]].state != EntFree));

  assign mapping_lost = ((valid_q & ~released_q & ~valid) != '0);

  // Each counted cycle steps one pointer, so the count and the entries left
  // between the pointers never add up to more than the table
  logic retired_revived;
  logic settle_late;
  logic steps_lost;
  ptr_t span;

  assign span            = rc1f_i - rc2f_i + ptr_t'(1);
  assign retired_revived = ((retired_q & ~retired) != '0);
  assign settle_late     = (unsettled_q > SettleW'(SettleLimit));
  assign steps_lost      = (32'(unsettled_q) + 32'(span) > NumEntries);

  `HF_ASSERT(CamContract_A, !contract_broken)
  `HF_ASSERT(StateDefined_A, state_undefined == '0)
  `HF_ASSERT(LookupExact_A, lookup_wrong == '0)
  `HF_ASSERT(RetiredStays_A, !retired_revived)
  `HF_ASSERT(MappingKept_A, !mapping_lost)
  `HF_ASSERT(SkipCrossesByOne_A, !skip_wrong)
  `HF_ASSERT(FreeMeetsPointers_A, !free_wrong)
  `HF_ASSERT(SettleBound_A, !settle_late)
  `HF_ASSERT(SettleSteps_A, !steps_lost)

  `HF_COVER(Rehome_C, fire_i && (cmd_i.op == CamValid) && cmd_i.old_valid)
  `HF_COVER(Cancelled_C, fire_i && (cmd_i.op == CamFree))
  `HF_COVER(LookupHit_C, lookup_i[0].hit)

`ifdef HF_FORMAL
  CamContract_F :
  assert property (@(posedge clk_i) !contract_broken);
  StateDefined_F :
  assert property (@(posedge clk_i) state_undefined == '0);
  LookupExact_F :
  assert property (@(posedge clk_i) lookup_wrong == '0);
  RetiredStays_F :
  assert property (@(posedge clk_i) !retired_revived);
  MappingKept_F :
  assert property (@(posedge clk_i) !mapping_lost);
  SkipCrossesByOne_F :
  assert property (@(posedge clk_i) !skip_wrong);
  FreeMeetsPointers_F :
  assert property (@(posedge clk_i) !free_wrong);
  SettleBound_F :
  assert property (@(posedge clk_i) !settle_late);
  SettleSteps_F :
  assert property (@(posedge clk_i) !steps_lost);
`endif

endmodule : hf_remap_cam_sva

bind hf_remap_cam hf_remap_cam_sva #(
    .NumLookup (NumLookup),
    .NumEntries(NumEntries)
) u_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .entry_i       (entry_q),
    .rc2f_i        (rc2f_q),
    .rc1f_i        (rc1f_q),
    .settled_i     (settled_o),
    .cmd_i         (cmd_i),
    .fire_i        (fire_i),
    .retire_valid_i(retire_valid_i),
    .retire_index_i(retire_index_i),
    .lookup_row_i  (lookup_row_i),
    .lookup_i      (lookup_o)
);
