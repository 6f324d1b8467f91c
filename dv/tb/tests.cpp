// ----------------------------------------------------------------------------
// tests.cpp : directed and random top-level tests
// ----------------------------------------------------------------------------

#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <stdexcept>
#include <string>

#include "bench.h"

namespace {

// ============================================================================
// Common steps
// ============================================================================


void init(Bench& bench) {
  bench.power_up();
  bench.wait_init_done(8000);
}

// The transparent March and the scrub are on after reset. Tests that need a
// quiet bank, or exact error counts, turn both off first. A build without
// the scrub answers the SCRUB_CTRL write with PSLVERR, and runs no scrub
// either.
void init_quiet(Bench& bench) {
  init(bench);
  bench.set_march(false);
  bench.apb(true, reg::kScrubCtrl, 0);
  bench.model.set_scrub(false);
}

void read_word(Bench& bench, uint32_t word) {
  bench.submit(bench.make_read(bench.address_of(word)));
}

// Cycles after which a demand scrub of the words just read has finished
constexpr int64_t kScrubSettle = 200;

// Pin a cell to the opposite of its stored value, so that it reads wrong now.
std::vector<uint32_t> distinct_words(Bench& bench, size_t count) {
  std::set<uint32_t> chosen;
  while (chosen.size() < count) chosen.insert(uint32_t(bench.random_below(kWords)));
  return {chosen.begin(), chosen.end()};
}

AxiPacing busy_pacing() {
  AxiPacing pacing;
  pacing.addr_gap_pct = 30;
  pacing.w_gap_pct    = 30;
  pacing.max_gap      = 4;
  pacing.rready_pct   = 70;
  pacing.bready_pct   = 70;
  pacing.w_may_lead   = true;
  return pacing;
}

// The initialization sweep writes every home row of every bank, so no ready
// may rise before each bank has taken 4,096 writes since the sweep began.
void watch_ready_against_sweep(Bench& bench, std::vector<uint64_t> writes_at_start) {
  bench.monitor = [writes_at_start](Bench& state) {
    if (state.in_reset) return;
    auto& top = *state.top;
    if (!(top.axi_awready_o || top.axi_wready_o || top.axi_arready_o)) return;
    for (int bank = 0; bank < kBanks; ++bank) {
      uint64_t done = state.cells.writes(bank) - writes_at_start[size_t(bank)];
      if (done < uint64_t(kHomeRows)) {
        fail("cycle " + std::to_string(state.cycle) + ": AXI ready before bank " +
             std::to_string(bank) + " was initialized (" + std::to_string(done) + " rows)");
      }
    }
  };
}

std::vector<uint64_t> bank_writes(Bench& bench) {
  std::vector<uint64_t> writes;
  for (int bank = 0; bank < kBanks; ++bank) writes.push_back(bench.cells.writes(bank));
  return writes;
}

void read_whole_memory(Bench& bench) {
  for (uint32_t start = 0; start < kWords; start += 256) {
    bench.submit(bench.make_read(start << 3, 255, 3, BurstIncr, uint32_t(bench.random_below(16))));
    if (bench.axi.reads_pending() > 4) bench.ticks(64);
  }
  bench.drain();
}

// ============================================================================
// Remap table through the registers
// ============================================================================

struct RemapEntry {
  int      bank  = 0;
  int      index = 0;
  uint32_t row   = 0;
  uint32_t state = 0;
  bool     multi = false;
  bool     cancellable = false;
  int      rc2f  = 0;
  int      rc1f  = 0;
};

RemapEntry read_remap_entry(Bench& bench, int bank, int index) {
  bench.apb_write(reg::kRemapIndex,
                  uint32_t(bank) | (uint32_t(index) << HF_BISR_REMAP_INDEX_ENTRY_SHIFT));
  uint32_t value = bench.apb_read(reg::kRemapEntry);
  RemapEntry entry;
  entry.bank  = bank;
  entry.index = index;
  entry.row   = (value & HF_BISR_REMAP_ENTRY_ROW_MASK) >> HF_BISR_REMAP_ENTRY_ROW_SHIFT;
  entry.state = (value & HF_BISR_REMAP_ENTRY_STATE_MASK) >> HF_BISR_REMAP_ENTRY_STATE_SHIFT;
  entry.multi = (value & HF_BISR_REMAP_ENTRY_MULTI_MASK) != 0;
  entry.cancellable = (value & HF_BISR_REMAP_ENTRY_CANCEL_MASK) != 0;
  entry.rc2f  = int(int8_t((value & HF_BISR_REMAP_ENTRY_RC2F_MASK) >> HF_BISR_REMAP_ENTRY_RC2F_SHIFT));
  entry.rc1f  = int(int8_t((value & HF_BISR_REMAP_ENTRY_RC1F_MASK) >> HF_BISR_REMAP_ENTRY_RC1F_SHIFT));
  return entry;
}

std::vector<RemapEntry> read_remap_table(Bench& bench, int first_bank = 0, int last_bank = kBanks - 1) {
  std::vector<RemapEntry> table;
  for (int bank = first_bank; bank <= last_bank; ++bank) {
    for (int index = 0; index < 64; ++index) table.push_back(read_remap_entry(bench, bank, index));
  }
  return table;
}

const RemapEntry* find_entry(const std::vector<RemapEntry>& table, uint32_t word) {
  for (const auto& entry : table) {
    if (entry.state == HF_BISR_REMAP_STATE_VALID && entry.bank == RefModel::bank_of(word) &&
        entry.row == uint32_t(RefModel::row_of(word))) {
      return &entry;
    }
  }
  return nullptr;
}

// ============================================================================
// Reset and initialization
// ============================================================================

void test_reset_init(Bench& bench) {
  bench.assert_reset();
  bench.ticks(5);
  watch_ready_against_sweep(bench, bank_writes(bench));
  bench.release_reset();

  // first cycle after release
  uint32_t read_target  = uint32_t(bench.random_below(kWords));
  uint32_t write_target = (read_target + 1) % kWords;
  read_word(bench, read_target);
  write_word(bench, write_target, bench.random());
  auto status = bench.apb(false, reg::kStatus);
  expect(!status.slverr && status.waits == 0, "APB access in the first cycle was not served");
  expect((status.data & 1) == 0, "INIT_DONE set in the first cycle after reset");

  bench.wait_init_done(8000);
  int64_t init_cycles = bench.cycle - bench.release_cycle;
  metric("init_cycles", double(init_cycles));
  expect(init_cycles >= kHomeRows && init_cycles <= 4200,
         "INIT_DONE after " + std::to_string(init_cycles) + " cycles");

  // first cycle after the sweep is seen done
  read_word(bench, uint32_t(bench.random_below(kWords)));
  auto id = bench.apb(false, reg::kId);
  expect(!id.slverr && id.waits == 0 && id.data == reg::kIdValue,
         "APB access right after initialization failed");
  bench.drain();
  read_whole_memory(bench);
  bench.check_counts("after the zero check");
}

void test_reset_mid_init(Bench& bench) {
  bench.power_up();
  bench.ticks(500 + int64_t(bench.random_below(3000)));
  bench.assert_reset();
  bench.ticks(3);
  watch_ready_against_sweep(bench, bank_writes(bench));
  bench.release_reset();

  // a register write in the first cycle after release takes effect
  read_word(bench, uint32_t(bench.random_below(kWords)));
  auto write = bench.apb(true, reg::kEccCtrl, 1, 0xF);
  expect(!write.slverr && write.waits == 0, "APB write in the first cycle was not served");
  expect_register(bench, reg::kEccCtrl, 1, "ECC_CTRL written in the first cycle");
  bench.apb_write(reg::kEccCtrl, 0);
  bench.wait_init_done(8000);
  bench.drain();
  read_whole_memory(bench);
  bench.check_counts("after reset during the sweep");

  // reset again as soon as the sweep is seen done, with a read waiting, and
  // the boot March strap high, so that the boot March runs ahead of the sweep
  std::vector<uint32_t> words = distinct_words(bench, 64);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();
  bench.assert_reset();
  bench.top->boot_march_en_i = 1;
  bench.ticks(2);
  bench.release_reset();
  int64_t boot_cycles = bench.wait_init_done(300000);
  metric("boot_march_and_init_cycles", double(boot_cycles));
  expect(boot_cycles > 4200, "boot March strap high, but INIT_DONE after " +
                                 std::to_string(boot_cycles) + " cycles");
  uint32_t march_status = bench.apb_read(reg::kMarchStatus);
  expect((march_status & 3) == 3,
         "MARCH_STATUS " + hex64(march_status).substr(8) + " after the boot March");
  bench.top->boot_march_en_i = 0;
  read_word(bench, words[0]);
  bench.ticks(1 + int64_t(bench.random_below(6)));
  bench.assert_reset();
  bench.ticks(1);
  bench.release_reset();
  bench.wait_init_done(8000);
  bench.read_back(words);
  bench.check_counts("after a reset right after the sweep");
}

void test_init_hold(Bench& bench) {
  bench.assert_reset();
  bench.ticks(5);
  uint64_t writes_before = bench.cells.home_writes();
  bench.release_reset(true);
  read_word(bench, uint32_t(bench.random_below(kWords)));

  // strap is sampled at release only
  bench.ticks(100);
  bench.top->init_hold_i = 0;
  for (int poll = 0; poll < 3000; ++poll) {
    expect((bench.apb_read(reg::kStatus) & 1) == 0, "INIT_DONE set while the sweep was held");
    expect(bench.axi.first_ready_cycle < 0, "AXI ready while the sweep was held");
  }
  expect(bench.cells.home_writes() == writes_before, "home row written while the sweep was held");
  expect(bench.apb_read(reg::kInitCtrl) == 0, "INIT_CTRL not zero after reset");

  // clearing GO after it was set does not stop the sweep
  watch_ready_against_sweep(bench, bank_writes(bench));
  bench.apb_write(reg::kInitCtrl, 1);
  int64_t go_cycle = bench.cycle;
  expect(bench.apb_read(reg::kInitCtrl) == 1, "INIT_CTRL.GO does not read back 1");
  bench.apb_write(reg::kInitCtrl, 0);
  bench.wait_init_done(8000);
  int64_t init_cycles = bench.cycle - go_cycle;
  metric("init_cycles_after_go", double(init_cycles));
  expect(init_cycles <= 4200, "sweep took " + std::to_string(init_cycles) + " cycles after GO");
  bench.drain();

  std::vector<uint32_t> sample = distinct_words(bench, 512);
  bench.read_back(sample);
  bench.check_counts("after the held sweep");
}

void test_reset_mid_traffic(Bench& bench) {
  init(bench);
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  mix.partial_pct = 30;
  mix.narrow_pct  = 10;
  mix.wrap_pct    = 10;
  mix.long_pct    = 5;

  for (int round = 0; round < 3; ++round) {
    int64_t stop = bench.cycle + 300 + int64_t(bench.random_below(3000));
    std::set<uint32_t> touched;
    while (bench.cycle < stop) {
      if (bench.axi.reads_pending() + bench.axi.writes_pending() < 12) {
        auto txn = bench.random_txn(mix);
        for (uint32_t address : RefModel::beat_addresses(*txn)) {
          touched.insert(RefModel::word_of(address));
        }
        bench.submit(txn);
      }
      bench.tick();
    }
    if (bench.random_below(2)) bench.apb_write(reg::kEccCtrl, 1);
    if (round == 1) {
      bench.apb_port.start(true, reg::kEccCtrl, 1, 0xF);
      bench.tick();
    }
    if (round == 2) {
      bench.axi.pacing.addr_gap_pct = 0;
      bench.submit(bench.random_txn(mix));
      bench.submit(bench.make_read(0, 15));
      bench.tick();
    }

    bench.assert_reset();
    bench.ticks(1 + int64_t(bench.random_below(8)));
    watch_ready_against_sweep(bench, bank_writes(bench));
    bench.release_reset();

    read_word(bench, *touched.begin());
    auto status = bench.apb(false, reg::kEccCtrl);
    expect(!status.slverr && status.waits == 0 && status.data == 0,
           "ECC_CTRL not at reset value in the first cycle after reset");
    bench.wait_init_done(8000);
    bench.drain();

    std::vector<uint32_t> words(touched.begin(), touched.end());
    if (words.size() > 4000) words.resize(4000);
    bench.read_back(words);
    bench.check_counts("after reset in traffic");
    bench.run_traffic(mix, 300);
  }
}

// ============================================================================
// Registers
// ============================================================================

// One read-write bit at [0], other bits read zero, byte lanes honour PSTRB.
void check_read_write_bit(Bench& bench, uint32_t address, const std::string& name) {
  bench.apb_write(address, 0xFFFFFFFF);
  expect_register(bench, address, 1, name + " after writing ones");
  bench.apb_write(address, 0, 0xE);
  expect_register(bench, address, 1, name + " after a write with lane 0 off");
  bench.apb_write(address, 0, 0x0);
  expect_register(bench, address, 1, name + " after a write with no lanes");
  bench.apb_write(address, 0xFFFFFFFE, 0x1);
  expect_register(bench, address, 0, name + " after a lane 0 write of zero");
}

// Writable fields of a register with their byte lanes: write ones and zeros
// lane by lane and read back.
void check_fields(Bench& bench, uint32_t address, uint32_t fields, const std::string& name) {
  uint32_t value = bench.apb_read(address);
  for (uint32_t lane = 0; lane < 4; ++lane) {
    uint32_t lane_bits = 0xFFu << (8 * lane);
    for (int ones = 0; ones < 2; ++ones) {
      uint32_t pattern = ones ? 0xFFFFFFFF : 0;
      bench.apb_write(address, pattern, 1u << lane);
      value = (value & ~(lane_bits & fields)) | (pattern & lane_bits & fields);
      expect_register(bench, address, value, name + " after a write of lane " +
                                                 std::to_string(lane));
      bench.apb_write(address, ~value, 0);
      expect_register(bench, address, value, name + " after a write with no lanes");
    }
  }
}

void test_registers(Bench& bench) {
  init(bench);

  // reset values
  expect_register(bench, reg::kId, reg::kIdValue, "ID");
  expect_register(bench, reg::kVersion, reg::kVersionValue, "VERSION");
  expect_register(bench, reg::kEccCtrl, 0, "ECC_CTRL");
  expect_register(bench, reg::kStatus, 1, "STATUS");
  expect_register(bench, reg::kHostCeCount, 0, "HOST_CE_COUNT");
  expect_register(bench, reg::kHostUeCount, 0, "HOST_UE_COUNT");
  expect_register(bench, reg::kInitCtrl, 0, "INIT_CTRL");
  expect_register(bench, reg::kRepairCtrl, reg::kRepairCtrlReset, "REPAIR_CTRL");
  expect_register(bench, reg::kMarchCtrl, reg::kMarchCtrlReset, "MARCH_CTRL");
  expect_register(bench, reg::kMarchStatus, HF_BISR_MARCH_STATUS_BOOT_DONE_MASK,
                  "MARCH_STATUS with the boot strap low");
  expect_register(bench, reg::kRemapIndex, 0, "REMAP_INDEX");
  expect_register(bench, reg::kRemapChanges, 0, "REMAP_CHANGES");
  expect_register(bench, reg::kRemapAlloc, 0, "REMAP_ALLOC");
  expect_register(bench, reg::kRepairCount, 0, "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  expect_register(bench, reg::kMarchFailCount, 0, "MARCH_FAIL_COUNT");
  expect_register(bench, reg::kDiagLast, 0, "DIAG_LAST");
  expect_register(bench, reg::kScrubCtrl, reg::kScrubCtrlReset, "SCRUB_CTRL");
  expect_register(bench, reg::kScrubStatus, 0, "SCRUB_STATUS");
  expect_register(bench, reg::kScrubCeCount, 0, "SCRUB_CE_COUNT");
  expect_register(bench, reg::kScrubUeCount, 0, "SCRUB_UE_COUNT");
  expect_register(bench, reg::kDemandDropCount, 0, "DEMAND_DROP_COUNT");
  expect_register(bench, reg::kEventDropCount, 0, "EVENT_DROP_COUNT");
  expect_register(bench, reg::kDeferredCount, 0, "DEFERRED_COUNT");
  expect_register(bench, reg::kIrqStatus, 0, "IRQ_STATUS");
  expect_register(bench, reg::kIrqEnable, reg::kIrqEnableReset, "IRQ_ENABLE");
  expect_register(bench, reg::kErrlogStatus, 0, "ERRLOG_STATUS");
  expect_register(bench, reg::kErrlogDropCount, 0, "ERRLOG_DROP_COUNT");
  expect_register(bench, reg::kErrlogData0, 0, "ERRLOG_DATA0 of the empty log");
  expect_register(bench, reg::kErrlogData1, 0, "ERRLOG_DATA1 of the empty log");
  expect(bench.top->irq_o == 0, "irq_o high after reset");

  // every bank starts with free entries and its pointers at 0 and 63
  for (uint32_t bank = 0; bank < uint32_t(kBanks); ++bank) {
    for (uint32_t entry : {0u, 1u, 31u, 62u, 63u}) {
      bench.apb_write(reg::kRemapIndex, bank | (entry << HF_BISR_REMAP_INDEX_ENTRY_SHIFT));
      uint32_t value = bench.apb_read(reg::kRemapEntry);
      uint32_t state = (value & HF_BISR_REMAP_ENTRY_STATE_MASK) >> HF_BISR_REMAP_ENTRY_STATE_SHIFT;
      uint32_t rc2f  = (value & HF_BISR_REMAP_ENTRY_RC2F_MASK) >> HF_BISR_REMAP_ENTRY_RC2F_SHIFT;
      uint32_t rc1f  = (value & HF_BISR_REMAP_ENTRY_RC1F_MASK) >> HF_BISR_REMAP_ENTRY_RC1F_SHIFT;
      expect(state == HF_BISR_REMAP_STATE_FREE && rc2f == 0 && rc1f == 63,
             "REMAP_ENTRY of bank " + std::to_string(bank) + " entry " + std::to_string(entry) +
                 " reads 0x" + hex64(value).substr(8) + " after reset");
    }
    expect_register(bench, reg::kRemapChanges, 0, "REMAP_CHANGES of bank " + std::to_string(bank));
  }

  // read-write fields and their lanes
  check_read_write_bit(bench, reg::kEccCtrl, "ECC_CTRL");
  check_fields(bench, reg::kRepairCtrl, HF_BISR_REPAIR_CTRL_POLICY_MASK, "REPAIR_CTRL");
  check_fields(bench, reg::kRemapIndex,
               HF_BISR_REMAP_INDEX_BANK_MASK | HF_BISR_REMAP_INDEX_ENTRY_MASK, "REMAP_INDEX");
  bench.apb_write(reg::kMarchCtrl, 0);
  check_fields(bench, reg::kMarchCtrl,
               HF_BISR_MARCH_CTRL_ENABLE_MASK | HF_BISR_MARCH_CTRL_INTERVAL_MASK, "MARCH_CTRL");
  bench.apb_write(reg::kMarchCtrl, 0x00012300);
  expect_register(bench, reg::kMarchCtrl, 0x00012300, "MARCH_CTRL interval 0x123");
  bench.apb_write(reg::kMarchCtrl, reg::kMarchCtrlReset);
  bench.apb_write(reg::kRepairCtrl, reg::kRepairCtrlReset);
  check_fields(bench, reg::kScrubCtrl,
               HF_BISR_SCRUB_CTRL_PATROL_EN_MASK | HF_BISR_SCRUB_CTRL_DEMAND_EN_MASK |
                   HF_BISR_SCRUB_CTRL_INTERVAL_MASK,
               "SCRUB_CTRL");
  bench.apb_write(reg::kScrubCtrl, 0x00ABCD02);
  expect_register(bench, reg::kScrubCtrl, 0x00ABCD02, "SCRUB_CTRL interval 0xABCD");
  bench.apb_write(reg::kScrubCtrl, 0x00000503);
  expect_register(bench, reg::kScrubCtrl, 0x00000503, "SCRUB_CTRL with interval 5");
  bench.apb_write(reg::kScrubCtrl, reg::kScrubCtrlReset);
  expect_register(bench, reg::kScrubCtrl, reg::kScrubCtrlReset, "SCRUB_CTRL restored");

  // Enabling every source raises nothing while no status bit is set, and a
  // write of ones to IRQ_STATUS finds nothing to clear.
  check_fields(bench, reg::kIrqEnable, HF_BISR_IRQ_ALL, "IRQ_ENABLE");
  bench.apb_write(reg::kIrqEnable, HF_BISR_IRQ_ALL);
  bench.ticks(4);
  expect(bench.top->irq_o == 0, "irq_o high with every source enabled and none set");
  for (uint32_t strobes : {0x0u, 0x1u, 0x2u, 0xFu}) {
    auto result = bench.apb(true, reg::kIrqStatus, 0xFFFFFFFF, strobes);
    expect(!result.slverr, "PSLVERR on an IRQ_STATUS write");
    expect_register(bench, reg::kIrqStatus, 0, "IRQ_STATUS after a write of ones");
  }
  bench.apb_write(reg::kIrqEnable, reg::kIrqEnableReset);
  expect_register(bench, reg::kIrqEnable, reg::kIrqEnableReset, "IRQ_ENABLE restored");

  // read-only registers ignore writes, counters clear on any write
  const uint32_t read_only[] = {reg::kId,           reg::kVersion,      reg::kStatus,
                                reg::kMarchStatus,  reg::kRemapEntry,   reg::kRemapChanges,
                                reg::kDiagLast,     reg::kScrubStatus,  reg::kErrlogStatus,
                                reg::kErrlogData0,  reg::kErrlogData1};
  bench.apb_write(reg::kRemapIndex, 0);
  uint32_t entry_before = bench.apb_read(reg::kRemapEntry);
  for (uint32_t address : read_only) bench.apb_write(address, 0xFFFFFFFF);
  bench.apb_write(reg::kId, 0);
  bench.apb_write(reg::kVersion, 0);
  bench.apb_write(reg::kStatus, 0);
  expect_register(bench, reg::kId, reg::kIdValue, "ID after write");
  expect_register(bench, reg::kVersion, reg::kVersionValue, "VERSION after write");
  expect_register(bench, reg::kStatus, 1, "STATUS after write");
  expect_register(bench, reg::kMarchStatus, HF_BISR_MARCH_STATUS_BOOT_DONE_MASK,
                  "MARCH_STATUS after write");
  expect_register(bench, reg::kRemapEntry, entry_before, "REMAP_ENTRY after write");
  expect_register(bench, reg::kRemapChanges, 0, "REMAP_CHANGES after write");
  expect_register(bench, reg::kDiagLast, 0, "DIAG_LAST after write");
  expect_register(bench, reg::kScrubStatus, 0, "SCRUB_STATUS after write");
  expect_register(bench, reg::kErrlogStatus, 0, "ERRLOG_STATUS after write");
  expect_register(bench, reg::kErrlogData0, 0, "ERRLOG_DATA0 after write");
  expect_register(bench, reg::kErrlogData1, 0, "ERRLOG_DATA1 after write");
  for (uint32_t address : read_only) {
    auto result = bench.apb(true, address, 0xFFFFFFFF, uint32_t(bench.random_below(16)));
    expect(!result.slverr, "PSLVERR on a write of read-only 0x" + hex64(address).substr(13));
  }
  const uint32_t counters[] = {reg::kRepairCount,     reg::kUnrepairCount,   reg::kMarchFailCount,
                               reg::kScrubCeCount,    reg::kScrubUeCount,    reg::kDemandDropCount,
                               reg::kEventDropCount,  reg::kDeferredCount,   reg::kErrlogDropCount};
  for (uint32_t address : counters) {
    auto result = bench.apb(true, address, 0xFFFFFFFF, uint32_t(bench.random_below(16)));
    expect(!result.slverr, "PSLVERR on a counter write");
    expect_register(bench, address, 0, "counter 0x" + hex64(address).substr(13) + " after write");
  }

  // unmapped addresses
  const uint32_t unmapped[] = {0x07C, 0x080, 0x084, 0x0FC, 0x100, 0x400, 0x800, 0xFFC,
                               0x001, 0x002, 0x003, 0x00A, 0x013, 0x019, 0x01D, 0x022,
                               0x036, 0x045, 0x049, 0x04A, 0x04E, 0x066, 0x069, 0x06B,
                               0x071, 0x075, 0x076, 0x079, 0x07A, 0x07B, 0x07D, 0x07F,
                               0x448, 0x864, 0xC78};
  for (uint32_t address : unmapped) {
    auto read = bench.apb(false, address);
    expect(read.slverr, "no PSLVERR on read of 0x" + hex64(address).substr(13));
    expect(read.data == 0, "PRDATA not zero on unmapped read of 0x" + hex64(address).substr(13));
    auto write = bench.apb(true, address, 0xFFFFFFFF, 0xF);
    expect(write.slverr, "no PSLVERR on write of 0x" + hex64(address).substr(13));
  }
  expect_register(bench, reg::kEccCtrl, 0, "ECC_CTRL after unmapped writes");
  expect_register(bench, reg::kInitCtrl, 0, "INIT_CTRL after unmapped writes");
  expect_register(bench, reg::kMarchCtrl, reg::kMarchCtrlReset, "MARCH_CTRL after unmapped writes");
  expect_register(bench, reg::kScrubCtrl, reg::kScrubCtrlReset, "SCRUB_CTRL after unmapped writes");
  expect_register(bench, reg::kIrqEnable, reg::kIrqEnableReset, "IRQ_ENABLE after unmapped writes");

  // registers under AXI traffic
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  for (int burst = 0; burst < 40; ++burst) bench.submit(bench.random_txn(mix));
  for (int access = 0; access < 100; ++access) {
    expect_register(bench, reg::kId, reg::kIdValue, "ID under traffic");
  }
  bench.drain();

  // Software allocations. A write while the previous request still waits
  // answers PSLVERR and is ignored. BUSY cannot rise without a write, so a
  // write right after a read of BUSY low must be taken.
  std::vector<uint32_t> words;
  for (int request = 0; request < 24; ++request) words.push_back(word_index(request % 3, 200 + 7 * request));
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();
  std::vector<uint32_t> accepted;
  std::vector<uint32_t> refused;
  std::vector<bool>     multi(kWords, false);
  bool busy_known_low = true;
  for (size_t request = 0; request < words.size(); ++request) {
    uint32_t word = words[request];
    multi[word]   = request % 4 < 2;
    auto result = bench.apb(true, reg::kRemapAlloc, remap_alloc_value(word, multi[word]));
    if (result.slverr) {
      expect(!busy_known_low, "REMAP_ALLOC write refused although BUSY read low");
      bench.model.cover.hit("remap_alloc_refused");
      refused.push_back(word);
    } else {
      accepted.push_back(word);
      bench.model.touch(word);
    }
    busy_known_low = false;
    if (request % 3 == 2) {
      uint32_t status = bench.apb_read(reg::kRemapAlloc);
      busy_known_low = (status & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0;
      expect((status & ~HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0,
             "REMAP_ALLOC reads 0x" + hex64(status).substr(8));
    }
  }
  bench.ticks(3000);
  expect_register(bench, reg::kRemapAlloc, 0, "REMAP_ALLOC after the allocations");

  std::vector<RemapEntry> table = read_remap_table(bench, 0, 2);
  for (uint32_t word : accepted) {
    const RemapEntry* found = find_entry(table, word);
    expect(found != nullptr, "allocated word bank " + std::to_string(RefModel::bank_of(word)) +
                                 " row " + std::to_string(RefModel::row_of(word)) + " has no entry");
    expect(found->multi == multi[word], "allocated entry has the wrong class");
    expect(found->multi ? found->index < 32 : found->index >= 32,
           "allocated entry " + std::to_string(found->index) + " at the wrong end");
  }
  for (uint32_t word : refused) {
    expect(find_entry(table, word) == nullptr, "refused allocation got an entry");
  }
  int valid = 0;
  for (const auto& entry : table) valid += entry.state == HF_BISR_REMAP_STATE_VALID;
  expect(valid == int(accepted.size()),
         std::to_string(valid) + " valid entries after " + std::to_string(accepted.size()) +
             " allocations");
  for (int bank = 0; bank < 3; ++bank) {
    int multis = 0;
    int singles = 0;
    for (uint32_t word : accepted) {
      if (RefModel::bank_of(word) != bank) continue;
      if (multi[word]) ++multis;
      else ++singles;
    }
    bench.apb_write(reg::kRemapIndex, uint32_t(bank));
    uint32_t value = bench.apb_read(reg::kRemapEntry);
    uint32_t rc2f  = (value & HF_BISR_REMAP_ENTRY_RC2F_MASK) >> HF_BISR_REMAP_ENTRY_RC2F_SHIFT;
    uint32_t rc1f  = (value & HF_BISR_REMAP_ENTRY_RC1F_MASK) >> HF_BISR_REMAP_ENTRY_RC1F_SHIFT;
    expect(rc2f == uint32_t(multis) && rc1f == uint32_t(63 - singles),
           "bank " + std::to_string(bank) + " pointers " + std::to_string(rc2f) + " and " +
               std::to_string(rc1f) + " after " + std::to_string(multis) + " multi and " +
               std::to_string(singles) + " single allocations");
    uint32_t changes = bench.apb_read(reg::kRemapChanges);
    expect(changes == uint32_t(multis + singles),
           "REMAP_CHANGES of bank " + std::to_string(bank) + " reads " + std::to_string(changes));
  }
  bench.read_back(words);
  expect_register(bench, reg::kRepairCount, uint32_t(accepted.size()), "REPAIR_COUNT after allocations");


  // the interval reads back as written, also below its minimum
  bench.apb_write(reg::kMarchCtrl, 0x00000501);
  expect_register(bench, reg::kMarchCtrl, 0x00000501, "MARCH_CTRL with interval 5");
  bench.apb_write(reg::kMarchCtrl, reg::kMarchCtrlReset);

  expect(bench.top->irq_o == 0, "irq_o high");
  expect(bench.apb_port.max_seen_waits == 0, "APB wait states seen");
}

// GO is an ordinary read-write bit, and without the hold strap it starts nothing.
void test_init_ctrl(Bench& bench) {
  init_quiet(bench);
  std::vector<uint32_t> words = distinct_words(bench, 32);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();
  bench.ticks(20);
  uint64_t writes = bench.cells.home_writes();

  bench.apb_write(reg::kInitCtrl, 1);
  expect_register(bench, reg::kInitCtrl, 1, "INIT_CTRL after GO");
  bench.ticks(5000);
  expect(bench.cells.home_writes() == writes, "INIT_CTRL.GO restarted the sweep");
  expect_register(bench, reg::kStatus, 1, "STATUS after GO");
  bench.read_back(words);
  check_read_write_bit(bench, reg::kInitCtrl, "INIT_CTRL");
}

// ============================================================================
// Random traffic
// ============================================================================

void test_random_traffic(Bench& bench) {
  init(bench);
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  mix.long_pct       = 5;
  mix.narrow_pct     = 10;
  mix.wrap_pct       = 10;
  mix.unaligned_pct  = 5;
  mix.partial_pct    = 20;
  mix.lock_pct       = 5;
  mix.early_last_pct = 5;
  bench.run_traffic(mix, 1500, 16);

  // W beats well ahead of their AW
  bench.axi.pacing.addr_gap_pct = 70;
  bench.axi.pacing.max_gap      = 8;
  bench.axi.pacing.w_gap_pct    = 0;
  TrafficMix short_bursts = mix;
  short_bursts.max_beats  = 2;
  short_bursts.long_pct   = 0;
  bench.run_traffic(short_bursts, 1000, 16);

  // heavy backpressure on R and B
  bench.axi.pacing            = AxiPacing{};
  bench.axi.pacing.rready_pct = 15;
  bench.axi.pacing.bready_pct = 15;
  bench.run_traffic(mix, 700, 24);

  // long stalls of R and B, so that every queue of the port fills
  for (int stall = 0; stall < 30; ++stall) {
    bench.axi.pacing.rready_pct = stall % 3 == 0 ? 100 : 0;
    bench.axi.pacing.bready_pct = stall % 3 == 1 ? 100 : 0;
    for (int count = 0; count < 12; ++count) bench.submit(bench.random_txn(mix));
    bench.ticks(50 + int64_t(bench.random_below(250)));
  }
  bench.axi.pacing = AxiPacing{};
  bench.drain();
  bench.check_counts("after random traffic");
}

void test_id_order(Bench& bench) {
  init(bench);
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  mix.ids       = 2;
  mix.max_beats = 4;
  for (int index = 0; index < 16; ++index) {
    mix.hot_words.push_back(uint32_t(bench.random_below(kWords)));
  }
  bench.run_traffic(mix, 3000, 16);

  // each read issued right after a B sees that write
  for (int round = 0; round < 200; ++round) {
    uint32_t word = mix.hot_words[bench.random_below(mix.hot_words.size())];
    uint8_t  strb = bench.random_below(2) ? 0xFF : uint8_t(bench.random());
    uint64_t b_before = bench.axi.b_count;
    write_word(bench, word, bench.random(), strb);
    while (bench.axi.b_count == b_before) bench.tick();
    read_word(bench, word);
    bench.drain();
  }
  bench.check_counts("after ordering traffic");
}

void test_partial_race(Bench& bench) {
  init(bench);
  bench.axi.pacing = busy_pacing();
  bench.axi.pacing.addr_gap_pct = 10;
  bench.axi.pacing.w_gap_pct    = 10;
  TrafficMix mix;
  mix.write_pct   = 60;
  mix.max_beats   = 2;
  mix.partial_pct = 60;
  mix.narrow_pct  = 20;
  for (int row = 0; row < 3; ++row) {
    mix.hot_words.push_back(word_index(0, 100 + row));
    mix.hot_words.push_back(word_index(1, 100 + row));
  }
  bench.run_traffic(mix, 4000, 16);
  bench.read_back(mix.hot_words);

  // partial writes to many rows of one bank fill its in-flight write table
  mix.hot_words.clear();
  for (int row = 0; row < 12; ++row) mix.hot_words.push_back(word_index(2, 700 + 3 * row));
  mix.max_beats   = 1;
  mix.narrow_pct  = 0;
  mix.partial_pct = 90;
  mix.write_pct   = 80;
  bench.axi.pacing = AxiPacing{};
  bench.run_traffic(mix, 3000, 24);
}

void test_narrow(Bench& bench) {
  init(bench);
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  mix.narrow_pct    = 100;
  mix.wrap_pct      = 30;
  mix.unaligned_pct = 20;
  uint32_t base = uint32_t(bench.random_below(kWords - 64));
  for (uint32_t index = 0; index < 64; ++index) mix.hot_words.push_back(base + index);
  bench.run_traffic(mix, 2000, 12);
  bench.read_back(mix.hot_words);
}

// ============================================================================
// Error table
// ============================================================================

void test_ue_read(Bench& bench) {
  init(bench);
  std::vector<uint32_t> words = distinct_words(bench, 16);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();

  for (uint32_t word : words) {
    int first  = int(bench.random_below(72));
    int second = (first + 1 + int(bench.random_below(71))) % 72;
    stick_opposite(bench, word, first);
    stick_opposite(bench, word, second);
    Code72 before = bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word));
    read_word(bench, word);
    bench.submit(bench.make_read(bench.address_of(word >= 2 ? word - 2 : word), 4));
    bench.drain();
    bench.ticks(40);
    expect(bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word)) == before,
           "uncorrectable word was changed by a read");
  }
  expect(bench.axi.r_errors >= 2 * words.size(), "uncorrectable reads not all flagged");
  bench.check_counts("after uncorrectable reads");
}

