// ----------------------------------------------------------------------------
// tests_cover.cpp : held reports, passed-over pairs, cut and waiting chains
// ----------------------------------------------------------------------------

#include "tests_cover.h"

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

constexpr int64_t  kRepairBound   = repair_bound::kBase;  // section 8.1
constexpr int64_t  kPairCost      = repair_bound::kPairCost;
constexpr int64_t  kRepairCost    = repair_bound::kRepairCost;
constexpr int64_t  kIntakeBound   = 42;  // section 8.2
constexpr int      kDiagEntries   = 32;  // section 8.2
constexpr int      kSpareEntries  = 64;
constexpr uint32_t kMarchInterval = 16;

// Report seen in a register after the fifth read of its element: the close
// two slots later, the intake bound, and 8 cycles for the report register,
// the counter and the APB read, which the specification leaves open.
constexpr int64_t kReportBound = 2 + kIntakeBound + 8;

// Slots of an element counted from R1 (section 8.3)
constexpr int64_t kFifthRead  = 9;
constexpr int64_t kCloseSlot  = 11;
constexpr int     kTestAccesses = 8;  // spare test off the repair path
constexpr int64_t kChainWait    = 6;  // element 0's close to element 1 of a pair

// ============================================================================
// Common steps
// ============================================================================

std::string word_name(uint32_t word) {
  return "bank " + std::to_string(RefModel::bank_of(word)) + " row " + std::to_string(RefModel::row_of(word));
}

Code72 cells_of(Bench& bench, uint32_t word) {
  return bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word));
}

// Two soft flips: every read is uncorrectable, and a diagnostic pair proves
// no bit, so the word ends flagged.
void soft_double(Bench& bench, uint32_t word) {
  int bit = int(bench.random_below(71));
  flip(bench, word, bit);
  flip(bench, word, bit + 1);
}

// Two stuck cells against the data: uncorrectable until a pair lists them.
void stuck_pair(Bench& bench, uint32_t word) {
  int    first  = int(bench.random_below(72));
  int    second = (first + 1 + int(bench.random_below(71))) % 72;
  Code72 cells  = cells_of(bench, word);
  stick(bench, word, first, !cells.bit(first));
  stick(bench, word, second, !cells.bit(second));
  bench.model.touch(word);
}

// Reset with the March held, so that its pass starts at word 0 when it is
// enabled, and with no scrub slot the test did not ask for.
void quiet_start(Bench& bench) {
  bench.power_up();
  bench.ticks(2);
  bench.apb_write(reg::kMarchCtrl, 0);
  bench.set_scrub(false, false);
  bench.wait_init_done(8000);
  bench.set_march(false, kMarchInterval);
  bench.apb_write(reg::kRepairCtrl, HF_BISR_POLICY_UE_ONLY);
}

uint32_t read_register(Bench& bench, uint32_t address) { return bench.apb_read(address); }

// Valid entries of a bank by logical row
std::map<int, CamEntry> valid_entries(Bench& bench, int bank) {
  std::map<int, CamEntry> rows;
  for (int index = 0; index < kSpareEntries; ++index) {
    CamEntry entry = read_cam_entry(bench, bank, index);
    if (entry.state == HF_BISR_REMAP_STATE_VALID) rows[int(entry.row)] = entry;
  }
  return rows;
}

// ============================================================================
// Elements and pairs
// ============================================================================

// An element is told apart by its first write, which is R1 with the odd
// bits (element 0) or the even bits (element 1) inverted, two cycles later.
struct Element {
  int64_t start = 0;
  int     kind  = 0;
  int64_t fifth_read() const { return start + kFifthRead; }
  int64_t close() const { return start + kCloseSlot; }
};

std::vector<Element> elements_of(const ArrayLog& log, uint32_t word, int64_t after = -1) {
  const Code72 odd{0xAAAAAAAAAAAAAAAAULL, 0xAA};
  const Code72 even{0x5555555555555555ULL, 0x55};
  auto accesses = log.of_word(word, log.after(after));
  std::map<int64_t, const Access*> writes;
  for (const auto& access : accesses) {
    if (access.write) writes[access.cycle] = &access;
  }
  std::vector<Element> elements;
  for (const auto& read : accesses) {
    if (read.write) continue;
    auto found = writes.find(read.cycle + 2);
    if (found == writes.end()) continue;
    Code72 with_odd{read.value.data ^ odd.data, uint8_t(read.value.check ^ odd.check)};
    Code72 with_even{read.value.data ^ even.data, uint8_t(read.value.check ^ even.check)};
    if (found->second->value == with_odd) elements.push_back({read.cycle, 0});
    if (found->second->value == with_even) elements.push_back({read.cycle, 1});
  }
  return elements;
}

// The diagnostic pair of a word: element 0 followed by element 1 as one
// chain, so element 1 starts within the chain wait of element 0's close. A
// pass element 1 starts an interval after its element 0, 5 cycles after
// its close when both start on time, so of two candidates the closer one
// is the pair.
struct Pair {
  int64_t first = -1;
  int64_t close = -1;
  bool    found() const { return first >= 0; }
};

