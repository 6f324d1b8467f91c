// ----------------------------------------------------------------------------
// hf_scrub.sv : patrol and demand scrub, one slot at a time
// ----------------------------------------------------------------------------

`include "hf_assert.svh"

module hf_scrub
  import hf_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // Assertion disable clauses sample the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic init_done_i,

    // Controls
    input logic            patrol_en_i,
    input logic            demand_en_i,
    input scrub_interval_t interval_i,

    // Corrected host reads of each bank, and uncorrectable ones that a full
    // event queue hands over with their physical row and syndrome
    input logic      [NumBanks-1:0] demand_valid_i,
    input logic      [NumBanks-1:0] demand_uncorr_i,
    input row_t      [NumBanks-1:0] demand_row_i,
    input phys_row_t [NumBanks-1:0] demand_phys_i,
    input syndrome_t [NumBanks-1:0] demand_syndrome_i,

    // MntScrub port of every bank
    output logic     [NumBanks-1:0] mnt_valid_o,
    output mnt_req_t                mnt_req_o,
    input  logic     [NumBanks-1:0] mnt_ready_i,
    output logic     [NumBanks-1:0] mnt_close_o,
    input  logic     [NumBanks-1:0] mnt_rsp_valid_i,
    input  mnt_rsp_t [NumBanks-1:0] mnt_rsp_i,

    // Reports to diagnosis
    output logic         event_valid_o,
    output scrub_event_t event_o,
    input  logic         event_ready_i,

    // Status and counting pulses
    output scrub_pass_t pass_count_o,
    output logic        ce_o,
    output logic        ue_o,
    output lane_count_t demand_drop_o,
    output lane_count_t demand_lost_o
);

  localparam int unsigned MinInterval = 16;
  localparam int unsigned WordW = BankW + RowW;
  // The bank registers every request, so the read may wait there after it
  // was taken. Its answer is the first sign of the bank's sequence, and the
  // sequence must end within this many cycles of it.
  localparam int unsigned StepLimit = 2;
  localparam int unsigned SeqAgeW = $clog2(StepLimit + 2);

  typedef logic [WordW-1:0] word_t;

  typedef enum logic [2:0] {
    SlotIdle   = 3'd0,
    SlotRead   = 3'd1,  // read offered
    SlotDecode = 3'd2,  // read taken, answer awaited
    SlotWrite  = 3'd3,  // write-back offered
    SlotVerify = 3'd4,  // verify read offered
    SlotCheck  = 3'd5   // answers of write-back and verify awaited
  } slot_e;

  // ==========================================================================
  // Demand queue
  // ==========================================================================

  logic      demand_valid;
  bank_t     demand_bank;
  row_t      demand_row;
  logic      demand_uncorr;
  phys_row_t demand_phys;
  syndrome_t demand_syndrome;
  logic      start_demand;

  hf_scrub_demand u_demand (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (demand_en_i),
      .valid_i   (demand_valid_i),
      .uncorr_i  (demand_uncorr_i),
      .row_i     (demand_row_i),
      .phys_i    (demand_phys_i),
      .syndrome_i(demand_syndrome_i),
      .valid_o   (demand_valid),
      .bank_o    (demand_bank),
      .row_o     (demand_row),
      .uncorr_o  (demand_uncorr),
      .phys_o    (demand_phys),
      .syndrome_o(demand_syndrome),
      .pop_i     (start_demand),
      .drop_o    (demand_drop_o),
      .lost_o    (demand_lost_o)
  );

  // ==========================================================================
  // Patrol timer
  // ==========================================================================

  scrub_interval_t limit_d;
  scrub_interval_t elapsed_d, elapsed_q;
  logic reached_d, reached_q;
  logic patrol_on;
  logic patrol_on_q;
  logic patrol_due;
  logic start_patrol;

  // Values below 16 act as 16. The interval comes from a register of
  // hf_regs, and the compare, the slot choice and the demand pop behind it
  // do not fit in one cycle, so the compare is made on the next count and
  // the next limit and registered. A new interval therefore applies one
  // cycle after it is written.
  assign limit_d = (interval_i < scrub_interval_t'(MinInterval)) ?
      scrub_interval_t'(MinInterval - 1) : interval_i - scrub_interval_t'(1);
  assign reached_d = (elapsed_d >= limit_d);
  assign patrol_on = init_done_i && patrol_en_i;
  assign patrol_due = patrol_on && patrol_on_q && reached_q;

  // Cycles since the last patrol start, or since the patrol turned on. The
  // count is compared with the interval in force, so a shorter interval
  // written while a slot waits applies at once.
  always_comb begin
    elapsed_d = elapsed_q;
    if (!patrol_on || !patrol_on_q || start_patrol) begin
      elapsed_d = '0;
    end else if (elapsed_q != '1) begin
      elapsed_d = elapsed_q + scrub_interval_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patrol_on_q <= 1'b0;
      elapsed_q   <= '0;
      reached_q   <= 1'b0;
    end else begin
      patrol_on_q <= patrol_on;
      elapsed_q   <= elapsed_d;
      reached_q   <= reached_d;
    end
  end

  // Word w is row w div 8 of bank w mod 8
  word_t       word_q;
  scrub_pass_t pass_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q       <= '0;
      pass_count_q <= '0;
    end else if (start_patrol) begin
      word_q <= word_q + word_t'(1);
      if (word_q == '1) begin
        pass_count_q <= pass_count_q + scrub_pass_t'(1);
      end
    end
  end

  assign pass_count_o = pass_count_q;

  // ==========================================================================
  // Slot
  // ==========================================================================

  slot_e slot_d, slot_q;
  logic req_valid_d, req_valid_q;
  mnt_req_t req_d, req_q;
  bank_t bank_d, bank_q;
  row_t row_d, row_q;
  logic close_d, close_q;
  logic wb_pending_d, wb_pending_q;
  logic dropped_d, dropped_q;
  phys_row_t phys_d, phys_q;
  syndrome_t syndrome_d, syndrome_q;
  bitpos_t bitpos_d, bitpos_q;
  logic event_valid_d, event_valid_q;
  scrub_event_t event_d, event_q;
  logic ce_d, ce_q;
  logic ue_d, ue_q;
  logic handover_d, handover_q;
  phys_row_t found_phys_d, found_phys_q;
  syndrome_t found_syndrome_d, found_syndrome_q;
  logic after_patrol_d, after_patrol_q;

  logic slot_start;
  logic take;
  logic answer;
  // verilator lint_off UNUSEDSIGNAL
  // The raw codeword of an answer is not needed
  mnt_rsp_t rsp;
  // verilator lint_on UNUSEDSIGNAL

  // Demand words go ahead of the patrol unless a patrol slot is due, so a
  // word read corrected again and again cannot hold the patrol back. After a
  // patrol slot a queued demand word goes first, because a patrol slot that
  // outlasts the interval would otherwise leave the patrol due at every
  // start. A report not yet taken holds every start.
  logic patrol_first;

  assign slot_start   = (slot_q == SlotIdle) && init_done_i && !event_valid_q;
  assign patrol_first = patrol_due && !(after_patrol_q && demand_valid);
  assign start_patrol = slot_start && patrol_first;
  assign start_demand = slot_start && demand_valid && !patrol_first;

  assign take   = req_valid_q && mnt_ready_i[bank_q];
  assign rsp    = mnt_rsp_i[bank_q];
  assign answer = mnt_rsp_valid_i[bank_q] && (rsp.src == MntScrub);

  function automatic scrub_event_t report(scrub_kind_e kind, bank_t bank, row_t row,
                                          phys_row_t phys, syndrome_t syndrome, bitpos_t bitpos);
    scrub_event_t result;
    result.kind     = kind;
    result.bank     = bank;
    result.row      = row;
    result.phys     = phys;
    result.syndrome = syndrome;
    result.bitpos   = bitpos;
    result.handover = 1'b0;
    return result;
  endfunction

  always_comb begin
    slot_d           = slot_q;
    req_valid_d      = req_valid_q;
    req_d            = req_q;
    bank_d           = bank_q;
    row_d            = row_q;
    close_d          = 1'b0;
    wb_pending_d     = wb_pending_q;
    dropped_d        = dropped_q;
    phys_d           = phys_q;
    syndrome_d       = syndrome_q;
    bitpos_d         = bitpos_q;
    event_valid_d    = event_valid_q && !event_ready_i;
    event_d          = event_q;
    ce_d             = 1'b0;
    ue_d             = 1'b0;
    handover_d       = handover_q;
    found_phys_d     = found_phys_q;
    found_syndrome_d = found_syndrome_q;
    after_patrol_d   = after_patrol_q;

    unique case (slot_q)
      SlotIdle: begin
        if (start_demand || start_patrol) begin
          slot_d         = SlotRead;
          req_valid_d    = 1'b1;
          req_d          = '0;
          req_d.first    = 1'b1;
          req_d.watch    = 1'b1;
          handover_d     = start_demand && demand_uncorr;
          after_patrol_d = start_patrol;
          if (start_demand) begin
            bank_d           = demand_bank;
            row_d            = demand_row;
            req_d.row        = phys_row_t'(demand_row);
            found_phys_d     = demand_phys;
            found_syndrome_d = demand_syndrome;
          end else begin
            bank_d    = word_q[BankW-1:0];
            row_d     = word_q[WordW-1:BankW];
            req_d.row = phys_row_t'(word_q[WordW-1:BankW]);
          end
        end
      end

      SlotRead: begin
        if (take) begin
          slot_d      = SlotDecode;
          req_valid_d = 1'b0;
        end
      end

      // Only a single-bit correction is written back. A known pair is
      // already listed in the fault table, and an uncorrectable word keeps
      // its error for diagnosis. A handed-over word reports the host read
      // that found it, whatever this read shows, because a host write in
      // between can hide cells that only the pair proves.
      //
      // The write-back and the verify read address the physical row of the
      // read, so that they never wait on the bank's in-flight write table.
      // The mapping cannot change while the slot holds the bank's sequence,
      // and a host write that would make the write-back wait has already
      // disarmed the watch, so the write is dropped either way.
      SlotDecode: begin
        if (answer) begin
          phys_d     = rsp.row;
          syndrome_d = rsp.syndrome;
          bitpos_d   = rsp.bitpos;
          if (handover_q) begin
            slot_d = SlotIdle;
            close_d = 1'b1;
            ue_d = (rsp.status == EccUncorr);
            event_valid_d = 1'b1;
            event_d = report(ScrubUncorr, bank_q, row_q, found_phys_q, found_syndrome_q, '0);
            event_d.handover = 1'b1;
          end else if (rsp.status == EccCorrected) begin
            slot_d      = SlotWrite;
            req_valid_d = 1'b1;
            req_d.write = 1'b1;
            req_d.cond  = 1'b1;
            req_d.phys  = 1'b1;
            req_d.row   = rsp.row;
            req_d.first = 1'b0;
            req_d.watch = 1'b0;
            req_d.wdata = rsp.fixed;
          end else begin
            slot_d  = SlotIdle;
            close_d = 1'b1;
            if (rsp.status == EccUncorr) begin
              ue_d = 1'b1;
              event_valid_d = 1'b1;
              event_d = report(ScrubUncorr, bank_q, row_q, rsp.row, rsp.syndrome, rsp.bitpos);
            end
          end
        end
      end

      SlotWrite: begin
        if (take) begin
          slot_d       = SlotVerify;
          wb_pending_d = 1'b1;
          req_d.write  = 1'b0;
          req_d.cond   = 1'b0;
          req_d.last   = 1'b1;
          req_d.wdata  = '0;
        end
      end

      SlotVerify: begin
        if (take) begin
          slot_d      = SlotCheck;
          req_valid_d = 1'b0;
        end
      end

      // The write-back answers first. A dropped write-back ends the slot
      // without a result, and the verify read is ignored.
      SlotCheck: begin
        if (answer && wb_pending_q) begin
          wb_pending_d = 1'b0;
          dropped_d = rsp.dropped;
        end else if (answer) begin
          slot_d = SlotIdle;
          if (!dropped_q) begin
            unique case (rsp.status)
              EccClean: begin
                ce_d = 1'b1;
                event_valid_d = 1'b1;
                event_d = report(ScrubCorrected, bank_q, row_q, phys_q, syndrome_q, bitpos_q);
              end
              EccCorrected: begin
                event_valid_d = 1'b1;
                event_d = report(ScrubRecur, bank_q, row_q, rsp.row, rsp.syndrome, rsp.bitpos);
              end
              EccUncorr: begin
                ue_d = 1'b1;
                event_valid_d = 1'b1;
                event_d = report(ScrubUncorr, bank_q, row_q, rsp.row, rsp.syndrome, rsp.bitpos);
              end
              default: begin
              end
            endcase
          end
        end
      end

      default: begin
        slot_d      = SlotIdle;
        req_valid_d = 1'b0;
      end
    endcase

    if (slot_d == SlotIdle) begin
      dropped_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q           <= SlotIdle;
      req_valid_q      <= 1'b0;
      req_q            <= '0;
      bank_q           <= '0;
      row_q            <= '0;
      close_q          <= 1'b0;
      wb_pending_q     <= 1'b0;
      dropped_q        <= 1'b0;
      phys_q           <= '0;
      syndrome_q       <= '0;
      bitpos_q         <= '0;
      event_valid_q    <= 1'b0;
      event_q          <= '0;
      ce_q             <= 1'b0;
      ue_q             <= 1'b0;
      handover_q       <= 1'b0;
      found_phys_q     <= '0;
      found_syndrome_q <= '0;
      after_patrol_q   <= 1'b0;
    end else begin
      slot_q           <= slot_d;
      req_valid_q      <= req_valid_d;
      req_q            <= req_d;
      bank_q           <= bank_d;
      row_q            <= row_d;
      close_q          <= close_d;
      wb_pending_q     <= wb_pending_d;
      dropped_q        <= dropped_d;
      phys_q           <= phys_d;
      syndrome_q       <= syndrome_d;
      bitpos_q         <= bitpos_d;
      event_valid_q    <= event_valid_d;
      event_q          <= event_d;
      ce_q             <= ce_d;
      ue_q             <= ue_d;
      handover_q       <= handover_d;
      found_phys_q     <= found_phys_d;
      found_syndrome_q <= found_syndrome_d;
      after_patrol_q   <= after_patrol_d;
    end
  end

  always_comb begin
    mnt_valid_o         = '0;
    mnt_close_o         = '0;
    mnt_valid_o[bank_q] = req_valid_q;
    mnt_close_o[bank_q] = close_q;
  end

  assign mnt_req_o     = req_q;
  assign event_valid_o = event_valid_q;
  assign event_o       = event_q;
  assign ce_o          = ce_q;
  assign ue_o          = ue_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Cycles from the answer of the slot's read to the close or the verify
  // read
  logic seq_open_q;
  logic [SeqAgeW-1:0] seq_age_q;
  logic seq_end;

  assign seq_end = close_q || (take && req_q.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_open_q <= 1'b0;
      seq_age_q  <= '0;
    end else if (slot_q == SlotDecode && answer) begin
      seq_open_q <= 1'b1;
      seq_age_q  <= SeqAgeW'(1);
    end else if (seq_end) begin
      seq_open_q <= 1'b0;
    end else if (seq_open_q && (seq_age_q != '1)) begin
      seq_age_q <= seq_age_q + 1'b1;
    end
  end

  // The slot's read was corrected at one bit
  logic corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= 1'b0;
    end else if (slot_q == SlotDecode && answer) begin
      corrected_q <= (rsp.status == EccCorrected);
    end else if (slot_q == SlotIdle) begin
      corrected_q <= 1'b0;
    end
  end

  // Banks with a scrub answer on the bus
  logic [NumBanks-1:0] answering;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      answering[b] = mnt_rsp_valid_i[b] && (mnt_rsp_i[b].src == MntScrub);
    end
  end

  `HF_ASSERT(OneSlot_A, $onehot0(mnt_valid_o))
  `HF_ASSERT(AnswerFromSlot_A, (answering & ~(NumBanks'(1) << bank_q)) == '0)
  `HF_ASSERT(AnswerInSlot_A, answer |-> slot_q inside {SlotDecode, SlotCheck})
  `HF_ASSERT(IdleNoRequest_A, slot_q == SlotIdle |-> !req_valid_q)
  `HF_ASSERT(ReqHold_A, req_valid_q && !mnt_ready_i[bank_q] |=> req_valid_q && $stable(req_q)
                        && $stable(bank_q))
  `HF_ASSERT(EventHold_A, event_valid_o && !event_ready_i |=> event_valid_o && $stable(event_o))
  `HF_ASSERT(SlotLength_A, seq_open_q |-> seq_age_q <= SeqAgeW'(StepLimit))
  `HF_ASSERT(CloseInSeq_A, close_q |-> seq_open_q)
  `HF_ASSERT(WriteAfterCorrected_A, req_valid_q && req_q.write |-> corrected_q && req_q.cond)
  `HF_ASSERT(StepsPhysical_A, req_valid_q && !req_q.first |-> req_q.phys)
  `HF_ASSERT(NoStartBeforeInit_A, !init_done_i |-> slot_q == SlotIdle && !req_valid_q)
  `HF_ASSERT(NoStartWithReport_A, event_valid_q |-> !(start_demand || start_patrol))
  // A handed-over word is read once and reported as its host read found it
  `HF_ASSERT(HandoverNoWrite_A, handover_q && req_valid_q |-> !req_q.write)
  `HF_ASSERT(
      HandoverReported_A,
      slot_q == SlotDecode && answer && handover_q |=> event_valid_q && event_q.handover && (event_q.kind == ScrubUncorr))
  // No two patrol slots in a row while a demand word waits
  `HF_ASSERT(PatrolOnceAhead_A, slot_start && after_patrol_q && demand_valid |-> start_demand)
  `HF_ASSERT_KNOWN(ValidKnown_A, {mnt_valid_o, mnt_close_o, event_valid_o, ce_o, ue_o})

  `HF_COVER(WriteBack_C, take && req_q.write)
  `HF_COVER(WriteDropped_C, slot_q == SlotCheck && answer && wb_pending_q && rsp.dropped)
  `HF_COVER(PatrolOverDemand_C, start_patrol && demand_valid)
  `HF_COVER(ReportHolds_C, event_valid_q && !event_ready_i && (demand_valid || patrol_due))
  `HF_COVER(HandoverReadable_C,
            slot_q == SlotDecode && answer && handover_q && (rsp.status != EccUncorr))
  `HF_COVER(DemandAfterPatrol_C, start_demand && patrol_due)

endmodule : hf_scrub
