// ----------------------------------------------------------------------------
// ref_model.cpp : expected responses, contents and error counts
// ----------------------------------------------------------------------------

#include "ref_model.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "%016llx", static_cast<unsigned long long>(value));
  return text;
}

namespace {

uint64_t byte_mask(uint8_t strb) {
  uint64_t mask = 0;
  for (int lane = 0; lane < 8; ++lane) {
    if ((strb >> lane) & 1) mask |= 0xFFULL << (8 * lane);
  }
  return mask;
}

uint64_t merge(uint64_t old_data, uint64_t new_data, uint8_t strb) {
  uint64_t mask = byte_mask(strb);
  return (old_data & ~mask) | (new_data & mask);
}

const char* class_name(EccClass klass) {
  switch (klass) {
    case EccClass::Clean:     return "clean";
    case EccClass::Corrected: return "corrected";
    default:                  return "uncorrectable";
  }
}

}  // namespace

RefModel::RefModel(const SramCells& cells) : cells_(cells), base_(kWords), touched_(kWords, 0) {}

bool WordState::holds(uint64_t value) const {
  if (value == data) return true;
  for (uint64_t other : alternatives) {
    if (other == value) return true;
  }
  return false;
}

// ============================================================================
// Address rules
// ============================================================================

bool RefModel::supported(const AxiTxn& txn) {
  if (txn.size > 3) return false;
  if (txn.burst == BurstIncr) return true;
  if (txn.burst != BurstWrap) return false;
  uint32_t beats = txn.len + 1;
  return beats == 2 || beats == 4 || beats == 8 || beats == 16;
}

std::vector<uint32_t> RefModel::beat_addresses(const AxiTxn& txn) {
  std::vector<uint32_t> result;
  uint32_t beats = txn.len + 1;
  uint32_t bytes = 1u << (txn.size > 3 ? 3 : txn.size);

  if (txn.burst == BurstWrap) {
    uint32_t start = txn.addr & ~(bytes - 1);
    uint32_t total = bytes * beats;
    uint32_t lower = start & ~(total - 1);
    for (uint32_t beat = 0; beat < beats; ++beat) {
      result.push_back((lower + ((start - lower + beat * bytes) & (total - 1))) & kAddrMask);
    }
    return result;
  }

  uint32_t aligned = txn.addr & ~(bytes - 1);
  for (uint32_t beat = 0; beat < beats; ++beat) {
    result.push_back((beat == 0 ? txn.addr : aligned + beat * bytes) & kAddrMask);
  }
  return result;
}

uint8_t RefModel::lane_mask(uint32_t address, uint32_t size) {
  uint32_t bytes = 1u << size;
  uint32_t low   = address & 7u;
  uint32_t high  = ((address & ~(bytes - 1)) & 7u) + bytes - 1;
  uint8_t  mask  = 0;
  for (uint32_t lane = low; lane <= high; ++lane) mask = uint8_t(mask | (1u << lane));
  return mask;
}

// ============================================================================
// Memory state
// ============================================================================

void RefModel::reset_memory() {
  events_.clear();
  pending_.clear();
  std::fill(touched_.begin(), touched_.end(), 0);
  Code72 zero = hsiao::encode(0);
  for (uint32_t index = 0; index < kWords; ++index) {
    int bank = bank_of(index);
    int row  = row_of(index);
    base_[index].data  = 0;
    base_[index].flips = 0;
    base_[index].alternatives.clear();
    base_[index].scrubbed.clear();
    base_[index].raw = cells_.faults().write_effect(bank, row, cells_.peek(bank, row), zero);
  }
  clear_counts();
}

// The write-back of a scrub slot that read the cells correctable at one bit.
bool RefModel::scrub_write(uint32_t word, const Code72& raw, Code72& written) const {
  Decoded read = hsiao::decode(raw);
  if (read.klass != EccClass::Corrected) return false;
  written = cells_.faults().write_effect(bank_of(word), row_of(word), raw, hsiao::encode(read.data));
  return true;
}