void test_ue_partial_write(Bench& bench) {
  init_quiet(bench);
  std::vector<uint32_t> words = distinct_words(bench, 12);
  for (uint32_t& word : words) word = std::min<uint32_t>(std::max<uint32_t>(word, 1), kWords - 2);
  for (uint32_t word : words) {
    for (uint32_t neighbour = word - 1; neighbour <= word + 1; ++neighbour) {
      write_word(bench, neighbour, bench.random());
    }
  }
  bench.drain();

  for (uint32_t word : words) {
    int bank = RefModel::bank_of(word);
    int row  = RefModel::row_of(word);
    int first  = int(bench.random_below(72));
    int second = (first + 1 + int(bench.random_below(71))) % 72;
    stick_opposite(bench, word, first);
    stick_opposite(bench, word, second);
    Code72 before = bench.cells.peek(bank, row);

    // full beat, partial beat on the bad word, partial beat on a clean word
    std::vector<uint64_t> data = {bench.random(), bench.random(), bench.random()};
    std::vector<uint8_t>  strb = {0xFF, uint8_t(0x0F ^ bench.random_below(2)), 0x3C};
    auto txn = bench.make_write(bench.address_of(word - 1), data, strb);
    bench.submit(txn);
    bench.drain();
    bench.ticks(40);
    expect(bench.axi.b_errors > 0, "no SLVERR for a partial write to an uncorrectable word");
    expect(bench.cells.peek(bank, row) == before,
           "uncorrectable word changed by a refused partial write");
    bench.read_back({word - 1, word, word + 1});
    bench.axi.b_errors = 0;
  }
  bench.check_counts("after partial writes to uncorrectable words");
}

void test_unsupported(Bench& bench) {
  init_quiet(bench);
  struct Shape {
    uint32_t burst;
    uint32_t len;
    uint32_t size;
    const char* name;
  };
  const Shape shapes[] = {
      {BurstFixed, 3, 3, "FIXED"},       {BurstFixed, 0, 3, "FIXED single"},
      {BurstReserved, 7, 3, "reserved"}, {BurstWrap, 2, 3, "WRAP of 3"},
      {BurstWrap, 5, 3, "WRAP of 6"},    {BurstWrap, 31, 3, "WRAP of 32"},
      {BurstWrap, 0, 3, "WRAP of 1"},    {BurstIncr, 3, 4, "AxSIZE 4"},
      {BurstIncr, 0, 7, "AxSIZE 7"},     {BurstWrap, 3, 5, "WRAP AxSIZE 5"},
      {BurstIncr, 255, 6, "AxSIZE 6 of 256"},
  };
  for (const auto& shape : shapes) {
    for (int write = 0; write < 2; ++write) {
      uint32_t word = uint32_t(bench.random_below(kWords - 300));
      uint64_t reads  = bench.cells.home_reads();
      uint64_t writes = bench.cells.home_writes();
      uint64_t errors = write ? bench.axi.b_errors : bench.axi.r_errors;
      TxnPtr   txn;
      if (write) {
        std::vector<uint64_t> data;
        std::vector<uint8_t>  strb;
        for (uint32_t beat = 0; beat <= shape.len; ++beat) {
          data.push_back(bench.random());
          strb.push_back(0xFF);
        }
        txn = bench.make_write(bench.address_of(word), data, strb, shape.size, shape.burst, 5);
      } else {
        txn = bench.make_read(bench.address_of(word), shape.len, shape.size, shape.burst, 9);
      }
      bench.submit(txn);
      bench.drain();
      uint64_t expected = write ? 1 : shape.len + 1;
      uint64_t seen = (write ? bench.axi.b_errors : bench.axi.r_errors) - errors;
      expect(seen == expected, std::string(shape.name) + (write ? " write" : " read") +
                                   " gave " + std::to_string(seen) + " SLVERR responses");
      expect(bench.cells.home_reads() == reads && bench.cells.home_writes() == writes,
             std::string(shape.name) + (write ? " write" : " read") + " reached the SRAM");
      std::vector<uint32_t> words;
      for (uint32_t index = 0; index <= shape.len && index < 32; ++index) words.push_back(word + index);
      bench.read_back(words);
    }
  }
  bench.check_counts("after unsupported bursts");
}

