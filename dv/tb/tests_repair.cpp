// ----------------------------------------------------------------------------
// tests_repair.cpp : lock, hold, repair and intake bound tests
// ----------------------------------------------------------------------------

#include "tests_repair.h"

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
// Bounds of the interface specification
// ============================================================================

constexpr int64_t kRepairBound   = repair_bound::kBase;  // section 8.1
constexpr int64_t kHoldBound     = 12;   // section 7
constexpr int64_t kLockAge       = 16;   // section 7
constexpr int64_t kIntakeBound   = 42;   // section 8.2
constexpr int64_t kSequenceMax   = 12;   // one open sequence of another source
constexpr int64_t kMarchInterval = 16;
// Spare write of a repair to the copy-back of the next, queued command: the
// migration's close and report (2), dispatch (9), and the chain start (20)
constexpr int64_t kChainAfterRepair = 2 + 9 + 20;
constexpr int     kPathTestAccesses = 11;  // spare test on the repair path

constexpr int64_t kDerivedRepairBound = repair_bound::kDerived;
constexpr int64_t kQueuedPairCost     = repair_bound::kPairCost;
constexpr int64_t kQueuedRepairCost   = repair_bound::kRepairCost;

// An event waits at most one intake bound at the head of its 2-entry queue,
// so a full queue only holds events that entered within two bounds. Held
// beats in such cycles are only covered, since the hold counts every cycle.
constexpr int64_t kQueueWindow = 2 * kIntakeBound;

// Report seen in MARCH_FAIL_COUNT after the fifth read of its element: the
// close two slots later, the intake bound, and 8 cycles for the report
// register, the counter and the APB read, which the specification leaves
// open.
constexpr int64_t kReportBound = 2 + kIntakeBound + 8;

// ============================================================================
// Common steps
// ============================================================================

uint64_t byte_mask(uint8_t strb) {
  uint64_t mask = 0;
  for (int lane = 0; lane < 8; ++lane) {
    if ((strb >> lane) & 1) mask |= 0xFFULL << (8 * lane);
  }
  return mask;
}

uint64_t merge(uint64_t old_data, uint64_t new_data, uint8_t strb) {
  return (old_data & ~byte_mask(strb)) | (new_data & byte_mask(strb));
}

void read_word(Bench& bench, uint32_t word) { bench.submit(bench.make_read(bench.address_of(word))); }

void tick_until(Bench& bench, int64_t cycle) {
  while (bench.cycle < cycle) bench.tick();
}

// Reset with the March held, so that it starts its pass at word 0 when it
// is enabled and reaches word w about 32 w cycles later.
void quiet_start(Bench& bench) {
  bench.power_up();
  bench.ticks(2);
  bench.apb_write(reg::kMarchCtrl, 0);
  bench.wait_init_done(8000);
  bench.set_march(false, kMarchInterval);
}

int64_t element_due(int64_t enabled, uint32_t word) { return enabled + 2 * kMarchInterval * int64_t(word); }

// Registers that this release may not map yet read as -1.
int64_t optional_register(Bench& bench, uint32_t address) {
  auto result = bench.apb(false, address);
  return result.slverr ? -1 : int64_t(result.data);
}

// ============================================================================
// Array access log
// ============================================================================

// Groups of maintenance accesses to one word's rows. A group ends at a gap
// of more than 5 cycles or at a host access, which cannot pass under a lock.
struct Sequence {
  int64_t start  = 0;
  int64_t last   = 0;
  int     reads  = 0;
  int     writes = 0;
  std::vector<int64_t> read_cycles;

  bool element() const { return reads >= 5 && writes >= 4; }

  // Last cycle the word is locked. A sequence that ends with a write frees
  // the lock with it. An element closes two slots after its last read, and a
  // repair that writes nothing closes once its read has reached stage C.
  int64_t lock_end() const {
    bool ends_with_write = read_cycles.empty() || read_cycles.back() != last;
    if (ends_with_write) return last;
    return last + (element() ? 2 : 4);
  }
};

// ============================================================================
// Remap table and diagnosis registers
// ============================================================================

// valid entries of a bank by logical row
std::map<uint32_t, int> mapped_rows(Bench& bench, int bank) {
  std::map<uint32_t, int> rows;
  for (int index = 0; index < 64; ++index) {
    CamEntry entry = read_cam_entry(bench, bank, index);
    if (entry.state == HF_BISR_REMAP_STATE_VALID) rows[entry.row] = index;
  }
  return rows;
}


int count_unmapped(Bench& bench, int bank, const std::vector<uint32_t>& words) {
  auto rows  = mapped_rows(bench, bank);
  int  count = 0;
  for (uint32_t word : words) count += rows.count(uint32_t(RefModel::row_of(word))) ? 0 : 1;
  return count;
}

std::string word_name(uint32_t word) {
  return "bank " + std::to_string(RefModel::bank_of(word)) + " row " + std::to_string(RefModel::row_of(word));
}

std::vector<uint32_t> allocate(Bench& bench, int bank, int count, bool multi, int first_row) {
  std::vector<uint32_t> words;
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  uint32_t changes = bench.apb_read(reg::kRemapChanges);
  for (int index = 0; index < count; ++index) {
    uint32_t word = word_index(bank, first_row + 3 * index);
    wait_for(bench, [&]() { return (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
             20000, "REMAP_ALLOC idle");
    bench.apb_write(reg::kRemapAlloc, (uint32_t(first_row + 3 * index) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
                                          (uint32_t(bank) << HF_BISR_REMAP_ALLOC_BANK_SHIFT) |
                                          (multi ? HF_BISR_REMAP_ALLOC_MULTI_MASK : 0u));
    bench.model.touch(word);
    words.push_back(word);
  }
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  wait_for(bench, [&]() { return bench.apb_read(reg::kRemapChanges) >= changes + uint32_t(count); }, 40000,
           std::to_string(count) + " allocations in bank " + std::to_string(bank));
  return words;
}

uint32_t diag_last_value(uint32_t word, int count, int klass) {
  return (uint32_t(RefModel::bank_of(word)) << HF_BISR_DIAG_LAST_BANK_SHIFT) |
         (uint32_t(RefModel::row_of(word)) << HF_BISR_DIAG_LAST_ROW_SHIFT) |
         (uint32_t(count) << HF_BISR_DIAG_LAST_COUNT_SHIFT) | (uint32_t(klass) << HF_BISR_DIAG_LAST_CLASS_SHIFT);
}

// ============================================================================
// Beat timing at the bank
// ============================================================================

// Offsets between the port handshakes and the array access of a beat that
// finds its bank free, taken on a quiet word. A beat is offered to its bank
// from the later of these and the cycle after the previous beat of its
// channel passed, and it passes in the cycle of its array access.
struct Timing {
  int64_t read_offer    = 0;  // AR handshake to the array read
  int64_t read_skew     = 0;  // array read after RVALID minus 4
  int64_t write_offer   = 0;  // later of AW and W to the array write
  int64_t partial_offer = 0;  // later of AW and W to the read of a partial write
};

int64_t write_handshake(const TxnPtr& txn) { return std::max(txn->addr_cycle, txn->events.back()->cycle); }

Timing calibrate(Bench& bench, uint32_t word) {
  int bank = RefModel::bank_of(word);
  int row  = RefModel::row_of(word);
  bench.drain();
  bench.ticks(20);
  ArrayLog log(bench);
  Timing   timing;

  auto find = [&](bool write, int64_t from, const std::function<bool(const Access&)>& match) -> int64_t {
    for (const auto& access : log.accesses) {
      if (access.bank == bank && access.row == row && access.write == write && access.cycle >= from &&
          match(access)) {
        return access.cycle;
      }
    }
    fail("calibration: access of " + word_name(word) + " not found in the array log");
  };

  uint64_t data  = bench.random();
  auto     write = bench.make_write(bench.address_of(word), {data}, {0xFF});
  bench.submit(write);
  bench.drain();
  timing.write_offer = find(true, 0, [&](const Access& access) { return hsiao::decode(access.value).data == data; }) -
                       write_handshake(write);

  auto read = bench.make_read(bench.address_of(word));
  bench.submit(read);
  bench.drain();
  int64_t array_read = find(false, read->addr_cycle, [](const Access&) { return true; });
  timing.read_offer = array_read - read->addr_cycle;
  timing.read_skew  = array_read - (read->first_valid_cycle - 4);

  uint64_t part    = bench.random();
  uint64_t merged  = merge(data, part, 0x0F);
  auto     partial = bench.make_write(bench.address_of(word), {part}, {0x0F});
  bench.submit(partial);
  bench.drain();
  bench.ticks(16);
  int64_t write_back = find(true, 0, [&](const Access& access) { return hsiao::decode(access.value).data == merged; });
  int64_t partial_read = -1;
  for (const auto& access : log.accesses) {
    if (access.bank == bank && access.row == row && !access.write && access.cycle < write_back) {
      partial_read = access.cycle;
    }
  }
  expect(partial_read > read->addr_cycle, "calibration: read of the partial write not found");
  timing.partial_offer = partial_read - write_handshake(partial);

  metric("bank_offer_read_cycles", double(timing.read_offer));
  metric("bank_offer_write_cycles", double(timing.write_offer));
  metric("bank_offer_partial_cycles", double(timing.partial_offer));
  return timing;
}

// ============================================================================
// Back-to-back host traffic on one word
// ============================================================================

struct HostBeat {
  TxnPtr   txn;
  bool     partial    = false;
  uint64_t value      = 0;   // contents of the word after a write
  int64_t  offered    = -1;
  int64_t  accepted   = -1;
  int64_t  write_back = -1;
};

struct HoldReport {
  int64_t     worst     = 0;  // counted as section 7 counts
  int         held      = 0;  // beats that waited on a lock
  int         near_full = 0;  // beats with cycles of a possibly full event queue
  int         unmatched = 0;  // beats whose array access was not found
  std::string worst_text;
  std::vector<Sequence> sequences;
  int64_t     spare_from = -1;
  int         spare_row  = -1;

  void add(const HoldReport& other) {
    if (other.worst > worst) worst_text = other.worst_text;
    worst     = std::max(worst, other.worst);
    held += other.held;
    near_full += other.near_full;
    unmatched += other.unmatched;
  }
};

// Reads, and full and partial writes, to one word without gaps: the read
// and write channels always have a beat for the word waiting. Write data is
// chosen so that the stuck cells of the word agree with it, which keeps the
// host reads clean and the bank's event queue empty.
class WordTraffic {
 public:
  WordTraffic(Bench& bench, uint32_t word, const Timing& timing, uint64_t contents)
      : bench_(bench), word_(word), timing_(timing), contents_(contents) {
    values.insert(contents);
  }

  void agree(int bit, bool value) { stuck_.push_back({bit, value}); }

  void step() {
    if (!running) return;
    while (bench_.axi.reads_pending() < 12) push_read();
    while (bench_.axi.writes_pending() < 10) push_write();
  }

  void push_read() {
    HostBeat beat;
    beat.txn = bench_.make_read(bench_.address_of(word_), 0, 3, BurstIncr, 1);
    bench_.submit(beat.txn);
    reads.push_back(beat);
  }

  void push_write() {
    HostBeat beat;
    uint8_t  strb = 0xFF;
    if (!full_first && int(bench_.random_below(100)) < partial_pct) {
      do strb = uint8_t(bench_.random()); while (strb == 0 || strb == 0xFF);
    }
    uint64_t data = 0;
    if (!pick(strb, data)) {
      strb = 0xFF;
      if (!pick(strb, data)) fail("no write data agrees with the stuck cells");
    }
    full_first   = false;
    contents_    = merge(contents_, data, strb);
    beat.partial = strb != 0xFF;
    beat.value   = contents_;
    beat.txn     = bench_.make_write(bench_.address_of(word_), {data}, {strb}, 3, BurstIncr, 2);
    bench_.submit(beat.txn);
    values.insert(contents_);
    writes.push_back(beat);
  }

  // Finds every beat's pass in the array log and the maintenance sequences
  // on the rows that served the word, and measures the hold of every beat
  // that was offered while a sequence held the word.
  HoldReport analyse(const ArrayLog& log) {
    HoldReport report;
    int bank = RefModel::bank_of(word_);
    int home = RefModel::row_of(word_);
    const Access* moved = log.spare_write(bank, values);
    if (moved) {
      report.spare_row  = moved->row;
      report.spare_from = moved->cycle;
    }
    std::map<int64_t, const Access*> serving;
    for (const auto& access : log.accesses) {
      if (access.bank != bank) continue;
      if (access.row == home || (access.row == report.spare_row && access.cycle >= report.spare_from)) {
        serving[access.cycle] = &access;
      }
    }

    std::set<int64_t> host;
    std::vector<int64_t> host_reads;
    int64_t previous = -1000000;
    for (auto& beat : reads) {
      if (beat.txn->beats_done == 0) continue;
      beat.accepted = beat.txn->first_valid_cycle - 4 + timing_.read_skew;
      beat.offered  = std::max(beat.txn->addr_cycle + timing_.read_offer, previous + 1);
      previous      = beat.accepted;
      auto found    = serving.find(beat.accepted);
      if (found == serving.end() || found->second->write) {
        ++report.unmatched;
        continue;
      }
      host.insert(beat.accepted);
      host_reads.push_back(beat.accepted);
    }
    previous = -1000000;
    for (auto& beat : writes) {
      if (beat.txn->resp_cycle < 0) continue;
      int64_t handshake = write_handshake(beat.txn);
      for (const auto& item : serving) {
        const Access& access = *item.second;
        if (access.write && access.cycle >= handshake && hsiao::decode(access.value).data == beat.value &&
            !host.count(access.cycle)) {
          beat.write_back = access.cycle;
          break;
        }
      }
      if (beat.write_back < 0) {
        ++report.unmatched;
        continue;
      }
      if (beat.partial) {
        auto found = serving.lower_bound(beat.write_back);
        while (found != serving.begin()) {
          --found;
          if (!found->second->write) {
            beat.accepted = found->first;
            break;
          }
        }
        if (beat.accepted < 0) {
          ++report.unmatched;
          continue;
        }
        host.insert(beat.accepted);
        host_reads.push_back(beat.accepted);
      } else {
        beat.accepted = beat.write_back;
      }
      host.insert(beat.write_back);
      beat.offered = std::max(handshake + (beat.partial ? timing_.partial_offer : timing_.write_offer), previous + 1);
      previous     = beat.accepted;
    }

    // maintenance sequences
    Sequence current;
    bool     open = false;
    for (const auto& item : serving) {
      const Access& access = *item.second;
      if (host.count(access.cycle)) continue;
      bool split = !open || access.cycle - current.last > 5;
      if (open && !split) {
        auto between = host.upper_bound(current.last);
        split = between != host.end() && *between < access.cycle;
      }
      if (split) {
        if (open) report.sequences.push_back(current);
        current = Sequence{};
        current.start = access.cycle;
        open = true;
      }
      current.last = access.cycle;
      if (access.write) {
        ++current.writes;
      } else {
        ++current.reads;
        current.read_cycles.push_back(access.cycle);
      }
    }
    if (open) report.sequences.push_back(current);

    // host read events of the bank, from the codewords the reads found
    std::vector<int64_t> events;
    for (int64_t cycle : host_reads) {
      if (hsiao::syndrome(serving[cycle]->value) != 0) events.push_back(cycle);
    }
    std::sort(events.begin(), events.end());
    auto possibly_full = [&](int64_t cycle) {
      auto low  = std::upper_bound(events.begin(), events.end(), cycle - kQueueWindow);
      auto high = std::upper_bound(events.begin(), events.end(), cycle);
      return high - low >= 2;
    };

    auto measure = [&](const HostBeat& beat, const char* kind) {
      if (beat.accepted < 0) return;
      for (const auto& sequence : report.sequences) {
        if (sequence.start > beat.accepted - 1 || sequence.lock_end() < beat.offered) continue;
        int64_t first_wait = std::max(beat.offered, sequence.start);
        if (beat.offered <= sequence.start) bench_.model.cover.hit("lock_over_offered_beat");
        int64_t hold       = beat.accepted - first_wait;
        bool    near_full  = false;
        for (int64_t cycle = first_wait; cycle < beat.accepted; ++cycle) near_full = near_full || possibly_full(cycle);
        ++report.held;
        if (near_full) {
          ++report.near_full;
          bench_.model.cover.hit("hold_event_queue_full");
        }
        if (hold > report.worst) {
          report.worst      = hold;
          report.worst_text = std::string(kind) + " offered at " + std::to_string(beat.offered) +
                              ", sequence from " + std::to_string(sequence.start) + " to " +
                              std::to_string(sequence.last) + ", passed at " + std::to_string(beat.accepted);
        }
        return;
      }
    };
    for (const auto& beat : reads) measure(beat, "read");
    for (const auto& beat : writes) measure(beat, beat.partial ? "partial write" : "full write");
    return report;
  }

  bool                  running     = true;
  bool                  full_first  = false;
  int                   partial_pct = 40;
  std::vector<HostBeat> reads;
  std::vector<HostBeat> writes;
  std::set<uint64_t>    values;

 private:
  bool pick(uint8_t strb, uint64_t& data) {
    for (int attempt = 0; attempt < 256; ++attempt) {
      data = bench_.random();
      Code72 code = hsiao::encode(merge(contents_, data, strb));
      bool   fits = true;
      for (const auto& cell : stuck_) fits = fits && code.bit(cell.first) == cell.second;
      if (fits) return true;
    }
    return false;
  }

  Bench&       bench_;
  uint32_t     word_;
  Timing       timing_;
  uint64_t     contents_;
  std::vector<std::pair<int, bool>> stuck_;
};

void check_hold(const HoldReport& report, const std::string& where) {
  expect(report.unmatched == 0, where + ": " + std::to_string(report.unmatched) +
                                    " host beats not found in the array log, the hold cannot be measured");
  if (report.near_full > 0) {
    std::printf("NOTE %s: %d held beats overlap cycles in which the event queue may have been full\n",
                where.c_str(), report.near_full);
  }
  expect(report.worst <= kHoldBound, where + ": host held " + std::to_string(report.worst) +
                                         " cycles on a locked word (" + report.worst_text + ")");
}

// ============================================================================
// Repairs under traffic to the word
// ============================================================================

struct RoundResult {
  int64_t    latency = 0;
  HoldReport hold;
};

// A two-fault word is found by a host read (stuck cells opposing its data)
// or by the March (stuck cells agreeing with it), while reads and writes to
// the word run without gaps until it is served from a spare.
RoundResult repair_under_traffic(Bench& bench, uint32_t word, const Timing& timing, int64_t march_due,
                                 const std::string& where) {
  int      bank     = RefModel::bank_of(word);
  int      row      = RefModel::row_of(word);
  bool     by_march = march_due >= 0;
  uint64_t data     = bench.random();
  write_word(bench, word, data);
  bench.drain();
  bench.ticks(8);
  bench.model.touch(word);

  auto   bits  = two_bits(bench);
  Code72 cells = bench.cells.peek(bank, row);
  bool   first = by_march ? cells.bit(bits.first) : !cells.bit(bits.first);
  bool   second = by_march ? cells.bit(bits.second) : !cells.bit(bits.second);
  stick(bench, bank, row, bits.first, first);
  stick(bench, bank, row, bits.second, second);

  if (by_march) tick_until(bench, march_due - 300);
  ArrayLog    log(bench);
  WordTraffic traffic(bench, word, timing, data);
  traffic.agree(bits.first, first);
  traffic.agree(bits.second, second);
  TxnPtr   probe;
  uint64_t errors = bench.axi.r_errors;
  if (!by_march) {
    probe = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 3);
    bench.submit(probe);
    traffic.reads.push_back(HostBeat{probe});
    traffic.full_first = true;
  }

  bool served = false;
  {
    EveryCycle driver(bench, [&]() { traffic.step(); });
    int64_t end = by_march ? march_due + 3000 : bench.cycle + 3000;
    while (!served && bench.cycle < end) {
      bench.tick();
      served = log.spare_write(bank, traffic.values) != nullptr;
    }
    bench.ticks(60);
    traffic.running = false;
    bench.drain();
  }

  RoundResult result;
  result.hold = traffic.analyse(log);
  if (!served) {
    int elements = 0;
    for (const auto& sequence : result.hold.sequences) elements += sequence.element() ? 1 : 0;
    fail(where + ": word not served from a spare within 3000 cycles of traffic to it (" +
         std::to_string(result.hold.sequences.size()) + " maintenance sequences on it, " +
         std::to_string(elements) + " of them elements)");
  }
  int64_t found = -1;
  if (by_march) {
    for (const auto& sequence : result.hold.sequences) {
      if (sequence.element() && sequence.start < result.hold.spare_from) {
        found = sequence.read_cycles[4];
        break;
      }
    }
    expect(found >= 0, where + ": no element seen on the word before its migration");
  } else {
    expect(probe->beats_done > 0 && bench.axi.r_errors > errors && probe->beat_data[0] == 0,
           where + ": the finding read was not flagged");
    found = probe->first_valid_cycle - 4 + timing.read_skew;
  }
  result.latency = result.hold.spare_from - found;
  std::printf("%s: found at %lld, served from spare row %d at %lld, %d reads and %d writes to the word, "
              "%d beats held, worst hold %lld\n",
              where.c_str(), static_cast<long long>(found), result.hold.spare_row,
              static_cast<long long>(result.hold.spare_from), int(traffic.reads.size()),
              int(traffic.writes.size()), result.hold.held, static_cast<long long>(result.hold.worst));
  expect(result.latency <= kRepairBound, where + ": two-fault word served from a spare " +
                                             std::to_string(result.latency) + " cycles after it was found");
  check_hold(result.hold, where);
  expect(mapped_entry_of(bench, word) >= 0, where + ": word has no valid remap entry after its repair");
  bench.read_back({word});
  return result;
}

// Phases: the CAM full of single-fault entries, the first free spare with
// stuck cells from reset, and the CAM full with the victim's spare failing
// its test once freed. Cell faults outlive the resets between phases, so
// each phase's March word comes earlier in the pass than the last one's.
void test_repair_word_traffic(Bench& bench) {
  const char* names[] = {"cam_full", "spare_faulty", "freed_spare_faulty"};
  const int   banks[] = {2, 5, 6};
  int64_t     worst_latency = 0;
  HoldReport  holds;
  for (int phase = 0; phase < 3; ++phase) {
    int bank = banks[phase];
    if (phase == 1) {
      stick(bench, bank, kHomeRows, 3, true);
      stick(bench, bank, kHomeRows, 40, false);
    }
    quiet_start(bench);
    std::vector<uint32_t> singles;
    if (phase != 1) singles = allocate(bench, bank, 64, false, 1000);
    if (phase == 2) {
      Code72 spare = bench.cells.peek(bank, kHomeRows);
      stick(bench, bank, kHomeRows, 17, spare.bit(17));
    }
    Timing   timing  = calibrate(bench, word_index(bank, 3000));
    uint32_t repairs = bench.apb_read(reg::kRepairCount);

    std::string name = names[phase];
    auto read_found  = repair_under_traffic(bench, word_index(bank, 200 + 10 * phase), timing, -1, name + " read");
    int64_t enabled  = bench.cycle;
    bench.set_march(true, kMarchInterval);
    uint32_t march_word = word_index(bank, 30 - 12 * phase);
    auto march_found = repair_under_traffic(bench, march_word, timing, element_due(enabled, march_word),
                                            name + " March");
    bench.set_march(false, kMarchInterval);

    worst_latency = std::max({worst_latency, read_found.latency, march_found.latency});
    holds.add(read_found.hold);
    holds.add(march_found.hold);
    expect_register(bench, reg::kRepairCount, repairs + 2, name + ": REPAIR_COUNT");
    expect_register(bench, reg::kUnrepairCount, 0, name + ": UNREPAIRED_COUNT");
    if (phase != 0) {
      CamEntry first = read_cam_entry(bench, bank, 0);
      expect(first.state == HF_BISR_REMAP_STATE_RETIRED, name + ": faulty spare 0 not retired");
      if (phase == 2) bench.model.cover.hit("freed_spare_retired");
    }
    if (!singles.empty()) {
      int cancelled = count_unmapped(bench, bank, singles);
      int expected = phase == 2 ? 3 : 2;
      expect(cancelled == expected, name + ": " + std::to_string(cancelled) + " single-fault entries cancelled, " +
                                        "expected " + std::to_string(expected));
      bench.read_back(singles);
    }
  }
  metric("repair_word_traffic_latency_cycles", double(worst_latency));
  metric("repair_word_traffic_hold_cycles", double(holds.worst));
  metric("repair_word_traffic_held_beats", double(holds.held));
}

// ============================================================================
// March elements under traffic to the word
// ============================================================================

// A fault-free word and a word with one stuck cell, each reached by the
// March while reads and writes to it run without gaps. The elements must
// take the lock, and the single-fault word is repaired while a free entry
// is left and left to ECC when the CAM is full.
void test_march_word_traffic(Bench& bench) {
  const char* names[] = {"cam_full", "spare_faulty"};
  const int   banks[] = {3, 4};
  HoldReport  holds;
  int64_t     worst_gap = 0;
  for (int phase = 0; phase < 2; ++phase) {
    int bank = banks[phase];
    if (phase == 1) {
      stick(bench, bank, kPhysRows - 1, 5, true);
      stick(bench, bank, kPhysRows - 1, 60, false);
    }
    quiet_start(bench);
    if (phase == 0) allocate(bench, bank, 64, false, 1500);
    Timing   timing  = calibrate(bench, word_index(bank, 3100));
    uint32_t repairs = bench.apb_read(reg::kRepairCount);

    const uint32_t words[] = {word_index(bank, 8 - 6 * phase), word_index(bank, 16 - 10 * phase)};
    std::vector<uint64_t> contents;
    for (uint32_t word : words) {
      contents.push_back(bench.random());
      write_word(bench, word, contents.back());
      bench.model.touch(word);
    }
    bench.drain();
    int    stuck_bit = int(bench.random_below(72));
    bool   stuck_value = bench.cells.peek(bank, RefModel::row_of(words[1])).bit(stuck_bit);
    stick(bench, bank, RefModel::row_of(words[1]), stuck_bit, stuck_value);

    int64_t enabled = bench.cycle;
    bench.set_march(true, kMarchInterval);
    for (int pick = 0; pick < 2; ++pick) {
      uint32_t    word  = words[pick];
      bool        faulty = pick == 1;
      std::string where = std::string(names[phase]) + (faulty ? " single-fault word" : " fault-free word");
      int64_t     due   = element_due(enabled, word);
      tick_until(bench, due - 250);
      uint32_t    fails_before = bench.apb_read(reg::kMarchFailCount);

      ArrayLog    log(bench);
      WordTraffic traffic(bench, word, timing, contents[size_t(pick)]);
      if (faulty) traffic.agree(stuck_bit, stuck_value);
      {
        EveryCycle driver(bench, [&]() { traffic.step(); });
        tick_until(bench, due + 700);
        traffic.running = false;
        bench.drain();
      }
      HoldReport report = traffic.analyse(log);
      std::vector<int64_t> starts;
      for (const auto& sequence : report.sequences) {
        if (sequence.element()) starts.push_back(sequence.start);
      }
      std::printf("%s: %zu elements under traffic, first at %lld (due about %lld), %d beats held, worst hold %lld\n",
                  where.c_str(), starts.size(), static_cast<long long>(starts.empty() ? -1 : starts[0]),
                  static_cast<long long>(due), report.held, static_cast<long long>(report.worst));
      // The previous word of the pass is in the bank before, with no
      // traffic. An element starts an interval after the one before and
      // may wait for one open sequence and for the lock age.
      uint32_t previous_word = word - 1;
      auto     previous = log.of_row(RefModel::bank_of(previous_word), RefModel::row_of(previous_word));
      expect(starts.size() >= 2, where + ": " + std::to_string(starts.size()) +
                                     " March elements took the word under traffic, expected 2 (" +
                                     std::to_string(previous.size()) + " accesses by the March to the word before)");
      int64_t  previous_start = -1;
      for (const auto& access : previous) {
        if (access.cycle < starts[0] && (previous_start < 0 || access.cycle - previous_start > 12)) {
          previous_start = access.cycle;
        }
      }
      int64_t bound = kMarchInterval + kSequenceMax + kLockAge;
      if (previous_start >= 0) {
        int64_t gap = starts[0] - previous_start;
        worst_gap   = std::max(worst_gap, gap);
        expect(gap <= bound, where + ": element 0 started " + std::to_string(gap) +
                                 " cycles after the element before it, bound " + std::to_string(bound));
      }
      int64_t gap = starts[1] - starts[0];
      worst_gap   = std::max(worst_gap, gap);
      expect(gap <= bound, where + ": element 1 started " + std::to_string(gap) + " cycles after element 0, bound " +
                               std::to_string(bound));
      check_hold(report, where);
      holds.add(report);

      bench.ticks(200);
      uint32_t fails = bench.apb_read(reg::kMarchFailCount) - fails_before;
      if (!faulty) {
        expect(fails == 0, where + ": MARCH_FAIL_COUNT rose by " + std::to_string(fails));
      } else {
        uint32_t low = phase == 0 ? 2 : 1;
        expect(fails >= low && fails <= 2, where + ": MARCH_FAIL_COUNT rose by " + std::to_string(fails) +
                                               ", expected " + (low == 2 ? "2" : "1 or 2"));
        expect_register(bench, reg::kDiagLast, diag_last_value(word, 1, 1), where + ": DIAG_LAST");
        int entry = mapped_entry_of(bench, word);
        if (phase == 0) {
          expect(entry < 0, where + ": single-fault word mapped although the CAM was full");
        } else {
          expect(entry == 62, where + ": single-fault word in entry " + std::to_string(entry) +
                                  ", expected 62 past the retired entry 63");
        }
      }
      bench.read_back({word});
    }
    bench.set_march(false, kMarchInterval);
    expect_register(bench, reg::kRepairCount, repairs + (phase == 0 ? 0 : 1), std::string(names[phase]) +
                                                                                 ": REPAIR_COUNT");
    expect_register(bench, reg::kUnrepairCount, 0, std::string(names[phase]) + ": UNREPAIRED_COUNT");
    if (phase == 1) {
      CamEntry last = read_cam_entry(bench, bank, 63);
      expect(last.state == HF_BISR_REMAP_STATE_RETIRED, "faulty spare 63 not retired");
    }
  }
  metric("march_word_traffic_hold_cycles", double(holds.worst));
  metric("march_word_traffic_held_beats", double(holds.held));
  metric("march_word_traffic_element_gap_cycles", double(worst_gap));
}

// ============================================================================
// Diagnosis intake under a flood of uncorrectable reads
// ============================================================================

// Words whose every read is uncorrectable: two soft flips, which no element
// can prove, so the diagnostic pair finds nothing and the word stays flagged.
std::vector<uint32_t> soft_ue_words(Bench& bench, const std::vector<int>& banks, int first_row, int per_bank) {
  std::vector<uint32_t> words;
  for (int bank : banks) {
    for (int index = 0; index < per_bank; ++index) {
      uint32_t word = word_index(bank, first_row + 7 * index);
      write_word(bench, word, bench.random());
      words.push_back(word);
    }
  }
  bench.drain();
  bench.ticks(8);
  for (uint32_t word : words) {
    int bank = RefModel::bank_of(word);
    int row  = RefModel::row_of(word);
    int bit  = int(bench.random_below(71));
    bench.cells.flip(bank, row, bit);
    bench.model.note_flip(bank, row, bit);
    bench.cells.flip(bank, row, bit + 1);
    bench.model.note_flip(bank, row, bit + 1);
  }
  return words;
}

// Reads of the flood words, one a cycle, and partial writes to them, which
// fail and leave them as they are: up to two uncorrectable reads a cycle.
class UeFlood {
 public:
  UeFlood(Bench& bench, std::vector<uint32_t> words) : bench_(bench), words_(std::move(words)) {}

  void step() {
    if (!running) return;
    while (bench_.axi.reads_pending() < 12) {
      bench_.submit(bench_.make_read(bench_.address_of(words_[next_++ % words_.size()]), 0, 3, BurstIncr, 4));
      ++reads;
    }
    while (bench_.axi.writes_pending() < 8) {
      uint8_t strb = uint8_t(1u << bench_.random_below(8));
      bench_.submit(bench_.make_write(bench_.address_of(words_[bench_.random_below(words_.size())]),
                                      {bench_.random()}, {strb}, 3, BurstIncr, 5));
      ++writes;
    }
  }

  bool     running = true;
  uint64_t reads   = 0;
  uint64_t writes  = 0;

 private:
  Bench&                bench_;
  std::vector<uint32_t> words_;
  size_t                next_ = 0;
};

// A two-fault word found by a host read, written earlier with known data.
uint32_t prepare_two_fault(Bench& bench, uint32_t word, uint64_t& data) {
  data = bench.random();
  write_word(bench, word, data);
  bench.drain();
  bench.ticks(8);
  auto   bits  = two_bits(bench);
  Code72 cells = bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word));
  stick(bench, RefModel::bank_of(word), RefModel::row_of(word), bits.first, !cells.bit(bits.first));
  stick(bench, RefModel::bank_of(word), RefModel::row_of(word), bits.second, !cells.bit(bits.second));
  bench.model.touch(word);
  return word;
}