// The cells as last written or flipped first, then what scrub write-backs
// may have made of them.
std::vector<Code72> RefModel::cell_states(uint32_t word, const WordState& state) const {
  std::vector<Code72> states = {state.raw};
  auto add = [&states](const Code72& value) {
    if (std::find(states.begin(), states.end(), value) == states.end()) states.push_back(value);
  };
  for (const Code72& value : state.scrubbed) add(value);
  if (!scrub_on_) return states;
  for (size_t index = 0; index < states.size() && index < 16; ++index) {
    Code72 written;
    if (scrub_write(word, states[index], written)) add(written);
  }
  return states;
}

// Faulty cells that may serve the word: its home row, and the worst spare
// of its bank once the word may have been moved.
int RefModel::allowance(uint32_t word, const WordState& state) const {
  int bank  = bank_of(word);
  int home  = cells_.faults().faulty_cells(bank, row_of(word));
  int spare = 0;
  if (home > 0 || touched_[word]) {
    for (int row = kHomeRows; row < kPhysRows; ++row) {
      spare = std::max(spare, cells_.faults().faulty_cells(bank, row));
    }
  }
  return std::max(home, spare) + state.flips;
}

bool RefModel::loose(uint32_t word, const WordState& state, EccClass strict_class) const {
  if (allowance(word, state) == 0) return false;
  return !strict_ || touched_[word] || strict_class == EccClass::Uncorrectable ||
         !state.alternatives.empty();
}

WordState RefModel::merged_state(uint32_t word, const WordState& before,
                                 const WriteEvent& event) const {
  WordState result;
  result.data = merge(before.data, event.data, event.strb);
  for (uint64_t other : before.alternatives) {
    uint64_t value = merge(other, event.data, event.strb);
    if (!result.holds(value)) result.alternatives.push_back(value);
  }
  result.raw = cells_.faults().write_effect(bank_of(word), row_of(word), before.raw,
                                            hsiao::encode(result.data));
  return result;
}

RefModel::Applied RefModel::apply(const WordState& before, const WriteEvent& event) const {
  Applied result;
  result.state = before;
  int bank = bank_of(event.word);
  int row  = row_of(event.word);
  const FaultMap& faults = cells_.faults();

  // full write
  if (event.strb == 0xFF) {
    result.state.data  = event.data;
    result.state.flips = 0;
    result.state.alternatives.clear();
    result.state.scrubbed.clear();
    result.state.raw = faults.write_effect(bank, row, before.raw, hsiao::encode(event.data));
    return result;
  }

  // read-modify-write
  result.rmw     = true;
  Decoded read   = hsiao::decode(before.raw);
  result.klass   = read.klass;
  bool detect    = event.txn->detect_only;
  int  allow     = allowance(event.word, before);

  // A word served by the repair loop passes when it reads correctable, and
  // may fail only where its faulty cells allow. The B response decides.
  if (loose(event.word, before, read.klass)) {
    result.risky   = allow >= 2 || detect || event.txn->detect_either;
    result.classes = uint8_t(detect ? ClassClean : (ClassClean | ClassCorrected));
    result.state   = merged_state(event.word, before, event);
    if (result.risky) {
      result.classes = uint8_t(ClassClean | ClassCorrected | ClassUncorrectable);
      result.state.flips = before.flips;
      for (uint64_t value : before.alternatives) {
        if (!result.state.holds(value)) result.state.alternatives.push_back(value);
      }
      if (!result.state.holds(before.data)) result.state.alternatives.push_back(before.data);
    }
    return result;
  }

  // Each cell state the scrub may have left gives one outcome. When some
  // pass and some fail, the B response decides as above.
  bool    passes = false;
  bool    fails  = false;
  uint8_t classes = 0;
  Code72  passing;
  for (const Code72& raw : cell_states(event.word, before)) {
    Decoded state = hsiao::decode(raw);
    // Only a corrected word makes the two modes differ, and the model keeps
    // one state per word, so tests keep such words out of a mode change.
    if (event.txn->detect_either && state.klass == EccClass::Corrected) {
      throw std::runtime_error("model: partial write to a corrected word across a mode change");
    }
    classes |= state.klass == EccClass::Clean       ? ClassClean
               : state.klass == EccClass::Corrected ? ClassCorrected
                                                    : ClassUncorrectable;
    if (state.klass == EccClass::Uncorrectable || (detect && state.syndrome != 0)) {
      fails = true;
    } else if (!passes) {
      passes  = true;
      passing = raw;
      read    = state;
    }
  }
  result.classes = classes;
  result.klass   = read.klass;
  if (!passes) {
    result.error = true;
    return result;
  }
  uint64_t merged = merge(read.data, event.data, event.strb);
  result.state = merged_state(event.word, before, event);
  result.state.raw = faults.write_effect(bank, row, passing, hsiao::encode(merged));
  if (fails) {
    result.risky       = true;
    result.state.flips = before.flips;
    for (uint64_t value : before.alternatives) {
      if (!result.state.holds(value)) result.state.alternatives.push_back(value);
    }
    if (!result.state.holds(before.data)) result.state.alternatives.push_back(before.data);
  }
  return result;
}

