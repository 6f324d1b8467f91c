// ----------------------------------------------------------------------------
// hf_axi_rd.sv : AXI read channels, beat issue and R buffer
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_axi_rd
  import hf_pkg::*;
  import hf_axi_pkg::*;
(
    input logic clk_i,
    // Assertion disable clauses sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable_i,

    input  axi_id_t        axi_arid_i,
    input  addr_t          axi_araddr_i,
    input  axi_len_t       axi_arlen_i,
    input  logic     [2:0] axi_arsize_i,
    input  logic     [1:0] axi_arburst_i,
    input  logic           axi_arvalid_i,
    output logic           axi_arready_o,

    output axi_id_t       axi_rid_o,
    output data_t         axi_rdata_o,
    output logic    [1:0] axi_rresp_o,
    output logic          axi_rlast_o,
    output logic          axi_rvalid_o,
    input  logic          axi_rready_i,

    output logic                    host_rd_valid_o,
    output host_rd_t                host_rd_o,
    input  logic     [NumBanks-1:0] host_rd_ready_i,

    input logic      [NumBanks-1:0] host_rsp_valid_i,
    input host_rsp_t [NumBanks-1:0] host_rsp_i
);

  // ==========================================================================
  // AR acceptance
  // ==========================================================================

  logic [OutstandW-1:0] outstanding_d, outstanding_q;
  logic       ar_handshake;
  logic       r_handshake;
  logic       r_last_handshake;
  axi_burst_t ar_burst;

  assign axi_arready_o    = enable_i && (outstanding_q != OutstandW'(AxiOutstand));
  assign ar_handshake     = axi_arvalid_i && axi_arready_o;
  assign r_handshake      = axi_rvalid_o && axi_rready_i;
  assign r_last_handshake = r_handshake && axi_rlast_o;

  hf_axi_cmd u_ar_cmd (
      .id_i   (axi_arid_i),
      .addr_i (axi_araddr_i),
      .len_i  (axi_arlen_i),
      .size_i (axi_arsize_i),
      .burst_i(axi_arburst_i),
      .burst_o(ar_burst)
  );

  always_comb begin
    outstanding_d = outstanding_q;
    if (ar_handshake && !r_last_handshake) begin
      outstanding_d = outstanding_q + 1'b1;
    end else if (r_last_handshake && !ar_handshake) begin
      outstanding_d = outstanding_q - 1'b1;
    end
  end

  // ==========================================================================
  // AR queue
  // ==========================================================================

  logic                       ar_push;
  logic                       ar_pop;
  logic                       ar_full;
  logic                       ar_empty;
  axi_burst_t                 ar_head;
  logic       [OutstandW-1:0] ar_count;

  hf_fifo #(
      .Width      ($bits(axi_burst_t)),
      .Depth      (AxiOutstand),
      .PassThrough(1'b1)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (ar_push),
      .push_data_i(ar_burst),
      .full_o     (ar_full),
      .pop_i      (ar_pop),
      .pop_data_o (ar_head),
      .empty_o    (ar_empty),
      .count_o    (ar_count)
  );

  // ==========================================================================
  // Issue register
  // ==========================================================================

  // The register holds the current beat. Its address field is the beat
  // address and its length field counts the beats left after it.
  logic issue_valid_d, issue_valid_q;
  axi_burst_t issue_d, issue_q;
  logic [CreditW-1:0] credits_d, credits_q;
  logic credit_ok;
  logic bank_ready;
  logic issue_last;
  logic issue_fire;
  logic issue_load;
  logic ar_pending;
  axi_burst_t ar_next;
  addr_t next_addr;

  hf_axi_beat u_rd_beat (
      .addr_i     (issue_q.addr),
      .size_i     (issue_q.size),
      .wrap_i     (issue_q.wrap),
      .wrap_mask_i(issue_q.wrap_mask),
      .next_o     (next_addr)
  );

  assign credit_ok  = (credits_q != '0);
  assign bank_ready = host_rd_ready_i[issue_q.addr[AddrRowLsb-1:AddrBankLsb]];
  assign issue_last = (issue_q.len == '0);
  assign issue_fire = issue_valid_q && credit_ok && (issue_q.err || bank_ready);

  // Load the next burst behind the last beat so bursts stream back to back.
  // Every accepted AR is written to the queue, and one that arrives at an
  // empty queue passes through to the issue register in the same cycle. The
  // bank grant then reaches only the queue pointers, not its storage.
  assign issue_load = !issue_valid_q || (issue_fire && issue_last);
  assign ar_push    = ar_handshake;
  assign ar_pending = !ar_empty || ar_handshake;
  assign ar_pop     = issue_load && ar_pending;
  assign ar_next    = ar_empty ? ar_burst : ar_head;

  always_comb begin
    issue_valid_d = issue_valid_q;
    issue_d       = issue_q;

    if (issue_load) begin
      issue_valid_d = ar_pending;
      if (ar_pending) begin
        issue_d = ar_next;
      end
    end else if (issue_fire) begin
      issue_d.addr = next_addr;
      issue_d.len  = issue_q.len - 1'b1;
    end
  end

  assign host_rd_valid_o = issue_valid_q && credit_ok && !issue_q.err;
  assign host_rd_o.bank  = issue_q.addr[AddrRowLsb-1:AddrBankLsb];
  assign host_rd_o.row   = issue_q.addr[AddrW-1:AddrRowLsb];

  // ==========================================================================
  // Beat tags beside the bank pipeline
  // ==========================================================================

  // Error beats travel the same number of cycles as bank reads, so they
  // reach the R buffer in issue order.
  rd_tag_t tag_q[BankLatency];
  rd_tag_t tag_in;
  rd_tag_t tag_out;

  assign tag_in.valid = issue_fire;
  assign tag_in.id    = issue_q.id;
  assign tag_in.last  = issue_last;
  assign tag_in.err   = issue_q.err;
  assign tag_out      = tag_q[BankLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < BankLatency; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      tag_q[0] <= tag_in;
      for (int i = 1; i < BankLatency; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // ==========================================================================
  // Bank response
  // ==========================================================================

  logic      rsp_valid;
  host_rsp_t rsp;

  // At most one bank answers per cycle, so an AND-OR mux is enough
  always_comb begin
    rsp = '0;
    for (int b = 0; b < NumBanks; b++) begin
      rsp = rsp | (host_rsp_i[b] & {$bits(host_rsp_t) {host_rsp_valid_i[b]}});
    end
  end

  assign rsp_valid = |host_rsp_valid_i;

  // ==========================================================================
  // R buffer
  // ==========================================================================

  logic                  rbuf_push;
  logic                  rbuf_full;
  logic                  rbuf_empty;
  logic    [CreditW-1:0] rbuf_count;
  r_beat_t               rbuf_in;
  r_beat_t               rbuf_head;
  logic                  beat_error;

  assign beat_error   = tag_out.err || rsp.error;
  assign rbuf_push    = tag_out.valid;
  assign rbuf_in.id   = tag_out.id;
  assign rbuf_in.last = tag_out.last;
  // The bank already zeroes flagged data, so only error bursts are masked
  // here to keep the late error flag off the data path.
  assign rbuf_in.data = tag_out.err ? '0 : rsp.data;
  assign rbuf_in.resp = beat_error ? RespSlvErr : RespOkay;

  hf_fifo #(
      .Width($bits(r_beat_t)),
      .Depth(RBufDepth)
  ) u_r_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rbuf_push),
      .push_data_i(rbuf_in),
      .full_o     (rbuf_full),
      .pop_i      (r_handshake),
      .pop_data_o (rbuf_head),
      .empty_o    (rbuf_empty),
      .count_o    (rbuf_count)
  );

  // Buffer entries carry no reset, so the payload is forced to zero while
  // RVALID is low to keep the port known from reset on.
  assign axi_rvalid_o = !rbuf_empty;
  assign axi_rid_o    = axi_rvalid_o ? rbuf_head.id : '0;
  assign axi_rdata_o  = axi_rvalid_o ? rbuf_head.data : '0;
  assign axi_rresp_o  = axi_rvalid_o ? rbuf_head.resp : RespOkay;
  assign axi_rlast_o  = axi_rvalid_o && rbuf_head.last;

  // Credits count free R buffer entries less the beats in flight
  always_comb begin
    credits_d = credits_q;
    if (issue_fire && !r_handshake) begin
      credits_d = credits_q - 1'b1;
    end else if (r_handshake && !issue_fire) begin
      credits_d = credits_q + 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      credits_q     <= CreditW'(RBufDepth);
      issue_valid_q <= 1'b0;
      issue_q       <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      credits_q     <= credits_d;
      issue_valid_q <= issue_valid_d;
      issue_q       <= issue_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [CreditW-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < BankLatency; i++) begin
      in_flight = in_flight + CreditW'(tag_q[i].valid);
    end
  end

  // AR from the master
  `HF_ASSERT(ArValidHeld, (axi_arvalid_i && !axi_arready_o) |=> axi_arvalid_i)
  `HF_ASSERT(ArPayloadHeld, (axi_arvalid_i && !axi_arready_o) |=> $stable(ar_burst))
  `HF_ASSERT_KNOWN(ArValidKnown, axi_arvalid_i)

  // R to the master
  `HF_ASSERT(RValidHeld, (axi_rvalid_o && !axi_rready_i) |=> axi_rvalid_o)
  `HF_ASSERT(RPayloadHeld, (axi_rvalid_o && !axi_rready_i) |=> $stable(rbuf_head))
  `HF_ASSERT_KNOWN(RValidKnown, axi_rvalid_o)
  `HF_ASSERT_KNOWN(RPayloadKnown, {axi_rid_o, axi_rresp_o, axi_rlast_o})

  // Beats to the banks
  `HF_ASSERT(HostRdHeld, (host_rd_valid_o && !bank_ready) |=> host_rd_valid_o && $stable(host_rd_o))
  `HF_ASSERT_KNOWN(HostRdValidKnown, host_rd_valid_o)

  // Bank answers line up with the tags
  `HF_ASSERT(RspOneHot, $onehot0(host_rsp_valid_i))
  `HF_ASSERT(RspFlaggedZero, (rsp_valid && rsp.error) |-> (rsp.data == '0))
  `HF_ASSERT(RspMatchesTag, rsp_valid == (tag_out.valid && !tag_out.err))

  // Bounds and accounting
  `HF_ASSERT(RdOutstandingBound, outstanding_q <= OutstandW'(AxiOutstand))
  `HF_ASSERT(RdQueueBound, ar_count <= outstanding_q)
  `HF_ASSERT(RLastOutstanding, r_last_handshake |-> (outstanding_q != '0))
  `HF_ASSERT(RBufNoOverflow, rbuf_push |-> (!rbuf_full || r_handshake))
  `HF_ASSERT(RCreditsBound, credits_q <= CreditW'(RBufDepth))
  `HF_ASSERT(RCreditsBalance, (credits_q + rbuf_count + in_flight) == CreditW'(RBufDepth))
  `HF_ASSERT(ArQueueNoOverflow, ar_push |-> !ar_full)
  `HF_ASSERT(ArQueueOnlyBehindIssue, !ar_empty |-> issue_valid_q)

  `HF_COVER(ArPassThrough, ar_pop && ar_empty)
  `HF_COVER(BurstBackToBack, issue_fire && issue_last && ar_pop)
  `HF_COVER(CreditStall, issue_valid_q && !credit_ok)
  `HF_COVER(ErrorBeatIssued, issue_fire && issue_q.err)

endmodule : hf_axi_rd
