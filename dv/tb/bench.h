// ----------------------------------------------------------------------------
// bench.h : cycle harness around the verilated top
// ----------------------------------------------------------------------------

#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <stdexcept>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../../sw/hf_bisr_regs.h"
#include "Vhf_bisr.h"
#include "apb_master.h"
#include "axi_master.h"
#include "ref_model.h"
#include "sram_cells.h"
#include "verilated.h"

// ============================================================================
// Register map
// ============================================================================

namespace reg {
constexpr uint32_t kId              = HF_BISR_ID;
constexpr uint32_t kVersion         = HF_BISR_VERSION;
constexpr uint32_t kEccCtrl         = HF_BISR_ECC_CTRL;
constexpr uint32_t kStatus          = HF_BISR_STATUS;
constexpr uint32_t kHostCeCount     = HF_BISR_HOST_CE_COUNT;
constexpr uint32_t kHostUeCount     = HF_BISR_HOST_UE_COUNT;
constexpr uint32_t kInitCtrl        = HF_BISR_INIT_CTRL;
constexpr uint32_t kRepairCtrl      = HF_BISR_REPAIR_CTRL;
constexpr uint32_t kMarchCtrl       = HF_BISR_MARCH_CTRL;
constexpr uint32_t kMarchStatus     = HF_BISR_MARCH_STATUS;
constexpr uint32_t kRemapIndex      = HF_BISR_REMAP_INDEX;
constexpr uint32_t kRemapEntry      = HF_BISR_REMAP_ENTRY;
constexpr uint32_t kRemapChanges    = HF_BISR_REMAP_CHANGES;
constexpr uint32_t kRemapAlloc      = HF_BISR_REMAP_ALLOC;
constexpr uint32_t kRepairCount     = HF_BISR_REPAIR_COUNT;
constexpr uint32_t kUnrepairCount   = HF_BISR_UNREPAIRED_COUNT;
constexpr uint32_t kMarchFailCount  = HF_BISR_MARCH_FAIL_COUNT;
constexpr uint32_t kDiagLast        = HF_BISR_DIAG_LAST;
constexpr uint32_t kScrubCtrl       = HF_BISR_SCRUB_CTRL;
constexpr uint32_t kScrubStatus     = HF_BISR_SCRUB_STATUS;
constexpr uint32_t kScrubCeCount    = HF_BISR_SCRUB_CE_COUNT;
constexpr uint32_t kScrubUeCount    = HF_BISR_SCRUB_UE_COUNT;
constexpr uint32_t kDemandDropCount = HF_BISR_DEMAND_DROP_COUNT;
constexpr uint32_t kEventDropCount  = HF_BISR_EVENT_DROP_COUNT;
constexpr uint32_t kDeferredCount   = HF_BISR_DEFERRED_COUNT;
constexpr uint32_t kIrqStatus       = HF_BISR_IRQ_STATUS;
constexpr uint32_t kIrqEnable       = HF_BISR_IRQ_ENABLE;
constexpr uint32_t kErrlogStatus    = HF_BISR_ERRLOG_STATUS;
constexpr uint32_t kErrlogDropCount = HF_BISR_ERRLOG_DROP_COUNT;
constexpr uint32_t kErrlogData0     = HF_BISR_ERRLOG_DATA0;
constexpr uint32_t kErrlogData1     = HF_BISR_ERRLOG_DATA1;

constexpr uint32_t kIdValue         = HF_BISR_ID_VALUE;
constexpr uint32_t kVersionValue    = HF_BISR_VERSION_VALUE;
constexpr uint32_t kMarchCtrlReset  = 0x00010001;
constexpr uint32_t kRepairCtrlReset = HF_BISR_POLICY_SPARE_WHILE_LAST;
constexpr uint32_t kScrubCtrlReset  = HF_BISR_SCRUB_CTRL_RESET;
constexpr uint32_t kIrqEnableReset  = HF_BISR_IRQ_ENABLE_RESET;
}  // namespace reg

// ============================================================================
// Repair bound
// ============================================================================

// Target of the specification, the sum of the terms of its budget, and the
// cost of each pair and each repair of the bank pending ahead of a word. A
// bound with these costs added is the design's worst case, past the target.
namespace repair_bound {
constexpr int64_t kBase       = 256;
constexpr int64_t kDerived    = 224;
constexpr int64_t kPairCost   = 67;
constexpr int64_t kRepairCost = 164;
}  // namespace repair_bound