WordState RefModel::state_before(uint32_t word, size_t position) {
  WordState state = base_[word];
  auto found = pending_.find(word);
  if (found == pending_.end()) return state;
  auto& list = found->second;

  for (size_t index = 0; index < position && index < list.size(); ++index) {
    WriteEvent& event = *list[index];
    if (event.applied) {
      state = event.after;
      continue;
    }
    Applied result = apply(state, event);
    state = result.state;
    if (event.complete) {
      event.applied = true;
      event.after   = result.state;
      event.error   = result.error;
      event.rmw     = result.rmw;
      event.risky   = result.risky;
      event.classes = result.classes;
      event.klass   = result.klass;
    }
  }
  return state;
}

// The B response tells whether the partial writes of unknown outcome passed.
void RefModel::resolve(const std::shared_ptr<WriteEvent>& event, bool passed) {
  auto&  list     = pending_[event->word];
  size_t position = 0;
  while (position < list.size() && list[position] != event) ++position;
  WordState before = state_before(event->word, position);
  if (passed) {
    event->after = merged_state(event->word, before, *event);
    event->classes = uint8_t(event->txn->detect_only ? ClassClean : (ClassClean | ClassCorrected));
  } else {
    event->after = before;
    event->classes = uint8_t(event->txn->detect_only ? (ClassCorrected | ClassUncorrectable)
                                                     : ClassUncorrectable);
  }
  event->resolved = true;
  for (size_t later = position + 1; later < list.size(); ++later) {
    if (!list[later]->resolved) list[later]->applied = false;
  }
}

WordState RefModel::word(uint32_t index) const {
  WordState state = base_[index];
  auto found = pending_.find(index);
  if (found == pending_.end()) return state;
  for (const auto& event : found->second) state = apply(state, *event).state;
  return state;
}

Outcome RefModel::outcome(const WordState& state, bool detect_only) const {
  Outcome result;
  Decoded read = hsiao::decode(state.raw);
  result.klass = read.klass;
  if (read.klass == EccClass::Clean || (read.klass == EccClass::Corrected && !detect_only)) {
    result.resp = RespOkay;
    result.data = read.data;
  } else {
    result.resp = RespSlvErr;
    result.data = 0;
  }
  return result;
}

void RefModel::count(uint8_t classes) {
  if (classes == ClassCorrected) ++expected_ce;
  else if (classes & ClassCorrected) ++ce_slack;
  if (classes == ClassUncorrectable) ++expected_ue;
  else if (classes & ClassUncorrectable) ++ue_slack;
}

void RefModel::note_cells_changed(int bank, int row) {
  uint32_t index = uint32_t(row) * kBanks + uint32_t(bank);
  if (pending_.count(index)) throw std::runtime_error("model: fault injected under a pending write");
  base_[index].raw = cells_.faults().settle(bank, row, base_[index].raw);
  for (Code72& value : base_[index].scrubbed) value = cells_.faults().settle(bank, row, value);
}