// Uncorrectable reads flood banks 6 and 7 while two repairs run one after
// the other in bank 2 and an element reports a failing bit in bank 3. With
// every source taken within 42 cycles (section 8.2), the remap completion
// of the first repair is taken so that the second proceeds, each word is
// served within 256 cycles of its finding read, the report is counted
// within kReportBound of its element's fifth read, and every flood word is
// diagnosed, because its events merge in its bank's queue or go to the
// demand scrub, and are lost only to four uncorrectable demand words.
void test_intake_flood(Bench& bench) {
  quiet_start(bench);
  auto flood_words = soft_ue_words(bench, {6, 7}, 3500, 4);
  uint64_t first_data  = 0;
  uint64_t second_data = 0;
  uint32_t first  = prepare_two_fault(bench, word_index(2, 700), first_data);
  uint32_t second = prepare_two_fault(bench, word_index(2, 760), second_data);
  uint32_t marched = word_index(3, 12);
  uint64_t marched_data = bench.random();
  write_word(bench, marched, marched_data);
  bench.drain();
  int stuck_bit = int(bench.random_below(72));
  stick(bench, 3, 12, stuck_bit, !bench.cells.peek(3, 12).bit(stuck_bit));
  bench.model.touch(marched);
  Timing timing = calibrate(bench, word_index(2, 3000));

  ArrayLog log(bench);
  UeFlood  flood(bench, flood_words);
  EveryCycle driver(bench, [&]() { flood.step(); });
  int64_t enabled = bench.cycle;
  bench.set_march(true, kMarchInterval);
  int64_t due = element_due(enabled, marched);

  // march fail count polled throughout
  uint32_t fails_start = bench.apb_read(reg::kMarchFailCount);
  std::vector<std::pair<int64_t, uint32_t>> fail_counts;
  std::vector<std::pair<int64_t, uint32_t>> diag_lasts;
  auto poll = [&]() {
    fail_counts.push_back({bench.cycle, bench.apb_read(reg::kMarchFailCount)});
    diag_lasts.push_back({bench.cycle, bench.apb_read(reg::kDiagLast)});
  };

  TxnPtr  probe_first;
  TxnPtr  probe_second;
  int64_t served_first  = -1;
  int64_t served_second = -1;
  int64_t end           = std::max<int64_t>(due + 600, bench.cycle + 1500);
  while (bench.cycle < end) {
    poll();
    if (!probe_first && bench.cycle > enabled + 200) {
      probe_first = bench.make_read(bench.address_of(first), 0, 3, BurstIncr, 6);
      bench.submit(probe_first);
    }
    if (served_first < 0) {
      if (const Access* access = log.spare_write(2, {first_data})) served_first = access->cycle;
    }
    if (served_first >= 0 && !probe_second) {
      probe_second = bench.make_read(bench.address_of(second), 0, 3, BurstIncr, 7);
      bench.submit(probe_second);
    }
    if (served_second < 0) {
      if (const Access* access = log.spare_write(2, {second_data})) served_second = access->cycle;
    }
    if (served_second >= 0 && bench.cycle > due + 600) break;
  }
  int64_t flood_end = bench.cycle;
  flood.running = false;
  bench.drain();
  std::printf("flood: %llu reads and %llu partial writes from cycle %lld to %lld\n",
              static_cast<unsigned long long>(flood.reads), static_cast<unsigned long long>(flood.writes),
              static_cast<long long>(enabled), static_cast<long long>(flood_end));

  // repairs in bank 2
  expect(probe_first && probe_first->beats_done > 0, "the first two-fault word was not read");
  int64_t found_first = probe_first->first_valid_cycle - 4 + timing.read_skew;
  expect(served_first >= 0, "first two-fault word in bank 2 not served from a spare during the flood");
  metric("intake_flood_first_repair_cycles", double(served_first - found_first));
  expect(served_first - found_first <= kRepairBound,
         "first two-fault word served " + std::to_string(served_first - found_first) + " cycles after its read");
  expect(probe_second && probe_second->beats_done > 0, "the second two-fault word was not read");
  int64_t found_second = probe_second->first_valid_cycle - 4 + timing.read_skew;
  expect(served_second >= 0, "second repair in bank 2 did not proceed during the flood");
  metric("intake_flood_second_repair_cycles", double(served_second - found_second));
  expect(served_second - found_second <= kRepairBound,
         "second two-fault word served " + std::to_string(served_second - found_second) + " cycles after its read");

  // the report of the element in bank 3
  int64_t fifth_read = -1;
  auto    rows       = log.of_row(3, 12);
  int     reads_seen = 0;
  for (const auto& access : rows) {
    if (!access.write && ++reads_seen == 5) fifth_read = access.cycle;
  }
  expect(fifth_read >= 0, "no element on " + word_name(marched) + " during the flood");
  uint32_t before = fails_start;
  for (const auto& sample : fail_counts) {
    if (sample.first <= fifth_read) before = sample.second;
  }
  int64_t counted = -1;
  for (const auto& sample : fail_counts) {
    if (sample.first > fifth_read && sample.second > before) {
      counted = sample.first;
      break;
    }
  }
  expect(counted >= 0, "element report of " + word_name(marched) + " never counted in MARCH_FAIL_COUNT");
  metric("intake_flood_report_cycles", double(counted - fifth_read));
  bench.model.cover.hit("report_under_flood");
  expect(counted - fifth_read <= kReportBound,
         "element report counted " + std::to_string(counted - fifth_read) + " cycles after the element's fifth read, "
         "bound " + std::to_string(kReportBound));
  bool shown = false;
  for (const auto& sample : diag_lasts) {
    if (sample.first > fifth_read && sample.first <= fifth_read + kReportBound + 4 &&
        sample.second == diag_last_value(marched, 1, 1)) {
      shown = true;
    }
  }
  expect(shown, "DIAG_LAST never showed the report of " + word_name(marched) + " within the bound");

  // every flood word got its diagnostic pair
  for (uint32_t word : flood_words) {
    int elements = 0;
    int writes   = 0;
    for (const auto& access : log.of_row(RefModel::bank_of(word), RefModel::row_of(word))) {
      if (access.write && access.cycle < flood_end) ++writes;
    }
    elements = writes / 4;
    expect(elements >= 2, "flood word " + word_name(word) + " not diagnosed during the flood (" +
                              std::to_string(elements) + " elements)");
  }
  int64_t dropped = optional_register(bench, HF_BISR_EVENT_DROP_COUNT);
  metric("intake_flood_event_drops", double(dropped));
  bench.check_counts("after the flood");
  expect(mapped_entry_of(bench, first) >= 0 && mapped_entry_of(bench, second) >= 0, "repaired words not mapped");
  bench.set_march(false, kMarchInterval);
  bench.read_back({first, second, marched});
}

// ============================================================================
// Many banks reporting while diagnosis is busy
// ============================================================================

// Single stuck cells in consecutive words of every bank, so that the
// elements of several banks report back to back, while uncorrectable reads
// of two banks and diagnostic pairs of two-fault words keep diagnosis busy.
// Under UE_ONLY no single-fault word moves, so both elements of every word
// report a failing bit and every report must reach MARCH_FAIL_COUNT.
void test_march_reports_busy(Bench& bench) {
  quiet_start(bench);
  bench.apb_write(reg::kRepairCtrl, HF_BISR_POLICY_UE_ONLY);
  const uint32_t first_word = 8;
  const uint32_t count      = 24;
  std::vector<uint32_t> singles;
  for (uint32_t word = first_word; word < first_word + count; ++word) {
    write_word(bench, word, bench.random());
    singles.push_back(word);
    bench.model.touch(word);
  }
  bench.drain();
  bench.ticks(8);
  for (uint32_t word : singles) {
    int bank = RefModel::bank_of(word);
    int row  = RefModel::row_of(word);
    int bit  = int(bench.random_below(72));
    stick(bench, bank, row, bit, bench.cells.peek(bank, row).bit(bit));
  }
  std::vector<uint32_t> pairs;
  std::vector<uint64_t> pair_data(4);
  for (int index = 0; index < 4; ++index) {
    pairs.push_back(prepare_two_fault(bench, word_index(index, 2000 + index), pair_data[size_t(index)]));
  }
  auto flood_words = soft_ue_words(bench, {6, 7}, 3600, 2);

  ArrayLog   log(bench);
  UeFlood    flood(bench, flood_words);
  size_t     probed = 0;
  EveryCycle driver(bench, [&]() { flood.step(); });
  uint32_t   fails_start = bench.apb_read(reg::kMarchFailCount);
  int64_t    enabled     = bench.cycle;
  bench.set_march(true, kMarchInterval);
  int64_t last_due = element_due(enabled, first_word + count);
  std::map<uint32_t, int> reported;
  uint32_t previous = fails_start;
  while (bench.cycle < last_due + 800) {
    uint32_t fails = bench.apb_read(reg::kMarchFailCount);
    if (fails != previous) {
      DiagLast last = decode_diag_last(bench.apb_read(reg::kDiagLast));
      ++reported[word_index(last.bank, last.row)];
      previous = fails;
    }
    if (probed < pairs.size() && bench.cycle > element_due(enabled, first_word + 4 * uint32_t(probed))) {
      bench.submit(bench.make_read(bench.address_of(pairs[probed]), 0, 3, BurstIncr, 8));
      ++probed;
    }
  }
  flood.running = false;
  bench.drain();
  bench.ticks(2000);

  // two reports per single-fault word, one merged report per two-fault word's pair
  uint32_t expected = 2 * count + uint32_t(pairs.size());
  uint32_t fails    = bench.apb_read(reg::kMarchFailCount) - fails_start;
  metric("march_reports_busy_reports", double(fails));
  for (uint32_t word : singles) {
    if (!reported.count(word)) std::printf("no DIAG_LAST sample of %s\n", word_name(word).c_str());
  }
  expect(fails == expected, "MARCH_FAIL_COUNT rose by " + std::to_string(fails) + ", expected " +
                                std::to_string(expected) + " element reports");
  int elements = 0;
  for (uint32_t word : singles) {
    int writes = 0;
    for (const auto& access : log.of_row(RefModel::bank_of(word), RefModel::row_of(word))) writes += access.write;
    elements += writes >= 8 ? 2 : writes / 4;
  }
  expect(elements == int(2 * count), std::to_string(elements) + " elements ran on the " + std::to_string(count) +
                                         " single-fault words, expected " + std::to_string(2 * count));
  for (size_t index = 0; index < pairs.size(); ++index) {
    expect(mapped_entry_of(bench, pairs[index]) >= 0, "two-fault word " + word_name(pairs[index]) + " not repaired");
  }
  for (int bank = 0; bank < kBanks; ++bank) {
    std::vector<uint32_t> own;
    for (uint32_t word : singles) {
      if (RefModel::bank_of(word) == bank) own.push_back(word);
    }
    expect(count_unmapped(bench, bank, own) == int(own.size()),
           "a single-fault word of bank " + std::to_string(bank) + " was mapped under UE_ONLY");
  }
  bench.set_march(false, kMarchInterval);
  bench.read_back(singles);
  bench.read_back(pairs);
}

// ============================================================================
// Repairs whose target spare is untested
// ============================================================================

// The CAM is full of single-fault entries, so each multi-fault word cancels
// one and moves into the freed spare, which must be tested first inside
// the repair. Host reads and writes to other rows of the bank saturate it
// throughout, and the victim spare of the second repair fails its test, so
// that repair tests two freed spares. Each word is found by a read once the
// one before is served, and each must be served within 256 cycles.
// Two multi-fault words of a bank with free spares found back to back
// under the same traffic: the second command may arrive before the entry
// the first one moved the pointer onto has been tested.
void back_to_back_free(Bench& bench, const Timing& timing, std::vector<int64_t>& latencies) {
  int bank = 1;
  std::vector<uint32_t> targets = {word_index(bank, 600), word_index(bank, 650)};
  std::vector<uint64_t> data(2);
  for (size_t index = 0; index < 2; ++index) prepare_two_fault(bench, targets[index], data[index]);
  std::set<uint32_t> written;
  std::set<uint32_t> avoid(targets.begin(), targets.end());
  bool saturate = true;
  auto pressure = [&]() {
    if (!saturate) return;
    keep_bank_busy(bench, bank, avoid, written, false);
  };
  ArrayLog   log(bench);
  EveryCycle driver(bench, pressure);
  bench.ticks(100);
  std::vector<TxnPtr> probes;
  for (uint32_t target : targets) {
    probes.push_back(bench.make_read(bench.address_of(target), 0, 3, BurstIncr, 10));
    bench.submit(probes.back());
  }
  for (size_t index = 0; index < 2; ++index) {
    wait_for(bench, [&]() { return log.spare_write(bank, {data[index]}) != nullptr; }, 4000,
             "spare write of back-to-back multi-fault word " + std::to_string(index));
    int64_t served = log.spare_write(bank, {data[index]})->cycle;
    int64_t found  = probes[index]->first_valid_cycle - 4 + timing.read_skew;
    latencies.push_back(served - found);
    std::printf("back-to-back multi-fault word %zu: found at %lld, served at %lld\n", index,
                static_cast<long long>(found), static_cast<long long>(served));
  }
  saturate = false;
  bench.drain();
  for (uint32_t target : targets) expect(mapped_entry_of(bench, target) >= 0, word_name(target) + " not mapped");
  bench.read_back(targets);
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
}

void test_repair_untested_target(Bench& bench) {
  quiet_start(bench);
  std::vector<int64_t> pair_latencies;
  back_to_back_free(bench, calibrate(bench, word_index(1, 3900)), pair_latencies);
  metric("repair_back_to_back_cycles", double(*std::max_element(pair_latencies.begin(), pair_latencies.end())));
  for (size_t index = 0; index < pair_latencies.size(); ++index) {
    expect(pair_latencies[index] <= kRepairBound, "back-to-back multi-fault word " + std::to_string(index) +
                                                      " served " + std::to_string(pair_latencies[index]) +
                                                      " cycles after its read");
  }

  int  bank    = 4;
  auto singles = allocate(bench, bank, 64, false, 1200);
  std::set<uint32_t> avoid(singles.begin(), singles.end());
  std::vector<uint32_t> targets = {word_index(bank, 300), word_index(bank, 400), word_index(bank, 500)};
  std::vector<uint64_t> target_data(targets.size());
  for (size_t index = 0; index < targets.size(); ++index) {
    prepare_two_fault(bench, targets[index], target_data[index]);
    avoid.insert(targets[index]);
  }
  Timing timing = calibrate(bench, word_index(bank, 3900));
  avoid.insert(word_index(bank, 3900));
  uint32_t repairs = bench.apb_read(reg::kRepairCount);
  bench.set_march(true, kMarchInterval);

  std::set<uint32_t> written;
  bool saturate = true;
  auto pressure = [&]() {
    if (!saturate) return;
    keep_bank_busy(bench, bank, avoid, written, false);
  };

  ArrayLog   log(bench);
  EveryCycle driver(bench, pressure);
  std::vector<int64_t> latencies;
  for (size_t index = 0; index < targets.size(); ++index) {
    if (index == 1) {
      // the next victim's spare fails its test once freed
      CamEntry victim = read_cam_entry(bench, bank, 1);
      expect(victim.state == HF_BISR_REMAP_STATE_VALID, "entry 1 not valid before the second repair");
      Code72 spare = bench.cells.peek(bank, kHomeRows + 1);
      stick(bench, bank, kHomeRows + 1, 33, spare.bit(33));
    }
    bench.ticks(int64_t(bench.random_below(40)));
    auto probe = bench.make_read(bench.address_of(targets[index]), 0, 3, BurstIncr, 10);
    bench.submit(probe);
    size_t mark = log.accesses.size();
    wait_for(bench, [&]() { return log.spare_write(bank, {target_data[index]}, mark) != nullptr; }, 4000,
             "spare write of multi-fault word " + std::to_string(index));
    int64_t served = log.spare_write(bank, {target_data[index]}, mark)->cycle;
    int64_t found  = probe->first_valid_cycle - 4 + timing.read_skew;
    latencies.push_back(served - found);
    std::printf("multi-fault word %zu: found at %lld, served at %lld\n", index, static_cast<long long>(found),
                static_cast<long long>(served));
  }
  saturate = false;
  bench.drain();
  int64_t worst = *std::max_element(latencies.begin(), latencies.end());
  metric("repair_untested_target_cycles", double(worst));
  for (size_t index = 0; index < latencies.size(); ++index) {
    expect(latencies[index] <= kRepairBound, "multi-fault word " + std::to_string(index) + " served " +
                                                 std::to_string(latencies[index]) + " cycles after its read");
  }
  bench.set_march(false, kMarchInterval);
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(targets.size()), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  expect(read_cam_entry(bench, bank, 1).state == HF_BISR_REMAP_STATE_RETIRED, "failing freed spare 1 not retired");
  int cancelled = count_unmapped(bench, bank, singles);
  expect(cancelled == 4, std::to_string(cancelled) + " single-fault entries cancelled, expected 4");
  for (uint32_t target : targets) expect(mapped_entry_of(bench, target) >= 0, word_name(target) + " not mapped");
  bench.read_back(targets);
  bench.read_back(singles);
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
}

// ============================================================================
// Worst-case repair
// ============================================================================

// Elements are told apart by their first write, the word they read with the
// odd or the even codeword bits inverted, two cycles after the read.
struct Element {
  int64_t start = 0;
  int     bank  = 0;
  int     row   = 0;
  int64_t close() const { return start + 11; }
};

std::vector<Element> find_elements(const ArrayLog& log, size_t from = 0) {
  const Code72 odd{0xAAAAAAAAAAAAAAAAULL, 0xAA};
  const Code72 even{0x5555555555555555ULL, 0x55};
  std::map<std::pair<int, int64_t>, size_t> at;
  for (size_t index = from; index < log.accesses.size(); ++index) {
    at[{log.accesses[index].bank, log.accesses[index].cycle}] = index;
  }
  std::vector<Element> elements;
  for (size_t index = from; index < log.accesses.size(); ++index) {
    const Access& read = log.accesses[index];
    if (read.write) continue;
    auto found = at.find({read.bank, read.cycle + 2});
    if (found == at.end()) continue;
    const Access& write = log.accesses[found->second];
    if (!write.write || write.row != read.row) continue;
    Code72 with_odd{read.value.data ^ odd.data, uint8_t(read.value.check ^ odd.check)};
    Code72 with_even{read.value.data ^ even.data, uint8_t(read.value.check ^ even.check)};
    if (write.value == with_odd || write.value == with_even) elements.push_back({read.cycle, read.bank, read.row});
  }
  return elements;
}

// Observed ingredients of one round of the worst case, each with the reason
// it is missing.
struct Ingredients {
  std::vector<std::string> missing;
  void need(bool present, const std::string& what) {
    if (!present) missing.push_back(what);
  }
  std::string text() const {
    std::string result;
    for (const auto& item : missing) result += (result.empty() ? "" : "; ") + item;
    return result;
  }
};

struct WorstSetup {
  int                   bank = 2;
  std::vector<uint32_t> singles;
  std::map<uint64_t, uint32_t> single_of_data;
  Timing                timing;
  int64_t               slot_delay = 0;  // corrected read to its demand slot read, quiet bank
  int64_t               enabled    = 0;
  std::set<uint32_t>    written;
  std::vector<uint32_t> checked;
};

// Delay from a corrected host read of a word to the read of its demand slot,
// in a quiet bank.
int64_t demand_slot_delay(Bench& bench, uint32_t word) {
  int bank = RefModel::bank_of(word);
  int row  = RefModel::row_of(word);
  write_word(bench, word, bench.random());
  bench.drain();
  bench.ticks(8);
  bench.cells.flip(bank, row, 9);
  bench.model.note_flip(bank, row, 9);
  ArrayLog log(bench);
  bench.submit(bench.make_read(bench.address_of(word)));
  bench.drain();
  bench.ticks(60);
  auto rows = log.of_row(bank, row);
  expect(rows.size() >= 3 && !rows[0].write && !rows[1].write && rows[2].write,
         "calibration: no demand slot after a corrected read of " + word_name(word));
  return rows[1].cycle - rows[0].cycle;
}

// accesses of one row, with the decode class of each, for failure reports
std::string debug_rows(const ArrayLog& log, int bank, int row) {
  std::string text;
  for (const auto& access : log.of_row(bank, row)) {
    text += " " + std::to_string(access.cycle) + (access.write ? "w" : "r") +
            std::to_string(int(hsiao::decode(access.value).klass));
  }
  return text;
}

struct WorstRound {
  int64_t     latency = -1;
  Ingredients ingredients;
};

// One attempt at the worst case in the setup's bank. The next pass word of
// the bank gets host beats, so that its first element waits for its lock
// count and takes the lock with its second element due. The word under test
// and a word with one flipped bit are read as soon as that element is seen
// at the array, with the partial writes of the bank paused until the read
// has passed, so that it can find the lock held.
WorstRound worst_round(Bench& bench, WorstSetup& setup, int round) {
  int         bank  = setup.bank;
  std::string where = "round " + std::to_string(round);
  WorstRound  result;
  Ingredients& have = result.ingredients;

  CamEntry pointers = read_cam_entry(bench, bank, 0);
  have.need(pointers.rc2f > pointers.rc1f, "CAM of the bank not full before the finding read");

  // word under test, its two cells opposing its data
  uint32_t target = word_index(bank, 1000 + 10 * round);
  uint64_t data   = 0;
  prepare_two_fault(bench, target, data);
  auto stuck = bench.cells.faults().find(bank, RefModel::row_of(target));
  // flood words with two soft flips on banks 6 and 7, and the corrected word
  auto flood_words = soft_ue_words(bench, {6, 7}, 3000 + 40 * round, 4);
  uint32_t corrected = word_index(bank, 1500 + round);
  write_word(bench, corrected, bench.random());
  bench.drain();
  bench.ticks(8);
  bench.cells.flip(bank, RefModel::row_of(corrected), 21);
  bench.model.note_flip(bank, RefModel::row_of(corrected), 21);

  ArrayLog    log(bench);
  WordTraffic to_target(bench, target, setup.timing, data);
  for (const auto& fault : *stuck) to_target.agree(fault.bit, fault.value);
  to_target.full_first = true;
  WordTraffic* pass_ptr = nullptr;
  bool        target_on = false;
  bool        reads_held = false;
  bool        partials_held = false;
  TxnPtr      probe;
  bool        flood_on  = false;
  bool        pressure  = true;
  int         read_turn = 0;
  int         write_turn = 0;
  std::vector<TxnPtr> partials;
  std::vector<uint32_t> others;
  for (int index = 0; index < 48; ++index) others.push_back(word_index(bank, 3100 + index));

  // reads and writes in turn to the word, the pass word, the bank and the
  // flood words, so that each keeps beats waiting at the port
  uint64_t flood_reads = 0;
  auto feed = [&]() {
    while (pressure && !reads_held && bench.axi.reads_pending() < 12) {
      int pick = read_turn++ % 4;
      if (pick == 0 && target_on) {
        to_target.push_read();
      } else if (pick == 1 && pass_ptr) {
        pass_ptr->push_read();
      } else if (pick == 3 && flood_on) {
        bench.submit(bench.make_read(bench.address_of(flood_words[bench.random_below(flood_words.size())]), 0, 3,
                                     BurstIncr, 4));
        ++flood_reads;
      } else {
        bench.submit(bench.make_read(bench.address_of(others[bench.random_below(others.size())]), 0, 3, BurstIncr, 9));
      }
    }
    while (pressure && bench.axi.writes_pending() < 12) {
      int pick = write_turn++ % 4;
      if (pick == 0 && target_on && probe->beats_done > 0) {
        to_target.push_write();
      } else if (pick == 1 && pass_ptr) {
        pass_ptr->push_write();
      } else if (pick == 3 && flood_on) {
        uint32_t word = flood_words[bench.random_below(flood_words.size())];
        bench.submit(bench.make_write(bench.address_of(word), {bench.random()}, {uint8_t(1u << bench.random_below(8))},
                                      3, BurstIncr, 5));
      } else if (!partials_held) {
        uint32_t word = others[bench.random_below(others.size())];
        auto txn = bench.make_write(bench.address_of(word), {bench.random()}, {uint8_t((0x01 | bench.random()) & 0x7F)});
        bench.submit(txn);
        partials.push_back(txn);
        setup.written.insert(word);
      }
    }
  };

  // the next pass word of the bank, three words or more ahead of the pass
  EveryCycle driver(bench, feed);
  bench.ticks(80);
  uint32_t latest = 0;
  for (const auto& element : find_elements(log)) {
    if (element.row < 1000) latest = std::max(latest, word_index(element.bank, element.row));
  }
  expect(latest > 0, where + ": no pass element seen");
  uint32_t pass_word = latest + 3;
  while (RefModel::bank_of(pass_word) != bank) ++pass_word;
  WordTraffic to_pass(bench, pass_word, setup.timing, bench.model.word(pass_word).data);
  pass_ptr = &to_pass;

  // the second element of the word before it
  uint32_t before_word = pass_word - 1;
  int64_t  previous    = -1;
  int      seen        = 0;
  wait_for(bench, [&]() {
    seen = 0;
    for (const auto& element : find_elements(log)) {
      if (element.bank != RefModel::bank_of(before_word) || element.row != RefModel::row_of(before_word)) continue;
      if (seen == 0 || element.start > previous + 12) {
        previous = element.start;
        ++seen;
      }
    }
    return seen >= 2;
  }, 2000, where + ": two elements of " + word_name(before_word));

  // The pass word's first element is due an interval later and then waits
  // for its lock count. The read of the word under test is placed a little
  // later each round, behind a short read queue.
  flood_on   = true;
  reads_held = true;
  tick_until(bench, previous + 16);
  partials_held = true;
  tick_until(bench, previous + 22 + 2 * round);
  to_target.push_read();
  probe     = to_target.reads.back().txn;
  target_on = true;
  bench.submit(bench.make_read(bench.address_of(corrected)));
  while (probe->addr_cycle < 0) bench.tick();
  reads_held = false;
  while (probe->beats_done == 0) bench.tick();
  partials_held = false;

  // until the word is served from a spare
  int64_t served = -1;
  int64_t limit  = bench.cycle + 3000;
  while (served < 0) {
    if (const Access* access = log.spare_write(bank, to_target.values)) served = access->cycle;
    if (bench.cycle > limit) {
      fail(where + ": " + word_name(target) + " not served from a spare within 3000 cycles of its first read:" +
           debug_rows(log, bank, RefModel::row_of(target)));
    }
    bench.tick();
  }
  bench.ticks(40);
  pressure = false;
  bench.drain();

  // the finding read
  int64_t found = -1;
  for (const auto& access : log.of_row(bank, RefModel::row_of(target))) {
    if (!access.write && hsiao::decode(access.value).klass == EccClass::Uncorrectable) {
      found = access.cycle;
      break;
    }
  }
  expect(found >= 0, where + ": no uncorrectable read of " + word_name(target));
  int64_t array_read = found + 1;
  result.latency = served - array_read;

  // pass elements of the pass word
  std::vector<Element> pass_elements;
  std::vector<Element> all = find_elements(log);
  for (const auto& element : all) {
    if (element.bank == bank && element.row == RefModel::row_of(pass_word)) pass_elements.push_back(element);
  }
  bool locked = false;
  bool queued = false;
  // A host read of another row cannot pass while an element steps, so the
  // read finds the lock held when it is offered to the bank inside the
  // element. The second element is due two intervals after the element
  // before the first, and must not have started at the finding read.
  int64_t offered = probe->addr_cycle + setup.timing.read_offer;
  if (pass_elements.size() >= 2 && pass_elements[0].start <= offered && offered <= pass_elements[0].close()) {
    locked = true;
    queued = previous + 2 * kMarchInterval <= found && pass_elements[1].start > found;
  }
  have.need(locked, "the finding read was not offered while a pass element held the lock in the bank");
  have.need(queued, "no second pass element was due and waiting at the finding read");

  // aged demand slot
  auto slot_rows = log.of_row(bank, RefModel::row_of(corrected));
  bool aged = slot_rows.size() >= 2 && !slot_rows[0].write && !slot_rows[1].write &&
              slot_rows[1].cycle - slot_rows[0].cycle >= setup.slot_delay + 8 && slot_rows[1].cycle > found &&
              slot_rows[0].cycle + setup.slot_delay <= served;
  have.need(aged, "no demand slot of the bank waiting 8 cycles or more during the repair");

  // the copy-back of a victim and a background spare test
  int victim_row = -1;
  for (const auto& access : log.accesses) {
    if (access.bank != bank || !access.write || access.row >= kHomeRows || access.cycle < found ||
        access.cycle > served) {
      continue;
    }
    auto single = setup.single_of_data.find(hsiao::decode(access.value).data);
    if (single != setup.single_of_data.end() && RefModel::row_of(single->second) == access.row) victim_row = access.row;
  }
  have.need(victim_row >= 0, "no copy-back of a victim between the finding read and the spare write");
  const Access* spare = log.spare_write(bank, to_target.values);
  bool background = false;
  for (const auto& access : log.accesses) {
    if (access.bank != bank || !access.write || !is_pattern(access.value) || access.cycle < found ||
        access.cycle > served + 48 || access.row == victim_row || (spare && access.row == spare->row)) {
      continue;
    }
    background = true;
  }
  have.need(background, "no background spare test in the bank during the repair");

  // write-backs, back-to-back beats and the other banks
  int rmw = 0;
  for (const auto& txn : partials) rmw += txn->addr_cycle >= 0 && txn->addr_cycle <= served && txn->resp_cycle >= found;
  have.need(rmw >= 4, "fewer than 4 partial writes to the bank in flight during the repair");
  bool pair_6 = false;
  bool pair_7 = false;
  for (const auto& element : all) {
    bool overlaps = element.start <= served && element.close() >= found;
    for (uint32_t word : flood_words) {
      if (!overlaps || element.bank != RefModel::bank_of(word) || element.row != RefModel::row_of(word)) continue;
      pair_6 = pair_6 || element.bank == 6;
      pair_7 = pair_7 || element.bank == 7;
    }
  }
  have.need(pair_6 && pair_7, "no diagnostic pair on banks 6 and 7 during the repair");
  have.need(flood_reads > 0, "no uncorrectable reads on the other banks");
  HoldReport hold = to_target.analyse(log);
  have.need(hold.held > 0, "no host beat to the word held by a lock");
  have.need(!hold.sequences.empty(), "no maintenance sequence on the word");

  std::printf("%s: offered at %lld, array read at %lld, served at %lld, %lld cycles (derived bound %lld, bound %lld), "
              "pass elements at",
              where.c_str(), static_cast<long long>(offered), static_cast<long long>(array_read), static_cast<long long>(served),
              static_cast<long long>(result.latency), static_cast<long long>(kDerivedRepairBound),
              static_cast<long long>(kRepairBound));
  for (const auto& element : pass_elements) std::printf(" %lld", static_cast<long long>(element.start));
  std::printf(", element before at %lld, demand slot %lld after its read, %d partial writes in flight%s%s\n",
              static_cast<long long>(previous),
              static_cast<long long>(slot_rows.size() >= 2 ? slot_rows[1].cycle - slot_rows[0].cycle : -1), rmw,
              have.missing.empty() ? "" : ", missing: ", have.text().c_str());

  expect(result.latency <= kRepairBound, where + ": two-fault word served from a spare " +
                                             std::to_string(result.latency) + " cycles after its finding read");
  expect(mapped_entry_of(bench, target) >= 0, where + ": " + word_name(target) + " has no valid remap entry");
  setup.checked.push_back(target);
  setup.checked.push_back(pass_word);
  setup.checked.push_back(corrected);
  setup.checked.insert(setup.checked.end(), flood_words.begin(), flood_words.end());
  return result;
}

// A two-fault word read uncorrectable while everything that the budget of
// the repair path counts stands in its bank or beside it: a pass element
// holding the lock with the next one due, an aged demand slot, a background
// spare test, the CAM full, partial writes, back-to-back beats to the word
// and to the bank, and floods with diagnostic pairs on banks 6 and 7. The
// finding read is swept over the pass element's lock until one round has
// every ingredient.
void test_repair_worst_case(Bench& bench) {
  quiet_start(bench);
  bench.set_scrub(false, true);
  WorstSetup setup;
  setup.singles = allocate(bench, setup.bank, 64, false, 2000);
  for (uint32_t word : setup.singles) {
    uint64_t value = bench.random();
    write_word(bench, word, value);
    setup.single_of_data[value] = word;
  }
  bench.drain();
  CamEntry pointers = read_cam_entry(bench, setup.bank, 0);
  expect(pointers.rc2f > pointers.rc1f, "CAM of bank " + std::to_string(setup.bank) + " not full");
  setup.timing     = calibrate(bench, word_index(setup.bank, 3900));
  setup.slot_delay = demand_slot_delay(bench, word_index(setup.bank, 3901));
  uint32_t repairs = bench.apb_read(reg::kRepairCount);

  setup.enabled = bench.cycle;
  bench.set_march(true, kMarchInterval);
  int64_t worst = -1;
  int     built = -1;
  std::string closest;
  size_t      fewest = 100;
  int         rounds = 0;
  for (int round = 0; round < 8 && built < 0; ++round) {
    WorstRound result = worst_round(bench, setup, round);
    ++rounds;
    worst = std::max(worst, result.latency);
    if (result.ingredients.missing.empty()) built = round;
    if (!result.ingredients.missing.empty() && result.ingredients.missing.size() < fewest) {
      fewest  = result.ingredients.missing.size();
      closest = "round " + std::to_string(round) + " missed: " + result.ingredients.text();
    }
    bench.ticks(200);
  }
  bench.set_march(false, kMarchInterval);
  metric("repair_worst_case_cycles", double(worst));
  metric("repair_worst_case_derived_bound_cycles", double(kDerivedRepairBound));
  std::printf("worst repair %lld cycles over %d rounds, derived bound %lld, bound %lld\n",
              static_cast<long long>(worst), rounds, static_cast<long long>(kDerivedRepairBound),
              static_cast<long long>(kRepairBound));
  expect(built >= 0, "worst case not built in " + std::to_string(rounds) + " rounds (" + closest + ")");

  expect_register(bench, reg::kRepairCount, repairs + uint32_t(rounds), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  int cancelled = count_unmapped(bench, setup.bank, setup.singles);
  expect(cancelled == rounds, std::to_string(cancelled) + " single-fault entries cancelled for " +
                                  std::to_string(rounds) + " multi-fault words");
  bench.read_back(setup.checked);
  bench.read_back(setup.singles);
  bench.read_back(std::vector<uint32_t>(setup.written.begin(), setup.written.end()));
  bench.check_counts("after the worst case");
}

// ============================================================================
// Words queued in one bank
// ============================================================================

// Position of the first record of a kind for a word in a popped log, or -1
int record_position(const std::vector<Record>& records, uint32_t kind, uint32_t word) {
  for (size_t index = 0; index < records.size(); ++index) {
    const auto& record = records[index];
    if (record.kind == kind && record.bank == RefModel::bank_of(word) && record.row == RefModel::row_of(word)) {
      return int(index);
    }
  }
  return -1;
}

// Four two-fault words of one bank read uncorrectable in consecutive beats,
// with the CAM full. With queue terms each word is held to the design's
// queued bound: the base bound and a cost for every pair and every repair
// of the bank whose finding diagnosis took ahead of its own and that was
// still pending at its finding read. Without them every word is held to the
// 256-cycle target, which a word with pairs or repairs ahead misses. The
// words are served in the order diagnosis took their findings. No event may
// be lost, and each pair gives one merged report. A word past its bound
// fails the test after the other checks.
void run_queued_bank(Bench& bench, bool queue_terms, const std::string& name) {
  quiet_start(bench);
  const int bank    = 3;
  auto      singles = allocate(bench, bank, 64, false, 2000);
  CamEntry  pointer = read_cam_entry(bench, bank, 0);
  expect(pointer.rc2f > pointer.rc1f, "CAM of bank " + std::to_string(bank) + " not full");
  Timing timing = calibrate(bench, word_index(bank, 3900));

  const int             count = 4;
  std::vector<uint32_t> words;
  std::vector<uint64_t> data(count);
  for (int index = 0; index < count; ++index) {
    words.push_back(prepare_two_fault(bench, word_index(bank, 600 + 10 * index), data[size_t(index)]));
  }
  uint32_t repairs = bench.apb_read(reg::kRepairCount);
  uint32_t fails   = bench.apb_read(reg::kMarchFailCount);
  int64_t  drops   = optional_register(bench, reg::kEventDropCount);
  bench.ticks(20);

  // the model's fate of each event while nothing is taken
  DiagModel diag;
  int       worst_to_scrub = 0;
  for (uint32_t word : words) {
    diag.uncorrectable_event(bank, RefModel::row_of(word));
  }
  worst_to_scrub = diag.handed_to_scrub();
  expect(diag.lost() == 0, "model: an event of four words lost");

  pop_log(bench);
  ArrayLog log(bench);
  for (uint32_t word : words) bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 11));
  std::vector<int64_t> served(count, -1);
  int64_t limit = bench.cycle + 4000;
  while (std::count(served.begin(), served.end(), -1) > 0 && bench.cycle < limit) {
    bench.tick();
    for (int index = 0; index < count; ++index) {
      if (served[size_t(index)] >= 0) continue;
      if (const Access* access = log.spare_write(bank, {data[size_t(index)]})) served[size_t(index)] = access->cycle;
    }
  }
  bench.drain();

  // finding reads, consecutive beats at the bank
  std::vector<int64_t> found(count, -1);
  for (int index = 0; index < count; ++index) {
    for (const auto& access : log.of_row(bank, RefModel::row_of(words[size_t(index)]))) {
      if (!access.write && hsiao::decode(access.value).klass == EccClass::Uncorrectable) {
        found[size_t(index)] = access.cycle + 1;
        break;
      }
    }
    expect(found[size_t(index)] >= 0, word_name(words[size_t(index)]) + " never read uncorrectable");
  }
  int64_t spread = *std::max_element(found.begin(), found.end()) - *std::min_element(found.begin(), found.end());
  expect(spread <= 2 * (count - 1), "the four finding reads spread over " + std::to_string(spread) + " cycles");

  // Intake order of the findings, from the log, whose records leave in the
  // order diagnosis takes the events
  auto             records = pop_log(bench);
  std::vector<int> taken(count, -1);
  for (int index = 0; index < count; ++index) {
    int host  = record_position(records, HF_BISR_LOG_HOST_UE, words[size_t(index)]);
    int scrub = record_position(records, HF_BISR_LOG_SCRUB_UE, words[size_t(index)]);
    taken[size_t(index)] = (host >= 0 && (scrub < 0 || host < scrub)) ? host : scrub;
    expect(taken[size_t(index)] >= 0, word_name(words[size_t(index)]) + " has no uncorrectable-read record");
  }

  int64_t     worst = 0;
  std::string missed;
  for (int index = 0; index < count; ++index) {
    int ahead = 0;
    for (int other = 0; other < count; ++other) {
      bool earlier = taken[size_t(other)] < taken[size_t(index)];
      bool pending = served[size_t(other)] < 0 || served[size_t(other)] > found[size_t(index)];
      ahead += other != index && earlier && pending;
    }
    int64_t bound = kRepairBound;
    if (queue_terms) bound += kQueuedPairCost * ahead + kQueuedRepairCost * ahead;
    std::printf("%s: array read at %lld, served at %lld, %d pairs and %d repairs ahead, bound %lld\n",
                word_name(words[size_t(index)]).c_str(), static_cast<long long>(found[size_t(index)]),
                static_cast<long long>(served[size_t(index)]), ahead, ahead, static_cast<long long>(bound));
    expect(served[size_t(index)] >= 0, word_name(words[size_t(index)]) + " not served from a spare within 4000 cycles "
                                       "of the four reads");
    int64_t latency = served[size_t(index)] - found[size_t(index)];
    worst = std::max(worst, latency);
    metric(name + "_word" + std::to_string(index) + "_cycles", double(latency));
    if (latency > bound && missed.empty()) {
      missed = word_name(words[size_t(index)]) + " served " + std::to_string(latency) +
               " cycles after its finding read, " +
               (queue_terms ? "queued bound " + std::to_string(bound)
                            : "bound " + std::to_string(bound) + " without queue terms");
    }
  }
  metric(name + "_cycles", double(worst));

  // served in the order diagnosis took the findings
  for (int index = 0; index < count; ++index) {
    for (int other = 0; other < count; ++other) {
      if (taken[size_t(other)] < taken[size_t(index)] && served[size_t(other)] > served[size_t(index)]) {
        fail(word_name(words[size_t(index)]) + " served before " + word_name(words[size_t(other)]) +
             ", whose finding diagnosis took earlier");
      }
    }
  }

  int64_t dropped = optional_register(bench, reg::kEventDropCount);
  expect(dropped >= 0 && dropped == drops, "EVENT_DROP_COUNT rose from " + std::to_string(drops) + " to " +
                                               std::to_string(dropped) + ", expected no event lost");
  uint32_t scrub_ue = bench.apb_read(reg::kScrubUeCount);
  expect(scrub_ue <= uint32_t(worst_to_scrub), "SCRUB_UE_COUNT " + std::to_string(scrub_ue) +
                                                   ", at most " + std::to_string(worst_to_scrub) + " handed to the scrub");
  expect_register(bench, reg::kMarchFailCount, fails + uint32_t(count * DiagModel::kReportsPerPair),
                  "MARCH_FAIL_COUNT after four pairs");
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(count), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  for (uint32_t word : words) expect(mapped_entry_of(bench, word) >= 0, word_name(word) + " not mapped");
  bench.read_back(words);
  bench.read_back(singles);
  bench.check_counts("after four queued repairs");
  expect(missed.empty(), missed);
}

