// ----------------------------------------------------------------------------
// hf_axi_port.sv : AXI4 slave port to the banks
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_axi_port
  import hf_pkg::*;
(
    input logic clk_i,
    // Assertion disable clauses sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable_i,

    // AW
    input  logic [ AxiIdW-1:0] axi_awid_i,
    input  logic [  AddrW-1:0] axi_awaddr_i,
    input  logic [AxiLenW-1:0] axi_awlen_i,
    input  logic [        2:0] axi_awsize_i,
    input  logic [        1:0] axi_awburst_i,
    input  logic               axi_awlock_i,
    input  logic               axi_awvalid_i,
    output logic               axi_awready_o,

    // W
    input  logic [DataW-1:0] axi_wdata_i,
    input  logic [StrbW-1:0] axi_wstrb_i,
    input  logic             axi_wlast_i,
    input  logic             axi_wvalid_i,
    output logic             axi_wready_o,

    // B
    output logic [AxiIdW-1:0] axi_bid_o,
    output logic [       1:0] axi_bresp_o,
    output logic              axi_bvalid_o,
    input  logic              axi_bready_i,

    // AR
    input  logic [ AxiIdW-1:0] axi_arid_i,
    input  logic [  AddrW-1:0] axi_araddr_i,
    input  logic [AxiLenW-1:0] axi_arlen_i,
    input  logic [        2:0] axi_arsize_i,
    input  logic [        1:0] axi_arburst_i,
    input  logic               axi_arlock_i,
    input  logic               axi_arvalid_i,
    output logic               axi_arready_o,

    // R
    output logic [AxiIdW-1:0] axi_rid_o,
    output logic [ DataW-1:0] axi_rdata_o,
    output logic [       1:0] axi_rresp_o,
    output logic              axi_rlast_o,
    output logic              axi_rvalid_o,
    input  logic              axi_rready_i,

    // Bank beats
    output logic                    host_rd_valid_o,
    output host_rd_t                host_rd_o,
    input  logic     [NumBanks-1:0] host_rd_ready_i,
    output logic                    host_wr_valid_o,
    output host_wr_t                host_wr_o,
    input  logic     [NumBanks-1:0] host_wr_ready_i,

    // Bank results
    input logic      [NumBanks-1:0] host_rsp_valid_i,
    input host_rsp_t [NumBanks-1:0] host_rsp_i,
    input logic      [NumBanks-1:0] rmw_rsp_valid_i,
    input rmw_rsp_t  [NumBanks-1:0] rmw_rsp_i
);

  // ==========================================================================
  // Enable
  // ==========================================================================

  // The registered copy keeps every ready low in reset whatever drives
  // enable_i, and the direct term drops them in the cycle enable_i falls.
  logic enable_q;
  logic accept_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  assign accept_en = enable_i && enable_q;

  // Exclusive access is not supported and WLAST is not needed, since AxLEN
  // alone delimits a burst.
  logic unused_inputs;
  assign unused_inputs = ^{axi_awlock_i, axi_arlock_i, axi_wlast_i};

  // ==========================================================================
  // Read side
  // ==========================================================================

  hf_axi_rd u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (accept_en),
      .axi_arid_i      (axi_arid_i),
      .axi_araddr_i    (axi_araddr_i),
      .axi_arlen_i     (axi_arlen_i),
      .axi_arsize_i    (axi_arsize_i),
      .axi_arburst_i   (axi_arburst_i),
      .axi_arvalid_i   (axi_arvalid_i),
      .axi_arready_o   (axi_arready_o),
      .axi_rid_o       (axi_rid_o),
      .axi_rdata_o     (axi_rdata_o),
      .axi_rresp_o     (axi_rresp_o),
      .axi_rlast_o     (axi_rlast_o),
      .axi_rvalid_o    (axi_rvalid_o),
      .axi_rready_i    (axi_rready_i),
      .host_rd_valid_o (host_rd_valid_o),
      .host_rd_o       (host_rd_o),
      .host_rd_ready_i (host_rd_ready_i),
      .host_rsp_valid_i(host_rsp_valid_i),
      .host_rsp_i      (host_rsp_i)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================

  hf_axi_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (accept_en),
      .axi_awid_i     (axi_awid_i),
      .axi_awaddr_i   (axi_awaddr_i),
      .axi_awlen_i    (axi_awlen_i),
      .axi_awsize_i   (axi_awsize_i),
      .axi_awburst_i  (axi_awburst_i),
      .axi_awvalid_i  (axi_awvalid_i),
      .axi_awready_o  (axi_awready_o),
      .axi_wdata_i    (axi_wdata_i),
      .axi_wstrb_i    (axi_wstrb_i),
      .axi_wvalid_i   (axi_wvalid_i),
      .axi_wready_o   (axi_wready_o),
      .axi_bid_o      (axi_bid_o),
      .axi_bresp_o    (axi_bresp_o),
      .axi_bvalid_o   (axi_bvalid_o),
      .axi_bready_i   (axi_bready_i),
      .host_wr_valid_o(host_wr_valid_o),
      .host_wr_o      (host_wr_o),
      .host_wr_ready_i(host_wr_ready_i),
      .rmw_rsp_valid_i(rmw_rsp_valid_i),
      .rmw_rsp_i      (rmw_rsp_i)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(ReadyOnlyWhenEnabled, (axi_awready_o || axi_wready_o || axi_arready_o) |-> enable_i)

`ifndef SYNTHESIS
`ifndef HF_NO_SVA
  // Checked while reset is asserted, which the macro forms skip. The check
  // starts one clock edge into reset so that it never races the reset edge
  // or meets flops before their first reset, and its flag must therefore
  // read clear before the first edge.
  /* verilator lint_off PROCASSINIT */
  bit reset_edge_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    reset_edge_seen <= !rst_ni;
  end

  ResetOutputsQuiet :
  assert property (@(posedge clk_i) (!rst_ni && reset_edge_seen) |->
                   !(axi_awready_o || axi_wready_o || axi_arready_o || axi_bvalid_o ||
                     axi_rvalid_o || host_rd_valid_o || host_wr_valid_o))
  else $error("%m: ready or valid high in reset");
`endif
`endif

endmodule : hf_axi_port