// ============================================================================
// Random traffic
// ============================================================================

struct TrafficMix {
  int write_pct       = 50;
  int max_beats       = 16;
  int long_pct        = 0;   // chance of up to 256 beats
  int narrow_pct      = 0;
  int wrap_pct        = 0;
  int unaligned_pct   = 0;
  int partial_pct     = 0;   // chance a full-size write beat has partial strobes
  int unsupported_pct = 0;
  int lock_pct        = 0;
  int early_last_pct  = 0;
  int ids             = 16;
  std::vector<uint32_t> hot_words;  // word indices to pick from, all when empty
};

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(int argc, char** argv, uint64_t seed);
  ~Bench();

  // clocking
  void tick();
  void ticks(int64_t count);
  void set_budget(int64_t cycles) { budget_ = cycle + cycles; }

  // reset
  void assert_reset();
  void release_reset(bool init_hold = false);
  void check_reset_outputs(const char* where);
  void power_up(bool init_hold = false);
  int64_t wait_init_done(int64_t limit);

  // register access through APB
  ApbMaster::Result apb(bool write, uint32_t address, uint32_t data = 0, uint32_t strb = 0xF);
  uint32_t          apb_read(uint32_t address);
  void              apb_write(uint32_t address, uint32_t data, uint32_t strb = 0xF);
  void              set_detect_only(bool on);
  void              set_march(bool on, uint32_t interval = 256);
  void              set_scrub(bool patrol, bool demand, uint32_t interval = 1024);

  // AXI transactions
  TxnPtr make_read(uint32_t address, uint32_t len = 0, uint32_t size = 3,
                   uint32_t burst = BurstIncr, uint32_t id = 0);
  TxnPtr make_write(uint32_t address, const std::vector<uint64_t>& data,
                    const std::vector<uint8_t>& strb, uint32_t size = 3,
                    uint32_t burst = BurstIncr, uint32_t id = 0);
  TxnPtr random_txn(const TrafficMix& mix);
  void   submit(const TxnPtr& txn) { axi.submit(txn); }
  void   drain(int64_t limit = 200000);
  void   run_traffic(const TrafficMix& mix, uint64_t transactions, size_t window = 12);

  // quiet-state checks
  void     check_counts(const char* where);
  // serving gives the physical row of a word, its home row when empty
  using RowOf = std::function<int(uint32_t word)>;
  void     read_back(const std::vector<uint32_t>& words, const RowOf& serving = nullptr);
  void     check_cells(const std::vector<uint32_t>& words, const RowOf& serving = nullptr);
  uint32_t address_of(uint32_t word) const { return word << 3; }

  uint64_t random() { return rng(); }
  uint64_t random_below(uint64_t limit) { return limit == 0 ? 0 : rng() % limit; }

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vhf_bisr>         top;
  std::mt19937_64                   rng;
  SramCells                         cells;
  RefModel                          model;
  AxiMaster                         axi;
  ApbMaster                         apb_port;

  uint64_t seed;
  bool     verbose       = false;
  int64_t  cycle         = 0;
  bool     in_reset      = true;
  int64_t  release_cycle = 0;

  // called every cycle after the outputs settle, before the clock edge
  std::function<void(Bench&)> monitor;

  // IRQ_ENABLE as last written on the port, and the cycles irq_o was high
  uint32_t irq_enable      = reg::kIrqEnableReset;
  uint64_t irq_high_cycles = 0;

 private:
  void follow_irq_enable();

  int64_t  budget_            = 1000000;
  uint32_t irq_enable_before_ = reg::kIrqEnableReset;
};

// ============================================================================
// Test steps shared by the test files
// ============================================================================

[[noreturn]] inline void fail(const std::string& reason) { throw std::runtime_error(reason); }

inline void expect(bool condition, const std::string& reason) {
  if (!condition) fail(reason);
}

inline void metric(const std::string& name, double value) {
  std::printf("METRIC %s %.4g\n", name.c_str(), value);
}

// Ticks until the condition holds, with a step run every cycle, and gives
// the cycles it took
inline int64_t wait_for(Bench& bench, const std::function<bool()>& done, int64_t limit,
                        const std::string& what, const std::function<void()>& step = nullptr) {
  int64_t start = bench.cycle;
  while (!done()) {
    expect(bench.cycle - start <= limit, what + " not seen within " + std::to_string(limit) + " cycles");
    if (step) step();
    bench.tick();
  }
  return bench.cycle - start;
}

