// ----------------------------------------------------------------------------
// hf_bank_events.sv : bank event queue, uncorrectable first
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank_events
  import hf_pkg::*;
#(
    parameter int unsigned Depth = EventDepth
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Events from stage C
    input logic        push_i,
    input bank_event_t push_event_i,

    // To diagnosis, with the head of the next cycle without a take (0) and
    // with one (1)
    output logic              valid_o,
    output bank_event_t       event_o,
    input  logic              ready_i,
    output head_next_t  [1:0] next_o,

    // Uncorrectable event of a new row passed to the demand scrub
    output logic handover_o,

    // An event was lost to a full queue
    output logic drop_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [CountW-1:0] count_t;

  // ==========================================================================
  // Entries
  // ==========================================================================

  // Entry 0 is the head. Uncorrectable events always sit ahead of correctable
  // ones, so an uncorrectable arrival may pass queued correctable events.
  // Every row is queued once at most.
  //
  // The next state is built for both outcomes of the take, and the ready
  // only picks one. Diagnosis grants a cycle ahead of its take, so it
  // grants on the head that either outcome leaves.
  logic [Depth-1:0] valid_d, valid_q;
  bank_event_t [Depth-1:0] entry_d, entry_q;
  logic drop_d, drop_q;

  logic             pop;
  logic             push_uncorr;
  logic [Depth-1:0] queued_uncorr;
  logic [Depth-1:0] queued_match;
  logic             handover;

  assign valid_o     = valid_q[0];
  assign event_o     = entry_q[0];
  assign pop         = valid_q[0] && ready_i;
  assign push_uncorr = (push_event_i.status == EccUncorr);

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      queued_uncorr[k] = valid_q[k] && (entry_q[k].status == EccUncorr);
      queued_match[k]  = valid_q[k] && (entry_q[k].row == push_event_i.row);
    end
  end

  // A new row that finds every entry uncorrectable goes to the demand scrub.
  // The decision leaves out this cycle's pop, which keeps the grant of the
  // diagnosis intake off the path to the scrub.
  assign handover = push_i && push_uncorr && !(|queued_match) && (&queued_uncorr);

  for (genvar t = 0; t < 2; t++) begin : g_take
    logic                    taken;
    logic        [Depth-1:0] rest_valid;
    bank_event_t [Depth-1:0] rest_entry;
    logic        [Depth-1:0] rest_match;
    count_t                  rest_count;
    count_t                  rest_uncorr;
    logic                    match_any;
    logic                    match_uncorr;
    logic        [Depth-1:0] removed_below;
    logic        [Depth-1:0] valid_t;
    bank_event_t [Depth-1:0] entry_t;
    logic                    drop_t;

    assign taken = (t == 1) && valid_q[0];

    // Queue after the pop
    always_comb begin
      rest_valid = valid_q;
      rest_entry = entry_q;
      rest_match = queued_match;
      if (taken) begin
        for (int k = 0; k < Depth - 1; k++) begin
          rest_valid[k] = valid_q[k+1];
          rest_entry[k] = entry_q[k+1];
          rest_match[k] = queued_match[k+1];
        end
        rest_valid[Depth-1] = 1'b0;
        rest_match[Depth-1] = 1'b0;
      end
      rest_count  = '0;
      rest_uncorr = '0;
      for (int k = 0; k < Depth; k++) begin
        rest_count += count_t'(rest_valid[k]);
        rest_uncorr += count_t'(rest_valid[k] && (rest_entry[k].status == EccUncorr));
      end
    end

    assign match_any = |rest_match;

    always_comb begin
      match_uncorr = 1'b0;
      for (int k = 0; k < Depth; k++) begin
        match_uncorr |= rest_match[k] && (rest_entry[k].status == EccUncorr);
      end
    end

    // Merge
    //   An event of a queued row of its own class replaces that entry, so the
    //   queue holds the newest syndrome. An uncorrectable event of a row
    //   queued correctable takes the entry out and goes in as a new one. A
    //   correctable event of a row queued uncorrectable changes nothing but
    //   the readable bit, which tells diagnosis that the row was seen readable
    //   and keeps a flagged word from missing its pair.
    // Insert
    //   An uncorrectable event goes in behind the last uncorrectable one and
    //   pushes the correctable ones back; the youngest falls off a full queue.
    //   A correctable event goes at the tail or is dropped.
    always_comb begin
      for (int k = 0; k < Depth; k++) begin
        removed_below[k] = |(rest_match & ((Depth'(1) << k) - 1'b1));
      end
    end

    always_comb begin
      valid_t = rest_valid;
      entry_t = rest_entry;
      drop_t  = 1'b0;

      if (!push_i || handover) begin
        // nothing queued
      end else if (match_any && (push_uncorr == match_uncorr)) begin
        for (int k = 0; k < Depth; k++) begin
          if (rest_match[k]) begin
            entry_t[k]          = push_event_i;
            entry_t[k].readable = rest_entry[k].readable;
          end
        end
      end else if (match_any && !push_uncorr) begin
        for (int k = 0; k < Depth; k++) begin
          if (rest_match[k]) begin
            entry_t[k].readable = 1'b1;
          end
        end
      end else if (push_uncorr) begin
        for (int k = 0; k < Depth; k++) begin
          if (count_t'(k) == rest_uncorr) begin
            valid_t[k]          = 1'b1;
            entry_t[k]          = push_event_i;
            entry_t[k].readable = match_any;
          end else if (count_t'(k) > rest_uncorr) begin
            if (removed_below[k]) begin
              valid_t[k] = rest_valid[k];
              entry_t[k] = rest_entry[k];
            end else begin
              valid_t[k] = rest_valid[k-1];
              entry_t[k] = rest_entry[k-1];
            end
          end
        end
        drop_t = !match_any && (rest_count == count_t'(Depth));
      end else begin
        for (int k = 0; k < Depth; k++) begin
          if (count_t'(k) == rest_count) begin
            valid_t[k] = 1'b1;
            entry_t[k] = push_event_i;
          end
        end
        drop_t = (rest_count == count_t'(Depth));
      end
    end

    assign next_o[t].valid  = valid_t[0];
    assign next_o[t].uncorr = valid_t[0] && (entry_t[0].status == EccUncorr);
  end

  assign valid_d = pop ? g_take[1].valid_t : g_take[0].valid_t;
  assign entry_d = pop ? g_take[1].entry_t : g_take[0].entry_t;
  assign drop_d  = pop ? g_take[1].drop_t : g_take[0].drop_t;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      drop_q  <= 1'b0;
    end else begin
      valid_q <= valid_d;
      drop_q  <= drop_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign handover_o = handover;
  assign drop_o     = drop_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic                    order_broken;
  logic                    gap;
  logic                    row_twice;
  logic                    uncorr_held;
  logic                    readable_held;
  logic                    other_uncorr;
  logic        [Depth-1:0] remaining_valid;
  bank_event_t [Depth-1:0] remaining_entry;
  logic        [Depth-1:0] remaining_match;
  count_t                  remaining_count;
  logic                    remaining_any;
  logic                    remaining_uncorr;

  assign remaining_any    = pop ? g_take[1].match_any : g_take[0].match_any;
  assign remaining_valid   = pop ? g_take[1].rest_valid : g_take[0].rest_valid;
  assign remaining_entry   = pop ? g_take[1].rest_entry : g_take[0].rest_entry;
  assign remaining_match   = pop ? g_take[1].rest_match : g_take[0].rest_match;
  assign remaining_count   = pop ? g_take[1].rest_count : g_take[0].rest_count;
  assign remaining_uncorr = pop ? g_take[1].match_uncorr : g_take[0].match_uncorr;

  always_comb begin
    order_broken = 1'b0;
    gap          = 1'b0;
    row_twice    = 1'b0;
    for (int k = 1; k < Depth; k++) begin
      order_broken |= valid_q[k] && (entry_q[k].status == EccUncorr) &&
                      (entry_q[k-1].status != EccUncorr);
      gap |= valid_q[k] && !valid_q[k-1];
    end
    for (int a = 0; a < Depth; a++) begin
      for (int b = a + 1; b < Depth; b++) begin
        row_twice |= valid_q[a] && valid_q[b] && (entry_q[a].row == entry_q[b].row);
      end
    end
    uncorr_held   = 1'b0;
    readable_held = 1'b0;
    other_uncorr  = 1'b0;
    for (int k = 0; k < Depth; k++) begin
      uncorr_held |= valid_d[k] && (entry_d[k].row == push_event_i.row) &&
                     (entry_d[k].status == EccUncorr);
      readable_held |= valid_d[k] && (entry_d[k].row == push_event_i.row) && entry_d[k].readable;
      other_uncorr |= remaining_valid[k] && !remaining_match[k] && (remaining_entry[k].status == EccUncorr);
    end
  end

  `HF_ASSERT(Contiguous_A, !gap)
  `HF_ASSERT(UncorrFirst_A, !order_broken)
  `HF_ASSERT(RowOnce_A, !row_twice)
  `HF_ASSERT(ValidHeld_A, valid_o && !ready_i |=> valid_o)
  // An uncorrectable event is never dropped: it is queued, merged or handed
  // over to the demand scrub
  `HF_ASSERT(UncorrKept_A, push_i && push_uncorr && !handover |-> uncorr_held)
  `HF_ASSERT(HandoverFull_A, handover |-> valid_q == '1)
  // Only an uncorrectable event carries a readable read of its row
  `HF_ASSERT(ReadableUncorr_A, valid_o && event_o.readable |-> event_o.status == EccUncorr)
  // A readable read merged into a queued uncorrectable event marks it
  `HF_ASSERT(ReadableKept_A, push_i && !push_uncorr && remaining_uncorr |-> readable_held)
  `HF_ASSERT(DropOnFull_A, drop_d |-> push_i && (remaining_count == count_t'(Depth)))
  // T1: with no uncorrectable event of another row queued, an uncorrectable
  // event pushed in C is at the head of the queue in the next cycle
  `HF_ASSERT(
      UncorrAtHead_A,
      push_i && push_uncorr && !handover && !other_uncorr |=> valid_o && (event_o.status == EccUncorr) && (event_o.row == $past
      (push_event_i.row)))
  // The head of each cycle is the one announced for the take outcome of the
  // cycle before
  head_next_t announced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announced_q <= '0;
    end else begin
      announced_q <= next_o[pop];
    end
  end

  `HF_ASSERT(
      NextHead_A,
      announced_q.valid == valid_o && announced_q.uncorr == (valid_o && (event_o.status == EccUncorr)))
  `HF_ASSERT_KNOWN(ValidKnown_A, {valid_q, handover_o, next_o})

  `HF_COVER(Displace_C,
            push_i && push_uncorr && !remaining_any && (remaining_count == count_t'(Depth)))
  `HF_COVER(DropCorr_C, drop_o)
  `HF_COVER(MergeUncorr_C, push_i && push_uncorr && remaining_uncorr)
  `HF_COVER(MergeUpgrade_C, push_i && push_uncorr && remaining_any && !remaining_uncorr)
  `HF_COVER(MergeReadable_C, push_i && !push_uncorr && remaining_uncorr)
  `HF_COVER(Handover_C, handover)
  `HF_COVER(HandoverPop_C, handover && pop)

endmodule : hf_bank_events
