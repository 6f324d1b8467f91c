// ----------------------------------------------------------------------------
// hf_diag_holdoff.sv : hold-off epochs of flagged diagnosis entries
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_diag_holdoff
  import hf_diag_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Flag and its epoch bit of each entry
    input entry_vec_t valid_i,
    input entry_vec_t flagged_i,
    input entry_vec_t flag_epoch_i,

    // Epoch bit stored by a flag set at this edge, and flags cleared at it
    output logic       epoch_o,
    output entry_vec_t expire_o
);

  // ==========================================================================
  // Epoch counter
  // ==========================================================================

  // A flag set in one epoch of the free-running counter is cleared when the
  // next epoch ends, between 65,537 and 131,072 cycles later. One epoch bit
  // per entry replaces a counter per entry.
  logic       [HoldOffW-1:0] holdoff_q;
  logic                      epoch_q;
  logic                      epoch_d;
  logic                      epoch_end;
  entry_vec_t                expire;

  assign epoch_end = (holdoff_q == '1);
  assign epoch_d   = epoch_q ^ epoch_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q <= '0;
      epoch_q   <= 1'b0;
    end else begin
      holdoff_q <= holdoff_q + 1'b1;
      epoch_q   <= epoch_d;
    end
  end

  for (genvar i = 0; i < DiagEntries; i++) begin : g_expire
    assign expire[i] = epoch_end && flagged_i[i] && (flag_epoch_i[i] != epoch_q);
  end

  assign epoch_o  = epoch_d;
  assign expire_o = expire;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Age of each flag, kept for the assertions only
  localparam int unsigned HoldOffLength = 1 << HoldOffW;
  localparam int unsigned FlagAgeW = HoldOffW + 2;

  typedef logic [FlagAgeW-1:0] flag_age_t;

  entry_vec_t flag_vec;
  flag_age_t  flag_age_q[DiagEntries];

  for (genvar i = 0; i < DiagEntries; i++) begin : g_flag_age
    assign flag_vec[i] = valid_i[i] && flagged_i[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flag_age_q[i] <= '0;
      end else if (!flag_vec[i]) begin
        flag_age_q[i] <= flag_age_t'(1);
      end else if (flag_age_q[i] != '1) begin
        flag_age_q[i] <= flag_age_q[i] + 1'b1;
      end
    end

    // The hold-off ends between 65,537 and 131,072 cycles after the flag
    `HF_ASSERT(HoldOffShort_A, expire[i] |-> flag_age_q[i] > flag_age_t'(HoldOffLength))
    `HF_ASSERT(HoldOffLong_A, flag_vec[i] |-> flag_age_q[i] <= flag_age_t'(2 * HoldOffLength))
  end

  `HF_COVER(FlagExpired_C, |expire)

endmodule : hf_diag_holdoff
