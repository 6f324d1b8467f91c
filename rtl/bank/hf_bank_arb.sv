// ----------------------------------------------------------------------------
// hf_bank_arb.sv : bank slot arbiter, sequence owner and word lock
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank_arb
  import hf_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The reset also holds every grant low, and assertion disable clauses
    // sample it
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
    input logic     [NumMntSrc-1:0] mnt_close_i,

    // In-flight write table
    input logic wif_full_i,
    input logic wif_last_free_i,
    input logic wb_pending_i,

    // Grants
    output logic                 grant_host_rd_o,
    output logic                 grant_host_wr_o,
    output logic                 grant_wb_o,
    output logic [NumMntSrc-1:0] grant_mnt_o,
    output logic                 lock_take_o,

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
  logic [NumMntSrc-1:0][LockAgeW-1:0] lock_wait_d, lock_wait_q;
  src_idx_t rr_d, rr_q;
  logic host_last_wr_d, host_last_wr_q;

  // Source of the sequence that ended last, while no other has opened since
  logic chain_live_d, chain_live_q;
  mnt_src_e chain_src_d, chain_src_q;

  // Host beats held by a lock
  logic rd_waiter_d, rd_waiter_q;
  logic wr_waiter_d, wr_waiter_q;

  // ==========================================================================
  // Host eligibility
  // ==========================================================================

  logic close_now;
  logic rd_lock_hit;
  logic wr_lock_hit;
  logic rd_ok;
  logic wr_ok;

  // A host read may use the word in the owner's close cycle, which comes
  // from a flop and carries no access of the owner. With an element that
  // closes at slot 11, a held read then passes at slot 11 and a held write at
  // slot 12. Writes still wait, so every host write lands after the close.
  assign close_now   = seq_open_q && mnt_close_i[seq_src_q];
  assign rd_lock_hit = lock_valid_q && !close_now && (host_rd_row_i == lock_row_q);
  assign wr_lock_hit = lock_valid_q && (host_wr_row_i == lock_row_q);

  // While a lock is held a partial write that is not held leaves the last
  // entry of the table free, so that a held partial write always finds one.
  // While a repair start or a chain continuation is offered, only the held
  // write may take an entry. Otherwise partial writes to other rows refill
  // the table behind the close and their write-backs pass ahead of it.
  logic path_offered;
  logic wr_room;

  assign wr_room = !wif_full_i && !(lock_valid_q && wif_last_free_i && !wr_waiter_q) &&
                   !(path_offered && !wr_waiter_q);

  // Host reads never wait for event room, because a full event queue drops
  // or displaces an event instead of refusing it
  assign rd_ok = host_rd_valid_i && !rd_lock_hit && !host_rd_wif_hit_i;
  assign wr_ok = host_wr_valid_i && !wr_lock_hit && !host_wr_wif_hit_i &&
                 !(host_wr_partial_i && !wr_room);

  // ==========================================================================
  // Maintenance eligibility
  // ==========================================================================

  logic [NumMntSrc-1:0] owner;
  logic [NumMntSrc-1:0] logical;
  logic [NumMntSrc-1:0] lock_hit;
  logic [NumMntSrc-1:0] lock_same_row;
  logic [NumMntSrc-1:0] rd_same_row;
  logic [NumMntSrc-1:0] wr_same_row;
  logic [NumMntSrc-1:0] host_same_row;
  logic [NumMntSrc-1:0] takes_lock;
  logic [NumMntSrc-1:0] waits_host;
  logic [NumMntSrc-1:0] last_req;
  logic [NumMntSrc-1:0] opens;
  logic [NumMntSrc-1:0] step;
  logic [NumMntSrc-1:0] chain_close;
  logic [NumMntSrc-1:0] chain_req;
  logic [NumMntSrc-1:0] seq_busy;
  logic [NumMntSrc-1:0] repair_start;
  logic [NumMntSrc-1:0] aged;
  logic [NumMntSrc-1:0] lock_aged;
  logic [NumMntSrc-1:0] open_held;
  logic [NumMntSrc-1:0] close_held;
  logic [NumMntSrc-1:0] take_full;
  logic [NumMntSrc-1:0] mnt_ok;
  row_t [NumMntSrc-1:0] mnt_row;

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      mnt_row[i] = mnt_req_i[i].row[RowW-1:0];
      owner[i] = seq_open_q && (seq_src_q == mnt_src_e'(i));
      logical[i] = !mnt_req_i[i].phys;
      lock_same_row[i] = (mnt_row[i] == lock_row_q);
      lock_hit[i] = lock_valid_q && lock_same_row[i] && !owner[i];
      takes_lock[i] = mnt_req_i[i].first && mnt_req_i[i].lock && logical[i];
      waits_host[i] = takes_lock[i] && !mnt_req_i[i].repair && !mnt_req_i[i].chain;
      last_req[i] = mnt_req_i[i].last;
      opens[i] = mnt_req_i[i].first && !mnt_req_i[i].last;
      step[i] = owner[i] && !mnt_req_i[i].first;

      // A chain continuation comes from the source whose sequence ended
      // last, or from the owner in its own close cycle
      chain_close[i] = owner[i] && close_now && mnt_req_i[i].first && mnt_req_i[i].chain;
      chain_req[i] = chain_close[i] ||
                     (mnt_req_i[i].first && mnt_req_i[i].chain && !seq_open_q && chain_live_q &&
                      (chain_src_q == mnt_src_e'(i)));
      seq_busy[i] = mnt_req_i[i].first && seq_open_q && !chain_close[i];
      repair_start[i] = mnt_req_i[i].first && mnt_req_i[i].repair && !chain_req[i];
      aged[i] = (wait_age_q[i] >= AgeW'(AgeLimit));
      lock_aged[i] = (lock_wait_q[i] >= LockAgeW'(LockAgeLimit));

      // No sequence opens, and no chain continuation passes, while a held
      // host beat waits
      open_held[i] = (opens[i] || chain_req[i]) && (rd_waiter_q || wr_waiter_q);

      // A chain leaves the close cycle to a host write that the old lock
      // refuses in it, which would otherwise be held through the new sequence
      close_held[i] = chain_close[i] && host_wr_valid_i && wr_lock_hit;

      // Host beats to the row go before a new lock on it, until the lock
      // request has waited on them for LockAgeLimit cycles. Requests on the
      // repair path, repair starts and chain continuations, take the lock at
      // once.
      rd_same_row[i] = host_rd_valid_i && (host_rd_row_i == mnt_row[i]);
      wr_same_row[i] = host_wr_valid_i && (host_wr_row_i == mnt_row[i]);
      host_same_row[i] = rd_same_row[i] || wr_same_row[i];

      // No lock is taken while the table is full. A partial write held by
      // the lock then always finds an entry, so no write-back is owed ahead
      // of it after the close.
      take_full[i] = takes_lock[i] && wif_full_i;
    end
  end

  // A chain continuation or a repair start that waits keeps every request of
  // a lower class from opening a sequence, so that it waits on at most the
  // sequence that is open when it is first offered
  logic [NumMntSrc-1:0] chain_wants;
  logic [NumMntSrc-1:0] repair_wants;
  logic [NumMntSrc-1:0] reserved;

  assign chain_wants  = mnt_valid_i & chain_req;
  assign repair_wants = mnt_valid_i & repair_start;
  assign path_offered = ((chain_wants | repair_wants) != '0);

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      reserved[i] = opens[i] && !chain_req[i] &&
                    (((chain_wants & ~(NumMntSrc'(1) << i)) != '0) ||
                     (!repair_start[i] && ((repair_wants & ~(NumMntSrc'(1) << i)) != '0)));
    end
  end

  // Conditions worked out in the cycle itself, from flops and the host rows
  logic [NumMntSrc-1:0] mnt_now_blocked;

  assign mnt_now_blocked = seq_busy | open_held | reserved | close_held | take_full;

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      mnt_ok[i] = mnt_valid_i[i] && !mnt_now_blocked[i] &&
                  !(logical[i] && (lock_hit[i] || mnt_wif_hit_i[i])) &&
                  !(waits_host[i] && host_same_row[i] && !lock_aged[i]);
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

  // The host accept must not wait on the maintenance compares, so the
  // classes above the host claim the slot with a blocked flag worked out one
  // cycle ahead against the next lock, sequence and table state. The flag is
  // exact for a request that keeps waiting. A claim whose request is blocked
  // on arrival, or by a new host beat to the row of its lock, holds the host
  // off for that cycle and leaves the slot to the round robin.
  logic [NumMntSrc-1:0] mnt_blocked_d, mnt_blocked_q;
  logic                 seq_late;
  logic [NumMntSrc-1:0] claim;
  logic [NumMntSrc-1:0] claim_step;
  logic [NumMntSrc-1:0] claim_chain;
  logic [NumMntSrc-1:0] claim_repair;
  logic [NumMntSrc-1:0] claim_aged;
  logic                 host_go;

  // A locked owner makes no access after slot 10, so from slot 11 its
  // request does not claim the slot ahead of the held beats
  assign seq_late = lock_valid_q && (seq_age_q >= SeqAgeW'(MaxSeqLen - 1));

  assign claim = mnt_valid_i & ~mnt_blocked_q & ~mnt_now_blocked;
  assign claim_step = claim & step & {NumMntSrc{!seq_late}};
  assign claim_chain = claim & chain_req;
  assign claim_repair = claim & repair_start;
  assign claim_aged = claim & ~owner & ~chain_req & ~repair_start & aged;
  assign host_go = rst_ni && !wb_pending_i && (claim_step == '0) && (claim_chain == '0) &&
                   (claim_repair == '0) && (claim_aged == '0);

  // A host beat held by a lock ranks just below the steps of the sequence
  // that holds it, and no other sequence opens until it has passed. The
  // read goes first when both beats are held.
  logic waiter_go;
  logic rd_waiter_ok;
  logic wr_waiter_ok;

  assign waiter_go    = rst_ni && (claim_step == '0);
  assign rd_waiter_ok = rd_waiter_q && rd_ok;
  assign wr_waiter_ok = wr_waiter_q && wr_ok;

  // Otherwise read and write take turns when both may go
  always_comb begin
    if (waiter_go && (rd_waiter_ok || wr_waiter_ok)) begin
      grant_host_rd_o = rd_waiter_ok;
      grant_host_wr_o = wr_waiter_ok && !rd_waiter_ok;
    end else begin
      grant_host_rd_o = host_go && rd_ok && (host_last_wr_q || !wr_ok);
      grant_host_wr_o = host_go && wr_ok && (!host_last_wr_q || !rd_ok);
    end
  end

  logic waiter_grant;

  assign waiter_grant = (grant_host_rd_o && rd_waiter_q) || (grant_host_wr_o && wr_waiter_q);

  logic [NumMntSrc-1:0] prio_step;
  logic [NumMntSrc-1:0] prio_chain;
  logic [NumMntSrc-1:0] prio_repair;
  logic [NumMntSrc-1:0] prio_aged;
  logic                 grant_rr;

  assign prio_step   = mnt_ok & claim_step;
  assign prio_chain  = mnt_ok & claim_chain;
  assign prio_repair = mnt_ok & claim_repair;
  assign prio_aged   = mnt_ok & claim_aged;

  always_comb begin
    grant_wb_o  = 1'b0;
    grant_mnt_o = '0;
    grant_rr    = 1'b0;
    if (!rst_ni) begin
      grant_mnt_o = '0;
    end else if (prio_step != '0) begin
      grant_mnt_o = prio_step;
    end else if (waiter_grant) begin
      grant_mnt_o = '0;
    end else if (prio_chain != '0) begin
      grant_mnt_o = prio_chain;
    end else if (wb_pending_i) begin
      grant_wb_o = 1'b1;
    end else if (prio_repair != '0) begin
      grant_mnt_o = rr_pick(prio_repair, rr_q);
      grant_rr    = 1'b1;
    end else if (prio_aged != '0) begin
      grant_mnt_o = rr_pick(prio_aged, rr_q);
      grant_rr    = 1'b1;
    end else if (!grant_host_rd_o && !grant_host_wr_o && (mnt_ok != '0)) begin
      grant_mnt_o = rr_pick(mnt_ok, rr_q);
      grant_rr    = 1'b1;
    end
  end

  // ==========================================================================
  // Granted maintenance request
  // ==========================================================================

  logic     grant_any_mnt;
  src_idx_t grant_idx;
  logic     grant_first;
  logic     grant_last;
  row_t     grant_row;

  always_comb begin
    grant_idx   = '0;
    grant_first = 1'b0;
    grant_last  = 1'b0;
    grant_row   = '0;
    for (int i = 0; i < NumMntSrc; i++) begin
      if (grant_mnt_o[i]) begin
        grant_idx   = src_idx_t'(i);
        grant_first = mnt_req_i[i].first;
        grant_last  = mnt_req_i[i].last;
        grant_row   = mnt_row[i];
      end
    end
  end

  assign grant_any_mnt = (grant_mnt_o != '0);
  assign lock_take_o   = ((grant_mnt_o & takes_lock) != '0);

  // ==========================================================================
  // Next state
  // ==========================================================================

  logic owner_step;
  logic chain_open;
  logic seq_opens;
  logic seq_ends;

  assign owner_step = ((grant_mnt_o & step) != '0);
  assign chain_open = ((grant_mnt_o & chain_close & opens) != '0);
  assign seq_opens  = grant_any_mnt && grant_first && !grant_last && (!seq_open_q || chain_open);
  assign seq_ends   = (owner_step && grant_last) || close_now;

  always_comb begin
    seq_open_d     = seq_open_q;
    seq_src_d      = seq_src_q;
    seq_age_d      = seq_age_q;
    lock_valid_d   = lock_valid_q;
    lock_row_d     = lock_row_q;
    chain_live_d   = chain_live_q;
    chain_src_d    = chain_src_q;
    rr_d           = rr_q;
    host_last_wr_d = host_last_wr_q;

    if (seq_open_q && (seq_age_q != '1)) begin
      seq_age_d = seq_age_q + 1'b1;
    end

    // Close on the owner's last step, or after its access in the close cycle
    if (seq_ends) begin
      seq_open_d   = 1'b0;
      lock_valid_d = 1'b0;
      chain_live_d = 1'b1;
      chain_src_d  = seq_src_q;
    end

    // One chain continuation follows each sequence, so that a source cannot
    // keep the slots above the write-back with single accesses
    if ((grant_mnt_o & chain_req) != '0) begin
      chain_live_d = 1'b0;
    end

    // A chain continuation may open in the close cycle of the sequence
    // before, whose close pulse does not apply to it
    if (seq_opens) begin
      seq_open_d   = 1'b1;
      seq_src_d    = mnt_src_e'(grant_idx);
      seq_age_d    = SeqAgeW'(1);
      lock_valid_d = lock_take_o;
      lock_row_d   = grant_row;
      chain_live_d = 1'b0;
      if (!chain_open && mnt_close_i[grant_idx]) begin
        seq_open_d   = 1'b0;
        lock_valid_d = 1'b0;
        chain_live_d = 1'b1;
        chain_src_d  = mnt_src_e'(grant_idx);
      end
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
      wait_age_d[i]  = '0;
      lock_wait_d[i] = '0;
      if (mnt_valid_i[i] && !grant_mnt_o[i]) begin
        wait_age_d[i] = aged[i] ? wait_age_q[i] : wait_age_q[i] + 1'b1;
      end
      if (mnt_valid_i[i] && !grant_mnt_o[i] && waits_host[i]) begin
        lock_wait_d[i] = (host_same_row[i] && !lock_aged[i]) ? lock_wait_q[i] + 1'b1 :
                                                               lock_wait_q[i];
      end
    end
  end

  // A beat is held from the first cycle a lock refuses it, or from the cycle
  // a lock is taken on its row while it is offered. The take is decoded per
  // source ahead of the grant to keep the row mux and the close off this
  // path. A first request is only granted with no sequence open.
  logic [NumMntSrc-1:0] keeps_lock;
  logic                 rd_take_hit;
  logic                 wr_take_hit;

  assign keeps_lock = takes_lock & ~last_req & (~mnt_close_i | chain_close);
  assign rd_take_hit = ((grant_mnt_o & keeps_lock & rd_same_row) != '0);
  assign wr_take_hit = ((grant_mnt_o & keeps_lock & wr_same_row) != '0);

  assign rd_waiter_d = host_rd_valid_i && !grant_host_rd_o &&
                       (rd_waiter_q || rd_lock_hit || rd_take_hit);
  assign wr_waiter_d = host_wr_valid_i && !grant_host_wr_o &&
                       (wr_waiter_q || wr_lock_hit || wr_take_hit);

  // Blocked flags for the next cycle, for a request that keeps waiting. The
  // wait on held beats is left to open_held, which the claim reads from flops.
  // The next owner and lock are decoded per source from the grant, and the
  // row of a new lock is compared as the granted request's row ahead of the
  // grant, so that neither the source encode nor the row mux is on this path.
  logic [NumMntSrc-1:0][NumMntSrc-1:0] same_mnt_row;
  logic                                owner_ends;
  logic                                lock_stays;
  logic [NumMntSrc-1:0]                owner_next;
  logic                                seq_open_next;
  logic [NumMntSrc-1:0]                lock_next_hit;
  logic [NumMntSrc-1:0]                blocked_next;
  logic [NumMntSrc-1:0]                host_same_next;
  logic [NumMntSrc-1:0]                lock_aged_next;

  assign owner_ends = ((grant_mnt_o & step & last_req) != '0);
  assign lock_stays = lock_valid_q && !owner_ends && !close_now;
  assign owner_next    = (owner & {NumMntSrc{!owner_ends && !close_now}}) |
                         (grant_mnt_o & opens & chain_close) |
                         (grant_mnt_o & opens & ~mnt_close_i & {NumMntSrc{!seq_open_q}});
  assign seq_open_next = (owner_next != '0);

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      for (int j = 0; j < NumMntSrc; j++) begin
        same_mnt_row[i][j] = (mnt_row[i] == mnt_row[j]);
      end
      lock_next_hit[i] = (lock_stays && lock_same_row[i]) ||
                         ((grant_mnt_o & keeps_lock & same_mnt_row[i]) != '0);
      host_same_next[i] = (rd_same_row[i] && !grant_host_rd_o) ||
                          (wr_same_row[i] && !grant_host_wr_o);
      lock_aged_next[i] = lock_aged[i] ||
                          (host_same_row[i] && (lock_wait_q[i] == LockAgeW'(LockAgeLimit - 1)));
      blocked_next[i] = (mnt_req_i[i].first && seq_open_next && !owner_next[i]) ||
                        (logical[i] && mnt_wif_next_hit_i[i]) ||
                        (logical[i] && lock_next_hit[i] && !owner_next[i]) ||
                        (waits_host[i] && host_same_next[i] && !lock_aged_next[i]);
    end
  end

  assign mnt_blocked_d = mnt_valid_i & ~grant_mnt_o & blocked_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_live_q   <= 1'b0;
      chain_src_q    <= MntInit;
      seq_open_q     <= 1'b0;
      seq_src_q      <= MntInit;
      seq_age_q      <= '0;
      lock_valid_q   <= 1'b0;
      lock_row_q     <= '0;
      wait_age_q     <= '0;
      lock_wait_q    <= '0;
      rr_q           <= '0;
      host_last_wr_q <= 1'b0;
      mnt_blocked_q  <= '0;
      rd_waiter_q    <= 1'b0;
      wr_waiter_q    <= 1'b0;
    end else begin
      chain_live_q   <= chain_live_d;
      chain_src_q    <= chain_src_d;
      seq_open_q     <= seq_open_d;
      seq_src_q      <= seq_src_d;
      seq_age_q      <= seq_age_d;
      lock_valid_q   <= lock_valid_d;
      lock_row_q     <= lock_row_d;
      wait_age_q     <= wait_age_d;
      lock_wait_q    <= lock_wait_d;
      rr_q           <= rr_d;
      host_last_wr_q <= host_last_wr_d;
      mnt_blocked_q  <= mnt_blocked_d;
      rd_waiter_q    <= rd_waiter_d;
      wr_waiter_q    <= wr_waiter_d;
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
  `HF_ASSERT(GrantedIsOk_A, (grant_mnt_o & ~mnt_ok) == '0)
  `HF_ASSERT(SeqFirst_A, prio_step != '0 |-> grant_mnt_o == prio_step)
  `HF_ASSERT(ChainBeforeWriteBack_A,
             prio_chain != '0 && !waiter_grant |-> grant_mnt_o == prio_chain)
  `HF_ASSERT(
      RepairBeforeAged_A,
      prio_repair != '0 && !waiter_grant && prio_chain == '0 && !wb_pending_i |-> (grant_mnt_o & prio_repair) != '0)
  `HF_ASSERT(
      HostBelowClaims_A,
      grant_host_rd_o || grant_host_wr_o |-> prio_step == '0 && (waiter_grant || (prio_chain == '0 && prio_repair == '0 && prio_aged == '0)))
  `HF_ASSERT(WbBeforeHost_A,
             wb_pending_i && !waiter_grant |-> !(grant_host_rd_o || grant_host_wr_o))
  `HF_ASSERT(WaiterReadFirst_A, rd_waiter_ok && waiter_go |-> !grant_host_wr_o)
  `HF_ASSERT(PartialNeedsEntry_A, grant_host_wr_o && host_wr_partial_i |-> !wif_full_i)
  `HF_ASSERT(PathKeepsRoom_A, grant_host_wr_o && host_wr_partial_i && path_offered |-> wr_waiter_q)
  `HF_ASSERT(
      HeldEntryKept_A,
      grant_host_wr_o && host_wr_partial_i && lock_valid_q && !wr_waiter_q |-> !wif_last_free_i)
  `HF_ASSERT(TakeRoom_A, lock_take_o |-> !take_full[grant_idx])
  `HF_ASSERT(ChainOneSource_A, $onehot0(chain_req))
  `HF_ASSERT(CloseByOwner_A, (mnt_close_i & ~owner & ~(grant_first ? grant_mnt_o : '0)) == '0)
  `HF_ASSERT(LockInSeq_A, lock_valid_q |-> seq_open_q)
  `HF_ASSERT(SeqLength_A, seq_open_q |-> seq_age_q < SeqAgeW'(MaxSeqLen))
  `HF_ASSERT(
      OwnerNoReopen_A,
      seq_open_q && mnt_valid_i[seq_src_q] && mnt_req_i[seq_src_q].first |-> mnt_req_i[seq_src_q].chain && close_now)
  `HF_ASSERT(LockHostRd_A, grant_host_rd_o |-> !rd_lock_hit)
  `HF_ASSERT(LockHostWr_A, grant_host_wr_o |-> !wr_lock_hit)
  `HF_ASSERT(LockMnt_A, (grant_mnt_o & logical & lock_hit) == '0)
  `HF_ASSERT(
      LockHostFirst_A,
      lock_take_o |-> !waits_host[grant_idx] || !host_same_row[grant_idx] || lock_aged[grant_idx])
  `HF_ASSERT(NoOpenWhileHeld_A,
             grant_any_mnt && grant_first && !grant_last |-> !(rd_waiter_q || wr_waiter_q))
  `HF_ASSERT(TakeDecode_A,
             ((grant_mnt_o & keeps_lock) != '0) == (lock_valid_d && (!lock_valid_q || chain_open)))
  `HF_ASSERT(LockLastAccess_A, owner_step && lock_valid_q |-> seq_age_q < SeqAgeW'(MaxSeqLen - 1))
  `HF_ASSERT(LockNoTable_A, lock_take_o |-> !mnt_wif_hit_i[grant_idx])
  `HF_ASSERT(OneSequence_A,
             grant_any_mnt && grant_first |-> !seq_open_q || (grant_mnt_o & chain_close) != '0)
  `HF_ASSERT(ChainInClose_A,
             chain_open |-> !(rd_waiter_q || wr_waiter_q) && !(host_wr_valid_i && wr_lock_hit))
  `HF_ASSERT_KNOWN(GrantKnown_A, {grant_host_rd_o, grant_host_wr_o, grant_wb_o, grant_mnt_o})

  // Cycles a held beat has waited. The owner's last access is by slot 10 or
  // its close at slot 11, and no other sequence opens, so the held read
  // passes by slot 11 and the held write by slot 12.
  localparam int unsigned HeldW = $clog2(HoldLimit + 2);

  logic [HeldW-1:0] rd_held_q, wr_held_q;

  function automatic logic [HeldW-1:0] held_next(logic waiting, logic [HeldW-1:0] held);
    if (!waiting) begin
      return '0;
    end
    return (held != '1) ? held + 1'b1 : held;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_held_q <= '0;
      wr_held_q <= '0;
    end else begin
      rd_held_q <= held_next(rd_waiter_d, rd_held_q);
      wr_held_q <= held_next(wr_waiter_d, wr_held_q);
    end
  end

  `HF_ASSERT(LockWaitRead_A, rd_held_q <= HeldW'(HoldLimit))
  `HF_ASSERT(LockWaitWrite_A, wr_held_q <= HeldW'(HoldLimit))
  `HF_ASSERT(WaiterBeforeWriteBack_A, waiter_grant |-> !grant_wb_o && prio_step == '0)

  // Wait of a repair start from its first offer. Each grant of another
  // source's chain continuation or repair start begins the count again,
  // because the budget costs every repair-path sequence ahead on its own. The
  // worst case is a locked sequence opened the cycle before (slots 1 to 11,
  // the held read at 11), the held write, the write-backs of the three older
  // entries and that of the held write, 16 cycles.
  localparam int unsigned RepairWaitLimit = 16;
  localparam int unsigned RepairWaitW = $clog2(RepairWaitLimit + 2);

  logic [NumMntSrc-1:0][RepairWaitW-1:0] repair_wait_d, repair_wait_q;
  logic [NumMntSrc-1:0] path_grant;

  assign path_grant = grant_mnt_o & (chain_req | repair_start);

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      repair_wait_d[i] = '0;
      if (mnt_valid_i[i] && repair_start[i] && !grant_mnt_o[i] && (path_grant == '0)) begin
        repair_wait_d[i] = (repair_wait_q[i] != '1) ? repair_wait_q[i] + 1'b1 : repair_wait_q[i];
      end
    end
  end

  // Wait of a chain continuation from the end of the sequence before. The
  // held read and the held write of the old word pass first, 2 cycles. A held
  // partial write on the chain's row, or a full table ahead of a take, makes
  // the chain wait on up to four write-backs as well, 6 cycles. The gap count
  // leaves out the cycles on the table and the wait count includes them.
  localparam int unsigned ChainGapLimit = 2;
  localparam int unsigned ChainWaitLimit = 6;
  localparam int unsigned ChainWaitW = $clog2(ChainWaitLimit + 2);

  logic [ChainWaitW-1:0] chain_gap_d, chain_gap_q;
  logic [ChainWaitW-1:0] chain_wait_d, chain_wait_q;
  logic chain_waits;
  logic chain_on_table;

  assign chain_waits = ((chain_wants & ~grant_mnt_o) != '0);
  assign chain_on_table = ((chain_wants & ((logical & mnt_wif_hit_i) | take_full)) != '0) ||
                          (wr_waiter_q && host_wr_partial_i && wif_full_i);

  always_comb begin
    chain_gap_d  = '0;
    chain_wait_d = '0;
    if (chain_waits) begin
      chain_wait_d = (chain_wait_q != '1) ? chain_wait_q + 1'b1 : chain_wait_q;
      chain_gap_d  = chain_gap_q;
      if (!chain_on_table && (chain_gap_q != '1)) begin
        chain_gap_d = chain_gap_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_wait_q <= '0;
      chain_gap_q   <= '0;
      chain_wait_q  <= '0;
    end else begin
      repair_wait_q <= repair_wait_d;
      chain_gap_q   <= chain_gap_d;
      chain_wait_q  <= chain_wait_d;
    end
  end

  for (genvar i = 0; i < NumMntSrc; i++) begin : g_repair_sva
    `HF_ASSERT(RepairStartBound_A, repair_wait_q[i] <= RepairWaitW'(RepairWaitLimit))
  end

  `HF_ASSERT(ChainGapBound_A, chain_gap_q <= ChainWaitW'(ChainGapLimit))
  `HF_ASSERT(ChainWaitBound_A, chain_wait_q <= ChainWaitW'(ChainWaitLimit))

  // Requests left waiting in the last cycle, for the blocked-flag check
  logic [NumMntSrc-1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= mnt_valid_i & ~grant_mnt_o;
    end
  end

  for (genvar i = 0; i < NumMntSrc; i++) begin : g_blocked_sva
    `HF_ASSERT(OwnerNext_A, owner_next[i] == (seq_open_d && (seq_src_d == mnt_src_e'(i))))
    `HF_ASSERT(LockNextHit_A, lock_next_hit[i] == (lock_valid_d && (lock_row_d == mnt_row[i])))
    `HF_ASSERT(
        BlockedExact_A,
        waiting_q[i] && !takes_lock[i] |-> (mnt_blocked_q[i] || mnt_now_blocked[i]) == !mnt_ok[i])
  end

  `HF_COVER(LockTaken_C, lock_take_o && !grant_last)
  `HF_COVER(AgedGrant_C, (grant_mnt_o & aged) != '0)
  `HF_COVER(HostAlternate_C, rd_ok && wr_ok && host_go)
  `HF_COVER(StaleClaim_C, host_go && !grant_host_rd_o && !grant_host_wr_o && (rd_ok || wr_ok))
  `HF_COVER(HostWaitsLock_C, host_rd_valid_i && rd_lock_hit)
  `HF_COVER(LockAgedTake_C, lock_take_o && waits_host[grant_idx] && host_same_row[grant_idx])
  `HF_COVER(RepairTakeOverHost_C, lock_take_o && !waits_host[grant_idx] && host_same_row[grant_idx])
  `HF_COVER(HeldAtClose_C, waiter_grant && close_now)
  `HF_COVER(TwoHeld_C, rd_waiter_q && wr_waiter_q)
  `HF_COVER(ChainInClose_C, chain_open)
  `HF_COVER(ChainAfterHeld_C, (grant_mnt_o & chain_req) != '0 && !seq_open_q && chain_gap_q == 2)
  `HF_COVER(RepairOverAged_C,
            (grant_mnt_o & repair_start) != '0 && (mnt_valid_i & aged & ~repair_start) != '0)
  `HF_COVER(Reserved_C, (mnt_valid_i & reserved & ~seq_busy) != '0)

endmodule : hf_bank_arb
