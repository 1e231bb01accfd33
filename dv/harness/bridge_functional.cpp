#include <algorithm>

#include "model_bridge.h"

namespace tmb {

namespace {

// Events reach the log at most this many clocks after the read's data appears
constexpr uint64_t kEventDelay = 3;
// Clocks from an alarm change to irq_ecc and the STATUS snapshot, with one of margin
constexpr uint64_t kAlarmDelay = 4;

Bits row_bits(const RowBits& row, int width) { return to_bits(row).masked(width); }

Bits write_data_of(const SlotDesc& desc, const Bits& data) { return data.masked(desc.data_width()); }

std::string describe_result(const FunctionalResult& result) {
  return result.data.hex() + (result.corrected ? " corrected" : "") + (result.uncorrectable ? " uncorrectable" : "");
}

}  // namespace

// DRIVING
void ModelBridge::drive(int index, bool read, uint32_t read_row, bool write, uint32_t write_row, const Bits& data) {
  functional_checks = true;
  harness.func_read(index, read, read_row);
  harness.func_write(index, write, write_row, to_row(data.masked(build_.desc(index).data_width())));
}

void ModelBridge::drive_idle_all() {
  for (int index = 0; index < build_.arrays(); index++) drive_idle(index);
}

uint64_t ModelBridge::read_due(int index, uint64_t taken) const {
  const SlotDesc& desc = build_.desc(index);
  return taken + static_cast<uint64_t>(desc.latency) - (desc.ecc ? 0 : 1);
}

std::optional<FunctionalResult> ModelBridge::expected_read(int index) const { return shown_.at(index); }

// REPAIR REGISTERS IN TIME
RepairRegister ModelBridge::repair_at(int index) const { return model_->nodes[index / build_.slots]->arrays[index % build_.slots]->repair; }

bool ModelBridge::repair_open(int index, uint64_t from, uint64_t to) const {
  for (const RepairWindow& window : repair_windows_.at(index)) {
    if (window.low <= to + 1 && (window.high == kOpenEnd || window.high + 1 >= from)) return true;
  }
  return false;
}

// Reads within a core reset and boot give no event and are not compared
static bool near_reset(uint64_t from, uint64_t to, uint64_t reset_low, uint64_t boot_done) {
  if (reset_low == 0) return false;
  const uint64_t end = boot_done > reset_low ? boot_done + 1 : kOpenEnd;
  return to + 2 >= reset_low && from <= end;
}

// A read presented from the first clock of a core reset until boot_done is high gives no event, and
// neither does one presented earlier whose data appears in the reset. The reset is seen here at the
// cycle it has begun, so every read still finishing then is one of them.
bool ModelBridge::reset_event_free(const FunctionalRead& read) const {
  if (!reset_seen_ || read.due < reset_start_cycle_) return false;
  const bool booted = boot_done_cycle_ > reset_low_cycle_;
  return !booted || read.presented <= boot_done_cycle_;
}

bool ModelBridge::window_reads_open(int node) const {
  for (int slot = 0; slot < build_.slots; slot++) {
    for (const Staged& staged : staged_.at(static_cast<size_t>(node * build_.slots + slot))) {
      if (staged.window) return true;
    }
  }
  return false;
}

// EDGES
void ModelBridge::before_edge() {
  for (int index = 0; index < build_.arrays(); index++) {
    Sampled& sample = sampled_[index];
    sample.read = harness.func_read_enabled(index);
    sample.read_row = sample.read ? harness.func_read_address(index) : 0;
    sample.write = harness.func_write_enabled(index);
    sample.write_row = sample.write ? harness.func_write_address(index) : 0;
    sample.data = sample.write ? to_bits(harness.func_write_value(index)) : Bits{};
    sample.active = harness.test_active(index);
  }
}

void ModelBridge::after_edge() {
  const uint64_t cycle = harness.cycle();
  if (!harness.rst_n()) {
    // A core reset clears the ECC state, however the test drove it
    if (reset_low_cycle_ + 1 != cycle) {
      for (auto& tracker : trackers_) tracker->reset();
      for (auto& queue : staged_) queue.clear();
      reset_start_cycle_ = cycle;
      reset_seen_ = true;
    }
    reset_low_cycle_ = cycle;
  }
  if (harness.boot_done() && boot_done_cycle_ <= reset_low_cycle_) boot_done_cycle_ = cycle;

  // Functional traffic however driven turns the checks on, because its events reach the ECC state
  for (int index = 0; index < build_.arrays() && !functional_checks; index++) {
    functional_checks = sampled_[index].read || sampled_[index].write;
  }
  if (!functional_checks) {
    for (SramInstance* instance : ram_instances_) instance->accesses.clear();
  } else {
    for (int index = 0; index < build_.arrays(); index++) {
      const Sampled& sample = sampled_[index];
      const SlotDesc& desc = build_.desc(index);
      const bool active_after = harness.test_active(index);
      const uint32_t row_mask = static_cast<uint32_t>(desc.depth - 1);
      const uint64_t latency = static_cast<uint64_t>(desc.latency);

      // The RAMs' accesses of this edge
      for (int spare = 0; spare < 2; spare++) {
        SramInstance* instance = array_rams_[index][spare];
        if (!instance) continue;
        for (const SramAccess& access : instance->accesses) {
          ram_log_[index][spare].push_back({access, sample.active || active_after, false, false});
        }
        instance->accesses.clear();
      }

      // Requests of this edge
      if (sample.active && active_after) {
        if (sample.read || sample.write) functional_stats_.ignored++;
      } else {
        const bool changing = sample.active != active_after;
        const bool dropped = sample.write && !desc.two_port;
        if (sample.read && !dropped) {
          take_read(index, cycle, sample.read_row & row_mask);
          if (changing) reads_[index].back().near_active = true;
        }
        // Without a RAM map the write is stored at once, behind the read of the same clock, which
        // returns the old word
        if (sample.write && !changing) {
          if (unmapped(index)) {
            store_unmapped(index, cycle, sample.write_row & row_mask, sample.data);
          } else {
            writes_[index].push_back({cycle, sample.write_row & row_mask, sample.data});
          }
        }
      }

      // A spare-row RAM may take its access up to L - 1 clocks after the main RAM
      while (!writes_[index].empty() && writes_[index].front().cycle + latency - 1 <= cycle) {
        check_write(index, writes_[index].front());
        writes_[index].pop_front();
      }

      // Reads whose data is due now, then what the port holds
      while (!reads_[index].empty() && reads_[index].front().due <= cycle) {
        FunctionalRead read = reads_[index].front();
        reads_[index].pop_front();
        finish_read(index, read);
      }

      // Accesses that no request can still claim: a write with no functional write and no test fails
      for (int spare = 0; spare < 2; spare++) {
        std::deque<LoggedAccess>& log = ram_log_[index][spare];
        while (!log.empty() && log.front().access.cycle + latency + 2 < cycle) {
          const LoggedAccess& old = log.front();
          harness.check(!old.access.write || old.write_claimed || old.held,
                        "array " + std::to_string(index) + (spare ? " spare-row RAM" : " main RAM") + " written at row " +
                            std::to_string(old.access.write_addr) + " in cycle " + std::to_string(old.access.cycle) +
                            " with no functional write and no test");
          log.pop_front();
        }
      }
      const Bits port = to_bits(harness.func_read_data(index));
      const bool corrected = harness.func_read_corrected(index);
      const bool uncorrectable = harness.func_read_uncorrectable(index);
      if (active_after) {
        harness.check(!port.any() && !corrected && !uncorrectable,
                      "array " + std::to_string(index) + " functional outputs " + port.hex() +
                          (corrected ? " corrected" : "") + (uncorrectable ? " uncorrectable" : "") +
                          " while test_active is high, at cycle " + std::to_string(cycle));
        shown_[index].reset();
      } else if (!desc.ecc) {
        harness.check(!corrected && !uncorrectable, "array " + std::to_string(index) +
                                                        " has no ECC but raises a read flag at cycle " +
                                                        std::to_string(cycle));
      }
      // Without ECC the port shows the RAM output through the steering, which a repair change moves,
      // and a core reset may clear the output register of an ECC array
      if ((!desc.ecc && repair_open(index, cycle, cycle)) || !harness.rst_n()) shown_[index].reset();
      if (shown_[index] && !active_after) {
        const FunctionalResult& want = *shown_[index];
        harness.check(port == want.data && corrected == want.corrected && uncorrectable == want.uncorrectable,
                      "array " + std::to_string(index) + " func_read_data " + port.hex() +
                          (corrected ? " corrected" : "") + (uncorrectable ? " uncorrectable" : "") + " at cycle " +
                          std::to_string(cycle) + ", expected " + describe_result(want));
      }
    }
  }

  // Repair windows whose reads have all returned are placed, then the trackers move on
  for (int index = 0; index < build_.arrays(); index++) place_staged(index, cycle);
  for (auto& tracker : trackers_) tracker->advance(cycle);
  collect_tracker_messages();
  check_irq();
}

// RAM ACCESSES
const SramAccess* ModelBridge::find_access(int index, bool spare, bool write, int address, uint64_t from, uint64_t to) {
  for (LoggedAccess& logged : ram_log_[index][spare ? 1 : 0]) {
    const SramAccess& access = logged.access;
    bool& claimed = write ? logged.write_claimed : logged.read_claimed;
    if (claimed || access.cycle < from || access.cycle > to) continue;
    const bool match = write ? (access.write && access.write_addr == address) : (access.read && access.read_addr == address);
    if (!match) continue;
    claimed = true;
    return &access;
  }
  return nullptr;
}

// WRITES
void ModelBridge::check_write(int index, const PendingWrite& write) {
  const SlotDesc& desc = build_.desc(index);
  const int node = index / build_.slots;
  const int slot = index % build_.slots;
  const uint64_t cycle = write.cycle;
  const uint32_t row = write.row;
  const Bits data = write_data_of(desc, write.data);
  const uint64_t last = cycle + static_cast<uint64_t>(desc.latency) - 1;
  const std::string name = "functional write of array " + std::to_string(index) + " row " + std::to_string(row) +
                           " in cycle " + std::to_string(cycle);
  functional_stats_.writes++;

  // Registers the write may use: the one in force, the one before an open change, zero in a reset
  std::vector<RepairRegister> registers{repair_at(index)};
  for (const RepairWindow& window : repair_windows_[index]) {
    if (window.low <= cycle + 1 && (window.high == kOpenEnd || window.high + 1 >= cycle)) registers.push_back(window.before);
  }
  const bool resetting = near_reset(cycle, cycle, reset_low_cycle_, boot_done_cycle_);
  if (resetting) {
    registers.push_back(RepairRegister{});
    registers.push_back(repair_before_reset_[index]);
  }

  const SramAccess* main_access = find_access(index, false, true, static_cast<int>(row), cycle, cycle);
  if (!main_access) {
    harness.check(false, name + " did not reach the main RAM");
    return;
  }
  const Bits seen = row_bits(main_access->write_data, desc.width + 2);
  std::string problem = name + " stored " + seen.hex();
  SlotDesc plain = desc;
  plain.ecc = false;
  for (const RepairRegister& repair : registers) {
    // The stored columns the write inverted, read back through this register's steering
    Bits flips;
    if (desc.ecc) {
      flips = (functional_result(plain, repair, seen).data ^ ecc_encode(data, ecc_code_words(desc.width))).masked(desc.width);
      if (flips.popcount() > 2) flips = Bits{};
    }
    const Bits want = functional_stored_word(desc, repair, data, flips);
    if (want != seen) {
      problem += ", under repair " + describe_words(repair.words()) + " expected " + want.hex();
      continue;
    }
    const int spare_row = spare_row_of(repair, static_cast<int>(row));
    if (spare_row >= 0) {
      const SramAccess* spare_access = find_access(index, true, true, spare_row, cycle, last);
      if (!spare_access || row_bits(spare_access->write_data, desc.width + 2) != want) {
        problem += ", and spare row " + std::to_string(spare_row) + " did not take the same word";
        continue;
      }
    }
    functional_stats_.writes_checked++;

    // Injection: the tracker places the write against the node's SET_ECC and CLEAR_ECC
    if (desc.ecc && !resetting) {
      EccTracker& tracker = *trackers_[node];
      const bool armed = tracker.any([slot](const EccNodeState& state) { return state.arrays[slot].injection.applies(false); });
      if (flips.any() || armed || tracker.settings_open()) {
        EccItem item;
        item.low = cycle;
        item.high = cycle;
        item.cycle = cycle;
        item.slot = slot;
        item.flips = flips;
        tracker.add_write(item);
      }
    } else if (desc.ecc && flips.any() && cycle > reset_low_cycle_ + 2) {
      harness.check(false, name + " inverted stored columns " + flips.hex() + " in a core reset, where injection is off");
    }
    return;
  }
  harness.check(false, problem);
}

// Without a RAM map the model's memories hold what the functional writes stored. The write must have
// one outcome: every repair register it may use (around a change or a core reset) must store the same
// word, and its injection must follow from the node's ECC state, so no SET_ECC or CLEAR_ECC may be open.
void ModelBridge::store_unmapped(int index, uint64_t cycle, uint32_t row, const Bits& data) {
  const SlotDesc& desc = build_.desc(index);
  const int node = index / build_.slots;
  const int slot = index % build_.slots;
  const std::string name = "functional write of array " + std::to_string(index) + " row " + std::to_string(row) +
                           " in cycle " + std::to_string(cycle);
  functional_stats_.writes++;

  // A core reset turns injection off, and no ECC command is decoded before boot is done
  const bool resetting = near_reset(cycle, cycle, reset_low_cycle_, boot_done_cycle_);
  if (resetting && cycle <= reset_low_cycle_ + 2) {
    harness.check(false, name + " came in a core reset, so without a RAM map its stored word is not known");
    return;
  }
  Bits flips;
  if (desc.ecc && !resetting) {
    EccTracker& tracker = *trackers_[node];
    const std::optional<Bits> next = tracker.next_write_flips(slot);
    if (!next) {
      harness.check(false, name + " came while the injection setting was open, so without a RAM map its stored word is "
                                  "not known");
      return;
    }
    flips = *next;
    const bool armed = tracker.any([slot](const EccNodeState& state) { return state.arrays[slot].injection.applies(false); });
    if (flips.any() || armed) {
      EccItem item;
      item.low = cycle;
      item.high = cycle;
      item.cycle = cycle;
      item.slot = slot;
      item.flips = flips;
      tracker.add_write(item);
    }
  }

  // Registers the write may use: the one in force, the one before an open change, zero in a reset
  std::vector<RepairRegister> registers{repair_at(index)};
  for (const RepairWindow& window : repair_windows_[index]) {
    if (window.low <= cycle + 1 && (window.high == kOpenEnd || window.high + 1 >= cycle)) registers.push_back(window.before);
  }
  if (resetting) {
    registers.push_back(RepairRegister{});
    registers.push_back(repair_before_reset_[index]);
  }
  const Bits word = functional_stored_word(desc, registers.front(), write_data_of(desc, data), flips);
  const int spare_row = spare_row_of(registers.front(), static_cast<int>(row));
  for (const RepairRegister& repair : registers) {
    if (functional_stored_word(desc, repair, write_data_of(desc, data), flips) != word ||
        spare_row_of(repair, static_cast<int>(row)) != spare_row) {
      harness.check(false, name + " may use repair registers that store it differently, so without a RAM map its "
                                  "stored word is not known");
      return;
    }
  }
  main_memory_[index]->sram().write(static_cast<int>(row), to_row(word), cycle);
  if (spare_row >= 0) spare_memory_[index]->sram().write(spare_row, to_row(word), cycle);
}

// READS
void ModelBridge::take_read(int index, uint64_t cycle, uint32_t row) {
  functional_stats_.reads++;
  FunctionalRead read;
  read.presented = cycle;
  read.due = read_due(index, cycle);
  read.row = row;
  read.near_reset = near_reset(cycle, read.due, reset_low_cycle_, boot_done_cycle_);
  read.uncertain = repair_open(index, cycle, read.due);
  if (unmapped(index)) {
    const int width = build_.desc(index).width + 2;
    read.cells[0] = row_bits(main_memory_[index]->sram().peek(static_cast<int>(row)), width);
    read.cells[1] = row_bits(spare_memory_[index]->sram().peek(0), width);
    read.cells[2] = row_bits(spare_memory_[index]->sram().peek(1), width);
    read.have_cells = true;
  }
  reads_[index].push_back(read);
}

void ModelBridge::finish_read(int index, FunctionalRead& read) {
  const SlotDesc& desc = build_.desc(index);
  const int slot = index % build_.slots;
  const uint64_t last = read.presented + static_cast<uint64_t>(desc.latency) - 1;

  // What the RAM that a register selects returned to the read
  auto fetched = [&](const RepairRegister& repair, bool& spare_hit, bool& found) {
    const int spare_row = spare_row_of(repair, static_cast<int>(read.row));
    spare_hit = spare_row >= 0;
    if (read.have_cells) {
      found = true;
      return read.cells[spare_hit ? 1 + spare_row : 0];
    }
    // The main RAM takes a read in the clock it is presented; a spare-row RAM may take it later, except
    // at a clock where test_active changes, whose read may not have been taken at all
    const uint64_t until = spare_hit && !read.near_active ? last : read.presented;
    const SramAccess* access =
        find_access(index, spare_hit, false, spare_hit ? spare_row : static_cast<int>(read.row), read.presented, until);
    found = access != nullptr;
    return found ? row_bits(access->read_data, desc.width + 2) : Bits{};
  };
  // A change queued after the read was taken can still fall within it
  read.uncertain = read.uncertain || repair_open(index, read.presented, read.due);
  const RepairRegister repair = repair_at(index);
  bool found = false;
  read.physical = fetched(repair, read.spare_hit, found);
  read.have_physical = found;
  if (found) read.result = functional_result(desc, repair, read.physical);
  if (read.uncertain) {
    for (const RepairWindow& window : repair_windows_[index]) {
      if (!(window.low <= read.due + 1 && (window.high == kOpenEnd || window.high + 1 >= read.presented))) continue;
      bool found_before = false;
      const Bits physical = fetched(window.before, read.previous_spare, found_before);
      read.have_previous = found_before;
      if (found_before) read.previous = functional_result(desc, window.before, physical);
      break;
    }
  } else if (!found && !read.near_reset && !read.near_active) {
    harness.check(false, "functional read of array " + std::to_string(index) + " row " + std::to_string(read.row) +
                             " in cycle " + std::to_string(read.presented) + " did not reach the " +
                             (read.spare_hit ? "spare-row RAM" : "main RAM"));
  }

  read.seen.data = to_bits(harness.func_read_data(index));
  read.seen.corrected = harness.func_read_corrected(index);
  read.seen.uncorrectable = harness.func_read_uncorrectable(index);
  read.active_at_due = harness.test_active(index);
  if (read.active_at_due) read.near_active = true;

  const bool defined = !read.uncertain && !read.near_reset && !read.near_active && read.have_physical;
  if (defined) {
    shown_[index] = read.result;
    functional_stats_.reads_checked++;
  } else if (!read.active_at_due) {
    shown_[index].reset();
  }
  if (!desc.ecc || reset_event_free(read)) return;

  // Events, in read order behind any repair window still open
  const uint32_t row = read.row;
  auto event_of = [&](const FunctionalResult& result, bool spare_hit) {
    return EccEvent::from_read(slot, static_cast<int>(row), spare_hit, false, result.decoded);
  };
  Staged staged;
  staged.read = read;
  if (read.uncertain) {
    staged.window = true;
  } else if (read.have_physical && read.result.event) {
    staged.item.low = read.presented;
    staged.item.high = read.due + kEventDelay;
    staged.item.cycle = read.presented;
    staged.item.alternatives = {{event_of(read.result, read.spare_hit)}};
    // A read whose data test_active zeroed may or may not be decoded
    if (read.near_active) staged.item.alternatives.push_back({});
  } else {
    return;
  }
  staged_[index].push_back(staged);
}

// Staged reads go to the tracker in order. Reads across a repair change wait until the change has been
// answered and every read that can overlap it has returned, and are then placed for every clock of the
// change that their data allows. A read across the change gives no event.
void ModelBridge::place_staged(int index, uint64_t cycle) {
  std::deque<Staged>& queue = staged_[index];
  const int node = index / build_.slots;
  const uint64_t latency = static_cast<uint64_t>(build_.desc(index).latency);
  while (!queue.empty()) {
    if (!queue.front().window) {
      trackers_[node]->add_event(queue.front().item);
      functional_stats_.events++;
      queue.pop_front();
      continue;
    }
    const FunctionalRead& front = queue.front().read;
    const RepairWindow* window = nullptr;
    for (const RepairWindow& candidate : repair_windows_[index]) {
      if (candidate.low <= front.due + 1 && (candidate.high == kOpenEnd || candidate.high + 1 >= front.presented)) {
        window = &candidate;
        break;
      }
    }
    if (window && (window->high == kOpenEnd || cycle <= window->high + latency + 4)) return;
    const uint64_t low = window ? window->low : front.presented;
    const uint64_t high = window ? window->high : front.due;
    size_t end = 0;
    while (end < queue.size() && queue[end].window && queue[end].read.presented <= high + 1) end++;

    std::vector<std::vector<EccEvent>> alternatives;
    for (uint64_t change = (low > 0 ? low - 1 : 0); change <= high + 1; change++) {
      std::vector<EccEvent> events;
      bool fit = true;
      for (size_t i = 0; i < end && fit; i++) {
        const FunctionalRead& read = queue[i].read;
        // A change from the clock the read is presented to the one its data appears at the port
        if (change >= read.presented && change <= read.due + 1) continue;
        const bool after = change < read.presented;
        const bool have = after ? read.have_physical : read.have_previous;
        const FunctionalResult& want = after ? read.result : read.previous;
        if (!have) {
          fit = false;
          continue;
        }
        if (!read.near_active && (read.seen.data != want.data || read.seen.corrected != want.corrected ||
                                  read.seen.uncorrectable != want.uncorrectable)) {
          fit = false;
          continue;
        }
        if (want.event) {
          events.push_back(EccEvent::from_read(index % build_.slots, static_cast<int>(read.row),
                                               after ? read.spare_hit : read.previous_spare, false, want.decoded));
        }
      }
      if (fit && std::find(alternatives.begin(), alternatives.end(), events) == alternatives.end()) {
        alternatives.push_back(events);
      }
    }
    if (alternatives.empty()) {
      harness.check(false, "array " + std::to_string(index) + ": the functional reads from cycle " +
                               std::to_string(front.presented) + " to " + std::to_string(queue[end - 1].read.presented) +
                               " across a repair change returned data that fits no clock of the change between cycles " +
                               std::to_string(low) + " and " + std::to_string(high));
    } else if (alternatives.size() > 1 || !alternatives.front().empty()) {
      EccItem item;
      item.low = front.presented;
      item.high = queue[end - 1].read.due + kEventDelay;
      item.cycle = front.presented;
      item.alternatives = alternatives;
      trackers_[node]->add_event(item);
      functional_stats_.events++;
    }
    queue.erase(queue.begin(), queue.begin() + static_cast<long>(end));
  }
}

void ModelBridge::open_repair_windows(Outstanding& item, const std::vector<RepairRegister>& before) {
  const uint32_t opcode = item.request.opcode();
  const uint32_t status = item.prediction.status();
  bool writes = false;
  switch (opcode) {
    case TMB_OP_WRITE_REPAIR:
    case TMB_OP_APPLY_RA: writes = status == TMB_ST_OK || status == TMB_ST_NODE_ERROR; break;
    case TMB_OP_CHAIN_LOAD:
    case TMB_OP_FUSE_BOOT: writes = status != TMB_ST_STATE_ERROR && status != TMB_ST_PARAM_ERROR; break;
    default: break;
  }
  if (!writes) return;
  item.repair_window = next_window_++;
  const bool root = opcode_info(opcode).root;
  for (int index = 0; index < build_.arrays(); index++) {
    const int node = index / build_.slots;
    const bool addressed = root || (item.nodes.count(node) && (item.request.slot_mask() & (1u << (index % build_.slots))));
    if (!addressed) continue;
    // A refused node of a multicast APPLY_RA leaves its registers
    if (!root && repair_at(index) == before[index] && opcode == TMB_OP_APPLY_RA) {
      const NodeModel& model_node = *model_->nodes[node];
      const ArrayModel& target = *model_node.arrays[index % build_.slots];
      if (target.ra_result != 2) continue;
    }
    RepairWindow window;
    window.low = item.queued;
    window.before = before[index];
    window.after = repair_at(index);
    window.command = item.repair_window;
    repair_windows_[index].push_back(window);
  }
}

void ModelBridge::close_repair_windows(const Outstanding& item) {
  if (!item.repair_window) return;
  const uint64_t cycle = harness.cycle();
  for (int index = 0; index < build_.arrays(); index++) {
    std::vector<RepairWindow>& windows = repair_windows_[index];
    for (RepairWindow& window : windows) {
      if (window.command == item.repair_window) window.high = cycle;
    }
    // Windows long past no longer meet a read
    windows.erase(std::remove_if(windows.begin(), windows.end(),
                                 [cycle](const RepairWindow& window) {
                                   return window.high != kOpenEnd && window.high + 10000 < cycle;
                                 }),
                  windows.end());
  }
}

// ECC COMMANDS
void ModelBridge::track_command(Outstanding& item) {
  const uint32_t opcode = item.request.opcode();
  const bool ecc_command = opcode == TMB_OP_SET_ECC || opcode == TMB_OP_CLEAR_ECC || opcode == TMB_OP_READ_ECC;
  if (!ecc_command && opcode != TMB_OP_READ_STATUS) return;
  if (item.prediction.status() != TMB_ST_OK) return;
  for (int node : item.nodes) {
    if (node < 0 || node >= build_.nodes) continue;
    item.tracked[node] = trackers_[node]->add_command(item.request, item.queued);
  }
}

void ModelBridge::answer_tracked(const Outstanding& item, const std::optional<Packet>& seen) {
  for (const auto& [node, id] : item.tracked) {
    // A merged response tells nothing of one node's state, which SET_ECC and CLEAR_ECC do not read
    std::optional<Packet> own = seen;
    if (own && own->broadcast()) own->payload.clear();
    // A refusal the model did not predict is reported by the comparison and reads nothing
    if (own && own->status() != TMB_ST_OK) own.reset();
    trackers_[node]->answer(id, own, harness.cycle());
  }
  collect_tracker_messages();
}

void ModelBridge::collect_tracker_messages() {
  for (auto& tracker : trackers_) {
    for (const std::string& error : tracker->take_errors()) harness.check(false, error);
    for (const std::string& note : tracker->take_notes()) harness.note(note);
  }
}

// An ECC-view run takes the injection setting the node holds at its START; the model runs it at once
void ModelBridge::prepare_ecc_run(const Packet& request) {
  const uint32_t opcode = request.opcode();
  if (opcode != TMB_OP_START && opcode != TMB_OP_RESUME) return;
  for (int node : nodes_of(request)) {
    if (node < 0 || node >= build_.nodes) continue;
    NodeModel& model_node = *model_->nodes[node];
    EccTracker& tracker = *trackers_[node];
    for (int slot = 0; slot < build_.slots; slot++) {
      if (!(request.slot_mask() & (1u << slot)) || !build_.slot[slot].ecc) continue;
      const std::optional<bool> agreed = tracker.all([&](const EccNodeState& state) {
        return state.arrays[slot].injection == tracker.state().arrays[slot].injection;
      });
      const bool open = tracker.settings_open();
      const bool ecc_view = opcode == TMB_OP_START ? request.payload.size() == 2 && (request.payload[0] & TMB_START_ECC_VIEW)
                                                   : model_node.arrays[slot]->run.ecc_view;
      if (!ecc_view) continue;
      if (!agreed || !*agreed || open) {
        harness.check(false, std::string(opcode_name(opcode)) + " of array " + std::to_string(node * build_.slots + slot) +
                                 " was sent while the node's injection setting is not known (an ECC command is "
                                 "unanswered, or its placement is open), so the model cannot run the ECC view");
      }
      model_node.ecc.arrays[slot].injection = tracker.state().arrays[slot].injection;
    }
  }
}

void ModelBridge::place_ecc_run(int node, uint64_t queued) {
  NodeModel& model_node = *model_->nodes[node];
  for (const EccRunItem& run_item : model_node.ecc_run_items) {
    EccItem item;
    item.low = queued;
    item.high = kOpenEnd;
    item.cycle = queued;
    item.run = node * build_.slots + run_item.event.slot;
    item.position = run_item.position;
    item.slot = run_item.event.slot;
    if (run_item.take) {
      item.take = true;
      trackers_[node]->add_write(item);
    } else {
      item.alternatives = {{run_item.event}};
      trackers_[node]->add_event(item);
    }
  }
  model_node.ecc_run_items.clear();
}

// INTERRUPT AND STATUS
void ModelBridge::check_irq() {
  const uint64_t cycle = harness.cycle();
  if (!check_irq_ecc || !harness.rst_n()) return;
  bool all_known = true;
  bool some_high = false;
  bool alarm = false;
  for (const auto& tracker : trackers_) {
    const bool known = tracker->settled() && !window_reads_open(tracker->node()) &&
                       tracker->settled_since() + kAlarmDelay <= cycle;
    if (!known) {
      all_known = false;
      continue;
    }
    alarm = alarm || tracker->state().alarm();
    some_high = some_high || tracker->state().alarm();
  }
  if (reset_low_cycle_ + kAlarmDelay > cycle) return;
  const bool seen = harness.irq_ecc();
  if (all_known) {
    harness.check(seen == alarm, std::string("irq_ecc is ") + (seen ? "high" : "low") + " at cycle " +
                                     std::to_string(cycle) + ", where every node's ECC alarm is known and their OR is " +
                                     (alarm ? "high" : "low"));
  } else if (some_high) {
    harness.check(seen, "irq_ecc is low at cycle " + std::to_string(cycle) + " while a node's ECC alarm is known high");
  }
}

std::optional<uint32_t> ModelBridge::tap_status_ecc_bits(uint64_t since) const {
  bool alarm = false;
  bool uncorrectable = false;
  for (const auto& tracker : trackers_) {
    if (!tracker->settled() || window_reads_open(tracker->node()) || tracker->settled_since() + kAlarmDelay > since) {
      return std::nullopt;
    }
    alarm = alarm || tracker->state().alarm();
    uncorrectable = uncorrectable || tracker->state().any_uncorrectable();
  }
  if (reset_low_cycle_ + kAlarmDelay > since) return std::nullopt;
  return (alarm ? TMB_STATUS_ECC_ALARM : 0u) | (uncorrectable ? TMB_STATUS_ECC_UNCORRECTABLE : 0u);
}

}  // namespace tmb
