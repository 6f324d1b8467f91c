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

    // Control, with its states numbered as in hf_remap
    input logic     [2:0] state_i,
    input logic           cmd_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The re-home flag of the command plays no part here
    input rep_req_t       cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input spare_t         index_i,
    input logic           old_valid_i,
    input spare_t         old_index_i,

    // Table
    input remap_entry_t [NumEntries-1:0] entry_i,
    input ptr_t                          rc2f_i,
    input ptr_t                          rc1f_i,
    input logic                          stale_i,
    input logic                          victim_found_i,
    input spare_t                        victim_index_i,
    input logic                          search_hit_i,
    input spare_t                        search_index_i
);

  localparam int unsigned EntryW = $clog2(NumEntries);

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StTest = 3'd2;
  localparam logic [2:0] StHomeTest = 3'd3;
  localparam logic [2:0] StCopyGo = 3'd4;
  localparam logic [2:0] StCopy = 3'd5;
  localparam logic [2:0] StMove = 3'd6;

  // ==========================================================================
  // Table view
  // ==========================================================================

  logic   [NumEntries-1:0] valid;
  logic   [NumEntries-1:0] single;
  logic                    full;
  logic                    any_single;
  spare_t                  lowest_single;
  logic                    row_found;
  spare_t                  row_index;

  always_comb begin
    any_single    = 1'b0;
    lowest_single = '0;
    row_found     = 1'b0;
    row_index     = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      valid[i]  = (entry_i[i].state == EntValid);
      single[i] = valid[i] && !entry_i[i].multi;
      if (single[i]) begin
        any_single    = 1'b1;
        lowest_single = spare_t'(i);
      end
      if (valid[i] && (entry_i[i].row == cmd_i.row)) begin
        row_found = 1'b1;
        row_index = spare_t'(i);
      end
    end
  end

  assign full = (rc2f_i > rc1f_i);

  // ==========================================================================
  // Invariants
  // ==========================================================================

  logic in_seq;
  logic victim_state;
  logic index_wrong;
  logic command_lost;
  logic selectors_old;
  logic victim_wrong;
  logic move_wrong;
  logic hold_fell_q;
  logic seq_in_hold;

  assign in_seq = (state_i == StTest) || (state_i == StHomeTest) || (state_i == StCopyGo) ||
                  (state_i == StCopy) || (state_i == StMove);
  assign victim_state = (state_i == StHomeTest) || (state_i == StCopyGo) || (state_i == StCopy);

  // Sequences name entries of the table, and all but the background test
  // work for the command held
  assign index_wrong = in_seq && (32'(index_i) >= NumEntries);
  assign command_lost = !cmd_valid_i && (state_i != StIdle) && (state_i != StTest);

  // Selectors and the search agree with the table unless it changed
  assign selectors_old = !stale_i &&
                         ((victim_found_i != any_single) ||
                          (any_single && (victim_index_i != lowest_single)) ||
                          (search_hit_i != row_found) ||
                          (row_found && (search_index_i != row_index)));

  // A cancellation works on the lowest single-fault entry of a full table
  always_comb begin
    victim_wrong = victim_state && (!single[index_i[EntryW-1:0]] || !full);
    for (int i = 0; i < NumEntries; i++) begin
      if (victim_state && single[i] && (spare_t'(i) < index_i)) begin
        victim_wrong = 1'b1;
      end
    end
  end

  // A migration keeps a free entry at the pointer of its class, for a row
  // with no entry other than the one it re-homes
  always_comb begin
    move_wrong = (state_i == StMove) &&
                 ((ptr_t'(index_i) != (cmd_i.multi ? rc2f_i : rc1f_i)) ||
                  (entry_i[index_i[EntryW-1:0]].state != EntFree) || full ||
                  (old_valid_i && !(valid[old_index_i[EntryW-1:0]] &&
                                    (entry_i[old_index_i[EntryW-1:0]].row == cmd_i.row))));
    for (int i = 0; i < NumEntries; i++) begin
      if ((state_i == StMove) && valid[i] && (entry_i[i].row == cmd_i.row) &&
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
  `HF_ASSERT(SelectorsCurrent_A, !selectors_old)
  `HF_ASSERT(VictimLowest_A, !victim_wrong)
  `HF_ASSERT(MoveLegal_A, !move_wrong)
  `HF_ASSERT(NoSeqInHold_A, !seq_in_hold)

`ifdef HF_FORMAL
  SeqIndex_F :
  assert property (@(posedge clk_i) !index_wrong);
  CommandHeld_F :
  assert property (@(posedge clk_i) !command_lost);
  SelectorsCurrent_F :
  assert property (@(posedge clk_i) !selectors_old);
  VictimLowest_F :
  assert property (@(posedge clk_i) !victim_wrong);
  MoveLegal_F :
  assert property (@(posedge clk_i) !move_wrong);
  NoSeqInHold_F :
  assert property (@(posedge clk_i) !seq_in_hold);
`endif

endmodule : hf_remap_sva

bind hf_remap hf_remap_sva #(
    .NumEntries(NumEntries)
) u_remap_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hold_i        (hold_i),
    .state_i       (state_q),
    .cmd_valid_i   (cmd_valid_q),
    .cmd_i         (cmd_q),
    .index_i       (index_q),
    .old_valid_i   (old_valid_q),
    .old_index_i   (old_index_q),
    .entry_i       (u_cam.entry_q),
    .rc2f_i        (u_cam.rc2f_q),
    .rc1f_i        (u_cam.rc1f_q),
    .stale_i       (u_cam.stale_q),
    .victim_found_i(u_cam.victim_found_q),
    .victim_index_i(u_cam.victim_index_q),
    .search_hit_i  (u_cam.search_hit_q),
    .search_index_i(u_cam.search_index_q)
);
