// ----------------------------------------------------------------------------
// tests_scrub.cpp : scrub, error log, interrupt and mode tests
// ----------------------------------------------------------------------------

#include "tests_scrub.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "bench.h"

namespace {

// ============================================================================
// Common steps
// ============================================================================

std::string where_of(uint32_t word) {
  return "bank " + std::to_string(RefModel::bank_of(word)) + " row " +
         std::to_string(RefModel::row_of(word));
}

Code72 operator^(const Code72& left, const Code72& right) {
  return {left.data ^ right.data, uint8_t(left.check ^ right.check)};
}

Code72 flipped(Code72 value, int bit) {
  value.flip_bit(bit);
  return value;
}

uint64_t merge(uint64_t old_data, uint64_t new_data, uint8_t strb) {
  uint64_t mask = 0;
  for (int lane = 0; lane < 8; ++lane) {
    if ((strb >> lane) & 1) mask |= 0xFFULL << (8 * lane);
  }
  return (old_data & ~mask) | (new_data & mask);
}

// Reset with the March and both scrub sources set before the sweep ends,
// so that nothing runs that the test did not ask for.
// A write that has reached the array
void write_settled(Bench& bench, uint32_t word, uint64_t data, uint8_t strb = 0xFF) {
  write_word(bench, word, data, strb);
  bench.drain();
}

void quiet_start(Bench& bench, bool patrol, bool demand, uint32_t interval = 1024) {
  bench.power_up();
  bench.ticks(2);
  bench.apb_write(reg::kMarchCtrl, 0);
  if (patrol || demand) {
    bench.set_scrub(patrol, demand, interval);
  } else {
    // a build without the scrub refuses the write and runs no scrub
    bench.apb(true, reg::kScrubCtrl, interval << HF_BISR_SCRUB_CTRL_INTERVAL_SHIFT);
  }
  bench.model.set_scrub(patrol || demand);
  bench.wait_init_done(8000);
  bench.set_march(false, 16);
  bench.axi.record = true;
}

struct ReadResult {
  uint64_t data  = 0;
  uint32_t resp  = 0;
  int64_t  ar    = -1;
  int64_t  r     = -1;
};

ReadResult read_word(Bench& bench, uint32_t word) {
  bool record = bench.axi.record;
  bench.axi.record = true;
  auto txn = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, uint32_t(bench.random_below(16)));
  bench.submit(txn);
  bench.drain();
  bench.axi.record = record;
  ReadResult result;
  result.data = txn->beat_data.at(0);
  result.resp = txn->beat_resp.at(0);
  result.ar   = txn->addr_cycle;
  result.r    = txn->beat_cycles.at(0);
  return result;
}

Code72 cells_of(Bench& bench, uint32_t word) {
  return bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word));
}

// ============================================================================
// Array accesses
// ============================================================================

// With the March off and no host traffic every home-row read is a patrol
// read. The word after the last one read is returned, plus the distance.
uint32_t word_ahead_of_patrol(Bench& bench, uint32_t distance, int64_t window = 64) {
  ArrayLog log(bench, true);
  bench.ticks(window);
  expect(!log.accesses.empty(), "no patrol read in " + std::to_string(window) + " quiet cycles");
  const Access& last = log.accesses.back();
  return (word_index(last.bank, last.row) + 1 + distance) % kWords;
}

// ============================================================================
// Error log and interrupt
// ============================================================================

// error-log places that only HOST_UE, SCRUB_UE, UNREPAIRED and DEFERRED
// records may take
constexpr uint32_t kUrgentPlaces = 4;
constexpr uint32_t kPlainPlaces  = HF_BISR_ERRLOG_DEPTH - kUrgentPlaces;

uint32_t irq_status(Bench& bench) { return bench.apb_read(reg::kIrqStatus); }

// irq_o is sampled two cycles after the last register write, one for the
// register and one for the output.
bool irq_pin(Bench& bench) {
  bench.ticks(2);
  return bench.top->irq_o != 0;
}

// The source is set. Disabled it leaves irq_o low, enabled alone it raises
// irq_o, a clear on the wrong byte lane leaves it and a clear on its lane
// removes it (a level stays while its condition holds).
void check_source(Bench& bench, uint32_t bit, const std::string& name, bool level = false) {
  uint32_t status = irq_status(bench);
  expect(status & bit, "IRQ_STATUS " + hex32(status) + " without " + name);
  uint32_t saved = bench.irq_enable;
  bench.apb_write(reg::kIrqEnable, 0);
  expect(!irq_pin(bench), "irq_o high with every source disabled and " + name + " set");
  bench.apb_write(reg::kIrqEnable, bit);
  expect(irq_pin(bench), "irq_o low with " + name + " set and enabled");

  int lane = __builtin_ctz(bit) / 8;
  bench.apb_write(reg::kIrqStatus, bit, 0xFu & ~(1u << lane));
  expect(irq_status(bench) & bit, name + " cleared by a write whose byte lane was off");
  expect(irq_pin(bench), "irq_o fell on a clear of " + name + " with its byte lane off");
  bench.apb_write(reg::kIrqStatus, bit, 1u << lane);
  if (level) {
    expect(irq_status(bench) & bit, name + " is a level and was cleared by a write");
  } else {
    status = irq_status(bench);
    expect(!(status & bit), name + " not cleared by a write of one (IRQ_STATUS " + hex32(status) + ")");
    expect(!irq_pin(bench), "irq_o high after " + name + " was cleared");
  }
  bench.apb_write(reg::kIrqEnable, saved);
  bench.ticks(2);
  bench.model.cover.hit("irq_" + name);
}

void clear_irq(Bench& bench) { bench.apb_write(reg::kIrqStatus, HF_BISR_IRQ_ALL); }

// ============================================================================
// Remap table
// ============================================================================


uint32_t alloc_value(uint32_t word, bool multi) {
  return (uint32_t(RefModel::row_of(word)) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
         (uint32_t(RefModel::bank_of(word)) << HF_BISR_REMAP_ALLOC_BANK_SHIFT) |
         (multi ? HF_BISR_REMAP_ALLOC_MULTI_MASK : 0u);
}

void wait_alloc_idle(Bench& bench) {
  wait_for(bench, [&]() { return (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
           20000, "REMAP_ALLOC.BUSY low");
}

uint32_t changes_of(Bench& bench, int bank) {
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  return bench.apb_read(reg::kRemapChanges) & HF_BISR_REMAP_CHANGES_MASK;
}

// Software allocations of one class, each waiting on BUSY, then on the count.
void allocate(Bench& bench, const std::vector<uint32_t>& words, bool multi) {
  std::map<int, uint32_t> wanted;
  for (uint32_t word : words) {
    int bank = RefModel::bank_of(word);
    if (!wanted.count(bank)) wanted[bank] = changes_of(bench, bank);
    ++wanted[bank];
    wait_alloc_idle(bench);
    bench.apb_write(reg::kRemapAlloc, alloc_value(word, multi));
    bench.model.touch(word);
  }
  for (const auto& bank : wanted) {
    wait_for(bench, [&]() { return changes_of(bench, bank.first) >= bank.second; }, 60000,
             "allocations in bank " + std::to_string(bank.first));
  }
}

void wait_repairs(Bench& bench, uint32_t count, int64_t limit, const std::string& what) {
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= count; }, limit,
           what + ": REPAIR_COUNT " + std::to_string(count));
}

// ============================================================================
// Scrub against host read-modify-write
// ============================================================================

// A corrected host read queues its word for a demand slot. A second bit of
// the word flips right after the slot's read, while a partial write to the
// word is offered at every offset around the slot. The host write must win
// and no read may be silently wrong: an OKAY partial write leaves the merged
// data, and a failed one leaves both flips, because the write-back is
// dropped once the host write entered the bank after the slot's read.
//
// The AXI handshake of the write does not tell when it enters the bank, so
// the order is taken from the array: the partial write enters with its own
// read, the last read before its merged write or the read that found both
// flips.
void test_flip_during_rmw(Bench& bench) {
  quiet_start(bench, false, true);
  ArrayLog log(bench);

  // slot timing from a lone corrected read
  uint32_t probe = word_index(2, 100);
  uint64_t probe_data = bench.random();
  write_settled(bench, probe, probe_data);
  int probe_bit = int(bench.random_below(72));
  flip(bench, probe, probe_bit);
  size_t mark = log.mark();
  ReadResult first = read_word(bench, probe);
  expect(first.resp == RespOkay && first.data == probe_data, "corrected read of the probe word failed");
  bench.ticks(100);
  auto probe_reads  = log.reads(probe, mark);
  auto probe_writes = log.writes(probe, mark);
  expect(probe_reads.size() == 3 && probe_writes.size() == 1,
         "demand slot of a single flip made " + std::to_string(probe_reads.size()) + " reads and " +
             std::to_string(probe_writes.size()) + " writes of the row, expected host read, slot read, "
             "write-back and verify read");
  expect(probe_writes[0].value == hsiao::encode(probe_data), "write-back is not the corrected codeword");
  expect(probe_reads[1].cycle < probe_writes[0].cycle && probe_writes[0].cycle < probe_reads[2].cycle,
         "slot accesses out of order");
  int64_t slot_read  = probe_reads[1].cycle - first.ar;
  int64_t write_back = probe_writes[0].cycle - first.ar;
  metric("demand_slot_read_after_ar", double(slot_read));
  metric("demand_slot_writeback_after_ar", double(write_back));
  expect_count(bench, reg::kScrubCeCount, 1, "SCRUB_CE_COUNT after the probe");
  pop_log(bench);

  int      rounds     = 0;
  int      raced      = 0;
  int      failed     = 0;
  uint64_t errors     = bench.axi.r_errors + bench.axi.b_errors;
  uint32_t ce_slots   = 1;
  for (int64_t delta = -4; delta <= write_back - slot_read + 3; ++delta) {
    for (int repeat = 0; repeat < 2; ++repeat, ++rounds) {
      uint32_t word = word_index(rounds % kBanks, 300 + 7 * rounds);
      uint64_t data = bench.random();
      write_settled(bench, word, data);
      auto bits = two_bits(bench);
      int  a    = repeat ? bits.first : bits.second;
      int  b    = repeat ? bits.second : bits.first;
      flip(bench, word, a);
      // the second flip is placed behind the model's back, so the word is
      // left loose for it and checked here
      bench.model.touch(word);
      bench.model.note_soft_errors(word, 1);
      Code72 start = cells_of(bench, word);

      uint64_t xdata = bench.random();
      uint8_t  strb  = uint8_t(1 + bench.random_below(254));
      auto read  = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 3);
      auto write = bench.make_write(bench.address_of(word), {xdata}, {strb}, 3, BurstIncr, 5);
      size_t  from   = log.mark();
      int64_t issued = bench.cycle;
      bench.submit(read);
      bool    sent    = false;
      int64_t flipped_at = -1;
      while (!sent || !bench.axi.idle() || bench.cycle < issued + write_back + 40) {
        if (!sent && bench.cycle >= issued + slot_read + delta) {
          bench.submit(write);
          sent = true;
        }
        bench.tick();
        if (flipped_at < 0 && bench.cycle >= issued + slot_read + 1) {
          bench.cells.flip(RefModel::bank_of(word), RefModel::row_of(word), b);
          flipped_at = bench.cycle;
        }
        expect(bench.cycle - issued < 2000, "round " + std::to_string(rounds) + " did not finish");
      }
      bench.ticks(60);
      size_t    last  = log.mark();
      ReadResult after = read_word(bench, word);
      bench.ticks(100);

      // what the slot did, from the array
      int64_t  round_end = log.accesses[last].cycle;
      uint64_t merged    = merge(data, xdata, strb);
      Code72   both      = flipped(start, b);

      // The partial write makes one clean write, and every other one is a
      // scrub write-back, the demand slot of the last read included.
      int     clean_writes = 0;
      int64_t merged_at    = -1;
      std::vector<int64_t> old_backs;
      for (const auto& access : log.writes(word, from)) {
        if (access.value != hsiao::encode(data) && access.value != hsiao::encode(merged)) continue;
        ++clean_writes;
        if (access.cycle >= round_end) continue;
        if (access.value == hsiao::encode(data)) old_backs.push_back(access.cycle);
        if (access.value == hsiao::encode(merged) && merged_at < 0) merged_at = access.cycle;
      }
      int write_backs = clean_writes - (write->bresp == RespOkay ? 1 : 0);
      ce_slots += uint32_t(std::max(write_backs, 0));

      // bank order of the slot read and the partial write's read
      auto    reads    = log.reads(word, from);
      int64_t rmw_at   = -1;
      size_t  rmw_read = 0;
      for (size_t index = 1; index < reads.size() && reads[index].cycle < round_end; ++index) {
        bool mine = write->bresp == RespOkay ? merged_at >= 0 && reads[index].cycle < merged_at
                                             : reads[index].value == both && rmw_at < 0;
        if (mine) {
          rmw_at   = reads[index].cycle;
          rmw_read = index;
        }
      }
      int64_t slot_at = -1;
      for (size_t index = 1; index < reads.size() && slot_at < 0; ++index) {
        if (index != rmw_read && reads[index].cycle < round_end && reads[index].value == start) {
          slot_at = reads[index].cycle;
        }
      }
      if (slot_at >= 0 && rmw_at > slot_at && old_backs.empty()) {
        ++raced;
        bench.model.cover.hit("scrub_writeback_dropped");
      }

      std::string name = "round " + std::to_string(rounds) + " (" + where_of(word) + ", write offered " +
                         std::to_string(delta) + " cycles from the slot read, bits " + std::to_string(a) +
                         " and " + std::to_string(b) + ")";
      expect(read->beat_resp.at(0) == RespOkay && read->beat_data.at(0) == data,
             name + ": the first read did not return the data corrected");
      for (int64_t cycle : old_backs) {
        expect(rmw_at < 0 || cycle < rmw_at,
               name + ": scrub write-back in cycle " + std::to_string(cycle - issued) +
                   " after the partial write read the word in cycle " + std::to_string(rmw_at - issued));
      }
      if (write->bresp == RespOkay) {
        expect(after.resp == RespOkay && after.data == merged,
               name + ": partial write answered OKAY but the word reads " + hex64(after.data) + " resp " +
                   std::to_string(after.resp) + ", expected the merged " + hex64(merged));
        expect(popcount(cells_of(bench, word) ^ hsiao::encode(merged)) <= 1,
               name + ": cells hold more than one bad bit after an OKAY partial write");
      } else {
        ++failed;
        Code72 both = flipped(start, b);
        expect(cells_of(bench, word) == both,
               name + ": partial write failed on both flips, but the cells no longer hold them "
                      "(a scrub write-back landed after the host write was accepted)");
        expect(after.resp == RespSlvErr && after.data == 0,
               name + ": word with two flips reads " + hex64(after.data) + " resp " +
                   std::to_string(after.resp) + ", expected SLVERR");
      }
      write_settled(bench, word, bench.random());

      auto records = pop_log(bench);
      expect(records_of(records, HF_BISR_LOG_SCRUB_RECUR).empty(),
             name + ": scrub reported a recurring error:" + listing(records));
      expect(write->bresp != RespOkay || records_of(records, HF_BISR_LOG_SCRUB_UE).empty(),
             name + ": scrub found the word uncorrectable, but the partial write passed:" +
                 listing(records));
    }
  }

  uint64_t flagged = bench.axi.r_errors + bench.axi.b_errors - errors;
  metric("flip_during_rmw_rounds", rounds);
  metric("flip_during_rmw_writeback_dropped", raced);
  metric("flip_during_rmw_failed_partial_writes", failed);
  expect(raced >= 2, "only " + std::to_string(raced) + " rounds took the partial write into the bank "
                     "between the slot read and its write-back");
  uint32_t scrub_ue = bench.apb_read(reg::kScrubUeCount);
  expect(scrub_ue <= uint32_t(failed), "SCRUB_UE_COUNT " + std::to_string(scrub_ue) + " with " +
                                           std::to_string(failed) + " words left with two flips");
  expect_count(bench, reg::kHostUeCount, uint32_t(flagged), "HOST_UE_COUNT against SLVERR responses");
  expect_count(bench, reg::kScrubCeCount, ce_slots, "SCRUB_CE_COUNT against write-backs seen");
}

