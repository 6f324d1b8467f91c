// ----------------------------------------------------------------------------
// tb_main.cpp : bench clocking, reset, traffic and test runner
// ----------------------------------------------------------------------------

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <set>
#include <stdexcept>
#include <string>

#include "bench.h"
#include "tests.h"
#include "tests_campaign.h"
#include "tests_cover.h"
#include "tests_events.h"
#include "tests_march.h"
#include "tests_repair.h"
#include "tests_scrub.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// ============================================================================
// Construction
// ============================================================================

Bench::Bench(int argc, char** argv, uint64_t seed_value)
    : context(new VerilatedContext),
      rng(seed_value * 0x9E3779B97F4A7C15ULL + 1),
      model(cells),
      axi(model, rng),
      apb_port(rng),
      seed(seed_value) {
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);
  apb_port.cover = &model.cover;
  top.reset(new Vhf_bisr{context.get()});
  g_cells = &cells;
  cells.randomize(seed_value);

  // reset starts released, so that asserting it is an edge
  top->clk_i           = 0;
  top->rst_ni          = 1;
  top->boot_march_en_i = 0;
  top->init_hold_i     = 0;
  axi.drive(*top);
  apb_port.drive(*top);
  top->eval();
}

// Coverage is written whether the test passed or failed, to the file named
// by +verilator+coverage+file+ (coverage.dat by default).
Bench::~Bench() {
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  g_cells = nullptr;
}

// ============================================================================
// Clocking
// ============================================================================

void Bench::tick() {
  axi.drive(*top);
  apb_port.drive(*top);
  if (in_reset) {
    top->axi_awvalid_i = 0;
    top->axi_wvalid_i  = 0;
    top->axi_arvalid_i = 0;
    top->apb_psel_i    = 0;
    top->apb_penable_i = 0;
  }

  top->clk_i = 0;
  context->timeInc(1);
  top->eval();
  if (in_reset) {
    check_reset_outputs("in reset");
  } else {
    if (cycle == release_cycle && top->apb_psel_i &&
        (top->axi_arvalid_i || top->axi_awvalid_i || top->axi_wvalid_i)) {
      model.cover.hit("first_cycle_access");
    }
    axi.sample(*top, cycle);
    apb_port.sample(*top, cycle);
    follow_irq_enable();
  }
  if (monitor) monitor(*this);

  top->clk_i = 1;
  context->timeInc(1);
  top->eval();
  if (context->errorCount() > 0) {
    throw std::runtime_error("cycle " + std::to_string(cycle) + ": design assertion failed");
  }

  if (!in_reset) {
    axi.update();
    apb_port.update();
    model.fold(axi.oldest_read_cycle(cycle));
  }
  ++cycle;
  if (cycle > budget_) {
    throw std::runtime_error("watchdog: cycle budget exceeded at cycle " + std::to_string(cycle));
  }
}

// irq_o follows IRQ_STATUS and IRQ_ENABLE one cycle later, so it must be low
// in a cycle after one in which every source was disabled. The enable is
// followed from the APB writes seen on the port.
void Bench::follow_irq_enable() {
  if (top->irq_o) {
    ++irq_high_cycles;
    if (irq_enable_before_ == 0) {
      throw std::runtime_error("cycle " + std::to_string(cycle) +
                               ": irq_o high with every interrupt source disabled");
    }
  }
  irq_enable_before_ = irq_enable;
  if (top->apb_psel_i && top->apb_penable_i && top->apb_pwrite_i && top->apb_pready_o &&
      top->apb_paddr_i == reg::kIrqEnable) {
    for (uint32_t lane = 0; lane < 4; ++lane) {
      if (!((top->apb_pstrb_i >> lane) & 1)) continue;
      uint32_t lane_bits = 0xFFu << (8 * lane);
      irq_enable = (irq_enable & ~lane_bits) | (top->apb_pwdata_i & lane_bits);
    }
    irq_enable &= HF_BISR_IRQ_ALL;
  }
}

void Bench::ticks(int64_t count) {
  for (int64_t step = 0; step < count; ++step) tick();
}