void test_lock_early_last(Bench& bench) {
  init(bench);
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  mix.lock_pct       = 100;
  mix.early_last_pct = 50;
  mix.partial_pct    = 20;
  mix.wrap_pct       = 20;
  uint64_t errors_before = bench.axi.b_errors + bench.axi.r_errors;
  bench.run_traffic(mix, 800, 12);
  expect(bench.axi.b_errors + bench.axi.r_errors == errors_before,
         "AxLOCK or early WLAST gave an error response");

  // early WLAST on a four-beat burst, then read all four words
  uint32_t word = uint32_t(bench.random_below(kWords - 4));
  auto txn = bench.make_write(bench.address_of(word),
                              {bench.random(), bench.random(), bench.random(), bench.random()},
                              {0xFF, 0xFF, 0xFF, 0xFF});
  txn->early_last    = 1;
  txn->last_on_final = false;
  bench.submit(txn);
  bench.drain();
  bench.read_back({word, word + 1, word + 2, word + 3});
}

// ============================================================================
// Merging, addressing and stored codewords
// ============================================================================

// Byte writes that fill a word are merged into one full write, which needs
// no read, so they succeed even on an uncorrectable word. The second half
// spaces the W beats out, which must not change the merge.
void test_narrow_merge(Bench& bench) {
  init(bench);
  std::vector<uint32_t> words = distinct_words(bench, 16);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();

  for (size_t index = 0; index < words.size(); ++index) {
    uint32_t word = words[index];
    if (index == words.size() / 2) {
      bench.axi.pacing.w_gap_pct = 80;
      bench.axi.pacing.max_gap   = 6;
    }
    stick_opposite(bench, word, int(bench.random_below(36)));
    stick_opposite(bench, word, 36 + int(bench.random_below(36)));
    uint32_t size  = uint32_t(index % 3);
    uint32_t bytes = 1u << size;
    std::vector<uint64_t> data;
    std::vector<uint8_t>  strb;
    for (uint32_t beat = 0; beat < 8 / bytes; ++beat) {
      data.push_back(bench.random());
      strb.push_back(RefModel::lane_mask(beat * bytes, size));
    }
    uint64_t errors = bench.axi.b_errors;
    bench.submit(bench.make_write(bench.address_of(word), data, strb, size));
    bench.drain();
    expect(bench.axi.b_errors == errors,
           "narrow beats filling an uncorrectable word were not merged into a full write");
    bench.read_back({word});
  }
  bench.check_counts("after merged narrow writes");
}

// A write with no strobe still reads, checks and writes back the word.
void test_zero_strobe(Bench& bench) {
  init(bench);
  std::vector<uint32_t> words = distinct_words(bench, 24);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();

  for (size_t index = 0; index < words.size(); ++index) {
    flip(bench, words[index], int(bench.random_below(72)));
    if (index % 4 == 3) flip(bench, words[index], int(bench.random_below(72)));
  }
  uint64_t writes = bench.cells.total_writes();
  for (uint32_t word : words) write_word(bench, word, bench.random(), 0x00);
  bench.drain();
  expect(bench.cells.total_writes() > writes, "zero-strobe writes wrote nothing back");
  bench.read_back(words);
  bench.check_counts("after zero-strobe writes");
}

void test_address_edges(Bench& bench) {
  init(bench);
  bench.axi.pacing = busy_pacing();

  // INCR wraps at the top of the address space and crosses 4 KiB freely
  const uint32_t starts[] = {0x3FFC0, 0x3FFF8, 0x00FC0, 0x1FFE8, 0x3F800};
  for (uint32_t start : starts) {
    std::vector<uint64_t> data;
    std::vector<uint8_t>  strb;
    for (int beat = 0; beat < 16; ++beat) {
      data.push_back(bench.random());
      strb.push_back(beat % 5 == 4 ? uint8_t(bench.random()) : 0xFF);
    }
    bench.submit(bench.make_write(start, data, strb, 3, BurstIncr, uint32_t(bench.random_below(16))));
    bench.submit(bench.make_read(start, 15, 3, BurstIncr, uint32_t(bench.random_below(16))));
    bench.submit(bench.make_read(start - 64, 255, 3, BurstIncr, 3));
  }
  bench.drain();

  // WRAP bursts at every length, size and unaligned start
  for (int round = 0; round < 64; ++round) {
    static const uint32_t lengths[] = {1, 3, 7, 15};
    uint32_t size    = uint32_t(round % 4);
    uint32_t len     = lengths[(round / 4) % 4];
    uint32_t address = (0x3FF00 + uint32_t(bench.random_below(256))) & kAddrMask;
    auto txn = std::make_shared<AxiTxn>();
    txn->write = true;
    txn->addr  = address;
    txn->len   = len;
    txn->size  = size;
    txn->burst = BurstWrap;
    txn->id    = uint32_t(bench.random_below(16));
    auto addresses = RefModel::beat_addresses(*txn);
    for (uint32_t beat = 0; beat <= len; ++beat) {
      txn->data.push_back(bench.random());
      txn->strb.push_back(RefModel::lane_mask(addresses[beat], size));
    }
    bench.submit(txn);
    bench.submit(bench.make_read(address, len, size, BurstWrap, uint32_t(bench.random_below(16))));
  }
  bench.drain();
  std::vector<uint32_t> top_words;
  for (uint32_t word = kWords - 40; word < kWords; ++word) top_words.push_back(word);
  bench.read_back(top_words);
}

// Codewords written behind the port, clean and with one or two bad bits.
void test_backdoor(Bench& bench) {
  init_quiet(bench);
  std::vector<uint32_t> words = distinct_words(bench, 96);
  for (size_t index = 0; index < words.size(); ++index) {
    int    bank = RefModel::bank_of(words[index]);
    int    row  = RefModel::row_of(words[index]);
    Code72 code = hsiao::encode(bench.random());
    if (index % 3 >= 1) code.flip_bit(int(bench.random_below(72)));
    if (index % 3 == 2) code.flip_bit(int(64 + bench.random_below(8)));
    bench.cells.poke(bank, row, code);
    bench.model.note_poke(bank, row, code);
  }
  bench.read_back(words);
  bench.check_counts("after reading written cells");

  // the port encodes full and merged writes as the model does
  for (size_t index = 0; index < words.size(); ++index) {
    uint8_t strb = index % 2 ? 0xFF : uint8_t(bench.random());
    write_word(bench, words[index], bench.random(), strb);
  }
  bench.drain();
  bench.read_back(words);
  bench.check_counts("after writes over written cells");
}

// ============================================================================
// ECC modes and counters
// ============================================================================

void test_detect_only(Bench& bench) {
  init_quiet(bench);
  std::vector<uint32_t> words = distinct_words(bench, 24);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();

  // words 0..7 stuck bit, 8..15 soft flip, 16..23 clean. The demand scrub
  // may rewrite a soft flip after its first corrected read, so the flipped
  // words are read once a pass and flipped afresh for the next pass.
  std::vector<uint32_t> flipped(words.begin() + 8, words.begin() + 16);
  std::vector<uint32_t> steady(words.begin(), words.begin() + 8);
  steady.insert(steady.end(), words.begin() + 16, words.end());
  for (size_t index = 0; index < 8; ++index) {
    stick_opposite(bench, words[index], int(bench.random_below(72)));
  }

  for (int pass = 0; pass < 2; ++pass) {
    bool detect = pass == 0;
    if (pass > 0) {
      for (uint32_t word : flipped) write_word(bench, word, bench.random());
      bench.drain();
      bench.ticks(kScrubSettle);
    }
    for (uint32_t word : flipped) flip(bench, word, int(bench.random_below(72)));
    bench.set_detect_only(detect);
    uint64_t flagged = bench.axi.r_errors;
    bench.read_back(words);
    bench.check_counts(detect ? "reads in detect-only" : "reads with correction");
    if (detect) {
      expect(bench.axi.r_errors - flagged == 16,
             "detect-only flagged " + std::to_string(bench.axi.r_errors - flagged) +
                 " of 16 faulty words");
    } else {
      expect(bench.axi.r_errors == flagged, "reads flagged with correction on");
    }

    // partial writes to stuck and clean words, then read back
    for (size_t index = 0; index < steady.size(); index += 3) {
      write_word(bench, steady[index], bench.random(), uint8_t(1u << bench.random_below(8)));
    }
    bench.drain();
    bench.read_back(steady);
    bench.check_counts(detect ? "partial writes in detect-only" : "partial writes");

    // full writes clear soft flips in either mode
    write_word(bench, words[8 + pass], bench.random());
    bench.drain();
    bench.read_back(steady);
    bench.read_back({words[8 + pass]});
  }
  expect(bench.axi.b_errors > 0, "no partial write refused in detect-only mode");
  bench.check_counts("after detect-only test");

  // mode changes under reads of faulty words and writes of clean ones
  bench.axi.pacing = busy_pacing();
  TrafficMix reads;
  reads.write_pct = 0;
  reads.hot_words = steady;
  TrafficMix writes;
  writes.write_pct   = 100;
  writes.max_beats   = 1;
  writes.partial_pct = 50;
  writes.hot_words.assign(words.begin() + 16, words.end());
  for (int change = 0; change < 8; ++change) {
    for (int count = 0; count < 12; ++count) {
      bench.submit(bench.random_txn(count % 3 == 2 ? writes : reads));
    }
    bench.ticks(int64_t(bench.random_below(20)));
    bench.set_detect_only(change % 2 == 0);
  }
  bench.drain();
  for (int pass = 0; pass < 2; ++pass) {
    bench.set_detect_only(pass == 0);
    bench.read_back(steady);
  }
}

void test_corrected_reads(Bench& bench) {
  init_quiet(bench);
  std::vector<uint32_t> words = distinct_words(bench, 64);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();

  for (size_t index = 0; index < words.size(); ++index) {
    int bit = int(bench.random_below(72));
    if (index < 32) stick_opposite(bench, words[index], bit);
    else flip(bench, words[index], bit);
  }

  // The demand scrub may rewrite a soft flip after its first corrected read,
  // so flipped words are read once and only stuck cells are read again.
  std::vector<uint32_t> stuck(words.begin(), words.begin() + 32);
  std::vector<uint32_t> flipped(words.begin() + 32, words.end());
  bench.read_back(flipped);
  for (int pass = 0; pass < 3; ++pass) bench.read_back(stuck);
  expect(bench.model.expected_ce == flipped.size() + 3 * stuck.size(),
         "model expected " + std::to_string(bench.model.expected_ce) + " corrections");
  bench.check_counts("after corrected reads");

  // corrected RMW reads count too
  for (uint32_t word : stuck) write_word(bench, word, bench.random(), 0x81);
  bench.drain();
  bench.read_back(stuck);
  bench.check_counts("after partial writes to corrected words");

  // counters clear on any write
  bench.apb_write(reg::kHostCeCount, 0x1234, 0x0);
  bench.model.clear_ce();
  bench.check_counts("after clearing HOST_CE_COUNT");

  // a count is visible to an APB read set up right after the R or B handshake
  for (size_t index = 0; index < 16; ++index) {
    bool     partial = index % 2 != 0;
    uint64_t done    = partial ? bench.axi.b_count : bench.axi.r_beats;
    if (partial) write_word(bench, words[index], bench.random(), 0x18);
    else read_word(bench, words[index]);
    while ((partial ? bench.axi.b_count : bench.axi.r_beats) == done) bench.tick();
    uint32_t ce = bench.apb_read(reg::kHostCeCount);
    expect(ce == bench.model.expected_ce,
           "HOST_CE_COUNT " + std::to_string(ce) + " right after the response, expected " +
               std::to_string(bench.model.expected_ce));
    bench.drain();
  }

  // two flips in one word are uncorrectable
  uint32_t word = words[40];
  write_word(bench, word, bench.random());
  bench.drain();
  flip(bench, word, 3);
  flip(bench, word, 70);
  bench.read_back({word});
  bench.check_counts("after a double flip");
  bench.apb_write(reg::kHostUeCount, 0xFFFFFFFF, 0xF);
  bench.model.clear_ue();
  bench.check_counts("after clearing HOST_UE_COUNT");
}

// A clearing write races corrected reads. Only beats whose count may fall in
// the cycle of the clear are free to be counted or lost.
void test_counter_clear(Bench& bench) {
  init_quiet(bench);
  std::vector<uint32_t> words = distinct_words(bench, 32);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();
  for (uint32_t word : words) stick_opposite(bench, word, int(bench.random_below(72)));

  bench.axi.pacing = busy_pacing();
  bench.axi.record = true;
  for (int round = 0; round < 12; ++round) {
    bench.axi.done.clear();
    int64_t stop  = bench.cycle + 200 + int64_t(bench.random_below(200));
    int64_t clear = -1;
    while (bench.cycle < stop || clear < 0) {
      while (bench.axi.reads_pending() < 10) {
        read_word(bench, words[bench.random_below(words.size())]);
      }
      if (clear < 0 && bench.cycle > stop - 150) {
        bench.apb_write(reg::kHostCeCount, 0);
        clear = bench.cycle - 1;
      } else {
        bench.tick();
      }
    }
    bench.drain();

    // a count lands between C of the beat and its R handshake
    int64_t surely = 0;
    int64_t maybe  = 0;
    for (const auto& txn : bench.axi.done) {
      if (txn->addr_cycle + 4 > clear) ++surely;
      else if (txn->beat_cycles.back() >= clear) ++maybe;
    }
    for (const auto& txn : bench.axi.reads()) {
      if (txn->addr_cycle >= 0) fail("read still open after drain");
    }
    if (maybe > 0) bench.model.cover.hit("counter_clear_race");
    int64_t count = bench.apb_read(reg::kHostCeCount);
    expect(count >= surely && count <= surely + maybe,
           "HOST_CE_COUNT " + std::to_string(count) + " after a racing clear, expected " +
               std::to_string(surely) + " to " + std::to_string(surely + maybe));
  }
}

void test_fault_random(Bench& bench) {
  init(bench);
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  mix.partial_pct     = 30;
  mix.narrow_pct      = 10;
  mix.wrap_pct        = 10;
  mix.max_beats       = 4;
  mix.unsupported_pct = 3;
  mix.early_last_pct  = 5;
  mix.lock_pct        = 5;
  mix.hot_words       = distinct_words(bench, 256);

  // at most one faulty cell in most words, two stuck cells in a few
  const FaultKind kinds[] = {FaultKind::StuckAt,     FaultKind::RiseFail,
                             FaultKind::FallFail,    FaultKind::CouplingInv,
                             FaultKind::CouplingIdem, FaultKind::CouplingState};
  for (size_t index = 0; index < mix.hot_words.size(); ++index) {
    uint32_t word = mix.hot_words[index];
    int bank = RefModel::bank_of(word);
    int row  = RefModel::row_of(word);
    if (index % 4 == 3) continue;
    CellFault fault;
    fault.kind            = kinds[bench.random_below(6)];
    fault.bit             = int(bench.random_below(72));
    fault.value           = bench.random_below(2) != 0;
    fault.aggressor       = fault.bit == 0 ? 1 : (fault.bit == 71 ? 70 : fault.bit + (bench.random_below(2) ? 1 : -1));
    fault.aggressor_rise  = bench.random_below(2) != 0;
    fault.aggressor_value = bench.random_below(2) != 0;
    bench.cells.inject(bank, row, fault);
    if (index % 16 == 0) {
      CellFault second;
      second.bit   = (fault.bit + 5) % 72;
      second.value = bench.random_below(2) != 0;
      bench.cells.inject(bank, row, second);
    }
    bench.model.note_cells_changed(bank, row);
  }

  for (int phase = 0; phase < 6; ++phase) {
    bench.run_traffic(mix, 500, 16);
    for (int count = 0; count < 16; ++count) {
      uint32_t word = mix.hot_words[bench.random_below(mix.hot_words.size())];
      if (bench.cells.faults().faulty_cells(RefModel::bank_of(word), RefModel::row_of(word)) == 0) {
        flip(bench, word, int(bench.random_below(72)));
      }
    }
    if (phase == 3) bench.set_detect_only(true);
  }
  bench.read_back(mix.hot_words);
  bench.check_counts("after faulty random traffic");
}

// ============================================================================
// Latency and throughput
// ============================================================================

// With R and B held off, the port takes exactly its limits and then waits.
// Unsupported bursts count toward them.
void test_limits(Bench& bench) {
  init(bench);
  bench.axi.pacing            = AxiPacing{};
  bench.axi.pacing.rready_pct = 0;
  bench.axi.pacing.bready_pct = 0;
  std::vector<uint32_t> words = distinct_words(bench, 40);
  for (size_t index = 0; index < 12; ++index) {
    uint32_t burst = index % 3 == 1 ? uint32_t(BurstFixed) : uint32_t(BurstIncr);
    bench.submit(bench.make_read(bench.address_of(words[index]), 0, 3, burst));
  }
  for (size_t index = 12; index < 40; ++index) {
    uint32_t burst = index % 4 == 1 ? uint32_t(BurstReserved) : uint32_t(BurstIncr);
    bench.submit(bench.make_write(bench.address_of(words[index]), {bench.random()}, {0xFF}, 3,
                                  burst));
  }
  bench.ticks(200);

  size_t reads_open  = 0;
  size_t writes_open = 0;
  int    w_ahead     = 0;
  for (const auto& txn : bench.axi.reads()) {
    if (txn->addr_cycle >= 0) ++reads_open;
  }
  for (const auto& txn : bench.axi.writes()) {
    if (txn->addr_cycle >= 0) ++writes_open;
    else w_ahead += txn->beats_done;
  }
  expect(reads_open == kOutstanding, std::to_string(reads_open) + " reads accepted, expected 8");
  expect(writes_open == kOutstanding, std::to_string(writes_open) + " writes accepted, expected 8");
  expect(w_ahead == int(kOutstanding), std::to_string(w_ahead) + " W beats ahead, expected 8");

  bench.axi.pacing = AxiPacing{};
  bench.drain();
  bench.read_back(words);
}

void test_latency(Bench& bench) {
  init_quiet(bench);
  bench.axi.record = true;
  std::vector<uint32_t> words = distinct_words(bench, 40);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();
  for (size_t index = 20; index < words.size(); ++index) {
    stick_opposite(bench, words[index], int(bench.random_below(72)));
  }

  int64_t worst[2] = {0, 0};
  int64_t best[2]  = {1 << 30, 1 << 30};
  for (size_t index = 0; index < 2 * words.size(); ++index) {
    if (index == words.size()) bench.set_detect_only(true);
    bench.axi.done.clear();
    static const uint32_t lengths[] = {0, 7, 0, 15, 0, 255};
    uint32_t len = lengths[index % 6];
    bench.submit(bench.make_read(bench.address_of(words[index % words.size()]), len));
    bench.drain();
    bench.ticks(8);
    auto& txn = *bench.axi.done.at(0);
    int   kind = index % words.size() < 20 ? 0 : 1;
    for (size_t beat = 0; beat < txn.beat_cycles.size(); ++beat) {
      int64_t arrival = beat == 0 ? txn.first_valid_cycle : txn.beat_cycles[beat];
      int64_t latency = arrival - txn.addr_cycle - int64_t(beat);
      worst[kind] = std::max(worst[kind], latency);
      best[kind]  = std::min(best[kind], latency);
    }
  }
  metric("read_latency_clean", double(worst[0]));
  metric("read_latency_corrected", double(worst[1]));
  for (int kind = 0; kind < 2; ++kind) {
    expect(worst[kind] == 5 && best[kind] == 5,
           std::string(kind ? "corrected" : "clean") + " read latency " + std::to_string(best[kind]) +
               " to " + std::to_string(worst[kind]) + " cycles, expected exactly 5");
  }
  bench.check_counts("after latency reads");
}

