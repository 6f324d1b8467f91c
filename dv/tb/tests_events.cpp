// ----------------------------------------------------------------------------
// tests_events.cpp : event queue, handover and flagged-word tests
// ----------------------------------------------------------------------------

#include "tests_events.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"

namespace {

// ============================================================================
// Figures of the interface specification
// ============================================================================

constexpr int64_t kRepairBound  = 256;     // section 8.1
constexpr int64_t kHoldOffShort = 65536;   // section 8.2, shortest hold-off
constexpr int64_t kHoldOffLong  = 131072;  // section 8.2, longest hold-off

// The flag is set when diagnosis takes the pair's last report: the close two
// cycles after the last access, an intake wait of 48 cycles at most (above
// the bound of section 8.2) and the two stages of the diagnosis CAM.
constexpr int64_t kFlagAfterPair = 2 + 48 + 4;

// A read's event reaches the diagnosis CAM within its way to the head of the
// bank queue, the same intake wait and the two CAM stages.
constexpr int64_t kEventAfterRead = 3 + 48 + 4;

// ============================================================================
// Common steps
// ============================================================================

std::string word_name(uint32_t word) {
  return "bank " + std::to_string(RefModel::bank_of(word)) + " row " + std::to_string(RefModel::row_of(word));
}

// Reset with the March off and the scrub set before the sweep ends.
void quiet_start(Bench& bench, bool demand) {
  bench.power_up();
  bench.ticks(2);
  bench.apb_write(reg::kMarchCtrl, 0);
  bench.apb_write(reg::kScrubCtrl, (1024u << HF_BISR_SCRUB_CTRL_INTERVAL_SHIFT) |
                                       (demand ? HF_BISR_SCRUB_CTRL_DEMAND_EN_MASK : 0u));
  bench.model.set_scrub(demand);
  bench.wait_init_done(8000);
  bench.set_march(false, 16);
  bench.axi.record = true;
}

Code72 cells_of(Bench& bench, uint32_t word) {
  return bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word));
}

// Two stuck cells that oppose the stored data, so the word reads
// uncorrectable, with a syndrome other than avoid when one is given.
// A stuck cell in a word the repair loop may change
void stick_touched(Bench& bench, uint32_t word, int bit, bool value) {
  stick(bench, word, bit, value);
  bench.model.touch(word);
}

std::pair<int, int> stick_two(Bench& bench, uint32_t word, int avoid_syndrome = -1) {
  Code72 cells = cells_of(bench, word);
  int    first = 0;
  int    second = 1;
  for (int attempt = 0; attempt < 1000; ++attempt) {
    first  = int(bench.random_below(72));
    second = (first + 1 + int(bench.random_below(71))) % 72;
    if (int(hsiao::column(first) ^ hsiao::column(second)) != avoid_syndrome) break;
  }
  stick_touched(bench, word, first, !cells.bit(first));
  stick_touched(bench, word, second, !cells.bit(second));
  return {std::min(first, second), std::max(first, second)};
}

// Words whose every read is uncorrectable from two soft flips, which no
// element can prove, so their pairs find nothing and they stay flagged.
std::vector<uint32_t> soft_ue_words(Bench& bench, const std::vector<int>& banks, int first_row, int per_bank) {
  std::vector<uint32_t> words;
  for (int bank : banks) {
    for (int index = 0; index < per_bank; ++index) {
      uint32_t word = word_index(bank, first_row + 5 * index);
      write_word(bench, word, bench.random());
      words.push_back(word);
    }
  }
  bench.drain();
  bench.ticks(8);
  for (uint32_t word : words) {
    int bit = int(bench.random_below(71));
    flip(bench, word, bit);
    flip(bench, word, bit + 1);
  }
  return words;
}

// Reads each word once and waits until its pair has run, so that the word is
// flagged and its later reads ask for no pair within the hold-off.
void flag_words(Bench& bench, const std::vector<uint32_t>& words) {
  for (uint32_t word : words) bench.submit(bench.make_read(bench.address_of(word)));
  bench.drain();
  bench.ticks(200 + 60 * int64_t(words.size()));
}

uint32_t diag_last_value(uint32_t word, int count, int klass) {
  return (uint32_t(RefModel::bank_of(word)) << HF_BISR_DIAG_LAST_BANK_SHIFT) |
         (uint32_t(RefModel::row_of(word)) << HF_BISR_DIAG_LAST_ROW_SHIFT) |
         (uint32_t(count) << HF_BISR_DIAG_LAST_COUNT_SHIFT) | (uint32_t(klass) << HF_BISR_DIAG_LAST_CLASS_SHIFT);
}

