// ----------------------------------------------------------------------------
// hf_remap_ctl.sv : remap command, repair chain and background control
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_remap_ctl
  import hf_pkg::*;
  import hf_remap_pkg::*;
#(
    parameter int unsigned NumEntries = NumSpares
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also holds the command ready low, and assertion disable
    // clauses sample it
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Repair command and report
    input  logic      rep_valid_i,
    input  rep_req_t  rep_i,
    output logic      rep_ready_o,
    output logic      rep_done_valid_o,
    output rep_done_t rep_done_o,
    input  logic      rep_done_ready_i,
    input  logic      hold_i,
    input  logic      home_hold_i,
    output logic      busy_o,

    // Table state
    output row_t                    search_row_o,
    input  logic                    search_hit_i,
    input  spare_t                  search_index_i,
    input  logic                    search_cancellable_i,
    input  spare_t                  rc2f_index_i,
    input  spare_t                  rc1f_index_i,
    input  logic                    full_i,
    input  logic                    no_free_i,
    input  logic                    settled_i,
    input  logic                    rc2f_tested_i,
    input  logic                    rc1f_tested_i,
    input  logic                    stale_i,
    input  logic                    victim_found_i,
    input  spare_t                  victim_index_i,
    input  row_t                    victim_row_i,
    input  logic                    victim2_found_i,
    input  spare_t                  victim2_index_i,
    input  row_t                    victim2_row_i,
    input  logic                    skip_found_i,
    input  spare_t                  skip_index_i,
    input  logic                    due_found_i,
    input  spare_t                  due_index_i,
    input  logic   [NumEntries-1:0] cancellable_i,
    input  logic   [NumEntries-1:0] home_ok_i,
    input  logic   [NumEntries-1:0] home_due_i,
    input  logic                    home_multi_valid_i,
    input  row_t                    home_multi_row_i,

    // Table update
    output cam_cmd_t cam_cmd_o,
    output logic     cam_fire_o,

    // Sequence start and outcome
    output logic      seq_start_o,
    output seq_kind_e seq_kind_o,
    output logic      seq_repair_o,
    output logic      seq_long_o,
    output logic      seq_cut_o,
    output row_t      seq_row_o,
    output phys_row_t seq_target_o,
    input  logic      seq_taken_i,
    input  logic      seq_idle_i,
    input  logic      seq_verdict_i,
    input  logic      seq_fail_any_i,
    input  logic      seq_fail_multi_i,
    input  logic      seq_commit_i,
    input  logic      seq_aborted_i,

    // Port view of the sequencer
    input logic     mnt_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the flags of the request are watched here
    input mnt_req_t mnt_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     mnt_ready_i
);

  // Cycles between two spare tests of a pass. Each test takes eight slots
  // ahead of the host, so the spacing keeps it under 1% of the bank, and the
  // 64 tests still fit in the shortest pass (about a million cycles).
  localparam int unsigned PassGap = 1024;
  localparam int unsigned GapW = $clog2(PassGap + 1);

  typedef enum logic [3:0] {
    CtlIdle       = 4'd0,
    CtlBgTest     = 4'd1,  // test ahead of need or retest, off the repair path
    CtlDecide     = 4'd2,  // allocation decision on a settled table
    CtlTargetTest = 4'd3,  // untested allocation target, on the path
    CtlHomeTest   = 4'd4,  // home row of a victim not prepared, on the path
    CtlCopy       = 4'd5,
    CtlFreedTest  = 4'd6,
    CtlMove       = 4'd7,
    CtlGo         = 4'd8,  // next sequence of the chain waits for the port
    CtlReport     = 4'd9
  } ctl_state_e;

  // Next sequence of a chain, chosen on the outcome of the one before
  typedef struct packed {
    logic       go;
    seq_kind_e  kind;
    logic       long_test;
    row_t       row;
    phys_row_t  target;
    spare_t     index;
    ctl_state_e state;
  } plan_t;

  // ==========================================================================
  // Control state
  // ==========================================================================

  ctl_state_e state_d, state_q;
  logic cmd_valid_d, cmd_valid_q;
  rep_req_t cmd_d, cmd_q;
  logic no_cancel_d, no_cancel_q;
  spare_t index_d, index_q;
  row_t victim_row_d, victim_row_q;
  logic next_valid_d, next_valid_q;
  spare_t next_index_d, next_index_q;
  row_t next_row_d, next_row_q;
  logic old_valid_d, old_valid_q;
  spare_t old_index_d, old_index_q;
  logic old_cancellable_d, old_cancellable_q;
  logic bg_home_d, bg_home_q;
  plan_t go_d, go_q;
  rep_done_t done_d, done_q;
  logic [GapW-1:0] gap_d, gap_q;

  logic   accept;
  logic   bg_cut;
  logic   bg_unstarted;
  logic   bg_leave;
  logic   bg_ok;
  logic   can_decide;
  logic   gap_done;
  logic   home_multi_cmd;
  spare_t target_index;
  logic   target_tested;
  logic   next_usable;
  logic   next_prepared;
  plan_t  plan;
  logic   failure;
  logic   cancel_held;

  assign accept = rep_valid_i && rep_ready_o;

  // The command row is searched from the port in the cycle it is taken, so
  // the decision can follow in the next cycle
  assign search_row_o = cmd_valid_q ? cmd_q.row : rep_i.row;

  assign bg_cut = bg_home_q || ((index_q != rc2f_index_i) && (index_q != rc1f_index_i));

  // A command leaves a background test whose first request still waits, and
  // the chain's first request replaces it on the port. The test starts again
  // once the repair is done, because its entry still asks for it.
  assign bg_unstarted = mnt_valid_i && mnt_req_i.first && !mnt_req_i.repair && !mnt_ready_i;
  assign bg_leave = (state_q == CtlBgTest) && accept && (bg_cut || bg_unstarted);

  // Work off the repair path starts on an idle port and a settled table
  // whose selectors are up to date
  assign bg_ok = seq_idle_i && !hold_i && !stale_i && settled_i && !accept;
  assign can_decide = !hold_i && !stale_i && (no_free_i || settled_i);
  assign gap_done = (gap_q == GapW'(PassGap));
  assign home_multi_cmd = cmd_valid_q && home_multi_valid_i && (home_multi_row_i == cmd_q.row);

  assign target_index = cmd_q.multi ? rc2f_index_i : rc1f_index_i;
  assign target_tested = cmd_q.multi ? rc2f_tested_i : rc1f_tested_i;

  // The second victim held for the chain, while it is still cancellable
  assign next_usable = next_valid_q && cancellable_i[next_index_q];
  assign next_prepared = next_usable && home_ok_i[next_index_q];

  assign rep_ready_o = rst_ni && !cmd_valid_q;

  // Victim for the chain after an on-path failure: the second victim,
  // copied back at once when prepared and tested first otherwise
  function automatic plan_t victim_plan(logic usable, logic prepared, spare_t index, row_t row);
    plan_t next;
    next = '{
        go: usable,
        kind: prepared ? SeqCopy : SeqTest,
        long_test: 1'b1,
        row: row,
        target: {1'b0, row},
        index: index,
        state: prepared ? CtlCopy : CtlHomeTest
    };
    if (!usable) begin
      next.state = CtlDecide;
    end
    return next;
  endfunction

  // Test of a spare on the repair path, followed by the migration into it
  function automatic plan_t spare_test_plan(row_t row, spare_t index, ctl_state_e state);
    plan_t next;
    next = '{
        go: 1'b1,
        kind: SeqTest,
        long_test: 1'b1,
        row: row,
        target: phys_row_t'(HomeRows) | phys_row_t'(index),
        index: index,
        state: state
    };
    return next;
  endfunction

  // Migration of the command's word into a tested spare
  function automatic plan_t move_plan(row_t row, spare_t index);
    plan_t next;
    next = '{
        go: 1'b1,
        kind: SeqMove,
        long_test: 1'b0,
        row: row,
        target: phys_row_t'(HomeRows) | phys_row_t'(index),
        index: index,
        state: CtlMove
    };
    return next;
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    cmd_valid_d = cmd_valid_q;
    cmd_d = cmd_q;
    no_cancel_d = no_cancel_q || home_multi_cmd;
    index_d = index_q;
    victim_row_d = victim_row_q;
    next_valid_d = next_valid_q;
    next_index_d = next_index_q;
    next_row_d = next_row_q;
    old_valid_d = old_valid_q;
    old_index_d = old_index_q;
    old_cancellable_d = old_cancellable_q;
    bg_home_d = bg_home_q;
    go_d = go_q;
    done_d = done_q;
    gap_d = gap_done ? gap_q : gap_q + 1'b1;
    cam_cmd_o = '0;
    cam_fire_o = 1'b0;
    plan = '0;
    failure = 1'b0;
    cancel_held = 1'b0;
    seq_start_o = 1'b0;
    seq_kind_o = SeqTest;
    seq_repair_o = 1'b1;
    seq_long_o = 1'b0;
    seq_cut_o = 1'b0;
    seq_row_o = cmd_q.row;
    seq_target_o = '0;

    // A test off the repair path ends at its next access once a command waits
    seq_cut_o = (state_q == CtlDecide) || (state_q == CtlGo) || bg_leave;

    // Command intake
    if (accept) begin
      cmd_valid_d = 1'b1;
      cmd_d       = rep_i;
      no_cancel_d = 1'b0;
    end

    unique case (state_q)

      // Keep the entry at each pointer tested and the two victims prepared,
      // move victims that cannot go home to the multi region, then retest
      // the spares of the pass. Victim tests write home rows, so they wait
      // for the end of the boot March.
      CtlIdle: begin
        if (accept) begin
          state_d = CtlDecide;
        end else if (bg_ok && no_free_i && skip_found_i) begin
          cam_cmd_o.op    = CamSkip;
          cam_cmd_o.index = skip_index_i;
          cam_fire_o      = 1'b1;
        end else if (bg_ok) begin
          bg_home_d = 1'b0;
          if (!full_i && !rc2f_tested_i) begin
            index_d = rc2f_index_i;
            seq_start_o = 1'b1;
          end else if (!full_i && !rc1f_tested_i) begin
            index_d = rc1f_index_i;
            seq_start_o = 1'b1;
          end else if (victim_found_i && !home_hold_i &&
                       (!home_ok_i[victim_index_i] || home_due_i[victim_index_i])) begin
            index_d      = victim_index_i;
            victim_row_d = victim_row_i;
            bg_home_d    = 1'b1;
            seq_start_o  = 1'b1;
          end else if (victim2_found_i && !home_hold_i &&
                       (!home_ok_i[victim2_index_i] || home_due_i[victim2_index_i])) begin
            index_d      = victim2_index_i;
            victim_row_d = victim2_row_i;
            bg_home_d    = 1'b1;
            seq_start_o  = 1'b1;
          end else if (due_found_i && gap_done) begin
            index_d = due_index_i;
            seq_start_o = 1'b1;
          end
          seq_repair_o = 1'b0;
          seq_target_o = bg_home_d ? {1'b0, victim_row_d} : (phys_row_t'(HomeRows) |
                                                           phys_row_t'(index_d));
          if (seq_start_o) begin
            state_d = CtlBgTest;
          end
        end
      end

      // A command cuts a victim test or a retest short at its next access and
      // drops its result. The test of a pointer entry runs on for the command
      // once its first access has passed.
      CtlBgTest: begin
        if (bg_leave) begin
          state_d = CtlDecide;
        end else if (seq_verdict_i) begin
          cam_cmd_o.index = index_q;
          cam_fire_o      = 1'b1;
          if (bg_home_q) begin
            cam_cmd_o.op = seq_fail_multi_i ? CamHomeFail : CamHomePass;
          end else begin
            cam_cmd_o.op = seq_fail_any_i ? CamTestFail : CamTestPass;
            gap_d        = '0;
          end
          state_d = (cmd_valid_q || accept) ? CtlDecide : CtlIdle;
        end
      end

      // Allocation decision on a settled table
      CtlDecide: begin
        if (can_decide) begin
          old_valid_d = cmd_q.rehome && search_hit_i;
          old_index_d = search_index_i;
          old_cancellable_d = search_cancellable_i;
          next_valid_d = victim2_found_i && !(old_valid_d && (victim2_index_i == search_index_i));
          next_index_d = victim2_index_i;
          next_row_d = victim2_row_i;
          if (search_hit_i && !cmd_q.rehome) begin
            done_d  = '{row: cmd_q.row, outcome: RepIgnored, index: search_index_i};
            state_d = CtlReport;
          end else if (!no_free_i && target_tested) begin
            plan = move_plan(cmd_q.row, target_index);
          end else if (!no_free_i) begin
            plan = spare_test_plan(cmd_q.row, target_index, CtlTargetTest);
          end else if (!cmd_q.multi || !victim_found_i) begin
            done_d  = '{row: cmd_q.row, outcome: RepUnrepaired, index: '0};
            state_d = CtlReport;
          end else if (old_valid_d && (victim_index_i == search_index_i)) begin
            // A re-home out of the lowest cancellable entry moves that entry
            // to the multi region first, so the regions stay apart
            cam_cmd_o.op    = CamSkip;
            cam_cmd_o.index = victim_index_i;
            cam_fire_o      = 1'b1;
          end else if (home_hold_i) begin
            // The victim's home row may still be under the boot March
            cancel_held = 1'b1;
          end else begin
            plan = victim_plan(1'b1, home_ok_i[victim_index_i], victim_index_i, victim_row_i);
          end
        end
      end

      // Verdict of an on-path test, then the migration
      CtlTargetTest: begin
        if (seq_verdict_i) begin
          cam_cmd_o.index = index_q;
          cam_fire_o      = 1'b1;
          if (seq_fail_any_i) begin
            // A new decision leaves the chain bound, so no failure counts
            cam_cmd_o.op = CamTestFail;
            state_d    = CtlDecide;
          end else begin
            cam_cmd_o.op = CamTestPass;
            plan = move_plan(cmd_q.row, index_q);
          end
        end
      end

      // Home row of a victim that was not prepared: two failing bits move it
      // to the multi region
      CtlHomeTest: begin
        if (seq_verdict_i) begin
          cam_cmd_o.index = index_q;
          cam_fire_o      = 1'b1;
          if (seq_fail_multi_i) begin
            // Counted in the chain bound as a home test, not as a failure
            cam_cmd_o.op = CamSkip;
            plan         = victim_plan(next_usable, next_prepared, next_index_q, next_row_q);
            next_valid_d = 1'b0;
          end else begin
            cam_cmd_o.op = CamHomePass;
            plan = victim_plan(1'b1, 1'b1, index_q, victim_row_q);
          end
        end
      end

      // The entry is freed in the cycle the home write passes L, or kept as a
      // multi-fault entry when the copy-back ends without it or the entry is
      // no longer cancellable
      CtlCopy: begin
        cam_cmd_o.index = index_q;
        cam_cmd_o.op    = (seq_aborted_i || !cancellable_i[index_q]) ? CamSkip : CamFree;
        cam_fire_o      = seq_commit_i || seq_aborted_i;
        if (cam_fire_o && (cam_cmd_o.op == CamFree)) begin
          plan = spare_test_plan(cmd_q.row, index_q, CtlFreedTest);
        end else if (cam_fire_o) begin
          failure      = 1'b1;
          plan         = victim_plan(next_usable, next_prepared, next_index_q, next_row_q);
          next_valid_d = 1'b0;
        end
      end

      // Verdict of the freed spare: migrate into it, or retire it and go on
      // with the second victim
      CtlFreedTest: begin
        if (seq_verdict_i) begin
          cam_cmd_o.index = index_q;
          cam_fire_o      = 1'b1;
          if (seq_fail_any_i) begin
            cam_cmd_o.op = CamTestFail;
            failure      = 1'b1;
            plan         = victim_plan(next_usable, next_prepared, next_index_q, next_row_q);
            next_valid_d = 1'b0;
          end else begin
            cam_cmd_o.op = CamTestPass;
            plan = move_plan(cmd_q.row, index_q);
          end
        end
      end

      // The entry turns valid in the cycle the spare write passes L
      CtlMove: begin
        cam_cmd_o = '{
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
        cam_fire_o = seq_commit_i;
        if (seq_commit_i) begin
          done_d  = '{row: cmd_q.row, outcome: RepRepaired, index: index_q};
          state_d = CtlReport;
        end else if (seq_aborted_i) begin
          done_d  = '{row: cmd_q.row, outcome: RepAborted, index: index_q};
          state_d = CtlReport;
        end
      end

      CtlGo: begin
        plan = go_q;
      end

      CtlReport: begin
        if (rep_done_ready_i) begin
          cmd_valid_d = 1'b0;
          state_d     = CtlIdle;
        end
      end

      default: state_d = CtlIdle;
    endcase

    // Start the planned sequence, back to back when the port allows, and
    // hold the plan while it waits
    if (plan.go) begin
      seq_start_o  = !hold_i;
      seq_kind_o   = plan.kind;
      seq_long_o   = plan.long_test;
      seq_row_o    = plan.row;
      seq_target_o = plan.target;
      seq_repair_o = 1'b1;
      go_d         = plan;
      state_d      = seq_taken_i ? plan.state : CtlGo;
      index_d      = plan.index;
      if (plan.kind == SeqCopy || plan.state == CtlHomeTest) begin
        victim_row_d = plan.row;
      end
    end else if (plan.state != CtlIdle) begin
      state_d = plan.state;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= CtlIdle;
      cmd_valid_q       <= 1'b0;
      cmd_q             <= '0;
      no_cancel_q       <= 1'b0;
      index_q           <= '0;
      victim_row_q      <= '0;
      next_valid_q      <= 1'b0;
      next_index_q      <= '0;
      next_row_q        <= '0;
      old_valid_q       <= 1'b0;
      old_index_q       <= '0;
      old_cancellable_q <= 1'b0;
      bg_home_q         <= 1'b0;
      go_q              <= '0;
      done_q            <= '0;
      gap_q             <= '0;
    end else begin
      state_q           <= state_d;
      cmd_valid_q       <= cmd_valid_d;
      cmd_q             <= cmd_d;
      no_cancel_q       <= no_cancel_d;
      index_q           <= index_d;
      victim_row_q      <= victim_row_d;
      next_valid_q      <= next_valid_d;
      next_index_q      <= next_index_d;
      next_row_q        <= next_row_d;
      old_valid_q       <= old_valid_d;
      old_index_q       <= old_index_d;
      old_cancellable_q <= old_cancellable_d;
      bg_home_q         <= bg_home_d;
      go_q              <= go_d;
      done_q            <= done_d;
      gap_q             <= gap_d;
    end
  end

  assign rep_done_valid_o = (state_q == CtlReport);
  assign rep_done_o       = done_q;
  assign busy_o           = (state_q != CtlIdle) || !seq_idle_i;


  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(DoneHasCommand_A, rep_done_valid_o |-> cmd_valid_q)
  `HF_ASSERT(OneRepair_A, cmd_valid_q |-> !rep_ready_o)
  `HF_ASSERT(CommitInMove_A, seq_commit_i |-> state_q == CtlMove || state_q == CtlCopy)
  `HF_ASSERT(CommitOnWrite_A, seq_commit_i |-> mnt_valid_i && mnt_ready_i && mnt_req_i.write)
  `HF_ASSERT(BackgroundNotRepair_A,
             seq_taken_i && (state_q == CtlIdle) |-> !seq_repair_o && !seq_long_o)
  `HF_ASSERT(RepairStartsOnCommand_A, seq_taken_i && seq_repair_o |-> cmd_valid_q)

  // Command accepted to the first request of its chain offered, or to its
  // report. Cycles in which the decision waits for the table to settle, or
  // for the verdict of a pointer test that had started, are not counted.
  // The first follows a change of the table in the cycle of acceptance or
  // pointer steps past retired entries, and the second needs a free entry,
  // so neither occurs with the CAM full. A chain that follows a background
  // test cut at its next access carries the chain flag and may come one
  // cycle later. A command written during the boot March is held until the
  // spare rows are done, for thousands of cycles, so the count leaves the
  // held cycles out and saturates.
  localparam int unsigned OfferW = 8;

  logic              offer_open_q;
  logic [OfferW-1:0] offer_age_q;
  logic              offer_done;
  logic              offer_held;
  logic [OfferW-1:0] offer_limit;

  assign offer_done = (mnt_valid_i && mnt_req_i.first && mnt_req_i.repair) ||
                      (state_q == CtlReport);
  assign offer_held = ((state_q == CtlDecide) && (!can_decide || cam_fire_o || cancel_held)) ||
                      ((state_q == CtlBgTest) && !bg_leave);
  assign offer_limit = (mnt_valid_i && mnt_req_i.chain) ? OfferW'(OfferCutBound) :
                                                          OfferW'(OfferBound);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_open_q <= 1'b0;
      offer_age_q  <= '0;
    end else if (accept) begin
      offer_open_q <= 1'b1;
      offer_age_q  <= OfferW'(!offer_held);
    end else if (offer_open_q && offer_done) begin
      offer_open_q <= 1'b0;
    end else if (offer_open_q && !offer_held && (offer_age_q != '1)) begin
      offer_age_q <= offer_age_q + 1'b1;
    end
  end

  `HF_ASSERT(RemapOfferBound_A, offer_open_q && offer_done |-> offer_age_q <= offer_limit)

  // Chain length: from the grant of the first access of the chain to the
  // spare write of its migration, at most ChainBase, plus ChainFailure for
  // each on-path failure and ChainHomeTest for each victim tested on the
  // path. A decision taken again inside the chain leaves the bound. Each
  // link counts the arbiter's gap up to ChainGap cycles, the bound that the
  // arbiter keeps for a request with the chain flag. Cycles past it belong
  // to the arbiter's own check of that gap and are not counted.
  localparam int unsigned ChainW = 9;
  localparam int unsigned FailW = 4;
  localparam int unsigned LinkW = $clog2(ChainGap + 1);

  logic              chain_open_q;
  logic [ChainW-1:0] chain_age_q;
  logic [ LinkW-1:0] link_wait_q;
  logic [ FailW-1:0] chain_fail_q;
  logic [ FailW-1:0] chain_home_q;
  logic              chain_off_q;
  logic              chain_start;
  logic              chain_end;
  logic              chain_off;
  logic              home_tested;
  logic              link_waits;
  logic              link_late;

  assign chain_start = mnt_valid_i && mnt_ready_i && mnt_req_i.first && mnt_req_i.repair &&
                       !chain_open_q;
  assign chain_end = (state_q == CtlMove) && (seq_commit_i || seq_aborted_i);
  assign chain_off = chain_open_q && (state_q == CtlDecide);
  assign home_tested = (state_q == CtlHomeTest) && seq_verdict_i;
  assign link_waits = mnt_valid_i && mnt_req_i.chain && !mnt_ready_i;
  assign link_late = link_waits && (link_wait_q == LinkW'(ChainGap));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_open_q <= 1'b0;
      chain_age_q  <= '0;
      link_wait_q  <= '0;
      chain_fail_q <= '0;
      chain_home_q <= '0;
      chain_off_q  <= 1'b0;
    end else if (chain_start) begin
      chain_open_q <= 1'b1;
      chain_age_q  <= ChainW'(1);
      link_wait_q  <= '0;
      chain_fail_q <= '0;
      chain_home_q <= '0;
      chain_off_q  <= chain_off;
    end else if (chain_open_q && (chain_end || (state_q == CtlReport))) begin
      chain_open_q <= 1'b0;
    end else if (chain_open_q) begin
      chain_age_q  <= (chain_age_q != '1) ? chain_age_q + ChainW'(!link_late) : chain_age_q;
      link_wait_q  <= link_waits ? link_wait_q + LinkW'(!link_late) : '0;
      chain_fail_q <= (chain_fail_q != '1) ? chain_fail_q + FailW'(failure) : chain_fail_q;
      chain_home_q <= (chain_home_q != '1) ? chain_home_q + FailW'(home_tested) : chain_home_q;
      chain_off_q  <= chain_off_q || chain_off;
    end
  end

  logic [ChainW+FailW:0] chain_bound;

  assign chain_bound = (ChainW + FailW + 1)'(ChainBase) +
                       (ChainW + FailW + 1)'(chain_fail_q) * (ChainW + FailW + 1)'(ChainFailure) +
                       (ChainW + FailW + 1)'(chain_home_q) * (ChainW + FailW + 1)'(ChainHomeTest);

  `HF_ASSERT(
      ChainLength_A,
      chain_open_q && chain_end && seq_commit_i && !chain_off_q |-> (ChainW + FailW + 1)'(chain_age_q) <= chain_bound)

  `HF_COVER(Cancel_C, state_q == CtlCopy && seq_commit_i)
  `HF_COVER(VictimSkipped_C, cam_fire_o && cam_cmd_o.op == CamSkip)
  `HF_COVER(SkipOffPath_C, state_q == CtlIdle && cam_fire_o && cam_cmd_o.op == CamSkip)
  `HF_COVER(HomeFailOffPath_C, cam_fire_o && cam_cmd_o.op == CamHomeFail)
  `HF_COVER(HomeTestOnPath_C, chain_open_q && home_tested)
  `HF_COVER(FreedSpareFailed_C,
            state_q == CtlFreedTest && cam_fire_o && cam_cmd_o.op == CamTestFail)
  `HF_COVER(SecondVictim_C, failure && plan.go && plan.kind == SeqCopy)
  `HF_COVER(ChainWaits_C, state_q == CtlGo)
  `HF_COVER(Unrepaired_C, rep_done_valid_o && rep_done_o.outcome == RepUnrepaired)
  `HF_COVER(Ignored_C, rep_done_valid_o && rep_done_o.outcome == RepIgnored)
  `HF_COVER(MoveAborted_C, rep_done_valid_o && rep_done_o.outcome == RepAborted)
  `HF_COVER(Rehome_C, cam_fire_o && cam_cmd_o.op == CamValid && cam_cmd_o.old_valid)
  `HF_COVER(BackgroundCut_C, seq_cut_o && state_q == CtlBgTest)
  `HF_COVER(PassTest_C,
            state_q == CtlIdle && seq_taken_i && (full_i || (rc2f_tested_i && rc1f_tested_i)))

endmodule : hf_remap_ctl
