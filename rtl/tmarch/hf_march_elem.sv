// ----------------------------------------------------------------------------
// hf_march_elem.sv : transparent March element engine of one bank
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_march_elem
  import hf_pkg::*;
  import hf_march_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Element command
    input  logic      elem_valid_i,
    input  elem_cmd_t elem_i,
    output logic      elem_ready_o,

    // Element report
    output logic      elem_rpt_valid_o,
    output elem_rpt_t elem_rpt_o,
    input  logic      elem_rpt_ready_i,

    // MntMarch port of the bank pipe
    output logic     mnt_valid_o,
    output mnt_req_t mnt_req_o,
    input  logic     mnt_ready_i,
    output logic     mnt_close_o,
    input  logic     mnt_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the answer to the first read is kept, its row, status and word
    input  mnt_rsp_t mnt_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // Stage S tap of the bank pipe
    input logic     s_tap_valid_i,
    input mnt_src_e s_tap_src_i,
    input code_t    s_tap_raw_i,

    // Fault table
    output logic         fault_set_valid_o,
    output fault_entry_t fault_set_o,

    output logic busy_o
);

  // ==========================================================================
  // Steps and states
  // ==========================================================================

  // Accesses in issue order, reads on the even steps
  typedef enum logic [3:0] {
    StepRead1   = 4'd0,
    StepWrite1  = 4'd1,
    StepRead2   = 4'd2,
    StepWrite2  = 4'd3,
    StepRead3   = 4'd4,
    StepWrite3  = 4'd5,
    StepRead4   = 4'd6,
    StepRestore = 4'd7,
    StepRead5   = 4'd8,
    StepDone    = 4'd9
  } step_e;

  typedef enum logic [1:0] {
    StateIdle   = 2'd0,
    StateRun    = 2'd1,
    StateCount  = 2'd2,
    StateReport = 2'd3
  } state_e;

  // One granted access on its way down the pipe
  typedef struct packed {
    logic  read;
    step_e step;
  } issued_t;

  localparam int unsigned SlotW = $clog2(MaxSeqLen + 1);
  localparam int unsigned PipeDepth = 3;

  // Slot of the close, counted from the first read
  localparam logic [SlotW-1:0] CloseSlot = SlotW'(MaxSeqLen - 1);

  state_e state_d, state_q;
  step_e step_d, step_q;
  elem_cmd_t               cmd_q;
  logic      [  SlotW-1:0] slot_q;
  issued_t                 issued;
  issued_t   [PipeDepth:1] pipe_q;

  logic                    grant;
  logic                    accept;

  assign accept = elem_valid_i && elem_ready_o;
  assign grant  = mnt_valid_o && mnt_ready_i;

  // ==========================================================================
  // Pipe tracking
  // ==========================================================================

  logic tap_r1;
  logic tap_check;
  logic tap_last;
  logic rsp_r1;

  assign issued = '{read: grant && !step_q[0], step: step_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= {pipe_q[PipeDepth-1:1], issued};
    end
  end

  // Stage S two cycles after the grant, stage C three
  assign tap_r1    = pipe_q[2].read && (pipe_q[2].step == StepRead1);
  assign tap_check = pipe_q[2].read && (pipe_q[2].step != StepRead1);
  assign tap_last  = pipe_q[2].read && (pipe_q[2].step == StepRead5);
  assign rsp_r1    = pipe_q[3].read && (pipe_q[3].step == StepRead1);

  // ==========================================================================
  // Base and restore words
  // ==========================================================================

  logic        base_valid_q;
  code_t       base_q;
  logic        restore_valid_q;
  code_t       restore_q;
  ecc_status_e r1_status_q;
  phys_row_t   phys_q;
  logic        restore_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_valid_q    <= 1'b0;
      restore_valid_q <= 1'b0;
      restore_done_q  <= 1'b0;
      r1_status_q     <= EccClean;
      phys_q          <= '0;
    end else begin
      if (accept) begin
        base_valid_q    <= 1'b0;
        restore_valid_q <= 1'b0;
        restore_done_q  <= 1'b0;
      end
      if (tap_r1) begin
        base_valid_q <= 1'b1;
      end
      if (rsp_r1) begin
        restore_valid_q <= 1'b1;
        r1_status_q     <= mnt_rsp_i.status;
        phys_q          <= mnt_rsp_i.row;
      end
      if (grant && (step_q == StepRestore)) begin
        restore_done_q <= 1'b1;
      end
    end
  end

  // The corrected word equals the raw one unless the first read was
  // correctable, so it is the restore value in every case.
  always_ff @(posedge clk_i) begin
    if (tap_r1) begin
      base_q <= s_tap_raw_i;
    end
    if (rsp_r1) begin
      restore_q <= mnt_rsp_i.fixed;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  code_t base;
  code_t pattern_first;
  code_t pattern_third;
  code_t write_data;

  // The first write takes the base straight from the tap in the cycle the
  // first read sits in S, which keeps the schedule at one idle slot.
  assign base          = base_valid_q ? base_q : s_tap_raw_i;
  assign pattern_first = cmd_q.second ? EvenBits : OddBits;
  assign pattern_third = cmd_q.second ? OddBits : EvenBits;

  always_comb begin
    unique case (step_q)
      StepWrite1:  write_data = base ^ pattern_first;
      StepWrite2:  write_data = ~base_q;
      StepWrite3:  write_data = base_q ^ pattern_third;
      StepRestore: write_data = restore_q;
      default:     write_data = '0;
    endcase
  end

  // Valid and flags leave registers, worked out for the next step, because
  // they feed the slot pick and the remap lookup of the bank
  logic offer_d, offer_q;
  logic first_q;
  logic write_q;
  logic tap_r1_next;
  logic base_next;
  logic restore_next;

  assign tap_r1_next  = pipe_q[1].read && (pipe_q[1].step == StepRead1);
  assign base_next    = !accept && (base_valid_q || tap_r1);
  assign restore_next = !accept && (restore_valid_q || rsp_r1);

  always_comb begin
    offer_d = 1'b0;
    if (state_d == StateRun) begin
      unique case (step_d)
        StepWrite1:  offer_d = base_next || tap_r1_next;
        StepRestore: offer_d = restore_next;
        StepDone:    offer_d = 1'b0;
        default:     offer_d = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      first_q <= 1'b1;
      write_q <= 1'b0;
    end else begin
      offer_q <= offer_d;
      first_q <= (step_d == StepRead1);
      write_q <= step_d[0];
    end
  end

  always_comb begin
    mnt_req_o        = '0;
    mnt_req_o.write  = write_q;
    mnt_req_o.phys   = 1'b0;
    mnt_req_o.row    = phys_row_t'(cmd_q.row);
    mnt_req_o.wdata  = write_data;
    mnt_req_o.first  = first_q;
    mnt_req_o.last   = 1'b0;
    mnt_req_o.lock   = 1'b1;

    // A diagnostic element lies on the repair path, so it starts at priority 3
    // and takes its lock without waiting for host beats
    mnt_req_o.repair = cmd_q.diag;
  end

  assign mnt_valid_o = offer_q;

  // ==========================================================================
  // Compare
  // ==========================================================================

  code_t written_q;
  code_t expect_q;
  code_t fail_now;
  code_t fail_zero_d, fail_zero_q;
  code_t fail_one_d, fail_one_q;

  // A read is checked against the last write granted ahead of it
  always_ff @(posedge clk_i) begin
    if (grant && step_q[0]) begin
      written_q <= write_data;
    end
    if (grant && !step_q[0]) begin
      expect_q <= written_q;
    end
  end

  // The tap qualifies only the accumulation, which keeps its fan-out off the
  // pair choice of the close cycle
  assign fail_now = s_tap_raw_i ^ expect_q;

  always_comb begin
    fail_zero_d = fail_zero_q;
    fail_one_d  = fail_one_q;
    if (tap_check) begin
      fail_zero_d = fail_zero_q | (fail_now & ~expect_q);
      fail_one_d  = fail_one_q | (fail_now & expect_q);
    end
    if (accept) begin
      fail_zero_d = '0;
      fail_one_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_zero_q <= '0;
      fail_one_q  <= '0;
    end else begin
      fail_zero_q <= fail_zero_d;
      fail_one_q  <= fail_one_d;
    end
  end

  // ==========================================================================
  // First two failing bits
  // ==========================================================================

  localparam int unsigned PrefixLevels = $clog2(CodeW);

  code_t                    fail_all;
  code_t   [PrefixLevels:0] seen_one;
  code_t   [PrefixLevels:0] seen_two;
  code_t                    below_one;
  code_t                    below_two;
  code_t                    first_hot;
  code_t                    second_hot;
  bitpos_t                  bit_p;
  bitpos_t                  bit_q;
  logic                     two_failed;

  // The last compare, its accumulation and the pair choice share the close
  // cycle, because the fault table must be written before the lock goes.
  assign fail_all = fail_zero_q | fail_one_q | fail_now;

  // Parallel prefix over the bits, log depth: one or more failing bits at or
  // below i, and two or more
  assign seen_one[0] = fail_all;
  assign seen_two[0] = '0;

  for (genvar level = 0; level < PrefixLevels; level++) begin : g_prefix
    localparam int unsigned Span = 1 << level;
    for (genvar i = 0; i < CodeW; i++) begin : g_bit
      if (i >= Span) begin : g_join
        assign seen_one[level+1][i] = seen_one[level][i] | seen_one[level][i-Span];
        assign seen_two[level+1][i] = seen_two[level][i] | seen_two[level][i-Span] |
                                      (seen_one[level][i] & seen_one[level][i-Span]);
      end else begin : g_keep
        assign seen_one[level+1][i] = seen_one[level][i];
        assign seen_two[level+1][i] = seen_two[level][i];
      end
    end
  end

  assign below_one  = {seen_one[PrefixLevels][CodeW-2:0], 1'b0};
  assign below_two  = {seen_two[PrefixLevels][CodeW-2:0], 1'b0};
  assign first_hot  = fail_all & ~below_one;
  assign second_hot = fail_all & below_one & ~below_two;
  assign two_failed = seen_two[PrefixLevels][CodeW-1];

  always_comb begin
    bit_p = '0;
    bit_q = '0;
    for (int i = 0; i < CodeW; i++) begin
      bit_p = bit_p | (first_hot[i] ? bitpos_t'(i) : '0);
      bit_q = bit_q | (second_hot[i] ? bitpos_t'(i) : '0);
    end
  end

  // ==========================================================================
  // Close and fault table
  // ==========================================================================

  logic close;
  logic pair_set_q;

  assign close             = (state_q == StateRun) && tap_last;

  assign mnt_close_o       = close;
  assign fault_set_valid_o = close && two_failed;
  assign fault_set_o       = '{row: phys_q, bit_p: bit_p, bit_q: bit_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_set_q <= 1'b0;
    end else if (close) begin
      pair_set_q <= two_failed;
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  code_t     fail_mask;
  elem_rpt_t report_d;
  elem_rpt_t report_q;
  logic      report_due;

  assign fail_mask  = fail_zero_q | fail_one_q;
  assign report_due = (fail_mask != '0) || cmd_q.diag;

  always_comb begin
    report_d            = '0;
    report_d.row        = cmd_q.row;
    report_d.phys       = phys_q;
    report_d.second     = cmd_q.second;
    report_d.diag       = cmd_q.diag;
    report_d.fail_mask  = fail_mask;
    report_d.fail_count = count_ones(fail_mask);
    report_d.count0     = count_ones(fail_zero_q);
    report_d.count1     = count_ones(fail_one_q);
    report_d.r1_status  = r1_status_q;
    report_d.pair_set   = pair_set_q;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StateCount) begin
      report_q <= report_d;
    end
  end

  assign elem_rpt_valid_o = (state_q == StateReport);
  assign elem_rpt_o       = report_q;

  // ==========================================================================
  // Control
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    step_d  = step_q;

    if (grant) begin
      step_d = step_e'(step_q + 4'd1);
    end

    unique case (state_q)
      StateIdle: begin
        if (accept) begin
          state_d = StateRun;
          step_d  = StepRead1;
        end
      end

      StateRun: begin
        if (close) begin
          state_d = StateCount;
        end
      end

      StateCount: begin
        state_d = report_due ? StateReport : StateIdle;
      end

      StateReport: begin
        if (elem_rpt_ready_i) begin
          state_d = StateIdle;
        end
      end

      default: begin
        state_d = StateIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      step_q  <= StepRead1;
      cmd_q   <= '0;
      slot_q  <= '0;
    end else begin
      state_q <= state_d;
      step_q  <= step_d;
      if (accept) begin
        cmd_q <= elem_i;
      end
      if (grant && (step_q == StepRead1)) begin
        slot_q <= SlotW'(1);
      end else if (busy_o) begin
        slot_q <= slot_q + SlotW'(1);
      end
    end
  end

  // The word lock is held from the first read to the close
  assign busy_o       = (state_q == StateRun) && (step_q != StepRead1);
  assign elem_ready_o = (state_q == StateIdle);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(ElemHold_A, elem_valid_i && !elem_ready_o |=> elem_valid_i && $stable(elem_i))
  `HF_ASSERT(RptHold_A, elem_rpt_valid_o && !elem_rpt_ready_i |=> elem_rpt_valid_o && $stable
                        (elem_rpt_o))
  `HF_ASSERT(MntHold_A, mnt_valid_o && !mnt_ready_i |=> mnt_valid_o && $stable(mnt_req_o))
  `HF_ASSERT(RptNeedsCause_A, elem_rpt_valid_o |-> (elem_rpt_o.fail_mask != '0) || elem_rpt_o.diag)

  // Pipe against the bank
  `HF_ASSERT(TapFollowsRead_A, pipe_q[2].read |-> s_tap_valid_i && (s_tap_src_i == MntMarch))
  `HF_ASSERT(RspFollowsRead_A, pipe_q[3].read |-> mnt_rsp_valid_i && (mnt_rsp_i.src == MntMarch))
  `HF_ASSERT(ReadSeesRow_A, pipe_q[3].read && restore_valid_q |-> mnt_rsp_i.row == phys_q)

  // Slot schedule: first read at 0, accesses at 2 to 9, close at 11
  `HF_ASSERT(NeverWaitsLocked_A, busy_o && mnt_valid_o |-> mnt_ready_i)
  `HF_ASSERT(SlotExact_A, grant && (step_q != StepRead1) |-> slot_q == SlotW'(step_q) + SlotW'(1))
  `HF_ASSERT(CloseSlot_A, mnt_close_o |-> slot_q == CloseSlot)
  `HF_ASSERT(HostHeld12_A, busy_o |-> slot_q <= CloseSlot)
  `HF_ASSERT(RestoreBeforeClose_A, mnt_close_o |-> restore_done_q)
  `HF_ASSERT(FaultAtClose_A, fault_set_valid_o |-> mnt_close_o)
  `HF_ASSERT(PairOrdered_A, fault_set_valid_o |-> fault_set_o.bit_p < fault_set_o.bit_q)
  `HF_ASSERT(FirstOnlyOnce_A, mnt_valid_o && mnt_req_o.first |-> !busy_o)
  `HF_ASSERT(OfferInRun_A, mnt_valid_o |-> (state_q == StateRun) && (step_q != StepDone))
  `HF_ASSERT(FlagsOfStep_A,
             (mnt_req_o.first == (step_q == StepRead1)) && (mnt_req_o.write == step_q[0]))
  `HF_ASSERT(BaseBeforeWrite_A, mnt_valid_o && (step_q == StepWrite1) |-> base_valid_q || tap_r1)
  `HF_ASSERT(RestoreReady_A, mnt_valid_o && (step_q == StepRestore) |-> restore_valid_q)
  `HF_ASSERT_KNOWN(ValidKnown_A, {elem_ready_o, elem_rpt_valid_o, mnt_valid_o, mnt_close_o,
                                  fault_set_valid_o})
  `HF_ASSERT_KNOWN(WriteDataKnown_A, grant && mnt_req_o.write ? mnt_req_o.wdata : '0)

  // Restore of a corrected first read, and a two-bit element writing the table
  `HF_COVER(RestoreCorrected_C,
            grant && (step_q == StepRestore) && (r1_status_q inside {EccCorrected, EccPair}))
  `HF_COVER(PairWritten_C, fault_set_valid_o)
  `HF_COVER(DiagClean_C, elem_rpt_valid_o && elem_rpt_o.diag && (elem_rpt_o.fail_mask == '0))
  `HF_COVER(ReportStall_C, elem_rpt_valid_o && !elem_rpt_ready_i)

endmodule : hf_march_elem
