// ----------------------------------------------------------------------------
// tests.cpp : directed and random top-level tests
// ----------------------------------------------------------------------------

#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <set>
#include <stdexcept>
#include <string>

#include "bench.h"

namespace {

// ============================================================================
// Common steps
// ============================================================================

[[noreturn]] void fail(const std::string& reason) { throw std::runtime_error(reason); }

void expect(bool condition, const std::string& reason) {
  if (!condition) fail(reason);
}

void metric(const std::string& name, double value) {
  std::printf("METRIC %s %.4g\n", name.c_str(), value);
}

uint32_t word_index(int bank, int row) { return uint32_t(row) * kBanks + uint32_t(bank); }

void init(Bench& bench) {
  bench.power_up();
  bench.wait_init_done(8000);
}

void write_word(Bench& bench, uint32_t word, uint64_t data, uint8_t strb = 0xFF) {
  bench.submit(bench.make_write(bench.address_of(word), {data}, {strb}));
}

void read_word(Bench& bench, uint32_t word) {
  bench.submit(bench.make_read(bench.address_of(word)));
}

// Pin a cell to the opposite of its stored value, so that it reads wrong now.
void stick_opposite(Bench& bench, uint32_t word, int bit) {
  int    bank  = RefModel::bank_of(word);
  int    row   = RefModel::row_of(word);
  bool   value = !bench.cells.peek(bank, row).bit(bit);
  CellFault fault;
  fault.kind  = FaultKind::StuckAt;
  fault.bit   = bit;
  fault.value = value;
  bench.cells.inject(bank, row, fault);
  bench.model.note_cells_changed(bank, row);
}

void flip(Bench& bench, uint32_t word, int bit) {
  int bank = RefModel::bank_of(word);
  int row  = RefModel::row_of(word);
  bench.cells.flip(bank, row, bit);
  bench.model.note_flip(bank, row, bit);
}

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

void expect_register(Bench& bench, uint32_t address, uint32_t value, const std::string& name) {
  auto result = bench.apb(false, address);
  expect(!result.slverr, name + " read gave PSLVERR");
  expect(result.waits == 0, name + " read had wait states");
  expect(result.data == value,
         name + " read 0x" + hex64(result.data).substr(8) + " expected 0x" + hex64(value).substr(8));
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
}

void test_init_hold(Bench& bench) {
  bench.assert_reset();
  bench.ticks(5);
  uint64_t writes_before = bench.cells.total_writes();
  bench.release_reset(true);
  read_word(bench, uint32_t(bench.random_below(kWords)));

  // strap is sampled at release only
  bench.ticks(100);
  bench.top->init_hold_i = 0;
  for (int poll = 0; poll < 3000; ++poll) {
    expect((bench.apb_read(reg::kStatus) & 1) == 0, "INIT_DONE set while the sweep was held");
    expect(bench.axi.first_ready_cycle < 0, "AXI ready while the sweep was held");
  }
  expect(bench.cells.total_writes() == writes_before, "SRAM written while the sweep was held");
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
      bench.ticks(1 + int64_t(bench.random_below(2)));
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

void test_registers(Bench& bench) {
  init(bench);

  expect_register(bench, reg::kId, reg::kIdValue, "ID");
  expect_register(bench, reg::kVersion, reg::kVersionValue, "VERSION");
  expect_register(bench, reg::kEccCtrl, 0, "ECC_CTRL");
  expect_register(bench, reg::kStatus, 1, "STATUS");
  expect_register(bench, reg::kHostCeCount, 0, "HOST_CE_COUNT");
  expect_register(bench, reg::kHostUeCount, 0, "HOST_UE_COUNT");
  expect_register(bench, reg::kInitCtrl, 0, "INIT_CTRL");

  check_read_write_bit(bench, reg::kEccCtrl, "ECC_CTRL");

  // read-only registers ignore writes
  bench.apb_write(reg::kId, 0);
  bench.apb_write(reg::kVersion, 0);
  bench.apb_write(reg::kStatus, 0);
  expect_register(bench, reg::kId, reg::kIdValue, "ID after write");
  expect_register(bench, reg::kVersion, reg::kVersionValue, "VERSION after write");
  expect_register(bench, reg::kStatus, 1, "STATUS after write");

  // unmapped addresses
  const uint32_t unmapped[] = {0x01C, 0x020, 0x040, 0x100, 0x400, 0x800, 0xFFC,
                               0x001, 0x002, 0x003, 0x00A, 0x013, 0x019};
  for (uint32_t address : unmapped) {
    auto read = bench.apb(false, address);
    expect(read.slverr, "no PSLVERR on read of 0x" + hex64(address).substr(13));
    expect(read.data == 0, "PRDATA not zero on unmapped read of 0x" + hex64(address).substr(13));
    auto write = bench.apb(true, address, 0xFFFFFFFF, 0xF);
    expect(write.slverr, "no PSLVERR on write of 0x" + hex64(address).substr(13));
  }
  expect_register(bench, reg::kEccCtrl, 0, "ECC_CTRL after unmapped writes");
  expect_register(bench, reg::kInitCtrl, 0, "INIT_CTRL after unmapped writes");

  // registers under AXI traffic
  bench.axi.pacing = busy_pacing();
  TrafficMix mix;
  for (int burst = 0; burst < 40; ++burst) bench.submit(bench.random_txn(mix));
  for (int access = 0; access < 100; ++access) {
    expect_register(bench, reg::kId, reg::kIdValue, "ID under traffic");
  }
  bench.drain();
  expect(bench.top->irq_o == 0, "irq_o high");
  expect(bench.apb_port.max_seen_waits == 0, "APB wait states seen");
}

// GO is an ordinary read-write bit, and without the hold strap it starts nothing.
void test_init_ctrl(Bench& bench) {
  init(bench);
  std::vector<uint32_t> words = distinct_words(bench, 32);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();
  uint64_t writes = bench.cells.total_writes();

  bench.apb_write(reg::kInitCtrl, 1);
  expect_register(bench, reg::kInitCtrl, 1, "INIT_CTRL after GO");
  bench.ticks(5000);
  expect(bench.cells.total_writes() == writes, "INIT_CTRL.GO restarted the sweep");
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
  mix.long_pct      = 5;
  mix.narrow_pct    = 10;
  mix.wrap_pct      = 10;
  mix.unaligned_pct = 5;
  mix.partial_pct   = 20;
  mix.lock_pct      = 5;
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
  bench.axi.pacing              = AxiPacing{};
  bench.axi.pacing.rready_pct   = 15;
  bench.axi.pacing.bready_pct   = 15;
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
  metric("random_traffic_cycles", double(bench.cycle));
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
    uint32_t writes = bench.cells.row_writes(RefModel::bank_of(word), RefModel::row_of(word));
    read_word(bench, word);
    bench.submit(bench.make_read(bench.address_of(word >= 2 ? word - 2 : word), 4));
    bench.drain();
    expect(bench.cells.row_writes(RefModel::bank_of(word), RefModel::row_of(word)) == writes,
           "uncorrectable word was written by a read");
  }
  expect(bench.axi.r_errors >= 2 * words.size(), "uncorrectable reads not all flagged");
  bench.check_counts("after uncorrectable reads");
}

void test_ue_partial_write(Bench& bench) {
  init(bench);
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
    Code72   before = bench.cells.peek(bank, row);
    uint32_t writes = bench.cells.row_writes(bank, row);

    // full beat, partial beat on the bad word, partial beat on a clean word
    std::vector<uint64_t> data = {bench.random(), bench.random(), bench.random()};
    std::vector<uint8_t>  strb = {0xFF, uint8_t(0x0F ^ bench.random_below(2)), 0x3C};
    auto txn = bench.make_write(bench.address_of(word - 1), data, strb);
    bench.submit(txn);
    bench.drain();
    expect(bench.axi.b_errors > 0, "no SLVERR for a partial write to an uncorrectable word");
    expect(bench.cells.peek(bank, row) == before && bench.cells.row_writes(bank, row) == writes,
           "uncorrectable word changed by a refused partial write");
    bench.read_back({word - 1, word, word + 1});
    bench.axi.b_errors = 0;
  }
  bench.check_counts("after partial writes to uncorrectable words");
}

