// ----------------------------------------------------------------------------
// axi_master.cpp : randomizing AXI4 master and protocol checker
// ----------------------------------------------------------------------------

#include "axi_master.h"

#include <cstdio>
#include <stdexcept>
#include <string>

namespace {

void fail(int64_t cycle, const std::string& reason) {
  throw std::runtime_error("cycle " + std::to_string(cycle) + ": " + reason);
}

std::string address_cover_name(const AxiTxn& txn) {
  if (RefModel::supported(txn)) return burst_cover_name(txn.write, txn.burst, txn.size, txn.len);
  std::string name = txn.write ? "unsupported_w_" : "unsupported_r_";
  if (txn.size > 3) return name + "size";
  if (txn.burst == BurstFixed) return name + "fixed";
  if (txn.burst == BurstReserved) return name + "reserved";
  return name + "wrap_length";
}

void print_address(const char* channel, int64_t cycle, const AxiTxn& txn) {
  std::printf("%8lld %s id %x addr %05x len %u size %u burst %u\n", static_cast<long long>(cycle),
              channel, txn.id, txn.addr, txn.len, txn.size, txn.burst);
}

}  // namespace

// ============================================================================
// Queues
// ============================================================================

void AxiMaster::submit(const TxnPtr& txn) {
  if (txn->write) {
    if (txn->data.size() != size_t(txn->beats()) || txn->strb.size() != size_t(txn->beats())) {
      throw std::runtime_error("write submitted without a payload for every beat");
    }
    writes_.push_back(txn);
  } else {
    reads_.push_back(txn);
  }
}

void AxiMaster::reset() {
  writes_.clear();
  reads_.clear();
  aw_index_ = w_index_ = ar_index_ = 0;
  aw_valid_ = w_valid_ = ar_valid_ = false;
  aw_gap_ = w_gap_ = ar_gap_ = 0;
  w_beat_  = 0;
  r_stall_ = b_stall_ = false;
  aw_fire_ = w_fire_ = ar_fire_ = false;
  first_ready_cycle = -1;
}

int64_t AxiMaster::oldest_read_cycle(int64_t now) const {
  int64_t oldest = now;
  for (const auto& txn : reads_) {
    if (txn->addr_cycle >= 0 && txn->addr_cycle < oldest) oldest = txn->addr_cycle;
  }
  return oldest;
}

int AxiMaster::draw_gap(int percent) {
  if (percent <= 0 || int(rng_() % 100) >= percent) return 0;
  return 1 + int(rng_() % uint64_t(pacing.max_gap));
}

// ============================================================================
// Drive
// ============================================================================

void AxiMaster::drive(Vhf_bisr& top) {
  // write address
  if (!aw_valid_ && aw_index_ < writes_.size() && aw_gap_ == 0) aw_valid_ = true;
  if (aw_valid_) {
    const AxiTxn& txn  = *writes_[aw_index_];
    top.axi_awid_i     = txn.id;
    top.axi_awaddr_i   = txn.addr;
    top.axi_awlen_i    = txn.len;
    top.axi_awsize_i   = txn.size;
    top.axi_awburst_i  = txn.burst;
    top.axi_awlock_i   = txn.lock;
  } else if (pacing.junk_payload) {
    top.axi_awid_i     = uint32_t(rng_()) & 0xF;
    top.axi_awaddr_i   = uint32_t(rng_()) & kAddrMask;
    top.axi_awlen_i    = uint32_t(rng_()) & 0xFF;
    top.axi_awsize_i   = uint32_t(rng_()) & 7;
    top.axi_awburst_i  = uint32_t(rng_()) & 3;
    top.axi_awlock_i   = uint32_t(rng_()) & 1;
  }
  top.axi_awvalid_i = aw_valid_;

  // write data
  bool w_allowed = w_index_ < writes_.size() && (pacing.w_may_lead || w_index_ < aw_index_);
  if (!w_valid_ && w_allowed && w_gap_ == 0) w_valid_ = true;
  if (w_valid_) {
    const AxiTxn& txn = *writes_[w_index_];
    bool last = w_beat_ == txn.early_last || (w_beat_ == txn.beats() - 1 && txn.last_on_final);
    top.axi_wdata_i = txn.data[size_t(w_beat_)];
    top.axi_wstrb_i = txn.strb[size_t(w_beat_)];
    top.axi_wlast_i = last;
  } else if (pacing.junk_payload) {
    top.axi_wdata_i = rng_();
    top.axi_wstrb_i = uint32_t(rng_()) & 0xFF;
    top.axi_wlast_i = uint32_t(rng_()) & 1;
  }
  top.axi_wvalid_i = w_valid_;

  // read address
  if (!ar_valid_ && ar_index_ < reads_.size() && ar_gap_ == 0) ar_valid_ = true;
  if (ar_valid_) {
    const AxiTxn& txn  = *reads_[ar_index_];
    top.axi_arid_i     = txn.id;
    top.axi_araddr_i   = txn.addr;
    top.axi_arlen_i    = txn.len;
    top.axi_arsize_i   = txn.size;
    top.axi_arburst_i  = txn.burst;
    top.axi_arlock_i   = txn.lock;
  } else if (pacing.junk_payload) {
    top.axi_arid_i     = uint32_t(rng_()) & 0xF;
    top.axi_araddr_i   = uint32_t(rng_()) & kAddrMask;
    top.axi_arlen_i    = uint32_t(rng_()) & 0xFF;
    top.axi_arsize_i   = uint32_t(rng_()) & 7;
    top.axi_arburst_i  = uint32_t(rng_()) & 3;
    top.axi_arlock_i   = uint32_t(rng_()) & 1;
  }
  top.axi_arvalid_i = ar_valid_;

  // response readiness
  rready_ = pacing.rready_pct >= 100 || int(rng_() % 100) < pacing.rready_pct;
  bready_ = pacing.bready_pct >= 100 || int(rng_() % 100) < pacing.bready_pct;
  top.axi_rready_i = rready_;
  top.axi_bready_i = bready_;
}

