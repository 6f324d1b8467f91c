// ----------------------------------------------------------------------------
// hf_bank.sv : one bank with pipeline, remap, March engine and array
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank
  import hf_pkg::*;
  import hf_remap_pkg::*;
  import hf_march_pkg::*;
#(
    parameter bank_t BankId = '0
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic detect_only_i,
    // Initialization sweep done, so the array holds data
    input logic init_done_i,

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

    // Initialization sweep and boot March (MntInit)
    input  logic     init_valid_i,
    input  mnt_req_t init_req_i,
    output logic     init_ready_o,

    // Scrub slot (MntScrub)
    input  logic     scrub_valid_i,
    input  mnt_req_t scrub_req_i,
    output logic     scrub_ready_o,
    input  logic     scrub_close_i,

    // Maintenance answers of every source
    output logic     mnt_rsp_valid_o,
    output mnt_rsp_t mnt_rsp_o,

    // Fault-table writes from diagnosis
    input  logic         fault_set_valid_i,
    input  fault_entry_t fault_set_i,
    output logic         fault_full_o,

    // Error events to diagnosis
    output logic              event_valid_o,
    output bank_event_t       event_o,
    input  logic              event_ready_i,
    output head_next_t  [1:0] event_next_o,
    output logic              event_drop_o,

    // Host read and RMW read counting pulses, by decode status
    output logic host_ce_o,
    output logic host_ue_o,

    // Host read and RMW read corrected at one bit, or uncorrectable and
    // handed over by a full event queue with its row and syndrome, for the
    // demand scrub
    output logic      demand_valid_o,
    output logic      demand_uncorr_o,
    output row_t      demand_row_o,
    output phys_row_t demand_phys_o,
    output syndrome_t demand_syndrome_o,

    // Repair command and report
    input  logic      rep_valid_i,
    input  rep_req_t  rep_i,
    output logic      rep_ready_o,
    output logic      rep_done_valid_o,
    output rep_done_t rep_done_o,
    input  logic      rep_done_ready_i,

    // Remap inputs from diagnosis and test
    input logic   home_multi_valid_i,
    input row_t   home_multi_row_i,
    input logic   retire_valid_i,
    input spare_t retire_index_i,
    input logic   pass_start_i,
    input logic   remap_hold_i,
    input logic   boot_done_i,

    // Remap table read-out
    input  spare_t        table_index_i,
    output remap_entry_t  table_entry_o,
    output ptr_t          rc2f_o,
    output ptr_t          rc1f_o,
    output change_count_t change_count_o,
    output logic          remap_busy_o,

    // March element command and report
    input  logic      elem_valid_i,
    input  elem_cmd_t elem_i,
    output logic      elem_ready_o,
    output logic      elem_rpt_valid_o,
    output elem_rpt_t elem_rpt_o,
    input  logic      elem_rpt_ready_i,
    output logic      march_busy_o,

    // Diagnostic pair request and merged report
    input  logic      pair_valid_i,
    input  row_t      pair_row_i,
    output logic      pair_ready_o,
    output logic      pair_rpt_valid_o,
    output elem_rpt_t pair_rpt_o,
    input  logic      pair_rpt_ready_i,

    // Sequence and lock status
    output logic lock_valid_o,
    output row_t lock_row_o,
    output logic seq_open_o
);

  // The remap CAM answers the host rows and every maintenance row in
  // parallel, because one lookup behind the slot arbitration is too slow
  localparam int unsigned NumLookup = 2 + NumMntSrc;

  // ==========================================================================
  // Maintenance ports
  // ==========================================================================

  logic     [NumMntSrc-1:0] mnt_valid;
  mnt_req_t [NumMntSrc-1:0] mnt_req;
  logic     [NumMntSrc-1:0] mnt_ready;
  logic     [NumMntSrc-1:0] mnt_close;

  logic                     march_valid;
  mnt_req_t                 march_req;
  logic                     march_close;
  logic                     remap_valid;
  mnt_req_t                 remap_req;
  logic                     remap_close;
  logic                     scrub_port_valid;
  mnt_req_t                 scrub_port_req;
  logic                     scrub_close_q;

  // Scrub port registers
  //
  // hf_scrub serves every bank from one request register, so a request and
  // its close are registered here to keep the arbitration of this bank off
  // the path between two units. The close follows the answer to the last
  // access, so the one-cycle register keeps it behind every request.
  hf_skid #(
      .Width($bits(mnt_req_t))
  ) u_scrub_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (scrub_valid_i),
      .in_data_i  (scrub_req_i),
      .in_ready_o (scrub_ready_o),
      .out_valid_o(scrub_port_valid),
      .out_data_o (scrub_port_req),
      .out_ready_i(mnt_ready[MntScrub])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_close_q <= 1'b0;
    end else begin
      scrub_close_q <= scrub_close_i;
    end
  end

  always_comb begin
    mnt_valid           = '0;
    mnt_req             = '0;
    mnt_close           = '0;
    mnt_valid[MntInit]  = init_valid_i;
    mnt_req[MntInit]    = init_req_i;
    mnt_valid[MntMarch] = march_valid;
    mnt_req[MntMarch]   = march_req;
    mnt_close[MntMarch] = march_close;
    mnt_valid[MntRemap] = remap_valid;
    mnt_req[MntRemap]   = remap_req;
    mnt_close[MntRemap] = remap_close;
    mnt_valid[MntScrub] = scrub_port_valid;
    mnt_req[MntScrub]   = scrub_port_req;
    mnt_close[MntScrub] = scrub_close_q;
  end

  assign init_ready_o = mnt_ready[MntInit];

  // ==========================================================================
  // Fault-table writes
  // ==========================================================================

  // The element engine writes in its close cycle and wins a collision. A set
  // from diagnosis that meets it waits one cycle in a holding register.
  logic         elem_set_valid;
  fault_entry_t elem_set;
  logic held_valid_d, held_valid_q;
  fault_entry_t held_set_d, held_set_q;
  logic         set_valid;
  fault_entry_t set_entry;

  always_comb begin
    set_valid    = 1'b0;
    set_entry    = '0;
    held_valid_d = 1'b0;
    held_set_d   = held_set_q;

    if (elem_set_valid) begin
      set_valid = 1'b1;
      set_entry = elem_set;
      if (held_valid_q) begin
        held_valid_d = 1'b1;
      end else if (fault_set_valid_i) begin
        held_valid_d = 1'b1;
        held_set_d   = fault_set_i;
      end
    end else if (held_valid_q) begin
      set_valid = 1'b1;
      set_entry = held_set_q;
      if (fault_set_valid_i) begin
        held_valid_d = 1'b1;
        held_set_d   = fault_set_i;
      end
    end else if (fault_set_valid_i) begin
      set_valid = 1'b1;
      set_entry = fault_set_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= held_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    held_set_q <= held_set_d;
  end

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  row_t        [NumLookup-1:0] lookup_row;
  remap_hit_t  [NumLookup-1:0] lookup;
  logic                        fault_clr_valid;
  phys_row_t                   fault_clr_row;
  logic                        pipe_event_valid;
  bank_event_t                 pipe_event;
  logic                        s_tap_valid;
  mnt_src_e                    s_tap_src;
  code_t                       s_tap_raw;
  logic                        sram_req;
  logic                        sram_we;
  phys_row_t                   sram_addr;
  code_t                       sram_wdata;
  code_t                       sram_rdata;

  hf_bank_pipe #(
      .BankId   (BankId),
      .NumLookup(NumLookup)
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
      .mnt_valid_i      (mnt_valid),
      .mnt_req_i        (mnt_req),
      .mnt_ready_o      (mnt_ready),
      .mnt_close_i      (mnt_close),
      .mnt_rsp_valid_o  (mnt_rsp_valid_o),
      .mnt_rsp_o        (mnt_rsp_o),
      .lookup_row_o     (lookup_row),
      .lookup_i         (lookup),
      .fault_set_valid_i(set_valid),
      .fault_set_i      (set_entry),
      .fault_clr_valid_i(fault_clr_valid),
      .fault_clr_row_i  (fault_clr_row),
      .fault_full_o     (fault_full_o),
      .event_valid_o    (pipe_event_valid),
      .event_o          (pipe_event),
      .lock_valid_o     (lock_valid_o),
      .lock_row_o       (lock_row_o),
      .seq_open_o       (seq_open_o),
      .s_tap_valid_o    (s_tap_valid),
      .s_tap_src_o      (s_tap_src),
      .s_tap_raw_o      (s_tap_raw),
      .sram_req_o       (sram_req),
      .sram_we_o        (sram_we),
      .sram_addr_o      (sram_addr),
      .sram_wdata_o     (sram_wdata),
      .sram_rdata_i     (sram_rdata)
  );

  // ==========================================================================
  // Remap
  // ==========================================================================

  hf_remap #(
      .NumLookup(NumLookup)
  ) u_remap (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_row_i      (lookup_row),
      .lookup_o          (lookup),
      .rep_valid_i       (rep_valid_i),
      .rep_i             (rep_i),
      .rep_ready_o       (rep_ready_o),
      .rep_done_valid_o  (rep_done_valid_o),
      .rep_done_o        (rep_done_o),
      .rep_done_ready_i  (rep_done_ready_i),
      .home_multi_valid_i(home_multi_valid_i),
      .home_multi_row_i  (home_multi_row_i),
      .retire_valid_i    (retire_valid_i),
      .retire_index_i    (retire_index_i),
      .pass_start_i      (pass_start_i),
      .hold_i            (remap_hold_i),
      .home_hold_i       (!boot_done_i),
      .init_done_i       (init_done_i),
      .mnt_valid_o       (remap_valid),
      .mnt_req_o         (remap_req),
      .mnt_ready_i       (mnt_ready[MntRemap]),
      .mnt_close_o       (remap_close),
      .mnt_rsp_valid_i   (mnt_rsp_valid_o),
      .mnt_rsp_i         (mnt_rsp_o),
      .fault_clr_valid_o (fault_clr_valid),
      .fault_clr_row_o   (fault_clr_row),
      .table_index_i     (table_index_i),
      .table_entry_o     (table_entry_o),
      .rc2f_o            (rc2f_o),
      .rc1f_o            (rc1f_o),
      .change_count_o    (change_count_o),
      .busy_o            (remap_busy_o)
  );

  // ==========================================================================
  // March element engine
  // ==========================================================================

  hf_march_elem u_march (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .elem_valid_i     (elem_valid_i),
      .elem_i           (elem_i),
      .elem_ready_o     (elem_ready_o),
      .elem_rpt_valid_o (elem_rpt_valid_o),
      .elem_rpt_o       (elem_rpt_o),
      .elem_rpt_ready_i (elem_rpt_ready_i),
      .pair_valid_i     (pair_valid_i),
      .pair_row_i       (pair_row_i),
      .pair_ready_o     (pair_ready_o),
      .pair_rpt_valid_o (pair_rpt_valid_o),
      .pair_rpt_o       (pair_rpt_o),
      .pair_rpt_ready_i (pair_rpt_ready_i),
      .mnt_valid_o      (march_valid),
      .mnt_req_o        (march_req),
      .mnt_ready_i      (mnt_ready[MntMarch]),
      .mnt_close_o      (march_close),
      .mnt_rsp_valid_i  (mnt_rsp_valid_o),
      .mnt_rsp_i        (mnt_rsp_o),
      .s_tap_valid_i    (s_tap_valid),
      .s_tap_src_i      (s_tap_src),
      .s_tap_raw_i      (s_tap_raw),
      .fault_set_valid_o(elem_set_valid),
      .fault_set_o      (elem_set),
      .busy_o           (march_busy_o)
  );

  // ==========================================================================
  // Event queue
  // ==========================================================================

  // The counters see every host event, including those the queue drops
  assign host_ce_o = pipe_event_valid &&
                     ((pipe_event.status == EccCorrected) || (pipe_event.status == EccPair));
  assign host_ue_o = pipe_event_valid && (pipe_event.status == EccUncorr);

  // Corrected words are taken ahead of the queue, so that a full queue hides
  // no demand word
  logic handover;

  assign demand_valid_o    = (pipe_event_valid && (pipe_event.status == EccCorrected)) || handover;
  assign demand_uncorr_o   = handover;
  assign demand_row_o      = pipe_event.row;
  assign demand_phys_o     = pipe_event.phys;
  assign demand_syndrome_o = pipe_event.syndrome;

  hf_bank_events u_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (pipe_event_valid),
      .push_event_i(pipe_event),
      .valid_o     (event_valid_o),
      .event_o     (event_o),
      .ready_i     (event_ready_i),
      .next_o      (event_next_o),
      .handover_o  (handover),
      .drop_o      (event_drop_o)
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

  `HF_ASSERT(ScrubCloseLast_A, scrub_close_q |-> !scrub_port_valid)
  `HF_ASSERT(ScrubStepAtOnce_A, scrub_port_valid && !scrub_port_req.first |-> mnt_ready[MntScrub])
  `HF_ASSERT(NoSetLost_A, !(elem_set_valid && held_valid_q && fault_set_valid_i))
  `HF_ASSERT(HeldSetApplied_A, held_valid_q |-> set_valid)
  `HF_ASSERT_KNOWN(EventValidKnown_A, event_valid_o)
  // T1: an event is pushed in C, three cycles after the macro was driven in
  // L, so it reaches the head of an empty queue three cycles after the array
  // read
  `HF_ASSERT(EventFromRead_A, pipe_event_valid |-> $past(sram_req && !sram_we, 3))

  `HF_COVER(SetCollision_C, elem_set_valid && fault_set_valid_i)

endmodule : hf_bank
