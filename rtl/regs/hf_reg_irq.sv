// ----------------------------------------------------------------------------
// hf_reg_irq.sv : interrupt status bits, set by events
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_reg_irq
  import hf_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  irq_vec_t event_i,
    input  irq_vec_t clear_i,
    input  logic     log_pending_i,
    output irq_vec_t status_o
);

  // LOG_PENDING is a level and holds no state, so it takes no event or clear
  localparam irq_vec_t Sticky = ~(irq_vec_t'(1) << IrqLogPending);

  irq_vec_t raised;
  irq_vec_t status_d;
  irq_vec_t status_q;

  assign raised   = event_i & Sticky;

  // An event wins over a clear of its bit in the same cycle
  assign status_d = (status_q & ~clear_i & Sticky) | raised;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  always_comb begin
    status_o                = status_q;
    status_o[IrqLogPending] = log_pending_i;
  end

  `HF_ASSERT(IrqEventSets, (raised != '0) |=> &(status_q | ~$past(raised)))
  `HF_ASSERT(IrqHeldUntilCleared, (status_q != '0) |=> &(status_q | ~$past(status_q & ~clear_i)))
  `HF_ASSERT(IrqSetOnlyByEvent, &(~status_q | $past(status_q | raised)))
  `HF_ASSERT_KNOWN(IrqStatusKnown, status_o)

  `HF_COVER(IrqClearWithEvent, (clear_i & event_i & Sticky) != '0)

endmodule : hf_reg_irq