// ============================================================================
// Reset
// ============================================================================

void Bench::check_reset_outputs(const char* where) {
  std::string high;
  if (top->axi_awready_o) high += " awready";
  if (top->axi_wready_o) high += " wready";
  if (top->axi_arready_o) high += " arready";
  if (top->axi_bvalid_o) high += " bvalid";
  if (top->axi_rvalid_o) high += " rvalid";
  if (top->apb_pready_o) high += " pready";
  if (top->apb_pslverr_o) high += " pslverr";
  if (top->irq_o) high += " irq";
  if (!high.empty()) {
    throw std::runtime_error("cycle " + std::to_string(cycle) + ":" + high + " high " + where);
  }
}

// Reset is asserted between clock edges, in either clock phase, to check
// that it acts at once.
void Bench::assert_reset() {
  if (random_below(2)) {
    top->clk_i = 0;
    context->timeInc(1);
    top->eval();
  }
  top->rst_ni = 0;
  context->timeInc(1);
  top->eval();
  if (context->errorCount() > 0) {
    throw std::runtime_error("cycle " + std::to_string(cycle) +
                             ": design assertion failed as reset was asserted");
  }
  if (!in_reset) {
    if (top->axi_arvalid_i) model.cover.hit("reset_busy_ar");
    if (top->axi_awvalid_i) model.cover.hit("reset_busy_aw");
    if (top->axi_wvalid_i) model.cover.hit("reset_busy_w");
    if (apb_port.busy()) model.cover.hit("reset_busy_apb");
    for (const auto& txn : axi.reads()) {
      if (txn->addr_cycle >= 0) model.cover.hit("reset_busy_r");
    }
    for (const auto& txn : axi.writes()) {
      if (txn->addr_cycle >= 0) model.cover.hit("reset_busy_b");
    }
  }
  in_reset = true;
  if (verbose) std::printf("cycle %lld: reset asserted\n", static_cast<long long>(cycle));
  axi.reset();
  apb_port.reset();
  check_reset_outputs("right after asynchronous reset");
}

void Bench::release_reset(bool init_hold) {
  top->init_hold_i   = init_hold;
  top->rst_ni        = 1;
  in_reset           = false;
  release_cycle      = cycle;
  irq_enable_before_ = reg::kIrqEnableReset;
  if (verbose) std::printf("cycle %lld: reset released\n", static_cast<long long>(cycle));
  model.reset_memory();
  model.set_detect_only(false);
  model.set_strict(false);
  model.set_scrub(true);
  irq_enable = reg::kIrqEnableReset;
}

void Bench::power_up(bool init_hold) {
  assert_reset();
  ticks(4);
  release_reset(init_hold);
}

int64_t Bench::wait_init_done(int64_t limit) {
  int64_t start = cycle;
  while (cycle - start < limit) {
    if (apb_read(reg::kStatus) & 1) return cycle - start;
  }
  throw std::runtime_error("STATUS.INIT_DONE not set within " + std::to_string(limit) +
                           " cycles");
}

// ============================================================================
// Registers
// ============================================================================

ApbMaster::Result Bench::apb(bool write, uint32_t address, uint32_t data, uint32_t strb) {
  apb_port.start(write, address, data, strb);
  while (apb_port.busy()) tick();
  return apb_port.last;
}

uint32_t Bench::apb_read(uint32_t address) {
  auto result = apb(false, address);
  if (result.slverr) {
    throw std::runtime_error("PSLVERR on read of 0x" + hex64(address).substr(13));
  }
  return result.data;
}

void Bench::apb_write(uint32_t address, uint32_t data, uint32_t strb) {
  auto result = apb(true, address, data, strb);
  if (result.slverr) {
    throw std::runtime_error("PSLVERR on write of 0x" + hex64(address).substr(13));
  }
}