// Each mix runs twice, with single beats and with bursts of up to 16 beats,
// all full words at uniform random addresses.
void measure_throughput(Bench& bench, int write_pct, const char* name) {
  init(bench);
  bench.axi.pacing = AxiPacing{};

  for (int kind = 0; kind < 2; ++kind) {
    TrafficMix reads;
    reads.max_beats  = kind == 0 ? 1 : 16;
    reads.write_pct  = 0;
    TrafficMix writes = reads;
    writes.write_pct  = 100;
    BeatRates rates = measure_beat_rates(bench, reads, writes, write_pct < 100, write_pct > 0, 500, 20000);
    double read_rate  = rates.read;
    double write_rate = rates.write;

    std::string prefix = std::string("throughput_") + name + (kind == 0 ? "_single" : "_burst");
    bool        mixed  = write_pct > 0 && write_pct < 100;
    if (write_pct < 100) metric(prefix + (mixed ? "_read" : "") + "_beats_per_cycle", read_rate);
    if (write_pct > 0) metric(prefix + (mixed ? "_write" : "") + "_beats_per_cycle", write_rate);
    if (mixed) metric(prefix + "_total_beats_per_cycle", read_rate + write_rate);
    if (write_pct < 100) expect(read_rate >= 0.9, prefix + " read rate " + std::to_string(read_rate));
    if (write_pct > 0) expect(write_rate >= 0.9, prefix + " write rate " + std::to_string(write_rate));
  }
}

// Reads and writes that all want one bank share it in turn.
void test_bank_share(Bench& bench) {
  init(bench);
  bench.axi.pacing = AxiPacing{};
  TrafficMix reads;
  reads.max_beats = 1;
  reads.write_pct = 0;
  for (int row = 0; row < 64; ++row) reads.hot_words.push_back(word_index(3, int(bench.random_below(kHomeRows))));
  TrafficMix writes = reads;
  writes.write_pct  = 100;
  BeatRates rates      = measure_beat_rates(bench, reads, writes, true, true, 300, 10000);
  double    read_rate  = rates.read;
  double    write_rate = rates.write;
  metric("one_bank_read_beats_per_cycle", read_rate);
  metric("one_bank_write_beats_per_cycle", write_rate);
  expect(read_rate >= 0.4 && write_rate >= 0.4,
         "one bank shared unevenly: reads " + std::to_string(read_rate) + " writes " +
             std::to_string(write_rate));
}

void test_throughput_read(Bench& bench) { measure_throughput(bench, 0, "read_only"); }
void test_throughput_write(Bench& bench) { measure_throughput(bench, 100, "write_only"); }
void test_throughput_mixed(Bench& bench) { measure_throughput(bench, 50, "mixed"); }

// ============================================================================
// Repair loop: common steps
// ============================================================================

struct SramAccess {
  int64_t cycle = 0;
  int     bank  = 0;
  int     row   = 0;
  bool    write = false;
  Code72  value;
};

// Every SRAM access of one bank from the design, with its cycle.
class SramLog {
 public:
  SramLog(Bench& bench, int bank) : bench_(bench), bank_(bank), previous_(bench.cells.observer) {
    bench.cells.observer = [this](int bank_index, int row, bool write, const Code72& value) {
      if (previous_) previous_(bank_index, row, write, value);
      if (bank_ >= 0 && bank_index != bank_) return;
      accesses.push_back({bench_.cycle, bank_index, row, write, value});
    };
  }
  ~SramLog() { bench_.cells.observer = previous_; }

  // accesses to one row from position on
  std::vector<SramAccess> of_row(int row, size_t from = 0) const {
    std::vector<SramAccess> result;
    for (size_t index = from; index < accesses.size(); ++index) {
      if (accesses[index].row == row) result.push_back(accesses[index]);
    }
    return result;
  }

  std::vector<SramAccess> reads_of_row(int row, size_t from = 0) const {
    std::vector<SramAccess> result;
    for (const auto& access : of_row(row, from)) {
      if (!access.write) result.push_back(access);
    }
    return result;
  }

  // first spare write from position on that holds one of the values, or null
  const SramAccess* spare_write_of(const std::vector<uint64_t>& values, size_t from = 0) const {
    for (size_t index = from; index < accesses.size(); ++index) {
      const auto& access = accesses[index];
      if (!access.write || access.row < kHomeRows) continue;
      Decoded read = hsiao::decode(access.value);
      if (read.klass == EccClass::Uncorrectable) continue;
      for (uint64_t value : values) {
        if (read.data == value) return &access;
      }
    }
    return nullptr;
  }

  std::vector<SramAccess> accesses;

 private:
  Bench& bench_;
  int    bank_;

  std::function<void(int, int, bool, const Code72&)> previous_;
};

// Two distinct bit positions, p below q.
// The raw patterns of the spare and row tests.
bool is_test_pattern(const Code72& value) {
  const uint64_t patterns[] = {0, ~0ULL, 0x5555555555555555ULL, 0xAAAAAAAAAAAAAAAAULL};
  for (uint64_t pattern : patterns) {
    if (value.data == pattern && value.check == uint8_t(pattern)) return true;
  }
  return false;
}

uint64_t count_register(Bench& bench, uint32_t address) { return bench.apb_read(address); }


// Host reads of one word: each waits for the previous, so that the extra
// latency beyond 5 cycles is the time the word was held.
class HoldProbe {
 public:
  HoldProbe(Bench& bench, uint32_t word) : bench_(bench), word_(word) {}

  void step() {
    if (current_ && current_->beats_done > 0) {
      int64_t extra = current_->first_valid_cycle - current_->addr_cycle - 5;
      worst = std::max(worst, extra);
      current_.reset();
    }
    if (!current_) {
      current_ = bench_.make_read(bench_.address_of(word_), 0, 3, BurstIncr, 7);
      bench_.submit(current_);
    }
  }

  int64_t worst = 0;

 private:
  Bench&   bench_;
  uint32_t word_;
  TxnPtr   current_;
};

// Fills a bank's CAM by software allocation, waiting on BUSY before each.
std::vector<uint32_t> allocate(Bench& bench, int bank, int count, bool multi, int first_row) {
  std::vector<uint32_t> words;
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  uint32_t changes = bench.apb_read(reg::kRemapChanges);
  for (int index = 0; index < count; ++index) {
    uint32_t word = word_index(bank, first_row + 3 * index);
    wait_for(bench,
             [&]() { return (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
             20000, "REMAP_ALLOC idle");
    bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word, multi));
    bench.model.touch(word);
    words.push_back(word);
  }
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  wait_for(bench, [&]() { return bench.apb_read(reg::kRemapChanges) >= changes + uint32_t(count); }, 40000,
           std::to_string(count) + " allocations in bank " + std::to_string(bank));
  return words;
}

RemapEntry pointers(Bench& bench, int bank) { return read_remap_entry(bench, bank, 0); }

bool cam_full(Bench& bench, int bank) {
  RemapEntry entry = pointers(bench, bank);
  return entry.rc2f > entry.rc1f;
}

void expect_mapped(Bench& bench, uint32_t word, const std::string& where) {
  auto table = read_remap_table(bench, RefModel::bank_of(word), RefModel::bank_of(word));
  expect(find_entry(table, word) != nullptr,
         where + ": bank " + std::to_string(RefModel::bank_of(word)) + " row " +
             std::to_string(RefModel::row_of(word)) + " has no valid remap entry");
}

// A read of a word served from a spare does not touch its home row.
void expect_not_home(Bench& bench, uint32_t word, const std::string& where) {
  SramLog log(bench, RefModel::bank_of(word));
  read_word(bench, word);
  bench.drain();
  expect(log.of_row(RefModel::row_of(word)).empty(), where + ": the read used the home row");
}

// Partial writes to other rows of one bank, as many as the port takes. The
// words written are kept for a read-back.
std::function<void()> bank_pressure(Bench& bench, int bank, uint32_t avoid_word,
                                    std::set<uint32_t>* written = nullptr) {
  return [&bench, bank, avoid_word, written]() {
    while (bench.axi.writes_pending() < 12) {
      uint32_t word = word_index(bank, int(bench.random_below(kHomeRows)));
      if (word == avoid_word) continue;
      write_word(bench, word, bench.random(), uint8_t(0x01 | bench.random()) & 0x7F);
      if (written) written->insert(word);
    }
    while (bench.axi.reads_pending() < 4) {
      uint32_t word = word_index(bank, int(bench.random_below(kHomeRows)));
      if (word != avoid_word) read_word(bench, word);
    }
  };
}

// The word that the March tests next, from the row that takes four writes
// and five reads in a quiet window, as an element does. The home-row test of
// a remap victim reads its row only four times and is left out. A word of
// the bank far enough ahead is returned.
uint32_t word_ahead_of_march(Bench& bench, int bank, uint32_t distance) {
  bench.drain();
  SramLog log(bench, -1);
  bench.ticks(600);
  std::map<uint32_t, int> writes;
  std::map<uint32_t, int> reads;
  uint32_t position = 0;
  for (const auto& access : log.accesses) {
    if (access.row >= kHomeRows) continue;
    uint32_t word = word_index(access.bank, access.row);
    ++(access.write ? writes : reads)[word];
    if (writes[word] >= 4 && reads[word] >= 5) position = std::max(position, word);
  }
  expect(position > 0, "no March element seen in 600 cycles");
  uint32_t word = position + distance;
  while (RefModel::bank_of(word) != bank) ++word;
  return word % kWords;
}

// ============================================================================
// Repair loop: latency
// ============================================================================

// The March finds two stuck cells in a word. Measured from the last read of
// the failing element (its fifth read of the row) to the spare write of the
// word, which serves it from the next cycle.
int64_t march_found_repair(Bench& bench, uint32_t word, const std::function<void()>& step,
                           const std::string& where, bool opposite = true) {
  int bank = RefModel::bank_of(word);
  int row  = RefModel::row_of(word);
  uint64_t data = bench.random();
  write_word(bench, word, data);
  bench.drain();
  SramLog log(bench, bank);
  auto bits = two_bits(bench);
  if (opposite) {
    stick_opposite(bench, word, bits.first);
    stick_opposite(bench, word, bits.second);
  } else {
    stick(bench, bank, row, bits.first, bench.cells.peek(bank, row).bit(bits.first));
    stick(bench, bank, row, bits.second, bench.cells.peek(bank, row).bit(bits.second));
  }
  size_t mark = log.accesses.size();

  wait_for(bench, [&]() { return log.reads_of_row(row, mark).size() >= 5; }, 200000,
           where + ": March element on the word", step);
  int64_t found = log.reads_of_row(row, mark)[4].cycle;
  wait_for(bench, [&]() { return log.spare_write_of({data}, mark) != nullptr; }, 2000,
           where + ": spare write of the word", step);
  int64_t served = log.spare_write_of({data}, mark)->cycle;
  bench.drain();
  return served - found;
}

void test_repair_latency(Bench& bench) {
  init(bench);
  bench.set_march(true, 16);
  std::vector<int64_t> latencies;
  for (int round = 0; round < 4; ++round) {
    // Cells opposing the data make the element's first read uncorrectable.
    // Two proven cells report class multi either way.
    bool     opposite = round % 2 == 0;
    uint32_t word     = word_ahead_of_march(bench, round * 2 + 1, 24);
    int64_t  latency  = march_found_repair(bench, word, nullptr, "round " + std::to_string(round), opposite);
    latencies.push_back(latency);
    expect(latency <= 256, "two-fault word served from a spare " + std::to_string(latency) +
                               " cycles after the failing element");
    uint32_t last     = bench.apb_read(reg::kDiagLast);
    uint32_t expected = (uint32_t(RefModel::bank_of(word)) << HF_BISR_DIAG_LAST_BANK_SHIFT) |
                        (uint32_t(RefModel::row_of(word)) << HF_BISR_DIAG_LAST_ROW_SHIFT) |
                        (2u << HF_BISR_DIAG_LAST_COUNT_SHIFT) | (2u << HF_BISR_DIAG_LAST_CLASS_SHIFT);
    expect(last == expected, "DIAG_LAST 0x" + hex64(last).substr(8) + " expected 0x" +
                                 hex64(expected).substr(8));
    expect_mapped(bench, word, "after the repair");
    expect_not_home(bench, word, "after the repair");
    bench.read_back({word});
  }
  metric("repair_latency_march_cycles", double(*std::max_element(latencies.begin(), latencies.end())));
  expect_register(bench, reg::kRepairCount, 4, "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT");
  uint32_t fails = bench.apb_read(reg::kMarchFailCount);
  expect(fails >= 4, "MARCH_FAIL_COUNT " + std::to_string(fails) + " after four two-fault words");
  bench.check_counts("after March repairs");
}

// A host read finds a two-fault word that has no fault-table entry, and a
// full write of data opposing both cells lands before the migration. The
// diagnostic element lists the pair first, so the spare receives the write.
int64_t read_found_repair(Bench& bench, uint32_t word, const std::function<void()>& step,
                          const std::string& where, bool write_after = true) {
  int bank = RefModel::bank_of(word);
  int row  = RefModel::row_of(word);
  uint64_t old_data = bench.random();
  write_word(bench, word, old_data);
  bench.drain();
  SramLog log(bench, bank);
  auto bits = two_bits(bench);
  stick_opposite(bench, word, bits.first);
  stick_opposite(bench, word, bits.second);
  size_t mark = log.accesses.size();

  auto probe = bench.make_read(bench.address_of(word), 0, 3, BurstIncr, 3);
  bench.submit(probe);
  uint64_t errors = bench.axi.r_errors;
  wait_for(bench, [&]() { return probe->beats_done > 0; }, 5000, where + ": failing read", step);
  int64_t found = probe->beat_cycles[0];
  expect(bench.axi.r_errors > errors, where + ": the two-fault read was not flagged");

  // new data with both stuck cells opposed
  Code72   cells = bench.cells.peek(bank, row);
  uint64_t data  = bench.random();
  for (int attempt = 0; attempt < 1000 && write_after; ++attempt) {
    Code72 code = hsiao::encode(data);
    if (code.bit(bits.first) != cells.bit(bits.first) && code.bit(bits.second) != cells.bit(bits.second)) break;
    data = bench.random();
  }
  if (write_after) {
    write_word(bench, word, data);
  } else {
    data = bench.model.word(word).data;
  }
  std::vector<uint64_t> values = {old_data, data};
  wait_for(bench, [&]() { return log.spare_write_of(values, mark) != nullptr; }, 3000,
           where + ": spare write of the word", step);
  int64_t served = log.spare_write_of(values, mark)->cycle;
  bench.drain();
  return served - found;
}

void test_repair_read_found_pair(Bench& bench) {
  init(bench);
  std::vector<int64_t> latencies;
  for (int round = 0; round < 6; ++round) {
    uint32_t word = word_index(round, 300 + 17 * round);
    int64_t latency = read_found_repair(bench, word, nullptr, "round " + std::to_string(round));
    latencies.push_back(latency);
    expect(latency <= 256, "word found by a read served from a spare " + std::to_string(latency) +
                               " cycles after the read");
    expect_mapped(bench, word, "after the repair");
    bench.read_back({word});
    expect_not_home(bench, word, "after the repair");
  }
  metric("repair_latency_read_cycles", double(*std::max_element(latencies.begin(), latencies.end())));
  expect_register(bench, reg::kRepairCount, 6, "REPAIR_COUNT");
  bench.check_counts("after read-found repairs");
}

// Repairs under saturating partial writes to the same bank, with a free CAM,
// with the CAM full of single-fault entries, and with the next free spare
// faulty before its test.
void test_repair_latency_contention(Bench& bench) {
  const char* names[] = {"free", "cam_full", "spare_faulty"};
  for (int phase = 0; phase < 3; ++phase) {
    int bank = 2 + phase;
    if (phase == 2) {
      stick(bench, bank, kHomeRows, 3, true);
      stick(bench, bank, kHomeRows, 40, false);
    }
    init(bench);
    std::vector<uint32_t> singles;
    if (phase == 1) {
      singles = allocate(bench, bank, 64, false, 1000);
      expect(cam_full(bench, bank), "CAM not full after 64 single allocations");
    }
    std::set<uint32_t>   written;
    std::vector<int64_t> latencies;
    for (int round = 0; round < 3; ++round) {
      uint32_t word   = word_index(bank, 50 + 5 * round + 40 * phase);
      auto     step   = bank_pressure(bench, bank, word, &written);
      int64_t  latency = read_found_repair(bench, word, step, std::string(names[phase]) + " round " +
                                                                   std::to_string(round));
      latencies.push_back(latency);
      if (round == 0) {
        bench.set_march(true, 16);
        int64_t march_latency = march_found_repair(bench, word_ahead_of_march(bench, bank, 24), step,
                                                   std::string(names[phase]) + " March");
        latencies.push_back(march_latency);
      }
      bench.drain();
      bench.read_back({word});
    }
    int64_t worst = *std::max_element(latencies.begin(), latencies.end());
    metric(std::string("repair_latency_contention_") + names[phase] + "_cycles", double(worst));
    expect(worst <= 256, std::string(names[phase]) + ": repair took " + std::to_string(worst) + " cycles");
    if (phase == 1) {
      // four multi-fault words took the entries of four cancelled singles
      auto table = read_remap_table(bench, bank, bank);
      int  home  = 0;
      for (uint32_t single : singles) home += find_entry(table, single) == nullptr;
      expect(home == 4, std::to_string(home) + " single entries cancelled for 4 multi-fault words");
      bench.read_back(singles);
    }
    if (phase == 2) {
      RemapEntry first = read_remap_entry(bench, bank, 0);
      expect(first.state == HF_BISR_REMAP_STATE_RETIRED, "faulty spare 0 not retired");
    }
    bench.read_back(std::vector<uint32_t>(written.begin(), written.end()));
    bench.check_counts("after repairs under contention");
  }
}

// ============================================================================
// Repair loop: writes and holds around locks
// ============================================================================

// Data whose codeword opposes the stuck cells at both bits.
uint64_t opposing_data(Bench& bench, const Code72& cells, int first, int second) {
  for (int attempt = 0; attempt < 10000; ++attempt) {
    uint64_t data = bench.random();
    Code72   code = hsiao::encode(data);
    if (code.bit(first) != cells.bit(first) && code.bit(second) != cells.bit(second)) return data;
  }
  fail("no data opposing both stuck cells");
}

// Host accesses to one word whenever maintenance opens a lock on it: a read,
// and a full or partial write. The read's latency beyond 5 cycles and the
// full write's delay to the cells beyond the quiet figure are the hold.
class LockProbe {
 public:
  LockProbe(Bench& bench, SramLog& log, uint32_t word, int64_t write_delay)
      : bench_(bench), log_(log), word_(word), write_delay_(write_delay) {}

  void step() {
    int row = RefModel::row_of(word_);
    while (seen_ < log_.accesses.size()) {
      const auto& access = log_.accesses[seen_++];
      if (access.row != row || access.write) continue;
      if (read_ && read_->beats_done == 0) continue;
      if (write_ && write_->resp_cycle < 0) continue;
      {
        read_ = bench_.make_read(bench_.address_of(word_), 0, 3, BurstIncr, 9);
        bench_.submit(read_);
        reads_.push_back(read_);
      }
      {
        last_data_ = bench_.random();
        bool partial = (++locks % 2) == 0;
        write_ = bench_.make_write(bench_.address_of(word_), {last_data_}, {uint8_t(partial ? 0x3C : 0xFF)}, 3,
                                   BurstIncr, 10);
        bench_.submit(write_);
        if (!partial) {
          writes_.push_back({write_, last_data_});
          pairs_.push_back({read_, last_data_});
        }
      }
    }
  }