inline void expect_count(Bench& bench, uint32_t address, uint32_t value, const std::string& name) {
  uint32_t seen = bench.apb_read(address);
  expect(seen == value, name + " reads " + std::to_string(seen) + ", expected " + std::to_string(value));
}

inline uint32_t word_index(int bank, int row) {
  return uint32_t(row) * kBanks + uint32_t(bank);
}

// REMAP_ALLOC request of a word, and its BUSY bit
inline uint32_t remap_alloc_value(uint32_t word, bool multi) {
  return (uint32_t(RefModel::row_of(word)) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
         (uint32_t(RefModel::bank_of(word)) << HF_BISR_REMAP_ALLOC_BANK_SHIFT) |
         (multi ? HF_BISR_REMAP_ALLOC_MULTI_MASK : 0u);
}

inline bool alloc_busy(Bench& bench) {
  return (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) != 0;
}

// one remap entry and the bank's pointers, through REMAP_INDEX
struct CamEntry {
  int      index = 0;
  uint32_t row   = 0;
  uint32_t state = 0;
  bool     multi = false;
  bool     cancellable = false;
  int      rc2f  = 0;
  int      rc1f  = 0;
};

inline CamEntry read_cam_entry(Bench& bench, int bank, int index) {
  bench.apb_write(reg::kRemapIndex,
                  uint32_t(bank) | (uint32_t(index) << HF_BISR_REMAP_INDEX_ENTRY_SHIFT));
  uint32_t value = bench.apb_read(reg::kRemapEntry);
  CamEntry entry;
  entry.index = index;
  entry.row   = (value & HF_BISR_REMAP_ENTRY_ROW_MASK) >> HF_BISR_REMAP_ENTRY_ROW_SHIFT;
  entry.state = (value & HF_BISR_REMAP_ENTRY_STATE_MASK) >> HF_BISR_REMAP_ENTRY_STATE_SHIFT;
  entry.multi = (value & HF_BISR_REMAP_ENTRY_MULTI_MASK) != 0;
  entry.cancellable = (value & HF_BISR_REMAP_ENTRY_CANCEL_MASK) != 0;
  entry.rc2f  = int(int8_t((value & HF_BISR_REMAP_ENTRY_RC2F_MASK) >> HF_BISR_REMAP_ENTRY_RC2F_SHIFT));
  entry.rc1f  = int(int8_t((value & HF_BISR_REMAP_ENTRY_RC1F_MASK) >> HF_BISR_REMAP_ENTRY_RC1F_SHIFT));
  return entry;
}

inline std::vector<CamEntry> read_cam_table(Bench& bench, int bank) {
  std::vector<CamEntry> table;
  for (int index = 0; index < 64; ++index) table.push_back(read_cam_entry(bench, bank, index));
  return table;
}

// The valid entry that maps the word, or -1
inline int mapped_entry_of(Bench& bench, uint32_t word) {
  for (const auto& entry : read_cam_table(bench, RefModel::bank_of(word))) {
    if (entry.state == HF_BISR_REMAP_STATE_VALID && entry.row == uint32_t(RefModel::row_of(word))) {
      return entry.index;
    }
  }
  return -1;
}

// One test of a test file's table, and the lookup that runs it by name
struct NamedCase {
  const char* name;
  int64_t     budget;
  void (*body)(Bench&);
};

template <size_t N>
bool run_named_case(const NamedCase (&cases)[N], const std::string& name, Bench& bench,
                    int& status) {
  for (const auto& test : cases) {
    if (name != test.name) continue;
    bench.set_budget(test.budget);
    test.body(bench);
    status = 0;
    return true;
  }
  return false;
}

// Keeps up to 24 reads and 24 writes outstanding for a warm-up and then a
// measured window, and returns the R and W beats per cycle of the window.
struct BeatRates {
  double read  = 0.0;
  double write = 0.0;
};

inline BeatRates measure_beat_rates(Bench& bench, const TrafficMix& reads, const TrafficMix& writes,
                                    bool send_reads, bool send_writes, int64_t warm,
                                    int64_t window) {
  auto keep_busy = [&]() {
    while (send_reads && bench.axi.reads_pending() < 24) bench.submit(bench.random_txn(reads));
    while (send_writes && bench.axi.writes_pending() < 24) bench.submit(bench.random_txn(writes));
  };
  for (int64_t step = 0; step < warm; ++step) {
    keep_busy();
    bench.tick();
  }
  uint64_t read_beats  = bench.axi.r_beats;
  uint64_t write_beats = bench.axi.w_beats;
  for (int64_t step = 0; step < window; ++step) {
    keep_busy();
    bench.tick();
  }
  BeatRates rates;
  rates.read  = double(bench.axi.r_beats - read_beats) / double(window);
  rates.write = double(bench.axi.w_beats - write_beats) / double(window);
  bench.drain();
  return rates;
}

// ============================================================================
// Stimulus and checks
// ============================================================================

inline std::string hex32(uint32_t value) { return "0x" + hex64(value).substr(8); }

inline int popcount(const Code72& value) {
  return __builtin_popcountll(value.data) + __builtin_popcount(uint32_t(value.check));
}

// Two distinct code bits, lower first
inline std::pair<int, int> two_bits(Bench& bench) {
  int first  = int(bench.random_below(72));
  int second = (first + 1 + int(bench.random_below(71))) % 72;
  return {std::min(first, second), std::max(first, second)};
}

inline void write_word(Bench& bench, uint32_t word, uint64_t data, uint8_t strb = 0xFF) {
  bench.submit(bench.make_write(bench.address_of(word), {data}, {strb}));
}

inline void stick(Bench& bench, int bank, int row, int bit, bool value) {
  CellFault fault;
  fault.kind  = FaultKind::StuckAt;
  fault.bit   = bit;
  fault.value = value;
  bench.cells.inject(bank, row, fault);
  if (row < kHomeRows) bench.model.note_cells_changed(bank, row);
}

inline void stick(Bench& bench, uint32_t word, int bit, bool value) {
  stick(bench, RefModel::bank_of(word), RefModel::row_of(word), bit, value);
}

inline void stick_opposite(Bench& bench, uint32_t word, int bit) {
  stick(bench, word, bit, !bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word)).bit(bit));
}