// Transactions in flight across the change may see either mode.
void Bench::set_detect_only(bool on) {
  apb_write(reg::kEccCtrl, on ? 1 : 0);
  model.set_detect_only(on);
  bool in_flight = false;
  for (const auto& txn : axi.reads()) {
    if (txn->addr_cycle >= 0) txn->detect_either = in_flight = true;
  }
  for (const auto& txn : axi.writes()) {
    if (txn->addr_cycle >= 0) txn->detect_either = in_flight = true;
  }
  if (in_flight) model.cover.hit("detect_only_switch");
}

// The model follows the home rows exactly only while the March is off.
void Bench::set_march(bool on, uint32_t interval) {
  apb_write(reg::kMarchCtrl, (interval << HF_BISR_MARCH_CTRL_INTERVAL_SHIFT) | (on ? 1u : 0u));
  model.set_strict(!on);
}

// A word with a soft error may be written back by the scrub at any time
// while either scrub source is on.
void Bench::set_scrub(bool patrol, bool demand, uint32_t interval) {
  apb_write(reg::kScrubCtrl, (interval << HF_BISR_SCRUB_CTRL_INTERVAL_SHIFT) |
                                 (patrol ? HF_BISR_SCRUB_CTRL_PATROL_EN_MASK : 0u) |
                                 (demand ? HF_BISR_SCRUB_CTRL_DEMAND_EN_MASK : 0u));
  if (patrol || demand) model.set_scrub(true);
}

// ============================================================================
// Transactions
// ============================================================================

TxnPtr Bench::make_read(uint32_t address, uint32_t len, uint32_t size, uint32_t burst,
                        uint32_t id) {
  auto txn   = std::make_shared<AxiTxn>();
  txn->write = false;
  txn->addr  = address & kAddrMask;
  txn->len   = len;
  txn->size  = size;
  txn->burst = burst;
  txn->id    = id;
  return txn;
}

TxnPtr Bench::make_write(uint32_t address, const std::vector<uint64_t>& data,
                         const std::vector<uint8_t>& strb, uint32_t size, uint32_t burst,
                         uint32_t id) {
  auto txn   = std::make_shared<AxiTxn>();
  txn->write = true;
  txn->addr  = address & kAddrMask;
  txn->len   = uint32_t(data.size() - 1);
  txn->size  = size;
  txn->burst = burst;
  txn->id    = id;
  txn->data  = data;
  txn->strb  = strb;
  return txn;
}

TxnPtr Bench::random_txn(const TrafficMix& mix) {
  auto txn   = std::make_shared<AxiTxn>();
  txn->write = int(random_below(100)) < mix.write_pct;
  txn->id    = uint32_t(random_below(uint64_t(mix.ids)));
  txn->lock  = int(random_below(100)) < mix.lock_pct;

  // shape
  txn->size  = 3;
  txn->burst = BurstIncr;
  if (int(random_below(100)) < mix.narrow_pct) txn->size = uint32_t(random_below(3));
  if (int(random_below(100)) < mix.wrap_pct) {
    txn->burst = BurstWrap;
    static const uint32_t lengths[] = {1, 3, 7, 15};
    txn->len = lengths[random_below(4)];
  } else if (int(random_below(100)) < mix.long_pct) {
    txn->len = uint32_t(random_below(256));
  } else {
    txn->len = uint32_t(random_below(uint64_t(mix.max_beats)));
  }

  // start address
  uint32_t word = mix.hot_words.empty()
                      ? uint32_t(random_below(kWords))
                      : mix.hot_words[random_below(mix.hot_words.size())];
  uint32_t bytes = 1u << txn->size;
  txn->addr = (word << 3) | (uint32_t(random_below(8)) & ~(bytes - 1));
  if (int(random_below(100)) < mix.unaligned_pct) txn->addr |= uint32_t(random_below(8));
  txn->addr &= kAddrMask;

  // unsupported shapes
  if (int(random_below(100)) < mix.unsupported_pct) {
    static const uint32_t wrap_lengths[] = {0, 2, 4, 5, 6, 8, 11, 16, 31};
    switch (random_below(4)) {
      case 0:
        txn->burst = BurstFixed;
        break;
      case 1:
        txn->burst = BurstReserved;
        break;
      case 2:
        txn->burst = BurstWrap;
        txn->len   = wrap_lengths[random_below(9)];
        break;
      default:
        txn->size = 4 + uint32_t(random_below(4));
        break;
    }
  }

  // write payload
  if (txn->write) {
    auto addresses = RefModel::beat_addresses(*txn);
    for (int beat = 0; beat < txn->beats(); ++beat) {
      uint8_t lanes = RefModel::lane_mask(addresses[size_t(beat)], txn->size > 3 ? 3 : txn->size);
      uint8_t strb  = lanes;
      if (txn->size < 3) {
        if (random_below(2)) strb = uint8_t(lanes & random());
      } else if (int(random_below(100)) < mix.partial_pct) {
        strb = uint8_t(lanes & random());
      }
      txn->data.push_back(random());
      txn->strb.push_back(strb);
    }
    if (int(random_below(100)) < mix.early_last_pct && txn->len > 0) {
      txn->early_last    = int(random_below(txn->len));
      txn->last_on_final = random_below(2) != 0;
    }
  }
  return txn;
}

