// ----------------------------------------------------------------------------
// hf_remap_sva.sv : remap control invariants behind the CAM contract
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_remap_sva
  import hf_pkg::*;
  import hf_remap_pkg::*;
#(
    parameter int unsigned NumEntries = NumSpares
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_i,

    // Control, with its states numbered as in hf_remap_ctl
    input logic      [3:0] state_i,
    input logic            cmd_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The re-home flag of the command plays no part here
    input rep_req_t        cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input spare_t          index_i,
    input logic            bg_home_i,
    input logic            next_valid_i,
    input spare_t          next_index_i,
    input logic      [3:0] go_state_i,
    input seq_kind_e       go_kind_i,
    input spare_t          go_index_i,
    input logic            old_valid_i,
    input spare_t          old_index_i,

    // Table
    input remap_entry_t [NumEntries-1:0] entry_i,
    input ptr_t                          rc2f_i,
    input ptr_t                          rc1f_i,
    input logic         [NumEntries-1:0] home_ok_i,
    input logic                          stale_i,
    input logic                          victim_found_i,
    input spare_t                        victim_index_i,
    input logic                          victim2_found_i,
    input spare_t                        victim2_index_i,
    input logic                          skip_found_i,
    input spare_t                        skip_index_i,
    input logic                          search_hit_i,
    input spare_t                        search_index_i,

    // Sequence starts
    input logic      seq_taken_i,
    input seq_kind_e seq_kind_i,
    input spare_t    seq_index_i
);

  localparam int unsigned EntryW = $clog2(NumEntries);

  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StBgTest = 4'd1;
  localparam logic [3:0] StTargetTest = 4'd3;
  localparam logic [3:0] StHomeTest = 4'd4;
  localparam logic [3:0] StCopy = 4'd5;
  localparam logic [3:0] StFreedTest = 4'd6;
  localparam logic [3:0] StMove = 4'd7;
  localparam logic [3:0] StGo = 4'd8;
  localparam logic [3:0] StReport = 4'd9;

  // ==========================================================================
  // Table view
  // ==========================================================================

  logic   [NumEntries-1:0] valid;
  logic   [NumEntries-1:0] free;
  logic   [NumEntries-1:0] single;
  logic   [NumEntries-1:0] cancel;
  logic                    full;
  logic                    no_free;
  logic                    any_single;
  spare_t                  lowest_single;
  logic                    any_cancel;
  spare_t                  lowest_cancel;
  logic                    two_cancel;
  spare_t                  second_cancel;
  logic                    row_found;
  spare_t                  row_index;

  always_comb begin
    any_single    = 1'b0;
    lowest_single = '0;
    any_cancel    = 1'b0;
    lowest_cancel = '0;
    two_cancel    = 1'b0;
    second_cancel = '0;
    row_found     = 1'b0;
    row_index     = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      valid[i]  = (entry_i[i].state == EntValid);
      free[i]   = (entry_i[i].state == EntFree);
      single[i] = valid[i] && !entry_i[i].multi;
      cancel[i] = single[i] && entry_i[i].cancellable;
      if (single[i]) begin
        any_single    = 1'b1;
        lowest_single = spare_t'(i);
      end
      if (cancel[i]) begin
        two_cancel    = any_cancel;
        second_cancel = lowest_cancel;
        any_cancel    = 1'b1;
        lowest_cancel = spare_t'(i);
      end
      if (valid[i] && (entry_i[i].row == cmd_i.row)) begin
        row_found = 1'b1;
        row_index = spare_t'(i);
      end
    end
  end

  logic few_free;

  assign full     = (rc2f_i > rc1f_i);
  assign no_free  = (free == '0);
  assign few_free = ((free & (free - 1'b1)) == '0);

  // ==========================================================================
  // Invariants
  // ==========================================================================

  logic [3:0] plan_state;
  logic in_seq;
  logic victim_state;
  logic next_wrong;
  logic go_wrong;
  logic bg_home_wrong;
  logic chain_state;
  logic row_wrong;
  logic index_wrong;
  logic command_lost;
  logic state_undefined;
  logic selectors_old;
  logic victim_wrong;
  logic freed_wrong;
  logic copy_unprepared;
  logic move_wrong;
  logic hold_fell_q;
  logic seq_in_hold;

  assign in_seq = (state_i == StBgTest) || (state_i == StTargetTest) ||
                  (state_i == StHomeTest) || (state_i == StCopy) || (state_i == StFreedTest) ||
                  (state_i == StMove) || (state_i == StGo);
  // A chain that waits for the port keeps the checks of the state it waits
  // to enter
  assign plan_state = (state_i == StGo) ? go_state_i : state_i;
  assign victim_state = (plan_state == StHomeTest) || (plan_state == StCopy);
  // A waiting plan names the sequence of the state it enters, and a
  // copy-back waits only on a prepared victim or one no longer cancellable
  assign go_wrong = (state_i == StGo) &&
                    ((index_i != go_index_i) ||
                     !((go_state_i == StTargetTest) || (go_state_i == StHomeTest) ||
                       (go_state_i == StCopy) || (go_state_i == StFreedTest) ||
                       (go_state_i == StMove)) ||
                     ((go_kind_i == SeqCopy) != (go_state_i == StCopy)) ||
                     ((go_kind_i == SeqMove) != (go_state_i == StMove)) ||
                     ((go_kind_i == SeqTest) != ((go_state_i == StTargetTest) ||
                                                 (go_state_i == StHomeTest) ||
                                                 (go_state_i == StFreedTest))) ||
                     ((go_kind_i == SeqCopy) && !home_ok_i[index_i[EntryW-1:0]] &&
                      cancel[index_i[EntryW-1:0]]));
  assign state_undefined = (state_i > StReport);

  // A victim whose home row is under test off the path stays a single-fault
  // entry until its verdict
  assign bg_home_wrong = (state_i == StBgTest) && bg_home_i && !single[index_i[EntryW-1:0]];

  // Sequences name entries of the table, and all but the background tests
  // work for the command held
  assign index_wrong = (in_seq && (32'(index_i) >= NumEntries)) ||
                       (next_valid_i && (32'(next_index_i) >= NumEntries));
  assign command_lost = !cmd_valid_i && (state_i != StIdle) && (state_i != StBgTest);

  // Selectors agree with the table unless it changed, victims named only
  // while at most one entry is free, and the search of a command held agrees
  // too
  assign selectors_old = !stale_i &&
                         ((victim_found_i != (few_free && any_cancel)) ||
                          (victim_found_i && (victim_index_i != lowest_cancel)) ||
                          (victim2_found_i != (few_free && two_cancel)) ||
                          (victim2_found_i && (victim2_index_i != second_cancel)) ||
                          (skip_found_i != (any_single && !cancel[lowest_single[EntryW-1:0]])) ||
                          (skip_found_i && (skip_index_i != lowest_single)) ||
                          (cmd_valid_i && (search_hit_i != row_found)) ||
                          (cmd_valid_i && row_found && (search_index_i != row_index)));

  // A victim is a single-fault entry of a table without free entries, and
  // every single-fault entry below it is not cancellable, so it joins the
  // multi region with the victim or before it
  always_comb begin
    victim_wrong = victim_state && (!single[index_i[EntryW-1:0]] || !no_free);
    for (int i = 0; i < NumEntries; i++) begin
      if (victim_state && cancel[i] && (spare_t'(i) < index_i)) begin
        victim_wrong = 1'b1;
      end
    end
  end

  // The second victim lies above the first, and no other cancellable
  // single-fault entry lies below it
  always_comb begin
    next_wrong = (victim_state || (plan_state == StFreedTest)) && next_valid_i &&
                 (next_index_i <= index_i);
    for (int i = 0; i < NumEntries; i++) begin
      if ((victim_state || (plan_state == StFreedTest)) && next_valid_i && cancel[i] &&
          (spare_t'(i) < next_index_i) && (spare_t'(i) != index_i)) begin
        next_wrong = 1'b1;
      end
    end
  end

  // Inside a chain the command row has no entry but the one it re-homes,
  // which is neither the victim nor the second victim
  assign chain_state = victim_state || (plan_state == StFreedTest);

  always_comb begin
    row_wrong = chain_state && old_valid_i &&
                (!(valid[old_index_i[EntryW-1:0]] && (entry_i[old_index_i[EntryW-1:0]].row == cmd_i.row)) ||
                 (old_index_i == index_i) || (next_valid_i && (old_index_i == next_index_i)));
    for (int i = 0; i < NumEntries; i++) begin
      if (chain_state && valid[i] && (entry_i[i].row == cmd_i.row) &&
          !(old_valid_i && (old_index_i == spare_t'(i)))) begin
        row_wrong = 1'b1;
      end
    end
  end

  // The freed spare under test is the only free entry, with both pointers
  // on it
  assign freed_wrong = (plan_state == StFreedTest) &&
                       ((free != (NumEntries'(1) << index_i[EntryW-1:0])) ||
                        (rc2f_i != ptr_t'(index_i)) || (rc1f_i != ptr_t'(index_i)));

  // A copy-back starts on a prepared victim, or right after the home row
  // passed its test on the path. A victim that a home-row report made not
  // cancellable while its copy-back waited is kept in its spare at the end.
  assign copy_unprepared = seq_taken_i && (seq_kind_i == SeqCopy) &&
                           !home_ok_i[seq_index_i[EntryW-1:0]] &&
                           cancel[seq_index_i[EntryW-1:0]] && (state_i != StHomeTest);

  // A migration, and the test of its target on the path, keep a free entry
  // at the pointer of its class, for a row with no entry other than the one
  // it re-homes
  always_comb begin
    move_wrong = ((plan_state == StMove) || (plan_state == StTargetTest)) &&
                 ((ptr_t'(index_i) != (cmd_i.multi ? rc2f_i : rc1f_i)) ||
                  (entry_i[index_i[EntryW-1:0]].state != EntFree) || full ||
                  (old_valid_i && !(valid[old_index_i[EntryW-1:0]] &&
                                    (entry_i[old_index_i[EntryW-1:0]].row == cmd_i.row))));
    for (int i = 0; i < NumEntries; i++) begin
      if (((plan_state == StMove) || (plan_state == StTargetTest)) && valid[i] && (entry_i[i].row == cmd_i.row) &&
          !(old_valid_i && (old_index_i == spare_t'(i)))) begin
        move_wrong = 1'b1;
      end
    end
  end

  // The remap hold is high from reset until the boot March has tested the
  // spares, and no sequence runs under it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_fell_q <= 1'b0;
    end else begin
      hold_fell_q <= hold_fell_q || !hold_i;
    end
  end

  assign seq_in_hold = !hold_fell_q && hold_i && in_seq;

  `HF_ASSERT(SeqIndex_A, !index_wrong)
  `HF_ASSERT(CommandHeld_A, !command_lost)
  `HF_ASSERT(StateDefined_A, !state_undefined)
  `HF_ASSERT(SelectorsCurrent_A, !selectors_old)
  `HF_ASSERT(VictimLowest_A, !victim_wrong)
  `HF_ASSERT(FreedAtPointers_A, !freed_wrong)
  `HF_ASSERT(NextVictim_A, !next_wrong)
  `HF_ASSERT(PlanHeld_A, !go_wrong)
  `HF_ASSERT(BackgroundVictim_A, !bg_home_wrong)
  `HF_ASSERT(ChainRow_A, !row_wrong)
  `HF_ASSERT(CopyPrepared_A, !copy_unprepared)
  `HF_ASSERT(MoveLegal_A, !move_wrong)
  `HF_ASSERT(NoSeqInHold_A, !seq_in_hold)

`ifdef HF_FORMAL
  SeqIndex_F :
  assert property (@(posedge clk_i) !index_wrong);
  CommandHeld_F :
  assert property (@(posedge clk_i) !command_lost);
  SelectorsCurrent_F :
  assert property (@(posedge clk_i) !selectors_old);
  StateDefined_F :
  assert property (@(posedge clk_i) !state_undefined);
  VictimLowest_F :
  assert property (@(posedge clk_i) !victim_wrong);
  FreedAtPointers_F :
  assert property (@(posedge clk_i) !freed_wrong);
  NextVictim_F :
  assert property (@(posedge clk_i) !next_wrong);
  PlanHeld_F :
  assert property (@(posedge clk_i) !go_wrong);
  BackgroundVictim_F :
  assert property (@(posedge clk_i) !bg_home_wrong);
  ChainRow_F :
  assert property (@(posedge clk_i) !row_wrong);
  CopyPrepared_F :
  assert property (@(posedge clk_i) !copy_unprepared);
  MoveLegal_F :
  assert property (@(posedge clk_i) !move_wrong);
  NoSeqInHold_F :
  assert property (@(posedge clk_i) !seq_in_hold);
`endif

endmodule : hf_remap_sva

bind hf_remap hf_remap_sva #(
    .NumEntries(NumEntries)
) u_remap_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hold_i         (hold_i),
    .state_i        (u_ctl.state_q),
    .cmd_valid_i    (u_ctl.cmd_valid_q),
    .cmd_i          (u_ctl.cmd_q),
    .index_i        (u_ctl.index_q),
    .bg_home_i      (u_ctl.bg_home_q),
    .next_valid_i   (u_ctl.next_valid_q),
    .next_index_i   (u_ctl.next_index_q),
    .go_state_i     (u_ctl.go_q.state),
    .go_index_i     (u_ctl.go_q.index),
    .go_kind_i      (u_ctl.go_q.kind),
    .old_valid_i    (u_ctl.old_valid_q),
    .old_index_i    (u_ctl.old_index_q),
    .entry_i        (u_cam.entry_q),
    .rc2f_i         (u_cam.rc2f_q),
    .rc1f_i         (u_cam.rc1f_q),
    .home_ok_i      (u_cam.home_ok_q),
    .stale_i        (u_cam.stale_q),
    .victim_found_i (u_cam.victim_found_q),
    .victim_index_i (u_cam.victim_index_q),
    .victim2_found_i(u_cam.victim2_found_q),
    .victim2_index_i(u_cam.victim2_index_q),
    .skip_found_i   (u_cam.skip_found_q),
    .skip_index_i   (u_cam.skip_index_q),
    .search_hit_i   (u_cam.search_hit_q),
    .search_index_i (u_cam.search_index_q),
    .seq_taken_i    (seq_taken),
    .seq_kind_i     (seq_kind),
    .seq_index_i    (u_ctl.index_d)
);