void RefModel::note_flip(int bank, int row, int bit) {
  uint32_t index = uint32_t(row) * kBanks + uint32_t(bank);
  if (pending_.count(index)) throw std::runtime_error("model: bit flipped under a pending write");
  // A slot that read the word before the flip may write it back after it,
  // which removes the flip again.
  WordState&          state  = base_[index];
  std::vector<Code72> before = cell_states(index, state);
  std::vector<Code72> states = before;
  for (Code72& value : states) {
    value.flip_bit(bit);
    value = cells_.faults().settle(bank, row, value);
  }
  if (scrub_on_) {
    for (const Code72& value : before) {
      Code72 written;
      if (scrub_write(index, value, written)) states.push_back(written);
    }
  }
  state.raw = states.front();
  state.scrubbed.clear();
  for (size_t other = 1; other < states.size(); ++other) {
    if (states[other] != state.raw &&
        std::find(state.scrubbed.begin(), state.scrubbed.end(), states[other]) == state.scrubbed.end()) {
      state.scrubbed.push_back(states[other]);
    }
  }
  ++state.flips;
}

// Soft errors in a spare that serves the word.
void RefModel::note_soft_errors(uint32_t word, int count) {
  if (pending_.count(word)) throw std::runtime_error("model: bit flipped under a pending write");
  base_[word].flips = uint8_t(base_[word].flips + count);
}

// A codeword written behind the port counts as written data.
void RefModel::note_poke(int bank, int row, const Code72& value) {
  uint32_t index = uint32_t(row) * kBanks + uint32_t(bank);
  if (pending_.count(index)) throw std::runtime_error("model: cells written under a pending write");
  base_[index].raw  = cells_.faults().settle(bank, row, value);
  base_[index].data = hsiao::decode(value).data;
  base_[index].alternatives.clear();
  base_[index].scrubbed.clear();
  Code72 clean = hsiao::encode(base_[index].data);
  base_[index].flips = uint8_t(__builtin_popcountll(value.data ^ clean.data) +
                               __builtin_popcount(uint32_t(value.check ^ clean.check)));
}

// ============================================================================
// Transactions
// ============================================================================

void RefModel::on_addr(const TxnPtr& txn, int64_t cycle) {
  txn->addr_cycle  = cycle;
  txn->detect_only = detect_only_;
}

// Consecutive beats of one burst in the same word are merged into one access,
// as the port does, because a merged full strobe is a full write.
void RefModel::on_w_beat(const TxnPtr& txn, int beat, int64_t cycle) {
  if (!supported(*txn)) return;
  auto     addresses = beat_addresses(*txn);
  uint32_t address   = addresses[size_t(beat)];
  uint32_t word      = word_of(address);
  uint8_t  strb      = uint8_t(txn->strb[size_t(beat)] & lane_mask(address, txn->size));
  uint64_t data      = txn->data[size_t(beat)];

  if (!txn->events.empty() && !txn->events.back()->complete && txn->events.back()->word == word) {
    auto& event = *txn->events.back();
    cover.hit("narrow_merge");
    event.data  = merge(event.data, data, strb);
    event.strb  = uint8_t(event.strb | strb);
    event.cycle = cycle;
  } else {
    if (!txn->events.empty()) txn->events.back()->complete = true;
    auto event   = std::make_shared<WriteEvent>();
    event->txn   = txn;
    event->word  = word;
    event->data  = data & byte_mask(strb);
    event->strb  = strb;
    event->cycle = cycle;
    txn->events.push_back(event);
    pending_[word].push_back(event);
    events_.push_back(event);
  }
  if (beat == txn->beats() - 1) txn->events.back()->complete = true;
}

