// ----------------------------------------------------------------------------
// hf_bank_race_fv.sv : proof harness of the bank pipeline races
// ----------------------------------------------------------------------------

module hf_bank_race_fv
  import hf_pkg::*;
#(
    // 1 adds the progress bound and the source rules it needs
    parameter bit Progress = 1'b0
) (
    input logic clk_i,
    input logic rst_req_ni,
    input logic detect_only_i,

    input logic    host_rd_valid_i,
    input row_t    host_rd_row_i,
    input logic    host_wr_valid_i,
    input row_t    host_wr_row_i,
    input data_t   host_wr_data_i,
    input strb_t   host_wr_strb_i,
    input wr_tag_t host_wr_tag_i,

    input logic     [NumMntSrc-1:0] mnt_valid_i,
    input mnt_req_t [NumMntSrc-1:0] mnt_req_i,
    input logic     [NumMntSrc-1:0] mnt_close_i,

    input logic         fault_set_valid_i,
    input fault_entry_t fault_set_i,
    input logic         fault_clr_valid_i,
    input phys_row_t    fault_clr_row_i,
    input code_t        sram_rdata_i
);

  localparam int unsigned NumLookup = 2 + NumMntSrc;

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
  // Pipeline
  // ==========================================================================

  logic                        host_rd_ready;
  logic                        host_wr_ready;
  logic                        host_rsp_valid;
  host_rsp_t                   host_rsp;
  logic                        rmw_rsp_valid;
  rmw_rsp_t                    rmw_rsp;
  logic        [NumMntSrc-1:0] mnt_ready;
  logic                        mnt_rsp_valid;
  mnt_rsp_t                    mnt_rsp;
  row_t        [NumLookup-1:0] lookup_row;
  remap_hit_t  [NumLookup-1:0] lookup;
  logic                        fault_full;
  logic                        event_valid;
  bank_event_t                 event_out;
  logic                        lock_valid;
  row_t                        lock_row;
  logic                        seq_open;
  logic                        s_tap_valid;
  mnt_src_e                    s_tap_src;
  code_t                       s_tap_raw;
  logic                        sram_req;
  logic                        sram_we;
  phys_row_t                   sram_addr;
  code_t                       sram_wdata;

  // Every row is served from its home row, so remap plays no part here
  assign lookup = '0;

  hf_bank_pipe #(
      .NumLookup(NumLookup)
  ) u_pipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .detect_only_i    (detect_only_i),
      .host_rd_valid_i  (host_rd_valid_i),
      .host_rd_row_i    (host_rd_row_i),
      .host_rd_ready_o  (host_rd_ready),
      .host_wr_valid_i  (host_wr_valid_i),
      .host_wr_row_i    (host_wr_row_i),
      .host_wr_data_i   (host_wr_data_i),
      .host_wr_strb_i   (host_wr_strb_i),
      .host_wr_tag_i    (host_wr_tag_i),
      .host_wr_ready_o  (host_wr_ready),
      .host_rsp_valid_o (host_rsp_valid),
      .host_rsp_o       (host_rsp),
      .rmw_rsp_valid_o  (rmw_rsp_valid),
      .rmw_rsp_o        (rmw_rsp),
      .mnt_valid_i      (mnt_valid_i),
      .mnt_req_i        (mnt_req_i),
      .mnt_ready_o      (mnt_ready),
      .mnt_close_i      (mnt_close_i),
      .mnt_rsp_valid_o  (mnt_rsp_valid),
      .mnt_rsp_o        (mnt_rsp),
      .lookup_row_o     (lookup_row),
      .lookup_i         (lookup),
      .fault_set_valid_i(fault_set_valid_i),
      .fault_set_i      (fault_set_i),
      .fault_clr_valid_i(fault_clr_valid_i),
      .fault_clr_row_i  (fault_clr_row_i),
      .fault_full_o     (fault_full),
      .event_valid_o    (event_valid),
      .event_o          (event_out),
      .lock_valid_o     (lock_valid),
      .lock_row_o       (lock_row),
      .seq_open_o       (seq_open),
      .s_tap_valid_o    (s_tap_valid),
      .s_tap_src_o      (s_tap_src),
      .s_tap_raw_o      (s_tap_raw),
      .sram_req_o       (sram_req),
      .sram_we_o        (sram_we),
      .sram_addr_o      (sram_addr),
      .sram_wdata_o     (sram_wdata),
      .sram_rdata_i     (sram_rdata_i)
  );

  // ==========================================================================
  // Source rules
  // ==========================================================================

  // A source that owns the open sequence sends no new first request, other
  // than a chain continuation in its close cycle, and only the owner closes
  logic [NumMntSrc-1:0] reopen;
  logic [NumMntSrc-1:0] foreign_close;

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      reopen[i] = seq_open && (u_pipe.u_arb.seq_src_q == mnt_src_e'(i)) && mnt_valid_i[i] &&
                  mnt_req_i[i].first && !(mnt_req_i[i].chain && mnt_close_i[i]);
      foreign_close[i] = mnt_close_i[i] &&
                         !(seq_open && (u_pipe.u_arb.seq_src_q == mnt_src_e'(i))) &&
                         !(mnt_ready[i] && mnt_req_i[i].first);
    end
  end

  always_comb begin
    NoReopen_M : assume (reopen == '0);
    OwnerCloses_M : assume (foreign_close == '0);
  end

  // With the identity mapping every entry holds the home row of its row
  logic entry_not_home;

  always_comb begin
    entry_not_home = 1'b0;
    for (int e = 0; e < WifDepth; e++) begin
      if (u_pipe.u_wif.busy[e] && (u_pipe.u_wif.phys_q[e] != {1'b0, u_pipe.u_wif.row_q[e]})) begin
        entry_not_home = 1'b1;
      end
    end
  end

  EntryHome_F :
  assert property (@(posedge clk_i) !entry_not_home);

  // ==========================================================================
  // Progress
  // ==========================================================================

  // The bound holds for sources that hold each request until it is taken
  // and end every sequence within MaxSeqLen cycles
  logic                     host_rd_pending_q;
  row_t                     host_rd_row_q;
  logic                     host_wr_pending_q;
  host_wr_t                 host_wr_q;
  host_wr_t                 host_wr;
  logic     [NumMntSrc-1:0] mnt_pending_q;
  mnt_req_t [NumMntSrc-1:0] mnt_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_rd_pending_q <= 1'b0;
      host_wr_pending_q <= 1'b0;
      mnt_pending_q     <= '0;
    end else begin
      host_rd_pending_q <= host_rd_valid_i && !host_rd_ready;
      host_wr_pending_q <= host_wr_valid_i && !host_wr_ready;
      mnt_pending_q     <= mnt_valid_i & ~mnt_ready;
    end
  end

  assign host_wr = '{
          bank: '0,
          row: host_wr_row_i,
          data: host_wr_data_i,
          strb: host_wr_strb_i,
          tag: host_wr_tag_i
      };

  // Payloads follow their valid, so they need no reset
  always_ff @(posedge clk_i) begin
    host_rd_row_q <= host_rd_row_i;
    host_wr_q     <= host_wr;
    mnt_req_q     <= mnt_req_i;
  end

  logic host_rd_dropped;
  logic host_wr_dropped;
  logic [NumMntSrc-1:0] mnt_dropped;
  logic seq_too_long;

  assign host_rd_dropped = host_rd_pending_q &&
                           !(host_rd_valid_i && (host_rd_row_i == host_rd_row_q));
  assign host_wr_dropped = host_wr_pending_q && !(host_wr_valid_i && (host_wr == host_wr_q));
  assign seq_too_long = seq_open && (u_pipe.u_arb.seq_age_q >= 4'(MaxSeqLen));

  // The owner of a lock makes its last access by slot 10 and closes by 11
  logic locked_step_late;

  assign locked_step_late = u_pipe.u_arb.owner_step && u_pipe.u_arb.lock_valid_q &&
                            (u_pipe.u_arb.seq_age_q >= 4'(MaxSeqLen - 1));

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      mnt_dropped[i] = mnt_pending_q[i] && !(mnt_valid_i[i] && (mnt_req_i[i] == mnt_req_q[i]));
    end
  end

  // A beat held by a lock passes once the lock's sequence ends, so it waits
  // no longer than the sequence lasts. The lemmas below carry that through
  // the induction.
  logic [1:0] waiter;
  logic [1:0] locked;
  logic [1:0] row_entry;
  logic [1:0] pending;
  logic [1:0][3:0] held;
  logic [1:0] wait_wrong;
  row_t [1:0] beat_row;

  assign waiter   = {u_pipe.u_arb.wr_waiter_q, u_pipe.u_arb.rd_waiter_q};
  assign held     = {4'(u_pipe.u_arb.wr_held_q), 4'(u_pipe.u_arb.rd_held_q)};
  assign pending  = {host_wr_pending_q, host_rd_pending_q};
  assign beat_row = {host_wr_row_i, host_rd_row_i};

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      locked[b]    = u_pipe.u_arb.lock_valid_q && (u_pipe.u_arb.lock_row_q == beat_row[b]);
      row_entry[b] = 1'b0;
      for (int e = 0; e < WifDepth; e++) begin
        if (u_pipe.u_wif.busy[e] && (u_pipe.u_wif.row_q[e] == beat_row[b])) begin
          row_entry[b] = 1'b1;
        end
      end
      wait_wrong[b] = ((held[b] != '0) != waiter[b]) ||
                      (waiter[b] && (!pending[b] || row_entry[b])) ||
                      (waiter[b] && !(locked[b] && (held[b] <= u_pipe.u_arb.seq_age_q)) &&
                       !(!seq_open && (held[b] <= 4'(MaxSeqLen))));
    end
  end

  if (Progress) begin : g_progress
    always_comb begin
      HostHold_M : assume (!host_rd_dropped && !host_wr_dropped);
      MntHold_M : assume (mnt_dropped == '0);
      SeqLength_M : assume (!seq_too_long);
      LastAccess_M : assume (!locked_step_late);
    end

    ReadWait_F :
    assert property (@(posedge clk_i) !wait_wrong[0]);
    HeldRead_F :
    assert property (@(posedge clk_i) 32'(u_pipe.u_arb.rd_held_q) <= HoldLimit);

    always_comb begin
      if (rst_ni) begin
        HeldReadLongest_R : cover (32'(u_pipe.u_arb.rd_held_q) == HoldLimit - 1);
        HeldWriteLongest_R : cover (32'(u_pipe.u_arb.wr_held_q) == HoldLimit);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      CondPerformed_R : cover (u_pipe.grant_any_mnt && u_pipe.mnt_sel.cond && sram_we);
      CondDropped_R : cover (u_pipe.cond_drop);
      HostWinsRace_R :
      cover (u_pipe.cond_drop && u_pipe.u_race_sva.armed_q && u_pipe.u_race_sva.host_since_q);
      RmwWriteBack_R : cover (u_pipe.grant_wb);
      TableFull_R : cover (u_pipe.wif_full);
      LockHoldsHost_R : cover (lock_valid && host_wr_valid_i && (host_wr_row_i == lock_row));
    end
  end

endmodule : hf_bank_race_fv
