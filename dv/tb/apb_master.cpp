// ----------------------------------------------------------------------------
// apb_master.cpp : APB4 master with response checks
// ----------------------------------------------------------------------------

#include "apb_master.h"

#include <stdexcept>
#include <string>

void ApbMaster::start(bool write, uint32_t address, uint32_t data, uint32_t strb) {
  if (busy()) throw std::runtime_error("APB access started while another is open");
  phase_   = Phase::Setup;
  write_   = write;
  address_ = address;
  data_    = data;
  strb_    = write ? strb : 0;
  waits_   = 0;
}

void ApbMaster::drive(Vhf_bisr& top) {
  top.apb_psel_i    = phase_ != Phase::Idle;
  top.apb_penable_i = phase_ == Phase::Access;
  if (phase_ != Phase::Idle) {
    top.apb_pwrite_i = write_;
    top.apb_paddr_i  = address_;
    top.apb_pwdata_i = data_;
    top.apb_pstrb_i  = strb_;
  } else {
    top.apb_pwrite_i = uint32_t(rng_()) & 1;
    top.apb_paddr_i  = uint32_t(rng_()) & 0xFFF;
    top.apb_pwdata_i = uint32_t(rng_());
    top.apb_pstrb_i  = uint32_t(rng_()) & 0xF;
  }
}

void ApbMaster::sample(Vhf_bisr& top, int64_t cycle) {
  if (phase_ != Phase::Access) return;
  if (top.apb_pready_o) {
    last.data   = write_ ? 0 : uint32_t(top.apb_prdata_o);
    last.slverr = top.apb_pslverr_o;
    last.waits  = waits_;
    if (last.slverr && cover != nullptr) cover->hit(write_ ? "apb_error_write" : "apb_error_read");
    if (waits_ > max_seen_waits) max_seen_waits = waits_;
    finished_ = true;
  } else if (++waits_ > max_waits) {
    throw std::runtime_error("cycle " + std::to_string(cycle) + ": PREADY low for " +
                             std::to_string(waits_) + " cycles");
  }
}

void ApbMaster::update() {
  if (phase_ == Phase::Setup) {
    phase_ = Phase::Access;
  } else if (phase_ == Phase::Access && finished_) {
    phase_    = Phase::Idle;
    finished_ = false;
  }
}