Pair pair_of(const ArrayLog& log, uint32_t word, int64_t after) {
  auto    elements = elements_of(log, word, after);
  Pair    pair;
  int64_t best = kChainWait + 1;
  for (size_t index = 0; index + 1 < elements.size(); ++index) {
    const Element& zero = elements[index];
    const Element& one  = elements[index + 1];
    int64_t        gap  = one.start - zero.close();
    if (zero.kind == 0 && one.kind == 1 && gap < best) {
      best = gap;
      pair = {zero.start, one.close()};
    }
  }
  return pair;
}

// ============================================================================
// Element reports held at the intake
// ============================================================================

// Two-fault words of bank 0 read uncorrectable one after another take every
// diagnosis entry. Each waits for its pair and then its repair in turn, so
// fewer than 5 entries count as room for a few hundred cycles and the March
// is held back at the intake (section 8.2). The pass meanwhile reaches
// words with one stuck cell in every bank. Their reports queue in
// hf_tmarch and in the engines, and bank 0's engine runs the next pair
// while its own pass report waits. No report may be lost, and every
// two-fault word must be served within its queued bound.
void test_cover_march_reports_held(Bench& bench) {
  quiet_start(bench);
  const int      filler_bank  = 0;
  const int      filler_count = kDiagEntries;
  const uint32_t pass_first   = 7;
  const uint32_t pass_count   = 24;
  const int64_t  reads_after  = 110;  // pass start to the first finding read

  // One stuck cell at its current value on pass words from word 7 on. The
  // two reports of word 7 fill hf_tmarch, so the report of word 8, in bank
  // 0, waits in its engine while the engine runs the pairs of bank 0.
  std::vector<uint32_t> singles;
  for (uint32_t word = pass_first; word < pass_first + pass_count; ++word) {
    write_word(bench, word, bench.random());
    singles.push_back(word);
    bench.model.touch(word);
  }

  // two-fault words of bank 0, away from the pass
  std::vector<uint32_t> fillers;
  std::vector<uint64_t> filler_data;
  for (int index = 0; index < filler_count; ++index) {
    uint32_t word = word_index(filler_bank, 2000 + 5 * index);
    filler_data.push_back(bench.random());
    write_word(bench, word, filler_data.back());
    fillers.push_back(word);
  }
  bench.drain();
  bench.ticks(8);
  for (uint32_t word : singles) {
    int bit = int(bench.random_below(72));
    stick(bench, word, bit, cells_of(bench, word).bit(bit));
  }
  for (uint32_t word : fillers) stuck_pair(bench, word);

  uint32_t fails_start   = read_register(bench, reg::kMarchFailCount);
  uint32_t repairs_start = read_register(bench, reg::kRepairCount);
  ArrayLog log(bench);
  int64_t  enabled = bench.cycle;
  bench.set_march(true, kMarchInterval);
  bench.ticks(reads_after);

  // finding reads two cycles apart, so that the bank's event queue never
  // holds three rows and nothing goes to the demand scrub
  std::vector<int64_t> asked;
  for (uint32_t word : fillers) {
    asked.push_back(bench.cycle);
    bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 3));
    bench.ticks(2);
  }

  // DIAG_LAST sampled throughout, first sample of each pass word's report
  std::map<uint32_t, int64_t> shown;
  std::set<uint32_t>          single_set(singles.begin(), singles.end());
  auto done = [&]() {
    for (uint32_t word : singles) {
      if (elements_of(log, word).size() < 2) return false;
    }
    for (size_t index = 0; index < fillers.size(); ++index) {
      if (log.spare_write(filler_bank, {filler_data[index]}) == nullptr) return false;
    }
    return true;
  };
  int64_t checked = bench.cycle;
  while (true) {
    expect(bench.cycle - enabled < 40000, "pass elements and repairs not finished within 40,000 cycles");
    DiagLast last = decode_diag_last(read_register(bench, reg::kDiagLast));
    uint32_t word = word_index(last.bank, last.row);
    if (last.count == 1 && last.klass == 1 && single_set.count(word) && !shown.count(word)) {
      shown[word] = bench.cycle;
    }
    if (bench.cycle - checked >= 64) {
      checked = bench.cycle;
      if (done()) break;
    }
  }
  bench.set_march(false, kMarchInterval);
  bench.drain();
  bench.ticks(400);

  // reports held while diagnosis had no room
  std::vector<Element> pass_elements;
  int64_t              first_shown = -1;
  int                  held        = 0;
  int64_t              longest     = 0;
  for (uint32_t word : singles) {
    auto elements = elements_of(log, word);
    expect(elements.size() == 2, word_name(word) + " saw " + std::to_string(elements.size()) +
                                     " pass elements, expected 2");
    pass_elements.insert(pass_elements.end(), elements.begin(), elements.end());
    if (!shown.count(word)) continue;
    if (first_shown < 0 || shown[word] < first_shown) first_shown = shown[word];
    int64_t delay = shown[word] - elements[0].fifth_read();
    if (bench.verbose) {
      std::printf("%s: elements at %lld and %lld, report seen at %lld\n", word_name(word).c_str(),
                  static_cast<long long>(elements[0].start), static_cast<long long>(elements[1].start),
                  static_cast<long long>(shown[word]));
    }
    longest = std::max(longest, delay);
    held += delay > kReportBound ? 1 : 0;
  }
  int queued = 0;
  for (const auto& element : pass_elements) queued += element.close() < first_shown ? 1 : 0;
  std::printf("pass reports: %zu of %zu seen in DIAG_LAST, %d later than %lld cycles after their element, "
              "%d elements closed before the first was seen\n",
              shown.size(), singles.size(), held, static_cast<long long>(kReportBound), queued);
  metric("cover_march_reports_held_longest_cycles", double(longest));
  metric("cover_march_reports_held_queued", double(queued));
  expect(held > 0, "no pass report was held back at the intake, so the case was not built");
  expect(queued >= 3, "only " + std::to_string(queued) + " pass elements closed while the March was held back");

  // a pair of bank 0 closed between the close of word 8's element and its report
  const uint32_t own_word = word_index(filler_bank, 1);
  auto           own      = elements_of(log, own_word);
  int            behind   = 0;
  for (size_t index = 0; index < fillers.size(); ++index) {
    Pair pair = pair_of(log, fillers[index], asked[index]);
    if (pair.found() && pair.close > own[0].close() && pair.close < shown[own_word]) ++behind;
  }
  std::printf("%s: element at %lld, report seen at %lld, %d pairs of bank %d closed in between\n",
              word_name(own_word).c_str(), static_cast<long long>(own[0].start),
              static_cast<long long>(shown[own_word]), behind, filler_bank);
  expect(behind > 0, "no pair of bank " + std::to_string(filler_bank) + " closed while the report of " +
                         word_name(own_word) + " waited");

  // every element and every pair with a failing bit counted
  uint32_t expected_fails = 2 * pass_count + uint32_t(filler_count);
  expect_register(bench, reg::kMarchFailCount, fails_start + expected_fails, "MARCH_FAIL_COUNT");
  expect_register(bench, reg::kRepairCount, repairs_start + uint32_t(filler_count), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  expect_register(bench, reg::kDeferredCount, 0, "DEFERRED_COUNT");
  expect_register(bench, reg::kEventDropCount, 0, "EVENT_DROP_COUNT");

  // each two-fault word within its queued bound, in the order of its finding
  int64_t worst = 0;
  for (size_t index = 0; index < fillers.size(); ++index) {
    int64_t       found  = log.first_read(fillers[index], log.after(asked[index]));
    const Access* served = log.spare_write(filler_bank, {filler_data[index]});
    expect(found >= 0 && served != nullptr, "no finding read or spare write of " + word_name(fillers[index]));
    int64_t bound   = kRepairBound + (kPairCost + kRepairCost) * int64_t(index);
    int64_t latency = served->cycle - found;
    if (bench.verbose) {
      std::printf("%s: read at %lld, served at %lld\n", word_name(fillers[index]).c_str(),
                  static_cast<long long>(found), static_cast<long long>(served->cycle));
    }
    worst           = std::max(worst, latency - (kPairCost + kRepairCost) * int64_t(index));
    expect(latency <= bound, word_name(fillers[index]) + " served " + std::to_string(latency) +
                                 " cycles after its finding read, queued bound " + std::to_string(bound));
  }
  metric("cover_march_reports_held_worst_over_queue_cycles", double(worst));
  auto mapped = valid_entries(bench, filler_bank);
  for (uint32_t word : fillers) {
    expect(mapped.count(RefModel::row_of(word)) && mapped[RefModel::row_of(word)].multi,
           word_name(word) + " has no multi-fault entry");
  }
  for (uint32_t word : singles) {
    if (RefModel::bank_of(word) != filler_bank) continue;
    expect(!mapped.count(RefModel::row_of(word)), word_name(word) + " was mapped under UE_ONLY");
  }
  bench.read_back(singles);
  bench.read_back(fillers);
  bench.check_counts("after the held reports");
}

