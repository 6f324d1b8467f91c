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

    // Corrected host reads, or uncorrectable ones handed over by a full
    // event queue with their physical row and syndrome, one a bank
    input logic      [NumBanks-1:0] valid_i,
    input logic      [NumBanks-1:0] uncorr_i,
    input row_t      [NumBanks-1:0] row_i,
    input phys_row_t [NumBanks-1:0] phys_i,
    input syndrome_t [NumBanks-1:0] syndrome_i,

    // Oldest word, taken by a slot start
    output logic      valid_o,
    output bank_t     bank_o,
    output row_t      row_o,
    output logic      uncorr_o,
    output phys_row_t phys_o,
    output syndrome_t syndrome_o,
    input  logic      pop_i,

    // Corrected words dropped or displaced, uncorrectable words lost
    output lane_count_t drop_o,
    output lane_count_t lost_o
);

  localparam int unsigned CountW = $clog2(DemandDepth + 1);

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    bank_t bank;
    row_t  row;
  } word_t;

  // The host read that handed an uncorrectable word over
  typedef struct packed {
    phys_row_t phys;
    syndrome_t syndrome;
  } finding_t;

  typedef struct packed {
    logic [DemandDepth-1:0]     valid;
    logic [DemandDepth-1:0]     uncorr;
    word_t [DemandDepth-1:0]    entry;
    finding_t [DemandDepth-1:0] finding;
  } queue_t;

  typedef struct packed {
    queue_t state;
    logic   dropped;
    logic   lost;
  } insert_t;

  // ==========================================================================
  // Intake register
  // ==========================================================================

  // The decode status arrives late in stage C, so the pulses are registered
  // before any compare. Uncorrectable words are queued whatever DEMAND_EN
  // says, because no other path holds them.
  logic     [NumBanks-1:0] in_valid_q;
  logic     [NumBanks-1:0] in_uncorr_q;
  row_t     [NumBanks-1:0] in_row_q;
  finding_t [NumBanks-1:0] in_finding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= '0;
      in_uncorr_q <= '0;
    end else begin
      in_valid_q  <= valid_i & (enable_i ? '1 : uncorr_i);
      in_uncorr_q <= valid_i & uncorr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_row_q <= row_i;
    for (int b = 0; b < NumBanks; b++) begin
      in_finding_q[b] <= '{phys: phys_i[b], syndrome: syndrome_i[b]};
    end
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

  // Entry 0 is the head, and uncorrectable words sit ahead of corrected ones.
  //   A word already queued is not added, but an uncorrectable word queued
  //   again takes the newer finding. An uncorrectable word of a queued
  //   corrected one takes its entry out and goes in as new.
  //   An uncorrectable word goes in behind the last uncorrectable one, and the
  //   youngest corrected word falls off a full queue. It is lost only when
  //   every entry holds an uncorrectable word.
  //   A corrected word goes at the tail or is dropped.
  function automatic insert_t insert(queue_t current, logic valid, word_t word, logic uncorr,
                                     finding_t finding);
    insert_t                   result;
    logic    [DemandDepth-1:0] match;
    logic    [DemandDepth-1:0] removed_below;
    logic                      match_any;
    logic                      match_uncorr;
    count_t                    count;
    count_t                    uncorr_count;

    result.state   = current;
    result.dropped = 1'b0;
    result.lost    = 1'b0;
    count          = '0;
    uncorr_count   = '0;
    for (int k = 0; k < DemandDepth; k++) begin
      match[k] = current.valid[k] && (current.entry[k] == word);
      count += count_t'(current.valid[k]);
      uncorr_count += count_t'(current.valid[k] && current.uncorr[k]);
    end
    for (int k = 0; k < DemandDepth; k++) begin
      removed_below[k] = |(match & ((DemandDepth'(1) << k) - 1'b1));
    end
    match_any    = |match;
    match_uncorr = |(match & current.uncorr);

    if (valid && uncorr && match_uncorr) begin
      for (int k = 0; k < DemandDepth; k++) begin
        if (match[k]) begin
          result.state.finding[k] = finding;
        end
      end
    end else if (!valid || (match_any && !uncorr)) begin
      // already queued
    end else if (uncorr && (uncorr_count == count_t'(DemandDepth))) begin
      result.lost = 1'b1;
    end else if (uncorr) begin
      for (int k = 0; k < DemandDepth; k++) begin
        if (count_t'(k) == uncorr_count) begin
          result.state.valid[k]   = 1'b1;
          result.state.uncorr[k]  = 1'b1;
          result.state.entry[k]   = word;
          result.state.finding[k] = finding;
        end else if (count_t'(k) > uncorr_count) begin
          if (removed_below[k]) begin
            result.state.valid[k]   = current.valid[k];
            result.state.uncorr[k]  = current.uncorr[k];
            result.state.entry[k]   = current.entry[k];
            result.state.finding[k] = current.finding[k];
          end else begin
            result.state.valid[k]   = current.valid[k-1];
            result.state.uncorr[k]  = current.uncorr[k-1];
            result.state.entry[k]   = current.entry[k-1];
            result.state.finding[k] = current.finding[k-1];
          end
        end
      end
      result.dropped = !match_any && (count == count_t'(DemandDepth));
    end else if (count == count_t'(DemandDepth)) begin
      result.dropped = 1'b1;
    end else begin
      for (int k = 0; k < DemandDepth; k++) begin
        if (count_t'(k) == count) begin
          result.state.valid[k]  = 1'b1;
          result.state.uncorr[k] = 1'b0;
          result.state.entry[k]  = word;
        end
      end
    end
    return result;
  endfunction

  queue_t queue_d, queue_q;
  lane_count_t drop_d, drop_q;
  lane_count_t lost_d, lost_q;

  queue_t  rest;
  logic    low_taken;
  logic    high_taken;
  insert_t low_result;
  insert_t high_result;

  // Queue after this cycle's pop
  always_comb begin
    rest = queue_q;
    if (pop_i) begin
      for (int k = 0; k < DemandDepth - 1; k++) begin
        rest.valid[k]   = queue_q.valid[k+1];
        rest.uncorr[k]  = queue_q.uncorr[k+1];
        rest.entry[k]   = queue_q.entry[k+1];
        rest.finding[k] = queue_q.finding[k+1];
      end
      rest.valid[DemandDepth-1]  = 1'b0;
      rest.uncorr[DemandDepth-1] = 1'b0;
    end
  end

  // A corrected word counts as queued until the cycle after its slot takes
  // it, and that slot's read comes after this word's read. An uncorrectable
  // word is queued again, because its slot reports the host read whatever
  // the slot's own read finds.
  assign low_taken = pop_i && !in_uncorr_q[low_bank] && (queue_q.entry[0] == low_word);
  assign high_taken = pop_i && !in_uncorr_q[high_bank] && (queue_q.entry[0] == high_word);

  assign low_result = insert(
      rest, low_valid && !low_taken, low_word, in_uncorr_q[low_bank], in_finding_q[low_bank]
  );
  assign high_result = insert(
      low_result.state,
      high_valid && !high_taken,
      high_word,
      in_uncorr_q[high_bank],
      in_finding_q[high_bank]
  );

  assign queue_d = high_result.state;
  assign drop_d = lane_count_t'(low_result.dropped) + lane_count_t'(high_result.dropped);
  assign lost_d = lane_count_t'(low_result.lost) + lane_count_t'(high_result.lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      drop_q  <= '0;
      lost_q  <= '0;
    end else begin
      queue_q <= queue_d;
      drop_q  <= drop_d;
      lost_q  <= lost_d;
    end
  end

  assign valid_o = queue_q.valid[0];
  assign bank_o  = queue_q.entry[0].bank;
  assign row_o   = queue_q.entry[0].row;
  assign drop_o  = drop_q;
  assign lost_o  = lost_q;

  // Host read of a handed-over head
  always_comb begin
    uncorr_o   = queue_q.uncorr[0];
    phys_o     = queue_q.finding[0].phys;
    syndrome_o = queue_q.finding[0].syndrome;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic gap;
  logic duplicate;

  always_comb begin
    gap       = 1'b0;
    duplicate = 1'b0;
    for (int a = 1; a < DemandDepth; a++) begin
      gap |= queue_q.valid[a] && !queue_q.valid[a-1];
    end
    for (int a = 0; a < DemandDepth; a++) begin
      for (int b = a + 1; b < DemandDepth; b++) begin
        duplicate |= queue_q.valid[a] && queue_q.valid[b] && (queue_q.entry[a] == queue_q.entry[b]);
      end
    end
  end

  logic   order_broken;
  count_t uncorr_before;
  count_t uncorr_after;

  always_comb begin
    order_broken  = 1'b0;
    uncorr_before = '0;
    uncorr_after  = '0;
    for (int a = 1; a < DemandDepth; a++) begin
      order_broken |= queue_q.valid[a] && queue_q.uncorr[a] && !queue_q.uncorr[a-1];
    end
    for (int a = 0; a < DemandDepth; a++) begin
      uncorr_before += count_t'(rest.valid[a] && rest.uncorr[a]);
      uncorr_after += count_t'(queue_d.valid[a] && queue_d.uncorr[a]);
    end
  end

  `HF_ASSERT(TwoPerCycle_A, $countones(valid_i) <= 2)
  `HF_ASSERT(UncorrValid_A, (uncorr_i & ~valid_i) == '0)
  `HF_ASSERT(Contiguous_A, !gap)
  `HF_ASSERT(NoDuplicate_A, !duplicate)
  `HF_ASSERT(UncorrFirst_A, !order_broken)
  `HF_ASSERT(PopHead_A, pop_i |-> queue_q.valid[0])
  // No uncorrectable word leaves the queue except by a slot
  `HF_ASSERT(UncorrStay_A, uncorr_after >= uncorr_before)
  // Words are lost only to a queue full of uncorrectable words
  `HF_ASSERT(LostOnlyFull_A, (lost_d != '0) |-> (uncorr_after == count_t'(DemandDepth)))
  `HF_ASSERT(LossPerLane_A, drop_d + lost_d <= lane_count_t'(DemandLanes))
  `HF_ASSERT_KNOWN(ValidKnown_A, {queue_q.valid, drop_q, lost_q})

  `HF_COVER(TwoPushes_C, low_valid && high_valid && !low_taken && !high_taken)
  `HF_COVER(Taken_C, low_valid && low_taken)
  `HF_COVER(Full_C, queue_q.valid == '1)
  `HF_COVER(DropTwo_C, drop_d == lane_count_t'(2))
  `HF_COVER(Displace_C, low_valid && in_uncorr_q[low_bank] && low_result.dropped)
  `HF_COVER(Lost_C, lost_d != '0)

endmodule : hf_scrub_demand
