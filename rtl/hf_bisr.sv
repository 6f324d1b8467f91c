// ----------------------------------------------------------------------------
// hf_bisr.sv : memory reliability controller top level
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bisr
  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_march_pkg::*;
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
  policy_e                  policy;
  logic                     march_enable;
  interval_t                march_interval;
  logic                     boot_done;
  logic                     boot_ran;
  pass_count_t              pass_count;
  logic                     march_fail;
  march_last_t              march_last;
  logic                     repair_done;
  logic                     unrepaired;
  logic      [NumBanks-1:0] event_drop;
  logic      [NumBanks-1:0] fault_full;
  logic                     deferred;

  logic      [LogPorts-1:0] log_valid;
  log_rec_t  [LogPorts-1:0] log_rec;

  // ==========================================================================
  // Maintenance, repair and test
  // ==========================================================================

  logic         [NumBanks-1:0] init_valid;
  mnt_req_t                    init_req;
  logic         [NumBanks-1:0] init_ready;
  logic         [NumBanks-1:0] mnt_rsp_valid;
  mnt_rsp_t     [NumBanks-1:0] mnt_rsp;

  logic         [NumBanks-1:0] bank_event_valid;
  bank_event_t  [NumBanks-1:0] bank_event;
  logic         [NumBanks-1:0] bank_event_ready;
  head_next_t   [NumBanks-1:0][1:0] bank_event_next;

  logic         [NumBanks-1:0] rep_valid;
  rep_req_t     [NumBanks-1:0] rep;
  logic         [NumBanks-1:0] rep_ready;
  logic         [NumBanks-1:0] rep_done_valid;
  rep_done_t    [NumBanks-1:0] rep_done;
  logic         [NumBanks-1:0] rep_done_ready;
  logic         [NumBanks-1:0] home_multi_valid;
  row_t                        home_multi_row;
  logic         [NumBanks-1:0] fault_set_valid;
  fault_entry_t                fault_set;

  logic         [NumBanks-1:0] elem_valid;
  elem_cmd_t                   elem;
  logic         [NumBanks-1:0] elem_ready;
  logic         [NumBanks-1:0] elem_rpt_valid;
  elem_rpt_t    [NumBanks-1:0] elem_rpt;
  logic         [NumBanks-1:0] elem_rpt_ready;
  logic         [NumBanks-1:0] pair_valid;
  row_t         [NumBanks-1:0] pair_row;
  logic         [NumBanks-1:0] pair_ready;
  logic         [NumBanks-1:0] pair_rpt_valid;
  elem_rpt_t    [NumBanks-1:0] pair_rpt;
  logic         [NumBanks-1:0] pair_rpt_ready;
  logic         [NumBanks-1:0] retire_valid;
  spare_t       [NumBanks-1:0] retire_index;
  logic                        remap_hold;
  logic                        pass_start;

  logic                        march_event_valid;
  march_event_t                march_event;
  logic                        march_event_ready;
  logic                        [1:0] march_event_next;
  logic                        pair_event_next;
  logic                        pair_event_valid;
  march_event_t                pair_event;

  logic                        alloc_valid;
  alloc_req_t                  alloc;
  logic                        alloc_ready;

  // Scrub
  logic                           scrub_patrol_en;
  logic                           scrub_demand_en;
  scrub_interval_t                scrub_interval;
  scrub_pass_t                    scrub_pass_count;
  logic                           scrub_ce;
  logic                           scrub_ue;
  lane_count_t                    demand_drop;
  lane_count_t                    demand_lost;
  logic          [NumBanks-1:0]   demand_valid;
  logic          [NumBanks-1:0]   demand_uncorr;
  row_t          [NumBanks-1:0]   demand_row;
  phys_row_t     [NumBanks-1:0]   demand_phys;
  syndrome_t     [NumBanks-1:0]   demand_syndrome;
  logic          [NumBanks-1:0]   scrub_valid;
  mnt_req_t                       scrub_req;
  logic          [NumBanks-1:0]   scrub_ready;
  logic          [NumBanks-1:0]   scrub_close;
  logic                           scrub_event_valid;
  scrub_event_t                   scrub_event;
  logic                           scrub_event_ready;

  // Remap read-out
  bank_t                          remap_bank;
  spare_t                         remap_index;
  remap_entry_t  [NumBanks-1:0]   table_entry;
  ptr_t          [NumBanks-1:0]   rc2f;
  ptr_t          [NumBanks-1:0]   rc1f;
  change_count_t [NumBanks-1:0]   change_count;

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
    logic remap_busy;
    logic march_busy;
    logic lock_valid;
    row_t lock_row;
    logic seq_open;

    hf_bank #(
      .BankId (bank_t'(b))
    ) u_bank (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .detect_only_i      (detect_only),
      .init_done_i        (init_done),
      .host_rd_valid_i    (host_rd_valid && (host_rd.bank == bank_t'(b))),
      .host_rd_row_i      (host_rd.row),
      .host_rd_ready_o    (host_rd_ready[b]),
      .host_wr_valid_i    (host_wr_valid && (host_wr.bank == bank_t'(b))),
      .host_wr_row_i      (host_wr.row),
      .host_wr_data_i     (host_wr.data),
      .host_wr_strb_i     (host_wr.strb),
      .host_wr_tag_i      (host_wr.tag),
      .host_wr_ready_o    (host_wr_ready[b]),
      .host_rsp_valid_o   (host_rsp_valid[b]),
      .host_rsp_o         (host_rsp[b]),
      .rmw_rsp_valid_o    (rmw_rsp_valid[b]),
      .rmw_rsp_o          (rmw_rsp[b]),
      .host_ce_o          (host_ce[b]),
      .host_ue_o          (host_ue[b]),
      .demand_valid_o     (demand_valid[b]),
      .demand_uncorr_o    (demand_uncorr[b]),
      .demand_row_o       (demand_row[b]),
      .demand_phys_o      (demand_phys[b]),
      .demand_syndrome_o  (demand_syndrome[b]),
      .init_valid_i       (init_valid[b]),
      .init_req_i         (init_req),
      .init_ready_o       (init_ready[b]),
      .scrub_valid_i      (scrub_valid[b]),
      .scrub_req_i        (scrub_req),
      .scrub_ready_o      (scrub_ready[b]),
      .scrub_close_i      (scrub_close[b]),
      .mnt_rsp_valid_o    (mnt_rsp_valid[b]),
      .mnt_rsp_o          (mnt_rsp[b]),
      .fault_set_valid_i  (fault_set_valid[b]),
      .fault_set_i        (fault_set),
      .fault_full_o       (fault_full[b]),
      .event_valid_o      (bank_event_valid[b]),
      .event_o            (bank_event[b]),
      .event_ready_i      (bank_event_ready[b]),
      .event_next_o       (bank_event_next[b]),
      .event_drop_o       (event_drop[b]),
      .rep_valid_i        (rep_valid[b]),
      .rep_i              (rep[b]),
      .rep_ready_o        (rep_ready[b]),
      .rep_done_valid_o   (rep_done_valid[b]),
      .rep_done_o         (rep_done[b]),
      .rep_done_ready_i   (rep_done_ready[b]),
      .home_multi_valid_i (home_multi_valid[b]),
      .home_multi_row_i   (home_multi_row),
      .retire_valid_i     (retire_valid[b]),
      .retire_index_i     (retire_index[b]),
      .pass_start_i       (pass_start),
      .remap_hold_i       (remap_hold),
      .boot_done_i        (boot_done),
      .table_index_i      (remap_index),
      .table_entry_o      (table_entry[b]),
      .rc2f_o             (rc2f[b]),
      .rc1f_o             (rc1f[b]),
      .change_count_o     (change_count[b]),
      .remap_busy_o       (remap_busy),
      .elem_valid_i       (elem_valid[b]),
      .elem_i             (elem),
      .elem_ready_o       (elem_ready[b]),
      .elem_rpt_valid_o   (elem_rpt_valid[b]),
      .elem_rpt_o         (elem_rpt[b]),
      .elem_rpt_ready_i   (elem_rpt_ready[b]),
      .march_busy_o       (march_busy),
      .pair_valid_i       (pair_valid[b]),
      .pair_row_i         (pair_row[b]),
      .pair_ready_o       (pair_ready[b]),
      .pair_rpt_valid_o   (pair_rpt_valid[b]),
      .pair_rpt_o         (pair_rpt[b]),
      .pair_rpt_ready_i   (pair_rpt_ready[b]),
      .lock_valid_o       (lock_valid),
      .lock_row_o         (lock_row),
      .seq_open_o         (seq_open)
    );

    // Bank status outputs that no unit of this build consumes
    logic unused_bank_status;
    assign unused_bank_status = ^{remap_busy, march_busy, lock_valid, lock_row, seq_open};
  end

  // ==========================================================================
  // Test scheduler
  // ==========================================================================

  hf_tmarch u_tmarch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .boot_march_en_i  (boot_march_en_i),
    .init_hold_i      (init_hold_i),
    .init_go_i        (init_go),
    .mnt_valid_o      (init_valid),
    .mnt_req_o        (init_req),
    .mnt_ready_i      (init_ready),
    .mnt_rsp_valid_i  (mnt_rsp_valid),
    .mnt_rsp_i        (mnt_rsp),
    .init_done_o      (init_done),
    .march_enable_i   (march_enable),
    .march_interval_i (march_interval),
    .elem_valid_o     (elem_valid),
    .elem_o           (elem),
    .elem_ready_i     (elem_ready),
    .elem_rpt_valid_i (elem_rpt_valid),
    .elem_rpt_i       (elem_rpt),
    .elem_rpt_ready_o (elem_rpt_ready),
    .pair_rpt_valid_i (pair_rpt_valid),
    .pair_rpt_i       (pair_rpt),
    .pair_rpt_ready_o (pair_rpt_ready),
    .retire_valid_o   (retire_valid),
    .retire_index_o   (retire_index),
    .remap_hold_o     (remap_hold),
    .pass_start_o     (pass_start),
    .event_valid_o      (march_event_valid),
    .event_o            (march_event),
    .event_ready_i      (march_event_ready),
    .event_next_o       (march_event_next),
    .pair_event_next_o  (pair_event_next),
    .pair_event_valid_o (pair_event_valid),
    .pair_event_o       (pair_event),
    .boot_done_o      (boot_done),
    .boot_ran_o       (boot_ran),
    .pass_count_o     (pass_count),
    .fail_count_o     (march_fail),
    .last_o           (march_last)
  );

  // ==========================================================================
  // Scrub
  // ==========================================================================

  hf_scrub u_scrub (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_done_i      (init_done),
    .patrol_en_i      (scrub_patrol_en),
    .demand_en_i      (scrub_demand_en),
    .interval_i       (scrub_interval),
    .demand_valid_i   (demand_valid),
    .demand_uncorr_i  (demand_uncorr),
    .demand_row_i     (demand_row),
    .demand_phys_i    (demand_phys),
    .demand_syndrome_i(demand_syndrome),
    .mnt_valid_o      (scrub_valid),
    .mnt_req_o        (scrub_req),
    .mnt_ready_i      (scrub_ready),
    .mnt_close_o      (scrub_close),
    .mnt_rsp_valid_i  (mnt_rsp_valid),
    .mnt_rsp_i        (mnt_rsp),
    .event_valid_o    (scrub_event_valid),
    .event_o          (scrub_event),
    .event_ready_i    (scrub_event_ready),
    .pass_count_o     (scrub_pass_count),
    .ce_o             (scrub_ce),
    .ue_o             (scrub_ue),
    .demand_drop_o    (demand_drop),
    .demand_lost_o    (demand_lost)
  );

  // ==========================================================================
  // Diagnosis and repair policy
  // ==========================================================================

  hf_diag u_diag (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .policy_i            (policy),
    .boot_done_i         (boot_done),
    .bank_event_valid_i  (bank_event_valid),
    .bank_event_i        (bank_event),
    .bank_event_ready_o  (bank_event_ready),
    .bank_event_next_i   (bank_event_next),
    .march_event_valid_i (march_event_valid),
    .march_event_i       (march_event),
    .march_event_ready_o (march_event_ready),
    .march_event_next_i  (march_event_next),
    .pair_event_next_i   (pair_event_next),
    .pair_event_valid_i  (pair_event_valid),
    .pair_event_i        (pair_event),
    .pair_valid_o        (pair_valid),
    .pair_row_o          (pair_row),
    .pair_ready_i        (pair_ready),
    .alloc_valid_i       (alloc_valid),
    .alloc_i             (alloc),
    .alloc_ready_o       (alloc_ready),
    .scrub_event_valid_i (scrub_event_valid),
    .scrub_event_i       (scrub_event),
    .scrub_event_ready_o (scrub_event_ready),
    .rep_valid_o         (rep_valid),
    .rep_o               (rep),
    .rep_ready_i         (rep_ready),
    .rep_done_valid_i    (rep_done_valid),
    .rep_done_i          (rep_done),
    .rep_done_ready_o    (rep_done_ready),
    .home_multi_valid_o  (home_multi_valid),
    .home_multi_row_o    (home_multi_row),
    .fault_set_valid_o   (fault_set_valid),
    .fault_set_o         (fault_set),
    .repair_done_o       (repair_done),
    .unrepaired_o        (unrepaired),
    .deferred_o          (deferred),
    .log_valid_o         (log_valid),
    .log_o               (log_rec)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  hf_regs u_regs (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .apb_psel_i         (apb_psel_i),
    .apb_penable_i      (apb_penable_i),
    .apb_pwrite_i       (apb_pwrite_i),
    .apb_paddr_i        (apb_paddr_i),
    .apb_pwdata_i       (apb_pwdata_i),
    .apb_pstrb_i        (apb_pstrb_i),
    .apb_prdata_o       (apb_prdata_o),
    .apb_pready_o       (apb_pready_o),
    .apb_pslverr_o      (apb_pslverr_o),
    .detect_only_o      (detect_only),
    .init_go_o          (init_go),
    .init_done_i        (init_done),
    .host_ce_i          (host_ce),
    .host_ue_i          (host_ue),
    .policy_o           (policy),
    .alloc_valid_o      (alloc_valid),
    .alloc_o            (alloc),
    .alloc_ready_i      (alloc_ready),
    .repair_done_i      (repair_done),
    .unrepaired_i       (unrepaired),
    .march_enable_o     (march_enable),
    .march_interval_o   (march_interval),
    .boot_done_i        (boot_done),
    .boot_ran_i         (boot_ran),
    .pass_count_i       (pass_count),
    .march_fail_i       (march_fail),
    .march_last_i       (march_last),
    .remap_bank_o       (remap_bank),
    .remap_index_o      (remap_index),
    .remap_entry_i      (table_entry[remap_bank]),
    .remap_rc2f_i       (rc2f[remap_bank]),
    .remap_rc1f_i       (rc1f[remap_bank]),
    .remap_changes_i    (change_count[remap_bank]),
    .scrub_patrol_en_o  (scrub_patrol_en),
    .scrub_demand_en_o  (scrub_demand_en),
    .scrub_interval_o   (scrub_interval),
    .scrub_pass_count_i (scrub_pass_count),
    .scrub_ce_i         (scrub_ce),
    .scrub_ue_i         (scrub_ue),
    .demand_drop_i      (demand_drop),
    .demand_lost_i      (demand_lost),
    .deferred_i         (deferred),
    .event_drop_i       (event_drop),
    .fault_full_i       (fault_full),
    .log_valid_i        (log_valid),
    .log_i              (log_rec),
    .irq_o              (irq_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(OneReadResultPerCycle, $onehot0(host_rsp_valid))
  `HF_ASSERT(OneRmwResultPerCycle, $onehot0(rmw_rsp_valid))
  `HF_ASSERT(NoHostBeforeInit, !init_done |-> !host_rd_valid && !host_wr_valid)

endmodule : hf_bisr
