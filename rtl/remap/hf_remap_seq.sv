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
    input  logic      long_i,
    input  logic      blank_i,
    input  row_t      row_i,
    input  phys_row_t target_i,
    input  logic      cut_i,
    output logic      taken_o,
    output logic      idle_o,

    // Outcome
    output logic verdict_o,
    output logic fail_any_o,
    output logic fail_multi_o,
    output logic commit_o,
    output logic aborted_o,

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

  localparam int unsigned StepW = $clog2(TestLongLen);
  localparam int unsigned SeqAgeW = $clog2(MaxSeqLen + 2);
  localparam int unsigned RspLatency = 3;
  localparam int unsigned IdW = 2;

  localparam code_t PatZeros = '0;
  localparam code_t PatOnes = '1;
  localparam code_t PatAlt = {(CodeW / 8) {8'h55}};
  localparam code_t PatAltInv = {(CodeW / 8) {8'hAA}};

  typedef enum logic [2:0] {
    StepIdle  = 3'd0,
    StepTest  = 3'd1,  // test steps on one physical row
    StepRead  = 3'd2,  // locked read of a move or copy-back
    StepHome  = 3'd3,  // copy-back home row check
    StepWait  = 3'd4,  // read answer or home row verdict
    StepWrite = 3'd5,
    StepClose = 3'd6
  } seq_state_e;

  // Kind of answer an access gives, with the sequence that made it
  typedef enum logic [1:0] {
    TagNone = 2'd0,
    TagTest = 2'd1,
    TagRead = 2'd2,
    TagHome = 2'd3
  } tag_kind_e;

  typedef logic [StepW-1:0] step_t;
  typedef logic [IdW-1:0] seq_id_t;

  typedef struct packed {
    logic      valid;
    tag_kind_e kind;
    step_t     step;
    seq_id_t   id;
  } tag_t;

  function automatic code_t pattern(logic [1:0] sel);
    unique case (sel)
      2'd0: return PatZeros;
      2'd1: return PatOnes;
      2'd2: return PatAlt;
      default: return PatAltInv;
    endcase
  endfunction

  // Test step: write a pattern, read it back, and the reads that hold a long
  // test open
  function automatic mnt_req_t test_req(step_t step, step_t len, phys_row_t target, logic cut);
    mnt_req_t req;
    req       = '0;
    req.write = (step < step_t'(TestLen)) && !step[0];
    req.phys  = 1'b1;
    req.row   = target;
    req.first = (step == '0);
    req.last  = (step == len - 1'b1) || (cut && (step != '0));
    return req;
  endfunction

  // Copy-back home row check: zeros at step 1, read, ones at step 3, read
  function automatic mnt_req_t home_req(logic write, phys_row_t target);
    mnt_req_t req;
    req       = '0;
    req.write = write;
    req.phys  = 1'b1;
    req.row   = target;
    return req;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  seq_state_e state_d, state_q;
  seq_kind_e kind_q;
  logic long_q;
  logic blank_q;
  phys_row_t target_q;
  step_t step_d, step_q;
  seq_id_t id_q;
  code_t data_q;
  phys_row_t read_row_q;
  logic read_bad_q;
  code_t mask_q;
  logic req_valid_d, req_valid_q;
  mnt_req_t req_d, req_q;
  tag_t [RspLatency-1:0] tag_q;

  logic grant;
  logic rsp_mine;
  tag_t rsp_tag;
  logic rsp_current;
  logic free_now;
  logic swap;

  assign grant = mnt_valid_o && mnt_ready_i;
  assign rsp_mine = mnt_rsp_valid_i && (mnt_rsp_i.src == MntRemap);
  assign rsp_tag = tag_q[RspLatency-1];
  assign rsp_current = rsp_mine && (rsp_tag.kind != TagNone) && (rsp_tag.id == id_q);

  // A new sequence is taken when the port is free, at the grant of the last
  // access of the one before, or in the close cycle of the one before
  assign free_now = (state_q == StepIdle) || (state_q == StepClose) ||
                    (req_valid_q && req_q.last && mnt_ready_i);

  // A repair takes the place of a test off the repair path whose first
  // request still waits, so a command never queues behind it
  assign swap = (state_q == StepTest) && req_valid_q && req_q.first && !req_q.repair &&
                !mnt_ready_i && repair_i;
  assign taken_o = start_i && (free_now || swap);
  assign idle_o = (state_q == StepIdle);

  // ==========================================================================
  // Request
  // ==========================================================================

  // Valid, row and flags leave from flops because the bank looks the row up
  // and arbitrates on them in the same cycle. The write data goes straight
  // to the macro and may come later in the cycle.
  always_comb begin
    mnt_req_o = req_q;
    if (state_q == StepWrite) begin
      mnt_req_o.wdata = data_q;
    end else if (state_q == StepHome) begin
      mnt_req_o.wdata = step_q[1] ? PatOnes : PatZeros;
    end else begin
      mnt_req_o.wdata = pattern(step_q[2:1]);
    end
  end

  assign mnt_valid_o = req_valid_q;
  assign mnt_close_o = (state_q == StepClose);

  // ==========================================================================
  // Answers
  // ==========================================================================

  logic  read_uncorr;
  code_t rsp_fail;
  code_t mask_next;
  logic  test_verdict;
  logic  home_verdict;
  logic  read_answer;

  logic  read_bad_now;
  logic  copy_bad;

  assign read_uncorr = (mnt_rsp_i.status == EccUncorr);
  assign read_answer = rsp_current && (rsp_tag.kind == TagRead);
  assign read_bad_now = read_answer && read_uncorr;
  assign copy_bad = !blank_q && (read_bad_now || read_bad_q);
  assign test_verdict = rsp_current && (rsp_tag.kind == TagTest) &&
                        (rsp_tag.step == step_t'(TestLen - 1));
  assign home_verdict = rsp_current && (rsp_tag.kind == TagHome) && (rsp_tag.step == step_t'(4));

  always_comb begin
    rsp_fail = '0;
    if (rsp_current && (rsp_tag.kind == TagTest) && rsp_tag.step[0] &&
        (rsp_tag.step < step_t'(TestLen))) begin
      rsp_fail = mnt_rsp_i.raw ^ pattern(rsp_tag.step[2:1]);
    end else if (rsp_current && (rsp_tag.kind == TagHome) && !rsp_tag.step[0]) begin
      rsp_fail = mnt_rsp_i.raw ^ ((rsp_tag.step == step_t'(4)) ? PatOnes : PatZeros);
    end
  end

  assign mask_next = mask_q | rsp_fail;

  // Two or more failing bits, as a tree over bytes: no carry chain through
  // the 72-bit mask
  localparam int unsigned NumBytes = CodeW / 8;

  logic [NumBytes-1:0] byte_any;
  logic [NumBytes-1:0] byte_multi;
  logic                mask_any;
  logic                mask_multi;

  always_comb begin
    for (int b = 0; b < NumBytes; b++) begin
      byte_any[b]   = (mask_next[8*b+:8] != '0);
      byte_multi[b] = ((mask_next[8*b+:8] & (mask_next[8*b+:8] - 8'd1)) != '0);
    end
  end

  assign mask_any   = (byte_any != '0);
  assign mask_multi = (byte_multi != '0) || ((byte_any & (byte_any - 1'b1)) != '0);

  assign verdict_o    = test_verdict;
  assign fail_any_o   = mask_any;
  assign fail_multi_o = mask_multi;

  // ==========================================================================
  // Control
  // ==========================================================================

  step_t test_len;

  assign test_len = long_q ? step_t'(TestLongLen) : step_t'(TestLen);

  always_comb begin
    state_d     = state_q;
    step_d      = step_q;
    req_valid_d = req_valid_q;
    req_d       = req_q;
    commit_o    = 1'b0;
    aborted_o   = 1'b0;

    unique case (state_q)
      StepTest: begin
        if (grant && req_q.last) begin
          state_d     = StepIdle;
          req_valid_d = 1'b0;
        end else if (grant) begin
          step_d = step_q + 1'b1;
          req_d  = test_req(step_q + 1'b1, test_len, target_q, cut_i);
        end
      end
      StepRead: begin
        if (grant && (kind_q == SeqCopy)) begin
          state_d = StepHome;
          step_d  = step_t'(1);
          req_d   = home_req(1'b1, target_q);
        end else if (grant) begin
          state_d     = StepWait;
          req_valid_d = 1'b0;
        end
      end
      // An uncorrectable spare read stops the check at once
      StepHome: begin
        if (grant && copy_bad) begin
          state_d     = StepClose;
          req_valid_d = 1'b0;
        end else if (grant && (step_q == step_t'(4))) begin
          state_d     = StepWait;
          req_valid_d = 1'b0;
        end else if (grant) begin
          step_d = step_q + 1'b1;
          req_d  = home_req(!step_q[0], target_q);
        end
      end
      // An uncorrectable word is never copied, neither into a spare nor
      // back home, because a faulty cell in the target could turn it into
      // a silent miscorrection. Before the initialization sweep has ended a
      // word holds zero or nothing, so the zero codeword is written whatever
      // the read found. A home row with two or more failing bits keeps the
      // word in its spare.
      StepWait: begin
        if ((kind_q == SeqMove) && read_answer) begin
          if (read_uncorr && !blank_q) begin
            state_d = StepClose;
          end else begin
            state_d     = StepWrite;
            req_valid_d = 1'b1;
            req_d       = '0;
            req_d.write = 1'b1;
            req_d.phys  = 1'b1;
            req_d.row   = target_q;
            req_d.last  = 1'b1;
          end
        end else if ((kind_q == SeqCopy) && copy_bad) begin
          state_d = StepClose;
        end else if ((kind_q == SeqCopy) && home_verdict) begin
          if (mask_multi) begin
            state_d = StepClose;
          end else begin
            state_d     = StepWrite;
            req_valid_d = 1'b1;
            req_d       = '0;
            req_d.write = 1'b1;
            req_d.phys  = 1'b1;
            req_d.row   = target_q;
            req_d.last  = 1'b1;
          end
        end
      end
      StepWrite: begin
        commit_o = mnt_ready_i;
        if (mnt_ready_i) begin
          state_d     = StepIdle;
          req_valid_d = 1'b0;
        end
      end
      StepClose: begin
        aborted_o = 1'b1;
        state_d   = StepIdle;
      end
      default: state_d = StepIdle;
    endcase

    // A sequence taken at the end of the one before follows it back to back
    // and carries the chain flag
    if (taken_o) begin
      step_d      = '0;
      req_valid_d = 1'b1;
      if (kind_i == SeqTest) begin
        state_d = StepTest;
        req_d   = test_req('0, long_i ? step_t'(TestLongLen) : step_t'(TestLen), target_i, 1'b0);
      end else begin
        state_d     = StepRead;
        req_d       = '0;
        req_d.row   = {1'b0, row_i};
        req_d.first = 1'b1;
        req_d.lock  = 1'b1;
      end
      req_d.repair = repair_i;
      req_d.chain  = repair_i && (state_q != StepIdle) && !swap;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  tag_t grant_tag;

  always_comb begin
    grant_tag = '{valid: grant, kind: TagNone, step: step_q, id: id_q};
    if (grant) begin
      unique case (state_q)
        StepTest: grant_tag.kind = TagTest;
        StepRead: grant_tag.kind = TagRead;
        StepHome: grant_tag.kind = TagHome;
        default:  grant_tag.kind = TagNone;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StepIdle;
      req_valid_q <= 1'b0;
      req_q       <= '0;
      kind_q      <= SeqTest;
      long_q      <= 1'b0;
      blank_q     <= 1'b0;
      target_q    <= '0;
      step_q      <= '0;
      id_q        <= '0;
      tag_q       <= '0;
      data_q      <= '0;
      read_row_q  <= '0;
      read_bad_q  <= 1'b0;
      mask_q      <= '0;
    end else begin
      state_q     <= state_d;
      req_valid_q <= req_valid_d;
      req_q       <= req_d;
      step_q      <= step_d;
      tag_q       <= {tag_q[RspLatency-2:0], grant_tag};
      mask_q      <= mask_next;

      // The lock holds host writes off the word from its first grant, and
      // no host write is taken before the sweep has ended
      if (grant && (state_q == StepRead)) begin
        blank_q <= blank_i;
      end

      if (read_answer) begin
        data_q     <= blank_q ? '0 : mnt_rsp_i.fixed;
        read_row_q <= mnt_rsp_i.row;
        read_bad_q <= read_uncorr;
      end

      if (taken_o) begin
        kind_q     <= kind_i;
        long_q     <= long_i;
        target_q   <= target_i;
        id_q       <= id_q + 1'b1;
        mask_q     <= '0;
        read_bad_q <= 1'b0;
      end
    end
  end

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

  // Locked sequences make their last access by slot 10
  logic locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
    end else if (grant && mnt_req_o.first) begin
      locked_q <= mnt_req_o.lock;
    end
  end

  `HF_ASSERT(SeqLength_A, seq_open_q |-> seq_age_q < SeqAgeW'(MaxSeqLen))
  `HF_ASSERT(LockedLastAccess_A, seq_open_q && locked_q && grant |-> seq_age_q <= SeqAgeW'(10))
  `HF_ASSERT(ValidInIssue_A,
             mnt_valid_o == (state_q inside {StepTest, StepRead, StepHome, StepWrite}))
  `HF_ASSERT(ReqHold_A, mnt_valid_o && !mnt_ready_i && !taken_o |=> mnt_valid_o && $stable
                        (mnt_req_o))
  `HF_ASSERT(TakenWhenFree_A, taken_o |-> start_i && (free_now || swap))
  `HF_ASSERT(SwapOnlyUnstarted_A,
             taken_o && !free_now |-> mnt_req_o.first && !mnt_req_o.repair && repair_i)
  `HF_ASSERT(
      SwapStartsRepair_A,
      taken_o && !free_now |=> mnt_valid_o && mnt_req_o.first && mnt_req_o.repair && !mnt_req_o.chain)
  `HF_ASSERT(
      LockOnlyToMove_A,
      mnt_valid_o && mnt_req_o.lock |-> mnt_req_o.first && !mnt_req_o.phys && !mnt_req_o.write)
  `HF_ASSERT(LogicalOnlyLocked_A, mnt_valid_o && !mnt_req_o.phys |-> mnt_req_o.lock)
  `HF_ASSERT(OwnerNoReopen_A, mnt_valid_o && mnt_req_o.first |-> !seq_open_q)
  `HF_ASSERT(CloseInSeq_A, mnt_close_o |-> seq_open_q)
  `HF_ASSERT(ChainBackToBack_A,
             mnt_valid_o && mnt_req_o.chain |-> mnt_req_o.first && mnt_req_o.repair)
  `HF_ASSERT(AnswerTagged_A, rsp_mine |-> rsp_tag.valid)
  `HF_ASSERT(TaggedAnswered_A, rsp_tag.valid |-> rsp_mine)
  `HF_ASSERT_KNOWN(ValidKnown_A, {mnt_valid_o, mnt_close_o, fault_clr_valid_o})

  `HF_COVER(CopyAborted_C, aborted_o && kind_q == SeqCopy)
  `HF_COVER(HomeCheckFailed_C, home_verdict && !read_bad_q && mask_multi)
  `HF_COVER(TestFailed_C, verdict_o && fail_any_o)
  `HF_COVER(IssueWaits_C, mnt_valid_o && !mnt_ready_i)
  `HF_COVER(BackToBack_C, taken_o && state_q != StepIdle)
  `HF_COVER(Swap_C, taken_o && !free_now)
  `HF_COVER(TestCut_C, grant && state_q == StepTest && req_q.last && step_q < step_t'(TestLen - 1))

endmodule : hf_remap_seq
