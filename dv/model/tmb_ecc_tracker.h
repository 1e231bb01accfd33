#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <limits>
#include <optional>
#include <string>
#include <vector>

#include "tmb_ecc.h"
#include "tmb_packet.h"

namespace tmb {

constexpr uint64_t kOpenEnd = std::numeric_limits<uint64_t>::max();
// Clocks within which a command whose response was dropped by rule has been decoded
constexpr uint64_t kDroppedDecode = 4000;

// Something that reaches a node's ECC state in one clock of a known span [low, high]
struct EccItem {
  uint64_t low = 0;
  uint64_t high = kOpenEnd;
  int run = -1;  // array of the ECC-view run it belongs to, -1 for functional traffic
  uint64_t position = 0;  // operation of that run that made it
  uint64_t cycle = 0;  // cycle it was seen, for messages

  // Events: one event, an event that may or may not happen, or a group of alternative event lists
  std::vector<std::vector<EccEvent>> alternatives;

  // Writes: the stored columns a functional write inverted, or a test write that took a next-write
  // injection (take)
  int slot = 0;
  Bits flips;
  bool take = false;
};

// A node command that reads or writes the ECC state, in node order
struct EccCommand {
  uint64_t id = 0;
  Packet request;
  uint64_t low = 0;          // no decode before this cycle
  uint64_t high = kOpenEnd;  // decoded before this cycle, once known
  bool answered = false;
  std::optional<Packet> seen;  // the response, when it came
};

// The ECC state of one node as the testbench can know it. The design's timing leaves open when an
// event, a write or a command reaches the state, within spans that the specification bounds, so the
// tracker keeps every state that some placement allows (a hypothesis) and drops those that a response
// or a write contradicts. Events and writes commute, so each has its own queue and position.
class EccTracker {
 public:
  EccTracker(int node, uint32_t ecc_slots);

  int node() const { return node_; }
  void reset();  // core reset: one clean state, nothing pending

  // Items and commands
  void add_event(EccItem item);
  void add_write(EccItem item);
  // Sets the high end of every open item of an ECC-view run (the testbench saw the run end)
  void close_run(int array, uint64_t high);
  // A run abandoned at a stop point: its open items from that operation on never happen, and the rest
  // have happened by high. They are the last items of their node.
  void cut_run(int array, uint64_t position, uint64_t high);
  uint64_t add_command(const Packet& request, uint64_t low);
  // The response of a command, or none when it was dropped by rule; at is the cycle it came
  void answer(uint64_t id, const std::optional<Packet>& response, uint64_t at);
  // Consumes what every later command must see, at cycle now
  void advance(uint64_t now);

  // What is known
  bool settled() const;  // one hypothesis, no open item or command
  const EccNodeState& state() const { return hypotheses_.front().state; }
  size_t hypotheses() const { return hypotheses_.size(); }
  // A property every hypothesis has; nullopt when they differ
  std::optional<bool> all(const std::function<bool(const EccNodeState&)>& property) const;
  bool any(const std::function<bool(const EccNodeState&)>& property) const;
  bool commands_open() const { return !commands_.empty(); }
  // A SET_ECC or CLEAR_ECC not yet placed, which may change an injection setting
  bool settings_open() const;
  // The stored columns that the next functional write of a slot inverts, after the writes already
  // queued, when no SET_ECC or CLEAR_ECC is open and every hypothesis agrees
  std::optional<Bits> next_write_flips(int slot) const;
  bool items_open() const { return !events_.empty() || !writes_.empty(); }
  uint64_t settled_since() const { return settled_since_; }

  // Failures found while resolving, taken by the caller
  std::vector<std::string> take_errors();
  std::vector<std::string> take_notes();
  size_t limit = 4096;  // hypotheses kept per node

 private:
  struct Hypothesis {
    EccNodeState state;
    uint64_t event_position = 0;  // absolute index of the next event item
    uint64_t write_position = 0;
    // Per array, the first and the last clock in which the event in its holding register can have been
    // counted, and the ECC-view run it came from, until that run's end is known
    std::array<uint64_t, kEccMaxSlots> held_low{};
    std::array<uint64_t, kEccMaxSlots> held_high{};
    std::array<int, kEccMaxSlots> held_run{-1, -1, -1, -1};
    bool operator==(const Hypothesis& other) const {
      return event_position == other.event_position && write_position == other.write_position &&
             held_low == other.held_low && held_high == other.held_high && held_run == other.held_run &&
             state == other.state;
    }
  };
  void settle(std::vector<Hypothesis>& out, const Hypothesis& from, uint64_t decode_low, uint64_t decode_high,
              bool branch, uint32_t emptied_mask) const;
  bool resolve_front();
  bool apply_write(Hypothesis& hypothesis, const EccItem& item, std::string* why) const;
  void apply_events(std::vector<Hypothesis>& out, const Hypothesis& from, uint64_t up_to) const;
  void keep(std::vector<Hypothesis> next, const std::string& where);
  void drop_consumed();

  int node_;
  uint32_t ecc_slots_;
  std::vector<Hypothesis> hypotheses_;
  std::vector<EccItem> events_;  // from event_base_
  std::vector<EccItem> writes_;  // from write_base_
  uint64_t event_base_ = 0;
  uint64_t write_base_ = 0;
  std::vector<EccCommand> commands_;
  uint64_t next_id_ = 1;
  uint64_t now_ = 0;
  uint64_t settled_since_ = 0;
  std::vector<std::string> errors_;
  std::vector<std::string> notes_;
};

}  // namespace tmb