void test_unsupported(Bench& bench) {
  init(bench);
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
      uint64_t reads  = bench.cells.total_reads();
      uint64_t writes = bench.cells.total_writes();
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
      expect(bench.cells.total_reads() == reads && bench.cells.total_writes() == writes,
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
  init(bench);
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
  init(bench);
  std::vector<uint32_t> words = distinct_words(bench, 24);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();

  // words 0..7 stuck bit, 8..15 soft flip, 16..23 clean
  for (size_t index = 0; index < 16; ++index) {
    int bit = int(bench.random_below(72));
    if (index < 8) stick_opposite(bench, words[index], bit);
    else flip(bench, words[index], bit);
  }

  for (int pass = 0; pass < 2; ++pass) {
    bool detect = pass == 0;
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

    // partial writes to faulty and clean words, then read back
    for (size_t index = 0; index < words.size(); index += 3) {
      write_word(bench, words[index], bench.random(), uint8_t(1u << bench.random_below(8)));
    }
    bench.drain();
    bench.read_back(words);
    bench.check_counts(detect ? "partial writes in detect-only" : "partial writes");

    // full writes clear soft flips in either mode
    write_word(bench, words[8 + pass], bench.random());
    bench.drain();
    bench.read_back(words);
  }
  expect(bench.axi.b_errors > 0, "no partial write refused in detect-only mode");
  bench.check_counts("after detect-only test");

  // mode changes under reads of faulty words and writes of clean ones
  bench.axi.pacing = busy_pacing();
  TrafficMix reads;
  reads.write_pct = 0;
  reads.hot_words = words;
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
    bench.read_back(words);
  }
}

