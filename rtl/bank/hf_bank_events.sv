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

    // To diagnosis
    output logic        valid_o,
    output bank_event_t event_o,
    input  logic        ready_i,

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
  logic [Depth-1:0] valid_d, valid_q;
  bank_event_t [Depth-1:0] entry_d, entry_q;
  logic drop_d, drop_q;

  logic                    pop;
  logic        [Depth-1:0] rest_valid;
  bank_event_t [Depth-1:0] rest_entry;
  count_t                  rest_count;
  count_t                  rest_uncorr;
  logic                    push_uncorr;

  assign valid_o     = valid_q[0];
  assign event_o     = entry_q[0];
  assign pop         = valid_q[0] && ready_i;
  assign push_uncorr = (push_event_i.status == EccUncorr);

  // Queue after this cycle's pop
  always_comb begin
    rest_valid  = valid_q;
    rest_entry  = entry_q;
    rest_count  = '0;
    rest_uncorr = '0;
    if (pop) begin
      for (int k = 0; k < Depth - 1; k++) begin
        rest_valid[k] = valid_q[k+1];
        rest_entry[k] = entry_q[k+1];
      end
      rest_valid[Depth-1] = 1'b0;
    end
    for (int k = 0; k < Depth; k++) begin
      rest_count += count_t'(rest_valid[k]);
      rest_uncorr += count_t'(rest_valid[k] && (rest_entry[k].status == EccUncorr));
    end
  end

  // An uncorrectable event goes in behind the last uncorrectable one and
  // pushes the correctable ones back; the youngest falls off a full queue.
  always_comb begin
    valid_d = rest_valid;
    entry_d = rest_entry;
    drop_d  = 1'b0;

    if (push_i && push_uncorr) begin
      for (int k = 0; k < Depth; k++) begin
        if (count_t'(k) == rest_uncorr) begin
          valid_d[k] = 1'b1;
          entry_d[k] = push_event_i;
        end else if (count_t'(k) > rest_uncorr) begin
          valid_d[k] = rest_valid[k-1];
          entry_d[k] = rest_entry[k-1];
        end
      end
      drop_d = (rest_count == count_t'(Depth));
    end else if (push_i) begin
      for (int k = 0; k < Depth; k++) begin
        if (count_t'(k) == rest_count) begin
          valid_d[k] = 1'b1;
          entry_d[k] = push_event_i;
        end
      end
      drop_d = (rest_count == count_t'(Depth));
    end
  end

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

  assign drop_o = drop_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic   order_broken;
  logic   gap;
  count_t next_uncorr;

  always_comb begin
    order_broken = 1'b0;
    gap          = 1'b0;
    for (int k = 1; k < Depth; k++) begin
      order_broken |= valid_q[k] && (entry_q[k].status == EccUncorr) &&
                      (entry_q[k-1].status != EccUncorr);
      gap |= valid_q[k] && !valid_q[k-1];
    end
    next_uncorr = '0;
    for (int k = 0; k < Depth; k++) begin
      next_uncorr += count_t'(valid_d[k] && (entry_d[k].status == EccUncorr));
    end
  end

  `HF_ASSERT(Contiguous_A, !gap)
  `HF_ASSERT(UncorrFirst_A, !order_broken)
  `HF_ASSERT(ValidHeld_A, valid_o && !ready_i |=> valid_o)
  // An uncorrectable event is lost only to a queue full of uncorrectable ones
  `HF_ASSERT(
      UncorrKept_A,
      push_i && push_uncorr && (rest_uncorr < count_t'(Depth)) |-> next_uncorr == rest_uncorr + 1'b1)
  `HF_ASSERT(DropOnFull_A, drop_d |-> push_i && (rest_count == count_t'(Depth)))
  `HF_ASSERT_KNOWN(ValidKnown_A, valid_q)

  `HF_COVER(Displace_C, push_i && push_uncorr && (rest_count == count_t'(Depth)))
  `HF_COVER(DropCorr_C, drop_o)
  `HF_COVER(DropUncorr_C, push_i && push_uncorr && (rest_uncorr == count_t'(Depth)))

endmodule : hf_bank_events
