// ----------------------------------------------------------------------------
// tests_march.cpp : March coverage campaign, boot and element tests
// ----------------------------------------------------------------------------

#include "tests_march.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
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


// Codeword bit groups of the elements: E holds the even bits, O the odd ones
const Code72 kEven = {0x5555555555555555ULL, 0x55};
const Code72 kOdd  = {0xAAAAAAAAAAAAAAAAULL, 0xAA};
const Code72 kOnes = {~0ULL, 0xFF};
const Code72 kZero = {0, 0};

Code72 operator^(const Code72& left, const Code72& right) {
  return {left.data ^ right.data, uint8_t(left.check ^ right.check)};
}

void set_policy(Bench& bench, uint32_t policy) { bench.apb_write(reg::kRepairCtrl, policy); }

uint32_t fail_count(Bench& bench) { return bench.apb_read(reg::kMarchFailCount); }

// ============================================================================
// Registers of the repair loop
// ============================================================================

struct DiagLast {
  int      bank  = 0;
  int      row   = 0;
  int      count = 0;
  int      klass = 0;
  uint32_t raw   = 0;
};

DiagLast read_diag_last(Bench& bench) {
  DiagLast last;
  last.raw   = bench.apb_read(reg::kDiagLast);
  last.bank  = int((last.raw & HF_BISR_DIAG_LAST_BANK_MASK) >> HF_BISR_DIAG_LAST_BANK_SHIFT);
  last.row   = int((last.raw & HF_BISR_DIAG_LAST_ROW_MASK) >> HF_BISR_DIAG_LAST_ROW_SHIFT);
  last.count = int((last.raw & HF_BISR_DIAG_LAST_COUNT_MASK) >> HF_BISR_DIAG_LAST_COUNT_SHIFT);
  last.klass = int((last.raw & HF_BISR_DIAG_LAST_CLASS_MASK) >> HF_BISR_DIAG_LAST_CLASS_SHIFT);
  return last;
}

const char* state_name(uint32_t state) {
  switch (state) {
    case HF_BISR_REMAP_STATE_FREE: return "free";
    case HF_BISR_REMAP_STATE_VALID: return "valid";
    case HF_BISR_REMAP_STATE_RETIRED: return "retired";
    default: return "bad";
  }
}

// remap table invariants
void check_table(const std::vector<CamEntry>& table, int bank, const std::string& where) {
  std::set<uint32_t> rows;
  for (const auto& entry : table) {
    std::string name = where + ": bank " + std::to_string(bank) + " entry " +
                       std::to_string(entry.index);
    expect(entry.state <= HF_BISR_REMAP_STATE_RETIRED, name + " has state 3");
    if (entry.state != HF_BISR_REMAP_STATE_VALID) continue;
    expect(rows.insert(entry.row).second,
           name + " maps row " + std::to_string(entry.row) + " a second time");
    if (entry.multi) {
      expect(entry.index < entry.rc2f, name + " multi entry at or above RC2F " +
                                           std::to_string(entry.rc2f));
    } else {
      expect(entry.index > entry.rc1f, name + " single entry at or below RC1F " +
                                           std::to_string(entry.rc1f));
    }
  }
}

