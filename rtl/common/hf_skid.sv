// ----------------------------------------------------------------------------
// hf_skid.sv : two-entry skid buffer with a registered ready
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_skid #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    // Assertion disable clauses sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic             in_valid_i,
    input  logic [Width-1:0] in_data_i,
    output logic             in_ready_o,

    output logic             out_valid_o,
    output logic [Width-1:0] out_data_o,
    input  logic             out_ready_i
);

  // ==========================================================================
  // Main and skid registers
  // ==========================================================================

  // The output side is served from the main register. The skid register
  // takes the beat accepted in a cycle when the main register is full and
  // not taken, so in_ready_o depends on registers only.
  logic             main_valid_d, main_valid_q;
  logic             skid_valid_d, skid_valid_q;
  logic [Width-1:0] main_data_q;
  logic [Width-1:0] skid_data_q;
  logic             in_take;
  logic             out_take;
  logic             main_load;

  assign in_ready_o  = !skid_valid_q;
  assign in_take     = in_valid_i && in_ready_o;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;
  assign out_take    = main_valid_q && out_ready_i;
  assign main_load   = !main_valid_q || out_take;

  always_comb begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;

    if (main_load) begin
      main_valid_d = skid_valid_q || in_take;
      skid_valid_d = 1'b0;
    end else if (in_take) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  // Entries hold data only, so they carry no reset.
  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!main_load && in_take) begin
      skid_data_q <= in_data_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(SkidOnlyWhenMainFull, skid_valid_q |-> main_valid_q)
  `HF_ASSERT(SkidOutputHeld, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)))
  `HF_ASSERT_KNOWN(SkidControlKnown, {in_valid_i, out_ready_i, main_valid_q, skid_valid_q})

endmodule : hf_skid