// ============================================================================
// Pair choices around a merged element report
// ============================================================================

// A word W with one stuck cell and one soft flip is read uncorrectable just
// before its pass element takes the lock, behind two soft double errors of
// its bank, so its pair waits while the element's report merges into its
// entry. Soft double errors in the other seven banks are read around that
// merge so that their pairs are chosen while W is passed over. The offset
// of W's reads and of the other banks' reads moves from trial to trial,
// since the cycle of the merge is not seen at the ports. Every trial checks
// the order of the pairs of W's bank and a pair for every word, and W is
// rewritten afterwards.
struct PassedOverTrial {
  uint32_t              word = 0;
  std::vector<uint32_t> ahead;   // soft double errors of W's bank, read first
  std::vector<uint32_t> others;  // soft double errors of the other banks
};

void test_cover_pair_passed_over(Bench& bench) {
  quiet_start(bench);
  const int x_bank   = 2;
  const int trials   = 24;
  const int per_bank = 3;
  const int stagger  = 4;

  // words of every trial, away from the pass except W
  std::vector<PassedOverTrial> plan(trials);
  for (int trial = 0; trial < trials; ++trial) {
    PassedOverTrial& round = plan[size_t(trial)];
    round.word = word_index(x_bank, 4 + 2 * trial);
    for (int index = 0; index < 2; ++index) round.ahead.push_back(word_index(x_bank, 2000 + 2 * trial + index));
    for (int bank = 0; bank < kBanks; ++bank) {
      if (bank == x_bank) continue;
      for (int index = 0; index < per_bank; ++index) {
        round.others.push_back(word_index(bank, 2000 + per_bank * trial + index));
      }
    }
    write_word(bench, round.word, bench.random());
    for (uint32_t word : round.ahead) write_word(bench, word, bench.random());
    for (uint32_t word : round.others) write_word(bench, word, bench.random());
    if (trial % 4 == 3) bench.drain();
  }
  bench.drain();
  bench.ticks(8);
  for (const auto& round : plan) {
    int stuck = int(bench.random_below(72));
    int soft  = (stuck + 1 + int(bench.random_below(71))) % 72;
    stick(bench, round.word, stuck, !cells_of(bench, round.word).bit(stuck));
    flip(bench, round.word, soft);
    bench.model.touch(round.word);
    for (uint32_t word : round.ahead) soft_double(bench, word);
    for (uint32_t word : round.others) soft_double(bench, word);
  }

  uint32_t fails_start = read_register(bench, reg::kMarchFailCount);
  ArrayLog log(bench);

  // reads are placed in chosen cycles by a schedule run every cycle
  std::multimap<int64_t, uint32_t> schedule;
  EveryCycle driver(bench, [&]() {
    while (!schedule.empty() && schedule.begin()->first <= bench.cycle) {
      bench.submit(bench.make_read(bench.address_of(schedule.begin()->second), 0, 3, BurstIncr, 3));
      schedule.erase(schedule.begin());
    }
  });
  bench.set_march(true, kMarchInterval);

  int built = 0;
  for (int trial = 0; trial < trials; ++trial) {
    const PassedOverTrial& round = plan[size_t(trial)];
    std::string where = "trial " + std::to_string(trial);
    int         lead  = 6 + trial % 9;
    int         phase = (7 * trial) % 40;

    // the element of the word before W, in bank 1, places W's element
    uint32_t before = round.word - 1;
    int64_t  start  = bench.cycle;
    int64_t  t0     = -1;
    wait_for(bench, [&]() {
      t0 = log.first_read(before);
      return t0 >= 0;
    }, 4000, where + ": pass element of " + word_name(before));
    int64_t due = t0 + 2 * int64_t(kMarchInterval);

    // W's bank: the two words ahead, then W, just before W's element is due
    int64_t own = std::max(bench.cycle + 1, due - lead);
    schedule.insert({own, round.ahead[0]});
    schedule.insert({own + 1, round.ahead[1]});
    schedule.insert({own + 2, round.word});
    int64_t asked = own - 1;

    // the other banks, staggered so that their pairs start in turn
    int64_t others = bench.cycle + 1 + phase;
    for (size_t index = 0; index < round.others.size(); ++index) {
      int group = int(index) / per_bank;
      int place = int(index) % per_bank;
      schedule.insert({others + stagger * group + 2 * place, round.others[index]});
    }

    // every pair of the trial run
    auto pairs_done = [&]() {
      for (uint32_t word : round.ahead) {
        if (!pair_of(log, word, asked).found()) return false;
      }
      for (uint32_t word : round.others) {
        if (!pair_of(log, word, start).found()) return false;
      }
      return pair_of(log, round.word, asked).found();
    };
    int64_t checked = bench.cycle;
    wait_for(bench, [&]() {
      if (bench.cycle - checked < 16) return false;
      checked = bench.cycle;
      return pairs_done();
    }, 3000, where + ": diagnostic pairs of the trial");
    expect(schedule.empty(), where + ": reads left unsent");

    // W's first element after its read, and the pairs of its bank in the
    // order of the reads
    int64_t found    = log.first_read(round.word, log.after(asked));
    Pair    first    = pair_of(log, round.ahead[0], asked);
    Pair    second   = pair_of(log, round.ahead[1], asked);
    Pair    own_pair = pair_of(log, round.word, asked);
    auto    elements = elements_of(log, round.word, found);
    expect(!elements.empty(), where + ": no element on " + word_name(round.word) + " after its read");
    expect(first.first < second.first && second.first < own_pair.first,
           where + ": pairs of bank " + std::to_string(x_bank) + " out of the order of their reads, at " +
               std::to_string(first.first) + ", " + std::to_string(second.first) + " and " +
               std::to_string(own_pair.first));
    const Element& pass = elements.front();
    bool merged_while_waiting = pass.start != own_pair.first && pass.close() + kReportBound < own_pair.first;
    built += merged_while_waiting ? 1 : 0;
    std::printf("%s: lead %d phase %d, %s read at %lld, pass element at %lld, pairs at %lld, %lld and %lld%s\n",
                where.c_str(), lead, phase, word_name(round.word).c_str(), static_cast<long long>(found),
                static_cast<long long>(pass.start), static_cast<long long>(first.first),
                static_cast<long long>(second.first), static_cast<long long>(own_pair.first),
                merged_while_waiting ? ", report merged while the pair waited" : "");

    // a pair for every word of the other banks, one at a time in each bank
    std::map<int, std::vector<Pair>> by_bank;
    for (uint32_t word : round.others) {
      Pair pair = pair_of(log, word, start);
      by_bank[RefModel::bank_of(word)].push_back(pair);
    }
    for (auto& bank_pairs : by_bank) {
      auto& pairs = bank_pairs.second;
      for (size_t index = 1; index < pairs.size(); ++index) {
        expect(pairs[index].first > pairs[index - 1].close,
               where + ": pairs of bank " + std::to_string(bank_pairs.first) + " overlap");
      }
    }

    // W rewritten with data that its stuck cell agrees with
    bench.ticks(60);
    const CellFault& fault = bench.cells.faults().find(x_bank, RefModel::row_of(round.word))->front();
    uint64_t         data  = bench.random();
    while (hsiao::encode(data).bit(fault.bit) != fault.value) data = bench.random();
    write_word(bench, round.word, data);
    bench.drain();
  }
  bench.set_march(false, kMarchInterval);
  bench.drain();
  bench.ticks(400);

  metric("cover_pair_passed_over_trials_built", double(built));
  expect(built > 0, "no trial merged an element report while its word waited for a pair");

  // two pass elements and one pair with a failing bit for each W
  expect_register(bench, reg::kMarchFailCount, fails_start + 3 * uint32_t(trials), "MARCH_FAIL_COUNT");
  expect_register(bench, reg::kDeferredCount, 0, "DEFERRED_COUNT");
  expect_register(bench, reg::kEventDropCount, 0, "EVENT_DROP_COUNT");
  expect_register(bench, reg::kRepairCount, 0, "REPAIR_COUNT");
  std::vector<uint32_t> words;
  for (const auto& round : plan) words.push_back(round.word);
  bench.read_back(words);
  bench.check_counts("after the passed-over pairs");
}