// software allocation
void request_alloc(Bench& bench, int bank, int row, bool multi) {
  int64_t start = bench.cycle;
  while (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) {
    expect(bench.cycle - start < 20000, "REMAP_ALLOC stays busy");
  }
  uint32_t value = (uint32_t(row) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
                   (uint32_t(bank) << HF_BISR_REMAP_ALLOC_BANK_SHIFT) |
                   (multi ? HF_BISR_REMAP_ALLOC_MULTI_MASK : 0u);
  bench.apb_write(reg::kRemapAlloc, value);
}

uint32_t wait_repairs(Bench& bench, uint32_t count, int64_t limit, const std::string& what) {
  int64_t start = bench.cycle;
  uint32_t done = 0;
  while ((done = bench.apb_read(reg::kRepairCount)) < count) {
    expect(bench.cycle - start < limit, what + ": REPAIR_COUNT " + std::to_string(done) +
                                            ", expected " + std::to_string(count));
  }
  return done;
}

// ============================================================================
// Fault drawing
// ============================================================================

enum class Family { StuckAt, Transition, Inversion, Idempotent, State };

const char* family_name(Family family) {
  switch (family) {
    case Family::StuckAt: return "stuck_at";
    case Family::Transition: return "transition";
    case Family::Inversion: return "coupling_inversion";
    case Family::Idempotent: return "coupling_idempotent";
    default: return "coupling_state";
  }
}

enum class Region { Home, MappedSpare, FreeSpare };

const char* region_name(Region region) {
  switch (region) {
    case Region::Home: return "home";
    case Region::MappedSpare: return "mapped_spare";
    default: return "free_spare";
  }
}

CellFault draw_fault(Bench& bench, Family family) {
  CellFault fault;
  fault.bit = int(bench.random_below(72));
  switch (family) {
    case Family::StuckAt:
      fault.kind  = FaultKind::StuckAt;
      fault.value = bench.random_below(2) != 0;
      break;
    case Family::Transition:
      fault.kind = bench.random_below(2) ? FaultKind::RiseFail : FaultKind::FallFail;
      break;
    default: {
      fault.kind = family == Family::Inversion    ? FaultKind::CouplingInv
                   : family == Family::Idempotent ? FaultKind::CouplingIdem
                                                  : FaultKind::CouplingState;
      bool up = fault.bit == 0 || (fault.bit < 71 && bench.random_below(2));
      fault.aggressor       = up ? fault.bit + 1 : fault.bit - 1;
      fault.aggressor_rise  = bench.random_below(2) != 0;
      fault.value           = bench.random_below(2) != 0;
      fault.aggressor_value = bench.random_below(2) != 0;
      break;
    }
  }
  return fault;
}

std::string describe(const CellFault& fault) {
  char text[96];
  switch (fault.kind) {
    case FaultKind::StuckAt:
      std::snprintf(text, sizeof(text), "bit %d stuck-at-%d", fault.bit, int(fault.value));
      break;
    case FaultKind::RiseFail:
      std::snprintf(text, sizeof(text), "bit %d fails to rise", fault.bit);
      break;
    case FaultKind::FallFail:
      std::snprintf(text, sizeof(text), "bit %d fails to fall", fault.bit);
      break;
    case FaultKind::CouplingInv:
      std::snprintf(text, sizeof(text), "bit %d inverted on %s of bit %d", fault.bit,
                    fault.aggressor_rise ? "rise" : "fall", fault.aggressor);
      break;
    case FaultKind::CouplingIdem:
      std::snprintf(text, sizeof(text), "bit %d forced to %d on %s of bit %d", fault.bit,
                    int(fault.value), fault.aggressor_rise ? "rise" : "fall", fault.aggressor);
      break;
    default:
      std::snprintf(text, sizeof(text), "bit %d reads %d while bit %d is %d", fault.bit,
                    int(fault.value), fault.aggressor, int(fault.aggressor_value));
      break;
  }
  return text;
}

// ============================================================================
// Expected detection
// ============================================================================

// one faulty row under the element or spare-test patterns
class RowProbe {
 public:
  RowProbe(const CellFault& fault, const Code72& stored) {
    faults_.add(0, 0, fault);
    cell_ = faults_.settle(0, 0, stored);
  }

  const Code72& cell() const { return cell_; }

  // write, then read back and compare
  bool write_read(const Code72& value) {
    cell_ = faults_.write_effect(0, 0, cell_, value);
    return cell_ != value;
  }

  // A correctable base is restored corrected, anything else raw.
  bool element(bool second) {
    Code72  base    = cell_;
    Decoded decoded = hsiao::decode(base);
    Code72  restore = decoded.klass == EccClass::Corrected ? hsiao::encode(decoded.data) : base;
    const Code72& first = second ? kEven : kOdd;
    const Code72& third = second ? kOdd : kEven;
    bool failed = false;
    failed |= write_read(base ^ first);
    failed |= write_read(base ^ kOnes);
    failed |= write_read(base ^ third);
    failed |= write_read(restore);
    return failed;
  }

  bool spare_test() {
    bool failed = false;
    failed |= write_read(kZero);
    failed |= write_read(kOnes);
    failed |= write_read(kEven);
    failed |= write_read(kOdd);
    return failed;
  }

 private:
  FaultMap faults_;
  Code72   cell_;
};

bool element_pair_detects(const CellFault& fault, const Code72& stored) {
  RowProbe probe(fault, stored);
  bool first = probe.element(false);
  return probe.element(true) || first;
}

bool spare_test_detects(const CellFault& fault, const Code72& stored) {
  RowProbe probe(fault, stored);
  return probe.spare_test();
}

// ============================================================================
// Host traffic beside the March
// ============================================================================

struct SideTraffic {
  std::vector<uint32_t> hot_words;   // faulty words, a share of all accesses
  int      per_mille   = 120;        // chance of a new transaction in a cycle
  size_t   window      = 3;
  uint32_t lowest_word = 0;          // uniform part of the traffic
  uint32_t word_span   = kWords;
  std::function<uint32_t()> near_word;  // a word the March reaches soon
  std::set<uint32_t> written;
  uint64_t issued = 0;

  void step(Bench& bench) {
    if (bench.axi.reads_pending() + bench.axi.writes_pending() >= window) return;
    if (int(bench.random_below(1000)) >= per_mille) return;
    uint32_t word;
    uint64_t pick = bench.random_below(100);
    if (pick < 25 && !hot_words.empty()) word = hot_words[bench.random_below(hot_words.size())];
    else if (pick < 45 && near_word) word = near_word();
    else word = lowest_word + uint32_t(bench.random_below(word_span));
    word %= kWords;

    TxnPtr   txn;
    uint32_t beats = 1 + uint32_t(bench.random_below(2) ? 0 : bench.random_below(4));
    if (bench.random_below(2)) {
      std::vector<uint64_t> data;
      std::vector<uint8_t>  strb;
      for (uint32_t beat = 0; beat < beats; ++beat) {
        data.push_back(bench.random());
        strb.push_back(bench.random_below(5) == 0 ? uint8_t(bench.random()) : uint8_t(0xFF));
        written.insert((word + beat) % kWords);
      }
      txn = bench.make_write(bench.address_of(word), data, strb, 3, BurstIncr,
                             uint32_t(bench.random_below(16)));
    } else {
      txn = bench.make_read(bench.address_of(word), beats - 1, 3, BurstIncr,
                            uint32_t(bench.random_below(16)));
    }
    bench.submit(txn);
    ++issued;
  }

  void finish(Bench& bench) {
    bench.drain();
    bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
  }
};

// ============================================================================
// Report collection
// ============================================================================

struct Report {
  int64_t  cycle = 0;
  DiagLast last;
  uint32_t step  = 1;  // MARCH_FAIL_COUNT increase seen with this report
};

// DIAG_LAST read after every MARCH_FAIL_COUNT step
class ReportLog {
 public:
  explicit ReportLog(Bench& bench) : bench_(bench) { count_ = fail_count(bench); }

  void poll() {
    uint32_t count = fail_count(bench_);
    if (count == count_) return;
    Report report;
    report.cycle = bench_.cycle;
    report.last  = read_diag_last(bench_);
    report.step  = count - count_;
    if (report.step > 1) ++merged_steps;
    count_ = count;
    reports.push_back(report);
  }

  std::vector<Report> reports;
  uint32_t            merged_steps = 0;

 private:
  Bench&   bench_;
  uint32_t count_ = 0;
};

// ============================================================================
// Element bases seen at the array
// ============================================================================

// The base of each element on the watched rows, taken from the array: R1 is
// a read whose row is written two cycles later with the read word xor O
// (first element) or xor E (second element). A host write between the two
// elements of a word changes the base of the second, so the expected
// detection is worked out from the bases the elements really had.
class BaseTracker {
 public:
  struct Seen {
    int64_t cycle  = -100;
    Code72  value;
  };
  struct Element {
    int64_t cycle  = 0;
    bool    second = false;
    Code72  base;
  };

  explicit BaseTracker(Bench& bench)
      : bench_(bench), spare_step_(size_t(kBanks) * 64, 0), spare_tests_(size_t(kBanks) * 64, 0) {
    bench.cells.observer = [this](int bank, int row, bool write, const Code72& value) {
      if (row >= kHomeRows && write) note_spare_write(bank, row - kHomeRows, value);
      auto found = last_read_.find(key(bank, row));
      if (found == last_read_.end()) return;
      Seen& seen = found->second;
      if (!write) {
        seen = {bench_.cycle, value};
        return;
      }
      if (bench_.cycle - seen.cycle != 2) return;
      // the stored word may differ from the written one at the faulty cell
      int to_odd  = popcount(value ^ (seen.value ^ kOdd));
      int to_even = popcount(value ^ (seen.value ^ kEven));
      if (to_odd <= 1 && to_odd < to_even) elements[key(bank, row)].push_back({seen.cycle, false, seen.value});
      if (to_even <= 1 && to_even < to_odd) {
        elements[key(bank, row)].push_back({seen.cycle, true, seen.value});
        if (row < kHomeRows) furthest_word = std::max(furthest_word, int64_t(word_index(bank, row)));
      }
    };
  }
  ~BaseTracker() { bench_.cells.observer = nullptr; }

  void watch(int bank, int row) { last_read_[key(bank, row)] = Seen(); }

  // whether the elements seen on the row had the fault show at a read
  bool sensitized(int bank, int row, const CellFault& fault) const {
    auto found = elements.find(key(bank, row));
    if (found == elements.end()) return false;
    for (const auto& element : found->second) {
      RowProbe probe(fault, element.base);
      if (probe.element(element.second)) return true;
    }
    return false;
  }

  int count(int bank, int row) const {
    auto found = elements.find(key(bank, row));
    return found == elements.end() ? 0 : int(found->second.size());
  }

  // complete spare tests (zeros, ones, 0x55.., 0xAA.. written in turn)
  int spare_tests(int bank, int entry) const { return spare_tests_[size_t(bank * 64 + entry)]; }

  std::map<uint32_t, std::vector<Element>> elements;

  // last home-row word whose second element was seen
  int64_t furthest_word = -1;

 private:
  static uint32_t key(int bank, int row) { return uint32_t(bank) * kPhysRows + uint32_t(row); }

  void note_spare_write(int bank, int entry, const Code72& value) {
    static const Code72 order[] = {kZero, kOnes, kEven, kOdd};
    uint8_t& step = spare_step_[size_t(bank * 64 + entry)];
    if (value == order[step]) {
      step = uint8_t(step + 1);
    } else {
      step = value == kZero ? 1 : 0;
    }
    if (step == 4) {
      ++spare_tests_[size_t(bank * 64 + entry)];
      step = 0;
    }
  }

  Bench&                   bench_;
  std::map<uint32_t, Seen> last_read_;
  std::vector<uint8_t>     spare_step_;
  std::vector<int>         spare_tests_;
};

// ============================================================================
// Coverage campaign
// ============================================================================

struct Placed {
  Family    family;
  Region    region;
  CellFault fault;
  int       bank      = 0;
  int       row       = 0;   // physical row
  uint32_t  word      = 0;   // logical word, home and mapped spares
  int       entry     = -1;  // spare entry
  bool      expected  = true;   // sensitized by the elements or spare test that ran
  bool      any_base  = true;   // sensitized by an element pair on one base
  bool      at_pointer = false; // free entry at RC1F or RC2F, tested before the fault
  bool      detected  = false;
  int64_t   found_cycle = -1;
  int       reports   = 0;
  std::string anomaly;
};

struct CampaignPlan {
  std::vector<Family> families;
  uint32_t window_words  = 7168;   // words visited from the start of the pass
  int      slot_words    = 8;      // one fault at most per slot of words
  int      fill_pct      = 95;     // share of slots that get a fault
  int      mapped_per_bank = 2;
  int      free_per_bank   = 6;
  uint32_t interval      = 16;

  // Whole pass: every free spare gets a fault, the pass must complete, and
  // only the coverage figures and checks that could not run fail the test.
  bool     whole_pass    = false;
};

// the scope of one whole transparent pass
CampaignPlan whole_pass_plan(std::vector<Family> families) {
  CampaignPlan plan;
  plan.families      = std::move(families);
  plan.window_words  = kWords;
  plan.free_per_bank = 64;
  plan.whole_pass    = true;
  return plan;
}

uint32_t pass_count(Bench& bench) {
  return (bench.apb_read(reg::kMarchStatus) & HF_BISR_MARCH_STATUS_PASSES_MASK) >>
         HF_BISR_MARCH_STATUS_PASSES_SHIFT;
}

void run_campaign(Bench& bench, const CampaignPlan& plan, const std::string& name) {
  // reset with the March held off, so that the pass starts after injection
  // The scrub is held off as well. A demand slot that finds a recurring
  // error starts a diagnostic pair, whose reports and single-fault repair
  // would count faults the pass never reached.
  bench.power_up();
  bench.ticks(2);
  bench.apb_write(reg::kMarchCtrl, 0);
  bench.apb_write(reg::kScrubCtrl, 0);
  bench.model.set_scrub(false);
  std::printf("scrub off for the pass: patrol and demand disabled before the sweep ends\n");
  bench.wait_init_done(8000);
  bench.set_march(false, plan.interval);
  bool spare_while_last = bench.seed % 2 == 1;
  set_policy(bench, spare_while_last ? HF_BISR_POLICY_SPARE_WHILE_LAST : HF_BISR_POLICY_UE_ONLY);
  expect(fail_count(bench) == 0, "MARCH_FAIL_COUNT not zero before the pass");

  // words that live in a spare before the pass
  std::vector<std::pair<int, int>> mapped;
  for (int bank = 0; bank < kBanks; ++bank) {
    for (int count = 0; count < plan.mapped_per_bank; ++count) {
      int row = int(bench.random_below(plan.window_words / kBanks));
      bool taken = false;
      for (auto& item : mapped) taken |= item.first == bank && item.second == row;
      if (taken) continue;
      request_alloc(bench, bank, row, false);
      mapped.push_back({bank, row});
    }
  }
  wait_repairs(bench, uint32_t(mapped.size()), 60000, "software allocations");
  std::vector<std::vector<CamEntry>> tables;
  for (int bank = 0; bank < kBanks; ++bank) {
    tables.push_back(read_cam_table(bench, bank));
    check_table(tables.back(), bank, "after allocation");
  }
  std::map<uint32_t, int> spare_of;  // mapped word to entry
  for (auto& item : mapped) {
    int found = -1;
    for (const auto& entry : tables[size_t(item.first)]) {
      if (entry.state == HF_BISR_REMAP_STATE_VALID && int(entry.row) == item.second) found = entry.index;
    }
    expect(found >= 0, "allocated row " + std::to_string(item.second) + " of bank " +
                           std::to_string(item.first) + " has no valid entry");
    uint32_t word = word_index(item.first, item.second);
    spare_of[word] = found;
    bench.model.touch(word);
  }

  // random contents in the window, so that bases differ from word to word
  SideTraffic traffic;
  traffic.lowest_word = 0;
  traffic.word_span   = plan.window_words;
  for (uint32_t start = 0; start < plan.window_words; start += 256) {
    std::vector<uint64_t> data;
    std::vector<uint8_t>  strb;
    for (int beat = 0; beat < 256; ++beat) {
      data.push_back(bench.random());
      strb.push_back(0xFF);
    }
    bench.submit(bench.make_write(bench.address_of(start), data, strb));
    bench.drain();
  }
  bench.ticks(20);

  // placement: one fault in each mapped spare, a few free spares a bank, and
  // the home rows of words spread over the window
  std::vector<Placed> placed;
  auto next_family = [&]() { return plan.families[bench.random_below(plan.families.size())]; };
  for (auto& item : spare_of) {
    Placed fault;
    fault.family = next_family();
    fault.region = Region::MappedSpare;
    fault.bank   = RefModel::bank_of(item.first);
    fault.entry  = item.second;
    fault.row    = kHomeRows + item.second;
    fault.word   = item.first;
    placed.push_back(fault);
  }
  // The entries at the two pointers were tested ahead of need before the
  // injection, so a fault there is a spare failing after its test. It is
  // found once the spare serves a word, as in the mapped spares. The window
  // leaves them out, and the whole pass counts them as free spares.
  for (int bank = 0; bank < kBanks; ++bank) {
    std::vector<int> free_entries;
    for (const auto& entry : tables[size_t(bank)]) {
      bool pointer = entry.index == entry.rc1f || entry.index == entry.rc2f;
      if (entry.state == HF_BISR_REMAP_STATE_FREE && (plan.whole_pass || !pointer)) {
        free_entries.push_back(entry.index);
      }
    }
    for (int count = 0; count < plan.free_per_bank && !free_entries.empty(); ++count) {
      size_t pick = bench.random_below(free_entries.size());
      const CamEntry& entry = tables[size_t(bank)][size_t(free_entries[pick])];
      Placed fault;
      fault.family     = next_family();
      fault.region     = Region::FreeSpare;
      fault.bank       = bank;
      fault.entry      = entry.index;
      fault.row        = kHomeRows + fault.entry;
      fault.at_pointer = entry.index == entry.rc1f || entry.index == entry.rc2f;
      placed.push_back(fault);
      free_entries.erase(free_entries.begin() + long(pick));
    }
  }
  // Faulty words keep three words apart, so that reports of two words never
  // fall between two polls.
  int64_t previous = -8;
  for (uint32_t slot = 0; slot + uint32_t(plan.slot_words) <= plan.window_words;
       slot += uint32_t(plan.slot_words)) {
    if (int(bench.random_below(100)) >= plan.fill_pct) continue;
    uint32_t word = slot + uint32_t(bench.random_below(uint64_t(plan.slot_words)));
    if (int64_t(word) - previous < 3 || spare_of.count(word)) continue;
    previous = word;
    Placed fault;
    fault.family = next_family();
    fault.region = Region::Home;
    fault.bank   = RefModel::bank_of(word);
    fault.row    = RefModel::row_of(word);
    fault.word   = word;
    placed.push_back(fault);
  }
  std::map<uint32_t, size_t> by_word;
  BaseTracker bases(bench);
  for (size_t index = 0; index < placed.size(); ++index) {
    Placed& item = placed[index];
    item.fault = draw_fault(bench, item.family);
    Code72 stored = bench.cells.peek(item.bank, item.row);
    item.any_base = item.region == Region::FreeSpare ? spare_test_detects(item.fault, stored)
                                                     : element_pair_detects(item.fault, stored);
    item.expected = item.any_base && !item.at_pointer;
    if (item.region != Region::FreeSpare) bases.watch(item.bank, item.row);
    bench.cells.inject(item.bank, item.row, item.fault);
    if (item.region == Region::Home) {
      bench.model.note_cells_changed(item.bank, item.row);
      traffic.hot_words.push_back(item.word);
    }
    if (item.region == Region::MappedSpare) traffic.hot_words.push_back(item.word);
    if (item.region != Region::FreeSpare) by_word[item.word] = index;
  }

  // one pass over the window at the shortest interval, with host traffic
  uint32_t passes_before = pass_count(bench);
  uint32_t last_word = plan.window_words - 1;
  while (spare_of.count(last_word)) --last_word;
  for (uint32_t word = 0; word < plan.window_words; ++word) {
    if (!spare_of.count(word)) bases.watch(RefModel::bank_of(word), RefModel::row_of(word));
  }
  int64_t start = bench.cycle;
  bench.set_march(true, plan.interval);
  traffic.near_word = [&]() {
    return uint32_t(bases.furthest_word + 3 + int64_t(bench.random_below(4)));
  };
  ReportLog log(bench);

  // Elements may start later than every interval (lock age, open sequences
  // of other sources), so the window closes on the elements seen at the
  // array and not on a cycle count.
  int64_t element_cycles = 2 * int64_t(plan.interval);
  int64_t nominal        = element_cycles * int64_t(plan.window_words);
  int64_t deadline       = start + 2 * nominal;
  int64_t reached        = -1;
  while (bench.cycle < deadline) {
    traffic.step(bench);
    log.poll();
    if (reached < 0 && bases.furthest_word >= int64_t(last_word)) reached = bench.cycle;
    if (reached >= 0 && bench.cycle - reached > 200) break;
  }
  int64_t end = bench.cycle;
  if (reached >= 0) {
    metric(name + "_window_cycles", double(reached - start));
    metric(name + "_element_period_cycles", double(reached - start) / (2.0 * (last_word + 1)));
  }

  // Elements held back by host beats, scrub slots or diagnostic pairs fall
  // behind one per interval, so the window stays open until every faulty
  // word has had an element and the whole pass until PASS_COUNT steps.
  if (!plan.whole_pass) {
    auto reached = [&]() {
      for (const auto& item : placed) {
        if (item.region != Region::FreeSpare && bases.count(item.bank, item.row) == 0) return false;
      }
      return true;
    };
    int64_t late = bench.cycle;
    while (!reached() && bench.cycle - late < 100000) {
      traffic.step(bench);
      log.poll();
    }
    for (int64_t extra = bench.cycle + element_cycles * 4; bench.cycle < extra;) {
      traffic.step(bench);
      log.poll();
    }
  }
  if (plan.whole_pass) {
    int64_t late = bench.cycle;
    while (pass_count(bench) == passes_before) {
      expect(bench.cycle - late < 200000, "the transparent pass did not complete");
      traffic.step(bench);
      log.poll();
    }
    metric(name + "_pass_cycles", double(bench.cycle - start));
  }
  bench.set_march(false, plan.interval);
  for (int settle = 0; settle < 40; ++settle) log.poll();

  // expected detection
  int without_element = 0;
  for (auto& item : placed) {
    if (item.region == Region::FreeSpare) continue;
    if (bases.count(item.bank, item.row) == 0) {
      ++without_element;
      std::printf("no element seen on bank %d row %d (%s)\n", item.bank, item.row,
                  region_name(item.region));
      continue;
    }
    item.expected = bases.sensitized(item.bank, item.row, item.fault);
  }

  // reports
  int false_alarms = 0;
  for (const auto& report : log.reports) {
    uint32_t word  = word_index(report.last.bank, report.last.row);
    auto     found = by_word.find(word);
    if (found == by_word.end()) {
      ++false_alarms;
      std::printf("report on a fault-free word: bank %d row %d count %d class %d at cycle %lld\n",
                  report.last.bank, report.last.row, report.last.count, report.last.klass,
                  static_cast<long long>(report.cycle));
      continue;
    }
    Placed& item = placed[found->second];
    item.detected = true;
    if (item.found_cycle < 0) item.found_cycle = report.cycle;
    ++item.reports;
    if (report.last.count != 1 || report.last.klass != 1) {
      item.anomaly = "report with count " + std::to_string(report.last.count) + " class " +
                     std::to_string(report.last.klass);
    }
  }

  // free spares: the spare test retires a failing entry, and every healthy
  // entry free through the pass was tested in it
  std::set<std::pair<int, int>> faulty_entries;
  for (const auto& item : placed) {
    if (item.region != Region::Home) faulty_entries.insert({item.bank, item.entry});
  }
  std::string untested;
  for (int bank = 0; bank < kBanks; ++bank) {
    auto before = tables[size_t(bank)];
    tables[size_t(bank)] = read_cam_table(bench, bank);
    check_table(tables[size_t(bank)], bank, "after the pass");
    for (int entry = 0; entry < 64; ++entry) {
      bool stayed_free = before[size_t(entry)].state == HF_BISR_REMAP_STATE_FREE &&
                         tables[size_t(bank)][size_t(entry)].state == HF_BISR_REMAP_STATE_FREE;
      if (stayed_free && !faulty_entries.count({bank, entry}) && bases.spare_tests(bank, entry) == 0) {
        untested += " " + std::to_string(bank) + "/" + std::to_string(entry);
      }
    }
  }
  for (auto& item : placed) {
    if (item.region != Region::FreeSpare) continue;
    const CamEntry& entry = tables[size_t(item.bank)][size_t(item.entry)];
    item.detected = entry.state == HF_BISR_REMAP_STATE_RETIRED;
    if (entry.state == HF_BISR_REMAP_STATE_VALID && item.expected && !item.at_pointer) {
      item.anomaly = "free spare taken into use (row " + std::to_string(entry.row) +
                     ") although its test sensitizes the fault";
    }
  }

  // Repairs that followed: none but the allocations under UE_ONLY, and under
  // SPARE_WHILE_LAST every single-fault word found while its bank still has
  // free entries. Words found in the last cycles may still be on their way.
  int in_spare = 0;
  int left_to_ecc = 0;
  int free_left = 0;
  std::string unrepaired_banks;
  for (int bank = 0; bank < kBanks; ++bank) {
    std::set<uint32_t> valid_rows;
    int bank_free = 0;
    for (const auto& entry : tables[size_t(bank)]) {
      if (entry.state == HF_BISR_REMAP_STATE_VALID) valid_rows.insert(entry.row);
      if (entry.state == HF_BISR_REMAP_STATE_FREE) ++bank_free;
    }
    free_left += bank_free;
    int skipped = 0;
    int found   = 0;
    int at_home = 0;
    for (const auto& item : placed) {
      if (item.bank != bank || item.region != Region::Home || !item.detected) continue;
      ++found;
      if (valid_rows.count(uint32_t(item.row))) continue;
      ++at_home;
      if (item.found_cycle < end - 2000) ++skipped;
    }
    std::printf("bank %d: %d faulty words found, %d left in their home row, %d entries free\n",
                bank, found, at_home, bank_free);
    in_spare    += found - at_home;
    left_to_ecc += at_home;
    if (spare_while_last && bank_free > 2 && skipped > 0) {
      unrepaired_banks += " bank " + std::to_string(bank) + " (" + std::to_string(skipped) +
                          " words, " + std::to_string(bank_free) + " entries free)";
    }
    for (uint32_t row : valid_rows) {
      bool allocated = spare_of.count(word_index(bank, int(row))) != 0;
      expect(spare_while_last || allocated,
             "UE_ONLY, but bank " + std::to_string(bank) + " row " + std::to_string(row) +
                 " was moved to a spare");
    }
  }
  metric(name + "_found_words_in_spare", in_spare);
  metric(name + "_found_words_left_to_ecc", left_to_ecc);
  metric(name + "_free_entries_left", free_left);

  // contents after the pass
  traffic.finish(bench);
  std::vector<uint32_t> faulty;
  for (auto& item : by_word) faulty.push_back(item.first);
  bench.read_back(faulty);

  // figures and misses
  std::map<Family, std::pair<int, int>> tally;
  std::map<Region, std::pair<int, int>> region_tally;
  int unexpected_misses = 0;
  int anomalies = 0;
  for (const auto& item : placed) {
    auto& family = tally[item.family];
    auto& region = region_tally[item.region];
    ++family.first;
    ++region.first;
    if (item.detected) {
      ++family.second;
      ++region.second;
    } else {
      if (item.expected) ++unexpected_misses;
      const char* reason = item.expected     ? "the patterns sensitize it"
                           : item.at_pointer ? "pointer entry, tested ahead of need before the fault"
                           : item.any_base   ? "a host write changed the base between the elements"
                                             : "the patterns cannot sensitize it";
      std::printf("MISS %s bank %d row %d%s %s (%s), %s\n", family_name(item.family), item.bank,
                  item.row, item.region == Region::Home ? "" : (" entry " + std::to_string(item.entry)).c_str(),
                  describe(item.fault).c_str(), region_name(item.region), reason);
    }
    if (!item.anomaly.empty()) {
      ++anomalies;
      std::printf("ANOMALY %s bank %d row %d %s: %s\n", family_name(item.family), item.bank,
                  item.row, describe(item.fault).c_str(), item.anomaly.c_str());
    }
  }
  metric(name + "_faults", double(placed.size()));
  metric(name + "_reports", double(log.reports.size()));
  metric(name + "_merged_count_steps", double(log.merged_steps));
  metric(name + "_repairs", double(bench.apb_read(reg::kRepairCount)));
  metric(name + "_host_transactions", double(traffic.issued));
  for (const auto& item : region_tally) {
    metric(name + "_" + region_name(item.first) + "_coverage_pct",
           100.0 * item.second.second / std::max(1, item.second.first));
  }
  std::string shortfall;
  std::string figure = plan.whole_pass ? "march_pass_" : "march_";
  int coupling_total = 0;
  int coupling_found = 0;
  for (const auto& item : tally) {
    double coverage = 100.0 * item.second.second / std::max(1, item.second.first);
    metric(figure + "coverage_" + family_name(item.first) + "_pct", coverage);
    metric(figure + "faults_" + family_name(item.first), item.second.first);
    bool coupling = item.first != Family::StuckAt && item.first != Family::Transition;
    if (coupling) {
      coupling_total += item.second.first;
      coupling_found += item.second.second;
    }
    double target = coupling ? 90.0 : 99.0;
    if (coverage < target) {
      shortfall += std::string(" ") + family_name(item.first) + " " + std::to_string(coverage) + "%";
    }
  }
  if (coupling_total > 0) {
    double coverage = 100.0 * coupling_found / coupling_total;
    metric(figure + "coverage_coupling_pct", coverage);
    if (coverage < 90.0) shortfall += " coupling " + std::to_string(coverage) + "%";
  }
  expect(shortfall.empty(), "coverage below target:" + shortfall);
  expect(without_element == 0, std::to_string(without_element) + " faulty words saw no element");

  // The window fails on any of these. The whole pass prints them, so that
  // its figures stand on their own.
  std::vector<std::string> findings;
  if (false_alarms > 0) findings.push_back(std::to_string(false_alarms) + " reports on fault-free words");
  if (!untested.empty()) findings.push_back("free spares not tested in the pass (bank/entry):" + untested);
  if (anomalies > 0) findings.push_back(std::to_string(anomalies) + " faults with a wrong report or spare use");
  if (unexpected_misses > 0) {
    findings.push_back(std::to_string(unexpected_misses) +
                       " faults missed that the element patterns sensitize");
  }
  if (!unrepaired_banks.empty()) {
    findings.push_back("SPARE_WHILE_LAST, but single-fault words were left to ECC with spares free in" +
                       unrepaired_banks);
  }
  if (plan.whole_pass) {
    metric(name + "_findings", double(findings.size()));
    for (const auto& finding : findings) std::printf("FINDING %s\n", finding.c_str());
  } else if (!findings.empty()) {
    fail(findings.front());
  }
}

void test_cov_stuck(Bench& bench) {
  CampaignPlan plan;
  plan.families = {Family::StuckAt};
  run_campaign(bench, plan, "cov_stuck");
}

void test_cov_transition(Bench& bench) {
  CampaignPlan plan;
  plan.families = {Family::Transition};
  run_campaign(bench, plan, "cov_transition");
}

void test_cov_coupling(Bench& bench) {
  CampaignPlan plan;
  plan.families = {Family::Inversion, Family::Idempotent, Family::State};
  run_campaign(bench, plan, "cov_coupling");
}

void test_pass_stuck(Bench& bench) {
  run_campaign(bench, whole_pass_plan({Family::StuckAt}), "pass_stuck");
}

void test_pass_transition(Bench& bench) {
  run_campaign(bench, whole_pass_plan({Family::Transition}), "pass_transition");
}

void test_pass_coupling(Bench& bench) {
  run_campaign(bench, whole_pass_plan({Family::Inversion, Family::Idempotent, Family::State}),
               "pass_coupling");
}

// ============================================================================
// Boot March
// ============================================================================

// boot patterns seen per row
class BootWatch {
 public:
  explicit BootWatch(Bench& bench) : bench_(bench), seen_(size_t(kBanks) * kPhysRows, 0) {
    bench.cells.observer = [this](int bank, int row, bool write, const Code72& value) {
      if (!write) return;
      if (row < kHomeRows && first_home_cycle < 0) first_home_cycle = bench_.cycle;
      uint8_t mark = value == kZero ? 1 : value == kOnes ? 2 : value == kEven ? 4 : value == kOdd ? 8 : 0;
      if (row >= kHomeRows && first_home_cycle >= 0) spare_writes_after_home.push_back(bench_.cycle);
      uint8_t& slot = seen_[size_t(bank) * kPhysRows + size_t(row)];
      if (row >= kHomeRows && first_home_cycle < 0) slot = uint8_t(slot | mark);
      if (row < kHomeRows) slot = uint8_t(slot | mark);
    };
  }
  ~BootWatch() { bench_.cells.observer = nullptr; }

  // every pattern of both backgrounds, for spares before any home row
  bool covered(int bank, int row) const { return seen_[size_t(bank) * kPhysRows + size_t(row)] == 15; }

  int64_t              first_home_cycle = -1;
  std::vector<int64_t> spare_writes_after_home;

 private:
  Bench&               bench_;
  std::vector<uint8_t> seen_;
};

// boot with the strap high
int64_t boot(Bench& bench, int64_t limit, int64_t* boot_done_cycle = nullptr) {
  bench.top->boot_march_en_i = 1;
  bench.power_up();
  int64_t  start = bench.cycle;
  uint32_t first = bench.apb_read(reg::kMarchStatus);
  expect((first & HF_BISR_MARCH_STATUS_BOOT_DONE_MASK) == 0,
         "MARCH_STATUS " + hex32(first) + " right after reset with the boot strap high");
  for (;;) {
    expect(bench.cycle - start < limit, "boot March and sweep not done within " +
                                            std::to_string(limit) + " cycles");
    uint32_t status = bench.apb_read(reg::kStatus);
    uint32_t march  = bench.apb_read(reg::kMarchStatus);
    if (boot_done_cycle && *boot_done_cycle < 0 && (march & HF_BISR_MARCH_STATUS_BOOT_DONE_MASK)) {
      *boot_done_cycle = bench.cycle;
    }
    if (status & HF_BISR_STATUS_INIT_DONE_MASK) {
      expect((march & 3) == 3, "MARCH_STATUS " + hex32(march) + " once INIT_DONE is set");
      break;
    }
    bench.ticks(16);
  }
  bench.top->boot_march_en_i = 0;
  return bench.cycle - start;
}

// R handshakes in order, from the port pins
struct RBeat {
  int64_t  cycle = 0;
  uint64_t data  = 0;
  uint32_t resp  = 0;
};

class RCapture {
 public:
  explicit RCapture(Bench& bench) : bench_(bench) {
    bench.monitor = [this](Bench& state) {
      if (state.in_reset) return;
      if (state.top->axi_rvalid_o && state.top->axi_rready_i) {
        beats.push_back({state.cycle, uint64_t(state.top->axi_rdata_o), uint32_t(state.top->axi_rresp_o)});
      }
      if (extra) extra(state);
    };
  }
  ~RCapture() { bench_.monitor = nullptr; }

  std::vector<RBeat>          beats;
  std::function<void(Bench&)> extra;

 private:
  Bench& bench_;
};

// whole memory reads zero, the listed words may be flagged instead
void expect_zero_memory(Bench& bench, const std::set<uint32_t>& may_flag, const std::string& where) {
  bench.drain();
  RCapture capture(bench);
  for (uint32_t start = 0; start < kWords; start += 256) {
    bench.submit(bench.make_read(start << 3, 255, 3, BurstIncr, uint32_t(bench.random_below(16))));
    while (bench.axi.reads_pending() > 4) bench.tick();
  }
  bench.drain();
  expect(capture.beats.size() == kWords, where + ": " + std::to_string(capture.beats.size()) +
                                             " read beats for the whole memory");
  int flagged = 0;
  for (uint32_t word = 0; word < kWords; ++word) {
    const RBeat& beat = capture.beats[word];
    if (beat.resp == RespSlvErr && beat.data == 0 && may_flag.count(word)) {
      ++flagged;
      continue;
    }
    expect(beat.resp == RespOkay && beat.data == 0,
           where + ": bank " + std::to_string(RefModel::bank_of(word)) + " row " +
               std::to_string(RefModel::row_of(word)) + " read " + hex64(beat.data) + " resp " +
               std::to_string(beat.resp) + ", expected zero with OKAY");
  }
  metric("flagged_words_" + where, flagged);
}

CellFault stuck(int bit, bool value) {
  CellFault fault;
  fault.kind  = FaultKind::StuckAt;
  fault.bit   = bit;
  fault.value = value;
  return fault;
}

// Spare rows are marched with both backgrounds before any home row, so a
// repair during the boot never writes a row still under test.
void test_boot_repair_order(Bench& bench) {
  // faults before reset release
  std::set<std::pair<int, int>> multi_rows;
  std::set<std::pair<int, int>> single_rows;
  std::map<std::pair<int, int>, CellFault> bad_spares;
  for (int bank = 0; bank < kBanks; ++bank) {
    for (int count = 0; count < 2; ++count) {
      int row = int(bench.random_below(kHomeRows));
      if (multi_rows.count({bank, row})) continue;
      int first  = int(bench.random_below(72));
      int second = (first + 1 + int(bench.random_below(71))) % 72;
      bench.cells.inject(bank, row, stuck(first, bench.random_below(2) != 0));
      bench.cells.inject(bank, row, stuck(second, bench.random_below(2) != 0));
      multi_rows.insert({bank, row});
    }
    int row = int(bench.random_below(kHomeRows));
    if (!multi_rows.count({bank, row})) {
      bench.cells.inject(bank, row, stuck(int(bench.random_below(72)), bench.random_below(2) != 0));
      single_rows.insert({bank, row});
    }
    int entry = 1 + int(bench.random_below(62));
    CellFault fault = draw_fault(bench, bench.random_below(2) ? Family::StuckAt : Family::Transition);
    bench.cells.inject(bank, kHomeRows + entry, fault);
    bad_spares[{bank, entry}] = fault;
  }

  BootWatch watch(bench);
  int64_t boot_done = -1;
  int64_t cycles = boot(bench, 400000, &boot_done);
  metric("boot_march_and_init_cycles", double(cycles));
  expect(watch.first_home_cycle >= 0, "the boot March wrote no home row");
  expect(boot_done > watch.first_home_cycle, "BOOT_DONE seen before the home rows were marched");

  // two-fault rows are dispatched at once, so spares are written while the
  // March is still on the home rows
  int during = 0;
  for (int64_t cycle : watch.spare_writes_after_home) during += cycle < boot_done - 20 ? 1 : 0;
  metric("boot_spare_writes_during_home_phase", during);
  expect(during > 0, "no repair wrote a spare while the boot March ran on the home rows");
  for (int bank = 0; bank < kBanks; ++bank) {
    for (int entry = 0; entry < 64; ++entry) {
      if (bad_spares.count({bank, entry})) continue;
      expect(watch.covered(bank, kHomeRows + entry),
             "spare row " + std::to_string(kHomeRows + entry) + " of bank " + std::to_string(bank) +
                 " did not hold both backgrounds and their complements before the first home row");
    }
    for (int row = 0; row < kHomeRows; ++row) {
      if (multi_rows.count({bank, row}) || single_rows.count({bank, row})) continue;
      expect(watch.covered(bank, row), "home row " + std::to_string(row) + " of bank " +
                                           std::to_string(bank) + " missed a boot pattern");
    }
  }

  // the single-fault rows are dispatched when the boot March ends
  uint32_t wanted  = uint32_t(multi_rows.size() + single_rows.size());
  int64_t  waited  = bench.cycle;
  uint32_t repairs = 0;
  while ((repairs = bench.apb_read(reg::kRepairCount)) < wanted && bench.cycle - waited < 20000) {
    bench.ticks(32);
  }
  metric("boot_repairs", repairs);
  uint32_t unrepaired = bench.apb_read(reg::kUnrepairCount);
  expect(unrepaired == 0, "UNREPAIRED_COUNT " + std::to_string(unrepaired) + " after the boot");

  for (int bank = 0; bank < kBanks; ++bank) {
    auto table = read_cam_table(bench, bank);
    check_table(table, bank, "after the boot");
    for (const auto& entry : table) {
      std::string name = "bank " + std::to_string(bank) + " entry " + std::to_string(entry.index);
      bool bad = bad_spares.count({bank, entry.index}) != 0;
      if (bad) {
        expect(entry.state == HF_BISR_REMAP_STATE_RETIRED,
               name + " holds " + describe(bad_spares[{bank, entry.index}]) + " but is " +
                   state_name(entry.state));
        continue;
      }
      expect(entry.state != HF_BISR_REMAP_STATE_RETIRED, name + " is healthy but retired");
      if (entry.state != HF_BISR_REMAP_STATE_VALID) continue;
      std::pair<int, int> key = {bank, int(entry.row)};
      if (entry.multi) {
        expect(multi_rows.count(key) != 0, name + " maps row " + std::to_string(entry.row) +
                                               " as multi-fault, which has not two faults");
      } else {
        expect(single_rows.count(key) != 0, name + " maps row " + std::to_string(entry.row) +
                                                " as single-fault, which has not one fault");
      }
      multi_rows.erase(key);
      single_rows.erase(key);
    }
  }
  auto listing = [](const std::set<std::pair<int, int>>& rows) {
    std::string text;
    for (const auto& row : rows) {
      text += " " + std::to_string(row.first) + "/" + std::to_string(row.second);
    }
    return text;
  };
  expect(multi_rows.empty(), std::to_string(multi_rows.size()) +
                                 " two-fault rows not in a spare (bank/row):" + listing(multi_rows));
  expect(single_rows.empty(), std::to_string(single_rows.size()) +
                                  " single-fault rows not in a spare (bank/row):" + listing(single_rows));
  expect(repairs == wanted, "REPAIR_COUNT " + std::to_string(repairs) + ", expected " +
                                std::to_string(wanted));

  expect_zero_memory(bench, {}, "after_boot");
}

// unrepaired words that diagnosis keeps before replacing the oldest
constexpr int kRecordsKept = 16;

// A bit line stuck over one macro of one bank floods diagnosis with
// single-fault rows while two-fault words of another bank wait for repair.
// Every two-fault word must end in a spare or in UNREPAIRED_COUNT.
void run_stuck_column(Bench& bench, int two_fault_words, const std::string& name) {
  int  column_bank = int(bench.random_below(kBanks));
  int  column_bit  = int(bench.random_below(72));
  int  first_row   = bench.random_below(2) ? 0 : kHomeRows / 2;
  for (int row = first_row; row < first_row + kHomeRows / 2; ++row) {
    bench.cells.inject(column_bank, row, stuck(column_bit, true));
  }
  int multi_bank = (column_bank + 1 + int(bench.random_below(kBanks - 1))) % kBanks;
  std::set<int> multi_rows;
  while (int(multi_rows.size()) < two_fault_words) multi_rows.insert(int(bench.random_below(kHomeRows)));
  std::set<uint32_t> may_flag;
  for (int row : multi_rows) {
    int first  = int(bench.random_below(72));
    int second = (first + 1 + int(bench.random_below(71))) % 72;
    bench.cells.inject(multi_bank, row, stuck(first, true));
    bench.cells.inject(multi_bank, row, stuck(second, true));
    may_flag.insert(word_index(multi_bank, row));
  }

  int64_t cycles = boot(bench, 600000);
  metric(name + "_boot_and_init_cycles", double(cycles));
  bench.ticks(4000);

  // outcome of every two-fault word
  auto table = read_cam_table(bench, multi_bank);
  check_table(table, multi_bank, "two-fault bank after the boot");
  int in_spare = 0;
  int retired  = 0;
  int unused   = 0;
  for (const auto& entry : table) {
    if (entry.state == HF_BISR_REMAP_STATE_RETIRED) ++retired;
    if (entry.state == HF_BISR_REMAP_STATE_FREE) ++unused;
    if (entry.state != HF_BISR_REMAP_STATE_VALID) continue;
    expect(multi_rows.count(int(entry.row)) != 0 && entry.multi,
           "two-fault bank maps row " + std::to_string(entry.row) + " multi=" +
               std::to_string(entry.multi) + ", which is not a two-fault row");
    may_flag.erase(word_index(multi_bank, int(entry.row)));
    ++in_spare;
  }
  expect(retired == 0, std::to_string(retired) + " healthy spares retired in the two-fault bank");
  uint32_t unrepaired = bench.apb_read(reg::kUnrepairCount);
  metric(name + "_two_fault_in_spare", in_spare);
  metric(name + "_unrepaired_count", unrepaired);
  int expected_in_spare = std::min(two_fault_words, 64);
  expect(in_spare == expected_in_spare,
         std::to_string(in_spare) + " of " + std::to_string(two_fault_words) +
             " two-fault words in a spare with " + std::to_string(unused) +
             " entries free, expected " + std::to_string(expected_in_spare));
  // From 16 unrepaired words on, the oldest of them may be replaced, and a
  // word found again is then counted twice. A finding with no room is
  // deferred and not counted, so every word left over is counted at least
  // once or was deferred.
  int left = two_fault_words - in_spare;
  if (left < kRecordsKept) {
    expect(int(unrepaired) == left, "UNREPAIRED_COUNT " + std::to_string(unrepaired) + " with " +
                                        std::to_string(left) + " two-fault words left unrepaired");
  } else {
    uint32_t deferred = bench.apb_read(reg::kDeferredCount);
    metric(name + "_deferred_count", deferred);
    expect(int(unrepaired + deferred) >= left,
           "UNREPAIRED_COUNT " + std::to_string(unrepaired) + " and DEFERRED_COUNT " +
               std::to_string(deferred) + " with " + std::to_string(left) +
               " two-fault words left unrepaired");
  }

  auto column_table = read_cam_table(bench, column_bank);
  check_table(column_table, column_bank, "stuck-column bank after the boot");
  int column_repairs = 0;
  for (const auto& entry : column_table) {
    if (entry.state != HF_BISR_REMAP_STATE_VALID) continue;
    expect(!entry.multi && int(entry.row) >= first_row && int(entry.row) < first_row + kHomeRows / 2,
           "stuck-column bank maps row " + std::to_string(entry.row) + " multi=" +
               std::to_string(entry.multi));
    ++column_repairs;
  }
  metric(name + "_column_rows_in_spare", column_repairs);

  expect_zero_memory(bench, may_flag, name);
}

void test_boot_stuck_column(Bench& bench) { run_stuck_column(bench, 1, "stuck_column"); }
void test_boot_cam_overflow(Bench& bench) { run_stuck_column(bench, 70, "cam_overflow"); }
void test_boot_cam_records(Bench& bench) { run_stuck_column(bench, 64 + 40, "cam_records"); }

// ============================================================================
// Restore during the boot March
// ============================================================================

// Both straps are high, and a saved multi-fault entry is restored in cycle
// 20 while the boot March is still on the spare rows. Diagnosis takes the
// request at once, and its repair waits until the spares are done. The boot
// March itself writes home rows, so the held window without home-row writes
// is taken to run from BOOT_DONE to GO.
void test_restore_during_boot_march(Bench& bench) {
  constexpr int      kBank        = 3;
  constexpr int      kRow         = 1234;
  constexpr int64_t  kIntakeBound = 42;
  constexpr int64_t  kSweepBound  = 4200;
  const uint32_t     word         = word_index(kBank, kRow);
  const uint32_t     request      = remap_alloc_value(word, true);

  // reset with both straps high
  ArrayLog log(bench);
  bench.top->boot_march_en_i = 1;
  bench.top->init_hold_i     = 1;
  bench.assert_reset();
  bench.ticks(5);
  bench.release_reset(true);

  // request with its setup phase in cycle 20
  while (bench.cycle < bench.release_cycle + 19) bench.tick();
  auto written = bench.apb(true, reg::kRemapAlloc, request);
  expect(!written.slverr, "REMAP_ALLOC write in cycle 20 answered PSLVERR");
  int64_t  requested = bench.cycle;
  uint32_t first     = bench.apb_read(reg::kRemapAlloc);
  std::printf("REMAP_ALLOC reads %s in cycle %lld\n", hex32(first).c_str(),
              static_cast<long long>(bench.cycle - bench.release_cycle));
  if (first & HF_BISR_REMAP_ALLOC_BUSY_MASK) {
    wait_for(bench, [&]() { return !alloc_busy(bench); }, kIntakeBound + 4, "BUSY reading 0 after the request");
  }
  metric("restore_boot_busy_cycles", double(bench.cycle - requested));

  // repair once the spare rows are done
  int64_t  start   = bench.cycle;
  uint32_t repairs = 0;
  while ((repairs = bench.apb_read(reg::kRepairCount)) == 0) {
    expect(bench.cycle - start < 300000, "restored entry not allocated within 300,000 cycles");
    bench.ticks(16);
  }
  expect(repairs == 1, "REPAIR_COUNT " + std::to_string(repairs) + " after one request");
  int64_t spares_done = -1;
  for (const Access& access : log.accesses) {
    if (access.bank == kBank && access.write && access.row < kHomeRows) {
      spares_done = access.cycle;
      break;
    }
  }
  expect(spares_done >= 0, "the boot March wrote no home row of bank 3 before the repair");
  for (const Access& access : log.accesses) {
    if (access.cycle >= spares_done) break;
    if (access.bank != kBank) continue;
    expect(access.row != kRow, "home row 1234 of bank 3 accessed in cycle " + std::to_string(access.cycle) +
                                   ", while the boot March was on the spare rows");
    expect(!access.write || access.row < kHomeRows || is_pattern(access.value),
           "spare row " + std::to_string(access.row) + " of bank 3 written with data in cycle " +
               std::to_string(access.cycle) + ", while the boot March was on the spare rows");
  }

  // entry at RC2F, the pointers and the change counts
  for (int bank = 0; bank < kBanks; ++bank) {
    auto table = read_cam_table(bench, bank);
    check_table(table, bank, "after the restore");
    for (const auto& entry : table) {
      std::string name = "bank " + std::to_string(bank) + " entry " + std::to_string(entry.index);
      bool        ours = bank == kBank && entry.index == 0;
      expect(entry.state == (ours ? HF_BISR_REMAP_STATE_VALID : HF_BISR_REMAP_STATE_FREE),
             name + " is " + state_name(entry.state));
      expect(entry.rc2f == (bank == kBank ? 1 : 0) && entry.rc1f == 63,
             name + " shows RC2F " + std::to_string(entry.rc2f) + " and RC1F " + std::to_string(entry.rc1f));
      if (ours) {
        expect(entry.row == uint32_t(kRow) && entry.multi,
               name + " maps row " + std::to_string(entry.row) + (entry.multi ? " multi" : " single"));
      }
    }
    expect_count(bench, reg::kRemapChanges, bank == kBank ? 1 : 0, "REMAP_CHANGES of bank " + std::to_string(bank));
  }
  int64_t migrated = -1;
  for (const Access& access : log.accesses) {
    if (access.bank == kBank && access.row == kHomeRows && access.write) migrated = access.cycle;
  }
  expect(migrated > spares_done, "spare row of entry 0 not written after the spare rows were marched");
  metric("restore_boot_migration_after_spares_cycles", double(migrated - spares_done));

  // one REPAIRED record, nothing else
  expect_register(bench, reg::kIrqStatus, HF_BISR_IRQ_REPAIRED | HF_BISR_IRQ_LOG_PENDING,
                  "IRQ_STATUS after the restore");
  expect(!bench.top->irq_o, "irq_o high with only UNREPAIRED enabled");
  auto records = pop_log(bench);
  expect(records.size() == 1 && records[0].kind == HF_BISR_LOG_REPAIRED && records[0].bank == kBank &&
             records[0].row == kRow && records[0].entry == 0 && !records[0].spare && records[0].bit == 0 &&
             records[0].syndrome == 0 && records[0].count == 0,
         "error log after the restore, expected one REPAIRED record of bank 3 row 1234 entry 0:" + listing(records));
  expect_count(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  expect_count(bench, reg::kDeferredCount, 0, "DEFERRED_COUNT");

  // boot March done, the sweep still held
  int64_t boot_done = -1;
  for (;;) {
    expect(bench.cycle - start < 300000, "BOOT_DONE not set within 300,000 cycles");
    uint32_t march = bench.apb_read(reg::kMarchStatus);
    expect((bench.apb_read(reg::kStatus) & HF_BISR_STATUS_INIT_DONE_MASK) == 0, "INIT_DONE before GO");
    if (march & HF_BISR_MARCH_STATUS_BOOT_DONE_MASK) {
      expect((march & 3) == 3, "MARCH_STATUS " + hex32(march) + " once BOOT_DONE is set");
      boot_done = bench.cycle;
      break;
    }
    bench.ticks(16);
  }
  for (int poll = 0; poll < 500; ++poll) {
    expect((bench.apb_read(reg::kStatus) & HF_BISR_STATUS_INIT_DONE_MASK) == 0, "INIT_DONE before GO");
  }
  for (const Access& access : log.accesses) {
    if (!access.write || access.row >= kHomeRows) continue;
    expect(access.cycle < boot_done, "bank " + std::to_string(access.bank) + " home row " +
                                         std::to_string(access.row) + " written in cycle " +
                                         std::to_string(access.cycle) + ", after BOOT_DONE and before GO");
    expect(is_pattern(access.value), "bank " + std::to_string(access.bank) + " home row " +
                                         std::to_string(access.row) + " written with data in cycle " +
                                         std::to_string(access.cycle) + ", while the sweep was held");
  }

  // sweep after GO, through the new mapping
  Code72 home = bench.cells.peek(kBank, kRow);
  size_t mark = log.mark();
  bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
  int64_t go = bench.cycle;
  bench.wait_init_done(kSweepBound + 100);
  metric("restore_boot_init_after_go_cycles", double(bench.cycle - go));
  expect(bench.cycle - go <= kSweepBound, "sweep took " + std::to_string(bench.cycle - go) + " cycles after GO");
  uint32_t march = bench.apb_read(reg::kMarchStatus);
  expect((march & 3) == 3, "MARCH_STATUS " + hex32(march) + " after the sweep");
  expect(log.of_row(kBank, kRow, mark, 1).empty(), "the sweep wrote home row 1234 of bank 3");
  auto spare_writes = log.of_row(kBank, kHomeRows, mark, 1);
  expect(!spare_writes.empty() && spare_writes.back().value == hsiao::encode(0),
         "the sweep did not write zero into the spare row of entry 0");
  expect(bench.cells.peek(kBank, kRow) == home, "home row 1234 of bank 3 changed by the sweep");

  // the word reads zero from its spare, and the rest of memory too
  mark       = log.mark();
  auto probe = bench.make_read(bench.address_of(word));
  bench.submit(probe);
  bench.drain();
  expect(probe->beat_resp[0] == RespOkay && probe->beat_data[0] == 0,
         "bank 3 row 1234 read " + hex64(probe->beat_data[0]) + " resp " + std::to_string(probe->beat_resp[0]) +
             ", expected zero with OKAY");
  expect(log.of_row(kBank, kRow, mark).empty(), "the read of bank 3 row 1234 used its home row");
  expect_zero_memory(bench, {}, "restore_boot");

  // written and read back through the spare
  uint64_t data = bench.random();
  mark          = log.mark();
  bench.submit(bench.make_write(bench.address_of(word), {data}, {0xFF}));
  bench.drain();
  auto check = bench.make_read(bench.address_of(word));
  bench.submit(check);
  bench.drain();
  expect(check->beat_resp[0] == RespOkay && check->beat_data[0] == data,
         "bank 3 row 1234 read " + hex64(check->beat_data[0]) + " after writing " + hex64(data));
  expect(log.of_row(kBank, kRow, mark).empty(), "the write or read of bank 3 row 1234 used its home row");
  bench.read_back({word}, [](uint32_t) { return kHomeRows; });
  bench.check_counts("after the restore during the boot March");
  bench.top->boot_march_en_i = 0;
  bench.top->init_hold_i     = 0;
}

// ============================================================================
// Cancellation on a restored table
// ============================================================================

// A full bank of restored single-fault entries, then one multi-fault
// allocation written just before GO or early in the sweep. The restores
// fill entry 63 down to entry 0 with rising rows, so the victim (entry 0)
// holds a high row whose spare the sweep has not yet written when the
// cancellation runs. That spare still holds the power-up contents of its
// home row, and the victim's row is picked where they read uncorrectable.
constexpr int     kRestoreBank       = 1;
constexpr int     kRestoreEntries    = 64;
constexpr int     kRestoreFirstRow   = 100;
constexpr int     kRestoreRowStep    = 60;
constexpr int     kRestoreMultiRow   = 655;
constexpr int64_t kAllocAfterGo      = 32;
constexpr int64_t kSweepCycles       = 4200;
constexpr int64_t kCancelEntryCycles = 20;
constexpr int64_t kCancelExtraCycles = 32;

// Rows of entries 0 to 63. Entry 0 takes the first row at or above its
// place in the spacing whose power-up contents read uncorrectable.
std::vector<int> restore_rows(Bench& bench) {
  std::vector<int> rows;
  for (int entry = 0; entry < kRestoreEntries; ++entry) {
    rows.push_back(kRestoreFirstRow + kRestoreRowStep * (kRestoreEntries - 1 - entry));
  }
  int row = rows[0];
  while (row < kHomeRows &&
         hsiao::decode(bench.cells.peek(kRestoreBank, row)).klass != EccClass::Uncorrectable) {
    ++row;
  }
  expect(row < kHomeRows, "no row of bank 1 from " + std::to_string(rows[0]) + " reads uncorrectable at power-up");
  rows[0] = row;
  return rows;
}

// Highest home row of the bank written in the log range. Mapped rows are
// left out, because the sweep writes their spares and not their home rows.
int sweep_progress(const ArrayLog& log, size_t from, size_t to, const std::set<int>& mapped) {
  int highest = -1;
  for (size_t index = from; index < to && index < log.accesses.size(); ++index) {
    const Access& access = log.accesses[index];
    if (access.bank != kRestoreBank || !access.write || access.row >= kHomeRows) continue;
    if (!mapped.count(access.row)) highest = std::max(highest, access.row);
  }
  return highest;
}

std::string describe_entry(const CamEntry& entry) {
  return "entry " + std::to_string(entry.index) + " " + state_name(entry.state) + " row " +
         std::to_string(entry.row) + (entry.multi ? " multi" : " single") +
         (entry.cancellable ? " cancellable" : " not cancellable");
}

void run_restore_cancel(Bench& bench, bool during_sweep, const std::string& name) {
  const uint32_t   multi_word = word_index(kRestoreBank, kRestoreMultiRow);
  std::set<int>    mapped     = {kRestoreMultiRow};
  std::vector<int> rows       = restore_rows(bench);

  // reset with the sweep held
  bench.top->boot_march_en_i = 0;
  bench.assert_reset();
  bench.ticks(5);
  bench.release_reset(true);

  // restore a full bank
  for (int entry = kRestoreEntries - 1; entry >= 0; --entry) {
    uint32_t word = word_index(kRestoreBank, rows[size_t(entry)]);
    wait_for(bench, [&]() { return !alloc_busy(bench); }, 20000, "REMAP_ALLOC idle while held");
    bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word, false));
    bench.model.touch(word);
    mapped.insert(rows[size_t(entry)]);
  }
  bench.model.touch(multi_word);
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= uint32_t(kRestoreEntries); }, 40000,
           "REPAIR_COUNT of 64 after the restores");
  for (const auto& entry : read_cam_table(bench, kRestoreBank)) {
    uint32_t row = uint32_t(rows[size_t(entry.index)]);
    expect(entry.state == HF_BISR_REMAP_STATE_VALID && !entry.multi && entry.cancellable && entry.row == row,
           "restored " + describe_entry(entry) + ", expected row " + std::to_string(row) + " single cancellable");
    expect(entry.rc2f == 0 && entry.rc1f == -1, "restored entry " + std::to_string(entry.index) + " shows RC2F " +
                                                    std::to_string(entry.rc2f) + " and RC1F " +
                                                    std::to_string(entry.rc1f) + ", expected 0 and -1");
  }
  expect_count(bench, reg::kRepairCount, kRestoreEntries, "REPAIR_COUNT after the restores");
  expect((bench.apb_read(reg::kStatus) & HF_BISR_STATUS_INIT_DONE_MASK) == 0, "INIT_DONE before GO");

  // multi-fault allocation and GO
  ArrayLog       log(bench);
  const uint32_t request = remap_alloc_value(multi_word, true);
  int64_t        start   = 0;
  expect(!alloc_busy(bench), "REMAP_ALLOC busy after the restores");
  if (!during_sweep) {
    bench.apb_write(reg::kRemapAlloc, request);
    bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
    start = bench.cycle;
  } else {
    bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
    start = bench.cycle;
    bench.ticks(kAllocAfterGo);
    wait_for(bench, [&]() { return !alloc_busy(bench); }, 200, "REMAP_ALLOC idle in the sweep");
    int reached = sweep_progress(log, 0, log.mark(), mapped);
    expect(reached >= 0, "the sweep wrote no row of bank 1 before the allocation");
    expect(reached < rows[0],
           "the sweep reached row " + std::to_string(reached) + " of bank 1 before the allocation");
    bench.apb_write(reg::kRemapAlloc, request);
    std::printf("multi-fault allocation %lld cycles after the sweep start, sweep past row %d\n",
                static_cast<long long>(bench.cycle - start), reached);
  }
  size_t requested = log.mark();

  // The multi-fault repair runs in the sweep and needs a cancellation, which
  // may add 16 cycles for each single-fault entry of the bank and 36 more.
  const int64_t bound  = kSweepCycles + kCancelEntryCycles * kRestoreEntries + kCancelExtraCycles;
  int64_t       length = 0;
  for (;;) {
    uint32_t status  = bench.apb_read(reg::kStatus);
    int64_t  elapsed = bench.cycle - 1 - start;
    if (status & HF_BISR_STATUS_INIT_DONE_MASK) {
      length = elapsed;
      break;
    }
    expect(elapsed < bound, "STATUS.INIT_DONE reads 0 " + std::to_string(elapsed) +
                                " cycles after the sweep start, bound " + std::to_string(bound));
  }
  std::printf("%s: sweep %lld cycles, bound %lld\n", name.c_str(), static_cast<long long>(length),
              static_cast<long long>(bound));
  metric("sweep_cycles_" + name, double(length));

  // sweep position at the cancellation
  for (size_t index = requested; index < log.accesses.size(); ++index) {
    const Access& access = log.accesses[index];
    if (access.bank != kRestoreBank || access.row != rows[0] || !access.write) continue;
    std::printf("home row %d first written %lld cycles after the sweep start, sweep past row %d\n", rows[0],
                static_cast<long long>(access.cycle - start), sweep_progress(log, 0, index, mapped));
    break;
  }

  // counts once the repair has ended
  bench.set_march(false);
  bench.apb_write(reg::kScrubCtrl, 0);
  bench.model.set_scrub(false);
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= uint32_t(kRestoreEntries + 1); }, 20000,
           "REPAIR_COUNT of 65 after the multi-fault allocation");
  bench.ticks(200);
  expect_count(bench, reg::kRepairCount, kRestoreEntries + 1, "REPAIR_COUNT");
  expect_count(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  uint32_t irq = bench.apb_read(reg::kIrqStatus);
  expect((irq & HF_BISR_IRQ_UNREPAIRED) == 0, "IRQ_STATUS " + hex32(irq) + " has UNREPAIRED set");
  expect(!bench.top->irq_o, "irq_o high with only UNREPAIRED enabled");
  auto records = pop_log(bench);
  expect(records_of(records, HF_BISR_LOG_UNREPAIRED).empty(), name + ": UNREPAIRED record in the error log");

  // entry 0 alone cancelled
  auto        table  = read_cam_table(bench, kRestoreBank);
  int         differ = 0;
  std::string wrong;
  check_table(table, kRestoreBank, name);
  for (const auto& entry : table) {
    bool     ours = entry.index == 0;
    uint32_t row  = uint32_t(ours ? kRestoreMultiRow : rows[size_t(entry.index)]);
    if (entry.state != HF_BISR_REMAP_STATE_VALID || entry.row != row || entry.multi != ours ||
        entry.cancellable == ours) {
      ++differ;
      wrong += "\n  " + describe_entry(entry) + ", expected row " + std::to_string(row) +
               (ours ? " multi not cancellable" : " single cancellable");
    }
    if (entry.rc2f != table[0].rc2f || entry.rc1f != table[0].rc1f) {
      wrong += "\n  entry " + std::to_string(entry.index) + " shows other pointers than entry 0";
    }
  }
  expect(wrong.empty() && table[0].rc2f == 1 && table[0].rc1f == 0,
         name + ": bank 1 after the cancellation has " + std::to_string(differ) +
             " entries other than expected, RC2F " + std::to_string(table[0].rc2f) + " and RC1F " +
             std::to_string(table[0].rc1f) + " (expected 1 and 0):" + wrong);

  // One change for each restore, one for the cancellation and one for the
  // migration into the freed spare.
  bench.apb_write(reg::kRemapIndex, uint32_t(kRestoreBank));
  expect_count(bench, reg::kRemapChanges, kRestoreEntries + 2, name + ": REMAP_CHANGES of bank 1");

  // every word zero, the mapped ones from their spares
  std::set<int> spared = {kRestoreMultiRow};
  for (int entry = 1; entry < kRestoreEntries; ++entry) spared.insert(rows[size_t(entry)]);
  log.accesses.clear();
  expect_zero_memory(bench, {}, name);
  for (int row : spared) {
    expect(log.of_row(kRestoreBank, row).empty(),
           name + ": the read of bank 1 row " + std::to_string(row) + " used its home row");
  }
  bench.check_counts(name.c_str());
}

