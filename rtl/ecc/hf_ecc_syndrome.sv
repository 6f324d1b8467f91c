// ----------------------------------------------------------------------------
// hf_ecc_syndrome.sv : Hsiao (72,64) syndrome generator
// ----------------------------------------------------------------------------

module hf_ecc_syndrome
  import hf_pkg::*;
  import hf_ecc_pkg::*;
(
    input  code_t     code_i,
    output syndrome_t syndrome_o
);

  // ==========================================================================
  // Check-row masks
  // ==========================================================================

  typedef logic [$clog2(CheckW)-1:0] row_index_t;

  function automatic code_t row_mask(row_index_t row);
    code_t mask;
    for (int unsigned i = 0; i < CodeW; i++) begin
      mask[i] = HColumn[i][row];
    end
    return mask;
  endfunction

  // ==========================================================================
  // Parity trees
  // ==========================================================================

  for (genvar j = 0; j < CheckW; j++) begin : g_syndrome
    localparam code_t RowMask = row_mask(row_index_t'(j));
    assign syndrome_o[j] = ^(code_i & RowMask);
  end

endmodule : hf_ecc_syndrome
