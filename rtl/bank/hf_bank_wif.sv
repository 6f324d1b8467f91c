// ----------------------------------------------------------------------------
// hf_bank_wif.sv : in-flight read-modify-write table
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank_wif
  import hf_pkg::*;
#(
    parameter int unsigned NumQuery = 2,
    parameter int unsigned NumNext  = 1,
    parameter int unsigned IndexW   = $clog2(WifDepth)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Hazard compares
    input  row_t [NumQuery-1:0] query_row_i,
    output logic [NumQuery-1:0] query_hit_o,

    // Compares against the table of the next cycle
    input  row_t [NumNext-1:0] next_row_i,
    output logic [NumNext-1:0] next_hit_o,
    output logic               full_o,
    output logic               last_free_o,

    // Allocation by the read of a partial write
    input  logic                   alloc_i,
    input  row_t                   alloc_row_i,
    input  phys_row_t              alloc_phys_i,
    input  data_t                  alloc_data_i,
    input  strb_t                  alloc_strb_i,
    input  wr_tag_t                alloc_tag_i,
    output logic      [IndexW-1:0] alloc_index_o,

    // Merge with the corrected word in C
    input  logic                 merge_i,
    input  logic    [IndexW-1:0] merge_index_i,
    input  logic                 merge_drop_i,
    input  data_t                merge_base_i,
    output wr_tag_t              merge_tag_o,

    // Write-back at priority 2
    output logic wb_valid_o,
    output row_t wb_row_o,
    output phys_row_t wb_phys_o,
    output data_t wb_data_o,
    input logic wb_take_i
);

  typedef enum logic [1:0] {
    EntryFree  = 2'd0,
    EntryRead  = 2'd1,
    EntryReady = 2'd2,
    EntryDrop  = 2'd3
  } entry_state_e;

  // ==========================================================================
  // Entries
  // ==========================================================================

  entry_state_e [WifDepth-1:0] state_d, state_q;
  row_t    [WifDepth-1:0] row_q;
  phys_row_t [WifDepth-1:0] phys_q;
  data_t   [WifDepth-1:0] data_q;
  strb_t   [WifDepth-1:0] strb_q;
  wr_tag_t [WifDepth-1:0] tag_q;

  logic [WifDepth-1:0] busy_d, busy;
  logic [  IndexW-1:0] wb_index;
  logic                full_q;
  logic                last_free_q;
  logic [WifDepth-1:0] ready;

  // Busy and full are kept in flops of their own because the host accept
  // reads them through the row compares. A dropped write-back frees its
  // entry one cycle after the merge, which keeps the decode result of C out
  // of the next-cycle compares.
  always_comb begin
    for (int e = 0; e < WifDepth; e++) begin
      ready[e]  = (state_q[e] == EntryReady);
      busy_d[e] = busy[e] && (state_q[e] != EntryDrop) && !(wb_take_i && (wb_index == IndexW'(e)));
      if (alloc_i && (alloc_index_o == IndexW'(e))) begin
        busy_d[e] = 1'b1;
      end
    end
  end

  assign full_o      = full_q;
  assign last_free_o = last_free_q;

  // One entry left
  logic last_free_d;

  always_comb begin
    last_free_d = 1'b0;
    for (int e = 0; e < WifDepth; e++) begin
      if (!busy_d[e] && ((busy_d | (WifDepth'(1) << e)) == '1)) begin
        last_free_d = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Hazard compares
  // ==========================================================================

  always_comb begin
    for (int k = 0; k < NumQuery; k++) begin
      query_hit_o[k] = 1'b0;
      for (int e = 0; e < WifDepth; e++) begin
        query_hit_o[k] |= busy[e] && (row_q[e] == query_row_i[k]);
      end
    end
  end

  // Row of each entry next cycle, for requests that keep waiting
  always_comb begin
    for (int k = 0; k < NumNext; k++) begin
      next_hit_o[k] = 1'b0;
      for (int e = 0; e < WifDepth; e++) begin
        if (alloc_i && (alloc_index_o == IndexW'(e))) begin
          next_hit_o[k] |= (alloc_row_i == next_row_i[k]);
        end else begin
          next_hit_o[k] |= busy_d[e] && (row_q[e] == next_row_i[k]);
        end
      end
    end
  end

  // ==========================================================================
  // Free slot and write-back pick
  // ==========================================================================

  always_comb begin
    alloc_index_o = '0;
    for (int e = WifDepth - 1; e >= 0; e--) begin
      if (!busy[e]) begin
        alloc_index_o = IndexW'(e);
      end
    end
  end

  always_comb begin
    wb_index = '0;
    for (int e = WifDepth - 1; e >= 0; e--) begin
      if (ready[e]) begin
        wb_index = IndexW'(e);
      end
    end
  end

  assign wb_valid_o  = (ready != '0);
  assign wb_row_o    = row_q[wb_index];
  assign wb_phys_o   = phys_q[wb_index];
  assign wb_data_o   = data_q[wb_index];
  assign merge_tag_o = tag_q[merge_index_i];

  // ==========================================================================
  // Byte merge
  // ==========================================================================

  data_t merged;

  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      merged[8*b+:8] = strb_q[merge_index_i][b] ? data_q[merge_index_i][8*b+:8] :
                                                  merge_base_i[8*b+:8];
    end
  end

  // ==========================================================================
  // Update
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    for (int e = 0; e < WifDepth; e++) begin
      if (state_q[e] == EntryDrop) begin
        state_d[e] = EntryFree;
      end
    end
    if (alloc_i) begin
      state_d[alloc_index_o] = EntryRead;
    end
    if (merge_i) begin
      state_d[merge_index_i] = merge_drop_i ? EntryDrop : EntryReady;
    end
    if (wb_take_i) begin
      state_d[wb_index] = EntryFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {WifDepth{EntryFree}};
      busy        <= '0;
      full_q      <= 1'b0;
      last_free_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      busy        <= busy_d;
      full_q      <= (busy_d == '1);
      last_free_q <= last_free_d;
    end
  end

  // Entry payload, qualified by state
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      row_q[alloc_index_o]  <= alloc_row_i;
      phys_q[alloc_index_o] <= alloc_phys_i;
      data_q[alloc_index_o] <= alloc_data_i;
      strb_q[alloc_index_o] <= alloc_strb_i;
      tag_q[alloc_index_o]  <= alloc_tag_i;
    end
    if (merge_i && !merge_drop_i) begin
      data_q[merge_index_i] <= merged;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic duplicate_row;
  logic alloc_present;
  logic [WifDepth-1:0] state_busy;

  always_comb begin
    duplicate_row = 1'b0;
    alloc_present = 1'b0;
    for (int a = 0; a < WifDepth; a++) begin
      alloc_present |= busy[a] && (row_q[a] == alloc_row_i);
      state_busy[a] = (state_q[a] != EntryFree);
      for (int b = a + 1; b < WifDepth; b++) begin
        duplicate_row |= busy[a] && busy[b] && (row_q[a] == row_q[b]);
      end
    end
  end

  `HF_ASSERT(NoDuplicateRow_A, !duplicate_row)
  `HF_ASSERT(AllocNotFull_A, alloc_i |-> !full_o)
  `HF_ASSERT(MergeReading_A, merge_i |-> state_q[merge_index_i] == EntryRead)
  `HF_ASSERT(TakeReady_A, wb_take_i |-> wb_valid_o)
  `HF_ASSERT(OneUpdate_A, $onehot0({alloc_i, wb_take_i}))
  `HF_ASSERT(AllocNewRow_A, alloc_i |-> !alloc_present)
  `HF_ASSERT(BusyMatchesState_A, busy == state_busy && full_o == (busy == '1))
  `HF_ASSERT(LastFree_A, last_free_o == ($countones(busy) == WifDepth - 1))
  `HF_ASSERT_KNOWN(StateKnown_A, state_q)

  `HF_COVER(TableFull_C, full_o)
  `HF_COVER(MergeDrop_C, merge_i && merge_drop_i)

endmodule : hf_bank_wif
