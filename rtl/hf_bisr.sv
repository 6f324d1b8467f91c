// ----------------------------------------------------------------------------
// hf_bisr.sv : memory reliability controller top level
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bisr
  import hf_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // Straps
  input  logic                  boot_march_en_i,
  input  logic                  init_hold_i,

  // AXI4 write address
  input  logic [AxiIdW-1:0]     axi_awid_i,
  input  logic [AddrW-1:0]      axi_awaddr_i,
  input  logic [AxiLenW-1:0]    axi_awlen_i,
  input  logic [2:0]            axi_awsize_i,
  input  logic [1:0]            axi_awburst_i,
  input  logic                  axi_awlock_i,
  input  logic                  axi_awvalid_i,
  output logic                  axi_awready_o,

  // AXI4 write data
  input  logic [DataW-1:0]      axi_wdata_i,
  input  logic [StrbW-1:0]      axi_wstrb_i,
  input  logic                  axi_wlast_i,
  input  logic                  axi_wvalid_i,
  output logic                  axi_wready_o,

  // AXI4 write response
  output logic [AxiIdW-1:0]     axi_bid_o,
  output logic [1:0]            axi_bresp_o,
  output logic                  axi_bvalid_o,
  input  logic                  axi_bready_i,

  // AXI4 read address
  input  logic [AxiIdW-1:0]     axi_arid_i,
  input  logic [AddrW-1:0]      axi_araddr_i,
  input  logic [AxiLenW-1:0]    axi_arlen_i,
  input  logic [2:0]            axi_arsize_i,
  input  logic [1:0]            axi_arburst_i,
  input  logic                  axi_arlock_i,
  input  logic                  axi_arvalid_i,
  output logic                  axi_arready_o,

  // AXI4 read data
  output logic [AxiIdW-1:0]     axi_rid_o,
  output logic [DataW-1:0]      axi_rdata_o,
  output logic [1:0]            axi_rresp_o,
  output logic                  axi_rlast_o,
  output logic                  axi_rvalid_o,
  input  logic                  axi_rready_i,

  // APB4
  input  logic                  apb_psel_i,
  input  logic                  apb_penable_i,
  input  logic                  apb_pwrite_i,
  input  logic [ApbAddrW-1:0]   apb_paddr_i,
  input  logic [ApbDataW-1:0]   apb_pwdata_i,
  input  logic [ApbDataW/8-1:0] apb_pstrb_i,
  output logic [ApbDataW-1:0]   apb_prdata_o,
  output logic                  apb_pready_o,
  output logic                  apb_pslverr_o,

  output logic                  irq_o
);

  // ==========================================================================
  // Host beats
  // ==========================================================================

  logic                     host_rd_valid;
  host_rd_t                 host_rd;
  logic      [NumBanks-1:0] host_rd_ready;
  logic                     host_wr_valid;
  host_wr_t                 host_wr;
  logic      [NumBanks-1:0] host_wr_ready;
  logic      [NumBanks-1:0] host_rsp_valid;
  host_rsp_t [NumBanks-1:0] host_rsp;
  logic      [NumBanks-1:0] rmw_rsp_valid;
  rmw_rsp_t  [NumBanks-1:0] rmw_rsp;

  // ==========================================================================
  // Control and status
  // ==========================================================================

  logic                     detect_only;
  logic                     init_go;
  logic                     init_done;
  logic      [NumBanks-1:0] host_ce;
  logic      [NumBanks-1:0] host_ue;

  // ==========================================================================
  // Maintenance
  // ==========================================================================

  logic      [NumBanks-1:0] init_valid;
  mnt_req_t                 init_req;
  logic      [NumBanks-1:0] init_ready;
  logic      [NumBanks-1:0] mnt_rsp_valid;
  mnt_rsp_t  [NumBanks-1:0] mnt_rsp;

  // ==========================================================================
  // AXI port
  // ==========================================================================

  hf_axi_port u_axi_port (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (init_done),
    .axi_awid_i       (axi_awid_i),
    .axi_awaddr_i     (axi_awaddr_i),
    .axi_awlen_i      (axi_awlen_i),
    .axi_awsize_i     (axi_awsize_i),
    .axi_awburst_i    (axi_awburst_i),
    .axi_awlock_i     (axi_awlock_i),
    .axi_awvalid_i    (axi_awvalid_i),
    .axi_awready_o    (axi_awready_o),
    .axi_wdata_i      (axi_wdata_i),
    .axi_wstrb_i      (axi_wstrb_i),
    .axi_wlast_i      (axi_wlast_i),
    .axi_wvalid_i     (axi_wvalid_i),
    .axi_wready_o     (axi_wready_o),
    .axi_bid_o        (axi_bid_o),
    .axi_bresp_o      (axi_bresp_o),
    .axi_bvalid_o     (axi_bvalid_o),
    .axi_bready_i     (axi_bready_i),
    .axi_arid_i       (axi_arid_i),
    .axi_araddr_i     (axi_araddr_i),
    .axi_arlen_i      (axi_arlen_i),
    .axi_arsize_i     (axi_arsize_i),
    .axi_arburst_i    (axi_arburst_i),
    .axi_arlock_i     (axi_arlock_i),
    .axi_arvalid_i    (axi_arvalid_i),
    .axi_arready_o    (axi_arready_o),
    .axi_rid_o        (axi_rid_o),
    .axi_rdata_o      (axi_rdata_o),
    .axi_rresp_o      (axi_rresp_o),
    .axi_rlast_o      (axi_rlast_o),
    .axi_rvalid_o     (axi_rvalid_o),
    .axi_rready_i     (axi_rready_i),
    .host_rd_valid_o  (host_rd_valid),
    .host_rd_o        (host_rd),
    .host_rd_ready_i  (host_rd_ready),
    .host_wr_valid_o  (host_wr_valid),
    .host_wr_o        (host_wr),
    .host_wr_ready_i  (host_wr_ready),
    .host_rsp_valid_i (host_rsp_valid),
    .host_rsp_i       (host_rsp),
    .rmw_rsp_valid_i  (rmw_rsp_valid),
    .rmw_rsp_i        (rmw_rsp)
  );

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic        [NumMntSrc-1:0] mnt_valid;
    mnt_req_t    [NumMntSrc-1:0] mnt_req;
    logic        [NumMntSrc-1:0] mnt_ready;
    logic                        event_valid;
    bank_event_t                 bank_event;
    logic                        fault_full;
    logic                        lock_valid;
    row_t                        lock_row;
    logic                        seq_open;

    // Only the initialization sweep drives a maintenance port so far. The
    // March engine, remap sequencer and scrub ports join with their units.
    always_comb begin
      mnt_valid          = '0;
      mnt_req            = '0;
      mnt_valid[MntInit] = init_valid[b];
      mnt_req[MntInit]   = init_req;
    end

    assign init_ready[b] = mnt_ready[MntInit];

    hf_bank #(
      .BankId (bank_t'(b))
    ) u_bank (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .detect_only_i     (detect_only),
      .host_rd_valid_i   (host_rd_valid && (host_rd.bank == bank_t'(b))),
      .host_rd_row_i     (host_rd.row),
      .host_rd_ready_o   (host_rd_ready[b]),
      .host_wr_valid_i   (host_wr_valid && (host_wr.bank == bank_t'(b))),
      .host_wr_row_i     (host_wr.row),
      .host_wr_data_i    (host_wr.data),
      .host_wr_strb_i    (host_wr.strb),
      .host_wr_tag_i     (host_wr.tag),
      .host_wr_ready_o   (host_wr_ready[b]),
      .host_rsp_valid_o  (host_rsp_valid[b]),
      .host_rsp_o        (host_rsp[b]),
      .rmw_rsp_valid_o   (rmw_rsp_valid[b]),
      .rmw_rsp_o         (rmw_rsp[b]),
      .mnt_valid_i       (mnt_valid),
      .mnt_req_i         (mnt_req),
      .mnt_ready_o       (mnt_ready),
      .mnt_rsp_valid_o   (mnt_rsp_valid[b]),
      .mnt_rsp_o         (mnt_rsp[b]),
      .fault_set_valid_i (1'b0),
      .fault_set_i       ('0),
      .fault_clr_valid_i (1'b0),
      .fault_clr_row_i   ('0),
      .fault_full_o      (fault_full),
      .event_valid_o     (event_valid),
      .event_o           (bank_event),
      .lock_valid_o      (lock_valid),
      .lock_row_o        (lock_row),
      .seq_open_o        (seq_open)
    );

    // Host error counting by syndrome class
    assign host_ce[b] = event_valid && (bank_event.origin != EvMaint) &&
                        ((bank_event.status == EccCorrected) || (bank_event.status == EccPair));
    assign host_ue[b] = event_valid && (bank_event.origin != EvMaint) &&
                        (bank_event.status == EccUncorr);

    logic unused_bank_status;
    assign unused_bank_status = ^{fault_full, lock_valid, lock_row, seq_open, bank_event, mnt_ready};
  end

  // ==========================================================================
  // Test scheduler
  // ==========================================================================

  hf_tmarch u_tmarch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .boot_march_en_i (boot_march_en_i),
    .init_hold_i     (init_hold_i),
    .init_go_i       (init_go),
    .mnt_valid_o     (init_valid),
    .mnt_req_o       (init_req),
    .mnt_ready_i     (init_ready),
    .mnt_rsp_valid_i (mnt_rsp_valid),
    .mnt_rsp_i       (mnt_rsp),
    .init_done_o     (init_done)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  hf_regs u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apb_psel_i    (apb_psel_i),
    .apb_penable_i (apb_penable_i),
    .apb_pwrite_i  (apb_pwrite_i),
    .apb_paddr_i   (apb_paddr_i),
    .apb_pwdata_i  (apb_pwdata_i),
    .apb_pstrb_i   (apb_pstrb_i),
    .apb_prdata_o  (apb_prdata_o),
    .apb_pready_o  (apb_pready_o),
    .apb_pslverr_o (apb_pslverr_o),
    .detect_only_o (detect_only),
    .init_go_o     (init_go),
    .init_done_i   (init_done),
    .host_ce_i     (host_ce),
    .host_ue_i     (host_ue),
    .irq_o         (irq_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(OneReadResultPerCycle, $onehot0(host_rsp_valid))
  `HF_ASSERT(OneRmwResultPerCycle, $onehot0(rmw_rsp_valid))
  `HF_ASSERT(NoHostBeforeInit, !init_done |-> !host_rd_valid && !host_wr_valid)

endmodule : hf_bisr