// The word is served from a spare entry marked multi-fault
bool mapped_multi(Bench& bench, uint32_t word) {
  for (const auto& entry : read_cam_table(bench, RefModel::bank_of(word))) {
    if (entry.state == HF_BISR_REMAP_STATE_VALID && entry.row == uint32_t(RefModel::row_of(word))) {
      return entry.multi;
    }
  }
  return false;
}

// ============================================================================
// Three uncorrectable rows of one bank in three cycles
// ============================================================================

// Pops the records held with two reads each, fast enough to keep a burst
// of events from filling the log.
void pop_records(Bench& bench, std::vector<Record>& records) {
  uint32_t level = log_level(bench);
  for (uint32_t index = 0; index < level; ++index) {
    uint32_t data0 = bench.apb_read(reg::kErrlogData0);
    uint32_t data1 = bench.apb_read(reg::kErrlogData1);
    records.push_back(decode_record(data0, data1));
  }
}

// Uncorrectable reads of flagged words in the other banks, a read and a
// partial write of each, keep the diagnosis intake busy, so that the event
// of the first of three two-fault rows read in three consecutive cycles
// waits at the head of its bank's queue while the second joins it. The
// third then finds two uncorrectable rows queued and is handed to the
// demand scrub (interface specification, section 8.2). A try in which the
// intake took the first event at once is repeated on three new rows, and
// every row of every try must be diagnosed and repaired, each with one
// HOST_UE record of its own read. With demand_full, partial writes to words
// with one soft flip in bank 0 keep the demand queue full of corrected
// words, and the uncorrectable word must pass corrected words that were
// queued before it. With rewrite, the host writes the third row in full
// right after its read, with data that matches both stuck cells, so a slot
// that reads the row after the write finds it clean. The slot must still
// report the host read, and the pair must prove both cells.
void three_rows(Bench& bench, bool demand_full, bool rewrite = false) {
  const int bank = 2;
  quiet_start(bench, demand_full);
  std::vector<int> flood_banks = {1, 3, 4, 5, 6, 7};
  if (!demand_full) flood_banks.push_back(0);
  auto flood_words = soft_ue_words(bench, flood_banks, 1200, 1);
  flag_words(bench, flood_words);

  // words for the corrected stream, in bank 0
  std::vector<uint32_t> corrected_words;
  if (demand_full) {
    for (int index = 0; index < 240; ++index) {
      uint32_t word = word_index(0, 2000 + index);
      write_word(bench, word, bench.random());
      corrected_words.push_back(word);
    }
    bench.drain();
  }
  size_t next_corrected = 0;

  pop_log(bench);
  for (uint32_t address : {reg::kEventDropCount, reg::kDemandDropCount, reg::kScrubUeCount, reg::kErrlogDropCount}) {
    bench.apb_write(address, 0);
  }

  int64_t handed_latency = -1;
  int     passed_words   = 0;
  int64_t rewrite_latency = -1;
  bool    done           = false;
  int     row            = 300;
  for (int attempt = 0; attempt < 12 && !done; ++attempt, row += 40) {
    std::vector<uint32_t> words;
    std::vector<uint64_t> data;
    std::vector<uint8_t>  syndromes;
    std::vector<std::pair<int, int>> stuck;
    for (int index = 0; index < 3; ++index) {
      uint32_t word = word_index(bank, row + 7 * index);
      words.push_back(word);
      data.push_back(bench.random());
      write_word(bench, word, data.back());
    }
    bench.drain();
    bench.ticks(20);
    for (uint32_t word : words) {
      stuck.push_back(stick_two(bench, word));
      syndromes.push_back(hsiao::syndrome(cells_of(bench, word)));
    }

    // data for the third row that the stuck cells cannot spoil
    uint64_t rewrite_data = 0;
    if (rewrite) {
      Code72 cells = cells_of(bench, words[2]);
      do {
        rewrite_data = bench.random();
      } while (hsiao::encode(rewrite_data).bit(stuck[2].first) != cells.bit(stuck[2].first) ||
               hsiao::encode(rewrite_data).bit(stuck[2].second) != cells.bit(stuck[2].second));
    }
    std::vector<uint32_t> flips;
    if (demand_full) {
      for (int index = 0; index < 20; ++index) {
        uint32_t word = corrected_words[next_corrected++ % corrected_words.size()];
        flip(bench, word, int(bench.random_below(72)));
        flips.push_back(word);
      }
    }
    uint32_t repairs  = bench.apb_read(reg::kRepairCount);
    uint32_t scrub_ue = bench.apb_read(reg::kScrubUeCount);
    uint32_t drops    = bench.apb_read(reg::kDemandDropCount);
    std::vector<Record> records;
    ArrayLog log(bench);

    // Partial writes of the flood words, between those of the corrected
    // stream, then a read of every flood word and the three reads right
    // behind them. Each try starts the reads a little later, so that some
    // try meets the intake busy when the first row's event reaches the head.
    const size_t lead = demand_full ? 4 : 0;
    for (size_t index = 0; index < std::max(flips.size(), flood_words.size() + lead); ++index) {
      if (index < flips.size()) {
        bench.submit(bench.make_write(bench.address_of(flips[index]), {bench.random()},
                                      {uint8_t(1u << bench.random_below(8))}, 3, BurstIncr, 5));
      }
      if (index >= lead && index - lead < flood_words.size()) {
        bench.submit(bench.make_write(bench.address_of(flood_words[index - lead]), {bench.random()},
                                      {uint8_t(1u << bench.random_below(8))}, 3, BurstIncr, 6));
      }
    }
    bench.ticks(demand_full ? 4 + 2 * attempt : attempt);
    for (uint32_t word : flood_words) bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 4));
    std::vector<TxnPtr> probes;
    for (uint32_t word : words) {
      probes.push_back(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 9));
      bench.submit(probes.back());
    }
    TxnPtr rewrite_txn;
    if (rewrite) {
      wait_for(bench, [&]() { return !log.reads(words[2]).empty(); }, 400, "the read of the third row");
      rewrite_txn = bench.make_write(bench.address_of(words[2]), {rewrite_data}, {0xFF}, 3, BurstIncr, 7);
      bench.submit(rewrite_txn);
    }
    wait_for(bench, [&]() { return probes.back()->beats_done > 0; }, 400, "the three reads");

    // the three array reads in consecutive cycles
    std::vector<int64_t> found;
    for (uint32_t word : words) {
      auto reads = log.reads(word);
      expect(!reads.empty(), "no array read of " + word_name(word));
      found.push_back(reads.front().cycle);
    }
    expect(found[1] == found[0] + 1 && found[2] == found[1] + 1,
           "array reads of the three rows at cycles " + std::to_string(found[0]) + ", " + std::to_string(found[1]) +
               " and " + std::to_string(found[2]) + ", not consecutive");
    for (const auto& probe : probes) expect(probe->beat_resp.at(0) == RespSlvErr, "two-fault read answered OKAY");

    int64_t start = bench.cycle;
    while (bench.apb_read(reg::kRepairCount) < repairs + 3) {
      expect(bench.cycle - start < 6000, "the three rows not repaired within 6000 cycles");
      pop_records(bench, records);
    }
    bench.drain();
    bench.ticks(100);
    pop_records(bench, records);
    if (bench.verbose) std::printf("records of try %d:%s\n", attempt, listing(records).c_str());

    // every row diagnosed: its finding reached diagnosis and it was repaired
    uint32_t handed = bench.apb_read(reg::kScrubUeCount) - scrub_ue;
    expect(handed <= 1, std::to_string(handed) + " scrub reads found uncorrectable in one try");
    // A handed-over row whose slot read follows the rewrite: the first read
    // of the row after the write's array write has no element write two
    // cycles later, as a pair's first read would.
    bool rewrite_case = false;
    if (rewrite) {
      expect(rewrite_txn->resp_cycle >= 0, "full write of the third row not answered");
      int64_t written = -1;
      for (const auto& access : log.writes(words[2])) {
        if (access.value == hsiao::encode(rewrite_data)) {
          written = access.cycle;
          break;
        }
      }
      expect(written >= 0, "full write of the third row never reached the array");
      for (const auto& access : log.of_word(words[2])) {
        if (access.write || access.cycle <= written) continue;
        bool element = false;
        for (const auto& next : log.writes(words[2])) element |= next.cycle == access.cycle + 2;
        rewrite_case = !element && hsiao::decode(access.value).klass != EccClass::Uncorrectable;
        std::printf("try %d: third row read at %lld, written at %lld, next read at %lld%s\n", attempt,
                    static_cast<long long>(found[2]), static_cast<long long>(written),
                    static_cast<long long>(access.cycle), element ? " by a pair" : "");
        break;
      }
      data[2] = rewrite_data;
    }

    for (size_t index = 0; index < words.size(); ++index) {
      uint32_t word     = words[index];
      int      wbank    = RefModel::bank_of(word);
      int      wrow     = RefModel::row_of(word);
      auto     host     = records_of(records, HF_BISR_LOG_HOST_UE, wbank, wrow);
      auto     scrub    = records_of(records, HF_BISR_LOG_SCRUB_UE, wbank, wrow);
      bool     by_scrub = index == 2 && (handed == 1 || rewrite_case);
      expect(host.size() == 1 && host[0].syndrome == syndromes[index] && scrub.empty(),
             "row " + std::to_string(index) + ": one HOST_UE record with syndrome " + hex32(syndromes[index]) +
                 " and no SCRUB_UE record expected:" + listing(records));
      expect(records_of(records, HF_BISR_LOG_REPAIRED, wbank, wrow).size() == 1,
             word_name(word) + " has no REPAIRED record:" + listing(records));
      expect(mapped_multi(bench, word), word_name(word) + " not mapped as a multi-fault word");
      const Access* served = log.spare_write(bank, {data[index]});
      expect(served != nullptr, word_name(word) + " never written to a spare");
      int64_t latency = served->cycle - found[index];
      if (by_scrub) handed_latency = latency;
      if (index == 2 && rewrite_case) rewrite_latency = latency;
      std::printf("try %d: %s %s, served %lld cycles after its array read\n", attempt, word_name(word).c_str(),
                  index == 2 && rewrite_case ? "handed to the scrub and rewritten before its slot"
                  : by_scrub                 ? "handed to the scrub"
                                             : "through the event queue",
                  static_cast<long long>(latency));
    }
    // Corrected events of bank 0 may be lost to its full event queue and
    // their records to the log, but no uncorrectable row may be.
    if (!demand_full) {
      expect_count(bench, reg::kErrlogDropCount, 0, "ERRLOG_DROP_COUNT");
      expect_count(bench, reg::kEventDropCount, 0, "EVENT_DROP_COUNT");
    }
    done = rewrite ? rewrite_case : handed == 1;

    // With the demand queue full, the third row passed corrected words that
    // were queued before it arrived.
    if (demand_full && !rewrite && handed == 1) {
      auto slot_reads = log.reads(words[2]);
      expect(slot_reads.size() >= 2, "no scrub read of the third row");
      int64_t slot_read = slot_reads[1].cycle;
      int     passed    = 0;
      for (uint32_t word : flips) {
        auto reads = log.reads(word);
        if (reads.empty() || reads.front().cycle >= found[2]) continue;
        if (reads.size() >= 2 && reads[1].cycle > slot_read) ++passed;
      }
      std::printf("try %d: %d corrected words queued ahead were served after the third row\n", attempt, passed);
      passed_words = passed;
      done         = passed >= 3 && bench.apb_read(reg::kDemandDropCount) > drops;
    }
    bench.read_back(words);
  }
  if (rewrite) {
    expect(done, "the third row was never handed to the scrub and rewritten before its slot in 12 tries");
    metric("three_rows_rewrite_cycles", double(rewrite_latency));
    bench.check_counts("after the three rows");
    return;
  }
  expect(done, demand_full ? "the third row was never handed to a demand queue full of corrected words in 12 tries"
                           : "the third row was never handed to the scrub in 12 tries");
  metric(demand_full ? "three_rows_demand_full_handed_cycles" : "three_rows_handed_cycles", double(handed_latency));
  if (demand_full) metric("three_rows_demand_full_passed_words", double(passed_words));
  bench.check_counts("after the three rows");
}

