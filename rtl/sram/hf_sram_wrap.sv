// ----------------------------------------------------------------------------
// hf_sram_wrap.sv : 4,160 x 72 bank array on ASAP7 fakeram macros
// ----------------------------------------------------------------------------

module hf_sram_wrap
  import hf_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Names the array only in the simulation model
    parameter int unsigned BankId = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic      clk_i,
    input  logic      req_i,
    input  logic      we_i,
    input  phys_row_t addr_i,
    input  code_t     wdata_i,
    output code_t     rdata_o
);

  // ==========================================================================
  // Macro geometry
  // ==========================================================================

  localparam int unsigned HomeMacroW = 39;
  localparam int unsigned HomeMacroRows = 2048;
  localparam int unsigned HomeMacroAddrW = $clog2(HomeMacroRows);
  localparam int unsigned HomeCols = 2;
  localparam int unsigned HomeDeep = HomeRows / HomeMacroRows;
  localparam int unsigned HomePadW = HomeCols * HomeMacroW;

  localparam int unsigned SpareMacroW = 25;
  localparam int unsigned SpareCols = 3;
  localparam int unsigned SparePadW = SpareCols * SpareMacroW;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [1:0] {
    RegionHomeLow  = 2'd0,
    RegionHomeHigh = 2'd1,
    RegionSpare    = 2'd2
  } region_e;

  logic                         spare_row;
  logic                         home_high;
  logic    [HomeMacroAddrW-1:0] home_addr;
  spare_t                       spare_addr;
  region_e                      region_d;
  region_e                      region_q;

  assign spare_row  = addr_i[PhysRowW-1];
  assign home_high  = addr_i[RowW-1];
  assign home_addr  = addr_i[HomeMacroAddrW-1:0];
  assign spare_addr = addr_i[SpareW-1:0];

  always_comb begin
    if (spare_row) begin
      region_d = RegionSpare;
    end else if (home_high) begin
      region_d = RegionHomeHigh;
    end else begin
      region_d = RegionHomeLow;
    end
  end

  // Read source, kept until the next read so that rdata_o holds the last
  // read word as the macros do. The array has no reset.
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      region_q <= region_d;
    end
  end

  // ==========================================================================
  // Home rows
  // ==========================================================================

  // Macro bits above the codeword are written as zero and never read
  logic [HomePadW-1:0] home_wdata;
  logic [HomePadW-1:0] home_rdata [HomeDeep];

  assign home_wdata = HomePadW'(wdata_i);

  for (genvar d = 0; d < HomeDeep; d++) begin : g_home_deep
    logic home_ce;

    assign home_ce = req_i && !spare_row && (home_high == 1'(d));

    for (genvar w = 0; w < HomeCols; w++) begin : g_home_wide
      fakeram7_2048x39 u_macro (
          .rd_out (home_rdata[d][w*HomeMacroW+:HomeMacroW]),
          .addr_in(home_addr),
          .we_in  (we_i),
          .wd_in  (home_wdata[w*HomeMacroW+:HomeMacroW]),
          .clk    (clk_i),
          .ce_in  (home_ce)
      );
    end
  end

  // ==========================================================================
  // Spare rows
  // ==========================================================================

  logic                 spare_ce;
  logic [SparePadW-1:0] spare_wdata;
  logic [SparePadW-1:0] spare_rdata;

  assign spare_ce    = req_i && spare_row;
  assign spare_wdata = SparePadW'(wdata_i);

  for (genvar w = 0; w < SpareCols; w++) begin : g_spare_wide
    fakeram7_64x25 u_macro (
        .rd_out (spare_rdata[w*SpareMacroW+:SpareMacroW]),
        .addr_in(spare_addr),
        .we_in  (we_i),
        .wd_in  (spare_wdata[w*SpareMacroW+:SpareMacroW]),
        .clk    (clk_i),
        .ce_in  (spare_ce)
    );
  end

  // ==========================================================================
  // Read data select
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // Pad bits above the codeword are never read
  logic [ HomePadW-1:0] home_low_word;
  logic [ HomePadW-1:0] home_high_word;
  logic [SparePadW-1:0] spare_word;
  // verilator lint_on UNUSEDSIGNAL

  assign home_low_word  = home_rdata[0];
  assign home_high_word = home_rdata[HomeDeep-1];
  assign spare_word     = spare_rdata;

  always_comb begin
    unique case (region_q)
      RegionHomeLow:  rdata_o = home_low_word[CodeW-1:0];
      RegionHomeHigh: rdata_o = home_high_word[CodeW-1:0];
      default:        rdata_o = spare_word[CodeW-1:0];
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Rows 4,160 and up do not exist
  RowInRange :
  assert property (@(posedge clk_i) req_i |-> (addr_i < phys_row_t'(PhysRows)))
  else $error("%m: row %0d out of range", addr_i);
`endif

endmodule : hf_sram_wrap