  // A read and a write that both waited on the lock: the read passes first,
  // so it cannot return the data of that write.
  void check_read_first() const {
    for (const auto& pair : pairs_) {
      const auto& read = *pair.first;
      if (read.beats_done == 0) continue;
      bool waited = read.first_valid_cycle - read.addr_cycle - 5 >= 2;
      if (waited && read.beat_data[0] == pair.second) {
        fail("cycle " + std::to_string(read.beat_cycles[0]) +
             ": a read that waited on a lock returned the data of a write that waited with it");
      }
    }
  }

  // worst hold over the accesses so far
  int64_t worst_hold() const {
    int64_t worst = 0;
    for (const auto& read : reads_) {
      if (read->beats_done > 0) worst = std::max(worst, read->first_valid_cycle - read->addr_cycle - 5);
    }
    for (const auto& write : writes_) {
      if (write.first->resp_cycle < 0) continue;
      int64_t handshake = std::max(write.first->addr_cycle, write.first->events.back()->cycle);
      for (const auto& access : log_.accesses) {
        bool own_row = access.row == RefModel::row_of(word_) || access.row >= kHomeRows;
        if (access.write && own_row && access.cycle >= handshake &&
            hsiao::decode(access.value).data == write.second) {
          worst = std::max(worst, access.cycle - handshake - write_delay_);
          break;
        }
      }
    }
    return worst;
  }

  int locks = 0;

 private:
  Bench&   bench_;
  SramLog& log_;
  uint32_t word_;
  int64_t  write_delay_;
  size_t   seen_      = 0;
  uint64_t last_data_ = 0;
  TxnPtr   read_;
  TxnPtr   write_;
  std::vector<TxnPtr>                        reads_;
  std::vector<std::pair<TxnPtr, uint64_t>>   writes_;
  std::vector<std::pair<TxnPtr, uint64_t>>   pairs_;
};

// Cycles from the W handshake of a full write to its cell write, on a quiet bank.
int64_t quiet_write_delay(Bench& bench, uint32_t word) {
  bench.drain();
  SramLog  log(bench, RefModel::bank_of(word));
  uint64_t data = bench.random();
  auto     txn  = bench.make_write(bench.address_of(word), {data}, {0xFF});
  bench.submit(txn);
  bench.drain();
  int64_t handshake = std::max(txn->addr_cycle, txn->events.back()->cycle);
  for (const auto& access : log.accesses) {
    if (access.write && access.row == RefModel::row_of(word)) return access.cycle - handshake;
  }
  fail("quiet write did not reach the cells");
}

// Host reads and writes meet March elements on their locked words. A write
// that waited lands after the restore, so the read-back sees it.
void test_march_host_write_locked(Bench& bench) {
  init(bench);
  bench.set_march(true, 16);
  int64_t delay = quiet_write_delay(bench, word_index(0, 4000));
  metric("host_write_to_cells_cycles", double(delay));
  int64_t worst = 0;
  for (int round = 0; round < 8; ++round) {
    uint32_t  word = word_ahead_of_march(bench, round % kBanks, 12);
    SramLog   log(bench, RefModel::bank_of(word));
    LockProbe probe(bench, log, word, delay);
    wait_for(bench, [&]() { return probe.locks >= 2 && bench.axi.idle(); }, 5000,
             "two elements on the word", [&]() { probe.step(); });
    bench.drain();
    worst = std::max(worst, probe.worst_hold());
    probe.check_read_first();
    bench.read_back({word});
  }
  metric("host_hold_march_cycles", double(worst));
  expect(worst <= 12, "host held " + std::to_string(worst) + " cycles on a March lock");
  expect_register(bench, reg::kMarchFailCount, 0, "MARCH_FAIL_COUNT on fault-free words");
}

// An element finds two stuck cells and the migration follows at once, two
// locks back to back, with a host read and a full or partial write waiting
// at each. An element on the next word waits meanwhile (interval 16).
void test_lock_hold_back_to_back(Bench& bench) {
  init(bench);
  bench.set_march(true, 16);
  int64_t delay = quiet_write_delay(bench, word_index(0, 4000));
  int64_t worst = 0;
  for (int round = 0; round < 6; ++round) {
    uint32_t word = word_ahead_of_march(bench, (round * 3) % kBanks, 16);
    int      bank = RefModel::bank_of(word);
    int      row  = RefModel::row_of(word);
    write_word(bench, word, bench.random());
    bench.drain();
    auto bits = two_bits(bench);
    stick_opposite(bench, word, bits.first);
    stick_opposite(bench, word, bits.second);
    SramLog   log(bench, bank);
    LockProbe probe(bench, log, word, delay);
    wait_for(bench, [&]() {
      auto accesses = log.of_row(row);
      return log.reads_of_row(row).size() >= 6 && accesses.back().cycle + 300 < bench.cycle &&
             bench.axi.idle();
    }, 5000, "element and migration on the word", [&]() { probe.step(); });
    bench.drain();
    worst = std::max(worst, probe.worst_hold());
    probe.check_read_first();
    expect(probe.locks >= 2, "fewer than two locks seen on the word");
    expect_mapped(bench, word, "after the back-to-back locks");
    bench.read_back({word});
  }
  metric("host_hold_back_to_back_cycles", double(worst));
  expect(worst <= 12, "host held " + std::to_string(worst) + " cycles on back-to-back locks");

  // the host's uncorrectable reads and the March report of each word are
  // merged into one repair
  expect_register(bench, reg::kRepairCount, 6, "REPAIR_COUNT after six words");
  bench.check_counts("after back-to-back locks");
}

// DR-1: the March finds two stuck cells, and the host writes data opposing
// both before the migration. With a free CAM the spare takes the new data,
// and with the CAM full of multi-fault entries the word stays home behind
// its fault-table pair. Either way it reads back equal with OKAY.
void write_during_window(Bench& bench, bool cam_full_of_multi) {
  init(bench);
  int bank = cam_full_of_multi ? 2 : 6;
  if (cam_full_of_multi) {
    allocate(bench, bank, 64, true, 2000);
    expect(cam_full(bench, bank), "CAM not full after 64 multi allocations");
  }
  bench.set_march(true, 16);
  uint64_t repairs = count_register(bench, reg::kRepairCount);
  for (int round = 0; round < 3; ++round) {
    uint32_t word = word_ahead_of_march(bench, bank, 16);
    int      row  = RefModel::row_of(word);
    write_word(bench, word, bench.random());
    bench.drain();
    auto bits = two_bits(bench);
    stick_opposite(bench, word, bits.first);
    stick_opposite(bench, word, bits.second);
    Code72   cells = bench.cells.peek(bank, row);
    uint64_t data  = opposing_data(bench, cells, bits.first, bits.second);

    SramLog log(bench, bank);
    bool    written = false;
    wait_for(bench, [&]() { return written && bench.axi.idle(); }, 8000, "element on the word", [&]() {
      if (!written && log.reads_of_row(row).size() >= 5) {
        write_word(bench, word, data);
        written = true;
      }
    });
    bench.drain();
    bench.ticks(300);
    uint64_t errors = bench.axi.r_errors;
    bench.read_back({word});
    expect(bench.axi.r_errors == errors, "word with a listed pair read back flagged after an opposing write");
    if (cam_full_of_multi) {
      auto table = read_remap_table(bench, bank, bank);
      expect(find_entry(table, word) == nullptr, "word mapped although the CAM was full");
    } else {
      expect_mapped(bench, word, "after the repair window");
    }
  }
  if (!cam_full_of_multi) expect_register(bench, reg::kRepairCount, uint32_t(repairs + 3), "REPAIR_COUNT");
  expect_register(bench, reg::kUnrepairCount, cam_full_of_multi ? 3 : 0, "UNREPAIRED_COUNT");
}

void test_repair_write_during_window(Bench& bench) {
  write_during_window(bench, false);
  write_during_window(bench, true);
}


// ============================================================================
// Repair loop: cancellation
// ============================================================================

// The allocated word that owns an entry.
uint32_t owner_of(Bench& bench, int bank, int index) {
  RemapEntry entry = read_remap_entry(bench, bank, index);
  expect(entry.state == HF_BISR_REMAP_STATE_VALID, "entry " + std::to_string(index) + " not valid");
  return word_index(bank, int(entry.row));
}

// DR-5: the victim's home row holds two stuck cells, so the cancellation
// moves it to the multi region and cancels the next single entry instead.
void test_cancel_home_row_faulty(Bench& bench) {
  init(bench);
  int  bank    = 3;
  auto singles = allocate(bench, bank, 64, false, 100);
  for (uint32_t word : singles) write_word(bench, word, bench.random());
  bench.drain();
  uint32_t victim = owner_of(bench, bank, 0);
  uint32_t next   = owner_of(bench, bank, 1);
  stick(bench, bank, RefModel::row_of(victim), 11, true);
  stick(bench, bank, RefModel::row_of(victim), 50, false);

  // host reads and writes of the next victim meet its copy-back lock
  int64_t   delay = quiet_write_delay(bench, word_index(bank, 4000));
  SramLog   log(bench, bank);
  LockProbe probe(bench, log, next, delay);
  uint32_t  word    = word_index(bank, 1500);
  int64_t   latency = read_found_repair(bench, word, [&]() { probe.step(); }, "multi-fault word");
  metric("repair_latency_cancel_skip_cycles", double(latency));
  metric("host_hold_cancel_cycles", double(probe.worst_hold()));
  expect(probe.locks > 0, "no host access met the cancellation");
  expect(probe.worst_hold() <= 12, "host held " + std::to_string(probe.worst_hold()) +
                                       " cycles on a cancellation");
  expect(latency <= 256, "repair with a skipped victim took " + std::to_string(latency) + " cycles");
  bench.ticks(200);

  RemapEntry first  = read_remap_entry(bench, bank, 0);
  RemapEntry second = read_remap_entry(bench, bank, 1);
  expect(first.state == HF_BISR_REMAP_STATE_VALID && first.row == uint32_t(RefModel::row_of(victim)),
         "victim with a faulty home row lost its entry");
  expect(first.multi, "victim with a faulty home row not moved to the multi region");
  expect(second.state == HF_BISR_REMAP_STATE_VALID && second.row == uint32_t(RefModel::row_of(word)),
         "multi-fault word not in the entry of the next victim");
  auto table = read_remap_table(bench, bank, bank);
  expect(find_entry(table, next) == nullptr, "next victim still mapped");

  // the faulty home row was tested but never given the victim's data
  uint64_t victim_data = bench.model.word(victim).data;
  for (const auto& access : log.of_row(RefModel::row_of(victim))) {
    expect(!access.write || hsiao::decode(access.value).data != victim_data,
           "victim copied back to a home row with two stuck cells");
  }
  uint64_t errors = bench.axi.r_errors;
  bench.read_back(singles);
  bench.read_back({word});
  expect(bench.axi.r_errors == errors, "a word kept or cancelled read flagged");
}

// S-2, model case 4: the victim's spare holds a stuck cell and a soft flip,
// so its copy-back read is uncorrectable. Nothing is written, the mapping
// stays in the multi region, and the next victim is cancelled.
void test_cancel_spare_uncorrectable(Bench& bench) {
  init(bench);
  int  bank    = 5;
  auto singles = allocate(bench, bank, 64, false, 300);
  for (uint32_t word : singles) write_word(bench, word, bench.random());
  bench.drain();
  uint32_t victim = owner_of(bench, bank, 0);
  uint32_t next   = owner_of(bench, bank, 1);
  Code72   spare  = bench.cells.peek(bank, kHomeRows);
  stick(bench, bank, kHomeRows, 20, !spare.bit(20));
  bench.cells.flip(bank, kHomeRows, 45);
  bench.model.note_soft_errors(victim, 1);

  SramLog  log(bench, bank);
  uint32_t word = word_index(bank, 2222);
  int64_t  latency = read_found_repair(bench, word, nullptr, "multi-fault word");
  metric("repair_latency_cancel_spare_ue_cycles", double(latency));
  expect(latency <= 256, "repair past an uncorrectable victim took " + std::to_string(latency) + " cycles");
  bench.ticks(200);

  RemapEntry first = read_remap_entry(bench, bank, 0);
  expect(first.state == HF_BISR_REMAP_STATE_VALID && first.row == uint32_t(RefModel::row_of(victim)),
         "victim with an uncorrectable spare lost its mapping");
  expect(first.multi, "victim with an uncorrectable spare not moved to the multi region");
  for (const auto& access : log.of_row(RefModel::row_of(victim))) {
    expect(!access.write || is_test_pattern(access.value) ||
               hsiao::decode(access.value).klass != EccClass::Uncorrectable,
           "uncorrectable spare word copied to the home row");
  }
  auto table = read_remap_table(bench, bank, bank);
  expect(find_entry(table, next) == nullptr, "next victim still mapped");
  expect_mapped(bench, word, "after the cancellation");

  // the victim stays flagged until a full write, never silently wrong
  uint64_t errors = bench.axi.r_errors;
  bench.read_back({victim});
  expect(bench.axi.r_errors > errors, "victim with an uncorrectable spare read without a flag");
  write_word(bench, victim, bench.random());
  bench.drain();
  bench.read_back(singles);
  bench.read_back({word});
}

// Model case 4 and the corner case of a cancel copy-back racing a burst:
// bursts of writes and reads over the victim's word run while a multi-fault
// word cancels it.
void test_cancel_races_burst(Bench& bench) {
  init(bench);
  int  bank    = 0;
  auto singles = allocate(bench, bank, 64, false, 700);
  uint32_t victim = owner_of(bench, bank, 0);
  bench.axi.pacing = busy_pacing();
  bench.axi.pacing.rready_pct = 100;
  bench.axi.pacing.bready_pct = 100;
  std::set<uint32_t> touched;
  auto bursts = [&]() {
    while (bench.axi.writes_pending() + bench.axi.reads_pending() < 10) {
      uint32_t start = victim - uint32_t(bench.random_below(8));
      uint32_t len   = uint32_t(bench.random_below(16));
      if (bench.random_below(2)) {
        std::vector<uint64_t> data;
        std::vector<uint8_t>  strb;
        for (uint32_t beat = 0; beat <= len; ++beat) {
          data.push_back(bench.random());
          strb.push_back(bench.random_below(3) ? 0xFF : uint8_t(bench.random()));
          touched.insert(start + beat);
        }
        bench.submit(bench.make_write(bench.address_of(start), data, strb, 3, BurstIncr,
                                      uint32_t(bench.random_below(16))));
      } else {
        bench.submit(bench.make_read(bench.address_of(start), len, 3, BurstIncr,
                                     uint32_t(bench.random_below(16))));
      }
    }
  };
  for (int warm = 0; warm < 200; ++warm) {
    bursts();
    bench.tick();
  }
  uint32_t word = word_index(bank, 3333);
  int64_t latency = read_found_repair(bench, word, bursts, "multi-fault word under bursts");
  metric("repair_latency_cancel_burst_cycles", double(latency));
  for (int more = 0; more < 500; ++more) {
    bursts();
    bench.tick();
  }
  bench.drain();
  auto table = read_remap_table(bench, bank, bank);
  expect(find_entry(table, victim) == nullptr, "victim under bursts not cancelled");
  expect_mapped(bench, word, "after the cancellation under bursts");
  bench.read_back(std::vector<uint32_t>(touched.begin(), touched.end()));
  bench.read_back(singles);
  expect(latency <= 256, "cancellation under bursts took " + std::to_string(latency) + " cycles");
}

// ============================================================================
// Repair loop: faults in spares
// ============================================================================

// S-3, model case 5: a soft double error in a spare is flagged on every read,
// and its diagnostic element proves no hard cell, so the word is not re-homed.
void test_soft_ue_no_rehome(Bench& bench) {
  init(bench);
  int  bank  = 4;
  auto words = allocate(bench, bank, 1, false, 900);
  uint32_t word = words[0];
  write_word(bench, word, bench.random());
  bench.drain();
  int spare_row = kHomeRows + 63;
  expect(owner_of(bench, bank, 63) == word, "single allocation not in entry 63");
  bench.cells.flip(bank, spare_row, 7);
  bench.cells.flip(bank, spare_row, 61);
  bench.model.note_soft_errors(word, 2);
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  uint32_t changes = bench.apb_read(reg::kRemapChanges);

  for (int round = 0; round < 10; ++round) {
    uint64_t errors = bench.axi.r_errors;
    read_word(bench, word);
    bench.drain();
    expect(bench.axi.r_errors == errors + 1, "soft double error in a spare not flagged");
    bench.ticks(400);
  }
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  expect_register(bench, reg::kRemapChanges, changes, "REMAP_CHANGES after soft errors");

  // the diagnostic element on the spare proved no cell after an uncorrectable first read
  uint32_t expected = (uint32_t(bank) << HF_BISR_DIAG_LAST_BANK_SHIFT) |
                      (uint32_t(RefModel::row_of(word)) << HF_BISR_DIAG_LAST_ROW_SHIFT) |
                      (3u << HF_BISR_DIAG_LAST_CLASS_SHIFT);
  expect_register(bench, reg::kDiagLast, expected, "DIAG_LAST after the diagnostic element");
  expect_register(bench, reg::kMarchFailCount, 0, "MARCH_FAIL_COUNT after elements without a failing bit");
  expect(owner_of(bench, bank, 63) == word, "word moved off its spare by a soft error");
  RemapEntry pointer = pointers(bench, bank);
  expect(pointer.rc1f == 62 && pointer.rc2f == 0, "pointers moved by a soft error");

  // a full write ends the error
  write_word(bench, word, bench.random());
  bench.drain();
  uint64_t errors = bench.axi.r_errors;
  bench.read_back({word});
  expect(bench.axi.r_errors == errors, "rewritten word still flagged");
}

// Corner case: the spare of a mapped word gains two stuck cells. The
// diagnostic element proves them, and the word is re-homed to a tested spare
// with its data, the old entry retired in the same step.
void test_spare_turns_faulty(Bench& bench) {
  init(bench);
  int  bank  = 7;
  auto words = allocate(bench, bank, 1, true, 1200);
  uint32_t word = words[0];
  uint64_t data = bench.random();
  write_word(bench, word, data);
  bench.drain();
  expect(owner_of(bench, bank, 0) == word, "multi allocation not in entry 0");
  Code72 spare = bench.cells.peek(bank, kHomeRows);
  auto   bits  = two_bits(bench);
  stick(bench, bank, kHomeRows, bits.first, !spare.bit(bits.first));
  stick(bench, bank, kHomeRows, bits.second, !spare.bit(bits.second));

  SramLog log(bench, bank);
  auto    probe = bench.make_read(bench.address_of(word));
  bench.submit(probe);
  bench.drain();
  int64_t found = probe->beat_cycles[0];
  wait_for(bench, [&]() {
    for (const auto& access : log.accesses) {
      if (access.write && access.row > kHomeRows && hsiao::decode(access.value).data == data) return true;
    }
    return false;
  }, 3000, "re-home of the word");
  int64_t rehomed = 0;
  for (const auto& access : log.accesses) {
    if (access.write && access.row > kHomeRows && hsiao::decode(access.value).data == data) {
      rehomed = access.cycle;
      break;
    }
  }
  metric("rehome_latency_cycles", double(rehomed - found));
  bench.ticks(100);
  RemapEntry old_entry = read_remap_entry(bench, bank, 0);
  expect(old_entry.state == HF_BISR_REMAP_STATE_RETIRED, "faulty spare not retired after the re-home");
  expect_mapped(bench, word, "after the re-home");
  uint64_t errors = bench.axi.r_errors;
  bench.read_back({word});
  expect(bench.axi.r_errors == errors, "re-homed word read flagged");
  expect_not_home(bench, word, "after the re-home");
}