void test_restore_cancel_before_go(Bench& bench) { run_restore_cancel(bench, false, "restore_cancel_before_go"); }

void test_restore_cancel_during_sweep(Bench& bench) {
  run_restore_cancel(bench, true, "restore_cancel_during_sweep");
}

// ============================================================================
// Full restore during the boot March
// ============================================================================

const char* pattern_name(const Code72& value) {
  if (value == kZero) return "zeros";
  if (value == kOnes) return "ones";
  if (value == kEven) return "0x55";
  if (value == kOdd) return "0xAA";
  return "data";
}

// Home-row writes of a bank before the cycle that the same row of the
// reference bank does not see with the same value within the window. The
// boot March runs on all banks at once, and a bank without remap entries sees
// only its writes, so what is left over was written by something else.
std::vector<Access> foreign_home_writes(const ArrayLog& log, int bank, int reference, int64_t until,
                                        int64_t window) {
  std::vector<std::vector<const Access*>> ours(kHomeRows);
  std::vector<std::vector<const Access*>> theirs(kHomeRows);
  for (const Access& access : log.accesses) {
    if (access.cycle >= until) break;
    if (!access.write || access.row >= kHomeRows) continue;
    if (access.bank == bank) ours[size_t(access.row)].push_back(&access);
    if (access.bank == reference) theirs[size_t(access.row)].push_back(&access);
  }

  // writes in the same cycle first, then those that drifted apart
  std::vector<Access> foreign;
  for (int row = 0; row < kHomeRows; ++row) {
    const auto&       mine  = ours[size_t(row)];
    const auto&       other = theirs[size_t(row)];
    std::vector<bool> taken(mine.size(), false);
    std::vector<bool> used(other.size(), false);
    for (int64_t slack : {int64_t(0), window}) {
      for (size_t write = 0; write < mine.size(); ++write) {
        for (size_t index = 0; index < other.size() && !taken[write]; ++index) {
          if (used[index] || other[index]->value != mine[write]->value) continue;
          if (std::llabs(other[index]->cycle - mine[write]->cycle) > slack) continue;
          used[index]  = true;
          taken[write] = true;
        }
      }
    }
    for (size_t write = 0; write < mine.size(); ++write) {
      if (!taken[write]) foreign.push_back(*mine[write]);
    }
  }
  std::sort(foreign.begin(), foreign.end(),
            [](const Access& left, const Access& right) { return left.cycle < right.cycle; });
  return foreign;
}