// Rows that serve a set of words, followed through the remap read-out. Any
// spare write in a bank of the set, or a new REMAP_CHANGES count, makes the
// bank's table be read again before the next flip, so a flip always lands in
// the row that serves its word.
class ServingRows {
 public:
  ServingRows(Bench& bench, const ArrayLog& log) : bench_(bench), log_(log) {
    for (int bank = 0; bank < kBanks; ++bank) changes_[size_t(bank)] = changes_of(bench, bank);
  }

  void add(uint32_t word) { rows_.emplace(word, RefModel::row_of(word)); }

  int row(uint32_t word) const {
    auto found = rows_.find(word);
    return found == rows_.end() ? RefModel::row_of(word) : found->second;
  }

  bool moved(uint32_t word) const { return row(word) >= kHomeRows; }

  // spare writes seen since the last call mark their banks
  void follow() {
    for (; seen_ < log_.accesses.size(); ++seen_) {
      const Access& access = log_.accesses[seen_];
      if (access.write && access.row >= kHomeRows) dirty_[size_t(access.bank)] = true;
    }
    for (int bank = 0; bank < kBanks; ++bank) {
      if (dirty_[size_t(bank)]) refresh(bank);
    }
  }

  // every bank's change count, as at the end of a phase
  void settle() {
    for (int bank = 0; bank < kBanks; ++bank) dirty_[size_t(bank)] = true;
    follow();
  }

  std::set<uint32_t> ever_moved;

 private:
  void refresh(int bank) {
    dirty_[size_t(bank)] = false;
    uint32_t changes = changes_of(bench_, bank);
    if (changes == changes_[size_t(bank)]) return;
    changes_[size_t(bank)] = changes;
    std::map<uint32_t, int> spares;
    for (const auto& entry : read_cam_table(bench_, bank)) {
      if (entry.state == HF_BISR_REMAP_STATE_VALID) spares[entry.row] = kHomeRows + entry.index;
    }
    for (auto& item : rows_) {
      if (RefModel::bank_of(item.first) != bank) continue;
      auto found  = spares.find(uint32_t(RefModel::row_of(item.first)));
      int  before = item.second;
      item.second = found == spares.end() ? RefModel::row_of(item.first) : found->second;
      if (item.second != before) {
        std::printf("cycle %lld: %s now served from row %d\n", static_cast<long long>(bench_.cycle),
                    where_of(item.first).c_str(), item.second);
      }
      if (item.second >= kHomeRows) ever_moved.insert(item.first);
    }
  }

  Bench&                            bench_;
  const ArrayLog&                   log_;
  std::map<uint32_t, int>           rows_;
  std::array<uint32_t, kBanks>      changes_{};
  std::array<bool, kBanks>          dirty_{};
  size_t                            seen_ = 0;
};

// Reads, full and partial writes concentrated on a few words next to the
// patrol at interval 16, with soft flips placed between accesses. The model
// allows every state the scrub may have left and checks every read. A flip
// that lands inside a diagnostic element reads as a hard bit, so a word may
// be repaired into a spare during the race. Flips and the final cell check
// therefore use the row that serves the word.
void test_rmw_race(Bench& bench) {
  quiet_start(bench, true, true, 16);
  bench.axi.record = false;
  AxiPacing pacing;
  pacing.addr_gap_pct = 20;
  pacing.w_gap_pct    = 20;
  pacing.rready_pct   = 80;
  pacing.bready_pct   = 80;
  bench.axi.pacing    = pacing;

  ArrayLog    log(bench);
  ServingRows serving(bench, log);
  uint64_t    flips = 0;
  uint64_t    spare_flips = 0;
  std::set<uint32_t> all_words;
  for (int phase = 0; phase < 6; ++phase) {
    uint32_t first = word_ahead_of_patrol(bench, 24);
    TrafficMix mix;
    mix.write_pct   = 55;
    mix.max_beats   = 2;
    mix.partial_pct = 50;
    mix.narrow_pct  = 10;
    for (uint32_t index = 0; index < 12; ++index) mix.hot_words.push_back((first + index) % kWords);
    all_words.insert(mix.hot_words.begin(), mix.hot_words.end());
    for (uint32_t word : mix.hot_words) serving.add(word);
    serving.settle();

    auto busy = [&](uint32_t word) {
      if (bench.model.pending(word)) return true;
      for (const auto& txn : bench.axi.reads()) {
        for (uint32_t address : RefModel::beat_addresses(*txn)) {
          if (RefModel::word_of(address) == word) return true;
        }
      }
      for (const auto& txn : bench.axi.writes()) {
        for (uint32_t address : RefModel::beat_addresses(*txn)) {
          if (RefModel::word_of(address) == word) return true;
        }
      }
      return false;
    };

    int64_t end = bench.cycle + 700;
    while (bench.cycle < end) {
      while (bench.axi.reads_pending() + bench.axi.writes_pending() < 6) bench.submit(bench.random_txn(mix));
      serving.follow();
      if (bench.random_below(6) == 0) {
        uint32_t word = mix.hot_words[bench.random_below(mix.hot_words.size())];
        if (!busy(word) && bench.model.word(word).flips < 2) {
          int bit = int(bench.random_below(72));
          bench.cells.flip(RefModel::bank_of(word), serving.row(word), bit);
          bench.model.note_flip(RefModel::bank_of(word), RefModel::row_of(word), bit);
          ++flips;
          if (serving.moved(word)) ++spare_flips;
        }
      }
      bench.tick();
    }
    bench.drain();
  }
  bench.ticks(200);
  serving.settle();

  // The serving row holds the last written data, or a value a partial write
  // of unknown outcome left, with at most the flips the model counts. The
  // bench's own cell check passes over flipped words.
  for (uint32_t word : all_words) {
    WordState state = bench.model.word(word);
    Code72    cells = bench.cells.peek(RefModel::bank_of(word), serving.row(word));
    int       bad   = popcount(cells ^ hsiao::encode(state.data));
    for (uint64_t other : state.alternatives) bad = std::min(bad, popcount(cells ^ hsiao::encode(other)));
    expect(bad <= state.flips,
           where_of(word) + " served from row " + std::to_string(serving.row(word)) + " holds " +
               hex64(cells.data) + " with " + std::to_string(bad) + " bad bits, expected " +
               hex64(state.data) + " with at most " + std::to_string(state.flips));
  }
  bench.read_back(std::vector<uint32_t>(all_words.begin(), all_words.end()),
                  [&](uint32_t word) { return serving.row(word); });
  uint32_t written_back = bench.apb_read(reg::kScrubCeCount);
  metric("rmw_race_flips", double(flips));
  metric("rmw_race_spare_flips", double(spare_flips));
  metric("rmw_race_words_moved", double(serving.ever_moved.size()));
  metric("rmw_race_scrub_writebacks", written_back);
  metric("rmw_race_read_beats", double(bench.model.checked_beats));
  expect(flips > 50 && written_back > 0, "race not exercised: " + std::to_string(flips) + " flips, " +
                                             std::to_string(written_back) + " scrub write-backs");
}

// ============================================================================
// Patrol and demand queue
// ============================================================================

struct PatrolRead {
  int64_t  cycle = 0;
  uint32_t word  = 0;
};

std::vector<PatrolRead> patrol_reads(const ArrayLog& log, size_t from = 0, int max_row = kHomeRows) {
  std::vector<PatrolRead> reads;
  for (size_t index = from; index < log.accesses.size(); ++index) {
    const Access& access = log.accesses[index];
    if (access.write || access.row >= max_row) continue;
    reads.push_back({access.cycle, word_index(access.bank, access.row)});
  }
  return reads;
}

// Consecutive words, and the gaps between reads, from the first read at or
// after the given cycle.
void check_walk(const std::vector<PatrolRead>& reads, int64_t from_cycle, int64_t gap, bool exact,
                const std::string& where) {
  size_t first = 0;
  while (first < reads.size() && reads[first].cycle < from_cycle) ++first;
  expect(reads.size() >= first + 4, where + ": only " + std::to_string(reads.size() - first) +
                                        " patrol reads");
  int64_t shortest = gap * 100;
  for (size_t index = first + 1; index < reads.size(); ++index) {
    const auto& before = reads[index - 1];
    const auto& now    = reads[index];
    expect(now.word == (before.word + 1) % kWords,
           where + ": patrol read word " + std::to_string(now.word) + " after word " +
               std::to_string(before.word) + " at cycle " + std::to_string(now.cycle));
    int64_t spacing = now.cycle - before.cycle;
    shortest = std::min(shortest, spacing);
    if (exact) {
      expect(spacing == gap, where + ": patrol reads of words " + std::to_string(before.word) + " and " +
                                 std::to_string(now.word) + " " + std::to_string(spacing) +
                                 " cycles apart, expected " + std::to_string(gap));
    }
  }
  if (!exact) {
    double mean = double(reads.back().cycle - reads[first].cycle) / double(reads.size() - 1 - first);
    expect(mean >= double(gap) - 0.5 && mean <= double(gap) * 1.15,
           where + ": patrol reads " + std::to_string(mean) + " cycles apart on average, interval " +
               std::to_string(gap));
  }
}

// One whole pass at interval 16 (32,768 slots, about 524,000 cycles) with
// nothing else running, then the interval rules.
void test_patrol_order(Bench& bench) {
  quiet_start(bench, false, false);
  expect_count(bench, reg::kScrubStatus, 0, "SCRUB_STATUS after reset");
  ArrayLog log(bench, true);
  bench.set_scrub(true, false, 16);
  int64_t start = bench.cycle;
  wait_for(bench, [&]() { return (bench.apb_read(reg::kScrubStatus) >> HF_BISR_SCRUB_STATUS_PASSES_SHIFT) >= 1; },
           560000, "SCRUB_STATUS.PASS_COUNT 1", [&]() { bench.ticks(2000); });
  bench.ticks(16 * 64);
  uint32_t passes = bench.apb_read(reg::kScrubStatus) >> HF_BISR_SCRUB_STATUS_PASSES_SHIFT;
  auto reads = patrol_reads(log);
  expect(!reads.empty() && reads.front().word == 0,
         "first patrol read after reset is word " + std::to_string(reads.empty() ? -1 : int(reads.front().word)));
  check_walk(reads, 0, 16, true, "interval 16");
  size_t   wraps  = 0;
  for (size_t index = 1; index < reads.size(); ++index) wraps += reads[index].word == 0 ? 1 : 0;
  int64_t pass_cycles = 0;
  for (const auto& read : reads) {
    if (read.word == 0 && read.cycle > reads.front().cycle) {
      pass_cycles = read.cycle - reads.front().cycle;
      break;
    }
  }
  metric("patrol_pass_cycles_interval_16", double(pass_cycles));
  metric("patrol_first_read_after_enable", double(reads.front().cycle - start));
  expect(wraps == 1 && passes == 1, "PASS_COUNT " + std::to_string(passes) + " after " + std::to_string(wraps) +
                                        " wraps of the walk");
  expect(pass_cycles == 32768 * 16, "a pass took " + std::to_string(pass_cycles) + " cycles");

  // below the minimum, then longer, each from the next slot
  size_t mark = log.mark();
  bench.set_scrub(true, false, 5);
  expect_count(bench, reg::kScrubCtrl, (5u << 8) | 1u, "SCRUB_CTRL with interval 5");
  int64_t changed = bench.cycle;
  bench.ticks(16 * 40);
  check_walk(patrol_reads(log, mark), changed + 32, 16, true, "interval 5");
  mark = log.mark();
  bench.set_scrub(true, false, 40);
  changed = bench.cycle;
  bench.ticks(40 * 40);
  check_walk(patrol_reads(log, mark), changed + 80, 40, true, "interval 40");

  // byte lanes: the enables alone are cleared
  bench.apb_write(reg::kScrubCtrl, 0, 0x1);
  expect_count(bench, reg::kScrubCtrl, 40u << 8, "SCRUB_CTRL after a write of lane 0 alone");
  bench.ticks(60);
  mark = log.mark();
  bench.ticks(400);
  expect(log.mark() == mark, "patrol read with PATROL_EN clear");
  bench.apb_write(reg::kScrubCtrl, 0xFFFFFF03u, 0xE);
  expect_count(bench, reg::kScrubCtrl, 0xFFFFFF00u, "SCRUB_CTRL after a write of lanes 1 to 3");
}