void test_repair_queued_bank(Bench& bench) { run_queued_bank(bench, true, "repair_queued_bank"); }

void test_repair_queued_bank_target(Bench& bench) { run_queued_bank(bench, false, "repair_queued_bank_target"); }

// ============================================================================
// Flagged word with new faults
// ============================================================================

// A word read uncorrectable with two soft flips gets a pair that proves no
// bit, so it is flagged with that read's syndrome. Rewritten by a full write
// it then gains two stuck cells, and its next uncorrectable read has another
// syndrome, which the model says asks for a pair at once, so the word must
// be served within the bound. A second flagged word rewritten and flipped
// again at the same two cells keeps its syndrome and, inside the hold-off,
// must get no further pair.
void test_repair_flagged_syndrome(Bench& bench) {
  quiet_start(bench);
  const int bank    = 5;
  uint32_t  changed = word_index(bank, 900);
  uint32_t  same    = word_index(bank, 940);
  DiagModel diag;

  // both words flagged by a pair that proves no bit
  std::map<uint32_t, uint8_t> flagged_syndrome;
  std::map<uint32_t, std::pair<int, int>> flips;
  for (uint32_t word : {changed, same}) {
    int row = RefModel::row_of(word);
    write_word(bench, word, bench.random());
    bench.drain();
    bench.ticks(8);
    int first  = int(bench.random_below(70));
    int second = first + 1 + int(bench.random_below(2));
    flips[word] = {first, second};
    bench.cells.flip(bank, row, first);
    bench.model.note_flip(bank, row, first);
    bench.cells.flip(bank, row, second);
    bench.model.note_flip(bank, row, second);
    uint8_t syndrome = hsiao::syndrome(bench.cells.peek(bank, row));
    ArrayLog log(bench);
    auto     read = bench.make_read(bench.address_of(word));
    bench.submit(read);
    bench.drain();
    expect(read->beat_resp[0] == RespSlvErr, word_name(word) + " with two flips not flagged on read");
    bench.ticks(600);
    int writes = 0;
    for (const auto& access : log.of_row(bank, row)) writes += access.write;
    expect(writes >= 8, word_name(word) + ": no diagnostic pair after its uncorrectable read");
    diag.flag(word, syndrome, bench.cycle);
    flagged_syndrome[word] = syndrome;
    expect(mapped_entry_of(bench, word) < 0, word_name(word) + " repaired although its pair proved no bit");
  }

  // rewritten, then two stuck cells with another syndrome
  uint64_t data = 0;
  write_word(bench, changed, bench.random());
  bench.drain();
  bench.ticks(8);
  prepare_two_fault(bench, changed, data);
  uint8_t new_syndrome = hsiao::syndrome(bench.cells.peek(bank, RefModel::row_of(changed)));
  if (new_syndrome == flagged_syndrome[changed]) fail("drawn cells repeat the flagged syndrome");
  expect(diag.asks_pair(changed, new_syndrome, bench.cycle), "model: a new syndrome asks for no pair");

  // rewritten, and the same two cells flipped again
  write_word(bench, same, bench.random());
  bench.drain();
  bench.ticks(8);
  for (int bit : {flips[same].first, flips[same].second}) {
    bench.cells.flip(bank, RefModel::row_of(same), bit);
    bench.model.note_flip(bank, RefModel::row_of(same), bit);
  }
  uint8_t same_syndrome = hsiao::syndrome(bench.cells.peek(bank, RefModel::row_of(same)));
  expect(same_syndrome == flagged_syndrome[same], "the same two flips gave another syndrome");
  bool same_asks = diag.asks_pair(same, same_syndrome, bench.cycle);
  expect(!same_asks, "model: the same syndrome inside the hold-off asks for a pair");

  ArrayLog log(bench);
  auto     probe = bench.make_read(bench.address_of(changed));
  auto     again = bench.make_read(bench.address_of(same));
  bench.submit(probe);
  bench.submit(again);
  int64_t limit = bench.cycle + 2000;
  const Access* spare = nullptr;
  while (bench.cycle < limit && !(spare = log.spare_write(bank, {data}))) bench.tick();
  bench.drain();
  bench.ticks(400);

  int64_t found = -1;
  for (const auto& access : log.of_row(bank, RefModel::row_of(changed))) {
    if (!access.write && hsiao::decode(access.value).klass == EccClass::Uncorrectable) {
      found = access.cycle + 1;
      break;
    }
  }
  expect(found >= 0, word_name(changed) + " never read uncorrectable");
  expect(spare != nullptr, word_name(changed) + ", flagged and rewritten, read uncorrectable with a new syndrome, "
                           "not served from a spare within 2000 cycles");
  int64_t latency = spare->cycle - found;
  metric("repair_flagged_syndrome_cycles", double(latency));
  expect(latency <= kRepairBound, word_name(changed) + " served " + std::to_string(latency) +
                                      " cycles after its finding read");
  int writes = 0;
  for (const auto& access : log.of_row(bank, RefModel::row_of(same))) writes += access.write;
  expect(writes == 0, word_name(same) + " read again with its flagged syndrome got " + std::to_string(writes) +
                          " element writes inside the hold-off");
  bench.read_back({changed, same});
}

// ============================================================================
// Diagnostic pairs per bank
// ============================================================================

// Merged report of a two-fault word's pair: two bits, class multi
constexpr int kPairCount = 2;
constexpr int kPairClass = 2;

// Cycles from element 1's close to its report in DIAG_LAST: the engine's
// report register, hf_tmarch's pair register behind the other seven banks
// and the intake grant (section 8.2), and the same 8 cycles for the report
// registers, the counter and the APB read as kReportBound.
constexpr int64_t kPairReportBound = 10 + 8;

// The accesses of a word's diagnostic pair on its home row, found after the
// read that asked for it: the first access, and element 1's fifth read
struct PairWindow {
  int64_t first     = -1;
  int64_t last_read = -1;

  int64_t close() const { return last_read + 2; }
};

PairWindow pair_window(const ArrayLog& log, uint32_t word, int64_t after) {
  PairWindow window;
  int        reads = 0;
  for (const auto& access : log.of_row(RefModel::bank_of(word), RefModel::row_of(word))) {
    if (access.cycle <= after) continue;
    if (window.first < 0) window.first = access.cycle;
    if (!access.write && ++reads == 10) {
      window.last_read = access.cycle;
      break;
    }
  }
  return window;
}

// Two-fault words of two banks are read back to back. Each bank runs its own
// pair, so the two pairs overlap in time, and each word is served within the
// bound.
void test_pairs_two_banks(Bench& bench) {
  quiet_start(bench);
  Timing    timing = calibrate(bench, word_index(4, 3000));
  const int banks[2] = {2, 5};
  const int rounds   = 3;
  int       overlapped = 0;
  int64_t   worst      = 0;
  std::vector<uint32_t> repaired;

  for (int round = 0; round < rounds; ++round) {
    uint32_t words[2];
    uint64_t data[2];
    for (int index = 0; index < 2; ++index) {
      words[index] = prepare_two_fault(bench, word_index(banks[index], 700 + 20 * round + 7 * index), data[index]);
    }
    ArrayLog log(bench);
    TxnPtr   probes[2];
    for (int index = 0; index < 2; ++index) {
      probes[index] = bench.make_read(bench.address_of(words[index]), 0, 3, BurstIncr, 6 + index);
      bench.submit(probes[index]);
    }
    int64_t served[2] = {-1, -1};
    wait_for(bench, [&]() {
      for (int index = 0; index < 2; ++index) {
        if (served[index] >= 0) continue;
        if (const Access* access = log.spare_write(banks[index], {data[index]})) served[index] = access->cycle;
      }
      return served[0] >= 0 && served[1] >= 0;
    }, 3000, "both two-fault words served");
    bench.drain();

    PairWindow windows[2];
    for (int index = 0; index < 2; ++index) {
      std::string where = "round " + std::to_string(round) + " " + word_name(words[index]);
      expect(probes[index]->beats_done > 0, where + ": finding read not answered");
      int64_t found  = probes[index]->first_valid_cycle - 4 + timing.read_skew;
      windows[index] = pair_window(log, words[index], found);
      expect(windows[index].last_read >= 0, where + ": no diagnostic pair on the word");
      int64_t latency = served[index] - found;
      worst           = std::max(worst, latency);
      expect(latency <= kRepairBound, where + ": served " + std::to_string(latency) + " cycles after its read");
      expect(mapped_entry_of(bench, words[index]) >= 0, where + ": not mapped after its repair");
      repaired.push_back(words[index]);
    }
    bool overlap = windows[0].first <= windows[1].close() && windows[1].first <= windows[0].close();
    overlapped += overlap ? 1 : 0;
    std::printf("round %d: pairs from %lld to %lld and from %lld to %lld\n", round,
                static_cast<long long>(windows[0].first), static_cast<long long>(windows[0].close()),
                static_cast<long long>(windows[1].first), static_cast<long long>(windows[1].close()));
  }
  metric("pairs_two_banks_repair_cycles", double(worst));
  expect(overlapped == rounds, "pairs of two banks overlapped in " + std::to_string(overlapped) + " of " +
                                   std::to_string(rounds) + " rounds");
  expect_register(bench, reg::kRepairCount, uint32_t(2 * rounds), "REPAIR_COUNT");
  expect_register(bench, reg::kMarchFailCount, uint32_t(2 * rounds), "MARCH_FAIL_COUNT, one report per pair");
  bench.check_counts("after pairs in two banks");
  bench.read_back(repaired);
}

// ============================================================================
// Diagnostic pairs in eight banks
// ============================================================================

// One two-fault word in every bank, read back to back, either as one burst
// over eight consecutive words (one row index in every bank) or as eight
// single reads of different rows
struct EightBankRound {
  std::string name;
  bool        burst;
  int         first_row;
  int         row_step;
};

// Counters read before eight words of eight banks were found
struct EightBankCounts {
  uint32_t repairs;
  uint32_t fails;
  int64_t  drops;
  int64_t  deferred;
};

EightBankCounts read_eight_bank_counts(Bench& bench) {
  return {bench.apb_read(reg::kRepairCount), bench.apb_read(reg::kMarchFailCount),
          optional_register(bench, reg::kEventDropCount), optional_register(bench, reg::kDeferredCount)};
}

