// ----------------------------------------------------------------------------
// bench.h : cycle harness around the verilated top
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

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
constexpr uint32_t kId          = 0x000;
constexpr uint32_t kVersion     = 0x004;
constexpr uint32_t kEccCtrl     = 0x008;
constexpr uint32_t kStatus      = 0x00C;
constexpr uint32_t kHostCeCount = 0x010;
constexpr uint32_t kHostUeCount = 0x014;
constexpr uint32_t kInitCtrl    = 0x018;

constexpr uint32_t kIdValue      = 0x48464253;
constexpr uint32_t kVersionValue = 0x00010000;
}  // namespace reg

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
  void     read_back(const std::vector<uint32_t>& words);
  void     check_cells(const std::vector<uint32_t>& words);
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

 private:
  int64_t budget_ = 1000000;
};
