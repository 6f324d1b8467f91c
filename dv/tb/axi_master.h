// ----------------------------------------------------------------------------
// axi_master.h : randomizing AXI4 master and protocol checker
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>

#include "Vhf_bisr.h"
#include "ref_model.h"

// Limits of the slave: outstanding reads, outstanding writes, W beats ahead
constexpr size_t kOutstanding = 8;

// ============================================================================
// Channel pacing
// ============================================================================

struct AxiPacing {
  int  addr_gap_pct = 0;    // chance of idle cycles before an AW or AR
  int  w_gap_pct    = 0;    // chance of idle cycles before a W beat
  int  max_gap      = 4;
  int  rready_pct   = 100;  // chance RREADY is high in a cycle
  int  bready_pct   = 100;
  bool w_may_lead   = true;  // W beats may go ahead of their AW
  bool junk_payload = true;  // random payload while VALID is low
};

// ============================================================================
// Master
// ============================================================================

class AxiMaster {
 public:
  AxiMaster(RefModel& model, std::mt19937_64& rng) : model_(model), rng_(rng) {}

  void submit(const TxnPtr& txn);
  void reset();

  void drive(Vhf_bisr& top);
  void sample(Vhf_bisr& top, int64_t cycle);
  void update();

  size_t reads_pending() const { return reads_.size(); }
  size_t writes_pending() const { return writes_.size(); }
  bool   idle() const { return reads_.empty() && writes_.empty(); }
  int64_t oldest_read_cycle(int64_t now) const;
  const std::deque<TxnPtr>& reads() const { return reads_; }
  const std::deque<TxnPtr>& writes() const { return writes_; }

  AxiPacing pacing;
  bool      trace = false;  // print every handshake

  // handshake counts
  uint64_t w_beats           = 0;
  uint64_t r_beats           = 0;
  uint64_t b_count           = 0;
  uint64_t r_errors          = 0;
  uint64_t b_errors          = 0;
  uint64_t w_before_aw       = 0;   // W beats accepted ahead of their AW
  int64_t  first_ready_cycle = -1;  // any of AWREADY, WREADY, ARREADY seen high

  // completed transactions, kept when record is set
  bool                record = false;
  std::vector<TxnPtr> done;

  // A response that the model rejects throws, unless a test takes it here.
  std::function<void(const AxiTxn& txn, int beat, uint32_t resp, const std::string& reason)>
      mismatch;

  // every R beat taken, after the model has checked it
  std::function<void(const AxiTxn& txn, int beat, uint64_t data, uint32_t resp)> r_observer;

 private:
  int draw_gap(int percent);

  RefModel&        model_;
  std::mt19937_64& rng_;

  std::deque<TxnPtr> writes_;  // submitted, waiting for B
  std::deque<TxnPtr> reads_;   // submitted, waiting for the last R beat

  size_t aw_index_ = 0;
  bool   aw_valid_ = false;
  int    aw_gap_   = 0;
  size_t w_index_  = 0;
  int    w_beat_   = 0;
  bool   w_valid_  = false;
  int    w_gap_    = 0;
  size_t ar_index_ = 0;
  bool   ar_valid_ = false;
  int    ar_gap_   = 0;
  bool   rready_   = true;
  bool   bready_   = true;

  // handshakes of this cycle
  bool aw_fire_ = false;
  bool w_fire_  = false;
  bool ar_fire_ = false;

  // previous cycle of the slave channels
  int64_t  r_valid_since_ = -1;  // first cycle of the current R beat
  bool     r_stall_       = false;
  uint32_t r_id_          = 0;
  uint64_t r_data_        = 0;
  uint32_t r_resp_        = 0;
  bool     r_last_        = false;
  bool     b_stall_       = false;
  uint32_t b_id_          = 0;
  uint32_t b_resp_        = 0;
};