// Each of the eight words sits in a multi-fault entry that maps the spare
// row it was written to, one repair and one merged report counted for each,
// and no event lost or deferred
void check_eight_repairs(Bench& bench, const std::string& name,
                         const std::vector<std::pair<uint32_t, int>>& spares, const EightBankCounts& before) {
  for (const auto& [word, spare] : spares) {
    std::string where = name + " " + word_name(word);
    int         index = mapped_entry_of(bench, word);
    expect(index >= 0, where + ": not mapped after its repair");
    expect(spare == kHomeRows + index, where + ": spare row " + std::to_string(spare) + " written, entry " +
                                           std::to_string(index) + " maps it");
    expect(read_cam_entry(bench, RefModel::bank_of(word), index).multi,
           where + ": entry " + std::to_string(index) + " not multi-fault");
  }
  expect_register(bench, reg::kRepairCount, before.repairs + uint32_t(kBanks), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  expect_register(bench, reg::kMarchFailCount, before.fails + uint32_t(kBanks * DiagModel::kReportsPerPair),
                  "MARCH_FAIL_COUNT, one report per pair");
  expect(optional_register(bench, reg::kEventDropCount) == before.drops, name + ": EVENT_DROP_COUNT rose");
  expect(optional_register(bench, reg::kDeferredCount) == before.deferred, name + ": DEFERRED_COUNT rose");
}

struct EightBankWord {
  uint32_t   word      = 0;
  uint64_t   data      = 0;
  int64_t    found     = -1;
  int64_t    served    = -1;
  int        spare_row = -1;
  PairWindow pair;
};

// The eight pairs overlap, so their merged reports reach the pair register
// within a few cycles of each other and leave it one bank a cycle. Each
// word must still be served from a spare within the bound of its own
// finding read. A word past the bound fails the round after the other
// checks.
void pairs_eight_banks_round(Bench& bench, const Timing& timing, const EightBankRound& setup,
                             std::vector<uint32_t>& repaired) {
  std::vector<EightBankWord> words(kBanks);
  for (int bank = 0; bank < kBanks; ++bank) {
    CamEntry pointers = read_cam_entry(bench, bank, 0);
    expect(pointers.rc2f <= pointers.rc1f, setup.name + ": CAM of bank " + std::to_string(bank) + " full");
    auto& entry = words[size_t(bank)];
    entry.word  = prepare_two_fault(bench, word_index(bank, setup.first_row + setup.row_step * bank), entry.data);
  }
  EightBankCounts counts = read_eight_bank_counts(bench);
  bench.ticks(20);

  // finding reads
  ArrayLog            log(bench);
  std::vector<TxnPtr> probes;
  if (setup.burst) {
    probes.push_back(bench.make_read(bench.address_of(words[0].word), kBanks - 1, 3, BurstIncr, 6));
  } else {
    for (int bank = 0; bank < kBanks; ++bank) {
      probes.push_back(bench.make_read(bench.address_of(words[size_t(bank)].word), 0, 3, BurstIncr, uint32_t(bank)));
    }
  }
  for (const auto& probe : probes) bench.submit(probe);

  int64_t limit   = bench.cycle + 3000;
  auto    pending = [&]() {
    return std::count_if(words.begin(), words.end(), [](const EightBankWord& entry) { return entry.served < 0; });
  };
  while (pending() > 0 && bench.cycle < limit) {
    bench.tick();
    for (int bank = 0; bank < kBanks; ++bank) {
      auto& entry = words[size_t(bank)];
      if (entry.served >= 0) continue;
      if (const Access* access = log.spare_write(bank, {entry.data})) {
        entry.served    = access->cycle;
        entry.spare_row = access->row;
      }
    }
  }
  bench.drain();
  bench.ticks(100);

  // The first array read of every word is its host beat: the R beat fixes
  // its cycle, and a patrol read ahead of it would give another.
  for (int bank = 0; bank < kBanks; ++bank) {
    auto&       entry = words[size_t(bank)];
    std::string where = setup.name + " " + word_name(entry.word);
    const auto& probe = probes[setup.burst ? 0 : size_t(bank)];
    size_t      beat  = setup.burst ? size_t(bank) : 0;
    expect(probe->beat_cycles.size() > beat, where + ": finding read not answered");
    expect(probe->beat_resp[beat] == RespSlvErr, where + ": finding read answered " +
                                                     std::to_string(probe->beat_resp[beat]) + ", expected SLVERR");
    int64_t host_read = probe->beat_cycles[beat] - 4 + timing.read_skew;
    auto    reads     = log.reads(entry.word);
    expect(!reads.empty(), where + ": no array read of the word");
    expect(reads.front().cycle == host_read, where + ": first array read in cycle " +
                                                 std::to_string(reads.front().cycle) + ", its R beat gives cycle " +
                                                 std::to_string(host_read));
    expect(hsiao::decode(reads.front().value).klass == EccClass::Uncorrectable,
           where + ": finding read not uncorrectable at the array");
    entry.found = reads.front().cycle;
    entry.pair  = pair_window(log, entry.word, entry.found);
    expect(entry.pair.last_read >= 0, where + ": no diagnostic pair on the word");
  }

  // latencies and spreads
  int64_t     worst       = 0;
  int64_t     after_close = 0;
  std::string missed;
  std::vector<int64_t> found;
  std::vector<int64_t> served;
  std::vector<int64_t> starts;
  std::vector<int64_t> closes;
  for (int bank = 0; bank < kBanks; ++bank) {
    const auto& entry = words[size_t(bank)];
    std::string where = setup.name + " " + word_name(entry.word);
    std::printf("%s: read %lld, pair %lld to %lld, spare row %d written %lld\n", where.c_str(),
                static_cast<long long>(entry.found), static_cast<long long>(entry.pair.first),
                static_cast<long long>(entry.pair.close()), entry.spare_row, static_cast<long long>(entry.served));
    expect(entry.served >= 0, where + ": not served from a spare within 3000 cycles of the reads");
    expect(entry.served > entry.pair.close(), where + ": spare written in cycle " + std::to_string(entry.served) +
                                                  ", before its pair closed in cycle " +
                                                  std::to_string(entry.pair.close()));
    int64_t latency = entry.served - entry.found;
    worst           = std::max(worst, latency);
    after_close     = std::max(after_close, entry.served - entry.pair.close());
    metric("pairs_eight_banks_" + setup.name + "_bank" + std::to_string(bank) + "_cycles", double(latency));
    if (latency > kRepairBound && missed.empty()) {
      missed = where + ": served " + std::to_string(latency) + " cycles after its finding read, bound " +
               std::to_string(kRepairBound);
    }
    found.push_back(entry.found);
    served.push_back(entry.served);
    starts.push_back(entry.pair.first);
    closes.push_back(entry.pair.close());
  }
  auto spread = [](const std::vector<int64_t>& cycles) {
    return *std::max_element(cycles.begin(), cycles.end()) - *std::min_element(cycles.begin(), cycles.end());
  };
  std::printf("%s: finding reads spread over %lld cycles, pair closes over %lld, spare writes over %lld, "
              "worst %lld cycles, %lld from a pair's close\n", setup.name.c_str(),
              static_cast<long long>(spread(found)), static_cast<long long>(spread(closes)),
              static_cast<long long>(spread(served)), static_cast<long long>(worst),
              static_cast<long long>(after_close));
  metric("pairs_eight_banks_" + setup.name + "_cycles", double(worst));
  metric("pairs_eight_banks_" + setup.name + "_close_to_spare_cycles", double(after_close));
  metric("pairs_eight_banks_" + setup.name + "_read_spread_cycles", double(spread(found)));
  metric("pairs_eight_banks_" + setup.name + "_close_spread_cycles", double(spread(closes)));
  metric("pairs_eight_banks_" + setup.name + "_spare_spread_cycles", double(spread(served)));
  expect(spread(found) <= 2 * (kBanks - 1),
         setup.name + ": the eight finding reads spread over " + std::to_string(spread(found)) + " cycles");
  expect(*std::max_element(starts.begin(), starts.end()) <= *std::min_element(closes.begin(), closes.end()),
         setup.name + ": the eight pairs did not overlap");

  // entries, counters and data
  std::vector<std::pair<uint32_t, int>> spares;
  for (const auto& entry : words) spares.push_back({entry.word, entry.spare_row});
  check_eight_repairs(bench, setup.name, spares, counts);
  for (const auto& entry : words) {
    auto read = bench.make_read(bench.address_of(entry.word));
    bench.submit(read);
    bench.drain();
    expect(read->beat_resp[0] == RespOkay && read->beat_data[0] == entry.data,
           setup.name + " " + word_name(entry.word) + ": read back " + hex64(read->beat_data[0]) + " with response " +
               std::to_string(read->beat_resp[0]) + ", expected " + hex64(entry.data) + " with OKAY");
    repaired.push_back(entry.word);
  }
  expect(missed.empty(), missed);
}

void test_pairs_eight_banks(Bench& bench) {
  quiet_start(bench);
  Timing timing = calibrate(bench, word_index(4, 3000));
  std::vector<uint32_t> repaired;
  pairs_eight_banks_round(bench, timing, {"burst", true, 1100, 0}, repaired);
  pairs_eight_banks_round(bench, timing, {"scattered", false, 1300, 37}, repaired);
  bench.check_counts("after pairs in eight banks");
  bench.read_back(repaired);
}

// Cycles from element_due to the first read of a pass element that waits
// for nothing, taken from word 0's element 0 after the March is enabled
int64_t march_offset(Bench& bench, const ArrayLog& log, int64_t enabled) {
  int64_t first = -1;
  wait_for(bench, [&]() {
    for (const auto& access : log.accesses) {
      if (access.cycle >= enabled && access.bank == 0 && access.row == 0 && !access.write) {
        first = access.cycle;
        return true;
      }
    }
    return false;
  }, 400, "first pass element");
  return first - element_due(enabled, 0);
}

// Full writes to one word without gaps, which keep its pass element waiting
// for the lock until its lock count runs out
class WriteStream {
 public:
  WriteStream(Bench& bench, uint32_t word) : bench_(bench), word_(word) {}

  void step() {
    if (!running) return;
    while (bench_.axi.writes_pending() < 8) {
      bench_.submit(bench_.make_write(bench_.address_of(word_), {bench_.random()}, {0xFF}, 3, BurstIncr, 2));
    }
  }

  bool running = true;

 private:
  Bench&   bench_;
  uint32_t word_;
};

// Host writes to a word keep its pass element waiting for the lock when a
// pair of the same bank arrives. The pass element is parked and runs after
// both elements of the pair.
void test_pair_parks_pass(Bench& bench) {
  quiet_start(bench);
  const int bank   = 3;
  const int rounds = 6;
  Timing    timing = calibrate(bench, word_index(bank, 3000));
  std::vector<uint32_t> passes;
  std::vector<uint32_t> pairs;
  std::vector<uint64_t> pair_data;
  for (int round = 0; round < rounds; ++round) {
    uint32_t pass_word = word_index(bank, 4 + 4 * round);
    write_word(bench, pass_word, bench.random());
    passes.push_back(pass_word);
    uint64_t data = 0;
    pairs.push_back(prepare_two_fault(bench, word_index(bank, 1500 + 9 * round), data));
    pair_data.push_back(data);
  }
  bench.drain();

  ArrayLog log(bench);
  int64_t  enabled = bench.cycle;
  bench.set_march(true, kMarchInterval);
  int64_t offset = march_offset(bench, log, enabled);
  int     parked = 0;
  int64_t worst  = 0;
  for (int round = 0; round < rounds; ++round) {
    std::string where     = "round " + std::to_string(round);
    uint32_t    pass_word = passes[size_t(round)];
    uint32_t    pair_word = pairs[size_t(round)];
    int64_t     offered   = element_due(enabled, pass_word) + offset;
    tick_until(bench, offered - 40);
    size_t      mark = log.accesses.size();
    WriteStream stream(bench, pass_word);
    TxnPtr      probe;
    {
      EveryCycle driver(bench, [&]() { stream.step(); });
      tick_until(bench, offered - 14 + 3 * round);
      probe = bench.make_read(bench.address_of(pair_word), 0, 3, BurstIncr, 7);
      bench.submit(probe);
      wait_for(bench, [&]() { return log.spare_write(bank, {pair_data[size_t(round)]}, mark) != nullptr; }, 3000,
               where + ": spare write of the two-fault word");
      tick_until(bench, std::max(bench.cycle, offered + 2 * kMarchInterval + 120));
      stream.running = false;
      bench.drain();
    }

    expect(probe->beats_done > 0, where + ": finding read not answered");
    int64_t    found  = probe->first_valid_cycle - 4 + timing.read_skew;
    PairWindow window = pair_window(log, pair_word, found);
    expect(window.last_read >= 0, where + ": no diagnostic pair on " + word_name(pair_word));
    int64_t latency = log.spare_write(bank, {pair_data[size_t(round)]}, mark)->cycle - found;
    worst           = std::max(worst, latency);
    expect(latency <= kRepairBound, where + ": two-fault word served " + std::to_string(latency) +
                                        " cycles after its read");

    // The pass element's first reads: the host only writes the word
    std::vector<int64_t> starts;
    int                  reads = 0;
    for (const auto& access : log.of_row(bank, RefModel::row_of(pass_word))) {
      if (access.cycle < offered - 2 || access.write) continue;
      if (reads++ % 5 == 0) starts.push_back(access.cycle);
    }
    expect(starts.size() == 2 && reads == 10, where + ": " + std::to_string(reads) + " element reads on " +
                                                  word_name(pass_word) + ", expected two elements");
    for (int64_t start : starts) {
      expect(start < window.first || start > window.close(),
             where + ": pass element at " + std::to_string(start) + " inside the pair from " +
                 std::to_string(window.first) + " to " + std::to_string(window.close()));
    }
    // The element was offered and, held by host writes, takes the lock by
    // its lock count. A pair that started in between and ran before it
    // overtook it.
    bool overtook = !starts.empty() && window.first > offered && window.first <= offered + kLockAge &&
                    starts.front() > window.close();
    parked += overtook ? 1 : 0;
    std::printf("%s: pass element offered at %lld, elements at %lld and %lld, pair from %lld to %lld%s\n",
                where.c_str(), static_cast<long long>(offered),
                static_cast<long long>(starts.empty() ? -1 : starts[0]),
                static_cast<long long>(starts.size() < 2 ? -1 : starts[1]), static_cast<long long>(window.first),
                static_cast<long long>(window.close()), overtook ? ", parked" : "");
    expect(mapped_entry_of(bench, pair_word) >= 0, where + ": two-fault word not mapped");
  }
  bench.set_march(false, kMarchInterval);
  metric("pair_parks_pass_repair_cycles", double(worst));
  metric("pair_parks_pass_parked_rounds", double(parked));
  expect(parked >= 1, "no round in which the pair overtook a waiting pass element");
  bench.read_back(passes);
  bench.read_back(pairs);
}

// A flood of uncorrectable reads in five banks keeps the intake busy, so the
// report of a pass element in bank 3 waits there when a pair in bank 4
// closes. The March reaches bank 4 after bank 3, so the pair does not stall
// the pass ahead of the element. The pair's report reaches DIAG_LAST within
// kPairReportBound of its close, and in some round it goes ahead of the
// waiting pass report.
void test_pair_report_overtakes(Bench& bench) {
  quiet_start(bench);
  const int pass_bank = 3;
  const int pair_bank = 4;
  const int rounds    = 10;
  auto      flood_words = soft_ue_words(bench, {0, 1, 5, 6, 7}, 3500, 2);
  Timing    timing      = calibrate(bench, word_index(pass_bank, 3000));
  std::vector<uint32_t> passes;
  std::vector<uint32_t> pairs;
  for (int round = 0; round < rounds; ++round) {
    uint32_t pass_word = word_index(pass_bank, 40 + 4 * round);
    write_word(bench, pass_word, bench.random());
    passes.push_back(pass_word);
    uint64_t data = 0;
    pairs.push_back(prepare_two_fault(bench, word_index(pair_bank, 1500 + 9 * round), data));
  }
  bench.drain();
  bench.ticks(8);
  for (uint32_t word : passes) {
    int row = RefModel::row_of(word);
    int bit = int(bench.random_below(72));
    stick(bench, pass_bank, row, bit, !bench.cells.peek(pass_bank, row).bit(bit));
    bench.model.touch(word);
  }

  ArrayLog log(bench);
  uint32_t fails_start = bench.apb_read(reg::kMarchFailCount);
  int64_t  enabled     = bench.cycle;
  bench.set_march(true, kMarchInterval);
  int64_t offset = march_offset(bench, log, enabled);

  UeFlood    flood(bench, flood_words);
  EveryCycle driver(bench, [&]() { flood.step(); });

  // DIAG_LAST read without gaps, kept where it changes
  std::vector<std::pair<int64_t, uint32_t>> samples;
  std::vector<TxnPtr>                       probes;
  std::vector<int64_t>                      starts;
  int64_t end  = element_due(enabled, passes.back()) + offset + 400;
  size_t  next = 0;
  while (bench.cycle < end) {
    if (next < passes.size()) {
      // The pass element closes 11 cycles after its first read, and the
      // pair closes about 40 cycles after the read that asks for it
      int64_t first = element_due(enabled, passes[next]) + offset;
      if (bench.cycle >= first - 12 + 2 * int64_t(next)) {
        probes.push_back(bench.make_read(bench.address_of(pairs[next]), 0, 3, BurstIncr, 8));
        bench.submit(probes.back());
        starts.push_back(first);
        ++next;
      }
    }
    uint32_t last = bench.apb_read(reg::kDiagLast);
    if (samples.empty() || samples.back().second != last) samples.push_back({bench.cycle, last});
  }
  flood.running = false;
  bench.drain();

  int overtaken = 0;
  int seen      = 0;
  for (size_t round = 0; round < probes.size(); ++round) {
    std::string where     = "round " + std::to_string(round);
    uint32_t    pass_word = passes[round];
    uint32_t    pair_word = pairs[round];
    expect(probes[round]->beats_done > 0, where + ": finding read not answered");
    int64_t    found  = probes[round]->first_valid_cycle - 4 + timing.read_skew;
    PairWindow window = pair_window(log, pair_word, found);
    expect(window.last_read >= 0, where + ": no diagnostic pair on " + word_name(pair_word));

    // the pass element's fifth read and close
    int64_t pass_close = -1;
    int     reads      = 0;
    for (const auto& access : log.of_row(pass_bank, RefModel::row_of(pass_word))) {
      if (access.cycle >= starts[round] - 2 && !access.write && ++reads == 5) {
        pass_close = access.cycle + 2;
        break;
      }
    }
    expect(pass_close >= 0, where + ": no pass element on " + word_name(pass_word));

    // A report shows in DIAG_LAST until the next one is taken, so a value
    // taken over within a few cycles can be missed. Only a pair value seen
    // before the pass value proves the order.
    uint32_t pair_value = diag_last_value(pair_word, kPairCount, kPairClass);
    uint32_t pass_value = diag_last_value(pass_word, 1, 1);
    int64_t  pair_seen  = -1;
    int64_t  pass_seen  = -1;
    for (const auto& sample : samples) {
      if (pair_seen < 0 && sample.first > window.close() && sample.second == pair_value) pair_seen = sample.first;
      if (pass_seen < 0 && sample.first > pass_close && sample.second == pass_value) pass_seen = sample.first;
    }
    if (pair_seen >= 0) {
      ++seen;
      expect(pair_seen - window.close() <= kPairReportBound,
             where + ": pair report in DIAG_LAST " + std::to_string(pair_seen - window.close()) +
                 " cycles after element 1's close");
    }
    bool overtook = pass_close < window.close() && pair_seen >= 0 && pass_seen > pair_seen;
    overtaken += overtook ? 1 : 0;
    std::printf("%s: pass element closed at %lld, shown at %lld; pair closed at %lld, shown at %lld%s\n",
                where.c_str(), static_cast<long long>(pass_close), static_cast<long long>(pass_seen),
                static_cast<long long>(window.close()), static_cast<long long>(pair_seen),
                overtook ? ", ahead of the pass report" : "");
  }
  bench.set_march(false, kMarchInterval);
  metric("pair_report_overtakes_rounds", double(overtaken));
  expect(seen * 2 >= rounds, "pair reports seen in DIAG_LAST in " + std::to_string(seen) + " of " +
                                 std::to_string(rounds) + " rounds");
  expect(overtaken >= 1, "no round in which a pair report went ahead of a waiting pass report");

  // one report per pair and per pass element with a failing bit
  expect_register(bench, reg::kMarchFailCount, fails_start + uint32_t(3 * rounds), "MARCH_FAIL_COUNT");
  bench.check_counts("after pair reports under the flood");
  bench.read_back(pairs);
  bench.read_back(passes);
}

// ============================================================================
// Repair chain with the CAM full
// ============================================================================

// A bank whose CAM holds 64 single-fault words with data written, and the
// words of its lowest entries, which are its victims in order.
struct FullBank {
  int                   bank = 0;
  std::vector<uint32_t> singles;
  std::vector<uint32_t> victims;
};

FullBank full_of_singles(Bench& bench, int bank, int first_row, int victims) {
  FullBank full;
  full.bank    = bank;
  full.singles = allocate(bench, bank, 64, false, first_row);
  for (uint32_t word : full.singles) write_word(bench, word, bench.random());
  bench.drain();
  for (int index = 0; index < victims; ++index) {
    CamEntry entry = read_cam_entry(bench, bank, index);
    expect(entry.state == HF_BISR_REMAP_STATE_VALID && !entry.multi && entry.cancellable,
           "entry " + std::to_string(index) + " is not a cancellable single-fault entry");
    full.victims.push_back(word_index(bank, int(entry.row)));
  }
  return full;
}

// Serves a two-fault word found by a host read while reads and writes to
// other words of its bank saturate the port. Returns the cycles from the
// array read that found it to the spare write, and the log position of the
// finding read.
int64_t serve_under_traffic(Bench& bench, uint32_t target, uint64_t data, const Timing& timing,
                            std::set<uint32_t> avoid, ArrayLog& log, std::set<uint32_t>& written,
                            size_t& mark) {
  int bank = RefModel::bank_of(target);
  avoid.insert(target);
  bool saturate = true;
  auto pressure = [&]() {
    if (!saturate) return;
    keep_bank_busy(bench, bank, avoid, written, true);
  };
  EveryCycle driver(bench, pressure);
  bench.ticks(60 + int64_t(bench.random_below(40)));
  auto probe = bench.make_read(bench.address_of(target), 0, 3, BurstIncr, 10);
  bench.submit(probe);
  mark = log.accesses.size();
  wait_for(bench, [&]() { return log.spare_write(bank, {data}, mark) != nullptr; }, 4000,
           "spare write of " + word_name(target));
  int64_t served = log.spare_write(bank, {data}, mark)->cycle;
  int64_t found  = probe->first_valid_cycle - 4 + timing.read_skew;
  saturate = false;
  bench.drain();
  std::printf("%s: found at %lld, served at %lld\n", word_name(target).c_str(), static_cast<long long>(found),
              static_cast<long long>(served));
  return served - found;
}

void expect_entry(Bench& bench, int bank, int index, uint32_t state, uint32_t word, bool multi,
                  const std::string& what) {
  CamEntry entry = read_cam_entry(bench, bank, index);
  expect(entry.state == state, what + ": entry " + std::to_string(index) + " in state " +
                                   std::to_string(entry.state) + ", expected " + std::to_string(state));
  if (state != HF_BISR_REMAP_STATE_VALID) return;
  expect(entry.row == uint32_t(RefModel::row_of(word)), what + ": entry " + std::to_string(index) + " holds row " +
                                                            std::to_string(entry.row) + ", expected " +
                                                            word_name(word));
  expect(entry.multi == multi, what + ": entry " + std::to_string(index) + " in the wrong region");
}

void expect_pointers(Bench& bench, int bank, int rc2f, int rc1f) {
  CamEntry entry = read_cam_entry(bench, bank, 0);
  expect(entry.rc2f == rc2f && entry.rc1f == rc1f, "RC2F " + std::to_string(entry.rc2f) + " and RC1F " +
                                                       std::to_string(entry.rc1f) + ", expected " +
                                                       std::to_string(rc2f) + " and " + std::to_string(rc1f));
}

// Writes of a victim's data, or of the 0x55 patterns of a full spare test,
// to a home row from a log position on
int home_writes(const ArrayLog& log, int bank, int row, size_t from, uint64_t data, bool& full_test) {
  int count = 0;
  for (size_t index = from; index < log.accesses.size(); ++index) {
    const auto& access = log.accesses[index];
    if (access.bank != bank || access.row != row || !access.write) continue;
    if (access.value.data == 0x5555555555555555ULL || access.value.data == 0xAAAAAAAAAAAAAAAAULL) {
      full_test = true;
    }
    Decoded read = hsiao::decode(access.value);
    if (!is_pattern(access.value) && read.klass != EccClass::Uncorrectable && read.data == data) ++count;
  }
  return count;
}

// The home rows of the first three victims gain two stuck cells after the
// victims were prepared. The retest of the pass finds them and moves them
// to the multi region before any repair, so the multi-fault word that
// follows cancels the fourth entry and meets the bound without a home-row
// test on its path.
void test_chain_victims_home_faulty(Bench& bench) {
  quiet_start(bench);
  int      bank = 6;
  FullBank full = full_of_singles(bench, bank, 900, 5);
  bench.ticks(400);
  for (int index = 0; index < 3; ++index) {
    int    row   = RefModel::row_of(full.victims[index]);
    auto   bits  = two_bits(bench);
    Code72 cells = bench.cells.peek(bank, row);
    stick(bench, bank, row, bits.first, !cells.bit(bits.first));
    stick(bench, bank, row, bits.second, cells.bit(bits.second));
  }

  // a pass start marks the victims for a retest of their home rows
  ArrayLog log(bench);
  bench.set_march(true, kMarchInterval);
  bench.ticks(3000);
  for (int index = 0; index < 3; ++index) {
    expect_entry(bench, bank, index, HF_BISR_REMAP_STATE_VALID, full.victims[index], true,
                 "before the repair, victim with a faulty home row");
  }
  for (int index = 3; index < 5; ++index) {
    expect_entry(bench, bank, index, HF_BISR_REMAP_STATE_VALID, full.victims[index], false,
                 "before the repair, victim with a good home row");
  }
  expect_pointers(bench, bank, 3, 2);

  uint64_t data   = 0;
  uint32_t target = prepare_two_fault(bench, word_index(bank, 2500), data);
  Timing   timing = calibrate(bench, word_index(bank, 3950));
  std::set<uint32_t> avoid(full.singles.begin(), full.singles.end());
  avoid.insert(word_index(bank, 3950));
  std::set<uint32_t> written;
  size_t  mark    = 0;
  int64_t latency = serve_under_traffic(bench, target, data, timing, avoid, log, written, mark);
  metric("chain_victims_home_faulty_cycles", double(latency));
  expect(latency <= kRepairBound, "multi-fault word served " + std::to_string(latency) + " cycles after its read");

  // no victim home row was tested or written on the path but the one cancelled
  for (int index = 0; index < 3; ++index) {
    int row = RefModel::row_of(full.victims[index]);
    for (size_t position = mark; position < log.accesses.size(); ++position) {
      const auto& access = log.accesses[position];
      expect(access.bank != bank || access.row != row,
             "home row of failed victim " + std::to_string(index) + " accessed on the repair path");
    }
    bool   full_test = false;
    uint64_t victim_data = bench.model.word(full.victims[index]).data;
    expect(home_writes(log, bank, row, 0, victim_data, full_test) == 0,
           "failed victim " + std::to_string(index) + " copied to its home row");
  }
  bool full_test = false;
  home_writes(log, bank, RefModel::row_of(full.victims[3]), mark, 0, full_test);
  expect(!full_test, "prepared victim given a full home-row test on the repair path");

  bench.set_march(false, kMarchInterval);
  bench.ticks(200);
  for (int index = 0; index < 3; ++index) {
    expect_entry(bench, bank, index, HF_BISR_REMAP_STATE_VALID, full.victims[index], true, "after the repair");
  }
  expect_entry(bench, bank, 3, HF_BISR_REMAP_STATE_VALID, target, true, "after the repair, cancelled entry");
  expect_entry(bench, bank, 4, HF_BISR_REMAP_STATE_VALID, full.victims[4], false, "after the repair");
  expect(mapped_entry_of(bench, full.victims[3]) < 0, word_name(full.victims[3]) + " still mapped");
  expect_pointers(bench, bank, 4, 3);
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  bench.read_back(full.singles);
  bench.read_back({target});
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
}

// The spare of the first victim holds a stuck cell that agrees with its
// word, so the copy-back is clean and the test of the freed spare fails. The
// spare is retired and the chain goes on with the second prepared victim.
void test_chain_freed_spare_faulty(Bench& bench) {
  quiet_start(bench);
  int      bank = 2;
  FullBank full = full_of_singles(bench, bank, 1400, 2);
  bench.ticks(400);
  Code72 spare = bench.cells.peek(bank, kHomeRows);
  int    bit   = int(bench.random_below(72));
  stick(bench, bank, kHomeRows, bit, spare.bit(bit));

  uint64_t data   = 0;
  uint32_t target = prepare_two_fault(bench, word_index(bank, 333), data);
  Timing   timing = calibrate(bench, word_index(bank, 3950));
  std::set<uint32_t> avoid(full.singles.begin(), full.singles.end());
  avoid.insert(word_index(bank, 3950));
  std::set<uint32_t> written;
  ArrayLog log(bench);
  size_t   mark    = 0;
  int64_t  latency = serve_under_traffic(bench, target, data, timing, avoid, log, written, mark);
  metric("chain_freed_spare_faulty_cycles", double(latency));
  expect(latency <= kRepairBound, "multi-fault word served " + std::to_string(latency) + " cycles after its read");

  bool full_test = false;
  home_writes(log, bank, RefModel::row_of(full.victims[1]), mark, 0, full_test);
  expect(!full_test, "second victim given a full home-row test on the repair path");
  bench.ticks(200);
  expect_entry(bench, bank, 0, HF_BISR_REMAP_STATE_RETIRED, 0, false, "after the repair, failed freed spare");
  expect_entry(bench, bank, 1, HF_BISR_REMAP_STATE_VALID, target, true, "after the repair, second victim");
  expect(mapped_entry_of(bench, full.victims[0]) < 0, word_name(full.victims[0]) + " still mapped");
  expect(mapped_entry_of(bench, full.victims[1]) < 0, word_name(full.victims[1]) + " still mapped");
  expect_pointers(bench, bank, 2, 1);
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  bench.read_back(full.singles);
  bench.read_back({target});
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
}

// The spare of the first victim holds a stuck cell and a soft flip, so the
// copy-back read is uncorrectable. Nothing is written home, the victim joins
// the multi region, and the chain goes on with the second prepared victim.
void test_chain_copy_uncorrectable(Bench& bench) {
  quiet_start(bench);
  int      bank = 7;
  FullBank full = full_of_singles(bench, bank, 1700, 2);
  bench.ticks(400);
  Code72 spare = bench.cells.peek(bank, kHomeRows);
  stick(bench, bank, kHomeRows, 20, !spare.bit(20));
  bench.cells.flip(bank, kHomeRows, 45);
  bench.model.note_soft_errors(full.victims[0], 1);

  uint64_t data   = 0;
  uint32_t target = prepare_two_fault(bench, word_index(bank, 777), data);
  Timing   timing = calibrate(bench, word_index(bank, 3950));
  std::set<uint32_t> avoid(full.singles.begin(), full.singles.end());
  avoid.insert(word_index(bank, 3950));
  std::set<uint32_t> written;
  ArrayLog log(bench);
  size_t   mark    = 0;
  int64_t  latency = serve_under_traffic(bench, target, data, timing, avoid, log, written, mark);
  metric("chain_copy_uncorrectable_cycles", double(latency));
  expect(latency <= kRepairBound, "multi-fault word served " + std::to_string(latency) + " cycles after its read");

  bool full_test = false;
  for (const auto& access : log.of_row(bank, RefModel::row_of(full.victims[0]))) {
    expect(!access.write || is_pattern(access.value), "uncorrectable spare word copied to the home row");
  }
  home_writes(log, bank, RefModel::row_of(full.victims[1]), mark, 0, full_test);
  expect(!full_test, "second victim given a full home-row test on the repair path");
  bench.ticks(200);
  expect_entry(bench, bank, 0, HF_BISR_REMAP_STATE_VALID, full.victims[0], true, "after the repair, first victim");
  expect_entry(bench, bank, 1, HF_BISR_REMAP_STATE_VALID, target, true, "after the repair, second victim");
  expect(mapped_entry_of(bench, full.victims[1]) < 0, word_name(full.victims[1]) + " still mapped");
  expect_pointers(bench, bank, 2, 1);
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");

  // the victim stays flagged until a full write, never silently wrong
  uint64_t errors = bench.axi.r_errors;
  bench.read_back({full.victims[0]});
  expect(bench.axi.r_errors > errors, "victim with an uncorrectable spare read without a flag");
  write_word(bench, full.victims[0], bench.random());
  bench.drain();
  bench.read_back(full.singles);
  bench.read_back({target});
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
}

// ============================================================================
// Cancellation on a restored table during the sweep
// ============================================================================

// Reads every word in bursts of 256 and expects zero with OKAY
void expect_all_zero(Bench& bench, const std::string& where) {
  std::vector<TxnPtr> reads;
  for (uint32_t first = 0; first < kWords; first += 256) {
    reads.push_back(bench.make_read(bench.address_of(first), 255, 3, BurstIncr, uint32_t(bench.random_below(16))));
    bench.submit(reads.back());
    while (bench.axi.reads_pending() > 4) bench.tick();
  }
  bench.drain();
  for (size_t burst = 0; burst < reads.size(); ++burst) {
    for (uint32_t beat = 0; beat < 256; ++beat) {
      uint32_t word = uint32_t(burst) * 256 + beat;
      uint32_t resp = reads[burst]->beat_resp[beat];
      uint64_t data = reads[burst]->beat_data[beat];
      expect(resp == RespOkay && data == 0, where + ": bank " + std::to_string(RefModel::bank_of(word)) + " row " +
                                                std::to_string(RefModel::row_of(word)) + " read " + hex64(data) +
                                                " resp " + std::to_string(resp) + ", expected zero with OKAY");
    }
  }
  expect_register(bench, reg::kHostUeCount, 0, where + ": HOST_UE_COUNT");
  expect_register(bench, reg::kHostCeCount, 0, where + ": HOST_CE_COUNT");
}

// A full table restored in the order of rows, so that the last row lands in
// entry 0, checked before GO. The log is emptied and the interrupt status
// cleared for the steps that follow.
void expect_restored_table(Bench& bench, int bank, const std::vector<int>& rows) {
  for (int index = 0; index < 64; ++index) {
    CamEntry    entry = read_cam_entry(bench, bank, index);
    std::string name  = "restored entry " + std::to_string(index);
    expect(entry.state == HF_BISR_REMAP_STATE_VALID && entry.row == uint32_t(rows[size_t(63 - index)]) &&
               !entry.multi && entry.cancellable,
           name + " is state " + std::to_string(entry.state) + " row " + std::to_string(entry.row) +
               (entry.multi ? " multi" : " single") + (entry.cancellable ? " cancellable" : "") +
               ", expected a cancellable single-fault entry of row " + std::to_string(rows[size_t(63 - index)]));
    expect(entry.rc2f == 0 && entry.rc1f == -1, name + " shows RC2F " + std::to_string(entry.rc2f) +
                                                    " and RC1F " + std::to_string(entry.rc1f));
  }
  expect_register(bench, reg::kRepairCount, 64, "REPAIR_COUNT after the restore");
  expect((bench.apb_read(reg::kStatus) & HF_BISR_STATUS_INIT_DONE_MASK) == 0, "INIT_DONE before GO");
  pop_log(bench);
  bench.apb_write(reg::kIrqStatus, HF_BISR_IRQ_ALL);
}

// Cycles from the sweep start to the setup phase of the first STATUS read
// that shows INIT_DONE
int64_t sweep_cycles(Bench& bench, int64_t start, const std::string& where) {
  for (;;) {
    uint32_t status  = bench.apb_read(reg::kStatus);
    int64_t  elapsed = bench.cycle - 1 - start;
    expect(elapsed < 100000, where + ": sweep not finished");
    if (status & HF_BISR_STATUS_INIT_DONE_MASK) return elapsed;
  }
}

// Terms of the sweep bound of section 3.4
constexpr int64_t kSweepCycles           = 4200;
constexpr int64_t kSweepRepairCycles     = 24;
constexpr int64_t kSweepCancelPerSingle  = 20;
constexpr int64_t kSweepCancelCycles     = 32;
constexpr int64_t kSweepFailedTestCycles = 31;

// Cycle of the first access of a kind to a row from a log position on, with
// the value when one is given, or -1
int64_t first_access(const ArrayLog& log, int bank, int row, bool write, size_t from,
                     const Code72* value = nullptr) {
  for (size_t index = from; index < log.accesses.size(); ++index) {
    const Access& access = log.accesses[index];
    if (access.bank != bank || access.row != row || access.write != write) continue;
    if (value == nullptr || access.value == *value) return access.cycle;
  }
  return -1;
}

// A full table of single-fault entries is restored in bank 6, with row 1000
// in entry 0 and row 4000 in entry 1, and a multi-fault allocation of row 20
// cancels during the sweep while the spare of entry 0 holds two stuck cells,
// pinned before GO or after the sweep has written zeros into it. Before
// INIT_DONE a word holds zero or nothing, so either way the victim is
// cancelled with the zero codeword written home, its freed spare is
// retired, and the second victim gives its spare to row 20. Rows 4000 and
// 20 power up with clean code words, so that only the first victim's spare
// reads uncorrectable.
void restore_cancel_spare_bad(Bench& bench, bool swept) {
  constexpr int kBank     = 6;
  constexpr int kWitness  = 7;  // no mapping, so its home rows show the sweep
  constexpr int kFirstRow = 1000;
  constexpr int kNextRow  = 4000;
  constexpr int kMultiRow = 20;
  const std::string where = swept ? "swept spare" : "unswept spare";
  const uint32_t    multi = word_index(kBank, kMultiRow);
  const Code72      zero  = hsiao::encode(0);

  // reset with the sweep held
  bench.top->boot_march_en_i = 0;
  bench.assert_reset();
  bench.cells.poke(kBank, kNextRow, hsiao::encode(bench.random()));
  bench.cells.poke(kBank, kMultiRow, hsiao::encode(bench.random()));
  bench.ticks(5);
  bench.release_reset(true);
  ArrayLog log(bench);

  // restore, the first victim's row last so that it lands in entry 0
  std::vector<int> rows;
  std::set<int>    used = {kFirstRow, kNextRow, kMultiRow};
  while (rows.size() < 62) {
    int row = int(bench.random_below(kHomeRows));
    if (used.insert(row).second) rows.push_back(row);
  }
  rows.push_back(kNextRow);
  rows.push_back(kFirstRow);
  for (int row : rows) {
    wait_for(bench, [&]() { return !alloc_busy(bench); }, 20000, "REMAP_ALLOC idle while held");
    bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word_index(kBank, row), false));
    bench.model.touch(word_index(kBank, row));
  }
  bench.model.touch(multi);
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= 64; }, 40000, "64 restored entries");
  bench.ticks(2000);
  expect_restored_table(bench, kBank, rows);

  // unswept: the spare holds the restored home contents, pinned uncorrectable
  std::pair<int, int> bits;
  if (!swept) {
    Code72 held = bench.cells.peek(kBank, kHomeRows);
    Code72 pinned;
    for (int tries = 0;; ++tries) {
      expect(tries < 100, "no two cells make the spare of entry 0 uncorrectable");
      bits   = two_bits(bench);
      pinned = held;
      pinned.flip_bit(bits.first);
      pinned.flip_bit(bits.second);
      if (hsiao::decode(pinned).klass == EccClass::Uncorrectable) break;
    }
    stick(bench, kBank, kHomeRows, bits.first, pinned.bit(bits.first));
    stick(bench, kBank, kHomeRows, bits.second, pinned.bit(bits.second));
  }

  size_t go_mark = log.mark();
  bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
  int64_t start = bench.cycle;

  // swept: zeros in the spare, then two cells stuck at one
  int64_t spare_swept = -1;
  if (swept) {
    wait_for(bench, [&]() {
      spare_swept = first_access(log, kBank, kHomeRows, true, go_mark, &zero);
      return spare_swept >= 0;
    }, kSweepCycles, "sweep write into the spare of entry 0");
    bits = two_bits(bench);
    stick(bench, kBank, kHomeRows, bits.first, true);
    stick(bench, kBank, kHomeRows, bits.second, true);
  }

  // multi-fault allocation during the sweep
  expect(!alloc_busy(bench), "REMAP_ALLOC busy after GO");
  size_t  alloc_mark  = log.mark();
  int64_t alloc_cycle = bench.cycle;
  bench.apb_write(reg::kRemapAlloc, remap_alloc_value(multi, true));
  expect(first_access(log, kWitness, kNextRow, true, go_mark, &zero) < 0,
         where + ": the sweep reached row 4000 before the multi-fault allocation");
  if (!swept) {
    expect(first_access(log, kWitness, kFirstRow, true, go_mark, &zero) < 0,
           where + ": the sweep reached row 1000 before the multi-fault allocation");
  }

  // sweep length
  int64_t length = sweep_cycles(bench, start, where);
  int64_t bound = kSweepCycles + kSweepCancelPerSingle * 64 + kSweepCancelCycles + kSweepFailedTestCycles;
  metric(std::string("restore_cancel_") + (swept ? "swept" : "unswept") + "_sweep_cycles", double(length));
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= 65; }, 4000, where + ": repair of row 20");
  bench.ticks(200);

  // the first victim's copy-back against the sweep of its row
  int64_t copy_back  = first_access(log, kBank, kHomeRows, false, alloc_mark);
  int64_t row_swept  = first_access(log, kWitness, kFirstRow, true, go_mark, &zero);
  int64_t next_copy  = first_access(log, kBank, kHomeRows + 1, false, alloc_mark);
  int64_t next_swept = first_access(log, kWitness, kNextRow, true, go_mark, &zero);
  std::printf("%s: cells %d and %d, GO at %lld, spare of entry 0 swept at %lld, allocation at %lld, "
              "entry 0 spare read at %lld, row 1000 swept at %lld, entry 1 spare read at %lld, "
              "row 4000 swept at %lld, INIT_DONE after %lld cycles (bound %lld)\n",
              where.c_str(), bits.first, bits.second, static_cast<long long>(start),
              static_cast<long long>(spare_swept), static_cast<long long>(alloc_cycle),
              static_cast<long long>(copy_back), static_cast<long long>(row_swept),
              static_cast<long long>(next_copy), static_cast<long long>(next_swept),
              static_cast<long long>(length), static_cast<long long>(bound));
  expect(copy_back >= 0, where + ": the spare of entry 0 was never read after the allocation");
  if (!swept) {
    expect(row_swept > copy_back, where + ": the sweep wrote row 1000 in cycle " + std::to_string(row_swept) +
                                      ", before the copy-back read in cycle " + std::to_string(copy_back));
  }
  auto spare_reads = log.of_row(kBank, kHomeRows, alloc_mark, 0);
  expect(hsiao::decode(spare_reads.front().value).klass == EccClass::Uncorrectable,
         where + ": the copy-back read of entry 0 was not uncorrectable");

  // remap table
  for (int index = 0; index < 64; ++index) {
    CamEntry    entry = read_cam_entry(bench, kBank, index);
    std::string name  = where + ": entry " + std::to_string(index);
    expect(entry.rc2f == 2 && entry.rc1f == 1, name + " shows RC2F " + std::to_string(entry.rc2f) + " and RC1F " +
                                                   std::to_string(entry.rc1f) + ", expected 2 and 1");
    if (index == 0) {
      expect(entry.state == HF_BISR_REMAP_STATE_RETIRED,
             name + " is state " + std::to_string(entry.state) + ", expected retired after its freed spare failed");
      continue;
    }
    int  row          = index == 0 ? kFirstRow : index == 1 ? kMultiRow : rows[size_t(63 - index)];
    bool multi_region = index < 2;
    expect(entry.state == HF_BISR_REMAP_STATE_VALID && entry.row == uint32_t(row) && entry.multi == multi_region &&
               entry.cancellable == !multi_region,
           name + " is state " + std::to_string(entry.state) + " row " + std::to_string(entry.row) +
               (entry.multi ? " MULTI 1" : " MULTI 0") + (entry.cancellable ? " CANCELLABLE 1" : " CANCELLABLE 0") +
               ", expected valid row " + std::to_string(row) + (multi_region ? " MULTI 1 CANCELLABLE 0" :
                                                                               " MULTI 0 CANCELLABLE 1"));
  }

  // counters, interrupt and log
  expect_register(bench, reg::kRepairCount, 65, where + ": REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, where + ": UNREPAIRED_COUNT");
  expect_register(bench, reg::kDeferredCount, 0, where + ": DEFERRED_COUNT");
  expect_register(bench, reg::kIrqStatus, HF_BISR_IRQ_REPAIRED | HF_BISR_IRQ_LOG_PENDING, where + ": IRQ_STATUS");
  auto records = pop_log(bench);
  expect(records.size() == 1 && records[0].kind == HF_BISR_LOG_REPAIRED && records[0].bank == kBank &&
             records[0].row == kMultiRow && records[0].entry == 1,
         where + ": error log, expected one REPAIRED record of bank 6 row 20 entry 1:" + listing(records));

  // array: the cancelled victim's home row ends with zeros
  auto          first_home_writes = log.of_row(kBank, kFirstRow, alloc_mark, 1);
  const Access* last              = first_home_writes.empty() ? nullptr : &first_home_writes.back();
  expect(last != nullptr && last->value == zero && last->cycle > copy_back,
         where + ": home row 1000 not written with zeros after its copy-back");
  expect(bench.cells.peek(kBank, kFirstRow) == zero, where + ": home row 1000 does not hold zeros");
  expect(bench.cells.peek(kBank, kNextRow) == zero, where + ": home row 4000 does not hold zeros");
  expect(bench.cells.peek(kBank, kHomeRows + 1) == zero, where + ": spare of entry 1 does not hold zeros");

  // every word zero with OKAY
  expect_all_zero(bench, where);

  expect(length <= bound, where + ": STATUS.INIT_DONE read 1 " + std::to_string(length) +
                              " cycles after the sweep start, bound " + std::to_string(bound));
}

void test_restore_cancel_swept_spare_bad(Bench& bench) { restore_cancel_spare_bad(bench, true); }

void test_restore_cancel_unswept_spare_bad(Bench& bench) { restore_cancel_spare_bad(bench, false); }

// ============================================================================
// Victim skipped during the sweep
// ============================================================================

// Whether a row took the four patterns of a spare test from a log position
// on, with a read after the last of them
bool took_spare_test(const ArrayLog& log, int bank, int row, size_t from) {
  const uint64_t patterns[] = {0, ~0ULL, 0x5555555555555555ULL, 0xAAAAAAAAAAAAAAAAULL};
  unsigned written = 0;
  bool     read    = false;
  for (const Access& access : log.of_row(bank, row, from)) {
    if (!access.write) {
      read = read || written == 0xF;
      continue;
    }
    for (int index = 0; index < 4; ++index) {
      if (access.value.data == patterns[index] && access.value.check == uint8_t(patterns[index])) {
        written |= 1u << index;
      }
    }
  }
  return written == 0xF && read;
}

// Distinct rows of a full restored bank whose first two victims lie out of
// the sweep's reach early in it: the restore order ends with the second and
// then the first victim, so that the first lands in entry 0
struct SkipRows {
  int              first_row;
  int              next_row;
  int              multi_row;
  std::vector<int> rows;
};

SkipRows pick_skip_rows(Bench& bench) {
  std::set<int> used;
  auto pick = [&](int lowest) {
    for (;;) {
      int row = lowest + int(bench.random_below(uint64_t(kHomeRows - lowest)));
      if (used.insert(row).second) return row;
    }
  };
  SkipRows picked;
  picked.first_row = pick(kHomeRows / 4);
  picked.next_row  = pick(kHomeRows / 4);
  picked.multi_row = pick(0);
  while (picked.rows.size() < 62) picked.rows.push_back(pick(0));
  picked.rows.push_back(picked.next_row);
  picked.rows.push_back(picked.first_row);
  return picked;
}

// A full restored bank after a multi-fault allocation that skipped entry 0
// and cancelled entry 1 during the sweep: both spares hold zeros, both
// entries hold the multi region, not cancellable, and every other entry is
// as restored, with one repair more than the restore.
void expect_after_skip(Bench& bench, int bank, int first_row, int multi_row, const std::vector<int>& rows) {
  const Code72 zero = hsiao::encode(0);
  expect(bench.cells.peek(bank, kHomeRows) == zero, "the spare of entry 0 does not hold zeros");
  expect(bench.cells.peek(bank, kHomeRows + 1) == zero, "the spare of entry 1 does not hold zeros");
  for (int index = 0; index < 64; ++index) {
    CamEntry    entry = read_cam_entry(bench, bank, index);
    std::string name  = "entry " + std::to_string(index);
    expect(entry.rc2f == 2 && entry.rc1f == 1, name + " shows RC2F " + std::to_string(entry.rc2f) + " and RC1F " +
                                                   std::to_string(entry.rc1f) + ", expected 2 and 1");
    int  row          = index == 0 ? first_row : index == 1 ? multi_row : rows[size_t(63 - index)];
    bool multi_region = index < 2;
    expect(entry.state == HF_BISR_REMAP_STATE_VALID && entry.row == uint32_t(row) && entry.multi == multi_region &&
               entry.cancellable == !multi_region,
           name + " is state " + std::to_string(entry.state) + " row " + std::to_string(entry.row) +
               (entry.multi ? " MULTI 1" : " MULTI 0") + (entry.cancellable ? " CANCELLABLE 1" : " CANCELLABLE 0") +
               ", expected valid row " + std::to_string(row) + (multi_region ? " MULTI 1 CANCELLABLE 0" :
                                                                               " MULTI 0 CANCELLABLE 1"));
  }

  // counters and interrupt
  expect_register(bench, reg::kRepairCount, 65, "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  expect_register(bench, reg::kDeferredCount, 0, "DEFERRED_COUNT");
  expect_register(bench, reg::kIrqStatus, HF_BISR_IRQ_REPAIRED | HF_BISR_IRQ_LOG_PENDING, "IRQ_STATUS");
}

// A full table of single-fault entries is restored in bank 3, and once the
// home rows of entries 0 and 1 have passed their tests ahead of need, two
// cells of the home row of entry 0 are pinned stuck. A multi-fault
// allocation early in the sweep then cancels. The zeros and ones of the
// first copy-back show two failing bits, so entry 0 is skipped, keeps its
// word in its spare and joins the multi region, and entry 1 is cancelled and
// gives its spare to the new row. Both victims' rows lie beyond the sweep
// at the allocation.
void test_restore_cancel_skip_home_bad(Bench& bench) {
  constexpr int     kBank    = 3;
  constexpr int     kWitness = 4;  // no mapping, so its home rows show the sweep
  const std::string where    = "restore_cancel_skip_home_bad";
  const Code72      zero     = hsiao::encode(0);
  Code72            ones;
  ones.data  = ~0ULL;
  ones.check = 0xFF;

  // the victims' rows out of the sweep's reach at the allocation
  const SkipRows          picked    = pick_skip_rows(bench);
  const int               first_row = picked.first_row;
  const int               next_row  = picked.next_row;
  const int               multi_row = picked.multi_row;
  const std::vector<int>& rows      = picked.rows;
  const uint32_t          multi     = word_index(kBank, multi_row);

  // reset with the sweep held
  bench.top->boot_march_en_i = 0;
  bench.assert_reset();
  bench.ticks(5);
  bench.release_reset(true);
  ArrayLog log(bench);

  // restore, the first victim's row last so that it lands in entry 0
  for (int row : rows) {
    wait_for(bench, [&]() { return !alloc_busy(bench); }, 20000, "REMAP_ALLOC idle while held");
    bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word_index(kBank, row), false));
    bench.model.touch(word_index(kBank, row));
  }
  bench.model.touch(multi);
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= 64; }, 40000, "64 restored entries");

  // The table filled with the migration into the spare of entry 0, its last
  // write before GO. Both victims are prepared once their home rows have
  // taken a full spare test after it.
  int64_t filled = -1;
  for (const Access& access : log.of_row(kBank, kHomeRows, 0, 1)) filled = access.cycle;
  expect(filled >= 0, "no write into the spare of entry 0 during the restore");
  size_t fill_mark = log.after(filled);
  wait_for(bench, [&]() {
    return took_spare_test(log, kBank, first_row, fill_mark) && took_spare_test(log, kBank, next_row, fill_mark);
  }, 4000, "home-row tests of entries 0 and 1 after the table filled");
  int64_t prepared = bench.cycle;
  bench.ticks(20);
  expect_restored_table(bench, kBank, rows);

  // Two stuck cells in the home row of entry 0. Whatever their values, the
  // zeros and the ones of the copy-back find two failing bits between them.
  auto bits         = two_bits(bench);
  bool first_value  = bench.random_below(2) != 0;
  bool second_value = bench.random_below(2) != 0;
  stick(bench, kBank, first_row, bits.first, first_value);
  stick(bench, kBank, first_row, bits.second, second_value);

  // GO, then the multi-fault allocation
  size_t go_mark = log.mark();
  bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
  int64_t start = bench.cycle;
  expect(!alloc_busy(bench), "REMAP_ALLOC busy after GO");
  size_t  alloc_mark  = log.mark();
  int64_t alloc_cycle = bench.cycle;
  bench.apb_write(reg::kRemapAlloc, remap_alloc_value(multi, true));

  // sweep length
  int64_t length = sweep_cycles(bench, start, where);
  int64_t done  = bench.cycle - 1;
  int64_t bound = kSweepCycles + kSweepCancelPerSingle * 64 + kSweepCancelCycles;
  metric("restore_cancel_skip_home_bad_sweep_cycles", double(length));
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= 65; }, 4000,
           "repair of row " + std::to_string(multi_row));
  bench.ticks(200);

  // the two copy-backs, each opened by the read of its victim's spare
  int64_t first_copy = first_access(log, kBank, kHomeRows, false, alloc_mark);
  int64_t next_copy  = first_access(log, kBank, kHomeRows + 1, false, alloc_mark);
  int64_t first_swept = first_access(log, kWitness, first_row, true, go_mark, &zero);
  int64_t next_swept  = first_access(log, kWitness, next_row, true, go_mark, &zero);
  auto    first_home  = log.of_row(kBank, first_row, go_mark);
  int64_t held        = first_home.empty() || first_copy < 0 ? -1 : first_home.back().cycle - first_copy + 1;

  // the sweep's zeros in the spare of entry 0 after the skip
  int64_t spare_swept = -1;
  for (const Access& access : log.of_row(kBank, kHomeRows, alloc_mark, 1)) {
    if (access.cycle > first_copy && access.cycle <= done && access.value == zero) spare_swept = access.cycle;
  }

  std::printf("%s: rows %d and %d in entries 0 and 1, row %d allocated, cells %d and %d stuck at %d and %d, "
              "table filled at %lld, victims prepared at %lld, GO at %lld, allocation at %lld, entry 0 spare "
              "read at %lld, its home row last accessed at %lld, entry 1 spare read at %lld, row %d swept at "
              "%lld, row %d swept at %lld, spare of entry 0 swept at %lld, INIT_DONE after %lld cycles "
              "(bound %lld)\n",
              where.c_str(), first_row, next_row, multi_row, bits.first, bits.second, int(first_value),
              int(second_value), static_cast<long long>(filled), static_cast<long long>(prepared),
              static_cast<long long>(start), static_cast<long long>(alloc_cycle), static_cast<long long>(first_copy),
              static_cast<long long>(first_home.empty() ? -1 : first_home.back().cycle),
              static_cast<long long>(next_copy), first_row, static_cast<long long>(first_swept), next_row,
              static_cast<long long>(next_swept), static_cast<long long>(spare_swept),
              static_cast<long long>(length), static_cast<long long>(bound));
  metric("restore_cancel_skip_home_bad_copy_back_cycles", double(held));
  metric("restore_cancel_skip_home_bad_next_victim_cycles", double(next_copy - first_copy));

  // the skipped copy-back, zeros and ones home and nothing else
  expect(first_copy >= 0, "the spare of entry 0 was never read after the allocation");
  expect(next_copy > first_copy, "the copy-back of entry 1 at " + std::to_string(next_copy) +
                                     " did not follow that of entry 0 at " + std::to_string(first_copy));
  expect(first_swept > first_copy, "the sweep reached row " + std::to_string(first_row) + " in cycle " +
                                       std::to_string(first_swept) + ", before the copy-back of entry 0");
  expect(next_swept > next_copy, "the sweep reached row " + std::to_string(next_row) + " in cycle " +
                                     std::to_string(next_swept) + ", before the copy-back of entry 1");
  std::vector<Access> home_writes_seen;
  std::vector<Access> home_reads_seen;
  for (const Access& access : first_home) {
    expect(access.cycle >= first_copy && access.cycle < next_copy,
           "home row " + std::to_string(first_row) + " of entry 0 accessed in cycle " +
               std::to_string(access.cycle) + ", outside its copy-back");
    (access.write ? home_writes_seen : home_reads_seen).push_back(access);
  }
  std::string written;
  for (const Access& access : home_writes_seen) written += " " + hex64(access.value.data);
  expect(home_writes_seen.size() == 2 && home_writes_seen[0].value == zero && home_writes_seen[1].value == ones,
         "home row " + std::to_string(first_row) + " of the skipped victim written with" + written +
             ", expected zeros and ones alone");
  expect(home_reads_seen.size() == 2, "home row " + std::to_string(first_row) + " read " +
                                          std::to_string(home_reads_seen.size()) + " times, expected 2");
  Code72 failing;
  failing.data  = home_reads_seen[0].value.data | ~home_reads_seen[1].value.data;
  failing.check = uint8_t(home_reads_seen[0].value.check | ~home_reads_seen[1].value.check);
  expect(popcount(failing) == 2, "the zeros and ones of home row " + std::to_string(first_row) + " show " +
                                     std::to_string(popcount(failing)) + " failing bits, expected 2");

  // the cancelled copy-back writes the zero codeword home after its ones
  int64_t ones_home = first_access(log, kBank, next_row, true, alloc_mark, &ones);
  int64_t zero_home = first_access(log, kBank, next_row, true, log.after(ones_home), &zero);
  expect(ones_home > next_copy && zero_home > ones_home,
         "no zero codeword written to home row " + std::to_string(next_row) + " after the ones of its copy-back");
  expect(bench.cells.peek(kBank, next_row) == zero, "home row " + std::to_string(next_row) + " does not hold zeros");

  // entry 0's word stays in its spare, which the sweep writes
  expect(spare_swept > 0, "the sweep wrote no zeros into the spare of entry 0 after the skip");
  expect_after_skip(bench, kBank, first_row, multi_row, rows);

  // error log
  auto records = pop_log(bench);
  expect(records.size() == 1 && records[0].kind == HF_BISR_LOG_REPAIRED && records[0].bank == kBank &&
             records[0].row == multi_row && records[0].entry == 1,
         "error log, expected one REPAIRED record of bank 3 row " + std::to_string(multi_row) + " entry 1:" +
             listing(records));

  // every word zero, and the skipped victim's home row left alone
  expect_all_zero(bench, where);
  expect(log.of_row(kBank, first_row, log.after(next_copy)).empty(),
         "home row " + std::to_string(first_row) + " of the skipped victim accessed after the cancellation");

  expect(length <= bound, "STATUS.INIT_DONE read 1 " + std::to_string(length) +
                              " cycles after the sweep start, bound " + std::to_string(bound));
}

