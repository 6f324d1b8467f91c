// ----------------------------------------------------------------------------
// hf_sram_wrap.sv : bank array model backed by the C++ harness
// ----------------------------------------------------------------------------

module hf_sram_wrap
  import hf_pkg::*;
#(
    parameter int unsigned BankId = 0
) (
    input  logic      clk_i,
    input  logic      req_i,
    input  logic      we_i,
    input  phys_row_t addr_i,
    input  code_t     wdata_i,
    output code_t     rdata_o
);

  // ==========================================================================
  // Harness array access
  // ==========================================================================

  import "DPI-C" function void hf_sram_write(
    input int bank,
    input int row,
    input bit [71:0] data
  );

  import "DPI-C" function void hf_sram_read(
    input int bank,
    input int row,
    output bit [71:0] data
  );

  function automatic code_t read_row(phys_row_t row);
    bit [71:0] data;
    hf_sram_read(int'(BankId), int'(row), data);
    return code_t'(data);
  endfunction

  // ==========================================================================
  // One-cycle read, write in place
  // ==========================================================================

  // The harness applies its fault effects inside these calls, so each access
  // makes exactly one call at the clock edge.
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        hf_sram_write(int'(BankId), int'(addr_i), wdata_i);
      end else begin
        rdata_o <= read_row(addr_i);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  RowInRange :
  assert property (@(posedge clk_i) req_i |-> (addr_i < phys_row_t'(PhysRows)))
  else $error("%m: row %0d out of range", addr_i);

endmodule : hf_sram_wrap