// Corrected reads queue their words for demand slots. A duplicate is not
// queued again, a full queue drops and counts, and a queued word goes ahead
// of the patrol, which then goes on with the word it was due to read.
void test_demand_queue(Bench& bench) {
  quiet_start(bench, false, true);
  ArrayLog log(bench);

  // duplicate reads of one word
  uint32_t word = word_index(4, 1234);
  uint64_t data = bench.random();
  write_settled(bench, word, data);
  flip(bench, word, int(bench.random_below(72)));
  size_t mark = log.mark();
  for (int count = 0; count < 3; ++count) {
    bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, uint32_t(count)));
  }
  bench.drain();
  bench.ticks(200);
  expect(log.writes(word, mark).size() == 1, std::to_string(log.writes(word, mark).size()) +
                                                 " write-backs after three corrected reads of one word");
  expect(cells_of(bench, word) == hsiao::encode(data), "word not clean after its demand slot");
  expect_count(bench, reg::kDemandDropCount, 0, "DEMAND_DROP_COUNT after duplicate reads");
  expect_count(bench, reg::kScrubCeCount, 1, "SCRUB_CE_COUNT after duplicate reads");
  bench.model.cover.hit("demand_duplicate");

  // eight corrected reads in eight cycles, one bank each
  std::vector<uint32_t> words;
  std::vector<uint64_t> values;
  uint32_t base = word_index(0, 2000);
  for (uint32_t index = 0; index < 8; ++index) {
    words.push_back(base + index);
    values.push_back(bench.random());
    bench.submit(bench.make_write(bench.address_of(base + index), {values.back()}, {0xFF}));
  }
  bench.drain();
  for (uint32_t item : words) flip(bench, item, int(bench.random_below(72)));
  bench.apb_write(reg::kScrubCeCount, 0);
  bench.submit(bench.make_read(bench.address_of(base), 7));
  bench.drain();
  bench.ticks(400);
  uint32_t dropped = bench.apb_read(reg::kDemandDropCount);
  uint32_t cleaned = bench.apb_read(reg::kScrubCeCount);
  uint32_t still   = 0;
  for (size_t index = 0; index < words.size(); ++index) {
    Code72 now = cells_of(bench, words[index]);
    if (now != hsiao::encode(values[index])) ++still;
  }
  metric("demand_burst_dropped", dropped);
  metric("demand_burst_scrubbed", cleaned);
  expect(dropped >= 1, "eight corrected reads in eight cycles dropped none from a 4-word queue");
  expect(dropped + cleaned == 8, "DEMAND_DROP_COUNT " + std::to_string(dropped) + " and SCRUB_CE_COUNT " +
                                     std::to_string(cleaned) + " for eight corrected reads");
  expect(still == dropped, std::to_string(still) + " words still flipped with " + std::to_string(dropped) +
                               " dropped");
  bench.model.cover.hit("demand_drop");

  // ahead of the patrol, which is not skipped
  bench.set_scrub(true, true, 16);
  uint32_t far = word_ahead_of_patrol(bench, 16000);
  uint64_t far_data = bench.random();
  write_settled(bench, far, far_data);
  flip(bench, far, int(bench.random_below(72)));
  mark = log.mark();
  ReadResult read = read_word(bench, far);
  bench.ticks(100);
  auto writes = log.writes(far, mark);
  expect(!writes.empty() && writes.front().cycle - read.ar < 60,
         "demand slot of a word far from the patrol not served within 60 cycles of its read");
  expect(cells_of(bench, far) == hsiao::encode(far_data), "far word not clean after its demand slot");
  std::vector<PatrolRead> patrol;
  for (const auto& access : patrol_reads(log, mark)) {
    if (access.word != far) patrol.push_back(access);
  }
  check_walk(patrol, 0, 16, false, "patrol around a demand slot");
  bench.model.cover.hit("demand_ahead_of_patrol");
}

// ============================================================================
// Slot outcomes
// ============================================================================

// A single soft flip is written back, by a demand slot and by the patrol.
void test_writeback(Bench& bench) {
  quiet_start(bench, false, true);
  ArrayLog log(bench);
  uint32_t word = word_index(6, 777);
  uint64_t data = bench.random();
  write_settled(bench, word, data);
  int bit = int(bench.random_below(72));
  flip(bench, word, bit);
  uint8_t syndrome = hsiao::column(bit);
  clear_irq(bench);
  ReadResult read = read_word(bench, word);
  expect(read.resp == RespOkay && read.data == data, "corrected read failed");
  bench.ticks(100);
  expect(cells_of(bench, word) == hsiao::encode(data), "cells not clean after the demand slot");
  expect_count(bench, reg::kScrubCeCount, 1, "SCRUB_CE_COUNT");
  expect_count(bench, reg::kHostCeCount, 1, "HOST_CE_COUNT");
  expect_count(bench, reg::kErrlogStatus, 2, "ERRLOG_STATUS.LEVEL");
  uint32_t status = irq_status(bench);
  expect(status == HF_BISR_IRQ_LOG_PENDING, "IRQ_STATUS " + hex32(status) + " after a scrubbed flip");
  check_source(bench, HF_BISR_IRQ_LOG_PENDING, "LOG_PENDING", true);
  auto records = pop_log(bench);
  expect(records.size() == 2 && records[0].kind == HF_BISR_LOG_HOST_CE &&
             records[1].kind == HF_BISR_LOG_SCRUB_CE,
         "records after a scrubbed flip:" + listing(records));
  for (const auto& record : records) {
    expect(record.bank == 6 && record.row == 777 && !record.spare && record.bit == bit &&
               record.syndrome == syndrome && record.count == 0 && record.entry == 0,
           "record " + describe(record) + ", expected bank 6 row 777 bit " + std::to_string(bit) +
               " syndrome " + hex32(syndrome));
  }
  expect(!(irq_status(bench) & HF_BISR_IRQ_LOG_PENDING), "LOG_PENDING set with the log empty");

  // the patrol finds the next one
  bench.set_scrub(true, false, 16);
  uint32_t ahead = word_ahead_of_patrol(bench, 30);
  uint64_t ahead_data = bench.random();
  write_settled(bench, ahead, ahead_data);
  int ahead_bit = int(bench.random_below(72));
  flip(bench, ahead, ahead_bit);
  size_t mark = log.mark();
  bench.ticks(16 * 60);
  expect(log.writes(ahead, mark).size() == 1 && cells_of(bench, ahead) == hsiao::encode(ahead_data),
         "patrol did not write back a single flip at " + where_of(ahead));
  expect(log.reads(ahead, mark).size() == 2, "patrol slot made " + std::to_string(log.reads(ahead, mark).size()) +
                                                 " reads of a corrected word, expected the read and the verify read");
  expect_count(bench, reg::kScrubCeCount, 2, "SCRUB_CE_COUNT after the patrol");
  records = pop_log(bench);
  expect(records.size() == 1 && records[0].kind == HF_BISR_LOG_SCRUB_CE &&
             records[0].bank == RefModel::bank_of(ahead) && records[0].row == RefModel::row_of(ahead) &&
             records[0].bit == ahead_bit && records[0].syndrome == hsiao::column(ahead_bit),
         "records after a patrol write-back:" + listing(records));
  bench.read_back({word, ahead});
}

// A stuck bit comes back on the verify read. Diagnosis runs the pair,
// proves the bit and repairs the word as single-fault, after which it is
// served from a spare.
void test_recur(Bench& bench) {
  quiet_start(bench, false, true);
  ArrayLog log(bench);
  uint32_t word = word_index(3, 2222);
  uint64_t data = bench.random();
  write_settled(bench, word, data);
  int bit = int(bench.random_below(72));
  stick_opposite(bench, word, bit);
  bench.model.touch(word);
  clear_irq(bench);
  size_t mark = log.mark();
  ReadResult read = read_word(bench, word);
  expect(read.resp == RespOkay && read.data == data, "read of a word with one stuck bit failed");
  wait_repairs(bench, 1, 3000, "single-fault word found by the scrub");
  bench.ticks(50);

  int entry = mapped_entry_of(bench, word);
  expect(entry >= 0, "recurring word not mapped after its repair");
  CamEntry mapped = read_cam_entry(bench, 3, entry);
  expect(!mapped.multi, "recurring word mapped as multi-fault");
  expect_count(bench, reg::kScrubCeCount, 0, "SCRUB_CE_COUNT after a recurring error");
  uint32_t fails = bench.apb_read(reg::kMarchFailCount);
  expect(fails >= 1, "MARCH_FAIL_COUNT " + std::to_string(fails) + " after the diagnostic pair");
  auto writes = log.writes(word, mark);
  expect(!writes.empty() && writes.front().value == hsiao::encode(data),
         "first write to the row after the read is not the scrub's corrected write-back");

  auto records = pop_log(bench);
  std::vector<uint32_t> order;
  for (const auto& record : records) {
    if (record.bank != 3 || record.row != 2222) continue;
    order.push_back(record.kind);
    if (record.kind == HF_BISR_LOG_SCRUB_RECUR || record.kind == HF_BISR_LOG_HOST_CE) {
      expect(record.bit == bit && record.syndrome == hsiao::column(bit) && !record.spare,
             "record " + describe(record) + ", expected bit " + std::to_string(bit));
    }
    if (record.kind == HF_BISR_LOG_MARCH) {
      expect(record.count == 1 && record.bit == bit, "diagnostic element record " + describe(record));
    }
    if (record.kind == HF_BISR_LOG_REPAIRED) {
      expect(record.entry == entry, "REPAIRED record names entry " + std::to_string(record.entry) +
                                        ", the table entry " + std::to_string(entry));
    }
  }
  auto position = [&order](uint32_t kind) {
    return int(std::find(order.begin(), order.end(), kind) - order.begin());
  };
  int size = int(order.size());
  expect(position(HF_BISR_LOG_HOST_CE) < position(HF_BISR_LOG_SCRUB_RECUR) &&
             position(HF_BISR_LOG_SCRUB_RECUR) < position(HF_BISR_LOG_MARCH) &&
             position(HF_BISR_LOG_MARCH) < position(HF_BISR_LOG_REPAIRED) &&
             position(HF_BISR_LOG_REPAIRED) < size,
         "records of the word not HOST_CE, SCRUB_RECUR, MARCH, REPAIRED in order:" + listing(records));
  expect(records_of(records, HF_BISR_LOG_SCRUB_CE).empty() && records_of(records, HF_BISR_LOG_SCRUB_UE).empty(),
         "scrub counted the recurring word as scrubbed or uncorrectable:" + listing(records));
  uint32_t status = irq_status(bench);
  expect((status & (HF_BISR_IRQ_REPAIRED | HF_BISR_IRQ_MARCH_FAIL)) ==
             (HF_BISR_IRQ_REPAIRED | HF_BISR_IRQ_MARCH_FAIL),
         "IRQ_STATUS " + hex32(status) + " after a single-fault repair");

  // served from the spare: the home row is not read and the data is right
  size_t before = log.mark();
  read = read_word(bench, word);
  expect(read.resp == RespOkay && read.data == data, "repaired word read " + hex64(read.data));
  expect(log.of_row(3, 2222, before).empty(), "read of the repaired word used its home row");
  expect(!log.of_row(3, kHomeRows + entry, before).empty(), "read of the repaired word did not use its spare");
}

// Two flips: the slot reports the word, counts it and writes nothing.
void test_scrub_ue(Bench& bench) {
  quiet_start(bench, false, false);
  ArrayLog log(bench);
  bench.set_scrub(true, false, 16);
  uint32_t word = word_ahead_of_patrol(bench, 40);
  uint64_t data = bench.random();
  write_settled(bench, word, data);
  auto bits = two_bits(bench);
  flip(bench, word, bits.first);
  flip(bench, word, bits.second);
  Code72 both = cells_of(bench, word);
  clear_irq(bench);
  pop_log(bench);
  bench.apb_write(reg::kIrqEnable, HF_BISR_IRQ_SCRUB_UE);
  size_t mark = log.mark();
  wait_for(bench, [&]() { return bench.top->irq_o != 0; }, 16 * 80, "irq_o for SCRUB_UE");
  bench.ticks(200);
  expect_count(bench, reg::kScrubUeCount, 1, "SCRUB_UE_COUNT");
  expect_count(bench, reg::kScrubCeCount, 0, "SCRUB_CE_COUNT");
  expect(cells_of(bench, word) == both, "cells of an uncorrectable word changed by the scrub");
  for (const auto& access : log.writes(word, mark)) {
    expect(hsiao::decode(access.value).klass != EccClass::Clean || access.value != hsiao::encode(data),
           "scrub wrote a corrected value into an uncorrectable word");
  }
  auto records = pop_log(bench);
  auto found   = records_of(records, HF_BISR_LOG_SCRUB_UE, RefModel::bank_of(word), RefModel::row_of(word));
  expect(found.size() == 1 && found[0].syndrome == hsiao::syndrome(both) && !found[0].spare &&
             found[0].bit == 0 && found[0].count == 0,
         "SCRUB_UE record of " + where_of(word) + " with syndrome " + hex32(hsiao::syndrome(both)) +
             " expected:" + listing(records));
  expect(records.front().kind == HF_BISR_LOG_SCRUB_UE, "first record is not SCRUB_UE:" + listing(records));
  check_source(bench, HF_BISR_IRQ_SCRUB_UE, "SCRUB_UE");
  uint32_t status = irq_status(bench);
  expect(!(status & HF_BISR_IRQ_HOST_UE), "HOST_UE set by a scrub read");
  ReadResult read = read_word(bench, word);
  expect(read.resp == RespSlvErr && read.data == 0, "word with two soft flips not flagged after the scrub");
}