struct TimedRecord {
  int64_t cycle = 0;
  Record  record;
};

void collect_log(Bench& bench, std::vector<TimedRecord>& records) {
  for (const Record& record : pop_log(bench)) records.push_back({bench.cycle, record});
}

std::string timed_listing(const std::vector<TimedRecord>& records, uint32_t kind, int64_t origin) {
  std::string text;
  int         shown = 0;
  for (const auto& timed : records) {
    if (timed.record.kind != kind) continue;
    if (++shown > 16) {
      text += "\n  ...";
      break;
    }
    text += "\n  popped by cycle " + std::to_string(timed.cycle - origin) + ": " + describe(timed.record);
  }
  return text;
}

// Both straps are high and software restores a table of 64 single-fault
// entries of one bank from cycle 20, so the bank is full while the boot March
// is still on its home rows. Once at most one entry is free the remap tests
// the home rows of the two lowest cancellable entries, and nothing it writes
// may reach a row that the boot March has yet to read. A multi-fault request
// must then cancel exactly one healthy entry. It is written after the boot,
// or with cancel_in_boot as soon as the restores are done, while the boot
// March still runs, so that the cancellation has to wait for the boot March.
// Every deviation is collected and the test fails at the end, so that one run
// shows what the later steps made of an earlier one.
void run_restore_full_boot(Bench& bench, bool cancel_in_boot, const std::string& prefix) {
  constexpr int     kEntries     = 64;
  constexpr int64_t kBusyLimit   = 20000;
  constexpr int64_t kBootLimit   = 300000;
  constexpr int64_t kRepairLimit = 20000;
  constexpr int64_t kSweepBound  = 4200 + 20 * kEntries + 32;
  constexpr int64_t kMatchWindow = 256;
  constexpr int64_t kPollSpacing = 256;

  // The intake takes REMAP_ALLOC within 42 cycles while diagnosis has room.
  // The margin covers the write, the BUSY register and the polling reads.
  constexpr int64_t kIntakeBound = 42 + 8;

  std::vector<std::string> problems;
  auto check = [&](bool good, const std::string& what) {
    if (!good) problems.push_back(what);
  };
  auto check_count = [&](uint32_t address, uint32_t value, const std::string& name) {
    uint32_t seen = bench.apb_read(address);
    check(seen == value, name + " reads " + std::to_string(seen) + ", expected " + std::to_string(value));
  };
  auto entry_text = [](const CamEntry& entry) {
    return "entry " + std::to_string(entry.index) + " " + state_name(entry.state) + " row " +
           std::to_string(entry.row) + (entry.multi ? " multi" : " single") +
           (entry.cancellable ? " cancellable" : " not cancellable");
  };

  const int bank      = int(bench.random_below(kBanks));
  const int reference = (bank + 1) % kBanks;
  std::vector<int> rows;
  std::set<int>    chosen;
  while (int(rows.size()) < kEntries + 1) {
    int row = int(bench.random_below(kHomeRows));
    if (chosen.insert(row).second) rows.push_back(row);
  }
  const int multi_row = rows.back();
  rows.pop_back();
  std::map<int, int> entry_of_row;
  for (int request = 0; request < kEntries; ++request) entry_of_row[rows[size_t(request)]] = kEntries - 1 - request;
  std::printf("bank %d, %d single-fault rows, multi-fault row %d, reference bank %d\n", bank, kEntries,
              multi_row, reference);

  // restored table, every entry single cancellable on its own row
  auto check_restored = [&](const std::vector<CamEntry>& table, const std::string& when) {
    std::string wrong;
    for (const auto& entry : table) {
      int expected_row = rows[size_t(kEntries - 1 - entry.index)];
      if (entry.state == HF_BISR_REMAP_STATE_VALID && !entry.multi && entry.cancellable &&
          int(entry.row) == expected_row) {
        continue;
      }
      wrong += "\n  " + entry_text(entry) + ", expected row " + std::to_string(expected_row) + " single cancellable";
    }
    check(wrong.empty(), "bank " + std::to_string(bank) + " " + when + ":" + wrong);
    check(table[0].rc2f == 0 && table[0].rc1f == -1,
          "RC2F " + std::to_string(table[0].rc2f) + " and RC1F " + std::to_string(table[0].rc1f) + " " + when +
              ", expected 0 and -1");
    check_table(table, bank, when);
  };

  // reset with both straps high
  ArrayLog log(bench);
  bench.top->boot_march_en_i = 1;
  bench.top->init_hold_i     = 1;
  bench.assert_reset();
  bench.ticks(5);
  bench.release_reset(true);
  const int64_t origin = bench.release_cycle;

  // 64 requests from cycle 20, each once BUSY reads 0
  std::vector<TimedRecord> records;
  while (bench.cycle < origin + 19) bench.tick();
  for (int request = 0; request < kEntries; ++request) {
    int64_t asked = bench.cycle;
    while (alloc_busy(bench)) {
      expect(bench.cycle - asked < kBusyLimit, "REMAP_ALLOC BUSY for " + std::to_string(kBusyLimit) +
                                                   " cycles before request " + std::to_string(request));
      collect_log(bench, records);
    }
    uint32_t value   = remap_alloc_value(word_index(bank, rows[size_t(request)]), false);
    auto     written = bench.apb(true, reg::kRemapAlloc, value);
    expect(!written.slverr, "REMAP_ALLOC request " + std::to_string(request) + " answered PSLVERR");
  }
  int64_t last_request = bench.cycle;

  // Multi-fault request while the boot March runs. BOOT_DONE is then polled
  // back to back, and boot_running keeps the access phase of the last read
  // that showed it at 0, so that what happened before it is known to have
  // happened during the boot March.
  std::vector<CamEntry> before;
  size_t                mark         = 0;
  int64_t               boot_running = -1;
  auto request_in_boot = [&]() {
    before = read_cam_table(bench, bank);
    check_restored(before, "before the multi-fault request");
    uint32_t march = bench.apb_read(reg::kMarchStatus);
    expect((march & HF_BISR_MARCH_STATUS_BOOT_DONE_MASK) == 0,
           "MARCH_STATUS " + hex32(march) + " once REPAIR_COUNT reads 64, too late for a request in the boot March");
    expect(!alloc_busy(bench), "REMAP_ALLOC BUSY before the multi-fault request");

    mark         = log.mark();
    auto written = bench.apb(true, reg::kRemapAlloc, remap_alloc_value(word_index(bank, multi_row), true));
    int64_t sent = bench.cycle;
    expect(!written.slverr, "multi-fault REMAP_ALLOC request answered PSLVERR");
    metric(prefix + "_request_cycle", double(sent - origin));
    wait_for(bench, [&]() { return !alloc_busy(bench); }, kBusyLimit, "BUSY reading 0 after the multi-fault request");
    int64_t taken = bench.cycle - sent;
    metric(prefix + "_busy_cycles", double(taken));
    check(taken <= kIntakeBound, "REMAP_ALLOC BUSY read 1 for " + std::to_string(taken) +
                                     " cycles after the multi-fault request in the boot March, bound " +
                                     std::to_string(kIntakeBound));

    int64_t boot_done = -1;
    for (int64_t poll = 1; boot_done < 0; ++poll) {
      expect(bench.cycle - origin < kBootLimit, "BOOT_DONE not set within " + std::to_string(kBootLimit) + " cycles");
      int64_t  asked = bench.cycle;
      uint32_t march = bench.apb_read(reg::kMarchStatus);
      if (march & HF_BISR_MARCH_STATUS_BOOT_DONE_MASK) {
        expect((march & 3) == 3, "MARCH_STATUS " + hex32(march) + " once BOOT_DONE is set");
        boot_done = bench.cycle;
        break;
      }
      boot_running = asked + 1;
      if (poll % kPollSpacing == 0) {
        collect_log(bench, records);
        expect((bench.apb_read(reg::kStatus) & HF_BISR_STATUS_INIT_DONE_MASK) == 0, "INIT_DONE before GO");
      }
    }
    return boot_done;
  };

  // boot March done and every request served
  int64_t boot_done    = -1;
  int64_t all_repaired = -1;
  for (;;) {
    collect_log(bench, records);
    expect((bench.apb_read(reg::kStatus) & HF_BISR_STATUS_INIT_DONE_MASK) == 0, "INIT_DONE before GO");
    if (all_repaired < 0 && bench.apb_read(reg::kRepairCount) >= uint32_t(kEntries)) all_repaired = bench.cycle;
    if (cancel_in_boot && all_repaired >= 0 && boot_done < 0) boot_done = request_in_boot();
    if (boot_done < 0) {
      expect(bench.cycle - origin < kBootLimit,
             "BOOT_DONE not set within " + std::to_string(kBootLimit) + " cycles");
      uint32_t march = bench.apb_read(reg::kMarchStatus);
      if (march & HF_BISR_MARCH_STATUS_BOOT_DONE_MASK) {
        expect((march & 3) == 3, "MARCH_STATUS " + hex32(march) + " once BOOT_DONE is set");
        boot_done = bench.cycle;
      }
    }
    if (boot_done >= 0 && (all_repaired >= 0 || bench.cycle - boot_done > kRepairLimit)) break;
    bench.ticks(16);
  }
  expect(!cancel_in_boot || boot_running >= 0,
         "REPAIR_COUNT reached 64 only after BOOT_DONE, so no request was made in the boot March");
  collect_log(bench, records);
  metric(prefix + "_last_request_cycle", double(last_request - origin));
  metric(prefix + "_all_repaired_cycle", all_repaired < 0 ? -1.0 : double(all_repaired - origin));
  metric(prefix + "_done_cycle", double(boot_done - origin));

  // home-row writes that are not the boot March's
  const int64_t until   = cancel_in_boot ? boot_running : boot_done;
  auto          foreign = foreign_home_writes(log, bank, reference, until, kMatchWindow);
  std::set<int> foreign_rows;
  for (const Access& access : foreign) foreign_rows.insert(access.row);
  metric(prefix + "_foreign_home_writes", double(foreign.size()));
  metric(prefix + "_foreign_home_rows", double(foreign_rows.size()));
  int shown = 0;
  for (const Access& access : foreign) {
    if (++shown > 48) break;
    auto        entry = entry_of_row.find(access.row);
    std::string owner = entry == entry_of_row.end() ? "not requested"
                                                    : "requested for entry " + std::to_string(entry->second);
    std::printf("FOREIGN bank %d home row %d (%s) written with %s in cycle %lld, during the boot March\n", bank,
                access.row, owner.c_str(), pattern_name(access.value),
                static_cast<long long>(access.cycle - origin));
  }

  // The remap writes no home row until the boot March has finished, so a
  // request made in the boot March leaves no trace in the home rows.
  if (cancel_in_boot) {
    check(foreign.empty(), std::to_string(foreign.size()) + " home-row writes of bank " + std::to_string(bank) +
                               " in the boot March that the boot March does not make, up to cycle " +
                               std::to_string(until - origin) + " (FOREIGN lines)");
  }

  // outcome of the boot March
  check_count(reg::kErrlogDropCount, 0, "ERRLOG_DROP_COUNT during the boot March");
  auto boot_records = timed_listing(records, HF_BISR_LOG_BOOT, origin);
  check(boot_records.empty(), "BOOT records with no cell fault in the array:" + boot_records);
  check_count(reg::kMarchFailCount, 0, "MARCH_FAIL_COUNT after the boot March");
  if (!cancel_in_boot) {
    check_count(reg::kRepairCount, uint32_t(kEntries), "REPAIR_COUNT after the boot March");
    before = read_cam_table(bench, bank);
    check_restored(before, "after the boot March");
  }

  // The multi-fault record may already be out when the request was made in
  // the boot March, and it is checked with the later ones.
  std::string         unexpected;
  std::set<int>       repaired_rows;
  std::vector<Record> multi_records;
  for (const auto& timed : records) {
    const Record& record = timed.record;
    if (record.kind == HF_BISR_LOG_REPAIRED && record.bank == bank && entry_of_row.count(record.row) &&
        record.entry == entry_of_row[record.row] && repaired_rows.insert(record.row).second) {
      continue;
    }
    if (record.kind == HF_BISR_LOG_BOOT) continue;
    if (cancel_in_boot && record.bank == bank && record.row == multi_row) {
      multi_records.push_back(record);
      continue;
    }
    unexpected += "\n  popped by cycle " + std::to_string(timed.cycle - origin) + ": " + describe(record);
  }
  check(unexpected.empty(), "error log during the boot March, other than one REPAIRED record a request:" +
                                unexpected);
  check(int(repaired_rows.size()) == kEntries,
        std::to_string(repaired_rows.size()) + " REPAIRED records of the requests during the boot March");

  // While the sweep is held only the tests of the two victims' home rows
  // write home rows, and the cancellation of a request made in the boot March
  // its victim's. That victim is entry 0, and entries 1 and 2 follow it.
  bench.ticks(200);
  const int victims = cancel_in_boot ? 3 : 2;
  for (const Access& access : log.accesses) {
    if (access.cycle <= boot_done || !access.write || access.row >= kHomeRows) continue;
    bool victim_row = false;
    for (int entry = 0; entry < victims; ++entry) {
      victim_row = victim_row || access.row == int(before[size_t(entry)].row);
    }
    bool victim_test = access.bank == bank && victim_row && std::string(pattern_name(access.value)) != "data";
    if (victim_test) continue;
    check(false, "bank " + std::to_string(access.bank) + " home row " + std::to_string(access.row) +
                     " written with " + pattern_name(access.value) + " in cycle " +
                     std::to_string(access.cycle - origin) + ", after BOOT_DONE and before GO");
    break;
  }

  // multi-fault request after the boot, then GO
  if (!cancel_in_boot) {
    expect(!alloc_busy(bench), "REMAP_ALLOC BUSY before the multi-fault request");
    mark         = log.mark();
    auto written = bench.apb(true, reg::kRemapAlloc, remap_alloc_value(word_index(bank, multi_row), true));
    expect(!written.slverr, "multi-fault REMAP_ALLOC request answered PSLVERR");
    wait_for(bench, [&]() { return !alloc_busy(bench); }, kBusyLimit, "BUSY reading 0 after the multi-fault request");
  } else {
    std::printf("REPAIR_COUNT %u at GO\n", bench.apb_read(reg::kRepairCount));
  }
  bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
  int64_t sweep = bench.wait_init_done(10 * kSweepBound);
  metric(prefix + "_init_after_go_cycles", double(sweep));

  // No home row is faulty, and before INIT_DONE an uncorrectable spare read
  // skips no victim, so the lowest entry is cancelled
  const int victim = 0;
  check(!log.of_row(bank, kHomeRows + victim, mark, 0).empty(),
        "spare of entry 0 not read after the multi-fault request, so it was not cancelled");
  std::printf("entry %d expected to give its spare to row %d\n", victim, multi_row);

  // The migration writes the freed spare once its test has written all four
  // patterns, and that write must come after the boot March. A write in the
  // cycle of the last read of BOOT_DONE at 0 is let pass, as for the home
  // rows above, because no delay is given from the end of the boot March to
  // BOOT_DONE.
  if (cancel_in_boot) {
    std::set<std::string> patterns;
    int64_t               spare_write = -1;
    for (const Access& access : log.of_row(bank, kHomeRows + victim, mark, 1)) {
      if (patterns.size() == 4) {
        spare_write = access.cycle;
        break;
      }
      std::string name = pattern_name(access.value);
      if (name != "data") patterns.insert(name);
    }
    metric(prefix + "_spare_write_cycle", spare_write < 0 ? -1.0 : double(spare_write - origin));
    check(spare_write >= 0, "no write of the spare of entry 0 after its test, so row " + std::to_string(multi_row) +
                                " was not migrated");
    check(spare_write < 0 || spare_write >= boot_running,
          "spare of entry 0 written for row " + std::to_string(multi_row) + " in cycle " +
              std::to_string(spare_write - origin) + ", before cycle " + std::to_string(boot_running - origin) +
              " in which BOOT_DONE still read 0");
    if (spare_write >= 0) {
      std::printf("multi-fault spare write in cycle %lld, %lld cycles after BOOT_DONE was first seen\n",
                  static_cast<long long>(spare_write - origin), static_cast<long long>(spare_write - boot_done));
    }
  }

  auto after = read_cam_table(bench, bank);
  check_table(after, bank, "after the multi-fault request");
  std::string wrong;
  int         cancelled = 0;
  for (const auto& entry : after) {
    const auto& old  = before[size_t(entry.index)];
    bool        gone = true;
    for (const auto& other : after) {
      if (other.state == HF_BISR_REMAP_STATE_VALID && other.row == old.row) gone = false;
    }
    cancelled += gone ? 1 : 0;
    bool        valid       = entry.state == HF_BISR_REMAP_STATE_VALID;
    bool        good        = false;
    std::string expected;
    if (entry.index == victim) {
      good     = valid && int(entry.row) == multi_row && entry.multi && !entry.cancellable;
      expected = "row " + std::to_string(multi_row) + " multi not cancellable";
    } else {
      good     = valid && entry.row == old.row && !entry.multi && entry.cancellable;
      expected = "row " + std::to_string(old.row) + " single cancellable, unchanged";
    }
    if (!good) wrong += "\n  " + entry_text(entry) + ", expected " + expected;
  }
  check(cancelled == 1, std::to_string(cancelled) + " of the 64 restored rows lost their entry, expected 1");
  check(wrong.empty(), "bank " + std::to_string(bank) + " after the multi-fault request:" + wrong);
  check(after[0].rc2f == victim + 1 && after[0].rc1f == victim,
        "RC2F " + std::to_string(after[0].rc2f) + " and RC1F " + std::to_string(after[0].rc1f) +
            " after the multi-fault request, expected " + std::to_string(victim + 1) + " and " +
            std::to_string(victim));

  // counters, interrupt and log
  check_count(reg::kRepairCount, uint32_t(kEntries + 1), "REPAIR_COUNT after GO");
  check_count(reg::kUnrepairCount, 0, "UNREPAIRED_COUNT after GO");
  check((bench.apb_read(reg::kIrqStatus) & HF_BISR_IRQ_UNREPAIRED) == 0, "IRQ_STATUS.UNREPAIRED set after GO");
  check(!bench.top->irq_o, "irq_o high after GO");
  check_count(reg::kDeferredCount, 0, "DEFERRED_COUNT after GO");
  check_count(reg::kErrlogDropCount, 0, "ERRLOG_DROP_COUNT after GO");
  auto late = pop_log(bench);
  late.insert(late.begin(), multi_records.begin(), multi_records.end());
  check(late.size() == 1 && late[0].kind == HF_BISR_LOG_REPAIRED && late[0].bank == bank &&
            late[0].row == multi_row && (victim < 0 || late[0].entry == victim),
        "error log after GO, expected one REPAIRED record of row " + std::to_string(multi_row) +
            (victim < 0 ? "" : " entry " + std::to_string(victim)) + ":" + listing(late));
  check(sweep <= kSweepBound,
        "INIT_DONE " + std::to_string(sweep) + " cycles after GO, bound " + std::to_string(kSweepBound));

  // every word reads zero
  try {
    expect_zero_memory(bench, {}, prefix);
  } catch (const std::exception& error) {
    check(false, error.what());
  }
  bench.top->boot_march_en_i = 0;
  bench.top->init_hold_i     = 0;

  std::string summary;
  for (const auto& problem : problems) summary += "\n" + problem;
  expect(problems.empty(), std::to_string(problems.size()) + " deviations:" + summary);
}

