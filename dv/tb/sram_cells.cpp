// ----------------------------------------------------------------------------
// sram_cells.cpp : cell array, fault effects and SRAM DPI functions
// ----------------------------------------------------------------------------

#include "sram_cells.h"

#include <stdexcept>
#include <string>

#include "svdpi.h"

SramCells* g_cells = nullptr;

// ============================================================================
// Fault map
// ============================================================================

void FaultMap::add(int bank, int row, const CellFault& fault) {
  faults_[key(bank, row)].push_back(fault);
}

const std::vector<CellFault>* FaultMap::find(int bank, int row) const {
  auto found = faults_.find(key(bank, row));
  return found == faults_.end() ? nullptr : &found->second;
}

int FaultMap::faulty_cells(int bank, int row) const {
  const auto* list = find(bank, row);
  if (list == nullptr) return 0;
  uint64_t lower = 0;
  uint8_t  upper = 0;
  for (const auto& fault : *list) {
    if (fault.bit < 64) lower |= 1ULL << fault.bit;
    else upper = uint8_t(upper | (1u << (fault.bit - 64)));
  }
  return __builtin_popcountll(lower) + __builtin_popcount(upper);
}

// Stuck cells and state couplings act on the stored value at any time.
Code72 FaultMap::settle(int bank, int row, const Code72& value) const {
  const auto* list = find(bank, row);
  if (list == nullptr) return value;
  Code72 result = value;

  for (const auto& fault : *list) {
    if (fault.kind == FaultKind::CouplingState &&
        result.bit(fault.aggressor) == fault.aggressor_value) {
      result.set_bit(fault.bit, fault.value);
    }
  }
  for (const auto& fault : *list) {
    if (fault.kind == FaultKind::StuckAt) result.set_bit(fault.bit, fault.value);
  }
  return result;
}

// Transition faults act on the written cell. Write-triggered couplings act
// after the word write completes, on the aggressor's stored transition.
Code72 FaultMap::write_effect(int bank, int row, const Code72& old_value,
                              const Code72& new_value) const {
  const auto* list = find(bank, row);
  if (list == nullptr) return new_value;
  Code72 result = new_value;

  // transition faults
  for (const auto& fault : *list) {
    bool before = old_value.bit(fault.bit);
    bool after  = new_value.bit(fault.bit);
    if (fault.kind == FaultKind::RiseFail && !before && after) result.set_bit(fault.bit, false);
    if (fault.kind == FaultKind::FallFail && before && !after) result.set_bit(fault.bit, true);
  }
  result = settle(bank, row, result);

  // write-triggered couplings
  for (const auto& fault : *list) {
    if (fault.kind != FaultKind::CouplingInv && fault.kind != FaultKind::CouplingIdem) continue;
    bool before    = old_value.bit(fault.aggressor);
    bool after     = result.bit(fault.aggressor);
    bool triggered = fault.aggressor_rise ? (!before && after) : (before && !after);
    if (!triggered) continue;
    if (fault.kind == FaultKind::CouplingInv) result.flip_bit(fault.bit);
    else result.set_bit(fault.bit, fault.value);
  }
  return settle(bank, row, result);
}

// ============================================================================
// Cell array
// ============================================================================

SramCells::SramCells()
    : cells_(size_t(kBanks) * kPhysRows),
      row_write_count_(size_t(kBanks) * kPhysRows, 0),
      write_count_(kBanks, 0),
      read_count_(kBanks, 0) {}

size_t SramCells::index(int bank, int row) {
  if (bank < 0 || bank >= kBanks || row < 0 || row >= kPhysRows) {
    throw std::runtime_error("SRAM access out of range: bank " + std::to_string(bank) +
                             " row " + std::to_string(row));
  }
  return size_t(bank) * kPhysRows + size_t(row);
}

void SramCells::randomize(uint64_t seed) {
  std::mt19937_64 generator(seed ^ 0x5eed5eedULL);
  for (auto& cell : cells_) {
    cell.data  = generator();
    cell.check = uint8_t(generator());
  }
}

void SramCells::write(int bank, int row, const Code72& value) {
  size_t position = index(bank, row);
  cells_[position] = faults_.write_effect(bank, row, cells_[position], value);
  ++row_write_count_[position];
  ++write_count_[size_t(bank)];
  if (row < kHomeRows) ++home_writes_;
  else ++spare_writes_;
  if (observer) observer(bank, row, true, value);
}

Code72 SramCells::read(int bank, int row) {
  ++read_count_[size_t(bank)];
  if (row < kHomeRows) ++home_reads_;
  Code72 value = cells_[index(bank, row)];
  if (observer) observer(bank, row, false, value);
  return value;
}

void SramCells::poke(int bank, int row, const Code72& value) {
  size_t position  = index(bank, row);
  cells_[position] = faults_.settle(bank, row, value);
}

void SramCells::flip(int bank, int row, int bit) {
  size_t position = index(bank, row);
  cells_[position].flip_bit(bit);
  cells_[position] = faults_.settle(bank, row, cells_[position]);
}

void SramCells::inject(int bank, int row, const CellFault& fault) {
  faults_.add(bank, row, fault);
  size_t position  = index(bank, row);
  cells_[position] = faults_.settle(bank, row, cells_[position]);
}

uint64_t SramCells::total_writes() const {
  uint64_t sum = 0;
  for (auto count : write_count_) sum += count;
  return sum;
}

uint64_t SramCells::total_reads() const {
  uint64_t sum = 0;
  for (auto count : read_count_) sum += count;
  return sum;
}

// ============================================================================
// DPI functions of the behavioral SRAM wrapper
// ============================================================================

extern "C" void hf_sram_write(int bank, int row, const svBitVecVal* data) {
  Code72 value;
  value.data  = uint64_t(data[0]) | (uint64_t(data[1]) << 32);
  value.check = uint8_t(data[2] & 0xFFu);
  g_cells->write(bank, row, value);
}

extern "C" void hf_sram_read(int bank, int row, svBitVecVal* data) {
  Code72 value = g_cells->read(bank, row);
  data[0] = uint32_t(value.data);
  data[1] = uint32_t(value.data >> 32);
  data[2] = value.check;
}