// ============================================================================
// Unprepared victim skipped during the sweep
// ============================================================================

// Raw patterns of the spare test in their order, check bits included
Code72 test_pattern(int index) {
  const uint64_t patterns[] = {0, ~0ULL, 0x5555555555555555ULL, 0xAAAAAAAAAAAAAAAAULL};
  Code72         value;
  value.data  = patterns[index];
  value.check = uint8_t(patterns[index]);
  return value;
}

// Position in a row's accesses of a spare test on the repair path that
// passed: the four patterns each written and read back, three more reads of
// the last, all in consecutive cycles. -1 when there is none.
int path_test_position(const std::vector<Access>& home) {
  for (size_t first = 0; first + kPathTestAccesses <= home.size(); ++first) {
    bool match = true;
    for (int slot = 0; slot < kPathTestAccesses && match; ++slot) {
      const Access& access = home[first + size_t(slot)];
      bool          write  = slot < 8 && slot % 2 == 0;
      match = access.cycle == home[first].cycle + slot && access.write == write &&
              access.value == test_pattern(std::min(slot, 7) / 2);
    }
    if (match) return int(first);
  }
  return -1;
}

// A full table of single-fault entries is restored in bank 5, the last
// restore written just before GO and a multi-fault allocation as soon as
// that restore has locked its word. The command then replaces or cuts the
// preparation of the new entry 0, so the first victim's home row is tested
// on the path. Two cells of that row are pinned stuck right after its test
// has passed, so the zeros and ones of the copy-back show two failing bits,
// entry 0 is skipped and joins the multi region, and entry 1 is cancelled
// for the new row. The victims' rows lie beyond the sweep at the allocation.
void test_restore_cancel_skip_unprepared(Bench& bench) {
  constexpr int     kBank    = 5;
  constexpr int     kWitness = 2;  // no mapping, so its home rows show the sweep
  const std::string where    = "restore_cancel_skip_unprepared";
  const Code72      zero     = hsiao::encode(0);
  const Code72      ones     = test_pattern(1);

  // the victims' rows out of the sweep's reach at the allocation
  const SkipRows          picked    = pick_skip_rows(bench);
  const int               first_row = picked.first_row;
  const int               next_row  = picked.next_row;
  const int               multi_row = picked.multi_row;
  const std::vector<int>& rows      = picked.rows;
  const uint32_t          multi     = word_index(kBank, multi_row);

  // reset with the sweep held
  bench.top->boot_march_en_i = 0;
  bench.assert_reset();
  bench.ticks(5);
  bench.release_reset(true);
  ArrayLog log(bench);

  // 63 restores, entry 0 left free
  for (size_t index = 0; index + 1 < rows.size(); ++index) {
    wait_for(bench, [&]() { return !alloc_busy(bench); }, 20000, "REMAP_ALLOC idle while held");
    bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word_index(kBank, rows[index]), false));
    bench.model.touch(word_index(kBank, rows[index]));
  }
  bench.model.touch(word_index(kBank, first_row));
  bench.model.touch(multi);
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= 63; }, 40000, "63 restored entries");
  bench.ticks(200);
  for (int index = 0; index < 64; ++index) {
    CamEntry entry = read_cam_entry(bench, kBank, index);
    bool     held  = index > 0 && entry.state == HF_BISR_REMAP_STATE_VALID &&
                entry.row == uint32_t(rows[size_t(63 - index)]) && !entry.multi && entry.cancellable;
    expect(index == 0 ? entry.state == HF_BISR_REMAP_STATE_FREE : held,
           "restored entry " + std::to_string(index) + " is state " + std::to_string(entry.state) + " row " +
               std::to_string(entry.row) + (entry.multi ? " multi" : " single") +
               (entry.cancellable ? " cancellable" : ""));
    expect(entry.rc2f == 0 && entry.rc1f == 0, "restored entry " + std::to_string(index) + " shows RC2F " +
                                                   std::to_string(entry.rc2f) + " and RC1F " +
                                                   std::to_string(entry.rc1f) + ", expected 0 and 0");
  }
  pop_log(bench);
  bench.apb_write(reg::kIrqStatus, HF_BISR_IRQ_ALL);

  // Two cells of the first victim's home row stick in the cycle after the
  // fourth read that follows its complement pattern, which only a test on
  // the path makes, and so before the copy-back writes its zeros there.
  auto    bits         = two_bits(bench);
  bool    first_value  = bench.random_below(2) != 0;
  bool    second_value = bench.random_below(2) != 0;
  size_t  fill_mark    = log.mark();
  size_t  scanned      = fill_mark;
  int     reads_after  = -1;
  int64_t pinned       = -1;
  EveryCycle pin(bench, [&]() {
    for (; pinned < 0 && scanned < log.accesses.size(); ++scanned) {
      const Access& access = log.accesses[scanned];
      if (access.bank != kBank || access.row != first_row) continue;
      if (access.write) {
        reads_after = access.value == test_pattern(3) ? 0 : -1;
      } else if (reads_after >= 0 && ++reads_after == 4) {
        stick(bench, kBank, first_row, bits.first, first_value);
        stick(bench, kBank, first_row, bits.second, second_value);
        pinned = bench.cycle;
      }
    }
  });

  // last restore and GO, then the multi-fault allocation once it has read its word
  expect(!alloc_busy(bench), "REMAP_ALLOC busy after 63 restores");
  bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word_index(kBank, first_row), false));
  bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
  int64_t start   = bench.cycle;
  size_t  go_mark = log.mark();
  wait_for(bench, [&]() { return !log.of_row(kBank, first_row, fill_mark, 0).empty(); }, 200,
           "locked read of row " + std::to_string(first_row) + " by its restore");
  int64_t locked = log.of_row(kBank, first_row, fill_mark, 0).front().cycle;

  // The allocation is written without a BUSY poll. The preparation of entry
  // 0 runs one access a cycle, and the two cycles of a poll would leave the
  // command a single access before that test ends.
  size_t  alloc_mark  = log.mark();
  int64_t alloc_cycle = bench.cycle;
  expect(!bench.apb(true, reg::kRemapAlloc, remap_alloc_value(multi, true)).slverr,
         "multi-fault allocation refused with PSLVERR after the last restore had read its word");

  // sweep length, with the last restore and the cancellation both in the sweep
  int64_t length = sweep_cycles(bench, start, where);
  int64_t done   = bench.cycle - 1;
  int64_t bound  = kSweepCycles + kSweepRepairCycles + kSweepCancelPerSingle * 64 + kSweepCancelCycles;
  metric("restore_cancel_skip_unprepared_sweep_cycles", double(length));
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= 65; }, 4000,
           "repair of row " + std::to_string(multi_row));
  bench.ticks(200);

  // the first victim's home row from the last restore on
  auto first_home = log.of_row(kBank, first_row, fill_mark);
  std::string seen;
  for (const Access& access : first_home) {
    seen += "\n  " + std::to_string(access.cycle) + (access.write ? " write " : " read ") +
            hex64(access.value.data) + " " + std::to_string(access.value.check);
  }
  int position = path_test_position(first_home);
  expect(position >= 0, "no passing spare test of " + std::to_string(kPathTestAccesses) + " accesses on home row " +
                            std::to_string(first_row) + " of entry 0 after the last restore:" + seen);
  const int64_t test_first = first_home[size_t(position)].cycle;
  const int64_t test_last  = test_first + kPathTestAccesses - 1;

  // the copy-back of entry 0, then the first access of the chain to entry 1
  int64_t first_copy  = first_access(log, kBank, kHomeRows, false, log.after(test_last));
  size_t  copy_mark   = log.after(first_copy);
  int64_t next_test   = first_access(log, kBank, next_row, true, copy_mark);
  int64_t next_copy   = first_access(log, kBank, kHomeRows + 1, false, copy_mark);
  int64_t next_start  = next_test >= 0 && next_test < next_copy ? next_test : next_copy;
  int64_t close       = next_start - 1;
  int64_t first_swept = first_access(log, kWitness, first_row, true, go_mark, &zero);
  int64_t next_swept  = first_access(log, kWitness, next_row, true, go_mark, &zero);

  // sweep rows lost while the skip held the bank, seen one cycle later in
  // the witness bank
  int64_t witness_rows = 0;
  for (const Access& access : log.accesses) {
    if (access.bank == kWitness && access.write && access.row < kHomeRows && access.cycle > test_first &&
        access.cycle <= close + 1) {
      ++witness_rows;
    }
  }
  const int64_t span = close - test_first + 1;
  const int64_t lost = span - witness_rows;

  // the sweep's zeros in the spare of entry 0 after the skip
  int64_t spare_swept = -1;
  for (const Access& access : log.of_row(kBank, kHomeRows, alloc_mark, 1)) {
    if (access.cycle > first_copy && access.cycle <= done && access.value == zero) spare_swept = access.cycle;
  }

  std::printf("%s: rows %d and %d in entries 0 and 1, row %d allocated, cells %d and %d stuck at %d and %d in "
              "cycle %lld, GO at %lld, last restore read its word at %lld, allocation at %lld, home-row test on "
              "the path %lld to %lld, entry 0 spare read at %lld, next victim from %lld (home write %lld, spare "
              "read %lld), row %d swept at %lld, row %d swept at %lld, spare of entry 0 swept at %lld, INIT_DONE "
              "after %lld cycles (bound %lld)\n",
              where.c_str(), first_row, next_row, multi_row, bits.first, bits.second, int(first_value),
              int(second_value), static_cast<long long>(pinned), static_cast<long long>(start),
              static_cast<long long>(locked), static_cast<long long>(alloc_cycle),
              static_cast<long long>(test_first), static_cast<long long>(test_last),
              static_cast<long long>(first_copy), static_cast<long long>(next_start),
              static_cast<long long>(next_test), static_cast<long long>(next_copy), first_row,
              static_cast<long long>(first_swept), next_row, static_cast<long long>(next_swept),
              static_cast<long long>(spare_swept), static_cast<long long>(length), static_cast<long long>(bound));
  metric("restore_cancel_skip_unprepared_skip_cycles", double(span));
  metric("restore_cancel_skip_unprepared_skip_sweep_rows_lost", double(lost));

  // the test on the path, between the allocation and the copy-back
  expect(test_first > alloc_cycle, "home-row test of entry 0 at " + std::to_string(test_first) +
                                       ", before the multi-fault allocation at " + std::to_string(alloc_cycle));
  expect(first_copy > test_last, "no copy-back of entry 0 after its home-row test on the path");
  expect(pinned > test_last && pinned <= first_copy + 1,
         "cells pinned in cycle " + std::to_string(pinned) + ", outside the cycles after the test's last access at " +
             std::to_string(test_last) + " and up to the copy-back's zeros");

  // the skipped copy-back, zeros and ones home at slots 1 to 4 and nothing else
  std::vector<Access> copy_home(first_home.begin() + position + kPathTestAccesses, first_home.end());
  std::string written;
  for (const Access& access : copy_home) written += " " + hex64(access.value.data);
  expect(copy_home.size() == 4, "home row " + std::to_string(first_row) + " of the skipped victim accessed " +
                                    std::to_string(copy_home.size()) + " times after its test:" + written);
  for (int slot = 1; slot <= 4; ++slot) {
    const Access& access = copy_home[size_t(slot - 1)];
    bool          write  = slot % 2 == 1;
    expect(access.cycle == first_copy + slot && access.write == write &&
               (!write || access.value == (slot == 1 ? zero : ones)),
           "home row " + std::to_string(first_row) + (access.write ? " written " : " read ") +
               hex64(access.value.data) + " in cycle " + std::to_string(access.cycle) + ", expected " +
               (write ? (slot == 1 ? "zeros" : "ones") : "a read") + " at slot " + std::to_string(slot) +
               " of the copy-back from " + std::to_string(first_copy));
  }
  Code72 failing;
  failing.data  = copy_home[1].value.data | ~copy_home[3].value.data;
  failing.check = uint8_t(copy_home[1].value.check | ~copy_home[3].value.check);
  expect(popcount(failing) == 2, "the zeros and ones of home row " + std::to_string(first_row) + " show " +
                                     std::to_string(popcount(failing)) + " failing bits, expected 2");
  expect(next_start > first_copy + 4, "the chain went on to entry 1 in cycle " + std::to_string(next_start) +
                                          ", inside the copy-back of entry 0");
  expect(first_swept > first_copy, "the sweep reached row " + std::to_string(first_row) + " in cycle " +
                                       std::to_string(first_swept) + ", before the copy-back of entry 0");
  expect(next_swept > next_start, "the sweep reached row " + std::to_string(next_row) + " in cycle " +
                                      std::to_string(next_swept) + ", before the chain reached entry 1");

  // the cancelled copy-back writes the zero codeword home after its ones
  int64_t ones_home = first_access(log, kBank, next_row, true, log.after(next_start - 1), &ones);
  int64_t zero_home = first_access(log, kBank, next_row, true, log.after(ones_home), &zero);
  expect(next_copy > 0 && ones_home > next_copy && zero_home > ones_home,
         "no zero codeword written to home row " + std::to_string(next_row) + " after the ones of its copy-back");
  expect(bench.cells.peek(kBank, next_row) == zero, "home row " + std::to_string(next_row) + " does not hold zeros");

  // entry 0's word stays in its spare, which the sweep writes
  expect(spare_swept > 0, "the sweep wrote no zeros into the spare of entry 0 after the skip");
  expect_after_skip(bench, kBank, first_row, multi_row, rows);

  // error log
  auto records = pop_log(bench);
  expect(records.size() == 2 && records[0].kind == HF_BISR_LOG_REPAIRED && records[0].bank == kBank &&
             records[0].row == first_row && records[0].entry == 0 && records[1].kind == HF_BISR_LOG_REPAIRED &&
             records[1].bank == kBank && records[1].row == multi_row && records[1].entry == 1,
         "error log, expected REPAIRED records of bank 5 row " + std::to_string(first_row) + " entry 0 and row " +
             std::to_string(multi_row) + " entry 1:" + listing(records));

  // every word zero, and the skipped victim's home row left alone
  expect_all_zero(bench, where);
  expect(log.of_row(kBank, first_row, log.after(first_copy + 4)).empty(),
         "home row " + std::to_string(first_row) + " of the skipped victim accessed after its copy-back");

  // sweep bound, and the skip against its term
  expect(length <= bound, "STATUS.INIT_DONE read 1 " + std::to_string(length) +
                              " cycles after the sweep start, bound " + std::to_string(bound));
  expect(span <= kSweepCancelPerSingle, "the skipped victim held its bank " + std::to_string(span) +
                                            " cycles from its home-row test to its copy-back's close, over " +
                                            std::to_string(kSweepCancelPerSingle));
}


// ============================================================================
// Migration during the sweep
// ============================================================================

// A multi-fault allocation of home row 40 or 4000 of bank 0 is written while
// the sweep runs, with two cells of the row stuck at one. Row 40 is pinned
// after the sweep has written its zeros, row 4000 before GO over a clean
// code word, so the migration's locked read is uncorrectable either way.
// Before INIT_DONE a word holds zero or nothing, so the read still moves the
// word into the spare of entry 0 with the zero code word.
void sweep_migration_row_bad(Bench& bench, bool swept) {
  constexpr int      kBank = 0;
  const int          row   = swept ? 40 : 4000;
  const uint32_t     word  = word_index(kBank, row);
  const std::string  where = swept ? "swept row" : "unswept row";
  const Code72       zero  = hsiao::encode(0);

  // reset with the sweep held
  bench.top->boot_march_en_i = 0;
  bench.assert_reset();
  Code72 held = hsiao::encode(bench.random());
  if (!swept) bench.cells.poke(kBank, row, held);
  bench.ticks(5);
  bench.release_reset(true);
  bench.model.touch(word);
  ArrayLog log(bench);

  // two cells that hold zero, stuck at one
  std::pair<int, int> bits;
  auto pin = [&](const Code72& value) {
    do {
      bits = two_bits(bench);
    } while (value.bit(bits.first) || value.bit(bits.second));
    Code72 pinned = value;
    pinned.flip_bit(bits.first);
    pinned.flip_bit(bits.second);
    expect(hsiao::decode(pinned).klass == EccClass::Uncorrectable,
           where + ": two stuck cells do not make the row uncorrectable");
    stick(bench, kBank, row, bits.first, true);
    stick(bench, kBank, row, bits.second, true);
  };
  if (!swept) pin(held);

  size_t go_mark = log.mark();
  bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
  int64_t start = bench.cycle;

  // swept: the sweep's zeros in the row, then the stuck cells
  int64_t row_swept = -1;
  if (swept) {
    wait_for(bench, [&]() {
      row_swept = first_access(log, kBank, row, true, go_mark, &zero);
      return row_swept >= 0;
    }, kSweepCycles, where + ": sweep write of home row 40");
    pin(zero);
  }

  // multi-fault allocation during the sweep
  expect(!alloc_busy(bench), where + ": REMAP_ALLOC busy after GO");
  size_t  alloc_mark  = log.mark();
  int64_t alloc_cycle = bench.cycle;
  bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word, true));
  expect((bench.apb_read(reg::kStatus) & HF_BISR_STATUS_INIT_DONE_MASK) == 0,
         where + ": STATUS.INIT_DONE read 1 right after the allocation");
  if (!swept) {
    expect(first_access(log, kBank, row - 1, true, go_mark, &zero) < 0,
           where + ": the sweep reached row 3999 before the allocation");
  }

  // sweep length, the last STATUS read that still showed it running, and
  // the first REPAIR_COUNT read that showed the repair
  int64_t length   = -1;
  int64_t running  = -1;
  int64_t repaired = -1;
  while (length < 0) {
    if (repaired < 0 && bench.apb_read(reg::kRepairCount) >= 1) repaired = bench.cycle - 1;
    uint32_t status = bench.apb_read(reg::kStatus);
    int64_t  access = bench.cycle - 1;
    if (status & HF_BISR_STATUS_INIT_DONE_MASK) {
      length = access - start;
    } else {
      running = access;
    }
    expect(access - start < 100000, where + ": sweep not finished");
  }
  int64_t bound = kSweepCycles + kSweepRepairCycles;
  metric(std::string("sweep_migration_") + (swept ? "swept" : "unswept") + "_sweep_cycles", double(length));
  if (repaired < 0) {
    wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= 1; }, 4000, where + ": repair of the row");
    repaired = bench.cycle - 1;
  }
  bench.ticks(200);

  // the locked read against the sweep and INIT_DONE
  auto    home_reads = log.of_row(kBank, row, alloc_mark, 0);
  int64_t locked     = home_reads.empty() ? -1 : home_reads.front().cycle;

  // The entry is valid from the end of the migration's spare write, so that
  // write is the last one into the spare before REPAIR_COUNT shows the repair.
  // A spare test still running at the allocation writes before it.
  int64_t spare_write = -1;
  Code72  spare_value;
  for (const Access& access : log.of_row(kBank, kHomeRows, alloc_mark, 1)) {
    if (access.cycle <= locked || access.cycle >= repaired) continue;
    spare_write = access.cycle;
    spare_value = access.value;
  }
  int64_t row_prior = first_access(log, kBank, row - 1, true, go_mark, &zero);
  std::printf("%s: cells %d and %d of row %d, GO at %lld, row swept at %lld, allocation at %lld, "
              "locked read at %lld, spare write at %lld, REPAIR_COUNT 1 at %lld, row %d swept at %lld, "
              "last running STATUS at %lld, INIT_DONE after %lld cycles (bound %lld)\n",
              where.c_str(), bits.first, bits.second, row, static_cast<long long>(start),
              static_cast<long long>(row_swept), static_cast<long long>(alloc_cycle), static_cast<long long>(locked),
              static_cast<long long>(spare_write), static_cast<long long>(repaired), row - 1,
              static_cast<long long>(row_prior), static_cast<long long>(running), static_cast<long long>(length),
              static_cast<long long>(bound));
  expect(locked >= 0, where + ": home row " + std::to_string(row) + " never read after the allocation");
  expect(hsiao::decode(home_reads.front().value).klass == EccClass::Uncorrectable,
         where + ": the locked read of home row " + std::to_string(row) + " was not uncorrectable");
  expect(locked < running, where + ": the locked read in cycle " + std::to_string(locked) +
                               " was not made before INIT_DONE, which read 1 after cycle " + std::to_string(running));
  if (!swept) {
    expect(row_prior > locked, where + ": the sweep wrote row 3999 in cycle " + std::to_string(row_prior) +
                                   ", before the locked read in cycle " + std::to_string(locked));
  }

  // the spare of entry 0 holds zeros
  expect(spare_write >= 0, where + ": no write into the spare of entry 0 between the locked read and the repair");
  expect(spare_value == zero, where + ": the migration wrote " + hex64(spare_value.data) + " check " +
                                  hex32(spare_value.check) + " into the spare, expected the zero code word");
  expect(bench.cells.peek(kBank, kHomeRows) == zero, where + ": the spare of entry 0 does not hold zeros");

  // unswept: the sweep reaches row 4000 through the new mapping
  if (!swept) {
    bool spare_swept = false;
    for (const Access& access : log.of_row(kBank, kHomeRows, log.after(spare_write), 1)) {
      if (access.cycle <= running && access.value == zero) spare_swept = true;
    }
    expect(spare_swept, where + ": the sweep wrote no zeros into the spare of entry 0 after the migration");
    for (const Access& access : log.of_row(kBank, row, log.after(spare_write), 1)) {
      expect(access.cycle > running, where + ": home row 4000 written in cycle " + std::to_string(access.cycle) +
                                         " after it was mapped");
    }
  }

  // remap table
  for (const auto& entry : read_cam_table(bench, kBank)) {
    std::string name = where + ": entry " + std::to_string(entry.index);
    expect(entry.rc2f == 1 && entry.rc1f == 63, name + " shows RC2F " + std::to_string(entry.rc2f) + " and RC1F " +
                                                    std::to_string(entry.rc1f) + ", expected 1 and 63");
    if (entry.index != 0) {
      expect(entry.state == HF_BISR_REMAP_STATE_FREE, name + " is state " + std::to_string(entry.state) +
                                                          ", expected free");
      continue;
    }
    expect(entry.state == HF_BISR_REMAP_STATE_VALID && entry.row == uint32_t(row) && entry.multi &&
               !entry.cancellable,
           name + " is state " + std::to_string(entry.state) + " row " + std::to_string(entry.row) +
               (entry.multi ? " MULTI 1" : " MULTI 0") + (entry.cancellable ? " CANCELLABLE 1" : " CANCELLABLE 0") +
               ", expected valid row " + std::to_string(row) + " MULTI 1 CANCELLABLE 0");
  }

  // counters, interrupt and log
  expect_register(bench, reg::kRepairCount, 1, where + ": REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, where + ": UNREPAIRED_COUNT");
  expect_register(bench, reg::kDeferredCount, 0, where + ": DEFERRED_COUNT");
  expect_register(bench, reg::kIrqStatus, HF_BISR_IRQ_REPAIRED | HF_BISR_IRQ_LOG_PENDING, where + ": IRQ_STATUS");
  auto records = pop_log(bench);
  expect(records.size() == 1 && records[0].kind == HF_BISR_LOG_REPAIRED && records[0].bank == kBank &&
             records[0].row == row && records[0].entry == 0,
         where + ": error log, expected one REPAIRED record of bank 0 row " + std::to_string(row) + " entry 0:" +
             listing(records));

  // every word zero with OKAY
  expect_all_zero(bench, where);

  expect(length <= bound, where + ": STATUS.INIT_DONE read 1 " + std::to_string(length) +
                              " cycles after the sweep start, bound " + std::to_string(bound));
}

void test_sweep_migration_swept_row_bad(Bench& bench) { sweep_migration_row_bad(bench, true); }

void test_sweep_migration_unswept_row_bad(Bench& bench) { sweep_migration_row_bad(bench, false); }

// ============================================================================
// Order of service within a bank
// ============================================================================

// A word that a pass element is testing, with two stuck cells at the values
// it holds, so that it reads clean until its element finds both.
uint32_t prepare_pass_two_fault(Bench& bench, uint32_t word, uint64_t& data) {
  data = bench.random();
  write_word(bench, word, data);
  bench.drain();
  bench.ticks(8);
  auto   bits  = two_bits(bench);
  Code72 cells = bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word));
  stick(bench, RefModel::bank_of(word), RefModel::row_of(word), bits.first, cells.bit(bits.first));
  stick(bench, RefModel::bank_of(word), RefModel::row_of(word), bits.second, cells.bit(bits.second));
  bench.model.touch(word);
  return word;
}

// A two-fault word W of a bank with a full CAM is read uncorrectable just
// before the pass element of another two-fault word X of the bank takes
// the lock, so that W's pair waits behind the element. The element proves
// both bits of X and its report is taken after W's finding event and before
// W's pair report. W was found first, so it must be served within the base
// bound and ahead of X, and X within the queued bound with W's pair and
// repair ahead of it.
//
// With idle_first, X already has an idle entry, older than W's, from a pair
// that proved nothing on two soft flips of an earlier content. The element
// wakes that entry, which must then count as a finding taken after W's.
void repair_behind_pass(Bench& bench, bool idle_first) {
  quiet_start(bench);
  const int bank    = 2;
  const int rounds  = 6;
  auto      singles = allocate(bench, bank, 64, false, 2000);
  CamEntry  pointer = read_cam_entry(bench, bank, 0);
  expect(pointer.rc2f > pointer.rc1f, "CAM of bank " + std::to_string(bank) + " not full");
  Timing timing = calibrate(bench, word_index(bank, 3000));

  // flagged words: two soft flips read uncorrectable, a pair that proves
  // nothing, and a full write that leaves the entry idle
  if (idle_first) {
    std::vector<uint32_t> flagged;
    for (int round = 0; round < rounds; ++round) {
      uint32_t word = word_index(bank, 4 + 4 * round);
      write_word(bench, word, bench.random());
      flagged.push_back(word);
    }
    bench.drain();
    bench.ticks(8);
    pop_log(bench);
    for (uint32_t word : flagged) {
      int row = RefModel::row_of(word);
      int bit = int(bench.random_below(71));
      bench.cells.flip(bank, row, bit);
      bench.model.note_flip(bank, row, bit);
      bench.cells.flip(bank, row, bit + 1);
      bench.model.note_flip(bank, row, bit + 1);
      bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 8));
      bench.drain();
      bench.ticks(150);
    }
    auto records = pop_log(bench);
    for (uint32_t word : flagged) {
      int report = record_position(records, HF_BISR_LOG_MARCH, word);
      expect(report >= 0 && records[size_t(report)].count == 0,
             word_name(word) + ": no pair report without a proven bit");
      expect(mapped_entry_of(bench, word) < 0, word_name(word) + " mapped after a pair without a proven bit");
    }
  }

  std::vector<uint32_t> passes;
  std::vector<uint64_t> pass_data(rounds);
  std::vector<uint32_t> founds;
  std::vector<uint64_t> found_data(rounds);
  for (int round = 0; round < rounds; ++round) {
    passes.push_back(prepare_pass_two_fault(bench, word_index(bank, 4 + 4 * round), pass_data[size_t(round)]));
    founds.push_back(prepare_two_fault(bench, word_index(bank, 1500 + 9 * round), found_data[size_t(round)]));
  }
  bench.drain();
  pop_log(bench);
  uint32_t repairs = bench.apb_read(reg::kRepairCount);

  ArrayLog log(bench);
  int64_t  enabled = bench.cycle;
  bench.set_march(true, kMarchInterval);
  int64_t offset = march_offset(bench, log, enabled);
  int     built  = 0;
  int64_t worst  = 0;
  for (int round = 0; round < rounds; ++round) {
    std::string where = "round " + std::to_string(round);
    uint32_t    pass  = passes[size_t(round)];
    uint32_t    word  = founds[size_t(round)];
    int64_t     start = element_due(enabled, pass) + offset;
    tick_until(bench, start - 60);
    size_t mark = log.accesses.size();
    pop_log(bench);

    // The element of the word ahead of X in the pass, one word slot earlier,
    // gives X's element start without the scheduler's drift
    int64_t ahead = -1;
    wait_for(bench, [&]() {
      for (size_t index = mark; index < log.accesses.size(); ++index) {
        const auto& access = log.accesses[index];
        if (access.bank == bank - 1 && access.row == RefModel::row_of(pass) && !access.write) {
          ahead = access.cycle;
          return true;
        }
      }
      return false;
    }, 200, where + ": pass element on the word ahead of " + word_name(pass));
    start = ahead + 2 * kMarchInterval;
    tick_until(bench, start - 9 + (round % 3));
    TxnPtr probe = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 7);
    bench.submit(probe);
    const Access* word_served = nullptr;
    const Access* pass_served = nullptr;
    wait_for(bench, [&]() {
      word_served = log.spare_write(bank, {found_data[size_t(round)]}, mark);
      pass_served = log.spare_write(bank, {pass_data[size_t(round)]}, mark);
      return word_served != nullptr && pass_served != nullptr;
    }, 3000, where + ": spare writes of both two-fault words");
    bench.drain();
    auto records = pop_log(bench);

    expect(probe->beats_done > 0, where + ": finding read not answered");
    int64_t    found  = probe->first_valid_cycle - 4 + timing.read_skew;
    PairWindow window = pair_window(log, word, found);
    expect(window.last_read >= 0, where + ": no diagnostic pair on " + word_name(word));
    int64_t element = -1;
    for (const auto& access : log.of_row(bank, RefModel::row_of(pass))) {
      if (access.cycle >= start - 2 && !access.write) {
        element = access.cycle;
        break;
      }
    }
    expect(element >= 0, where + ": no pass element on " + word_name(pass));

    // W's finding, X's element report and W's pair report in intake order
    int finding = record_position(records, HF_BISR_LOG_HOST_UE, word);
    int reports[2] = {-1, -1};
    int seen       = 0;
    for (size_t index = 0; index < records.size() && seen < 2; ++index) {
      const auto& record = records[index];
      if (record.kind == HF_BISR_LOG_MARCH && record.bank == bank && record.row == RefModel::row_of(word)) {
        reports[seen++] = int(index);
      }
    }
    int pass_report = record_position(records, HF_BISR_LOG_MARCH, pass);
    expect(finding >= 0 && seen == 1 && pass_report >= 0,
           where + ": expected one finding record and one pair report of " + word_name(word) +
               " and a report of " + word_name(pass));
    bool waited = element < window.first;
    bool between = finding < pass_report && pass_report < reports[0];
    bool route   = waited && between;
    built += route ? 1 : 0;

    int64_t latency      = word_served->cycle - found;
    int64_t pass_latency = pass_served->cycle - element;
    worst                = std::max(worst, latency);
    std::printf("%s: read at %lld, element at %lld, pair from %lld to %lld, %s served at %lld, %s at %lld%s\n",
                where.c_str(), static_cast<long long>(found), static_cast<long long>(element),
                static_cast<long long>(window.first), static_cast<long long>(window.close()),
                word_name(word).c_str(), static_cast<long long>(word_served->cycle), word_name(pass).c_str(),
                static_cast<long long>(pass_served->cycle), route ? ", report between" : "");
    expect(latency <= kRepairBound, where + ": " + word_name(word) + " served " + std::to_string(latency) +
                                        " cycles after its finding read");
    if (finding < pass_report) {
      expect(word_served->cycle < pass_served->cycle,
             where + ": " + word_name(pass) + ", found after " + word_name(word) + ", was served first");
      int64_t bound = kRepairBound + kQueuedPairCost + kQueuedRepairCost;
      expect(pass_latency <= bound, where + ": " + word_name(pass) + " served " + std::to_string(pass_latency) +
                                        " cycles after its element, queued bound " + std::to_string(bound));
    }
    expect(mapped_entry_of(bench, word) >= 0, where + ": " + word_name(word) + " not mapped");
    expect(mapped_entry_of(bench, pass) >= 0, where + ": " + word_name(pass) + " not mapped");
  }
  bench.set_march(false, kMarchInterval);
  bench.ticks(100);
  std::string prefix = idle_first ? "repair_behind_pass_idle" : "repair_behind_pass";
  metric(prefix + "_cycles", double(worst));
  metric(prefix + "_rounds_built", double(built));
  expect(built >= rounds / 2, "the pair waited behind the element and its report came between in " +
                                  std::to_string(built) + " of " + std::to_string(rounds) + " rounds");
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(2 * rounds), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  bench.read_back(passes);
  bench.read_back(founds);
  bench.read_back(singles);
  bench.check_counts("after repairs behind pass elements");
}

