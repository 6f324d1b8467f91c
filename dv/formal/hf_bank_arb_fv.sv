// ----------------------------------------------------------------------------
// hf_bank_arb_fv.sv : proof harness of the bank arbitration bounds
// ----------------------------------------------------------------------------

module hf_bank_arb_fv
  import hf_pkg::*;
#(
    // Rows of every beat and request are drawn from this many values
    parameter int unsigned RowsUsed = 8,
    // Properties asserted, and their supporting invariants
    parameter bit Lemmas = 1'b1,
    parameter bit Hold = 1'b1,
    parameter bit Repair = 1'b1,
    parameter bit Gap = 1'b1,
    parameter bit ChainTotal = 1'b1
) (
    input logic clk_i,
    input logic rst_req_ni,

    input logic    host_rd_valid_i,
    input row_t    host_rd_row_i,
    input logic    host_wr_valid_i,
    input row_t    host_wr_row_i,
    input logic    host_wr_partial_i,

    input logic     [NumMntSrc-1:0] mnt_valid_i,
    input mnt_req_t [NumMntSrc-1:0] mnt_req_i,
    input logic     [NumMntSrc-1:0] mnt_close_i,

    // Outcome of the read of a partial write, dropped or merged
    input logic merge_drop_i
);

  localparam int unsigned NumQuery = 2 + NumMntSrc;
  localparam int unsigned IndexW = $clog2(WifDepth);
  localparam int unsigned MergeDelay = 3;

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
  // Arbiter and write table
  // ==========================================================================

  row_t     [ NumQuery-1:0] query_row;
  logic     [ NumQuery-1:0] query_hit;
  logic     [NumMntSrc-1:0] next_hit;
  logic                     wif_full;
  logic                     wif_last_free;
  logic                     wb_pending;
  logic                     grant_host_rd;
  logic                     grant_host_wr;
  logic                     grant_wb;
  logic     [NumMntSrc-1:0] grant_mnt;
  logic                     lock_take;
  logic                     lock_valid;
  row_t                     lock_row;
  logic                     seq_open;
  logic     [   IndexW-1:0] alloc_index;
  logic                     grant_rmw;
  logic                     merge_valid;
  logic     [   IndexW-1:0] merge_index;
  // verilator lint_off UNUSEDSIGNAL
  row_t                     wb_row;
  phys_row_t                wb_phys;
  data_t                    wb_data;
  wr_tag_t                  merge_tag;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    query_row[0] = host_rd_row_i;
    query_row[1] = host_wr_row_i;
    for (int i = 0; i < NumMntSrc; i++) begin
      query_row[2+i] = mnt_req_i[i].row[RowW-1:0];
    end
  end

  hf_bank_arb u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .host_rd_valid_i   (host_rd_valid_i),
      .host_rd_row_i     (host_rd_row_i),
      .host_rd_wif_hit_i (query_hit[0]),
      .host_wr_valid_i   (host_wr_valid_i),
      .host_wr_row_i     (host_wr_row_i),
      .host_wr_partial_i (host_wr_partial_i),
      .host_wr_wif_hit_i (query_hit[1]),
      .mnt_valid_i       (mnt_valid_i),
      .mnt_req_i         (mnt_req_i),
      .mnt_wif_hit_i     (query_hit[NumQuery-1:2]),
      .mnt_wif_next_hit_i(next_hit),
      .mnt_close_i       (mnt_close_i),
      .wif_full_i        (wif_full),
      .wif_last_free_i   (wif_last_free),
      .wb_pending_i      (wb_pending),
      .grant_host_rd_o   (grant_host_rd),
      .grant_host_wr_o   (grant_host_wr),
      .grant_wb_o        (grant_wb),
      .grant_mnt_o       (grant_mnt),
      .lock_take_o       (lock_take),
      .lock_valid_o      (lock_valid),
      .lock_row_o        (lock_row),
      .seq_open_o        (seq_open)
  );

  assign grant_rmw = grant_host_wr && host_wr_partial_i;

  hf_bank_wif #(
      .NumQuery(NumQuery),
      .NumNext (NumMntSrc)
  ) u_wif (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .query_row_i  (query_row),
      .query_hit_o  (query_hit),
      .next_row_i   (query_row[NumQuery-1:2]),
      .next_hit_o   (next_hit),
      .full_o       (wif_full),
      .last_free_o  (wif_last_free),
      .alloc_i      (grant_rmw),
      .alloc_row_i  (host_wr_row_i),
      .alloc_phys_i ({1'b0, host_wr_row_i}),
      .alloc_data_i ('0),
      .alloc_strb_i ('0),
      .alloc_tag_i  ('0),
      .alloc_index_o(alloc_index),
      .merge_i      (merge_valid),
      .merge_index_i(merge_index),
      .merge_drop_i (merge_drop_i),
      .merge_base_i ('0),
      .merge_tag_o  (merge_tag),
      .wb_valid_o   (wb_pending),
      .wb_row_o     (wb_row),
      .wb_phys_o    (wb_phys),
      .wb_data_o    (wb_data),
      .wb_take_i    (grant_wb)
  );

  // The read of a partial write reaches C three cycles after L, as in the
  // bank pipeline, and merges there
  logic [MergeDelay-1:0]             rmw_valid_q;
  logic [MergeDelay-1:0][IndexW-1:0] rmw_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_valid_q <= '0;
      rmw_index_q <= '0;
    end else begin
      rmw_valid_q <= {rmw_valid_q[MergeDelay-2:0], grant_rmw};
      rmw_index_q <= {rmw_index_q[MergeDelay-2:0], alloc_index};
    end
  end

  assign merge_valid = rmw_valid_q[MergeDelay-1];
  assign merge_index = rmw_index_q[MergeDelay-1];

  // ==========================================================================
  // Port contract
  // ==========================================================================

  // Sources and the port hold each request and beat until it is taken. Only
  // the fields that the arbiter reads are held, so the data fields stay free.
  typedef struct packed {
    logic      phys;
    phys_row_t row;
    logic      first;
    logic      last;
    logic      lock;
    logic      repair;
    logic      chain;
  } arb_fields_t;

  logic                        host_rd_pending_q;
  row_t                        host_rd_row_q;
  logic                        host_wr_pending_q;
  row_t                        host_wr_row_q;
  logic                        host_wr_partial_q;
  logic        [NumMntSrc-1:0] mnt_pending_q;
  arb_fields_t [NumMntSrc-1:0] mnt_fields;
  arb_fields_t [NumMntSrc-1:0] mnt_fields_q;

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      mnt_fields[i] = '{
          phys: mnt_req_i[i].phys,
          row: mnt_req_i[i].row,
          first: mnt_req_i[i].first,
          last: mnt_req_i[i].last,
          lock: mnt_req_i[i].lock,
          repair: mnt_req_i[i].repair,
          chain: mnt_req_i[i].chain
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_rd_pending_q <= 1'b0;
      host_wr_pending_q <= 1'b0;
      mnt_pending_q     <= '0;
    end else begin
      host_rd_pending_q <= host_rd_valid_i && !grant_host_rd;
      host_wr_pending_q <= host_wr_valid_i && !grant_host_wr;
      mnt_pending_q     <= mnt_valid_i & ~grant_mnt;
    end
  end

  // Payloads follow their valid, so they need no reset
  always_ff @(posedge clk_i) begin
    host_rd_row_q     <= host_rd_row_i;
    host_wr_row_q     <= host_wr_row_i;
    host_wr_partial_q <= host_wr_partial_i;
    mnt_fields_q      <= mnt_fields;
  end

  logic                 host_dropped;
  logic [NumMntSrc-1:0] mnt_dropped;
  logic [NumMntSrc-1:0] reopen;
  logic [NumMntSrc-1:0] foreign_close;
  logic                 seq_too_long;
  logic                 step_late;
  logic                 rows_large;

  assign host_dropped = (host_rd_pending_q &&
                         !(host_rd_valid_i && (host_rd_row_i == host_rd_row_q))) ||
                        (host_wr_pending_q &&
                         !(host_wr_valid_i && (host_wr_row_i == host_wr_row_q) &&
                           (host_wr_partial_i == host_wr_partial_q)));

  // Every sequence ends by slot 11, and a locked one makes its last access by
  // slot 10. The owner sends no new first request other than a chain
  // continuation in its close cycle, and only the owner closes.
  assign seq_too_long = seq_open && (u_arb.seq_age_q >= 4'(MaxSeqLen));
  assign step_late = u_arb.owner_step && lock_valid && (u_arb.seq_age_q >= 4'(MaxSeqLen - 1));

  always_comb begin
    rows_large = (32'(host_rd_row_i) >= RowsUsed) || (32'(host_wr_row_i) >= RowsUsed);
    for (int i = 0; i < NumMntSrc; i++) begin
      mnt_dropped[i] = mnt_pending_q[i] && !(mnt_valid_i[i] && (mnt_fields[i] == mnt_fields_q[i]));
      reopen[i] = seq_open && (u_arb.seq_src_q == mnt_src_e'(i)) && mnt_valid_i[i] &&
                  mnt_req_i[i].first && !(mnt_req_i[i].chain && mnt_close_i[i]);
      foreign_close[i] = mnt_close_i[i] && !(seq_open && (u_arb.seq_src_q == mnt_src_e'(i))) &&
                         !(grant_mnt[i] && mnt_req_i[i].first);
      if (32'(mnt_req_i[i].row) >= RowsUsed) begin
        rows_large = 1'b1;
      end
    end
  end

  always_comb begin
    HostHold_M : assume (!host_dropped);
    MntHold_M : assume (mnt_dropped == '0);
    NoReopen_M : assume (reopen == '0);
    OwnerCloses_M : assume (foreign_close == '0);
    SeqLength_M : assume (!seq_too_long);
    LastAccess_M : assume (!step_late);
    RowsSmall_M : assume (!rows_large);
  end

  // ==========================================================================
  // Supporting invariants
  // ==========================================================================

  // Table flags follow the entry states, and the reads of partial writes in
  // flight and the reading entries match one to one
  localparam int unsigned CountW = $clog2(WifDepth + 1);

  logic              table_wrong;
  logic              rmw_wrong;
  logic              lock_has_entry;
  logic [CountW-1:0] busy_count;
  logic [       1:0] row_entry;

  always_comb begin
    table_wrong    = (u_wif.full_q != (u_wif.busy == '1));
    lock_has_entry = 1'b0;
    busy_count     = '0;
    row_entry      = '0;
    for (int e = 0; e < WifDepth; e++) begin
      busy_count += CountW'(u_wif.busy[e]);
      if (u_wif.busy[e] != (u_wif.state_q[e] != 2'd0)) begin
        table_wrong = 1'b1;
      end
      if (u_wif.busy[e] && lock_valid && (u_wif.row_q[e] == lock_row)) begin
        lock_has_entry = 1'b1;
      end
      if (u_wif.busy[e] && (u_wif.row_q[e] == host_rd_row_q)) begin
        row_entry[0] = 1'b1;
      end
      if (u_wif.busy[e] && (u_wif.row_q[e] == host_wr_row_q)) begin
        row_entry[1] = 1'b1;
      end
    end
    if (u_wif.last_free_q != (busy_count == CountW'(WifDepth - 1))) begin
      table_wrong = 1'b1;
    end

    rmw_wrong = 1'b0;
    for (int e = 0; e < WifDepth; e++) begin
      if ((u_wif.state_q[e] == 2'd1) &&
          !((rmw_valid_q[0] && (rmw_index_q[0] == IndexW'(e))) ||
            (rmw_valid_q[1] && (rmw_index_q[1] == IndexW'(e))) ||
            (rmw_valid_q[2] && (rmw_index_q[2] == IndexW'(e))))) begin
        rmw_wrong = 1'b1;
      end
    end
    for (int k = 0; k < MergeDelay; k++) begin
      if (rmw_valid_q[k] && (u_wif.state_q[rmw_index_q[k]] != 2'd1)) begin
        rmw_wrong = 1'b1;
      end
      for (int j = k + 1; j < MergeDelay; j++) begin
        if (rmw_valid_q[k] && rmw_valid_q[j] && (rmw_index_q[k] == rmw_index_q[j])) begin
          rmw_wrong = 1'b1;
        end
      end
    end
  end

  // A held beat waits on the lock of its row while the sequence is open, no
  // longer than the sequence is old, and then on the held read and one
  // write-back at most. No partial write is accepted while a write is held,
  // so a full table was already full when the write was first held.
  logic [3:0] rd_held;
  logic [3:0] wr_held;
  logic [3:0] seq_age;
  logic       read_wrong;
  logic       write_wrong;
  logic       write_full;

  assign rd_held    = 4'(u_arb.rd_held_q);
  assign wr_held    = 4'(u_arb.wr_held_q);
  assign seq_age    = 4'(u_arb.seq_age_q);
  assign write_full = host_wr_partial_q && u_wif.full_q;

  always_comb begin
    read_wrong = ((rd_held != '0) != u_arb.rd_waiter_q) ||
                 (u_arb.rd_waiter_q && (!host_rd_pending_q || row_entry[0])) ||
                 (u_arb.rd_waiter_q && seq_open &&
                  !(lock_valid && (lock_row == host_rd_row_q) && (rd_held <= seq_age))) ||
                 (u_arb.rd_waiter_q && !seq_open && (rd_held > 4'(HoldLimit - 1)));
    write_wrong = ((wr_held != '0) != u_arb.wr_waiter_q) ||
                  (u_arb.wr_waiter_q && (!host_wr_pending_q || row_entry[1])) ||
                  (u_arb.wr_waiter_q && seq_open &&
                   !(lock_valid && (lock_row == host_wr_row_q) && (wr_held <= seq_age))) ||
                  (u_arb.wr_waiter_q && seq_open && write_full && (wr_held >= seq_age)) ||
                  (u_arb.wr_waiter_q && !seq_open &&
                   (5'(wr_held) + 5'(u_arb.rd_waiter_q) + 5'(write_full) > 5'(HoldLimit)));
    for (int k = 0; k < MergeDelay; k++) begin
      if (u_arb.wr_waiter_q && rmw_valid_q[k] && (32'(wr_held) > k)) begin
        write_wrong = 1'b1;
      end
    end
  end

  // A waiting chain continuation is held by the source of the sequence that
  // ended last, with no sequence open. Its blocked flag is set only by an
  // entry on its row, and its gap and the held beats ahead of it add up to 2
  // at most.
  logic        chain_wrong;
  arb_fields_t chain_fields;
  logic [3:0]  chain_gap;
  logic [3:0]  chain_wait;
  logic        chain_entry;

  assign chain_fields = mnt_fields_q[u_arb.chain_src_q];
  assign chain_gap    = 4'(u_arb.chain_gap_q);
  assign chain_wait   = 4'(u_arb.chain_wait_q);

  always_comb begin
    chain_entry = 1'b0;
    for (int e = 0; e < WifDepth; e++) begin
      if (u_wif.busy[e] && (u_wif.row_q[e] == chain_fields.row[RowW-1:0])) begin
        chain_entry = 1'b1;
      end
    end
  end

  assign chain_wrong  = ((u_arb.mnt_blocked_q & ~mnt_pending_q) != '0) ||
                        ((chain_wait != '0) && u_arb.mnt_blocked_q[u_arb.chain_src_q] &&
                         (chain_fields.phys || !chain_entry)) ||
                        (chain_gap > chain_wait) ||
                        ((chain_wait != '0) &&
                         (seq_open || !u_arb.chain_live_q || !mnt_pending_q[u_arb.chain_src_q] ||
                          !chain_fields.first || !chain_fields.chain)) ||
                        (4'(chain_gap) + 4'(u_arb.rd_waiter_q) + 4'(u_arb.wr_waiter_q) >
                         4'(u_arb.ChainGapLimit));

  logic seq_wrong;

  assign seq_wrong = (lock_valid && !seq_open) || (seq_open && (seq_age == '0));

  // No lock is taken on a full table and a held write is the only write
  // offered, so the table is never full under a lock or a held partial write
  logic room_wrong;

  assign room_wrong = u_wif.full_q && (lock_valid || (u_arb.wr_waiter_q && host_wr_partial_q));

  // Cycles from now until every write-back owed has passed, with the held
  // beats first. Each entry is a job released when its write-back may pass
  // L, and a held partial write adds one released four cycles after it
  // passes. The write-backs are served one a cycle in the order released.
  localparam int unsigned NumJobs = WifDepth + 1;
  localparam int unsigned MaxRelease = 6;

  logic [NumJobs-1:0]      job_valid;
  logic [NumJobs-1:0][3:0] job_release;
  logic [3:0]              held_slots;
  logic [4:0]              drain_cycles;
  logic [3:0]              jobs_after;

  assign held_slots = 4'(u_arb.rd_waiter_q) + 4'(u_arb.wr_waiter_q);

  always_comb begin
    for (int e = 0; e < WifDepth; e++) begin
      job_valid[e]   = (u_wif.state_q[e] == 2'd1) || (u_wif.state_q[e] == 2'd2);
      job_release[e] = '0;
      for (int k = 0; k < MergeDelay; k++) begin
        if ((u_wif.state_q[e] == 2'd1) && rmw_valid_q[k] && (rmw_index_q[k] == IndexW'(e))) begin
          job_release[e] = 4'(MergeDelay - k);
        end
      end
    end
    job_valid[WifDepth]   = u_arb.wr_waiter_q && host_wr_partial_q;
    job_release[WifDepth] = 4'(u_arb.rd_waiter_q) + 4'(MergeDelay + 1);

    drain_cycles = 5'(held_slots);
    for (int t = 0; t <= MaxRelease; t++) begin
      jobs_after = '0;
      for (int j = 0; j < NumJobs; j++) begin
        if (job_valid[j] && (32'(job_release[j]) >= t)) begin
          jobs_after += 4'd1;
        end
      end
      if ((jobs_after != '0) &&
          (5'((32'(held_slots) > t) ? 32'(held_slots) : t) + 5'(jobs_after) > drain_cycles)) begin
        drain_cycles = 5'((32'(held_slots) > t) ? 32'(held_slots) : t) + 5'(jobs_after);
      end
    end
  end

  // A waiting repair start waits on the open sequence, which opened after it
  // was first offered or after the last repair-path grant, and then on the
  // held beats and the write-backs owed. A waiting chain continuation waits
  // on the held beats and the write-backs owed only.
  logic repair_wrong;
  logic chain_total_wrong;

  always_comb begin
    repair_wrong = 1'b0;
    for (int i = 0; i < NumMntSrc; i++) begin
      if ((u_arb.repair_wait_q[i] != '0) &&
          (seq_open ? (4'(u_arb.repair_wait_q[i]) >= seq_age) :
                      (32'(u_arb.repair_wait_q[i]) + 32'(drain_cycles) > u_arb.RepairWaitLimit))) begin
        repair_wrong = 1'b1;
      end
    end
  end

  assign chain_total_wrong = (chain_wait != '0) &&
                             (seq_open || (32'(chain_wait) + 32'(drain_cycles) > u_arb.ChainWaitLimit));

  // ==========================================================================
  // Bounds
  // ==========================================================================

  int unsigned repair_wait_max;

  always_comb begin
    repair_wait_max = 0;
    for (int i = 0; i < NumMntSrc; i++) begin
      if (32'(u_arb.repair_wait_q[i]) > repair_wait_max) begin
        repair_wait_max = 32'(u_arb.repair_wait_q[i]);
      end
    end
  end

  if (Lemmas) begin : g_lemmas
    TableFlags_F :
    assert property (@(posedge clk_i) !table_wrong);
    RmwOwnsEntry_F :
    assert property (@(posedge clk_i) !rmw_wrong);
    LockNoEntry_F :
    assert property (@(posedge clk_i) !lock_has_entry);
    LockInSequence_F :
    assert property (@(posedge clk_i) !seq_wrong);
    ReadWait_F :
    assert property (@(posedge clk_i) !read_wrong);
    WriteWait_F :
    assert property (@(posedge clk_i) !write_wrong);
    TableRoom_F :
    assert property (@(posedge clk_i) !room_wrong);
  end

  if (Lemmas && Repair) begin : g_repair_lemmas
    RepairState_F :
    assert property (@(posedge clk_i) !repair_wrong);
  end

  if (Lemmas && ChainTotal) begin : g_chain_lemmas
    ChainDrain_F :
    assert property (@(posedge clk_i) !chain_total_wrong);
  end

  if (Hold) begin : g_hold
    HeldRead_F :
    assert property (@(posedge clk_i) 32'(u_arb.rd_held_q) <= HoldLimit);
    HeldWrite_F :
    assert property (@(posedge clk_i) 32'(u_arb.wr_held_q) <= HoldLimit);
  end

  if (Repair) begin : g_repair
    RepairWait_F :
    assert property (@(posedge clk_i) repair_wait_max <= u_arb.RepairWaitLimit);
  end

  if (Lemmas && Gap) begin : g_gap_lemmas
    ChainState_F :
    assert property (@(posedge clk_i) !chain_wrong);
  end

  if (Gap) begin : g_gap
    ChainGap_F :
    assert property (@(posedge clk_i) 32'(u_arb.chain_gap_q) <= u_arb.ChainGapLimit);
  end

  if (ChainTotal) begin : g_chain_total
    ChainWait_F :
    assert property (@(posedge clk_i) 32'(u_arb.chain_wait_q) <= u_arb.ChainWaitLimit);
  end

  // Each bound is reached, so none of them is loose
  always_comb begin
    if (rst_ni) begin
      HeldReadLongest_R : cover (32'(u_arb.rd_held_q) == HoldLimit - 1);
      HeldWriteLongest_R : cover (32'(u_arb.wr_held_q) == HoldLimit);
      RepairWaitLongest_R : cover (repair_wait_max == u_arb.RepairWaitLimit);
      ChainGapLongest_R : cover (32'(u_arb.chain_gap_q) == u_arb.ChainGapLimit);
      ChainWaitLongest_R : cover (32'(u_arb.chain_wait_q) == u_arb.ChainWaitLimit);
    end
  end

endmodule : hf_bank_arb_fv