inline void flip(Bench& bench, uint32_t word, int bit) {
  bench.cells.flip(RefModel::bank_of(word), RefModel::row_of(word), bit);
  bench.model.note_flip(RefModel::bank_of(word), RefModel::row_of(word), bit);
}

inline void expect_register(Bench& bench, uint32_t address, uint32_t value, const std::string& name) {
  auto result = bench.apb(false, address);
  expect(!result.slverr, name + " read gave PSLVERR");
  expect(result.waits == 0, name + " read had wait states");
  expect(result.data == value, name + " read " + hex32(result.data) + ", expected " + hex32(value));
}

struct DiagLast {
  int bank  = 0;
  int row   = 0;
  int count = 0;
  int klass = 0;
};

inline DiagLast decode_diag_last(uint32_t raw) {
  DiagLast last;
  last.bank  = int((raw & HF_BISR_DIAG_LAST_BANK_MASK) >> HF_BISR_DIAG_LAST_BANK_SHIFT);
  last.row   = int((raw & HF_BISR_DIAG_LAST_ROW_MASK) >> HF_BISR_DIAG_LAST_ROW_SHIFT);
  last.count = int((raw & HF_BISR_DIAG_LAST_COUNT_MASK) >> HF_BISR_DIAG_LAST_COUNT_SHIFT);
  last.klass = int((raw & HF_BISR_DIAG_LAST_CLASS_MASK) >> HF_BISR_DIAG_LAST_CLASS_SHIFT);
  return last;
}

// Keeps ten host reads and ten host writes outstanding to random words of a
// bank other than those to avoid, and notes every word written. One write in
// four is partial when partial is set.
inline void keep_bank_busy(Bench& bench, int bank, const std::set<uint32_t>& avoid, std::set<uint32_t>& written,
                           bool partial) {
  while (bench.axi.reads_pending() < 10) {
    uint32_t word = word_index(bank, int(bench.random_below(kHomeRows)));
    if (!avoid.count(word)) bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 9));
  }
  while (bench.axi.writes_pending() < 10) {
    uint32_t word = word_index(bank, int(bench.random_below(kHomeRows)));
    if (avoid.count(word)) continue;
    if (partial) {
      write_word(bench, word, bench.random(), bench.random_below(4) ? 0xFF : uint8_t(0x0F));
    } else {
      write_word(bench, word, bench.random());
    }
    written.insert(word);
  }
}

