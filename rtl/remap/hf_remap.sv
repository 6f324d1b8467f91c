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

  // Cycles between two spare tests of a pass. Each test takes eight slots
  // ahead of the host, so the spacing keeps it under 1% of the bank, and the
  // 64 tests still fit in the shortest pass (about a million cycles).
  localparam int unsigned PassGap = 1024;
  localparam int unsigned GapW = $clog2(PassGap + 1);

  typedef enum logic [2:0] {
    CtlIdle     = 3'd0,
    CtlCheck    = 3'd1,
    CtlTest     = 3'd2,
    CtlHomeTest = 3'd3,
    CtlCopyGo   = 3'd4,
    CtlCopy     = 3'd5,
    CtlMove     = 3'd6,
    CtlReport   = 3'd7
  } ctl_state_e;

  // ==========================================================================
  // Table
  // ==========================================================================

  cam_cmd_t cam_cmd;
  logic     cam_fire;
  logic     touch;
  logic     search_hit;
  spare_t   search_index;
  logic     search_cancellable;
  ptr_t     rc2f;
  ptr_t     rc1f;
  logic     full;
  logic     settled;
  logic     rc2f_tested;
  logic     rc1f_tested;
  logic     stale;
  logic     victim_found;
  spare_t   victim_index;
  row_t     victim_row;
  logic     victim_cancellable;
  logic     due_found;
  spare_t   due_index;
  logic     home_multi_valid;
  row_t     home_multi_row;

  rep_req_t cmd_q;
  logic     cmd_valid_q;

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
      .touch_i             (touch),
      .search_row_i        (cmd_q.row),
      .search_hit_o        (search_hit),
      .search_index_o      (search_index),
      .search_cancellable_o(search_cancellable),
      .rc2f_o              (rc2f),
      .rc1f_o              (rc1f),
      .full_o              (full),
      .settled_o           (settled),
      .rc2f_tested_o       (rc2f_tested),
      .rc1f_tested_o       (rc1f_tested),
      .stale_o             (stale),
      .victim_found_o      (victim_found),
      .victim_index_o      (victim_index),
      .victim_row_o        (victim_row),
      .victim_cancellable_o(victim_cancellable),
      .due_found_o         (due_found),
      .due_index_o         (due_index),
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
  row_t      seq_row;
  phys_row_t seq_target;
  logic      seq_ready;
  logic      seq_done;
  logic      seq_commit;
  logic      seq_aborted;
  logic      seq_fail_any;
  logic      seq_fail_multi;

  hf_remap_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (seq_start),
      .kind_i           (seq_kind),
      .repair_i         (seq_repair),
      .copy_uncorr_i    (!init_done_i),
      .row_i            (seq_row),
      .target_i         (seq_target),
      .ready_o          (seq_ready),
      .done_o           (seq_done),
      .commit_o         (seq_commit),
      .aborted_o        (seq_aborted),
      .fail_any_o       (seq_fail_any),
      .fail_multi_o     (seq_fail_multi),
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
  // Control state
  // ==========================================================================

  ctl_state_e state_d, state_q;
  logic cmd_valid_d;
  rep_req_t cmd_d;
  logic no_cancel_d, no_cancel_q;
  spare_t index_d, index_q;
  logic old_valid_d, old_valid_q;
  spare_t old_index_d, old_index_q;
  logic old_cancellable_d, old_cancellable_q;
  row_t victim_row_d, victim_row_q;
  rep_done_t done_d, done_q;
  logic [GapW-1:0] gap_d, gap_q;

  logic   can_start;
  logic   gap_done;
  logic   home_multi_cmd;
  spare_t rc2f_index;
  spare_t rc1f_index;
  spare_t target_index;
  logic   target_tested;

  // Sequences start on a settled table whose selectors are up to date
  assign can_start = seq_ready && !hold_i && !stale && settled;
  assign gap_done = (gap_q == GapW'(PassGap));
  assign home_multi_cmd = cmd_valid_q && home_multi_valid && (home_multi_row == cmd_q.row);

  assign rc2f_index = rc2f[SpareW-1:0];
  assign rc1f_index = rc1f[SpareW-1:0];
  assign target_index = cmd_q.multi ? rc2f_index : rc1f_index;
  assign target_tested = cmd_q.multi ? rc2f_tested : rc1f_tested;

  assign rep_ready_o = rst_ni && !cmd_valid_q;

  // ==========================================================================
  // Control
  // ==========================================================================

  always_comb begin
    state_d           = state_q;
    cmd_valid_d       = cmd_valid_q;
    cmd_d             = cmd_q;
    no_cancel_d       = no_cancel_q || home_multi_cmd;
    index_d           = index_q;
    old_valid_d       = old_valid_q;
    old_index_d       = old_index_q;
    old_cancellable_d = old_cancellable_q;
    victim_row_d      = victim_row_q;
    done_d            = done_q;
    gap_d             = gap_done ? gap_q : gap_q + 1'b1;
    touch             = 1'b0;
    cam_cmd           = '0;
    cam_fire          = 1'b0;
    seq_start         = 1'b0;
    seq_kind          = SeqTest;
    seq_repair        = (state_q != CtlIdle);
    seq_row           = cmd_q.row;
    seq_target        = '0;

    // Command intake
    if (rep_valid_i && rep_ready_o) begin
      cmd_valid_d = 1'b1;
      cmd_d       = rep_i;
      no_cancel_d = 1'b0;
      touch       = 1'b1;
    end

    unique case (state_q)

      // Keep the entry at each pointer tested, then the spares of the pass
      CtlIdle: begin
        if (cmd_valid_q) begin
          state_d = CtlCheck;
        end else if (can_start && !full && !rc2f_tested) begin
          index_d = rc2f_index;
          state_d = CtlTest;
        end else if (can_start && !full && !rc1f_tested) begin
          index_d = rc1f_index;
          state_d = CtlTest;
        end else if (can_start && due_found && gap_done) begin
          index_d = due_index;
          state_d = CtlTest;
        end
        if (state_d == CtlTest) begin
          seq_start  = 1'b1;
          seq_target = phys_row_t'(HomeRows) | phys_row_t'(index_d);
        end
      end

      // Allocation decision on a settled table
      CtlCheck: begin
        if (can_start) begin
          old_valid_d       = cmd_q.rehome && search_hit;
          old_index_d       = search_index;
          old_cancellable_d = search_cancellable;
          if (search_hit && !cmd_q.rehome) begin
            done_d  = '{row: cmd_q.row, outcome: RepIgnored, index: search_index};
            state_d = CtlReport;
          end else if (!full && !target_tested) begin
            index_d    = target_index;
            seq_start  = 1'b1;
            seq_target = phys_row_t'(HomeRows) | phys_row_t'(target_index);
            state_d    = CtlTest;
          end else if (!full) begin
            index_d    = target_index;
            seq_start  = 1'b1;
            seq_kind   = SeqMove;
            seq_target = phys_row_t'(HomeRows) | phys_row_t'(target_index);
            state_d    = CtlMove;
          end else if (!cmd_q.multi || !victim_found) begin
            done_d  = '{row: cmd_q.row, outcome: RepUnrepaired, index: '0};
            state_d = CtlReport;
          end else if (!victim_cancellable || (old_valid_d && (victim_index == search_index))) begin
            // A re-home out of the lowest single entry moves that entry to
            // the multi region first, so the regions stay apart
            cam_cmd.op    = CamSkip;
            cam_cmd.index = victim_index;
            cam_fire      = 1'b1;
          end else begin
            // The victim home row is out of service while mapped, so it gets
            // the spare test before the word goes back
            index_d      = victim_index;
            victim_row_d = victim_row;
            seq_start    = 1'b1;
            seq_target   = {1'b0, victim_row};
            state_d      = CtlHomeTest;
          end
        end
      end

      CtlTest: begin
        if (seq_done) begin
          cam_cmd.op    = seq_fail_any ? CamTestFail : CamTestPass;
          cam_cmd.index = index_q;
          cam_fire      = 1'b1;
          gap_d         = '0;
          state_d       = cmd_valid_q ? CtlCheck : CtlIdle;
        end
      end

      CtlHomeTest: begin
        if (seq_done) begin
          state_d = CtlCopyGo;
        end
      end

      // Two failing bits in the home row, or a late home-row report, keep
      // the victim in its spare as a multi-fault entry
      CtlCopyGo: begin
        if (seq_fail_multi) begin
          cam_cmd.op    = CamSkip;
          cam_cmd.index = index_q;
          cam_fire      = 1'b1;
          state_d       = CtlCheck;
        end else if (can_start) begin
          if (!victim_cancellable || (victim_index != index_q)) begin
            cam_cmd.op    = CamSkip;
            cam_cmd.index = index_q;
            cam_fire      = 1'b1;
            state_d       = CtlCheck;
          end else begin
            seq_start  = 1'b1;
            seq_kind   = SeqCopy;
            seq_row    = victim_row_q;
            seq_target = {1'b0, victim_row_q};
            state_d    = CtlCopy;
          end
        end
      end

      // Table updates of a copy-back or migration wait on the grant of the
      // final write, so they are held ready and fired by the commit
      CtlCopy: begin
        cam_cmd.op    = seq_aborted ? CamSkip : CamFree;
        cam_cmd.index = index_q;
        cam_fire      = seq_commit || seq_aborted;
        if (seq_done) begin
          state_d = CtlCheck;
        end
      end

      // The entry turns valid in the cycle the spare write passes L
      CtlMove: begin
        cam_cmd = '{
            op: CamValid,
            index: index_q,
            row: cmd_q.row,
            multi: cmd_q.multi,
            cancellable:
            !
            cmd_q.multi
            && !
            no_cancel_q
            && !
            home_multi_cmd
            && !(
            old_valid_q && !old_cancellable_q
            ),
            old_valid: old_valid_q,
            old_index: old_index_q
        };
        cam_fire = seq_commit;
        if (seq_commit) begin
          done_d  = '{row: cmd_q.row, outcome: RepRepaired, index: index_q};
          state_d = CtlReport;
        end else if (seq_aborted) begin
          done_d  = '{row: cmd_q.row, outcome: RepAborted, index: index_q};
          state_d = CtlReport;
        end
      end

      CtlReport: begin
        if (rep_done_ready_i) begin
          cmd_valid_d = 1'b0;
          state_d     = CtlIdle;
        end
      end

      default: state_d = CtlIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= CtlIdle;
      cmd_valid_q       <= 1'b0;
      cmd_q             <= '0;
      no_cancel_q       <= 1'b0;
      index_q           <= '0;
      old_valid_q       <= 1'b0;
      old_index_q       <= '0;
      old_cancellable_q <= 1'b0;
      victim_row_q      <= '0;
      done_q            <= '0;
      gap_q             <= '0;
    end else begin
      state_q           <= state_d;
      cmd_valid_q       <= cmd_valid_d;
      cmd_q             <= cmd_d;
      no_cancel_q       <= no_cancel_d;
      index_q           <= index_d;
      old_valid_q       <= old_valid_d;
      old_index_q       <= old_index_d;
      old_cancellable_q <= old_cancellable_d;
      victim_row_q      <= victim_row_d;
      done_q            <= done_d;
      gap_q             <= gap_d;
    end
  end

  assign rep_done_valid_o = (state_q == CtlReport);
  assign rep_done_o       = done_q;
  assign busy_o           = (state_q != CtlIdle) || !seq_ready;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(RepHold_A, rep_valid_i && !rep_ready_o |=> rep_valid_i && $stable(rep_i))
  `HF_ASSERT(DoneHold_A, rep_done_valid_o && !rep_done_ready_i |=> rep_done_valid_o && $stable
                         (rep_done_o))
  `HF_ASSERT(DoneHasCommand_A, rep_done_valid_o |-> cmd_valid_q)
  `HF_ASSERT(OneRepair_A, cmd_valid_q |-> !rep_ready_o)
  `HF_ASSERT(CommitInMove_A, seq_commit |-> state_q == CtlMove || state_q == CtlCopy)
  `HF_ASSERT(CommitOnWrite_A, seq_commit |-> mnt_valid_o && mnt_ready_i && mnt_req_o.write)
  `HF_ASSERT(HoldStopsStart_A, hold_i |-> !seq_start)
  `HF_ASSERT(NotReadyInReset_A, !rst_ni |-> !rep_ready_o)
  `HF_ASSERT_KNOWN(RepReadyKnown_A, {rep_ready_o, rep_done_valid_o})
  `HF_ASSERT_KNOWN(DoneKnown_A, rep_done_valid_o ? rep_done_o : '0)

  `HF_COVER(Cancel_C, state_q == CtlCopy && seq_commit)
  `HF_COVER(VictimSkipped_C, cam_fire && cam_cmd.op == CamSkip)
  `HF_COVER(Unrepaired_C, rep_done_valid_o && rep_done_o.outcome == RepUnrepaired)
  `HF_COVER(Ignored_C, rep_done_valid_o && rep_done_o.outcome == RepIgnored)
  `HF_COVER(MoveAborted_C, rep_done_valid_o && rep_done_o.outcome == RepAborted)
  `HF_COVER(Rehome_C, cam_fire && cam_cmd.op == CamValid && cam_cmd.old_valid)
  `HF_COVER(PassTest_C,
            state_q == CtlIdle && seq_start && !(!full && (!rc2f_tested || !rc1f_tested)))

endmodule : hf_remap