void test_three_rows(Bench& bench) { three_rows(bench, false); }

void test_three_rows_demand_full(Bench& bench) { three_rows(bench, true); }

void test_three_rows_rewrite(Bench& bench) { three_rows(bench, false, true); }

// ============================================================================
// Events of one row merged in the bank queue
// ============================================================================

// A corrected read and then two uncorrectable reads of row R, each with its
// own syndrome, follow a corrected read of row P in bank 2 while reads of
// flagged words in the other banks keep the intake busy. The corrected
// event of R must give way to the uncorrectable one, which goes ahead of
// P's, and the second uncorrectable event must replace the first, so that
// diagnosis sees the newest syndrome (interface specification, section
// 8.2). Every try must leave R a HOST_UE record with the newest syndrome as
// its last record and P its HOST_CE record, and lose nothing. A try in which
// the intake took an event of R before the next arrived is repeated on new
// rows, until one try shows R with that single record.
void test_events_merge(Bench& bench) {
  const int bank = 2;
  quiet_start(bench, false);
  auto flood_words = soft_ue_words(bench, {0, 1, 3, 4, 5, 6, 7}, 1300, 1);
  flag_words(bench, flood_words);
  pop_log(bench);
  bench.apb_write(reg::kEventDropCount, 0);

  bool merged = false;
  int  row    = 900;
  for (int attempt = 0; attempt < 16 && !merged; ++attempt, row += 20) {
    uint32_t first  = word_index(bank, row);
    uint32_t second = word_index(bank, row + 9);
    write_word(bench, first, bench.random());
    write_word(bench, second, bench.random());
    bench.drain();
    bench.ticks(20);
    int bit_a = int(bench.random_below(24));
    int bit_b = 30 + int(bench.random_below(20));
    int bit_c = 55 + int(bench.random_below(17));
    flip(bench, first, int(bench.random_below(72)));
    flip(bench, second, bit_a);
    uint8_t corrected = hsiao::syndrome(cells_of(bench, first));

    ArrayLog log(bench);
    std::vector<Record> records;
    for (uint32_t word : flood_words) {
      bench.submit(bench.make_write(bench.address_of(word), {bench.random()}, {uint8_t(1u << bench.random_below(8))},
                                    3, BurstIncr, 6));
    }
    bench.ticks(attempt % 6);
    for (uint32_t word : flood_words) bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 4));
    bench.submit(bench.make_read(bench.address_of(first), 0, 3, BurstIncr, 9));
    bench.submit(bench.make_read(bench.address_of(second), 0, 3, BurstIncr, 9));

    // the second read of R once its first has passed the array, and the
    // third once the second has
    wait_for(bench, [&]() { return !log.reads(second).empty(); }, 400, "the corrected read of R");
    flip(bench, second, bit_b);
    uint8_t syndrome_b = hsiao::syndrome(cells_of(bench, second));
    bench.submit(bench.make_read(bench.address_of(second), 0, 3, BurstIncr, 10));
    wait_for(bench, [&]() { return log.reads(second).size() >= 2; }, 400, "the first uncorrectable read of R");
    flip(bench, second, bit_b);
    flip(bench, second, bit_c);
    uint8_t syndrome_c = hsiao::syndrome(cells_of(bench, second));
    bench.submit(bench.make_read(bench.address_of(second), 0, 3, BurstIncr, 11));
    bench.drain();
    bench.ticks(300);
    pop_records(bench, records);
    expect(syndrome_b != syndrome_c, "the two uncorrectable syndromes of R are equal");

    auto of_second = [&]() {
      std::vector<Record> result;
      for (const auto& record : records) {
        if (record.bank == bank && record.row == RefModel::row_of(second) &&
            (record.kind == HF_BISR_LOG_HOST_CE || record.kind == HF_BISR_LOG_HOST_UE)) {
          result.push_back(record);
        }
      }
      return result;
    }();
    auto of_first = records_of(records, HF_BISR_LOG_HOST_CE, bank, RefModel::row_of(first));
    expect(of_first.size() == 1 && of_first[0].syndrome == corrected,
           "one HOST_CE record of P with syndrome " + hex32(corrected) + " expected:" + listing(records));
    expect(!of_second.empty() && of_second.back().kind == HF_BISR_LOG_HOST_UE &&
               of_second.back().syndrome == syndrome_c && of_second.size() <= 3,
           "R's last record is not HOST_UE with syndrome " + hex32(syndrome_c) + ":" + listing(records));
    expect_count(bench, reg::kEventDropCount, 0, "EVENT_DROP_COUNT");
    merged = of_second.size() == 1;
    std::printf("try %d: %zu records of R\n", attempt, of_second.size());

    write_word(bench, first, bench.random());
    write_word(bench, second, bench.random());
    bench.drain();
  }
  expect(merged, "the three events of R never merged into one in 16 tries");
  bench.check_counts("after the merges");
}