// S-5: a table restored under init_hold_i before GO. The sweep then writes
// zeros through the mappings, so the restored rows read zero from their
// spares and their home rows are left alone.
void test_restore_before_init(Bench& bench) {
  bench.assert_reset();
  bench.ticks(5);
  bench.release_reset(true);
  bench.ticks(50);
  std::vector<uint32_t> words;
  std::vector<bool>     multi;
  for (int index = 0; index < 12; ++index) {
    uint32_t word = word_index(index % kBanks, 600 + 37 * index);
    wait_for(bench,
             [&]() { return (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
             20000, "REMAP_ALLOC idle while held");
    bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word, index % 3 == 0));
    bench.model.touch(word);
    words.push_back(word);
    multi.push_back(index % 3 == 0);
  }
  bench.ticks(2000);
  expect((bench.apb_read(reg::kStatus) & 1) == 0, "INIT_DONE while held");
  auto        table = read_remap_table(bench);
  std::string missing;
  for (size_t index = 0; index < words.size(); ++index) {
    if (find_entry(table, words[index]) != nullptr) continue;
    Code72 home = bench.cells.peek(RefModel::bank_of(words[index]), RefModel::row_of(words[index]));
    missing += " bank " + std::to_string(RefModel::bank_of(words[index])) + " row " +
               std::to_string(RefModel::row_of(words[index])) + " (home row " +
               (hsiao::decode(home).klass == EccClass::Uncorrectable ? "uncorrectable)" : "readable)");
  }
  expect(missing.empty(), "restored words without an entry before GO:" + missing);
  for (size_t index = 0; index < words.size(); ++index) {
    const RemapEntry* entry = find_entry(table, words[index]);
    expect(entry->multi == multi[index], "restored word " + std::to_string(index) + " has the wrong class");
  }

  std::vector<Code72> home_before;
  for (uint32_t word : words) home_before.push_back(bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word)));
  SramLog log(bench, -1);
  bench.apb_write(reg::kInitCtrl, 1);
  bench.wait_init_done(8000);
  for (size_t index = 0; index < words.size(); ++index) {
    uint32_t word = words[index];
    for (const auto& access : log.accesses) {
      expect(!(access.write && access.bank == RefModel::bank_of(word) && access.row == RefModel::row_of(word)),
             "sweep wrote the home row of restored word " + std::to_string(index));
    }
    expect(bench.cells.peek(RefModel::bank_of(word), RefModel::row_of(word)) == home_before[index],
           "home row of a restored word changed");
  }
  uint64_t errors = bench.axi.r_errors;
  bench.read_back(words);
  expect(bench.axi.r_errors == errors, "restored words read flagged after the sweep");
  std::vector<uint32_t> sample = distinct_words(bench, 256);
  bench.read_back(sample);
}

// ============================================================================
// Sweep with repairs
// ============================================================================

struct Allocation {
  uint32_t word  = 0;
  bool     multi = false;
};

constexpr int64_t kSweepCycles       = 4200;
constexpr int64_t kSweepRepairCycles = 24;

void place_allocation(Bench& bench, const Allocation& allocation) {
  bench.apb_write(reg::kRemapAlloc, remap_alloc_value(allocation.word, allocation.multi));
  bench.model.touch(allocation.word);
}

// Allocations of distinct rows, count to each bank, one multi-fault in three
// when the class is not drawn
std::vector<Allocation> draw_allocations(Bench& bench, const std::vector<int>& counts,
                                         std::set<uint32_t>& used) {
  std::vector<Allocation> allocations;
  for (int bank = 0; bank < kBanks; ++bank) {
    for (int index = 0; index < counts[size_t(bank)]; ++index) {
      uint32_t word = word_index(bank, int(bench.random_below(kHomeRows)));
      if (!used.insert(word).second) {
        --index;
        continue;
      }
      allocations.push_back({word, index % 3 == 0});
    }
  }
  return allocations;
}

// Polls STATUS from the sweep start, running the step between polls, and
// returns the cycles to the access phase of the first read of INIT_DONE 1.
// A read of 0 at or past the bound fails. The step may raise the bound.
int64_t sweep_length(Bench& bench, int64_t start, const int64_t& bound,
                     const std::function<void()>& step) {
  while (true) {
    uint32_t status  = bench.apb_read(reg::kStatus);
    int64_t  elapsed = bench.cycle - 1 - start;
    if (status & 1) return elapsed;
    expect(elapsed < bound, "STATUS.INIT_DONE reads 0 " + std::to_string(elapsed) +
                                " cycles after the sweep start, bound " + std::to_string(bound));
    expect(elapsed < 100000, "sweep not finished");
    if (step) step();
  }
}

// After the sweep: memory zero, every allocation in a valid entry of its
// class whose spare holds the zero code word, pointers and counts as
// allocated with no retired spare.
void check_sweep_allocations(Bench& bench, const std::vector<Allocation>& allocations,
                             const std::string& where) {
  bench.set_march(false);
  bench.apb_write(reg::kScrubCtrl, 0);
  bench.model.set_scrub(false);
  wait_for(bench, [&]() { return bench.apb_read(reg::kRepairCount) >= allocations.size(); }, 40000,
           where + ": " + std::to_string(allocations.size()) + " completed repairs");
  bench.ticks(200);
  expect_register(bench, reg::kRepairCount, uint32_t(allocations.size()), where + ": REPAIR_COUNT");

  read_whole_memory(bench);
  bench.check_counts(where.c_str());

  auto table = read_remap_table(bench);
  for (const auto& allocation : allocations) {
    int   bank  = RefModel::bank_of(allocation.word);
    int   row   = RefModel::row_of(allocation.word);
    auto* entry = find_entry(table, allocation.word);
    std::string name = where + ": bank " + std::to_string(bank) + " row " + std::to_string(row);
    expect(entry != nullptr, name + " has no valid entry");
    expect(entry->multi == allocation.multi, name + " has the wrong class");
    expect(entry->cancellable == !allocation.multi, name + " has the wrong cancellable flag");
    expect(bench.cells.peek(bank, kHomeRows + entry->index) == hsiao::encode(0),
           name + ": spare of entry " + std::to_string(entry->index) + " not zero");
  }

  for (int bank = 0; bank < kBanks; ++bank) {
    int multis  = 0;
    int singles = 0;
    for (const auto& allocation : allocations) {
      if (RefModel::bank_of(allocation.word) == bank) ++(allocation.multi ? multis : singles);
    }
    std::string name = where + ": bank " + std::to_string(bank);
    std::set<uint32_t> rows;
    int valid = 0;
    for (const auto& entry : table) {
      if (entry.bank != bank) continue;
      expect(entry.state != HF_BISR_REMAP_STATE_RETIRED, name + " entry " + std::to_string(entry.index) + " retired");
      expect(entry.rc2f == multis && entry.rc1f == 63 - singles,
             name + " pointers RC2F " + std::to_string(entry.rc2f) + " RC1F " + std::to_string(entry.rc1f) +
                 ", expected " + std::to_string(multis) + " and " + std::to_string(63 - singles));
      if (entry.state != HF_BISR_REMAP_STATE_VALID) continue;
      ++valid;
      expect(rows.insert(entry.row).second, name + " row " + std::to_string(entry.row) + " in two entries");
      expect(entry.multi ? entry.index < entry.rc2f : entry.index > entry.rc1f,
             name + " entry " + std::to_string(entry.index) + " on the wrong side of its pointer");
    }
    expect(valid == multis + singles, name + " holds " + std::to_string(valid) + " valid entries, expected " +
                                          std::to_string(multis + singles));
    bench.apb_write(reg::kRemapIndex, uint32_t(bank));
    expect_register(bench, reg::kRemapChanges, uint32_t(multis + singles), name + " REMAP_CHANGES");
  }
}

// The held sweep with repairs running in it. Every allocation counts as a
// repair that can run during the sweep, even one that may have ended before
// the start, so the bound is an upper one.
void test_sweep_with_allocations(Bench& bench) {
  std::set<uint32_t> used;
  bench.top->boot_march_en_i = 0;

  // allocations before GO
  bench.assert_reset();
  bench.ticks(5);
  bench.release_reset(true);
  auto before_go = draw_allocations(bench, {2, 2, 0, 20, 0, 2, 2, 0}, used);
  for (const auto& allocation : before_go) {
    wait_for(bench, [&]() { return !alloc_busy(bench); }, 20000, "REMAP_ALLOC idle while held");
    place_allocation(bench, allocation);
  }
  bench.apb_write(reg::kInitCtrl, 1);
  int64_t start  = bench.cycle;
  uint32_t completed = bench.apb_read(reg::kRepairCount);
  expect(completed < before_go.size(), "every repair ended before the sweep started");
  int64_t bound  = kSweepCycles + kSweepRepairCycles * int64_t(before_go.size());
  int64_t length = sweep_length(bench, start, bound, nullptr);
  std::printf("allocations before GO: sweep %lld cycles, %zu repairs (%u completed at the start), bound %lld\n",
              static_cast<long long>(length), before_go.size(), completed, static_cast<long long>(bound));
  metric("sweep_cycles_allocations_before_go", double(length));
  metric("sweep_repairs_allocations_before_go", double(before_go.size()));
  check_sweep_allocations(bench, before_go, "allocations before GO");

  // allocations during the sweep
  used.clear();
  std::vector<int> counts(kBanks, 0);
  for (int index = 0; index < 40; ++index) ++counts[bench.random_below(kBanks)];
  auto during = draw_allocations(bench, counts, used);
  std::shuffle(during.begin(), during.end(), bench.rng);
  for (auto& allocation : during) allocation.multi = bench.random_below(2) != 0;
  bench.assert_reset();
  bench.ticks(5);
  bench.release_reset(true);
  bench.apb_write(reg::kInitCtrl, 1);
  start = bench.cycle;
  bound = kSweepCycles;
  size_t placed = 0;
  length = sweep_length(bench, start, bound, [&]() {
    if (placed == during.size() || alloc_busy(bench)) return;
    place_allocation(bench, during[placed++]);
    bound += kSweepRepairCycles;
  });
  size_t in_sweep = placed;
  std::printf("allocations during the sweep: sweep %lld cycles, %zu repairs, bound %lld\n",
              static_cast<long long>(length), in_sweep, static_cast<long long>(bound));
  metric("sweep_cycles_allocations_during", double(length));
  metric("sweep_repairs_allocations_during", double(in_sweep));
  for (; placed < during.size(); ++placed) {
    wait_for(bench, [&]() { return !alloc_busy(bench); }, 20000, "REMAP_ALLOC idle");
    place_allocation(bench, during[placed]);
  }
  check_sweep_allocations(bench, during, "allocations during the sweep");
}

// ============================================================================
// Repair loop: elements and diagnosis
// ============================================================================

// A host read finds a two-fault word that cannot be repaired. Once its
// element has listed the pair, data opposing both cells reads back with OKAY.
void read_found_unrepaired(Bench& bench, uint32_t word) {
  int bank = RefModel::bank_of(word);
  int row  = RefModel::row_of(word);
  write_word(bench, word, bench.random());
  bench.drain();
  auto bits = two_bits(bench);
  stick_opposite(bench, word, bits.first);
  stick_opposite(bench, word, bits.second);
  uint64_t errors = bench.axi.r_errors;
  read_word(bench, word);
  bench.drain();
  expect(bench.axi.r_errors == errors + 1, "two-fault read not flagged");
  bench.ticks(600);
  uint64_t data = opposing_data(bench, bench.cells.peek(bank, row), bits.first, bits.second);
  write_word(bench, word, data);
  bench.drain();
  errors = bench.axi.r_errors;
  bench.read_back({word});
  expect(bench.axi.r_errors == errors, "unrepaired word with a listed pair read flagged");
  auto table = read_remap_table(bench, bank, bank);
  expect(find_entry(table, word) == nullptr, "word mapped although the CAM was full");
}

// A multi-fault word found by a read with the CAM full and nothing to cancel
// is counted unrepaired, and stays readable through its fault-table pair.
void test_cam_full_unrepaired(Bench& bench) {
  init(bench);
  int bank = 1;
  auto multis = allocate(bench, bank, 64, true, 500);
  expect(cam_full(bench, bank), "CAM not full after 64 multi allocations");
  uint32_t changes = bench.apb_read(reg::kRemapChanges);
  uint32_t word = word_index(bank, 77);
  read_found_unrepaired(bench, word);
  expect_register(bench, reg::kUnrepairCount, 1, "UNREPAIRED_COUNT");
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  expect_register(bench, reg::kRemapChanges, changes, "REMAP_CHANGES after an unrepaired word");
  bench.read_back(multis);
}

// DR-7: an uncorrectable read among a flood of correctable reads of its bank
// still leads to the repair of the word.
void test_ue_in_ce_flood(Bench& bench) {
  init(bench);
  int bank = 3;
  std::vector<uint32_t> single;
  for (int index = 0; index < 24; ++index) {
    uint32_t word = word_index(bank, 3000 + index);
    write_word(bench, word, bench.random());
    single.push_back(word);
  }
  bench.drain();
  for (uint32_t word : single) stick_opposite(bench, word, int(bench.random_below(72)));
  auto flood = [&]() {
    while (bench.axi.reads_pending() < 16) read_word(bench, single[bench.random_below(single.size())]);
  };
  for (int warm = 0; warm < 100; ++warm) {
    flood();
    bench.tick();
  }
  uint32_t word    = word_index(bank, 3500);
  int64_t  latency = read_found_repair(bench, word, flood, "uncorrectable read in a flood", false);
  metric("repair_latency_ce_flood_cycles", double(latency));
  expect(latency <= 256, "repair in a correctable flood took " + std::to_string(latency) + " cycles");
  bench.drain();
  expect_mapped(bench, word, "after the flood");
  bench.read_back(single);
}

// Model case 2: an element finds one stuck cell, so a single-fault repair is
// queued, and before its migration a second cell sticks and the host writes
// data opposing both. The migration must not copy the word raw.
void test_model_single_meets_second(Bench& bench) {
  init(bench);
  bench.set_march(true, 16);
  for (int round = 0; round < 4; ++round) {
    uint32_t word = word_ahead_of_march(bench, round * 2, 12);
    int      bank = RefModel::bank_of(word);
    int      row  = RefModel::row_of(word);
    write_word(bench, word, bench.random());
    bench.drain();
    auto bits = two_bits(bench);
    stick_opposite(bench, word, bits.first);
    SramLog log(bench, bank);
    bool    struck = false;
    wait_for(bench, [&]() { return struck && bench.axi.idle(); }, 8000, "element on the word", [&]() {
      if (!struck && log.reads_of_row(row).size() >= 5) {
        stick(bench, bank, row, bits.second, bench.cells.peek(bank, row).bit(bits.second));
        uint64_t data = opposing_data(bench, bench.cells.peek(bank, row), bits.first, bits.second);
        write_word(bench, word, data);
        struck = true;
      }
    });
    bench.drain();
    bench.ticks(1500);
    bench.read_back({word});
    expect_mapped(bench, word, "a word with two stuck cells");
    for (const auto& access : log.accesses) {
      if (!access.write || access.row < kHomeRows) continue;
      expect(hsiao::decode(access.value).klass != EccClass::Uncorrectable || is_test_pattern(access.value),
             "uncorrectable word copied into spare row " + std::to_string(access.row));
    }
  }
}

// Model case 3: a single-fault repair is queued, the tested spare at RC1F
// gains a stuck cell, and a soft flip makes the word uncorrectable before
// the migration. The word must never read silently wrong.
void test_model_spare_failed_after_test(Bench& bench) {
  init(bench);
  bench.set_march(true, 16);
  for (int round = 0; round < 3; ++round) {
    uint32_t word = word_ahead_of_march(bench, 1 + round * 3, 12);
    int      bank = RefModel::bank_of(word);
    int      row  = RefModel::row_of(word);
    write_word(bench, word, bench.random());
    bench.drain();
    RemapEntry pointer = pointers(bench, bank);
    int spare_row = kHomeRows + pointer.rc1f;
    stick(bench, bank, spare_row, int(bench.random_below(72)), bench.random_below(2) != 0);
    stick_opposite(bench, word, int(bench.random_below(72)));
    SramLog log(bench, bank);
    bool    flipped = false;
    wait_for(bench, [&]() { return flipped && bench.axi.idle(); }, 8000, "element on the word", [&]() {
      if (!flipped && log.reads_of_row(row).size() >= 5) {
        flip(bench, word, int(bench.random_below(72)));
        flipped = true;
      }
    });
    bench.ticks(1500);
    bench.read_back({word});
    write_word(bench, word, bench.random());
    bench.drain();
    bench.read_back({word});
    for (const auto& access : log.accesses) {
      if (!access.write || access.row < kHomeRows) continue;
      expect(hsiao::decode(access.value).klass != EccClass::Uncorrectable || is_test_pattern(access.value),
             "cycle " + std::to_string(access.cycle) + ": uncorrectable word copied into spare row " +
                 std::to_string(access.row) + " of bank " + std::to_string(bank));
    }
  }
}

// Repair latency and host hold seen in random traffic, from the array log.
// A word with two or more faulty cells that ends in a multi-fault entry is
// found at the array read after its first uncorrectable read of its home
// row, or after the fifth read of the first element on it with a failing
// bit, whichever is first. It is served at the migration, the first write
// to its spare that is not part of a spare test, and a word already in its
// spare when it was found is left out. Its bound is that of the interface
// specification, section 8.1, with the multi-fault words of its bank found
// before it and served after its finding counted as a pair and a repair
// each. Elements are told by their first write, the word read two cycles
// earlier with the odd or the even bits inverted.
//
// A read beat passes its bank four cycles before its RVALID. It is offered
// no earlier than its AR handshake, the pass of the beat before it, and the
// R handshake eight beats before it, which frees its place in the R buffer.
// The hold of a first beat is counted from the later of its offer and the
// start of an element on its row, so it is an upper estimate of the hold of
// the interface specification, section 7, whose exact bound the design's
// assertions check.
struct ReadPass {
  uint32_t word      = 0;
  bool     first     = false;
  int64_t  addr      = 0;
  int64_t  valid     = 0;  // RVALID of a first beat
  int64_t  handshake = 0;
};

struct RandomRepairFigures {
  int64_t worst_latency = -1;
  int64_t worst_hold    = 0;
  int     repairs       = 0;
  int     held          = 0;
  int     over_queued_bound = 0;
  std::string worst_word;
  std::vector<std::string> late_words;
};


// A write of the spare test: one of its four patterns, written in their
// order as consecutive writes of the row. A migrated word can hold the
// all-zeros pattern, so a single pattern write alone is no test.
bool spare_test_write(const std::vector<const SramAccess*>& writes, size_t index) {
  const Code72 patterns[] = {{0, 0x00}, {~0ULL, 0xFF}, {0x5555555555555555ULL, 0x55},
                             {0xAAAAAAAAAAAAAAAAULL, 0xAA}};
  for (size_t step = 0; step < 4; ++step) {
    if (index < step || index - step + 4 > writes.size()) continue;
    bool sequence = true;
    for (size_t offset = 0; offset < 4; ++offset) {
      sequence = sequence && writes[index - step + offset]->value == patterns[offset];
    }
    if (sequence) return true;
  }
  return false;
}

