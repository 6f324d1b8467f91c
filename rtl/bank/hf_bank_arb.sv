// ----------------------------------------------------------------------------
// hf_bank_arb.sv : bank slot arbiter, sequence owner and word lock
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank_arb
  import hf_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Host beats
    input logic host_rd_valid_i,
    input row_t host_rd_row_i,
    input logic host_rd_wif_hit_i,
    input logic host_wr_valid_i,
    input row_t host_wr_row_i,
    input logic host_wr_partial_i,
    input logic host_wr_wif_hit_i,

    // Maintenance requests
    input logic     [NumMntSrc-1:0] mnt_valid_i,
    input mnt_req_t [NumMntSrc-1:0] mnt_req_i,
    input logic     [NumMntSrc-1:0] mnt_wif_hit_i,
    input logic     [NumMntSrc-1:0] mnt_wif_next_hit_i,

    // In-flight write table
    input logic wif_full_i,
    input logic wb_pending_i,

    // Grants
    output logic                 grant_host_rd_o,
    output logic                 grant_host_wr_o,
    output logic                 grant_wb_o,
    output logic [NumMntSrc-1:0] grant_mnt_o,
    output logic                 lock_take_o,
    output logic [NumMntSrc-1:0] mnt_pick_o,
    output logic                 seq_win_o,

    // Sequence and lock state
    output logic lock_valid_o,
    output row_t lock_row_o,
    output logic seq_open_o
);

  localparam int unsigned SrcW = $clog2(NumMntSrc);
  localparam int unsigned SeqAgeW = $clog2(MaxSeqLen + 1);

  typedef logic [SrcW-1:0] src_idx_t;

  // ==========================================================================
  // State
  // ==========================================================================

  logic seq_open_d, seq_open_q;
  mnt_src_e seq_src_d, seq_src_q;
  logic [SeqAgeW-1:0] seq_age_d, seq_age_q;
  logic lock_valid_d, lock_valid_q;
  row_t lock_row_d, lock_row_q;
  logic [NumMntSrc-1:0][AgeW-1:0] wait_age_d, wait_age_q;
  src_idx_t rr_d, rr_q;
  logic host_last_wr_d, host_last_wr_q;

  // ==========================================================================
  // Host eligibility
  // ==========================================================================

  logic rd_lock_hit;
  logic wr_lock_hit;
  logic rd_ok;
  logic wr_ok;

  assign rd_lock_hit = lock_valid_q && (host_rd_row_i == lock_row_q);
  assign wr_lock_hit = lock_valid_q && (host_wr_row_i == lock_row_q);

  assign rd_ok = host_rd_valid_i && !rd_lock_hit && !host_rd_wif_hit_i;
  assign wr_ok = host_wr_valid_i && !wr_lock_hit && !host_wr_wif_hit_i &&
                 !(host_wr_partial_i && wif_full_i);

  // ==========================================================================
  // Maintenance eligibility
  // ==========================================================================

  logic [NumMntSrc-1:0] owner;
  logic [NumMntSrc-1:0] logical;
  logic [NumMntSrc-1:0] lock_hit;
  logic [NumMntSrc-1:0] host_same_row;
  logic [NumMntSrc-1:0] takes_lock;
  logic [NumMntSrc-1:0] seq_busy;
  logic [NumMntSrc-1:0] remap_start;
  logic [NumMntSrc-1:0] aged;
  logic [NumMntSrc-1:0] mnt_ok;
  row_t [NumMntSrc-1:0] mnt_row;

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      mnt_row[i] = mnt_req_i[i].row[RowW-1:0];
      owner[i] = seq_open_q && (seq_src_q == mnt_src_e'(i));
      logical[i] = !mnt_req_i[i].phys;
      lock_hit[i] = lock_valid_q && (mnt_row[i] == lock_row_q) && !owner[i];
      takes_lock[i] = mnt_req_i[i].first && mnt_req_i[i].lock && logical[i];
      seq_busy[i] = mnt_req_i[i].first && seq_open_q && !owner[i];
      remap_start[i] = mnt_req_i[i].first && (mnt_src_e'(i) == MntRemap);
      aged[i] = (wait_age_q[i] >= AgeW'(AgeLimit));

      // A waiting host beat passes before a new lock on its row
      host_same_row[i] = (host_rd_valid_i && (host_rd_row_i == mnt_row[i])) ||
                         (host_wr_valid_i && (host_wr_row_i == mnt_row[i]));

      mnt_ok[i] = mnt_valid_i[i] && !seq_busy[i] &&
                  !(logical[i] && (lock_hit[i] || mnt_wif_hit_i[i])) &&
                  !(takes_lock[i] && host_same_row[i]);
    end
  end

  // ==========================================================================
  // Priority
  // ==========================================================================

  function automatic logic [NumMntSrc-1:0] rr_pick(logic [NumMntSrc-1:0] mask, src_idx_t ptr);
    logic     [NumMntSrc-1:0] pick;
    logic                     found;
    src_idx_t                 idx;
    pick  = '0;
    found = 1'b0;
    for (int k = 0; k < NumMntSrc; k++) begin
      idx = ptr + src_idx_t'(k);
      if (!found && mask[idx]) begin
        pick[idx] = 1'b1;
        found     = 1'b1;
      end
    end
    return pick;
  endfunction

  // The host accept must not wait on the maintenance compares, so the classes
  // above the host claim the slot with a blocked flag worked out one cycle
  // ahead against the next lock, sequence and table state. It is exact for a
  // request that keeps waiting. A new request that is blocked on arrival, or
  // a new host beat to the row of a waiting lock request, costs one slot.
  logic [NumMntSrc-1:0] mnt_blocked_d, mnt_blocked_q;
  logic [NumMntSrc-1:0] claim;
  logic [NumMntSrc-1:0] claim_seq;
  logic [NumMntSrc-1:0] claim_urgent;
  logic                 host_go;

  assign claim        = mnt_valid_i & ~mnt_blocked_q & ~seq_busy;
  assign claim_seq    = claim & owner;
  assign claim_urgent = claim & ~owner & (remap_start | aged);
  assign host_go      = !wb_pending_i && (claim_seq == '0) && (claim_urgent == '0);

  logic [NumMntSrc-1:0] prio_seq;
  logic [NumMntSrc-1:0] prio_urgent;
  logic                 grant_rr;

  assign prio_seq    = mnt_ok & claim_seq;
  assign prio_urgent = mnt_ok & claim_urgent;

  // Read and write take turns when both may go
  assign grant_host_rd_o = host_go && rd_ok && (host_last_wr_q || !wr_ok);
  assign grant_host_wr_o = host_go && wr_ok && (!host_last_wr_q || !rd_ok);

  // Maintenance winner, found without the host and write-back terms so that
  // the row and address muxes can select on it early
  logic mnt_win;

  always_comb begin
    mnt_pick_o = '0;
    if (prio_seq != '0) begin
      mnt_pick_o = prio_seq;
    end else if (prio_urgent != '0) begin
      mnt_pick_o = rr_pick(prio_urgent, rr_q);
    end else begin
      mnt_pick_o = rr_pick(mnt_ok, rr_q);
    end
  end

  assign seq_win_o = (prio_seq != '0);
  assign mnt_win   = seq_win_o ||
                     (!wb_pending_i && ((prio_urgent != '0) || (!grant_host_rd_o && !grant_host_wr_o)));
  assign grant_mnt_o = mnt_win ? mnt_pick_o : '0;
  assign grant_wb_o = wb_pending_i && !seq_win_o;
  assign grant_rr = (grant_mnt_o != '0) && !seq_win_o;

  // ==========================================================================
  // Granted maintenance request
  // ==========================================================================

  logic     grant_any_mnt;
  src_idx_t grant_idx;
  logic     grant_first;
  logic     grant_last;
  logic     grant_lock;
  logic     grant_phys;
  row_t     grant_row;

  always_comb begin
    grant_idx   = '0;
    grant_first = 1'b0;
    grant_last  = 1'b0;
    grant_lock  = 1'b0;
    grant_phys  = 1'b0;
    grant_row   = '0;
    for (int i = 0; i < NumMntSrc; i++) begin
      if (grant_mnt_o[i]) begin
        grant_idx   = src_idx_t'(i);
        grant_first = mnt_req_i[i].first;
        grant_last  = mnt_req_i[i].last;
        grant_lock  = mnt_req_i[i].lock;
        grant_phys  = mnt_req_i[i].phys;
        grant_row   = mnt_row[i];
      end
    end
  end

  assign grant_any_mnt = (grant_mnt_o != '0);
  assign lock_take_o   = grant_any_mnt && grant_first && grant_lock && !grant_phys;

  // ==========================================================================
  // Next state
  // ==========================================================================

  logic owner_step;

  assign owner_step = grant_any_mnt && ((grant_mnt_o & owner) != '0);

  always_comb begin
    seq_open_d     = seq_open_q;
    seq_src_d      = seq_src_q;
    seq_age_d      = seq_age_q;
    lock_valid_d   = lock_valid_q;
    lock_row_d     = lock_row_q;
    rr_d           = rr_q;
    host_last_wr_d = host_last_wr_q;

    if (seq_open_q && (seq_age_q != '1)) begin
      seq_age_d = seq_age_q + 1'b1;
    end

    // Open, or close on the owner's last step
    if (grant_any_mnt && grant_first && !seq_open_q && !grant_last) begin
      seq_open_d   = 1'b1;
      seq_src_d    = mnt_src_e'(grant_idx);
      seq_age_d    = SeqAgeW'(1);
      lock_valid_d = lock_take_o;
      lock_row_d   = grant_row;
    end else if (owner_step && grant_last) begin
      seq_open_d   = 1'b0;
      lock_valid_d = 1'b0;
    end

    if (grant_rr) begin
      rr_d = grant_idx + 1'b1;
    end

    if (grant_host_rd_o || grant_host_wr_o) begin
      host_last_wr_d = grant_host_wr_o;
    end
  end

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      wait_age_d[i] = '0;
      if (mnt_valid_i[i] && !grant_mnt_o[i]) begin
        wait_age_d[i] = aged[i] ? wait_age_q[i] : wait_age_q[i] + 1'b1;
      end
    end
  end

  // Blocked flags for the next cycle
  logic [NumMntSrc-1:0] owner_next;
  logic [NumMntSrc-1:0] blocked_next;
  logic [NumMntSrc-1:0] host_same_next;

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      owner_next[i] = seq_open_d && (seq_src_d == mnt_src_e'(i));
      host_same_next[i] = (host_rd_valid_i && !grant_host_rd_o && (host_rd_row_i == mnt_row[i])) ||
                          (host_wr_valid_i && !grant_host_wr_o && (host_wr_row_i == mnt_row[i]));
      blocked_next[i] = (mnt_req_i[i].first && seq_open_d && !owner_next[i]) ||
                        (logical[i] && mnt_wif_next_hit_i[i]) ||
                        (logical[i] && lock_valid_d && (lock_row_d == mnt_row[i]) &&
                         !owner_next[i]) ||
                        (takes_lock[i] && host_same_next[i]);
    end
  end

  assign mnt_blocked_d = mnt_valid_i & ~grant_mnt_o & blocked_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_open_q     <= 1'b0;
      seq_src_q      <= MntInit;
      seq_age_q      <= '0;
      lock_valid_q   <= 1'b0;
      lock_row_q     <= '0;
      wait_age_q     <= '0;
      rr_q           <= '0;
      host_last_wr_q <= 1'b0;
      mnt_blocked_q  <= '0;
    end else begin
      seq_open_q     <= seq_open_d;
      seq_src_q      <= seq_src_d;
      seq_age_q      <= seq_age_d;
      lock_valid_q   <= lock_valid_d;
      lock_row_q     <= lock_row_d;
      wait_age_q     <= wait_age_d;
      rr_q           <= rr_d;
      host_last_wr_q <= host_last_wr_d;
      mnt_blocked_q  <= mnt_blocked_d;
    end
  end

  assign lock_valid_o = lock_valid_q;
  assign lock_row_o   = lock_row_q;
  assign seq_open_o   = seq_open_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(GrantOneHot_A, $onehot0({grant_host_rd_o, grant_host_wr_o, grant_wb_o, grant_mnt_o}))
  `HF_ASSERT(GrantRdValid_A, grant_host_rd_o |-> host_rd_valid_i)
  `HF_ASSERT(GrantWrValid_A, grant_host_wr_o |-> host_wr_valid_i)
  `HF_ASSERT(GrantWbValid_A, grant_wb_o |-> wb_pending_i)
  `HF_ASSERT(GrantMntValid_A, (grant_mnt_o & ~mnt_valid_i) == '0)
  `HF_ASSERT(PickOneHot_A, $onehot0(mnt_pick_o))
  `HF_ASSERT(PickFollowsGrant_A, grant_mnt_o != '0 |-> grant_mnt_o == mnt_pick_o)
  `HF_ASSERT(SeqFirst_A, prio_seq != '0 |-> grant_mnt_o == prio_seq)
  `HF_ASSERT(HostBelowClaims_A,
             grant_host_rd_o || grant_host_wr_o |-> prio_seq == '0 && prio_urgent == '0)
  `HF_ASSERT(WbBeforeHost_A, wb_pending_i |-> !(grant_host_rd_o || grant_host_wr_o))
  `HF_ASSERT(PartialNeedsEntry_A, grant_host_wr_o && host_wr_partial_i |-> !wif_full_i)
  `HF_ASSERT(LockInSeq_A, lock_valid_q |-> seq_open_q)
  `HF_ASSERT(SeqLength_A, seq_open_q |-> seq_age_q < SeqAgeW'(MaxSeqLen))
  `HF_ASSERT(OwnerNoReopen_A, seq_open_q && mnt_valid_i[seq_src_q] |-> !mnt_req_i[seq_src_q].first)
  `HF_ASSERT(LockHostRd_A, grant_host_rd_o |-> !rd_lock_hit)
  `HF_ASSERT(LockHostWr_A, grant_host_wr_o |-> !wr_lock_hit)
  `HF_ASSERT(LockMnt_A, (grant_mnt_o & logical & lock_hit) == '0)
  `HF_ASSERT(LockHostFirst_A, lock_take_o |-> !host_same_row[grant_idx])
  `HF_ASSERT(LockNoTable_A, lock_take_o |-> !mnt_wif_hit_i[grant_idx])
  `HF_ASSERT(OneSequence_A, grant_any_mnt && grant_first |-> !seq_open_q || owner_step)
  `HF_ASSERT_KNOWN(GrantKnown_A, {grant_host_rd_o, grant_host_wr_o, grant_wb_o, grant_mnt_o})

  for (genvar i = 0; i < NumMntSrc; i++) begin : g_blocked_sva
    `HF_ASSERT(BlockedExact_A,
               $past(
                   mnt_valid_i[i] && !grant_mnt_o[i]
               ) && !takes_lock[i] |-> mnt_blocked_q[i] == !mnt_ok[i])
  end

  `HF_COVER(LockTaken_C, lock_take_o && !grant_last)
  `HF_COVER(AgedGrant_C, (grant_mnt_o & aged) != '0)
  `HF_COVER(HostAlternate_C, rd_ok && wr_ok && host_go)
  `HF_COVER(StaleClaim_C, host_go && !grant_host_rd_o && !grant_host_wr_o && (rd_ok || wr_ok))
  `HF_COVER(HostWaitsLock_C, host_rd_valid_i && rd_lock_hit)

endmodule : hf_bank_arb
