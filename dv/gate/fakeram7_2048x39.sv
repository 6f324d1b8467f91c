// ----------------------------------------------------------------------------
// fakeram7_2048x39.sv : 2048x39 macro backed by the harness array
// ----------------------------------------------------------------------------

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  // The time stamp groups the columns of one access, so it counts in the
  // finest step that the harness clock takes.
  timeunit 1ps;
  timeprecision 1ps;

  localparam int Width = 39;

  import "DPI-C" function int hf_macro_place(
    input string path,
    input int    width
  );

  import "DPI-C" function void hf_macro_write(
    input int          macro,
    input longint      stamp,
    input int          addr,
    input bit   [63:0] data
  );

  import "DPI-C" function void hf_macro_read(
    input  int          macro,
    input  longint      stamp,
    input  int          addr,
    output bit   [63:0] data
  );

  // The harness finds the bank, rows and bits of this macro from its name.
  int macro_id;
  initial macro_id = hf_macro_place($sformatf("%m"), Width);

  // Every column of one row access calls at the same time stamp, so the
  // harness makes one array access per row.
  always @(posedge clk) begin
    bit [63:0] data;
    if (ce_in) begin
      if (we_in) begin
        hf_macro_write(macro_id, longint'($time), int'(addr_in), 64'(wd_in));
      end else begin
        hf_macro_read(macro_id, longint'($time), int'(addr_in), data);
        rd_out <= data[Width-1:0];
      end
    end
  end

endmodule : fakeram7_2048x39
