// ----------------------------------------------------------------------------
// hf_axi_beat.sv : next beat address of an INCR or WRAP burst
// ----------------------------------------------------------------------------

module hf_axi_beat
  import hf_pkg::*;
  import hf_axi_pkg::*;
(
    input  addr_t      addr_i,
    input  axi_size_t  size_i,
    input  logic       wrap_i,
    input  wrap_mask_t wrap_mask_i,
    output addr_t      next_o
);

  addr_t step;
  addr_t size_mask;
  addr_t incremented;
  addr_t keep;

  always_comb begin
    unique case (size_i)
      2'd0:    step = addr_t'(1);
      2'd1:    step = addr_t'(2);
      2'd2:    step = addr_t'(4);
      default: step = addr_t'(8);
    endcase
  end

  // Beats after the first are aligned to the size
  assign size_mask   = step - addr_t'(1);
  assign incremented = (addr_i & ~size_mask) + step;

  // WRAP keeps the address bits above the wrap boundary
  assign keep        = wrap_i ? addr_t'(wrap_mask_i) : '1;
  assign next_o      = (addr_i & ~keep) | (incremented & keep);

endmodule : hf_axi_beat