RandomRepairFigures random_repair_figures(const SramLog& log, const std::vector<ReadPass>& reads,
                                          const std::map<std::pair<int, int>, int>& multi_spare,
                                          const FaultMap& faults) {
  RandomRepairFigures figures;
  const Code72 odd{0xAAAAAAAAAAAAAAAAULL, 0xAA};
  const Code72 even{0x5555555555555555ULL, 0x55};
  std::map<std::pair<int, int64_t>, const SramAccess*> at;
  for (const auto& access : log.accesses) at[{access.bank, access.cycle}] = &access;
  auto access_at = [&](int bank, int64_t cycle) -> const SramAccess* {
    auto found = at.find({bank, cycle});
    return found == at.end() ? nullptr : found->second;
  };

  // elements, then the finding of each home row
  std::map<std::pair<int, int>, std::vector<int64_t>> element_starts;
  std::map<std::pair<int, int>, int64_t> found_at;
  std::set<std::pair<int, int64_t>>     element_reads;
  auto note_found = [&](int bank, int row, int64_t cycle) {
    auto key = std::make_pair(bank, row);
    if (!found_at.count(key) || cycle < found_at[key]) found_at[key] = cycle;
  };
  for (const auto& access : log.accesses) {
    if (access.write) continue;
    const SramAccess* next = access_at(access.bank, access.cycle + 2);
    if (!next || !next->write || next->row != access.row) continue;
    Code72 with_odd{access.value.data ^ odd.data, uint8_t(access.value.check ^ odd.check)};
    Code72 with_even{access.value.data ^ even.data, uint8_t(access.value.check ^ even.check)};
    if (!(next->value == with_odd || next->value == with_even)) continue;
    element_starts[{access.bank, access.row}].push_back(access.cycle);
    bool failing = false;
    for (int slot = 2; slot <= 8; slot += 2) {
      element_reads.insert({access.bank, access.cycle + slot + 1});
      const SramAccess* written = access_at(access.bank, access.cycle + slot);
      const SramAccess* read    = access_at(access.bank, access.cycle + slot + 1);
      if (written && read && written->row == access.row && read->row == access.row && written->write && !read->write) {
        failing = failing || !(written->value == read->value);
      }
    }
    if (failing && access.row < kHomeRows) note_found(access.bank, access.row, access.cycle + 10);
  }
  for (const auto& access : log.accesses) {
    if (access.write || access.row >= kHomeRows || element_reads.count({access.bank, access.cycle})) continue;
    if (hsiao::decode(access.value).klass == EccClass::Uncorrectable) note_found(access.bank, access.row, access.cycle + 1);
  }

  // migrations, and the repairs of the bank pending ahead of each word
  struct Repair {
    int     bank   = 0;
    int     row    = 0;
    int64_t found  = 0;
    int64_t served = 0;
  };
  std::vector<Repair> repairs;
  for (const auto& item : multi_spare) {
    auto found = found_at.find(item.first);
    if (found == found_at.end() || faults.faulty_cells(item.first.first, item.first.second) < 2) continue;
    std::vector<const SramAccess*> writes;
    for (const auto& access : log.accesses) {
      if (access.write && access.bank == item.first.first && access.row == item.second) writes.push_back(&access);
    }
    for (size_t index = 0; index < writes.size(); ++index) {
      if (spare_test_write(writes, index)) continue;
      if (writes[index]->cycle >= found->second) {
        repairs.push_back({item.first.first, item.first.second, found->second, writes[index]->cycle});
      }
      break;
    }
  }
  for (const auto& repair : repairs) {
    int ahead = 0;
    for (const auto& other : repairs) {
      ahead += other.bank == repair.bank && other.found < repair.found && other.served > repair.found;
    }
    int64_t latency = repair.served - repair.found;
    int64_t bound   = repair_bound::kBase + (repair_bound::kPairCost + repair_bound::kRepairCost) * ahead;
    ++figures.repairs;
    if (latency > figures.worst_latency) {
      figures.worst_latency = latency;
      figures.worst_word    = "bank " + std::to_string(repair.bank) + " row " + std::to_string(repair.row) +
                           " found at " + std::to_string(repair.found) + ", migrated at " +
                           std::to_string(repair.served) + ", " + std::to_string(ahead) +
                           " multi-fault repairs of its bank pending ahead, queued bound " + std::to_string(bound);
    }
    if (latency > bound) {
      ++figures.over_queued_bound;
      figures.late_words.push_back("bank " + std::to_string(repair.bank) + " row " + std::to_string(repair.row) +
                                   " found at " + std::to_string(repair.found) + " served at " +
                                   std::to_string(repair.served) + " (" + std::to_string(latency) +
                                   " cycles) against a bound of " + std::to_string(bound) + " with " +
                                   std::to_string(ahead) + " ahead");
    }
  }

  std::vector<int64_t> passes;
  for (size_t index = 0; index < reads.size(); ++index) {
    const ReadPass& read   = reads[index];
    int64_t         passed = read.first ? read.valid - 4 : read.handshake - 4;
    int64_t         offered = read.first ? read.addr + 1 : 0;
    if (index > 0) offered = std::max(offered, passes[index - 1] + 1);
    if (index >= 8) offered = std::max(offered, reads[index - 8].handshake + 1);
    passes.push_back(passed);
    if (!read.first) continue;
    auto found = element_starts.find({RefModel::bank_of(read.word), RefModel::row_of(read.word)});
    if (found == element_starts.end()) continue;
    for (int64_t start : found->second) {
      if (start > passed || start + 11 < offered) continue;
      ++figures.held;
      figures.worst_hold = std::max(figures.worst_hold, passed - std::max(offered, start));
    }
  }
  return figures;
}

// Random traffic with random hard faults and the March at its fastest: every
// read is the last written value or, where two cells allow, a flagged error.
// Faults of every kind, soft flips between phases, the policy switched to
// UE_ONLY halfway and a few words allocated by software.
void test_repair_random(Bench& bench) {
  init(bench);
  bench.set_march(true, 16);
  SramLog log(bench, -1);
  std::vector<ReadPass> read_passes;
  bench.axi.r_observer = [&](const AxiTxn& txn, int beat, uint64_t, uint32_t) {
    ReadPass read;
    read.word      = RefModel::word_of(RefModel::beat_addresses(txn)[size_t(beat)]);
    read.first     = beat == 0 && RefModel::supported(txn);
    read.addr      = txn.addr_cycle;
    read.valid     = txn.first_valid_cycle;
    read.handshake = bench.cycle;
    read_passes.push_back(read);
  };
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  mix.partial_pct = 30;
  mix.max_beats   = 4;
  mix.wrap_pct    = 10;
  uint32_t start = word_ahead_of_march(bench, 0, 16);
  for (uint32_t index = 0; index < 256; ++index) mix.hot_words.push_back((start + index) % kWords);

  const FaultKind kinds[] = {FaultKind::StuckAt, FaultKind::StuckAt, FaultKind::RiseFail,
                             FaultKind::FallFail, FaultKind::CouplingInv, FaultKind::CouplingIdem,
                             FaultKind::CouplingState};
  for (size_t index = 0; index < mix.hot_words.size(); ++index) {
    uint32_t word = mix.hot_words[index];
    int      bank = RefModel::bank_of(word);
    int      row  = RefModel::row_of(word);
    if (index % 3 == 2) continue;
    int cells = index % 3 == 0 ? 2 : 1;
    for (int cell = 0; cell < cells; ++cell) {
      CellFault fault;
      fault.kind            = kinds[bench.random_below(7)];
      fault.bit             = int(bench.random_below(72));
      fault.value           = bench.random_below(2) != 0;
      fault.aggressor       = fault.bit == 71 ? 70 : fault.bit + 1;
      fault.aggressor_rise  = bench.random_below(2) != 0;
      fault.aggressor_value = bench.random_below(2) != 0;
      bench.cells.inject(bank, row, fault);
    }
    bench.model.note_cells_changed(bank, row);
  }

  for (int phase = 0; phase < 4; ++phase) {
    if (phase == 2) bench.apb_write(reg::kRepairCtrl, HF_BISR_POLICY_UE_ONLY);
    if (phase == 1) {
      for (int index = 0; index < 4; ++index) {
        uint32_t word = mix.hot_words[size_t(3 * index + 2)];
        bench.apb(true, reg::kRemapAlloc, remap_alloc_value(word, index % 2 == 0));
        bench.model.touch(word);
      }
    }
    bench.run_traffic(mix, 700, 16);
    for (int count = 0; count < 8; ++count) {
      uint32_t word = mix.hot_words[bench.random_below(mix.hot_words.size())];
      if (bench.cells.faults().faulty_cells(RefModel::bank_of(word), RefModel::row_of(word)) == 0) {
        flip(bench, word, int(bench.random_below(72)));
      }
    }
  }
  bench.ticks(2000);
  bench.read_back(mix.hot_words);
  uint32_t repairs = bench.apb_read(reg::kRepairCount);
  metric("random_repairs", double(repairs));

  // Every multi-fault word served from a spare must meet its queued bound.
  // The host hold is printed and not gated, because its figure is an upper
  // estimate. A random word with two bad cells may be proven single-fault
  // and is then left out.
  bench.axi.r_observer = nullptr;
  std::map<std::pair<int, int>, int> multi_spare;
  for (const auto& entry : read_remap_table(bench)) {
    if (entry.state == HF_BISR_REMAP_STATE_VALID && entry.multi) {
      multi_spare[{entry.bank, int(entry.row)}] = kHomeRows + entry.index;
    }
  }
  RandomRepairFigures figures = random_repair_figures(log, read_passes, multi_spare, bench.cells.faults());
  metric("random_repair_worst_latency_cycles", double(figures.worst_latency));
  metric("random_repair_over_queued_bound", double(figures.over_queued_bound));
  metric("random_deferred_findings", double(bench.apb_read(reg::kDeferredCount)));
  std::printf("longest repair: %s\n", figures.worst_word.c_str());
  metric("random_repair_multi_fault_words", double(figures.repairs));
  metric("random_host_hold_worst_cycles", double(figures.worst_hold));
  metric("random_host_held_beats", double(figures.held));
  for (const auto& word : figures.late_words) std::printf("past its queued bound: %s\n", word.c_str());
  expect(figures.late_words.empty(), std::to_string(figures.late_words.size()) +
                                         " multi-fault words served past their queued bound");
  expect(repairs > 0, "no repair in random traffic over faulty words");
  bench.check_counts("after random repairs");
}


// DR-5: a single-fault word whose home row gains a second stuck cell right
// after its first element. Either the second element proves the row
// multi-fault and the entry is marked not cancellable, or the row fails the
// victim's home-row test. Either way a cancellation must skip it.
void test_cancel_not_cancellable(Bench& bench) {
  init(bench);
  int  bank    = 6;
  auto singles = allocate(bench, bank, 63, false, 1600);
  bench.set_march(true, 16);
  uint32_t word = word_ahead_of_march(bench, bank, 12);
  int      row  = RefModel::row_of(word);
  write_word(bench, word, bench.random());
  bench.drain();
  auto bits = two_bits(bench);
  stick_opposite(bench, word, bits.first);
  SramLog log(bench, bank);
  bool    struck = false;
  wait_for(bench, [&]() { return struck; }, 8000, "first element on the word", [&]() {
    if (log.reads_of_row(row).size() >= 5) {
      stick(bench, bank, row, bits.second, !bench.cells.peek(bank, row).bit(bits.second));
      struck = true;
    }
  });
  bench.ticks(600);
  bench.set_march(false);
  RemapEntry entry = read_remap_entry(bench, bank, 0);
  expect(entry.state == HF_BISR_REMAP_STATE_VALID && entry.row == uint32_t(row),
         "single-fault word not in entry 0");
  if (!entry.cancellable) bench.model.cover.hit("entry_not_cancellable");
  expect(cam_full(bench, bank), "CAM not full");

  uint32_t next    = owner_of(bench, bank, 1);
  uint32_t multi   = word_index(bank, 3900);
  int64_t  latency = read_found_repair(bench, multi, nullptr, "multi-fault word");
  metric("repair_latency_cancel_not_cancellable_cycles", double(latency));
  bench.ticks(200);
  entry = read_remap_entry(bench, bank, 0);
  expect(entry.state == HF_BISR_REMAP_STATE_VALID && entry.row == uint32_t(row),
         "word with a multi-fault home row was cancelled");
  auto table = read_remap_table(bench, bank, bank);
  expect(find_entry(table, next) == nullptr, "next victim still mapped");
  expect_mapped(bench, multi, "after the cancellation");
  uint64_t errors = bench.axi.r_errors;
  bench.read_back({word});
  expect(bench.axi.r_errors == errors, "word kept in its spare read flagged");
  bench.read_back(singles);
}

// Reset in the middle of a repair: the remap table, the counters and the
// memory come back at their reset values.
void test_reset_mid_repair(Bench& bench) {
  for (int round = 0; round < 3; ++round) {
    init(bench);
    uint32_t word = word_index(round + 2, 1111 + round);
    write_word(bench, word, bench.random());
    bench.drain();
    if (round == 0) {
      auto bits = two_bits(bench);
      stick_opposite(bench, word, bits.first);
      stick_opposite(bench, word, bits.second);
    }
    read_word(bench, word);
    while (bench.axi.reads_pending() > 0) bench.tick();
    bench.ticks(int64_t(bench.random_below(60)));
    bench.assert_reset();
    bench.ticks(1 + int64_t(bench.random_below(4)));
    bench.release_reset();
    bench.wait_init_done(8000);
    expect_register(bench, reg::kRepairCount, 0, "REPAIR_COUNT after reset");
    expect_register(bench, reg::kUnrepairCount, 0, "UNREPAIRED_COUNT after reset");
    for (int bank = 0; bank < kBanks; ++bank) {
      RemapEntry entry = pointers(bench, bank);
      expect(entry.rc2f == 0 && entry.rc1f == 63, "remap pointers not reset in bank " + std::to_string(bank));
      expect(read_remap_entry(bench, bank, 0).state == HF_BISR_REMAP_STATE_FREE &&
                 read_remap_entry(bench, bank, 63).state == HF_BISR_REMAP_STATE_FREE,
             "remap entries not free after reset");
    }
    bench.set_march(false);
    std::vector<uint32_t> sample = distinct_words(bench, 128);
    sample.push_back(word);
    bench.read_back(sample);
  }
}


// A table save is four reads of REMAP_CHANGES around the entries. A quiet
// save reads equal counts and the table as allocated, and a save overlapped
// by a repair reads different counts.
void test_table_save_overlap(Bench& bench) {
  init(bench);
  int  bank  = 5;
  auto words = allocate(bench, bank, 6, false, 2600);
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  uint32_t before = bench.apb_read(reg::kRemapChanges);
  auto     table  = read_remap_table(bench, bank, bank);
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  uint32_t after  = bench.apb_read(reg::kRemapChanges);
  expect(before == after && before == 6, "quiet save read REMAP_CHANGES " + std::to_string(before) +
                                             " and " + std::to_string(after));
  for (uint32_t word : words) expect(find_entry(table, word) != nullptr, "saved table misses a word");

  // a repair lands during the save
  uint32_t word = word_index(bank, 3777);
  write_word(bench, word, bench.random());
  bench.drain();
  auto bits = two_bits(bench);
  stick_opposite(bench, word, bits.first);
  stick_opposite(bench, word, bits.second);
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  before = bench.apb_read(reg::kRemapChanges);
  read_word(bench, word);
  table = read_remap_table(bench, bank, bank);
  bench.drain();
  bench.apb_write(reg::kRemapIndex, uint32_t(bank));
  after = bench.apb_read(reg::kRemapChanges);
  expect(after != before, "save overlapped by a repair read equal REMAP_CHANGES");
  expect_mapped(bench, word, "after the overlapped save");
}


// An allocation for a row that already has a valid entry, of either class,
// is ignored: the entry, the count and the word stay as they were.
void test_remap_alloc_ignored(Bench& bench) {
  init(bench);
  int bank = 2;
  std::vector<uint32_t> accepted;
  std::vector<bool>     multi(kWords, false);
  auto singles = allocate(bench, bank, 2, false, 400);
  auto multis  = allocate(bench, bank, 2, true, 800);
  for (uint32_t word : singles) accepted.push_back(word);
  for (uint32_t word : multis) {
    accepted.push_back(word);
    multi[word] = true;
  }
  for (uint32_t word : accepted) write_word(bench, word, bench.random());
  bench.drain();
  auto table = read_remap_table(bench, bank, bank);
  uint32_t repairs = bench.apb_read(reg::kRepairCount);

  // an allocation for a mapped row, of either class, is ignored
  std::vector<uint32_t> remapped;
  for (bool wanted : {false, true}) {
    for (uint32_t word : accepted) {
      if (multi[word] == wanted) {
        remapped.push_back(word);
        break;
      }
    }
  }
  for (size_t pick = 0; pick < remapped.size(); ++pick) {
    uint32_t   word   = remapped[pick];
    RemapEntry before = *find_entry(table, word);
    bench.apb_write(reg::kRemapIndex, uint32_t(bank));
    uint32_t changes = bench.apb_read(reg::kRemapChanges);
    wait_for(bench,
             [&]() { return (bench.apb_read(reg::kRemapAlloc) & HF_BISR_REMAP_ALLOC_BUSY_MASK) == 0; },
             20000, "REMAP_ALLOC idle");
    bench.apb_write(reg::kRemapAlloc, remap_alloc_value(word, !multi[word]));
    bench.ticks(1000);
    RemapEntry after = read_remap_entry(bench, bank, before.index);
    expect(after.state == before.state && after.row == before.row && after.multi == before.multi &&
               after.cancellable == before.cancellable,
           "entry " + std::to_string(before.index) + " of bank " + std::to_string(bank) +
               " changed by an allocation for its mapped row: multi " + std::to_string(before.multi) +
               "->" + std::to_string(after.multi) + " cancellable " + std::to_string(before.cancellable) +
               "->" + std::to_string(after.cancellable) + " state " + std::to_string(before.state) + "->" +
               std::to_string(after.state));
    bench.apb_write(reg::kRemapIndex, uint32_t(bank));
    expect_register(bench, reg::kRemapChanges, changes, "REMAP_CHANGES after an ignored allocation");
  }
  expect_register(bench, reg::kRepairCount, repairs, "REPAIR_COUNT after ignored allocations");
  bench.read_back(accepted);
}


// ============================================================================
// Repair loop: merged element reports
// ============================================================================

Code72 parity_mask(bool odd) {
  Code72 mask;
  for (int bit = odd ? 1 : 0; bit < hsiao::kCodeBits; bit += 2) mask.set_bit(bit, true);
  return mask;
}

Code72 xor_code(const Code72& left, const Code72& right) {
  Code72 result;
  result.data  = left.data ^ right.data;
  result.check = uint8_t(left.check ^ right.check);
  return result;
}

// Failing bits of one element on a row, from the fault effects of the cell
// model and the slot table of the specification. The cells end as the
// element leaves them.
Code72 element_failures(const FaultMap& faults, int bank, int row, Code72& cells, bool second) {
  Code72 base  = cells;
  Code72 ones  = xor_code(parity_mask(false), parity_mask(true));
  Code72 first = parity_mask(!second);
  Code72 third = parity_mask(second);
  Decoded read = hsiao::decode(base);
  Code72  restore = read.klass == EccClass::Corrected ? hsiao::encode(read.data) : base;
  Code72  failing;
  for (const Code72& value : {xor_code(base, first), xor_code(base, ones), xor_code(base, third), restore}) {
    cells = faults.write_effect(bank, row, cells, value);
    Code72 wrong = xor_code(faults.settle(bank, row, cells), value);
    failing.data |= wrong.data;
    failing.check = uint8_t(failing.check | wrong.check);
  }
  return failing;
}

int popcount72(const Code72& value) {
  return __builtin_popcountll(value.data) + __builtin_popcount(uint32_t(value.check));
}

// Draws neighbour couplings on a row until one fails only element 0 and
// another only element 1, checks that both together still split that way,
// and places them. The failing bits of each element are returned, and
// nothing is placed when the draws find no such split.
struct SplitCouplings {
  bool   placed = false;
  Code72 first;
  Code72 second;
};

