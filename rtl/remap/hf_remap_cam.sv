// ----------------------------------------------------------------------------
// hf_remap_cam.sv : remap entries, pointers, lookup and selectors
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_remap_cam
  import hf_pkg::*;
  import hf_remap_pkg::*;
#(
    parameter int unsigned NumLookup  = 1,
    // Fewer entries only for proofs at small sizes
    parameter int unsigned NumEntries = NumSpares
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Lookup in L
    input  row_t       [NumLookup-1:0] lookup_row_i,
    output remap_hit_t [NumLookup-1:0] lookup_o,

    // Table updates
    input cam_cmd_t cmd_i,
    input logic     fire_i,
    input logic     home_multi_valid_i,
    input row_t     home_multi_row_i,
    input logic     retire_valid_i,
    input spare_t   retire_index_i,
    input logic     pass_start_i,

    // Registered search of the command row
    input  row_t   search_row_i,
    output logic   search_hit_o,
    output spare_t search_index_o,
    output logic   search_cancellable_o,

    // Pointer state
    output ptr_t rc2f_o,
    output ptr_t rc1f_o,
    output logic full_o,
    output logic no_free_o,
    output logic settled_o,
    output logic rc2f_tested_o,
    output logic rc1f_tested_o,
    output logic stale_o,

    // Registered selectors: the two lowest cancellable single-fault entries,
    // the lowest single-fault entry when it is not cancellable, the next
    // free spare due for its retest
    output logic   victim_found_o,
    output spare_t victim_index_o,
    output row_t   victim_row_o,
    output logic   victim2_found_o,
    output spare_t victim2_index_o,
    output row_t   victim2_row_o,
    output logic   skip_found_o,
    output spare_t skip_index_o,
    output logic   due_found_o,
    output spare_t due_index_o,

    // Entry flags, for victims the control holds
    output logic [NumEntries-1:0] cancellable_o,
    output logic [NumEntries-1:0] home_ok_o,
    output logic [NumEntries-1:0] home_due_o,

    // Home-row reports as registered here, for a word still in migration
    output logic home_multi_valid_o,
    output row_t home_multi_row_o,

    // Read-out
    input  spare_t        table_index_i,
    output remap_entry_t  table_entry_o,
    output change_count_t change_count_o
);

  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned TreeLeaves = 1 << EntryW;

  typedef logic [EntryW-1:0] entry_index_t;

  // Lowest two set bits of a part of a vector. An index reads zero when its
  // bit is not found.
  typedef struct packed {
    logic   first_found;
    spare_t first;
    logic   second_found;
    spare_t second;
  } lowest_two_t;

  function automatic lowest_two_t leaf_of(logic set, spare_t index);
    return '{first_found: set, first: set ? index : '0, second_found: 1'b0, second: '0};
  endfunction

  // The low half holds the lower indices
  function automatic lowest_two_t merge_lowest(lowest_two_t low, lowest_two_t high);
    lowest_two_t both;
    both.first_found = low.first_found || high.first_found;
    both.first = low.first_found ? low.first : high.first;
    both.second_found = low.second_found ||
                        (low.first_found ? high.first_found : high.second_found);
    both.second = low.second_found ? low.second : (low.first_found ? high.first : high.second);
    return both;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  remap_entry_t [NumEntries-1:0] entry_d, entry_q;
  logic [NumEntries-1:0] tested_d, tested_q;
  logic [NumEntries-1:0] due_d, due_q;
  logic [NumEntries-1:0] home_ok_d, home_ok_q;
  logic [NumEntries-1:0] home_due_d, home_due_q;
  ptr_t rc2f_d, rc2f_q;
  ptr_t rc1f_d, rc1f_q;
  logic stale_d, stale_q;
  logic home_multi_valid_q;
  row_t home_multi_row_q;
  change_count_t change_count_q;
  remap_entry_t table_entry_q;

  logic [NumEntries-1:0] valid_vec;
  logic [NumEntries-1:0] free_vec;
  logic [NumEntries-1:0] single_vec;
  logic [NumEntries-1:0] cancel_vec;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      valid_vec[i]  = (entry_q[i].state == EntValid);
      free_vec[i]   = (entry_q[i].state == EntFree);
      single_vec[i] = valid_vec[i] && !entry_q[i].multi;
      cancel_vec[i] = single_vec[i] && entry_q[i].cancellable;
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  // One compare level per entry and an OR tree for the index. At most one
  // entry matches, so the OR of the matching indices is the index.
  for (genvar k = 0; k < NumLookup; k++) begin : g_lookup
    logic   [NumEntries-1:0] match;
    spare_t                  index;

    always_comb begin
      index = '0;
      for (int i = 0; i < NumEntries; i++) begin
        match[i] = valid_vec[i] && (entry_q[i].row == lookup_row_i[k]);
        index    = index | (match[i] ? spare_t'(i) : '0);
      end
    end

    assign lookup_o[k] = '{hit: (match != '0), index: index};
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  entry_index_t rc2f_index;
  entry_index_t rc1f_index;
  logic full;
  logic rc2f_free;
  logic rc1f_free;
  logic rc2f_retired;
  logic rc1f_retired;

  assign rc2f_index    = rc2f_q[EntryW-1:0];
  assign rc1f_index    = rc1f_q[EntryW-1:0];
  assign full          = (rc2f_q > rc1f_q);
  assign rc2f_free     = free_vec[rc2f_index];
  assign rc1f_free     = free_vec[rc1f_index];
  assign rc2f_retired  = (entry_q[rc2f_index].state == EntRetired);
  assign rc1f_retired  = (entry_q[rc1f_index].state == EntRetired);

  assign rc2f_o        = rc2f_q;
  assign rc1f_o        = rc1f_q;
  assign full_o        = full;
  assign no_free_o     = (free_vec == '0);
  assign settled_o     = full || (rc2f_free && rc1f_free);
  assign rc2f_tested_o = tested_q[rc2f_index];
  assign rc1f_tested_o = tested_q[rc1f_index];
  assign stale_o       = stale_q;

  // ==========================================================================
  // Next state
  // ==========================================================================

  entry_index_t op_index;
  entry_index_t old_index;
  entry_index_t retire_index;

  assign op_index     = entry_index_t'(cmd_i.index);
  assign old_index    = entry_index_t'(cmd_i.old_index);
  assign retire_index = entry_index_t'(retire_index_i);

  remap_entry_t [NumEntries-1:0] entry_base;
  remap_entry_t [NumEntries-1:0] entry_op;
  logic [NumEntries-1:0] tested_base;
  logic [NumEntries-1:0] tested_op;
  logic [NumEntries-1:0] due_base;
  logic [NumEntries-1:0] due_op;
  logic [NumEntries-1:0] home_ok_base;
  logic [NumEntries-1:0] home_ok_op;
  logic [NumEntries-1:0] home_due_base;
  logic [NumEntries-1:0] home_due_op;
  ptr_t rc2f_base;
  ptr_t rc2f_op;
  ptr_t rc1f_base;
  ptr_t rc1f_op;
  logic ptr_op;
  logic visible_base;
  logic visible_op;
  logic visible;
  logic visible_q;

  // A pending pointer update holds the pointer steps, fired or not
  assign ptr_op = (cmd_i.op == CamValid) || (cmd_i.op == CamFree) || (cmd_i.op == CamSkip);

  // Home-row reports, boot retires and pointer steps
  always_comb begin
    entry_base    = entry_q;
    tested_base   = tested_q;
    due_base      = due_q;
    home_ok_base  = home_ok_q;
    home_due_base = pass_start_i ? (home_due_q | single_vec) : home_due_q;
    rc2f_base     = rc2f_q;
    rc1f_base     = rc1f_q;
    visible_base  = 1'b0;

    if (home_multi_valid_q) begin
      for (int i = 0; i < NumEntries; i++) begin
        if (valid_vec[i] && (entry_q[i].row == home_multi_row_q) && entry_q[i].cancellable) begin
          entry_base[i].cancellable = 1'b0;
          home_ok_base[i]           = 1'b0;
          visible_base              = 1'b1;
        end
      end
    end

    if (retire_valid_i && free_vec[retire_index]) begin
      entry_base[retire_index].state = EntRetired;
      tested_base[retire_index]      = 1'b0;
      visible_base                   = 1'b1;
    end

    // Step each pointer past a retired entry, RC2F first so that the two
    // never cross by more than one
    if (!ptr_op && !full) begin
      if (rc2f_retired) begin
        rc2f_base    = rc2f_q + ptr_t'(1);
        visible_base = 1'b1;
      end else if (rc1f_retired) begin
        rc1f_base    = rc1f_q - ptr_t'(1);
        visible_base = 1'b1;
      end
    end
  end

  // Control update on top, selected last by the fire strobe because a commit
  // fires on the bank grant, which settles late in the cycle
  always_comb begin
    entry_op    = entry_base;
    tested_op   = tested_base;
    due_op      = due_base;
    home_ok_op  = home_ok_base;
    home_due_op = home_due_base;
    rc2f_op     = rc2f_base;
    rc1f_op     = rc1f_base;
    visible_op  = 1'b0;

    unique case (cmd_i.op)
      CamTestPass: begin
        if (free_vec[op_index]) begin
          tested_op[op_index] = 1'b1;
          due_op[op_index]    = 1'b0;
        end
      end
      CamTestFail: begin
        if (free_vec[op_index]) begin
          entry_op[op_index].state = EntRetired;
          tested_op[op_index]      = 1'b0;
          due_op[op_index]         = 1'b0;
          visible_op               = 1'b1;
        end
      end
      CamValid: begin
        entry_op[op_index] = '{
            cancellable: cmd_i.cancellable,
            multi: cmd_i.multi,
            state: EntValid,
            row: cmd_i.row
        };
        tested_op[op_index] = 1'b0;
        due_op[op_index] = 1'b0;
        home_ok_op[op_index] = 1'b0;
        home_due_op[op_index] = 1'b0;
        if (cmd_i.old_valid) begin
          entry_op[old_index].state = EntRetired;
          home_ok_op[old_index]     = 1'b0;
          home_due_op[old_index]    = 1'b0;
        end
        if (cmd_i.multi) begin
          rc2f_op = ptr_t'(cmd_i.index) + ptr_t'(1);
        end else begin
          rc1f_op = ptr_t'(cmd_i.index) - ptr_t'(1);
        end
        visible_op = 1'b1;
      end
      // Single-fault entries below the victim join the multi region with it
      // or under it, and both pointers move past the retired entries between
      CamFree: begin
        for (int i = 0; i < NumEntries; i++) begin
          if (single_vec[i] && (entry_index_t'(i) < op_index)) begin
            entry_op[i].multi       = 1'b1;
            entry_op[i].cancellable = 1'b0;
            home_ok_op[i]           = 1'b0;
            home_due_op[i]          = 1'b0;
          end
        end
        entry_op[op_index].state       = EntFree;
        entry_op[op_index].multi       = 1'b0;
        entry_op[op_index].cancellable = 1'b0;
        tested_op[op_index]            = 1'b0;
        due_op[op_index]               = 1'b0;
        home_ok_op[op_index]           = 1'b0;
        home_due_op[op_index]          = 1'b0;
        rc2f_op                        = ptr_t'(cmd_i.index);
        rc1f_op                        = ptr_t'(cmd_i.index);
        visible_op                     = 1'b1;
      end
      CamSkip: begin
        for (int i = 0; i < NumEntries; i++) begin
          if (single_vec[i] && (entry_index_t'(i) <= op_index)) begin
            entry_op[i].multi       = 1'b1;
            entry_op[i].cancellable = 1'b0;
            home_ok_op[i]           = 1'b0;
            home_due_op[i]          = 1'b0;
          end
        end
        rc2f_op    = ptr_t'(cmd_i.index) + ptr_t'(1);
        rc1f_op    = ptr_t'(cmd_i.index);
        visible_op = 1'b1;
      end
      CamHomePass: begin
        if (single_vec[op_index]) begin
          home_ok_op[op_index]  = entry_base[op_index].cancellable;
          home_due_op[op_index] = 1'b0;
        end
      end
      CamHomeFail: begin
        if (single_vec[op_index]) begin
          entry_op[op_index].cancellable = 1'b0;
          home_ok_op[op_index]           = 1'b0;
          home_due_op[op_index]          = 1'b0;
          visible_op                     = 1'b1;
        end
      end
      default: ;
    endcase
  end

  assign entry_d = fire_i ? entry_op : entry_base;
  assign tested_d = fire_i ? tested_op : tested_base;
  assign rc2f_d = fire_i ? rc2f_op : rc2f_base;
  assign rc1f_d = fire_i ? rc1f_op : rc1f_base;
  assign home_ok_d = fire_i ? home_ok_op : home_ok_base;
  assign home_due_d = fire_i ? home_due_op : home_due_base;
  assign visible = visible_base || (fire_i && visible_op);

  // A new pass wins over a test that ends in the same cycle
  assign due_d = pass_start_i ? '1 : (fire_i ? due_op : due_base);

  // The pass start only marks spares and victims for their retests, which
  // no selector that a repair uses depends on
  assign stale_d = visible || (fire_i && (cmd_i.op != CamNone));

  // ==========================================================================
  // Registered search and selectors
  // ==========================================================================

  logic search_hit_d, search_hit_q;
  spare_t search_index_d, search_index_q;
  logic [NumEntries-1:0] search_match;
  logic [NumEntries-1:0] due_cand;
  logic victim_found_d, victim_found_q;
  spare_t victim_index_d, victim_index_q;
  logic victim2_found_d, victim2_found_q;
  spare_t victim2_index_d, victim2_index_q;
  logic   lowest_found;
  spare_t lowest_index;
  logic skip_found_d, skip_found_q;
  spare_t skip_index_d, skip_index_q;
  logic due_found_d, due_found_q;
  spare_t due_index_d, due_index_q;

  always_comb begin
    search_index_d = '0;
    for (int i = 0; i < NumEntries; i++) begin
      search_match[i] = valid_vec[i] && (entry_q[i].row == search_row_i);
      search_index_d  = search_index_d | (search_match[i] ? spare_t'(i) : '0);
    end
    search_hit_d = (search_match != '0);
  end

  // Victims are named once at most one entry is free, so that they are
  // prepared before the CAM fills and not for every single-fault repair
  // long before. The second victim is the lowest candidate once the lowest
  // is cleared. Both selections, and the count of free entries, come from
  // trees of pairs, because a borrow chain through the 64 entries does not
  // fit in the cycle.
  lowest_two_t [2*TreeLeaves-1:1] cancel_node;
  lowest_two_t [2*TreeLeaves-1:1] free_node;
  logic few_free;

  always_comb begin
    for (int i = 0; i < TreeLeaves; i++) begin
      cancel_node[TreeLeaves+i] = leaf_of((i < NumEntries) && cancel_vec[i], spare_t'(i));
      free_node[TreeLeaves+i]   = leaf_of((i < NumEntries) && free_vec[i], spare_t'(i));
    end
    for (int n = TreeLeaves - 1; n >= 1; n--) begin
      cancel_node[n] = merge_lowest(cancel_node[2*n], cancel_node[2*n+1]);
      free_node[n]   = merge_lowest(free_node[2*n], free_node[2*n+1]);
    end
  end

  assign few_free        = !free_node[1].second_found;
  assign victim_found_d  = few_free && cancel_node[1].first_found;
  assign victim_index_d  = few_free ? cancel_node[1].first : '0;
  assign victim2_found_d = few_free && cancel_node[1].second_found;
  assign victim2_index_d = few_free ? cancel_node[1].second : '0;
  assign due_cand        = free_vec & due_q;

  // Lowest index first
  always_comb begin
    lowest_found = 1'b0;
    lowest_index = '0;
    due_found_d  = 1'b0;
    due_index_d  = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (single_vec[i]) begin
        lowest_found = 1'b1;
        lowest_index = spare_t'(i);
      end
      if (due_cand[i]) begin
        due_found_d = 1'b1;
        due_index_d = spare_t'(i);
      end
    end
  end

  assign skip_found_d         = lowest_found && !entry_q[entry_index_t'(lowest_index)].cancellable;
  assign skip_index_d         = lowest_index;

  assign search_hit_o         = search_hit_q;
  assign search_index_o       = search_index_q;
  assign search_cancellable_o = entry_q[entry_index_t'(search_index_q)].cancellable;
  assign victim_found_o       = victim_found_q;
  assign victim_index_o       = victim_index_q;
  assign victim_row_o         = entry_q[entry_index_t'(victim_index_q)].row;
  assign victim2_found_o      = victim2_found_q;
  assign victim2_index_o      = victim2_index_q;
  assign victim2_row_o        = entry_q[entry_index_t'(victim2_index_q)].row;
  assign skip_found_o         = skip_found_q;
  assign skip_index_o         = skip_index_q;
  assign cancellable_o        = cancel_vec;
  assign home_ok_o            = home_ok_q;
  assign home_due_o           = home_due_q;
  assign due_found_o          = due_found_q;
  assign due_index_o          = due_index_q;
  assign home_multi_valid_o   = home_multi_valid_q;
  assign home_multi_row_o     = home_multi_row_q;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q            <= '0;
      tested_q           <= '0;
      due_q              <= '0;
      home_ok_q          <= '0;
      home_due_q         <= '0;
      rc2f_q             <= '0;
      rc1f_q             <= ptr_t'(NumEntries - 1);
      stale_q            <= 1'b1;
      home_multi_valid_q <= 1'b0;
      home_multi_row_q   <= '0;
      search_hit_q       <= 1'b0;
      search_index_q     <= '0;
      victim_found_q     <= 1'b0;
      victim_index_q     <= '0;
      victim2_found_q    <= 1'b0;
      victim2_index_q    <= '0;
      skip_found_q       <= 1'b0;
      skip_index_q       <= '0;
      due_found_q        <= 1'b0;
      due_index_q        <= '0;
      change_count_q     <= '0;
      visible_q          <= 1'b0;
      table_entry_q      <= '0;
    end else begin
      entry_q            <= entry_d;
      tested_q           <= tested_d;
      due_q              <= due_d;
      home_ok_q          <= home_ok_d;
      home_due_q         <= home_due_d;
      rc2f_q             <= rc2f_d;
      rc1f_q             <= rc1f_d;
      stale_q            <= stale_d;
      home_multi_valid_q <= home_multi_valid_i;
      home_multi_row_q   <= home_multi_row_i;
      search_hit_q       <= search_hit_d;
      search_index_q     <= search_index_d;
      victim_found_q     <= victim_found_d;
      victim_index_q     <= victim_index_d;
      victim2_found_q    <= victim2_found_d;
      victim2_index_q    <= victim2_index_d;
      skip_found_q       <= skip_found_d;
      skip_index_q       <= skip_index_d;
      due_found_q        <= due_found_d;
      due_index_q        <= due_index_d;
      change_count_q     <= change_count_q + ChangeW'(visible_q);
      visible_q          <= visible;
      table_entry_q      <= entry_q[entry_index_t'(table_index_i)];
    end
  end

  assign table_entry_o  = table_entry_q;
  assign change_count_o = change_count_q;

  // ==========================================================================
  // Invariants
  // ==========================================================================

  logic row_dup;
  logic multi_misplaced;
  logic single_misplaced;
  logic free_misplaced;
  logic ptr_out_of_range;
  logic regions_overlap;
  logic lookup_wrong;

  always_comb begin
    row_dup          = 1'b0;
    multi_misplaced  = 1'b0;
    single_misplaced = 1'b0;
    free_misplaced   = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = i + 1; j < NumEntries; j++) begin
        if (valid_vec[i] && valid_vec[j] && (entry_q[i].row == entry_q[j].row)) begin
          row_dup = 1'b1;
        end
      end
      if (valid_vec[i] && entry_q[i].multi && (ptr_t'(i) >= rc2f_q)) begin
        multi_misplaced = 1'b1;
      end
      if (single_vec[i] && (ptr_t'(i) <= rc1f_q)) begin
        single_misplaced = 1'b1;
      end
      if (free_vec[i] && ((ptr_t'(i) < rc2f_q) || (ptr_t'(i) > rc1f_q))) begin
        free_misplaced = 1'b1;
      end
    end
  end

  assign ptr_out_of_range = (rc2f_q < ptr_t'(0)) || (rc2f_q > ptr_t'(NumEntries)) ||
                            (rc1f_q < ptr_t'(-1)) || (rc1f_q >= ptr_t'(NumEntries));
  assign regions_overlap = (rc2f_q > rc1f_q + ptr_t'(1));

  always_comb begin
    lookup_wrong = 1'b0;
    for (int k = 0; k < NumLookup; k++) begin
      if (lookup_o[k].hit && !(valid_vec[entry_index_t'(lookup_o[k].index)] &&
                               (entry_q[entry_index_t'(lookup_o[k].index)].row == lookup_row_i[k])))
      begin
        lookup_wrong = 1'b1;
      end
    end
  end

  logic old_same_row;
  logic rehome_wrong;
  logic home_wrong;

  // Only cancellable single-fault entries are prepared, and only single-fault
  // entries wait for a retest of their home row
  assign home_wrong   = ((home_ok_q & ~cancel_vec) != '0) || ((home_due_q & ~single_vec) != '0);

  assign old_same_row = valid_vec[old_index] && (entry_q[old_index].row == cmd_i.row);
  assign rehome_wrong = fire_i && (cmd_i.op == CamValid) && cmd_i.old_valid && !old_same_row;

  `HF_ASSERT(RowOnce_A, !row_dup)
  `HF_ASSERT(MultiBelowRc2f_A, !multi_misplaced)
  `HF_ASSERT(SingleAboveRc1f_A, !single_misplaced)
  `HF_ASSERT(FreeBetween_A, !free_misplaced)
  `HF_ASSERT(PtrRange_A, !ptr_out_of_range)
  `HF_ASSERT(RegionsApart_A, !regions_overlap)
  `HF_ASSERT(LookupValid_A, !lookup_wrong)
  `HF_ASSERT(
      ValidAtPointer_A,
      fire_i && cmd_i.op == CamValid |-> ptr_t'(cmd_i.index) == (cmd_i.multi ? rc2f_q : rc1f_q))
  `HF_ASSERT(ValidNeedsFree_A, fire_i && cmd_i.op == CamValid |-> free_vec[op_index] && !full)
  `HF_ASSERT(FreeNeedsSingle_A,
             fire_i && cmd_i.op == CamFree |-> cancel_vec[op_index] && free_vec == '0)
  `HF_ASSERT(SkipNeedsSingle_A,
             fire_i && cmd_i.op == CamSkip |-> single_vec[op_index] && free_vec == '0)
  `HF_ASSERT(FireHasOp_A, fire_i |-> cmd_i.op != CamNone)
  `HF_ASSERT(HomeOnVictim_A, !home_wrong)
  `HF_ASSERT(RehomeOldValid_A, !rehome_wrong)
  `HF_ASSERT_KNOWN(LookupKnown_A, lookup_o)
  `HF_ASSERT_KNOWN(CmdKnown_A, {fire_i, cmd_i.op})

  `HF_COVER(Full_C, full)
  `HF_COVER(PointerSkipsRetired_C, !ptr_op && !full && (rc2f_retired || rc1f_retired))
  `HF_COVER(BothPointersOneEntry_C, rc2f_q == rc1f_q)

`ifdef HF_FORMAL
  RowOnce_F :
  assert property (@(posedge clk_i) !row_dup);
  MultiBelowRc2f_F :
  assert property (@(posedge clk_i) !multi_misplaced);
  SingleAboveRc1f_F :
  assert property (@(posedge clk_i) !single_misplaced);
  FreeBetween_F :
  assert property (@(posedge clk_i) !free_misplaced);
  PtrRange_F :
  assert property (@(posedge clk_i) !ptr_out_of_range);
  RegionsApart_F :
  assert property (@(posedge clk_i) !regions_overlap);
  LookupValid_F :
  assert property (@(posedge clk_i) !lookup_wrong);
  RehomeOldValid_F :
  assert property (@(posedge clk_i) !rehome_wrong);
  HomeOnVictim_F :
  assert property (@(posedge clk_i) !home_wrong);
`endif

endmodule : hf_remap_cam
