// ----------------------------------------------------------------------------
// hf_remap_seq.sv : remap access sequences on the bank port
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_remap_seq
  import hf_pkg::*;
  import hf_remap_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Sequence command
    input  logic      start_i,
    input  seq_kind_e kind_i,
    input  logic      repair_i,
    input  logic      copy_uncorr_i,
    input  row_t      row_i,
    input  phys_row_t target_i,
    output logic      ready_o,

    // Outcome
    output logic done_o,
    output logic commit_o,
    output logic aborted_o,
    output logic fail_any_o,
    output logic fail_multi_o,

    // Maintenance port
    output logic     mnt_valid_o,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_ready_i,
    output logic     mnt_close_o,
    input  logic     mnt_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Syndrome, bit position and the dropped flag are not needed here
    input  mnt_rsp_t mnt_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // Fault-table clear of the row left behind
    output logic      fault_clr_valid_o,
    output phys_row_t fault_clr_row_o
);

  localparam int unsigned TestLen = 8;
  localparam int unsigned StepW = $clog2(TestLen);
  localparam int unsigned PendW = 3;
  localparam int unsigned SeqAgeW = $clog2(MaxSeqLen + 2);

  localparam code_t PatZeros = '0;
  localparam code_t PatOnes = '1;
  localparam code_t PatAlt = {(CodeW / 8) {8'h55}};
  localparam code_t PatAltInv = {(CodeW / 8) {8'hAA}};

  typedef enum logic [2:0] {
    SeqIdle     = 3'd0,
    SeqIssue    = 3'd1,
    SeqWaitRead = 3'd2,
    SeqWrite    = 3'd3,
    SeqClose    = 3'd4,
    SeqDrain    = 3'd5,
    SeqJudge    = 3'd6,
    SeqReport   = 3'd7
  } seq_state_e;

  typedef logic [StepW-1:0] step_t;

  function automatic code_t pattern(logic [1:0] sel);
    unique case (sel)
      2'd0: return PatZeros;
      2'd1: return PatOnes;
      2'd2: return PatAlt;
      default: return PatAltInv;
    endcase
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  seq_state_e state_d, state_q;
  seq_kind_e kind_q;
  logic copy_uncorr_q;
  phys_row_t target_q;
  step_t step_d, step_q;
  step_t rsp_index_q;
  logic [PendW-1:0] pending_q;
  code_t data_q;
  phys_row_t read_row_q;
  code_t mask_q;

  logic grant;
  logic rsp_mine;

  assign grant    = mnt_valid_o && mnt_ready_i;
  assign rsp_mine = mnt_rsp_valid_i && (mnt_rsp_i.src == MntRemap);

  // ==========================================================================
  // Request
  // ==========================================================================

  // Valid, row and flags leave from flops because the bank looks the row up
  // and arbitrates on them in the same cycle. The write data goes straight
  // to the macro and may come later in the cycle.
  logic req_valid_d, req_valid_q;
  mnt_req_t req_d, req_q;

  function automatic mnt_req_t test_req(step_t step, phys_row_t target);
    mnt_req_t req;
    req       = '0;
    req.write = !step[0];
    req.phys  = 1'b1;
    req.row   = target;
    req.first = (step == '0);
    req.last  = (step == step_t'(TestLen - 1));
    return req;
  endfunction

  always_comb begin
    mnt_req_o       = req_q;
    mnt_req_o.wdata = (state_q == SeqWrite) ? data_q : pattern(step_q[StepW-1:1]);
  end

  assign mnt_valid_o = req_valid_q;
  assign mnt_close_o = (state_q == SeqClose);

  // ==========================================================================
  // Control
  // ==========================================================================

  logic read_uncorr;

  assign read_uncorr = (mnt_rsp_i.status == EccUncorr);

  always_comb begin
    state_d     = state_q;
    step_d      = step_q;
    req_valid_d = req_valid_q;
    req_d       = req_q;
    done_o      = 1'b0;
    commit_o    = 1'b0;
    aborted_o   = 1'b0;

    unique case (state_q)
      SeqIdle: begin
        if (start_i) begin
          state_d     = SeqIssue;
          step_d      = '0;
          req_valid_d = 1'b1;
          if (kind_i == SeqTest) begin
            req_d = test_req('0, target_i);
          end else begin
            req_d       = '0;
            req_d.row   = {1'b0, row_i};
            req_d.first = 1'b1;
            req_d.lock  = 1'b1;
          end
          // Only the opening request of a repair ranks above the host
          req_d.repair = repair_i;
        end
      end
      SeqIssue: begin
        if (grant) begin
          if (kind_q != SeqTest) begin
            state_d     = SeqWaitRead;
            req_valid_d = 1'b0;
          end else if (step_q == step_t'(TestLen - 1)) begin
            state_d     = SeqDrain;
            req_valid_d = 1'b0;
          end else begin
            step_d = step_q + 1'b1;
            req_d  = test_req(step_q + 1'b1, target_q);
          end
        end
      end
      SeqWaitRead: begin
        // An uncorrectable word is never copied, neither into a spare nor
        // back home, because a faulty cell in the target could turn it into
        // a silent miscorrection. The sequence closes without a write. Before
        // the initialization sweep the array holds no data, so a migration
        // then copies what it read and the sweep overwrites it.
        if (rsp_mine && read_uncorr && !((kind_q == SeqMove) && copy_uncorr_q)) begin
          state_d = SeqClose;
        end else if (rsp_mine) begin
          state_d     = SeqWrite;
          req_valid_d = 1'b1;
          req_d       = '0;
          req_d.write = 1'b1;
          req_d.phys  = 1'b1;
          req_d.row   = target_q;
          req_d.last  = 1'b1;
        end
      end
      SeqWrite: begin
        commit_o = mnt_ready_i;
        done_o   = mnt_ready_i;
        if (mnt_ready_i) begin
          state_d     = SeqDrain;
          req_valid_d = 1'b0;
        end
      end
      SeqClose: begin
        done_o    = 1'b1;
        aborted_o = 1'b1;
        state_d   = SeqIdle;
      end
      SeqDrain: begin
        if (kind_q == SeqTest) begin
          if (rsp_mine && (rsp_index_q == step_t'(TestLen - 1))) begin
            state_d = SeqJudge;
          end
        end else if (pending_q == '0) begin
          state_d = SeqIdle;
        end
      end
      SeqJudge: begin
        state_d = SeqReport;
      end
      SeqReport: begin
        done_o  = 1'b1;
        state_d = SeqIdle;
      end
      default: state_d = SeqIdle;
    endcase
  end

  assign ready_o = (state_q == SeqIdle) && (pending_q == '0);

  // ==========================================================================
  // Test verdict
  // ==========================================================================

  // Two or more failing bits, as a tree over bytes: no carry chain through
  // the 72-bit mask
  localparam int unsigned NumBytes = CodeW / 8;

  logic [NumBytes-1:0] byte_any;
  logic [NumBytes-1:0] byte_multi;
  logic                mask_any;
  logic                mask_multi;
  logic fail_any_q, fail_multi_q;

  always_comb begin
    for (int b = 0; b < NumBytes; b++) begin
      byte_any[b]   = (mask_q[8*b+:8] != '0);
      byte_multi[b] = ((mask_q[8*b+:8] & (mask_q[8*b+:8] - 8'd1)) != '0);
    end
  end

  assign mask_any   = (byte_any != '0);
  assign mask_multi = (byte_multi != '0) || ((byte_any & (byte_any - 1'b1)) != '0);

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SeqIdle;
      fail_any_q    <= 1'b0;
      fail_multi_q  <= 1'b0;
      req_valid_q   <= 1'b0;
      req_q         <= '0;
      kind_q        <= SeqTest;
      copy_uncorr_q <= 1'b0;
      target_q      <= '0;
      step_q        <= '0;
      rsp_index_q   <= '0;
      pending_q     <= '0;
      data_q        <= '0;
      read_row_q    <= '0;
      mask_q        <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == SeqJudge) begin
        fail_any_q   <= mask_any;
        fail_multi_q <= mask_multi;
      end
      req_valid_q <= req_valid_d;
      req_q       <= req_d;
      step_q      <= step_d;
      pending_q   <= pending_q + PendW'(grant) - PendW'(rsp_mine);

      if (start_i && ready_o) begin
        copy_uncorr_q <= copy_uncorr_i;
        kind_q        <= kind_i;
        target_q      <= target_i;
        rsp_index_q   <= '0;
        mask_q        <= '0;
      end

      // Test reads compare the raw word with the pattern written before
      if (rsp_mine && (kind_q == SeqTest)) begin
        rsp_index_q <= rsp_index_q + 1'b1;
        if (rsp_index_q[0]) begin
          mask_q <= mask_q | (mnt_rsp_i.raw ^ pattern(rsp_index_q[StepW-1:1]));
        end
      end

      if (rsp_mine && (state_q == SeqWaitRead)) begin
        data_q     <= mnt_rsp_i.fixed;
        read_row_q <= mnt_rsp_i.row;
      end
    end
  end

  assign fail_any_o        = fail_any_q;
  assign fail_multi_o      = fail_multi_q;
  // The row left behind leaves the fault table in the step that releases
  // the lock: the old home or spare row of a migration, the freed spare of a
  // copy-back
  assign fault_clr_valid_o = commit_o;
  assign fault_clr_row_o   = read_row_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Sequence length from the first grant to the last grant or the close
  logic seq_open_q;
  logic [SeqAgeW-1:0] seq_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_open_q <= 1'b0;
      seq_age_q  <= '0;
    end else if (grant && mnt_req_o.first && !mnt_req_o.last) begin
      seq_open_q <= 1'b1;
      seq_age_q  <= SeqAgeW'(1);
    end else if ((grant && mnt_req_o.last) || mnt_close_o) begin
      seq_open_q <= 1'b0;
    end else if (seq_open_q) begin
      seq_age_q <= seq_age_q + 1'b1;
    end
  end

  `HF_ASSERT(SeqLength_A, seq_open_q |-> seq_age_q < SeqAgeW'(MaxSeqLen))
  `HF_ASSERT(ValidInIssue_A, mnt_valid_o == (state_q == SeqIssue || state_q == SeqWrite))
  `HF_ASSERT(ReqHold_A, mnt_valid_o && !mnt_ready_i |=> mnt_valid_o && $stable(mnt_req_o))
  `HF_ASSERT(StartWhenReady_A, start_i |-> ready_o)
  `HF_ASSERT(
      LockOnlyToMove_A,
      mnt_valid_o && mnt_req_o.lock |-> mnt_req_o.first && !mnt_req_o.phys && !mnt_req_o.write)
  `HF_ASSERT(LogicalOnlyLocked_A, mnt_valid_o && !mnt_req_o.phys |-> mnt_req_o.lock)
  `HF_ASSERT(OwnerNoReopen_A, mnt_valid_o && mnt_req_o.first |-> !seq_open_q)
  `HF_ASSERT(CloseInSeq_A, mnt_close_o |-> seq_open_q)
  `HF_ASSERT(PendingBound_A, pending_q <= PendW'(3))
  `HF_ASSERT(NoStrayAnswer_A, rsp_mine |-> pending_q != '0)
  `HF_ASSERT_KNOWN(ValidKnown_A, {mnt_valid_o, mnt_close_o, fault_clr_valid_o})

  `HF_COVER(CopyAborted_C, aborted_o)
  `HF_ASSERT(
      VerdictMatchesMask_A,
      done_o && kind_q == SeqTest |-> fail_any_q == (mask_q != '0) && fail_multi_q == ($countones
      (mask_q) >= 2))
  `HF_COVER(TestFailed_C, done_o && kind_q == SeqTest && fail_any_q)
  `HF_COVER(IssueWaits_C, mnt_valid_o && !mnt_ready_i)

endmodule : hf_remap_seq