// ============================================================================
// Array log
// ============================================================================

struct Access {
  int64_t cycle = 0;
  int     bank  = 0;
  int     row   = 0;
  bool    write = false;
  Code72  value;
};

// A raw pattern of the spare test, check bits included.
inline bool is_pattern(const Code72& value) {
  const uint64_t patterns[] = {0, ~0ULL, 0x5555555555555555ULL, 0xAAAAAAAAAAAAAAAAULL};
  for (uint64_t pattern : patterns) {
    if (value.data == pattern && value.check == uint8_t(pattern)) return true;
  }
  return false;
}

// Every array access of the design with its cycle.
class ArrayLog {
 public:
  // A log of home-row reads only keeps the patrol's reads apart when the
  // March is off and no host traffic runs.
  explicit ArrayLog(Bench& bench, bool home_reads_only = false)
      : bench_(bench), previous_(bench.cells.observer) {
    bench.cells.observer = [this, home_reads_only](int bank, int row, bool write, const Code72& value) {
      if (previous_) previous_(bank, row, write, value);
      if (home_reads_only && (write || row >= kHomeRows)) return;
      accesses.push_back({bench_.cycle, bank, row, write, value});
    };
  }
  ~ArrayLog() { bench_.cells.observer = previous_; }
  ArrayLog(const ArrayLog&)            = delete;
  ArrayLog& operator=(const ArrayLog&) = delete;

  std::vector<Access> of_row(int bank, int row, size_t from = 0, int kind = -1) const {
    std::vector<Access> result;
    for (size_t index = from; index < accesses.size(); ++index) {
      const Access& access = accesses[index];
      if (access.bank != bank || access.row != row) continue;
      if (kind >= 0 && access.write != (kind == 1)) continue;
      result.push_back(access);
    }
    return result;
  }
  std::vector<Access> of_word(uint32_t word, size_t from = 0, int kind = -1) const {
    return of_row(RefModel::bank_of(word), RefModel::row_of(word), from, kind);
  }
  std::vector<Access> reads(uint32_t word, size_t from = 0) const { return of_word(word, from, 0); }
  std::vector<Access> writes(uint32_t word, size_t from = 0) const { return of_word(word, from, 1); }

  // First spare write of the bank from position on whose data is one of the
  // values. Raw test patterns are passed over, because the pattern of all
  // zeros is also the code word of data 0.
  const Access* spare_write(int bank, const std::set<uint64_t>& values, size_t from = 0) const {
    for (size_t index = from; index < accesses.size(); ++index) {
      const Access& access = accesses[index];
      if (access.bank != bank || !access.write || access.row < kHomeRows || is_pattern(access.value)) continue;
      Decoded read = hsiao::decode(access.value);
      if (read.klass != EccClass::Uncorrectable && values.count(read.data)) return &access;
    }
    return nullptr;
  }

  size_t mark() const { return accesses.size(); }

  // Position of the first access later than the cycle
  size_t after(int64_t cycle) const {
    size_t index = accesses.size();
    while (index > 0 && accesses[index - 1].cycle > cycle) --index;
    return index;
  }

  // Cycle of the word's first read from position on, -1 for none
  int64_t first_read(uint32_t word, size_t from = 0) const {
    for (const Access& access : of_word(word, from, 0)) return access.cycle;
    return -1;
  }

  std::vector<Access> accesses;

 private:
  Bench&                                             bench_;
  std::function<void(int, int, bool, const Code72&)> previous_;
};

// Runs a step in every cycle, including the cycles of APB transfers.
class EveryCycle {
 public:
  EveryCycle(Bench& bench, std::function<void()> step) : bench_(bench), previous_(bench.monitor) {
    auto earlier = previous_;
    bench.monitor = [earlier, step](Bench& state) {
      if (earlier) earlier(state);
      if (!state.in_reset) step();
    };
  }
  ~EveryCycle() { bench_.monitor = previous_; }
  EveryCycle(const EveryCycle&)            = delete;
  EveryCycle& operator=(const EveryCycle&) = delete;

 private:
  Bench&                      bench_;
  std::function<void(Bench&)> previous_;
};

// ============================================================================
// Error log records
// ============================================================================

struct Record {
  uint32_t kind     = 0;
  int      bank     = 0;
  bool     spare    = false;
  int      row      = 0;
  int      bit      = 0;
  uint32_t syndrome = 0;
  int      count    = 0;
  int      entry    = 0;
  uint32_t data0    = 0;
  uint32_t data1    = 0;
};

