// ----------------------------------------------------------------------------
// hf_reg_counter.sv : saturating event counter with clear
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_reg_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned StepW = 1
) (
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [StepW-1:0] step_i,
    input  logic             clear_i,
    output logic [Width-1:0] count_o
);

  logic [Width-1:0] count_d;
  logic [Width-1:0] count_q;
  logic [  Width:0] sum;

  // A clearing write restarts the count from the events of its own cycle
  assign sum = {1'b0, count_q} + (Width + 1)'(step_i);

  always_comb begin
    count_d = sum[Width] ? '1 : sum[Width-1:0];
    if (clear_i) begin
      count_d = Width'(step_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  `HF_ASSERT(CountSaturates, (&count_q && !clear_i) |=> &count_q)
  `HF_COVER(ClearWithEvent, clear_i && (step_i != '0))

endmodule : hf_reg_counter