// The mapped word is scrubbed in its spare row.
void test_mapped_word(Bench& bench) {
  quiet_start(bench, false, true);
  ArrayLog log(bench);
  uint32_t word = word_index(5, 3001);
  allocate(bench, {word}, false);
  int entry = mapped_entry_of(bench, word);
  expect(entry >= 0, "allocated word has no entry");
  uint64_t data = bench.random();
  write_settled(bench, word, data);
  int spare = kHomeRows + entry;
  expect(bench.cells.peek(5, spare) == hsiao::encode(data), "spare does not hold the written data");
  int bit = int(bench.random_below(72));
  bench.cells.flip(5, spare, bit);
  bench.model.note_soft_errors(word, 1);
  Code72 home = cells_of(bench, word);
  pop_log(bench);
  size_t mark = log.mark();
  ReadResult read = read_word(bench, word);
  expect(read.resp == RespOkay && read.data == data, "corrected read from the spare failed");
  bench.ticks(100);
  expect(bench.cells.peek(5, spare) == hsiao::encode(data), "spare not clean after the demand slot");
  expect(log.of_row(5, RefModel::row_of(word), mark).empty(), "scrub of a mapped word touched its home row");
  expect(cells_of(bench, word) == home, "home row of a mapped word changed");
  expect_count(bench, reg::kScrubCeCount, 1, "SCRUB_CE_COUNT");
  auto records = pop_log(bench);
  expect(records.size() == 2 && records[0].kind == HF_BISR_LOG_HOST_CE && records[1].kind == HF_BISR_LOG_SCRUB_CE,
         "records after a scrubbed spare:" + listing(records));
  for (const auto& record : records) {
    expect(record.spare && record.bank == 5 && record.row == 3001 && record.bit == bit,
           "record " + describe(record) + ", expected SPARE set, bank 5 row 3001 bit " + std::to_string(bit));
  }
}

// With no host writes every home-row write is the March's. The word that
// follows the one it tests now, plus the distance, is returned. A new
// interval applies only from the next element start, so right after the
// March is set to 16 the first element may still come at the reset interval
// of 256, plus a lock age and an open sequence of another source.
uint32_t word_ahead_of_march(Bench& bench, uint32_t distance) {
  constexpr int64_t kWindow = 70;
  constexpr int64_t kLimit  = 256 + 16 + 12 + kWindow;
  bench.drain();
  ArrayLog log(bench);
  int64_t  start  = bench.cycle;
  int64_t  latest = -1;
  uint32_t word   = 0;
  size_t   seen   = 0;
  while (bench.cycle - start < kLimit) {
    bench.tick();
    for (; seen < log.accesses.size(); ++seen) {
      const Access& access = log.accesses[seen];
      if (!access.write || access.row >= kHomeRows || access.cycle <= latest) continue;
      latest = access.cycle;
      word   = word_index(access.bank, access.row);
    }
    if (latest >= 0 && bench.cycle - start >= kWindow) break;
  }
  expect(latest >= 0, "no March element seen in " + std::to_string(kLimit) + " cycles");
  return (word + 1 + distance) % kWords;
}

// Soft flips under the March and the patrol, both at interval 16, and host
// reads of the same words. A slot waits for the element's lock, so it never
// reads a test pattern: nothing is found uncorrectable and every word ends
// clean with its data.
void test_locked_word(Bench& bench) {
  quiet_start(bench, true, true, 16);
  bench.set_march(true, 16);
  ArrayLog log(bench);
  std::vector<uint32_t> words;
  std::map<uint32_t, uint64_t> data;
  for (int round = 0; round < 40; ++round) {
    uint32_t word = word_ahead_of_march(bench, 1 + uint32_t(round % 3));
    if (data.count(word) || bench.model.pending(word)) continue;
    data[word] = bench.random();
    write_settled(bench, word, data[word]);
    flip(bench, word, int(bench.random_below(72)));
    words.push_back(word);
    int64_t end = bench.cycle + 400;
    while (bench.cycle < end) {
      if (bench.axi.reads_pending() < 2) {
        bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, uint32_t(bench.random_below(16))));
      }
      bench.tick();
    }
    bench.drain();
  }
  bench.ticks(200);
  bench.set_march(false, 16);
  bench.ticks(100);
  expect_count(bench, reg::kScrubUeCount, 0, "SCRUB_UE_COUNT");
  expect_count(bench, reg::kMarchFailCount, 0, "MARCH_FAIL_COUNT");
  for (uint32_t word : words) {
    expect(cells_of(bench, word) == hsiao::encode(data[word]), where_of(word) + " not clean at the end");
  }
  bench.read_back(words);
  metric("locked_word_words", double(words.size()));
}

// ============================================================================
// Findings, log and interrupt paths
// ============================================================================

// DR-7: an uncorrectable read among corrected reads of its bank reaches
// diagnosis, is logged and repaired. Corrected events may be lost, and every
// host read event is either a record, a log drop or an event drop.
void test_ue_in_ce_flood(Bench& bench) {
  quiet_start(bench, false, false);
  int bank = 3;
  std::vector<uint32_t> single;
  for (int index = 0; index < 24; ++index) {
    uint32_t word = word_index(bank, 3000 + index);
    write_settled(bench, word, bench.random());
    stick_opposite(bench, word, int(bench.random_below(72)));
    single.push_back(word);
  }
  uint32_t word = word_index(bank, 3500);
  uint64_t data = bench.random();
  write_settled(bench, word, data);
  auto bits = two_bits(bench);
  stick_opposite(bench, word, bits.first);
  stick_opposite(bench, word, bits.second);
  uint8_t syndrome = hsiao::syndrome(cells_of(bench, word));

  bool flooding = true;
  bench.monitor = [&](Bench& state) {
    while (flooding && state.axi.reads_pending() < 16) {
      state.submit(state.make_read(state.address_of(single[state.random_below(single.size())])));
    }
  };
  bench.ticks(200);
  flooding = false;
  bench.drain();
  bench.ticks(100);
  pop_log(bench);
  for (uint32_t address : {reg::kHostCeCount, reg::kHostUeCount, reg::kEventDropCount, reg::kErrlogDropCount}) {
    bench.apb_write(address, 0);
  }
  clear_irq(bench);

  flooding = true;
  bench.ticks(4);
  auto ue = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 9);
  bench.submit(ue);
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= 1; }, 2000, "repair of the word in the flood");
  bench.ticks(200);
  flooding = false;
  bench.drain();
  bench.ticks(100);
  bench.monitor = nullptr;

  uint32_t host      = bench.apb_read(reg::kHostCeCount) + bench.apb_read(reg::kHostUeCount);
  uint32_t lost      = bench.apb_read(reg::kEventDropCount);
  uint32_t log_drops = bench.apb_read(reg::kErrlogDropCount);
  auto     records   = pop_log(bench);
  uint32_t logged    = uint32_t(records_of(records, HF_BISR_LOG_HOST_CE).size() +
                                records_of(records, HF_BISR_LOG_HOST_UE).size());
  metric("flood_host_read_events", host);
  metric("flood_event_drop_count", lost);
  metric("flood_errlog_drop_count", log_drops);
  expect(logged + lost <= host && host <= logged + lost + log_drops,
         std::to_string(host) + " host read events against " + std::to_string(logged) + " records, " +
             std::to_string(lost) + " event drops and " + std::to_string(log_drops) + " log drops");
  expect(ue->beat_resp.at(0) == RespSlvErr, "uncorrectable read in the flood answered OKAY");
  auto found = records_of(records, HF_BISR_LOG_HOST_UE, bank, 3500);
  expect(found.size() == 1 && found[0].syndrome == syndrome && !found[0].spare,
         "HOST_UE record of the word with syndrome " + hex32(syndrome) + " expected:" + listing(records));
  int entry = mapped_entry_of(bench, word);
  expect(entry >= 0 && read_cam_entry(bench, bank, entry).multi, "word of the flood not mapped as multi-fault");
  ReadResult read = read_word(bench, word);
  expect(read.resp == RespOkay && read.data == data, "repaired word read " + hex64(read.data));
  expect(irq_status(bench) & HF_BISR_IRQ_HOST_UE, "HOST_UE not set by the flood's uncorrectable read");
  bench.read_back(single);
}

// Boots the block with the strap high. The March and the scrub are turned
// off during the boot, so that the only failures are the boot's. A patrol
// slot on a stuck row would start a diagnostic pair, whose elements count
// in MARCH_FAIL_COUNT.
void boot(Bench& bench, int64_t limit) {
  bench.top->boot_march_en_i = 1;
  bench.power_up();
  bench.ticks(2);
  bench.apb_write(reg::kMarchCtrl, 0);
  bench.apb_write(reg::kScrubCtrl, 0);
  bench.model.set_scrub(false);
  int64_t start = bench.cycle;
  while (!(bench.apb_read(reg::kStatus) & HF_BISR_STATUS_INIT_DONE_MASK)) {
    expect(bench.cycle - start < limit, "boot March and sweep not done within " + std::to_string(limit) + " cycles");
    bench.ticks(32);
  }
  bench.top->boot_march_en_i = 0;
  bench.set_march(false, 16);
  bench.axi.record = true;
}

