#include "model_bridge.h"

#include "scan_chain_model.h"
#include "tmb_repair_solver.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <sstream>

namespace tmb {

namespace {

// Rough clocks from queuing a START to its first operation, for the time base of retention faults
constexpr int64_t kStartLatency = 32;
constexpr uint32_t kFifoDepth = TMB_FAIL_FIFO_DEPTH;
// Operations between a read's issue and its compare, the reservation loop bound of the specification
constexpr uint64_t kCompareWindow = 8;

// The ECC view's compare ends one clock later
uint64_t compare_window(const ArrayModel& target) { return kCompareWindow + (target.run.ecc_view ? 1 : 0); }

bool framer_status(uint32_t status) {
  return status == TMB_ST_DUPLICATE || status == TMB_ST_CRC_ERROR || status == TMB_ST_HEADER_ERROR ||
         status == TMB_ST_SEQ_ERROR || status == TMB_ST_ADDR_ERROR || status == TMB_ST_TIMEOUT;
}

uint32_t field(uint32_t word, int low, int bits) { return (word >> low) & ((1u << bits) - 1); }

}  // namespace

std::string hex_word(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%08llx", static_cast<unsigned long long>(value));
  return text;
}

std::string describe_words(const std::vector<uint32_t>& words, size_t limit) {
  std::string text;
  for (size_t i = 0; i < words.size() && i < limit; i++) {
    char item[16];
    std::snprintf(item, sizeof item, "%s%08x", i ? " " : "", words[i]);
    text += item;
  }
  if (words.size() > limit) text += " ...";
  return text;
}

Packet from_wire(const wire::Packet& packet, int port) {
  Packet result;
  result.route = packet.route.encode();
  result.command = packet.command.encode();
  result.payload = packet.payload;
  result.port = port;
  return result;
}

// MEMORY ADAPTER
Bits to_bits(const RowBits& row) {
  Bits bits;
  for (int i = 0; i < Bits::kWords; i++) bits.word[i] = static_cast<uint32_t>(row[i / 2] >> (32 * (i % 2)));
  return bits;
}

RowBits to_row(const Bits& bits) {
  RowBits row{};
  for (int i = 0; i < Bits::kWords; i++) row[i / 2] |= static_cast<uint64_t>(bits.word[i]) << (32 * (i % 2));
  return row;
}

SramMemory::SramMemory(int depth, int width) : sram_(std::make_unique<SramModel>(depth, width, 1)) {}

void SramMemory::load(const SramModel& source, int64_t offset) {
  sram_ = std::make_unique<SramModel>(source);
  offset_ = offset;
}

uint64_t SramMemory::cycle(uint64_t time) const {
  const int64_t value = offset_ + static_cast<int64_t>(time);
  return value < 0 ? 0 : static_cast<uint64_t>(value);
}

Bits SramMemory::read(int row, uint64_t time) { return to_bits(sram_->read(row, cycle(time))); }

void SramMemory::write(int row, const Bits& data, uint64_t time) { sram_->write(row, to_row(data), cycle(time)); }

Bits SramMemory::read_during_write(int row, const Bits& data, uint64_t time) {
  return to_bits(sram_->read_during_write(row, row, to_row(data), cycle(time)));
}

// SET-UP
ModelBridge::ModelBridge(Harness& harness_in) : harness(harness_in) {
  const BuildInfo& info = harness.build();
  harness.require(info.nodes == 16 || info.nodes == 4,
                  "the design reports " + std::to_string(info.nodes) + " nodes, which is no known build");
  build_ = BuildConfig::by_name(info.nodes == 16 ? "large" : "small");

  // The model's build tables must be the design's
  bool same_build = info.slots == build_.slots && info.chains_per_node == build_.chains_per_node &&
                    info.vector_words == build_.vector_words && info.budget_reset == build_.budget_reset &&
                    info.rf_vregs == build_.rf_vregs && info.rf_elements == build_.rf_elements;
  for (int slot = 0; same_build && slot < build_.slots; slot++) {
    const SlotInfo& seen = info.slot[slot];
    const SlotDesc& want = build_.slot[slot];
    same_build = seen.two_port == want.two_port && seen.depth == want.depth && seen.addr_bits == want.addr_bits &&
                 seen.width == want.width && seen.latency == want.latency &&
                 seen.register_file == want.register_file && (!want.register_file || seen.rf_bank == want.rf_bank) &&
                 seen.ecc == want.ecc;
  }
  harness.require(same_build, "the build package of the design differs from the model's " + build_.name + " build");

  const int arrays = build_.arrays();
  sampled_.assign(arrays, Sampled{});
  reads_.assign(arrays, {});
  writes_.assign(arrays, {});
  ram_log_.assign(arrays, {});
  shown_.assign(arrays, std::nullopt);
  repair_windows_.assign(arrays, {});
  staged_.assign(arrays, {});
  repair_before_reset_.assign(arrays, RepairRegister{});
  make_model();
  array_rams_.assign(arrays, {nullptr, nullptr});
  for (int index = 0; index < arrays; index++) {
    for (bool spare : {false, true}) {
      SramInstance* instance = harness.find_ram(index / build_.slots, index % build_.slots, spare);
      array_rams_[index][spare ? 1 : 0] = instance;
      if (instance) ram_instances_.push_back(instance);
    }
  }
  SramRegistry::get().record = !ram_instances_.empty();
  for (int node = 0; node < build_.nodes; node++) {
    trackers_.push_back(std::make_unique<EccTracker>(node, model_->nodes[node]->ecc_slots()));
  }
  verbose = std::getenv("TMB_BRIDGE_VERBOSE") != nullptr;
  harness.every_cycle([this] { poll(); });
  harness.before_edge([this] { before_edge(); });
  harness.every_cycle([this] { after_edge(); });
}

void ModelBridge::make_model() {
  // The fuse macro is a testbench model that no reset clears, and boot reads it after every reset
  uint64_t fuses[TMB_FUSE_COPY_WORDS * 2] = {};
  if (model_) std::copy(std::begin(model_->fuse), std::end(model_->fuse), std::begin(fuses));
  const int arrays = build_.arrays();
  main_memory_.assign(arrays, nullptr);
  spare_memory_.assign(arrays, nullptr);
  model_ = std::make_unique<Model>(build_, [this](int array, bool spare, int depth, int width) {
    auto memory = std::make_unique<SramMemory>(depth, width);
    SramInstance* instance = harness.find_ram(array / build_.slots, array % build_.slots, spare);
    if (instance && instance->model->depth() == depth && instance->model->width() == width) {
      memory->load(*instance->model, static_cast<int64_t>(harness.cycle()));
    }
    (spare ? spare_memory_ : main_memory_)[array] = memory.get();
    return std::unique_ptr<ArrayMemory>(std::move(memory));
  });
  std::copy(std::begin(fuses), std::end(fuses), std::begin(model_->fuse));
  // The bridge places the test events of ECC-view runs in time
  for (auto& node : model_->nodes) node->ecc_deferred = true;
  model_->chain_capture = scan_capture_cells;
  sync_chains();
  model_->boot();
  watches_.assign(arrays, ArrayWatch{});
  for (int port = 0; port < 2; port++) {
    counter_history_[port].clear();
    note_counters(port, 0);
  }
  owed_.clear();
  maybe_left_ = 0;
  assumed_ = 0;
}

void ModelBridge::note_counters(int port, uint64_t key) {
  const PortCounters& counters = model_->framers[port].counters;
  CounterState state;
  state.key = key;
  state.words = {counters.accepted,   counters.hunt_discards, counters.crc_errors,
                 counters.header_errors, counters.seq_errors, counters.duplicates,
                 counters.addr_errors, counters.timeouts,     counters.reset_drops};
  std::vector<CounterState>& history = counter_history_[port];
  if (history.empty() || history.back().words != state.words) history.push_back(state);
}

// The chains are outside the design and keep their contents through every reset
void ModelBridge::sync_chains() {
  for (int node = 0; node < build_.nodes; node++) {
    for (int chain = 0; chain < build_.chains_per_node; chain++) {
      model_->nodes[node]->scan.chains[chain] = harness.scan().chain(node, chain);
    }
  }
}

// RESETS
void ModelBridge::power_up(bool wait_for_boot) {
  poll();
  harness.drop_port_in();
  outstanding_[0].clear();
  outstanding_[1].clear();
  for (int index = 0; index < build_.arrays(); index++) repair_before_reset_[index] = repair_at(index);
  for (auto& tracker : trackers_) tracker->reset();
  for (auto& queue : staged_) queue.clear();
  for (auto& windows : repair_windows_) windows.clear();
  harness.power_up();
  budget_open_ = 0;
  make_model();
  seq_[0] = seq_[1] = 0;
  last_word_[0] = last_word_[1] = 0;
  stale_allowance_[0] = stale_allowance_[1] = 0;
  if (wait_for_boot) {
    harness.require(wait_boot(), "boot_done not high within 200,000 cycles of the reset");
    harness.check(!harness.boot_error(), "boot_error high after boot with blank fuses");
  }
}

void ModelBridge::core_reset_assert() {
  poll();
  harness.drop_port_in();
  harness.set_rst_n(false);
  for (int index = 0; index < build_.arrays(); index++) repair_before_reset_[index] = repair_at(index);
  for (auto& tracker : trackers_) tracker->reset();
  for (auto& queue : staged_) queue.clear();
  for (auto& windows : repair_windows_) windows.clear();

  // The reset is synchronized, so the last word of a response can still leave at the first edge
  harness.step();
  poll();
  outstanding_[0].clear();
  outstanding_[1].clear();
  received_[0].clear();
  received_[1].clear();
}

void ModelBridge::core_reset_release() {
  harness.set_rst_n(true);
  budget_open_ = 0;
  make_model();
  seq_[0] = seq_[1] = 0;
  last_word_[0] = last_word_[1] = 0;
  stale_allowance_[0] = stale_allowance_[1] = 0;
}

bool ModelBridge::wait_boot(uint64_t max_cycles) { return harness.wait_boot(max_cycles); }

void ModelBridge::tap_reset_pin(uint64_t low_ps, const std::function<void()>& at_release,
                                bool answers_queued) {
  poll();
  harness.tap().reset_pin(low_ps, [&] {
    take_tap_reset(answers_queued);
    if (at_release) at_release();
  });
}

void ModelBridge::tap_reset_tms(const std::function<void()>& at_release, bool answers_queued) {
  poll();
  harness.tap().reset_tms([&] {
    take_tap_reset(answers_queued);
    if (at_release) at_release();
  });
}

void ModelBridge::tap_reset_driven(bool answers_queued) {
  poll();
  take_tap_reset(answers_queued);
}

static bool reads_only(uint32_t opcode) {
  switch (opcode) {
    case TMB_OP_NOP:
    case TMB_OP_ECHO:
    case TMB_OP_READ_STATUS:
    case TMB_OP_READ_RA:
    case TMB_OP_READ_REPAIR:
    case TMB_OP_SCAN_READ:
    case TMB_OP_ROOT_STATUS:
    case TMB_OP_READ_COUNTERS:
    case TMB_OP_READ_POWER:
    case TMB_OP_FUSE_READ: return true;
    default: return false;
  }
}

// The TAP reset as the model takes it. Answers that left their framer and are not known to be queued
// at the egress are owed, to be counted when they arrive. Packets still in the framer are dropped.
void ModelBridge::take_tap_reset(bool answers_queued) {
  const bool fence = root_busy && root_busy();
  std::deque<Outstanding>& list = outstanding_[kTapPort];
  uint32_t framer_answers = 0;
  const bool wait_sure = tap_wait_sure();
  for (const Outstanding& item : list) {
    if (item.framer_error) {
      if (answers_queued) {
        framer_answers++;
      } else {
        stale_allowance_[kTapPort]++;
      }
    } else if (!item.executed) {
      // Held by a wait that may have ended, or by a fence that may have ended, it may have left
      const bool held = model_->tap_waiting ? wait_sure : fence;
      if (!held) {
        maybe_left_++;
        harness.check(reads_only(item.request.opcode()),
                      "the model cannot tell whether " + item.request.describe() +
                          " left the TAP framer before the reset, and it changes the block's state");
      } else if (model_->tap_waiting) {
        held_dropped_++;
      }
    } else if (item.answer) {
      if (answers_queued && model_->tap_on_way.count(item.answer)) model_->tap_arrive(item.answer);
      if (model_->tap_on_way.count(item.answer)) owed_[item.answer] = Owed{item.request, item.on_way};
    }
  }
  model_->tap_reset(framer_answers);
  if (model_->tap_waiting && tap_wait_sure()) sure_waits_++;

  // An old answer that the test has not said to be on its way has usually reached the egress long
  // before its epoch comes back, so the model counts it now and does not wait. Until the test says
  // that every answer has arrived, the design's count may still lag the model's by these answers.
  if (model_->tap_waiting && !tap_wait_sure()) {
    for (auto owed = owed_.begin(); owed != owed_.end();) {
      auto found = model_->tap_on_way.find(owed->first);
      if (found == model_->tap_on_way.end() || found->second != model_->tap_epoch) {
        ++owed;
        continue;
      }
      model_->tap_arrive(owed->first);
      assumed_++;
      owed = owed_.erase(owed);
    }
  }
  note_counters(kTapPort, harness.cycle());
  for (const Outstanding& item : list) drop_outstanding(item);
  list.clear();
  received_[kTapPort].clear();
  seq_[kTapPort] = 0;
}

// An answer carrying the current epoch is surely on its way, so the wait is on
bool ModelBridge::tap_wait_sure() const {
  for (const auto& [answer, owed] : owed_) {
    auto found = model_->tap_on_way.find(answer);
    if (found != model_->tap_on_way.end() && found->second == model_->tap_epoch && owed.on_way && owed.on_way()) {
      return true;
    }
  }
  return false;
}

bool ModelBridge::tap_hold_sure() const {
  if (model_->tap_framer.empty()) return true;
  if (model_->tap_waiting) return tap_wait_sure();
  return root_busy && root_busy();
}

void ModelBridge::drop_outstanding(const Outstanding& item) {
  answer_tracked(item, std::nullopt);
  close_repair_windows(item);
  if (!item.budget_check) return;
  budget_open_--;
  harness.check(false, "the answer to " + item.request.describe() +
                           ", whose outcome timing decides, was dropped, so the model's budget is not known");
}

void ModelBridge::forget_outstanding(int port, bool counted) {
  std::deque<Outstanding>& list = outstanding_[port];
  if (!counted) stale_allowance_[port] += list.size();
  for (const Outstanding& item : list) {
    if (port == kTapPort && item.answer) model_->tap_forget(item.answer);
    drop_outstanding(item);
  }
  list.clear();
  if (port == kTapPort) model_->tap_framer.clear();

  // Answers nobody claimed belong to the old session, whose sequence numbers come round again
  received_[port].clear();
}

void ModelBridge::tap_on_way(const Packet& request, std::function<bool()> still) {
  for (Outstanding& item : outstanding_[kTapPort]) {
    if (!item.framer_error && item.request.opcode() == request.opcode() && item.request.seq() == request.seq()) {
      item.on_way = std::move(still);
      return;
    }
  }
  harness.check(false, "no outstanding TAP request " + request.describe() + " to follow on its way");
}

// Accepted TAP packets that leave their framer now run in the model
void ModelBridge::tap_flush(bool fence_free) {
  if (model_->tap_framer.empty()) return;
  const bool fence = !fence_free && root_busy && root_busy();
  for (auto& [packet, answer] : model_->tap_leave(fence)) {
    Outstanding* item = nullptr;
    for (Outstanding& entry : outstanding_[kTapPort]) {
      if (!entry.executed) {
        item = &entry;
        break;
      }
    }
    if (!item || item->request.route != packet.route || item->request.command != packet.command) {
      harness.check(false, "the model's TAP framer holds " + packet.describe() + ", which the bridge does not await");
      continue;
    }
    item->answer = answer;
    execute(*item);
    item->snapshots.clear();
    predicted_words_[kTapPort] += item->prediction.frame().size();
  }
}

// A packet held by the wait was answered, so every answer the wait was for has reached the egress
void ModelBridge::end_tap_wait(const std::string& answered) {
  bool checked = false;
  for (auto owed = owed_.begin(); owed != owed_.end();) {
    auto found = model_->tap_on_way.find(owed->first);
    if (found == model_->tap_on_way.end() || found->second != model_->tap_epoch) {
      ++owed;
      continue;
    }
    checked = checked || static_cast<bool>(owed->second.on_way);
    harness.check(!(owed->second.on_way && owed->second.on_way()),
                  answered + " came out while the answer to " + owed->second.request.describe() +
                      " of an earlier TAP session, which carries the same epoch, was still on its way");
    model_->tap_arrive(owed->first);
    owed = owed_.erase(owed);
  }
  if (checked) held_answered_++;
}

bool ModelBridge::tap_next_wait_known() const {
  const uint32_t next = (model_->tap_epoch + 1) & 3u;
  bool carried = false;
  for (const auto& [answer, owed] : owed_) {
    auto found = model_->tap_on_way.find(answer);
    if (found == model_->tap_on_way.end() || found->second != next) continue;
    if (owed.on_way && owed.on_way()) return true;
    carried = true;
  }
  return !carried;
}

void ModelBridge::tap_answers_at_egress() {
  poll();
  std::vector<uint64_t> current;
  for (const Outstanding& item : outstanding_[kTapPort]) {
    if (item.answer && model_->tap_on_way.count(item.answer)) current.push_back(item.answer);
  }
  for (const auto& [answer, owed] : owed_) {
    harness.check(!(owed.on_way && owed.on_way()),
                  "the answer to " + owed.request.describe() + " is said to have reached the egress while still on its way");
    model_->tap_arrive(answer);
  }
  owed_.clear();
  assumed_ = 0;
  for (uint64_t answer : current) model_->tap_arrive(answer);
  tap_flush();
}

// SENDING
Packet ModelBridge::request(uint32_t route, uint32_t opcode, std::vector<uint32_t> payload, int port) {
  Packet packet = Packet::request(route, opcode, next_seq(port), std::move(payload));
  packet.port = port;
  return packet;
}

void ModelBridge::send(const Packet& packet, int port) { send_words(packet.frame(), port); }

std::vector<IngressEvent> ModelBridge::feed(int port, uint32_t word, uint64_t gap) {
  return model_->framers[port].word(word, gap);
}

void ModelBridge::send_words(const std::vector<uint32_t>& words, int port,
                             const std::function<void()>& before_last_update) {
  if (port == kParallel) {
    harness.require(!before_last_update, "a held update applies to the TAP port only");
    const uint64_t first = harness.port_in().words_sent() + harness.port_in().pending();
    for (size_t i = 0; i < words.size(); i++) {
      feed_key_[port] = first + i + 1;
      std::vector<IngressEvent> events = feed(port, words[i], 1);
      note_counters(port, feed_key_[port]);
      accept_events(port, events);
    }
    harness.port_in().send(words);
    last_word_target_ = first + words.size();
    last_word_cycle_ = 0;
    return;
  }

  TapDriver& tap = harness.tap();
  for (size_t index = 0; index < words.size(); index++) {
    const uint32_t word = words[index];
    const std::function<void()> hold = index + 1 == words.size() ? before_last_update : nullptr;
    int scans = 0;
    while (!tap.packet_scan(true, word, true, hold).in_ready) {
      refused_++;
      harness.require(++scans < 20000, "PACKET refused a word for 20,000 scans");
    }
    const uint64_t gap = last_word_[port] ? harness.cycle() - last_word_[port] : 1;
    last_word_[port] = harness.cycle();
    feed_key_[port] = harness.cycle();
    std::vector<IngressEvent> events = feed(port, word, gap);
    note_counters(port, feed_key_[port]);
    accept_events(port, events);
  }
}

void ModelBridge::tap_word_written(uint32_t word, uint64_t cycle) {
  const uint64_t gap = last_word_[kTapPort] ? cycle - last_word_[kTapPort] : 1;
  last_word_[kTapPort] = cycle;
  feed_key_[kTapPort] = cycle;
  std::vector<IngressEvent> events = feed(kTapPort, word, gap);
  note_counters(kTapPort, feed_key_[kTapPort]);
  accept_events(kTapPort, events);
}

void ModelBridge::idle(int port, uint64_t cycles) {
  std::vector<IngressEvent> events = model_->framers[port].idle(cycles);
  feed_key_[port] = port == kParallel ? harness.port_in().words_sent() + harness.port_in().pending() : harness.cycle();
  note_counters(port, feed_key_[port]);
  accept_events(port, events);
}

std::set<int> ModelBridge::nodes_of(const Packet& request) const {
  std::set<int> nodes;
  if (opcode_info(request.opcode()).root) {
    for (int node = -1; node < build_.nodes; node++) nodes.insert(node);
  } else if (request.broadcast()) {
    for (int node = 0; node < build_.nodes; node++) {
      if (request.node_mask() & (1u << node)) nodes.insert(node);
    }
  } else {
    nodes.insert(static_cast<int>(request.dest()));
  }
  return nodes;
}

void ModelBridge::accept_events(int port, std::vector<IngressEvent>& events) {
  for (IngressEvent& event : events) {
    Outstanding item;
    item.port = port;
    item.queued = harness.cycle();
    if (event.kind == IngressEvent::kError) {
      item.framer_error = true;
      item.request = event.packet;
      item.prediction = event.packet;
      item.prediction.port = port;
      item.executed = true;
    } else {
      // Scan data that passes is posted
      if (opcode_info(event.packet.opcode()).scan_data) {
        model_->scan_data(event.packet);
        scan_packets_++;
        continue;
      }
      item.request = event.packet;
      item.request.port = port;
      item.nodes = nodes_of(item.request);
      if (item.request.opcode() == TMB_OP_READ_COUNTERS) {
        item.counter_low[port] = feed_key_[port];
        item.counter_low[1 - port] = port == kParallel ? harness.cycle() : harness.port_in().words_sent();
      }
      if (item.request.opcode() == TMB_OP_START) {
        for (int node : item.nodes) {
          for (int slot = 0; slot < build_.slots; slot++) {
            if (!(item.request.slot_mask() & (1u << slot))) continue;
            SramInstance* main = harness.find_ram(node, slot, false);
            SramInstance* spare = harness.find_ram(node, slot, true);
            if (main && spare) item.snapshots.emplace(node * build_.slots + slot, std::make_pair(*main->model, *spare->model));
          }
        }
      }
      if (port == kTapPort) {
        // It runs when it leaves the framer, which a wait or the fence can put off
        model_->tap_accept(item.request);
        outstanding_[port].push_back(std::move(item));
        tap_flush();
        continue;
      }
      execute(item);
      item.snapshots.clear();
    }
    predicted_words_[port] += item.prediction.frame().size();
    outstanding_[port].push_back(std::move(item));
  }
}

// RECEIVING
void ModelBridge::poll() {
  if (polling_) return;
  polling_ = true;
  if (last_word_target_ && !last_word_cycle_ && harness.port_in().words_sent() >= last_word_target_) {
    last_word_cycle_ = harness.cycle();
  }
  std::deque<wire::Packet>& parallel = harness.port_out().packets();
  while (!parallel.empty()) {
    wire::Packet packet = parallel.front();
    parallel.pop_front();
    take_response(kParallel, from_wire(packet, kParallel), packet.cycle);
  }
  std::deque<wire::Packet>& tap = harness.tap().packets();
  while (!tap.empty()) {
    wire::Packet packet = tap.front();
    tap.pop_front();
    take_response(kTapPort, from_wire(packet, kTapPort), packet.cycle);
  }
  if (!model_->tap_framer.empty() && !model_->tap_waiting) tap_flush();
  polling_ = false;
}

void ModelBridge::take_response(int port, const Packet& response, uint64_t cycle) {
  const char* port_name = port == kParallel ? "parallel" : "TAP";
  if (!harness.check((response.opcode() & TMB_RESPONSE_BIT) != 0,
                     std::string(port_name) + " port returned a packet without the response bit: " +
                         response.describe())) {
    return;
  }
  const uint32_t opcode = response.opcode() & 0x7Fu;
  const uint32_t seq = response.seq();
  std::deque<Outstanding>& list = outstanding_[port];

  // Framer errors with the same status, then accepted requests, then framer errors of another status
  int match = -1;
  for (size_t i = 0; match < 0 && i < list.size(); i++) {
    const Packet& want = list[i].prediction;
    if (list[i].framer_error && (want.opcode() & 0x7Fu) == opcode && want.seq() == seq &&
        want.status() == response.status()) {
      match = static_cast<int>(i);
    }
  }
  for (size_t i = 0; match < 0 && i < list.size(); i++) {
    if (!list[i].framer_error && list[i].request.opcode() == opcode && list[i].request.seq() == seq) {
      match = static_cast<int>(i);
    }
  }
  for (size_t i = 0; match < 0 && i < list.size(); i++) {
    const Packet& want = list[i].prediction;
    if (list[i].framer_error && (want.opcode() & 0x7Fu) == opcode && want.seq() == seq) match = static_cast<int>(i);
  }
  if (match < 0) {
    harness.check(false, std::string("unexpected response on the ") + port_name + " port: " + response.describe());
    return;
  }

  // A TAP packet answered before the model let it leave its framer: the wait that held it is over,
  // and the fence must have let it go
  if (port == kTapPort && !list[match].executed) {
    const std::string answered = "the TAP answer to " + list[match].request.describe();
    if (model_->tap_waiting) end_tap_wait(answered);
    tap_flush();
    if (!list[match].executed) {
      harness.check(false, answered + " came out while the root fence held it in its framer");
      tap_flush(true);
    }
  }

  Outstanding item = std::move(list[match]);
  list.erase(list.begin() + match);
  if (port == kTapPort && item.answer) {
    if (model_->tap_on_way.count(item.answer)) {
      harness.check(model_->tap_arrive(item.answer), "the egress must drop " + response.describe() +
                                                         ", which is not of the current TAP session");
    }
    model_->tap_fetched(item.answer);
  }
  compare(item, response);
  answer_tracked(item, response);
  close_repair_windows(item);
  compared_++;
  if (verbose) harness.note(std::string(port_name) + " " + response.describe());
  received_[port][{opcode, static_cast<uint8_t>(seq)}].push_back({response, cycle});
  arrivals_[port].push_back({opcode, static_cast<uint8_t>(seq)});
}

void ModelBridge::execute(Outstanding& item) {
  const Packet& request = item.request;
  const uint32_t opcode = request.opcode();

  // START: the model's memories become the harness's contents from when the START was queued
  if (opcode == TMB_OP_START) {
    for (auto& [index, contents] : item.snapshots) {
      ArrayModel& target = array(index);
      if (target.in_flight) continue;
      const uint32_t state = target.visible_state();
      if (state != TMB_ARRAY_IDLE && state != TMB_ARRAY_DONE) continue;
      const int64_t offset = static_cast<int64_t>(item.queued) + kStartLatency - static_cast<int64_t>(target.time);
      main_memory_[index]->load(contents.first, offset);
      spare_memory_[index]->load(contents.second, offset);
    }
  }

  // STOP: the flags it changes, in case the design had already finished. READ_STATUS: the stops
  // accepted before it, as later ones may be executed by the model before its answer arrives
  std::vector<bool> stopped_before;
  if (opcode == TMB_OP_STOP || opcode == TMB_OP_READ_STATUS) {
    for (int i = 0; i < build_.arrays(); i++) stopped_before.push_back(array(i).timing_stopped);
  }

  // The model's budget is not known until an undecided SET_BUDGET is answered
  if (budget_open_ > 0 && (opcode == TMB_OP_START || opcode == TMB_OP_SET_BUDGET || opcode == TMB_OP_READ_POWER ||
                           opcode == TMB_OP_ROOT_STATUS || opcode == TMB_OP_READ_STATUS)) {
    harness.check(false, request.describe() + " was sent before the answer to a SET_BUDGET whose outcome timing "
                                              "decides, so the model cannot predict it");
  }

  // After a failed boot the root copy is not defined until a chain capture fills it, so the CRC of a
  // CHAIN_LOAD and the registers it loads cannot be predicted. Its status and length still can.
  const bool root_copy_undefined = opcode == TMB_OP_CHAIN_LOAD && !model_->root_copy_defined;

  prepare_ecc_run(request);
  std::vector<RepairRegister> repair_before;
  for (int index = 0; index < build_.arrays(); index++) repair_before.push_back(repair_at(index));

  item.prediction = model_->execute(request);
  item.prediction.port = item.port;
  item.executed = true;
  if (root_copy_undefined && item.prediction.status() == TMB_ST_OK) {
    item.root_copy_undefined = true;
    harness.check(false, request.describe() + " loads the root copy, which a failed boot left undefined, so the model "
                                              "cannot predict its CRC or the repair registers it loads");
  }
  open_repair_windows(item, repair_before);
  for (int node : item.nodes) {
    if (node >= 0 && node < build_.nodes && !model_->nodes[node]->ecc_run_items.empty()) place_ecc_run(node, item.queued);
  }
  track_command(item);
  if (verbose && (opcode == TMB_OP_SET_BUDGET || opcode == TMB_OP_READ_POWER)) {
    harness.note("model at " + request.describe() + ": " + describe_power() + ", answer " + item.prediction.describe());
  }
  if (opcode == TMB_OP_SET_BUDGET && model_->budget_undecided) {
    item.budget_check = model_->budget_undecided;
    for (int i = 0; i < build_.arrays(); i++) item.earliest_done.push_back(watches_[i].earliest_done);
    budget_open_++;
  }

  // Arrays that acted
  std::vector<int> acted;
  const uint32_t status = item.prediction.status();
  const bool multicast = request.broadcast();
  uint32_t good_nodes = 0;
  if (multicast && item.prediction.payload.size() == 3) {
    good_nodes = (item.prediction.payload[0] & 0xFFFFu) & ~(item.prediction.payload[0] >> 16);
  } else if (!multicast && status == TMB_ST_OK && request.dest() != TMB_DEST_ROOT) {
    good_nodes = 1u << request.dest();
  }
  for (int node = 0; node < build_.nodes; node++) {
    if (!(good_nodes & (1u << node))) continue;
    for (int slot = 0; slot < build_.slots; slot++) {
      if (request.slot_mask() & (1u << slot)) acted.push_back(node * build_.slots + slot);
    }
  }

  for (int index : acted) {
    ArrayWatch& watch = watches_[index];
    switch (opcode) {
      case TMB_OP_START:
      case TMB_OP_CLEAR_STATUS:
        // A run cleared at a stop point made the test events before that point only
        if (opcode == TMB_OP_CLEAR_STATUS && build_.desc(index).ecc) {
          EccTracker& tracker = *trackers_[index / build_.slots];
          if (watch.latest_timing) {
            tracker.cut_run(index, op_position(index, static_cast<int>(watch.last_point[0]),
                                               static_cast<int>(watch.last_point[1]), static_cast<int>(watch.last_point[2])),
                            harness.cycle());
          } else {
            tracker.close_run(index, harness.cycle());
          }
        }
        watch = ArrayWatch{};
        watch.start_queued = item.queued;
        if (opcode == TMB_OP_START) {
          watch.elements = model_->nodes[index / build_.slots]->elements;
          watch.stride_log2 = model_->nodes[index / build_.slots]->stride_log2;
          watch.earliest_done = item.queued + algorithm_cycles(watch.elements, build_.desc(index).depth);
        }
        break;
      case TMB_OP_RESUME:
        watch.earliest_done = 0;
        watch.exact_stop_seen = false;
        watch.stop_command = false;
        watch.stop_counted = false;
        break;
      case TMB_OP_STOP:
        watch.stop_command = true;
        break;
      default:
        break;
    }
  }
  if (opcode == TMB_OP_STOP || opcode == TMB_OP_READ_STATUS) item.stopped_before = stopped_before;
  if (opcode == TMB_OP_READ_COUNTERS) item.stale_assumed = assumed_;
  if (opcode == TMB_OP_READ_POWER) {
    for (int i = 0; i < build_.arrays(); i++) {
      item.started_before.push_back(array(i).in_flight || array(i).visible_state() == TMB_ARRAY_STOPPED);
    }
  }
  if (opcode == TMB_OP_SCAN_READ && status == TMB_ST_OK && scan_shifts_done) {
    const ScanNodeModel& scan = model_->nodes[request.dest()]->scan;
    const uint64_t done = std::min(scan_shifts_done(static_cast<int>(request.dest())), scan.shifts);
    item.scan_reports = scan.reports_between(done, scan.shifts);
  }
  if (opcode == TMB_OP_READ_FAIL && status == TMB_ST_OK) {
    item.fifo_base = array(static_cast<int>(request.dest()) * build_.slots + __builtin_ctz(request.slot_mask())).acknowledged;
  }
}

// COMPARISON
bool ModelBridge::same(const Packet& expected, const Packet& seen, const std::string& what) {
  if (expected == seen) return true;
  std::string text = what + " differs from the model\n    expected " + expected.describe() + "\n    seen     " +
                     seen.describe();
  for (size_t i = 0; i < std::max(expected.payload.size(), seen.payload.size()); i++) {
    const bool in_both = i < expected.payload.size() && i < seen.payload.size();
    if (in_both && expected.payload[i] == seen.payload[i]) continue;
    text += "\n    first differing payload word " + std::to_string(i) + ": expected " +
            (i < expected.payload.size() ? hex_word(expected.payload[i]) : std::string("none")) + ", seen " +
            (i < seen.payload.size() ? hex_word(seen.payload[i]) : std::string("none"));
    break;
  }
  return harness.check(false, text);
}

bool ModelBridge::check_header(const Packet& expected, const Packet& seen, bool length_too) {
  const uint32_t mask = length_too ? 0xFFFFFFFFu : ~(TMB_CMD_LENGTH_MASK << TMB_CMD_LENGTH_SHIFT);
  const bool good = expected.route == seen.route && (expected.command & mask) == (seen.command & mask) &&
                    seen.length() == seen.payload.size();
  if (!good) {
    harness.check(false, "response header differs from the model\n    expected " + expected.describe() +
                             "\n    seen     " + seen.describe());
  }
  return good;
}

void ModelBridge::compare(const Outstanding& item, const Packet& seen) {
  const std::string where = std::string(item.port == kParallel ? "parallel" : "TAP") + " response to " +
                            item.request.describe();
  if (item.framer_error) {
    same(item.prediction, seen, where);
    return;
  }
  switch (item.request.opcode()) {
    case TMB_OP_READ_STATUS: compare_status(item, seen); return;
    case TMB_OP_READ_FAIL: compare_read_fail(item, seen); return;
    case TMB_OP_READ_POWER: compare_power(item, seen); return;
    case TMB_OP_SET_BUDGET: compare_budget(item, seen); return;
    case TMB_OP_READ_COUNTERS: compare_counters(item, seen); return;
    case TMB_OP_STOP: compare_stop(const_cast<Outstanding&>(item), seen); return;
    case TMB_OP_READ_RA: compare_read_ra(item, seen); return;
    case TMB_OP_CHAIN_LOAD:
      if (item.root_copy_undefined) {
        check_header(item.prediction, seen, true);
        return;
      }
      same(item.prediction, seen, where);
      return;
    case TMB_OP_READ_ECC:
      // The entries and counts depend on when events arrived, which the node's ECC tracker judges
      if (item.prediction.status() == TMB_ST_OK && seen.status() == TMB_ST_OK) {
        if (check_header(item.prediction, seen, false)) {
          const size_t count = seen.payload.empty() ? 0 : (seen.payload[0] & TMB_ECC_COUNT_MASK);
          harness.check(seen.payload.size() == TMB_ECC_HEAD_WORDS + TMB_ECC_ENTRY_WORDS * count,
                        where + " has " + std::to_string(seen.payload.size()) + " payload words for " +
                            std::to_string(count) + " entries");
        }
        return;
      }
      same(item.prediction, seen, where);
      return;
    case TMB_OP_SCAN_READ:
      if (!item.scan_reports.empty()) {
        compare_scan_read(item, seen);
        return;
      }
      same(item.prediction, seen, where);
      return;
    default: same(item.prediction, seen, where); return;
  }
}

// Every array that is not idle, as the model holds it: visible state, granted, in flight, timing stop
std::string ModelBridge::describe_power() {
  std::string text = "budget " + std::to_string(model_->budget) + ", arrays";
  int shown = 0;
  for (int index = 0; index < build_.arrays(); index++) {
    const ArrayModel& target = array(index);
    if (target.state == TMB_ARRAY_IDLE && !target.in_flight) continue;
    text += " " + std::to_string(index) + ":" + std::to_string(target.visible_state()) + "/" +
            std::to_string(target.state) + (target.granted ? "g" : "") + (target.in_flight ? "f" : "") +
            (target.timing_stopped ? "t" : "") + "w" + std::to_string(build_.desc(index).weight());
    shown++;
  }
  return shown ? text : text + " all idle";
}

bool ModelBridge::settled(int index) {
  const ArrayModel& target = array(index);
  return !target.in_flight || watches_[index].exact_stop_seen;
}

bool ModelBridge::any_in_flight() const {
  for (const auto& node : model_->nodes) {
    for (const auto& target : node->arrays) {
      if (target->in_flight) return true;
    }
  }
  return false;
}

void ModelBridge::compare_status(const Outstanding& item, const Packet& seen) {
  const Packet& want = item.prediction;
  const std::string where = "READ_STATUS of node " + std::to_string(item.request.dest());
  if (want.status() != TMB_ST_OK || seen.status() != TMB_ST_OK || seen.payload.size() != 21 ||
      want.payload.size() != 21) {
    same(want, seen, where);
    return;
  }
  if (!check_header(want, seen, true)) return;
  // The ECC bits depend on when events arrived, which the node's ECC tracker judges
  const uint32_t ecc_bits = TMB_NODE_ECC_ALARM | TMB_NODE_ECC_UNCORRECTABLE;
  harness.check((seen.payload[0] & ~ecc_bits) == (want.payload[0] & ~ecc_bits),
                where + " node word " + hex_word(seen.payload[0]) + ", expected " + hex_word(want.payload[0]));
  for (int slot = 0; slot < build_.slots; slot++) {
    const int index = static_cast<int>(item.request.dest()) * build_.slots + slot;
    const bool stopped = index < static_cast<int>(item.stopped_before.size()) && item.stopped_before[index];
    compare_slot_status(static_cast<int>(item.request.dest()), slot, &want.payload[1 + 5 * slot],
                        &seen.payload[1 + 5 * slot], stopped, where + " slot " + std::to_string(slot));
  }
}

const std::vector<uint32_t>& ModelBridge::run_elements(int index) const {
  const ArrayWatch& watch = watches_[index];
  return watch.elements.empty() ? model_->nodes[index / build_.slots]->elements : watch.elements;
}

uint64_t ModelBridge::op_position(int index, int element, int op, int row) const {
  const NodeModel& node = *model_->nodes[index / build_.slots];
  const SlotDesc& desc = build_.desc(index);
  const ArrayWatch& watch = watches_[index];
  const std::vector<uint32_t>& elements = watch.elements.empty() ? node.elements : watch.elements;
  const int stride_log2 = watch.elements.empty() ? node.stride_log2 : watch.stride_log2;
  uint64_t position = 0;
  for (int e = 0; e < element && e < static_cast<int>(elements.size()); e++) {
    if (elements[e] & TMB_ELEMENT_PAUSE) continue;
    position += static_cast<uint64_t>(desc.depth) * (field(elements[e], TMB_ELEMENT_LAST_OP_SHIFT, 3) + 1);
  }
  if (element >= static_cast<int>(elements.size()) || (elements[element] & TMB_ELEMENT_PAUSE)) return position;
  const uint32_t word = elements[element];
  const int ops = static_cast<int>(field(word, TMB_ELEMENT_LAST_OP_SHIFT, 3)) + 1;
  const int depth = desc.depth;
  const int bits = desc.addr_bits;
  int step = row;
  switch (field(word, TMB_ELEMENT_ORDER_SHIFT, 2)) {
    case TMB_ORDER_UP: step = row; break;
    case TMB_ORDER_DOWN: step = depth - 1 - row; break;
    case TMB_ORDER_COMPLEMENT: step = row < depth / 2 ? 2 * row : 2 * (depth - 1 - row) + 1; break;
    default: {
      const int k = stride_log2;
      step = k == 0 ? row : (((row >> k) | (row << (bits - k))) & (depth - 1));
      break;
    }
  }
  return position + static_cast<uint64_t>(step) * ops + static_cast<uint64_t>(op);
}

void ModelBridge::check_stop_point(int index, const uint32_t* seen_words, const std::string& where) {
  // Every operation before the stop point completed and none after it was issued, so the failing
  // reads counted at the stop are exactly the model's failing reads before the point
  const ArrayModel& target = array(index);
  const int element = static_cast<int>(field(seen_words[0], 16, 4));
  const int op = static_cast<int>(field(seen_words[0], 20, 3));
  const int row = static_cast<int>(field(seen_words[1], 0, 12));
  const uint64_t point = op_position(index, element, op, row);
  std::set<uint64_t> failing;
  std::set<uint64_t> before;
  for (const Record& record : target.stream) {
    const uint64_t position = op_position(index, record.element, record.op, record.row);
    failing.insert(position);
    if (position < point) before.insert(position);
  }
  const uint32_t reads = field(seen_words[2], 0, 16);
  if (reads != 0xFFFF) {
    harness.check(reads == before.size(),
                  where + " stopped at element " + std::to_string(element) + " op " + std::to_string(op) + " row " +
                      std::to_string(row) + " with " + std::to_string(reads) + " failing reads, where the model has " +
                      std::to_string(before.size()) + " before that point");
  }
  if (field(seen_words[0], 8, 3) == TMB_STOP_FAIL) {
    harness.check(!before.empty(), where + " stopped on a fail before any failing read of the model");
  }
}

void ModelBridge::check_failing_prefix(int index, const uint32_t* seen_words, const std::string& where) {
  // The words are one snapshot, so the failed flag, failing rows and failing columns must be those of
  // exactly the first failing reads of the model's stream, as many as the snapshot counts
  const ArrayModel& target = array(index);
  const uint32_t reads = field(seen_words[2], 0, 16);
  if (reads == 0xFFFF) return;
  uint32_t counted = 0;
  std::set<std::pair<int, int>> rows;
  Bits columns;
  uint64_t previous = ~0ull;
  for (const Record& record : target.stream) {
    const uint64_t position = op_position(index, record.element, record.op, record.row);
    if (position != previous) {
      if (counted == reads) break;
      counted++;
      previous = position;
    }
    const bool spare_row = target.run.raw_view && record.spare;
    rows.insert({record.element, spare_row ? -1 - record.row : record.row});
    columns = columns | record.column_bits();
  }
  const uint32_t want_rows = std::min<uint32_t>(static_cast<uint32_t>(rows.size()), 0xFFFF);
  const uint32_t want_columns = std::min<uint32_t>(static_cast<uint32_t>(columns.popcount()), 0xFFFF);
  const bool failed = (seen_words[0] >> 3) & 1u;
  harness.check(counted == reads && failed == (reads != 0) && field(seen_words[2], 16, 16) == want_rows &&
                    field(seen_words[3], 0, 16) == want_columns,
                where + " is no snapshot of the model's run: failed " + std::to_string(failed) + ", failing reads " +
                    std::to_string(reads) + ", rows " + std::to_string(field(seen_words[2], 16, 16)) + ", columns " +
                    std::to_string(field(seen_words[3], 0, 16)) + ", where the model's first " +
                    std::to_string(counted) + " failing reads give " + std::to_string(want_rows) + " rows and " +
                    std::to_string(want_columns) + " columns");
}

void ModelBridge::compare_slot_status(int node, int slot, const uint32_t* want, const uint32_t* seen,
                                      bool stopped_at_request, const std::string& where) {
  const int index = node * build_.slots + slot;
  ArrayModel& target = array(index);
  ArrayWatch& watch = watches_[index];
  const uint32_t seen_state = field(seen[0], 0, 3);
  const uint32_t seen_cause = field(seen[0], 8, 3);
  const bool model_breakpoint = target.state == TMB_ARRAY_STOPPED && !target.timing_stopped;
  const bool timing_allowed = target.timing_stopped || target.timing_stop_possible || watch.stop_command;
  bool exact = !target.in_flight || watch.exact_stop_seen;

  if (!exact) {
    switch (seen_state) {
      case TMB_ARRAY_DONE:
        // A STOP that acted leaves the array STOPPED, so DONE needs the model's run ended and no STOP
        if (!harness.check(target.state == TMB_ARRAY_DONE && !stopped_at_request,
                           where + " is DONE where the model's array is in state " +
                               std::to_string(target.visible_state()))) {
          return;
        }
        target.in_flight = false;
        target.timing_stopped = false;
        // Every test event of the run has reached the log within three clocks of the decode
        if (target.run.ecc_view) trackers_[node]->close_run(index, harness.cycle() + 3);
        watch.done_seen = true;
        watch.done_cycle = harness.cycle();
        watch.run_cycles = seen[4];
        exact = true;
        break;
      case TMB_ARRAY_STOPPED: {
        const bool at_point = model_breakpoint && field(seen[0], 16, 7) == field(want[0], 16, 7) &&
                              field(seen[1], 0, 12) == field(want[1], 0, 12);
        // A stop on fail decided at compare for an earlier read can land on the breakpoint's stop
        // point, and then either request may be reported as the cause
        bool cause_ok = seen_cause == field(want[0], 8, 3);
        if (at_point && !cause_ok && seen_cause == TMB_STOP_FAIL && target.run.stop_on_fail) {
          const uint64_t point = op_position(index, static_cast<int>(field(want[0], 16, 4)),
                                             static_cast<int>(field(want[0], 20, 3)), static_cast<int>(field(want[1], 0, 12)));
          for (const Record& record : target.stream) {
            const uint64_t position = op_position(index, record.element, record.op, record.row);
            cause_ok = cause_ok || (position < point && position + compare_window(target) >= point);
          }
        }
        if (at_point && cause_ok) {
          if (target.run.ecc_view) trackers_[node]->close_run(index, harness.cycle() + 3);
          watch.exact_stop_seen = true;
          watch.exact_stops++;
          watch.exact_cause = seen_cause;
          if (verbose) harness.note(where + " stopped at the model's breakpoint stop");
          watch.latest_timing = false;
          exact = true;
        } else if (timing_allowed) {
          target.timing_stopped = true;
        } else {
          harness.check(false, where + " is STOPPED (cause " + std::to_string(seen_cause) +
                                   ") where the model allows no stop");
          return;
        }
        break;
      }
      case TMB_ARRAY_STOPPING:
        harness.check(timing_allowed || model_breakpoint, where + " is STOPPING where the model allows no stop");
        break;
      case TMB_ARRAY_WAITING:
      case TMB_ARRAY_RUNNING:
        harness.check(!stopped_at_request,
                      where + " is in state " + std::to_string(seen_state) + " after its stop was accepted");
        break;
      default:
        harness.check(false, where + " is in state " + std::to_string(seen_state) + " while the model runs it");
        return;
    }
  }

  note_grant(index, seen);

  if (exact) {
    // Stop cause and point: the model's, or those seen at the latest stop when timing decided it
    uint32_t want_cause = watch.exact_stops > 0 ? watch.exact_cause : field(want[0], 8, 3);
    uint32_t want_point[3] = {field(want[0], 16, 4), field(want[0], 20, 3), field(want[1], 0, 12)};
    if (watch.latest_timing) {
      want_cause = watch.last_cause;
      for (int i = 0; i < 3; i++) want_point[i] = watch.last_point[i];
    }
    const bool seen_point_zero = field(seen[0], 16, 7) == 0 && field(seen[1], 0, 12) == 0;
    bool stop_fields_ok = seen_cause == want_cause && field(seen[0], 16, 4) == want_point[0] &&
                          field(seen[0], 20, 3) == want_point[1] && field(seen[1], 0, 12) == want_point[2];
    if (!stop_fields_ok && seen_state == TMB_ARRAY_DONE && seen_point_zero) {
      // A fail or breakpoint stop whose point lies past the last operation ends the run and keeps its
      // cause: the model's own such stop, or a stop on fail decided at compare for one of the last reads
      const bool model_final = field(want[0], 8, 3) != 0 && field(want[0], 16, 7) == 0 && field(want[1], 0, 12) == 0;
      bool late_fail = false;
      if (target.run.stop_on_fail) {
        const uint64_t end = op_position(index, static_cast<int>(run_elements(index).size()), 0, 0);
        for (const Record& record : target.stream) {
          late_fail = late_fail || op_position(index, record.element, record.op, record.row) + compare_window(target) >= end;
        }
      }
      stop_fields_ok = (model_final && seen_cause == field(want[0], 8, 3)) ||
                       (late_fail && seen_cause == TMB_STOP_FAIL);
    }
    harness.check(stop_fields_ok,
                  where + " in state " + std::to_string(seen_state) + " reports stop cause " +
                      std::to_string(seen_cause) + " at element " + std::to_string(field(seen[0], 16, 4)) + " op " +
                      std::to_string(field(seen[0], 20, 3)) + " row " + std::to_string(field(seen[1], 0, 12)) +
                      ", expected cause " + std::to_string(want_cause) + " at element " + std::to_string(want_point[0]) +
                      " op " + std::to_string(want_point[1]) + " row " + std::to_string(want_point[2]) +
                      (watch.latest_timing ? " (as seen at the latest stop)" : ""));
    struct Field {
      const char* name;
      int word;
      int low;
      int bits;
    };
    static const Field fields[] = {
        {"state", 0, 0, 3},           {"failed", 0, 3, 1},         {"run flags", 0, 4, 3},
        {"ECC view", 0, 7, 1},        {"reserved", 0, 11, 1},      {"occupancy", 0, 12, 4},
        {"reserved", 0, 23, 9},       {"reserved", 1, 12, 4},      {"dropped", 1, 16, 16},
        {"failing reads", 2, 0, 16},  {"failing rows", 2, 16, 16}, {"failing columns", 3, 0, 16},
        {"reserved", 3, 16, 16},
    };
    std::string differences;
    for (const Field& item : fields) {
      const uint32_t got = field(seen[item.word], item.low, item.bits);
      const uint32_t expected = field(want[item.word], item.low, item.bits);
      if (got == expected) continue;
      differences += std::string(differences.empty() ? "" : ", ") + item.name + " " + std::to_string(got) +
                     " (expected " + std::to_string(expected) + ")";
    }
    if (!differences.empty()) {
      harness.check(false, where + " in state " + std::to_string(seen_state) + " differs from the model in " +
                               differences + ": seen " + hex_word(seen[0]) + " " + hex_word(seen[1]) + " " +
                               hex_word(seen[2]) + " " + hex_word(seen[3]) + ", expected " + hex_word(want[0]) + " " +
                               hex_word(want[1]) + " " + hex_word(want[2]) + " " + hex_word(want[3]));
    }

    // Run cycles of an idle array, zeroed by reset and CLEAR_STATUS
    if (field(want[0], 0, 3) == TMB_ARRAY_IDLE) {
      harness.check(seen[4] == want[4], where + " in state " + std::to_string(seen_state) + " reads " +
                                            std::to_string(seen[4]) + " run cycles where the model's idle array has " +
                                            std::to_string(want[4]));
    }

    // Run cycles of a whole run without stops
    if (seen_state == TMB_ARRAY_DONE && watch.timing_stops == 0 && watch.exact_stops == 0 &&
        field(want[0], 0, 3) == TMB_ARRAY_DONE) {
      const uint64_t ops = algorithm_cycles(run_elements(index), build_.slot[slot].depth);
      harness.check(seen[4] >= ops || seen[4] == 0xFFFFFFFFu,
                    where + " ran " + std::to_string(seen[4]) + " cycles, fewer than its " + std::to_string(ops) +
                        " operations");
      const bool unthrottled = !target.run.diagnosis || target.stream.empty();
      if (unthrottled) {
        harness.check(seen[4] <= ops + 32, where + " ran " + std::to_string(seen[4]) + " cycles for " +
                                               std::to_string(ops) + " operations, more than 32 over");
      }
    }
    return;
  }

  // Timing-dependent state: properties only
  const uint32_t flags = (15u << 4);
  harness.check((seen[0] & flags) == (want[0] & flags),
                where + " run flags " + hex_word(seen[0]) + ", expected " + hex_word(want[0]));
  harness.check(!(seen[0] & 8u) || (want[0] & 8u), where + " has failed set where the model has no fail");
  harness.check(field(seen[0], 12, 4) <= kFifoDepth, where + " FIFO occupancy " + std::to_string(field(seen[0], 12, 4)));
  harness.check((seen[0] & 0xFF800800u) == 0 && (seen[1] & 0xF000u) == 0 &&
                    (seen[3] >> 16) == 0,
                where + " reserved bits set: " + hex_word(seen[0]) + " " + hex_word(seen[1]) + " " + hex_word(seen[3]));
  harness.check(field(seen[1], 16, 16) <= field(want[1], 16, 16) && field(seen[2], 0, 16) <= field(want[2], 0, 16) &&
                    field(seen[2], 16, 16) <= field(want[2], 16, 16) && field(seen[3], 0, 16) <= field(want[3], 0, 16),
                where + " counters above the model's whole run: " + hex_word(seen[1]) + " " + hex_word(seen[2]) + " " +
                    hex_word(seen[3]) + " against " + hex_word(want[1]) + " " + hex_word(want[2]) + " " +
                    hex_word(want[3]));

  harness.check(seen_state != TMB_ARRAY_WAITING || (seen[2] == 0 && field(seen[3], 0, 16) == 0),
                where + " is WAITING with failing reads, rows or columns counted: " + hex_word(seen[2]) + " " +
                    hex_word(seen[3]));
  check_failing_prefix(index, seen, where);

  if (seen_state == TMB_ARRAY_STOPPED && target.timing_stopped) {
    bool cause_ok = false;
    switch (seen_cause) {
      case TMB_STOP_FAIL: cause_ok = target.run.stop_on_fail; break;
      case TMB_STOP_BREAKPOINT0:
      case TMB_STOP_BREAKPOINT1: {
        const Breakpoint& bp = model_->nodes[node]->breakpoints[seen_cause - TMB_STOP_BREAKPOINT0];
        cause_ok = bp.valid && bp.slot == slot && bp.data;
        break;
      }
      case TMB_STOP_COMMAND: cause_ok = watch.stop_command; break;
      default: break;
    }
    std::string model_stop;
    if (model_breakpoint) {
      model_stop = ", while the model stops at its breakpoint with cause " + std::to_string(field(want[0], 8, 3)) +
                   " at element " + std::to_string(field(want[0], 16, 4)) + " op " + std::to_string(field(want[0], 20, 3)) +
                   " row " + std::to_string(field(want[1], 0, 12));
    }
    harness.check(cause_ok, where + " stopped with cause " + std::to_string(seen_cause) + " at element " +
                                std::to_string(field(seen[0], 16, 4)) + " op " + std::to_string(field(seen[0], 20, 3)) +
                                " row " + std::to_string(field(seen[1], 0, 12)) + ", a cause the model does not allow" +
                                model_stop);
    check_stop_point(index, seen, where);
    if (!watch.stop_counted) {
      watch.stop_counted = true;
      watch.timing_stops++;
      watch.latest_timing = true;
      watch.last_cause = seen_cause;
      watch.last_point[0] = field(seen[0], 16, 4);
      watch.last_point[1] = field(seen[0], 20, 3);
      watch.last_point[2] = field(seen[1], 0, 12);
      if (verbose) {
        harness.note(where + " stopped with cause " + std::to_string(seen_cause) + " at element " +
                     std::to_string(watch.last_point[0]) + " op " + std::to_string(watch.last_point[1]) + " row " +
                     std::to_string(watch.last_point[2]));
      }
    }
  }
}

void ModelBridge::compare_read_fail(const Outstanding& item, const Packet& seen) {
  const Packet& want = item.prediction;
  const int index = static_cast<int>(item.request.dest()) * build_.slots + __builtin_ctz(item.request.slot_mask());
  const std::string where = "READ_FAIL of array " + std::to_string(index);
  if (want.status() != TMB_ST_OK || seen.status() != TMB_ST_OK || seen.payload.empty() || want.payload.empty()) {
    same(want, seen, where);
    return;
  }
  const ArrayModel& target = array(index);
  const bool exact = !target.in_flight || watches_[index].exact_stop_seen;
  const uint32_t count = field(seen.payload[0], 0, 4);
  if (exact) {
    if (!same(want, seen, where)) return;
  } else {
    if (!check_header(want, seen, false)) return;
    const uint32_t model_count = field(want.payload[0], 0, 4);
    const uint32_t left = field(seen.payload[0], 4, 4);
    bool good = harness.check(count <= model_count && left <= kFifoDepth && left >= count &&
                                  field(seen.payload[0], 8, 16) <= field(want.payload[0], 8, 16) &&
                                  (seen.payload[0] >> 24) == 0,
                              where + " word 0 " + hex_word(seen.payload[0]) + " does not fit the model's " +
                                  hex_word(want.payload[0]));
    if (count > model_count) {
      for (uint32_t record = 0; record < count && seen.payload.size() >= 8 + 7 * record; record++) {
        harness.note(where + " returned " + Record::from_words(&seen.payload[1 + 7 * record]).describe());
      }
    }
    good = good && harness.check(seen.payload.size() == 1 + 7 * count,
                                 where + " length " + std::to_string(seen.payload.size()) + " for " +
                                     std::to_string(count) + " records");
    if (!good) return;
    for (uint32_t record = 0; record < count; record++) {
      const std::vector<uint32_t> seen_words(seen.payload.begin() + 1 + 7 * record,
                                             seen.payload.begin() + 8 + 7 * record);
      const std::vector<uint32_t> want_words(want.payload.begin() + 1 + 7 * record,
                                             want.payload.begin() + 8 + 7 * record);
      if (seen_words != want_words) {
        harness.check(false, where + " record " + std::to_string(item.fifo_base + record) + " of the stream is " +
                                 Record::from_words(seen_words.data()).describe() + ", expected " +
                                 Record::from_words(want_words.data()).describe());
        return;
      }
    }
  }
  for (uint32_t record = 0; record < count; record++) watches_[index].returned[item.fifo_base + record] = true;
}

void ModelBridge::compare_power(const Outstanding& item, const Packet& seen) {
  const Packet& want = item.prediction;
  const bool started_then = std::find(item.started_before.begin(), item.started_before.end(), true) != item.started_before.end();
  if ((!any_in_flight() && !started_then) || want.status() != TMB_ST_OK || seen.status() != TMB_ST_OK) {
    same(want, seen, "READ_POWER");
    return;
  }
  if (!check_header(want, seen, true)) return;
  const int words = (build_.arrays() + 31) / 32;
  if (!harness.check(seen.payload.size() == static_cast<size_t>(2 + 2 * words), "READ_POWER length")) return;
  harness.check(seen.payload[0] == want.payload[0],
                "READ_POWER budget " + std::to_string(seen.payload[0]) + ", expected " + std::to_string(want.payload[0]));
  uint64_t weight = 0;
  uint64_t releasing = 0;  // weights of finished arrays, whose release may still be on its way
  for (int index = 0; index < build_.arrays(); index++) {
    const bool granted = (seen.payload[2 + index / 32] >> (index % 32)) & 1u;
    const bool waiting = (seen.payload[2 + words + index / 32] >> (index % 32)) & 1u;
    const ArrayModel& target = array(index);
    const std::string name = "READ_POWER array " + std::to_string(index);
    // An answer from another port may have shown the array done since the root took this snapshot
    const bool started = index < static_cast<int>(item.started_before.size()) && item.started_before[index];
    harness.check(!(granted && waiting), name + " both granted and waiting");
    harness.check(!granted || started || target.in_flight || target.visible_state() == TMB_ARRAY_STOPPED,
                  name + " holds power while it is not started");
    harness.check(!waiting || started || target.in_flight, name + " waits while it is not started");
    if (granted) weight += build_.desc(index).weight();
    if (!granted && target.state == TMB_ARRAY_DONE && !target.timing_stopped) releasing += build_.desc(index).weight();
  }
  // Releases reach the scheduler one per clock, so the weight in use may still hold finished arrays
  harness.check(seen.payload[1] >= weight && seen.payload[1] <= weight + releasing && seen.payload[1] <= seen.payload[0],
                "READ_POWER weight in use " + std::to_string(seen.payload[1]) + ", granted weights sum to " +
                    std::to_string(weight) + " with " + std::to_string(releasing) + " of finished arrays, budget " +
                    std::to_string(seen.payload[0]));
}

// An array that issued an operation in its run was granted, and it holds the grant until DONE or
// CLEAR_STATUS. A STOP met before the first operation proves nothing, because a waiting array can
// stop without a grant.
void ModelBridge::note_grant(int index, const uint32_t* seen_words) {
  ArrayModel& target = array(index);
  if (!target.in_flight || target.granted) return;
  const uint32_t state = field(seen_words[0], 0, 3);
  const uint32_t cause = field(seen_words[0], 8, 3);
  bool issued = state == TMB_ARRAY_RUNNING;
  if (state == TMB_ARRAY_STOPPED) {
    const uint64_t point = op_position(index, static_cast<int>(field(seen_words[0], 16, 4)),
                                       static_cast<int>(field(seen_words[0], 20, 3)),
                                       static_cast<int>(field(seen_words[1], 0, 12)));
    issued = (cause != TMB_STOP_NONE && cause != TMB_STOP_COMMAND) || point > 0 || field(seen_words[2], 0, 16) != 0;
  }
  if (issued) target.granted = true;
}

// SET_BUDGET: the model's verdict, or when timing decides, either answer, judged again with the
// arrays that cannot have finished by the time the answer came
void ModelBridge::compare_budget(const Outstanding& item, const Packet& seen) {
  const std::string where = "response to " + item.request.describe();
  if (!item.budget_check) {
    same(item.prediction, seen, where);
    return;
  }
  budget_open_--;
  const BudgetCheck& check = *item.budget_check;
  std::vector<bool> running;
  for (uint64_t cycle : item.earliest_done) running.push_back(cycle > harness.cycle());
  const BudgetVerdict verdict = check.verdict(running);
  Packet accepted = Packet::response(item.prediction.route, item.request.opcode(), item.request.seq(), TMB_ST_OK,
                                     {check.value});
  accepted.port = item.port;
  const Packet& refused = item.prediction;
  const std::string range = "weight in use " + std::to_string(check.least_in_use(running)) + " to " +
                            std::to_string(check.most_in_use(running)) + " under a budget of " +
                            std::to_string(check.budget);
  switch (verdict) {
    case BudgetVerdict::kAccept:
      if (same(accepted, seen, where + " (" + range + ")")) model_->settle_budget(true, check.value);
      return;
    case BudgetVerdict::kRefuse:
      same(refused, seen, where + " (" + range + ")");
      model_->settle_budget(false, check.value);
      return;
    default:
      break;
  }
  if (seen == accepted || seen == refused) {
    budget_timing_++;
    harness.note(where + " answered " + (seen == accepted ? "OK" : "BUDGET_ERROR") +
                 ", an outcome left to timing (" + range + ")");
    model_->settle_budget(seen == accepted, check.value);
    return;
  }
  same(refused, seen, where + " (OK or BUDGET_ERROR allowed, " + range + ")");
}

void ModelBridge::compare_counters(const Outstanding& item, const Packet& seen) {
  const Packet& want = item.prediction;
  if (want.status() != TMB_ST_OK || seen.status() != TMB_ST_OK || seen.payload.size() != 20 ||
      want.payload.size() != 20) {
    same(want, seen, "READ_COUNTERS");
    return;
  }
  if (!check_header(want, seen, true)) return;

  // All words come from one clock between the request's acceptance and its answer, so each port's
  // nine counters must equal one state of that port in the model over that span
  static const char* names[] = {"accepted",   "hunt_discards", "crc_errors", "header_errors", "seq_errors",
                                "duplicates", "addr_errors",   "timeouts",   "reset_drops"};
  for (int port = 0; port < 2; port++) {
    const std::vector<CounterState>& history = counter_history_[port];
    const uint64_t low = item.counter_low[port];
    const uint64_t high = port == kParallel ? harness.port_in().words_sent() : harness.cycle();
    std::array<uint32_t, 9> got{};
    std::copy(seen.payload.begin() + 9 * port, seen.payload.begin() + 9 * port + 9, got.begin());
    size_t first = 0;
    for (size_t i = 0; i < history.size() && history[i].key <= low; i++) first = i;
    bool found = false;
    size_t last = first;
    for (size_t i = first; i < history.size() && (i == first || history[i].key <= high); i++) {
      found = found || history[i].words == got;
      last = i;
    }
    if (found) continue;
    std::string text = std::string(port ? "TAP" : "parallel") + " counters of READ_COUNTERS match no state of the model between its acceptance and its answer:";
    for (int i = 0; i < 9; i++) {
      text += std::string(" ") + names[i] + " " + std::to_string(got[i]);
      if (history.empty()) continue;
      text += " (" + std::to_string(history[first].words[i]);
      if (last != first) text += " to " + std::to_string(history[last].words[i]);
      text += ")";
    }
    harness.check(false, text);
  }

  // Responses dropped for a stale epoch are counted when they reach the egress, which timing decides.
  // The count lies between the model's at the request's execution and the model's now with every
  // answer still owed.
  for (int port = 0; port < 2; port++) {
    const uint64_t counted = want.payload[18 + port];
    const uint64_t low = port == kTapPort && counted < 0xFFFFu ? counted - std::min(counted, item.stale_assumed) : counted;
    const uint64_t open = port == kTapPort ? tap_stale_open() : stale_allowance_[port];
    const uint64_t high = std::min<uint64_t>(std::max<uint64_t>(counted, model_->stale_drops[port]) + open, 0xFFFFu);
    harness.check(seen.payload[18 + port] >= low && seen.payload[18 + port] <= high,
                  std::string(port ? "TAP" : "parallel") + " stale_drops is " + std::to_string(seen.payload[18 + port]) +
                      ", expected " + std::to_string(low) + " to " + std::to_string(high));
  }
}

// A STOP the design refused had no effect, also for the READ_STATUS requests behind it, which the
// model executed after the STOP had stopped the array
void ModelBridge::undo_stop(const Outstanding& stop, int index) {
  array(index).timing_stopped = stop.stopped_before.at(index);
  watches_[index].stop_command = false;
  for (std::deque<Outstanding>& list : outstanding_) {
    for (Outstanding& other : list) {
      if (other.request.opcode() == TMB_OP_READ_STATUS && !other.framer_error &&
          index < static_cast<int>(other.stopped_before.size())) {
        other.stopped_before[index] = stop.stopped_before.at(index);
        const size_t word = 1 + 5 * static_cast<size_t>(index % build_.slots);
        if (static_cast<int>(other.request.dest()) == index / build_.slots && other.prediction.payload.size() == 21) {
          other.prediction.payload[word] = (other.prediction.payload[word] & ~7u) | array(index).visible_state();
        }
      }
    }
  }
}

void ModelBridge::compare_stop(Outstanding& item, const Packet& seen) {
  const Packet& want = item.prediction;
  const std::string where = "response to " + item.request.describe();
  if (item.request.broadcast() && !stop_predicted && want.payload.size() == 3 && seen.payload.size() == 3 &&
      seen.status() == TMB_ST_NODE_ERROR) {
    // Each node refuses a STOP decoded once the last operation of one of its masked arrays has
    // issued, which timing decides; the merged answer must follow from those refusals
    const uint32_t mask = item.request.slot_mask();
    const uint32_t responders = want.payload[0] & 0xFFFFu;
    const uint32_t want_errors = want.payload[0] >> 16;
    const uint32_t seen_errors = seen.payload[0] >> 16;
    const uint32_t extra = seen_errors & ~want_errors & responders;
    bool allowed = extra != 0 && (want_errors & ~seen_errors) == 0;
    for (int node = 0; allowed && node < build_.nodes; node++) {
      if (!(extra & (1u << node))) continue;
      for (int slot = 0; slot < build_.slots; slot++) {
        if ((mask & (1u << slot)) && array(node * build_.slots + slot).state != TMB_ARRAY_DONE) allowed = false;
      }
    }
    if (allowed) {
      for (int node = 0; node < build_.nodes; node++) {
        if (!(extra & (1u << node))) continue;
        for (int slot = 0; slot < build_.slots; slot++) {
          if (!(mask & (1u << slot))) continue;
          undo_stop(item, node * build_.slots + slot);
        }
      }
      const uint32_t errors = want_errors | extra;
      const uint32_t acted = responders & ~errors;
      const uint32_t flags = (acted ? mask : 0u) | (errors ? mask << 4 : 0u);
      const uint32_t count = static_cast<uint32_t>(__builtin_popcount(acted) * __builtin_popcount(mask));
      Packet refused = Packet::response(want.route, item.request.opcode(), item.request.seq(), TMB_ST_NODE_ERROR,
                                        {(errors << 16) | responders, flags, count});
      refused.port = item.port;
      item.prediction = refused;
      same(refused, seen, where + " (refused by nodes at the end of their runs)");
      return;
    }
  }
  if (!item.request.broadcast() && !stop_predicted && want.status() == TMB_ST_OK &&
      seen.status() == TMB_ST_STATE_ERROR) {
    // The design refuses a STOP decoded once the last operation of a masked array has issued, and one
    // that meets an array already stopping by a fail or a data breakpoint
    const int node = static_cast<int>(item.request.dest());
    uint32_t last_issued = 0;
    bool stopping = false;
    for (int slot = 0; slot < build_.slots; slot++) {
      if (!(item.request.slot_mask() & (1u << slot))) continue;
      const ArrayModel& target = array(node * build_.slots + slot);
      if (target.state == TMB_ARRAY_DONE) last_issued |= 1u << slot;
      stopping = stopping || target.timing_stop_possible;
    }
    if (last_issued || stopping) {
      for (int slot = 0; slot < build_.slots; slot++) {
        if (!(item.request.slot_mask() & (1u << slot))) continue;
        undo_stop(item, node * build_.slots + slot);
      }
      Packet refused = Packet::response(want.route, item.request.opcode(), item.request.seq(), TMB_ST_STATE_ERROR,
                                        {item.request.slot_mask() << 4, 0u});
      if (last_issued) refused = model_->nodes[node]->stop(item.request, last_issued);
      refused.port = item.port;
      item.prediction = refused;
      same(refused, seen, where + (last_issued ? " (refused at the end of the run)" : " (refused while stopping)"));
      return;
    }
  }
  same(want, seen, where);
}

// SCAN_READ: one of the reports the model held between the shifts already done at the request's entry
// and every shift of the scan data sent before it; a report mixed from two of them matches none
void ModelBridge::compare_scan_read(const Outstanding& item, const Packet& seen) {
  const Packet& want = item.prediction;
  const std::string where = "SCAN_READ of node " + std::to_string(item.request.dest());
  if (seen.status() != TMB_ST_OK || seen.payload.size() != 4) {
    same(want, seen, where);
    return;
  }
  if (!check_header(want, seen, true)) return;
  for (const std::vector<uint32_t>& report : item.scan_reports) {
    if (report == seen.payload) return;
  }
  std::string text = where + " is none of the " + std::to_string(item.scan_reports.size()) +
                     " reports the model held while it was on its way\n    seen    ";
  for (uint32_t word : seen.payload) text += " " + hex_word(word);
  for (const std::vector<uint32_t>& report : item.scan_reports) {
    text += "\n    model  ";
    for (uint32_t word : report) text += " " + hex_word(word);
  }
  harness.check(false, text);
}

void ModelBridge::compare_read_ra(const Outstanding& item, const Packet& seen) {
  const Packet& want = item.prediction;
  const int index = static_cast<int>(item.request.dest()) * build_.slots + __builtin_ctz(item.request.slot_mask());
  const std::string where = "READ_RA of array " + std::to_string(index);
  const uint32_t want_result = want.payload.empty() ? 0 : field(want.payload[0], 0, 2);
  if (want.status() != TMB_ST_OK || seen.status() != TMB_ST_OK || seen.payload.size() != 3 ||
      want.payload.size() != 3 || want_result < 2) {
    same(want, seen, where);
    return;
  }
  if (!check_header(want, seen, true)) return;

  // Several assignments can use the fewest spares, so a repair is checked against the fails
  ArrayModel& target = array(index);
  const uint32_t result = field(seen.payload[0], 0, 2);
  const RepairRegister repair = RepairRegister::from_words(seen.payload[1], seen.payload[2]);
  const uint32_t rows = field(seen.payload[0], 4, 2);
  const uint32_t cols = field(seen.payload[0], 8, 2);
  harness.check((seen.payload[0] & ~0x333u) == 0, where + " word 0 " + hex_word(seen.payload[0]) + " has reserved bits");
  if (result == 2) {
    const bool covers = repair_covers(target.stream, target.desc.width, repair);
    const uint32_t used_rows = repair.row_valid[0] + repair.row_valid[1];
    const uint32_t used_cols = repair.col_valid[0] + repair.col_valid[1];
    harness.check(want_result == 2 && covers && rows == used_rows && cols == used_cols,
                  where + " reports a repair " + hex_word(seen.payload[1]) + " " + hex_word(seen.payload[2]) +
                      " with " + std::to_string(rows) + " rows and " + std::to_string(cols) + " columns that " +
                      (covers ? "covers" : "does not cover") + " the fails; the model's result is " +
                      std::to_string(want_result) + " with " + std::to_string(target.ra_rows + target.ra_cols) +
                      " spares");
    if (rows + cols > static_cast<uint32_t>(target.ra_rows + target.ra_cols)) {
      harness.note(where + " uses " + std::to_string(rows + cols) + " spares where " +
                   std::to_string(target.ra_rows + target.ra_cols) + " would do");
    }
    target.ra_result = 2;
    target.ra_repair = repair;
    target.ra_rows = static_cast<int>(rows);
    target.ra_cols = static_cast<int>(cols);
    return;
  }

  // The search may miss a repair that needs a failing spare line
  bool spare_line_fails = false;
  for (const Record& record : target.stream) {
    spare_line_fails = spare_line_fails || record.spare || record.syndrome.get(target.desc.width) ||
                       record.syndrome.get(target.desc.width + 1);
  }
  harness.check(result == 3 && (want_result == 3 || spare_line_fails),
                where + " reports result " + std::to_string(result) + " where the model's is " +
                    std::to_string(want_result));
  if (result == 3 && want_result == 2) harness.note(where + " missed a repair that needs a failing spare line");
  target.ra_result = result;
}

// WAITING
Packet ModelBridge::wait(int port, uint32_t opcode, uint8_t seq, uint64_t max_cycles) {
  const uint64_t limit = harness.cycle() + max_cycles;
  const std::pair<uint32_t, uint8_t> key{opcode, seq};
  while (true) {
    poll();
    auto found = received_[port].find(key);
    if (found != received_[port].end() && !found->second.empty()) {
      Packet packet = found->second.front().packet;
      found->second.pop_front();
      return packet;
    }
    if (harness.cycle() >= limit) {
      harness.fail(std::string("no ") + (port == kParallel ? "parallel" : "TAP") + " response to " +
                   opcode_name(opcode) + " seq " + std::to_string(seq) + " within " + std::to_string(max_cycles) +
                   " cycles");
    }
    if (port == kParallel) {
      harness.step();
    } else {
      harness.tap().packet_scan(false, 0);
    }
  }
}

std::optional<Packet> ModelBridge::expect(const Packet& request, uint64_t max_cycles) {
  const int port = request.port;
  const std::pair<uint32_t, uint8_t> key{request.opcode(), static_cast<uint8_t>(request.seq())};
  const uint64_t limit = harness.cycle() + max_cycles;
  while (true) {
    poll();
    auto found = received_[port].find(key);
    if (found != received_[port].end() && !found->second.empty()) {
      Packet packet = found->second.front().packet;
      found->second.pop_front();
      return packet;
    }
    if (harness.cycle() >= limit) break;
    if (port == kParallel) {
      harness.step();
    } else {
      harness.tap().packet_scan(false, 0);
    }
  }
  harness.check(false, std::string("no ") + (port == kParallel ? "parallel" : "TAP") + " response to " +
                           request.describe() + " within " + std::to_string(max_cycles) + " cycles");
  std::deque<Outstanding>& list = outstanding_[port];
  for (auto item = list.begin(); item != list.end(); ++item) {
    const Packet& sent = item->framer_error ? item->prediction : item->request;
    if ((sent.opcode() & 0x7Fu) == request.opcode() && sent.seq() == request.seq()) {
      list.erase(item);
      break;
    }
  }
  return std::nullopt;
}

Packet ModelBridge::command(uint32_t route, uint32_t opcode, std::vector<uint32_t> payload, int port,
                            uint64_t max_cycles) {
  const Packet packet = request(route, opcode, std::move(payload), port);
  send(packet, port);
  return wait(packet, max_cycles);
}

bool ModelBridge::settle(int port, uint64_t max_cycles) {
  const uint64_t limit = harness.cycle() + max_cycles;
  while (true) {
    poll();
    if (outstanding_[port].empty()) return true;
    if (harness.cycle() >= limit) return false;
    if (port == kParallel) {
      harness.step();
    } else {
      harness.tap().packet_scan(false, 0);
    }
  }
}

bool ModelBridge::settle_all(uint64_t max_cycles) {
  const uint64_t limit = harness.cycle() + max_cycles;
  bool parallel = settle(kParallel, max_cycles);
  const uint64_t left = harness.cycle() < limit ? limit - harness.cycle() : 0;
  return settle(kTapPort, left) && parallel;
}

const std::vector<Record>& ModelBridge::model_stream(int index) {
  const ArrayModel& target = array(index);
  return target.run.diagnosis ? target.stream : target.production_kept;
}

bool ModelBridge::stream_complete(int index, std::string& reason) {
  const std::vector<Record>& stream = model_stream(index);
  const ArrayWatch& watch = watches_[index];
  for (size_t i = 0; i < stream.size(); i++) {
    if (!watch.returned.count(i)) {
      reason = "array " + std::to_string(index) + ": record " + std::to_string(i) + " of " +
               std::to_string(stream.size()) + " never returned (" + stream[i].describe() + ")";
      return false;
    }
  }
  for (const auto& entry : watch.returned) {
    if (entry.first >= stream.size()) {
      reason = "array " + std::to_string(index) + ": a record beyond the model's " + std::to_string(stream.size());
      return false;
    }
  }
  return true;
}

void ModelBridge::finish() {
  poll();
  for (auto& tracker : trackers_) tracker->advance(kOpenEnd - 1);
  collect_tracker_messages();
  if (functional_checks) {
    harness.note("functional traffic: " + std::to_string(functional_stats_.reads) + " reads (" +
                 std::to_string(functional_stats_.reads_checked) + " compared), " +
                 std::to_string(functional_stats_.writes) + " writes (" +
                 std::to_string(functional_stats_.writes_checked) + " compared), " +
                 std::to_string(functional_stats_.events) + " ECC events, " + std::to_string(functional_stats_.ignored) +
                 " requests ignored under test_active");
  }
  if (budget_timing_ > 0) {
    harness.note(std::to_string(budget_timing_) + " SET_BUDGET answer(s) whose outcome timing decided");
  }
  for (int port = 0; port < 2; port++) {
    const std::deque<Outstanding>& list = outstanding_[port];
    harness.check(list.empty(), std::to_string(list.size()) + " " + (port == kParallel ? "parallel" : "TAP") +
                                    " response(s) never came, first to " +
                                    (list.empty() ? std::string() : list.front().request.describe()));
  }
}

}  // namespace tmb
