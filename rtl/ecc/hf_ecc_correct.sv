// ----------------------------------------------------------------------------
// hf_ecc_correct.sv : Hsiao (72,64) decoder with known-pair repair
// ----------------------------------------------------------------------------

module hf_ecc_correct
  import hf_pkg::*;
  import hf_ecc_pkg::*;
(
    input  code_t       code_i,
    input  syndrome_t   syndrome_i,
    input  logic        pair_valid_i,
    input  syndrome_t   pair_syndrome_i,
    input  bitpos_t     pair_p_i,
    input  bitpos_t     pair_q_i,
    output code_t       code_o,
    output ecc_status_e status_o,
    output bitpos_t     bitpos_o
);

  // ==========================================================================
  // Bit positions carrying each index bit
  // ==========================================================================

  function automatic code_t index_mask(int unsigned index_bit);
    code_t mask;
    for (int unsigned i = 0; i < CodeW; i++) begin
      mask[i] = 1'((i >> index_bit) & 1);
    end
    return mask;
  endfunction

  // ==========================================================================
  // Column match and pair decode
  // ==========================================================================

  code_t single_flip;
  code_t pair_flip;

  for (genvar i = 0; i < CodeW; i++) begin : g_column
    assign single_flip[i] = (syndrome_i == HColumn[i]);
    assign pair_flip[i]   = (pair_p_i == bitpos_t'(i)) || (pair_q_i == bitpos_t'(i));
  end

  // Columns are distinct, so single_flip is at most one-hot
  bitpos_t single_pos;

  for (genvar b = 0; b < BitPosW; b++) begin : g_encode
    localparam code_t IndexMask = index_mask(b);
    assign single_pos[b] = |(single_flip & IndexMask);
  end

  // ==========================================================================
  // Classify and correct
  // ==========================================================================

  logic pair_hit;
  logic single_hit;
  logic zero_syndrome;

  assign pair_hit      = pair_valid_i && (syndrome_i == pair_syndrome_i);
  assign single_hit    = |single_flip;
  assign zero_syndrome = (syndrome_i == '0);

  always_comb begin
    code_o   = code_i;
    status_o = EccUncorr;
    bitpos_o = '0;
    if (zero_syndrome) begin
      status_o = EccClean;
    end else if (single_hit) begin
      code_o   = code_i ^ single_flip;
      status_o = EccCorrected;
      bitpos_o = single_pos;
    end else if (pair_hit) begin
      code_o   = code_i ^ pair_flip;
      status_o = EccPair;
      bitpos_o = pair_p_i;
    end
  end

endmodule : hf_ecc_correct