void test_restore_full_during_boot_march(Bench& bench) { run_restore_full_boot(bench, false, "restore_full_boot"); }

void test_restore_full_cancel_during_boot_march(Bench& bench) {
  run_restore_full_boot(bench, true, "restore_full_cancel_boot");
}

// ============================================================================
// Transparent element on chosen words
// ============================================================================

// Reset with the March held, so that the pass starts at word 0 once the
// words are prepared and the elements reach word w about 32 w cycles later.
void quiet_start(Bench& bench) {
  // The scrub is held off as well. A demand slot that finds a recurring
  // error starts a diagnostic pair, whose reports and single-fault repair
  // would count faults the pass never reached.
  bench.power_up();
  bench.ticks(2);
  bench.apb_write(reg::kMarchCtrl, 0);
  bench.apb_write(reg::kScrubCtrl, 0);
  bench.model.set_scrub(false);
  std::printf("scrub off for the pass: patrol and demand disabled before the sweep ends\n");
  bench.wait_init_done(8000);
  bench.set_march(false, 16);
  uint32_t status = bench.apb_read(reg::kMarchStatus);
  expect((status & HF_BISR_MARCH_STATUS_BOOT_RAN_MASK) == 0,
         "MARCH_STATUS " + hex32(status) + " after a reset with the boot strap low");
}

