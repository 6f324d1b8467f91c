// ----------------------------------------------------------------------------
// hf_remap_cam_fv.sv : proof harness of the remap CAM
// ----------------------------------------------------------------------------

module hf_remap_cam_fv
  import hf_pkg::*;
  import hf_remap_pkg::*;
#(
    parameter int unsigned NumEntries = 4,
    parameter int unsigned NumLookup  = 2
) (
    input logic clk_i,
    input logic rst_req_ni,

    input row_t     [NumLookup-1:0] lookup_row_i,
    input cam_cmd_t                 cmd_i,
    input logic                     fire_i,
    input logic                     home_multi_valid_i,
    input row_t                     home_multi_row_i,
    input logic                     retire_valid_i,
    input spare_t                   retire_index_i,
    input logic                     pass_start_i,
    input row_t                     search_row_i,
    input spare_t                   table_index_i
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset is asserted in the first cycle and may be asserted again at any
  // later cycle
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q && rst_req_ni;

  // ==========================================================================
  // Table
  // ==========================================================================

  remap_hit_t    [ NumLookup-1:0] lookup;
  logic                           search_hit;
  spare_t                         search_index;
  logic                           search_cancellable;
  ptr_t                           rc2f;
  ptr_t                           rc1f;
  logic                           full;
  logic                           no_free;
  logic                           settled;
  logic                           rc2f_tested;
  logic                           rc1f_tested;
  logic                           stale;
  logic                           victim_found;
  spare_t                         victim_index;
  row_t                           victim_row;
  logic                           victim2_found;
  spare_t                         victim2_index;
  row_t                           victim2_row;
  logic                           skip_found;
  spare_t                         skip_index;
  logic          [NumEntries-1:0] cancellable;
  logic          [NumEntries-1:0] home_ok;
  logic          [NumEntries-1:0] home_due;
  logic                           due_found;
  spare_t                         due_index;
  logic                           home_multi_valid;
  row_t                           home_multi_row;
  remap_entry_t                   table_entry;
  change_count_t                  change_count;

  hf_remap_cam #(
      .NumLookup (NumLookup),
      .NumEntries(NumEntries)
  ) u_cam (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lookup_row_i        (lookup_row_i),
      .lookup_o            (lookup),
      .cmd_i               (cmd_i),
      .fire_i              (fire_i),
      .home_multi_valid_i  (home_multi_valid_i),
      .home_multi_row_i    (home_multi_row_i),
      .retire_valid_i      (retire_valid_i),
      .retire_index_i      (retire_index_i),
      .pass_start_i        (pass_start_i),
      .search_row_i        (search_row_i),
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
      .cancellable_o       (cancellable),
      .home_ok_o           (home_ok),
      .home_due_o          (home_due),
      .due_found_o         (due_found),
      .due_index_o         (due_index),
      .home_multi_valid_o  (home_multi_valid),
      .home_multi_row_o    (home_multi_row),
      .table_index_i       (table_index_i),
      .table_entry_o       (table_entry),
      .change_count_o      (change_count)
  );

  // ==========================================================================
  // Command contract
  // ==========================================================================

  // The table alone is proved for every command sequence that keeps the
  // contract, which the checker states and every simulation checks
  always_comb begin
    CamContract_M : assume (!u_cam.u_sva.contract_broken);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // Each cover shows that the contract leaves the case open
  always_comb begin
    if (rst_ni) begin
      Full_R : cover (full);
      Cancel_R : cover (fire_i && (cmd_i.op == CamFree));
      SkipVictim_R : cover (fire_i && (cmd_i.op == CamSkip));
      SkipBelow_R :
      cover (fire_i && (cmd_i.op == CamFree) && (u_cam.single_vec != u_cam.cancel_vec));
      Prepared_R : cover (home_ok != '0);
      HomeFail_R :
      cover (fire_i && (cmd_i.op == CamHomeFail) && cancellable[cmd_i.index[$clog2(
          NumEntries
      )-1:0]]);
      Rehome_R : cover (fire_i && (cmd_i.op == CamValid) && cmd_i.old_valid);
      StepRetired_R : cover (!settled && (cmd_i.op == CamNone));
      LookupHit_R : cover (lookup[0].hit && lookup[1].hit);
    end
  end

endmodule : hf_remap_cam_fv
