// ----------------------------------------------------------------------------
// hf_diag_age.sv : age order of the diagnosis entries
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_diag_age
  import hf_diag_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Entry made the youngest at this edge
    input logic       renew_i,
    input entry_vec_t slot_i,

    // older_than_o[i] lists the entries older than entry i
    output entry_vec_t [DiagEntries-1:0] older_than_o
);

  localparam int unsigned NumPairs = DiagEntries * (DiagEntries - 1) / 2;

  // Position of the age bit of entries i < j
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * DiagEntries - ((i * (i + 1)) >> 1) + j - i - 1;
  endfunction

  // ==========================================================================
  // Age matrix
  // ==========================================================================

  logic       [   NumPairs-1:0] age_q;  // entry i older than entry j, for i < j
  entry_vec_t [DiagEntries-1:0] older_than;

  for (genvar i = 0; i < DiagEntries; i++) begin : g_view
    for (genvar j = 0; j < DiagEntries; j++) begin : g_older
      if (j < i) begin : g_lower
        assign older_than[i][j] = age_q[pair_index(j, i)];
      end else if (j > i) begin : g_upper
        assign older_than[i][j] = !age_q[pair_index(i, j)];
      end else begin : g_self
        assign older_than[i][j] = 1'b0;
      end
    end
  end

  for (genvar i = 0; i < DiagEntries; i++) begin : g_age_row
    for (genvar j = i + 1; j < DiagEntries; j++) begin : g_age_col
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          age_q[pair_index(i, j)] <= 1'b0;
        end else if (renew_i && slot_i[j]) begin
          age_q[pair_index(i, j)] <= 1'b1;
        end else if (renew_i && slot_i[i]) begin
          age_q[pair_index(i, j)] <= 1'b0;
        end
      end
    end
  end

  assign older_than_o = older_than;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A renewed entry is younger than every other entry
  for (genvar i = 0; i < DiagEntries; i++) begin : g_renew
    `HF_ASSERT(RenewYoungest_A, renew_i && slot_i[i] |=> &(older_than[i] | (entry_vec_t'(1) << i)))
  end

  `HF_ASSERT(RenewOneSlot_A, renew_i |-> $onehot(slot_i))

endmodule : hf_diag_age
