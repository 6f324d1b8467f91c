// ----------------------------------------------------------------------------
// hf_tmarch.sv : boot March, initialization sweep and pass scheduler
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_tmarch
  import hf_pkg::*;
  import hf_march_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Straps, sampled in the first cycle after reset, and the sweep start
    input logic boot_march_en_i,
    input logic init_hold_i,
    input logic init_go_i,

    // MntInit port of every bank
    output logic     [NumBanks-1:0] mnt_valid_o,
    output mnt_req_t                mnt_req_o,
    input  logic     [NumBanks-1:0] mnt_ready_i,
    input  logic     [NumBanks-1:0] mnt_rsp_valid_i,
    input  mnt_rsp_t [NumBanks-1:0] mnt_rsp_i,
    output logic                    init_done_o,

    // Transparent March controls
    input logic      march_enable_i,
    input interval_t march_interval_i,

    // Element engines
    output logic      [NumBanks-1:0] elem_valid_o,
    output elem_cmd_t                elem_o,
    input  logic      [NumBanks-1:0] elem_ready_i,
    input  logic      [NumBanks-1:0] elem_rpt_valid_i,
    input  elem_rpt_t [NumBanks-1:0] elem_rpt_i,
    output logic      [NumBanks-1:0] elem_rpt_ready_o,
    input  logic      [NumBanks-1:0] pair_rpt_valid_i,
    input  elem_rpt_t [NumBanks-1:0] pair_rpt_i,
    output logic      [NumBanks-1:0] pair_rpt_ready_o,

    // Remap units
    output logic   [NumBanks-1:0] retire_valid_o,
    output spare_t [NumBanks-1:0] retire_index_o,
    output logic                  remap_hold_o,
    output logic                  pass_start_o,

    // Diagnosis: pass reports and boot events, and merged pair reports,
    // which the intake takes in the cycle they are offered and which are
    // announced one cycle ahead
    output logic               event_valid_o,
    output march_event_t       event_o,
    input  logic               event_ready_i,
    output logic         [1:0] event_next_o,
    output logic               pair_event_next_o,
    output logic               pair_event_valid_o,
    output march_event_t       pair_event_o,

    // Status
    output logic        boot_done_o,
    output logic        boot_ran_o,
    output pass_count_t pass_count_o,
    output logic        fail_count_o,
    output march_last_t last_o
);

  localparam int unsigned RrW = $clog2(NumBanks);

  typedef logic [RrW-1:0] rr_t;

  // ==========================================================================
  // Phase control
  // ==========================================================================

  typedef enum logic [2:0] {
    PhaseStrap = 3'd0,
    PhaseBoot  = 3'd1,
    PhaseHold  = 3'd2,
    PhaseSweep = 3'd3,
    PhaseDone  = 3'd4
  } phase_e;

  phase_e phase_d, phase_q;
  row_t row_d, row_q;
  logic [NumBanks-1:0] pending_d, pending_q;
  logic [NumBanks-1:0] pending_left;
  logic                row_complete;
  logic                last_row;
  logic                init_hold_q;
  logic                boot_march_q;
  logic                boot_spare_done;
  logic                boot_done;

  assign pending_left = pending_q & ~mnt_ready_i;
  assign row_complete = (phase_q == PhaseSweep) && (pending_left == '0);
  assign last_row     = (row_q == row_t'(HomeRows - 1));

  always_comb begin
    phase_d   = phase_q;
    row_d     = row_q;
    pending_d = pending_q;

    unique case (phase_q)
      PhaseStrap: begin
        if (boot_march_en_i) begin
          phase_d = PhaseBoot;
        end else begin
          phase_d = init_hold_i ? PhaseHold : PhaseSweep;
        end
      end

      PhaseBoot: begin
        if (boot_done) begin
          phase_d = init_hold_q ? PhaseHold : PhaseSweep;
        end
      end

      PhaseHold: begin
        if (init_go_i) begin
          phase_d = PhaseSweep;
        end
      end

      PhaseSweep: begin
        pending_d = pending_left;
        if (row_complete) begin
          if (last_row) begin
            phase_d   = PhaseDone;
            pending_d = '0;
          end else begin
            row_d     = row_q + row_t'(1);
            pending_d = '1;
          end
        end
      end

      PhaseDone: begin
        pending_d = '0;
      end

      default: begin
        phase_d = PhaseDone;
      end
    endcase

    // Every bank gets the first row as the sweep starts
    if ((phase_d == PhaseSweep) && (phase_q != PhaseSweep)) begin
      pending_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= PhaseStrap;
      row_q     <= '0;
      pending_q <= '0;
    end else begin
      phase_q   <= phase_d;
      row_q     <= row_d;
      pending_q <= pending_d;
    end
  end

  // Straps, held for the boot sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_march_q <= 1'b0;
      init_hold_q  <= 1'b0;
    end else if (phase_q == PhaseStrap) begin
      boot_march_q <= boot_march_en_i;
      init_hold_q  <= init_hold_i;
    end
  end

  // The remap hold fans out to every bank, so it leaves a register. It may
  // fall one cycle after the spare rows are done.
  logic remap_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remap_hold_q <= 1'b1;
    end else begin
      remap_hold_q <= ((phase_q == PhaseStrap) && boot_march_en_i) ||
                      ((phase_q == PhaseBoot) && !boot_spare_done);
    end
  end

  assign init_done_o  = (phase_q == PhaseDone);
  assign boot_done_o  = (phase_q != PhaseStrap) && (phase_q != PhaseBoot);
  assign boot_ran_o   = boot_march_q;
  assign remap_hold_o = remap_hold_q;

  // ==========================================================================
  // Boot March
  // ==========================================================================

  logic       [NumBanks-1:0] boot_valid;
  mnt_req_t                  boot_req;
  logic       [NumBanks-1:0] boot_ready;
  logic       [NumBanks-1:0] boot_fail_valid;
  boot_fail_t [NumBanks-1:0] boot_fail;
  logic       [NumBanks-1:0] boot_fail_ready;

  assign boot_ready = mnt_ready_i & boot_valid;

  hf_boot_march u_boot (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        ((phase_q == PhaseStrap) && boot_march_en_i),
      .spare_done_o   (boot_spare_done),
      .done_o         (boot_done),
      .mnt_valid_o    (boot_valid),
      .mnt_req_o      (boot_req),
      .mnt_ready_i    (boot_ready),
      .mnt_rsp_valid_i(mnt_rsp_valid_i),
      .mnt_rsp_i      (mnt_rsp_i),
      .retire_valid_o (retire_valid_o),
      .retire_index_o (retire_index_o),
      .fail_valid_o   (boot_fail_valid),
      .fail_o         (boot_fail),
      .fail_ready_i   (boot_fail_ready)
  );

  // ==========================================================================
  // MntInit requests
  // ==========================================================================

  // Zero data with zero check bits is a valid codeword, so the sweep writes
  // the raw zero word without going through the encoder. Both requests leave
  // registers and are zero when idle, so an OR merges them without a select
  // on the wide request.
  mnt_req_t sweep_req_d, sweep_req_q;

  always_comb begin
    sweep_req_d = '0;
    if (phase_d == PhaseSweep) begin
      sweep_req_d.write = 1'b1;
      sweep_req_d.row   = phys_row_t'(row_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_req_q <= '0;
    end else begin
      sweep_req_q <= sweep_req_d;
    end
  end

  assign mnt_valid_o = pending_q | boot_valid;
  assign mnt_req_o   = sweep_req_q | boot_req;

  // ==========================================================================
  // Pass timer
  // ==========================================================================

  interval_t limit_q;
  interval_t timer_q;
  logic      pass_on;
  logic      pass_due;

  assign pass_on  = init_done_o && march_enable_i;
  assign pass_due = pass_on && (timer_q == '0);

  // Elements start every interval cycles, and never closer than 16
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= interval_t'(MinInterval - 1);
    end else if (march_interval_i < interval_t'(MinInterval)) begin
      limit_q <= interval_t'(MinInterval - 1);
    end else begin
      limit_q <= march_interval_i - interval_t'(1);
    end
  end

  // ==========================================================================
  // Element offer
  // ==========================================================================

  logic        offer_valid_q;
  bank_t       offer_bank_q;
  elem_cmd_t   offer_cmd_q;
  logic        offer_pass_end_q;
  logic        offer_take;
  logic        load_pass;
  word_t       word_q;
  logic        second_q;
  logic        pass_start_q;
  pass_count_t pass_count_q;

  assign offer_take = offer_valid_q && elem_ready_i[offer_bank_q];
  assign load_pass  = !offer_valid_q && pass_due;

  // Counts down from the interval loaded at each start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= interval_t'(MinInterval - 1);
    end else if (!pass_on || load_pass) begin
      timer_q <= limit_q;
    end else if (timer_q != '0) begin
      timer_q <= timer_q - interval_t'(1);
    end
  end

  // Word w lives in bank w mod 8 at row w div 8
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q    <= 1'b0;
      offer_bank_q     <= '0;
      offer_cmd_q      <= '0;
      offer_pass_end_q <= 1'b0;
      word_q           <= '0;
      second_q         <= 1'b0;
      pass_start_q     <= 1'b0;
      pass_count_q     <= '0;
    end else begin
      pass_start_q <= load_pass && (word_q == '0) && !second_q;

      if (offer_take) begin
        offer_valid_q <= 1'b0;
        if (offer_pass_end_q) begin
          pass_count_q <= pass_count_q + pass_count_t'(1);
        end
      end

      if (load_pass) begin
        offer_valid_q    <= 1'b1;
        offer_bank_q     <= word_q[BankW-1:0];
        offer_cmd_q      <= '{row: word_q[WordW-1:BankW], second: second_q, diag: 1'b0};
        offer_pass_end_q <= (word_q == '1) && second_q;
        second_q         <= !second_q;
        if (second_q) begin
          word_q <= word_q + word_t'(1);
        end
      end
    end
  end

  always_comb begin
    elem_valid_o = '0;
    elem_valid_o[offer_bank_q] = offer_valid_q;
  end

  assign elem_o       = offer_cmd_q;
  assign pass_start_o = pass_start_q;
  assign pass_count_o = pass_count_q;

  // ==========================================================================
  // Events to diagnosis
  // ==========================================================================

  // Lowest requester at or above the pointer, else the lowest of all
  function automatic logic [NumBanks-1:0] rr_pick(logic [NumBanks-1:0] mask, rr_t ptr);
    logic [NumBanks-1:0] upper;
    logic [NumBanks-1:0] lowest_upper;
    logic [NumBanks-1:0] lowest_all;
    upper        = mask & ~((NumBanks'(1) << ptr) - NumBanks'(1));
    lowest_upper = upper & (~upper + NumBanks'(1));
    lowest_all   = mask & (~mask + NumBanks'(1));
    return (upper != '0) ? lowest_upper : lowest_all;
  endfunction

  // The engines' reports are granted in one cycle and taken in the next,
  // from the grant register, so that no ready depends on a valid of the same
  // cycle. An engine holds its report until taken. A report is granted only
  // when the stage is sure to have room in the next cycle whatever the
  // intake does then: the stage or the event register is empty after this
  // cycle. Boot events come from inside the unit and are picked in the cycle
  // they load. Boot events come before the sweep and reports after it, and a
  // report taken in a cycle goes ahead of a boot event.

  // Picked source, ahead of the count stage
  typedef struct packed {
    march_event_t event_raw;
    logic         pattern;
    logic         invert;
  } staged_t;

  logic       [NumBanks-1:0] boot_pick;
  logic       [NumBanks-1:0] rpt_pick;
  logic       [NumBanks-1:0] rpt_grant_d;
  logic       [NumBanks-1:0] rpt_grant_q;
  rr_t                       rr_q;
  rr_t                       boot_index;
  rr_t                       rpt_index;
  rr_t                       take_index;
  boot_fail_t                fail_pick;
  elem_rpt_t                 rpt_taken;
  staged_t                   stage_d;
  staged_t                   stage_q;
  logic                      stage_valid_q;
  logic                      stage_free;
  logic                      stage_load;
  logic                      stage_move;
  logic                      stage_valid_next;
  logic                      event_valid_next;
  logic                      room_next;
  logic                      boot_load;
  logic                      rpt_take;
  logic                      event_valid_q;

  assign stage_move       = stage_valid_q && (!event_valid_q || event_ready_i);
  assign stage_free       = !stage_valid_q || stage_move;
  assign rpt_take         = (rpt_grant_q != '0);
  assign boot_pick        = rr_pick(boot_fail_valid, rr_q);
  assign boot_load        = (boot_fail_valid != '0) && stage_free && !rpt_take;
  assign stage_load       = boot_load || rpt_take;

  // Room in the next cycle, with the intake taking nothing then
  assign stage_valid_next = stage_load || (stage_valid_q && !stage_move);
  assign event_valid_next = stage_move || (event_valid_q && !event_ready_i);
  assign room_next        = !stage_valid_next || !event_valid_next;

  // A report under its take offers the report that leaves
  assign rpt_pick         = rr_pick(elem_rpt_valid_i & ~rpt_grant_q, rr_q);
  assign rpt_grant_d      = (room_next && (boot_fail_valid == '0)) ? rpt_pick : '0;

  always_comb begin
    boot_index = '0;
    rpt_index  = '0;
    take_index = '0;
    fail_pick  = '0;
    rpt_taken  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      boot_index = boot_index | (boot_pick[b] ? rr_t'(b) : '0);
      rpt_index  = rpt_index | (rpt_pick[b] ? rr_t'(b) : '0);
      take_index = take_index | (rpt_grant_q[b] ? rr_t'(b) : '0);
      fail_pick  = fail_pick | (boot_pick[b] ? boot_fail[b] : '0);
      rpt_taken  = rpt_taken | (rpt_grant_q[b] ? elem_rpt_i[b] : '0);
    end
  end

  always_comb begin
    stage_d = '0;
    if (rpt_take) begin
      stage_d.event_raw.bank   = bank_t'(take_index);
      stage_d.event_raw.origin = MarchElement;
      stage_d.event_raw.rpt    = rpt_taken;
    end else begin
      stage_d.event_raw.bank          = bank_t'(boot_index);
      stage_d.event_raw.origin        = MarchBoot;
      stage_d.event_raw.rpt.row       = fail_pick.row;
      stage_d.event_raw.rpt.phys      = phys_row_t'(fail_pick.row);
      stage_d.event_raw.rpt.fail_mask = fail_pick.fail_mask;
      stage_d.event_raw.rpt.r1_status = EccClean;
      stage_d.pattern                 = fail_pick.pattern;
      stage_d.invert                  = fail_pick.invert;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      rpt_grant_q   <= '0;
      rr_q          <= '0;
    end else begin
      rpt_grant_q <= rpt_grant_d;
      if (boot_load) begin
        rr_q <= boot_index + rr_t'(1);
      end else if (rpt_grant_d != '0) begin
        rr_q <= rpt_index + rr_t'(1);
      end
      if (stage_load) begin
        stage_valid_q <= 1'b1;
      end else if (stage_move) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) begin
      stage_q <= stage_d;
    end
  end

  assign boot_fail_ready  = boot_load ? boot_pick : '0;
  assign elem_rpt_ready_o = rpt_grant_q;

  // Counts of a boot read, taken in a stage of their own to keep the adder
  // trees off the arbiter
  march_event_t event_d;
  march_event_t event_q;
  code_t        boot_mask;
  code_t        boot_expected;

  assign boot_mask     = stage_q.event_raw.rpt.fail_mask;
  assign boot_expected = (stage_q.pattern ? Pattern55 : '0) ^ (stage_q.invert ? '1 : '0);

  always_comb begin
    event_d = stage_q.event_raw;
    if (stage_q.event_raw.origin == MarchBoot) begin
      event_d.rpt.fail_count = count_ones(boot_mask);
      event_d.rpt.count0     = count_ones(boot_mask & ~boot_expected);
      event_d.rpt.count1     = count_ones(boot_mask & boot_expected);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else if (stage_move) begin
      event_valid_q <= 1'b1;
    end else if (event_ready_i) begin
      event_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_move) begin
      event_q <= event_d;
    end
  end

  assign event_valid_o   = event_valid_q;
  assign event_o         = event_q;

  // Event register of the next cycle without a take and with one
  assign event_next_o[0] = event_valid_q || stage_valid_q;
  assign event_next_o[1] = stage_valid_q;

  // ==========================================================================
  // Pair reports
  // ==========================================================================

  // Merged pair reports have a register of their own and the top level of
  // the diagnosis intake, so no pass report or boot event delays them. Banks
  // with a report take turns. A report is granted in one cycle and taken in
  // the next, from the grant register. The intake takes the pair register
  // in the cycle it is offered, announced by the grant, so the register is
  // free for a take in every cycle.
  logic         [NumBanks-1:0] pair_grant_d;
  logic         [NumBanks-1:0] pair_grant_q;
  rr_t                         pair_rr_q;
  rr_t                         pair_index;
  rr_t                         pair_take_index;
  elem_rpt_t                   pair_rpt_taken;
  logic                        pair_take;
  logic                        pair_valid_q;
  march_event_t                pair_q;

  assign pair_grant_d = rr_pick(pair_rpt_valid_i & ~pair_grant_q, pair_rr_q);
  assign pair_take    = (pair_grant_q != '0);

  always_comb begin
    pair_index      = '0;
    pair_take_index = '0;
    pair_rpt_taken  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      pair_index      = pair_index | (pair_grant_d[b] ? rr_t'(b) : '0);
      pair_take_index = pair_take_index | (pair_grant_q[b] ? rr_t'(b) : '0);
      pair_rpt_taken  = pair_rpt_taken | (pair_grant_q[b] ? pair_rpt_i[b] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_grant_q <= '0;
      pair_valid_q <= 1'b0;
      pair_rr_q    <= '0;
    end else begin
      pair_grant_q <= pair_grant_d;
      pair_valid_q <= pair_take;
      if (pair_grant_d != '0) begin
        pair_rr_q <= pair_index + rr_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_take) begin
      pair_q <= '{origin: MarchElement, bank: bank_t'(pair_take_index), rpt: pair_rpt_taken};
    end
  end

  assign pair_rpt_ready_o   = pair_grant_q;
  assign pair_event_next_o  = pair_take;
  assign pair_event_valid_o = pair_valid_q;
  assign pair_event_o       = pair_q;

  // ==========================================================================
  // Element statistics
  // ==========================================================================

  // The intake takes at most one of the two registers in a cycle
  logic         pass_taken;
  logic         pair_taken;
  logic         element_taken;
  // verilator lint_off UNUSEDSIGNAL
  // The statistics keep the row, the count and the first-read status
  elem_rpt_t    taken;
  // verilator lint_on UNUSEDSIGNAL
  bank_t        taken_bank;
  logic         fail_pulse_q;
  march_last_t  last_q;
  march_class_e last_class;

  assign pass_taken    = event_valid_q && event_ready_i && (event_q.origin == MarchElement);
  assign pair_taken    = pair_valid_q;
  assign element_taken = pass_taken || pair_taken;
  assign taken         = pair_taken ? pair_q.rpt : event_q.rpt;
  assign taken_bank    = pair_taken ? pair_q.bank : event_q.bank;

  always_comb begin
    if (taken.fail_count >= fail_count_t'(2)) begin
      last_class = ClassMulti;
    end else if (taken.r1_status == EccUncorr) begin
      last_class = ClassUncorr;
    end else if (taken.fail_count != '0) begin
      last_class = ClassSingle;
    end else begin
      last_class = ClassNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_pulse_q <= 1'b0;
      last_q       <= '0;
    end else begin
      fail_pulse_q <= element_taken && (taken.fail_count != '0);
      if (element_taken) begin
        last_q <= '{cls: last_class, count: taken.fail_count, row: taken.row, bank: taken_bank};
      end
    end
  end

  assign fail_count_o = fail_pulse_q;
  assign last_o       = last_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HF_ASSERT(ReadyOnlyWhenOffered_A, (mnt_ready_i & ~mnt_valid_o) == '0)
  `HF_ASSERT(DoneIsFinal_A, init_done_o |=> init_done_o)
  `HF_ASSERT(SweepWritesOnly_A,
             (phase_q == PhaseSweep) && (mnt_valid_o != '0) |-> mnt_req_o.write && !mnt_req_o.phys)
  `HF_ASSERT(BootPhysOnly_A, (phase_q == PhaseBoot) && (mnt_valid_o != '0) |-> mnt_req_o.phys)
  `HF_ASSERT(BootOnlyByStrap_A, phase_q == PhaseBoot |-> boot_march_q)
  `HF_ASSERT(OneInitSource_A, (pending_q == '0) || (boot_valid == '0))
  `HF_ASSERT(SweepOnlyInPhase_A, (pending_q != '0) |-> phase_q == PhaseSweep)
  `HF_ASSERT(SweepRequest_A, phase_q == PhaseSweep |-> mnt_req_o == sweep_req_q)

  for (genvar b = 0; b < NumBanks; b++) begin : g_rsp_check
    `HF_ASSERT(InitWriteNeverDropped_A,
               mnt_rsp_valid_i[b] && (mnt_rsp_i[b].src == MntInit) |-> !mnt_rsp_i[b].dropped)
    `HF_ASSERT(RptHold_A,
               elem_rpt_valid_i[b] && !elem_rpt_ready_o[b] |=> elem_rpt_valid_i[b] && $stable(
                   elem_rpt_i[b]
               ))
  end

  // Handshakes
  `HF_ASSERT(ElemOneBank_A, $onehot0(elem_valid_o))
  `HF_ASSERT(ElemHold_A, (elem_valid_o & ~elem_ready_i) != '0 |=> $stable(elem_valid_o) && $stable
                         (elem_o))
  `HF_ASSERT(ElemAfterInit_A, (elem_valid_o != '0) |-> init_done_o)
  `HF_ASSERT(EventHold_A, event_valid_o && !event_ready_i |=> event_valid_o && $stable(event_o))
  `HF_ASSERT(OneTaken_A, !(pass_taken && pair_taken))
  `HF_ASSERT(PairGrantOneHot_A, $onehot0(pair_grant_q))
  `HF_ASSERT(PairTakeOffered_A, (pair_grant_q & ~pair_rpt_valid_i) == '0)
  `HF_ASSERT(RptGrantOneHot_A, $onehot0(rpt_grant_q))
  `HF_ASSERT(RptTakeOffered_A, (rpt_grant_q & ~elem_rpt_valid_i) == '0)
  `HF_ASSERT(RptTakeRoom_A, rpt_take |-> stage_free)
  `HF_ASSERT(BootNoReport_A, !((boot_fail_valid != '0) && (elem_rpt_valid_i != '0)))
  `HF_ASSERT(PairEventMerged_A,
             pair_event_valid_o |-> pair_event_o.rpt.diag && pair_event_o.rpt.second)
  `HF_ASSERT(PassEventNoPair_A,
             event_valid_o && (event_o.origin == MarchElement) |-> !event_o.rpt.diag)
  `HF_ASSERT(OneEventSource_A, $onehot0(boot_fail_ready | elem_rpt_ready_o))
  `HF_ASSERT(PickOneHot_A, boot_load |-> $onehot(boot_pick))
  `HF_ASSERT(PassSpacing_A, load_pass |=> !load_pass [* MinInterval - 1])
  `HF_ASSERT(HoldWhileSpares_A, (retire_valid_o != '0) |-> remap_hold_o)
  `HF_ASSERT_KNOWN(ValidKnown_A, {mnt_valid_o, elem_valid_o, event_valid_o, pair_event_valid_o,
                                  elem_rpt_ready_o, pair_rpt_ready_o, pass_start_o})

  for (genvar b = 0; b < NumBanks; b++) begin : g_pair_check
    `HF_ASSERT(PairRptHold_A,
               pair_rpt_valid_i[b] && !pair_rpt_ready_o[b] |=> pair_rpt_valid_i[b] && $stable(
                   pair_rpt_i[b]
               ))
  end

  // A merged report is offered by its engine two cycles after element 1's
  // close, and the intake takes it at most PairReportMax cycles after that
  // close: it waits in turn behind the reports of the seven other banks for
  // a grant, one a cycle, is taken into the pair register in the cycle after
  // its grant, and the intake takes the register in the cycle it is offered.
  // The count is the testbench's own.
`ifndef SYNTHESIS
`ifndef HF_NO_SVA
  localparam int unsigned PairReportDelay = 2;
  localparam int unsigned PairReportMax = PairReportDelay + NumBanks + 1;
  localparam int unsigned ReportAgeW = $clog2(PairReportMax + 2);

  typedef logic [ReportAgeW-1:0] report_age_t;

  for (genvar b = 0; b < NumBanks; b++) begin : g_pair_report
    logic        waiting_q;
    report_age_t age_q;
    logic        taken_here;

    assign taken_here = pair_taken && (pair_q.bank == bank_t'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
        age_q     <= '0;
      end else if (pair_rpt_valid_i[b] && !waiting_q) begin
        waiting_q <= 1'b1;
        age_q     <= report_age_t'(PairReportDelay + 1);
      end else if (taken_here) begin
        waiting_q <= 1'b0;
      end else if (waiting_q && (age_q != '1)) begin
        age_q <= age_q + report_age_t'(1);
      end
    end

    `HF_ASSERT(PairReportBound_A, waiting_q |-> age_q <= report_age_t'(PairReportMax))
  end
`endif
`endif

  `HF_COVER(PairAheadOfPass_C, pair_taken && event_valid_o)
  `HF_COVER(PairReportsTwoBanks_C, $countones(pair_rpt_valid_i) > 1)
  `HF_COVER(PassWrap_C, offer_take && offer_pass_end_q)
  `HF_COVER(BootEvent_C, event_valid_o && event_ready_i && (event_o.origin == MarchBoot))
  `HF_COVER(EventStall_C,
            event_valid_o && !event_ready_i && ((boot_fail_valid | elem_rpt_valid_i) != '0))
  `HF_COVER(RptWaitRoom_C, (elem_rpt_valid_i != '0) && !room_next)

endmodule : hf_tmarch
