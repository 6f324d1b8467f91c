// ----------------------------------------------------------------------------
// sram_cells.h : cell array and fault effects behind the SRAM
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <unordered_map>
#include <vector>

#include "hsiao.h"

// ============================================================================
// Geometry
// ============================================================================

constexpr int kBanks    = 8;
constexpr int kHomeRows = 4096;
constexpr int kPhysRows = 4160;

// ============================================================================
// Cell faults
// ============================================================================

enum class FaultKind {
  StuckAt,        // cell holds value
  RiseFail,       // a write of 1 over 0 leaves 0
  FallFail,       // a write of 0 over 1 leaves 1
  CouplingInv,    // aggressor transition inverts the victim
  CouplingIdem,   // aggressor transition forces the victim to value
  CouplingState,  // victim forced to value while the aggressor holds aggressor_value
};

struct CellFault {
  FaultKind kind            = FaultKind::StuckAt;
  int       bit             = 0;      // faulty cell (victim for couplings)
  bool      value           = false;  // stuck or forced value
  int       aggressor       = -1;
  bool      aggressor_rise  = true;   // triggering transition of the aggressor
  bool      aggressor_value = false;  // state coupling condition
};

// Faults of one physical word and their effect on writes. The model and the
// cell array share this definition of the fault effects.
class FaultMap {
 public:
  void add(int bank, int row, const CellFault& fault);

  const std::vector<CellFault>* find(int bank, int row) const;
  int faulty_cells(int bank, int row) const;

  Code72 write_effect(int bank, int row, const Code72& old_value, const Code72& new_value) const;
  Code72 settle(int bank, int row, const Code72& value) const;

 private:
  static uint32_t key(int bank, int row) { return uint32_t(bank) * kPhysRows + uint32_t(row); }
  std::unordered_map<uint32_t, std::vector<CellFault>> faults_;
};

// ============================================================================
// Cell array
// ============================================================================

class SramCells {
 public:
  SramCells();

  void randomize(uint64_t seed);

  // DPI side
  void   write(int bank, int row, const Code72& value);
  Code72 read(int bank, int row);

  // direct access
  Code72 peek(int bank, int row) const { return cells_[index(bank, row)]; }
  void   poke(int bank, int row, const Code72& value);
  void   flip(int bank, int row, int bit);
  void   inject(int bank, int row, const CellFault& fault);

  const FaultMap& faults() const { return faults_; }

  // access counters
  uint64_t writes(int bank) const { return write_count_[size_t(bank)]; }
  uint64_t total_writes() const;
  uint64_t total_reads() const;
  uint64_t home_writes() const { return home_writes_; }
  uint64_t home_reads() const { return home_reads_; }
  uint64_t spare_writes() const { return spare_writes_; }
  uint32_t row_writes(int bank, int row) const { return row_write_count_[index(bank, row)]; }

  // called on every access from the design, with the value the design wrote
  // or the cells it read
  std::function<void(int bank, int row, bool write, const Code72& value)> observer;

 private:
  static size_t index(int bank, int row);

  std::vector<Code72>   cells_;
  std::vector<uint32_t> row_write_count_;
  std::vector<uint64_t> write_count_;
  std::vector<uint64_t> read_count_;
  uint64_t              home_writes_  = 0;
  uint64_t              home_reads_   = 0;
  uint64_t              spare_writes_ = 0;
  FaultMap              faults_;
};

// The harness owns one array, reached by the DPI functions.
extern SramCells* g_cells;
