// ----------------------------------------------------------------------------
// hf_reg_counters.sv : registered event pulses and event counters
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_reg_counters
  import hf_pkg::*;
  import hf_reg_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Events
    input logic      [NumBanks-1:0] host_ce_i,
    input logic      [NumBanks-1:0] host_ue_i,
    input logic                     repair_done_i,
    input logic                     unrepaired_i,
    input logic                     march_fail_i,
    input logic                     scrub_ce_i,
    input logic                     scrub_ue_i,
    input lane_count_t              demand_drop_i,
    input lane_count_t              demand_lost_i,
    input logic                     deferred_i,
    input logic      [NumBanks-1:0] event_drop_i,
    input logic      [NumBanks-1:0] fault_full_i,
    input log_drop_t                log_drop_i,

    // Clearing writes, of which only the counter fields are used
    // verilator lint_off UNUSEDSIGNAL
    input reg_hit_t clear_i,
    // verilator lint_on UNUSEDSIGNAL

    output reg_counts_t counts_o,
    output irq_vec_t    irq_event_o
);

  // ==========================================================================
  // Event pulses
  // ==========================================================================

  // Bank pulses and their sum are registered ahead of the adder to keep the
  // long top-level wires and the population count out of the counter path.
  // The interrupt status takes the same registered pulses, so a counter and
  // its status bit change in the same cycle.
  event_sum_t ce_sum_q;
  event_sum_t ue_sum_q;
  event_sum_t event_drop_sum_q;
  logic       repair_done_q;
  logic       unrepaired_q;
  logic       march_fail_q;
  logic       scrub_ce_q;
  logic       scrub_ue_q;
  event_sum_t demand_drop_sum_q;
  logic       deferred_q;
  logic       fault_full_q;
  log_drop_t  log_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_sum_q          <= '0;
      ue_sum_q          <= '0;
      event_drop_sum_q  <= '0;
      repair_done_q     <= 1'b0;
      unrepaired_q      <= 1'b0;
      march_fail_q      <= 1'b0;
      scrub_ce_q        <= 1'b0;
      scrub_ue_q        <= 1'b0;
      demand_drop_sum_q <= '0;
      deferred_q        <= 1'b0;
      fault_full_q      <= 1'b0;
      log_drop_q        <= '0;
    end else begin
      ce_sum_q          <= event_sum_t'($countones(host_ce_i));
      ue_sum_q          <= event_sum_t'($countones(host_ue_i));
      event_drop_sum_q  <= event_sum_t'($countones(event_drop_i)) + event_sum_t'(demand_lost_i);
      repair_done_q     <= repair_done_i;
      unrepaired_q      <= unrepaired_i;
      march_fail_q      <= march_fail_i;
      scrub_ce_q        <= scrub_ce_i;
      scrub_ue_q        <= scrub_ue_i;
      demand_drop_sum_q <= event_sum_t'(demand_drop_i);
      deferred_q        <= deferred_i;
      fault_full_q      <= |fault_full_i;
      log_drop_q        <= log_drop_i;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(EventSumW)
  ) u_ce_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (ce_sum_q),
      .clear_i(clear_i.ce_count),
      .count_o(counts_o.ce_count)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(EventSumW)
  ) u_ue_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (ue_sum_q),
      .clear_i(clear_i.ue_count),
      .count_o(counts_o.ue_count)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(1)
  ) u_repair_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (repair_done_q),
      .clear_i(clear_i.repair_count),
      .count_o(counts_o.repair_count)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(1)
  ) u_unrep_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (unrepaired_q),
      .clear_i(clear_i.unrep_count),
      .count_o(counts_o.unrep_count)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(1)
  ) u_march_fails (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (march_fail_q),
      .clear_i(clear_i.march_fails),
      .count_o(counts_o.march_fails)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(1)
  ) u_scrub_ce_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (scrub_ce_q),
      .clear_i(clear_i.scrub_ce),
      .count_o(counts_o.scrub_ce)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(1)
  ) u_scrub_ue_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (scrub_ue_q),
      .clear_i(clear_i.scrub_ue),
      .count_o(counts_o.scrub_ue)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(EventSumW)
  ) u_demand_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (demand_drop_sum_q),
      .clear_i(clear_i.demand_drop),
      .count_o(counts_o.demand_drop)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(EventSumW)
  ) u_event_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (event_drop_sum_q),
      .clear_i(clear_i.event_drop),
      .count_o(counts_o.event_drop)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(1)
  ) u_deferred_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (deferred_q),
      .clear_i(clear_i.deferred),
      .count_o(counts_o.deferred)
  );

  hf_reg_counter #(
      .Width(RegCountW),
      .StepW(LogDropW)
  ) u_log_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (log_drop_q),
      .clear_i(clear_i.log_drop),
      .count_o(counts_o.log_drop)
  );

  // ==========================================================================
  // Interrupt events
  // ==========================================================================

  always_comb begin
    irq_event_o                 = '0;
    irq_event_o[IrqHostUe]      = (ue_sum_q != '0);
    irq_event_o[IrqUnrepaired]  = unrepaired_q;
    irq_event_o[IrqDeferred]    = deferred_q;
    irq_event_o[IrqLogOverflow] = (log_drop_q != '0);
    irq_event_o[IrqScrubUe]     = scrub_ue_q;
    irq_event_o[IrqRepaired]    = repair_done_q;
    irq_event_o[IrqMarchFail]   = march_fail_q;
    irq_event_o[IrqFaultFull]   = fault_full_q;
  end

  `HF_ASSERT_KNOWN(CountsKnown, counts_o)

endmodule : hf_reg_counters