// ============================================================================
// Flagged words
// ============================================================================

// A word whose pair proved no bit, with the syndrome of the read that asked.
struct FlaggedWord {
  uint32_t word      = 0;
  uint64_t data      = 0;
  uint8_t  syndrome  = 0;
  int      bit_a     = 0;  // the two flipped cells
  int      bit_b     = 0;
  int64_t  pair_done = 0;  // the pair's last array access
};

FlaggedWord flag_soft_word(Bench& bench, ArrayLog& log, uint32_t word) {
  FlaggedWord flagged;
  flagged.word = word;
  flagged.data = bench.random();
  write_word(bench, word, flagged.data);
  bench.drain();
  int bit = int(bench.random_below(71));
  flagged.bit_a = bit;
  flagged.bit_b = bit + 3 > 71 ? bit - 3 : bit + 3;
  flip(bench, word, flagged.bit_a);
  flip(bench, word, flagged.bit_b);
  flagged.syndrome = hsiao::syndrome(cells_of(bench, word));
  size_t mark = log.mark();
  auto   read = bench.make_read(bench.address_of(word));
  bench.submit(read);
  bench.drain();
  expect(read->beat_resp.at(0) == RespSlvErr, word_name(word) + " with two flips read OKAY");
  wait_for(bench, [&]() { return log.writes(word, mark).size() >= 8; }, 2000, "the pair on " + word_name(word));
  bench.ticks(20);
  auto accesses = log.of_word(word, mark);
  flagged.pair_done = accesses.back().cycle;
  bench.ticks(100);
  expect_count(bench, reg::kDiagLast, diag_last_value(word, 0, 3), "DIAG_LAST after the pair");
  return flagged;
}

