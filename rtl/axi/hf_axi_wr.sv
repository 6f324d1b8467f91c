// ----------------------------------------------------------------------------
// hf_axi_wr.sv : AXI write channels, beat merge and B order
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_axi_wr
  import hf_pkg::*;
  import hf_axi_pkg::*;
(
    input logic clk_i,
    // Assertion disable clauses sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable_i,

    input  axi_id_t        axi_awid_i,
    input  addr_t          axi_awaddr_i,
    input  axi_len_t       axi_awlen_i,
    input  logic     [2:0] axi_awsize_i,
    input  logic     [1:0] axi_awburst_i,
    input  logic           axi_awvalid_i,
    output logic           axi_awready_o,

    input  data_t axi_wdata_i,
    input  strb_t axi_wstrb_i,
    input  logic  axi_wvalid_i,
    output logic  axi_wready_o,

    output axi_id_t       axi_bid_o,
    output logic    [1:0] axi_bresp_o,
    output logic          axi_bvalid_o,
    input  logic          axi_bready_i,

    output logic                    host_wr_valid_o,
    output host_wr_t                host_wr_o,
    input  logic     [NumBanks-1:0] host_wr_ready_i,

    input logic     [NumBanks-1:0] rmw_rsp_valid_i,
    input rmw_rsp_t [NumBanks-1:0] rmw_rsp_i
);

  typedef logic [RmwCountW-1:0] rmw_count_t;

  // ==========================================================================
  // Write slots
  // ==========================================================================

  // A slot is taken per AW in acceptance order and freed by its B, so the
  // slot index doubles as the write tag carried through the banks.
  logic [AxiOutstand-1:0] slot_valid_d, slot_valid_q;
  logic [AxiOutstand-1:0] slot_issued_d, slot_issued_q;
  logic [AxiOutstand-1:0] slot_err_d, slot_err_q;
  axi_id_t    slot_id_d    [AxiOutstand];
  axi_id_t    slot_id_q    [AxiOutstand];
  rmw_count_t slot_rmw_d   [AxiOutstand];
  rmw_count_t slot_rmw_q   [AxiOutstand];
  wr_tag_t    alloc_ptr_q;
  wr_tag_t    resp_ptr_q;

  logic       aw_handshake;
  logic       w_handshake;
  logic       b_handshake;
  axi_burst_t aw_burst;

  assign axi_awready_o = enable_i && !slot_valid_q[alloc_ptr_q];
  assign aw_handshake  = axi_awvalid_i && axi_awready_o;
  assign w_handshake   = axi_wvalid_i && axi_wready_o;
  assign b_handshake   = axi_bvalid_o && axi_bready_i;

  hf_axi_cmd u_aw_cmd (
      .id_i   (axi_awid_i),
      .addr_i (axi_awaddr_i),
      .len_i  (axi_awlen_i),
      .size_i (axi_awsize_i),
      .burst_i(axi_awburst_i),
      .burst_o(aw_burst)
  );

  // ==========================================================================
  // AW queue and W FIFO
  // ==========================================================================

  logic                      aw_pop;
  logic                      aw_full;
  logic                      aw_empty;
  aw_entry_t                 aw_in;
  aw_entry_t                 aw_head;
  logic      [OutstandW-1:0] aw_count;

  assign aw_in.burst = aw_burst;
  assign aw_in.tag   = alloc_ptr_q;

  hf_fifo #(
      .Width($bits(aw_entry_t)),
      .Depth(AxiOutstand)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (aw_handshake),
      .push_data_i(aw_in),
      .full_o     (aw_full),
      .pop_i      (aw_pop),
      .pop_data_o (aw_head),
      .empty_o    (aw_empty),
      .count_o    (aw_count)
  );

  localparam int unsigned WCountW = $clog2(WFifoDepth + 1);

  logic                  beat_take;
  logic                  w_full;
  logic                  w_empty;
  w_beat_t               w_in;
  w_beat_t               w_head;
  logic    [WCountW-1:0] w_count;

  assign axi_wready_o = enable_i && !w_full;
  assign w_in.data    = axi_wdata_i;
  assign w_in.strb    = axi_wstrb_i;

  hf_fifo #(
      .Width($bits(w_beat_t)),
      .Depth(WFifoDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (w_handshake),
      .push_data_i(w_in),
      .full_o     (w_full),
      .pop_i      (beat_take),
      .pop_data_o (w_head),
      .empty_o    (w_empty),
      .count_o    (w_count)
  );

  // ==========================================================================
  // Beat generator
  // ==========================================================================

  // Address field holds the current beat, length field the beats left
  logic gen_valid_d, gen_valid_q;
  axi_burst_t gen_d, gen_q;
  wr_tag_t gen_tag_d, gen_tag_q;
  addr_t next_addr;
  logic  gen_last;
  logic  beat_closes;
  logic  gen_load;

  hf_axi_beat u_wr_beat (
      .addr_i     (gen_q.addr),
      .size_i     (gen_q.size),
      .wrap_i     (gen_q.wrap),
      .wrap_mask_i(gen_q.wrap_mask),
      .next_o     (next_addr)
  );

  // A word is closed by the last beat of the burst or when the next beat
  // leaves it. Error bursts close every beat since nothing is merged.
  assign gen_last = (gen_q.len == '0);
  assign beat_closes = gen_last || gen_q.err ||
                       (next_addr[AddrW-1:AddrBankLsb] != gen_q.addr[AddrW-1:AddrBankLsb]);
  assign gen_load = !gen_valid_q || (beat_take && gen_last);
  assign aw_pop = gen_load && !aw_empty;

  always_comb begin
    gen_valid_d = gen_valid_q;
    gen_d       = gen_q;
    gen_tag_d   = gen_tag_q;

    if (aw_pop) begin
      gen_valid_d = 1'b1;
      gen_d       = aw_head.burst;
      gen_tag_d   = aw_head.tag;
    end else if (gen_load) begin
      gen_valid_d = 1'b0;
    end else if (beat_take) begin
      gen_d.addr = next_addr;
      gen_d.len  = gen_q.len - 1'b1;
    end
  end

  // ==========================================================================
  // Narrow merge
  // ==========================================================================

  typedef struct packed {
    logic [AddrW-1:AddrBankLsb] word;
    data_t                      data;
    strb_t                      strb;
    wr_tag_t                    tag;
    logic                       err;
    logic                       last;  // carries the last beat of its burst
  } wr_word_t;

  logic acc_valid_d, acc_valid_q;
  data_t acc_data_d, acc_data_q;
  strb_t acc_strb_d, acc_strb_q;
  logic     word_ready;
  logic     word_push;
  wr_word_t word_in;

  assign beat_take = gen_valid_q && !w_empty && word_ready;
  assign word_push = beat_take && beat_closes;

  // Later beats win on overlapping lanes
  always_comb begin
    word_in.word = gen_q.addr[AddrW-1:AddrBankLsb];
    word_in.tag  = gen_tag_q;
    word_in.err  = gen_q.err;
    word_in.last = gen_last;
    word_in.strb = acc_valid_q ? (acc_strb_q | w_head.strb) : w_head.strb;
    for (int i = 0; i < StrbW; i++) begin
      word_in.data[i*8+:8] = (w_head.strb[i] || !acc_valid_q) ? w_head.data[i*8+:8] :
                                                                 acc_data_q[i*8+:8];
    end
  end

  always_comb begin
    acc_valid_d = acc_valid_q;
    acc_data_d  = acc_data_q;
    acc_strb_d  = acc_strb_q;

    if (beat_take) begin
      acc_valid_d = !beat_closes;
      acc_data_d  = word_in.data;
      acc_strb_d  = word_in.strb;
    end
  end

  // ==========================================================================
  // Issue register and skid
  // ==========================================================================

  // Merged words wait in a skid register when the bank holds the issue
  // register, so the bank grant loads only the issue register and never
  // reaches the W FIFO or the merge.
  logic issue_valid_d, issue_valid_q;
  wr_word_t issue_d, issue_q;
  logic skid_valid_d, skid_valid_q;
  wr_word_t skid_d, skid_q;
  logic bank_ready;
  logic issue_fire;
  logic issue_open;

  assign word_ready = !skid_valid_q;
  assign bank_ready = host_wr_ready_i[issue_q.word[AddrRowLsb-1:AddrBankLsb]];
  assign issue_fire = issue_valid_q && (issue_q.err || bank_ready);
  assign issue_open = !issue_valid_q || issue_fire;

  always_comb begin
    issue_valid_d = issue_valid_q;
    issue_d       = issue_q;
    skid_valid_d  = skid_valid_q;
    skid_d        = skid_q;

    if (issue_open) begin
      issue_valid_d = skid_valid_q || word_push;
      if (skid_valid_q) begin
        issue_d      = skid_q;
        skid_valid_d = 1'b0;
      end else if (word_push) begin
        issue_d = word_in;
      end
    end else if (word_push) begin
      skid_valid_d = 1'b1;
      skid_d       = word_in;
    end
  end

  assign host_wr_valid_o = issue_valid_q && !issue_q.err;
  assign host_wr_o.bank  = issue_q.word[AddrRowLsb-1:AddrBankLsb];
  assign host_wr_o.row   = issue_q.word[AddrW-1:AddrRowLsb];
  assign host_wr_o.data  = issue_q.data;
  assign host_wr_o.strb  = issue_q.strb;
  assign host_wr_o.tag   = issue_q.tag;

  // ==========================================================================
  // Accepted words and RMW results
  // ==========================================================================

  // Accepted words update the slot table one cycle later to keep the bank
  // grant off the slot counters. B moves one cycle, and the RMW result is
  // still two cycles away.
  logic     done_valid_q;
  logic     done_partial_q;
  logic     done_last_q;
  wr_tag_t  done_tag_q;
  logic     rmw_valid;
  rmw_rsp_t rmw;

  // One write beat is issued per cycle and the bank answers a fixed number
  // of cycles later, so at most one result arrives per cycle.
  always_comb begin
    rmw = '0;
    for (int b = 0; b < NumBanks; b++) begin
      rmw = rmw | (rmw_rsp_i[b] & {$bits(rmw_rsp_t) {rmw_rsp_valid_i[b]}});
    end
  end

  assign rmw_valid = |rmw_rsp_valid_i;

  // ==========================================================================
  // Slot table and B
  // ==========================================================================

  always_comb begin
    slot_valid_d  = slot_valid_q;
    slot_issued_d = slot_issued_q;
    slot_err_d    = slot_err_q;
    slot_id_d     = slot_id_q;
    slot_rmw_d    = slot_rmw_q;

    if (aw_handshake) begin
      slot_valid_d[alloc_ptr_q]  = 1'b1;
      slot_issued_d[alloc_ptr_q] = 1'b0;
      slot_err_d[alloc_ptr_q]    = aw_burst.err;
      slot_id_d[alloc_ptr_q]     = axi_awid_i;
    end

    if (done_valid_q && done_last_q) begin
      slot_issued_d[done_tag_q] = 1'b1;
    end

    for (int s = 0; s < AxiOutstand; s++) begin
      if (done_partial_q && (done_tag_q == wr_tag_t'(s)) &&
          !(rmw_valid && (rmw.tag == wr_tag_t'(s)))) begin
        slot_rmw_d[s] = slot_rmw_q[s] + 1'b1;
      end else if (rmw_valid && (rmw.tag == wr_tag_t'(s)) &&
                   !(done_partial_q && (done_tag_q == wr_tag_t'(s)))) begin
        slot_rmw_d[s] = slot_rmw_q[s] - 1'b1;
      end
    end

    if (rmw_valid && rmw.error) begin
      slot_err_d[rmw.tag] = 1'b1;
    end

    if (b_handshake) begin
      slot_valid_d[resp_ptr_q] = 1'b0;
    end
  end

  assign axi_bvalid_o = slot_valid_q[resp_ptr_q] && slot_issued_q[resp_ptr_q] &&
                        (slot_rmw_q[resp_ptr_q] == '0);
  assign axi_bid_o = slot_id_q[resp_ptr_q];
  assign axi_bresp_o = slot_err_q[resp_ptr_q] ? RespSlvErr : RespOkay;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_issued_q <= '0;
      slot_err_q    <= '0;
      for (int s = 0; s < AxiOutstand; s++) begin
        slot_id_q[s]  <= '0;
        slot_rmw_q[s] <= '0;
      end
      alloc_ptr_q    <= '0;
      resp_ptr_q     <= '0;
      gen_valid_q    <= 1'b0;
      gen_q          <= '0;
      gen_tag_q      <= '0;
      acc_valid_q    <= 1'b0;
      acc_strb_q     <= '0;
      issue_valid_q  <= 1'b0;
      issue_q        <= '0;
      skid_valid_q   <= 1'b0;
      skid_q         <= '0;
      done_valid_q   <= 1'b0;
      done_partial_q <= 1'b0;
      done_last_q    <= 1'b0;
      done_tag_q     <= '0;
    end else begin
      slot_valid_q   <= slot_valid_d;
      slot_issued_q  <= slot_issued_d;
      slot_err_q     <= slot_err_d;
      slot_id_q      <= slot_id_d;
      slot_rmw_q     <= slot_rmw_d;
      alloc_ptr_q    <= aw_handshake ? alloc_ptr_q + 1'b1 : alloc_ptr_q;
      resp_ptr_q     <= b_handshake ? resp_ptr_q + 1'b1 : resp_ptr_q;
      gen_valid_q    <= gen_valid_d;
      gen_q          <= gen_d;
      gen_tag_q      <= gen_tag_d;
      acc_valid_q    <= acc_valid_d;
      acc_strb_q     <= acc_strb_d;
      issue_valid_q  <= issue_valid_d;
      issue_q        <= issue_d;
      skid_valid_q   <= skid_valid_d;
      skid_q         <= skid_d;
      done_valid_q   <= issue_fire;
      done_partial_q <= issue_fire && !issue_q.err && (issue_q.strb != '1);
      done_last_q    <= issue_q.last;
      done_tag_q     <= issue_q.tag;
    end
  end

  // Merge data carries no reset
  always_ff @(posedge clk_i) begin
    acc_data_q <= acc_data_d;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [OutstandW-1:0] slots_in_use;

  always_comb begin
    slots_in_use = '0;
    for (int s = 0; s < AxiOutstand; s++) begin
      slots_in_use = slots_in_use + OutstandW'(slot_valid_q[s]);
    end
  end

  // AW and W from the master
  `HF_ASSERT(AwValidHeld, (axi_awvalid_i && !axi_awready_o) |=> axi_awvalid_i)
  `HF_ASSERT(AwPayloadHeld, (axi_awvalid_i && !axi_awready_o) |=> $stable(aw_burst))
  `HF_ASSERT(WValidHeld, (axi_wvalid_i && !axi_wready_o) |=> axi_wvalid_i)
  `HF_ASSERT(WPayloadHeld, (axi_wvalid_i && !axi_wready_o) |=> $stable(w_in))
  `HF_ASSERT_KNOWN(AwValidKnown, axi_awvalid_i)
  `HF_ASSERT_KNOWN(WValidKnown, axi_wvalid_i)

  // B to the master
  `HF_ASSERT(BValidHeld, (axi_bvalid_o && !axi_bready_i) |=> axi_bvalid_o)
  `HF_ASSERT(BPayloadHeld, (axi_bvalid_o && !axi_bready_i) |=> $stable({axi_bid_o, axi_bresp_o}))
  `HF_ASSERT_KNOWN(BValidKnown, axi_bvalid_o)

  // Beats to the banks
  `HF_ASSERT(HostWrHeld, (host_wr_valid_o && !bank_ready) |=> host_wr_valid_o && $stable(host_wr_o))
  `HF_ASSERT_KNOWN(HostWrValidKnown, host_wr_valid_o)
  `HF_ASSERT(SkidOnlyBehindIssue, skid_valid_q |-> issue_valid_q)
  `HF_ASSERT(MergeOnlyInBurst, acc_valid_q |-> gen_valid_q)

  // RMW results match partial beats in flight
  `HF_ASSERT(RmwOneHot, $onehot0(rmw_rsp_valid_i))
  `HF_ASSERT(RmwForLiveSlot, rmw_valid |-> (slot_valid_q[rmw.tag] && (slot_rmw_q[rmw.tag] != '0)))
  `HF_ASSERT(RmwCountNoWrap, done_partial_q |-> (slot_rmw_q[done_tag_q] != '1))

  // Slot bookkeeping
  `HF_ASSERT(WrOutstandingBound, slots_in_use <= OutstandW'(AxiOutstand))
  `HF_ASSERT(AwQueueBound, aw_count <= slots_in_use)
  `HF_ASSERT(IssueOnLiveSlot, issue_valid_q |-> slot_valid_q[issue_q.tag])
  `HF_ASSERT(IssuedOnlyOnce, (done_valid_q && done_last_q) |-> !slot_issued_q[done_tag_q])
  `HF_ASSERT(BAfterIssue, axi_bvalid_o |-> slot_issued_q[resp_ptr_q])
  `HF_ASSERT(WFifoBound, w_count <= WCountW'(WFifoDepth))
  `HF_ASSERT(AwQueueNoOverflow, aw_handshake |-> !aw_full)

  `HF_COVER(NarrowMerge, beat_take && acc_valid_q)
  `HF_COVER(SkidUsed, word_push && !issue_open)
  `HF_COVER(WBeforeAw, w_handshake && !gen_valid_q && aw_empty)
  `HF_COVER(RmwError, rmw_valid && rmw.error)
  `HF_COVER(BurstBackToBack, beat_take && gen_last && aw_pop)

endmodule : hf_axi_wr
