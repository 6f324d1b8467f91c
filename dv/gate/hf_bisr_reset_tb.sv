// ----------------------------------------------------------------------------
// hf_bisr_reset_tb.sv : netlist leaves reset with known control outputs
// ----------------------------------------------------------------------------

module hf_bisr_reset_tb;
  timeunit 1ns;
  timeprecision 1ps;

  import hf_pkg::*;

  localparam int ResetCycles   = 4;
  localparam int DefaultCycles = 6000;

  logic                  clk;
  logic                  rst_ni;
  logic [AxiIdW-1:0]     axi_bid;
  logic [1:0]            axi_bresp;
  logic [AxiIdW-1:0]     axi_rid;
  logic [DataW-1:0]      axi_rdata;
  logic [1:0]            axi_rresp;
  logic                  axi_rlast;
  logic [ApbDataW-1:0]   apb_prdata;
  logic                  apb_pslverr;

  logic                  axi_awready;
  logic                  axi_wready;
  logic                  axi_bvalid;
  logic                  axi_arready;
  logic                  axi_rvalid;
  logic                  apb_pready;
  logic                  irq;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  // Every input is driven and idle, so that an unknown output can only come
  // from a register that reset leaves unknown.
  hf_bisr dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .boot_march_en_i(1'b0),
      .init_hold_i    (1'b0),
      .axi_awid_i     ('0),
      .axi_awaddr_i   ('0),
      .axi_awlen_i    ('0),
      .axi_awsize_i   (3'd3),
      .axi_awburst_i  (2'd1),
      .axi_awlock_i   (1'b0),
      .axi_awvalid_i  (1'b0),
      .axi_awready_o  (axi_awready),
      .axi_wdata_i    ('0),
      .axi_wstrb_i    ('0),
      .axi_wlast_i    (1'b0),
      .axi_wvalid_i   (1'b0),
      .axi_wready_o   (axi_wready),
      .axi_bid_o      (axi_bid),
      .axi_bresp_o    (axi_bresp),
      .axi_bvalid_o   (axi_bvalid),
      .axi_bready_i   (1'b1),
      .axi_arid_i     ('0),
      .axi_araddr_i   ('0),
      .axi_arlen_i    ('0),
      .axi_arsize_i   (3'd3),
      .axi_arburst_i  (2'd1),
      .axi_arlock_i   (1'b0),
      .axi_arvalid_i  (1'b0),
      .axi_arready_o  (axi_arready),
      .axi_rid_o      (axi_rid),
      .axi_rdata_o    (axi_rdata),
      .axi_rresp_o    (axi_rresp),
      .axi_rlast_o    (axi_rlast),
      .axi_rvalid_o   (axi_rvalid),
      .axi_rready_i   (1'b1),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_pstrb_i    ('0),
      .apb_prdata_o   (apb_prdata),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .irq_o          (irq)
  );

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  initial clk = 1'b0;
  always #1.1765 clk = !clk;

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic [6:0] control;
  assign control = {axi_awready, axi_wready, axi_bvalid, axi_arready, axi_rvalid, apb_pready, irq};

  int  cycles;
  int  unknown_cycles;
  bit  unknown_before_reset;
  bit  ready_seen;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DefaultCycles;
    unknown_cycles = 0;
    ready_seen     = 1'b0;

    // Two clocks without reset, so that the check is seen to catch the
    // unknown registers of the netlist
    rst_ni = 1'b1;
    repeat (2) @(posedge clk);
    #0.5;
    unknown_before_reset = $isunknown(control);
    if (!unknown_before_reset) begin
      $display("FAIL reset_x: control outputs %b known before reset, so the run did not start from unknown registers",
               control);
      $fatal(1);
    end

    // Reset, asserted between edges as the asynchronous reset allows
    rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.5;
    if ($isunknown(control)) begin
      $error("control outputs %b unknown at the end of reset", control);
      unknown_cycles++;
    end
    @(negedge clk);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (unknown_cycles < 10) begin
          $error("cycle %0d after reset: control outputs %b unknown", cycle, control);
        end
        unknown_cycles++;
      end
      if (axi_awready === 1'b1 || axi_arready === 1'b1) ready_seen = 1'b1;
    end

    $display("METRIC reset_x_unknown_before_reset %0d", unknown_before_reset);
    $display("METRIC reset_x_cycles %0d", cycles);
    $display("METRIC reset_x_unknown_cycles %0d", unknown_cycles);
    if (unknown_cycles != 0) begin
      $display("FAIL reset_x: control outputs unknown in %0d cycles", unknown_cycles);
      $fatal(1);
    end
    if (!ready_seen) begin
      $display("FAIL reset_x: no AXI ready within %0d cycles, initialization did not end", cycles);
      $fatal(1);
    end
    $display("PASS reset_x: control outputs known in every cycle from the end of reset");
    $finish;
  end

endmodule : hf_bisr_reset_tb
