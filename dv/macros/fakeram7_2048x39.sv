// ----------------------------------------------------------------------------
// fakeram7_2048x39.sv : simulation model of the 2048x39 macro
// ----------------------------------------------------------------------------

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int unsigned Words = 2048;

  logic [38:0] mem[Words];

  // Read data holds while the macro is not selected
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule : fakeram7_2048x39