void test_repair_behind_pass(Bench& bench) { repair_behind_pass(bench, false); }

void test_repair_behind_pass_idle(Bench& bench) { repair_behind_pass(bench, true); }

// A multi-fault allocation of another word Z of the bank is written while
// the pair of a two-fault word W runs, with the CAM full. W was found first,
// so it is served within the base bound and ahead of Z.
void test_repair_behind_alloc(Bench& bench) {
  quiet_start(bench);
  const int bank    = 6;
  const int rounds  = 3;
  auto      singles = allocate(bench, bank, 64, false, 2000);
  CamEntry  pointer = read_cam_entry(bench, bank, 0);
  expect(pointer.rc2f > pointer.rc1f, "CAM of bank " + std::to_string(bank) + " not full");
  Timing timing = calibrate(bench, word_index(bank, 3000));
  uint32_t repairs = bench.apb_read(reg::kRepairCount);

  int64_t worst = 0;
  std::vector<uint32_t> checked;
  for (int round = 0; round < rounds; ++round) {
    std::string where = "round " + std::to_string(round);
    uint64_t    data  = 0;
    uint32_t    word  = prepare_two_fault(bench, word_index(bank, 1500 + 9 * round), data);
    int         row   = 1700 + 9 * round;
    uint32_t    other = word_index(bank, row);
    uint64_t    other_data = bench.random();
    write_word(bench, other, other_data);
    bench.drain();
    bench.ticks(8);

    ArrayLog log(bench);
    TxnPtr   probe = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 5);
    bench.submit(probe);
    // the finding read, then the pair's first read
    wait_for(bench, [&]() {
      int reads = 0;
      for (const auto& access : log.of_row(bank, RefModel::row_of(word))) reads += access.write ? 0 : 1;
      return reads >= 2;
    }, 400, where + ": pair on " + word_name(word));
    bench.apb_write(reg::kRemapAlloc, (uint32_t(row) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
                                          (uint32_t(bank) << HF_BISR_REMAP_ALLOC_BANK_SHIFT) |
                                          HF_BISR_REMAP_ALLOC_MULTI_MASK);
    bench.model.touch(other);
    int64_t written = bench.cycle;
    const Access* word_served  = nullptr;
    const Access* other_served = nullptr;
    wait_for(bench, [&]() {
      word_served  = log.spare_write(bank, {data});
      other_served = log.spare_write(bank, {other_data});
      return word_served != nullptr && other_served != nullptr;
    }, 3000, where + ": spare writes of both words");
    bench.drain();

    expect(probe->beats_done > 0, where + ": finding read not answered");
    int64_t    found  = probe->first_valid_cycle - 4 + timing.read_skew;
    PairWindow window = pair_window(log, word, found);
    expect(window.last_read >= 0, where + ": no diagnostic pair on " + word_name(word));
    expect(written < window.close(), where + ": allocation written at " + std::to_string(written) +
                                         ", after the pair closed at " + std::to_string(window.close()));
    int64_t latency = word_served->cycle - found;
    worst           = std::max(worst, latency);
    std::printf("%s: read at %lld, pair from %lld to %lld, allocation at %lld, %s served at %lld, %s at %lld\n",
                where.c_str(), static_cast<long long>(found), static_cast<long long>(window.first),
                static_cast<long long>(window.close()), static_cast<long long>(written), word_name(word).c_str(),
                static_cast<long long>(word_served->cycle), word_name(other).c_str(),
                static_cast<long long>(other_served->cycle));
    expect(latency <= kRepairBound, where + ": " + word_name(word) + " served " + std::to_string(latency) +
                                        " cycles after its finding read");
    expect(word_served->cycle < other_served->cycle,
           where + ": the allocation of " + word_name(other) + ", written during the pair of " + word_name(word) +
               ", was served first");
    checked.push_back(word);
    checked.push_back(other);
  }
  bench.ticks(100);
  metric("repair_behind_alloc_cycles", double(worst));
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(2 * rounds), "REPAIR_COUNT");
  for (uint32_t word : checked) expect(mapped_entry_of(bench, word) >= 0, word_name(word) + " not mapped");
  bench.read_back(checked);
  bench.read_back(singles);
  bench.check_counts("after repairs behind allocations");
}