void write_and_wait(Bench& bench, uint32_t word, uint64_t data) {
  bench.submit(bench.make_write(bench.address_of(word), {data}, {0xFF}));
  bench.drain();
  bench.ticks(8);
}

struct Probe {
  uint32_t word = 0;
  uint64_t data = 0;
  int      reports = 0;
  int      max_count = 0;
  int      max_class = 0;
  int      bad = 0;    // reads that were not the data with OKAY
  int      reads = 0;
};

// probe words read over and over while the pass goes by
void watch_words(Bench& bench, std::vector<Probe>& probes, int64_t cycles) {
  RCapture capture(bench);
  std::vector<size_t> order;
  ReportLog log(bench);
  int64_t end = bench.cycle + cycles;
  size_t  next = 0;
  while (bench.cycle < end) {
    if (bench.axi.reads_pending() < 6) {
      size_t pick = next++ % probes.size();
      bench.submit(bench.make_read(bench.address_of(probes[pick].word), 0, 3, BurstIncr,
                                   uint32_t(bench.random_below(16))));
      order.push_back(pick);
    }
    log.poll();
  }
  bench.drain();
  for (int settle = 0; settle < 20; ++settle) log.poll();
  for (size_t index = 0; index < capture.beats.size() && index < order.size(); ++index) {
    Probe& probe = probes[order[index]];
    ++probe.reads;
    if (capture.beats[index].resp != RespOkay || capture.beats[index].data != probe.data) ++probe.bad;
  }
  for (const auto& report : log.reports) {
    for (auto& probe : probes) {
      if (word_index(report.last.bank, report.last.row) != probe.word) continue;
      ++probe.reports;
      probe.max_count = std::max(probe.max_count, report.last.count);
      probe.max_class = std::max(probe.max_class, report.last.klass);
    }
  }
}

