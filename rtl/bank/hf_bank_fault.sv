// ----------------------------------------------------------------------------
// hf_bank_fault.sv : known two-bit fault table of one bank
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank_fault
  import hf_pkg::*;
  import hf_ecc_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Set and clear
    input  logic         set_valid_i,
    input  fault_entry_t set_i,
    input  logic         clr_valid_i,
    input  phys_row_t    clr_row_i,
    output logic         full_o,

    // Match on the physical row in A
    input  phys_row_t query_row_i,
    output logic      pair_valid_o,
    output syndrome_t pair_syndrome_o,
    output bitpos_t   pair_p_o,
    output bitpos_t   pair_q_o
);

  localparam int unsigned IndexW = $clog2(FaultDepth);

  function automatic syndrome_t column_of(bitpos_t pos);
    syndrome_t column;
    column = '0;
    for (int i = 0; i < EccCodeW; i++) begin
      if (pos == bitpos_t'(i)) begin
        column = HColumn[i];
      end
    end
    return column;
  endfunction

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic [FaultDepth-1:0] valid_d, valid_q;
  phys_row_t [FaultDepth-1:0] row_q;
  bitpos_t   [FaultDepth-1:0] bit_p_q;
  bitpos_t   [FaultDepth-1:0] bit_q_q;
  logic full_d, full_q;

  logic [FaultDepth-1:0] set_hit;
  logic [FaultDepth-1:0] clr_hit;
  logic [FaultDepth-1:0] free_slot;
  logic                  write_en;
  logic [    IndexW-1:0] write_index;

  always_comb begin
    for (int e = 0; e < FaultDepth; e++) begin
      set_hit[e]   = valid_q[e] && (row_q[e] == set_i.row);
      clr_hit[e]   = valid_q[e] && (row_q[e] == clr_row_i) && clr_valid_i;
      free_slot[e] = !valid_q[e] || clr_hit[e];
    end
  end

  // A set for a listed row rewrites it, otherwise takes the lowest free slot
  always_comb begin
    write_index = '0;
    for (int e = FaultDepth - 1; e >= 0; e--) begin
      if (free_slot[e]) begin
        write_index = IndexW'(e);
      end
    end
    for (int e = FaultDepth - 1; e >= 0; e--) begin
      if (set_hit[e]) begin
        write_index = IndexW'(e);
      end
    end
  end

  assign write_en = set_valid_i && ((set_hit != '0) || (free_slot != '0));

  always_comb begin
    valid_d = valid_q & ~clr_hit;
    if (write_en) begin
      valid_d[write_index] = 1'b1;
    end
  end

  assign full_d = set_valid_i && !write_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      full_q  <= 1'b0;
    end else begin
      valid_q <= valid_d;
      full_q  <= full_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_en) begin
      row_q[write_index]   <= set_i.row;
      bit_p_q[write_index] <= set_i.bit_p;
      bit_q_q[write_index] <= set_i.bit_q;
    end
  end

  assign full_o = full_q;

  // ==========================================================================
  // Match
  // ==========================================================================

  // The pair syndrome is formed after the match, which keeps the column
  // table off the set path from the element engine
  always_comb begin
    pair_valid_o = 1'b0;
    pair_p_o     = '0;
    pair_q_o     = '0;
    for (int e = 0; e < FaultDepth; e++) begin
      if (valid_q[e] && (row_q[e] == query_row_i)) begin
        pair_valid_o = 1'b1;
        pair_p_o     = bit_p_q[e];
        pair_q_o     = bit_q_q[e];
      end
    end
  end

  assign pair_syndrome_o = column_of(pair_p_o) ^ column_of(pair_q_o);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic duplicate_row;

  always_comb begin
    duplicate_row = 1'b0;
    for (int a = 0; a < FaultDepth; a++) begin
      for (int b = a + 1; b < FaultDepth; b++) begin
        duplicate_row |= valid_q[a] && valid_q[b] && (row_q[a] == row_q[b]);
      end
    end
  end

  `HF_ASSERT(NoDuplicateRow_A, !duplicate_row)
  `HF_ASSERT(FullAfterSet_A, full_o |-> $past(set_valid_i))
  `HF_ASSERT(SetDistinctBits_A, set_valid_i |-> set_i.bit_p != set_i.bit_q)
  `HF_ASSERT(SetBitRange_A,
             set_valid_i |-> set_i.bit_p < BitPosW'(CodeW) && set_i.bit_q < BitPosW'(CodeW))
  `HF_ASSERT_KNOWN(ValidKnown_A, valid_q)

  `HF_COVER(TableFull_C, full_o)
  `HF_COVER(PairMatch_C, pair_valid_o)

endmodule : hf_bank_fault
