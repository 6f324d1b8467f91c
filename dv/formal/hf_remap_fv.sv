// ----------------------------------------------------------------------------
// hf_remap_fv.sv : proof harness of the remap control and CAM
// ----------------------------------------------------------------------------

module hf_remap_fv
  import hf_pkg::*;
  import hf_remap_pkg::*;
#(
    parameter int unsigned NumEntries = 8
) (
    input logic clk_i,
    input logic rst_req_ni,

    input row_t     lookup_row_i,
    input logic     rep_valid_i,
    input rep_req_t rep_i,
    input logic     rep_done_ready_i,
    input logic     home_multi_valid_i,
    input row_t     home_multi_row_i,
    input logic     retire_valid_i,
    input spare_t   retire_index_i,
    input logic     pass_start_i,
    input logic     hold_i,
    input logic     home_hold_i,
    input logic     init_done_i,
    input logic     mnt_ready_i,
    input logic     mnt_rsp_valid_i,
    input mnt_rsp_t mnt_rsp_i,
    input spare_t   table_index_i
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q && rst_req_ni;

  // ==========================================================================
  // Remap unit
  // ==========================================================================

  remap_hit_t    [0:0] lookup;
  logic                rep_ready;
  logic                rep_done_valid;
  rep_done_t           rep_done;
  logic                mnt_valid;
  mnt_req_t            mnt_req;
  logic                mnt_close;
  logic                fault_clr_valid;
  phys_row_t           fault_clr_row;
  remap_entry_t        table_entry;
  ptr_t                rc2f;
  ptr_t                rc1f;
  change_count_t       change_count;
  logic                busy;

  hf_remap #(
      .NumLookup (1),
      .NumEntries(NumEntries)
  ) u_remap (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_row_i      (lookup_row_i),
      .lookup_o          (lookup),
      .rep_valid_i       (rep_valid_i),
      .rep_i             (rep_i),
      .rep_ready_o       (rep_ready),
      .rep_done_valid_o  (rep_done_valid),
      .rep_done_o        (rep_done),
      .rep_done_ready_i  (rep_done_ready_i),
      .home_multi_valid_i(home_multi_valid_i),
      .home_multi_row_i  (home_multi_row_i),
      .retire_valid_i    (retire_valid_i),
      .retire_index_i    (retire_index_i),
      .pass_start_i      (pass_start_i),
      .hold_i            (hold_i),
      .home_hold_i       (home_hold_i),
      .init_done_i       (init_done_i),
      .mnt_valid_o       (mnt_valid),
      .mnt_req_o         (mnt_req),
      .mnt_ready_i       (mnt_ready_i),
      .mnt_close_o       (mnt_close),
      .mnt_rsp_valid_i   (mnt_rsp_valid_i),
      .mnt_rsp_i         (mnt_rsp_i),
      .fault_clr_valid_o (fault_clr_valid),
      .fault_clr_row_o   (fault_clr_row),
      .table_index_i     (table_index_i),
      .table_entry_o     (table_entry),
      .rc2f_o            (rc2f),
      .rc1f_o            (rc1f),
      .change_count_o    (change_count),
      .busy_o            (busy)
  );

  // ==========================================================================
  // Boot March rules
  // ==========================================================================

  // The remap hold is high in reset and falls once, and spares are retired
  // only under it. Retired indices name entries of this table. The checker
  // keeps the record of the fall.
  always_comb begin
    HoldInReset_M : assume (rst_ni || hold_i);
    HoldFallsOnce_M : assume (!(u_remap.u_remap_sva.hold_fell_q && hold_i));
    RetireInHold_M : assume (!retire_valid_i || hold_i);
    RetireRange_M : assume (!retire_valid_i || (32'(retire_index_i) < NumEntries));
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      Migrated_R : cover (u_remap.cam_fire && (u_remap.cam_cmd.op == CamValid));
      Rehome_R :
      cover (u_remap.cam_fire && (u_remap.cam_cmd.op == CamValid) && u_remap.cam_cmd.old_valid);
      Full_R : cover (u_remap.full);
    end
  end

endmodule : hf_remap_fv
