// ----------------------------------------------------------------------------
// hf_bank_race_sva.sv : scrub watch, write table and lock checks
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank_race_sva
  import hf_pkg::*;
#(
    parameter int unsigned WifIndexW = $clog2(WifDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Host beats and grants
    input row_t                      host_rd_row_i,
    input row_t                      host_wr_row_i,
    input logic                      grant_host_rd_i,
    input logic                      grant_host_wr_i,
    input logic                      grant_wb_i,
    input logic      [NumMntSrc-1:0] grant_mnt_i,
    input logic                      mnt_write_i,
    input logic                      mnt_phys_i,
    input phys_row_t                 mnt_req_row_i,
    input logic                      mnt_watch_i,
    input logic                      mnt_cond_i,
    input logic                      lock_take_i,

    // Array port
    input logic      sram_req_i,
    input logic      sram_we_i,
    input phys_row_t sram_addr_i,

    // Write table, with its entry states as Free 0, Read 1, Ready 2, Drop 3
    input logic      [ WifDepth-1:0]      wif_busy_i,
    input logic      [ WifDepth-1:0][1:0] wif_state_i,
    input logic                           wif_full_i,
    input row_t      [ WifDepth-1:0]      wif_row_i,
    input phys_row_t [ WifDepth-1:0]      wif_phys_i,
    input logic      [WifIndexW-1:0]      wif_wb_index_i,

    // Reads of partial writes in stages A, S and C
    input logic      [2:0]                rmw_valid_i,
    input row_t      [2:0]                rmw_row_i,
    input phys_row_t [2:0]                rmw_phys_i,
    input logic      [2:0][WifIndexW-1:0] rmw_index_i,

    // Scrub watch
    input logic      watch_valid_i,
    input logic      watch_phys_i,
    input phys_row_t watch_row_i,
    input phys_row_t watch_map_i,

    // Sequence and lock
    input logic     lock_valid_i,
    input logic     lock_closing_i,
    input row_t     lock_row_i,
    input logic     seq_open_i,
    input mnt_src_e seq_src_i
);

  // ==========================================================================
  // Granted access
  // ==========================================================================

  logic      grant_any_mnt;
  logic      mnt_logical;
  row_t      mnt_row;
  phys_row_t mnt_key;
  logic      mnt_owner;

  always_comb begin
    mnt_owner = 1'b0;
    for (int i = 0; i < NumMntSrc; i++) begin
      if (grant_mnt_i[i] && seq_open_i && (seq_src_i == mnt_src_e'(i))) begin
        mnt_owner = 1'b1;
      end
    end
  end

  assign grant_any_mnt = (grant_mnt_i != '0);
  assign mnt_logical   = grant_any_mnt && !mnt_phys_i;
  assign mnt_row       = mnt_req_row_i[RowW-1:0];
  assign mnt_key       = mnt_phys_i ? mnt_req_row_i : {1'b0, mnt_row};

  // ==========================================================================
  // In-flight write table
  // ==========================================================================

  logic wif_duplicate;
  logic wif_entered;
  logic wif_overwritten;

  always_comb begin
    wif_duplicate   = 1'b0;
    wif_entered     = 1'b0;
    wif_overwritten = 1'b0;
    for (int e = 0; e < WifDepth; e++) begin
      for (int f = e + 1; f < WifDepth; f++) begin
        if (wif_busy_i[e] && wif_busy_i[f] && (wif_row_i[e] == wif_row_i[f])) begin
          wif_duplicate = 1'b1;
        end
      end

      // Host and logical maintenance accesses wait on a row with an entry
      if (wif_busy_i[e] && ((grant_host_rd_i && (host_rd_row_i == wif_row_i[e])) ||
                          (grant_host_wr_i && (host_wr_row_i == wif_row_i[e])) ||
                          (mnt_logical && (mnt_row == wif_row_i[e])))) begin
        wif_entered = 1'b1;
      end

      // Between the read of a partial write and its write-back only the
      // write-back itself writes its physical row. Raw accesses skip the
      // table by design and are left out.
      if (wif_busy_i[e] && sram_req_i && sram_we_i && (sram_addr_i == wif_phys_i[e]) &&
          !(grant_any_mnt && mnt_phys_i) && !(grant_wb_i && (wif_wb_index_i == WifIndexW'(e)))) begin
        wif_overwritten = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Scrub watch
  // ==========================================================================

  // Own record of the last watched read, the array row it read, and host
  // writes to its row since
  logic      armed_q;
  phys_row_t armed_key_q;
  phys_row_t armed_addr_q;
  logic      armed_phys_q;
  logic      host_since_q;
  logic      cond_grant;
  logic      cond_write;
  logic      cond_unsafe;

  assign cond_grant = grant_any_mnt && mnt_write_i && mnt_cond_i;
  assign cond_write = cond_grant && sram_req_i && sram_we_i;
  // A conditional write to a physical row may go to the row that the
  // watched read went to
  assign cond_unsafe = cond_write &&
      !(armed_q && !host_since_q &&
        (mnt_phys_i ? (armed_addr_q == mnt_req_row_i) : (!armed_phys_q && (armed_key_q == mnt_key))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= 1'b0;
      armed_key_q  <= '0;
      armed_addr_q <= '0;
      armed_phys_q <= 1'b0;
      host_since_q <= 1'b0;
    end else begin
      if (grant_any_mnt && !mnt_write_i && mnt_watch_i) begin
        armed_q      <= 1'b1;
        armed_key_q  <= mnt_key;
        armed_addr_q <= sram_addr_i;
        armed_phys_q <= mnt_phys_i;
        host_since_q <= 1'b0;
      end else if (cond_grant) begin
        armed_q <= 1'b0;
      end else if (grant_host_wr_i && !armed_phys_q && (armed_key_q == {1'b0, host_wr_row_i})) begin
        host_since_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Word lock
  // ==========================================================================

  logic lock_outside_seq;
  logic lock_entered;
  logic lock_take_unsafe;

  assign lock_outside_seq = lock_valid_i && !seq_open_i;
  // A read may pass in the owner's close cycle, which carries no access of
  // the owner
  assign lock_entered = lock_valid_i &&
                        ((grant_host_rd_i && !lock_closing_i && (host_rd_row_i == lock_row_i)) ||
                         (grant_host_wr_i && (host_wr_row_i == lock_row_i)) ||
                         (mnt_logical && !mnt_owner && (mnt_row == lock_row_i)) ||
                         (grant_wb_i && (wif_row_i[wif_wb_index_i] == lock_row_i)));

  // A lock is taken only by a new sequence, on a row with no entry. A chain
  // continuation of the owner may take it in the owner's close cycle.
  always_comb begin
    lock_take_unsafe = lock_take_i && seq_open_i && !(lock_closing_i && mnt_owner);
    for (int e = 0; e < WifDepth; e++) begin
      if (lock_take_i && wif_busy_i[e] && (wif_row_i[e] == mnt_row)) begin
        lock_take_unsafe = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Supporting invariants
  // ==========================================================================

  // Table flags follow the entry states, the reads of partial writes in
  // flight and the reading entries of their rows match one to one, the watch of the pipeline
  // agrees with the record above, and a locked row has no entry.
  logic table_flags_wrong;
  logic rmw_entry_wrong;
  logic watch_wrong;
  logic lock_has_entry;

  always_comb begin
    table_flags_wrong = (wif_full_i != (wif_busy_i == '1));
    lock_has_entry    = 1'b0;
    for (int e = 0; e < WifDepth; e++) begin
      if (wif_busy_i[e] != (wif_state_i[e] != 2'd0)) begin
        table_flags_wrong = 1'b1;
      end
      if (lock_valid_i && wif_busy_i[e] && (wif_row_i[e] == lock_row_i)) begin
        lock_has_entry = 1'b1;
      end
    end
    rmw_entry_wrong = 1'b0;
    for (int e = 0; e < WifDepth; e++) begin
      if ((wif_state_i[e] == 2'd1) &&
          !((rmw_valid_i[0] && (rmw_index_i[0] == WifIndexW'(e))) ||
            (rmw_valid_i[1] && (rmw_index_i[1] == WifIndexW'(e))) ||
            (rmw_valid_i[2] && (rmw_index_i[2] == WifIndexW'(e))))) begin
        rmw_entry_wrong = 1'b1;
      end
    end
    for (int k = 0; k < 3; k++) begin
      if (rmw_valid_i[k] && ((wif_state_i[rmw_index_i[k]] != 2'd1) ||
                           (wif_row_i[rmw_index_i[k]] != rmw_row_i[k]) ||
                           (wif_phys_i[rmw_index_i[k]] != rmw_phys_i[k]))) begin
        rmw_entry_wrong = 1'b1;
      end
      for (int j = k + 1; j < 3; j++) begin
        if (rmw_valid_i[k] && rmw_valid_i[j] && (rmw_index_i[k] == rmw_index_i[j])) begin
          rmw_entry_wrong = 1'b1;
        end
      end
    end
  end

  assign watch_wrong = watch_valid_i && !(armed_q && !host_since_q && (armed_phys_q == watch_phys_i) &&
                                        (armed_key_q == watch_row_i) &&
                                        (armed_addr_q == watch_map_i));

  // ==========================================================================
  // Checks
  // ==========================================================================

  `HF_ASSERT(WifRowOnce_A, !wif_duplicate)
  `HF_ASSERT(WifWaits_A, !wif_entered)
  `HF_ASSERT(WifNoLostWrite_A, !wif_overwritten)
  `HF_ASSERT(CondAfterWatch_A, !cond_unsafe)
  `HF_ASSERT(LockInSequence_A, !lock_outside_seq)
  `HF_ASSERT(LockExclusive_A, !lock_entered)
  `HF_ASSERT(LockTakeClean_A, !lock_take_unsafe)

  `HF_ASSERT(TableFlags_A, !table_flags_wrong)
  `HF_ASSERT(RmwOwnsEntry_A, !rmw_entry_wrong)
  `HF_ASSERT(WatchRecord_A, !watch_wrong)
  `HF_ASSERT(LockNoEntry_A, !lock_has_entry)

  `HF_COVER(CondPerformed_C, cond_write)
  `HF_COVER(CondDropped_C, cond_grant && !sram_we_i)

`ifdef HF_FORMAL
  WifRowOnce_F :
  assert property (@(posedge clk_i) !wif_duplicate);
  WifWaits_F :
  assert property (@(posedge clk_i) !wif_entered);
  WifNoLostWrite_F :
  assert property (@(posedge clk_i) !wif_overwritten);
  CondAfterWatch_F :
  assert property (@(posedge clk_i) !cond_unsafe);
  LockInSequence_F :
  assert property (@(posedge clk_i) !lock_outside_seq);
  LockExclusive_F :
  assert property (@(posedge clk_i) !lock_entered);
  LockTakeClean_F :
  assert property (@(posedge clk_i) !lock_take_unsafe);
  TableFlags_F :
  assert property (@(posedge clk_i) !table_flags_wrong);
  RmwOwnsEntry_F :
  assert property (@(posedge clk_i) !rmw_entry_wrong);
  WatchRecord_F :
  assert property (@(posedge clk_i) !watch_wrong);
  LockNoEntry_F :
  assert property (@(posedge clk_i) !lock_has_entry);
`endif

endmodule : hf_bank_race_sva

bind hf_bank_pipe hf_bank_race_sva u_race_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .host_rd_row_i(host_rd_row_i),
    .host_wr_row_i(host_wr_row_i),
    .grant_host_rd_i(grant_host_rd),
    .grant_host_wr_i(grant_host_wr),
    .grant_wb_i(grant_wb),
    .grant_mnt_i(grant_mnt),
    .mnt_write_i(mnt_sel.write),
    .mnt_phys_i(mnt_sel.phys),
    .mnt_req_row_i(mnt_sel.row),
    .mnt_watch_i(mnt_sel.watch),
    .mnt_cond_i(mnt_sel.cond),
    .lock_take_i(lock_take),
    .sram_req_i(sram_req_o),
    .sram_we_i(sram_we_o),
    .sram_addr_i(sram_addr_o),
    .wif_busy_i(u_wif.busy),
    .wif_state_i(u_wif.state_q),
    .wif_full_i(u_wif.full_q),
    .wif_row_i(u_wif.row_q),
    .wif_phys_i(u_wif.phys_q),
    .wif_wb_index_i(u_wif.wb_index),
    .rmw_valid_i({
      c_slot_q.valid && (c_slot_q.kind == AccHostRmw),
      s_slot_q.valid && (s_slot_q.kind == AccHostRmw),
      a_slot_q.valid && (a_slot_q.kind == AccHostRmw)
    }),
    .rmw_row_i({c_slot_q.row, s_slot_q.row, a_slot_q.row}),
    .rmw_phys_i({c_slot_q.phys, s_slot_q.phys, a_slot_q.phys}),
    .rmw_index_i({c_slot_q.wif_index, s_slot_q.wif_index, a_slot_q.wif_index}),
    .watch_valid_i(watch_valid_q),
    .watch_phys_i(watch_phys_q),
    .watch_row_i(watch_row_q),
    .watch_map_i(watch_map_q),
    .lock_valid_i(lock_valid_o),
    .lock_closing_i(u_arb.close_now),
    .lock_row_i(lock_row_o),
    .seq_open_i(seq_open_o),
    .seq_src_i(u_arb.seq_src_q)
);
