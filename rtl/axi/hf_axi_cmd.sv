// ----------------------------------------------------------------------------
// hf_axi_cmd.sv : AXI address channel burst decoder
// ----------------------------------------------------------------------------

module hf_axi_cmd
  import hf_pkg::*;
  import hf_axi_pkg::*;
(
    input  axi_id_t          id_i,
    input  addr_t            addr_i,
    input  axi_len_t         len_i,
    input  logic       [2:0] size_i,
    input  logic       [1:0] burst_i,
    output axi_burst_t       burst_o
);

  logic       is_wrap;
  logic       wrap_len_ok;
  logic [2:0] size_mask;

  assign is_wrap = (burst_i == BurstWrap);

  // WRAP takes 2, 4, 8 or 16 beats
  always_comb begin
    unique case (len_i)
      8'd1, 8'd3, 8'd7, 8'd15: wrap_len_ok = 1'b1;
      default:                 wrap_len_ok = 1'b0;
    endcase
  end

  always_comb begin
    unique case (size_i[1:0])
      2'd0:    size_mask = 3'b000;
      2'd1:    size_mask = 3'b001;
      2'd2:    size_mask = 3'b011;
      default: size_mask = 3'b111;
    endcase
  end

  // Decoded record
  always_comb begin
    burst_o = '0;
    burst_o.id = id_i;
    burst_o.len = len_i;
    burst_o.size = size_i[1:0];
    burst_o.wrap = is_wrap;
    burst_o.addr = addr_i;
    burst_o.wrap_mask = (wrap_mask_t'(len_i[3:0]) << size_i[1:0]) | wrap_mask_t'(size_mask);
    burst_o.err       = (burst_i == BurstFixed) || (burst_i == BurstReserved) || size_i[2] ||
                        (is_wrap && !wrap_len_ok);

    if (is_wrap) begin
      burst_o.addr[2:0] = addr_i[2:0] & ~size_mask;
    end
  end

endmodule : hf_axi_cmd
