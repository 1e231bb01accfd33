#include "tmb_ecc_tracker.h"

#include <algorithm>
#include <cstdio>
#include <unordered_map>

namespace tmb {

namespace {

std::string hex_list(const std::vector<uint32_t>& words) {
  std::string text;
  for (size_t i = 0; i < words.size(); i++) {
    char item[16];
    std::snprintf(item, sizeof item, "%s%08x", i ? " " : "", words[i]);
    text += item;
  }
  return text;
}

}  // namespace

EccTracker::EccTracker(int node, uint32_t ecc_slots) : node_(node), ecc_slots_(ecc_slots) { reset(); }

void EccTracker::reset() {
  hypotheses_.assign(1, Hypothesis{EccNodeState(ecc_slots_), 0, 0});
  events_.clear();
  writes_.clear();
  event_base_ = 0;
  write_base_ = 0;
  commands_.clear();
  settled_since_ = now_;
}

void EccTracker::add_event(EccItem item) { events_.push_back(std::move(item)); }

void EccTracker::add_write(EccItem item) { writes_.push_back(std::move(item)); }

void EccTracker::close_run(int array, uint64_t high) {
  for (std::vector<EccItem>* list : {&events_, &writes_}) {
    for (EccItem& item : *list) {
      if (item.run == array && item.high == kOpenEnd) item.high = high;
    }
  }
  for (Hypothesis& hypothesis : hypotheses_) {
    for (int slot = 0; slot < kEccMaxSlots; slot++) {
      if (hypothesis.held_run[slot] != array || hypothesis.held_high[slot] != kOpenEnd) continue;
      hypothesis.held_high[slot] = high;
    }
  }
}

void EccTracker::cut_run(int array, uint64_t position, uint64_t high) {
  auto first_cut = [&](const std::vector<EccItem>& list) {
    size_t cut = list.size();
    while (cut > 0 && list[cut - 1].run == array && list[cut - 1].high == kOpenEnd && list[cut - 1].position >= position) cut--;
    return cut;
  };
  const uint64_t event_cut = event_base_ + first_cut(events_);
  const uint64_t write_cut = write_base_ + first_cut(writes_);
  std::vector<Hypothesis> kept;
  for (const Hypothesis& hypothesis : hypotheses_) {
    if (hypothesis.event_position <= event_cut && hypothesis.write_position <= write_cut) kept.push_back(hypothesis);
  }
  if (kept.empty()) {
    errors_.push_back("node " + std::to_string(node_) + ": every placement had taken events of the run of array " +
                      std::to_string(array) + " from beyond its stop point");
    for (Hypothesis& hypothesis : hypotheses_) {
      hypothesis.event_position = std::min(hypothesis.event_position, event_cut);
      hypothesis.write_position = std::min(hypothesis.write_position, write_cut);
    }
    kept = hypotheses_;
  }
  hypotheses_.swap(kept);
  events_.resize(event_cut - event_base_);
  writes_.resize(write_cut - write_base_);
  close_run(array, high);
}

uint64_t EccTracker::add_command(const Packet& request, uint64_t low) {
  EccCommand command;
  command.id = next_id_++;
  command.request = request;
  command.low = low;
  commands_.push_back(command);
  return command.id;
}

void EccTracker::answer(uint64_t id, const std::optional<Packet>& response, uint64_t at) {
  // A node decodes in command order, so every command up to this one was decoded before its answer. A
  // response dropped by rule tells only that the command ran, some time after the drop.
  for (EccCommand& command : commands_) {
    if (response) command.high = std::min(command.high, at);
    if (command.id != id) continue;
    command.answered = true;
    command.seen = response;
    if (!response) command.high = std::min(command.high, at + kDroppedDecode);
    break;
  }
  while (!commands_.empty() && commands_.front().answered && commands_.front().high <= std::max(at, now_)) {
    resolve_front();
  }
}

bool EccTracker::settings_open() const {
  return std::any_of(commands_.begin(), commands_.end(), [](const EccCommand& command) {
    return command.request.opcode() == TMB_OP_SET_ECC || command.request.opcode() == TMB_OP_CLEAR_ECC;
  });
}

std::optional<Bits> EccTracker::next_write_flips(int slot) const {
  if (settings_open()) return std::nullopt;
  std::optional<Bits> agreed;
  for (const Hypothesis& hypothesis : hypotheses_) {
    EccNodeState state = hypothesis.state;
    for (uint64_t position = hypothesis.write_position; position < write_base_ + writes_.size(); position++) {
      const EccItem& item = writes_.at(position - write_base_);
      state.write(item.slot, item.take);
    }
    const Bits flips = state.write(slot, false);
    if (agreed && *agreed != flips) return std::nullopt;
    agreed = flips;
  }
  return agreed;
}

bool EccTracker::settled() const { return hypotheses_.size() == 1 && commands_.empty() && events_.empty() && writes_.empty(); }

std::optional<bool> EccTracker::all(const std::function<bool(const EccNodeState&)>& property) const {
  const bool first = property(hypotheses_.front().state);
  for (const Hypothesis& hypothesis : hypotheses_) {
    if (property(hypothesis.state) != first) return std::nullopt;
  }
  return first;
}

bool EccTracker::any(const std::function<bool(const EccNodeState&)>& property) const {
  return std::any_of(hypotheses_.begin(), hypotheses_.end(),
                     [&](const Hypothesis& hypothesis) { return property(hypothesis.state); });
}

std::vector<std::string> EccTracker::take_errors() {
  std::vector<std::string> result;
  result.swap(errors_);
  return result;
}

std::vector<std::string> EccTracker::take_notes() {
  std::vector<std::string> result;
  result.swap(notes_);
  return result;
}

// CONSUMPTION
bool EccTracker::apply_write(Hypothesis& hypothesis, const EccItem& item, std::string* why) const {
  if (item.take) {
    hypothesis.state.write(item.slot, true);
    return true;
  }
  const EccInjection before = hypothesis.state.arrays[item.slot].injection;
  const Bits flips = hypothesis.state.write(item.slot, false);
  if (flips == item.flips) return true;
  if (why) {
    *why = "the functional write of cycle " + std::to_string(item.cycle) + " inverted stored columns " +
           item.flips.hex() + " where the injection setting " + std::to_string(before.word()) + " gives " + flips.hex();
  }
  return false;
}

// Every way of consuming the event items from the hypothesis's position up to (not including) up_to
void EccTracker::apply_events(std::vector<Hypothesis>& out, const Hypothesis& from, uint64_t up_to) const {
  std::vector<Hypothesis> current{from};
  for (uint64_t position = from.event_position; position < up_to; position++) {
    const EccItem& item = events_.at(position - event_base_);
    std::vector<Hypothesis> next;
    for (const Hypothesis& hypothesis : current) {
      for (const std::vector<EccEvent>& alternative : item.alternatives) {
        Hypothesis branch = hypothesis;
        for (const EccEvent& event : alternative) {
          if (!branch.state.count(event)) continue;
          branch.held_low[event.slot] = item.low;
          branch.held_high[event.slot] = item.high;
          branch.held_run[event.slot] = item.run;
        }
        branch.event_position = position + 1;
        next.push_back(std::move(branch));
      }
    }
    current.swap(next);
    // Alternatives that end in one state are one hypothesis
    std::vector<Hypothesis> unique;
    for (Hypothesis& hypothesis : current) {
      const bool seen =
          std::any_of(unique.begin(), unique.end(), [&](const Hypothesis& other) { return other == hypothesis; });
      if (!seen) unique.push_back(std::move(hypothesis));
    }
    current.swap(unique);
  }
  out.insert(out.end(), current.begin(), current.end());
}

void EccTracker::keep(std::vector<Hypothesis> next, const std::string& where) {
  // Merge identical hypotheses
  std::unordered_map<size_t, std::vector<size_t>> buckets;
  std::vector<Hypothesis> unique;
  for (Hypothesis& hypothesis : next) {
    const size_t key = hypothesis.state.hash() ^ (hypothesis.event_position * 0x9E3779B97F4A7C15ull) ^
                       (hypothesis.write_position * 0xC2B2AE3D27D4EB4Full);
    std::vector<size_t>& bucket = buckets[key];
    bool found = false;
    for (size_t index : bucket) {
      if (unique[index] == hypothesis) {
        found = true;
        break;
      }
    }
    if (found) continue;
    bucket.push_back(unique.size());
    unique.push_back(std::move(hypothesis));
  }
  if (unique.size() > limit) {
    errors_.push_back("node " + std::to_string(node_) + ": " + std::to_string(unique.size()) + " placements of its ECC " +
                      "events, writes and commands remain after " + where + ", more than the " +
                      std::to_string(limit) + " the testbench follows; the test leaves too much to timing");
    unique.resize(limit);
  }
  if (unique.empty()) return;
  hypotheses_.swap(unique);
  settled_since_ = now_;
  drop_consumed();
}

void EccTracker::drop_consumed() {
  uint64_t events = kOpenEnd;
  uint64_t writes = kOpenEnd;
  for (const Hypothesis& hypothesis : hypotheses_) {
    events = std::min(events, hypothesis.event_position);
    writes = std::min(writes, hypothesis.write_position);
  }
  if (events > event_base_) {
    events_.erase(events_.begin(), events_.begin() + static_cast<long>(events - event_base_));
    event_base_ = events;
  }
  if (writes > write_base_) {
    writes_.erase(writes_.begin(), writes_.begin() + static_cast<long>(writes - write_base_));
    write_base_ = writes;
  }
}

void EccTracker::advance(uint64_t now) {
  now_ = now;
  while (!commands_.empty() && commands_.front().answered && commands_.front().high <= now) resolve_front();
  if (!commands_.empty()) return;

  // Every later command is decoded after now, so whatever reached the state before now comes first
  const uint64_t event_end = event_base_ + events_.size();
  const uint64_t write_end = write_base_ + writes_.size();
  uint64_t event_forced = event_base_;
  while (event_forced < event_end && events_[event_forced - event_base_].high < now) event_forced++;
  uint64_t write_forced = write_base_;
  while (write_forced < write_end && writes_[write_forced - write_base_].high < now) write_forced++;
  bool work = false;
  for (const Hypothesis& hypothesis : hypotheses_) {
    work = work || hypothesis.event_position < event_forced || hypothesis.write_position < write_forced;
  }
  if (!work) return;

  std::vector<Hypothesis> next;
  std::string why;
  for (const Hypothesis& hypothesis : hypotheses_) {
    std::vector<Hypothesis> consumed;
    if (hypothesis.event_position < event_forced) {
      apply_events(consumed, hypothesis, event_forced);
    } else {
      consumed.push_back(hypothesis);
    }
    for (Hypothesis& branch : consumed) {
      bool alive = true;
      while (alive && branch.write_position < write_forced) {
        alive = apply_write(branch, writes_[branch.write_position - write_base_], &why);
        branch.write_position++;
      }
      if (alive) next.push_back(std::move(branch));
    }
  }
  if (next.empty()) {
    errors_.push_back("node " + std::to_string(node_) + ": " + why);
    // Go on without the writes, so that one fault is reported once
    for (Hypothesis& hypothesis : hypotheses_) {
      hypothesis.write_position = std::max(hypothesis.write_position, write_forced);
    }
    drop_consumed();
    return;
  }
  keep(std::move(next), "cycle " + std::to_string(now));
}

// An event's entry enters the log from its holding register at the earliest in the clock after the
// event is counted, and later only while the log is full or other holding registers go first, one per
// clock in turn. At a decode from decode_low on, an entry whose event was counted too early to be held
// has entered the log when there is room. One that can still be held has entered or not, and with
// branch both are kept. Without it the entry stays held, for a command that neither reads nor empties
// the log, so that the two never split the placements.
// The decode comes before decode_high. A CLEAR_ECC empties the held entry of a masked array
// (emptied_mask) that is still held in its decode clock, and no number is taken, so such an entry has
// entered only when the clock after its earliest count can come before the last decode clock.
void EccTracker::settle(std::vector<Hypothesis>& out, const Hypothesis& from, uint64_t decode_low, uint64_t decode_high,
                        bool branch, uint32_t emptied_mask) const {
  const uint64_t turn = static_cast<uint64_t>(__builtin_popcount(ecc_slots_));
  uint32_t entered = 0;
  uint32_t open = 0;
  for (int slot = 0; slot < kEccMaxSlots; slot++) {
    if (!from.state.arrays[slot].holding) continue;
    const uint32_t bit = 1u << slot;
    const uint64_t high = from.held_high[slot];
    if (high != kOpenEnd && high + turn < decode_low) {
      entered |= bit;
    } else if (!(emptied_mask & bit) || from.held_low[slot] + 2 < decode_high) {
      open |= bit;
    }
  }
  if (!branch) open = 0;
  for (uint32_t subset = open;; subset = (subset - 1) & open) {
    Hypothesis settled = from;
    settled.state.settle(entered | subset);
    out.push_back(std::move(settled));
    if (subset == 0) break;
  }
}

// COMMANDS
namespace {

// An item that can be the one event in a holding register of the masked arrays
bool emptied(const EccItem& item, uint32_t mask) {
  bool single = false;
  for (const std::vector<EccEvent>& alternative : item.alternatives) {
    if (alternative.size() > 1) return false;
    if (alternative.size() == 1 && (mask & (1u << alternative.front().slot))) single = true;
  }
  return single;
}

}  // namespace

bool EccTracker::resolve_front() {
  const EccCommand command = commands_.front();
  commands_.erase(commands_.begin());
  const Packet& request = command.request;
  const uint32_t opcode = request.opcode();
  const uint32_t mask = request.slot_mask();
  const bool checked = command.seen.has_value() && (opcode == TMB_OP_READ_ECC || opcode == TMB_OP_READ_STATUS);

  // The command's effect on one placement; false when the response contradicts it
  std::vector<std::vector<uint32_t>> predictions;
  auto act = [&](const Hypothesis& hypothesis, std::vector<Hypothesis>& out, bool check) {
    switch (opcode) {
      case TMB_OP_SET_ECC: {
        Hypothesis after = hypothesis;
        after.state.set(mask, request.payload[0], request.payload[1]);
        out.push_back(std::move(after));
        return;
      }
      case TMB_OP_CLEAR_ECC: {
        Hypothesis after = hypothesis;
        after.state.clear(mask);
        out.push_back(std::move(after));
        return;
      }
      case TMB_OP_READ_ECC: {
        Hypothesis after = hypothesis;
        Hypothesis late = hypothesis;
        const int slot = __builtin_ctz(mask);
        const std::vector<uint32_t> early_words = after.state.read(slot, request.payload[0], false);
        const std::vector<uint32_t> late_words = late.state.read(slot, request.payload[0], true);
        if (check) {
          const std::vector<uint32_t>& seen = command.seen->payload;
          if (seen != early_words && seen != late_words) {
            if (predictions.size() < 3 &&
                std::find(predictions.begin(), predictions.end(), early_words) == predictions.end()) {
              predictions.push_back(early_words);
            }
            return;
          }
        }
        out.push_back(std::move(after));
        return;
      }
      case TMB_OP_READ_STATUS: {
        const uint32_t bits = (hypothesis.state.alarm() ? TMB_NODE_ECC_ALARM : 0u) |
                              (hypothesis.state.any_uncorrectable() ? TMB_NODE_ECC_UNCORRECTABLE : 0u);
        if (check && !command.seen->payload.empty()) {
          const uint32_t seen = command.seen->payload[0] & (TMB_NODE_ECC_ALARM | TMB_NODE_ECC_UNCORRECTABLE);
          if (seen != bits) {
            if (predictions.size() < 3 && std::find(predictions.begin(), predictions.end(),
                                                    std::vector<uint32_t>{bits}) == predictions.end()) {
              predictions.push_back({bits});
            }
            return;
          }
        }
        out.push_back(hypothesis);
        return;
      }
      default: out.push_back(hypothesis); return;
    }
  };

  const uint64_t event_end = event_base_ + events_.size();
  const uint64_t write_end = write_base_ + writes_.size();
  std::vector<Hypothesis> next;
  std::vector<Hypothesis> unchecked;  // every placement, for going on after a mismatch
  std::string why;
  for (const Hypothesis& hypothesis : hypotheses_) {
    // An event reaching the state in the decode clock comes after the command, except that SET_ECC's
    // logging enable applies from the next clock, and a write in the decode clock comes before it
    const bool event_first = opcode == TMB_OP_SET_ECC;
    uint64_t event_forced = hypothesis.event_position;
    while (event_forced < event_end && (events_[event_forced - event_base_].high < command.low ||
                                        (event_first && events_[event_forced - event_base_].high == command.low))) {
      event_forced++;
    }
    uint64_t event_allowed = event_forced;
    while (event_allowed < event_end && events_[event_allowed - event_base_].low < command.high) event_allowed++;
    uint64_t write_forced = hypothesis.write_position;
    while (write_forced < write_end && writes_[write_forced - write_base_].high <= command.low) write_forced++;
    uint64_t write_allowed = write_forced;
    while (write_allowed < write_end && writes_[write_allowed - write_base_].low < command.high) write_allowed++;

    std::vector<Hypothesis> partial;
    apply_events(partial, hypothesis, event_forced);

    // READ_STATUS changes nothing, so it only filters: a placement survives, consumed no further than it
    // must be, when some placement of the open items gives the bits seen. This keeps the long runs of
    // an ECC-view run from multiplying the placements at every poll.
    if (opcode == TMB_OP_READ_STATUS) {
      for (const Hypothesis& start : partial) {
        Hypothesis base = start;
        bool alive = true;
        while (alive && base.write_position < write_forced) {
          alive = apply_write(base, writes_[base.write_position - write_base_], &why);
          base.write_position++;
        }
        if (!alive) continue;
        std::vector<Hypothesis> reach{base};
        bool match = false;
        for (uint64_t event_position = event_forced; !match; event_position++) {
          for (const Hypothesis& candidate : reach) {
            std::vector<Hypothesis> seen;
            act(candidate, seen, checked);
            match = match || !seen.empty();
          }
          if (event_position >= event_allowed || match) break;
          std::vector<Hypothesis> advanced;
          for (const Hypothesis& candidate : reach) apply_events(advanced, candidate, event_position + 1);
          reach.swap(advanced);
        }
        if (match) next.push_back(base);
        if (checked && unchecked.size() < limit) unchecked.push_back(base);
      }
      continue;
    }

    auto place_settled = [&](Hypothesis branch) {
      bool alive = true;
      while (alive && branch.write_position < write_forced) {
        alive = apply_write(branch, writes_[branch.write_position - write_base_], &why);
        branch.write_position++;
      }
      while (alive) {
        act(branch, next, checked);
        if (checked && unchecked.size() < limit) act(branch, unchecked, false);
        if (branch.write_position >= write_allowed) break;
        alive = apply_write(branch, writes_[branch.write_position - write_base_], &why);
        branch.write_position++;
      }
    };
    auto place = [&](const Hypothesis& start) {
      std::vector<Hypothesis> settled;
      settle(settled, start, command.low, command.high, opcode == TMB_OP_READ_ECC || opcode == TMB_OP_CLEAR_ECC,
             opcode == TMB_OP_CLEAR_ECC ? mask : 0u);
      for (Hypothesis& branch : settled) place_settled(std::move(branch));
    };
    for (uint64_t event_position = event_forced;; event_position++) {
      for (const Hypothesis& start : partial) place(start);
      if (event_position >= event_allowed) break;

      // CLEAR_ECC empties a holding register whose event waits there in its decode clock. That event
      // is neither counted nor logged and takes no number. One event of a masked array at the split
      // can be that one.
      if (opcode == TMB_OP_CLEAR_ECC && emptied(events_[event_position - event_base_], mask)) {
        for (const Hypothesis& start : partial) {
          Hypothesis skipped = start;
          skipped.event_position = event_position + 1;
          place(skipped);
        }
      }
      std::vector<Hypothesis> advanced;
      for (const Hypothesis& start : partial) apply_events(advanced, start, event_position + 1);
      partial.swap(advanced);
    }
  }

  const std::string where = std::string(opcode_name(opcode)) + " (" + request.describe() + ")";
  if (next.empty()) {
    std::string text = "node " + std::to_string(node_) + ": no placement of the ECC events, writes and commands " +
                       "explains the response to " + where;
    if (command.seen) text += "\n    seen   " + hex_list(command.seen->payload);
    for (const std::vector<uint32_t>& words : predictions) text += "\n    model  " + hex_list(words);
    if (predictions.empty() && !why.empty()) text += "\n    " + why;
    errors_.push_back(text);
    // Go on from every placement, without the command's effect on the state when it reads
    if (!unchecked.empty()) keep(std::move(unchecked), where);
    return false;
  }
  keep(std::move(next), where);
  return true;
}

}  // namespace tmb