SplitCouplings place_split_couplings(Bench& bench, int bank, int row) {
  SplitCouplings result;
  FaultMap trial;
  bool     found[2] = {false, false};
  int      victim[2] = {-1, -1};
  for (int attempt = 0; attempt < 4000 && !(found[0] && found[1]); ++attempt) {
    CellFault fault;
    fault.kind            = bench.random_below(2) ? FaultKind::CouplingIdem : FaultKind::CouplingState;
    fault.bit             = int(bench.random_below(71));
    fault.aggressor       = fault.bit + 1;
    fault.value           = bench.random_below(2) != 0;
    fault.aggressor_rise  = bench.random_below(2) != 0;
    fault.aggressor_value = bench.random_below(2) != 0;
    FaultMap single;
    single.add(bank, row, fault);
    Code72 cells  = single.settle(bank, row, bench.cells.peek(bank, row));
    Code72 first  = element_failures(single, bank, row, cells, false);
    Code72 second = element_failures(single, bank, row, cells, true);
    for (int element = 0; element < 2; ++element) {
      const Code72& own   = element == 0 ? first : second;
      const Code72& other = element == 0 ? second : first;
      if (found[element] || popcount72(own) != 1 || popcount72(other) != 0) continue;
      int other_victim = victim[1 - element];
      if (other_victim >= fault.bit - 1 && other_victim <= fault.bit + 2) continue;
      found[element]  = true;
      victim[element] = fault.bit;
      trial.add(bank, row, fault);
    }
  }
  if (!(found[0] && found[1])) return result;

  // both faults together must still split between the elements
  Code72 cells  = trial.settle(bank, row, bench.cells.peek(bank, row));
  result.first  = element_failures(trial, bank, row, cells, false);
  result.second = element_failures(trial, bank, row, cells, true);
  if (popcount72(result.first) != 1 || popcount72(result.second) != 1 || result.first == result.second) {
    return result;
  }
  for (const auto& fault : *trial.find(bank, row)) bench.cells.inject(bank, row, fault);
  bench.model.note_cells_changed(bank, row);
  result.placed = true;
  return result;
}

// Two faults of one word, each seen by one element only. Under UE_ONLY the
// single-bit report of the first element starts nothing, and the merge of
// both reports makes the word multi-fault: diagnosis lists the pair and the
// word migrates.
void test_repair_merged_reports(Bench& bench) {
  init(bench);
  bench.apb_write(reg::kRepairCtrl, HF_BISR_POLICY_UE_ONLY);
  bench.set_march(true, 16);
  int placed = 0;
  for (int round = 0; round < 3; ++round) {
    uint32_t word = word_ahead_of_march(bench, 2 * round + 1, 24);
    int      bank = RefModel::bank_of(word);
    int      row  = RefModel::row_of(word);
    write_word(bench, word, bench.random());
    bench.drain();
    if (!place_split_couplings(bench, bank, row).placed) continue;
    ++placed;

    SramLog log(bench, bank);
    wait_for(bench, [&]() { return log.reads_of_row(row).size() >= 10; }, 20000, "both elements on the word");
    bench.ticks(400);
    uint32_t last     = bench.apb_read(reg::kDiagLast);
    uint32_t expected = (uint32_t(bank) << HF_BISR_DIAG_LAST_BANK_SHIFT) |
                        (uint32_t(row) << HF_BISR_DIAG_LAST_ROW_SHIFT) |
                        (1u << HF_BISR_DIAG_LAST_COUNT_SHIFT) | (1u << HF_BISR_DIAG_LAST_CLASS_SHIFT);
    expect(last == expected, "DIAG_LAST 0x" + hex64(last).substr(8) + " after the second element, expected 0x" +
                                 hex64(expected).substr(8));
    expect_mapped(bench, word, "word whose two elements found one cell each");
    bench.read_back({word});
  }
  expect(placed >= 2, "couplings split between the elements placed in " + std::to_string(placed) + " words");
  metric("merged_report_words", double(placed));
  expect_register(bench, reg::kMarchFailCount, uint32_t(2 * placed), "MARCH_FAIL_COUNT after merged reports");
  expect_register(bench, reg::kRepairCount, uint32_t(placed), "REPAIR_COUNT after merged reports");
}


// ============================================================================
// Repair loop: fault-table sets that meet
// ============================================================================

// The two lowest set bits of a codeword mask
std::pair<int, int> lowest_two(const Code72& mask) {
  std::vector<int> bits;
  for (int bit = 0; bit < hsiao::kCodeBits && bits.size() < 2; ++bit) {
    if (mask.bit(bit)) bits.push_back(bit);
  }
  expect(bits.size() == 2, "mask with fewer than two bits");
  return {bits[0], bits[1]};
}

// One word of a bank whose pair of hard bits is listed: reads back its last
// data with OKAY, corrected at the pair, and keeps a full write.
void expect_listed(Bench& bench, uint32_t word, int bit_p, int bit_q, const std::string& name) {
  int    bank     = RefModel::bank_of(word);
  int    row      = RefModel::row_of(word);
  Code72 expected = hsiao::encode(bench.model.word(word).data);
  for (int bit : {bit_p, bit_q}) {
    CellFault fault;
    fault.kind  = FaultKind::StuckAt;
    fault.bit   = bit;
    fault.value = !expected.bit(bit);
    bench.cells.inject(bank, row, fault);
  }
  bench.model.note_cells_changed(bank, row);
  Code72 pair;
  pair.set_bit(bit_p, true);
  pair.set_bit(bit_q, true);
  expect(bench.cells.peek(bank, row) == xor_code(expected, pair),
         name + ": cells do not hold the word with exactly its two hard bits wrong");

  for (int round = 0; round < 2; ++round) {
    uint32_t corrected = bench.apb_read(reg::kHostCeCount);
    uint64_t data = bench.model.word(word).data;
    auto     read = bench.make_read(bench.address_of(word));
    bench.submit(read);
    bench.drain();
    expect(read->beat_resp.size() == 1 && read->beat_resp[0] == RespOkay && read->beat_data[0] == data,
           name + ": read not corrected at the listed bits " + std::to_string(bit_p) + " and " +
               std::to_string(bit_q));
    if (round == 0) {
      expect_register(bench, reg::kHostCeCount, corrected + 1, "HOST_CE_COUNT after a read of " + name);
    }
    write_word(bench, word, bench.random());
    bench.drain();
  }
}

// An element engine's fault-table write and a diagnosis set for the same
// bank in one cycle. Word A carries two couplings that each element sees
// alone, so diagnosis lists A four cycles after it takes the report of A's
// element 1. Word B of the same bank has two stuck cells, and it is read
// while A's element 1 runs, so that its diagnostic pair follows that
// element and its element 0 lists B in its close cycle. That close comes a
// few cycles after A's set, so a burst of uncorrectable reads in the other
// banks holds A's report at the intake, behind the uncorrectable events, and
// the burst is moved one cycle a trial, one bank a trial, until the two
// meet. Every spare fails its test, so both words stay unrepaired in their
// home rows and must stay listed. More trials would hold 16 unrepaired
// words, past which diagnosis starts to replace their entries.
constexpr int64_t kCollisionInterval = 64;
constexpr int64_t kCollisionReadB    = -8;  // from the start of A's element 1
constexpr int64_t kCollisionBurst    = 3;   // first burst offset, the same way
constexpr int     kCollisionBeats    = 6;
constexpr int     kCollisionTrials   = kBanks;

void test_fault_set_collision(Bench& bench) {
  bench.power_up();
  for (int bank = 0; bank < kBanks; ++bank) {
    for (int row = kHomeRows; row < kPhysRows; ++row) {
      stick(bench, bank, row, (bank + row) % hsiao::kCodeBits, (row & 1) != 0);
    }
  }
  bench.wait_init_done(8000);
  bench.set_march(false);
  bench.apb_write(reg::kScrubCtrl, 0);
  bench.model.set_scrub(false);
  bench.apb_write(reg::kRepairCtrl, HF_BISR_POLICY_UE_ONLY);
  bench.apb_write(reg::kIrqEnable, HF_BISR_IRQ_MARCH_FAIL);
  bench.ticks(4000);
  for (int bank = 0; bank < kBanks; ++bank) {
    for (const auto& entry : read_cam_table(bench, bank)) {
      expect(entry.state == HF_BISR_REMAP_STATE_RETIRED,
             "spare " + std::to_string(entry.index) + " of bank " + std::to_string(bank) + " not retired");
    }
  }
  bench.set_march(true, kCollisionInterval);

  int                   trials     = 0;
  int                   collisions = 0;
  int                   unrepaired = 0;
  std::vector<uint32_t> written;
  for (int trial = 0; trial < kCollisionTrials && collisions == 0; ++trial) {
    int      bank   = trial;
    ++trials;
    uint32_t word_a = word_ahead_of_march(bench, bank, 4);
    uint32_t word_b = (word_a + 8 * 2048) % kWords;
    int      row_a  = RefModel::row_of(word_a);
    int      row_b  = RefModel::row_of(word_b);

    // words of the burst, one in each following bank, flagged uncorrectable
    // by a first read and its pair, so that the burst asks for no pair
    int      row_burst   = (row_a + 1000) % kHomeRows;
    if (row_burst % 64 == 63) ++row_burst;
    uint32_t burst_start = word_index(bank, row_burst) + 1;
    std::vector<uint32_t> burst;
    for (int beat = 0; beat < kCollisionBeats; ++beat) burst.push_back(burst_start + uint32_t(beat));
    for (uint32_t word : burst) write_word(bench, word, bench.random());
    write_word(bench, word_a, bench.random());
    write_word(bench, word_b, bench.random());
    bench.drain();
    written.insert(written.end(), burst.begin(), burst.end());
    written.push_back(word_a);
    written.push_back(word_b);
    for (uint32_t word : burst) {
      for (int bit : {3, 40}) {
        bench.cells.flip(RefModel::bank_of(word), RefModel::row_of(word), bit);
        bench.model.note_flip(RefModel::bank_of(word), RefModel::row_of(word), bit);
      }
    }
    bench.submit(bench.make_read(bench.address_of(burst_start), uint32_t(kCollisionBeats - 1)));
    bench.drain();

    SramLog log(bench, bank);
    SplitCouplings split = place_split_couplings(bench, bank, row_a);
    expect(split.placed, "no couplings split between the elements on word A of trial " + std::to_string(trial));
    auto pair_a = lowest_two(xor_code(split.first, split.second));
    auto pair_b = two_bits(bench);
    for (int bit : {pair_b.first, pair_b.second}) {
      stick(bench, bank, row_b, bit, !bench.cells.peek(bank, row_b).bit(bit));
    }

    // element 0 of A reports one bit, which raises MARCH_FAIL
    bench.apb_write(reg::kIrqStatus, HF_BISR_IRQ_MARCH_FAIL);
    wait_for(bench, [&]() { return !log.reads_of_row(row_a).empty(); }, 4 * kWords, "element 0 on word A");
    int64_t start_e0 = log.reads_of_row(row_a)[0].cycle;
    wait_for(bench, [&]() { return bench.top->irq_o != 0; }, 200, "MARCH_FAIL for element 0 of word A");
    bench.apb_write(reg::kIrqStatus, HF_BISR_IRQ_MARCH_FAIL);
    expect(log.reads_of_row(row_a).size() == 5, "element 1 of word A started early");

    // B and the burst, from the start of A's element 1 one interval later
    int64_t start_a = start_e0 + kCollisionInterval;
    int64_t burst_offset = kCollisionBurst + trial;
    std::vector<std::pair<int64_t, TxnPtr>> reads = {
        {start_a + kCollisionReadB, bench.make_read(bench.address_of(word_b))},
        {start_a + burst_offset,
         bench.make_read(bench.address_of(burst_start), uint32_t(kCollisionBeats - 1), 3, BurstIncr, 1)}};
    std::sort(reads.begin(), reads.end(),
              [](const auto& left, const auto& right) { return left.first < right.first; });
    for (auto& [cycle, txn] : reads) {
      expect(bench.cycle < cycle, "trial " + std::to_string(trial) + " started too late");
      while (bench.cycle < cycle) bench.tick();
      bench.submit(txn);
    }

    // A's report raises MARCH_FAIL again, and B's pair reads the row ten times
    int64_t raised = -1;
    wait_for(bench, [&]() { return raised >= 0 && log.reads_of_row(row_b).size() >= 11; }, 2000,
             "report of word A and the pair on word B", [&]() {
               if (raised < 0 && bench.top->irq_o) raised = bench.cycle;
             });
    bench.drain();
    auto reads_a = log.reads_of_row(row_a);
    auto reads_b = log.reads_of_row(row_b);
    expect(reads_a.size() == 10 && reads_a[5].cycle == start_a,
           "element 1 of word A did not start one interval after element 0");
    expect(reads_b[1].cycle > reads_a[9].cycle, "the pair on word B started before element 1 of word A closed");

    // Element 0 of B closes two cycles after its fifth read (slot 11). The
    // MARCH_FAIL bit of A's report reaches irq_o in the cycle of A's set,
    // which was checked once against the cover property of the collision.
    int64_t close_b = reads_b[5].cycle + 2;
    int64_t set_a   = raised;
    metric("collision_trial_" + std::to_string(trial) + "_set_to_close", double(close_b - set_a));
    if (close_b == set_a) ++collisions;

    bench.ticks(600);
    unrepaired += 2;
    expect_register(bench, reg::kUnrepairCount, uint32_t(unrepaired), "UNREPAIRED_COUNT");
    expect_listed(bench, word_a, pair_a.first, pair_a.second, "word A of trial " + std::to_string(trial));
    expect_listed(bench, word_b, pair_b.first, pair_b.second, "word B of trial " + std::to_string(trial));
  }
  metric("collision_trials", double(trials));
  expect(collisions > 0, "no element close met a diagnosis set in " + std::to_string(trials) + " trials");
  bench.read_back(written);
}

// Free spares away from the pointers are retested at most once per 1,024
// cycles in each bank, so the tests never crowd out the host.
void test_spare_retest_pacing(Bench& bench) {
  init(bench);
  SramLog log(bench, -1);
  TrafficMix mix;
  mix.max_beats = 4;
  bench.run_traffic(mix, 1500, 16);
  bench.ticks(std::max<int64_t>(0, 12000 - (bench.cycle - bench.release_cycle)));

  std::map<int, int64_t> last_write;  // bank * kPhysRows + row
  std::vector<std::vector<int64_t>> starts(kBanks);
  for (const auto& access : log.accesses) {
    if (!access.write || access.row < kHomeRows) continue;
    int     key      = access.bank * kPhysRows + access.row;
    bool    new_test = last_write.count(key) == 0 || access.cycle - last_write[key] > 20;
    bool    at_pointer = access.row == kHomeRows || access.row == kPhysRows - 1;
    last_write[key] = access.cycle;
    if (new_test && !at_pointer && access.value == Code72{}) starts[size_t(access.bank)].push_back(access.cycle);
  }
  int64_t closest = 1 << 30;
  int     tests   = 0;
  for (int bank = 0; bank < kBanks; ++bank) {
    auto& list = starts[size_t(bank)];
    tests += int(list.size());
    for (size_t index = 1; index < list.size(); ++index) {
      closest = std::min(closest, list[index] - list[index - 1]);
      expect(list[index] - list[index - 1] >= 1024,
             "bank " + std::to_string(bank) + " retested spares " +
                 std::to_string(list[index] - list[index - 1]) + " cycles apart at cycle " +
                 std::to_string(list[index]));
    }
  }
  metric("spare_retests", double(tests));
  if (closest < (1 << 30)) metric("spare_retest_spacing_min_cycles", double(closest));
}


// Detect-only mode flags every corrected host read, while the March and the
// repairs keep correcting: a two-fault word migrates with its data and then
// reads clean with OKAY.
void test_repair_detect_only(Bench& bench) {
  init(bench);
  bench.set_march(true, 16);
  bench.set_detect_only(true);
  for (int round = 0; round < 3; ++round) {
    uint32_t word    = word_ahead_of_march(bench, 3 * round % kBanks, 24);
    int64_t  latency = march_found_repair(bench, word, nullptr, "detect-only round " + std::to_string(round));
    expect(latency <= 256, "repair in detect-only mode took " + std::to_string(latency) + " cycles");
    expect_mapped(bench, word, "after a repair in detect-only mode");
    uint64_t errors = bench.axi.r_errors;
    bench.read_back({word});
    expect(bench.axi.r_errors == errors, "repaired word read flagged in detect-only mode");
  }
  bench.set_detect_only(false);
  bench.check_counts("after repairs in detect-only mode");
}

}  // namespace

// ============================================================================
// Test table
// ============================================================================

const std::vector<TestCase>& test_list() {
  static const std::vector<TestCase> tests = {
      {"reset_init",        200000,  test_reset_init},
      {"init_hold",         100000,  test_init_hold},
      {"reset_mid_init",    200000,  test_reset_mid_init},
      {"reset_mid_traffic", 400000,  test_reset_mid_traffic},
      {"registers",         100000,  test_registers},
      {"init_ctrl",         100000,  test_init_ctrl},
      {"random_traffic",    1500000, test_random_traffic},
      {"id_order",          600000,  test_id_order},
      {"partial_race",      600000,  test_partial_race},
      {"narrow",            400000,  test_narrow},
      {"ue_read",           100000,  test_ue_read},
      {"ue_partial_write",  100000,  test_ue_partial_write},
      {"unsupported",       200000,  test_unsupported},
      {"lock_early_last",   300000,  test_lock_early_last},
      {"narrow_merge",      100000,  test_narrow_merge},
      {"backdoor",          100000,  test_backdoor},
      {"zero_strobe",       100000,  test_zero_strobe},
      {"address_edges",     100000,  test_address_edges},
      {"detect_only",       100000,  test_detect_only},
      {"corrected_reads",   100000,  test_corrected_reads},
      {"counter_clear",     100000,  test_counter_clear},
      {"fault_random",      600000,  test_fault_random},
      {"limits",            100000,  test_limits},
      {"latency",           100000,  test_latency},
      {"bank_share",        100000,  test_bank_share},
      {"throughput_read",   100000,  test_throughput_read},
      {"throughput_write",  100000,  test_throughput_write},
      {"throughput_mixed",  100000,  test_throughput_mixed},
      {"repair_latency",             200000, test_repair_latency},
      {"repair_read_found_pair",     100000, test_repair_read_found_pair},
      {"repair_latency_contention",  300000, test_repair_latency_contention},
      {"march_host_write_locked",    100000, test_march_host_write_locked},
      {"lock_hold_back_to_back",     100000, test_lock_hold_back_to_back},
      {"repair_write_during_window", 200000, test_repair_write_during_window},
      {"cam_full_unrepaired",        100000, test_cam_full_unrepaired},
      {"cancel_home_row_faulty",     100000, test_cancel_home_row_faulty},
      {"cancel_spare_uncorrectable", 100000, test_cancel_spare_uncorrectable},
      {"cancel_races_burst",         100000, test_cancel_races_burst},
      {"soft_ue_no_rehome",          100000, test_soft_ue_no_rehome},
      {"spare_turns_faulty",         100000, test_spare_turns_faulty},
      {"restore_before_init",        100000, test_restore_before_init},
      {"sweep_with_allocations",     400000, test_sweep_with_allocations},
      {"ue_in_ce_flood",             100000, test_ue_in_ce_flood},
      {"model_single_meets_second",  100000, test_model_single_meets_second},
      {"model_spare_failed_after_test", 100000, test_model_spare_failed_after_test},
      {"repair_random",              300000, test_repair_random},
      {"cancel_not_cancellable",     100000, test_cancel_not_cancellable},
      {"reset_mid_repair",           100000, test_reset_mid_repair},
      {"table_save_overlap",         100000, test_table_save_overlap},
      {"remap_alloc_ignored",        100000, test_remap_alloc_ignored},
      {"repair_merged_reports",      100000, test_repair_merged_reports},
      {"fault_set_collision",        400000, test_fault_set_collision},
      {"spare_retest_pacing",        100000, test_spare_retest_pacing},
      {"repair_detect_only",         100000, test_repair_detect_only},
  };
  return tests;
}
