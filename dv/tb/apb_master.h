// ----------------------------------------------------------------------------
// apb_master.h : APB4 master with response checks
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <random>

#include "Vhf_bisr.h"
#include "cover.h"

class ApbMaster {
 public:
  struct Result {
    uint32_t data   = 0;
    bool     slverr = false;
    int      waits  = 0;
  };

  explicit ApbMaster(std::mt19937_64& rng) : rng_(rng) {}

  void start(bool write, uint32_t address, uint32_t data, uint32_t strb);
  bool busy() const { return phase_ != Phase::Idle; }
  void reset() { phase_ = Phase::Idle; }

  void drive(Vhf_bisr& top);
  void sample(Vhf_bisr& top, int64_t cycle);
  void update();

  Result last;
  Cover* cover     = nullptr;
  int    max_waits = 16;
  int    max_seen_waits = 0;

 private:
  enum class Phase { Idle, Setup, Access };

  std::mt19937_64& rng_;
  Phase    phase_    = Phase::Idle;
  bool     write_    = false;
  uint32_t address_  = 0;
  uint32_t data_     = 0;
  uint32_t strb_     = 0;
  int      waits_    = 0;
  bool     finished_ = false;
};
