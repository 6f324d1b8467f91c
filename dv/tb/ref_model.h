// ----------------------------------------------------------------------------
// ref_model.h : transaction-level reference model of the block
// ----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "hsiao.h"
#include "sram_cells.h"

// ============================================================================
// AXI transaction
// ============================================================================

constexpr uint32_t kAddrBits = 18;
constexpr uint32_t kAddrMask = (1u << kAddrBits) - 1;
constexpr uint32_t kWords    = uint32_t(kBanks) * kHomeRows;

enum AxiBurst : uint32_t { BurstFixed = 0, BurstIncr = 1, BurstWrap = 2, BurstReserved = 3 };
enum AxiResp : uint32_t { RespOkay = 0, RespSlvErr = 2 };

struct WriteEvent;

struct AxiTxn {
  bool     write = false;
  uint32_t id    = 0;
  uint32_t addr  = 0;
  uint32_t len   = 0;  // AxLEN, beats minus one
  uint32_t size  = 3;
  uint32_t burst = BurstIncr;
  bool     lock  = false;

  std::vector<uint64_t> data;
  std::vector<uint8_t>  strb;
  int                   early_last    = -1;  // beat that carries WLAST early
  bool                  last_on_final = true;

  // progress, filled by the master and the model
  int64_t  addr_cycle        = -1;
  int64_t  first_valid_cycle = -1;
  int64_t  resp_cycle        = -1;
  int      beats_done        = 0;
  bool     detect_only       = false;
  bool     detect_either     = false;  // in flight across a mode change
  std::vector<int64_t> beat_cycles;  // R handshake of every beat

  std::vector<std::shared_ptr<WriteEvent>> events;

  int beats() const { return int(len) + 1; }
};

using TxnPtr = std::shared_ptr<AxiTxn>;

// ============================================================================
// Word state and write events
// ============================================================================

struct WordState {
  uint64_t data = 0;  // logical contents, last written
  Code72   raw;       // cells as the fault map leaves them
};

struct WriteEvent {
  TxnPtr   txn;
  uint32_t word     = 0;
  uint64_t data     = 0;
  uint8_t  strb     = 0;
  int64_t  cycle    = -1;  // handshake of the last merged beat
  bool     complete = false;

  // cached result, valid once complete and applied in order
  bool      applied = false;
  WordState after;
  bool      error   = false;
  bool      rmw     = false;
  EccClass  klass   = EccClass::Clean;
};

struct Outcome {
  uint32_t resp = RespOkay;
  uint64_t data = 0;
  EccClass klass = EccClass::Clean;
};

// ============================================================================
// Model
// ============================================================================

class RefModel {
 public:
  explicit RefModel(const SramCells& cells);

  // address rules
  static bool                  supported(const AxiTxn& txn);
  static std::vector<uint32_t> beat_addresses(const AxiTxn& txn);
  static uint8_t               lane_mask(uint32_t address, uint32_t size);
  static uint32_t              word_of(uint32_t address) { return (address & kAddrMask) >> 3; }
  static int                   bank_of(uint32_t word) { return int(word & 7u); }
  static int                   row_of(uint32_t word) { return int(word >> 3); }

  // memory after the initialization sweep
  void reset_memory();
  void set_detect_only(bool on) { detect_only_ = on; }
  bool detect_only() const { return detect_only_; }

  // transaction events, each returns an empty string or a failure reason
  void        on_addr(const TxnPtr& txn, int64_t cycle);
  void        on_w_beat(const TxnPtr& txn, int beat, int64_t cycle);
  std::string on_b(const TxnPtr& txn, uint32_t resp, int64_t cycle);
  std::string on_r_beat(const TxnPtr& txn, int beat, uint64_t data, uint32_t resp,
                        int64_t valid_cycle);
  void        fold(int64_t oldest_read_cycle);

  // direct cell changes, only while no write is pending on the word
  void note_cells_changed(int bank, int row);
  void note_flip(int bank, int row, int bit);
  void note_poke(int bank, int row, const Code72& value);

  // quiet state
  bool      idle() const { return events_.empty(); }
  WordState word(uint32_t index) const;
  Outcome   predict_read(uint32_t index, bool detect_only) const;

  // expected host error counters
  uint64_t expected_ce = 0;
  uint64_t expected_ue = 0;
  bool     counts_uncertain = false;

  // read beats checked, and those with more than one allowed value
  uint64_t checked_beats   = 0;
  uint64_t ambiguous_beats = 0;
  void     clear_counts() { expected_ce = expected_ue = 0; counts_uncertain = false; }

 private:
  struct Applied {
    WordState state;
    bool      error = false;
    bool      rmw   = false;
    EccClass  klass = EccClass::Clean;
  };

  Applied   apply(const WordState& before, const WriteEvent& event) const;
  WordState state_before(uint32_t word, size_t position);
  Outcome   outcome(const WordState& state, bool detect_only) const;

  const SramCells&                                                    cells_;
  std::vector<WordState>                                              base_;
  std::unordered_map<uint32_t, std::deque<std::shared_ptr<WriteEvent>>> pending_;
  std::deque<std::shared_ptr<WriteEvent>>                             events_;
  bool                                                                detect_only_ = false;
};

std::string hex64(uint64_t value);