void Bench::drain(int64_t limit) {
  int64_t start = cycle;
  while (!axi.idle() || !model.idle()) {
    if (cycle - start > limit) {
      throw std::runtime_error("traffic did not drain within " + std::to_string(limit) +
                               " cycles (" + std::to_string(axi.reads_pending()) + " reads, " +
                               std::to_string(axi.writes_pending()) + " writes pending)");
    }
    tick();
  }
}

// Every word written is read back at the end, so a lost write cannot hide.
void Bench::run_traffic(const TrafficMix& mix, uint64_t transactions, size_t window) {
  std::set<uint32_t> written;
  uint64_t issued = 0;
  while (issued < transactions) {
    while (issued < transactions && axi.reads_pending() + axi.writes_pending() < window) {
      auto txn = random_txn(mix);
      if (txn->write) {
        for (uint32_t address : RefModel::beat_addresses(*txn)) {
          written.insert(RefModel::word_of(address));
        }
      }
      submit(txn);
      ++issued;
    }
    tick();
  }
  drain();
  read_back(std::vector<uint32_t>(written.begin(), written.end()));
}

// ============================================================================
// Quiet-state checks
// ============================================================================

void Bench::check_counts(const char* where) {
  if (model.counts_uncertain) {
    if (verbose) std::printf("%s: counters not checked, a read raced a write\n", where);
    return;
  }
  uint32_t ce = apb_read(reg::kHostCeCount);
  uint32_t ue = apb_read(reg::kHostUeCount);
  auto within = [](uint64_t value, uint64_t low, uint64_t slack) {
    return value >= low && value <= low + slack;
  };
  auto range = [](uint64_t low, uint64_t slack) {
    return slack == 0 ? std::to_string(low)
                      : std::to_string(low) + ".." + std::to_string(low + slack);
  };
  if (!within(ce, model.expected_ce, model.ce_slack) ||
      !within(ue, model.expected_ue, model.ue_slack)) {
    throw std::runtime_error(std::string(where) + ": HOST_CE_COUNT " + std::to_string(ce) +
                             " HOST_UE_COUNT " + std::to_string(ue) + ", expected " +
                             range(model.expected_ce, model.ce_slack) + " and " +
                             range(model.expected_ue, model.ue_slack));
  }
}

// The cells must hold exactly the codeword that the model predicts, which
// checks the check bits and the merge of every write without a read. Words
// the repair loop may serve from a spare are left out, and a word under a
// March element is looked at again once the element has restored it.
void Bench::check_cells(const std::vector<uint32_t>& words, const RowOf& serving) {
  for (uint32_t word : words) {
    int       bank  = RefModel::bank_of(word);
    int       row   = serving ? serving(word) : RefModel::row_of(word);
    WordState state = model.word(word);
    if (model.allowance(word, state) > 0 || model.touched(word) || !state.alternatives.empty()) {
      continue;
    }
    Code72 stored   = cells.peek(bank, row);
    Code72 expected = state.raw;
    for (int retry = 0; retry < 2 && stored != expected && !model.strict(); ++retry) {
      ticks(13);
      stored = cells.peek(bank, row);
    }
    if (stored != expected) {
      char text[160];
      std::snprintf(text, sizeof(text), "bank %d row %d holds %02x_%016llx, expected %02x_%016llx",
                    bank, row, stored.check, static_cast<unsigned long long>(stored.data),
                    expected.check, static_cast<unsigned long long>(expected.data));
      throw std::runtime_error(text);
    }
  }
}