inline const char* kind_name(uint32_t kind) {
  static const char* names[] = {"none",  "HOST_CE", "HOST_UE", "SCRUB_CE", "SCRUB_UE",  "SCRUB_RECUR",
                                "MARCH", "BOOT",    "REPAIRED", "UNREPAIRED", "DEFERRED"};
  return kind <= 10 ? names[kind] : "bad";
}

inline std::string describe(const Record& record) {
  char text[200];
  std::snprintf(text, sizeof(text), "%s bank %d row %d spare %d bit %d syndrome %02x count %d entry %d",
                kind_name(record.kind), record.bank, record.row, int(record.spare), record.bit,
                record.syndrome, record.count, record.entry);
  return text;
}

inline Record decode_record(uint32_t data0, uint32_t data1) {
  Record record;
  record.data0    = data0;
  record.data1    = data1;
  record.kind     = (data0 & HF_BISR_ERRLOG_KIND_MASK) >> HF_BISR_ERRLOG_KIND_SHIFT;
  record.bank     = int((data0 & HF_BISR_ERRLOG_BANK_MASK) >> HF_BISR_ERRLOG_BANK_SHIFT);
  record.spare    = (data0 & HF_BISR_ERRLOG_SPARE_MASK) != 0;
  record.row      = int((data0 & HF_BISR_ERRLOG_ROW_MASK) >> HF_BISR_ERRLOG_ROW_SHIFT);
  record.bit      = int((data0 & HF_BISR_ERRLOG_BIT_MASK) >> HF_BISR_ERRLOG_BIT_SHIFT);
  record.syndrome = (data1 & HF_BISR_ERRLOG_SYNDROME_MASK) >> HF_BISR_ERRLOG_SYNDROME_SHIFT;
  record.count    = int((data1 & HF_BISR_ERRLOG_COUNT_MASK) >> HF_BISR_ERRLOG_COUNT_SHIFT);
  record.entry    = int((data1 & HF_BISR_ERRLOG_ENTRY_MASK) >> HF_BISR_ERRLOG_ENTRY_SHIFT);
  expect((data0 & 0xF8000000u) == 0 && (data1 & 0xFFC00000u) == 0,
         "log record with bits set outside its fields: 0x" + hex64(data0).substr(8) + " 0x" + hex64(data1).substr(8));
  return record;
}

inline uint32_t log_level(Bench& bench) {
  return bench.apb_read(reg::kErrlogStatus) & HF_BISR_ERRLOG_STATUS_LEVEL_MASK;
}

// Pops every record held. DATA0 is read twice to check that it leaves the
// record in place, and LEVEL must fall by one with each DATA1 read.
inline std::vector<Record> pop_log(Bench& bench) {
  std::vector<Record> records;
  uint32_t level = log_level(bench);
  expect(level <= HF_BISR_ERRLOG_DEPTH, "ERRLOG_STATUS.LEVEL " + std::to_string(level));
  for (int guard = 0; level > 0 && guard < 200; ++guard) {
    uint32_t data0 = bench.apb_read(reg::kErrlogData0);
    uint32_t again = bench.apb_read(reg::kErrlogData0);
    expect(data0 == again, "ERRLOG_DATA0 changed from 0x" + hex64(data0).substr(8) + " to 0x" + hex64(again).substr(8) +
                               " between two reads");
    uint32_t data1 = bench.apb_read(reg::kErrlogData1);
    records.push_back(decode_record(data0, data1));
    expect(records.back().kind >= 1 && records.back().kind <= 10,
           "log record of kind " + std::to_string(records.back().kind));
    uint32_t next = log_level(bench);
    expect(next + 1 == level || next >= level,
           "LEVEL went from " + std::to_string(level) + " to " + std::to_string(next) + " on one pop");
    level = next;
  }
  return records;
}

inline std::vector<Record> records_of(const std::vector<Record>& records, uint32_t kind, int bank = -1,
                               int row = -1) {
  std::vector<Record> result;
  for (const auto& record : records) {
    if (record.kind != kind) continue;
    if (bank >= 0 && (record.bank != bank || record.row != row)) continue;
    result.push_back(record);
  }
  return result;
}

inline std::string listing(const std::vector<Record>& records) {
  std::string text;
  for (const auto& record : records) text += "\n  " + describe(record);
  return text;
}
