// ----------------------------------------------------------------------------
// hf_scrub_demand.sv : demand scrub queue of corrected words
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_scrub_demand
  import hf_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic enable_i,

    // Corrected host reads, one a bank
    input logic [NumBanks-1:0] valid_i,
    input row_t [NumBanks-1:0] row_i,

    // Oldest word, taken by a slot start
    output logic  valid_o,
    output bank_t bank_o,
    output row_t  row_o,
    input  logic  pop_i,

    // A word was dropped on a full queue
    output logic [NumBanks-1:0] drop_o
);

  localparam int unsigned CountW = $clog2(DemandDepth + 1);

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    bank_t bank;
    row_t  row;
  } word_t;

  // ==========================================================================
  // Intake register
  // ==========================================================================

  // The decode status arrives late in stage C, so the pulses are registered
  // before any compare.
  logic [NumBanks-1:0] in_valid_q;
  row_t [NumBanks-1:0] in_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= enable_i ? valid_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    in_row_q <= row_i;
  end

  // ==========================================================================
  // Two lanes
  // ==========================================================================

  // One host read and one partial-write read finish in a cycle at most, so
  // the lowest and the highest pulsing bank cover every word.
  logic  low_valid;
  logic  high_valid;
  bank_t low_bank;
  bank_t high_bank;
  word_t low_word;
  word_t high_word;

  always_comb begin
    low_valid  = 1'b0;
    high_valid = 1'b0;
    low_bank   = '0;
    high_bank  = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (in_valid_q[b]) begin
        low_valid = 1'b1;
        low_bank  = bank_t'(b);
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (in_valid_q[b]) begin
        high_bank = bank_t'(b);
      end
    end
    high_valid = low_valid && (high_bank != low_bank);
  end

  assign low_word  = '{bank: low_bank, row: in_row_q[low_bank]};
  assign high_word = '{bank: high_bank, row: in_row_q[high_bank]};

  // ==========================================================================
  // Entries
  // ==========================================================================

  // Entry 0 is the head
  logic [DemandDepth-1:0] valid_d, valid_q;
  word_t [DemandDepth-1:0] entry_d, entry_q;
  logic [NumBanks-1:0] drop_d, drop_q;

  logic                     low_known;
  logic                     high_known;
  logic                     low_new;
  logic                     high_new;
  logic   [DemandDepth-1:0] rest_valid;
  word_t  [DemandDepth-1:0] rest_entry;
  count_t                   rest_count;
  logic                     low_in;
  logic                     high_in;
  count_t                   high_slot;

  // A word counts as queued until the cycle after its slot takes it
  always_comb begin
    low_known  = 1'b0;
    high_known = 1'b0;
    for (int k = 0; k < DemandDepth; k++) begin
      low_known |= valid_q[k] && (entry_q[k] == low_word);
      high_known |= valid_q[k] && (entry_q[k] == high_word);
    end
  end

  assign low_new  = low_valid && !low_known;
  assign high_new = high_valid && !high_known;

  // Queue after this cycle's pop
  always_comb begin
    rest_valid = valid_q;
    rest_entry = entry_q;
    if (pop_i) begin
      for (int k = 0; k < DemandDepth - 1; k++) begin
        rest_valid[k] = valid_q[k+1];
        rest_entry[k] = entry_q[k+1];
      end
      rest_valid[DemandDepth-1] = 1'b0;
    end
    rest_count = '0;
    for (int k = 0; k < DemandDepth; k++) begin
      rest_count += count_t'(rest_valid[k]);
    end
  end

  assign low_in    = low_new && (rest_count < count_t'(DemandDepth));
  assign high_slot = rest_count + count_t'(low_in);
  assign high_in   = high_new && (high_slot < count_t'(DemandDepth));

  always_comb begin
    valid_d = rest_valid;
    entry_d = rest_entry;
    for (int k = 0; k < DemandDepth; k++) begin
      if (low_in && (count_t'(k) == rest_count)) begin
        valid_d[k] = 1'b1;
        entry_d[k] = low_word;
      end
      if (high_in && (count_t'(k) == high_slot)) begin
        valid_d[k] = 1'b1;
        entry_d[k] = high_word;
      end
    end
  end

  always_comb begin
    drop_d = '0;
    drop_d[low_bank] = low_new && !low_in;
    drop_d[high_bank] = drop_d[high_bank] || (high_new && !high_in);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      entry_q <= '0;
      drop_q  <= '0;
    end else begin
      valid_q <= valid_d;
      entry_q <= entry_d;
      drop_q  <= drop_d;
    end
  end

  assign valid_o = valid_q[0];
  assign bank_o  = entry_q[0].bank;
  assign row_o   = entry_q[0].row;
  assign drop_o  = drop_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic gap;
  logic duplicate;

  always_comb begin
    gap       = 1'b0;
    duplicate = 1'b0;
    for (int a = 1; a < DemandDepth; a++) begin
      gap |= valid_q[a] && !valid_q[a-1];
    end
    for (int a = 0; a < DemandDepth; a++) begin
      for (int b = a + 1; b < DemandDepth; b++) begin
        duplicate |= valid_q[a] && valid_q[b] && (entry_q[a] == entry_q[b]);
      end
    end
  end

  `HF_ASSERT(TwoPerCycle_A, $countones(valid_i) <= 2)
  `HF_ASSERT(Contiguous_A, !gap)
  `HF_ASSERT(NoDuplicate_A, !duplicate)
  `HF_ASSERT(PopHead_A, pop_i |-> valid_q[0])
  `HF_ASSERT(InsertFits_A,
             rest_count + count_t'(low_in) + count_t'(high_in) <= count_t'(DemandDepth))
  `HF_ASSERT(DropOnlyFull_A, (drop_d != '0) |-> rest_count >= count_t'(DemandDepth - 1))
  `HF_ASSERT_KNOWN(ValidKnown_A, {valid_q, drop_q})

  `HF_COVER(TwoPushes_C, low_new && high_new)
  `HF_COVER(Known_C, low_valid && low_known)
  `HF_COVER(Full_C, valid_q == '1)
  `HF_COVER(DropTwo_C, $countones(drop_d) == 2)

endmodule : hf_scrub_demand