// Multi-fault allocations follow each other with the CAM full and the host
// saturating the bank. Each repair cancels the first victim, so the next
// victim's home-row test is offered at the lowest class just as the next
// command arrives, and waits behind the host beats. The command's chain
// takes its place, so the copy-back starts within the dispatch and chain
// start figures of the previous repair's spare write.
void test_chain_background_waiting(Bench& bench) {
  quiet_start(bench);
  const int bank   = 4;
  const int rounds = 4;
  FullBank  full   = full_of_singles(bench, bank, 600, 2);
  bench.ticks(400);

  std::vector<uint32_t> targets;
  std::vector<uint64_t> values;
  std::set<uint32_t>    avoid(full.singles.begin(), full.singles.end());
  for (int round = 0; round < rounds; ++round) {
    uint32_t word = word_index(bank, 2600 + 5 * round);
    uint64_t data = bench.random();
    write_word(bench, word, data);
    targets.push_back(word);
    values.push_back(data);
    avoid.insert(word);
  }
  bench.drain();
  uint32_t repairs = bench.apb_read(reg::kRepairCount);

  // host pressure on the bank
  std::set<uint32_t> written;
  bool saturate = true;
  auto pressure = [&]() {
    if (!saturate) return;
    keep_bank_busy(bench, bank, avoid, written, true);
  };
  ArrayLog   log(bench);
  EveryCycle driver(bench, pressure);
  bench.ticks(60);

  // each allocation is written while the one before still runs
  for (int round = 0; round < rounds; ++round) {
    wait_for(bench, [&]() { return (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
             4000, "REMAP_ALLOC idle");
    bench.apb_write(reg::kRemapAlloc, (uint32_t(RefModel::row_of(targets[round])) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
                                          (uint32_t(bank) << HF_BISR_REMAP_ALLOC_BANK_SHIFT) |
                                          HF_BISR_REMAP_ALLOC_MULTI_MASK);
    bench.model.touch(targets[round]);
  }
  wait_for(bench, [&]() { return log.spare_write(bank, {values.back()}) != nullptr; }, 4000,
           "spare write of the last allocation");
  saturate = false;
  bench.drain();

  // round r cancels entry r, whose copy-back opens with a read of its spare
  std::set<int> home_rows;
  for (uint32_t word : full.singles) home_rows.insert(RefModel::row_of(word));
  int64_t worst = 0;
  for (int round = 1; round < rounds; ++round) {
    std::string   where    = "round " + std::to_string(round);
    const Access* previous = log.spare_write(bank, {values[round - 1]});
    expect(previous != nullptr, where + ": no spare write of the allocation before");
    const Access* start = nullptr;
    for (const auto& access : log.accesses) {
      if (access.cycle > previous->cycle && access.bank == bank && !access.write &&
          access.row == int(kHomeRows) + round) {
        start = &access;
        break;
      }
    }
    expect(start != nullptr, where + ": no copy-back of entry " + std::to_string(round));

    // The host stays off the home rows of the mapped words, so accesses to
    // them ahead of the copy-back are home-row tests. A victim whose
    // preparation a command replaced gets its test on the path (11
    // accesses), and any other access is a background test that kept the
    // port, whose request cannot have aged past the host beats before the
    // command was dispatched.
    int background = 0;
    for (const auto& access : log.accesses) {
      if (access.cycle > previous->cycle && access.cycle < start->cycle && access.bank == bank &&
          home_rows.count(access.row)) {
        ++background;
      }
    }
    expect(background == 0 || background == kPathTestAccesses,
           where + ": " + std::to_string(background) + " home-row accesses ahead of the copy-back");
    int64_t gap = start->cycle - previous->cycle;
    worst       = std::max(worst, gap);
    std::printf("%s: spare write before at %lld, copy-back from %lld, %lld cycles\n", where.c_str(),
                static_cast<long long>(previous->cycle), static_cast<long long>(start->cycle),
                static_cast<long long>(gap));
    expect(gap <= kChainAfterRepair, where + ": copy-back " + std::to_string(gap) +
                                         " cycles after the spare write before, over " +
                                         std::to_string(kChainAfterRepair));
  }
  metric("chain_background_waiting_cycles", double(worst));

  bench.ticks(400);
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(rounds), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  for (int round = 0; round < rounds; ++round) {
    expect_entry(bench, bank, round, HF_BISR_REMAP_STATE_VALID, targets[round], true,
                 "after round " + std::to_string(round));
  }
  bench.read_back(targets);
  bench.read_back(full.singles);
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
  bench.check_counts("after chains over waiting background tests");
}

// A two-fault word W of a bank with a full CAM is read uncorrectable, and
// another two-fault word Y of the bank is read uncorrectable around the
// close of W's pair, so that diagnosis takes Y's finding while W's repair
// is pending. W was found first, so its repair goes ahead of Y's pair: W
// is served within the base bound, Y's pair starts only after W's spare
// write, and Y is served within the queued bound with W's repair, and W's
// pair when it was still running at Y's read, ahead of it.
void test_pair_behind_repair(Bench& bench) {
  quiet_start(bench);
  const int bank    = 5;
  const int rounds  = 6;
  auto      singles = allocate(bench, bank, 64, false, 2000);
  CamEntry  pointer = read_cam_entry(bench, bank, 0);
  expect(pointer.rc2f > pointer.rc1f, "CAM of bank " + std::to_string(bank) + " not full");
  Timing   timing  = calibrate(bench, word_index(bank, 3000));
  uint32_t repairs = bench.apb_read(reg::kRepairCount);

  int64_t               worst = 0;
  int64_t               worst_queued = 0;
  int                   built = 0;
  std::vector<uint32_t> checked;
  for (int round = 0; round < rounds; ++round) {
    std::string where = "round " + std::to_string(round);
    uint64_t    first_data  = 0;
    uint64_t    second_data = 0;
    uint32_t    first  = prepare_two_fault(bench, word_index(bank, 1500 + 9 * round), first_data);
    uint32_t    second = prepare_two_fault(bench, word_index(bank, 1700 + 9 * round), second_data);
    pop_log(bench);

    // W's finding read and the ten reads of its pair, then Y's read a few
    // cycles before or after the pair's last read
    ArrayLog log(bench);
    TxnPtr   first_probe = bench.make_read(bench.address_of(first), 0, 3, BurstIncr, 5);
    bench.submit(first_probe);
    wait_for(bench, [&]() {
      int reads = 0;
      for (const auto& access : log.of_row(bank, RefModel::row_of(first))) reads += access.write ? 0 : 1;
      return reads >= 11;
    }, 600, where + ": pair on " + word_name(first));
    bench.ticks(2 * round);
    TxnPtr second_probe = bench.make_read(bench.address_of(second), 0, 3, BurstIncr, 6);
    bench.submit(second_probe);

    const Access* first_served  = nullptr;
    const Access* second_served = nullptr;
    wait_for(bench, [&]() {
      first_served  = log.spare_write(bank, {first_data});
      second_served = log.spare_write(bank, {second_data});
      return first_served != nullptr && second_served != nullptr;
    }, 3000, where + ": spare writes of both words");
    bench.drain();
    auto records = pop_log(bench);

    expect(first_probe->beats_done > 0 && second_probe->beats_done > 0, where + ": finding read not answered");
    int64_t    first_found  = first_probe->first_valid_cycle - 4 + timing.read_skew;
    int64_t    second_found = second_probe->first_valid_cycle - 4 + timing.read_skew;
    PairWindow first_pair   = pair_window(log, first, first_found);
    PairWindow second_pair  = pair_window(log, second, second_found);
    expect(first_pair.last_read >= 0 && second_pair.last_read >= 0, where + ": a diagnostic pair is missing");

    // W's finding, W's pair report, Y's finding and W's outcome in intake order
    int first_finding  = record_position(records, HF_BISR_LOG_HOST_UE, first);
    int first_report   = record_position(records, HF_BISR_LOG_MARCH, first);
    int second_finding = record_position(records, HF_BISR_LOG_HOST_UE, second);
    int first_outcome  = record_position(records, HF_BISR_LOG_REPAIRED, first);
    expect(first_finding >= 0 && first_report >= 0 && second_finding >= 0 && first_outcome >= 0,
           where + ": expected the finding, pair report and outcome records of " + word_name(first) +
               " and the finding record of " + word_name(second));
    bool behind = first_finding < second_finding;
    bool route  = first_report < second_finding && second_finding < first_outcome;
    built += route ? 1 : 0;

    int64_t latency        = first_served->cycle - first_found;
    int64_t second_latency = second_served->cycle - second_found;
    int     pairs_ahead    = behind && first_pair.close() >= second_found ? 1 : 0;
    int     repairs_ahead  = behind && first_served->cycle > second_found ? 1 : 0;
    int64_t bound          = kRepairBound + kQueuedPairCost * pairs_ahead + kQueuedRepairCost * repairs_ahead;
    worst                  = std::max(worst, latency);
    worst_queued           = std::max(worst_queued, second_latency);
    std::printf("%s: %s read at %lld, pair from %lld to %lld, served at %lld; %s read at %lld, pair from %lld, "
                "served at %lld, %d pairs and %d repairs ahead, bound %lld%s\n",
                where.c_str(), word_name(first).c_str(), static_cast<long long>(first_found),
                static_cast<long long>(first_pair.first), static_cast<long long>(first_pair.close()),
                static_cast<long long>(first_served->cycle), word_name(second).c_str(),
                static_cast<long long>(second_found), static_cast<long long>(second_pair.first),
                static_cast<long long>(second_served->cycle), pairs_ahead, repairs_ahead,
                static_cast<long long>(bound), route ? ", taken while the repair was pending" : "");
    expect(behind, where + ": " + word_name(second) + " taken before " + word_name(first));
    expect(latency <= kRepairBound, where + ": " + word_name(first) + " served " + std::to_string(latency) +
                                        " cycles after its finding read");
    expect(second_pair.first > first_served->cycle,
           where + ": the pair of " + word_name(second) + " started at " + std::to_string(second_pair.first) +
               ", before the spare write of " + word_name(first) + " at " +
               std::to_string(first_served->cycle));
    expect(second_latency <= bound, where + ": " + word_name(second) + " served " +
                                        std::to_string(second_latency) + " cycles after its finding read, "
                                        "queued bound " + std::to_string(bound));
    checked.push_back(first);
    checked.push_back(second);
  }
  bench.ticks(100);
  metric("pair_behind_repair_cycles", double(worst));
  metric("pair_behind_repair_queued_cycles", double(worst_queued));
  metric("pair_behind_repair_rounds_built", double(built));
  expect(built >= rounds / 2, "the second finding was taken while the first repair was pending in " +
                                  std::to_string(built) + " of " + std::to_string(rounds) + " rounds");
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(2 * rounds), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  for (uint32_t word : checked) expect(mapped_entry_of(bench, word) >= 0, word_name(word) + " not mapped");
  bench.read_back(checked);
  bench.read_back(singles);
  bench.check_counts("after pairs behind repairs");
}

// ============================================================================
// Locks met by a full in-flight write table
// ============================================================================

constexpr int64_t kChainWaitBound  = 6;             // architecture, section 4.3
constexpr int64_t kElementClose    = 2;             // close after an element's fifth read
constexpr int64_t kElementSlots    = 11;            // first read to close of an element
constexpr int64_t kPairToMigration = 11 + 9 + 18;   // T6, T7 and T8 of the repair budget
constexpr int     kTableEntries    = 4;

// One partial write in the array log: the read that took its entry and the
// write-back that freed it
struct EntrySpan {
  int64_t read  = 0;
  int64_t write = 0;
};

// Partial writes to the word under repair and to four other rows of its bank
// without gaps, so that the in-flight write table is full whenever the
// arbitration lets it fill. One read of the word at a time is enough to be
// held by most locks, and more reads would take the slots the writes need
// to fill the table.
class FullTableTraffic {
 public:
  FullTableTraffic(Bench& bench, WordTraffic& word, const std::vector<uint32_t>& fillers)
      : bench_(bench), word_(word), fillers_(fillers) {}

  void step() {
    if (!running) return;
    while (bench_.axi.reads_pending() < 1) word_.push_read();
    while (bench_.axi.writes_pending() < 10) {
      size_t slot = turn_++ % (fillers_.size() + 1);
      if (slot == 0) {
        word_.push_write();
        continue;
      }
      uint8_t strb = 0;
      do strb = uint8_t(bench_.random()); while (strb == 0 || strb == 0xFF);
      bench_.submit(bench_.make_write(bench_.address_of(fillers_[slot - 1]), {bench_.random()}, {strb}, 3,
                                      BurstIncr, 4));
    }
  }

  bool running = true;

 private:
  Bench&                bench_;
  WordTraffic&          word_;
  std::vector<uint32_t> fillers_;
  size_t                turn_ = 0;
};

// Entries of the filler rows and of the word's partial writes, from the log
std::vector<EntrySpan> entry_spans(const ArrayLog& log, int bank, const std::vector<uint32_t>& fillers,
                                   const WordTraffic& traffic) {
  std::vector<EntrySpan> spans;
  for (uint32_t word : fillers) {
    int64_t read = -1;
    for (const auto& access : log.of_row(bank, RefModel::row_of(word))) {
      if (!access.write) {
        read = access.cycle;
      } else if (read >= 0) {
        spans.push_back({read, access.cycle});
        read = -1;
      }
    }
  }
  for (const auto& beat : traffic.writes) {
    if (beat.partial && beat.accepted >= 0 && beat.write_back > beat.accepted) {
      spans.push_back({beat.accepted, beat.write_back});
    }
  }
  return spans;
}

// Entries held in a cycle: taken by a read in an earlier cycle, and not yet
// freed by a write-back in an earlier cycle
int entries_in(const std::vector<EntrySpan>& spans, int64_t cycle) {
  int count = 0;
  for (const auto& span : spans) count += (span.read < cycle && cycle <= span.write) ? 1 : 0;
  return count;
}

bool full_between(const std::vector<EntrySpan>& spans, int64_t from, int64_t to) {
  for (int64_t cycle = from; cycle < to; ++cycle) {
    if (entries_in(spans, cycle) >= kTableEntries) return true;
  }
  return false;
}

// A two-fault word is read uncorrectable while partial writes to it and to
// four other rows of its bank keep the in-flight write table as full as the
// arbitration lets it, and one read of it is always offered. Element 1 of
// its pair follows element 0 as a chain continuation past a held read, a
// held partial write and the write-backs owed, and the migration is a repair
// start that meets a full table. The chain waits at most 6 cycles after
// element 0's close, and the migration starts within T6 to T8 of element 1's
// close.
void test_lock_full_table(Bench& bench) {
  quiet_start(bench);
  const int bank   = 3;
  const int rounds = 4;
  Timing    timing = calibrate(bench, word_index(bank, 3000));
  int64_t   worst_chain     = 0;
  int64_t   worst_migration = 0;
  int       full_at_take    = 0;
  int       full_in_link    = 0;
  int       full_at_repair  = 0;
  int       held_in_link    = 0;
  int       backs_in_link   = 0;
  std::vector<uint32_t> words;

  for (int round = 0; round < rounds; ++round) {
    std::string where = "round " + std::to_string(round);
    int         row   = 900 + 40 * round;
    uint32_t    word  = word_index(bank, row);
    std::vector<uint32_t> fillers;
    for (int index = 1; index <= kTableEntries; ++index) fillers.push_back(word_index(bank, row + index));

    uint64_t data = bench.random();
    write_word(bench, word, data);
    for (uint32_t filler : fillers) write_word(bench, filler, bench.random());
    bench.drain();
    bench.ticks(8);
    bench.model.touch(word);
    auto   bits   = two_bits(bench);
    Code72 cells  = bench.cells.peek(bank, row);
    bool   first  = !cells.bit(bits.first);
    bool   second = !cells.bit(bits.second);
    stick(bench, bank, row, bits.first, first);
    stick(bench, bank, row, bits.second, second);

    ArrayLog    log(bench);
    WordTraffic traffic(bench, word, timing, data);
    traffic.agree(bits.first, first);
    traffic.agree(bits.second, second);
    traffic.partial_pct = 100;
    traffic.full_first  = true;
    TxnPtr probe = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 3);
    bench.submit(probe);
    traffic.reads.push_back(HostBeat{probe});
    FullTableTraffic flood(bench, traffic, fillers);

    bool served = false;
    {
      EveryCycle driver(bench, [&]() { flood.step(); });
      int64_t    end = bench.cycle + 3000;
      while (!served && bench.cycle < end) {
        bench.tick();
        served = log.spare_write(bank, traffic.values) != nullptr;
      }
      bench.ticks(60);
      flood.running = false;
      bench.drain();
    }
    expect(served, where + ": " + word_name(word) + " not served from a spare within 3000 cycles");

    // The filler writes ahead of a beat in the write channel hide the cycle
    // it reached its bank, so the hold of each beat is left to the bank's
    // assertions here
    HoldReport report = traffic.analyse(log);
    expect(report.unmatched == 0, where + ": " + std::to_string(report.unmatched) +
                                      " host beats of the word not found in the array log");
    expect(probe->beats_done > 0 && probe->beat_data[0] == 0, where + ": the finding read was not flagged");
    int64_t found = probe->first_valid_cycle - 4 + timing.read_skew;

    // Maintenance reads of the home row: element 0, element 1 and the
    // migration's read before its spare write
    std::vector<int64_t> reads;
    for (const auto& sequence : report.sequences) {
      for (int64_t cycle : sequence.read_cycles) {
        if (cycle > found && cycle < report.spare_from) reads.push_back(cycle);
      }
    }
    std::sort(reads.begin(), reads.end());
    expect(reads.size() >= 11, where + ": " + std::to_string(reads.size()) +
                                   " maintenance reads of the word before its spare write, expected two "
                                   "elements and a migration");
    int64_t take      = reads[0];
    int64_t close     = take + kElementSlots;
    auto    after     = std::upper_bound(reads.begin(), reads.end(), close - kElementClose);
    expect(after != reads.end(), where + ": no element 1 after element 0's last read");
    int64_t link      = *after;
    int64_t close_one = link + kElementSlots;
    int64_t migration = reads.back();

    auto spans = entry_spans(log, bank, fillers, traffic);
    bool took_full    = full_between(spans, take - kTableEntries, take);
    bool link_full    = full_between(spans, close + 1, link);
    bool repair_full  = full_between(spans, close_one + 1, migration);
    int  held_beats   = 0;
    int  backs        = 0;
    for (const auto& beat : traffic.reads) held_beats += (beat.accepted >= close && beat.accepted < link) ? 1 : 0;
    for (const auto& beat : traffic.writes) {
      held_beats += (beat.partial && beat.accepted > close && beat.accepted < link) ? 1 : 0;
    }
    for (const auto& span : spans) backs += (span.write > close && span.write < link) ? 1 : 0;

    int64_t chain_wait = link - close;
    int64_t to_repair  = migration - close_one;
    std::printf("%s: read at %lld, element 0 at %lld, close at %lld, element 1 at %lld (wait %lld, %d held "
                "beats, %d write-backs), migration at %lld, table full at the take %d, in the link %d, "
                "before the migration %d\n",
                where.c_str(), static_cast<long long>(found), static_cast<long long>(take),
                static_cast<long long>(close), static_cast<long long>(link), static_cast<long long>(chain_wait),
                held_beats, backs, static_cast<long long>(migration), int(took_full), int(link_full),
                int(repair_full));
    expect(chain_wait >= 0 && chain_wait <= kChainWaitBound,
           where + ": element 1 passed " + std::to_string(chain_wait) + " cycles after element 0's close");
    expect(to_repair <= kPairToMigration, where + ": migration started " + std::to_string(to_repair) +
                                              " cycles after element 1's close");
    expect(report.spare_from - found <= kRepairBound,
           where + ": served " + std::to_string(report.spare_from - found) + " cycles after its finding read");
    worst_chain     = std::max(worst_chain, chain_wait);
    worst_migration = std::max(worst_migration, to_repair);
    full_at_take += took_full ? 1 : 0;
    full_in_link += link_full ? 1 : 0;
    full_at_repair += repair_full ? 1 : 0;
    held_in_link += held_beats >= 2 ? 1 : 0;
    backs_in_link += backs > 0 ? 1 : 0;

    expect(mapped_entry_of(bench, word) >= 0, where + ": word has no valid remap entry after its repair");
    bench.read_back({word});
    bench.read_back(fillers);
    words.push_back(word);
  }
  metric("lock_full_table_chain_wait_cycles", double(worst_chain));
  metric("lock_full_table_rounds_full_at_take", double(full_at_take));
  metric("lock_full_table_rounds_full_in_link", double(full_in_link));
  metric("lock_full_table_migration_cycles", double(worst_migration));
  auto seen = [&](int count, const std::string& what) {
    expect(count > 0, what + " in none of " + std::to_string(rounds) + " rounds");
  };
  seen(held_in_link, "a held read and a held partial write passing between the elements");
  seen(backs_in_link, "a write-back passing between the elements");
  seen(full_at_repair, "a full table between element 1's close and the migration");
  bench.check_counts("after locks met by a full table");
}

// ============================================================================
// Pair reports crowded in the pair register
// ============================================================================

constexpr int kCrowdRow       = 1500;
constexpr int kCrowdLeadRow   = 1400;
constexpr int kCrowdPassBank  = 4;   // its pair follows a pass element of row 0
constexpr int kCrowdAligned   = 6;   // closes that must fall within one cycle
constexpr int kCrowdPassIndex = 2 * kCrowdPassBank;  // element 0 of word 4

enum class BeatKind { Read, Full, Partial };

// A beat to a crowded word, submitted a number of cycles after bank 0's
// finding read reached the array. A beat ahead of the pair finds the word
// uncorrectable.
struct CrowdBeat {
  int      bank;
  BeatKind kind;
  int      submit;
  bool     ahead;
};

struct CrowdWord {
  uint32_t             word     = 0;
  uint64_t             data     = 0;
  uint64_t             contents = 0;
  int64_t              found    = -1;
  int64_t              served   = -1;
  int                  spare    = -1;
  std::vector<int64_t> elements;
  std::set<uint64_t>   values;
};

// Starts of the March elements on a row after a cycle: R1 at slot 0, the
// writes at the even slots 2 to 8 and the reads at the odd slots 3 to 9.
// Host beats cannot pass under the lock, so no other access fits this.
std::vector<int64_t> element_starts(const ArrayLog& log, int bank, int row, int64_t after) {
  std::map<int64_t, bool> accesses;
  for (const auto& access : log.of_row(bank, row)) {
    if (access.cycle > after) accesses[access.cycle] = access.write;
  }
  std::vector<int64_t> starts;
  for (const auto& item : accesses) {
    if (item.second) continue;
    bool fits = true;
    for (int slot = 2; slot <= 9 && fits; ++slot) {
      auto found = accesses.find(item.first + slot);
      fits = found != accesses.end() && found->second == (slot % 2 == 0);
    }
    if (fits) starts.push_back(item.first);
  }
  return starts;
}

// The largest set of cycles that lie within one cycle of each other
std::vector<int> within_one(const std::vector<int64_t>& cycles) {
  std::vector<int> best;
  for (int64_t low : cycles) {
    std::vector<int> group;
    for (size_t index = 0; index < cycles.size(); ++index) {
      if (cycles[index] == low || cycles[index] == low + 1) group.push_back(int(index));
    }
    if (group.size() > best.size()) best = group;
  }
  return best;
}

int64_t spread_of(const std::vector<int64_t>& cycles) {
  return *std::max_element(cycles.begin(), cycles.end()) - *std::min_element(cycles.begin(), cycles.end());
}

// Eight two-fault words of one row index, one per bank, are read as one
// burst, so that diagnosis takes their findings one a cycle and their pairs
// would close one a cycle. Host beats and a pass element hold each pair
// back by the cycles that separate its close from the last one, so that
// the element-1 closes fall within one cycle and the merged reports meet at
// the grant of the pair lane. A pair of bank 4 run first leaves the lane's
// round robin at bank 5, so bank 4, which closes with the first group, is
// granted last and waits 7 cycles (T6 of the repair budget at its worst).
// Every word must still be served within the bound of its own finding read.
// One of the pairs of banks 5 to 7 starts a cycle after the others, and
// which one depends on the seed. Seed 1 puts it on bank 5, and all eight
// closes then fall within one cycle, six of them in the same cycle. Seed 2
// puts it on bank 6, which moves banks 6 and 7 out of step, and only six
// closes fall within one cycle.
void test_pair_reports_crowded(Bench& bench) {
  quiet_start(bench);
  bench.set_scrub(false, true);
  Timing timing = calibrate(bench, word_index(kCrowdPassBank, 3000));

  // Cycles are counted from bank 0's finding read, with element 0 of bank
  // k's pair due at 10 + k and banks 5 and 6 both at 16. Partial writes
  // that reach banks 1 to 3 just before their pairs hold element 0 on the
  // row's write-table entry until cycles 14, 16 and 17, because the read is
  // uncorrectable and frees its entry two cycles after its correct stage.
  // Element 0's lock holds a read and a partial write to bank 0 and, behind
  // them in the two issue registers, a read and a full write to bank 1, so
  // that element 1 waits 6 and 2 cycles. Bank 4's element 0 follows a pass
  // element of row 0 that closes at cycle 16. Banks 5 to 7 need nothing.
  // On seed 1, element 1 of banks 0, 1, 2, 4, 5 and 6 then starts at cycle
  // 27 and of banks 3 and 7 at 28.
  const std::vector<CrowdBeat> beats = {
      {1, BeatKind::Partial, 5, true},  {2, BeatKind::Partial, 7, true}, {3, BeatKind::Partial, 8, true},
      {0, BeatKind::Partial, 9, false}, {1, BeatKind::Full, 9, false},
      {0, BeatKind::Read, 9, false},    {1, BeatKind::Read, 9, false},
  };
  const int64_t pass_after_read = 5;  // pass element start after bank 0's finding read
  const int64_t burst_lead      = 1;  // burst submitted to its first array read

  // lane pointer
  uint64_t lead_data = 0;
  uint32_t lead      = prepare_two_fault(bench, word_index(kCrowdPassBank, kCrowdLeadRow), lead_data);
  {
    ArrayLog lead_log(bench);
    read_word(bench, lead);
    wait_for(bench, [&]() { return lead_log.spare_write(kCrowdPassBank, {lead_data}) != nullptr; }, 3000,
             "leading pair of bank 4 served");
    bench.drain();
    bench.ticks(200);
  }

  std::vector<CrowdWord> words(kBanks);
  for (int bank = 0; bank < kBanks; ++bank) {
    auto& entry    = words[size_t(bank)];
    entry.word     = prepare_two_fault(bench, word_index(bank, kCrowdRow), entry.data);
    entry.contents = entry.data;
    entry.values.insert(entry.data);
  }
  EightBankCounts counts = read_eight_bank_counts(bench);
  bench.ticks(20);

  // pass element of bank 4 row 0, eight elements after the first
  ArrayLog log(bench);
  bench.set_march(true, kMarchInterval);
  int64_t first_element = -1;
  wait_for(bench, [&]() {
    first_element = log.first_read(word_index(0, 0));
    return first_element >= 0;
  }, 400, "first pass element");
  int64_t pass_start = first_element + kCrowdPassIndex * kMarchInterval;

  // finding reads and the beats that hold the pairs back
  TxnPtr  probe = bench.make_read(bench.address_of(words[0].word), kBanks - 1, 3, BurstIncr, 6);
  int64_t start = -1;
  std::vector<std::pair<CrowdBeat, TxnPtr>> sent;
  std::vector<uint64_t> before(beats.size());
  auto pending = [&]() {
    return std::count_if(words.begin(), words.end(), [](const CrowdWord& entry) { return entry.served < 0; });
  };
  {
    EveryCycle driver(bench, [&]() {
      if (start < 0) {
        start = log.first_read(words[0].word);
        if (start < 0) return;
      }
      // A held read passes ahead of the held write, so it returns the
      // contents from before the writes submitted with it.
      std::vector<uint64_t> held(kBanks);
      for (int bank = 0; bank < kBanks; ++bank) held[size_t(bank)] = words[size_t(bank)].contents;
      for (const auto& beat : beats) {
        if (bench.cycle != start + beat.submit) continue;
        auto&    entry   = words[size_t(beat.bank)];
        uint32_t address = bench.address_of(entry.word);
        before[sent.size()] = held[size_t(beat.bank)];
        TxnPtr txn;
        if (beat.kind == BeatKind::Read) {
          txn = bench.make_read(address, 0, 3, BurstIncr, 8);
        } else {
          uint64_t data = bench.random();
          uint8_t  strb = beat.kind == BeatKind::Full ? 0xFF : 0x0F;
          txn = bench.make_write(address, {data}, {strb}, 3, BurstIncr, 9);
          if (!beat.ahead) {
            entry.contents = merge(entry.contents, data, strb);
            entry.values.insert(entry.contents);
          }
        }
        bench.submit(txn);
        sent.push_back({beat, txn});
      }
      for (int bank = 0; bank < kBanks; ++bank) {
        auto& entry = words[size_t(bank)];
        if (entry.served >= 0) continue;
        if (const Access* access = log.spare_write(bank, entry.values)) {
          entry.served = access->cycle;
          entry.spare  = access->row;
        }
      }
    });
    tick_until(bench, pass_start - pass_after_read - burst_lead);
    bench.submit(probe);
    tick_until(bench, pass_start + 2);
    bench.set_march(false, kMarchInterval);
    int64_t limit = bench.cycle + 3000;
    while (pending() > 0 && bench.cycle < limit) bench.tick();
    bench.drain();
    bench.ticks(100);
  }

  // finding reads and beats
  expect(start >= 0, "bank 0's finding read not seen in the array log");
  for (int bank = 0; bank < kBanks; ++bank) {
    auto&       entry = words[size_t(bank)];
    std::string where = "crowded " + word_name(entry.word);
    expect(probe->beat_cycles.size() > size_t(bank), where + ": finding read not answered");
    expect(probe->beat_resp[size_t(bank)] == RespSlvErr, where + ": finding read answered " +
                                                             std::to_string(probe->beat_resp[size_t(bank)]) +
                                                             ", expected SLVERR");
    int64_t host_read = probe->beat_cycles[size_t(bank)] - 4 + timing.read_skew;
    entry.found       = log.first_read(entry.word);
    expect(entry.found == host_read, where + ": first array read in cycle " + std::to_string(entry.found) +
                                         ", its R beat gives cycle " + std::to_string(host_read));
    entry.elements = element_starts(log, bank, kCrowdRow, entry.found);
    expect(entry.elements.size() >= 2, where + ": " + std::to_string(entry.elements.size()) +
                                           " March elements on the word after its finding read, expected a pair");
  }
  for (size_t index = 0; index < sent.size(); ++index) {
    const auto& beat  = sent[index].first;
    const auto& txn   = sent[index].second;
    std::string where = "crowded " + word_name(words[size_t(beat.bank)].word) + " beat at cycle " +
                        std::to_string(beat.submit);
    if (beat.kind == BeatKind::Read) {
      expect(txn->beats_done > 0 && txn->beat_resp[0] == RespOkay && txn->beat_data[0] == before[index],
             where + ": read " + hex64(txn->beats_done > 0 ? txn->beat_data[0] : 0) + ", expected " +
                 hex64(before[index]) + " with OKAY");
    } else {
      uint32_t expected = beat.ahead ? RespSlvErr : RespOkay;
      expect(txn->resp_cycle >= 0 && txn->bresp == expected,
             where + ": write answered " + std::to_string(txn->bresp) + ", expected " + std::to_string(expected));
    }
  }

  // pass element ahead of bank 4's pair
  auto    pass     = element_starts(log, kCrowdPassBank, 0, 0);
  int64_t pass_run = -1;
  for (int64_t cycle : pass) {
    if (cycle < words[kCrowdPassBank].found + kElementSlots && cycle + kElementSlots > words[kCrowdPassBank].found) {
      pass_run = cycle;
    }
  }
  expect(pass_run >= 0, "no pass element on bank 4 row 0 around bank 4's finding read");
  expect(words[kCrowdPassBank].elements[0] == pass_run + kElementSlots,
         "bank 4's element 0 at cycle " + std::to_string(words[kCrowdPassBank].elements[0] - start) +
             ", the pass element closed at " + std::to_string(pass_run + kElementSlots - start));

  // closes, latencies and spare writes
  std::vector<int64_t> closes;
  std::vector<int64_t> latencies;
  std::vector<int64_t> after_close;
  std::string          missed;
  for (int bank = 0; bank < kBanks; ++bank) {
    const auto& entry = words[size_t(bank)];
    std::string where = "crowded " + word_name(entry.word);
    int64_t     close = entry.elements[1] + kElementSlots;
    std::printf("%s: read %lld, element 0 at %lld, element 1 at %lld, close at %lld, spare row %d written at "
                "%lld\n", where.c_str(), static_cast<long long>(entry.found - start),
                static_cast<long long>(entry.elements[0] - start), static_cast<long long>(entry.elements[1] - start),
                static_cast<long long>(close - start), entry.spare, static_cast<long long>(entry.served - start));
    expect(entry.served >= 0, where + ": not served from a spare within 3000 cycles of the reads");
    expect(entry.served > close, where + ": spare written in cycle " + std::to_string(entry.served) +
                                     ", before its pair closed in cycle " + std::to_string(close));
    int64_t latency = entry.served - entry.found;
    metric("pair_reports_crowded_bank" + std::to_string(bank) + "_cycles", double(latency));
    if (latency > kRepairBound && missed.empty()) {
      missed = where + ": served " + std::to_string(latency) + " cycles after its finding read, bound " +
               std::to_string(kRepairBound);
    }
    closes.push_back(close);
    latencies.push_back(latency);
    after_close.push_back(entry.served - close);
  }
  std::vector<int>     group = within_one(closes);
  std::vector<int64_t> group_after;
  std::string          members;
  for (int bank : group) {
    group_after.push_back(after_close[size_t(bank)]);
    members += (members.empty() ? "" : " ") + std::to_string(bank);
  }
  int64_t worst = *std::max_element(latencies.begin(), latencies.end());
  std::printf("crowded: element-1 closes spread over %lld cycles, banks %s within one cycle, spare write after "
              "the close %lld to %lld cycles over them (spread %lld), worst %lld cycles after a finding read\n",
              static_cast<long long>(spread_of(closes)), members.c_str(),
              static_cast<long long>(*std::min_element(group_after.begin(), group_after.end())),
              static_cast<long long>(*std::max_element(group_after.begin(), group_after.end())),
              static_cast<long long>(spread_of(group_after)), static_cast<long long>(worst));
  metric("pair_reports_crowded_close_spread_cycles", double(spread_of(closes)));
  metric("pair_reports_crowded_aligned_banks", double(group.size()));
  metric("pair_reports_crowded_close_to_spare_spread_cycles", double(spread_of(group_after)));
  metric("pair_reports_crowded_cycles", double(worst));
  expect(int(group.size()) >= kCrowdAligned, "only " + std::to_string(group.size()) +
                                                 " element-1 closes within one cycle, the crowd was not built");

  // The reports of the group are offered within two cycles and granted one
  // a cycle, and the steps from the take to the spare write are the same in
  // these quiet banks with free spares, so the spare writes keep the spread
  // of the grants.
  expect(spread_of(group_after) >= int64_t(group.size()) - 2,
         "spare writes " + std::to_string(spread_of(group_after)) + " cycles apart after the closes of " +
             std::to_string(group.size()) + " banks, the pair lane was not crowded");

  // entries, counters and data
  std::vector<std::pair<uint32_t, int>> spares;
  for (const auto& entry : words) spares.push_back({entry.word, entry.spare});
  check_eight_repairs(bench, "crowded", spares, counts);
  std::vector<uint32_t> repaired = {lead};
  for (const auto& entry : words) {
    auto read = bench.make_read(bench.address_of(entry.word));
    bench.submit(read);
    bench.drain();
    expect(read->beat_resp[0] == RespOkay && read->beat_data[0] == entry.contents,
           "crowded " + word_name(entry.word) + ": read back " + hex64(read->beat_data[0]) + " with response " +
               std::to_string(read->beat_resp[0]) + ", expected " + hex64(entry.contents) + " with OKAY");
    repaired.push_back(entry.word);
  }
  expect(missed.empty(), missed);
  bench.check_counts("after crowded pair reports");
  bench.read_back(repaired);
}

// ============================================================================
// Victims left unprepared
// ============================================================================

// Remap chain figures of the repair bound, each from the first access of its
// sequence: a test on the repair path takes 11 accesses, a copy-back makes
// its home write at slot 8 and a migration its spare write at slot 4. A link
// into a physical row waits at most 2 cycles and a link into a locked word
// at most 6.
constexpr int64_t kCopyBackCycles  = 9;
constexpr int64_t kMoveCycles      = 4;
constexpr int64_t kLinkToRow       = 2;
constexpr int64_t kLinkToWord      = 6;
constexpr int64_t kVictimOnPath    = kPathTestAccesses + kLinkToWord + kCopyBackCycles + kLinkToRow +
                                     kPathTestAccesses;
// Both victims tested on the path and the first freed spare failing its test
constexpr int64_t kUnpreparedChain = kVictimOnPath + kLinkToRow + kVictimOnPath + kLinkToWord + kMoveCycles;

// First access to a row at or after a log position, before a cycle
const Access* first_access(const ArrayLog& log, int bank, int row, size_t from, int64_t before) {
  for (size_t index = from; index < log.accesses.size(); ++index) {
    const auto& access = log.accesses[index];
    if (access.cycle >= before) break;
    if (access.bank == bank && access.row == row) return &access;
  }
  return nullptr;
}

// Accesses to a row between two cycles, and whether they wrote the 0x55
// patterns of a full test
int accesses_between(const ArrayLog& log, int bank, int row, int64_t after, int64_t before, bool& full_test) {
  int count = 0;
  full_test = false;
  for (const auto& access : log.accesses) {
    if (access.bank != bank || access.row != row || access.cycle <= after || access.cycle >= before) continue;
    ++count;
    if (access.write && access.value.data == 0x5555555555555555ULL) full_test = true;
  }
  return count;
}

// Two single-fault allocations fill the CAM and a multi-fault allocation
// follows them back to back, so neither victim has had its home row
// prepared when the multi-fault chain starts. The spare of the first victim
// holds a stuck cell that agrees with its word, so its freed spare fails its
// test and the chain goes on with the second victim. Host reads and writes
// to other words keep the bank busy, which holds the background tests back.
// The chain must test both home rows on the path and still end within the
// derived figure.
void test_chain_victim_unprepared(Bench& bench) {
  quiet_start(bench);
  const int bank    = 3;
  auto      singles = allocate(bench, bank, 62, false, 1000);
  for (uint32_t word : singles) write_word(bench, word, bench.random());
  bench.drain();
  bench.ticks(400);
  expect_pointers(bench, bank, 0, 1);

  // A and B take entries 1 and 0 and become the second and first victims,
  // and M is the multi-fault word
  const std::vector<uint32_t> words = {word_index(bank, 3100), word_index(bank, 3200), word_index(bank, 3300)};
  const uint32_t first_victim  = words[1];
  const uint32_t second_victim = words[0];
  const uint32_t target        = words[2];
  std::vector<uint64_t> values;
  for (uint32_t word : words) {
    values.push_back(bench.random());
    write_word(bench, word, values.back());
  }
  bench.drain();
  Code72 code = hsiao::encode(values[1]);
  int    bit  = int(bench.random_below(72));
  stick(bench, bank, kHomeRows, bit, code.bit(bit));
  uint32_t repairs = bench.apb_read(reg::kRepairCount);

  std::set<uint32_t> avoid(singles.begin(), singles.end());
  avoid.insert(words.begin(), words.end());
  std::set<uint32_t> written;
  bool saturate = true;
  auto pressure = [&]() {
    if (!saturate) return;
    keep_bank_busy(bench, bank, avoid, written, true);
  };
  ArrayLog   log(bench);
  EveryCycle driver(bench, pressure);
  bench.ticks(60);

  // Diagnosis serves a multi-fault request ahead of single-fault ones, so
  // each request is written once the migration before it has read its word
  for (size_t index = 0; index < words.size(); ++index) {
    wait_for(bench, [&]() { return (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
             4000, "REMAP_ALLOC idle");
    size_t mark = log.accesses.size();
    bench.apb_write(reg::kRemapAlloc, (uint32_t(RefModel::row_of(words[index])) << HF_BISR_REMAP_ALLOC_ROW_SHIFT) |
                                          (uint32_t(bank) << HF_BISR_REMAP_ALLOC_BANK_SHIFT) |
                                          (index == 2 ? HF_BISR_REMAP_ALLOC_MULTI_MASK : 0u));
    bench.model.touch(words[index]);
    if (index == 2) break;
    wait_for(bench, [&]() {
      for (size_t position = mark; position < log.accesses.size(); ++position) {
        const auto& access = log.accesses[position];
        if (access.bank == bank && access.row == RefModel::row_of(words[index]) && !access.write) return true;
      }
      return false;
    }, 4000, "migration of " + word_name(words[index]));
  }
  wait_for(bench, [&]() { return log.spare_write(bank, {values[2]}) != nullptr; }, 4000,
           "spare write of " + word_name(target));
  saturate = false;
  bench.drain();

  // the chain opens once B is in its spare and ends with M's spare write
  const Access* filled = log.spare_write(bank, {values[1]});
  const Access* served = log.spare_write(bank, {values[2]});
  expect(filled != nullptr, "no spare write of " + word_name(first_victim));
  int first_row  = RefModel::row_of(first_victim);
  int second_row = RefModel::row_of(second_victim);
  size_t from = 0;
  while (from < log.accesses.size() && log.accesses[from].cycle <= filled->cycle) ++from;
  const Access* start       = first_access(log, bank, first_row, from, served->cycle);
  const Access* first_copy  = first_access(log, bank, int(kHomeRows), from, served->cycle);
  const Access* second_copy = first_access(log, bank, int(kHomeRows) + 1, from, served->cycle);
  expect(start != nullptr && first_copy != nullptr && second_copy != nullptr,
         "expected a home-row test of " + word_name(first_victim) + " and copy-backs from entries 0 and 1");

  // both home rows tested on the path, each right ahead of its copy-back
  bool full_test = false;
  int  tested    = accesses_between(log, bank, first_row, filled->cycle, first_copy->cycle, full_test);
  expect(tested == kPathTestAccesses && full_test,
         std::to_string(tested) + " accesses to the home row of " + word_name(first_victim) +
             " ahead of its copy-back, expected a full test of " + std::to_string(kPathTestAccesses));
  tested = accesses_between(log, bank, second_row, first_copy->cycle, second_copy->cycle, full_test);
  expect(tested == kPathTestAccesses && full_test,
         std::to_string(tested) + " accesses to the home row of " + word_name(second_victim) +
             " between the two copy-backs, expected a full test of " + std::to_string(kPathTestAccesses));

  int64_t opened = start->cycle - filled->cycle;
  int64_t length = served->cycle - start->cycle + 1;
  std::printf("spare write of %s at %lld, chain from %lld, copy-backs from %lld and %lld, spare write of %s "
              "at %lld\n",
              word_name(first_victim).c_str(), static_cast<long long>(filled->cycle),
              static_cast<long long>(start->cycle), static_cast<long long>(first_copy->cycle),
              static_cast<long long>(second_copy->cycle), word_name(target).c_str(),
              static_cast<long long>(served->cycle));
  metric("chain_victim_unprepared_cycles", double(length));
  expect(opened <= kChainAfterRepair, "chain opened " + std::to_string(opened) + " cycles after the spare write "
                                      "before, over " + std::to_string(kChainAfterRepair));
  expect(length <= kUnpreparedChain, "chain with both victims tested on the path took " + std::to_string(length) +
                                         " cycles, over " + std::to_string(kUnpreparedChain));

  bench.ticks(200);
  expect_register(bench, reg::kRepairCount, repairs + 3, "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  expect_entry(bench, bank, 0, HF_BISR_REMAP_STATE_RETIRED, 0, false, "after the chain, failed freed spare");
  expect_entry(bench, bank, 1, HF_BISR_REMAP_STATE_VALID, target, true, "after the chain, second victim's entry");
  expect(mapped_entry_of(bench, first_victim) < 0, word_name(first_victim) + " still mapped");
  expect(mapped_entry_of(bench, second_victim) < 0, word_name(second_victim) + " still mapped");
  expect_pointers(bench, bank, 2, 1);
  bench.read_back(words);
  bench.read_back(singles);
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
  bench.check_counts("after a chain with unprepared victims");
}

// ============================================================================
// Held repair resumed behind a later word
// ============================================================================

// A multi-fault word H is found by a read and its repair comes back
// aborted, because two soft flips made its locked read uncorrectable, so
// its entry is held until the word reads correctable. H is then rewritten
// with one stuck bit wrong. A later two-fault word L of the bank is found
// by a read, and H's corrected read follows at a growing offset, so that
// H resumes either while L waits for or runs its pair, or right behind
// L's merged report, within the 9 cycles of DispatchBound_A. The bank
// holds host reads during the second pair element, so a read sent then
// reaches the array just after its last read. The resumed entry must be
// renewed in age, so L keeps the base bound, L is migrated ahead of H,
// and H is served within the queued bound counted from its corrected read.
// A release taken exactly one cycle before L's report, the case that
// DispatchBound_A caught, needs a corrected read of H during that element
// and is not built here.
void test_repair_held_resumes(Bench& bench) {
  quiet_start(bench);
  bench.set_scrub(false, false);
  ArrayLog   log(bench);
  const int trials     = 8;
  const int pair_reads = 10;
  const int window_end = 3;
  int       in_window  = 0;
  int       before     = 0;
  int64_t   worst      = 0;
  uint32_t  repairs    = bench.apb_read(reg::kRepairCount);

  // cycles from the later word's finding read to the held word's read
  const std::vector<int64_t> offsets = {0, 1, 2, 3, 4, 20, 24, 28};

  auto reads_of = [&](int bank, int row, size_t from) {
    std::vector<int64_t> cycles;
    for (size_t index = from; index < log.accesses.size(); ++index) {
      const Access& access = log.accesses[index];
      if (access.bank == bank && access.row == row && !access.write) cycles.push_back(access.cycle);
    }
    return cycles;
  };

  std::vector<uint32_t> checked;
  for (int trial = 0; trial < trials; ++trial) {
    const int bank      = trial % 8;
    const int held_row  = 300 + 40 * trial;
    const int later_row = held_row + 7;
    uint32_t  held      = word_index(bank, held_row);
    uint32_t  later     = word_index(bank, later_row);

    // held word: two stuck data bits, found by a read
    uint64_t held_data = bench.random();
    write_word(bench, held, held_data);
    bench.drain();
    bench.ticks(8);
    int    bit_p = int(bench.random_below(64));
    int    bit_q = (bit_p + 1 + int(bench.random_below(63))) % 64;
    Code72 cells = bench.cells.peek(bank, held_row);
    bool   stuck_p = !cells.bit(bit_p);
    bool   stuck_q = !cells.bit(bit_q);
    stick(bench, bank, held_row, bit_p, stuck_p);
    stick(bench, bank, held_row, bit_q, stuck_q);
    bench.model.touch(held);
    size_t mark = log.accesses.size();
    read_word(bench, held);
    wait_for(bench, [&]() { return reads_of(bank, held_row, mark).size() >= size_t(1 + pair_reads); }, 400,
             "pair on " + word_name(held));

    // two soft flips, so that the migration's locked read is uncorrectable
    // even with the pair listed
    Code72 pair_only;
    pair_only.flip_bit(bit_p);
    pair_only.flip_bit(bit_q);
    int flip_x = 0;
    int flip_y = 0;
    for (;;) {
      flip_x = int(bench.random_below(72));
      flip_y = int(bench.random_below(72));
      if (flip_x == flip_y || flip_x == bit_p || flip_x == bit_q || flip_y == bit_p || flip_y == bit_q) continue;
      Code72 stored = bench.cells.peek(bank, held_row);
      stored.flip_bit(flip_x);
      stored.flip_bit(flip_y);
      if (hsiao::decode(stored).klass == EccClass::Uncorrectable &&
          hsiao::syndrome(stored) != hsiao::syndrome(pair_only)) {
        break;
      }
    }
    bench.cells.flip(bank, held_row, flip_x);
    bench.model.note_flip(bank, held_row, flip_x);
    bench.cells.flip(bank, held_row, flip_y);
    bench.model.note_flip(bank, held_row, flip_y);
    bench.ticks(300);
    bench.drain();
    expect(log.spare_write(bank, {held_data}, mark) == nullptr,
           word_name(held) + " migrated although its locked read was uncorrectable");

    // rewrite it with bit p wrong and bit q right, so that it reads corrected
    uint64_t rewritten = bench.random();
    rewritten = (rewritten & ~(1ULL << bit_p)) | (uint64_t(!stuck_p) << bit_p);
    rewritten = (rewritten & ~(1ULL << bit_q)) | (uint64_t(stuck_q) << bit_q);
    write_word(bench, held, rewritten);
    bench.drain();
    bench.ticks(8);

    // later two-fault word of the bank
    uint64_t later_data = 0;
    prepare_two_fault(bench, later, later_data);

    // its finding read, then the held word's corrected read at the trial's
    // offset from that read
    size_t  later_mark = log.accesses.size();
    int64_t trigger    = -1;
    bool    sent       = false;
    read_word(bench, later);
    wait_for(bench, [&]() { return sent; }, 600, "finding read of " + word_name(later), [&]() {
      if (trigger < 0 && !reads_of(bank, later_row, later_mark).empty()) trigger = bench.cycle;
      if (trigger >= 0 && bench.cycle >= trigger + offsets[size_t(trial)]) {
        read_word(bench, held);
        sent = true;
      }
    });
    wait_for(bench, [&]() {
      return log.spare_write(bank, {later_data}, later_mark) != nullptr &&
             log.spare_write(bank, {rewritten}, later_mark) != nullptr;
    }, 2000, "migrations of " + word_name(later) + " and " + word_name(held));
    bench.drain();

    // times from the array log
    auto    later_reads = reads_of(bank, later_row, later_mark);
    auto    held_reads  = reads_of(bank, held_row, later_mark);
    int64_t found       = later_reads.front() + 1;
    int64_t pair_end    = later_reads[size_t(pair_reads)];
    int64_t woken       = held_reads.front();
    int64_t served_later = log.spare_write(bank, {later_data}, later_mark)->cycle;
    int64_t served_held  = log.spare_write(bank, {rewritten}, later_mark)->cycle;
    bool    early        = woken > found && woken < pair_end;
    bool    window       = woken > pair_end && woken <= pair_end + window_end;
    before += early;
    in_window += window;
    std::printf("trial %d: %s found at %lld, last pair read at %lld, served at %lld; %s read at %lld, served at %lld%s\n",
                trial, word_name(later).c_str(), static_cast<long long>(found), static_cast<long long>(pair_end),
                static_cast<long long>(served_later), word_name(held).c_str(), static_cast<long long>(woken),
                static_cast<long long>(served_held),
                early ? ", before the report" : window ? ", right behind the report" : "");
    worst = std::max(worst, served_later - found);
    expect(served_later < served_held, word_name(held) + ", resumed at " + std::to_string(woken) +
                                           ", migrated ahead of " + word_name(later) + ", found at " +
                                           std::to_string(found));
    expect(served_later - found <= kRepairBound,
           word_name(later) + " served " + std::to_string(served_later - found) + " cycles after its finding read");
    expect(served_held - woken <= kRepairBound + kQueuedPairCost + kQueuedRepairCost,
           word_name(held) + " served " + std::to_string(served_held - woken) +
               " cycles after its corrected read, past its queued bound");
    checked.push_back(held);
    checked.push_back(later);
  }

  metric("repair_held_resumes_later_cycles", double(worst));
  metric("repair_held_resumes_before_report", double(before));
  metric("repair_held_resumes_behind_report", double(in_window));
  expect(before > 0, "no trial read the held word between the later word's finding read and its last "
                             "pair read");
  expect(in_window > 0, "no trial read the held word within " + std::to_string(window_end) +
                            " cycles after the later word's last pair read");
  bench.ticks(100);
  expect_register(bench, reg::kRepairCount, repairs + uint32_t(2 * trials), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  bench.read_back(checked);
  bench.check_counts("after resumed held repairs");
}

// ============================================================================
// Pair of a recurring word behind an earlier repair
// ============================================================================

// First access of an element on a word's row after a cycle: a read whose
// word comes back two cycles later with its odd or its even bits inverted.
int64_t element_start(const ArrayLog& log, uint32_t word, int64_t after) {
  const Code72 odd{0xAAAAAAAAAAAAAAAAULL, 0xAA};
  const Code72 even{0x5555555555555555ULL, 0x55};
  auto accesses = log.of_row(RefModel::bank_of(word), RefModel::row_of(word));
  for (size_t index = 0; index < accesses.size(); ++index) {
    const Access& read = accesses[index];
    if (read.write || read.cycle <= after) continue;
    for (size_t next = index + 1; next < accesses.size() && accesses[next].cycle <= read.cycle + 2; ++next) {
      const Access& write = accesses[next];
      if (!write.write || write.cycle != read.cycle + 2) continue;
      Code72 with_odd{read.value.data ^ odd.data, uint8_t(read.value.check ^ odd.check)};
      Code72 with_even{read.value.data ^ even.data, uint8_t(read.value.check ^ even.check)};
      if (write.value == with_odd || write.value == with_even) return read.cycle;
    }
  }
  return -1;
}

// A word X has an idle entry from a pair that proved nothing on two soft
// flips, and is then rewritten over one stuck cell, so that its reads are
// corrected and the verify read of its demand scrub slot recurs. X is read,
// and a two-fault word W of its bank is read uncorrectable at a growing
// offset after it, so that X's recurring error is taken after W's finding,
// in some trials while W's pair runs. The recurrence asks for a pair and
// renews X's entry, so X's pair starts only after W's spare write, and W is
// served within the base bound.
void test_pair_behind_recur(Bench& bench) {
  quiet_start(bench);
  bench.set_scrub(false, true);
  const int trials  = 8;
  int       during  = 0;
  int       after   = 0;
  int64_t   worst   = 0;
  ArrayLog  log(bench);

  for (int trial = 0; trial < trials; ++trial) {
    const int   bank  = trial;
    std::string where = "trial " + std::to_string(trial);
    uint32_t    flagged = word_index(bank, 600 + 20 * trial);
    int         row     = RefModel::row_of(flagged);

    // idle entry: two soft flips read uncorrectable and a pair that proves
    // nothing
    write_word(bench, flagged, bench.random());
    bench.drain();
    bench.ticks(8);
    int bit = int(bench.random_below(71));
    bench.cells.flip(bank, row, bit);
    bench.model.note_flip(bank, row, bit);
    bench.cells.flip(bank, row, bit + 1);
    bench.model.note_flip(bank, row, bit + 1);
    pop_log(bench);
    read_word(bench, flagged);
    bench.drain();
    bench.ticks(150);
    auto records = pop_log(bench);
    int  report  = record_position(records, HF_BISR_LOG_MARCH, flagged);
    expect(report >= 0 && records[size_t(report)].count == 0,
           where + ": " + word_name(flagged) + " has no pair report without a proven bit");

    // rewritten over one stuck cell, so that it reads corrected
    uint64_t data = bench.random();
    write_word(bench, flagged, data);
    bench.drain();
    int stuck_bit = int(bench.random_below(64));
    stick(bench, bank, row, stuck_bit, !((data >> stuck_bit) & 1));
    bench.model.touch(flagged);

    uint64_t word_data = 0;
    uint32_t word      = prepare_two_fault(bench, word_index(bank, 1800 + 20 * trial), word_data);
    pop_log(bench);
    size_t mark = log.accesses.size();

    // X's corrected read, then W's finding read at the trial's offset
    read_word(bench, flagged);
    bench.ticks(1 + 2 * trial);
    int64_t sent = bench.cycle;
    read_word(bench, word);
    wait_for(bench, [&]() { return log.spare_write(bank, {word_data}, mark) != nullptr; }, 1500,
             where + ": spare write of " + word_name(word));
    bench.ticks(300);
    bench.drain();

    // order of the findings, and the start of X's pair
    records       = pop_log(bench);
    int finding   = record_position(records, HF_BISR_LOG_HOST_UE, word);
    int recurring = record_position(records, HF_BISR_LOG_SCRUB_RECUR, flagged);
    int64_t found = -1;
    for (const auto& access : log.of_row(bank, RefModel::row_of(word))) {
      if (access.cycle >= sent && !access.write && hsiao::decode(access.value).klass == EccClass::Uncorrectable) {
        found = access.cycle + 1;
        break;
      }
    }
    expect(finding >= 0 && found >= 0, where + ": " + word_name(word) + " not read uncorrectable");
    expect(recurring >= 0, where + ": no recurring error of " + word_name(flagged));
    int64_t    served = log.spare_write(bank, {word_data}, mark)->cycle;
    PairWindow window = pair_window(log, word, found);
    int64_t    pair   = element_start(log, flagged, found);
    bool       later  = recurring > finding;
    bool       inside = later && pair >= 0 && window.last_read >= 0;
    std::printf("%s: %s found at %lld, pair to %lld, served at %lld; %s recurrence %s, its pair at %lld\n",
                where.c_str(), word_name(word).c_str(), static_cast<long long>(found),
                static_cast<long long>(window.close()), static_cast<long long>(served), word_name(flagged).c_str(),
                later ? "after the finding" : "before the finding", static_cast<long long>(pair));
    worst = std::max(worst, served - found);
    expect(served - found <= kRepairBound, where + ": " + word_name(word) + " served " +
                                               std::to_string(served - found) + " cycles after its finding read");
    if (later) {
      ++after;
      during += inside;
      expect(pair < 0 || pair > served, where + ": pair of " + word_name(flagged) + " at " + std::to_string(pair) +
                                            ", whose recurrence was taken after the finding of " + word_name(word) +
                                            ", started before its spare write at " + std::to_string(served));
    }
  }

  metric("pair_behind_recur_cycles", double(worst));
  metric("pair_behind_recur_after_finding", double(after));
  expect(after > 0, "no trial had the recurring error taken after the two-fault word's finding");
  bench.check_counts("after pairs behind recurring errors");
}

// ============================================================================
// Target spare tested on the repair path
// ============================================================================

// The migration writes its spare at slot 4 of its own sequence
constexpr int64_t kSpareWriteSlot = 4;

const uint64_t kSparePatterns[] = {0, ~0ULL, 0x5555555555555555ULL, 0xAAAAAAAAAAAAAAAAULL};

// Accesses to a row from a log position on, before a cycle
std::vector<Access> accesses_before(const ArrayLog& log, int bank, int row, size_t from, int64_t before) {
  std::vector<Access> result;
  for (const Access& access : log.of_row(bank, row, from)) {
    if (access.cycle < before) result.push_back(access);
  }
  return result;
}

std::string access_listing(const std::vector<Access>& accesses) {
  std::string text;
  size_t      first = accesses.size() > 16 ? accesses.size() - 16 : 0;
  for (size_t index = first; index < accesses.size(); ++index) {
    text += std::string(" ") + (accesses[index].write ? "W" : "R") + "@" + std::to_string(accesses[index].cycle);
  }
  return text.empty() ? " nothing" : text;
}

// Whether the accesses from an index on are a spare test in consecutive
// cycles: the four patterns written at slots 0, 2, 4 and 6, each read in the
// next slot, and on the repair path three more reads at slots 8 to 10.
bool spare_test_at(const std::vector<Access>& accesses, size_t first, bool on_path) {
  size_t count = on_path ? size_t(kPathTestAccesses) : 8;
  if (first + count > accesses.size()) return false;
  for (size_t slot = 0; slot < count; ++slot) {
    const Access& access = accesses[first + slot];
    bool          write  = slot < 8 && slot % 2 == 0;
    if (access.cycle != accesses[first].cycle + int64_t(slot) || access.write != write) return false;
    uint64_t pattern = kSparePatterns[std::min<size_t>(slot, 7) / 2];
    if (write && (access.value.data != pattern || access.value.check != uint8_t(pattern))) return false;
  }
  return true;
}

struct PathTest {
  int64_t first = -1;
  int64_t last  = -1;
};

// The last accesses to a spare row before a cycle must be the 11 of a test
// on the repair path, and no spare test of the row may come before them from
// the log position on, which is the reset release.
PathTest path_test_before(const ArrayLog& log, int bank, int row, size_t since, int64_t before,
                          const std::string& where) {
  auto        accesses = accesses_before(log, bank, row, since, before);
  std::string name     = "spare row " + std::to_string(row) + " of bank " + std::to_string(bank);
  size_t      first    = accesses.size() >= size_t(kPathTestAccesses) ? accesses.size() - kPathTestAccesses : 0;
  expect(accesses.size() >= size_t(kPathTestAccesses) && spare_test_at(accesses, first, true),
         where + ": " + name + " saw" + access_listing(accesses) + " before cycle " + std::to_string(before) +
             ", expected a test of 11 accesses on the repair path to end there");
  for (size_t index = 0; index < first; ++index) {
    expect(!spare_test_at(accesses, index, false),
           where + ": " + name + " was already tested in cycle " + std::to_string(accesses[index].cycle) +
               ", so the repair did not find its target untested");
  }
  return {accesses[first].cycle, accesses.back().cycle};
}

// A repair into a target spare that was tested on its path: the target's
// test, the migration's locked read of the home row and its spare write
struct TargetRepair {
  PathTest test;
  int64_t  locked      = -1;
  int64_t  spare_write = -1;
  Code72   spare_value;

  int64_t gap() const { return locked - test.last; }
};

// The migration's locked read must follow the last access of the target's
// test in the next cycle, or after a link wait of at most link_wait cycles,
// and write the spare at its slot 4. The locked read is the first read of the
// home row from the request on, so nothing else may read that row.
TargetRepair check_target_repair(const ArrayLog& log, uint32_t word, int entry, size_t since_reset,
                                 size_t since_request, int64_t link_wait, const std::string& where) {
  int          bank  = RefModel::bank_of(word);
  int          spare = kHomeRows + entry;
  TargetRepair repair;
  repair.locked = log.first_read(word, since_request);
  expect(repair.locked >= 0, where + ": no locked read of " + word_name(word));
  repair.test = path_test_before(log, bank, spare, since_reset, repair.locked, where);
  for (const Access& access : log.of_row(bank, spare, log.after(repair.locked), 1)) {
    repair.spare_write = access.cycle;
    repair.spare_value = access.value;
    break;
  }
  std::printf("%s: %s, test of spare row %d in cycles %lld to %lld, locked read in %lld, spare write in %lld\n",
              where.c_str(), word_name(word).c_str(), spare, static_cast<long long>(repair.test.first),
              static_cast<long long>(repair.test.last), static_cast<long long>(repair.locked),
              static_cast<long long>(repair.spare_write));
  std::string expected = link_wait == 0 ? "1" : "1 to " + std::to_string(1 + link_wait);
  expect(repair.gap() >= 1 && repair.gap() <= 1 + link_wait,
         where + ": the locked read of " + word_name(word) + " came " + std::to_string(repair.gap()) +
             " cycles after the last access of its target's test, expected " + expected);
  expect(repair.spare_write == repair.locked + kSpareWriteSlot,
         where + ": spare row " + std::to_string(spare) + " written in cycle " + std::to_string(repair.spare_write) +
             ", expected slot 4 of the migration, cycle " + std::to_string(repair.locked + kSpareWriteSlot));
  return repair;
}

void expect_entry(Bench& bench, int bank, int index, uint32_t state, int row, bool multi, const std::string& where) {
  CamEntry entry = read_cam_entry(bench, bank, index);
  std::string name = where + ": entry " + std::to_string(index) + " of bank " + std::to_string(bank);
  expect(entry.state == state, name + " is in state " + std::to_string(entry.state) + ", expected " +
                                   std::to_string(state));
  if (state != HF_BISR_REMAP_STATE_VALID) return;
  expect(entry.row == uint32_t(row) && entry.multi == multi,
         name + " maps row " + std::to_string(entry.row) + (entry.multi ? " multi" : " single") + ", expected row " +
             std::to_string(row) + (multi ? " multi" : " single"));
}

// Writes the word once the sweep has run, reads it back and expects its
// codeword in the spare row, with no write to the home row from the log
// position on
void expect_served_from_spare(Bench& bench, const ArrayLog& log, uint32_t word, int entry, size_t since,
                              const std::string& where) {
  int      bank = RefModel::bank_of(word);
  uint64_t data = bench.random();
  write_word(bench, word, data);
  bench.drain();
  bench.read_back({word});
  expect(bench.cells.peek(bank, kHomeRows + entry) == hsiao::encode(data),
         where + ": spare row " + std::to_string(kHomeRows + entry) + " does not hold the data written to " +
             word_name(word));
  auto home_writes = log.of_row(bank, RefModel::row_of(word), since, 1);
  expect(home_writes.empty(), where + ": home row of " + word_name(word) + " written in cycle " +
                                  (home_writes.empty() ? "" : std::to_string(home_writes.front().cycle)) +
                                  " after the migration");
}

// Reset with init_hold_i high and a REMAP_ALLOC request whose setup phase
// is in cycle 1, then the March and the patrol turned off
void reset_with_request(Bench& bench, bool boot_march, uint32_t word, bool multi) {
  bench.top->boot_march_en_i = boot_march;
  bench.top->init_hold_i     = 1;
  bench.assert_reset();
  bench.ticks(4);
  bench.release_reset(true);
  bench.model.touch(word);
  auto written = bench.apb(true, reg::kRemapAlloc, remap_alloc_value(word, multi));
  expect(!written.slverr, "REMAP_ALLOC write in cycle 1 answered PSLVERR");
  bench.apb_write(reg::kMarchCtrl, 0);
  bench.set_scrub(false, false);
}

void wait_repairs(Bench& bench, uint32_t count, int64_t limit, const std::string& where) {
  int64_t start = bench.cycle;
  while (bench.apb_read(reg::kRepairCount) < count) {
    expect(bench.cycle - start < limit, where + ": REPAIR_COUNT below " + std::to_string(count) + " after " +
                                            std::to_string(limit) + " cycles");
    bench.ticks(16);
  }
}

void start_sweep(Bench& bench) {
  bench.apb_write(reg::kInitCtrl, HF_BISR_INIT_CTRL_GO_MASK);
  bench.wait_init_done(8000);
}

// A single-fault allocation placed in cycle 1 under init_hold_i reaches the
// remap before the test of RC1F's entry after reset has started, so entry 63
// is tested on the repair path. With a stuck cell in its spare that test
// fails, entry 63 is retired and entry 62 is tested on the path in turn.
// Gives the cycles from the failing test's last access to the next test's
// first, or -1 without a failing test.
int64_t target_before_go(Bench& bench, bool spare_bad) {
  const int         bank  = spare_bad ? 6 : 5;
  const uint32_t    word  = word_index(bank, 100 + int(bench.random_below(3900)));
  const std::string where = spare_bad ? "failing target" : "before GO";
  const std::string name  = spare_bad ? "failed_target" : "before_go";
  const int         entry = spare_bad ? 62 : 63;

  // reset and request
  int64_t retest_gap = -1;
  if (spare_bad) stick(bench, bank, kHomeRows + 63, int(bench.random_below(72)), bench.random_below(2) != 0);
  ArrayLog log(bench);
  reset_with_request(bench, false, word, false);
  wait_repairs(bench, 1, 2000, where);

  // target test and migration
  TargetRepair repair = check_target_repair(log, word, entry, 0, 0, 0, where);
  metric("repair_target_test_chain_" + name + "_gap_cycles", double(repair.gap()));
  expect(repair.spare_value == hsiao::encode(0),
         where + ": the migration before INIT_DONE wrote " + hex64(repair.spare_value.data) +
             " into the spare, expected the zero codeword");

  // failing first target
  if (spare_bad) {
    PathTest failed = path_test_before(log, bank, kHomeRows + 63, 0, repair.test.first, where);
    retest_gap      = repair.test.first - failed.last;
    std::printf("%s: failing test of spare row %d in cycles %lld to %lld\n", where.c_str(), kHomeRows + 63,
                static_cast<long long>(failed.first), static_cast<long long>(failed.last));
    metric("repair_target_test_chain_failed_test_gap_cycles", double(retest_gap));
    expect_entry(bench, bank, 63, HF_BISR_REMAP_STATE_RETIRED, 0, false, where);
  }
  expect_entry(bench, bank, entry, HF_BISR_REMAP_STATE_VALID, RefModel::row_of(word), false, where);

  // word after the sweep
  size_t migrated = log.after(repair.spare_write);
  start_sweep(bench);
  expect_served_from_spare(bench, log, word, entry, migrated, where);
  expect_register(bench, reg::kRepairCount, 1, where + ": REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, where + ": UNREPAIRED_COUNT");
  return retest_gap;
}

// Both straps are high and a multi-fault allocation is placed in cycle 1.
// The remap starts nothing while the boot March is on the spare rows, so the
// command finds entry 0 untested and tests it on its path once they are done.
void target_during_boot_march(Bench& bench) {
  const int         bank  = 2;
  const uint32_t    word  = word_index(bank, 100 + int(bench.random_below(3900)));
  const std::string where = "boot March";

  ArrayLog log(bench);
  reset_with_request(bench, true, word, true);
  wait_repairs(bench, 1, 300000, where);

  // The boot March reads home rows only after it has written all of them,
  // long after the migration, so the first read of the row is still the
  // locked one.
  TargetRepair repair = check_target_repair(log, word, 0, 0, 0, 0, where);
  metric("repair_target_test_chain_boot_march_gap_cycles", double(repair.gap()));
  expect_entry(bench, bank, 0, HF_BISR_REMAP_STATE_VALID, RefModel::row_of(word), true, where);

  // The boot March itself writes the home row after the migration, so home
  // writes are looked for from the sweep on.
  wait_for(bench, [&]() { return (bench.apb_read(reg::kMarchStatus) & HF_BISR_MARCH_STATUS_BOOT_DONE_MASK) != 0; },
           300000, where + ": BOOT_DONE");
  size_t swept = log.mark();
  start_sweep(bench);
  expect_served_from_spare(bench, log, word, 0, swept, where);
  expect_register(bench, reg::kRepairCount, 1, where + ": REPAIR_COUNT");
}

// Two multi-fault allocations follow each other while host reads and full
// and partial writes to other rows keep the bank busy. The first word moves
// into entry 0, tested at reset. The spare of entry 1 has a stuck cell, so
// the test of entry 1 fails, whether it ran in the background or on the
// second word's path, and the second word's command meets entry 2 untested.
// The patrol is off so that the migration's read is the only read of the
// word's home row.
void target_under_traffic(Bench& bench) {
  const int         bank  = 3;
  const std::string where = "traffic";
  uint32_t          first = word_index(bank, 100 + int(bench.random_below(1900)));
  uint32_t          later = word_index(bank, 2000 + int(bench.random_below(1900)));

  // words written after a reset without straps
  stick(bench, bank, kHomeRows + 1, int(bench.random_below(72)), bench.random_below(2) != 0);
  ArrayLog log(bench);
  bench.top->boot_march_en_i = 0;
  quiet_start(bench);
  bench.set_scrub(false, false);
  std::vector<uint64_t> data = {bench.random(), bench.random()};
  write_word(bench, first, data[0]);
  write_word(bench, later, data[1]);
  bench.drain();
  bench.model.touch(first);
  bench.model.touch(later);

  // two allocations under traffic
  std::set<uint32_t> avoid = {first, later};
  std::set<uint32_t> written;
  bool               saturate = true;
  EveryCycle driver(bench, [&]() {
    if (saturate) keep_bank_busy(bench, bank, avoid, written, true);
  });
  bench.ticks(50);
  size_t requested = log.mark();
  bench.apb_write(reg::kRemapAlloc, remap_alloc_value(first, true));
  wait_for(bench, [&]() { return !alloc_busy(bench); }, 200, where + ": BUSY after the first request");
  bench.apb_write(reg::kRemapAlloc, remap_alloc_value(later, true));
  wait_for(bench, [&]() { return log.spare_write(bank, {data[1]}, requested) != nullptr; }, 2000,
           where + ": spare write of the second word");
  saturate = false;
  bench.drain();

  // target chain of the second word
  TargetRepair repair = check_target_repair(log, later, 2, 0, requested, kLinkToWord, where);
  metric("repair_target_test_chain_traffic_gap_cycles", double(repair.gap()));
  int host = 0;
  for (size_t index = requested; index < log.accesses.size(); ++index) {
    const Access& access = log.accesses[index];
    if (access.bank != bank || access.row >= kHomeRows || access.cycle >= repair.spare_write) continue;
    if (access.row != RefModel::row_of(first) && access.row != RefModel::row_of(later)) ++host;
  }
  metric("repair_target_test_chain_traffic_host_accesses", double(host));
  expect(host > 0, where + ": no host access reached bank 3 while the repairs ran");

  // failing test of entry 1
  auto failed  = accesses_before(log, bank, kHomeRows + 1, 0, repair.test.first);
  bool on_path = !failed.empty() && spare_test_at(failed, 0, true);
  std::printf("%s: entry 1 tested in the %s, %zu accesses from cycle %lld\n", where.c_str(),
              on_path ? "repair path" : "background", failed.size(),
              static_cast<long long>(failed.empty() ? -1 : failed.front().cycle));
  expect(on_path || (!failed.empty() && spare_test_at(failed, 0, false)),
         where + ": spare row 4097 saw" + access_listing(failed) + ", expected one spare test");
  if (on_path) {
    metric("repair_target_test_chain_traffic_failed_test_gap_cycles",
           double(repair.test.first - failed.back().cycle));
  }

  // entries, count and data
  expect_entry(bench, bank, 0, HF_BISR_REMAP_STATE_VALID, RefModel::row_of(first), true, where);
  expect_entry(bench, bank, 1, HF_BISR_REMAP_STATE_RETIRED, 0, false, where);
  expect_entry(bench, bank, 2, HF_BISR_REMAP_STATE_VALID, RefModel::row_of(later), true, where);
  expect_register(bench, reg::kRepairCount, 2, where + ": REPAIR_COUNT");
  bench.read_back({first, later});
  expect(bench.cells.peek(bank, kHomeRows) == hsiao::encode(data[0]) &&
             bench.cells.peek(bank, kHomeRows + 2) == hsiao::encode(data[1]),
         where + ": spare rows 4096 and 4098 do not hold the data of the two words");
  bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
  bench.check_counts(where.c_str());
}

void test_repair_target_test_chain(Bench& bench) {
  target_before_go(bench, false);
  // a failing target's decision is taken again on the settled table
  int64_t retest_gap = target_before_go(bench, true);
  expect(retest_gap == 4, "the test of entry 62 started " + std::to_string(retest_gap) +
                              " cycles after the last access of the failing test of entry 63, expected 4");
  target_during_boot_march(bench);
  target_under_traffic(bench);
}

// The further target test is the next sequence of the same repair, offered
// in the close cycle of the failing test, and in a quiet bank nothing holds
// it there.
void test_repair_target_retest_link(Bench& bench) {
  int64_t gap = target_before_go(bench, true);
  expect(gap == 1, "the test of entry 62 started " + std::to_string(gap) +
                       " cycles after the last access of the failing test of entry 63, expected 1");
}

// ============================================================================
// Two-fault word found by a pass element in a crowded window
// ============================================================================

// The word under test W is the last word of its row in address order, so
// the pass elements of every other bank on that row run in the 14 intervals
// before its own, as close together as the scheduler runs them.
constexpr int     kCrowdBank       = 7;
constexpr int     kCrowdLaneRows   = 3;
constexpr int     kCrowdPatrolRows = 10;
constexpr int     kCrowdAllocs     = 21;
// New uncorrectable words of each other bank, one every kCrowdPairGap
// cycles from its second element on W's row on, each asking for a pair.
// To keep diagnosis without room, five come first, four cycles apart, and
// two more for each bank whose lane word comes later.
constexpr int     kCrowdPairWaves  = 10;
constexpr int64_t kCrowdPairGap    = 30;
constexpr int     kCrowdRoomFirst  = 5;
constexpr int     kCrowdRoomEarly  = 2;

struct CrowdRound {
  const char* name;
  int         row;
  bool        room;
  int         fresh_row;
  int         alloc_row;
};

struct DiagSample {
  int64_t  cycle = 0;
  uint32_t fails = 0;
};

struct FreshRead {
  int64_t  cycle = 0;
  uint32_t word  = 0;
};

// Words with one soft flip, read corrected until they are written again
std::vector<uint32_t> soft_ce_words(Bench& bench, const std::vector<int>& banks, int first_row, int per_bank) {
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
  for (uint32_t word : words) flip(bench, word, int(bench.random_below(72)));
  return words;
}

// Stuck cells that agree with the word's contents, so that host reads stay
// clean and only an element finds them. Returns the cells, lowest first.
std::vector<int> stick_agreeing(Bench& bench, uint32_t word, const std::vector<int>& bits) {
  Code72 cells = bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word));
  for (int bit : bits) stick(bench, word, bit, cells.bit(bit));
  bench.model.touch(word);
  return bits;
}

std::vector<int> cell_choice(Bench& bench, int count) {
  auto bits = two_bits(bench);
  if (count == 1) return {bits.first};
  return {bits.first, bits.second};
}

// One round: W in bank 7 with two stuck cells, found by its first pass
// element. The other seven banks fill the March's report lane and the
// diagnosis intake: their elements on the three rows up to W's find one or
// two stuck cells (on W's row only the second element of each word, so that
// no waiting report stalls the March ahead of W), new uncorrectable words start
// diagnostic pairs, flagged words keep uncorrectable events queued in banks
// 5 and 6, corrected reads of every bank keep the bank queues waiting, the
// patrol writes back flipped words, and software allocations run. Bank 7
// sees only corrected reads of other rows and reads and writes to W. The
// new words of each bank start once its lane elements have run, so that
// their pairs park none of them. With room set, enough of them come to
// leave diagnosis without room for the March, and the uncorrectable floods
// read them again. Returns W's latency from the last read of the element
// that found it to its spare write.
int64_t crowd_round(Bench& bench, const CrowdRound& setup) {
  const std::string name = setup.name;
  quiet_start(bench);
  bench.set_scrub(false, false);
  const std::vector<int> others = {0, 1, 2, 3, 4, 5, 6};
  const uint32_t target = word_index(kCrowdBank, setup.row);

  // lane words, W and the patrol's words
  std::vector<uint32_t> lane;
  for (int row = setup.row - kCrowdLaneRows + 1; row <= setup.row; ++row) {
    for (int bank : others) {
      lane.push_back(word_index(bank, row));
      write_word(bench, lane.back(), bench.random());
    }
  }
  uint64_t target_data = bench.random();
  write_word(bench, target, target_data);
  std::vector<uint32_t> patrol_words;
  for (int row = 0; row < kCrowdPatrolRows; ++row) {
    for (int bank : others) {
      patrol_words.push_back(word_index(bank, row));
      write_word(bench, patrol_words.back(), bench.random());
    }
  }
  bench.drain();
  bench.ticks(8);
  std::map<uint32_t, std::vector<int>> stuck;
  std::map<uint32_t, int64_t>          stuck_from;
  std::map<int, uint32_t>              late;  // bank to its word on W's row
  for (uint32_t word : lane) {
    int count = (RefModel::row_of(word) + RefModel::bank_of(word)) % 2 == 0 ? 2 : 1;
    std::vector<int> bits = cell_choice(bench, count);
    if (RefModel::row_of(word) == setup.row) {
      late[RefModel::bank_of(word)] = word;
      stuck[word] = bits;
      bench.model.touch(word);
    } else {
      stuck[word] = stick_agreeing(bench, word, bits);
    }
  }
  stuck[target] = stick_agreeing(bench, target, cell_choice(bench, 2));

  // flood words
  auto ce_words      = soft_ce_words(bench, {0, 1, 2, 3, 4, 5, 6, 7}, 3000, 3);
  // The flagged words' entries are the first that new findings replace, so
  // with room short their reads would ask for pairs again in banks 5 and 6
  // and park those banks' lane elements. The uncorrectable floods then use
  // the words of the room stream once their banks' lane elements have run.
  std::vector<uint32_t> flagged_words;
  if (!setup.room) flagged_words = soft_ue_words(bench, {5, 6}, 3600, 4);
  std::vector<uint32_t> ue_pool = flagged_words;
  int  fresh_per_bank = kCrowdPairWaves + (setup.room ? kCrowdRoomFirst + 6 * kCrowdRoomEarly : 0);
  std::vector<std::vector<uint32_t>> fresh(others.size());
  std::vector<uint32_t> fresh_words;
  for (int index = 0; index < fresh_per_bank; ++index) {
    auto words = soft_ue_words(bench, others, setup.fresh_row + 11 * index, 1);
    for (size_t bank = 0; bank < words.size(); ++bank) fresh[bank].push_back(words[bank]);
    fresh_words.insert(fresh_words.end(), words.begin(), words.end());
  }
  std::vector<uint32_t> alloc_words;
  for (int index = 0; index < kCrowdAllocs; ++index) {
    alloc_words.push_back(word_index(others[size_t(index) % others.size()], setup.alloc_row + 3 * (index / 7)));
  }
  Timing timing = calibrate(bench, word_index(kCrowdBank, 3900));

  uint32_t fails_start    = bench.apb_read(reg::kMarchFailCount);
  uint32_t repairs_start  = bench.apb_read(reg::kRepairCount);
  uint32_t deferred_start = bench.apb_read(reg::kDeferredCount);
  uint32_t scrub_ce_start = bench.apb_read(reg::kScrubCeCount);
  uint32_t host_ce_start  = bench.apb_read(reg::kHostCeCount);
  uint32_t host_ue_start  = bench.apb_read(reg::kHostUeCount);
  uint32_t log_drop_start = bench.apb_read(reg::kErrlogDropCount);

  ArrayLog log(bench);
  int64_t  enabled = bench.cycle;
  bench.set_march(true, kMarchInterval);
  const int64_t due       = element_due(enabled, target);
  const int64_t flood_at  = due - 600;
  const int64_t patrol_at = due - 400;
  const int64_t alloc_at  = due - 300;
  const int64_t target_at = due - 100;

  // March progress on W's row, seen in the array log: the stuck cells of
  // each lane word there appear once its first element has made its last
  // read, and the new uncorrectable words follow the March.
  std::vector<FreshRead>  schedule;
  std::map<int, int64_t>  first_access;
  std::set<int>           second_seen;
  size_t                  scanned = 0;
  auto plan = [&](int64_t cycle, uint32_t word) { schedule.push_back({cycle, word}); };
  auto watch = [&]() {
    bool added = false;
    for (; scanned < log.accesses.size(); ++scanned) {
      const Access& access = log.accesses[scanned];
      if (access.row != setup.row || access.bank == kCrowdBank) continue;
      int bank = access.bank;
      if (!first_access.count(bank)) {
        first_access[bank] = access.cycle;
      } else if (!second_seen.count(bank) && access.cycle >= first_access[bank] + 12) {
        second_seen.insert(bank);
        int first = setup.room ? kCrowdRoomFirst + kCrowdRoomEarly * (kCrowdBank - 1 - bank) : 0;
        for (int index = 0; index < first + kCrowdPairWaves; ++index) {
          int64_t at = index < first ? 1 + 4 * index : 1 + kCrowdPairGap * (index - first + (setup.room ? 1 : 0));
          plan(access.cycle + at, fresh[size_t(bank)][size_t(index)]);
        }
        added = true;
      }
    }
    if (added) {
      std::sort(schedule.begin(), schedule.end(),
                [](const FreshRead& left, const FreshRead& right) { return left.cycle < right.cycle; });
    }
    // The first element's last read is at slot 9, and the second cannot
    // read before slot 11, so cells stuck at their restored value from
    // then on fail only the second element.
    for (auto& item : first_access) {
      auto word = late.find(item.first);
      if (word == late.end() || bench.cycle < item.second + 11) continue;
      stick_agreeing(bench, word->second, stuck[word->second]);
      stuck_from[word->second] = bench.cycle;
      late.erase(word);
    }
  };

  // traffic
  WordTraffic to_target(bench, target, timing, target_data);
  for (int bit : stuck[target]) to_target.agree(bit, bench.cells.peek(kCrowdBank, setup.row).bit(bit));
  bool     floods_on   = false;
  bool     target_on   = false;
  size_t   fresh_next  = 0;
  int      read_turn   = 0;
  int      write_turn  = 0;
  uint64_t ce_reads    = 0;
  uint64_t ue_reads    = 0;
  uint64_t ue_partials = 0;
  auto feed = [&]() {
    watch();
    while (fresh_next < schedule.size() && schedule[fresh_next].cycle <= bench.cycle) {
      uint32_t word = schedule[fresh_next++].word;
      bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, uint32_t(RefModel::bank_of(word))));
      if (setup.room) ue_pool.push_back(word);
    }
    // Reads of one ID to different banks return in order, so each bank
    // gets IDs of its own to keep the port from waiting on that order.
    while (floods_on && bench.axi.reads_pending() < 16) {
      int pick = read_turn++ % 6;
      if (pick == 0 && target_on) {
        to_target.push_read();
      } else if (pick == 2 && !ue_pool.empty()) {
        uint32_t word = ue_pool[bench.random_below(ue_pool.size())];
        bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 8 + uint32_t(RefModel::bank_of(word))));
        ++ue_reads;
      } else {
        uint32_t word = ce_words[size_t(ce_reads++) % ce_words.size()];
        bench.submit(bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 8 + uint32_t(RefModel::bank_of(word))));
      }
    }
    while (floods_on && bench.axi.writes_pending() < 12) {
      if (write_turn++ % 3 == 0 && target_on) {
        to_target.push_write();
      } else if (ue_pool.empty()) {
        break;
      } else {
        uint32_t word = ue_pool[bench.random_below(ue_pool.size())];
        bench.submit(bench.make_write(bench.address_of(word), {bench.random()},
                                      {uint8_t(1u << bench.random_below(8))}, 3, BurstIncr,
                                      8 + uint32_t(RefModel::bank_of(word))));
        ++ue_partials;
      }
    }
  };
  EveryCycle driver(bench, feed);

  tick_until(bench, flood_at);
  floods_on = true;
  tick_until(bench, patrol_at);
  for (uint32_t word : patrol_words) flip(bench, word, int(bench.random_below(72)));
  bench.set_scrub(true, false, 16);

  // MARCH_FAIL_COUNT is polled and the error log popped throughout, and
  // allocations are placed whenever REMAP_ALLOC is free.
  std::vector<DiagSample>                   samples;
  std::vector<Record>                       records;
  std::vector<std::pair<int64_t, uint32_t>> placed;
  size_t   alloc_next = 0;
  int64_t  served     = -1;
  size_t   mark       = 0;
  int64_t  limit      = due + 3000;
  while (bench.cycle < limit) {
    if (bench.cycle >= target_at && !target_on) {
      target_on = true;
      mark      = log.mark();
    }
    if (target_on && served < 0) {
      if (const Access* access = log.spare_write(kCrowdBank, to_target.values, mark)) served = access->cycle;
    }
    if (served >= 0 && bench.cycle > served + 40 && fresh_next == schedule.size()) break;
    DiagSample sample;
    sample.cycle = bench.cycle;
    sample.fails = bench.apb_read(reg::kMarchFailCount);
    samples.push_back(sample);
    uint32_t data0 = bench.apb_read(reg::kErrlogData0);
    if (data0 != 0) records.push_back(decode_record(data0, bench.apb_read(reg::kErrlogData1)));
    if (bench.cycle >= alloc_at && alloc_next < alloc_words.size() && !alloc_busy(bench)) {
      uint32_t word = alloc_words[alloc_next++];
      bench.model.touch(word);
      bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word, false));
      placed.push_back({bench.cycle, word});
    }
  }
  int64_t window_end = bench.cycle;
  target_on = false;
  floods_on = false;
  bench.drain();
  bench.set_scrub(false, false);
  bench.set_march(false, kMarchInterval);
  bench.ticks(3000);
  std::printf("%s: %llu corrected reads, %llu uncorrectable reads, %llu failing partial writes, %zu new "
              "uncorrectable words, %zu allocations, from %lld to %lld\n",
              name.c_str(), static_cast<unsigned long long>(ce_reads), static_cast<unsigned long long>(ue_reads),
              static_cast<unsigned long long>(ue_partials), fresh_next, placed.size(),
              static_cast<long long>(flood_at), static_cast<long long>(window_end));
  expect(served >= 0, name + ": " + word_name(target) + " not served from a spare within 3000 cycles of its "
                                                        "element being due:" +
                          debug_rows(log, kCrowdBank, setup.row));

  // the element that found W and its last read
  std::vector<Element> elements = find_elements(log);
  const Element* finder = nullptr;
  for (const auto& element : elements) {
    if (element.bank == kCrowdBank && element.row == setup.row && element.start < served) {
      finder = &element;
      break;
    }
  }
  expect(finder != nullptr, name + ": no pass element on " + word_name(target) + " before its spare write");
  std::vector<int64_t> element_reads;
  for (const auto& access : log.of_row(kCrowdBank, setup.row, 0, 0)) {
    if (access.cycle >= finder->start && access.cycle <= finder->start + 9) element_reads.push_back(access.cycle);
  }
  expect(element_reads.size() == 5, name + ": the element on " + word_name(target) + " at " +
                                        std::to_string(finder->start) + " made " +
                                        std::to_string(element_reads.size()) + " reads, expected 5");
  int64_t found   = element_reads[4];
  int64_t close   = finder->close();
  int64_t latency = served - found;

  // pass elements with failing bits, and those of other banks closed by W's close
  int           closed_before = 0;
  int           failing_total = 0;
  std::set<int> row_banks;
  int64_t       row_first = finder->start;
  for (const auto& element : elements) {
    uint32_t word = word_index(element.bank, element.row);
    if (!stuck.count(word) || (stuck_from.count(word) && element.start < stuck_from[word])) continue;
    ++failing_total;
    if (element.bank == kCrowdBank) continue;
    if (element.close() <= close) ++closed_before;
    if (element.row == setup.row && element.start < finder->start) {
      row_banks.insert(element.bank);
      row_first = std::min(row_first, element.start);
    }
  }

  // Reports taken by the intake, from the polls. A poll reads the counter
  // in its second cycle, so the count ahead at W's close is an upper
  // estimate by the reports taken in the few cycles after the last poll
  // before it. No element after W's fails before W's report has left the
  // lane, and pairs on the flood words prove no bit, so W's report is taken
  // once the counter has passed every failing element closed before W.
  const DiagSample* before_close = nullptr;
  const DiagSample* reported     = nullptr;
  for (const auto& sample : samples) {
    if (sample.cycle + 1 < close) before_close = &sample;
    if (sample.cycle >= close && !reported && int(sample.fails - fails_start) > closed_before) reported = &sample;
  }
  expect(before_close != nullptr, name + ": no poll of MARCH_FAIL_COUNT before W's close");
  int     lane_ahead  = closed_before - int(before_close->fails - fails_start);
  int64_t report_wait = reported ? reported->cycle + 1 - close : -1;

  // diagnostic pairs of other banks from the first element on W's row to W's spare write
  std::set<uint32_t> diagnosed(fresh_words.begin(), fresh_words.end());
  diagnosed.insert(flagged_words.begin(), flagged_words.end());
  std::set<int> pair_banks;
  int           pair_elements = 0;
  for (const auto& element : elements) {
    if (!diagnosed.count(word_index(element.bank, element.row))) continue;
    if (element.start <= served && element.close() >= row_first) {
      pair_banks.insert(element.bank);
      ++pair_elements;
    }
  }
  int allocs_near = 0;
  for (const auto& item : placed) allocs_near += item.first >= found - 200 && item.first <= served;
  uint32_t deferred = bench.apb_read(reg::kDeferredCount) - deferred_start;

  std::printf("%s: %s element at %lld, last read %lld, close %lld, served at %lld, %lld cycles; %d failing "
              "elements of other banks closed by the close, %d of their reports not yet taken; W's report seen "
              "%lld cycles after the close; %d pair elements in %zu banks, %d allocations placed, %u findings "
              "deferred\n",
              name.c_str(), word_name(target).c_str(), static_cast<long long>(finder->start),
              static_cast<long long>(found), static_cast<long long>(close), static_cast<long long>(served),
              static_cast<long long>(latency), closed_before, lane_ahead, static_cast<long long>(report_wait),
              pair_elements, pair_banks.size(), allocs_near, deferred);
  metric("repair_pass_found_worst_" + name + "_cycles", double(latency));
  metric("repair_pass_found_worst_" + name + "_lane_ahead", double(lane_ahead));
  metric("repair_pass_found_worst_" + name + "_report_wait_cycles", double(report_wait));
  metric("repair_pass_found_worst_" + name + "_pair_banks", double(pair_banks.size()));
  metric("repair_pass_found_worst_" + name + "_row_spread_cycles", double(finder->start - row_first));
  metric("repair_pass_found_worst_" + name + "_deferred", double(deferred));

  // the case was built
  Ingredients have;
  have.need(row_banks.size() == others.size(),
            "failing elements of only " + std::to_string(row_banks.size()) + " other banks on row " +
                std::to_string(setup.row) + " started before W's element");
  have.need(!setup.room || lane_ahead > 0, "no report of another bank waiting in the lane at W's close");
  have.need(pair_banks.size() >= 4, "diagnostic pairs in only " + std::to_string(pair_banks.size()) +
                                        " other banks from the first element on W's row to W's spare write");
  have.need(allocs_near > 0, "no allocation placed around W's repair");
  have.need(bench.apb_read(reg::kScrubCeCount) > scrub_ce_start, "no scrub write-back during the window");
  have.need(bench.apb_read(reg::kHostCeCount) > host_ce_start, "no corrected host read during the window");
  have.need(bench.apb_read(reg::kHostUeCount) > host_ue_start, "no uncorrectable host read during the window");
  expect(have.missing.empty(), name + ": case not built: " + have.text());

  // Counts. A finding that meets diagnosis without room may replace a
  // single-fault lane word's entry, so with room short those words are
  // counted, not required.
  expect_register(bench, reg::kMarchFailCount, fails_start + uint32_t(failing_total), name + ": MARCH_FAIL_COUNT");
  uint32_t mapped = 0;
  int      single_unmapped = 0;
  std::vector<uint32_t> candidates = lane;
  candidates.push_back(target);
  for (const auto& item : placed) candidates.push_back(item.second);
  for (uint32_t word : candidates) {
    bool in_spare = mapped_entry_of(bench, word) >= 0;
    mapped += in_spare ? 1 : 0;
    bool optional = setup.room && stuck.count(word) && stuck[word].size() == 1;
    if (!in_spare && optional) ++single_unmapped;
    expect(in_spare || optional, name + ": " + word_name(word) + " not in a spare");
  }
  if (single_unmapped > 0) std::printf("%s: %d single-fault lane words left in their home rows\n", name.c_str(),
                                       single_unmapped);
  expect_register(bench, reg::kRepairCount, repairs_start + mapped, name + ": REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, name + ": UNREPAIRED_COUNT");
  if (!setup.room) expect(deferred == 0, name + ": " + std::to_string(deferred) + " findings deferred");

  // log records of the lane words and W that were not dropped
  int  target_entry = mapped_entry_of(bench, target);
  bool target_march = false;
  for (const auto& record : records) {
    uint32_t word  = word_index(record.bank, record.row);
    auto     cells = stuck.find(word);
    if (cells == stuck.end() || record.spare) continue;
    if (record.kind == 6) {
      expect(record.count == int(cells->second.size()) && record.bit == cells->second[0],
             name + ": MARCH record of " + word_name(word) + " with count " + std::to_string(record.count) +
                 " and bit " + std::to_string(record.bit) + ", expected " + std::to_string(cells->second.size()) +
                 " and " + std::to_string(cells->second[0]));
      target_march = target_march || word == target;
    }
    if (record.kind == 8 && word == target) {
      expect(target_march, name + ": REPAIRED record of " + word_name(target) + " ahead of its MARCH record");
      expect(record.entry == target_entry, name + ": REPAIRED record of " + word_name(target) + " names entry " +
                                               std::to_string(record.entry) + ", the word is in entry " +
                                               std::to_string(target_entry));
    }
  }
  uint32_t log_drops = bench.apb_read(reg::kErrlogDropCount) - log_drop_start;
  metric("repair_pass_found_worst_" + name + "_log_drops", double(log_drops));
  expect(target_march || log_drops > 0,
         name + ": no MARCH record of " + word_name(target) + " popped and no record dropped");

  // host beats to W and the data of every word
  // The port issues reads in order, so a beat to W can wait behind reads
  // of other banks that the crowd holds up and reach bank 7 later than its
  // handshake shows. The hold found here is an upper estimate and is
  // printed, and the exact hold is left to LockWaitRead_A and
  // LockWaitWrite_A.
  HoldReport hold = to_target.analyse(log);
  int writes_during = 0;
  for (const auto& beat : to_target.writes) writes_during += beat.accepted > found && beat.accepted < served;
  metric("repair_pass_found_worst_" + name + "_hold_estimate_cycles", double(hold.worst));
  expect(writes_during > 0, name + ": no host write to W passed between its finding and its spare write");
  expect(hold.unmatched == 0, name + ": " + std::to_string(hold.unmatched) + " host beats to W not found in the "
                                                                              "array log");
  bench.check_counts((name + ": after the window").c_str());
  bench.read_back({target});
  bench.read_back(lane);
  bench.read_back(ce_words);
  bench.read_back(flagged_words);
  bench.read_back(fresh_words);
  bench.read_back(patrol_words);
  bench.read_back(alloc_words);
  return latency;
}