std::string RefModel::on_b(const TxnPtr& txn, uint32_t resp, int64_t cycle) {
  txn->resp_cycle = cycle;
  uint32_t expected = RespOkay;
  std::vector<std::shared_ptr<WriteEvent>> risky;

  if (!supported(*txn)) {
    expected = RespSlvErr;
  } else {
    for (const auto& event : txn->events) {
      if (!event->complete) return "B before the last W beat was merged";
      auto& list = pending_[event->word];
      size_t position = 0;
      while (position < list.size() && list[position] != event) ++position;
      if (position == list.size()) return "model lost a write event";
      state_before(event->word, position + 1);
      if (!event->applied) return "model could not apply a write event";

      if (event->risky) risky.push_back(event);
      else if (event->error) expected = RespSlvErr;
      if (event->rmw && event->klass == EccClass::Uncorrectable) touch(event->word);
    }
  }

  // Partial writes of unknown outcome: OKAY means all of them passed, and
  // SLVERR with one of them and no other cause means that one failed.
  if (!risky.empty()) {
    if (resp == RespOkay && expected == RespOkay) {
      for (const auto& event : risky) resolve(event, true);
    } else if (resp == RespSlvErr && expected == RespOkay && risky.size() == 1) {
      resolve(risky.front(), false);
    }
    if (resp == RespSlvErr) expected = RespSlvErr;
  }
  for (const auto& event : txn->events) {
    if (event->rmw) count(event->classes);
  }

  if (resp != expected) {
    return "BRESP " + std::to_string(resp) + " expected " + std::to_string(expected) +
           " (id " + std::to_string(txn->id) + " addr 0x" + hex64(txn->addr).substr(10) + ")";
  }
  return "";
}

// A beat may see a write accepted up to four cycles before its RVALID rose,
// one cycle more than the shortest path from W through the bank to R allows.
std::string RefModel::on_r_beat(const TxnPtr& txn, int beat, uint64_t data, uint32_t resp,
                                int64_t valid_cycle) {
  int64_t latest = valid_cycle - 4;
  if (!supported(*txn)) {
    if (resp != RespSlvErr || data != 0) {
      return "unsupported burst beat " + std::to_string(beat) + " gave resp " +
             std::to_string(resp) + " data " + hex64(data);
    }
    return "";
  }

  uint32_t word = word_of(beat_addresses(*txn)[size_t(beat)]);
  auto found = pending_.find(word);
  size_t lowest = 0;
  size_t highest = 0;
  if (found != pending_.end()) {
    const auto& list = found->second;
    while (lowest < list.size() && list[lowest]->txn->resp_cycle >= 0 &&
           list[lowest]->txn->resp_cycle < txn->addr_cycle) {
      ++lowest;
    }
    highest = lowest;
    while (highest < list.size() && list[highest]->txn->addr_cycle >= 0 &&
           list[highest]->txn->addr_cycle <= latest && list[highest]->cycle <= latest) {
      ++highest;
    }
  }

  std::string candidates;
  uint8_t     classes    = 0;
  bool        was_loose  = false;
  bool        uncorrectable = false;
  for (size_t count = lowest; count <= highest; ++count) {
    WordState written = state_before(word, count);
    for (const Code72& raw : cell_states(word, written)) {
      WordState state = written;
      state.raw       = raw;
      Code72    clean = hsiao::encode(state.data);
      int bad_bits = __builtin_popcountll(state.raw.data ^ clean.data) +
                     __builtin_popcount(uint32_t(state.raw.check ^ clean.check));
      int allow = allowance(word, state);
      for (int mode = 0; mode < (txn->detect_either ? 2 : 1); ++mode) {
        bool    detect   = mode == 0 ? txn->detect_only : !txn->detect_only;
        Outcome expected = outcome(state, detect);
        if (expected.klass == EccClass::Uncorrectable) uncorrectable = true;

        // the last written value with OKAY, or a flagged error where the
        // faulty cells allow one
        if (loose(word, state, expected.klass)) {
          if (resp == RespOkay && state.holds(data)) {
            classes |= uint8_t(detect ? ClassClean : (ClassClean | ClassCorrected));
            was_loose = true;
          }
          if (resp == RespSlvErr && data == 0 && (allow >= 2 || detect)) {
            classes |= uint8_t(allow >= 2 ? ClassUncorrectable : 0);
            classes |= uint8_t(detect ? ClassCorrected : 0);
            was_loose = true;
          }
          candidates += " " + hex64(state.data) + "/repair-loop(" + std::to_string(allow) + " cells)";
          continue;
        }

        // the code detects every double error, so the model must never expect
        // wrong data with OKAY unless three or more bits are bad
        if (expected.resp == RespOkay && expected.data != state.data && bad_bits < 3) {
          return "model expects silently wrong data with " + std::to_string(bad_bits) +
                 " bad bits";
        }
        if (expected.resp == resp && expected.data == data) {
          classes |= expected.klass == EccClass::Clean       ? ClassClean
                     : expected.klass == EccClass::Corrected ? ClassCorrected
                                                             : ClassUncorrectable;
        }
        candidates += " " + std::to_string(expected.resp) + ":" + hex64(expected.data) + "/" +
                      class_name(expected.klass);
      }
    }
  }

  ++checked_beats;
  if (highest > lowest) ++ambiguous_beats;
  if (classes == 0) {
    return "read beat " + std::to_string(beat) + " of id " + std::to_string(txn->id) +
           " word bank " + std::to_string(bank_of(word)) + " row " + std::to_string(row_of(word)) +
           " gave " + std::to_string(resp) + ":" + hex64(data) + ", allowed" + candidates;
  }
  if (was_loose) ++loose_beats;
  if (uncorrectable) touch(word);

  if (classes == ClassClean) cover.hit("ecc_clean");
  if (classes == ClassCorrected) cover.hit("ecc_corrected");
  if (classes == ClassUncorrectable) cover.hit("ecc_uncorrectable");
  count(classes);
  return "";
}

