// ----------------------------------------------------------------------------
// macro_cells.cpp : macro DPI functions onto the harness array
// ----------------------------------------------------------------------------

#include <cctype>
#include <cstdint>
#include <stdexcept>
#include <string>
#include <vector>

#include "sram_cells.h"
#include "svdpi.h"

// ============================================================================
// Macro places
// ============================================================================

// The RAM wrapper stores home rows on two deep by two wide 2048x39 macros and
// spare rows on three 64x25 macros side by side, codeword bit 0 first.
namespace {

constexpr int kHomeMacroRows = 2048;
constexpr int kHomeMacroBits = 39;
constexpr int kHomeColumns   = 2;
constexpr int kSpareBits     = 25;
constexpr int kSpareColumns  = 3;
constexpr int kCodeBits      = 72;

struct MacroPlace {
  int bank     = 0;
  int row_base = 0;
  int bit_base = 0;
  int width    = 0;
  int columns  = 0;
};

struct RowAccess {
  int64_t stamp   = -1;
  int     row     = -1;
  int     columns = 0;
  Code72  value;
};

std::vector<MacroPlace> places;
RowAccess               pending_write[kBanks];
RowAccess               last_read[kBanks];

// Index in the first brackets after key, as in g_bank[3] or g_bank__BRA__3
int index_after(const std::string& path, const std::string& key) {
  size_t at = path.find(key);
  if (at == std::string::npos) return -1;
  at += key.size();
  while (at < path.size() && !std::isdigit(static_cast<unsigned char>(path[at]))) {
    if (path[at] == '.') return -1;
    ++at;
  }
  int value = 0;
  bool found = false;
  while (at < path.size() && std::isdigit(static_cast<unsigned char>(path[at]))) {
    value = value * 10 + (path[at] - '0');
    ++at;
    found = true;
  }
  return found ? value : -1;
}

const MacroPlace& place_of(int macro) {
  if (macro < 0 || size_t(macro) >= places.size()) {
    throw std::runtime_error("macro access before its place was known");
  }
  return places[size_t(macro)];
}

}  // namespace

// ============================================================================
// DPI functions of the macro models
// ============================================================================

extern "C" int hf_macro_place(const char* path, int width) {
  std::string name(path);
  MacroPlace  place;
  place.bank  = index_after(name, "g_bank");
  place.width = width;
  int deep    = index_after(name, "g_home_deep");
  int home    = index_after(name, "g_home_wide");
  int spare   = index_after(name, "g_spare_wide");
  if (place.bank < 0 || place.bank >= kBanks) {
    throw std::runtime_error("no bank in the macro name " + name);
  }
  if (deep >= 0 && home >= 0 && width == kHomeMacroBits) {
    place.row_base = deep * kHomeMacroRows;
    place.bit_base = home * kHomeMacroBits;
    place.columns  = kHomeColumns;
  } else if (spare >= 0 && width == kSpareBits) {
    place.row_base = kHomeRows;
    place.bit_base = spare * kSpareBits;
    place.columns  = kSpareColumns;
  } else {
    throw std::runtime_error("macro name " + name + " is not one of the RAM wrapper");
  }
  places.push_back(place);
  return int(places.size() - 1);
}

// Columns of one row write are gathered, and the array takes the whole word
// once, so that its fault effects see one write.
extern "C" void hf_macro_write(int macro, long long stamp, int addr, const svBitVecVal* data) {
  const MacroPlace& place = place_of(macro);
  int               row   = place.row_base + addr;
  RowAccess&        write = pending_write[place.bank];
  if (write.stamp != stamp || write.row != row) {
    if (write.columns != 0) {
      throw std::runtime_error("bank " + std::to_string(place.bank) + " row " +
                               std::to_string(write.row) + " written in part");
    }
    write.stamp   = stamp;
    write.row     = row;
    write.columns = 0;
    write.value   = g_cells->peek(place.bank, row);
  }
  for (int bit = 0; bit < place.width; ++bit) {
    int position = place.bit_base + bit;
    if (position < kCodeBits) write.value.set_bit(position, (data[bit / 32] >> (bit % 32)) & 1);
  }
  if (++write.columns == place.columns) {
    g_cells->write(place.bank, row, write.value);
    write.columns = 0;
    write.stamp   = -1;
  }
}

// The first column of a row read reads the array, the others share it.
extern "C" void hf_macro_read(int macro, long long stamp, int addr, svBitVecVal* data) {
  const MacroPlace& place = place_of(macro);
  int               row   = place.row_base + addr;
  RowAccess&        read  = last_read[place.bank];
  if (read.stamp != stamp || read.row != row) {
    read.stamp = stamp;
    read.row   = row;
    read.value = g_cells->read(place.bank, row);
  }
  data[0] = 0;
  data[1] = 0;
  for (int bit = 0; bit < place.width; ++bit) {
    int position = place.bit_base + bit;
    if (position < kCodeBits && read.value.bit(position)) data[bit / 32] |= 1u << (bit % 32);
  }
}
