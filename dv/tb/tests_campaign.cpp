// ----------------------------------------------------------------------------
// tests_campaign.cpp : Poisson hard and soft fault campaign
// ----------------------------------------------------------------------------

#include "tests_campaign.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "bench.h"

namespace {

// ============================================================================
// Time scale
// ============================================================================

// The rates are per cell and per time unit of "Reliability of ECC-Based
// Memory Architectures with Online Self-Repair Capabilities", section
// "Reliability Evaluation". The document names no unit, and one unit is
// taken here as kUnitCycles clock cycles, so that the soft rate stays within
// what the patrol and host writes clear and the hard rates keep their ratio
// to it.
constexpr double   kSoftRate   = 1e-7;
constexpr double   kUnitCycles = 16.0;
constexpr uint32_t kInterval   = 16;                             // March and patrol
constexpr int64_t  kExposure   = 2 * int64_t(kInterval) * kWords;  // one March pass
constexpr int      kCodeBits   = 72;
constexpr double   kCells      = double(kBanks) * kPhysRows * kCodeBits;

struct Config {
  const char* name;
  uint32_t    policy;
  double      hard_rate;
};

const Config kConfigs[] = {
    {"campaign_ue_only_h10",          HF_BISR_POLICY_UE_ONLY,          1e-10},
    {"campaign_spare_while_last_h10", HF_BISR_POLICY_SPARE_WHILE_LAST, 1e-10},
    {"campaign_ue_only_h11",          HF_BISR_POLICY_UE_ONLY,          1e-11},
    {"campaign_spare_while_last_h11", HF_BISR_POLICY_SPARE_WHILE_LAST, 1e-11},
};

// ============================================================================
// Arrivals
// ============================================================================

struct Arrival {
  int64_t offset = 0;  // cycles from the start of the exposure
  bool    hard   = false;
  int     bank   = 0;
  int     row    = 0;
  int     bit    = 0;
  bool    value  = false;  // stuck value of a hard arrival
};

// Each stream has its own generator, so that every configuration of one
// seed sees the same soft arrivals and both policies the same hard ones.
std::vector<Arrival> draw_arrivals(uint64_t seed, double rate, bool hard, int64_t cycles) {
  std::mt19937_64 generator(seed * 0x2545F4914F6CDD1DULL + (hard ? 0x4A : 0x50));
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  double per_cycle = rate * kCells / kUnitCycles;
  std::vector<Arrival> list;
  double time = 0.0;
  for (;;) {
    time += -std::log(1.0 - uniform(generator)) / per_cycle;
    if (time >= double(cycles)) break;
    Arrival arrival;
    arrival.offset = int64_t(time);
    arrival.hard   = hard;
    arrival.bank   = int(generator() % kBanks);
    arrival.row    = int(generator() % kPhysRows);
    arrival.bit    = int(generator() % kCodeBits);
    arrival.value  = (generator() & 1) != 0;
    list.push_back(arrival);
  }
  return list;
}

// counts in full, where metric() would round them to four digits
void figure(const std::string& name, uint64_t value) {
  std::printf("METRIC %s %llu\n", name.c_str(), static_cast<unsigned long long>(value));
}

Code72 bit_mask(int bit) {
  Code72 mask;
  mask.set_bit(bit, true);
  return mask;
}

Code72 either(const Code72& left, const Code72& right) {
  return {left.data | right.data, uint8_t(left.check | right.check)};
}

Code72 differ(const Code72& left, const Code72& right) {
  return {left.data ^ right.data, uint8_t(left.check ^ right.check)};
}

// ============================================================================
// Registers that may not be built
// ============================================================================

struct Optional {
  bool scrub  = false;
  bool log    = false;
  bool irq    = false;
  std::map<uint32_t, bool> counters;
};

bool answers(Bench& bench, uint32_t address) { return !bench.apb(false, address).slverr; }

// A register counts as built when it answers without PSLVERR and, for a
// control register, reads back what was written.
Optional probe(Bench& bench) {
  Optional built;
  uint32_t scrub = HF_BISR_SCRUB_CTRL_PATROL_EN_MASK | HF_BISR_SCRUB_CTRL_DEMAND_EN_MASK |
                   (kInterval << HF_BISR_SCRUB_CTRL_INTERVAL_SHIFT);
  auto write = bench.apb(true, reg::kScrubCtrl, scrub);
  auto read  = bench.apb(false, reg::kScrubCtrl);
  built.scrub = !write.slverr && !read.slverr && read.data == scrub;
  built.log   = answers(bench, reg::kErrlogStatus) && answers(bench, reg::kErrlogDropCount);
  built.irq   = answers(bench, reg::kIrqStatus) && answers(bench, reg::kIrqEnable);
  for (uint32_t address : {reg::kScrubCeCount, reg::kScrubUeCount, reg::kDemandDropCount,
                           reg::kEventDropCount, reg::kDeferredCount}) {
    built.counters[address] = answers(bench, address);
  }
  return built;
}

// ============================================================================
// Remap view
// ============================================================================

// The mapping of every bank, read again whenever REMAP_CHANGES moves
class RemapView {
 public:
  explicit RemapView(Bench& bench) : bench_(bench), changes_(kBanks, ~0u), tables_(kBanks) {}