// ============================================================================
// Chain behind a cut victim test
// ============================================================================

// Single-fault allocations through REMAP_ALLOC, three rows apart from the
// first row, and a word of data in each
std::vector<uint32_t> fill_with_singles(Bench& bench, int bank, int first_row) {
  std::vector<uint32_t> words;
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  uint32_t changes = read_register(bench, reg::kRemapChanges);
  for (int index = 0; index < kSpareEntries; ++index) {
    uint32_t word = word_index(bank, first_row + 3 * index);
    wait_for(bench, [&]() { return (read_register(bench, reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
             20000, "REMAP_ALLOC idle");
    bench.apb_write(reg::kRemapAlloc, (uint32_t(RefModel::row_of(word)) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
                                          (uint32_t(bank) << HF_BISR_REMAP_ALLOC_BANK_SHIFT));
    bench.model.touch(word);
    words.push_back(word);
  }
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  wait_for(bench, [&]() { return read_register(bench, reg::kRemapChanges) >= changes + uint32_t(kSpareEntries); },
           40000, "single-fault allocations in bank " + std::to_string(bank));
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();
  return words;
}

// The word of each entry of a bank full of cancellable single-fault entries
std::map<int, uint32_t> cancellable_homes(Bench& bench, int bank) {
  std::map<int, uint32_t> home_of;
  for (int index = 0; index < kSpareEntries; ++index) {
    CamEntry entry = read_cam_entry(bench, bank, index);
    expect(entry.state == HF_BISR_REMAP_STATE_VALID && !entry.multi && entry.cancellable,
           "entry " + std::to_string(index) + " is not a cancellable single-fault entry");
    home_of[index] = word_index(bank, int(entry.row));
  }
  return home_of;
}

// Cycle of the first spare write of a word's value after a cycle, which
// must go to the spare of the given entry
int64_t spare_write_into(Bench& bench, const ArrayLog& log, int bank, uint32_t target, uint64_t value, int entry,
                         int64_t after) {
  const Access* moved = nullptr;
  wait_for(bench, [&]() {
    moved = log.spare_write(bank, {value}, log.after(after));
    return moved != nullptr;
  }, 3000, "spare write of " + word_name(target));
  expect(moved->row == kHomeRows + entry, word_name(target) + " written to spare row " + std::to_string(moved->row) +
                                              ", expected the row of entry " + std::to_string(entry));
  return moved->cycle;
}

// The CAM of bank 3 is full of cancellable single-fault entries. Each
// multi-fault REMAP_ALLOC cancels the lowest one, and the new second victim
// then gets its home-row test ahead of need at the priority of other
// maintenance, while host beats to other rows saturate the bank. The next
// allocation is written a growing delay after the spare write of the one
// before, so that its chain lands before, during and after that test. A
// test the chain lands in must end at its next access, ahead of the
// copy-back of the next victim, and at least one test must be cut that way.
// Every allocation must end in its victim's entry with its data.
void test_cover_chain_cut_victim_test(Bench& bench) {
  quiet_start(bench);
  const int bank      = 3;
  const int max_delay = 48;
  auto      singles   = fill_with_singles(bench, bank, 600);
  std::map<int, uint32_t> home_of = cancellable_homes(bench, bank);  // entry index to its word
  bench.ticks(400);

  std::vector<uint32_t> targets;
  std::vector<uint64_t> values;
  std::set<uint32_t>    avoid(singles.begin(), singles.end());
  for (int trial = 0; trial <= max_delay + 1; ++trial) {
    uint32_t word = word_index(bank, 3000 + 7 * trial);
    values.push_back(bench.random() | 1);
    write_word(bench, word, values.back());
    targets.push_back(word);
    avoid.insert(word);
  }
  bench.drain();
  uint32_t repairs = read_register(bench, reg::kRepairCount);

  // host pressure on the bank
  std::set<uint32_t> written;
  bool       saturate = true;
  ArrayLog   log(bench);
  EveryCycle driver(bench, [&]() {
    if (!saturate) return;
    while (bench.axi.reads_pending() < 10) {
      uint32_t word = word_index(bank, int(bench.random_below(kHomeRows)));
      if (!avoid.count(word)) bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 9));
    }
    while (bench.axi.writes_pending() < 10) {
      uint32_t word = word_index(bank, int(bench.random_below(kHomeRows)));
      if (avoid.count(word)) continue;
      bench.submit(bench.make_write(bench.address_of(word), {bench.random()},
                                    {uint8_t(bench.random_below(4) ? 0xFF : 0x0F)}, 3, BurstIncr, 10));
      written.insert(word);
    }
  });

  auto allocate_multi = [&](int index) {
    wait_for(bench, [&]() { return (read_register(bench, reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
             4000, "REMAP_ALLOC idle");
    int64_t cycle = bench.cycle;
    bench.apb_write(reg::kRemapAlloc, (uint32_t(RefModel::row_of(targets[size_t(index)])) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
                                          (uint32_t(bank) << HF_BISR_REMAP_ALLOC_BANK_SHIFT) |
                                          HF_BISR_REMAP_ALLOC_MULTI_MASK);
    bench.model.touch(targets[size_t(index)]);
    return cycle;
  };
  auto served = [&](int index, int64_t after) {
    return spare_write_into(bench, log, bank, targets[size_t(index)], values[size_t(index)], index, after);
  };

  // Allocation k cancels entry k, and entry k + 2 becomes the second victim.
  // Its test starts soon after the spare write and runs back to back once
  // the bank grants it, so the delay is counted from that write.
  int64_t requested     = allocate_multi(0);
  int64_t spare_written = served(0, requested);
  int     cuts          = 0;
  int     allocations   = 1;
  for (int trial = 0; trial <= max_delay; ++trial) {
    std::string where  = "delay " + std::to_string(trial);
    uint32_t    victim = home_of[trial + 2];
    while (bench.cycle < spare_written + trial) bench.tick();
    int64_t next_written = allocate_multi(trial + 1);
    ++allocations;
    int64_t next_spare = served(trial + 1, next_written);

    // the copy-back of entry trial + 1 opens with a read of its spare
    int64_t chain = -1;
    for (const auto& access : log.of_row(bank, kHomeRows + trial + 1, log.after(next_written))) {
      if (!access.write) {
        chain = access.cycle;
        break;
      }
    }
    expect(chain > 0, where + ": no copy-back of entry " + std::to_string(trial + 1));

    // the victim's test ahead of that copy-back
    int     accesses = 0;
    int64_t first    = -1;
    int64_t last     = -1;
    for (const auto& access : log.of_word(victim, log.after(requested))) {
      if (access.cycle >= chain) break;
      if (first < 0) first = access.cycle;
      ++accesses;
      last = access.cycle;
    }
    std::printf("%s: spare write at %lld, allocation written at %lld, %d accesses of the test of %s from %lld "
                "to %lld, copy-back from %lld\n",
                where.c_str(), static_cast<long long>(spare_written), static_cast<long long>(next_written),
                accesses, word_name(victim).c_str(), static_cast<long long>(first), static_cast<long long>(last),
                static_cast<long long>(chain));
    expect(accesses != 1, where + ": the test of " + word_name(victim) + " stopped after its first access");
    if (accesses >= 2 && accesses < kTestAccesses) ++cuts;
    requested     = next_written;
    spare_written = next_spare;
  }
  saturate = false;
  bench.drain();
  bench.ticks(400);

  metric("cover_chain_cut_victim_test_cuts", double(cuts));
  expect(cuts > 0, "no allocation landed while a victim test was between its accesses, delays 0 to " +
                       std::to_string(max_delay));
  for (int index = 0; index < allocations; ++index) {
    CamEntry entry = read_cam_entry(bench, bank, index);
    expect(entry.state == HF_BISR_REMAP_STATE_VALID && entry.multi &&
               entry.row == uint32_t(RefModel::row_of(targets[size_t(index)])),
           "entry " + std::to_string(index) + " does not hold " + word_name(targets[size_t(index)]));
  }
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(allocations), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  bench.read_back(std::vector<uint32_t>(targets.begin(), targets.begin() + allocations));
  bench.read_back(singles);
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
  bench.check_counts("after the cut victim tests");
}

// ============================================================================
// Chain waiting behind a test that starts in the decision cycle
// ============================================================================

// Probe timing, in cycles after the spare write of the settling allocation
constexpr int     kProbeOffsets = 10;
constexpr int64_t kChainToSpare = 32;  // copy-back, freed-spare test and migration (T9)

// Raw words of the spare test, each written and then read
constexpr uint64_t kTestPatterns[] = {0, ~0ULL, 0x5555555555555555ULL, 0xAAAAAAAAAAAAAAAAULL};

struct ProbeTrial {
  int     offset   = 0;
  int64_t written  = 0;
  int64_t chain    = 0;
  int     accesses = 0;
  int64_t last     = -1;
  int64_t offer() const { return chain - written; }
};

// The CAM of bank 3 is full of cancellable single-fault entries, and host
// beats of full words to other rows keep the bank busy, so a background
// test waits for its grant until it has aged. Each trial is two multi-fault
// REMAP_ALLOC writes. The first settles the bank and leaves the home-row
// test of the new second victim waiting. The second is written 0 to 9
// cycles after the first one's spare write, so its command is accepted
// before, in and after the cycle in which that test is granted. A test granted in the
// cycle after the command ends at its next access, and the copy-back that
// opens the chain then waits one cycle for it and passes one cycle later
// than in every other trial. Every chain must open within that one cycle,
// at least one trial must build the wait, and every allocation must end in
// its victim's entry with its data and its record.
void test_cover_chain_waits(Bench& bench) {
  quiet_start(bench);
  const int bank    = 3;
  auto      singles = fill_with_singles(bench, bank, 600);
  std::map<int, uint32_t> home_of = cancellable_homes(bench, bank);  // entry index to its word
  bench.ticks(400);
  pop_log(bench);
  uint32_t repairs = read_register(bench, reg::kRepairCount);

  // targets, allocation k cancelling entry k
  const int             allocations = 2 * kProbeOffsets;
  std::vector<uint32_t> targets;
  std::vector<uint64_t> values;
  std::set<uint32_t>    avoid(singles.begin(), singles.end());
  for (int index = 0; index < allocations; ++index) {
    uint32_t word = word_index(bank, 3000 + 7 * index);
    values.push_back(bench.random() | 1);
    write_word(bench, word, values.back());
    targets.push_back(word);
    avoid.insert(word);
  }
  bench.drain();

  // full-word host beats, so that no write-back moves the aged grant
  std::set<uint32_t> written;
  bool               saturate = true;
  ArrayLog           log(bench);
  EveryCycle         driver(bench, [&]() {
    if (saturate) keep_bank_busy(bench, bank, avoid, written, false);
  });

  auto allocate_multi = [&](int index) {
    int64_t cycle  = bench.cycle;
    auto    result = bench.apb(true, reg::kRemapAlloc, remap_alloc_value(targets[size_t(index)], true));
    expect(!result.slverr, "REMAP_ALLOC write for " + word_name(targets[size_t(index)]) + " refused");
    bench.model.touch(targets[size_t(index)]);
    return cycle;
  };
  auto served = [&](int index, int64_t after) {
    return spare_write_into(bench, log, bank, targets[size_t(index)], values[size_t(index)], index, after);
  };

  std::vector<ProbeTrial> trials;
  for (int offset = 0; offset < kProbeOffsets; ++offset) {
    const int   settle = 2 * offset;
    const int   probe  = settle + 1;
    std::string where  = "offset " + std::to_string(offset);
    wait_for(bench, [&]() { return !alloc_busy(bench); }, 4000, "REMAP_ALLOC idle");
    int64_t settled = served(settle, allocate_multi(settle));

    // probe
    ProbeTrial trial;
    trial.offset = offset;
    while (bench.cycle < settled + offset) bench.tick();
    trial.written       = allocate_multi(probe);
    int64_t spare_write = served(probe, trial.written);

    // the copy-back of entry probe opens with a read of its spare
    trial.chain = -1;
    for (const auto& access : log.of_row(bank, kHomeRows + probe, log.after(trial.written))) {
      if (!access.write) {
        trial.chain = access.cycle;
        break;
      }
    }
    expect(trial.chain > 0, where + ": no copy-back of entry " + std::to_string(probe));
    expect(spare_write - trial.chain <= kChainToSpare,
           where + ": spare write " + std::to_string(spare_write - trial.chain) + " cycles after the copy-back");

    // second victim's test ahead of the chain, one access a cycle
    uint32_t victim = home_of[probe + 1];
    for (const auto& access : log.of_word(victim, log.after(settled))) {
      if (access.cycle >= trial.chain) break;
      uint64_t pattern = kTestPatterns[std::min(trial.accesses, kTestAccesses - 1) / 2];
      expect(trial.accesses < kTestAccesses && access.write == (trial.accesses % 2 == 0) &&
                 access.value == Code72{pattern, uint8_t(pattern)} &&
                 (trial.last < 0 || access.cycle == trial.last + 1),
             where + ": access " + std::to_string(trial.accesses) + " of the test of " + word_name(victim) +
                 " in cycle " + std::to_string(access.cycle) + " is not the next step of a spare test");
      ++trial.accesses;
      trial.last = access.cycle;
    }
    expect(trial.accesses == 0 || (trial.accesses >= 2 && trial.last + 1 == trial.chain),
           where + ": the test of " + word_name(victim) + " made " + std::to_string(trial.accesses) +
               " accesses, the last in cycle " + std::to_string(trial.last) + ", and the chain opened in cycle " +
               std::to_string(trial.chain));
    std::printf("%s: settled at %lld, probe written at %lld, %d accesses of the test of %s up to %lld, copy-back "
                "at %lld (+%lld), spare write at %lld\n",
                where.c_str(), static_cast<long long>(settled), static_cast<long long>(trial.written),
                trial.accesses, word_name(victim).c_str(), static_cast<long long>(trial.last),
                static_cast<long long>(trial.chain), static_cast<long long>(trial.offer()),
                static_cast<long long>(spare_write));
    trials.push_back(trial);

    // one record for each repair
    bench.ticks(300);
    auto records = pop_log(bench);
    expect(records.size() == 2, where + ": " + std::to_string(records.size()) + " log records" + listing(records));
    for (size_t index = 0; index < records.size() && index < 2; ++index) {
      int entry = settle + int(index);
      expect(records[index].kind == HF_BISR_LOG_REPAIRED && records[index].bank == bank &&
                 records[index].row == RefModel::row_of(targets[size_t(entry)]) && records[index].entry == entry &&
                 !records[index].spare,
             where + ": record " + describe(records[index]) + " for " + word_name(targets[size_t(entry)]));
    }
  }
  saturate = false;
  bench.drain();
  bench.ticks(400);

  // one cycle more to the chain only where the test started in the
  // decision cycle and was cut behind it
  int64_t base = trials.front().offer();
  for (const auto& trial : trials) base = std::min(base, trial.offer());
  int waits = 0;
  for (const auto& trial : trials) {
    std::string where = "offset " + std::to_string(trial.offset);
    expect(trial.offer() <= base + 1, where + ": copy-back " + std::to_string(trial.offer()) +
                                          " cycles after the write, against " + std::to_string(base) +
                                          " in the fastest trial");
    if (trial.offer() == base + 1) {
      expect(trial.accesses == 2, where + ": copy-back one cycle late behind a test of " +
                                      std::to_string(trial.accesses) + " accesses");
      ++waits;
    }
  }
  metric("cover_chain_waits_trials", double(waits));
  expect(waits > 0, "no test started in the cycle after its command, offsets 0 to " +
                        std::to_string(kProbeOffsets - 1));

  // table, counts and contents
  for (int index = 0; index < kSpareEntries; ++index) {
    CamEntry    entry = read_cam_entry(bench, bank, index);
    std::string name  = "entry " + std::to_string(index);
    if (index < allocations) {
      expect(entry.state == HF_BISR_REMAP_STATE_VALID && entry.multi &&
                 entry.row == uint32_t(RefModel::row_of(targets[size_t(index)])),
             name + " does not hold " + word_name(targets[size_t(index)]));
    } else {
      expect(entry.state == HF_BISR_REMAP_STATE_VALID && !entry.multi && entry.cancellable &&
                 word_index(bank, int(entry.row)) == home_of[index],
             name + " lost " + word_name(home_of[index]));
    }
    expect(entry.rc2f == allocations && entry.rc1f == allocations - 1,
           "RC2F " + std::to_string(entry.rc2f) + " and RC1F " + std::to_string(entry.rc1f));
  }
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(allocations), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  for (int index = 0; index < kSpareEntries; ++index) {
    uint32_t word = index < allocations ? targets[size_t(index)] : home_of[index];
    int      row  = kHomeRows + index;
    expect(bench.cells.peek(bank, row) == hsiao::encode(bench.model.word(word).data),
           "spare row " + std::to_string(row) + " does not hold " + word_name(word));
  }
  for (int index = 0; index < allocations; ++index) {
    uint32_t word = home_of[index];
    expect(cells_of(bench, word) == hsiao::encode(bench.model.word(word).data),
           word_name(word) + " not copied back to its home row");
  }
  bench.read_back(targets);
  bench.read_back(singles);
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
  bench.check_counts("after the chains behind tests started in the decision cycle");
}

// ============================================================================
// Test table
// ============================================================================

const NamedCase kCases[] = {
    {"cover_march_reports_held", 100000, test_cover_march_reports_held},
    {"cover_pair_passed_over",   200000, test_cover_pair_passed_over},
    {"cover_chain_cut_victim_test", 200000, test_cover_chain_cut_victim_test},
    {"cover_chain_waits",           200000, test_cover_chain_waits},
};

}  // namespace

bool cover_test(const std::string& name, Bench& bench, int& status) {
  return run_named_case(kCases, name, bench, status);
}