// Events are folded into the base once no outstanding read can miss them.
void RefModel::fold(int64_t oldest_read_cycle) {
  while (!events_.empty()) {
    auto event = events_.front();
    if (!event->complete || event->txn->resp_cycle < 0 ||
        event->txn->resp_cycle >= oldest_read_cycle) {
      break;
    }
    auto& list = pending_[event->word];
    if (list.empty() || list.front() != event) throw std::runtime_error("model: event order");
    state_before(event->word, 1);
    base_[event->word] = event->after;
    list.pop_front();
    if (list.empty()) pending_.erase(event->word);
    events_.pop_front();
    event->txn.reset();
  }
}

// ============================================================================
// Diagnosis predictions
// ============================================================================

// An event of a row already queued merges into it. A new row queues while
// there is room, and otherwise goes to the demand queue as an uncorrectable
// demand, which a corrected demand never keeps out. It is lost only when
// the demand queue holds four uncorrectable words.
DiagModel::EventFate DiagModel::uncorrectable_event(int bank, int row) {
  auto& queue = queue_[bank];
  if (std::find(queue.begin(), queue.end(), row) != queue.end()) return EventFate::Merged;
  if (int(queue.size()) < kEventDepth) {
    queue.push_back(row);
    return EventFate::Queued;
  }
  for (const auto& waiting : demand_) {
    if (waiting.first == bank && waiting.second == row) return EventFate::Merged;
  }
  if (int(demand_.size()) < kDemandDepth) {
    demand_.push_back({bank, row});
    ++to_scrub_;
    return EventFate::ToScrub;
  }
  ++lost_;
  return EventFate::Lost;
}

void DiagModel::take_event(int bank) {
  if (!queue_[bank].empty()) queue_[bank].pop_front();
}

void DiagModel::take_demand() {
  if (!demand_.empty()) demand_.pop_front();
}

void DiagModel::flag(uint32_t word, uint8_t syndrome, int64_t cycle) { flags_[word] = {syndrome, cycle}; }

// A different syndrome asks at once, the same one only after the hold-off
// or once the word was seen readable.
bool DiagModel::asks_pair(uint32_t word, uint8_t syndrome, int64_t cycle, bool seen_readable) const {
  auto found = flags_.find(word);
  if (found == flags_.end() || seen_readable) return true;
  if (found->second.syndrome != syndrome) return true;
  return cycle - found->second.cycle >= kFlagHoldOff;
}