// A partial write answers B once its read is checked, so its write-back may
// reach the cells a few cycles after B.
void Bench::read_back(const std::vector<uint32_t>& words, const RowOf& serving) {
  if (axi.idle() && model.idle()) {
    ticks(16);
    check_cells(words, serving);
  }
  for (uint32_t word : words) {
    while (axi.reads_pending() >= 16) tick();
    submit(make_read(address_of(word), 0, 3, BurstIncr, uint32_t(random_below(16))));
  }
  drain();
}

// ============================================================================
// Runner
// ============================================================================

int main(int argc, char** argv) {
  std::string name;
  uint64_t    seed    = 1;
  bool        verbose = false;
  bool        cover   = false;
  for (int index = 1; index < argc; ++index) {
    const char* arg = argv[index];
    if (std::strncmp(arg, "+test=", 6) == 0) name = arg + 6;
    else if (std::strncmp(arg, "+seed=", 6) == 0) seed = std::strtoull(arg + 6, nullptr, 0);
    else if (std::strcmp(arg, "+verbose") == 0) verbose = true;
    else if (std::strcmp(arg, "+cover") == 0) cover = true;
  }

  const TestCase* selected = nullptr;
  for (const auto& test : test_list()) {
    if (test.name == name) selected = &test;
  }

  std::unique_ptr<Bench> bench;
  std::string            reason;
  bool                   known = true;
  try {
    hsiao::self_check();
    bench.reset(new Bench(argc, argv, seed));
    bench->verbose   = verbose;
    bench->axi.trace = verbose;
    if (verbose) {
      Bench* state = bench.get();
      bench->cells.observer = [state](int bank, int row, bool write, const Code72& value) {
        if (row < kHomeRows || !write) return;
        std::printf("%8lld spare write bank %d row %d %02x_%016llx\n",
                    static_cast<long long>(state->cycle), bank, row, value.check,
                    static_cast<unsigned long long>(value.data));
      };
    }
    if (selected != nullptr) {
      bench->set_budget(selected->budget);
      selected->body(*bench);
    } else {
      int status = 1;
      known = march_test(name, *bench, status) || repair_test(name, *bench, status) ||
              scrub_test(name, *bench, status) || campaign_test(name, *bench, status) ||
              events_test(name, *bench, status) || cover_test(name, *bench, status);
      if (known && status != 0) reason = "test ended with status " + std::to_string(status);
    }
  } catch (const std::exception& error) {
    reason = error.what();
  }

  if (!known) {
    std::printf("FAIL %s seed=%llu: no such test\n", name.c_str(),
                static_cast<unsigned long long>(seed));
    for (const auto& test : test_list()) std::printf("  %s\n", test.name.c_str());
    return 1;
  }

  if (bench && verbose) {
    std::printf("model: %llu read beats checked, %llu with a racing write\n",
                static_cast<unsigned long long>(bench->model.checked_beats),
                static_cast<unsigned long long>(bench->model.ambiguous_beats));
    std::printf("axi: %llu W beats accepted ahead of their AW\n",
                static_cast<unsigned long long>(bench->axi.w_before_aw));
  }
  if (bench && cover) bench->model.cover.print();
  int64_t cycles = bench ? bench->cycle : 0;
  bench.reset();

  if (!reason.empty()) {
    std::printf("FAIL %s seed=%llu: %s\n", name.c_str(), static_cast<unsigned long long>(seed),
                reason.c_str());
    return 1;
  }
  std::printf("PASS %s seed=%llu cycles=%lld\n", name.c_str(),
              static_cast<unsigned long long>(seed), static_cast<long long>(cycles));
  return 0;
}
