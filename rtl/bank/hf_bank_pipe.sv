// ----------------------------------------------------------------------------
// hf_bank_pipe.sv : four-stage access pipeline of one bank
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_bank_pipe
  import hf_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every bank runs the same logic; the number only names the instance
    parameter bank_t BankId = '0,
    // verilator lint_on UNUSEDPARAM
    // 1 looks up the granted row. 2 + NumMntSrc looks up the host read row,
    // the host write row and every maintenance row in parallel.
    parameter int unsigned NumLookup = 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic detect_only_i,

    // Host read beat
    input  logic host_rd_valid_i,
    input  row_t host_rd_row_i,
    output logic host_rd_ready_o,

    // Host write beat
    input  logic    host_wr_valid_i,
    input  row_t    host_wr_row_i,
    input  data_t   host_wr_data_i,
    input  strb_t   host_wr_strb_i,
    input  wr_tag_t host_wr_tag_i,
    output logic    host_wr_ready_o,

    // Host results in C
    output logic      host_rsp_valid_o,
    output host_rsp_t host_rsp_o,
    output logic      rmw_rsp_valid_o,
    output rmw_rsp_t  rmw_rsp_o,

    // Maintenance ports
    input  logic     [NumMntSrc-1:0] mnt_valid_i,
    input  mnt_req_t [NumMntSrc-1:0] mnt_req_i,
    output logic     [NumMntSrc-1:0] mnt_ready_o,
    input  logic     [NumMntSrc-1:0] mnt_close_i = '0,
    output logic                     mnt_rsp_valid_o,
    output mnt_rsp_t                 mnt_rsp_o,

    // Remap lookup
    output row_t       [NumLookup-1:0] lookup_row_o,
    input  remap_hit_t [NumLookup-1:0] lookup_i,

    // Fault table
    input  logic         fault_set_valid_i,
    input  fault_entry_t fault_set_i,
    input  logic         fault_clr_valid_i,
    input  phys_row_t    fault_clr_row_i,
    output logic         fault_full_o,

    // Error events
    output logic        event_valid_o,
    output bank_event_t event_o,

    // Sequence and lock status
    output logic lock_valid_o,
    output row_t lock_row_o,
    output logic seq_open_o,

    // Stage S word for the March element engine
    output logic     s_tap_valid_o,
    output mnt_src_e s_tap_src_o,
    output code_t    s_tap_raw_o,

    // Array
    output logic      sram_req_o,
    output logic      sram_we_o,
    output phys_row_t sram_addr_o,
    output code_t     sram_wdata_o,
    input  code_t     sram_rdata_i
);

  localparam int unsigned WifIndexW = $clog2(WifDepth);
  localparam int unsigned NumQuery = 2 + NumMntSrc;

  typedef logic [WifIndexW-1:0] wif_index_t;

  typedef enum logic [1:0] {
    AccHostRead = 2'd0,
    AccHostRmw  = 2'd1,
    AccMnt      = 2'd2
  } slot_kind_e;

  // Slot that answers in C
  typedef struct packed {
    logic       valid;
    slot_kind_e kind;
    mnt_src_e   src;
    logic       read;
    logic       dropped;
    logic       detect;
    row_t       row;
    phys_row_t  phys;
    wif_index_t wif_index;
  } slot_t;

  // ==========================================================================
  // L: hazard compares
  // ==========================================================================

  row_t [ NumQuery-1:0] query_row;
  logic [ NumQuery-1:0] query_hit;
  logic [NumMntSrc-1:0] next_hit;
  logic                 wif_full;
  logic                 wif_last_free;
  logic                 host_wr_partial;

  always_comb begin
    query_row[0] = host_rd_row_i;
    query_row[1] = host_wr_row_i;
    for (int i = 0; i < NumMntSrc; i++) begin
      query_row[2+i] = mnt_req_i[i].row[RowW-1:0];
    end
  end

  assign host_wr_partial = (host_wr_strb_i != '1);

  // ==========================================================================
  // L: arbitration
  // ==========================================================================

  logic                 grant_host_rd;
  logic                 grant_host_wr;
  logic                 grant_wb;
  logic [NumMntSrc-1:0] grant_mnt;
  logic                 lock_take;
  logic                 wb_pending;

  hf_bank_arb u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .host_rd_valid_i   (host_rd_valid_i),
      .host_rd_row_i     (host_rd_row_i),
      .host_rd_wif_hit_i (query_hit[0]),
      .host_wr_valid_i   (host_wr_valid_i),
      .host_wr_row_i     (host_wr_row_i),
      .host_wr_partial_i (host_wr_partial),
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
      .lock_valid_o      (lock_valid_o),
      .lock_row_o        (lock_row_o),
      .seq_open_o        (seq_open_o)
  );

  assign host_rd_ready_o = grant_host_rd;
  assign host_wr_ready_o = grant_host_wr;
  assign mnt_ready_o     = grant_mnt;

  // ==========================================================================
  // L: granted access
  // ==========================================================================

  logic      grant_any_mnt;
  logic      grant_rmw;
  // verilator lint_off UNUSEDSIGNAL
  // The sequence flags of the granted request are decoded in the arbiter
  mnt_req_t  mnt_sel;
  // verilator lint_on UNUSEDSIGNAL
  mnt_src_e  mnt_src_sel;
  row_t      wb_row;
  // verilator lint_off UNUSEDSIGNAL
  // Only the parallel lookup takes the write-back row from the table
  phys_row_t wb_phys;
  // verilator lint_on UNUSEDSIGNAL
  data_t     wb_data;
  row_t      l_row;
  phys_row_t l_phys_mapped;
  phys_row_t l_phys;

  always_comb begin
    mnt_sel     = '0;
    mnt_src_sel = MntInit;
    for (int i = 0; i < NumMntSrc; i++) begin
      if (grant_mnt[i]) begin
        mnt_sel     = mnt_req_i[i];
        mnt_src_sel = mnt_src_e'(i);
      end
    end
  end

  assign grant_any_mnt = (grant_mnt != '0);
  assign grant_rmw     = grant_host_wr && host_wr_partial;

  always_comb begin
    l_row = mnt_sel.row[RowW-1:0];
    if (grant_host_rd) begin
      l_row = host_rd_row_i;
    end else if (grant_host_wr) begin
      l_row = host_wr_row_i;
    end else if (grant_wb) begin
      l_row = wb_row;
    end
  end

  // Remap lookup
  function automatic phys_row_t mapped(row_t row, remap_hit_t hit);
    return hit.hit ? (phys_row_t'(HomeRows) | phys_row_t'(hit.index)) : {1'b0, row};
  endfunction

  if (NumLookup == 1) begin : g_lookup_granted
    assign lookup_row_o[0] = l_row;
    assign l_phys_mapped   = mapped(l_row, lookup_i[0]);
    assign l_phys          = (grant_any_mnt && mnt_sel.phys) ? mnt_sel.row : l_phys_mapped;
  end else begin : g_lookup_parallel
    // Every candidate row is looked up from its own flops, and the grant only
    // picks among the answers. A write-back reuses the physical row of its
    // read, because a row with a table entry cannot be remapped.
    phys_row_t [NumMntSrc-1:0] mnt_phys;

    assign lookup_row_o[0] = host_rd_row_i;
    assign lookup_row_o[1] = host_wr_row_i;

    for (genvar i = 0; i < NumMntSrc; i++) begin : g_mnt
      assign lookup_row_o[2+i] = mnt_req_i[i].row[RowW-1:0];
      assign mnt_phys[i] = mnt_req_i[i].phys ? mnt_req_i[i].row : mapped(
          mnt_req_i[i].row[RowW-1:0], lookup_i[2+i]
      );
    end

    always_comb begin
      l_phys_mapped = '0;
      if (grant_host_rd) begin
        l_phys_mapped = mapped(host_rd_row_i, lookup_i[0]);
      end else if (grant_host_wr) begin
        l_phys_mapped = mapped(host_wr_row_i, lookup_i[1]);
      end else if (grant_wb) begin
        l_phys_mapped = wb_phys;
      end else begin
        for (int i = 0; i < NumMntSrc; i++) begin
          if (grant_mnt[i]) begin
            l_phys_mapped = mnt_phys[i];
          end
        end
      end
    end

    assign l_phys = l_phys_mapped;
  end

  // ==========================================================================
  // L: scrub watch
  // ==========================================================================

  logic watch_valid_d, watch_valid_q;
  logic watch_phys_d, watch_phys_q;
  phys_row_t watch_row_d, watch_row_q;
  phys_row_t watch_map_d, watch_map_q;
  phys_row_t                 mnt_watch_row;
  logic                      host_watch_hit;
  logic                      lock_watch_hit;
  logic      [NumMntSrc-1:0] cond_miss;
  logic                      cond_drop;

  // Watch compare per source, ahead of the grant. A conditional write to a
  // physical row matches the row that the watched read went to, which the
  // watch keeps beside the row it was armed with.
  logic      [NumMntSrc-1:0] watch_hit;

  always_comb begin
    for (int i = 0; i < NumMntSrc; i++) begin
      if (mnt_req_i[i].phys) begin
        watch_hit[i] = (watch_map_q == mnt_req_i[i].row);
      end else begin
        watch_hit[i] = !watch_phys_q && (watch_row_q == {1'b0, mnt_req_i[i].row[RowW-1:0]});
      end
      cond_miss[i] = mnt_req_i[i].write && mnt_req_i[i].cond && !(watch_valid_q && watch_hit[i]);
    end
  end

  assign mnt_watch_row = mnt_sel.phys ? mnt_sel.row : {1'b0, mnt_sel.row[RowW-1:0]};
  assign host_watch_hit = watch_valid_q && !watch_phys_q && (watch_row_q == {1'b0, host_wr_row_i});
  assign lock_watch_hit = watch_valid_q && !watch_phys_q &&
                          (watch_row_q == {1'b0, mnt_sel.row[RowW-1:0]});
  assign cond_drop = ((grant_mnt & cond_miss) != '0);

  always_comb begin
    watch_valid_d = watch_valid_q;
    watch_phys_d  = watch_phys_q;
    watch_row_d   = watch_row_q;
    watch_map_d   = watch_map_q;

    if ((grant_host_wr && host_watch_hit) || (lock_take && lock_watch_hit) ||
        (grant_any_mnt && mnt_sel.write && mnt_sel.cond)) begin
      watch_valid_d = 1'b0;
    end

    if (grant_any_mnt && !mnt_sel.write && mnt_sel.watch) begin
      watch_valid_d = 1'b1;
      watch_phys_d  = mnt_sel.phys;
      watch_row_d   = mnt_watch_row;
      watch_map_d   = l_phys;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      watch_phys_q  <= 1'b0;
      watch_row_q   <= '0;
      watch_map_q   <= '0;
    end else begin
      watch_valid_q <= watch_valid_d;
      watch_phys_q  <= watch_phys_d;
      watch_row_q   <= watch_row_d;
      watch_map_q   <= watch_map_d;
    end
  end

  // ==========================================================================
  // L: encode and drive the array
  // ==========================================================================

  code_t enc_host;
  code_t enc_wb;
  logic  l_read;
  logic  l_write;

  // Host data and write-back data are encoded side by side, so the grant only
  // selects among finished codewords
  hf_ecc_enc u_enc_host (
      .data_i(host_wr_data_i),
      .code_o(enc_host)
  );

  hf_ecc_enc u_enc_wb (
      .data_i(wb_data),
      .code_o(enc_wb)
  );

  assign l_read = grant_host_rd || grant_rmw || (grant_any_mnt && !mnt_sel.write);
  assign l_write = (grant_host_wr && !host_wr_partial) || grant_wb ||
                   (grant_any_mnt && mnt_sel.write && !cond_drop);

  // A dropped conditional write still takes its slot as a read
  assign sram_req_o = grant_host_rd || grant_host_wr || grant_wb || grant_any_mnt;
  assign sram_we_o = l_write;
  assign sram_addr_o = l_phys;
  always_comb begin
    sram_wdata_o = enc_host;
    if (grant_any_mnt) begin
      sram_wdata_o = mnt_sel.wdata;
    end else if (grant_wb) begin
      sram_wdata_o = enc_wb;
    end
  end

  // ==========================================================================
  // In-flight write table
  // ==========================================================================

  wif_index_t wif_alloc_index;
  logic       merge_valid;
  logic       merge_drop;
  wr_tag_t    merge_tag;
  slot_t      c_slot_q;
  data_t      c_data;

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
      .alloc_phys_i (l_phys),
      .alloc_data_i (host_wr_data_i),
      .alloc_strb_i (host_wr_strb_i),
      .alloc_tag_i  (host_wr_tag_i),
      .alloc_index_o(wif_alloc_index),
      .merge_i      (merge_valid),
      .merge_index_i(c_slot_q.wif_index),
      .merge_drop_i (merge_drop),
      .merge_base_i (c_data),
      .merge_tag_o  (merge_tag),
      .wb_valid_o   (wb_pending),
      .wb_row_o     (wb_row),
      .wb_phys_o    (wb_phys),
      .wb_data_o    (wb_data),
      .wb_take_i    (grant_wb)
  );

  // ==========================================================================
  // L/A boundary
  // ==========================================================================

  slot_t l_slot;
  slot_t a_slot_q;

  always_comb begin
    l_slot           = '0;
    l_slot.valid     = grant_host_rd || grant_rmw || grant_any_mnt;
    l_slot.kind      = grant_host_rd ? AccHostRead : (grant_host_wr ? AccHostRmw : AccMnt);
    l_slot.src       = mnt_src_sel;
    l_slot.read      = l_read;
    l_slot.dropped   = cond_drop;
    l_slot.detect    = detect_only_i && !grant_any_mnt;
    l_slot.row       = l_row;
    l_slot.phys      = l_phys;
    l_slot.wif_index = wif_alloc_index;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_slot_q <= '0;
    end else begin
      a_slot_q <= l_slot;
    end
  end

  // ==========================================================================
  // A: array data and fault-table match
  // ==========================================================================

  logic      pair_valid;
  syndrome_t pair_syndrome;
  bitpos_t   pair_p;
  bitpos_t   pair_q;

  hf_bank_fault u_fault (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .set_valid_i    (fault_set_valid_i),
      .set_i          (fault_set_i),
      .clr_valid_i    (fault_clr_valid_i),
      .clr_row_i      (fault_clr_row_i),
      .full_o         (fault_full_o),
      .query_row_i    (a_slot_q.phys),
      .pair_valid_o   (pair_valid),
      .pair_syndrome_o(pair_syndrome),
      .pair_p_o       (pair_p),
      .pair_q_o       (pair_q)
  );

  slot_t     s_slot_q;
  code_t     s_raw_q;
  logic      s_pair_valid_q;
  syndrome_t s_pair_syndrome_q;
  bitpos_t   s_pair_p_q;
  bitpos_t   s_pair_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_slot_q       <= '0;
      s_pair_valid_q <= 1'b0;
    end else begin
      s_slot_q       <= a_slot_q;
      s_pair_valid_q <= a_slot_q.read && pair_valid;
    end
  end

  // Writes carry a zero word down so their answer is clean and known
  always_ff @(posedge clk_i) begin
    s_raw_q           <= a_slot_q.read ? sram_rdata_i : '0;
    s_pair_syndrome_q <= pair_syndrome;
    s_pair_p_q        <= pair_p;
    s_pair_q_q        <= pair_q;
  end

  assign s_tap_valid_o = s_slot_q.valid && (s_slot_q.kind == AccMnt);
  assign s_tap_src_o   = s_slot_q.src;
  assign s_tap_raw_o   = s_raw_q;

  // ==========================================================================
  // S: syndrome
  // ==========================================================================

  syndrome_t s_syndrome;

  hf_ecc_syndrome u_syndrome (
      .code_i    (s_raw_q),
      .syndrome_o(s_syndrome)
  );

  code_t     c_raw_q;
  syndrome_t c_syndrome_q;
  logic      c_pair_valid_q;
  syndrome_t c_pair_syndrome_q;
  bitpos_t   c_pair_p_q;
  bitpos_t   c_pair_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_slot_q       <= '0;
      c_pair_valid_q <= 1'b0;
    end else begin
      c_slot_q       <= s_slot_q;
      c_pair_valid_q <= s_pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_raw_q           <= s_raw_q;
    c_syndrome_q      <= s_syndrome;
    c_pair_syndrome_q <= s_pair_syndrome_q;
    c_pair_p_q        <= s_pair_p_q;
    c_pair_q_q        <= s_pair_q_q;
  end

  // ==========================================================================
  // C: correct and classify
  // ==========================================================================

  code_t       c_code;
  code_t       c_fixed;
  ecc_status_e c_status;
  bitpos_t     c_bitpos;
  logic        c_flagged;
  logic        c_host_read;
  logic        c_host_rmw;
  logic        c_mnt;

  hf_ecc_correct u_correct (
      .code_i         (c_raw_q),
      .syndrome_i     (c_syndrome_q),
      .pair_valid_i   (c_pair_valid_q),
      .pair_syndrome_i(c_pair_syndrome_q),
      .pair_p_i       (c_pair_p_q),
      .pair_q_i       (c_pair_q_q),
      .code_o         (c_code),
      .status_o       (c_status),
      .bitpos_o       (c_bitpos)
  );

  assign c_fixed = (c_status == EccUncorr) ? c_raw_q : c_code;
  assign c_data = c_fixed[DataW-1:0];
  assign c_host_read = c_slot_q.valid && (c_slot_q.kind == AccHostRead);
  assign c_host_rmw = c_slot_q.valid && (c_slot_q.kind == AccHostRmw);
  assign c_mnt = c_slot_q.valid && (c_slot_q.kind == AccMnt);

  // Detect-only flags any nonzero syndrome on the host paths
  assign c_flagged = (c_status == EccUncorr) || (c_slot_q.detect && (c_status != EccClean));

  assign host_rsp_valid_o = c_host_read;
  assign rmw_rsp_valid_o = c_host_rmw;
  assign mnt_rsp_valid_o = c_mnt;
  assign event_valid_o = (c_host_read || c_host_rmw) && (c_status != EccClean);

  assign merge_valid = c_host_rmw;
  assign merge_drop = c_flagged;

  assign host_rsp_o = '{data: c_flagged ? '0 : c_data, status: c_status, error: c_flagged};

  assign rmw_rsp_o = '{tag: merge_tag, error: c_flagged};

  assign mnt_rsp_o = '{
          src: c_slot_q.src,
          row: c_slot_q.phys,
          raw: c_raw_q,
          fixed: c_fixed,
          syndrome: c_syndrome_q,
          bitpos: c_bitpos,
          status: c_status,
          dropped: c_slot_q.dropped
      };

  assign event_o = '{
          origin: c_host_read ? EvHostRead : EvHostRmw,
          row: c_slot_q.row,
          phys: c_slot_q.phys,
          status: c_status,
          syndrome: c_syndrome_q,
          bitpos: c_bitpos,
          readable: 1'b0
      };

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar i = 0; i < NumMntSrc; i++) begin : g_mnt_sva
    // A first request off the repair path may give way to one on it, which
    // is how the March parks a pass element for a diagnostic pair
    `HF_ASSERT(MntHold_A,
               mnt_valid_i[i] && !mnt_ready_o[i] |=> mnt_valid_i[i] && ($stable(
                   mnt_req_i[i]
               ) || ($past(
                   mnt_req_i[i].first && !mnt_req_i[i].repair
               ) && mnt_req_i[i].first && mnt_req_i[i].repair)))
    `HF_ASSERT(
        MntAnswer_A,
        mnt_valid_i[i] && mnt_ready_o[i] |-> ##3 mnt_rsp_valid_o && mnt_rsp_o.src == mnt_src_e'(i))
  end

  `HF_ASSERT(HostRdHold_A, host_rd_valid_i && !host_rd_ready_o |=> host_rd_valid_i && $stable
                           (host_rd_row_i))
  `HF_ASSERT(HostWrHold_A, host_wr_valid_i && !host_wr_ready_o |=> host_wr_valid_i && $stable
                           ({host_wr_row_i, host_wr_data_i, host_wr_strb_i, host_wr_tag_i}))
  `HF_ASSERT(HostRdLatency_A, host_rd_valid_i && host_rd_ready_o |-> ##3 host_rsp_valid_o)
  `HF_ASSERT(HostRmwLatency_A,
             host_wr_valid_i && host_wr_ready_o && host_wr_partial |-> ##3 rmw_rsp_valid_o)
  `HF_ASSERT(HostReadArray_A, c_host_read || c_host_rmw |-> c_slot_q.read)
  `HF_ASSERT(OneAnswer_A, $onehot0({host_rsp_valid_o, rmw_rsp_valid_o, mnt_rsp_valid_o}))
  `HF_ASSERT(LockWriteBack_A, grant_wb |-> !(lock_valid_o && (wb_row == lock_row_o)))
  `HF_ASSERT(WriteHasReq_A, sram_we_o |-> sram_req_o)
  `HF_ASSERT(ReqIsAccess_A, sram_req_o |-> l_read || l_write || cond_drop)
  `HF_ASSERT(CondNeedsWatch_A,
             grant_any_mnt && mnt_sel.write && mnt_sel.cond && sram_we_o |-> watch_valid_q)
  `HF_ASSERT(ErrorNoData_A, host_rsp_valid_o && host_rsp_o.error |-> host_rsp_o.data == '0)
  `HF_ASSERT(UncorrFlagged_A,
             host_rsp_valid_o && host_rsp_o.status == EccUncorr |-> host_rsp_o.error)
  `HF_ASSERT_KNOWN(ReadyKnown_A, {host_rd_ready_o, host_wr_ready_o, mnt_ready_o})
  `HF_ASSERT_KNOWN(SramReqKnown_A, {sram_req_o, sram_we_o})
  `HF_ASSERT_KNOWN(SramAddrKnown_A, sram_req_o ? sram_addr_o : '0)
  `HF_ASSERT_KNOWN(RspValidKnown_A, {host_rsp_valid_o, rmw_rsp_valid_o, mnt_rsp_valid_o,
                                     event_valid_o})
  `HF_ASSERT_KNOWN(HostRspKnown_A, host_rsp_valid_o ? host_rsp_o : '0)

  `HF_COVER(PairCorrected_C, c_slot_q.valid && c_status == EccPair)
  `HF_COVER(CondDropped_C, cond_drop)
  `HF_COVER(RmwDropped_C, merge_valid && merge_drop)

endmodule : hf_bank_pipe