// R2-4: a flagged word is rewritten by full writes and then gains two hard
// faults. Its next uncorrectable read has another syndrome, which the
// HOST_UE record shows, so it asks for a pair at once and the word is served
// from a spare within 256 cycles of that read.
void test_flag_new_syndrome(Bench& bench) {
  quiet_start(bench, false);
  ArrayLog    log(bench);
  uint32_t    word    = word_index(4, 1777);
  FlaggedWord flagged = flag_soft_word(bench, log, word);
  pop_log(bench);

  uint64_t data = 0;
  for (int round = 0; round < 2; ++round) {
    data = bench.random();
    write_word(bench, word, data);
    bench.drain();
  }
  bench.ticks(50);
  expect(cells_of(bench, word) == hsiao::encode(data), "rewritten word not clean");
  stick_two(bench, word, flagged.syndrome);
  uint8_t syndrome = hsiao::syndrome(cells_of(bench, word));
  expect(syndrome != flagged.syndrome, "second syndrome equals the flag's");

  size_t mark = log.mark();
  auto   read = bench.make_read(bench.address_of(word));
  bench.submit(read);
  bench.drain();
  expect(read->beat_resp.at(0) == RespSlvErr, "two-fault read answered OKAY");
  auto reads = log.reads(word, mark);
  expect(!reads.empty(), "no array read of the word");
  int64_t found = reads.front().cycle;
  wait_for(bench, [&]() { return log.spare_write(RefModel::bank_of(word), {data}, mark) != nullptr; }, 2000,
           "spare write of the flagged word");
  int64_t latency = log.spare_write(RefModel::bank_of(word), {data}, mark)->cycle - found;
  metric("flag_new_syndrome_repair_cycles", double(latency));
  expect(latency <= kRepairBound, "flagged word with a new syndrome served " + std::to_string(latency) +
                                      " cycles after its read");
  bench.ticks(100);

  auto records = pop_log(bench);
  auto host    = records_of(records, HF_BISR_LOG_HOST_UE, RefModel::bank_of(word), RefModel::row_of(word));
  expect(host.size() == 1 && host[0].syndrome == syndrome,
         "HOST_UE record with syndrome " + hex32(syndrome) + " expected:" + listing(records));
  expect(records_of(records, HF_BISR_LOG_REPAIRED, RefModel::bank_of(word), RefModel::row_of(word)).size() == 1,
         "no REPAIRED record:" + listing(records));
  expect_count(bench, reg::kDiagLast, diag_last_value(word, 2, 2), "DIAG_LAST after the second pair");
  expect_count(bench, reg::kRepairCount, 1, "REPAIR_COUNT");
  expect(mapped_multi(bench, word), "flagged word not mapped as a multi-fault word");
  bench.read_back({word});
  bench.check_counts("after the flagged word");
}

