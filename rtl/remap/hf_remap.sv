// ----------------------------------------------------------------------------
// hf_remap.sv : bank remap CAM with repair and spare control
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_remap
  import hf_pkg::*;
  import hf_remap_pkg::*;
#(
    parameter int unsigned NumLookup  = 1,
    // Fewer entries only for proofs at small sizes
    parameter int unsigned NumEntries = NumSpares
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also holds the command ready low, and assertion disable
    // clauses sample it
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Lookup in L
    input  row_t       [NumLookup-1:0] lookup_row_i,
    output remap_hit_t [NumLookup-1:0] lookup_o,

    // Repair command and report
    input  logic      rep_valid_i,
    input  rep_req_t  rep_i,
    output logic      rep_ready_o,
    output logic      rep_done_valid_o,
    output rep_done_t rep_done_o,
    input  logic      rep_done_ready_i,

    // Diagnosis and test inputs
    input logic   home_multi_valid_i,
    input row_t   home_multi_row_i,
    input logic   retire_valid_i,
    input spare_t retire_index_i,
    input logic   pass_start_i,
    input logic   hold_i,
    // Home rows still under the boot March
    input logic   home_hold_i,
    input logic   init_done_i,

    // Maintenance port
    output logic     mnt_valid_o,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_ready_i,
    output logic     mnt_close_o,
    input  logic     mnt_rsp_valid_i,
    input  mnt_rsp_t mnt_rsp_i,

    // Fault table
    output logic      fault_clr_valid_o,
    output phys_row_t fault_clr_row_o,

    // Read-out
    input  spare_t        table_index_i,
    output remap_entry_t  table_entry_o,
    output ptr_t          rc2f_o,
    output ptr_t          rc1f_o,
    output change_count_t change_count_o,

    output logic busy_o
);

  // ==========================================================================
  // Table
  // ==========================================================================

  cam_cmd_t                  cam_cmd;
  logic                      cam_fire;
  logic                      search_hit;
  spare_t                    search_index;
  logic                      search_cancellable;
  ptr_t                      rc2f;
  ptr_t                      rc1f;
  logic                      full;
  logic                      no_free;
  logic                      settled;
  logic                      rc2f_tested;
  logic                      rc1f_tested;
  logic                      stale;
  logic                      victim_found;
  spare_t                    victim_index;
  row_t                      victim_row;
  logic                      victim2_found;
  spare_t                    victim2_index;
  row_t                      victim2_row;
  logic                      skip_found;
  spare_t                    skip_index;
  logic                      due_found;
  spare_t                    due_index;
  logic                      home_multi_valid;
  row_t                      home_multi_row;

  logic     [NumEntries-1:0] cancellable_vec;
  logic     [NumEntries-1:0] home_ok_vec;
  logic     [NumEntries-1:0] home_due_vec;

  row_t                      search_row;

  hf_remap_cam #(
      .NumLookup (NumLookup),
      .NumEntries(NumEntries)
  ) u_cam (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lookup_row_i        (lookup_row_i),
      .lookup_o            (lookup_o),
      .cmd_i               (cam_cmd),
      .fire_i              (cam_fire),
      .home_multi_valid_i  (home_multi_valid_i),
      .home_multi_row_i    (home_multi_row_i),
      .retire_valid_i      (retire_valid_i),
      .retire_index_i      (retire_index_i),
      .pass_start_i        (pass_start_i),
      .search_row_i        (search_row),
      .search_hit_o        (search_hit),
      .search_index_o      (search_index),
      .search_cancellable_o(search_cancellable),
      .rc2f_o              (rc2f),
      .rc1f_o              (rc1f),
      .full_o              (full),
      .no_free_o           (no_free),
      .settled_o           (settled),
      .rc2f_tested_o       (rc2f_tested),
      .rc1f_tested_o       (rc1f_tested),
      .stale_o             (stale),
      .victim_found_o      (victim_found),
      .victim_index_o      (victim_index),
      .victim_row_o        (victim_row),
      .victim2_found_o     (victim2_found),
      .victim2_index_o     (victim2_index),
      .victim2_row_o       (victim2_row),
      .skip_found_o        (skip_found),
      .skip_index_o        (skip_index),
      .due_found_o         (due_found),
      .due_index_o         (due_index),
      .cancellable_o       (cancellable_vec),
      .home_ok_o           (home_ok_vec),
      .home_due_o          (home_due_vec),
      .home_multi_valid_o  (home_multi_valid),
      .home_multi_row_o    (home_multi_row),
      .table_index_i       (table_index_i),
      .table_entry_o       (table_entry_o),
      .change_count_o      (change_count_o)
  );

  assign rc2f_o = rc2f;
  assign rc1f_o = rc1f;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic      seq_start;
  seq_kind_e seq_kind;
  logic      seq_repair;
  logic      seq_long;
  logic      seq_cut;
  row_t      seq_row;
  phys_row_t seq_target;
  logic      seq_taken;
  logic      seq_idle;
  logic      seq_verdict;
  logic      seq_fail_any;
  logic      seq_fail_multi;
  logic      seq_commit;
  logic      seq_aborted;

  hf_remap_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (seq_start),
      .kind_i           (seq_kind),
      .repair_i         (seq_repair),
      .long_i           (seq_long),
      .blank_i          (!init_done_i),
      .row_i            (seq_row),
      .target_i         (seq_target),
      .cut_i            (seq_cut),
      .taken_o          (seq_taken),
      .idle_o           (seq_idle),
      .verdict_o        (seq_verdict),
      .fail_any_o       (seq_fail_any),
      .fail_multi_o     (seq_fail_multi),
      .commit_o         (seq_commit),
      .aborted_o        (seq_aborted),
      .mnt_valid_o      (mnt_valid_o),
      .mnt_req_o        (mnt_req_o),
      .mnt_ready_i      (mnt_ready_i),
      .mnt_close_o      (mnt_close_o),
      .mnt_rsp_valid_i  (mnt_rsp_valid_i),
      .mnt_rsp_i        (mnt_rsp_i),
      .fault_clr_valid_o(fault_clr_valid_o),
      .fault_clr_row_o  (fault_clr_row_o)
  );

  // ==========================================================================
  // Control
  // ==========================================================================

  hf_remap_ctl #(
      .NumEntries(NumEntries)
  ) u_ctl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rep_valid_i         (rep_valid_i),
      .rep_i               (rep_i),
      .rep_ready_o         (rep_ready_o),
      .rep_done_valid_o    (rep_done_valid_o),
      .rep_done_o          (rep_done_o),
      .rep_done_ready_i    (rep_done_ready_i),
      .hold_i              (hold_i),
      .home_hold_i         (home_hold_i),
      .busy_o              (busy_o),
      .search_row_o        (search_row),
      .search_hit_i        (search_hit),
      .search_index_i      (search_index),
      .search_cancellable_i(search_cancellable),
      .rc2f_index_i        (rc2f[SpareW-1:0]),
      .rc1f_index_i        (rc1f[SpareW-1:0]),
      .full_i              (full),
      .no_free_i           (no_free),
      .settled_i           (settled),
      .rc2f_tested_i       (rc2f_tested),
      .rc1f_tested_i       (rc1f_tested),
      .stale_i             (stale),
      .victim_found_i      (victim_found),
      .victim_index_i      (victim_index),
      .victim_row_i        (victim_row),
      .victim2_found_i     (victim2_found),
      .victim2_index_i     (victim2_index),
      .victim2_row_i       (victim2_row),
      .skip_found_i        (skip_found),
      .skip_index_i        (skip_index),
      .due_found_i         (due_found),
      .due_index_i         (due_index),
      .cancellable_i       (cancellable_vec),
      .home_ok_i           (home_ok_vec),
      .home_due_i          (home_due_vec),
      .home_multi_valid_i  (home_multi_valid),
      .home_multi_row_i    (home_multi_row),
      .cam_cmd_o           (cam_cmd),
      .cam_fire_o          (cam_fire),
      .seq_start_o         (seq_start),
      .seq_kind_o          (seq_kind),
      .seq_repair_o        (seq_repair),
      .seq_long_o          (seq_long),
      .seq_cut_o           (seq_cut),
      .seq_row_o           (seq_row),
      .seq_target_o        (seq_target),
      .seq_taken_i         (seq_taken),
      .seq_idle_i          (seq_idle),
      .seq_verdict_i       (seq_verdict),
      .seq_fail_any_i      (seq_fail_any),
      .seq_fail_multi_i    (seq_fail_multi),
      .seq_commit_i        (seq_commit),
      .seq_aborted_i       (seq_aborted),
      .mnt_valid_i         (mnt_valid_o),
      .mnt_req_i           (mnt_req_o),
      .mnt_ready_i         (mnt_ready_i)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(RepHold_A, rep_valid_i && !rep_ready_o |=> rep_valid_i && $stable(rep_i))
  `HF_ASSERT(DoneHold_A, rep_done_valid_o && !rep_done_ready_i |=> rep_done_valid_o && $stable
                         (rep_done_o))
  `HF_ASSERT(HoldStopsStart_A, hold_i |-> !seq_taken)
  `HF_ASSERT(NotReadyInReset_A, !rst_ni |-> !rep_ready_o)
  `HF_ASSERT_KNOWN(RepReadyKnown_A, {rep_ready_o, rep_done_valid_o})
  `HF_ASSERT_KNOWN(DoneKnown_A, rep_done_valid_o ? rep_done_o : '0)

endmodule : hf_remap