// DR-6: a stuck column floods diagnosis with single-fault boot findings
// while a two-fault word of another bank waits. The flood fills the log and
// counts its drops, and the two-fault word is repaired, so UNREPAIRED never
// rises and irq_o stays low with its reset enables.
void test_boot_stuck_column_log(Bench& bench) {
  int column_bank = int(bench.random_below(kBanks));
  int column_bit  = int(bench.random_below(72));
  int first_row   = bench.random_below(2) ? 0 : kHomeRows / 2;
  CellFault fault;
  fault.kind  = FaultKind::StuckAt;
  fault.value = true;
  fault.bit   = column_bit;
  for (int row = first_row; row < first_row + kHomeRows / 2; ++row) bench.cells.inject(column_bank, row, fault);
  int  multi_bank = (column_bank + 1 + int(bench.random_below(kBanks - 1))) % kBanks;
  int  multi_row  = int(bench.random_below(kHomeRows));
  auto bits       = two_bits(bench);
  fault.bit = bits.first;
  bench.cells.inject(multi_bank, multi_row, fault);
  fault.bit = bits.second;
  bench.cells.inject(multi_bank, multi_row, fault);

  boot(bench, 700000);
  bench.ticks(6000);
  expect(bench.irq_high_cycles == 0, "irq_o high for " + std::to_string(bench.irq_high_cycles) +
                                         " cycles with UNREPAIRED alone enabled");
  expect_count(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  expect_count(bench, reg::kMarchFailCount, 0, "MARCH_FAIL_COUNT after a boot");
  uint32_t status = irq_status(bench);
  uint32_t wanted = HF_BISR_IRQ_LOG_PENDING | HF_BISR_IRQ_LOG_OVERFLOW | HF_BISR_IRQ_REPAIRED;
  expect((status & wanted) == wanted && !(status & (HF_BISR_IRQ_UNREPAIRED | HF_BISR_IRQ_MARCH_FAIL |
                                                    HF_BISR_IRQ_HOST_UE | HF_BISR_IRQ_SCRUB_UE |
                                                    HF_BISR_IRQ_DEFERRED)),
         "IRQ_STATUS " + hex32(status) + " after the boot");
  uint32_t drops = bench.apb_read(reg::kErrlogDropCount);
  metric("boot_column_errlog_drops", drops);
  expect(drops > 0, "ERRLOG_DROP_COUNT zero after 2,049 failing home rows");

  // Every boot finding finds an entry to replace, because the single-fault
  // rows wait for the end of the boot. With nothing deferred the log holds
  // plain records only and stops short of its kept places.
  expect_count(bench, reg::kDeferredCount, 0, "DEFERRED_COUNT after the boot");
  expect_count(bench, reg::kErrlogStatus, kPlainPlaces, "ERRLOG_STATUS.LEVEL");
  auto records = pop_log(bench);
  expect(records.size() == kPlainPlaces, std::to_string(records.size()) + " records popped");
  int last_column_row = -1;
  int boot_records    = 0;
  for (const auto& record : records) {
    if (record.kind != HF_BISR_LOG_BOOT) continue;
    ++boot_records;
    expect(!record.spare && record.syndrome == 0 && record.entry == 0, "BOOT record " + describe(record));
    if (record.bank == column_bank) {
      expect(record.row >= first_row && record.row < first_row + kHomeRows / 2 && record.bit == column_bit &&
                 record.count == 1,
             "BOOT record " + describe(record) + " in the column bank, bit " + std::to_string(column_bit));
      expect(record.row >= last_column_row, "BOOT records of the column out of row order:" + listing(records));
      last_column_row = record.row;
    } else {
      expect(record.bank == multi_bank && record.row == multi_row &&
                 (record.count == 2 ? record.bit == bits.first
                                    : record.count == 1 && (record.bit == bits.first || record.bit == bits.second)),
             "BOOT record " + describe(record) + ", two-fault row " + std::to_string(multi_row) + " bits " +
                 std::to_string(bits.first) + " and " + std::to_string(bits.second));
    }
  }
  expect(boot_records > 0, "no BOOT record among the first 32:" + listing(records));
  int entry = mapped_entry_of(bench, word_index(multi_bank, multi_row));
  expect(entry >= 0 && read_cam_entry(bench, multi_bank, entry).multi, "two-fault boot row not mapped as multi-fault");
  ReadResult read = read_word(bench, word_index(multi_bank, multi_row));
  expect(read.resp == RespOkay && read.data == 0, "two-fault boot row does not read zero");
}

// Fills a bank's CAM with multi-fault allocations, then makes each word
// two-fault and reads it. Returns the stuck pair of each word.
std::vector<std::pair<int, int>> fill_and_find(Bench& bench, int bank, const std::vector<uint32_t>& words,
                                               std::vector<uint64_t>& data) {
  std::vector<uint32_t> fill;
  for (int index = 0; index < 64; ++index) fill.push_back(word_index(bank, 500 + 3 * index));
  allocate(bench, fill, true);
  CamEntry pointers = read_cam_entry(bench, bank, 0);
  expect(pointers.rc2f > pointers.rc1f, "CAM not full after 64 multi-fault allocations");
  std::vector<std::pair<int, int>> pairs;
  for (uint32_t word : words) {
    data.push_back(bench.random());
    write_settled(bench, word, data.back());
    auto bits = two_bits(bench);
    stick_opposite(bench, word, bits.first);
    stick_opposite(bench, word, bits.second);
    pairs.push_back(bits);
  }
  return pairs;
}

// The CAM-full case: a multi-fault word with no victim is unrepaired, once,
// with a record and the interrupt that is enabled after reset. Four such
// words fill the fault table, and the fifth raises FAULT_FULL and stays
// flagged.
void test_cam_full_unrepaired_log(Bench& bench) {
  quiet_start(bench, false, false);
  int bank = 1;
  std::vector<uint32_t> words;
  for (int index = 0; index < 5; ++index) words.push_back(word_index(bank, 77 + 4 * index));
  std::vector<uint64_t> data;
  auto pairs = fill_and_find(bench, bank, words, data);
  pop_log(bench);
  clear_irq(bench);
  expect(!irq_pin(bench), "irq_o high before any unrepaired word");

  for (size_t index = 0; index < words.size(); ++index) {
    uint32_t   word = words[index];
    ReadResult read = read_word(bench, word);
    expect(read.resp == RespSlvErr, "first read of two-fault " + where_of(word) + " not flagged");
    bench.ticks(600);
    expect_count(bench, reg::kUnrepairCount, uint32_t(index + 1), "UNREPAIRED_COUNT");
    if (index == 0) {
      expect(bench.top->irq_o, "irq_o low after an unrepaired word with UNREPAIRED enabled");
      check_source(bench, HF_BISR_IRQ_UNREPAIRED, "UNREPAIRED");
    }
    auto records = pop_log(bench);
    auto mine    = records_of(records, HF_BISR_LOG_UNREPAIRED, bank, RefModel::row_of(word));
    expect(mine.size() == 1 && !mine[0].spare && mine[0].bit == 0 && mine[0].syndrome == 0 &&
               mine[0].count == 0 && mine[0].entry == 0,
           "one UNREPAIRED record of " + where_of(word) + " expected:" + listing(records));
    auto host = records_of(records, HF_BISR_LOG_HOST_UE, bank, RefModel::row_of(word));
    expect(host.size() == 1 && host[0].syndrome == hsiao::syndrome(cells_of(bench, word)),
           "HOST_UE record of " + where_of(word) + " expected:" + listing(records));
    expect(std::find_if(records.begin(), records.end(), [](const Record& record) {
             return record.kind == HF_BISR_LOG_HOST_UE;
           }) < std::find_if(records.begin(), records.end(), [](const Record& record) {
             return record.kind == HF_BISR_LOG_UNREPAIRED;
           }), "UNREPAIRED record before the HOST_UE record that found the word:" + listing(records));

    // listed in the fault table, read again, counted no more
    read = read_word(bench, word);
    if (index < 4) {
      expect(read.resp == RespOkay && read.data == data[index],
             "unrepaired " + where_of(word) + " with its pair listed read " + hex64(read.data));
    } else {
      expect(read.resp == RespSlvErr, "fifth two-fault word of a full fault table read OKAY");
      check_source(bench, HF_BISR_IRQ_FAULT_FULL, "FAULT_FULL");
    }
    bench.ticks(300);
    expect_count(bench, reg::kUnrepairCount, uint32_t(index + 1), "UNREPAIRED_COUNT after a second read");
    records = pop_log(bench);
    expect(records_of(records, HF_BISR_LOG_UNREPAIRED).empty(),
           "second UNREPAIRED record for " + where_of(word) + ":" + listing(records));
  }
  uint32_t status = irq_status(bench);
  expect(status & HF_BISR_IRQ_UNREPAIRED, "UNREPAIRED not set again by the later words");
  expect(bench.top->irq_o, "irq_o low with UNREPAIRED set and enabled");
}

// A known pair is not written back by the patrol, because diagnosis holds
// both bits already.
void test_known_pair(Bench& bench) {
  quiet_start(bench, false, false);
  int      bank = 1;
  uint32_t word = word_index(bank, 20);
  std::vector<uint64_t> data;
  auto pairs = fill_and_find(bench, bank, {word}, data);

  // The 64 REPAIRED records of the fill would hold every plain place.
  pop_log(bench);
  ReadResult read = read_word(bench, word);
  expect(read.resp == RespSlvErr, "first read of the two-fault word not flagged");
  bench.ticks(600);
  read = read_word(bench, word);
  expect(read.resp == RespOkay && read.data == data[0], "word with its pair listed read " + hex64(read.data));
  auto records = pop_log(bench);
  auto host    = records_of(records, HF_BISR_LOG_HOST_CE, bank, 20);
  uint8_t pair = uint8_t(hsiao::column(pairs[0].first) ^ hsiao::column(pairs[0].second));
  expect(host.size() == 1 && host[0].bit == 0 && host[0].syndrome == pair,
         "HOST_CE record of a known pair with BIT 0 and syndrome " + hex32(pair) + " expected:" + listing(records));

  ArrayLog log(bench);
  bench.set_scrub(true, false, 16);
  wait_for(bench, [&]() { return !log.reads(word).empty(); }, 16 * 400, "patrol read of the word");
  bench.ticks(300);
  expect(log.writes(word).empty(), "scrub wrote a known pair back");
  expect_count(bench, reg::kScrubCeCount, 0, "SCRUB_CE_COUNT");
  expect_count(bench, reg::kScrubUeCount, 0, "SCRUB_UE_COUNT");
  records = pop_log(bench);
  expect(records.empty(), "records after the patrol read a known pair:" + listing(records));
  read = read_word(bench, word);
  expect(read.resp == RespOkay && read.data == data[0], "known pair read " + hex64(read.data) + " after the patrol");
}

// ============================================================================
// Interrupt sources
// ============================================================================

void test_irq_sources(Bench& bench) {
  quiet_start(bench, false, true);
  expect_count(bench, reg::kIrqEnable, reg::kIrqEnableReset, "IRQ_ENABLE after reset");
  expect_count(bench, reg::kIrqStatus, 0, "IRQ_STATUS after reset");
  expect(!irq_pin(bench), "irq_o high after reset");
  bench.apb_write(reg::kIrqEnable, 0xFFFFFFFFu, 0x2);
  expect_count(bench, reg::kIrqEnable, 0x102, "IRQ_ENABLE after a write of lane 1");
  bench.apb_write(reg::kIrqEnable, 0xFFFFFFFFu, 0xF);
  expect_count(bench, reg::kIrqEnable, HF_BISR_IRQ_ALL, "IRQ_ENABLE after a write of all ones");
  expect(!irq_pin(bench), "irq_o high with every source enabled and none set");
  bench.apb_write(reg::kIrqEnable, reg::kIrqEnableReset);

  // HOST_UE and LOG_PENDING
  uint32_t flagged = word_index(2, 900);
  write_settled(bench, flagged, bench.random());
  auto bits = two_bits(bench);
  flip(bench, flagged, bits.first);
  flip(bench, flagged, bits.second);
  ReadResult read = read_word(bench, flagged);
  expect(read.resp == RespSlvErr, "two flips read OKAY");
  bench.ticks(200);
  check_source(bench, HF_BISR_IRQ_HOST_UE, "HOST_UE");
  check_source(bench, HF_BISR_IRQ_LOG_PENDING, "LOG_PENDING", true);
  bench.apb_write(reg::kIrqEnable, HF_BISR_IRQ_LOG_PENDING);
  expect(irq_pin(bench), "irq_o low with records held and LOG_PENDING enabled");
  pop_log(bench);
  expect(!irq_pin(bench), "irq_o high with the log emptied and LOG_PENDING alone enabled");
  expect(!(irq_status(bench) & HF_BISR_IRQ_LOG_PENDING), "LOG_PENDING set with the log empty");
  bench.apb_write(reg::kIrqEnable, reg::kIrqEnableReset);

  // MARCH_FAIL and REPAIRED, through a recurring scrub error
  uint32_t stuck_word = word_index(4, 1500);
  write_settled(bench, stuck_word, bench.random());
  stick_opposite(bench, stuck_word, int(bench.random_below(72)));
  bench.model.touch(stuck_word);
  read_word(bench, stuck_word);
  wait_repairs(bench, 1, 3000, "single-fault repair");
  bench.ticks(50);
  check_source(bench, HF_BISR_IRQ_MARCH_FAIL, "MARCH_FAIL");
  check_source(bench, HF_BISR_IRQ_REPAIRED, "REPAIRED");

  // SCRUB_UE, from the patrol
  bench.set_scrub(true, true, 16);
  uint32_t ahead = word_ahead_of_patrol(bench, 30);
  write_settled(bench, ahead, bench.random());
  bits = two_bits(bench);
  flip(bench, ahead, bits.first);
  flip(bench, ahead, bits.second);
  wait_for(bench, [&]() { return bench.apb_read(reg::kScrubUeCount) >= 1; }, 16 * 80, "SCRUB_UE_COUNT 1");
  bench.set_scrub(false, true, 16);
  bench.ticks(200);
  check_source(bench, HF_BISR_IRQ_SCRUB_UE, "SCRUB_UE");
  pop_log(bench);

  // A clear of HOST_UE at every offset around the event of one read. The bit
  // is set afterwards when the clear came first or in the same cycle, so the
  // results must go from set to clear exactly once.
  std::vector<int> results;
  int64_t r_offset = 0;
  for (int offset = 0; offset <= 16; ++offset) {
    clear_irq(bench);
    auto txn = bench.make_read(bench.address_of(flagged), 0, 3, BurstIncr, 1);
    int64_t issued = bench.cycle;
    bench.submit(txn);
    while (bench.cycle < issued + offset - 1) bench.tick();
    bench.apb_port.start(true, reg::kIrqStatus, HF_BISR_IRQ_HOST_UE, 0xF);
    while (bench.apb_port.busy()) bench.tick();
    bench.drain();
    bench.ticks(10);
    results.push_back((irq_status(bench) & HF_BISR_IRQ_HOST_UE) ? 1 : 0);
    r_offset = txn->beat_cycles.at(0) - txn->addr_cycle;
    bench.ticks(200);
    pop_log(bench);
  }
  std::string text;
  int switches = 0;
  int switch_at = -1;
  for (size_t index = 0; index < results.size(); ++index) {
    text += std::to_string(results[index]);
    if (index > 0 && results[index] != results[index - 1]) {
      ++switches;
      switch_at = int(index);
    }
  }
  metric("irq_clear_race_switch_offset", switch_at);
  expect(results.front() == 1 && results.back() == 0 && switches == 1,
         "HOST_UE after a clear at offsets 0 to 16 from the AR handshake: " + text);
  expect(switch_at <= r_offset + 3, "HOST_UE set " + std::to_string(switch_at) +
                                        " cycles after AR, the R handshake was at " + std::to_string(r_offset));
  bench.model.cover.hit("irq_clear_race");
}

// Forty two-fault words in one burst across all banks need more diagnosis
// entries than there are. The findings without room are deferred, counted
// and logged, not counted unrepaired, and found again by a later read.
void test_irq_deferred(Bench& bench) {
  quiet_start(bench, false, false);
  uint32_t first = word_index(0, 1000);
  std::vector<uint32_t> words;
  for (uint32_t index = 0; index < 40; ++index) {
    uint32_t word = first + index;
    write_settled(bench, word, bench.random());
    auto bits = two_bits(bench);
    stick_opposite(bench, word, bits.first);
    stick_opposite(bench, word, bits.second);
    words.push_back(word);
  }
  pop_log(bench);
  clear_irq(bench);
  bench.submit(bench.make_read(bench.address_of(first), 39));
  bench.drain();
  bench.ticks(4000);
  uint32_t deferred = bench.apb_read(reg::kDeferredCount);
  uint32_t drops    = bench.apb_read(reg::kErrlogDropCount);
  metric("deferred_of_forty", deferred);
  expect(deferred >= 1, "forty findings in forty cycles deferred none");
  expect_count(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT with deferred findings");
  check_source(bench, HF_BISR_IRQ_DEFERRED, "DEFERRED");
  auto records = pop_log(bench);
  auto logged  = records_of(records, HF_BISR_LOG_DEFERRED);
  for (const auto& record : logged) {
    uint32_t word = word_index(record.bank, record.row);
    expect(word >= first && word < first + 40 && !record.spare && record.bit == 0 && record.count == 0,
           "DEFERRED record " + describe(record));
  }
  expect(drops > 0 || logged.size() == deferred, std::to_string(logged.size()) + " DEFERRED records for " +
                                                   std::to_string(deferred) + " deferred findings");

  // found again
  for (int pass = 0; pass < 6 && bench.apb_read(reg::kRepairCount) < 40; ++pass) {
    bench.submit(bench.make_read(bench.address_of(first), 39));
    bench.drain();
    bench.ticks(3000);
    pop_log(bench);
  }
  expect_count(bench, reg::kRepairCount, 40, "REPAIR_COUNT after the words were read again");
  bench.read_back(words);
}

// ============================================================================
// Error log
// ============================================================================

// Forty-two records, one at a time so that their order is known: a
// software repair, an uncorrectable read with its diagnostic pair and
// thirty-eight corrected reads. None of them is of an urgent kind but the
// HOST_UE, so the log stops taking them at 28 and the rest are dropped and
// counted. Uncorrectable reads of other words then fill the last 4 places.
Record host_ue_record(Bench& bench, uint32_t word) {
  Record record;
  record.kind     = HF_BISR_LOG_HOST_UE;
  record.bank     = RefModel::bank_of(word);
  record.row      = RefModel::row_of(word);
  record.syndrome = hsiao::syndrome(cells_of(bench, word));
  return record;
}

Record host_ce_record(uint32_t word, int bit) {
  Record record;
  record.kind     = HF_BISR_LOG_HOST_CE;
  record.bank     = RefModel::bank_of(word);
  record.row      = RefModel::row_of(word);
  record.bit      = bit;
  record.syndrome = hsiao::column(bit);
  return record;
}

// soft double error, read once
uint32_t flag_word(Bench& bench, uint32_t word) {
  write_settled(bench, word, bench.random());
  auto bits = two_bits(bench);
  flip(bench, word, bits.first);
  flip(bench, word, bits.second);
  ReadResult result = read_word(bench, word);
  expect(result.resp == RespSlvErr, "read of " + where_of(word) + " with two flips answered OKAY");
  bench.ticks(200);
  return word;
}

uint32_t soft_single(Bench& bench, uint32_t word, int bit) {
  write_settled(bench, word, bench.random());
  flip(bench, word, bit);
  read_word(bench, word);
  bench.ticks(20);
  return word;
}

bool same_record(const Record& got, const Record& want) {
  if (want.kind == HF_BISR_LOG_MARCH) {
    return got.kind == want.kind && got.bank == want.bank && got.row == want.row && !got.spare &&
           got.count == 0 && got.syndrome == 0 && got.entry == 0;
  }
  return got.kind == want.kind && got.bank == want.bank && got.row == want.row && !got.spare &&
         got.bit == want.bit && got.syndrome == want.syndrome && got.entry == want.entry &&
         got.count == 0;
}

void test_errlog_overflow(Bench& bench) {
  quiet_start(bench, false, false);
  expect_count(bench, reg::kErrlogStatus, 0, "ERRLOG_STATUS after reset");
  expect_count(bench, reg::kErrlogData0, 0, "ERRLOG_DATA0 of an empty log");
  expect_count(bench, reg::kErrlogData1, 0, "ERRLOG_DATA1 of an empty log");
  std::vector<Record> expected;

  uint32_t mapped = word_index(7, 4000);
  allocate(bench, {mapped}, false);
  bench.ticks(50);
  Record repaired;
  repaired.kind  = HF_BISR_LOG_REPAIRED;
  repaired.bank  = 7;
  repaired.row   = 4000;
  repaired.entry = mapped_entry_of(bench, mapped);
  expected.push_back(repaired);

  uint32_t flagged = flag_word(bench, word_index(2, 1111));
  expected.push_back(host_ue_record(bench, flagged));
  Record element;
  element.kind = HF_BISR_LOG_MARCH;
  element.bank = 2;
  element.row  = 1111;
  expected.push_back(element);

  for (int index = 0; index < 38; ++index) {
    int bit = int(bench.random_below(72));
    uint32_t word = soft_single(bench, word_index(index % kBanks, 2000 + index), bit);
    expected.push_back(host_ce_record(word, bit));
  }
  uint32_t drops = uint32_t(expected.size()) - kPlainPlaces;
  expected.resize(kPlainPlaces);
  expect_count(bench, reg::kErrlogStatus, kPlainPlaces, "ERRLOG_STATUS.LEVEL with plain records only");
  expect_count(bench, reg::kErrlogDropCount, drops, "ERRLOG_DROP_COUNT with plain records only");
  check_source(bench, HF_BISR_IRQ_LOG_OVERFLOW, "LOG_OVERFLOW");

  // Five more uncorrectable words: the first four HOST_UE records take the
  // kept places and the fifth finds the log full. The record of each
  // diagnostic pair is plain and dropped.
  for (int index = 0; index < 5; ++index) {
    uint32_t word = flag_word(bench, word_index(index % kBanks, 3000 + index));
    if (index < int(kUrgentPlaces)) expected.push_back(host_ue_record(bench, word));
    drops += index < int(kUrgentPlaces) ? 1 : 2;
  }
  expect_count(bench, reg::kErrlogStatus, HF_BISR_ERRLOG_DEPTH, "ERRLOG_STATUS.LEVEL after urgent records");
  expect_count(bench, reg::kErrlogDropCount, drops, "ERRLOG_DROP_COUNT after urgent records");

  // one place freed: a plain record is still dropped, an urgent one enters
  uint32_t data0 = bench.apb_read(reg::kErrlogData0);
  uint32_t data1 = bench.apb_read(reg::kErrlogData1);
  Record first = decode_record(data0, data1);
  expect(same_record(first, expected.front()),
         "record 0 is " + describe(first) + ", expected " + describe(expected.front()));
  expected.erase(expected.begin());
  soft_single(bench, word_index(3, 3500), int(bench.random_below(72)));
  ++drops;
  expect_count(bench, reg::kErrlogStatus, HF_BISR_ERRLOG_DEPTH - 1,
               "ERRLOG_STATUS.LEVEL after a corrected read with one place free");
  uint32_t last = flag_word(bench, word_index(4, 3600));
  expected.push_back(host_ue_record(bench, last));
  drops += 1;
  expect_count(bench, reg::kErrlogStatus, HF_BISR_ERRLOG_DEPTH, "ERRLOG_STATUS.LEVEL after the last HOST_UE");
  expect_count(bench, reg::kErrlogDropCount, drops, "ERRLOG_DROP_COUNT");

  auto records = pop_log(bench);
  expect(records.size() == expected.size(), std::to_string(records.size()) + " records popped, expected " +
                                                std::to_string(expected.size()));
  for (size_t index = 0; index < records.size(); ++index) {
    expect(same_record(records[index], expected[index]),
           "record " + std::to_string(index + 1) + " is " + describe(records[index]) + ", expected " +
               describe(expected[index]));
  }
  expect_count(bench, reg::kErrlogStatus, 0, "ERRLOG_STATUS after popping every record");
  expect_count(bench, reg::kErrlogData0, 0, "ERRLOG_DATA0 of an empty log");
  expect_count(bench, reg::kErrlogData1, 0, "ERRLOG_DATA1 of an empty log");
  expect_count(bench, reg::kErrlogStatus, 0, "ERRLOG_STATUS after a read of DATA1 on an empty log");
  expect(!(irq_status(bench) & HF_BISR_IRQ_LOG_PENDING), "LOG_PENDING set with the log empty");

  // a record enters again, and the drop count clears on a write
  int bit = int(bench.random_below(72));
  soft_single(bench, word_index(1, 3333), bit);
  records = pop_log(bench);
  expect(records.size() == 1 && records[0].kind == HF_BISR_LOG_HOST_CE && records[0].row == 3333 &&
             records[0].bit == bit,
         "record after the log was emptied:" + listing(records));
  bench.apb_write(reg::kErrlogDropCount, 0x12345678u, 0x0);
  expect_count(bench, reg::kErrlogDropCount, 0, "ERRLOG_DROP_COUNT after a write");
}

// ============================================================================
// Save, reset and restore
// ============================================================================

struct Saved {
  int  bank  = 0;
  int  row   = 0;
  bool multi = false;
};

void test_save_restore(Bench& bench) {
  bench.power_up();
  bench.wait_init_done(8000);
  bench.set_march(false, 16);
  bench.axi.record = true;

  // three two-fault words found by reads, two allocated as single-fault
  std::vector<uint32_t> multi  = {word_index(0, 100), word_index(1, 200), word_index(2, 300)};
  std::vector<uint32_t> single = {word_index(3, 400), word_index(4, 500)};
  for (uint32_t word : multi) {
    write_settled(bench, word, bench.random());
    auto bits = two_bits(bench);
    stick_opposite(bench, word, bits.first);
    stick_opposite(bench, word, bits.second);
    read_word(bench, word);
  }
  for (uint32_t word : single) {
    write_settled(bench, word, bench.random());
    stick_opposite(bench, word, int(bench.random_below(72)));
  }
  allocate(bench, single, false);
  wait_repairs(bench, 5, 5000, "repairs before the save");

  // save
  std::vector<Saved> table;
  for (int bank = 0; bank < kBanks; ++bank) {
    uint32_t before  = changes_of(bench, bank);
    auto     entries = read_cam_table(bench, bank);
    uint32_t after   = changes_of(bench, bank);
    expect(before == after, "REMAP_CHANGES of bank " + std::to_string(bank) + " went from " +
                                std::to_string(before) + " to " + std::to_string(after) + " in a quiet save");
    for (const auto& entry : entries) {
      if (entry.state == HF_BISR_REMAP_STATE_VALID) table.push_back({bank, int(entry.row), entry.multi});
    }
  }
  expect(table.size() == 5, std::to_string(table.size()) + " valid entries saved, expected 5");
  for (const auto& saved : table) {
    uint32_t word = word_index(saved.bank, saved.row);
    bool     is_multi = std::find(multi.begin(), multi.end(), word) != multi.end();
    expect(saved.multi == is_multi, where_of(word) + " saved with the wrong class");
  }

  // reset with the sweep held, the repairs are forgotten
  bench.drain();
  bench.assert_reset();
  bench.ticks(3);
  bench.release_reset(true);
  bench.ticks(20);
  for (int bank = 0; bank < 5; ++bank) {
    expect(changes_of(bench, bank) == 0, "REMAP_CHANGES not zero after reset");
    expect(mapped_entry_of(bench, word_index(bank, 100 * (bank + 1))) < 0, "an entry survived the reset");
  }

  // restore, one request at a time
  for (const auto& saved : table) {
    wait_alloc_idle(bench);
    bench.apb_write(reg::kRemapAlloc, alloc_value(word_index(saved.bank, saved.row), saved.multi));
    bench.model.cover.hit("restore_alloc");
  }
  for (const auto& saved : table) {
    wait_for(bench, [&]() { return changes_of(bench, saved.bank) >= 1; }, 20000, "restore of bank " +
                                                                                    std::to_string(saved.bank));
  }
  for (const auto& saved : table) {
    int entry = mapped_entry_of(bench, word_index(saved.bank, saved.row));
    expect(entry >= 0 && read_cam_entry(bench, saved.bank, entry).multi == saved.multi,
           "restored " + where_of(word_index(saved.bank, saved.row)) + " has no entry of its class");
  }
  bench.apb_write(reg::kInitCtrl, 1);
  bench.wait_init_done(8000);
  bench.set_march(false, 16);
  expect_count(bench, reg::kRepairCount, 5, "REPAIR_COUNT after the restore");

  // served from the spares, whose home rows are still faulty
  ArrayLog log(bench);
  for (const auto& saved : table) {
    uint32_t word = word_index(saved.bank, saved.row);
    bench.model.touch(word);
    size_t     mark = log.mark();
    ReadResult read = read_word(bench, word);
    expect(read.resp == RespOkay && read.data == 0, "restored " + where_of(word) + " read " + hex64(read.data) +
                                                        " resp " + std::to_string(read.resp) + " after the sweep");
    uint64_t data = bench.random();
    write_settled(bench, word, data);
    read = read_word(bench, word);
    expect(read.resp == RespOkay && read.data == data, "restored " + where_of(word) + " read back " +
                                                           hex64(read.data));
    expect(log.of_row(saved.bank, saved.row, mark).empty(), "restored " + where_of(word) + " used its home row");
  }
}

// Reset in mid-traffic with the patrol at 16, the demand queue and the March
// running and soft flips in the array, then an access on both ports in the
// first cycle after the reset.
void test_reset_mid_scrub(Bench& bench) {
  bench.power_up();
  bench.wait_init_done(8000);
  TrafficMix mix;
  mix.partial_pct = 30;
  mix.narrow_pct  = 10;
  for (int round = 0; round < 3; ++round) {
    bench.set_scrub(true, true, 16);
    bench.set_march(true, 16);
    std::set<uint32_t> touched;
    int64_t stop = bench.cycle + 500 + int64_t(bench.random_below(3000));
    while (bench.cycle < stop) {
      if (bench.axi.reads_pending() + bench.axi.writes_pending() < 12) {
        auto txn = bench.random_txn(mix);
        for (uint32_t address : RefModel::beat_addresses(*txn)) touched.insert(RefModel::word_of(address));
        bench.submit(txn);
      }
      if (bench.random_below(8) == 0) {
        uint32_t word = uint32_t(bench.random_below(kWords));
        if (!bench.model.pending(word) && bench.model.word(word).flips == 0 && !touched.count(word)) {
          flip(bench, word, int(bench.random_below(72)));
          bench.submit(bench.make_read(bench.address_of(word)));
          touched.insert(word);
        }
      }
      bench.tick();
    }
    bench.assert_reset();
    bench.ticks(1 + int64_t(bench.random_below(8)));
    bench.release_reset();

    bench.submit(bench.make_read(bench.address_of(*touched.begin())));
    bench.submit(bench.make_write(bench.address_of(*touched.rbegin()), {bench.random()}, {0xFF}));
    auto first = bench.apb(false, reg::kScrubCtrl);
    expect(!first.slverr && first.waits == 0 && first.data == reg::kScrubCtrlReset,
           "SCRUB_CTRL " + hex32(first.data) + " in the first cycle after reset");
    expect_count(bench, reg::kIrqStatus, 0, "IRQ_STATUS after reset");
    expect_count(bench, reg::kIrqEnable, reg::kIrqEnableReset, "IRQ_ENABLE after reset");
    expect_count(bench, reg::kErrlogStatus, 0, "ERRLOG_STATUS after reset");
    expect_count(bench, reg::kScrubStatus, 0, "SCRUB_STATUS after reset");
    for (uint32_t address : {reg::kScrubCeCount, reg::kScrubUeCount, reg::kDemandDropCount, reg::kEventDropCount,
                             reg::kDeferredCount, reg::kErrlogDropCount}) {
      expect_count(bench, address, 0, "counter " + hex32(address) + " after reset");
    }
    bench.wait_init_done(8000);
    bench.drain();
    std::vector<uint32_t> words(touched.begin(), touched.end());
    bench.read_back(words);
    expect(!bench.top->irq_o, "irq_o high after the reset");
  }
}

// ============================================================================
// Mode changes
// ============================================================================

// Traffic on the upper rows, away from the words the March tests next.
void upper_traffic(Bench& bench, const TrafficMix& mix, int64_t cycles) {
  int64_t end = bench.cycle + cycles;
  while (bench.cycle < end) {
    while (bench.axi.reads_pending() + bench.axi.writes_pending() < 8) bench.submit(bench.random_txn(mix));
    bench.tick();
  }
}

TrafficMix upper_mix(Bench& bench) {
  TrafficMix mix;
  mix.max_beats   = 4;
  mix.partial_pct = 20;
  for (int index = 0; index < 200; ++index) {
    mix.hot_words.push_back(word_index(int(bench.random_below(kBanks)), 3000 + int(bench.random_below(1000))));
  }
  return mix;
}

int count_mapped(Bench& bench, const std::vector<uint32_t>& words) {
  int mapped = 0;
  for (uint32_t word : words) mapped += mapped_entry_of(bench, word) >= 0 ? 1 : 0;
  return mapped;
}

// Single-fault words found under UE_ONLY stay in place while it holds, and
// two-fault words are repaired. After a switch to SPARE_WHILE_LAST in
// mid-traffic new single-fault words are repaired too, and after the switch
// back the repairs stay.
void test_policy_switch(Bench& bench) {
  bench.power_up();
  bench.wait_init_done(8000);
  bench.set_scrub(false, true);
  bench.apb_write(reg::kRepairCtrl, HF_BISR_POLICY_UE_ONLY);
  bench.set_march(true, 16);
  TrafficMix mix = upper_mix(bench);
  uint32_t expected_repairs = 0;
  std::vector<uint32_t> kept;
  std::vector<uint32_t> repaired;

  auto place = [&](bool two_faults, uint32_t distance) {
    bench.drain();
    uint32_t word = word_ahead_of_march(bench, distance);
    write_settled(bench, word, bench.random());
    stick_opposite(bench, word, int(bench.random_below(64)));
    if (two_faults) stick_opposite(bench, word, 64 + int(bench.random_below(8)));
    bench.model.touch(word);
    return word;
  };

  for (int phase = 0; phase < 3; ++phase) {
    uint32_t policy = phase == 1 ? HF_BISR_POLICY_SPARE_WHILE_LAST : HF_BISR_POLICY_UE_ONLY;
    std::vector<uint32_t> singles;
    for (int index = 0; index < 3; ++index) singles.push_back(place(false, 8 + 12 * uint32_t(index)));
    uint32_t pair = place(true, 44);
    ++expected_repairs;
    upper_traffic(bench, mix, 32 * 60);
    bench.drain();
    bench.ticks(400);
    wait_repairs(bench, expected_repairs + (policy ? 3 : 0), 3000, "phase " + std::to_string(phase));
    int mapped = count_mapped(bench, singles);
    expect(mapped == (policy ? 3 : 0), "phase " + std::to_string(phase) + ": " + std::to_string(mapped) +
                                           " single-fault words mapped under policy " + std::to_string(policy));
    expect(mapped_entry_of(bench, pair) >= 0, "phase " + std::to_string(phase) + ": two-fault word not mapped");
    if (policy) {
      expected_repairs += 3;
      repaired.insert(repaired.end(), singles.begin(), singles.end());
    } else {
      kept.insert(kept.end(), singles.begin(), singles.end());
    }
    repaired.push_back(pair);

    // switch in mid-traffic, with a single-fault word under its element
    uint32_t next  = phase == 0 ? HF_BISR_POLICY_SPARE_WHILE_LAST : HF_BISR_POLICY_UE_ONLY;
    uint32_t racer = place(false, 1);
    upper_traffic(bench, mix, 40);
    bench.apb_write(reg::kRepairCtrl, next);
    upper_traffic(bench, mix, 400);
    bench.drain();
    bench.ticks(600);
    if (mapped_entry_of(bench, racer) >= 0) {
      ++expected_repairs;
      repaired.push_back(racer);
      bench.model.cover.hit("policy_switch_repaired");
    } else {
      kept.push_back(racer);
    }
    expected_repairs = std::max(expected_repairs, bench.apb_read(reg::kRepairCount));
  }
  // Words left to ECC under UE_ONLY may be repaired once the policy allows
  // it, so they are counted and not checked.
  expect(count_mapped(bench, repaired) == int(repaired.size()), "a repair made before a policy switch was undone");
  metric("policy_switch_left_words_repaired_later", count_mapped(bench, kept));
  bench.set_march(false, 16);
  bench.read_back(repaired);
  bench.read_back(kept);
}

// Detect-only switched on and off while reads of corrected words and
// partial writes of clean words are in flight. Each beat follows one mode or
// the other, and the scrub may clean a corrected word at any time.
void test_detect_only_switch(Bench& bench) {
  bench.power_up();
  bench.wait_init_done(8000);
  bench.set_march(false, 16);
  bench.set_scrub(true, true, 16);
  std::vector<uint32_t> corrected;
  std::vector<uint32_t> clean;
  for (int index = 0; index < 16; ++index) corrected.push_back(word_index(index % kBanks, 700 + index));
  for (int index = 0; index < 32; ++index) clean.push_back(word_index(index % kBanks, 900 + index));
  TrafficMix writes;
  writes.write_pct   = 100;
  writes.max_beats   = 1;
  writes.partial_pct = 60;
  writes.hot_words   = clean;
  TrafficMix reads;
  reads.write_pct = 0;
  reads.max_beats = 2;
  reads.hot_words = corrected;
  reads.hot_words.insert(reads.hot_words.end(), clean.begin(), clean.end());

  uint64_t switches = 0;
  for (int phase = 0; phase < 10; ++phase) {
    for (uint32_t word : corrected) bench.submit(bench.make_write(bench.address_of(word), {bench.random()}, {0xFF}));
    bench.drain();
    for (uint32_t word : corrected) flip(bench, word, int(bench.random_below(72)));
    int64_t end    = bench.cycle + 300;
    int64_t toggle = bench.cycle + 50 + int64_t(bench.random_below(200));
    while (bench.cycle < end) {
      while (bench.axi.reads_pending() < 6) {
        auto txn = bench.random_txn(reads);
        // a burst may run from the corrected words into the clean ones
        bench.submit(txn);
      }
      while (bench.axi.writes_pending() < 4) bench.submit(bench.random_txn(writes));
      if (bench.cycle >= toggle && toggle > 0) {
        bench.set_detect_only(phase % 2 == 0);
        toggle = -1;
        ++switches;
      }
      bench.tick();
    }
    bench.drain();
  }
  bench.set_detect_only(false);
  bench.read_back(clean);
  bench.read_back(corrected);
  metric("detect_only_switches", double(switches));
  metric("detect_only_read_beats", double(bench.model.checked_beats));
}

// Clearing PATROL_EN lets the slot in flight finish and starts no other.
// Clearing DEMAND_EN queues no further word, and the words already queued
// are still served.
void test_scrub_off(Bench& bench) {
  quiet_start(bench, true, true, 16);
  ArrayLog log(bench, true);
  bench.ticks(16 * 40);
  bench.set_scrub(false, true, 16);
  int64_t off = bench.cycle;
  bench.ticks(2000);
  // a slot that started in the access phase reads a few cycles later
  auto reads = patrol_reads(log);
  int  late  = 0;
  for (const auto& read : reads) late += read.cycle >= off ? 1 : 0;
  expect(!reads.empty() && late <= 1 && reads.back().cycle <= off + 4,
         std::to_string(late) + " patrol reads, the last at cycle " + std::to_string(reads.back().cycle) +
             ", after PATROL_EN was cleared at " + std::to_string(off));
  uint32_t last_word = reads.back().word;

  // queued words are served after DEMAND_EN is cleared
  ArrayLog all(bench);
  std::vector<uint32_t> words;
  std::vector<uint64_t> data;
  for (uint32_t index = 0; index < 4; ++index) {
    words.push_back(word_index(int(index), 1600));
    data.push_back(bench.random());
    write_settled(bench, words.back(), data.back());
    flip(bench, words.back(), int(bench.random_below(72)));
  }
  for (uint32_t word : words) bench.submit(bench.make_read(bench.address_of(word)));
  bench.drain();
  bench.set_scrub(false, false, 16);
  bench.ticks(300);
  for (size_t index = 0; index < words.size(); ++index) {
    expect(cells_of(bench, words[index]) == hsiao::encode(data[index]),
           where_of(words[index]) + " queued before DEMAND_EN was cleared but not written back");
  }
  expect_count(bench, reg::kDemandDropCount, 0, "DEMAND_DROP_COUNT");
  expect_count(bench, reg::kScrubCeCount, 4, "SCRUB_CE_COUNT");

  // nothing queued now, and nothing counted as dropped
  bench.model.set_scrub(false);
  uint32_t word = word_index(5, 1700);
  write_settled(bench, word, bench.random());
  flip(bench, word, int(bench.random_below(72)));
  Code72 start = cells_of(bench, word);
  size_t mark  = all.mark();
  read_word(bench, word);
  bench.ticks(400);
  expect(all.writes(word, mark).empty() && cells_of(bench, word) == start,
         "word written back with both scrub sources off");
  expect_count(bench, reg::kDemandDropCount, 0, "DEMAND_DROP_COUNT with DEMAND_EN clear");

  // the patrol comes back
  size_t resume = log.mark();
  bench.set_scrub(true, false, 16);
  bench.model.set_scrub(true);
  bench.ticks(16 * 20);
  auto again = patrol_reads(log, resume);
  expect(again.size() >= 15, "patrol did not resume");
  metric("patrol_resume_word_after_last", double(int64_t(again.front().word) - int64_t(last_word)));
  check_walk(again, 0, 16, true, "patrol resumed");
}

// March interval from 256 to 16 and then ENABLE cleared, with the elements
// spotted in the array as a read followed two cycles later by a write of
// the same row.
void test_march_change(Bench& bench) {
  quiet_start(bench, false, false);
  ArrayLog log(bench);
  bench.set_march(true, 256);
  bench.ticks(256 * 12);
  bench.set_march(true, 16);
  int64_t fast = bench.cycle;
  expect_count(bench, reg::kMarchCtrl, (16u << 8) | 1u, "MARCH_CTRL");
  bench.ticks(16 * 60);
  bench.set_march(false, 16);
  int64_t off = bench.cycle;
  bench.ticks(1000);

  std::vector<int64_t> starts;
  std::map<std::pair<int, int>, int64_t> last_read;
  for (const auto& access : log.accesses) {
    if (access.row >= kHomeRows) continue;
    auto key = std::make_pair(access.bank, access.row);
    if (!access.write) {
      last_read[key] = access.cycle;
    } else if (last_read.count(key) && access.cycle - last_read[key] == 2) {
      starts.push_back(last_read[key]);
    }
  }
  std::sort(starts.begin(), starts.end());
  starts.erase(std::unique(starts.begin(), starts.end()), starts.end());
  int slow = 0;
  int quick = 0;
  for (size_t index = 1; index < starts.size(); ++index) {
    int64_t gap = starts[index] - starts[index - 1];
    if (starts[index] < fast) {
      expect(gap == 256, "elements " + std::to_string(gap) + " cycles apart at interval 256");
      ++slow;
    } else if (starts[index - 1] > fast + 256) {
      expect(gap == 16, "elements " + std::to_string(gap) + " cycles apart at interval 16");
      ++quick;
    }
  }
  expect(slow >= 8 && quick >= 30, std::to_string(slow) + " and " + std::to_string(quick) +
                                       " element gaps seen at the two intervals");
  expect(!starts.empty() && starts.back() <= off, "element started at cycle " + std::to_string(starts.back()) +
                                                      " after ENABLE was cleared at " + std::to_string(off));
  uint32_t passes = bench.apb_read(reg::kMarchStatus) >> HF_BISR_MARCH_STATUS_PASSES_SHIFT;
  expect(passes == 0, "MARCH_STATUS.PASS_COUNT " + std::to_string(passes));
}

// Scrub interval changes while host traffic runs on the upper rows. The
// patrol keeps its order, and its pace follows each interval.
void test_scrub_interval(Bench& bench) {
  quiet_start(bench, true, false, 16);
  bench.axi.record = false;
  ArrayLog log(bench, true);
  TrafficMix mix = upper_mix(bench);
  const uint32_t intervals[] = {16, 64, 5, 24};
  for (uint32_t interval : intervals) {
    bench.set_scrub(true, false, interval);
    int64_t changed = bench.cycle;
    size_t  mark    = log.mark();
    uint32_t pace   = std::max(interval, 16u);
    upper_traffic(bench, mix, int64_t(pace) * 120);
    std::vector<PatrolRead> patrol;
    for (const auto& read : patrol_reads(log, mark, 1024)) patrol.push_back(read);
    check_walk(patrol, changed + 2 * pace, pace, false, "interval " + std::to_string(interval) + " in traffic");
  }
  bench.drain();
}

// A shorter interval makes a waiting slot due at once, the interval in
// force counts from the previous slot start, and a patrol set again waits a
// whole interval and resumes at the word after the last one served. Every
// figure is taken against the offset from due to array read measured on the
// first slot.
void test_interval_change(Bench& bench) {
  quiet_start(bench, false, false, 1024);
  ArrayLog log(bench, true);
  auto wait_reads = [&](size_t count, int64_t limit, const std::string& what) {
    wait_for(bench, [&]() { return patrol_reads(log).size() >= count; }, limit, what);
  };

  // first slot at interval 1,024
  bench.set_scrub(true, false, 1024);
  int64_t enabled = bench.cycle;
  wait_reads(1, 1024 + 200, "first patrol read at interval 1,024");
  auto reads = patrol_reads(log);
  expect(reads[0].word == 0, "first patrol slot served word " + std::to_string(reads[0].word));
  int64_t offset = reads[0].cycle - enabled - 1024;
  metric("interval_change_read_offset_cycles", double(offset));
  expect(offset >= 0 && offset < 16, "first patrol read " + std::to_string(offset) +
                                         " cycles from its due time at interval 1,024");

  // cut to 16 while the next slot waits
  while (bench.cycle < reads[0].cycle + 400) bench.tick();
  expect(patrol_reads(log).size() == 1, "patrol read within 400 cycles at interval 1,024");
  size_t mark = log.mark();
  bench.set_scrub(true, false, 16);
  int64_t shortened = bench.cycle;
  wait_reads(2, 64, "patrol read after INTERVAL was cut to 16");
  reads = patrol_reads(log);
  int64_t wait = reads[1].cycle - shortened;
  metric("interval_change_due_at_once_cycles", double(wait));
  expect(reads[1].word == 1, "slot after the cut served word " + std::to_string(reads[1].word));
  expect(wait <= offset + 2, "waiting slot read " + std::to_string(wait) + " cycles after INTERVAL 16 was "
                             "written, a due slot reads " + std::to_string(offset) + " cycles after it is due");
  wait_reads(8, 16 * 10, "patrol reads at interval 16");
  check_walk(patrol_reads(log, mark), 0, 16, true, "interval 16 after the cut");

  // 1,024 and then 64 written between two slots: 64 from the last start
  size_t count = patrol_reads(log).size();
  wait_reads(count + 1, 32, "patrol read before the interval changes");
  int64_t last_read = patrol_reads(log).back().cycle;
  bench.set_scrub(true, false, 1024);
  while (bench.cycle < last_read + 30) bench.tick();
  expect(patrol_reads(log).size() == count + 1, "patrol read at interval 16 after 1,024 was written");
  bench.set_scrub(true, false, 64);
  wait_reads(count + 2, 200, "patrol read after INTERVAL 64 was written");
  int64_t spacing = patrol_reads(log).back().cycle - last_read;
  expect(spacing == 64, "patrol reads " + std::to_string(spacing) + " cycles apart after INTERVAL went to "
                        "1,024 and to 64 between them, expected 64 from the previous slot");

  // cleared and set again
  wait_reads(count + 4, 200, "patrol reads at interval 64");
  bench.set_scrub(false, false, 64);
  int64_t cleared = bench.cycle;
  bench.ticks(600);
  reads = patrol_reads(log);
  expect(reads.back().cycle <= cleared + offset + 2,
         "patrol read " + std::to_string(reads.back().cycle - cleared) + " cycles after PATROL_EN was cleared");
  uint32_t last_word = reads.back().word;
  mark = log.mark();
  bench.set_scrub(true, false, 64);
  int64_t resumed = bench.cycle;
  wait_reads(reads.size() + 6, 64 * 8, "patrol reads after PATROL_EN was set again");
  auto again = patrol_reads(log, mark);
  metric("interval_change_resume_cycles", double(again[0].cycle - resumed));
  expect(again[0].word == (last_word + 1) % kWords, "patrol resumed at word " + std::to_string(again[0].word) +
                                                         ", the last word served was " + std::to_string(last_word));
  expect(again[0].cycle - resumed - 64 == offset,
         "first patrol read " + std::to_string(again[0].cycle - resumed) + " cycles after PATROL_EN was set "
         "again at interval 64, expected " + std::to_string(64 + offset));
  check_walk(again, 0, 64, true, "interval 64 after PATROL_EN was set again");
}

// A word with one stuck cell is left in place, under UE_ONLY on even seeds
// and on odd seeds under SPARE_WHILE_LAST with its bank's CAM full. It is
// read every 50 cycles, so each read queues a demand slot whose verify read
// recurs. Left to ECC, the word is owed a new diagnostic pair for every
// recurring error. Meanwhile the patrol must keep its pace and write back
// the soft flips placed ahead of it, and the pass elements must keep
// coming. The March runs slower than the patrol, so the patrol reaches every
// flipped word first.
void test_demand_stuck_bit(Bench& bench) {
  constexpr int64_t  kWindow        = 40000;
  constexpr int64_t  kReadGap       = 50;
  constexpr uint32_t kPatrol        = 64;
  constexpr uint32_t kMarchInterval = 64;
  quiet_start(bench, false, true, kPatrol);
  bool cam_full = bench.seed % 2 == 1;
  uint32_t stuck = word_index(3, 3000);
  if (cam_full) {
    std::vector<uint32_t> fill;
    for (int index = 0; index < 64; ++index) fill.push_back(word_index(3, 500 + 3 * index));
    allocate(bench, fill, true);
    CamEntry pointers = read_cam_entry(bench, 3, 0);
    expect(pointers.rc2f > pointers.rc1f, "CAM not full after 64 multi-fault allocations");
  } else {
    bench.apb_write(reg::kRepairCtrl, HF_BISR_POLICY_UE_ONLY);
  }
  uint32_t repairs = bench.apb_read(reg::kRepairCount);

  uint64_t stuck_data = bench.random();
  write_settled(bench, stuck, stuck_data);
  stick_opposite(bench, stuck, int(bench.random_below(72)));
  bench.model.touch(stuck);

  std::map<uint32_t, uint64_t> flipped;
  uint32_t last_flipped = uint32_t(kWindow / kPatrol) - 40;
  for (uint32_t word = 40; word < last_flipped; word += 7) {
    flipped[word] = bench.random();
    write_settled(bench, word, flipped[word]);
  }
  for (const auto& item : flipped) flip(bench, item.first, int(bench.random_below(72)));
  pop_log(bench);

  // the window
  ArrayLog log(bench);
  bench.set_scrub(true, true, kPatrol);
  bench.set_march(true, kMarchInterval);
  int64_t start      = bench.cycle;
  int64_t end        = start + kWindow;
  int64_t next_read  = start;
  int     host_reads = 0;
  while (bench.cycle < end) {
    if (bench.cycle >= next_read) {
      bench.submit(bench.make_read(bench.address_of(stuck), 0, 3, BurstIncr, uint32_t(bench.random_below(16))));
      next_read += kReadGap;
      ++host_reads;
    }
    bench.tick();
  }
  bench.set_march(false, kMarchInterval);
  bench.drain();

  // Element starts: a read followed two cycles later by a write of the row
  // with the odd or the even bits inverted, one bit of slack for the stuck
  // cell. The reads of an element are its own, through slot 9.
  const Code72 odd  = {0xAAAAAAAAAAAAAAAAULL, 0xAA};
  const Code72 even = {0x5555555555555555ULL, 0x55};
  struct Element {
    int64_t  cycle  = 0;
    uint32_t word   = 0;
    bool     second = false;
  };
  std::vector<Element> elements;
  std::map<uint32_t, Access> last_read;
  std::map<uint32_t, std::vector<int64_t>> element_rows;
  int     stuck_backs = 0;
  int64_t stuck_write = -1000;
  for (const auto& access : log.accesses) {
    if (access.row >= kHomeRows) continue;
    uint32_t word = word_index(access.bank, access.row);
    if (!access.write) {
      last_read[word] = access;
      continue;
    }
    // a demand write-back, not the restore of a diagnostic element
    if (word == stuck) {
      if (access.value == hsiao::encode(stuck_data) && access.cycle - stuck_write > 8) ++stuck_backs;
      stuck_write = access.cycle;
      continue;
    }
    auto found = last_read.find(word);
    if (found == last_read.end() || access.cycle - found->second.cycle != 2) continue;
    Code72 base = found->second.value;
    if (popcount(access.value ^ base ^ odd) <= 1) elements.push_back({found->second.cycle, word, false});
    if (popcount(access.value ^ base ^ even) <= 1) elements.push_back({found->second.cycle, word, true});
    element_rows[word].push_back(found->second.cycle);
  }

  // Patrol slot reads: the first read of a row in 16 cycles that belongs to
  // no element, off the stuck word, which the host and the demand slots read.
  std::vector<PatrolRead> patrol;
  std::map<uint32_t, int64_t> last_access;
  for (const auto& access : log.accesses) {
    if (access.row >= kHomeRows) continue;
    uint32_t word = word_index(access.bank, access.row);
    int64_t  previous = last_access.count(word) ? last_access[word] : -1000;
    last_access[word] = access.cycle;
    if (access.write || word == stuck || access.cycle - previous < 16) continue;
    bool in_element = false;
    for (int64_t begin : element_rows[word]) in_element |= access.cycle >= begin && access.cycle <= begin + 9;
    if (!in_element) patrol.push_back({access.cycle, word});
  }
  metric("demand_stuck_bit_host_reads", host_reads);
  metric("demand_stuck_bit_patrol_slots", double(patrol.size()));
  uint32_t reports = bench.apb_read(reg::kMarchFailCount);
  metric("demand_stuck_bit_stuck_write_backs", stuck_backs);
  metric("demand_stuck_bit_element_reports", reports);
  expect(!patrol.empty() && patrol.front().cycle <= start + 2 * kPatrol + 16,
         "no patrol read within two intervals of PATROL_EN");
  expect(patrol.back().cycle >= end - 2 * kPatrol,
         "last patrol read " + std::to_string(end - patrol.back().cycle) + " cycles before the window closed");
  check_walk(patrol, 0, kPatrol, false, "patrol beside a recurring demand word");
  if (patrol.size() > 1) {
    metric("demand_stuck_bit_patrol_spacing_cycles",
           double(patrol.back().cycle - patrol.front().cycle) / double(patrol.size() - 1));
  }
  expect(stuck_backs >= 10, "only " + std::to_string(stuck_backs) + " demand write-backs of the stuck word in " +
                                std::to_string(host_reads) + " corrected reads");

  // every soft flip written back by its patrol slot
  std::map<uint32_t, int64_t> patrol_of;
  for (const auto& read : patrol) patrol_of.emplace(read.word, read.cycle);
  int written_back = 0;
  for (const auto& item : flipped) {
    auto slot = patrol_of.find(item.first);
    expect(slot != patrol_of.end(), "no patrol slot on flipped " + where_of(item.first));
    bool found = false;
    for (const auto& access : log.writes(item.first)) {
      found |= access.cycle > slot->second && access.cycle <= slot->second + 16 &&
               access.value == hsiao::encode(item.second);
    }
    expect(found, "patrol slot at cycle " + std::to_string(slot->second) + " did not write back the flip of " +
                      where_of(item.first));
    expect(cells_of(bench, item.first) == hsiao::encode(item.second), where_of(item.first) + " not clean");
    ++written_back;
  }
  expect_count(bench, reg::kScrubCeCount, uint32_t(written_back), "SCRUB_CE_COUNT");
  expect_count(bench, reg::kScrubUeCount, 0, "SCRUB_UE_COUNT");
  expect_count(bench, reg::kDemandDropCount, 0, "DEMAND_DROP_COUNT with one corrected word");

  // pass elements in word order, none held back for long
  expect(elements.size() >= 4, std::to_string(elements.size()) + " pass elements in the window");
  int64_t worst_gap = 0;
  for (size_t index = 1; index < elements.size(); ++index) {
    const Element& before = elements[index - 1];
    const Element& now    = elements[index];
    bool in_order = before.second ? !now.second && now.word == (before.word + 1) % kWords
                                  : now.second && now.word == before.word;
    expect(in_order, "pass element " + std::to_string(int(now.second)) + " of word " + std::to_string(now.word) +
                         " after element " + std::to_string(int(before.second)) + " of word " +
                         std::to_string(before.word));
    worst_gap = std::max(worst_gap, now.cycle - before.cycle);
  }
  metric("demand_stuck_bit_element_gap_cycles", double(worst_gap));
  expect(worst_gap <= 2 * int64_t(kMarchInterval) && elements.back().cycle >= end - 2 * int64_t(kMarchInterval),
         "pass elements stalled: longest gap " + std::to_string(worst_gap) + " cycles, last start " +
             std::to_string(end - elements.back().cycle) + " cycles before the window closed");

  // A recurring error starts a pair unless one is under way, and a pair
  // takes far less than the 50 cycles between reads. A pair fails on the
  // stuck cell and counts once.
  if (cam_full) {
    expect(reports >= uint32_t(stuck_backs) / 2,
           std::to_string(reports) + " pair reports for " + std::to_string(stuck_backs) +
               " recurring errors of a word left to ECC");
  } else {
    expect(reports >= 1, "no diagnostic pair on the recurring word");
  }
  expect_count(bench, reg::kRepairCount, repairs, "REPAIR_COUNT after the window");
  expect(mapped_entry_of(bench, stuck) < 0, "stuck word moved to a spare");
  bench.check_counts("after the window");
  std::vector<uint32_t> words = {stuck};
  for (const auto& item : flipped) words.push_back(item.first);
  bench.read_back(words);
}

// ============================================================================
// Throughput
// ============================================================================

// Uniform random full-word traffic with the patrol and the March at their
// reset settings.
void test_scrub_throughput(Bench& bench) {
  bench.power_up();
  bench.wait_init_done(8000);
  bench.axi.pacing = AxiPacing{};
  expect_count(bench, reg::kScrubCtrl, reg::kScrubCtrlReset, "SCRUB_CTRL");
  expect_count(bench, reg::kMarchCtrl, reg::kMarchCtrlReset, "MARCH_CTRL");
  double worst = 2.0;
  for (int kind = 0; kind < 2; ++kind) {
    TrafficMix reads;
    reads.max_beats = kind == 0 ? 1 : 16;
    reads.write_pct = 0;
    TrafficMix writes = reads;
    writes.write_pct  = 100;
    BeatRates rates = measure_beat_rates(bench, reads, writes, true, true, 500, 20000);
    double    rate  = rates.read + rates.write;
    metric(std::string("throughput_scrub_") + (kind == 0 ? "single" : "burst") + "_beats_per_cycle", rate);
    worst = std::min(worst, rate);
  }
  uint32_t failures = bench.apb_read(reg::kMarchFailCount);
  expect(failures == 0, std::to_string(failures) + " element reports without any fault");
  expect(worst >= 0.9, "full-word traffic with the March and the patrol at reset settings: " +
                           std::to_string(worst) + " beats per cycle");
}

// ============================================================================
// Test table
// ============================================================================

const NamedCase kCases[] = {
    {"scrub_flip_during_rmw",      200000, test_flip_during_rmw},
    {"scrub_rmw_race",             100000, test_rmw_race},
    {"scrub_patrol_order",         600000, test_patrol_order},
    {"scrub_demand_queue",         100000, test_demand_queue},
    {"scrub_writeback",            100000, test_writeback},
    {"scrub_recur",                100000, test_recur},
    {"scrub_ue",                   100000, test_scrub_ue},
    {"scrub_known_pair",           200000, test_known_pair},
    {"scrub_mapped_word",          100000, test_mapped_word},
    {"scrub_locked_word",          200000, test_locked_word},
    {"log_ue_in_ce_flood",         100000, test_ue_in_ce_flood},
    {"log_boot_stuck_column",      800000, test_boot_stuck_column_log},
    {"log_cam_full_unrepaired",    200000, test_cam_full_unrepaired_log},
    {"irq_sources",                100000, test_irq_sources},
    {"irq_deferred",               100000, test_irq_deferred},
    {"errlog_overflow",            100000, test_errlog_overflow},
    {"save_restore",               200000, test_save_restore},
    {"reset_mid_scrub",            200000, test_reset_mid_scrub},
    {"mode_policy_switch",         200000, test_policy_switch},
    {"mode_detect_only_switch",    100000, test_detect_only_switch},
    {"mode_scrub_off",             100000, test_scrub_off},
    {"mode_march_change",          100000, test_march_change},
    {"mode_scrub_interval",        100000, test_scrub_interval},
    {"scrub_interval_change",      100000, test_interval_change},
    {"scrub_demand_stuck_bit",     200000, test_demand_stuck_bit},
    {"scrub_throughput",           100000, test_scrub_throughput},
};

}  // namespace

bool scrub_test(const std::string& name, Bench& bench, int& status) {
  return run_named_case(kCases, name, bench, status);
}