// A flagged word read uncorrectable again with the flag's syndrome asks for
// no pair while the hold-off runs, however often it is read. Reads are made
// up to 65,536 cycles after the flag, and one made more than 131,072
// cycles after it asks for a pair again. The two flipped cells are pinned
// at their flipped values right after the flag, so the word holds two hard
// faults that give the flag's syndrome and is never rewritten. That is the
// exception to the repair bound that the interface specification states
// (section 8.2): no pair within the hold-off, and the pair of the first read
// after it proves both cells and the word is served from a spare.
void test_flag_same_syndrome(Bench& bench) {
  quiet_start(bench, false);
  ArrayLog    log(bench);
  uint32_t    word    = word_index(3, 2222);
  FlaggedWord flagged = flag_soft_word(bench, log, word);
  uint32_t    fails   = bench.apb_read(reg::kMarchFailCount);
  pop_log(bench);
  Code72 pinned = cells_of(bench, word);
  stick_touched(bench, word, flagged.bit_a, pinned.bit(flagged.bit_a));
  stick_touched(bench, word, flagged.bit_b, pinned.bit(flagged.bit_b));
  expect(hsiao::syndrome(cells_of(bench, word)) == flagged.syndrome, "pinned cells changed the syndrome");

  // The flag is set after the pair's last access, and a read reaches
  // diagnosis up to kEventAfterRead cycles after its own. The three reads
  // of one offset take under 40 cycles.
  std::vector<int64_t> offsets = {200, 1000, 5000, 20000, 40000, 60000,
                                  kHoldOffShort - kEventAfterRead - 40};
  size_t mark = log.mark();
  int    read_count = 0;
  for (int64_t offset : offsets) {
    while (bench.cycle < flagged.pair_done + offset) bench.tick();
    for (int repeat = 0; repeat < 3; ++repeat) {
      auto read = bench.make_read(bench.address_of(word));
      bench.submit(read);
      bench.drain();
      expect(read->beat_resp.at(0) == RespSlvErr, "flagged word read OKAY");
      ++read_count;
    }
    bench.ticks(300);
    expect(log.writes(word, mark).empty(), "a pair ran on the flagged word " + std::to_string(offset) +
                                               " cycles after the flag, within the hold-off");
    auto records = pop_log(bench);
    auto host    = records_of(records, HF_BISR_LOG_HOST_UE, RefModel::bank_of(word), RefModel::row_of(word));
    expect(host.size() == 3, std::to_string(host.size()) + " HOST_UE records of three reads:" + listing(records));
    for (const auto& record : host) {
      expect(record.syndrome == flagged.syndrome,
             "HOST_UE record with syndrome " + hex32(record.syndrome) + ", flag's " + hex32(flagged.syndrome));
    }
  }
  expect_count(bench, reg::kDiagLast, diag_last_value(word, 0, 3), "DIAG_LAST within the hold-off");
  expect_count(bench, reg::kMarchFailCount, fails, "MARCH_FAIL_COUNT within the hold-off");

  // after the longest hold-off the same syndrome asks again, and the pair
  // proves the two pinned cells
  while (bench.cycle < flagged.pair_done + kFlagAfterPair + kHoldOffLong + 10) bench.tick();
  mark = log.mark();
  bench.submit(bench.make_read(bench.address_of(word)));
  bench.drain();
  wait_for(bench, [&]() { return log.writes(word, mark).size() >= 8; }, 2000,
           "the pair on the flagged word after the hold-off");
  auto reads = log.reads(word, mark);
  expect(!reads.empty(), "no array read after the hold-off");
  wait_for(bench, [&]() { return log.spare_write(RefModel::bank_of(word), {flagged.data}, mark) != nullptr; }, 2000,
           "spare write of the word with two pinned cells");
  int64_t latency = log.spare_write(RefModel::bank_of(word), {flagged.data}, mark)->cycle - reads.front().cycle;
  expect(latency <= kRepairBound, "word with two pinned cells served " + std::to_string(latency) +
                                      " cycles after its first read past the hold-off");
  expect(mapped_multi(bench, word), "word with two pinned cells not mapped as a multi-fault word");
  metric("flag_same_syndrome_reads_held", double(read_count));
  metric("flag_same_syndrome_pinned_repair_cycles", double(latency));
  bench.read_back({word});
}