// W is found once under the lane and intake crowd alone and once with
// diagnosis also kept without room for the March. Cell faults outlive the
// reset between the rounds, so the second round's rows come earlier in the
// pass. Each latency is held to the 256 cycles of the repair bound after
// both rounds have run their other checks.
void test_repair_pass_found_worst(Bench& bench) {
  const CrowdRound rounds[] = {{"crowd", 28, false, 2000, 3800}, {"room", 12, true, 2200, 3850}};
  std::vector<int64_t> latencies;
  for (const auto& round : rounds) latencies.push_back(crowd_round(bench, round));
  for (size_t index = 0; index < latencies.size(); ++index) {
    expect(latencies[index] <= kRepairBound,
           std::string(rounds[index].name) + ": W served from a spare " + std::to_string(latencies[index]) +
               " cycles after the last read of the element that found it, bound " + std::to_string(kRepairBound));
  }
}

// The crowd round alone, so that its checks guard the design while the
// round without room stays a known failure
void test_repair_pass_found_crowd(Bench& bench) {
  const CrowdRound round   = {"crowd", 28, false, 2000, 3800};
  int64_t          latency = crowd_round(bench, round);
  expect(latency <= kRepairBound, "crowd: W served from a spare " + std::to_string(latency) +
                                      " cycles after the last read of the element that found it, bound " +
                                      std::to_string(kRepairBound));
}

// ============================================================================
// Test table
// ============================================================================

const NamedCase kCases[] = {
    {"repair_word_traffic",     400000, test_repair_word_traffic},
    {"march_word_traffic",      200000, test_march_word_traffic},
    {"intake_flood",            100000, test_intake_flood},
    {"march_reports_busy",      100000, test_march_reports_busy},
    {"repair_untested_target",  200000, test_repair_untested_target},
    {"repair_worst_case",       200000, test_repair_worst_case},
    {"repair_queued_bank",      100000, test_repair_queued_bank},
    {"repair_queued_bank_target", 100000, test_repair_queued_bank_target},
    {"repair_flagged_syndrome", 100000, test_repair_flagged_syndrome},
    {"pairs_two_banks",         100000, test_pairs_two_banks},
    {"pairs_eight_banks",       100000, test_pairs_eight_banks},
    {"pair_reports_crowded",    100000, test_pair_reports_crowded},
    {"pair_parks_pass",         100000, test_pair_parks_pass},
    {"pair_report_overtakes",   100000, test_pair_report_overtakes},
    {"chain_victims_home_faulty", 200000, test_chain_victims_home_faulty},
    {"chain_freed_spare_faulty",  200000, test_chain_freed_spare_faulty},
    {"chain_copy_uncorrectable",  200000, test_chain_copy_uncorrectable},
    {"chain_background_waiting",  200000, test_chain_background_waiting},
    {"repair_behind_pass",      100000, test_repair_behind_pass},
    {"repair_behind_pass_idle", 100000, test_repair_behind_pass_idle},
    {"repair_behind_alloc",     100000, test_repair_behind_alloc},
    {"pair_behind_repair",      100000, test_pair_behind_repair},
    {"lock_full_table",         100000, test_lock_full_table},
    {"chain_victim_unprepared", 100000, test_chain_victim_unprepared},
    {"repair_held_resumes",     100000, test_repair_held_resumes},
    {"pair_behind_recur",       100000, test_pair_behind_recur},
    {"restore_cancel_swept_spare_bad",   300000, test_restore_cancel_swept_spare_bad},
    {"restore_cancel_unswept_spare_bad", 300000, test_restore_cancel_unswept_spare_bad},
    {"restore_cancel_skip_home_bad",     300000, test_restore_cancel_skip_home_bad},
    {"restore_cancel_skip_unprepared",   300000, test_restore_cancel_skip_unprepared},
    {"sweep_migration_swept_row_bad",    300000, test_sweep_migration_swept_row_bad},
    {"sweep_migration_unswept_row_bad",  300000, test_sweep_migration_unswept_row_bad},
    {"repair_target_test_chain",         400000, test_repair_target_test_chain},
    {"repair_target_retest_link",        100000, test_repair_target_retest_link},
    {"repair_pass_found_worst",          200000, test_repair_pass_found_worst},
    {"repair_pass_found_crowd",          200000, test_repair_pass_found_crowd},
};

}  // namespace

bool repair_test(const std::string& name, Bench& bench, int& status) {
  return run_named_case(kCases, name, bench, status);
}