// ============================================================================
// Sample and check
// ============================================================================

void AxiMaster::sample(Vhf_bisr& top, int64_t cycle) {
  aw_fire_ = aw_valid_ && top.axi_awready_o;
  w_fire_  = w_valid_ && top.axi_wready_o;
  ar_fire_ = ar_valid_ && top.axi_arready_o;
  if (first_ready_cycle < 0 &&
      (top.axi_awready_o || top.axi_wready_o || top.axi_arready_o)) {
    first_ready_cycle = cycle;
  }

  if (aw_fire_) {
    model_.on_addr(writes_[aw_index_], cycle);
    model_.cover.hit(address_cover_name(*writes_[aw_index_]));
    if (trace) print_address("AW", cycle, *writes_[aw_index_]);
  }
  if (w_fire_) {
    auto& txn = writes_[w_index_];
    model_.on_w_beat(txn, w_beat_, cycle);
    if (txn->strb[size_t(w_beat_)] == 0 && RefModel::supported(*txn)) {
      model_.cover.hit("strobe_zero");
    }
    if (trace) {
      std::printf("%8lld W  beat %d data %016llx strb %02x\n", static_cast<long long>(cycle),
                  w_beat_, static_cast<unsigned long long>(txn->data[size_t(w_beat_)]),
                  txn->strb[size_t(w_beat_)]);
    }
    if (w_index_ >= aw_index_ && !(aw_fire_ && aw_index_ == w_index_)) ++w_before_aw;
    ++w_beats;
  }
  if (ar_fire_) {
    model_.on_addr(reads_[ar_index_], cycle);
    model_.cover.hit(address_cover_name(*reads_[ar_index_]));
    if (trace) print_address("AR", cycle, *reads_[ar_index_]);
  }

  // write response
  bool     b_valid = top.axi_bvalid_o;
  uint32_t b_id    = top.axi_bid_o;
  uint32_t b_resp  = top.axi_bresp_o;
  if (b_stall_ && (!b_valid || b_id != b_id_ || b_resp != b_resp_)) {
    fail(cycle, "B channel changed while BVALID was stalled");
  }
  if (b_valid) {
    if (writes_.empty() || aw_index_ == 0) fail(cycle, "BVALID with no accepted write");
    auto txn = writes_.front();
    if (txn->beats_done != txn->beats() || w_index_ == 0) {
      fail(cycle, "BVALID before the last W beat of id " + std::to_string(txn->id));
    }
    if (b_id != txn->id) {
      fail(cycle, "BID " + std::to_string(b_id) + " expected " + std::to_string(txn->id) +
                      " (B in AW order)");
    }
    if (bready_) {
      if (trace) std::printf("%8lld B  id %x resp %u\n", static_cast<long long>(cycle), b_id, b_resp);
      std::string reason = model_.on_b(txn, b_resp, cycle);
      if (!reason.empty() && mismatch) mismatch(*txn, -1, b_resp, reason);
      else if (!reason.empty()) fail(cycle, reason);
      txn->bresp = b_resp;
      if (b_resp != RespOkay) ++b_errors;
      if (b_resp != RespOkay && RefModel::supported(*txn)) model_.cover.hit("rmw_error");
      ++b_count;
      writes_.pop_front();
      --aw_index_;
      --w_index_;
      if (record) done.push_back(txn);
    }
  }
  b_stall_ = b_valid && !bready_;
  b_id_    = b_id;
  b_resp_  = b_resp;

  // read data
  bool     r_valid = top.axi_rvalid_o;
  uint32_t r_id    = top.axi_rid_o;
  uint64_t r_data  = top.axi_rdata_o;
  uint32_t r_resp  = top.axi_rresp_o;
  bool     r_last  = top.axi_rlast_o;
  if (r_stall_ && (!r_valid || r_id != r_id_ || r_data != r_data_ || r_resp != r_resp_ ||
                   r_last != r_last_)) {
    fail(cycle, "R channel changed while RVALID was stalled");
  }
  if (r_valid) {
    if (reads_.empty() || ar_index_ == 0) fail(cycle, "RVALID with no accepted read");
    auto txn = reads_.front();
    if (txn->first_valid_cycle < 0) txn->first_valid_cycle = cycle;
    if (!r_stall_) r_valid_since_ = cycle;
    if (cycle - txn->addr_cycle < 5 + txn->beats_done) {
      fail(cycle, "read beat " + std::to_string(txn->beats_done) + " valid " +
                      std::to_string(cycle - txn->addr_cycle) + " cycles after AR");
    }
    if (r_id != txn->id) {
      fail(cycle, "RID " + std::to_string(r_id) + " expected " + std::to_string(txn->id) +
                      " (reads in AR order)");
    }
    bool final_beat = txn->beats_done == txn->beats() - 1;
    if (r_last != final_beat) {
      fail(cycle, "RLAST " + std::to_string(r_last) + " on beat " +
                      std::to_string(txn->beats_done) + " of " + std::to_string(txn->beats()));
    }
    if (rready_) {
      if (trace) {
        std::printf("%8lld R  id %x beat %d data %016llx resp %u\n", static_cast<long long>(cycle),
                    r_id, txn->beats_done, static_cast<unsigned long long>(r_data), r_resp);
      }
      std::string reason =
          model_.on_r_beat(txn, txn->beats_done, r_data, r_resp, r_valid_since_);
      if (!reason.empty() && mismatch) mismatch(*txn, txn->beats_done, r_resp, reason);
      else if (!reason.empty()) fail(cycle, reason);
      if (r_observer) r_observer(*txn, txn->beats_done, r_data, r_resp);
      if (r_resp != RespOkay) ++r_errors;
      ++r_beats;
      txn->beat_cycles.push_back(cycle);
      txn->beat_data.push_back(r_data);
      txn->beat_resp.push_back(r_resp);
      ++txn->beats_done;
      if (final_beat) {
        txn->resp_cycle = cycle;
        reads_.pop_front();
        --ar_index_;
        if (record) done.push_back(txn);
      }
    }
  }
  // outstanding limits
  size_t ar_open = ar_index_ + (ar_fire_ ? 1 : 0);
  size_t aw_open = aw_index_ + (aw_fire_ ? 1 : 0);
  if (ar_open > kOutstanding) fail(cycle, std::to_string(ar_open) + " reads accepted at once");
  if (aw_open > kOutstanding) fail(cycle, std::to_string(aw_open) + " writes accepted at once");
  int w_ahead = 0;
  for (size_t index = aw_open; index < writes_.size() && index <= w_index_; ++index) {
    w_ahead += writes_[index]->beats_done + (w_fire_ && index == w_index_ ? 1 : 0);
  }
  if (w_ahead > int(kOutstanding)) {
    fail(cycle, std::to_string(w_ahead) + " W beats accepted ahead of their AW");
  }
  if (ar_valid_ && !ar_fire_ && ar_open == kOutstanding) model_.cover.hit("ar_limit");
  if (aw_valid_ && !aw_fire_ && aw_open == kOutstanding) model_.cover.hit("aw_limit");
  if (w_ahead == int(kOutstanding)) model_.cover.hit("w_before_aw");

  r_stall_ = r_valid && !rready_;
  r_id_    = r_id;
  r_data_  = r_data;
  r_resp_  = r_resp;
  r_last_  = r_last;
}

// ============================================================================
// Advance after the clock edge
// ============================================================================

void AxiMaster::update() {
  if (aw_fire_) {
    ++aw_index_;
    aw_valid_ = false;
    aw_gap_   = draw_gap(pacing.addr_gap_pct);
  } else if (!aw_valid_ && aw_gap_ > 0) {
    --aw_gap_;
  }

  if (w_fire_) {
    auto& txn = *writes_[w_index_];
    ++txn.beats_done;
    if (++w_beat_ == txn.beats()) {
      w_beat_ = 0;
      ++w_index_;
    }
    w_valid_ = false;
    w_gap_   = draw_gap(pacing.w_gap_pct);
  } else if (!w_valid_ && w_gap_ > 0) {
    --w_gap_;
  }

  if (ar_fire_) {
    ++ar_index_;
    ar_valid_ = false;
    ar_gap_   = draw_gap(pacing.addr_gap_pct);
  } else if (!ar_valid_ && ar_gap_ > 0) {
    --ar_gap_;
  }

  aw_fire_ = w_fire_ = ar_fire_ = false;
}