void test_corrected_reads(Bench& bench) {
  init(bench);
  std::vector<uint32_t> words = distinct_words(bench, 64);
  for (uint32_t word : words) write_word(bench, word, bench.random());
  bench.drain();

  for (size_t index = 0; index < words.size(); ++index) {
    int bit = int(bench.random_below(72));
    if (index < 32) stick_opposite(bench, words[index], bit);
    else flip(bench, words[index], bit);
  }
  for (int pass = 0; pass < 3; ++pass) bench.read_back(words);
  expect(bench.model.expected_ce == 3 * words.size(),
         "model expected " + std::to_string(bench.model.expected_ce) + " corrections");
  bench.check_counts("after corrected reads");

  // corrected RMW reads count too
  for (uint32_t word : words) write_word(bench, word, bench.random(), 0x81);
  bench.drain();
  bench.read_back(words);
  bench.check_counts("after partial writes to corrected words");

  // counters clear on any write
  bench.apb_write(reg::kHostCeCount, 0x1234, 0x0);
  bench.model.expected_ce = 0;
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
  bench.model.expected_ue = 0;
  bench.check_counts("after clearing HOST_UE_COUNT");
}

// A clearing write races corrected reads. Only beats whose count may fall in
// the cycle of the clear are free to be counted or lost.
void test_counter_clear(Bench& bench) {
  init(bench);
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
  init(bench);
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
    uint32_t len = index % 2 ? 7 : 0;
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

void measure_throughput(Bench& bench, int write_pct, const char* name) {
  init(bench);
  bench.axi.pacing = AxiPacing{};
  TrafficMix mix;
  mix.max_beats = 1;

  TrafficMix reads = mix;
  TrafficMix writes = mix;
  reads.write_pct  = 0;
  writes.write_pct = 100;
  auto keep_busy = [&]() {
    while (write_pct < 100 && bench.axi.reads_pending() < 24) bench.submit(bench.random_txn(reads));
    while (write_pct > 0 && bench.axi.writes_pending() < 24) bench.submit(bench.random_txn(writes));
  };

  for (int64_t warm = 0; warm < 500; ++warm) {
    keep_busy();
    bench.tick();
  }
  uint64_t read_beats  = bench.axi.r_beats;
  uint64_t write_beats = bench.axi.w_beats;
  const int64_t window = 20000;
  for (int64_t step = 0; step < window; ++step) {
    keep_busy();
    bench.tick();
  }
  double read_rate  = double(bench.axi.r_beats - read_beats) / double(window);
  double write_rate = double(bench.axi.w_beats - write_beats) / double(window);
  bench.drain();

  std::string prefix = std::string("throughput_") + name;
  if (write_pct < 100) metric(prefix + "_read_beats_per_cycle", read_rate);
  if (write_pct > 0) metric(prefix + "_write_beats_per_cycle", write_rate);
  if (write_pct > 0 && write_pct < 100) metric(prefix + "_total_beats_per_cycle", read_rate + write_rate);
  if (write_pct < 100) expect(read_rate >= 0.9, prefix + " read rate " + std::to_string(read_rate));
  if (write_pct > 0) expect(write_rate >= 0.9, prefix + " write rate " + std::to_string(write_rate));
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
  auto keep_busy = [&]() {
    while (bench.axi.reads_pending() < 24) bench.submit(bench.random_txn(reads));
    while (bench.axi.writes_pending() < 24) bench.submit(bench.random_txn(writes));
  };
  for (int warm = 0; warm < 300; ++warm) {
    keep_busy();
    bench.tick();
  }
  uint64_t read_beats  = bench.axi.r_beats;
  uint64_t write_beats = bench.axi.w_beats;
  const int64_t window = 10000;
  for (int64_t step = 0; step < window; ++step) {
    keep_busy();
    bench.tick();
  }
  double read_rate  = double(bench.axi.r_beats - read_beats) / double(window);
  double write_rate = double(bench.axi.w_beats - write_beats) / double(window);
  bench.drain();
  metric("one_bank_read_beats_per_cycle", read_rate);
  metric("one_bank_write_beats_per_cycle", write_rate);
  expect(read_rate >= 0.4 && write_rate >= 0.4,
         "one bank shared unevenly: reads " + std::to_string(read_rate) + " writes " +
             std::to_string(write_rate));
}

void test_throughput_read(Bench& bench) { measure_throughput(bench, 0, "read"); }
void test_throughput_write(Bench& bench) { measure_throughput(bench, 100, "write"); }
void test_throughput_mixed(Bench& bench) { measure_throughput(bench, 50, "mixed"); }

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
  };
  return tests;
}
