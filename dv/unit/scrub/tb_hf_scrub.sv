// ----------------------------------------------------------------------------
// tb_hf_scrub.sv : scrub unit testbench with behavioural banks
// ----------------------------------------------------------------------------

module tb_hf_scrub;

  import hf_pkg::*;
  import hf_tb_pkg::*;

  localparam int NumWords = NumBanks * HomeRows;
  localparam int MinInterval = 16;
  localparam int AnswerDelay = 3;  // stage L to stage C
  localparam int PulseLag = 2;  // cycles a counting pulse may follow its cause
  localparam int StallLimit = 2000;

  // Host writes that land between the slot read and its write-back
  localparam int HostNone = 0;
  localparam int HostFull = 1;
  localparam int HostPartial = 2;

  // ==========================================================================
  // Clock and device
  // ==========================================================================

  logic                           clk_i;
  logic                           rst_ni;
  logic                           init_done;
  logic                           patrol_en;
  logic                           demand_en;
  scrub_interval_t                interval;
  scrub_interval_t                interval_applied;  // the scrub registers the interval
  logic            [NumBanks-1:0] demand_valid;
  logic            [NumBanks-1:0] demand_uncorr;
  row_t            [NumBanks-1:0] demand_row;
  phys_row_t       [NumBanks-1:0] demand_phys;
  syndrome_t       [NumBanks-1:0] demand_syndrome;
  logic            [NumBanks-1:0] mnt_valid;
  mnt_req_t                       mnt_req;
  logic            [NumBanks-1:0] mnt_ready;
  logic            [NumBanks-1:0] mnt_close;
  logic            [NumBanks-1:0] mnt_rsp_valid;
  mnt_rsp_t        [NumBanks-1:0] mnt_rsp;
  logic                           event_valid;
  scrub_event_t                   event_out;
  logic                           event_ready;
  scrub_pass_t                    pass_count;
  logic                           ce;
  logic                           ue;
  lane_count_t                    demand_drop;
  lane_count_t                    demand_lost;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  hf_scrub u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done),
      .patrol_en_i    (patrol_en),
      .demand_en_i    (demand_en),
      .interval_i     (interval),
      .demand_valid_i (demand_valid),
      .demand_uncorr_i(demand_uncorr),
      .demand_row_i   (demand_row),
      .demand_phys_i  (demand_phys),
      .demand_syndrome_i(demand_syndrome),
      .mnt_valid_o    (mnt_valid),
      .mnt_req_o      (mnt_req),
      .mnt_ready_i    (mnt_ready),
      .mnt_close_o    (mnt_close),
      .mnt_rsp_valid_i(mnt_rsp_valid),
      .mnt_rsp_i      (mnt_rsp),
      .event_valid_o  (event_valid),
      .event_o        (event_out),
      .event_ready_i  (event_ready),
      .pass_count_o   (pass_count),
      .ce_o           (ce),
      .ue_o           (ue),
      .demand_drop_o  (demand_drop),
      .demand_lost_o  (demand_lost)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================

  string test_name;
  int unsigned seed;
  bit verbose;
  tb_rand rng;
  int cycle;
  int errors;
  string first_error;

  // Controls the scenario sets; the cycle process drives them
  bit set_reset;
  bit set_init_done;
  bit set_patrol_en;
  bit set_demand_en;
  int set_interval;
  int ready_pct;  // event_ready per cycle

  // Random bank behaviour
  int read_delay_max;  // cycles a slot read waits for its grant
  int full_write_pct;  // host full write after the slot read
  int partial_write_pct;  // host partial write after the slot read
  int fault_pct;  // fault placed in a word when its slot starts
  int flip_after_pct;  // soft flip between write-back and verify
  int demand_pct;  // demand pulse per cycle
  int uncorr_pct;  // demand pulse that hands over an uncorrectable word
  int noise_pct;  // answers of other sources on the bus

  // ==========================================================================
  // Array model
  // ==========================================================================

  code_t cells[int];
  code_t stuck_mask[int];
  code_t stuck_value[int];
  int pair_p[int];
  int pair_q[int];
  int spare_of[int];  // logical word to its spare entry

  function automatic int word_of(int bank, int row);
    return row * NumBanks + bank;
  endfunction

  function automatic int phys_of(int bank, int row);
    int word = word_of(bank, row);
    if (spare_of.exists(word)) return HomeRows + spare_of[word];
    return row;
  endfunction

  function automatic int key_of(int bank, int phys);
    return bank * PhysRows + phys;
  endfunction

  function automatic code_t cell_get(int key);
    if (!cells.exists(key)) cells[key] = hsiao_encode({32'(key * 32'h0101_3571), 32'(~key)});
    return cells[key];
  endfunction

  function automatic void cell_set(int key, code_t value);
    if (stuck_mask.exists(key))
      value = (value & ~stuck_mask[key]) | (stuck_value[key] & stuck_mask[key]);
    cells[key] = value;
  endfunction

  function automatic void flip_bit(int key, int bit_index);
    code_t value = cell_get(key);
    value[bit_index] = ~value[bit_index];
    cell_set(key, value);
  endfunction

  function automatic void stick_opposite(int key, int bit_index);
    code_t value = cell_get(key);
    if (!stuck_mask.exists(key)) begin
      stuck_mask[key]  = '0;
      stuck_value[key] = '0;
    end
    stuck_mask[key][bit_index]  = 1'b1;
    stuck_value[key][bit_index] = ~value[bit_index];
    cell_set(key, value);
  endfunction

  function automatic mnt_rsp_t read_answer(int bank, int phys);
    mnt_rsp_t answer;
    decode_t  decoded;
    int       key = key_of(bank, phys);
    code_t    raw = cell_get(key);
    if (pair_p.exists(key)) decoded = hsiao_decode(raw, 1'b1, pair_p[key], pair_q[key]);
    else decoded = hsiao_decode(raw, 1'b0, 0, 0);
    answer = '0;
    answer.src = MntScrub;
    answer.row = phys_row_t'(phys);
    answer.raw = raw;
    answer.fixed = (decoded.status == StUncorr) ? raw : decoded.code;
    answer.syndrome = hsiao_syndrome(raw);
    answer.bitpos = (decoded.bitpos < 0) ? bitpos_t'(rng.below(CodeW)) : bitpos_t'(decoded.bitpos);
    answer.status = ecc_status_e'(decoded.status);
    return answer;
  endfunction

  // ==========================================================================
  // Slot model
  // ==========================================================================

  typedef struct packed {
    int bank;
    int row;
  } word_t;

  // Fault placed in a word when its slot starts, and what meets the slot
  typedef struct {
    int kind;  // 0 none, 1 soft flip, 2 stuck cell, 3 two flips, 4 listed pair
    int bit_a;
    int bit_b;
    int host;  // HostNone, HostFull, HostPartial
    int host_offset;  // cycles after the read grant
    int flips_after;  // soft flips after the write-back
    int read_delay;
  } plan_t;

  plan_t plans[int];  // directed plans by word

  bit slot_active;
  int slot_end;  // cycle of the last answer of the previous slot
  word_t slot_word;
  bit slot_demand;
  plan_t slot_plan;
  int read_wait;
  int read_grant;
  bit read_answered;
  mnt_rsp_t read_rsp;
  bit write_granted;
  int write_grant;
  bit write_answered;
  bit write_dropped;
  bit verify_granted;
  bit seq_open;
  int seq_start;
  bit watch_armed;
  int seq_bank;
  int host_cycle;
  bit active_last;  // out of reset in the last cycle

  typedef struct {
    int       due;
    int       bank;
    int       kind;  // 0 read, 1 write-back, 2 verify
    mnt_rsp_t rsp;
  } answer_t;
  answer_t answers[$];

  // Previous request, for the hold check
  bit prev_valid;
  bit prev_taken;
  logic [NumBanks-1:0] prev_banks;
  mnt_req_t prev_req;

  // ==========================================================================
  // Demand queue and patrol models
  // ==========================================================================

  // An uncorrectable pulse carries the physical row and syndrome of the
  // host read that handed the word over
  typedef struct packed {
    word_t     word;
    bit        uncorr;
    phys_row_t phys;
    syndrome_t syndrome;
  } pulse_t;

  // Uncorrectable words sit ahead of corrected ones
  word_t queue[$];
  bit queue_uncorr[$];
  pulse_t queue_finding[$];
  pulse_t pulses[$];  // pulses of this cycle
  pulse_t pulses_last[$];  // pulses of the last cycle, queued in this one
  word_t served[$];  // demand words in the order their slots started
  int drops_expected[NumBanks];  // by the bank of the word dropped or displaced
  int drops_seen;
  int drop_pending[$];
  int lost_expected;
  int lost_seen;
  int lost_pending[$];

  bit patrol_ref_valid;
  int patrol_ref;
  int patrol_word;
  int pass_expected;
  int patrol_starts[$];
  int patrol_words[$];
  bit on_prev;

  bit start_demand_expected;
  bit start_patrol_expected;
  bit last_patrol;  // the last slot was a patrol slot
  bit slot_handover;
  pulse_t slot_finding;

  // Reports and counting pulses
  scrub_event_t events_expected[$];
  int event_due[$];
  int ce_pending[$];
  int ue_pending[$];
  bit event_prev_valid;
  bit event_prev_taken;
  scrub_event_t event_prev;

  // Outcome tallies, so that a test can require its cases to have run
  int count_slots;
  int count_corrected;
  int count_recur;
  int count_uncorr;
  int count_pair;
  int count_clean;
  int count_dropped;
  int count_two_pulses;
  int count_drops;
  int count_displaced;
  int count_upgrades;
  int count_lost;
  int count_uncorr_pulses;
  int count_hold_cycles;
  int count_handover;
  int count_handover_readable;
  int count_refresh;
  int count_demand_after_patrol;
  int count_events;
  int progress_cycle;

  function automatic void error(string message);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (verbose || errors <= 12) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic int effective(int value);
    return (value < MinInterval) ? MinInterval : value;
  endfunction

  function automatic string word_name(word_t word);
    return $sformatf("bank %0d row %0d", word.bank, word.row);
  endfunction

  function automatic void expect_event(scrub_kind_e kind, mnt_rsp_t rsp);
    scrub_event_t report;
    report.kind     = kind;
    report.bank     = bank_t'(slot_word.bank);
    report.row      = row_t'(slot_word.row);
    report.phys     = rsp.row;
    report.syndrome = rsp.syndrome;
    report.bitpos   = rsp.bitpos;
    report.handover = 1'b0;
    events_expected.push_back(report);
    event_due.push_back(cycle + PulseLag);
  endfunction

  // Models back to their state after reset; the array keeps its contents
  function automatic void reset_models();
    slot_active = 1'b0;
    slot_end    = -1;
    seq_open    = 1'b0;
    watch_armed = 1'b0;
    answers.delete();
    queue.delete();
    pulses.delete();
    pulses_last.delete();
    events_expected.delete();
    event_due.delete();
    ce_pending.delete();
    ue_pending.delete();
    queue_uncorr.delete();
    queue_finding.delete();
    drop_pending.delete();
    lost_pending.delete();
    patrol_ref_valid      = 1'b0;
    patrol_word           = 0;
    pass_expected         = 0;
    on_prev               = 1'b0;
    prev_valid            = 1'b0;
    prev_taken            = 1'b0;
    event_prev_valid      = 1'b0;
    start_demand_expected = 1'b0;
    start_patrol_expected = 1'b0;
    last_patrol           = 1'b0;
  endfunction

  // ==========================================================================
  // Slot start
  // ==========================================================================

  function automatic plan_t random_plan();
    plan_t plan;
    plan = '{default: 0};
    if (rng.chance(fault_pct)) begin
      plan.kind  = 1 + rng.below(4);
      plan.bit_a = rng.below(CodeW);
      plan.bit_b = (plan.bit_a + 1 + rng.below(CodeW - 1)) % CodeW;
    end
    if (rng.chance(full_write_pct)) plan.host = HostFull;
    else if (rng.chance(partial_write_pct)) plan.host = HostPartial;
    plan.host_offset = 1 + rng.below(3);
    plan.flips_after = rng.chance(flip_after_pct) ? 1 + rng.below(2) : 0;
    plan.read_delay  = rng.below(read_delay_max + 1);
    return plan;
  endfunction

  function automatic void place_fault(plan_t plan);
    int key = key_of(slot_word.bank, phys_of(slot_word.bank, slot_word.row));
    case (plan.kind)
      1: flip_bit(key, plan.bit_a);
      2: stick_opposite(key, plan.bit_a);
      3: begin
        flip_bit(key, plan.bit_a);
        flip_bit(key, plan.bit_b);
      end
      4: begin
        stick_opposite(key, plan.bit_a);
        stick_opposite(key, plan.bit_b);
        pair_p[key] = plan.bit_a;
        pair_q[key] = plan.bit_b;
      end
      default: ;
    endcase
  endfunction

  // A slot start seen in this cycle's request was decided in the last cycle
  function automatic void check_start(bit started, word_t word);
    word_t expected;
    if (started && !(start_demand_expected || start_patrol_expected)) begin
      error($sformatf("slot on %s started when none was due", word_name(word)));
      return;
    end
    if (!started && start_demand_expected) error("queued demand word did not start a slot");
    if (!started && start_patrol_expected) error("due patrol slot did not start");
    if (!started) return;

    slot_handover = 1'b0;
    if (start_demand_expected) begin
      expected = queue[0];
      served.push_back(expected);
      slot_handover = queue_uncorr[0];
      slot_finding  = queue_finding[0];
      if (last_patrol) count_demand_after_patrol++;
    end else begin
      expected.bank = patrol_word % NumBanks;
      expected.row  = patrol_word / NumBanks;
      patrol_starts.push_back(cycle - 1);
      patrol_words.push_back(patrol_word);
    end
    if (word != expected)
      error($sformatf(
            "slot on %s, expected %s (%s)",
            word_name(
                word
            ),
            word_name(
                expected
            ),
            start_demand_expected ? "demand" : "patrol"
            ));

    last_patrol = !start_demand_expected;
    count_slots++;
    progress_cycle = cycle;
    slot_active    = 1'b1;
    slot_word      = expected;
    slot_demand    = start_demand_expected;
    read_answered  = 1'b0;
    write_granted  = 1'b0;
    write_answered = 1'b0;
    write_dropped  = 1'b0;
    verify_granted = 1'b0;
    host_cycle     = -1;
    if (plans.exists(word_of(expected.bank, expected.row)))
      slot_plan = plans[word_of(expected.bank, expected.row)];
    else slot_plan = random_plan();
    place_fault(slot_plan);
    read_wait = slot_plan.read_delay;
  endfunction

  // Demand queue in the last cycle: pop, then the pulses of the cycle before
  function automatic void expect_drop(word_t word);
    drops_expected[word.bank]++;
    drop_pending.push_back(cycle + PulseLag - 1);
    count_drops++;
  endfunction

  function automatic void update_queue(bit popped);
    word_t head;
    bit    head_valid;
    head_valid = popped && queue.size() > 0;
    if (popped) begin
      head = queue.pop_front();
      void'(queue_uncorr.pop_front());
      void'(queue_finding.pop_front());
    end
    foreach (pulses_last[i]) begin
      word_t word = pulses_last[i].word;
      bit    uncorr = pulses_last[i].uncorr;
      int    at = -1;
      int    uncorr_count = 0;
      // the slot that took the head reads the word after this read, but an
      // uncorrectable word is reported from its host read and queued again
      if (head_valid && head == word && !uncorr) continue;
      foreach (queue[k]) begin
        if (queue[k] == word) at = k;
        if (queue_uncorr[k]) uncorr_count++;
      end
      if (at >= 0 && !uncorr) begin
        continue;
      end else if (at >= 0 && queue_uncorr[at]) begin
        queue_finding[at] = pulses_last[i];
        count_refresh++;
      end else if (at >= 0) begin
        queue.delete(at);
        queue_uncorr.delete(at);
        queue_finding.delete(at);
        queue.insert(uncorr_count, word);
        queue_uncorr.insert(uncorr_count, 1'b1);
        queue_finding.insert(uncorr_count, pulses_last[i]);
        count_upgrades++;
      end else if (uncorr && uncorr_count == DemandDepth) begin
        lost_expected++;
        lost_pending.push_back(cycle + PulseLag - 1);
        count_lost++;
      end else if (uncorr) begin
        queue.insert(uncorr_count, word);
        queue_uncorr.insert(uncorr_count, 1'b1);
        queue_finding.insert(uncorr_count, pulses_last[i]);
        if (queue.size() > DemandDepth) begin
          word_t gone = queue.pop_back();
          void'(queue_uncorr.pop_back());
          void'(queue_finding.pop_back());
          expect_drop(gone);
          count_displaced++;
        end
      end else if (queue.size() < DemandDepth) begin
        queue.push_back(word);
        queue_uncorr.push_back(1'b0);
        queue_finding.push_back(pulses_last[i]);
      end else begin
        expect_drop(word);
      end
    end
    pulses_last = pulses;
    pulses.delete();
  endfunction

  // Patrol in the last cycle
  function automatic void update_patrol(bit started, bit on_last);
    if (started && !slot_demand) begin
      patrol_ref_valid = 1'b1;
      patrol_ref       = cycle - 1;
      if (patrol_word == NumWords - 1) pass_expected++;
      patrol_word = (patrol_word + 1) % NumWords;
    end else if (on_last && !on_prev) begin
      patrol_ref_valid = 1'b1;
      patrol_ref       = cycle - 1;
    end
    on_prev = on_last;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================

  function automatic int valid_bank();
    for (int b = 0; b < NumBanks; b++) if (mnt_valid[b]) return b;
    return -1;
  endfunction

  function automatic void check_request(int bank);
    mnt_req_t req = mnt_req;
    if (bank != slot_word.bank)
      error($sformatf("request to bank %0d during slot on %s", bank, word_name(slot_word)));
    if (req.lock || req.repair) error($sformatf("request fields wrong: %p", req));
    // The read addresses the logical row, and later steps the row it found
    if (req.first && (req.phys || req.row[RowW] || int'(req.row[RowW-1:0]) != slot_word.row))
      error($sformatf("slot read row wrong: %p", req));
    if (!req.first && (!req.phys || int'(req.row) != phys_of(slot_word.bank, slot_word.row)))
      error($sformatf("step row wrong: %p", req));
    if (req.first) begin
      if (read_grant >= 0 && seq_open) error("second first request in one slot");
      if (req.write || !req.watch || req.last || req.cond)
        error($sformatf("slot read wrong: %p", req));
    end else if (req.write) begin
      if (!read_answered || read_rsp.status != EccCorrected)
        error("write-back without a corrected read");
      if (!req.cond || req.watch || req.last) error($sformatf("write-back wrong: %p", req));
      if (req.wdata != read_rsp.fixed) error("write-back data is not the corrected codeword");
      if (!seq_open) error("write-back outside the slot's sequence");
    end else begin
      if (!write_granted) error("second read before a write-back");
      if (!req.last || req.watch || req.cond) error($sformatf("verify read wrong: %p", req));
      if (!seq_open) error("verify read outside the slot's sequence");
    end
  endfunction

  function automatic void end_sequence(string how);
    if (!seq_open) begin
      error($sformatf("%s with no sequence open", how));
      return;
    end
    if (cycle - seq_start > MaxSeqLen - 1)
      error($sformatf("sequence of %0d cycles ended by %s", cycle - seq_start + 1, how));
    seq_open = 1'b0;
  endfunction

  // Grant decision and access in this cycle
  function automatic void serve_request(int bank);
    mnt_req_t req = mnt_req;
    int       phys = phys_of(slot_word.bank, slot_word.row);
    int       key = key_of(bank, phys);
    bit       grant;
    answer_t  entry;

    if (req.first) begin
      grant = (read_wait == 0);
      if (read_wait > 0) read_wait--;
    end else if (req.write) begin
      grant = 1'b1;
    end else begin
      grant = 1'b1;
    end
    mnt_ready[bank] = grant;
    if (!grant) return;

    entry.due  = cycle + AnswerDelay;
    entry.bank = bank;
    if (req.first) begin
      entry.kind  = 0;
      entry.rsp   = read_answer(bank, phys);
      read_grant  = cycle;
      seq_open    = 1'b1;
      seq_start   = cycle;
      seq_bank    = bank;
      watch_armed = 1'b1;
      if (slot_plan.host != HostNone) host_cycle = cycle + slot_plan.host_offset;
    end else if (req.write) begin
      entry.kind        = 1;
      entry.rsp         = '0;
      entry.rsp.src     = MntScrub;
      entry.rsp.row     = phys_row_t'(phys);
      entry.rsp.dropped = !watch_armed;
      write_granted     = 1'b1;
      write_grant       = cycle;
      if (watch_armed) cell_set(key, req.wdata);
      else count_dropped++;
      watch_armed = 1'b0;
      for (int f = 0; f < slot_plan.flips_after; f++)
      flip_bit(key, (slot_plan.bit_a + 7 * f + 3) % CodeW);
    end else begin
      entry.kind     = 2;
      entry.rsp      = read_answer(bank, phys);
      verify_granted = 1'b1;
      end_sequence("the verify read");
    end
    answers.push_back(entry);
  endfunction

  // A host write to the slot's word between its read and its write-back
  function automatic void host_write();
    int key = key_of(slot_word.bank, phys_of(slot_word.bank, slot_word.row));
    cell_set(key, hsiao_encode({rng.next()}));
    watch_armed = 1'b0;
  endfunction

  // ==========================================================================
  // Answers
  // ==========================================================================

  function automatic void finish_slot();
    slot_active = 1'b0;
    slot_end    = cycle;
  endfunction

  // A handed-over word reports its host read whatever the slot read shows
  function automatic void expect_handover(mnt_rsp_t rsp);
    scrub_event_t report;
    report.kind     = ScrubUncorr;
    report.bank     = bank_t'(slot_word.bank);
    report.row      = row_t'(slot_word.row);
    report.phys     = slot_finding.phys;
    report.syndrome = slot_finding.syndrome;
    report.bitpos   = '0;
    report.handover = 1'b1;
    events_expected.push_back(report);
    event_due.push_back(cycle + PulseLag);
    count_handover++;
    if (rsp.status == EccUncorr) ue_pending.push_back(cycle + PulseLag);
    else count_handover_readable++;
  endfunction

  function automatic void take_answer(answer_t entry);
    case (entry.kind)
      0: begin
        read_answered = 1'b1;
        read_rsp      = entry.rsp;
        if (slot_handover) begin
          expect_handover(entry.rsp);
          finish_slot();
          return;
        end
        case (entry.rsp.status)
          EccCorrected: ;
          EccUncorr: begin
            expect_event(ScrubUncorr, entry.rsp);
            ue_pending.push_back(cycle + PulseLag);
            count_uncorr++;
            finish_slot();
          end
          EccPair: begin
            count_pair++;
            finish_slot();
          end
          default: begin
            count_clean++;
            finish_slot();
          end
        endcase
      end
      1: begin
        write_answered = 1'b1;
        write_dropped  = entry.rsp.dropped;
        if (!verify_granted) begin
          if (!write_dropped) error("write-back made without a verify read");
          finish_slot();
        end
      end
      default: begin
        if (!write_answered) error("verify answer before the write-back answer");
        if (!write_dropped) begin
          case (entry.rsp.status)
            EccClean: begin
              expect_event(ScrubCorrected, read_rsp);
              ce_pending.push_back(cycle + PulseLag);
              count_corrected++;
            end
            EccCorrected: begin
              expect_event(ScrubRecur, entry.rsp);
              count_recur++;
            end
            EccUncorr: begin
              expect_event(ScrubUncorr, entry.rsp);
              ue_pending.push_back(cycle + PulseLag);
              count_uncorr++;
            end
            default: count_pair++;
          endcase
        end
        finish_slot();
      end
    endcase
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================

  function automatic void check_pulse(string name, bit seen, inout int pending[$], input int now);
    if (seen) begin
      if (pending.size() == 0) error($sformatf("%s pulse without a cause", name));
      else void'(pending.pop_front());
    end
    if (pending.size() > 0 && pending[0] < now)
      error($sformatf("%s pulse missing (due by cycle %0d)", name, pending[0]));
  endfunction

  function automatic void check_count(string name, int seen, inout int pending[$], input int now);
    for (int n = 0; n < seen; n++) begin
      if (pending.size() == 0) error($sformatf("%s pulse without a cause", name));
      else void'(pending.pop_front());
    end
    if (pending.size() > 0 && pending[0] < now)
      error($sformatf("%s pulse missing (due by cycle %0d)", name, pending[0]));
  endfunction

  task automatic step();
    int      bank;
    bit      started;
    word_t   start_word;
    bit      taken;
    bit      on_now;
    int      count;
    answer_t entry;

    cycle++;

    // Reset: every output low, every model back to its start
    if (set_reset || !rst_ni) begin
      rst_ni = !set_reset;
      if (!set_reset) begin
        reset_models();
        active_last = 1'b0;
      end
      if (set_reset) begin
        #1;
        if (mnt_valid != '0 || mnt_close != '0 || event_valid || ce || ue || demand_drop != '0 ||
            demand_lost != '0 || pass_count != '0)
          error("output active in reset");
        reset_models();
        mnt_ready     = '0;
        mnt_rsp_valid = '0;
        demand_valid  = '0;
        demand_uncorr = '0;
        event_ready   = 1'b0;
        init_done     = set_init_done;
        interval      = scrub_interval_t'(set_interval);
        interval_applied = interval;
        return;
      end
    end

    // Slot start decided in the last cycle
    bank    = valid_bank();
    started = 1'b0;
    if ($countones(mnt_valid) > 1) error($sformatf("requests to several banks: %b", mnt_valid));
    if (bank >= 0 && mnt_req.first && !slot_active) begin
      started         = 1'b1;
      start_word.bank = bank;
      start_word.row  = int'(mnt_req.row[RowW-1:0]);
    end else if (bank >= 0 && !slot_active) begin
      error($sformatf("request outside a slot: %p", mnt_req));
    end
    if (started) read_grant = -1;
    check_start(started, start_word);
    update_queue(started && start_demand_expected);
    update_patrol(started, patrol_en && init_done && active_last);
    active_last = 1'b1;
    if (int'(pass_count) != (pass_expected % (1 << ScrubPassW)))
      error($sformatf("pass count %0d, expected %0d", pass_count, pass_expected));

    // Request hold
    if (prev_valid && !prev_taken && (mnt_valid != prev_banks || mnt_req != prev_req))
      error("request changed or withdrawn before it was taken");

    // Reports
    event_ready = rng.chance(ready_pct);
    if (event_prev_valid && !event_prev_taken && (!event_valid || event_out != event_prev))
      error("report changed or withdrawn before it was taken");
    taken = event_valid && event_ready;
    if (event_valid && !event_ready) count_hold_cycles++;
    if (taken) begin
      count_events++;
      if (events_expected.size() == 0) begin
        error($sformatf("unexpected report %p", event_out));
      end else begin
        if (event_out != events_expected[0])
          error($sformatf("report %p, expected %p", event_out, events_expected[0]));
        void'(events_expected.pop_front());
        void'(event_due.pop_front());
      end
    end
    if (!event_valid && event_due.size() > 0 && event_due[0] < cycle)
      error($sformatf("report %p missing", events_expected[0]));
    event_prev_valid = event_valid;
    event_prev_taken = taken;
    event_prev       = event_out;

    // Host write after the slot read
    if (slot_active && cycle == host_cycle && !write_granted) host_write();

    // Close and grants
    mnt_ready = '0;
    if (mnt_close != '0) begin
      if (!seq_open || mnt_close != (NumBanks'(1) << seq_bank))
        error($sformatf("close %b outside the slot's sequence", mnt_close));
      else end_sequence("close");
    end
    if (bank >= 0 && slot_active) begin
      check_request(bank);
      serve_request(bank);
    end
    if (seq_open && cycle - seq_start >= MaxSeqLen)
      error($sformatf("sequence open for %0d cycles", cycle - seq_start + 1));
    prev_valid = (mnt_valid != '0);
    prev_taken = (mnt_valid & mnt_ready) != '0;
    prev_banks = mnt_valid;
    prev_req = mnt_req;

    // Answers of this cycle, and answers of other sources as noise
    mnt_rsp_valid = '0;
    for (int b = 0; b < NumBanks; b++) begin
      mnt_rsp[b] = '0;
      if (rng.chance(noise_pct)) begin
        mnt_rsp_valid[b]   = 1'b1;
        mnt_rsp[b].src     = mnt_src_e'(rng.below(NumMntSrc - 1));
        mnt_rsp[b].status  = ecc_status_e'(rng.below(4));
        mnt_rsp[b].fixed   = rng.word72();
        mnt_rsp[b].dropped = rng.chance(50);
      end
    end
    while (answers.size() > 0 && answers[0].due == cycle) begin
      entry                     = answers.pop_front();
      mnt_rsp_valid[entry.bank] = 1'b1;
      mnt_rsp[entry.bank]       = entry.rsp;
      take_answer(entry);
    end

    // Counting pulses
    check_pulse("ce", ce, ce_pending, cycle);
    check_pulse("ue", ue, ue_pending, cycle);
    drops_seen += int'(demand_drop);
    lost_seen += int'(demand_lost);
    check_count("drop", int'(demand_drop), drop_pending, cycle);
    check_count("loss", int'(demand_lost), lost_pending, cycle);

    // Controls and demand pulses of this cycle
    init_done    = set_init_done;
    patrol_en    = set_patrol_en;
    demand_en    = set_demand_en;
    interval_applied = interval;
    interval     = scrub_interval_t'(set_interval);
    demand_valid  = '0;
    demand_uncorr = '0;
    count         = 0;
    if (rng.chance(demand_pct)) count = 1 + rng.below(2);
    for (int n = 0; n < count; n++) begin
      int    pick = rng.below(NumBanks);
      word_t word;
      if (demand_valid[pick]) continue;
      word.bank          = pick;
      word.row           = rng.chance(50) ? rng.below(8) : rng.below(HomeRows);
      demand_valid[pick]    = 1'b1;
      demand_uncorr[pick]   = rng.chance(uncorr_pct);
      demand_row[pick]      = row_t'(word.row);
      demand_phys[pick]     = phys_row_t'(rng.below(PhysRows));
      demand_syndrome[pick] = syndrome_t'(rng.below(256));
    end
    record_pulses();

    // What must start in this cycle, from the state the device sees
    on_now = patrol_en && init_done;
    start_patrol_expected = !slot_active && slot_end < cycle && init_done && !event_valid &&
                            on_now && on_prev && patrol_ref_valid &&
                            cycle - patrol_ref >= effective(int'(interval_applied)) &&
                            !(last_patrol && queue.size() > 0);
    start_demand_expected = !slot_active && slot_end < cycle && init_done && !event_valid &&
                            queue.size() > 0 && !start_patrol_expected;

    if (queue.size() == 0 && !slot_active) progress_cycle = cycle;
    else if (cycle - progress_cycle > StallLimit) error("no slot progress");
  endtask

  // Pulses queue in the cycle after they are seen: corrected words while
  // demand is enabled, uncorrectable ones always
  function automatic void record_pulses();
    pulses.delete();
    if (demand_en && $countones(demand_valid) == 2) count_two_pulses++;
    for (int b = 0; b < NumBanks; b++) begin
      if (demand_valid[b] && (demand_en || demand_uncorr[b])) begin
        pulse_t item;
        item.word.bank = b;
        item.word.row  = int'(demand_row[b]);
        item.uncorr    = demand_uncorr[b];
        item.phys      = demand_phys[b];
        item.syndrome  = demand_syndrome[b];
        pulses.push_back(item);
        if (item.uncorr) count_uncorr_pulses++;
      end
    end
  endfunction

  // Directed pulses replace the random ones of a cycle
  pulse_t directed_pulses[$];

  always @(negedge clk_i) begin
    step();
    if (directed_pulses.size() > 0 && !set_reset) begin
      demand_valid  = '0;
      demand_uncorr = '0;
      foreach (directed_pulses[i]) begin
        demand_valid[directed_pulses[i].word.bank]  = 1'b1;
        demand_uncorr[directed_pulses[i].word.bank] = directed_pulses[i].uncorr;
        demand_row[directed_pulses[i].word.bank]    = row_t'(directed_pulses[i].word.row);
        demand_phys[directed_pulses[i].word.bank]   = directed_pulses[i].phys;
        demand_syndrome[directed_pulses[i].word.bank] = directed_pulses[i].syndrome;
      end
      directed_pulses.delete();
      record_pulses();
    end
  end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  // Returns once the words are in the queue model
  task automatic pulse_mixed(pulse_t items[$]);
    @(posedge clk_i);
    directed_pulses = items;
    run(3);
  endtask

  task automatic pulse(word_t words[$]);
    pulse_t items[$];
    foreach (words[i]) items.push_back('{word: words[i], uncorr: 1'b0, default: '0});
    pulse_mixed(items);
  endtask

  // The finding is drawn apart from the array, so a report that takes the
  // slot read's row or syndrome instead is caught
  function automatic pulse_t uncorr_of(word_t word);
    return '{
        word: word,
        uncorr: 1'b1,
        phys: phys_row_t'(rng.below(PhysRows)),
        syndrome: syndrome_t'(1 + rng.below(255))
    };
  endfunction

  function automatic word_t make_word(int bank, int row);
    word_t word;
    word.bank = bank;
    word.row  = row;
    return word;
  endfunction

  task automatic wait_idle(int limit);
    int waited = 0;
    while ((slot_active || queue.size() > 0 || events_expected.size() > 0 || answers.size() > 0)
           && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    run(4);
    if (waited >= limit) error("scrub did not become idle");
  endtask

  task automatic finish_test(string reason);
    int drops_total = 0;
    foreach (drops_expected[b]) drops_total += drops_expected[b];
    if (drops_seen != drops_total)
      error($sformatf("%0d words dropped, expected %0d", drops_seen, drops_total));
    if (lost_seen != lost_expected)
      error($sformatf("%0d uncorrectable words lost, expected %0d", lost_seen, lost_expected));
    if (reason == "" && errors == 0) begin
      $display("METRIC slots %0d", count_slots);
      $display("METRIC clean %0d", count_clean);
      $display("METRIC corrected %0d", count_corrected);
      $display("METRIC recurring %0d", count_recur);
      $display("METRIC uncorrectable %0d", count_uncorr);
      $display("METRIC known_pair %0d", count_pair);
      $display("METRIC write_backs_dropped %0d", count_dropped);
      $display("METRIC demand_drops %0d", count_drops);
      $display("METRIC demand_displaced %0d", count_displaced);
      $display("METRIC demand_upgrades %0d", count_upgrades);
      $display("METRIC demand_lost %0d", count_lost);
      $display("METRIC report_hold_cycles %0d", count_hold_cycles);
      $display("METRIC handovers %0d", count_handover);
      $display("METRIC handovers_read_readable %0d", count_handover_readable);
      $display("METRIC handover_refreshes %0d", count_refresh);
      $display("METRIC demand_after_patrol %0d", count_demand_after_patrol);
      $display("PASS %s seed=%0d cycles=%0d", test_name, seed, cycle);
      $finish;
      return;
    end
    if (reason == "") reason = $sformatf("%0d errors, first: %s", errors, first_error);
    $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
    $fatal(1);
  endtask

  function automatic void require(bit condition, string message);
    if (!condition) error(message);
  endfunction

  function automatic void quiet_banks();
    read_delay_max    = 0;
    full_write_pct    = 0;
    partial_write_pct = 0;
    fault_pct         = 0;
    flip_after_pct    = 0;
    demand_pct        = 0;
    uncorr_pct        = 0;
  endfunction

  function automatic plan_t plan_of(int kind, int bit_a, int bit_b);
    plan_t plan;
    plan       = '{default: 0};
    plan.kind  = kind;
    plan.bit_a = bit_a;
    plan.bit_b = bit_b;
    return plan;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every outcome of a slot, each on its own word
  task automatic test_slots();
    word_t words[$];
    plan_t plan;
    int key;
    quiet_banks();
    set_patrol_en = 1'b0;
    for (int i = 0; i < 12; i++) words.push_back(make_word(i % NumBanks, 100 + 7 * i));
    spare_of[word_of(words[9].bank, words[9].row)] = 13;

    plans[word_of(words[0].bank, words[0].row)] = plan_of(0, 0, 0);  // clean
    plans[word_of(words[1].bank, words[1].row)] = plan_of(1, 5, 0);  // soft flip
    plans[word_of(words[2].bank, words[2].row)] = plan_of(2, 40, 0);  // stuck cell
    plans[word_of(words[3].bank, words[3].row)] = plan_of(3, 1, 2);  // two flips
    plans[word_of(words[4].bank, words[4].row)] = plan_of(4, 7, 9);  // listed pair
    plan = plan_of(1, 11, 0);
    plan.host = HostFull;
    plan.host_offset = 2;
    plans[word_of(words[5].bank, words[5].row)] = plan;
    plan = plan_of(1, 12, 0);
    plan.host = HostPartial;
    plan.host_offset = 3;
    plans[word_of(words[6].bank, words[6].row)] = plan;
    plan = plan_of(1, 13, 0);
    plan.flips_after = 2;
    plans[word_of(words[7].bank, words[7].row)] = plan;
    plan = plan_of(1, 14, 0);
    plan.flips_after = 1;
    plans[word_of(words[8].bank, words[8].row)] = plan;
    plans[word_of(words[9].bank, words[9].row)] = plan_of(1, 70, 0);  // in a spare
    plan = plan_of(1, 20, 0);
    plan.host = HostPartial;
    plan.host_offset = 1;
    plans[word_of(words[10].bank, words[10].row)] = plan;
    plan = plan_of(1, 21, 0);
    plan.read_delay = 40;
    plans[word_of(words[11].bank, words[11].row)] = plan;

    for (int i = 0; i < words.size(); i++) begin
      pulse('{words[i]});
      wait_idle(400);
    end

    require(count_slots == 12, $sformatf("%0d slots, expected 12", count_slots));
    require(count_clean == 1, "clean slot missing");
    require(count_corrected == 3, $sformatf("%0d corrected slots, expected 3", count_corrected));
    require(count_recur == 2, $sformatf("%0d recurring errors, expected 2", count_recur));
    require(count_uncorr == 2, $sformatf("%0d uncorrectable slots, expected 2", count_uncorr));
    require(count_pair == 1, "known-pair slot missing");
    require(count_dropped == 3, $sformatf("%0d dropped write-backs, expected 3", count_dropped));

    // A scrubbed soft flip is gone, and a host write survives its slot
    key = key_of(words[1].bank, words[1].row);
    require(hsiao_syndrome(cell_get(key)) == 0, "soft flip still in the array after its slot");
    key = key_of(words[9].bank, HomeRows + 13);
    require(hsiao_syndrome(cell_get(key)) == 0, "soft flip still in the spare after its slot");
  endtask

  // Queue merge, duplicates and drops, two pulses in one cycle
  task automatic test_demand();
    word_t a = make_word(1, 10);
    word_t b = make_word(6, 20);
    word_t c = make_word(0, 30);
    word_t d = make_word(3, 40);
    word_t e = make_word(7, 50);
    word_t f = make_word(2, 60);
    word_t g = make_word(4, 70);
    word_t h = make_word(5, 80);
    plan_t plan;
    quiet_banks();
    set_patrol_en = 1'b0;
    plan = plan_of(0, 0, 0);
    plan.read_delay = 60;
    plans[word_of(a.bank, a.row)] = plan;

    pulse('{a, b});
    run(3);
    pulse('{c, d});
    pulse('{b, e});
    pulse('{f, g});
    pulse('{c});
    pulse('{h, a});
    wait_idle(600);
    require(
        served.size() == 5 && served[0] == a && served[1] == b && served[2] == c &&
            served[3] == d && served[4] == e,
        $sformatf("served %p, expected a, b, c, d, e", served));
    // a is in flight, no longer queued, so it is dropped with f, g and h
    require(
        drops_expected[f.bank] == 1 && drops_expected[g.bank] == 1 &&
            drops_expected[h.bank] == 1 && drops_expected[a.bank] == 1 && count_drops == 4,
        $sformatf("%0d drops, expected a, f, g and h", count_drops));

    // Demand off: no new word, the queued ones are still served
    plan.read_delay = 30;
    plans[word_of(b.bank, b.row)] = plan;
    served.delete();
    pulse('{b, c});
    run(2);
    set_demand_en = 1'b0;
    pulse('{d, e});
    pulse('{f});
    wait_idle(600);
    set_demand_en = 1'b1;
    require(served.size() == 2, $sformatf(
            "%0d words served with demand off, expected 2", served.size()));

    // Queued words and a due patrol slot share the slots
    served.delete();
    patrol_starts.delete();
    set_interval  = 16;
    set_patrol_en = 1'b1;
    run(10);
    pulse('{a, g});
    run(300);
    set_patrol_en = 1'b0;
    wait_idle(600);
    require(served.size() == 2, "demand words not served with the patrol on");
    require(patrol_starts.size() > 5, "patrol did not run");
  endtask

  // Uncorrectable words: queued with demand off, ahead of corrected words,
  // displacing the youngest corrected word, taking the entry of a corrected
  // word of the same row, and lost only to four uncorrectable words
  task automatic test_uncorr();
    word_t w0 = make_word(0, 5);
    word_t c1 = make_word(1, 11);
    word_t c2 = make_word(2, 12);
    word_t c3 = make_word(3, 13);
    word_t c4 = make_word(4, 14);
    word_t u1 = make_word(5, 21);
    word_t u2 = make_word(6, 22);
    word_t u3 = make_word(7, 23);
    word_t u4 = make_word(0, 24);
    word_t c5 = make_word(1, 15);
    plan_t plan;
    quiet_banks();
    set_patrol_en = 1'b0;

    set_demand_en = 1'b0;
    pulse_mixed('{uncorr_of(u1), '{word: c1, uncorr: 1'b0, default: '0}});
    wait_idle(400);
    require(served.size() == 1 && served[0] == u1,
            $sformatf("served %p with demand off, expected the uncorrectable word alone", served));
    set_demand_en = 1'b1;

    served.delete();
    plan = plan_of(0, 0, 0);
    plan.read_delay = 80;
    plans[word_of(w0.bank, w0.row)] = plan;
    pulse('{w0});
    pulse('{c1, c2});
    pulse('{c3, c4});
    require(queue.size() == DemandDepth, "queue not full of corrected words");
    pulse_mixed('{uncorr_of(u1)});
    pulse_mixed('{uncorr_of(c2)});
    pulse_mixed('{uncorr_of(u2), uncorr_of(u3)});
    pulse_mixed('{uncorr_of(u4)});
    pulse('{c5});
    wait_idle(800);
    require(served.size() == 5 && served[0] == w0 && served[1] == u1 && served[2] == c2 &&
                served[3] == u2 && served[4] == u3,
            $sformatf("served %p, expected w0, u1, c2, u2, u3", served));
    require(count_displaced == 3 && count_upgrades == 1 && count_lost == 1 && count_drops == 4,
            $sformatf("%0d displaced, %0d taken over, %0d lost, %0d drops", count_displaced,
                      count_upgrades, count_lost, count_drops));
  endtask

  // Handed-over words report the host read that found them whatever the
  // slot read shows, a word handed over again while queued takes the newer
  // read, and slow patrol slots at a short interval leave a demand slot
  // between every two of them
  task automatic test_handover();
    word_t u1 = make_word(2, 31);
    word_t u2 = make_word(5, 32);
    word_t w0 = make_word(0, 33);
    plan_t plan;
    quiet_banks();
    set_patrol_en = 1'b0;
    set_demand_en = 1'b0;

    // a clean slot read and a corrected one
    plans[word_of(u1.bank, u1.row)] = plan_of(0, 0, 0);
    plans[word_of(u2.bank, u2.row)] = plan_of(1, 17, 0);
    pulse_mixed('{uncorr_of(u1)});
    wait_idle(400);
    pulse_mixed('{uncorr_of(u2)});
    wait_idle(400);
    require(count_handover == 2 && count_handover_readable == 2,
            $sformatf("%0d handovers, %0d read readable, expected 2 and 2", count_handover,
                      count_handover_readable));
    require(count_corrected == 0 && count_recur == 0, "handed-over word written back");

    // queued behind a slow slot and handed over again
    set_demand_en = 1'b1;
    plan = plan_of(0, 0, 0);
    plan.read_delay = 60;
    plans[word_of(w0.bank, w0.row)] = plan;
    pulse('{w0});
    pulse_mixed('{uncorr_of(u1)});
    pulse_mixed('{uncorr_of(u1)});
    wait_idle(400);
    require(count_refresh == 1, $sformatf("%0d refreshed findings, expected 1", count_refresh));

    // slow patrol slots at the shortest interval
    read_delay_max = 24;
    fault_pct      = 30;
    uncorr_pct     = 60;
    demand_pct     = 10;
    set_interval   = 16;
    set_patrol_en  = 1'b1;
    run(3000);
    set_patrol_en = 1'b0;
    demand_pct    = 0;
    wait_idle(1500);
    require(count_demand_after_patrol > 10,
            $sformatf("%0d demand slots right after a patrol slot", count_demand_after_patrol));
    require(count_handover > 20, $sformatf("only %0d handovers", count_handover));

    // The first start after reset, with the patrol due and a demand word
    // queued in the same cycle, goes to the patrol. The demand pulse is
    // swept over the cycles around the first due time.
    quiet_banks();
    set_interval  = 16;
    set_patrol_en = 1'b1;
    for (int offset = 8; offset < 24; offset++) begin
      set_reset = 1'b1;
      run(2);
      set_reset = 1'b0;
      run(offset);
      pulse('{make_word(offset % NumBanks, 200 + offset)});
      run(40);
    end
    set_patrol_en = 1'b0;
    wait_idle(400);
  endtask

  // Patrol order and pacing, short intervals, interval changes
  task automatic test_patrol();
    int gaps[$];
    int start_count;
    quiet_banks();
    set_interval  = 40;
    set_patrol_en = 1'b1;
    run(40 * 30 + 60);
    set_interval = 5;
    run(16 * 20 + 200);
    set_interval = 100;
    run(100 * 5 + 50);
    start_count = patrol_starts.size();
    for (int i = 1; i < patrol_starts.size(); i++)
      gaps.push_back(patrol_starts[i] - patrol_starts[i-1]);
    require(start_count > 50, $sformatf("only %0d patrol slots", start_count));
    require(gaps[5] == 40 && gaps[20] == 40, $sformatf("gaps %p, expected 40", gaps[0:20]));
    require(gaps.size() > 40 && gaps[40] == 16, "interval below 16 did not act as 16");
    require(gaps[gaps.size()-1] == 100, "interval change did not apply");
    foreach (patrol_words[i])
      require(patrol_words[i] == i, $sformatf("patrol word %0d at slot %0d", patrol_words[i], i));
  endtask

  // A whole pass and the wrap to word 0
  task automatic test_wrap();
    quiet_banks();
    set_interval  = 16;
    set_patrol_en = 1'b1;
    while (patrol_words.size() < NumWords + 3) run(1);
    run(20);
    require(pass_count == 1, $sformatf("pass count %0d after one pass", pass_count));
    require(
        patrol_words[NumWords-1] == NumWords - 1 && patrol_words[NumWords] == 0 &&
            patrol_words[NumWords+2] == 2,
        "walk did not restart at word 0");
  endtask

  // A report not yet taken holds every start, and a due slot is not skipped
  task automatic test_hold();
    quiet_banks();
    fault_pct     = 100;
    set_interval  = 20;
    set_patrol_en = 1'b1;
    for (int i = 0; i < 6; i++) begin
      ready_pct = 0;
      run(150 + 37 * i);
      ready_pct = 100;
      run(30);
    end
    ready_pct = 30;
    run(2000);
    set_patrol_en = 1'b0;
    wait_idle(800);
    require(count_hold_cycles > 600, "reports were not held");
  endtask

  // Enables cleared and set around slots in flight
  task automatic test_enables();
    plan_t plan;
    quiet_banks();
    set_interval = 30;
    set_patrol_en = 1'b1;
    plan = plan_of(1, 3, 0);
    plan.read_delay = 50;
    plans[word_of(4, 0)] = plan;
    while (patrol_words.size() < 5) run(1);
    run(5);
    set_patrol_en = 1'b0;
    run(300);
    require(patrol_words.size() == 5, "patrol slot started while disabled");
    require(count_corrected == 1, "slot in flight did not finish");
    set_patrol_en = 1'b1;
    run(200);
    require(patrol_words.size() > 7, "patrol did not resume");
    demand_pct = 10;
    run(500);
    set_demand_en = 1'b0;
    run(500);
    set_demand_en = 1'b1;
    set_patrol_en = 1'b0;
    run(500);
    set_patrol_en = 1'b1;
    set_interval  = 1000;
    run(3000);
  endtask

  // Reset in every phase of a slot, then an access in the first cycle
  task automatic test_reset();
    plan_t plan;
    int    length;
    read_delay_max    = 3;
    full_write_pct    = 20;
    partial_write_pct = 30;
    fault_pct         = 80;
    flip_after_pct    = 20;
    demand_pct        = 5;
    set_interval      = 16;
    set_patrol_en     = 1'b1;
    for (int i = 0; i < 40; i++) begin
      run(50 + rng.below(200));
      length        = 1 + rng.below(3);
      set_reset     = 1'b1;
      set_init_done = rng.chance(50);
      run(length);
      set_reset = 1'b0;
      directed_pulses = '{'{word: make_word(rng.below(NumBanks), rng.below(HomeRows)), uncorr: 1'b0, default: '0}};
      if (!set_init_done) begin
        run(rng.below(20));
        set_init_done = 1'b1;
      end
      require(pass_count == 0, "pass count survived reset");
    end
    run(500);
    require(count_slots > 100, "too few slots between resets");
  endtask

  // Nothing starts before the initialization sweep has finished
  task automatic test_init();
    quiet_banks();
    set_init_done = 1'b0;
    set_interval  = 16;
    set_patrol_en = 1'b1;
    run(10);
    pulse('{make_word(3, 9), make_word(5, 11)});
    run(300);
    require(count_slots == 0, "slot started before the sweep finished");
    set_init_done = 1'b1;
    run(200);
    require(served.size() == 2 && served[0] == make_word(3, 9),
            "queued demand words did not go first after the sweep");
    require(patrol_starts.size() > 0 && patrol_words[0] == 0, "patrol did not start at word 0");
  endtask

  task automatic test_random(int cycles);
    read_delay_max    = 12;
    full_write_pct    = 15;
    partial_write_pct = 15;
    fault_pct         = 60;
    flip_after_pct    = 15;
    demand_pct        = 8;
    uncorr_pct        = 15;
    ready_pct         = 70;
    set_interval      = 16 + rng.below(40);
    set_patrol_en     = 1'b1;
    for (int i = 0; i < 200; i++) spare_of[rng.below(NumWords)] = rng.below(NumSpares);
    while (cycle < cycles) begin
      run(500 + rng.below(3000));
      case (rng.below(
          6
      ))
        0: set_patrol_en = !set_patrol_en;
        1: set_demand_en = !set_demand_en;
        2: begin
          set_patrol_en = 1'b0;
          run(3);
          set_interval = rng.below(80);
          run(3);
          set_patrol_en = 1'b1;
        end
        3: ready_pct = 10 + rng.below(91);
        4: demand_pct = rng.below(40);
        default: read_delay_max = rng.below(30);
      endcase
    end
    set_patrol_en = 1'b1;
    set_demand_en = 1'b1;
    demand_pct    = 0;
    ready_pct     = 100;
    wait_idle(2000);
    require(
        count_corrected > 0 && count_recur > 0 && count_uncorr > 0 && count_dropped > 0 &&
            count_drops > 0 && count_two_pulses > 0 &&
            count_uncorr_pulses > 0 && count_displaced > 0,
        "random run missed a case");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = new(longint'(seed) + 64'h5343_5255_4221);
    cycle = 0;
    errors = 0;
    progress_cycle = 0;
    count_slots = 0;
    count_corrected = 0;
    count_recur = 0;
    count_uncorr = 0;
    count_pair = 0;
    count_clean = 0;
    count_dropped = 0;
    count_two_pulses = 0;
    count_drops = 0;
    count_displaced = 0;
    count_upgrades = 0;
    count_lost = 0;
    count_uncorr_pulses = 0;
    count_hold_cycles = 0;
    count_handover = 0;
    count_handover_readable = 0;
    count_refresh = 0;
    count_demand_after_patrol = 0;
    count_events = 0;
    foreach (drops_expected[b]) drops_expected[b] = 0;
    drops_seen = 0;
    lost_expected = 0;
    lost_seen = 0;
    noise_pct = 20;
    ready_pct = 100;
    read_delay_max = 4;
    full_write_pct = 10;
    partial_write_pct = 10;
    fault_pct = 50;
    flip_after_pct = 10;
    demand_pct = 0;
    uncorr_pct = 0;
    set_interval = 1024;
    set_init_done = (test_name != "init");
    set_patrol_en = 1'b0;
    set_demand_en = 1'b1;
    set_reset = 1'b1;
    reset_models();

    rst_ni = 1'b0;
    init_done = 1'b0;
    patrol_en = 1'b0;
    demand_en = 1'b0;
    interval = '0;
    demand_valid = '0;
    demand_uncorr = '0;
    demand_row = '0;
    demand_phys = '0;
    demand_syndrome = '0;
    mnt_ready = '0;
    mnt_rsp_valid = '0;
    mnt_rsp = '0;
    event_ready = 1'b0;
    run(4);
    set_reset = 1'b0;
    run(2);

    case (test_name)
      "slots": test_slots();
      "demand": test_demand();
      "uncorr": test_uncorr();
      "handover": test_handover();
      "patrol": test_patrol();
      "wrap": test_wrap();
      "hold": test_hold();
      "enables": test_enables();
      "reset": test_reset();
      "init": test_init();
      "random": test_random(300_000);
      default: finish_test($sformatf("unknown test %s", test_name));
    endcase
    wait_idle(2000);
    finish_test("");
  end

endmodule : tb_hf_scrub