// A flagged word W is read uncorrectable with the flag's syndrome, written
// in full, and read again, in that order at the bank, while reads of
// flagged words in the other banks keep the intake busy. Cell a of the two
// flipped cells is pinned so that it opposes the new data, which makes the
// second read corrected, and its event merges into the queued uncorrectable
// one. The merged event counts as seen readable (interface specification,
// section 8.2), so the model says it asks for a pair, which proves a. Cell b
// is then pinned opposing the data as well, and the next read, which again
// has the flag's syndrome, must get a pair that proves both cells and a
// spare within the repair bound. UE_ONLY keeps the word in place after the
// first pair. Tries whose accesses met in another order, or whose events
// did not merge, are repeated on a new word.
void test_flag_merged_readable(Bench& bench) {
  const int bank = 2;
  quiet_start(bench, false);
  bench.apb_write(reg::kRepairCtrl, HF_BISR_POLICY_UE_ONLY);
  auto flood_words = soft_ue_words(bench, {0, 1, 3, 4, 5, 6, 7}, 1400, 1);
  flag_words(bench, flood_words);
  ArrayLog  log(bench);
  DiagModel diag;

  bool merged = false;
  for (int attempt = 0; attempt < 24 && !merged; ++attempt) {
    uint32_t    word    = word_index(bank, 1500 + 10 * attempt);
    FlaggedWord flagged = flag_soft_word(bench, log, word);
    diag.flag(word, flagged.syndrome, bench.cycle);
    pop_log(bench);

    // a pinned at its flipped value, and new data that it opposes
    Code72 cells = cells_of(bench, word);
    stick_touched(bench, word, flagged.bit_a, cells.bit(flagged.bit_a));
    uint64_t data = 0;
    do {
      data = bench.random();
    } while (hsiao::encode(data).bit(flagged.bit_a) == cells.bit(flagged.bit_a));

    for (uint32_t flood : flood_words) {
      bench.submit(bench.make_write(bench.address_of(flood), {bench.random()}, {uint8_t(1u << bench.random_below(8))},
                                    3, BurstIncr, 6));
    }
    bench.ticks(attempt % 4);
    for (uint32_t flood : flood_words) bench.submit(bench.make_read(bench.address_of(flood), 0, 3, BurstIncr, 4));
    size_t mark  = log.mark();
    auto   first = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 9);
    bench.submit(first);
    bench.ticks((attempt / 4) % 3);
    auto rewrite = bench.make_write(bench.address_of(word), {data}, {0xFF}, 3, BurstIncr, 7);
    bench.submit(rewrite);
    bench.ticks(1 + attempt % 3);
    auto second = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 9);
    bench.submit(second);
    bench.drain();
    bench.ticks(400);
    auto records = pop_log(bench);

    // read, write, read at the bank, and one event of the word reached diagnosis
    auto accesses = log.of_word(word, mark);
    int  order    = 0;
    for (const auto& access : accesses) {
      if (order == 0 && !access.write) order = 1;
      else if (order == 1 && access.write && access.value == hsiao::encode(data)) order = 2;
      else if (order == 2 && !access.write) order = 3;
      if (order == 3) break;
    }
    size_t host_records = 0;
    for (const auto& record : records) {
      if (record.bank == bank && record.row == RefModel::row_of(word) &&
          (record.kind == HF_BISR_LOG_HOST_CE || record.kind == HF_BISR_LOG_HOST_UE)) {
        ++host_records;
      }
    }
    bool in_order = order == 3 && first->beat_resp.at(0) == RespSlvErr && second->beat_resp.at(0) == RespOkay;
    merged        = in_order && host_records == 1;
    std::printf("try %d: %s, %zu host records of W\n", attempt, in_order ? "read, write, read" : "other order",
                host_records);
    if (!merged) {
      write_word(bench, word, bench.random());
      bench.drain();
      continue;
    }

    // the merged event asked for a pair, which proved a alone
    auto host = records_of(records, HF_BISR_LOG_HOST_UE, bank, RefModel::row_of(word));
    expect(host.size() == 1 && host[0].syndrome == flagged.syndrome,
           "merged event without the flag's syndrome:" + listing(records));
    bool asks = diag.asks_pair(word, flagged.syndrome, bench.cycle, true);
    expect(asks, "model: a merged event that saw the word readable asks for no pair");
    diag.clear_flag(word);
    int element_writes = 0;
    for (const auto& access : log.of_word(word, mark)) element_writes += access.write;
    expect(element_writes >= 9, "no pair after the merged event (" + std::to_string(element_writes) +
                                    " writes of W, the host write included)");
    expect_count(bench, reg::kDiagLast, diag_last_value(word, 1, 1), "DIAG_LAST after the merged event's pair");

    // b pinned against the data: the flag's syndrome again, and a pair
    Code72 now = cells_of(bench, word);
    stick_touched(bench, word, flagged.bit_b, !now.bit(flagged.bit_b));
    expect(hsiao::syndrome(cells_of(bench, word)) == flagged.syndrome, "second pin did not give the flag's syndrome");
    expect(diag.asks_pair(word, flagged.syndrome, bench.cycle), "model: the read after the pin asks for no pair");
    size_t later = log.mark();
    auto   third = bench.make_read(bench.address_of(word));
    bench.submit(third);
    bench.drain();
    expect(third->beat_resp.at(0) == RespSlvErr, "read with two pinned cells answered OKAY");
    auto reads = log.reads(word, later);
    expect(!reads.empty(), "no array read of W after the second pin");
    wait_for(bench, [&]() { return log.spare_write(bank, {data}, later) != nullptr; }, 2000,
             "spare write of W after the second pin");
    int64_t latency = log.spare_write(bank, {data}, later)->cycle - reads.front().cycle;
    metric("flag_merged_readable_repair_cycles", double(latency));
    expect(latency <= kRepairBound, "W served " + std::to_string(latency) + " cycles after its read");
    expect(mapped_multi(bench, word), "W not mapped as a multi-fault word");
    bench.read_back({word});
  }
  expect(merged, "the read, write and read of W never met in order with merged events in 24 tries");
  bench.check_counts("after the merged readable event");
}

// ============================================================================
// Test table
// ============================================================================

const NamedCase kCases[] = {
    {"events_three_rows",             60000,  test_three_rows},
    {"events_three_rows_demand_full", 60000,  test_three_rows_demand_full},
    {"events_three_rows_rewrite",     60000,  test_three_rows_rewrite},
    {"events_merge",                  60000,  test_events_merge},
    {"flag_new_syndrome",             20000,  test_flag_new_syndrome},
    {"flag_same_syndrome",            200000, test_flag_same_syndrome},
    {"flag_merged_readable",          100000, test_flag_merged_readable},
};

}  // namespace

bool events_test(const std::string& name, Bench& bench, int& status) {
  return run_named_case(kCases, name, bench, status);
}
