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

    // Pass element command
    input  logic      elem_valid_i,
    input  elem_cmd_t elem_i,
    output logic      elem_ready_o,

    // Pass element report
    output logic      elem_rpt_valid_o,
    output elem_rpt_t elem_rpt_o,
    input  logic      elem_rpt_ready_i,

    // Diagnostic pair request
    input  logic pair_valid_i,
    input  row_t pair_row_i,
    output logic pair_ready_o,

    // Merged report of a pair
    output logic      pair_rpt_valid_o,
    output elem_rpt_t pair_rpt_o,
    input  logic      pair_rpt_ready_i,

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

  // One granted access on its way down the pipe
  typedef struct packed {
    logic  read;
    step_e step;
  } issued_t;

  localparam int unsigned SlotW = $clog2(MaxSeqLen + 1);
  localparam int unsigned PipeDepth = 3;

  // Slot of the close, counted from the first read
  localparam logic [SlotW-1:0] CloseSlot = SlotW'(MaxSeqLen - 1);

  logic run_d, run_q;
  step_e step_d, step_q;
  elem_cmd_t cmd_d, cmd_q;
  logic chain_d, chain_q;
  elem_cmd_t               owner_q;  // element whose accesses are in the pipe
  logic      [  SlotW-1:0] slot_q;
  logic                    locked_q;
  issued_t                 issued;
  issued_t   [PipeDepth:1] pipe_q;

  logic                    grant;
  logic                    first_grant;
  logic                    accept;
  logic                    close;
  logic                    close_next;

  assign grant       = mnt_valid_o && mnt_ready_i;
  assign first_grant = grant && (step_q == StepRead1);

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
  assign tap_r1     = pipe_q[2].read && (pipe_q[2].step == StepRead1);
  assign tap_check  = pipe_q[2].read && (pipe_q[2].step != StepRead1);
  assign tap_last   = pipe_q[2].read && (pipe_q[2].step == StepRead5);
  assign rsp_r1     = pipe_q[3].read && (pipe_q[3].step == StepRead1);
  assign close_next = pipe_q[1].read && (pipe_q[1].step == StepRead5);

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

  // Element 1 of a pair keeps the status of element 0's first read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_valid_q    <= 1'b0;
      restore_valid_q <= 1'b0;
      restore_done_q  <= 1'b0;
      r1_status_q     <= EccClean;
      phys_q          <= '0;
    end else begin
      if (first_grant) begin
        base_valid_q    <= 1'b0;
        restore_valid_q <= 1'b0;
        restore_done_q  <= 1'b0;
      end
      if (tap_r1) begin
        base_valid_q <= 1'b1;
      end
      if (rsp_r1) begin
        restore_valid_q <= 1'b1;
        phys_q          <= mnt_rsp_i.row;
        if (!(owner_q.diag && owner_q.second)) begin
          r1_status_q <= mnt_rsp_i.status;
        end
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
  assign base_next    = !first_grant && (base_valid_q || tap_r1);
  assign restore_next = !first_grant && (restore_valid_q || rsp_r1);

  always_comb begin
    offer_d = 1'b0;
    if (run_d) begin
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

    // Pair elements lie on the repair path and take their lock without
    // waiting for host beats. One that follows the engine's own element is
    // offered in its close cycle as a chain.
    mnt_req_o.repair = cmd_q.diag;
    mnt_req_o.chain  = chain_q && first_q;
  end

  assign mnt_valid_o = offer_q;

  // ==========================================================================
  // Compare
  // ==========================================================================

  code_t written_q;
  code_t expect_q;
  code_t fail_now;
  code_t fail_zero_acc;
  code_t fail_one_acc;
  code_t fail_zero_d, fail_zero_q;
  code_t fail_one_d, fail_one_q;
  logic keep_mask;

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
  assign fail_now  = s_tap_raw_i ^ expect_q;

  // Element 1 of a pair accumulates on top of element 0, so its close sees
  // the merged mask
  assign keep_mask = cmd_q.diag && cmd_q.second;

  always_comb begin
    fail_zero_acc = fail_zero_q;
    fail_one_acc  = fail_one_q;
    if (tap_check) begin
      fail_zero_acc = fail_zero_q | (fail_now & ~expect_q);
      fail_one_acc  = fail_one_q | (fail_now & expect_q);
    end
    fail_zero_d = fail_zero_acc;
    fail_one_d  = fail_one_acc;
    if (first_grant && !keep_mask) begin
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

  logic pair_second;
  logic first_set_q;

  // Element 1 of a pair lists the pair only when element 0 did not
  assign close             = locked_q && tap_last;
  assign pair_second       = owner_q.diag && owner_q.second;

  assign mnt_close_o       = close;
  assign fault_set_valid_o = close && two_failed && !(pair_second && first_set_q);
  assign fault_set_o       = '{row: phys_q, bit_p: bit_p, bit_q: bit_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_set_q <= 1'b0;
    end else if (close) begin
      first_set_q <= two_failed || (pair_second && first_set_q);
    end
  end

  // ==========================================================================
  // Reports
  // ==========================================================================

  // The close registers the masks and the element, and the counts follow a
  // cycle later, so the engine can start its next element in the close cycle
  logic        done_valid_q;
  logic        done_pair_q;
  elem_cmd_t   done_cmd_q;
  phys_row_t   done_phys_q;
  ecc_status_e done_status_q;
  logic        done_set_q;
  code_t       done_zero_q;
  code_t       done_one_q;
  elem_rpt_t   report_d;
  logic        pass_rpt_valid_q;
  elem_rpt_t   pass_rpt_q;
  logic        pair_rpt_valid_q;
  elem_rpt_t   pair_rpt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_pair_q  <= 1'b0;
    end else begin
      done_valid_q <= close && (pair_second || (!owner_q.diag && (fail_zero_acc | fail_one_acc) != '0));
      done_pair_q <= pair_second;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close) begin
      done_cmd_q    <= owner_q;
      done_phys_q   <= phys_q;
      done_status_q <= r1_status_q;
      done_set_q    <= two_failed || (pair_second && first_set_q);
      done_zero_q   <= fail_zero_acc;
      done_one_q    <= fail_one_acc;
    end
  end

  always_comb begin
    report_d            = '0;
    report_d.row        = done_cmd_q.row;
    report_d.phys       = done_phys_q;
    report_d.second     = done_cmd_q.second;
    report_d.diag       = done_cmd_q.diag;
    report_d.r1_status  = done_status_q;
    report_d.pair_set   = done_set_q;
    report_d.fail_mask  = done_zero_q | done_one_q;
    report_d.fail_count = count_ones(done_zero_q | done_one_q);
    report_d.count0     = count_ones(done_zero_q);
    report_d.count1     = count_ones(done_one_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_rpt_valid_q <= 1'b0;
      pair_rpt_valid_q <= 1'b0;
    end else begin
      if (done_valid_q && !done_pair_q) begin
        pass_rpt_valid_q <= 1'b1;
      end else if (elem_rpt_ready_i) begin
        pass_rpt_valid_q <= 1'b0;
      end
      if (done_valid_q && done_pair_q) begin
        pair_rpt_valid_q <= 1'b1;
      end else if (pair_rpt_ready_i) begin
        pair_rpt_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_q && !done_pair_q) begin
      pass_rpt_q <= report_d;
    end
    if (done_valid_q && done_pair_q) begin
      pair_rpt_q <= report_d;
    end
  end

  assign elem_rpt_valid_o = pass_rpt_valid_q;
  assign elem_rpt_o       = pass_rpt_q;
  assign pair_rpt_valid_o = pair_rpt_valid_q;
  assign pair_rpt_o       = pair_rpt_q;

  // ==========================================================================
  // Element choice
  // ==========================================================================

  // A pair is held from its request until its report is taken. It starts at
  // once when the engine is idle, ahead of a pass element that has not yet
  // passed L (which is parked and runs after the pair), and otherwise as a
  // chain behind the element that holds the lock.
  logic      pair_busy_q;
  logic      pair_wait_q;
  row_t      pair_row_q;
  logic      parked_q;
  elem_cmd_t parked_cmd_q;
  logic      pair_accept;
  logic      pair_due;
  row_t      pair_row;
  logic      pass_free;
  logic      start;
  logic      start_pair;
  logic      park;
  logic      park_new;
  logic      resume;
  elem_cmd_t pair_first;

  assign pair_ready_o = !pair_busy_q;
  assign pair_accept  = pair_valid_i && pair_ready_o;
  assign pair_due     = pair_wait_q || pair_accept;
  assign pair_row     = pair_wait_q ? pair_row_q : pair_row_i;
  assign pair_first   = '{row: pair_row, second: 1'b0, diag: 1'b1};

  // Pass elements wait for their own report register, so the March stalls
  // rather than drops. The ready leaves registers only, so a pass element
  // can be taken in the cycle a pair arrives, and it is parked behind the
  // pair at once.
  assign pass_free    = !pass_rpt_valid_q && !(done_valid_q && !done_pair_q);
  assign elem_ready_o = !run_q && !pair_wait_q && !parked_q && pass_free;
  assign accept       = elem_valid_i && elem_ready_o;
  assign park_new     = accept && pair_accept;

  assign park         = run_q && (step_q == StepRead1) && !cmd_q.diag && !grant && pair_due;

  always_comb begin
    run_d      = run_q;
    step_d     = step_q;
    cmd_d      = cmd_q;
    chain_d    = chain_q;
    start      = 1'b0;
    start_pair = 1'b0;
    resume     = 1'b0;

    if (grant) begin
      step_d = step_e'(step_q + 4'd1);
    end
    if (first_grant) begin
      chain_d = 1'b0;
    end

    if (!run_q) begin
      // Idle: a pair, then a parked element, then the pass
      if (pair_due) begin
        start_pair = 1'b1;
        cmd_d      = pair_first;
      end else if (parked_q) begin
        resume = 1'b1;
        cmd_d  = parked_cmd_q;
      end else if (accept) begin
        cmd_d = elem_i;
      end
      start   = pair_due || parked_q || accept;
      chain_d = 1'b0;
    end else if (park) begin
      start_pair = 1'b1;
      start      = 1'b1;
      cmd_d      = pair_first;
    end else if ((step_q == StepDone) && close_next && (cmd_q.diag && !cmd_q.second)) begin
      // Element 1 follows element 0 from its close cycle
      start   = 1'b1;
      cmd_d   = '{row: cmd_q.row, second: 1'b1, diag: 1'b1};
      chain_d = 1'b1;
    end else if ((step_q == StepDone) && close_next && !cmd_q.diag && pair_due) begin
      start      = 1'b1;
      start_pair = 1'b1;
      cmd_d      = pair_first;
      chain_d    = 1'b1;
    end else if ((step_q == StepDone) && close) begin
      // Nothing chained: a parked element resumes at once, else idle
      if (parked_q) begin
        resume  = 1'b1;
        start   = 1'b1;
        cmd_d   = parked_cmd_q;
        chain_d = 1'b0;
      end else if (pair_due) begin
        start_pair = 1'b1;
        start      = 1'b1;
        cmd_d      = pair_first;
        chain_d    = 1'b0;
      end else begin
        run_d = 1'b0;
      end
    end

    if (start) begin
      run_d  = 1'b1;
      step_d = StepRead1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      step_q       <= StepRead1;
      cmd_q        <= '0;
      chain_q      <= 1'b0;
      owner_q      <= '0;
      locked_q     <= 1'b0;
      slot_q       <= '0;
      pair_busy_q  <= 1'b0;
      pair_wait_q  <= 1'b0;
      pair_row_q   <= '0;
      parked_q     <= 1'b0;
      parked_cmd_q <= '0;
    end else begin
      run_q   <= run_d;
      step_q  <= step_d;
      cmd_q   <= cmd_d;
      chain_q <= chain_d;

      if (first_grant) begin
        owner_q <= cmd_q;
      end

      // The word lock is held from the first read to the close
      if (first_grant) begin
        locked_q <= 1'b1;
      end else if (close) begin
        locked_q <= 1'b0;
      end

      if (first_grant) begin
        slot_q <= SlotW'(1);
      end else if (locked_q) begin
        slot_q <= slot_q + SlotW'(1);
      end

      if (pair_accept) begin
        pair_busy_q <= 1'b1;
        pair_row_q  <= pair_row_i;
      end else if (pair_rpt_valid_q && pair_rpt_ready_i) begin
        pair_busy_q <= 1'b0;
      end
      pair_wait_q <= pair_due && !start_pair;

      if (park) begin
        parked_q     <= 1'b1;
        parked_cmd_q <= cmd_q;
      end else if (park_new) begin
        parked_q     <= 1'b1;
        parked_cmd_q <= elem_i;
      end else if (resume) begin
        parked_q <= 1'b0;
      end
    end
  end

  assign busy_o = locked_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(ElemHold_A, elem_valid_i && !elem_ready_o |=> elem_valid_i && $stable(elem_i))
  `HF_ASSERT(PairHold_A, pair_valid_i && !pair_ready_o |=> pair_valid_i && $stable(pair_row_i))
  `HF_ASSERT(RptHold_A, elem_rpt_valid_o && !elem_rpt_ready_i |=> elem_rpt_valid_o && $stable
                        (elem_rpt_o))
  `HF_ASSERT(PairRptHold_A, pair_rpt_valid_o && !pair_rpt_ready_i |=> pair_rpt_valid_o && $stable
                            (pair_rpt_o))
  `HF_ASSERT(RptNeedsCause_A, elem_rpt_valid_o |-> (elem_rpt_o.fail_mask != '0) && !elem_rpt_o.diag)
  `HF_ASSERT(PairRptMerged_A, pair_rpt_valid_o |-> pair_rpt_o.diag && pair_rpt_o.second)
  `HF_ASSERT(PairRptAtClose_A, close && pair_second |-> ##2 pair_rpt_valid_o && !$past
                               (pair_rpt_valid_o))
  // A pass element with a failing bit offers its report two cycles after
  // its close, because the engine took it only with the register free
  `HF_ASSERT(
      PassRptAtClose_A,
      close && !owner_q.diag && ((fail_zero_acc | fail_one_acc) != '0) |-> ##2 elem_rpt_valid_o && !$past
      (elem_rpt_valid_o))

  // A pass element that has not passed L may be replaced by element 0 of a
  // pair, and is parked
  `HF_ASSERT(MntHold_A, mnt_valid_o && !mnt_ready_i && !park |=> mnt_valid_o && $stable(mnt_req_o))
  `HF_ASSERT(ParkOnlyFirst_A, park |-> mnt_req_o.first && !mnt_req_o.repair)
  `HF_ASSERT(ParkOne_A, park |-> !parked_q)
  `HF_ASSERT(PairOneAtATime_A, pair_accept |-> !run_q || !cmd_q.diag)

  // Pipe against the bank
  `HF_ASSERT(TapFollowsRead_A, pipe_q[2].read |-> s_tap_valid_i && (s_tap_src_i == MntMarch))
  `HF_ASSERT(RspFollowsRead_A, pipe_q[3].read |-> mnt_rsp_valid_i && (mnt_rsp_i.src == MntMarch))
  `HF_ASSERT(ReadSeesRow_A, pipe_q[3].read && restore_valid_q |-> mnt_rsp_i.row == phys_q)
  `HF_ASSERT(PairOneRow_A, rsp_r1 && owner_q.diag && owner_q.second |-> mnt_rsp_i.row == phys_q)

  // Slot schedule: first read at 0, accesses at 2 to 9, close at 11. The
  // first request of a chained element is offered in the close cycle.
  `HF_ASSERT(NeverWaitsLocked_A, busy_o && mnt_valid_o && !mnt_req_o.first |-> mnt_ready_i)
  `HF_ASSERT(SlotExact_A, grant && (step_q != StepRead1) |-> slot_q == SlotW'(step_q) + SlotW'(1))
  `HF_ASSERT(CloseSlot_A, mnt_close_o |-> slot_q == CloseSlot)
  `HF_ASSERT(HostHeld12_A, busy_o |-> slot_q <= CloseSlot)
  `HF_ASSERT(RestoreBeforeClose_A, mnt_close_o |-> restore_done_q)
  `HF_ASSERT(FaultAtClose_A, fault_set_valid_o |-> mnt_close_o)
  `HF_ASSERT(PairOrdered_A, fault_set_valid_o |-> fault_set_o.bit_p < fault_set_o.bit_q)
  `HF_ASSERT(FirstOnlyOnce_A, mnt_valid_o && mnt_req_o.first |-> !busy_o || mnt_close_o)
  `HF_ASSERT(ChainInClose_A, mnt_valid_o && mnt_req_o.chain && !$past(mnt_valid_o) |-> mnt_close_o)
  `HF_ASSERT(ChainIsRepair_A, mnt_req_o.chain |-> mnt_req_o.repair && mnt_req_o.first)
  `HF_ASSERT(OfferInRun_A, mnt_valid_o |-> run_q && (step_q != StepDone))
  `HF_ASSERT(FlagsOfStep_A,
             (mnt_req_o.first == (step_q == StepRead1)) && (mnt_req_o.write == step_q[0]))
  `HF_ASSERT(BaseBeforeWrite_A, mnt_valid_o && (step_q == StepWrite1) |-> base_valid_q || tap_r1)
  `HF_ASSERT(RestoreReady_A, mnt_valid_o && (step_q == StepRestore) |-> restore_valid_q)
  `HF_ASSERT_KNOWN(ValidKnown_A, {elem_ready_o, elem_rpt_valid_o, mnt_valid_o, mnt_close_o,
                                  fault_set_valid_o, pair_ready_o, pair_rpt_valid_o})
  `HF_ASSERT_KNOWN(WriteDataKnown_A, grant && mnt_req_o.write ? mnt_req_o.wdata : '0)

  // Pair start: element 0's first request is offered in the cycle after the
  // pair is taken, or, behind an element of the engine that holds the lock
  // or takes it in that cycle, in that element's close cycle. Pair length:
  // each element closes 11 cycles after its first access, so element 1
  // closes 22 cycles after element 0's first access plus the cycles its
  // chained first request waited in the bank, which the bank bounds by
  // PairChainGap. The counts are the testbench's own.
`ifndef SYNTHESIS
`ifndef HF_NO_SVA
  localparam int unsigned PairStartIdle = 1;
  localparam int unsigned PairStartLocked = MaxSeqLen - 1;
  localparam int unsigned PairOwnLength = 2 * CloseSlot;
  localparam int unsigned PairCountW = 8;

  typedef logic [PairCountW-1:0] pair_count_t;

  logic        pair_offer_wait_q;
  logic        pair_behind_q;
  pair_count_t pair_offer_age_q;
  logic        pair_first_offered;
  logic        pair_running_q;
  pair_count_t pair_length_q;
  logic        chain_wait_q;
  pair_count_t chain_gap_q;

  assign pair_first_offered = mnt_valid_o && mnt_req_o.first && cmd_q.diag && !cmd_q.second;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_offer_wait_q <= 1'b0;
      pair_behind_q     <= 1'b0;
      pair_offer_age_q  <= '0;
      pair_running_q    <= 1'b0;
      pair_length_q     <= '0;
      chain_wait_q      <= 1'b0;
      chain_gap_q       <= '0;
    end else begin
      if (pair_accept) begin
        pair_offer_wait_q <= 1'b1;
        pair_behind_q     <= locked_q || first_grant;
        pair_offer_age_q  <= pair_count_t'(1);
      end else if (pair_first_offered) begin
        pair_offer_wait_q <= 1'b0;
      end else if (pair_offer_wait_q && (pair_offer_age_q != '1)) begin
        pair_offer_age_q <= pair_offer_age_q + pair_count_t'(1);
      end

      if (first_grant && cmd_q.diag && !cmd_q.second) begin
        pair_running_q <= 1'b1;
        pair_length_q  <= pair_count_t'(1);
      end else if (close && pair_second) begin
        pair_running_q <= 1'b0;
      end else if (pair_running_q && (pair_length_q != '1)) begin
        pair_length_q <= pair_length_q + pair_count_t'(1);
      end

      // Cycles from element 0's close to element 1's first access
      if (close && owner_q.diag && !owner_q.second) begin
        chain_wait_q <= !first_grant;
        chain_gap_q  <= first_grant ? '0 : pair_count_t'(1);
      end else if (first_grant) begin
        chain_wait_q <= 1'b0;
      end else if (chain_wait_q && (chain_gap_q != '1)) begin
        chain_gap_q <= chain_gap_q + pair_count_t'(1);
      end
    end
  end

  pair_count_t pair_start_limit;

  assign pair_start_limit = pair_count_t'(pair_behind_q ? PairStartLocked : PairStartIdle);

  `HF_ASSERT(PairStartBound_A, pair_offer_wait_q |-> pair_offer_age_q <= pair_start_limit)
  `HF_ASSERT(PairLength_A,
             close && pair_second |-> pair_length_q == pair_count_t'(PairOwnLength) + chain_gap_q)
`endif
`endif

  // Restore of a corrected first read, and a two-bit element writing the table
  `HF_COVER(RestoreCorrected_C,
            grant && (step_q == StepRestore) && (r1_status_q inside {EccCorrected, EccPair}))
  `HF_COVER(PairWritten_C, fault_set_valid_o)
  `HF_COVER(PairClean_C, pair_rpt_valid_o && (pair_rpt_o.fail_mask == '0))
  `HF_COVER(ReportStall_C, elem_rpt_valid_o && !elem_rpt_ready_i)
  `HF_COVER(PassParked_C, park)
  `HF_COVER(PairBehindLock_C, pair_accept && locked_q)
  `HF_COVER(PairWithPassReport_C, pair_rpt_valid_o && elem_rpt_valid_o)
  `HF_COVER(SecondListsPair_C, fault_set_valid_o && pair_second)

endmodule : hf_march_elem
