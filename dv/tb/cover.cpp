// ----------------------------------------------------------------------------
// cover.cpp : cover point names and their list
// ----------------------------------------------------------------------------

#include "cover.h"

#include "ref_model.h"

namespace {

const char* length_class(uint32_t len) {
  if (len == 0) return "single";
  return len < 16 ? "short" : "long";
}

}  // namespace

// Every point is listed at zero, so that a point never hit is printed too.
Cover::Cover() {
  for (int write = 0; write < 2; ++write) {
    const std::string channel = write ? "w" : "r";
    for (uint32_t size = 0; size < 4; ++size) {
      for (uint32_t len : {0u, 3u, 255u}) counts_[burst_cover_name(write, BurstIncr, size, len)] = 0;
      for (uint32_t len : {1u, 3u, 7u, 15u}) counts_[burst_cover_name(write, BurstWrap, size, len)] = 0;
    }
    for (const char* kind : {"fixed", "reserved", "wrap_length", "size"}) {
      counts_["unsupported_" + channel + "_" + std::string(kind)] = 0;
    }
  }
  const char* names[] = {
      "strobe_zero",       "narrow_merge",        "ar_limit",        "aw_limit",
      "w_before_aw",       "rmw_error",           "ecc_clean",       "ecc_corrected",
      "ecc_uncorrectable", "detect_only_switch",  "reset_busy_ar",   "reset_busy_aw",
      "reset_busy_w",      "reset_busy_r",        "reset_busy_b",    "reset_busy_apb",
      "first_cycle_access", "counter_clear_race", "apb_error_read",  "apb_error_write",
  };
  for (const char* name : names) counts_[name] = 0;
}

std::string burst_cover_name(bool write, uint32_t burst, uint32_t size, uint32_t len) {
  std::string name = std::string("burst_") + (write ? "w_" : "r_");
  if (burst == BurstWrap) return name + "wrap" + std::to_string(len + 1) + "_size" + std::to_string(size);
  return name + "incr_" + length_class(len) + "_size" + std::to_string(size);
}