// Bit p is stuck opposite the data and bit q fails to rise from a 1 that the
// element lowers. The element must list the pair before it releases the
// word, so every read after it returns the data with OKAY, and the word is
// then served from a spare.
void test_transition_restore(Bench& bench) {
  quiet_start(bench);
  std::vector<Probe> probes;
  std::map<uint32_t, std::pair<int, int>> bits;
  for (int count = 0; count < 4; ++count) {
    Probe probe;
    probe.word = 40 + uint32_t(count) * 9 + uint32_t(bench.random_below(4));
    probe.data = bench.random();
    write_and_wait(bench, probe.word, probe.data);
    Code72 code = hsiao::encode(probe.data);
    int q;
    do q = int(bench.random_below(72)); while (!code.bit(q));
    int p;
    do p = int(bench.random_below(72)); while (p == q);
    int bank = RefModel::bank_of(probe.word);
    int row  = RefModel::row_of(probe.word);
    bench.cells.inject(bank, row, stuck(p, !code.bit(p)));
    CellFault rise;
    rise.kind = FaultKind::RiseFail;
    rise.bit  = q;
    bench.cells.inject(bank, row, rise);
    bench.model.note_cells_changed(bank, row);
    bits[probe.word] = {p, q};
    probes.push_back(probe);
  }

  bench.set_march(true, 16);
  watch_words(bench, probes, 32 * 90 + 600);
  bench.set_march(false, 16);

  uint32_t repairs = wait_repairs(bench, uint32_t(probes.size()), 2000, "two-fault words after the element");
  metric("transition_restore_repairs", repairs);
  for (const auto& probe : probes) {
    std::string name = "word " + std::to_string(probe.word) + " (stuck bit " +
                       std::to_string(bits[probe.word].first) + ", no-rise bit " +
                       std::to_string(bits[probe.word].second) + ")";
    expect(probe.reports > 0, name + ": no element report");
    expect(probe.max_count == 2 && probe.max_class == 2,
           name + ": DIAG_LAST count " + std::to_string(probe.max_count) + " class " +
               std::to_string(probe.max_class) + ", expected 2 and multi");
    expect(probe.bad == 0, name + ": " + std::to_string(probe.bad) + " of " +
                               std::to_string(probe.reads) + " reads not the data with OKAY");
  }
  for (int bank = 0; bank < kBanks; ++bank) check_table(read_cam_table(bench, bank), bank, "after the repairs");
}

// A soft flip in the base and a transition fault: the restore writes the
// corrected word, so the word keeps one bad bit and stays readable.
void test_correctable_restore(Bench& bench) {
  quiet_start(bench);
  std::vector<Probe> probes;
  std::vector<std::pair<int, int>> bits;
  for (int count = 0; count < 4; ++count) {
    Probe probe;
    probe.word = 40 + uint32_t(count) * 9 + uint32_t(bench.random_below(4));
    probe.data = bench.random();
    write_and_wait(bench, probe.word, probe.data);
    Code72 code = hsiao::encode(probe.data);
    bool rise = count % 2 == 0;
    int  q;
    do q = int(bench.random_below(72)); while (code.bit(q) != rise);
    int s;
    do s = int(bench.random_below(72)); while (s == q);
    int bank = RefModel::bank_of(probe.word);
    int row  = RefModel::row_of(probe.word);
    CellFault transition;
    transition.kind = rise ? FaultKind::RiseFail : FaultKind::FallFail;
    transition.bit  = q;
    bench.cells.inject(bank, row, transition);
    bench.model.note_cells_changed(bank, row);
    bench.cells.flip(bank, row, s);
    bench.model.note_flip(bank, row, s);
    bits.push_back({s, q});
    probes.push_back(probe);
  }

  set_policy(bench, HF_BISR_POLICY_UE_ONLY);
  bench.set_march(true, 16);
  watch_words(bench, probes, 32 * 90 + 600);
  bench.set_march(false, 16);

  for (size_t index = 0; index < probes.size(); ++index) {
    const Probe& probe = probes[index];
    int bank = RefModel::bank_of(probe.word);
    int row  = RefModel::row_of(probe.word);
    std::string name = "word " + std::to_string(probe.word) + " (soft flip bit " +
                       std::to_string(bits[index].first) + ", transition bit " +
                       std::to_string(bits[index].second) + ")";
    expect(probe.bad == 0, name + ": " + std::to_string(probe.bad) + " of " +
                               std::to_string(probe.reads) + " reads not the data with OKAY");
    expect(probe.reports > 0 && probe.max_count == 1,
           name + ": " + std::to_string(probe.reports) + " reports, count " +
               std::to_string(probe.max_count) + ", expected the transition bit alone");
    Code72 stored = bench.cells.peek(bank, row);
    Code72 clean  = hsiao::encode(probe.data);
    expect(stored.bit(bits[index].first) == clean.bit(bits[index].first),
           name + ": the soft flip is still in the row after the elements");
    expect(popcount(stored ^ clean) <= 1, name + ": row holds " + std::to_string(popcount(stored ^ clean)) +
                                               " bad bits after the elements");
  }
}