  void refresh(int bank) {
    bench_.apb_write(reg::kRemapIndex, uint32_t(bank));
    uint32_t changes = bench_.apb_read(reg::kRemapChanges) & HF_BISR_REMAP_CHANGES_MASK;
    if (changes == changes_[size_t(bank)]) return;
    changes_[size_t(bank)] = changes;
    tables_[size_t(bank)]  = read_cam_table(bench_, bank);
  }

  bool mapped(int bank, int row) const {
    for (const auto& entry : tables_[size_t(bank)]) {
      if (entry.state == HF_BISR_REMAP_STATE_VALID && int(entry.row) == row) return true;
    }
    return false;
  }

  const std::vector<CamEntry>& table(int bank) const { return tables_[size_t(bank)]; }

 private:
  Bench&                          bench_;
  std::vector<uint32_t>           changes_;
  std::vector<std::vector<CamEntry>> tables_;
};

// ============================================================================
// Campaign state
// ============================================================================

struct Case {
  int64_t     cycle = 0;
  uint32_t    word  = 0;
  std::string text;
};

struct Tally {
  uint64_t hard_applied   = 0;
  uint64_t hard_skipped   = 0;  // would have given a row a third bad cell
  uint64_t hard_in_spares = 0;
  uint64_t soft_applied   = 0;
  uint64_t soft_skipped   = 0;
  uint64_t soft_in_spares = 0;
  uint64_t not_holding    = 0;  // the row never held its word's codeword in time
  uint64_t silent         = 0;
  uint64_t beyond_model   = 0;
  uint64_t flagged_beats  = 0;
  uint64_t flagged_hard   = 0;  // of which the word's home row holds a hard cell
  uint64_t refused_writes = 0;
  std::set<uint32_t>      flagged_words;
  std::vector<Case>       cases;
  std::map<uint32_t, int> log_kinds;
};

class Campaign {
 public:
  Campaign(Bench& bench, const Config& config) : bench_(bench), config_(config), remap_(bench) {}

  void run();

 private:
  enum class Outcome { Applied, Skipped, Wait };

  void    setup();
  void    fill_memory();
  void    expose(int64_t cycles);
  Outcome apply(const Arrival& arrival);
  void    drain_log();
  void    read_whole_memory();
  void    report(int64_t cycles);
  void    note_case(const AxiTxn& txn, int beat, uint32_t resp, const std::string& reason);
  void    traffic_step();
  bool    hard_cell(uint32_t word) const;

