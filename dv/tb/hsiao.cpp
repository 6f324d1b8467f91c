// ----------------------------------------------------------------------------
// hsiao.cpp : Hsiao (72,64) columns, encoder and decoder
// ----------------------------------------------------------------------------

#include "hsiao.h"

#include <array>
#include <stdexcept>

namespace hsiao {

namespace {

// ============================================================================
// Column table
// ============================================================================

std::array<uint8_t, kCodeBits> build_columns() {
  std::array<uint8_t, kCodeBits> columns{};
  int position = 0;

  // weight-3 values in increasing order
  for (int value = 0; value < 256 && position < 56; ++value) {
    if (__builtin_popcount(value) == 3) columns[position++] = uint8_t(value);
  }

  // 0x1F rotated left within eight bits
  for (int turn = 0; turn < 8; ++turn) {
    columns[position++] = uint8_t(((0x1Fu << turn) | (0x1Fu >> (8 - turn))) & 0xFFu);
  }

  // check bits
  for (int check = 0; check < 8; ++check) columns[position++] = uint8_t(1u << check);
  return columns;
}

const std::array<uint8_t, kCodeBits>& columns() {
  static const std::array<uint8_t, kCodeBits> table = build_columns();
  return table;
}

}  // namespace

uint8_t column(int position) { return columns().at(size_t(position)); }

Code72 encode(uint64_t data) {
  Code72 code;
  code.data = data;
  for (int position = 0; position < 64; ++position) {
    if ((data >> position) & 1) code.check ^= columns()[size_t(position)];
  }
  return code;
}

uint8_t syndrome(const Code72& code) {
  uint8_t value = 0;
  for (int position = 0; position < kCodeBits; ++position) {
    if (code.bit(position)) value ^= columns()[size_t(position)];
  }
  return value;
}

Decoded decode(const Code72& code) {
  Decoded result;
  result.syndrome = syndrome(code);
  result.data     = code.data;
  if (result.syndrome == 0) return result;

  for (int position = 0; position < kCodeBits; ++position) {
    if (columns()[size_t(position)] == result.syndrome) {
      result.klass    = EccClass::Corrected;
      result.position = position;
      if (position < 64) result.data ^= 1ULL << position;
      return result;
    }
  }
  result.klass = EccClass::Uncorrectable;
  return result;
}

// ============================================================================
// Code properties
// ============================================================================

// Distinct odd-weight columns give single correction and double detection.
void self_check() {
  for (int first = 0; first < kCodeBits; ++first) {
    if ((__builtin_popcount(columns()[size_t(first)]) & 1) == 0) {
      throw std::runtime_error("hsiao: even-weight column");
    }
    for (int second = first + 1; second < kCodeBits; ++second) {
      if (columns()[size_t(first)] == columns()[size_t(second)]) {
        throw std::runtime_error("hsiao: repeated column");
      }
    }
  }
  if (syndrome(encode(0x0123456789ABCDEFULL)) != 0) {
    throw std::runtime_error("hsiao: encoder does not give a zero syndrome");
  }

  // reference encodings of the interface specification
  struct Reference {
    uint64_t data;
    uint8_t  check;
  };
  const Reference references[] = {
      {0x0000000000000000ULL, 0x00}, {0x0000000000000001ULL, 0x07},
      {0x8000000000000000ULL, 0x8F}, {0x0123456789ABCDEFULL, 0x42},
      {0x5555555555555555ULL, 0x00}, {0xFFFFFFFFFFFFFFFFULL, 0x00},
  };
  for (const auto& reference : references) {
    if (encode(reference.data).check != reference.check) {
      throw std::runtime_error("hsiao: reference encoding differs");
    }
  }
}

}  // namespace hsiao
