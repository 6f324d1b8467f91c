// ----------------------------------------------------------------------------
// tb_hf_bank_pipe.sv : bank pipeline unit testbench with array model
// ----------------------------------------------------------------------------

module tb_hf_bank_pipe;

  import hf_pkg::*;
  import hf_tb_pkg::*;

  localparam int unsigned CycleBudget = 200_000;
  localparam int unsigned StallLimit = 400;

  // Longest wait of a lock request on one hot row: the sequences of the two
  // other sources that lock it with their two held beats, a partial write to
  // the row in flight and the table's write-backs. A request off the repair
  // path also waits on host beats to the row for LockAgeLimit cycles, and
  // its bound leaves out the cycles in which repair-path work of another
  // source waits or runs, which ranks above it.
  localparam int unsigned RepairLockBound = 2 * (MaxSeqLen + 2) + 4 + WifDepth;
  localparam int unsigned LockRequestBound = LockAgeLimit + RepairLockBound;

  // Chain continuation: the held read and the held write of the old word, and
  // in all the write-back of a partial write among them on the chain's row
  localparam int ChainGapLimit = 2;
  localparam int RepairWaitLimit = 16;
  localparam int ChainWaitLimit = 6;

  // Requesters as the checker numbers them
  localparam int SrcRead = 0;
  localparam int SrcWrite = 1;
  localparam int SrcMnt = 2;  // 2..5 are maintenance sources 0..3
  localparam int NumReq = 6;
  localparam int SrcBack = 6;  // RMW write-back, internal
  localparam int SrcNone = -1;

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================

  logic                         clk_i;
  logic                         rst_ni;
  logic                         detect_only;

  logic                         host_rd_valid;
  row_t                         host_rd_row;
  logic                         host_rd_ready;
  logic                         host_wr_valid;
  row_t                         host_wr_row;
  data_t                        host_wr_data;
  strb_t                        host_wr_strb;
  wr_tag_t                      host_wr_tag;
  logic                         host_wr_ready;
  logic                         host_rsp_valid;
  host_rsp_t                    host_rsp;
  logic                         rmw_rsp_valid;
  rmw_rsp_t                     rmw_rsp;
  logic         [NumMntSrc-1:0] mnt_valid;
  mnt_req_t     [NumMntSrc-1:0] mnt_req;
  logic         [NumMntSrc-1:0] mnt_ready;
  logic         [NumMntSrc-1:0] mnt_close;
  logic                         mnt_rsp_valid;
  mnt_rsp_t                     mnt_rsp;
  row_t                         lookup_row;
  remap_hit_t                   lookup;
  logic                         fault_set_valid;
  fault_entry_t                 fault_set;
  logic                         fault_clr_valid;
  phys_row_t                    fault_clr_row;
  logic                         fault_full;
  logic                         event_valid;
  bank_event_t                  event_out;
  logic                         lock_valid;
  row_t                         lock_row;
  logic                         seq_open;
  logic                         sram_req;
  logic                         sram_we;
  phys_row_t                    sram_addr;
  code_t                        sram_wdata;
  code_t                        sram_rdata;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  hf_bank_pipe #(
      .BankId(3'd5)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .detect_only_i    (detect_only),
      .host_rd_valid_i  (host_rd_valid),
      .host_rd_row_i    (host_rd_row),
      .host_rd_ready_o  (host_rd_ready),
      .host_wr_valid_i  (host_wr_valid),
      .host_wr_row_i    (host_wr_row),
      .host_wr_data_i   (host_wr_data),
      .host_wr_strb_i   (host_wr_strb),
      .host_wr_tag_i    (host_wr_tag),
      .host_wr_ready_o  (host_wr_ready),
      .host_rsp_valid_o (host_rsp_valid),
      .host_rsp_o       (host_rsp),
      .rmw_rsp_valid_o  (rmw_rsp_valid),
      .rmw_rsp_o        (rmw_rsp),
      .mnt_valid_i      (mnt_valid),
      .mnt_req_i        (mnt_req),
      .mnt_ready_o      (mnt_ready),
      .mnt_close_i      (mnt_close),
      .mnt_rsp_valid_o  (mnt_rsp_valid),
      .mnt_rsp_o        (mnt_rsp),
      .lookup_row_o     (lookup_row),
      .lookup_i         (lookup),
      .fault_set_valid_i(fault_set_valid),
      .fault_set_i      (fault_set),
      .fault_clr_valid_i(fault_clr_valid),
      .fault_clr_row_i  (fault_clr_row),
      .fault_full_o     (fault_full),
      .event_valid_o    (event_valid),
      .event_o          (event_out),
      .lock_valid_o     (lock_valid),
      .lock_row_o       (lock_row),
      .seq_open_o       (seq_open),
      .sram_req_o       (sram_req),
      .sram_we_o        (sram_we),
      .sram_addr_o      (sram_addr),
      .sram_wdata_o     (sram_wdata),
      .sram_rdata_i     (sram_rdata)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================

  string       test_name;
  int unsigned seed;
  bit          verbose;
  tb_rand      rng;

  int          host_rd_pct;  // host read offered after a gap
  int          host_wr_pct;
  int          partial_pct;  // write beat with a partial strobe
  int          mnt_pct                                                    [NumMntSrc];
  int          seq_pct;  // maintenance job is a sequence
  int          lock_pct;  // sequence takes the lock
  int          phys_pct;  // maintenance access with a physical row
  int          hot_rows;  // rows drawn from a small set
  int          hot_pct;
  int          flip_pct;  // soft flip per cycle, per mille
  int          detect_toggle_pct;
  int          element_pct;  // March jobs shaped as an element
  int          diag_pct;  // elements with repair set, as diagnostic ones
  int          repair_pct;  // remap jobs that open a repair
  int          chain_pct;  // diagnostic elements and moves followed by a chained one
  int          remap_count;
  bit          scramble_idle;  // random request fields while valid is low
  int          fault_ops;  // fault table operations in quiet windows
  int          host_gap_max;  // idle cycles after a host beat is taken
  int          jobs_left;  // maintenance jobs still to start
  int          host_left;  // host beats still to offer

  // ==========================================================================
  // Array, remap and fault models
  // ==========================================================================

  code_t       array_cells                                                [int];
  code_t       stuck_mask                                                 [int];
  code_t       stuck_value                                                [int];
  bit          remap_hit                                                  [int];
  int          remap_index                                                [int];

  typedef struct {
    bit        valid;
    phys_row_t row;
    int        p;
    int        q;
  } fault_t;
  fault_t faults                                              [FaultDepth];
  int     fault_full_expect;  // cycle of a refused set, or -1
  int     fault_full_seen;
  int     fault_refused;

  function automatic code_t cell_read(int row);
    if (!array_cells.exists(row))
      array_cells[row] = hsiao_encode({32'(row * 32'h0101_3571), 32'(~row)});
    return array_cells[row];
  endfunction

  function automatic void cell_write(int row, code_t value);
    if (stuck_mask.exists(row))
      value = (value & ~stuck_mask[row]) | (stuck_value[row] & stuck_mask[row]);
    array_cells[row] = value;
  endfunction

  function automatic int phys_of(int row);
    if (remap_hit.exists(row) && remap_hit[row]) return HomeRows + remap_index[row];
    return row;
  endfunction

  always_comb begin
    lookup.hit   = 1'b0;
    lookup.index = '0;
    if (remap_hit.exists(int'(lookup_row)) && remap_hit[int'(lookup_row)]) begin
      lookup.hit   = 1'b1;
      lookup.index = spare_t'(remap_index[int'(lookup_row)]);
    end
  end

  function automatic decode_t decode_row(int phys, code_t word);
    for (int i = 0; i < FaultDepth; i++)
    if (faults[i].valid && int'(faults[i].row) == phys)
      return hsiao_decode(word, 1'b1, faults[i].p, faults[i].q);
    return hsiao_decode(word, 1'b0, 0, 0);
  endfunction

  // ==========================================================================
  // Requests and scheduled results
  // ==========================================================================

  typedef struct {
    bit    write;
    bit    phys;
    int    row;
    code_t wdata;
    bit    first;
    bit    last;
    bit    lock;
    bit    watch;
    bit    cond;
    bit    repair;
    bit    chain;
    bit    close;  // no access, pulses the close input
    int    gap;
  } mnt_step_t;

  mnt_step_t mnt_script   [NumMntSrc] [$];
  int        mnt_wait     [NumMntSrc];
  int        mnt_age      [NumMntSrc];
  int        host_rd_wait;
  int        host_wr_wait;

  typedef enum int {
    KindHostRead,
    KindRmwRead,
    KindMntRead,
    KindMntWrite
  } kind_e;

  typedef struct {
    longint  due;
    kind_e   kind;
    int      src;
    int      row;
    int      phys;
    code_t   raw;
    decode_t result;
    bit      detect;
    int      tag;
    data_t   data;
    strb_t   strb;
    bit      dropped;
    int      entry;
  } result_t;

  result_t pending_results[$];

  // In-flight write table as the model sees it
  typedef struct {
    bit     valid;
    int     row;
    longint free_cycle;  // first cycle the row may be used again
  } wif_t;
  wif_t wif[WifDepth];

  typedef struct {
    int     row;
    int     entry;
    code_t  wdata;
    longint ready;
  } write_back_t;
  write_back_t write_backs                                                              [        $];

  // Sequence, lock and watch
  bit          seq_valid;
  int          seq_owner;
  longint      seq_start;
  bit          lock_held;
  int          lock_owner;
  int          held_row;
  longint      lock_taken;
  bit          watch_armed;
  int          watch_row;
  bit          seq_path;  // opened by a chain continuation or a repair start
  bit          chain_live;  // no sequence opened since the last one ended
  int          chain_src;

  // Arbitration history
  int          last_host_grant;
  bit          last_both_host;
  longint      rr_last_grant                                                            [NumMntSrc];
  longint      rr_eligible_since                                                        [NumMntSrc];
  int          last_mnt_grant;
  bit          mnt_waited                                                               [NumMntSrc];
  int          lock_wait                                                                [NumMntSrc];
  longint      lock_req_since                                                           [NumMntSrc];
  int          lock_behind_path[NumMntSrc];  // cycles behind repair-path work
  bit          rd_held_over;  // read beat refused last cycle
  bit          wr_held_over;

  // Host beats held by a lock
  bit          rd_waiter;
  bit          wr_waiter;
  int          rd_held;
  int          wr_held;

  // Bookkeeping
  longint      cycle;
  int unsigned errors;
  string       first_error;
  longint      progress_cycle;
  int          count_grant                                                              [SrcBack+1];
  int          count_pair;
  int          count_corrected;
  int          count_uncorr;
  int          count_dropped;
  int          count_full_wait;
  int          count_lock_wait;
  int          host_lock_wait_max;
  int          count_aged;
  int          count_aged_lock;  // locks taken while a host beat to the row was offered
  int          count_repair_lock;  // the same, by a request on the repair path
  int          count_two_held;
  int          count_close_pass;  // held beats that passed in the close cycle
  int          count_stale_claim;
  int          count_low_over_host;  // priority 5 behind a blocked claim
  int          lock_req_wait_max;
  int          repair_lock_wait_max;
  bit          quiet;  // sources hold off for a fault table change

  function automatic void error(string message);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (verbose || errors <= 12) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  task automatic finish_test(string reason);
    if (reason == "" && errors == 0) begin
      $display("METRIC grants_read %0d", count_grant[SrcRead]);
      $display("METRIC grants_write %0d", count_grant[SrcWrite]);
      $display("METRIC grants_maint %0d",
               count_grant[2] + count_grant[3] + count_grant[4] + count_grant[5]);
      $display("METRIC write_backs %0d", count_grant[SrcBack]);
      $display("METRIC corrected %0d", count_corrected);
      $display("METRIC pair %0d", count_pair);
      $display("METRIC uncorrectable %0d", count_uncorr);
      $display("METRIC cond_dropped %0d", count_dropped);
      $display("METRIC table_full_waits %0d", count_full_wait);
      $display("METRIC lock_waits %0d", count_lock_wait);
      $display("METRIC aged_grants %0d", count_aged);
      $display("METRIC host_lock_wait_max %0d", host_lock_wait_max);
      $display("METRIC lock_request_wait_max %0d", lock_req_wait_max);
      $display("METRIC aged_lock_takes %0d", count_aged_lock);
      $display("METRIC repair_lock_takes_over_host %0d", count_repair_lock);
      $display("METRIC repair_lock_wait_max %0d", repair_lock_wait_max);
      $display("METRIC two_held %0d", count_two_held);
      $display("METRIC held_pass_at_close %0d", count_close_pass);
      $display("METRIC stale_claims %0d", count_stale_claim);
      $display("METRIC priority8_over_host %0d", count_low_over_host);
      $display("METRIC chains %0d", count_chain);
      $display("METRIC stray_chains %0d", count_stray_chain);
      $display("METRIC repair_wait_max %0d", repair_wait_max);
      $display("METRIC repair_over_aged %0d", count_repair_over_aged);
      $display("METRIC held_at_limit %0d", count_held_limit);
      $display("METRIC chains_in_close %0d", count_chain_in_close);
      $display("METRIC chain_wait_max %0d", chain_wait_max);
      $display("METRIC chain_gap_max %0d", chain_gap_max);
      $display("METRIC fault_sets_refused %0d", fault_refused);
      $display("PASS %s seed=%0d cycles=%0d", test_name, seed, cycle);
      $finish;
      return;
    end
    if (reason == "") reason = $sformatf("%0d errors, first: %s", errors, first_error);
    $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
    $fatal(1);
  endtask

  function automatic string source_name(int src);
    case (src)
      SrcRead:  return "host read";
      SrcWrite: return "host write";
      SrcBack:  return "write-back";
      SrcNone:  return "none";
      default:  return $sformatf("maintenance %0d", src - SrcMnt);
    endcase
  endfunction

  // ==========================================================================
  // Eligibility and priority
  // ==========================================================================

  function automatic bit offered(int src);
    if (src == SrcRead) return host_rd_valid;
    if (src == SrcWrite) return host_wr_valid;
    return mnt_valid[src-SrcMnt];
  endfunction

  function automatic bit logical(int src);
    if (src < SrcMnt) return 1'b1;
    return !mnt_req[src-SrcMnt].phys;
  endfunction

  function automatic int row_of(int src);
    if (src == SrcRead) return int'(host_rd_row);
    if (src == SrcWrite) return int'(host_wr_row);
    if (mnt_req[src-SrcMnt].phys) return int'(mnt_req[src-SrcMnt].row);
    return int'(mnt_req[src-SrcMnt].row[RowW-1:0]);
  endfunction

  // In-flight entry for the row in this cycle
  function automatic bit wif_hit(int row, longint now);
    for (int i = 0; i < WifDepth; i++)
    if (wif[i].valid && wif[i].row == row && now < wif[i].free_cycle) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int wif_used(longint now);
    int used;
    used = 0;
    for (int i = 0; i < WifDepth; i++) if (wif[i].valid && now < wif[i].free_cycle) used++;
    return used;
  endfunction

  function automatic bit owner_closes();
    return seq_valid && mnt_close[seq_owner-SrcMnt];
  endfunction

  function automatic bit takes_lock(int src);
    if (src < SrcMnt || src >= SrcBack) return 1'b0;
    return mnt_req[src-SrcMnt].first && mnt_req[src-SrcMnt].lock && !mnt_req[src-SrcMnt].phys;
  endfunction

  // A lock request off the repair path lets host beats to its row go first
  function automatic bit waits_for_host(int src);
    return takes_lock(src) && !mnt_req[src-SrcMnt].repair && !mnt_req[src-SrcMnt].chain;
  endfunction

  function automatic bit opens_seq(int src);
    if (src < SrcMnt || src >= SrcBack) return 1'b0;
    return mnt_req[src-SrcMnt].first && !mnt_req[src-SrcMnt].last;
  endfunction

  // Chain continuation: from the owner in its close cycle, or from the
  // source whose sequence ended last while none has opened since
  function automatic bit chain_in_close(int src);
    if (src < SrcMnt || src >= SrcBack) return 1'b0;
    return seq_valid && seq_owner == src && owner_closes() && mnt_req[src-SrcMnt].first
        && mnt_req[src-SrcMnt].chain;
  endfunction

  function automatic bit is_chain(int src);
    if (src < SrcMnt || src >= SrcBack) return 1'b0;
    if (chain_in_close(src)) return 1'b1;
    return mnt_req[src-SrcMnt].first && mnt_req[src-SrcMnt].chain && !seq_valid && chain_live
        && chain_src == src;
  endfunction

  function automatic bit is_repair_start(int src);
    if (src < SrcMnt || src >= SrcBack) return 1'b0;
    return mnt_req[src-SrcMnt].first && mnt_req[src-SrcMnt].repair && !is_chain(src);
  endfunction

  // A waiting chain continuation or repair start keeps lower classes from
  // opening a sequence
  function automatic bit reserved_by_other(int src);
    if (!opens_seq(src) || is_chain(src)) return 1'b0;
    for (int other = SrcMnt; other < NumReq; other++) begin
      if (other == src || !offered(other)) continue;
      if (is_chain(other)) return 1'b1;
      if (!is_repair_start(src) && is_repair_start(other)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit partial_write();
    return host_wr_strb != '1;
  endfunction

  function automatic bit lock_aged(int src);
    return lock_wait[src-SrcMnt] >= LockAgeLimit;
  endfunction

  // A host beat to the row of src is offered. With held_only set, only a
  // beat that was refused in the last cycle counts.
  function automatic bit host_on_row(int src, bit held_only);
    int row;
    row = row_of(src);
    return (host_rd_valid && (!held_only || rd_held_over) && int'(host_rd_row) == row)
        || (host_wr_valid && (!held_only || wr_held_over) && int'(host_wr_row) == row);
  endfunction

  function automatic bit eligible(int src, longint now, bit held_only);
    int       row;
    mnt_req_t req;
    if (!offered(src)) return 1'b0;
    row = row_of(src);
    if (src >= SrcMnt) begin
      req = mnt_req[src-SrcMnt];
      if (req.first && seq_valid && !chain_in_close(src)) return 1'b0;
      if ((req.first && !req.last || is_chain(src)) && (rd_waiter || wr_waiter)) return 1'b0;
      if (reserved_by_other(src)) return 1'b0;
      if (chain_in_close(src) && host_wr_valid && lock_held && held_row == int'(host_wr_row))
        return 1'b0;
      if (req.phys) return 1'b1;
      if (waits_for_host(src) && !lock_aged(src) && host_on_row(src, held_only)) return 1'b0;
      if (lock_held && lock_owner != src && held_row == row) return 1'b0;
      if (takes_lock(src) && wif_used(now) >= WifDepth) return 1'b0;
    end else begin
      // A host read may use the word in the cycle of the owner's close
      if (lock_held && held_row == row && !(src == SrcRead && owner_closes())) return 1'b0;
    end
    if (wif_hit(row, now)) return 1'b0;
    if (src == SrcWrite && partial_write() && wif_used(now) >= WifDepth) return 1'b0;
    // The last entry is kept for a held partial write while a lock is held
    if (src == SrcWrite && partial_write() && lock_held && !wr_waiter
        && wif_used(now) == WifDepth - 1)
      return 1'b0;
    // Only a held partial write takes an entry while a repair start or a
    // chain continuation is offered
    if (src == SrcWrite && partial_write() && !wr_waiter && path_offered()) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit path_offered();
    for (int src = SrcMnt; src < SrcBack; src++) begin
      if (offered(src) && (is_chain(src) || is_repair_start(src))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit held_beat(int src);
    return (src == SrcRead && rd_waiter) || (src == SrcWrite && wr_waiter);
  endfunction

  // Priority levels: 1 owner step, 2 held beat, 3 chain continuation, 4
  // write-back, 5 repair start, 6 aged maintenance, 7 host beat, 8 other
  // maintenance
  localparam int LvlStep = 1;
  localparam int LvlHeld = 2;
  localparam int LvlChain = 3;
  localparam int LvlBack = 4;
  localparam int LvlRepair = 5;
  localparam int LvlAged = 6;
  localparam int LvlHost = 7;
  localparam int LvlOther = 8;

  function automatic int level_of(int src);
    if (src == SrcBack) return LvlBack;
    if (src < SrcMnt) return held_beat(src) ? LvlHeld : LvlHost;
    if (seq_valid && seq_owner == src && !mnt_req[src-SrcMnt].first) return LvlStep;
    if (is_chain(src)) return LvlChain;
    if (is_repair_start(src)) return LvlRepair;
    if (mnt_age[src-SrcMnt] >= AgeLimit && !(seq_valid && seq_owner == src)) return LvlAged;
    return LvlOther;
  endfunction

  // A locked owner makes no access from slot 11, so it does not claim there
  function automatic bit owner_late(longint now);
    return lock_held && now - seq_start >= MaxSeqLen - 1;
  endfunction

  // Maintenance above the host claims the slot unless it is a first request
  // behind an open sequence, a held beat or a waiting request of a higher
  // class, or it waited in the last cycle and is still blocked. Still blocked
  // is judged without host beats offered for the first time in this cycle.
  function automatic bit claims(int src, longint now);
    mnt_req_t req;
    int       level;
    if (src < SrcMnt || src >= SrcBack || !offered(src)) return 1'b0;
    level = level_of(src);
    if (level != LvlStep && level != LvlChain && level != LvlRepair && level != LvlAged)
      return 1'b0;
    if (level == LvlStep && owner_late(now)) return 1'b0;
    req = mnt_req[src-SrcMnt];
    if (req.first && seq_valid && !chain_in_close(src)) return 1'b0;
    if ((req.first && !req.last || is_chain(src)) && (rd_waiter || wr_waiter)) return 1'b0;
    if (reserved_by_other(src)) return 1'b0;
    if (chain_in_close(src) && host_wr_valid && lock_held && held_row == int'(host_wr_row))
      return 1'b0;
    if (takes_lock(src) && wif_used(now) >= WifDepth) return 1'b0;
    if (mnt_waited[src-SrcMnt] && !eligible(src, now, 1'b1)) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Cycle checks
  // ==========================================================================

  function automatic string names_of(bit set[SrcBack+1]);
    string names;
    names = "";
    for (int src = 0; src <= SrcBack; src++) if (set[src]) names = {names, " ", source_name(src)};
    return names == "" ? " none" : names;
  endfunction

  // Accesses that may pass L in this cycle, by the rule of the priority table
  function automatic void expected_grants(longint now, bit elig[SrcBack+1],
                                          output bit allowed[SrcBack+1], output string rule,
                                          output bit general_rr);
    bit claim[SrcBack+1];
    bit owner_claims;
    bit any_claims;
    bit ok_at[LvlOther+1];
    bit claims_at[LvlOther+1];
    int owner;

    foreach (allowed[i]) allowed[i] = 1'b0;
    foreach (ok_at[i]) begin
      ok_at[i] = 1'b0;
      claims_at[i] = 1'b0;
    end
    for (int src = 0; src <= SrcBack; src++) claim[src] = claims(src, now);
    owner = seq_valid ? seq_owner : SrcNone;
    owner_claims = owner != SrcNone && claim[owner];
    any_claims = 1'b0;
    for (int src = SrcMnt; src < NumReq; src++) begin
      if (!claim[src]) continue;
      any_claims = 1'b1;
      claims_at[level_of(src)] = 1'b1;
      if (elig[src]) ok_at[level_of(src)] = 1'b1;
    end
    for (int level = 0; level <= LvlOther; level++)
    if (claims_at[level] && !ok_at[level]) begin
      count_stale_claim++;
      break;
    end
    general_rr = 1'b0;

    if (ok_at[LvlStep]) begin
      allowed[owner] = 1'b1;
      rule = "sequence step";
    end else if (!owner_claims && rd_waiter && elig[SrcRead]) begin
      allowed[SrcRead] = 1'b1;
      rule = "held read";
    end else if (!owner_claims && wr_waiter && elig[SrcWrite]) begin
      allowed[SrcWrite] = 1'b1;
      rule = "held write";
    end else if (ok_at[LvlChain]) begin
      for (int src = SrcMnt; src < NumReq; src++)
      if (claim[src] && elig[src] && level_of(src) == LvlChain) allowed[src] = 1'b1;
      rule = "chain continuation";
    end else if (elig[SrcBack]) begin
      allowed[SrcBack] = 1'b1;
      rule = "write-back";
    end else if (ok_at[LvlRepair] || ok_at[LvlAged]) begin
      int level;
      level = ok_at[LvlRepair] ? LvlRepair : LvlAged;
      for (int src = SrcMnt; src < NumReq; src++)
      if (claim[src] && elig[src] && level_of(src) == level) allowed[src] = 1'b1;
      rule = level == LvlRepair ? "repair start" : "aged maintenance";
    end else if (!any_claims && (elig[SrcRead] || elig[SrcWrite])) begin
      allowed[SrcRead] = elig[SrcRead];
      allowed[SrcWrite] = elig[SrcWrite];
      rule = "host beat";
    end else begin
      // A blocked claim holds the host off, and any maintenance may take the slot
      for (int src = SrcMnt; src < NumReq; src++) allowed[src] = elig[src];
      general_rr = 1'b1;
      rule = any_claims ? "round robin behind a blocked claim" : "round robin";
    end
  endfunction

  function automatic void check_grant(longint now, int grant, bit elig[SrcBack+1]);
    bit    allowed   [SrcBack+1];
    bit    any;
    bit    both_host;
    bit    host_ready;
    bit    general_rr;
    string rule;

    if (grant != SrcNone && !elig[grant])
      error($sformatf(
            "%s passed L while it had to wait (row %0d)",
            source_name(
                grant
            ),
            grant == SrcBack ? -1 : row_of(
                grant
            )
            ));

    expected_grants(now, elig, allowed, rule, general_rr);
    any = 1'b0;
    foreach (allowed[i]) any |= allowed[i];
    if (grant == SrcNone && any)
      error($sformatf("idle L slot, expected%s (%s)", names_of(allowed), rule));
    else if (grant != SrcNone && elig[grant] && !allowed[grant])
      error($sformatf(
            "%s (priority %0d) passed L, expected%s (%s)",
            source_name(
                grant
            ),
            level_of(
                grant
            ),
            names_of(
                allowed
            ),
            rule
            ));

    host_ready = elig[SrcRead] || elig[SrcWrite];
    if (host_ready && grant >= SrcMnt && grant < SrcBack && level_of(grant) == LvlOther)
      count_low_over_host++;

    // Host alternation when both want the bank
    both_host = elig[SrcRead] && elig[SrcWrite] && !rd_waiter && !wr_waiter;
    if (both_host && (grant == SrcRead || grant == SrcWrite)) begin
      if (last_both_host && last_host_grant == grant)
        error($sformatf("%s won twice in a row over the other host beat", source_name(grant)));
      last_both_host  = 1'b1;
      last_host_grant = grant;
    end else begin
      last_both_host = 1'b0;
    end

    // Round robin among plain maintenance requests. Whether grants at other
    // priorities move the pointer is left open, so only two round-robin
    // grants to one source with no other maintenance grant between them are
    // checked.
    for (int s = 0; s < NumMntSrc; s++) begin
      if (!elig[SrcMnt+s] || grant == SrcMnt + s) rr_eligible_since[s] = -1;
      else if (rr_eligible_since[s] < 0) rr_eligible_since[s] = now;
    end
    if (grant >= SrcMnt && grant < SrcBack) begin
      int s;
      s = grant - SrcMnt;
      if (general_rr && last_mnt_grant == s) begin
        for (int other = 0; other < NumMntSrc; other++) begin
          if (other == s || rr_last_grant[s] < 0 || rr_eligible_since[other] < 0) continue;
          if (rr_eligible_since[other] <= rr_last_grant[s])
            error($sformatf("round robin gave maintenance %0d two slots while %0d waited", s, other
                  ));
        end
      end
      rr_last_grant[s] = now;
      last_mnt_grant   = s;
    end
  endfunction

  // Array pins in the L slot of the granted access
  function automatic void check_array(int grant, longint now);
    int    phys;
    code_t expected;
    if (grant == SrcNone) begin
      if (sram_req && sram_we)
        error($sformatf("array write to row %0d with no access in L", sram_addr));
      return;
    end
    if (grant == SrcBack) return;
    if (logical(grant) && int'(lookup_row) != row_of(grant))
      error($sformatf(
            "%s lookup row %0d, expected %0d", source_name(grant), lookup_row, row_of(grant)));
    phys = logical(grant) ? phys_of(row_of(grant)) : row_of(grant);
    if (grant == SrcRead || (grant == SrcWrite && host_wr_strb != '1)
        || (grant >= SrcMnt && !mnt_req[grant-SrcMnt].write)) begin
      if (!sram_req || sram_we || int'(sram_addr) != phys)
        error($sformatf(
              "%s: array req=%0d we=%0d row=%0d, expected a read of row %0d",
              source_name(
                  grant
              ),
              sram_req,
              sram_we,
              sram_addr,
              phys
              ));
      return;
    end
    if (grant == SrcWrite) expected = hsiao_encode(host_wr_data);
    else expected = mnt_req[grant-SrcMnt].wdata;
    if (grant >= SrcMnt && mnt_req[grant-SrcMnt].cond && !(watch_armed && watch_row == row_of(
            grant
        ))) begin
      if (sram_req && sram_we)
        error($sformatf("%s: dropped conditional write reached the array", source_name(grant)));
      return;
    end
    if (!sram_req || !sram_we || int'(sram_addr) != phys || sram_wdata !== expected)
      error($sformatf(
            "%s: array req=%0d we=%0d row=%0d data=%018h, expected a write of %018h to row %0d",
            source_name(
                grant
            ),
            sram_req,
            sram_we,
            sram_addr,
            sram_wdata,
            expected,
            phys
            ));
  endfunction

  // Model state after the access in L
  function automatic void apply_grant(int grant, longint now);
    bit       path;
    result_t  item;
    mnt_req_t req;
    int       row;
    int       phys;
    int       free;
    if (grant == SrcNone) return;
    count_grant[grant]++;
    progress_cycle = now;

    if (grant == SrcBack) begin
      write_back_t back;
      back = write_backs.pop_front();
      wif[back.entry].valid = 1'b0;
      return;
    end

    row = row_of(grant);
    phys = logical(grant) ? phys_of(row) : row;
    item.due = now + 3;
    item.src = grant;
    item.row = row;
    item.phys = phys;
    item.raw = cell_read(phys);
    item.result = decode_row(phys, item.raw);
    item.detect = detect_only;
    item.dropped = 1'b0;
    item.entry = -1;

    if (grant == SrcRead) begin
      item.kind = KindHostRead;
      pending_results.push_back(item);
      return;
    end

    if (grant == SrcWrite) begin
      if (watch_armed && watch_row == row) watch_armed = 1'b0;
      if (host_wr_strb == '1) return;
      free = -1;
      for (int i = WifDepth - 1; i >= 0; i--)
      if (!wif[i].valid || now >= wif[i].free_cycle) free = i;
      if (free < 0) begin
        error("model table overflow");
        return;
      end
      wif[free].valid = 1'b1;
      wif[free].row = row;
      wif[free].free_cycle = 64'h7FFF_FFFF_FFFF;
      item.kind = KindRmwRead;
      item.tag = int'(host_wr_tag);
      item.data = host_wr_data;
      item.strb = host_wr_strb;
      item.entry = free;
      pending_results.push_back(item);
      return;
    end

    // Maintenance. One chain continuation follows each sequence.
    req = mnt_req[grant-SrcMnt];
    path = is_chain(grant) || is_repair_start(grant);
    if (is_chain(grant)) chain_live = 1'b0;
    if (req.first && !req.last) begin
      seq_path   = path;
      seq_valid  = 1'b1;
      seq_owner  = grant;
      seq_start  = now;
      chain_live = 1'b0;
    end
    if (req.first && req.lock && !req.phys) begin
      lock_held  = 1'b1;
      lock_owner = grant;
      held_row   = row;
      lock_taken = now;
      if (watch_armed && watch_row == row) watch_armed = 1'b0;
    end
    if (req.last) begin
      if (seq_valid && seq_owner == grant) begin
        seq_valid  = 1'b0;
        chain_live = 1'b1;
        chain_src  = grant;
      end
      if (lock_held && lock_owner == grant) lock_held = 1'b0;
    end
    if (req.write) begin
      item.kind = KindMntWrite;
      if (req.cond && !(watch_armed && watch_row == row)) item.dropped = 1'b1;
      if (req.cond) watch_armed = 1'b0;
      if (item.dropped) count_dropped++;
    end else begin
      item.kind = KindMntRead;
      if (req.watch && !req.phys) begin
        watch_armed = 1'b1;
        watch_row   = row;
      end
    end
    pending_results.push_back(item);
  endfunction

  // Results in C
  function automatic void check_results(longint now);
    result_t item;
    bit      want_host;
    bit      want_rmw;
    bit      want_mnt;
    bit      want_event;
    bit      maint_read;
    result_t host_item;
    result_t rmw_item;
    result_t mnt_item;
    want_host  = 0;
    want_rmw   = 0;
    want_mnt   = 0;
    want_event = 0;
    maint_read = 0;
    while (pending_results.size() > 0 && pending_results[0].due == now) begin
      item = pending_results.pop_front();
      case (item.kind)
        KindHostRead: begin
          want_host = 1;
          host_item = item;
        end
        KindRmwRead: begin
          want_rmw = 1;
          rmw_item = item;
        end
        default: begin
          want_mnt   = 1;
          mnt_item   = item;
          maint_read = item.kind == KindMntRead;
        end
      endcase
    end

    if (host_rsp_valid !== want_host)
      error($sformatf("host_rsp_valid %0d, expected %0d", host_rsp_valid, want_host));
    if (rmw_rsp_valid !== want_rmw)
      error($sformatf("rmw_rsp_valid %0d, expected %0d", rmw_rsp_valid, want_rmw));
    if (mnt_rsp_valid !== want_mnt)
      error($sformatf("mnt_rsp_valid %0d, expected %0d", mnt_rsp_valid, want_mnt));

    if (want_host && host_rsp_valid) begin
      bit    fail;
      data_t data;
      fail = host_item.result.status == StUncorr
          || (host_item.detect && host_item.result.status != StClean);
      data = fail ? '0 : host_item.result.code[63:0];
      count_status(host_item.result.status);
      if (host_rsp.error !== fail || host_rsp.data !== data
          || host_rsp.status !== ecc_status_e'(host_item.result.status))
        error($sformatf(
              "host read row %0d (phys %0d, raw %018h, detect %0d): data=%016h status=%0d error=%0d, expected data=%016h status=%0d error=%0d",
              host_item.row,
              host_item.phys,
              host_item.raw,
              host_item.detect,
              host_rsp.data,
              host_rsp.status,
              host_rsp.error,
              data,
              host_item.result.status,
              fail
              ));
      if (host_item.result.status != StClean) begin
        want_event = 1;
        check_event(EvHostRead, host_item);
      end
    end

    if (want_rmw && rmw_rsp_valid) begin
      bit          fail;
      data_t       merged;
      write_back_t back;
      fail = rmw_item.result.status == StUncorr
          || (rmw_item.detect && rmw_item.result.status != StClean);
      count_status(rmw_item.result.status);
      if (rmw_rsp.error !== fail || int'(rmw_rsp.tag) != rmw_item.tag)
        error($sformatf(
              "RMW row %0d tag %0d: rsp tag=%0d error=%0d, expected error=%0d",
              rmw_item.row,
              rmw_item.tag,
              rmw_rsp.tag,
              rmw_rsp.error,
              fail
              ));
      if (rmw_item.result.status != StClean) begin
        want_event = 1;
        check_event(EvHostRmw, rmw_item);
      end
      if (fail) begin
        // The write-back is dropped and the entry frees two cycles after C
        wif[rmw_item.entry].free_cycle = now + 2;
      end else begin
        merged = rmw_item.result.code[63:0];
        for (int lane = 0; lane < 8; lane++)
        if (rmw_item.strb[lane]) merged[lane*8+:8] = rmw_item.data[lane*8+:8];
        back.row   = rmw_item.row;
        back.entry = rmw_item.entry;
        back.wdata = hsiao_encode(merged);
        back.ready = now + 1;
        write_backs.push_back(back);
      end
    end

    if (want_mnt && mnt_rsp_valid) begin
      if (mnt_rsp.src !== mnt_src_e'(mnt_item.src - SrcMnt))
        error($sformatf("mnt_rsp src %0d, expected %0d", mnt_rsp.src, mnt_item.src - SrcMnt));
      if (mnt_item.kind == KindMntWrite) begin
        if (mnt_rsp.dropped !== mnt_item.dropped)
          error($sformatf(
                "maintenance %0d write row %0d: dropped=%0d, expected %0d",
                mnt_item.src - SrcMnt,
                mnt_item.row,
                mnt_rsp.dropped,
                mnt_item.dropped
                ));
      end else begin
        code_t fixed;
        fixed = mnt_item.result.status == StUncorr ? mnt_item.raw : mnt_item.result.code;
        count_status(mnt_item.result.status);
        if (int'(mnt_rsp.row) != mnt_item.phys || mnt_rsp.raw !== mnt_item.raw
            || mnt_rsp.fixed !== fixed || mnt_rsp.syndrome !== hsiao_syndrome(
                mnt_item.raw
            ) || mnt_rsp.status !== ecc_status_e'(mnt_item.result.status) ||
                (mnt_item.result.status == StCorrected &&
                 int'(mnt_rsp.bitpos) != mnt_item.result.bitpos))
          error($sformatf(
                "maintenance %0d read phys %0d: row=%0d raw=%018h fixed=%018h syn=%02h status=%0d bit=%0d, expected raw=%018h fixed=%018h syn=%02h status=%0d bit=%0d",
                mnt_item.src - SrcMnt,
                mnt_item.phys,
                mnt_rsp.row,
                mnt_rsp.raw,
                mnt_rsp.fixed,
                mnt_rsp.syndrome,
                mnt_rsp.status,
                mnt_rsp.bitpos,
                mnt_item.raw,
                fixed,
                hsiao_syndrome(
                    mnt_item.raw
                ),
                mnt_item.result.status,
                mnt_item.result.bitpos
                ));
      end
    end

    // Events: host and RMW reads must report, maintenance reads may
    if (want_event && !event_valid) error("no event for a host read that was not clean");
    if (!want_event && event_valid) begin
      if (!maint_read || event_out.origin != EvMaint)
        error($sformatf("unexpected event origin %0d row %0d", event_out.origin, event_out.row));
    end
  endfunction

  function automatic void count_status(logic [1:0] status);
    if (status == StCorrected) count_corrected++;
    if (status == StPair) count_pair++;
    if (status == StUncorr) count_uncorr++;
  endfunction

  function automatic void check_event(ev_origin_e origin, result_t item);
    if (!event_valid) return;
    if (event_out.origin !== origin || int'(event_out.row) != item.row
        || int'(event_out.phys) != item.phys
        || event_out.status !== ecc_status_e'(item.result.status)
        || event_out.syndrome !== hsiao_syndrome(
            item.raw
        ) || (item.result.status == StCorrected && int'(event_out.bitpos) != item.result.bitpos))
      error($sformatf(
            "event origin=%0d row=%0d phys=%0d status=%0d syn=%02h bit=%0d, expected origin=%0d row=%0d phys=%0d status=%0d syn=%02h bit=%0d",
            event_out.origin,
            event_out.row,
            event_out.phys,
            event_out.status,
            event_out.syndrome,
            event_out.bitpos,
            origin,
            item.row,
            item.phys,
            item.result.status,
            hsiao_syndrome(
                item.raw
            ),
            item.result.bitpos
            ));
  endfunction

  // Status outputs follow the model one cycle after the L slot
  bit model_lock_q;
  int model_lock_row_q;
  bit model_seq_q;

  function automatic void check_status_outputs();
    if (lock_valid !== model_lock_q || (model_lock_q && int'(lock_row) != model_lock_row_q))
      error($sformatf(
            "lock_valid=%0d row=%0d, expected %0d row %0d",
            lock_valid,
            lock_row,
            model_lock_q,
            model_lock_row_q
            ));
    if (seq_open !== model_seq_q)
      error($sformatf("seq_open=%0d, expected %0d", seq_open, model_seq_q));
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================

  code_t read_data_q;

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > CycleBudget) finish_test($sformatf("watchdog after %0d cycles", cycle));
    if (!rst_ni) begin
      if (host_rd_ready || host_wr_ready || mnt_ready != 0 || host_rsp_valid || rmw_rsp_valid
          || mnt_rsp_valid || event_valid || sram_req)
        error($sformatf(
              "in reset: rd_ready=%0d wr_ready=%0d mnt_ready=%b host_rsp=%0d rmw_rsp=%0d mnt_rsp=%0d event=%0d sram_req=%0d we=%0d",
              host_rd_ready,
              host_wr_ready,
              mnt_ready,
              host_rsp_valid,
              rmw_rsp_valid,
              mnt_rsp_valid,
              event_valid,
              sram_req,
              sram_we
              ));
      sram_rdata <= code_t'({rng.next(), rng.next()});
    end else begin
      cycle_checks(cycle);
      drive_cycle(cycle);
    end
  end

  task automatic cycle_checks(longint now);
    int grant;
    int handshakes;
    bit elig[SrcBack+1];

    check_status_outputs();
    check_results(now);
    for (int i = 0; i < WifDepth; i++)
      if (wif[i].valid && now >= wif[i].free_cycle) wif[i].valid = 1'b0;

    // Eligibility before this cycle's updates
    for (int src = 0; src < NumReq; src++) elig[src] = eligible(src, now, 1'b0);
    elig[SrcBack] = write_backs.size() > 0 && write_backs[0].ready <= now;

    // Which access passed L
    grant = SrcNone;
    handshakes = 0;
    if (host_rd_valid && host_rd_ready) begin
      grant = SrcRead;
      handshakes++;
    end
    if (host_wr_valid && host_wr_ready) begin
      grant = SrcWrite;
      handshakes++;
    end
    for (int s = 0; s < NumMntSrc; s++) begin
      if (mnt_valid[s] && mnt_ready[s]) begin
        grant = SrcMnt + s;
        handshakes++;
      end
    end
    if (handshakes > 1) error($sformatf("%0d accesses accepted in one cycle", handshakes));
    if (handshakes == 0 && sram_req && sram_we) begin
      if (write_backs.size() == 0) begin
        error($sformatf("array write of row %0d with no access and no write-back due", sram_addr));
      end else begin
        // Write-backs of different rows may go in any order
        int match;
        grant = SrcBack;
        match = -1;
        foreach (write_backs[i])
        if (match < 0 && write_backs[i].ready <= now && int'(sram_addr) == phys_of(
                write_backs[i].row
            ))
          match = i;
        if (match < 0) begin
          error($sformatf(
                "write-back to row %0d, none due there (first due row %0d)",
                sram_addr,
                phys_of(
                    write_backs[0].row
                )
                ));
        end else begin
          if (sram_wdata !== write_backs[match].wdata)
            error($sformatf(
                  "write-back row %0d data %018h, expected %018h",
                  sram_addr,
                  sram_wdata,
                  write_backs[match].wdata
                  ));
          if (match != 0) begin
            write_back_t back;
            back = write_backs[match];
            write_backs.delete(match);
            write_backs.push_front(back);
          end
        end
      end
    end

    // Counters of waits
    if (host_wr_valid && !host_wr_ready && host_wr_strb != '1 && wif_used(now) >= WifDepth)
      count_full_wait++;
    if (host_rd_valid && !host_rd_ready && lock_held && held_row == int'(host_rd_row))
      count_lock_wait++;
    if (host_wr_valid && !host_wr_ready && lock_held && held_row == int'(host_wr_row))
      count_lock_wait++;
    if (grant >= SrcMnt && grant < SrcBack && level_of(grant) inside {LvlRepair, LvlAged})
      count_aged++;

    if (verbose) trace_cycle(now, grant, elig);
    check_grant(now, grant, elig);
    check_array(grant, now);

    // Array model
    if (sram_req && !sram_we) read_data_q = cell_read(int'(sram_addr));
    else read_data_q = code_t'({rng.next(), rng.next()});

    update_held(grant);
    update_lock_requests(now, grant);
    note_chain(grant, now);
    note_repair(grant, now);
    if (grant >= SrcMnt && grant < SrcBack && mnt_req[grant-SrcMnt].chain && !is_chain(grant))
      count_stray_chain++;
    if (chain_in_close(grant)) begin
      // The close ends the old sequence, and the chain opens the next one
      apply_close();
      apply_grant(grant, now);
    end else begin
      apply_grant(grant, now);
      apply_close();
    end
    if (sram_req && sram_we) cell_write(int'(sram_addr), sram_wdata);

    // Ages of waiting maintenance requests, and who waited for the claims
    for (int s = 0; s < NumMntSrc; s++) begin
      if (mnt_valid[s] && !(grant == SrcMnt + s)) mnt_age[s]++;
      else mnt_age[s] = 0;
      mnt_waited[s] = mnt_valid[s] && grant != SrcMnt + s;
    end
    rd_held_over = host_rd_valid && grant != SrcRead;
    wr_held_over = host_wr_valid && grant != SrcWrite;

    // Fault table full pulse, in the set cycle or the next
    if (fault_full) begin
      fault_full_seen++;
      if (fault_full_expect < 0 || now > fault_full_expect + 1)
        error("fault_full pulse without a refused set");
    end
    if (fault_full_expect >= 0 && now == fault_full_expect + 1) begin
      if (fault_full_seen != 1)
        error($sformatf("refused fault set gave %0d full pulses", fault_full_seen));
      fault_full_expect = -1;
    end

    model_lock_q = lock_held;
    model_lock_row_q = held_row;
    model_seq_q = seq_valid;

    if (seq_valid && now - seq_start > MaxSeqLen) error("model sequence longer than the limit");
  endtask

  function automatic void trace_cycle(longint now, int grant, bit elig[SrcBack+1]);
    string line;
    line = $sformatf(
        "TRACE %0d grant=%s seq=%0d/%0d lock=%0d/%0d close=%b held=%0d%0d watch=%0d/%0d dut_lock=%0d/%0d dut_seq=%0d wif:",
        now,
        source_name(
            grant
        ),
        seq_valid,
        seq_owner - SrcMnt,
        lock_held,
        held_row,
        mnt_close,
        rd_waiter,
        wr_waiter,
        watch_armed,
        watch_row,
        lock_valid,
        lock_row,
        seq_open
    );
    for (int i = 0; i < WifDepth; i++)
    if (wif[i].valid && now < wif[i].free_cycle) line = {line, $sformatf(" %0d", wif[i].row)};
    if (host_wr_valid) line = {line, $sformatf(" wstrb=%02h", host_wr_strb)};
    for (int src = 0; src <= SrcBack; src++) begin
      if (src < NumReq && !offered(src)) continue;
      if (src == SrcBack && write_backs.size() == 0) continue;
      line = {line, $sformatf(" | %s", source_name(src))};
      if (src < NumReq) line = {line, $sformatf(" row=%0d", row_of(src))};
      if (src >= SrcMnt && src < NumReq)
        line = {
          line,
          $sformatf(
              " f%0d l%0d k%0d w%0d p%0d r%0d age=%0d lock_wait=%0d claim=%0d",
              mnt_req[src-SrcMnt].first,
              mnt_req[src-SrcMnt].last,
              mnt_req[src-SrcMnt].lock,
              mnt_req[src-SrcMnt].write,
              mnt_req[src-SrcMnt].phys,
              mnt_req[src-SrcMnt].repair,
              mnt_age[src-SrcMnt],
              lock_wait[src-SrcMnt],
              claims(
                  src, now
              )
          )
        };
      line = {line, $sformatf(" elig=%0d lvl=%0d", elig[src], level_of(src))};
    end
    $display("%s", line);
  endfunction

  // A held beat passes within HoldLimit cycles of the first cycle it waited
  function automatic void note_held(int held, string port);
    if (held > host_lock_wait_max) host_lock_wait_max = held;
    if (held == HoldLimit) count_held_limit++;
    if (held > HoldLimit)
      error($sformatf("host %s held %0d cycles on a locked row, limit %0d", port, held, HoldLimit));
  endfunction

  function automatic void update_held(int grant);
    bit closes;
    bit new_lock;
    int new_row;
    closes   = owner_closes();
    new_lock = 1'b0;
    new_row  = -1;
    if (takes_lock(grant) && !mnt_req[grant-SrcMnt].last
        && (!mnt_close[grant-SrcMnt] || chain_in_close(grant))) begin
      new_lock = 1'b1;
      new_row  = row_of(grant);
    end

    if (!host_rd_valid) begin
      rd_waiter = 1'b0;
      rd_held   = 0;
    end else if (grant == SrcRead) begin
      if (rd_waiter) begin
        note_held(rd_held, "read");
        if (closes) count_close_pass++;
      end
      rd_waiter = 1'b0;
      rd_held   = 0;
    end else begin
      if ((lock_held && held_row == int'(host_rd_row) && !closes)
          || (new_lock && new_row == int'(host_rd_row)))
        rd_waiter = 1'b1;
      if (rd_waiter) rd_held++;
    end

    if (!host_wr_valid) begin
      wr_waiter = 1'b0;
      wr_held   = 0;
    end else if (grant == SrcWrite) begin
      if (wr_waiter) note_held(wr_held, "write");
      wr_waiter = 1'b0;
      wr_held   = 0;
    end else begin
      if ((lock_held && held_row == int'(host_wr_row)) || (new_lock && new_row == int'(host_wr_row)))
        wr_waiter = 1'b1;
      if (wr_waiter) wr_held++;
    end

    if (rd_waiter && wr_waiter) count_two_held++;
  endfunction

  // Cycles a lock request has waited on host beats to its row
  function automatic void update_lock_requests(longint now, int grant);
    for (int s = 0; s < NumMntSrc; s++) begin
      bit path_ahead;
      if (!mnt_valid[s] || !takes_lock(SrcMnt + s)) begin
        lock_wait[s] = 0;
        lock_req_since[s] = -1;
        lock_behind_path[s] = 0;
        continue;
      end
      if (lock_req_since[s] < 0) lock_req_since[s] = now;
      path_ahead = seq_valid && seq_path && seq_owner != SrcMnt + s;
      for (int other = SrcMnt; other < NumReq; other++)
      if (other != SrcMnt + s && offered(other) && (is_chain(other) || is_repair_start(other)))
        path_ahead = 1'b1;
      if (path_ahead && waits_for_host(SrcMnt + s)) lock_behind_path[s]++;
      if (grant == SrcMnt + s) begin
        if (!waits_for_host(grant)) begin
          if (host_on_row(grant, 1'b0)) count_repair_lock++;
          if (now - lock_req_since[s] > repair_lock_wait_max)
            repair_lock_wait_max = int'(now - lock_req_since[s]);
        end else if (host_on_row(grant, 1'b0)) begin
          count_aged_lock++;
        end
        if (now - lock_req_since[s] - lock_behind_path[s] > lock_req_wait_max)
          lock_req_wait_max = int'(now - lock_req_since[s] - lock_behind_path[s]);
        lock_wait[s] = 0;
        lock_req_since[s] = -1;
        lock_behind_path[s] = 0;
        continue;
      end
      if (waits_for_host(SrcMnt + s) && !lock_aged(SrcMnt + s) && host_on_row(SrcMnt + s, 1'b0))
        lock_wait[s]++;
    end
  endfunction

  // A close takes effect after the access of its cycle
  function automatic void apply_close();
    if (owner_closes()) begin
      seq_valid  = 1'b0;
      lock_held  = 1'b0;
      chain_live = 1'b1;
      chain_src  = seq_owner;
    end
  endfunction

  // Chain continuations: cycles waited from the end of the sequence before,
  // and the cycles of that wait spent on the in-flight write table
  longint chain_offer;
  int     chain_entry_wait;
  int     chain_wait_max;
  int     chain_gap_max;
  int     count_chain;
  int     count_chain_in_close;

  // Repair starts: cycles waited from the first offer, or from the last grant
  // of another source's chain continuation or repair start
  longint repair_since[NumMntSrc];
  int     repair_wait_max;
  int     count_repair_over_aged;
  int     count_held_limit;

  function automatic void note_repair(int grant, longint now);
    bit path_grant;
    path_grant = grant >= SrcMnt && grant < SrcBack && (is_chain(grant) || is_repair_start(grant));
    if (path_grant && is_repair_start(grant)) begin
      for (int other = SrcMnt; other < NumReq; other++)
      if (other != grant && offered(other) && level_of(other) == LvlAged) count_repair_over_aged++;
    end
    for (int s = 0; s < NumMntSrc; s++) begin
      if (!offered(SrcMnt + s) || !is_repair_start(SrcMnt + s)) begin
        repair_since[s] = -1;
        continue;
      end
      if (repair_since[s] < 0) repair_since[s] = now;
      if (grant == SrcMnt + s) begin
        if (now - repair_since[s] > repair_wait_max) repair_wait_max = int'(now - repair_since[s]);
        if (now - repair_since[s] > RepairWaitLimit)
          error($sformatf("repair start of %s waited %0d cycles, limit %0d",
                          source_name(SrcMnt + s), now - repair_since[s], RepairWaitLimit));
        repair_since[s] = -1;
      end else if (path_grant) begin
        repair_since[s] = now + 1;
      end
    end
  endfunction

  function automatic void note_chain(int grant, longint now);
    int chain;
    chain = SrcNone;
    for (int src = SrcMnt; src < NumReq; src++) if (offered(src) && is_chain(src)) chain = src;
    if (chain == SrcNone) begin
      chain_offer = -1;
      chain_entry_wait = 0;
      return;
    end
    if (chain_offer < 0) chain_offer = now;
    if (grant != chain) begin
      if (logical(chain) && wif_hit(row_of(chain), now)) chain_entry_wait++;
      else if (takes_lock(chain) && host_wr_valid && int'(host_wr_row) == row_of(chain)
               && partial_write() && wif_used(now) >= WifDepth)
        chain_entry_wait++;
      else if (wr_waiter && host_wr_valid && partial_write() && wif_used(now) >= WifDepth)
        chain_entry_wait++;
      return;
    end
    count_chain++;
    if (chain_in_close(chain)) count_chain_in_close++;
    if (now - chain_offer > chain_wait_max) chain_wait_max = int'(now - chain_offer);
    if (now - chain_offer - chain_entry_wait > chain_gap_max)
      chain_gap_max = int'(now - chain_offer - chain_entry_wait);
    if (now - chain_offer - chain_entry_wait > ChainGapLimit)
      error($sformatf("chain continuation of %s waited %0d cycles besides %0d on the table",
                      source_name(chain), now - chain_offer - chain_entry_wait, chain_entry_wait));
    if (now - chain_offer > ChainWaitLimit)
      error($sformatf("chain continuation of %s waited %0d cycles", source_name(chain),
                      now - chain_offer));
    chain_offer = -1;
    chain_entry_wait = 0;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int hot_set[16];

  function automatic int draw_row();
    if (hot_rows > 0 && rng.chance(hot_pct)) return hot_set[rng.below(hot_rows)];
    return rng.below(HomeRows);
  endfunction

  function automatic code_t draw_code();
    code_t value;
    value = hsiao_encode(rng.next());
    if (rng.chance(5)) value[rng.below(CodeW)] ^= 1'b1;
    return value;
  endfunction

  function automatic mnt_step_t plain_step(bit write, int row);
    mnt_step_t step;
    step.write = write;
    step.phys  = 1'b0;
    step.row   = row;
    step.wdata = draw_code();
    step.first = 1'b1;
    step.last  = 1'b1;
    step.lock  = 1'b0;
    step.watch  = 1'b0;
    step.cond   = 1'b0;
    step.repair = 1'b0;
    step.chain  = 1'b0;
    step.close  = 1'b0;
    step.gap    = rng.below(4);
    return step;
  endfunction

  // One maintenance job for a source: a single access or a short sequence
  function automatic void new_job(int s);
    mnt_step_t step;
    int        row;
    bit        physical;
    row = draw_row();
    physical = rng.chance(phys_pct);

    // Clean slot that ends after its read, and a conditional write that may
    // meet the watch armed on another row
    if (s == int'(MntScrub) && rng.chance(25)) begin
      step = plain_step(rng.chance(50), row);
      step.watch = !step.write;
      step.cond = step.write;
      mnt_script[s].push_back(step);
      return;
    end

    // Scrub slot: watched read, then a conditional write of the word
    if (s == int'(MntScrub) && rng.chance(70)) begin
      step = plain_step(1'b0, row);
      step.watch = 1'b1;
      step.last = rng.chance(50) ? 1'b0 : 1'b1;
      mnt_script[s].push_back(step);
      step = plain_step(1'b1, row);
      step.first = !mnt_script[s][$].last ? 1'b0 : 1'b1;
      step.last = 1'b1;
      step.cond = 1'b1;
      step.gap = rng.below(3);
      mnt_script[s].push_back(step);
      return;
    end

    // Element: first read under the lock, accesses at slots 2 to 9, close at
    // slot 11 after an idle slot, some of them diagnostic
    if (s == int'(MntMarch) && rng.chance(element_pct)) begin
      bit diagnostic;
      diagnostic = diag_pct > 0 && rng.chance(diag_pct);
      push_element(s, row, diagnostic, 1'b0);
      if (diagnostic && chain_pct > 0 && rng.chance(chain_pct)) push_element(s, row, 1'b1, 1'b1);
      return;
    end

    // Repair move, and a second move chained to it
    if (s == int'(MntRemap) && rng.chance(repair_pct)) begin
      push_move(s, row, rng.chance(70), 1'b0);
      if (chain_pct > 0 && rng.chance(chain_pct)) push_move(s, draw_row(), 1'b0, 1'b1);
      return;
    end

    if (!rng.chance(seq_pct)) begin
      step = plain_step(rng.chance(40), row);
      if (physical) begin
        step.phys = 1'b1;
        step.row  = rng.chance(50) ? HomeRows + rng.below(NumSpares) : row;
      end
      step.lock   = rng.chance(lock_pct);
      step.repair = s == int'(MntRemap) && rng.chance(50);
      step.chain  = s == int'(MntRemap) && chain_pct > 0 && rng.chance(chain_pct / 4);
      mnt_script[s].push_back(step);
      return;
    end

    // Sequence on one row within the length limit
    push_sequence(s, row, physical);
  endfunction

  // Element: first read under the lock, accesses at slots 2 to 9, close at
  // slot 11 after an idle slot. A chained element is offered with the close
  // of the one before, or one cycle after it.
  function automatic void push_element(int s, int row, bit diagnostic, bit chained);
    mnt_step_t step;
    begin
      for (int k = 0; k < 9; k++) begin
        step = plain_step(k % 2 == 1, row);
        step.first = k == 0;
        step.last = 1'b0;
        step.lock = 1'b1;
        step.repair = diagnostic;
        step.chain = chained && k == 0;
        if (k > 0) step.gap = k == 1 ? 1 : 0;
        else if (chained) step.gap = rng.chance(70) ? 0 : 1;
        mnt_script[s].push_back(step);
      end
      step = plain_step(1'b0, row);
      step.first = 1'b0;
      step.last = 1'b0;
      step.close = 1'b1;
      step.gap = 1;
      mnt_script[s].push_back(step);
    end
  endfunction

  // Repair move: locked read, then the spare write once the word is known.
  // A chained move is offered right after the write of the one before.
  function automatic void push_move(int s, int row, bit repair, bit chained);
    mnt_step_t step;
    step = plain_step(1'b0, row);
    step.last = 1'b0;
    step.lock = 1'b1;
    step.repair = repair;
    step.chain = chained;
    if (chained) step.gap = 0;
    mnt_script[s].push_back(step);
    step = plain_step(1'b1, HomeRows + (row % NumSpares));
    step.phys = 1'b1;
    step.first = 1'b0;
    step.gap = 2;
    mnt_script[s].push_back(step);
  endfunction

  function automatic void push_sequence(int s, int row, bit physical);
    mnt_step_t step;
    int        steps;
    steps = rng.range(2, 6);
    for (int k = 0; k < steps; k++) begin
      step = plain_step(k > 0 && rng.chance(50), row);
      step.gap = k == 0 ? rng.below(4) : rng.below(2);
      step.first = k == 0;
      step.last = k == steps - 1;
      step.repair = k == 0 && s == int'(MntRemap) && rng.chance(50);
      // A logical sequence takes the lock, so no RMW entry can stall its steps
      if (physical) begin
        step.phys = 1'b1;
        step.row  = HomeRows + (row % NumSpares);
      end else begin
        step.lock = 1'b1;
      end
      mnt_script[s].push_back(step);
    end
  endfunction

  // Request fields with valid low, which the bank must ignore
  function automatic mnt_req_t random_request();
    logic [191:0] bits;
    bits = {rng.next(), rng.next(), rng.next()};
    return bits[$bits(mnt_req_t)-1:0];
  endfunction

  task automatic drive_cycle(longint now);
    // Host read, held until taken
    if (host_rd_valid && host_rd_ready) host_rd_wait = rng.below(host_gap_max + 1);
    if (!(host_rd_valid && !host_rd_ready)) begin
      host_rd_valid <= 1'b0;
      if (scramble_idle) host_rd_row <= row_t'(rng.next());
      if (host_rd_wait > 0) host_rd_wait--;
      else if (!quiet && host_left > 0 && rng.chance(host_rd_pct)) begin
        host_rd_valid <= 1'b1;
        host_rd_row   <= row_t'(draw_row());
        host_left--;
      end
    end

    // Host write
    if (host_wr_valid && host_wr_ready) host_wr_wait = rng.below(host_gap_max + 1);
    if (!(host_wr_valid && !host_wr_ready)) begin
      host_wr_valid <= 1'b0;
      if (scramble_idle) begin
        host_wr_row  <= row_t'(rng.next());
        host_wr_data <= rng.next();
        host_wr_strb <= strb_t'(rng.next());
        host_wr_tag  <= wr_tag_t'(rng.next());
      end
      if (host_wr_wait > 0) host_wr_wait--;
      else if (!quiet && host_left > 0 && rng.chance(host_wr_pct)) begin
        host_wr_valid <= 1'b1;
        host_wr_row   <= row_t'(draw_row());
        host_wr_data  <= rng.next();
        host_wr_strb  <= !rng.chance(partial_pct) ? '1 : rng.chance(5) ? '0 : strb_t'(rng.next());
        host_wr_tag   <= wr_tag_t'(rng.next());
        host_left--;
      end
    end

    // Maintenance sources hold each step until it is taken
    for (int s = 0; s < NumMntSrc; s++) begin
      mnt_close[s] <= 1'b0;
      if (mnt_valid[s] && mnt_ready[s]) begin
        void'(mnt_script[s].pop_front());
        if (mnt_script[s].size() > 0) mnt_wait[s] = mnt_script[s][0].gap;
      end
      if (mnt_valid[s] && !mnt_ready[s]) continue;
      mnt_valid[s] <= 1'b0;
      if (scramble_idle) mnt_req[s] <= random_request();
      if (mnt_script[s].size() == 0 && !quiet && jobs_left > 0 && rng.chance(mnt_pct[s])) begin
        new_job(s);
        jobs_left--;
        mnt_wait[s] = mnt_script[s][0].gap;
      end
      if (mnt_script[s].size() == 0) continue;
      if (mnt_wait[s] > 0) begin
        mnt_wait[s]--;
        continue;
      end
      if (mnt_script[s][0].close) begin
        mnt_close[s] <= 1'b1;
        void'(mnt_script[s].pop_front());
        if (mnt_script[s].size() > 0) mnt_wait[s] = mnt_script[s][0].gap;
        // A first request with no gap is offered with the close
        if (mnt_script[s].size() == 0 || !mnt_script[s][0].first || mnt_wait[s] > 0) continue;
      end
      if (!quiet || !mnt_script[s][0].first) begin
        mnt_step_t step;
        step = mnt_script[s][0];
        mnt_valid[s] <= 1'b1;
        mnt_req[s] <= '{
            write: step.write,
            phys: step.phys,
            row: phys_row_t'(step.row),
            wdata: step.wdata,
            first: step.first,
            last: step.last,
            lock: step.lock,
            watch: step.watch,
            cond: step.cond,
            repair: step.repair,
            chain: step.chain
        };
      end
    end

    // Detect-only and soft flips
    if (rng.chance(detect_toggle_pct)) detect_only <= !detect_only;
    if (rng.below(1000) < flip_pct) begin
      int row;
      row = phys_of(draw_row());
      array_cells[row] = cell_read(row) ^ (code_t'(1) << rng.below(CodeW)) ^
          (rng.chance(25) ? (code_t'(1) << rng.below(CodeW)) : '0);
    end

    sram_rdata <= read_data_q;
    fault_set_valid <= 1'b0;
    fault_clr_valid <= 1'b0;

    if (traffic_pending() && now - progress_cycle > StallLimit)
      finish_test($sformatf("no access passed L for %0d cycles", StallLimit));
  endtask

  function automatic bit pipeline_busy();
    bit busy;
    busy = host_rd_valid || host_wr_valid || mnt_valid != 0 || write_backs.size() > 0
        || pending_results.size() > 0 || seq_valid;
    for (int s = 0; s < NumMntSrc; s++)
    if (mnt_script[s].size() > 0 && !mnt_script[s][0].first) busy = 1'b1;
    return busy;
  endfunction

  function automatic bit traffic_pending();
    bit busy;
    busy = host_rd_valid || host_wr_valid || mnt_valid != 0 || write_backs.size() > 0
        || pending_results.size() > 0;
    for (int s = 0; s < NumMntSrc; s++) if (mnt_script[s].size() > 0) busy = 1'b1;
    return busy;
  endfunction

  // ==========================================================================
  // Fault table operations
  // ==========================================================================

  // Sources pause and the pipeline drains before the table changes.
  task automatic drain();
    quiet = 1'b1;
    while (pipeline_busy()) @(posedge clk_i);
    repeat (2) @(posedge clk_i);
  endtask

  task automatic fault_operation();
    int row;
    int p;
    int q;
    int slot;
    int used;
    bit clear;
    drain();
    clear = rng.chance(30);
    row   = phys_of(hot_rows > 0 ? hot_set[rng.below(hot_rows)] : rng.below(HomeRows));
    @(negedge clk_i);
    if (clear) begin
      fault_clr_valid = 1'b1;
      fault_clr_row   = phys_row_t'(row);
      for (int i = 0; i < FaultDepth; i++)
      if (faults[i].valid && int'(faults[i].row) == row) faults[i].valid = 1'b0;
    end else begin
      p = rng.below(CodeW);
      do q = rng.below(CodeW); while (q == p);
      fault_set_valid = 1'b1;
      fault_set.row = phys_row_t'(row);
      fault_set.bit_p = bitpos_t'(p);
      fault_set.bit_q = bitpos_t'(q);
      slot = -1;
      used = 0;
      for (int i = 0; i < FaultDepth; i++) begin
        if (faults[i].valid) used++;
        if (faults[i].valid && int'(faults[i].row) == row) slot = i;
      end
      if (slot < 0) for (int i = FaultDepth - 1; i >= 0; i--) if (!faults[i].valid) slot = i;
      if (slot < 0) begin
        fault_refused++;
        fault_full_expect = int'(cycle) + 1;
        fault_full_seen   = 0;
      end else begin
        faults[slot].valid = 1'b1;
        faults[slot].row = phys_row_t'(row);
        faults[slot].p = p;
        faults[slot].q = q;
      end
      // Stick both bits opposite to the stored word so reads see the pair
      stuck_mask[row]  = (code_t'(1) << p) | (code_t'(1) << q);
      stuck_value[row] = ~cell_read(row);
      cell_write(row, cell_read(row));
    end
    @(posedge clk_i);
    @(negedge clk_i);
    fault_set_valid = 1'b0;
    fault_clr_valid = 1'b0;
    repeat (2) @(posedge clk_i);
    quiet = 1'b0;
  endtask

  // ==========================================================================
  // Test sequences
  // ==========================================================================

  task automatic set_defaults();
    host_rd_pct = 50;
    host_wr_pct = 50;
    partial_pct = 40;
    for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 10;
    seq_pct = 40;
    lock_pct = 50;
    phys_pct = 15;
    hot_rows = 6;
    hot_pct = 60;
    flip_pct = 20;
    detect_toggle_pct = 0;
    element_pct = 30;
    diag_pct = 0;
    repair_pct = 30;
    chain_pct = 0;
    remap_count = 12;
    scramble_idle = 1'b0;
    host_gap_max = 2;
    fault_ops = 0;
    jobs_left = 300;
    host_left = 1500;
  endtask

  task automatic set_remaps();
    for (int i = 0; i < remap_count; i++) begin
      int row;
      row = i < hot_rows && rng.chance(50) ? hot_set[i] : rng.below(HomeRows);
      if (remap_hit.exists(row)) continue;
      remap_hit[row]   = 1'b1;
      remap_index[row] = rng.below(NumSpares);
    end
  endtask

  task automatic run_traffic();
    while (host_left > 0 || jobs_left > 0) begin
      @(posedge clk_i);
      if (fault_ops > 0 && rng.chance(1)) begin
        fault_operation();
        fault_ops--;
      end
    end
    drain();
    quiet = 1'b0;
  endtask

  // Lock held by a sequence while a host beat waits on its row
  task automatic test_lock();
    for (int n = 0; n < 40; n++) begin
      int        row;
      int        steps;
      mnt_step_t step;
      drain();
      quiet = 1'b0;
      row   = hot_set[rng.below(hot_rows)];
      steps = rng.range(4, 8);
      for (int k = 0; k < steps; k++) begin
        step = plain_step(k > 0 && rng.chance(50), row);
        step.gap = 0;
        step.first = k == 0;
        step.last = k == steps - 1;
        step.lock = 1'b1;
        mnt_script[MntMarch].push_back(step);
      end
      mnt_wait[MntMarch] = 0;
      // Host beat to the row while the lock is held, and a second lock
      // request from another source that must let the host pass first
      repeat (rng.range(2, 4)) @(posedge clk_i);
      @(negedge clk_i);
      if (rng.chance(50)) begin
        host_rd_valid = 1'b1;
        host_rd_row   = row_t'(row);
      end else begin
        host_wr_valid = 1'b1;
        host_wr_row   = row_t'(row);
        host_wr_data  = rng.next();
        host_wr_strb  = rng.chance(50) ? '1 : strb_t'(rng.next());
        host_wr_tag   = wr_tag_t'(rng.next());
      end
      if (rng.chance(60)) begin
        step = plain_step(1'b0, row);
        step.first = 1'b1;
        step.last = 1'b0;
        step.lock = 1'b1;
        step.gap = 0;
        mnt_script[MntRemap].push_back(step);
        step.first = 1'b0;
        step.last  = 1'b1;
        mnt_script[MntRemap].push_back(step);
        mnt_wait[MntRemap] = 0;
      end
      repeat (20) @(posedge clk_i);
    end
    drain();
    if (count_lock_wait == 0) error("no host beat waited on a lock");
  endtask

  function automatic void offer_host(bit read, bit write, int row, bit partial);
    if (read) begin
      host_rd_valid = 1'b1;
      host_rd_row   = row_t'(row);
    end
    if (write) begin
      host_wr_valid = 1'b1;
      host_wr_row   = row_t'(row);
      host_wr_data  = rng.next();
      host_wr_strb  = partial ? strb_t'(rng.below(255)) : '1;
      host_wr_tag   = wr_tag_t'(rng.next());
    end
  endfunction

  // Diagnostic pairs and chained moves while host beats are held on the word
  task automatic test_chain();
    for (int n = 0; n < 60; n++) begin
      int row;
      drain();
      quiet = 1'b0;
      row = hot_set[rng.below(hot_rows)];
      if (n % 3 != 2) begin
        push_element(MntMarch, row, 1'b1, 1'b0);
        push_element(MntMarch, row, 1'b1, 1'b1);
        mnt_wait[MntMarch] = 0;
      end else begin
        push_move(MntRemap, row, 1'b1, 1'b0);
        push_move(MntRemap, rng.chance(50) ? row : hot_set[rng.below(hot_rows)], 1'b0, 1'b1);
        mnt_wait[MntRemap] = 0;
      end
      repeat (rng.range(1, 4)) @(posedge clk_i);
      @(negedge clk_i);
      case (n % 4)
        0: offer_host(1'b1, 1'b1, row, 1'b0);
        1: offer_host(1'b1, 1'b1, row, 1'b1);
        2: offer_host(rng.chance(50), 1'b1, row, rng.chance(50));
        default: ;
      endcase
      // Other sources keep requests offered across the end
      if (rng.chance(50)) begin
        mnt_step_t step;
        step = plain_step(1'b0, hot_set[rng.below(hot_rows)]);
        step.gap = 0;
        mnt_script[MntScrub].push_back(step);
        mnt_wait[MntScrub] = 0;
      end
      repeat (40) @(posedge clk_i);
    end
    drain();
    if (count_chain < 60) error($sformatf("%0d of 60 chain continuations seen", count_chain));
    if (count_chain_in_close == 0) error("no chain continuation took the close cycle");
    if (chain_gap_max != ChainGapLimit)
      error($sformatf("longest chain gap %0d, expected the held read and write to make %0d",
                      chain_gap_max, ChainGapLimit));
    if (chain_wait_max <= ChainGapLimit) error("no chain waited on a write-back of its word");
  endtask

  // The pattern that held a write 13 cycles: a partial write to another row
  // waits to be written back while the owner steps in every slot up to 10,
  // and the owner offers a request in its close cycle that is blocked
  task automatic test_hold_pattern();
    for (int n = 0; n < 24; n++) begin
      int        row;
      int        other;
      mnt_step_t step;
      drain();
      quiet = 1'b0;
      row   = hot_set[0];
      other = hot_set[1];
      @(negedge clk_i);
      offer_host(1'b0, 1'b1, other, 1'b1);
      @(negedge clk_i);
      for (int k = 0; k <= 10; k++) begin
        step = plain_step(k % 2 == 1, row);
        step.first = k == 0;
        step.last = 1'b0;
        step.lock = 1'b1;
        step.repair = 1'b1;
        step.gap = 0;
        mnt_script[MntMarch].push_back(step);
      end
      step = plain_step(1'b0, row);
      step.first = 1'b0;
      step.last = 1'b0;
      step.close = 1'b1;
      step.gap = 0;
      mnt_script[MntMarch].push_back(step);
      step = plain_step(1'b0, other);
      step.last = 1'b0;
      step.lock = 1'b1;
      step.repair = 1'b1;
      step.chain = 1'b1;
      step.gap = 0;
      mnt_script[MntMarch].push_back(step);
      step.first = 1'b0;
      step.last = 1'b1;
      mnt_script[MntMarch].push_back(step);
      mnt_wait[MntMarch] = 0;
      @(negedge clk_i);
      offer_host(1'b1, 1'b1, row, n % 2 == 1);
      repeat (40) @(posedge clk_i);
    end
    drain();
    if (count_held_limit == 0) error("no held write reached the hold limit in the pattern");
  endtask

  // A repair start goes ahead of a scrub slot that has aged behind a sequence
  task automatic test_repair_aged();
    for (int n = 0; n < 30; n++) begin
      int        row;
      mnt_step_t step;
      drain();
      quiet = 1'b0;
      row = hot_set[rng.below(hot_rows)];
      push_element(MntMarch, row, 1'b0, 1'b0);
      mnt_wait[MntMarch] = 0;
      repeat (2) @(posedge clk_i);
      step = plain_step(1'b0, hot_set[rng.below(hot_rows)]);
      step.watch = 1'b1;
      step.last = 1'b0;
      step.gap = 0;
      mnt_script[MntScrub].push_back(step);
      step = plain_step(1'b1, step.row);
      step.first = 1'b0;
      step.cond = 1'b1;
      step.gap = 0;
      mnt_script[MntScrub].push_back(step);
      mnt_wait[MntScrub] = 0;
      repeat (rng.range(8, 9)) @(posedge clk_i);
      push_move(MntRemap, hot_set[rng.below(hot_rows)], 1'b1, 1'b0);
      mnt_wait[MntRemap] = 0;
      repeat (40) @(posedge clk_i);
    end
    drain();
    if (count_repair_over_aged == 0) error("no repair start passed ahead of an aged request");
  endtask

  // Chain flags that do not qualify, right after reset and among other
  // traffic, are served by the other fields of their requests
  int count_stray_chain;

  task automatic test_chain_stray();
    for (int round = 0; round < 8; round++) begin
      mnt_step_t step;
      drain();
      @(negedge clk_i);
      rst_ni = 1'b0;
      reset_model();
      step = plain_step(1'b0, hot_set[0]);
      step.chain = 1'b1;
      step.gap = 0;
      mnt_script[MntInit].push_back(step);
      if (round % 2 == 1) begin
        step = plain_step(1'b0, hot_set[1]);
        step.chain = 1'b1;
        step.last = 1'b0;
        step.lock = 1'b1;
        step.gap = 0;
        mnt_script[MntScrub].push_back(step);
        step.first = 1'b0;
        step.last = 1'b1;
        mnt_script[MntScrub].push_back(step);
      end
      repeat (2) @(posedge clk_i);
      @(negedge clk_i);
      rst_ni = 1'b1;
      progress_cycle = cycle;
      quiet = 1'b0;
      @(negedge clk_i);
      offer_host(1'b1, round % 4 < 2, hot_set[2], 1'b0);
      repeat (30) @(posedge clk_i);
      // Stray chain flags among other sequences
      for (int k = 0; k < 6; k++) begin
        push_element(MntMarch, hot_set[3], 1'b0, 1'b0);
        mnt_wait[MntMarch] = 0;
        repeat (rng.range(4, 14)) @(posedge clk_i);
        step = plain_step(1'b1, hot_set[4]);
        step.chain = 1'b1;
        step.gap = 0;
        mnt_script[MntInit].push_back(step);
        mnt_wait[MntInit] = 0;
        @(negedge clk_i);
        offer_host(1'b1, 1'b1, hot_set[5], rng.chance(50));
        repeat (20) @(posedge clk_i);
      end
    end
    // A sequence that opens and closes in one cycle on an idle bank, and a
    // request of another source right after it
    for (int n = 0; n < 4; n++) begin
      mnt_step_t step;
      drain();
      quiet = 1'b0;
      step = plain_step(1'b0, hot_set[6]);
      step.first = 1'b0;
      step.last = 1'b0;
      step.close = 1'b1;
      step.gap = 0;
      mnt_script[MntScrub].push_back(step);
      step = plain_step(1'b0, hot_set[6]);
      step.last = 1'b0;
      step.gap = 0;
      mnt_script[MntScrub].push_back(step);
      mnt_wait[MntScrub] = 0;
      @(posedge clk_i);
      step = plain_step(1'b1, hot_set[7]);
      step.last = 1'b0;
      step.gap = 0;
      mnt_script[MntInit].push_back(step);
      step.first = 1'b0;
      step.last = 1'b1;
      mnt_script[MntInit].push_back(step);
      mnt_wait[MntInit] = 0;
      repeat (20) @(posedge clk_i);
    end
    drain();
    if (count_stray_chain == 0) error("no request with a stray chain flag was served");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = new(longint'(seed) + 64'h4241_4E4B);
    cycle = 0;
    errors = 0;
    progress_cycle = 0;
    quiet = 1'b0;
    fault_full_expect = -1;
    fault_full_seen = 0;
    fault_refused = 0;
    host_lock_wait_max = 0;
    count_pair = 0;
    count_corrected = 0;
    count_uncorr = 0;
    count_dropped = 0;
    count_full_wait = 0;
    count_lock_wait = 0;
    count_aged = 0;
    count_aged_lock = 0;
    count_two_held = 0;
    count_close_pass = 0;
    count_chain = 0;
    count_stray_chain = 0;
    repair_wait_max = 0;
    count_repair_over_aged = 0;
    count_held_limit = 0;
    count_chain_in_close = 0;
    chain_wait_max = 0;
    chain_gap_max = 0;
    count_stale_claim = 0;
    count_low_over_host = 0;
    lock_req_wait_max = 0;
    repair_lock_wait_max = 0;
    count_repair_lock = 0;
    foreach (count_grant[i]) count_grant[i] = 0;
    set_defaults();
    reset_model();
    for (int i = 0; i < 16; i++) hot_set[i] = rng.below(HomeRows);

    rst_ni = 1'b1;
    detect_only = 1'b0;
    host_rd_valid = 1'b0;
    host_wr_valid = 1'b0;
    mnt_valid = '0;
    mnt_close = '0;
    fault_set_valid = 1'b0;
    fault_clr_valid = 1'b0;
    #1 rst_ni = 1'b0;
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    case (test_name)
      "basic": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        jobs_left = 0;
        partial_pct = 0;
        flip_pct = 0;
        remap_count = 0;
        host_left = 600;
        run_traffic();
      end
      "rmw": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        jobs_left = 0;
        partial_pct = 80;
        hot_pct = 80;
        host_rd_pct = 60;
        host_wr_pct = 80;
        set_remaps();
        run_traffic();
      end
      "table_full": begin
        // Long locked sequences delay write-backs while partial writes arrive
        partial_pct = 100;
        host_wr_pct = 100;
        host_rd_pct = 0;
        host_gap_max = 0;
        hot_pct = 10;
        mnt_pct[MntMarch] = 60;
        seq_pct = 100;
        lock_pct = 100;
        phys_pct = 0;
        run_traffic();
        if (count_full_wait == 0) error("table never filled");
      end
      "priority": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 40;
        host_rd_pct = 70;
        host_wr_pct = 70;
        jobs_left   = 600;
        set_remaps();
        run_traffic();
        if (count_aged == 0) error("no aged maintenance grant");
      end
      "idle_payload": begin
        scramble_idle = 1'b1;
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 30;
        jobs_left = 500;
        set_remaps();
        run_traffic();
      end
      "lock": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        jobs_left = 0;
        host_left = 0;
        test_lock();
      end
      "chain": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        jobs_left = 0;
        host_left = 0;
        test_chain();
      end
      "hold_pattern": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        jobs_left = 0;
        host_left = 0;
        flip_pct = 0;
        test_hold_pattern();
      end
      "repair_aged": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        jobs_left = 0;
        host_left = 0;
        test_repair_aged();
      end
      "chain_stray": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        jobs_left = 0;
        host_left = 0;
        test_chain_stray();
      end
      "chain_random": begin
        // Pairs and chained moves among all other traffic
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 25;
        element_pct = 60;
        diag_pct = 60;
        repair_pct = 60;
        chain_pct = 60;
        host_rd_pct = 70;
        host_wr_pct = 70;
        jobs_left = 500;
        set_remaps();
        run_traffic();
        if (count_chain == 0) error("no chain continuation seen");
      end
      "lock_stream": begin
        // Reads and writes to one row back to back while elements and repair
        // moves need its lock
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        mnt_pct[MntMarch] = 40;
        mnt_pct[MntRemap] = 25;
        mnt_pct[MntInit] = 10;
        element_pct = 100;
        diag_pct = 30;
        repair_pct = 100;
        phys_pct = 0;
        hot_rows = 1;
        hot_pct = 100;
        host_rd_pct = 100;
        host_wr_pct = 100;
        host_gap_max = 0;
        partial_pct = 50;
        flip_pct = 0;
        jobs_left = 200;
        host_left = 6000;
        run_traffic();
        if (count_aged_lock == 0) error("no lock was taken while a host beat to its row waited");
        if (count_repair_lock == 0)
          error("no repair-path lock was taken while a host beat to its row waited");
        if (count_two_held == 0) error("a read and a write were never held together");
        if (count_close_pass == 0) error("no held beat passed in a close cycle");
        if (lock_req_wait_max > LockRequestBound)
          error($sformatf(
                "a lock request waited %0d cycles, bound %0d", lock_req_wait_max, LockRequestBound
                ));
        if (repair_lock_wait_max > RepairLockBound)
          error($sformatf(
                "a repair-path lock request waited %0d cycles, bound %0d",
                repair_lock_wait_max,
                RepairLockBound
                ));
      end
      "scrub": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = 0;
        mnt_pct[MntScrub] = 60;
        mnt_pct[MntMarch] = 15;
        hot_rows = 3;
        hot_pct = 90;
        jobs_left = 400;
        run_traffic();
        if (count_dropped == 0) error("no conditional write was dropped");
      end
      "fault": begin
        flip_pct  = 0;
        hot_rows  = 8;
        hot_pct   = 90;
        fault_ops = 40;
        set_remaps();
        run_traffic();
        while (fault_ops > 0) begin
          fault_operation();
          fault_ops--;
          host_left += 20;
          jobs_left += 4;
          repeat (60) @(posedge clk_i);
        end
        drain();
        if (count_pair == 0) error("no pair correction seen");
        if (fault_refused == 0) error("no fault set was refused");
      end
      "detect": begin
        detect_toggle_pct = 5;
        flip_pct = 150;
        set_remaps();
        run_traffic();
      end
      "remap": begin
        remap_count = 40;
        phys_pct = 40;
        set_remaps();
        run_traffic();
      end
      "reset": begin
        set_remaps();
        for (int round = 0; round < 4; round++) begin
          repeat (rng.range(50, 400)) @(posedge clk_i);
          @(negedge clk_i);
          rst_ni = 1'b0;
          #1;
          if (host_rd_ready || host_wr_ready || mnt_ready != 0 || host_rsp_valid || rmw_rsp_valid
              || mnt_rsp_valid || event_valid || sram_req)
            error($sformatf(
                  "right after reset assertion: rd_ready=%0d wr_ready=%0d mnt_ready=%b host_rsp=%0d rmw_rsp=%0d mnt_rsp=%0d event=%0d sram_req=%0d we=%0d",
                  host_rd_ready,
                  host_wr_ready,
                  mnt_ready,
                  host_rsp_valid,
                  rmw_rsp_valid,
                  mnt_rsp_valid,
                  event_valid,
                  sram_req,
                  sram_we
                  ));
          // Requests stay offered through the reset and must not be taken
          reset_model();
          repeat (rng.range(1, 3)) @(posedge clk_i);
          @(negedge clk_i);
          host_wr_valid = 1'b0;
          mnt_valid = '0;
          // An access offered in the first cycle after release
          host_rd_valid = 1'b1;
          host_rd_row = row_t'(draw_row());
          rst_ni = 1'b1;
          progress_cycle = cycle;
        end
        run_traffic();
      end
      "random": begin
        for (int s = 0; s < NumMntSrc; s++) mnt_pct[s] = rng.range(0, 40);
        host_rd_pct = rng.range(10, 90);
        host_wr_pct = rng.range(10, 90);
        partial_pct = rng.range(0, 90);
        detect_toggle_pct = rng.chance(30) ? 3 : 0;
        fault_ops = 10;
        set_remaps();
        run_traffic();
      end
      default: finish_test($sformatf("unknown test %s", test_name));
    endcase
    repeat (8) @(posedge clk_i);
    finish_test("");
  end

  function automatic void reset_model();
    pending_results.delete();
    write_backs.delete();
    for (int i = 0; i < WifDepth; i++) wif[i].valid = 1'b0;
    for (int i = 0; i < FaultDepth; i++) faults[i].valid = 1'b0;
    for (int s = 0; s < NumMntSrc; s++) begin
      mnt_script[s].delete();
      mnt_wait[s] = 0;
      mnt_age[s] = 0;
      rr_last_grant[s] = -1;
      rr_eligible_since[s] = -1;
    end
    stuck_mask.delete();
    stuck_value.delete();
    seq_valid = 1'b0;
    lock_held = 1'b0;
    chain_live = 1'b0;
    chain_src = SrcNone;
    chain_offer = -1;
    chain_entry_wait = 0;
    foreach (repair_since[i]) repair_since[i] = -1;
    watch_armed = 1'b0;
    last_both_host = 1'b0;
    last_host_grant = SrcNone;
    last_mnt_grant = -1;
    model_lock_q = 1'b0;
    model_lock_row_q = 0;
    model_seq_q = 1'b0;
    host_rd_wait = 0;
    host_wr_wait = 0;
    for (int s = 0; s < NumMntSrc; s++) begin
      mnt_waited[s] = 1'b0;
      lock_wait[s] = 0;
      lock_req_since[s] = -1;
      lock_behind_path[s] = 0;
    end
    seq_path = 1'b0;
    rd_held_over = 1'b0;
    wr_held_over = 1'b0;
    rd_waiter = 1'b0;
    wr_waiter = 1'b0;
    rd_held = 0;
    wr_held = 0;
    fault_full_expect = -1;
  endfunction

endmodule : tb_hf_bank_pipe
