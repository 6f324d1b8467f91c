// ----------------------------------------------------------------------------
// hsiao.h : independent Hsiao (72,64) code for the testbench
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>

// ============================================================================
// 72-bit codeword
// ============================================================================

struct Code72 {
  uint64_t data  = 0;
  uint8_t  check = 0;

  bool bit(int position) const {
    return position < 64 ? ((data >> position) & 1) : ((check >> (position - 64)) & 1);
  }
  void set_bit(int position, bool value) {
    if (position < 64) {
      data = (data & ~(1ULL << position)) | (uint64_t(value) << position);
    } else {
      uint8_t mask = uint8_t(1u << (position - 64));
      check = value ? uint8_t(check | mask) : uint8_t(check & ~mask);
    }
  }
  void flip_bit(int position) { set_bit(position, !bit(position)); }
  bool operator==(const Code72& other) const {
    return data == other.data && check == other.check;
  }
  bool operator!=(const Code72& other) const { return !(*this == other); }
};

// ============================================================================
// Encoder and decoder
// ============================================================================

enum class EccClass { Clean, Corrected, Uncorrectable };

struct Decoded {
  uint64_t data     = 0;
  uint8_t  syndrome = 0;
  EccClass klass    = EccClass::Clean;
  int      position = -1;
};

namespace hsiao {

constexpr int kCodeBits = 72;

uint8_t column(int position);
Code72  encode(uint64_t data);
uint8_t syndrome(const Code72& code);
Decoded decode(const Code72& code);
void    self_check();

}  // namespace hsiao