// Idempotent couplings that force the victim to its base value on the
// aggressor's return to its base. One element alone sees only half of them.
void test_coupling_idempotent(Bench& bench) {
  quiet_start(bench);
  set_policy(bench, HF_BISR_POLICY_UE_ONLY);
  std::vector<Probe> probes;
  std::vector<CellFault> faults;
  int first_element_blind = 0;
  for (int count = 0; count < 16; ++count) {
    Probe probe;
    probe.word = 24 + uint32_t(count) * 5 + uint32_t(bench.random_below(2));
    probe.data = bench.random();
    write_and_wait(bench, probe.word, probe.data);
    Code72 code = hsiao::encode(probe.data);
    CellFault fault;
    fault.kind = FaultKind::CouplingIdem;
    int aggressor;
    do aggressor = int(bench.random_below(72)); while (aggressor % 2 != count % 2);
    fault.aggressor      = aggressor;
    fault.bit            = aggressor == 71 ? 70 : aggressor == 0 ? 1 : aggressor + (bench.random_below(2) ? 1 : -1);
    fault.aggressor_rise = code.bit(aggressor);
    fault.value          = code.bit(fault.bit);
    int bank = RefModel::bank_of(probe.word);
    int row  = RefModel::row_of(probe.word);
    bench.cells.inject(bank, row, fault);
    bench.model.note_cells_changed(bank, row);
    RowProbe single(fault, code);
    if (!single.element(false)) ++first_element_blind;
    faults.push_back(fault);
    probes.push_back(probe);
  }

  bench.set_march(true, 16);
  watch_words(bench, probes, 32 * 110 + 600);
  bench.set_march(false, 16);

  int found = 0;
  for (size_t index = 0; index < probes.size(); ++index) {
    const Probe& probe = probes[index];
    if (probe.reports > 0) {
      ++found;
    } else {
      std::printf("MISS coupling_idempotent word %u %s\n", probe.word, describe(faults[index]).c_str());
    }
    expect(probe.bad == 0, "word " + std::to_string(probe.word) + ": " + std::to_string(probe.bad) +
                               " reads not the data with OKAY");
  }
  metric("idempotent_to_base_found", found);
  metric("idempotent_to_base_first_element_blind", first_element_blind);
  expect(first_element_blind > 0, "no coupling that the first element alone misses was placed");
  expect(found == int(probes.size()), std::to_string(probes.size() - size_t(found)) + " of " +
                                          std::to_string(probes.size()) +
                                          " couplings to the base value missed");
}

// ============================================================================
// Host hold and throughput
// ============================================================================

// element starts seen at the array
class ElementSpotter {
 public:
  explicit ElementSpotter(Bench& bench) : bench_(bench), last_read_(size_t(kBanks) * kHomeRows, -100) {
    bench.cells.observer = [this](int bank, int row, bool write, const Code72& value) {
      if (row >= kHomeRows) return;
      size_t  slot = size_t(bank) * kHomeRows + size_t(row);
      int64_t now  = bench_.cycle;
      if (!write) {
        last_read_[slot] = now;
        return;
      }
      uint32_t word = word_index(bank, row);
      writes[word].push_back({now, value});
      if (now - last_read_[slot] == 2 && (starts.empty() || starts.back().second != word ||
                                          now - starts.back().first > 8)) {
        starts.push_back({last_read_[slot], word});
      }
    };
  }
  ~ElementSpotter() { bench_.cells.observer = nullptr; }

  std::vector<std::pair<int64_t, uint32_t>>                       starts;  // R1 cycle, word
  std::map<uint32_t, std::vector<std::pair<int64_t, Code72>>>     writes;

 private:
  Bench&               bench_;
  std::vector<int64_t> last_read_;
};

// Host beats aimed at the word the next element locks, at every offset from
// a few cycles before its first read to after its close. The hold is the
// read latency beyond the uncontended 5 cycles, and for writes the time from
// the later of AW and W to the array write beyond the quickest write seen.
void test_host_hold(Bench& bench) {
  quiet_start(bench);
  std::vector<int64_t> w_handshakes;
  RCapture capture(bench);
  capture.extra = [&w_handshakes](Bench& state) {
    if (!state.in_reset && state.top->axi_wvalid_i && state.top->axi_wready_o) {
      w_handshakes.push_back(state.cycle);
    }
  };
  ElementSpotter spotter(bench);
  bench.axi.record = true;
  bench.axi.done.clear();

  bench.set_march(true, 16);
  struct Shot {
    int64_t  at   = 0;
    uint32_t word = 0;
    bool     write = false;
    int      offset = 0;
  };
  std::vector<Shot> planned;
  std::vector<Shot> fired;
  size_t seen_starts = 0;
  int    shot_count  = 0;
  int64_t end = bench.cycle + 32 * 700;
  while (bench.cycle < end) {
    // the next word's first element follows this word's first by 32 cycles
    while (seen_starts < spotter.starts.size()) {
      auto start = spotter.starts[seen_starts++];
      bool first_element = seen_starts < 2 || spotter.starts[seen_starts - 2].second != start.second;
      if (!first_element || !bench.axi.idle() || !planned.empty()) continue;
      Shot shot;
      shot.offset = int(bench.random_below(17)) - 3;
      shot.at     = start.first + 32 + shot.offset - 1;
      shot.word   = (start.second + 1) % kWords;
      shot.write  = (shot_count++ % 2) == 1;
      planned.push_back(shot);
    }
    if (!planned.empty() && bench.cycle >= planned.front().at) {
      Shot shot = planned.front();
      planned.erase(planned.begin());
      if (shot.write) {
        bench.submit(bench.make_write(bench.address_of(shot.word), {bench.random()}, {0xFF}));
      } else {
        bench.submit(bench.make_read(bench.address_of(shot.word)));
      }
      fired.push_back(shot);
    }
    bench.tick();
  }
  bench.drain();
  bench.set_march(false, 16);
  bench.ticks(40);

  // reads: latency beyond 5 cycles
  int64_t read_hold = 0;
  int     held      = 0;
  int     reads     = 0;
  for (const auto& txn : bench.axi.done) {
    if (txn->write) continue;
    ++reads;
    int64_t extra = txn->first_valid_cycle - txn->addr_cycle - 5;
    read_hold = std::max(read_hold, extra);
    if (extra > 0) ++held;
  }

  // writes: array write of the host data against the accept cycle
  std::vector<int64_t> write_delays;
  size_t w_index = 0;
  int    inside  = 0;  // host writes that reached the array between R1 and the restore
  for (const auto& txn : bench.axi.done) {
    if (!txn->write) continue;
    expect(w_index < w_handshakes.size(), "W handshakes missing");
    int64_t accept = std::max(txn->addr_cycle, w_handshakes[w_index++]);
    uint32_t word  = RefModel::word_of(txn->addr);
    Code72   code  = hsiao::encode(txn->data[0]);
    int64_t  landed = -1;
    for (const auto& write : spotter.writes[word]) {
      if (write.first >= accept && write.second == code) {
        landed = write.first;
        break;
      }
    }
    expect(landed >= 0, "host write to word " + std::to_string(word) + " never reached the array");
    write_delays.push_back(landed - accept);
    for (const auto& start : spotter.starts) {
      if (start.second == word && landed >= start.first && landed <= start.first + 8) ++inside;
    }
  }
  expect(!write_delays.empty() && reads > 0, "no host beats fired");
  int64_t quickest   = *std::min_element(write_delays.begin(), write_delays.end());
  int64_t write_hold = *std::max_element(write_delays.begin(), write_delays.end()) - quickest;
  int     write_held = 0;
  for (int64_t delay : write_delays) write_held += delay > quickest ? 1 : 0;

  metric("host_hold_max", double(std::max(read_hold, write_hold)));
  metric("host_hold_read_max", double(read_hold));
  metric("host_hold_write_max", double(write_hold));
  metric("host_held_reads", held);
  metric("host_held_writes", write_held);
  expect(held >= 20 && write_held >= 20,
         "too few beats met a locked word (" + std::to_string(held) + " reads, " +
             std::to_string(write_held) + " writes)");
  expect(read_hold <= 12, "a read was held " + std::to_string(read_hold) + " cycles");
  expect(write_hold <= 12, "a write was held " + std::to_string(write_hold) + " cycles");
  expect(inside == 0, std::to_string(inside) + " host writes reached the array inside an element");
  bench.axi.record = false;
  std::vector<uint32_t> words;
  for (const auto& shot : fired) words.push_back(shot.word);
  bench.read_back(words);
}

// Mixed uniform random full-word reads and writes with the March at its
// reset interval and at the shortest one.
void test_throughput(Bench& bench) {
  bench.power_up();
  bench.wait_init_done(8000);
  bench.axi.pacing = AxiPacing{};
  double worst = 2.0;
  for (uint32_t interval : {256u, 16u}) {
    bench.set_march(true, interval);
    for (int kind = 0; kind < 2; ++kind) {
      TrafficMix reads;
      reads.max_beats = kind == 0 ? 1 : 16;
      reads.write_pct = 0;
      TrafficMix writes = reads;
      writes.write_pct  = 100;
      BeatRates rates = measure_beat_rates(bench, reads, writes, true, true, 500, 20000);
      double    rate  = rates.read + rates.write;
      metric("throughput_march_" + std::to_string(interval) + (kind == 0 ? "_single" : "_burst") +
                 "_beats_per_cycle", rate);
      worst = std::min(worst, rate);
    }
  }
  uint32_t failures = bench.apb_read(reg::kMarchFailCount);
  expect(failures == 0, std::to_string(failures) + " element reports without any fault");
  expect(worst >= 0.9, "mixed traffic with the March on: " + std::to_string(worst) + " beats per cycle");
}

// One whole fault-free pass at the shortest interval, with the host idle and
// the scrub off: PASS_COUNT steps once, after every word had both elements,
// and the next pass starts again from word 0.
void test_pass_wrap(Bench& bench) {
  const uint32_t interval = 16;
  bench.power_up();
  bench.ticks(2);
  bench.apb_write(reg::kMarchCtrl, 0);
  bench.apb_write(reg::kScrubCtrl, 0);
  bench.model.set_scrub(false);
  bench.wait_init_done(8000);
  expect(pass_count(bench) == 0, "PASS_COUNT not zero after reset");

  // random contents at both ends of the pass and in between
  std::vector<uint32_t> words = {0, 1, kBanks, kWords / 2, kWords - 2, kWords - 1};
  for (uint32_t word : words) {
    bench.submit(bench.make_write(bench.address_of(word), {bench.random()}, {0xFF}));
  }
  bench.drain();

  BaseTracker bases(bench);
  const int last_bank = RefModel::bank_of(kWords - 1);
  const int last_row  = RefModel::row_of(kWords - 1);
  bases.watch(0, 0);
  bases.watch(last_bank, last_row);

  int64_t start = bench.cycle;
  bench.set_march(true, interval);
  const int64_t elements = 2 * int64_t(kWords);
  const int64_t nominal  = elements * int64_t(interval);
  // Polled back to back near the end, so that the step is seen before the
  // next pass can start its first element, one interval later.
  while (pass_count(bench) == 0) {
    expect(bench.cycle - start < 2 * nominal, "the transparent pass did not complete");
    if (bench.cycle - start < nominal - 4096) bench.ticks(256);
  }
  int64_t pass_cycles = bench.cycle - start;
  metric("march_pass_wrap_cycles", double(pass_cycles));
  expect(pass_cycles >= (elements - 1) * int64_t(interval),
         "the pass ended after " + std::to_string(pass_cycles) + " cycles, faster than one "
         "element per interval");
  expect(bases.count(0, 0) == 2, "word 0 had another element before the pass ended");

  // the next pass starts from word 0
  int64_t wrapped = bench.cycle;
  while (bases.count(0, 0) < 3) {
    expect(bench.cycle - wrapped < 64 * int64_t(interval), "the next pass did not start at word 0");
    bench.tick();
  }
  bench.set_march(false, interval);
  bench.ticks(64);
  expect(bases.count(last_bank, last_row) == 2,
         "the last word had " + std::to_string(bases.count(last_bank, last_row)) +
             " elements in the pass");
  expect(pass_count(bench) == 1, "PASS_COUNT stepped more than once");
  expect(fail_count(bench) == 0, "MARCH_FAIL_COUNT not zero after a fault-free pass");
  bench.ticks(200);
  bench.read_back(words);
}

// ============================================================================
// Test table
// ============================================================================

const NamedCase kCases[] = {
    {"march_cov_stuck",      700000, test_cov_stuck},
    {"march_cov_transition", 700000, test_cov_transition},
    {"march_cov_coupling",   700000, test_cov_coupling},
    {"march_pass_stuck",      1600000, test_pass_stuck},
    {"march_pass_transition", 1600000, test_pass_transition},
    {"march_pass_coupling",   1600000, test_pass_coupling},
    {"boot_march_repair_order", 600000, test_boot_repair_order},
    {"boot_march_stuck_column", 800000, test_boot_stuck_column},
    {"boot_march_cam_overflow", 800000, test_boot_cam_overflow},
    {"boot_march_cam_records",  800000, test_boot_cam_records},
    {"restore_during_boot_march", 400000, test_restore_during_boot_march},
    {"restore_cancel_before_go",    300000, test_restore_cancel_before_go},
    {"restore_cancel_during_sweep", 300000, test_restore_cancel_during_sweep},
    {"restore_full_during_boot_march", 500000, test_restore_full_during_boot_march},
    {"restore_full_cancel_during_boot_march", 500000, test_restore_full_cancel_during_boot_march},
    {"march_transition_restore", 100000, test_transition_restore},
    {"march_correctable_restore", 100000, test_correctable_restore},
    {"march_coupling_idempotent", 100000, test_coupling_idempotent},
    {"march_host_hold",          100000, test_host_hold},
    {"march_throughput",         200000, test_throughput},
    {"march_pass_wrap",         2200000, test_pass_wrap},
};

}  // namespace

bool march_test(const std::string& name, Bench& bench, int& status) {
  return run_named_case(kCases, name, bench, status);
}
