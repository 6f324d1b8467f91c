// ----------------------------------------------------------------------------
// hf_ecc_enc.sv : Hsiao (72,64) check-bit encoder
// ----------------------------------------------------------------------------

module hf_ecc_enc
  import hf_pkg::*;
  import hf_ecc_pkg::*;
(
    input  data_t data_i,
    output code_t code_o
);

  // ==========================================================================
  // Check-row masks
  // ==========================================================================

  typedef logic [$clog2(CheckW)-1:0] row_index_t;

  function automatic data_t row_mask(row_index_t row);
    data_t mask;
    for (int unsigned i = 0; i < DataW; i++) begin
      mask[i] = HColumn[i][row];
    end
    return mask;
  endfunction

  // ==========================================================================
  // Parity trees
  // ==========================================================================

  check_t check;

  for (genvar j = 0; j < CheckW; j++) begin : g_check
    localparam data_t RowMask = row_mask(row_index_t'(j));
    assign check[j] = ^(data_i & RowMask);
  end

  assign code_o = {check, data_i};

endmodule : hf_ecc_enc