  Bench&    bench_;
  Config    config_;
  RemapView remap_;
  Optional  built_;
  Tally     tally_;
  TrafficMix mix_;
  int64_t   traffic_per_mille_ = 80;
  size_t    traffic_window_    = 8;
  uint64_t  irq_cycles_        = 0;
};

void Campaign::setup() {
  bench_.power_up();
  bench_.wait_init_done(8000);
  bench_.set_march(false, kInterval);
  bench_.apb_write(reg::kRepairCtrl, config_.policy);
  built_ = probe(bench_);
  bench_.monitor = [this](Bench& state) {
    if (!state.in_reset && state.top->irq_o) ++irq_cycles_;
  };

  bench_.axi.mismatch = [this](const AxiTxn& txn, int beat, uint32_t resp, const std::string& reason) {
    note_case(txn, beat, resp, reason);
  };
  bench_.axi.r_observer = [this](const AxiTxn& txn, int beat, uint64_t, uint32_t resp) {
    if (resp == RespOkay || !RefModel::supported(txn)) return;
    uint32_t word = RefModel::word_of(RefModel::beat_addresses(txn)[size_t(beat)]);
    ++tally_.flagged_beats;
    if (hard_cell(word)) ++tally_.flagged_hard;
    tally_.flagged_words.insert(word);
  };

  mix_.write_pct   = 50;
  mix_.max_beats   = 8;
  mix_.partial_pct = 10;
  mix_.ids         = 16;
}

bool Campaign::hard_cell(uint32_t word) const {
  return bench_.cells.faults().faulty_cells(RefModel::bank_of(word), RefModel::row_of(word)) > 0;
}

// A read with OKAY and data the model does not allow is silent corruption.
// A flagged read the model does not allow is counted apart, since the
// model allows a flag wherever the cells hold two bad bits.
void Campaign::note_case(const AxiTxn& txn, int beat, uint32_t resp, const std::string& reason) {
  bool     silent = resp == RespOkay;
  uint32_t word   = 0;
  if (RefModel::supported(txn)) {
    auto addresses = RefModel::beat_addresses(txn);
    word = RefModel::word_of(addresses[size_t(beat < 0 ? 0 : beat)]);
  }
  if (silent) ++tally_.silent;
  else ++tally_.beyond_model;
  if (tally_.cases.size() >= 20) return;

  int bank = RefModel::bank_of(word);
  int row  = RefModel::row_of(word);
  char text[160];
  std::snprintf(text, sizeof(text), "%s %s bank %d row %d (%d hard cells in the home row): ",
                silent ? "silent" : "flag beyond the model", beat < 0 ? "write" : "read", bank,
                row, bench_.cells.faults().faulty_cells(bank, row));
  tally_.cases.push_back({bench_.cycle, word, text + reason});
}

void Campaign::fill_memory() {
  for (uint32_t start = 0; start < kWords; start += 256) {
    std::vector<uint64_t> data;
    std::vector<uint8_t>  strb;
    for (int beat = 0; beat < 256; ++beat) {
      data.push_back(bench_.random());
      strb.push_back(0xFF);
    }
    bench_.submit(bench_.make_write(bench_.address_of(start), data, strb));
    while (bench_.axi.writes_pending() > 2) bench_.tick();
  }
  bench_.drain();
}

void Campaign::traffic_step() {
  if (bench_.axi.reads_pending() + bench_.axi.writes_pending() >= traffic_window_) return;
  if (int64_t(bench_.random_below(1000)) >= traffic_per_mille_) return;
  bench_.submit(bench_.random_txn(mix_));
}

// ============================================================================
// Applying one arrival
// ============================================================================

// An arrival lands on the row that serves a word, on an out-of-service home
// row, or on a free or retired spare. It waits while the model has a write
// pending on the word. One that would give the serving row a third bad
// cell is skipped and counted, because SEC-DED promises nothing past two and
// a miscorrection there would say nothing about the repair policy.
Campaign::Outcome Campaign::apply(const Arrival& arrival) {
  int     bank  = arrival.bank;
  int     row   = arrival.row;
  bool    spare = row >= kHomeRows;
  int64_t word  = -1;
  bool    serving = false;
  if (spare) {
    CamEntry entry = read_cam_entry(bench_, bank, row - kHomeRows);
    if (entry.state == HF_BISR_REMAP_STATE_VALID) {
      word    = int64_t(word_index(bank, int(entry.row)));
      serving = true;
    }
  } else {
    remap_.refresh(bank);
    word    = int64_t(word_index(bank, row));
    serving = !remap_.mapped(bank, row);
  }
  if (word >= 0 && bench_.model.pending(uint32_t(word))) return Outcome::Wait;

  if (serving) {
    WordState state  = bench_.model.word(uint32_t(word));
    Code72    stored = bench_.cells.peek(bank, row);
    Code72    hard;
    if (const auto* faults = bench_.cells.faults().find(bank, row)) {
      for (const auto& fault : *faults) hard.set_bit(fault.bit, true);
    }
    int bad = popcount(either(differ(stored, hsiao::encode(state.data)), hard));
    for (uint64_t other : state.alternatives) {
      bad = std::min(bad, popcount(either(differ(stored, hsiao::encode(other)), hard)));
    }
    // an element or a repair has the row, look again later
    if (bad > 2) return Outcome::Wait;
    int after = popcount(either(either(differ(stored, hsiao::encode(state.data)), hard),
                                bit_mask(arrival.bit)));
    if (state.alternatives.empty() && after > 2) return Outcome::Skipped;
    if (!state.alternatives.empty() && bad + 1 > 2) return Outcome::Skipped;
  }

  if (arrival.hard) {
    CellFault fault;
    fault.kind  = FaultKind::StuckAt;
    fault.bit   = arrival.bit;
    fault.value = arrival.value;
    bench_.cells.inject(bank, row, fault);
    if (!spare) bench_.model.note_cells_changed(bank, row);
    else if (word >= 0) bench_.model.touch(uint32_t(word));
  } else {
    bench_.cells.flip(bank, row, arrival.bit);
    if (!spare) bench_.model.note_flip(bank, row, arrival.bit);
    else if (word >= 0) bench_.model.note_soft_errors(uint32_t(word), 1);
  }
  return Outcome::Applied;
}

void Campaign::drain_log() {
  if (!built_.log) return;
  uint32_t level = bench_.apb_read(reg::kErrlogStatus) & HF_BISR_ERRLOG_STATUS_LEVEL_MASK;
  for (uint32_t count = 0; count < level; ++count) {
    uint32_t first = bench_.apb_read(reg::kErrlogData0);
    bench_.apb_read(reg::kErrlogData1);
    ++tally_.log_kinds[(first & HF_BISR_ERRLOG_KIND_MASK) >> HF_BISR_ERRLOG_KIND_SHIFT];
  }
}

// ============================================================================
// Exposure
// ============================================================================

void Campaign::expose(int64_t cycles) {
  std::vector<Arrival> arrivals = draw_arrivals(bench_.seed, kSoftRate, false, cycles);
  std::vector<Arrival> hard     = draw_arrivals(bench_.seed, config_.hard_rate, true, cycles);
  arrivals.insert(arrivals.end(), hard.begin(), hard.end());
  std::stable_sort(arrivals.begin(), arrivals.end(),
                   [](const Arrival& left, const Arrival& right) { return left.offset < right.offset; });

  int64_t start      = bench_.cycle;
  size_t  next       = 0;
  int64_t waiting    = 0;
  int64_t next_drain = start + 4096;
  while (bench_.cycle - start < cycles) {
    traffic_step();
    while (next < arrivals.size() && arrivals[next].offset <= bench_.cycle - start) {
      const Arrival& arrival = arrivals[next];
      Outcome outcome = apply(arrival);
      if (outcome == Outcome::Wait && ++waiting < 400) break;
      bool in_spare = arrival.row >= kHomeRows;
      if (outcome == Outcome::Applied) {
        (arrival.hard ? tally_.hard_applied : tally_.soft_applied)++;
        if (in_spare) (arrival.hard ? tally_.hard_in_spares : tally_.soft_in_spares)++;
      } else if (outcome == Outcome::Skipped) {
        (arrival.hard ? tally_.hard_skipped : tally_.soft_skipped)++;
      } else {
        ++tally_.not_holding;
      }
      waiting = 0;
      ++next;
    }
    if (bench_.cycle >= next_drain) {
      drain_log();
      next_drain = bench_.cycle + 4096;
    }
    bench_.tick();
  }
}

void Campaign::read_whole_memory() {
  for (uint32_t start = 0; start < kWords; start += 256) {
    bench_.submit(bench_.make_read(bench_.address_of(start), 255, 3, BurstIncr,
                                   uint32_t(bench_.random_below(16))));
    while (bench_.axi.reads_pending() > 2) bench_.tick();
  }
  bench_.drain();
}

// ============================================================================
// Results
// ============================================================================

void Campaign::report(int64_t cycles) {
  const std::string& name = config_.name;
  auto optional = [&](const std::string& label, uint32_t address) {
    if (built_.counters[address]) figure(name + "_" + label, bench_.apb_read(address));
    else std::printf("%s: %s not built\n", name.c_str(), label.c_str());
  };

  int valid = 0;
  int retired = 0;
  for (int bank = 0; bank < kBanks; ++bank) {
    for (const auto& entry : read_cam_table(bench_, bank)) {
      if (entry.state == HF_BISR_REMAP_STATE_VALID) ++valid;
      if (entry.state == HF_BISR_REMAP_STATE_RETIRED) ++retired;
    }
  }
  drain_log();
  uint32_t unrepaired = bench_.apb_read(reg::kUnrepairCount);

  std::printf("%s: policy %s, hard rate %g, soft rate %g, one time unit %g cycles, "
              "%lld cycles of exposure\n",
              name.c_str(), config_.policy == HF_BISR_POLICY_UE_ONLY ? "UE_ONLY" : "SPARE_WHILE_LAST",
              config_.hard_rate, kSoftRate, kUnitCycles, static_cast<long long>(cycles));
  std::printf("%s: scrub %s, error log %s, interrupt %s\n", name.c_str(),
              built_.scrub ? "on at interval 16" : "not built", built_.log ? "built" : "not built",
              built_.irq ? "built" : "not built");

  figure(name + "_exposure_cycles", cycles);
  figure(name + "_hard_arrivals", tally_.hard_applied);
  figure(name + "_hard_arrivals_in_spares", tally_.hard_in_spares);
  figure(name + "_hard_arrivals_skipped", tally_.hard_skipped);
  figure(name + "_soft_arrivals", tally_.soft_applied);
  figure(name + "_soft_arrivals_in_spares", tally_.soft_in_spares);
  figure(name + "_soft_arrivals_skipped", tally_.soft_skipped);
  figure(name + "_arrivals_row_busy", tally_.not_holding);
  figure(name + "_silent_wrong_data", tally_.silent);
  figure(name + "_flags_beyond_model", tally_.beyond_model);
  figure(name + "_flagged_read_beats", tally_.flagged_beats);
  figure(name + "_flagged_reads_hard_cell", tally_.flagged_hard);
  figure(name + "_flagged_words", tally_.flagged_words.size());
  figure(name + "_refused_partial_writes", bench_.axi.b_errors);
  figure(name + "_read_beats_checked", bench_.model.checked_beats);
  figure(name + "_host_ce_count", bench_.apb_read(reg::kHostCeCount));
  figure(name + "_host_ue_count", bench_.apb_read(reg::kHostUeCount));
  figure(name + "_march_fail_count", bench_.apb_read(reg::kMarchFailCount));
  figure(name + "_repairs", bench_.apb_read(reg::kRepairCount));
  figure(name + "_spares_valid", valid);
  figure(name + "_spares_retired", retired);
  figure(name + "_unrepaired_count", unrepaired);
  optional("deferred_count", reg::kDeferredCount);
  optional("event_drop_count", reg::kEventDropCount);
  optional("scrub_ce_count", reg::kScrubCeCount);
  optional("scrub_ue_count", reg::kScrubUeCount);
  optional("demand_drop_count", reg::kDemandDropCount);
  if (built_.log) {
    figure(name + "_log_unrepaired_records", uint64_t(tally_.log_kinds[HF_BISR_LOG_UNREPAIRED]));
    figure(name + "_log_deferred_records", uint64_t(tally_.log_kinds[HF_BISR_LOG_DEFERRED]));
    figure(name + "_log_repaired_records", uint64_t(tally_.log_kinds[HF_BISR_LOG_REPAIRED]));
    figure(name + "_log_dropped_records", bench_.apb_read(reg::kErrlogDropCount));
  }
  figure(name + "_irq_cycles", irq_cycles_);

  for (const auto& item : tally_.cases) {
    std::printf("CASE cycle %lld %s\n", static_cast<long long>(item.cycle), item.text.c_str());
  }

  // checks that must hold whatever the arrivals did
  expect(tally_.soft_applied > 0, "no soft arrival was applied");
  expect(bench_.model.checked_beats > kWords, "the model checked fewer reads than the memory holds");
  expect(tally_.silent == 0, std::to_string(tally_.silent) + " responses with silently wrong data");
  expect(tally_.beyond_model == 0,
         std::to_string(tally_.beyond_model) + " flagged responses the fault cells do not explain");
  if (built_.irq && unrepaired > 0) {
    uint32_t status = bench_.apb_read(reg::kIrqStatus);
    expect((status & HF_BISR_IRQ_UNREPAIRED) != 0,
           "UNREPAIRED_COUNT is " + std::to_string(unrepaired) + " but IRQ_STATUS.UNREPAIRED is clear");
    bench_.ticks(2);
    expect(bench_.top->irq_o, "IRQ_STATUS.UNREPAIRED set and enabled, but irq_o low");
  }
}

void Campaign::run() {
  setup();
  fill_memory();

  int64_t cycles = kExposure;
  std::string override_text = bench_.context->commandArgsPlusMatch("campaign_cycles=");
  if (!override_text.empty()) {
    cycles = std::strtoll(override_text.c_str() + std::string("+campaign_cycles=").size(), nullptr, 0);
  }

  bench_.apb_write(reg::kMarchCtrl, (kInterval << HF_BISR_MARCH_CTRL_INTERVAL_SHIFT) | 1u);
  bench_.model.set_strict(false);
  bench_.set_budget(cycles + 600000);
  expose(cycles);

  // quiet down, let repairs finish, then read every word through the model
  bench_.drain();
  bench_.ticks(20000);
  read_whole_memory();
  report(cycles);
}

}  // namespace

// ============================================================================
// Test table
// ============================================================================

bool campaign_test(const std::string& name, Bench& bench, int& status) {
  for (const auto& config : kConfigs) {
    if (name != config.name) continue;
    Campaign campaign(bench, config);
    campaign.run();
    status = 0;
    return true;
  }
  return false;
}
