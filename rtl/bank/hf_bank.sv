// ----------------------------------------------------------------------------
// hf_bank.sv : one bank with its pipeline and array
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank
  import hf_pkg::*;
#(
    parameter bank_t BankId = '0
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic detect_only_i,

    // Host read beat
    input  logic host_rd_valid_i,
    input  row_t host_rd_row_i,
    output logic host_rd_ready_o,

    // Host write beat
    input  logic    host_wr_valid_i,
    input  row_t    host_wr_row_i,
    input  data_t   host_wr_data_i,
    input  strb_t   host_wr_strb_i,
    input  wr_tag_t host_wr_tag_i,
    output logic    host_wr_ready_o,

    // Host results
    output logic      host_rsp_valid_o,
    output host_rsp_t host_rsp_o,
    output logic      rmw_rsp_valid_o,
    output rmw_rsp_t  rmw_rsp_o,

    // Maintenance ports
    input  logic     [NumMntSrc-1:0] mnt_valid_i,
    input  mnt_req_t [NumMntSrc-1:0] mnt_req_i,
    output logic     [NumMntSrc-1:0] mnt_ready_o,
    output logic                     mnt_rsp_valid_o,
    output mnt_rsp_t                 mnt_rsp_o,

    // Fault table
    input  logic         fault_set_valid_i,
    input  fault_entry_t fault_set_i,
    input  logic         fault_clr_valid_i,
    input  phys_row_t    fault_clr_row_i,
    output logic         fault_full_o,

    // Error events
    output logic        event_valid_o,
    output bank_event_t event_o,

    // Sequence and lock status
    output logic lock_valid_o,
    output row_t lock_row_o,
    output logic seq_open_o
);

  // ==========================================================================
  // Remap lookup
  // ==========================================================================

  row_t       lookup_row;
  remap_hit_t lookup;

  // No remap entries exist in this build, so every lookup misses
  assign lookup = '0;

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  logic      sram_req;
  logic      sram_we;
  phys_row_t sram_addr;
  code_t     sram_wdata;
  code_t     sram_rdata;

  hf_bank_pipe #(
      .BankId(BankId)
  ) u_pipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .detect_only_i    (detect_only_i),
      .host_rd_valid_i  (host_rd_valid_i),
      .host_rd_row_i    (host_rd_row_i),
      .host_rd_ready_o  (host_rd_ready_o),
      .host_wr_valid_i  (host_wr_valid_i),
      .host_wr_row_i    (host_wr_row_i),
      .host_wr_data_i   (host_wr_data_i),
      .host_wr_strb_i   (host_wr_strb_i),
      .host_wr_tag_i    (host_wr_tag_i),
      .host_wr_ready_o  (host_wr_ready_o),
      .host_rsp_valid_o (host_rsp_valid_o),
      .host_rsp_o       (host_rsp_o),
      .rmw_rsp_valid_o  (rmw_rsp_valid_o),
      .rmw_rsp_o        (rmw_rsp_o),
      .mnt_valid_i      (mnt_valid_i),
      .mnt_req_i        (mnt_req_i),
      .mnt_ready_o      (mnt_ready_o),
      .mnt_rsp_valid_o  (mnt_rsp_valid_o),
      .mnt_rsp_o        (mnt_rsp_o),
      .lookup_row_o     (lookup_row),
      .lookup_i         (lookup),
      .fault_set_valid_i(fault_set_valid_i),
      .fault_set_i      (fault_set_i),
      .fault_clr_valid_i(fault_clr_valid_i),
      .fault_clr_row_i  (fault_clr_row_i),
      .fault_full_o     (fault_full_o),
      .event_valid_o    (event_valid_o),
      .event_o          (event_o),
      .lock_valid_o     (lock_valid_o),
      .lock_row_o       (lock_row_o),
      .seq_open_o       (seq_open_o),
      .sram_req_o       (sram_req),
      .sram_we_o        (sram_we),
      .sram_addr_o      (sram_addr),
      .sram_wdata_o     (sram_wdata),
      .sram_rdata_i     (sram_rdata)
  );

  // ==========================================================================
  // Array
  // ==========================================================================

  hf_sram_wrap #(
      .BankId(int'(BankId))
  ) u_sram (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .we_i   (sram_we),
      .addr_i (sram_addr),
      .wdata_i(sram_wdata),
      .rdata_o(sram_rdata)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(HomeRowsOnly_A,
             sram_req && !lookup.hit && sram_addr[PhysRowW-1] |-> (mnt_ready_o != '0))
  `HF_ASSERT_KNOWN(LookupRowKnown_A, sram_req ? lookup_row : '0)

endmodule : hf_bank
