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

#include "cover.h"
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
  int64_t              addr_cycle        = -1;
  int64_t              first_valid_cycle = -1;
  int64_t              resp_cycle        = -1;
  uint32_t             bresp             = 0;
  int                  beats_done        = 0;
  bool                 detect_only       = false;
  bool                 detect_either     = false;  // in flight across a mode change
  std::vector<int64_t> beat_cycles;                // R handshake of every beat
  std::vector<uint64_t> beat_data;                 // RDATA of every beat
  std::vector<uint32_t> beat_resp;                 // RRESP of every beat

  std::vector<std::shared_ptr<WriteEvent>> events;

  int beats() const { return int(len) + 1; }
};

using TxnPtr = std::shared_ptr<AxiTxn>;

// ============================================================================
// Word state and write events
// ============================================================================

struct WordState {
  uint64_t data  = 0;  // logical contents, last written
  Code72   raw;        // cells of the home row as the fault map leaves them
  uint8_t  flips = 0;  // soft errors since the word was last written

  // other contents a partial write of unknown outcome may have left
  std::vector<uint64_t> alternatives;

  // other cells a scrub write-back may have left, with the same data
  std::vector<Code72> scrubbed;

  bool holds(uint64_t value) const;
};

// ECC classes a read may have had, as a mask
enum : uint8_t { ClassClean = 1, ClassCorrected = 2, ClassUncorrectable = 4 };

struct WriteEvent {
  TxnPtr   txn;
  uint32_t word     = 0;
  uint64_t data     = 0;
  uint8_t  strb     = 0;
  int64_t  cycle    = -1;  // handshake of the last merged beat
  bool     complete = false;

  // cached result, valid once complete and applied in order
  bool      applied  = false;
  WordState after;
  bool      error    = false;
  bool      rmw      = false;
  bool      risky    = false;  // the read may fail or pass, the B response decides
  bool      resolved = false;
  uint8_t   classes  = ClassClean;
  EccClass  klass    = EccClass::Clean;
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

  // While the scrub runs, a word read correctable at one bit may have been
  // written back corrected at any instant, so every read and partial write
  // is checked against each cell state the word may hold.
  void                set_scrub(bool on) { scrub_on_ = on; }
  bool                scrub_on() const { return scrub_on_; }
  std::vector<Code72> cell_states(uint32_t word, const WordState& state) const;
  bool                pending(uint32_t word) const { return pending_.count(word) != 0; }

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
  void note_soft_errors(uint32_t word, int count);

  // Strict: the March is off and words the repair loop cannot have touched
  // follow their home row exactly. Otherwise a word with faulty cells may
  // read the last written value (repaired, or through the fault table) or,
  // with two or more faulty cells, a flagged error.
  void set_strict(bool on) { strict_ = on; }
  bool strict() const { return strict_; }
  void touch(uint32_t word) { touched_[word] = 1; }
  bool touched(uint32_t word) const { return touched_[word] != 0; }
  int  allowance(uint32_t word, const WordState& state) const;
  bool loose(uint32_t word, const WordState& state, EccClass strict_class) const;

  // quiet state
  bool      idle() const { return events_.empty(); }
  WordState word(uint32_t index) const;

  // expected host error counters, each at least expected and at most
  // expected plus slack
  uint64_t expected_ce      = 0;
  uint64_t expected_ue      = 0;
  uint64_t ce_slack         = 0;
  uint64_t ue_slack         = 0;
  bool     counts_uncertain = false;
  void     clear_counts() {
    expected_ce = expected_ue = ce_slack = ue_slack = 0;
    counts_uncertain = false;
  }
  void clear_ce() { expected_ce = ce_slack = 0; }
  void clear_ue() { expected_ue = ue_slack = 0; }

  Cover cover;

  // read beats checked, those with more than one allowed value, and those
  // accepted by the repair rule only
  uint64_t checked_beats   = 0;
  uint64_t ambiguous_beats = 0;
  uint64_t loose_beats     = 0;

 private:
  struct Applied {
    WordState state;
    bool      error   = false;
    bool      rmw     = false;
    bool      risky   = false;
    uint8_t   classes = ClassClean;
    EccClass  klass   = EccClass::Clean;
  };

  Applied   apply(const WordState& before, const WriteEvent& event) const;
  WordState merged_state(uint32_t word, const WordState& before, const WriteEvent& event) const;
  void      resolve(const std::shared_ptr<WriteEvent>& event, bool passed);
  void      count(uint8_t classes);
  WordState state_before(uint32_t word, size_t position);
  Outcome   outcome(const WordState& state, bool detect_only) const;
  bool      scrub_write(uint32_t word, const Code72& raw, Code72& written) const;

  const SramCells&                                                    cells_;
  std::vector<WordState>                                              base_;
  std::unordered_map<uint32_t, std::deque<std::shared_ptr<WriteEvent>>> pending_;
  std::deque<std::shared_ptr<WriteEvent>>                             events_;
  bool                                                                detect_only_ = false;
  bool                                                                strict_      = false;
  bool                                                                scrub_on_    = true;
  std::vector<uint8_t>                                                touched_;
};

// ============================================================================
// Diagnosis predictions
// ============================================================================

// What the repair path must show for findings, at transaction level: the
// bank's event queue with its hand-off to the scrub's demand queue, one
// merged report per diagnostic pair, and the flag of a word whose pair
// proved no bit with the syndrome that asked for it.
class DiagModel {
 public:
  static constexpr int     kEventDepth     = 2;
  static constexpr int     kDemandDepth    = 4;
  static constexpr int64_t kFlagHoldOff    = 65536;
  static constexpr int     kReportsPerPair = 1;

  enum class EventFate { Merged, Queued, ToScrub, Lost };

  // An uncorrectable host read event of a bank, with the events still
  // waiting in its queue and in the scrub's demand queue. Waiting events
  // leave only when take_event or take_demand says so.
  EventFate uncorrectable_event(int bank, int row);
  void      take_event(int bank);
  void      take_demand();
  int       lost() const { return lost_; }
  int       handed_to_scrub() const { return to_scrub_; }

  // Flag of a word whose pair proved no bit, and whether a later
  // uncorrectable read of it asks for a pair. A read whose event absorbed a
  // readable read of the word in its bank queue counts as seen readable.
  void flag(uint32_t word, uint8_t syndrome, int64_t cycle);
  void clear_flag(uint32_t word) { flags_.erase(word); }
  bool asks_pair(uint32_t word, uint8_t syndrome, int64_t cycle, bool seen_readable = false) const;

 private:
  struct Flag {
    uint8_t syndrome = 0;
    int64_t cycle    = 0;
  };
  std::deque<int>                   queue_[kBanks];
  std::deque<std::pair<int, int>>   demand_;  // bank, row
  std::unordered_map<uint32_t, Flag> flags_;
  int                               lost_     = 0;
  int                               to_scrub_ = 0;
};

std::string hex64(uint64_t value);
