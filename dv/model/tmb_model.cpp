#include "tmb_model.h"

#include <algorithm>
#include <map>
#include <numeric>

namespace tmb {

// FRAMER
bool FramerModel::idle_enabled() const {
  if (!have_command_) return idle_setting.command_enable;
  return scan_ ? idle_setting.scan_enable : idle_setting.command_enable;
}

void FramerModel::error(uint32_t status, std::vector<IngressEvent>& events) {
  uint32_t opcode = have_command_ ? current_.opcode() : 0;
  uint32_t seq = have_command_ ? current_.seq() : 0;
  Packet response = Packet::response(tmb_route_unicast(TMB_DEST_ROOT, 0), opcode, seq, status, {});
  response.port = port_;
  events.push_back({IngressEvent::kError, response});
  auto bump = [](uint32_t& counter) { counter = std::min<uint32_t>(counter + 1, 0xFFFF); };
  switch (status) {
    case TMB_ST_CRC_ERROR: bump(counters.crc_errors); break;
    case TMB_ST_HEADER_ERROR: bump(counters.header_errors); break;
    case TMB_ST_SEQ_ERROR: bump(counters.seq_errors); break;
    case TMB_ST_DUPLICATE: bump(counters.duplicates); break;
    case TMB_ST_ADDR_ERROR: bump(counters.addr_errors); break;
    case TMB_ST_TIMEOUT: bump(counters.timeouts); break;
    default: break;
  }
}

uint32_t FramerModel::address_check(const Packet& packet) const {
  OpcodeInfo info = opcode_info(packet.opcode());
  uint32_t dest = packet.dest();
  uint32_t node_mask = packet.node_mask();
  uint32_t slot_mask = packet.slot_mask();
  uint32_t existing = (build_.nodes >= 16) ? 0xFFFFu : ((1u << build_.nodes) - 1);
  if (packet.broadcast()) {
    if (dest != 0 || node_mask == 0 || (node_mask & ~existing) || !info.multicast_ok || info.root) {
      return TMB_ST_ADDR_ERROR;
    }
  } else {
    if (node_mask != 0) return TMB_ST_ADDR_ERROR;
    if (info.root != (dest == TMB_DEST_ROOT)) return TMB_ST_ADDR_ERROR;
    if (dest != TMB_DEST_ROOT && dest >= static_cast<uint32_t>(build_.nodes)) return TMB_ST_ADDR_ERROR;
  }
  int slots = __builtin_popcount(slot_mask);
  if (info.root && slots != 0) return TMB_ST_ADDR_ERROR;
  if (info.slot_rule == 0 && slots != 0) return TMB_ST_ADDR_ERROR;
  if (info.slot_rule == 1 && slots == 0) return TMB_ST_ADDR_ERROR;
  if (info.slot_rule == 2 && slots != 1) return TMB_ST_ADDR_ERROR;
  if (info.scan_data && port_ != 0) return TMB_ST_ADDR_ERROR;
  return TMB_ST_OK;
}

static uint32_t sequence_check(uint32_t seq, uint32_t expected, bool previous_valid) {
  if (seq == expected) return TMB_ST_OK;
  if (previous_valid && seq == ((expected + 255u) & 255u)) return TMB_ST_DUPLICATE;
  return TMB_ST_SEQ_ERROR;
}

void FramerModel::process(uint32_t data, std::vector<IngressEvent>& events) {
  switch (state_) {
    case kHunt:
      if (data == TMB_SYNC_WORD) {
        state_ = kRoute;
        current_ = Packet{};
        current_.port = port_;
        have_command_ = false;
        scan_ = false;
      } else {
        counters.hunt_discards = std::min<uint32_t>(counters.hunt_discards + 1, 0xFFFF);
      }
      break;

    case kRoute:
      current_.route = data;
      state_ = kCommand;
      break;

    case kCommand: {
      current_.command = data;
      have_command_ = true;
      OpcodeInfo info = opcode_info(current_.opcode());
      uint32_t length = current_.length();
      bool bad = (current_.route & 0x3Fu) || (data & 0x7Fu) || (current_.opcode() & TMB_RESPONSE_BIT) || !info.known ||
                 length > static_cast<uint32_t>(info.max_payload);
      if (!bad && info.scan_data && (length == 0 || length % build_.vector_words != 0)) bad = true;
      if (bad) {
        error(TMB_ST_HEADER_ERROR, events);
        uint32_t route = current_.route;
        state_ = kHunt;
        have_command_ = false;
        process(route, events);
        process(data, events);
        return;
      }
      scan_ = info.scan_data;
      if (scan_) {
        header_time_status_ = sequence_check(current_.seq(), expected_seq, previous_valid);
        if (header_time_status_ == TMB_ST_OK) header_time_status_ = address_check(current_);
      }
      state_ = length == 0 ? kCrc : kPayload;
      break;
    }

    case kPayload:
      current_.payload.push_back(data);
      if (current_.payload.size() == current_.length()) state_ = kCrc;
      break;

    case kCrc:
      finish(data, events);
      state_ = kHunt;
      have_command_ = false;
      break;
  }
}

void FramerModel::finish(uint32_t crc_word, std::vector<IngressEvent>& events) {
  bool crc_ok = packet_crc(current_.body()) == crc_word;
  uint32_t status;
  if (!crc_ok) {
    status = TMB_ST_CRC_ERROR;
  } else if (scan_) {
    status = header_time_status_;
  } else {
    status = sequence_check(current_.seq(), expected_seq, previous_valid);
    if (status == TMB_ST_OK) status = address_check(current_);
  }
  if (status != TMB_ST_OK) {
    error(status, events);
    return;
  }
  counters.accepted = std::min<uint32_t>(counters.accepted + 1, 0xFFFF);
  expected_seq = (expected_seq + 1) & 255u;
  previous_valid = true;
  events.push_back({IngressEvent::kAccepted, current_});
}

std::vector<IngressEvent> FramerModel::idle(uint64_t gap) {
  std::vector<IngressEvent> events;
  if (in_packet() && idle_enabled() && gap > idle_setting.limit) {
    error(TMB_ST_TIMEOUT, events);
    state_ = kHunt;
    have_command_ = false;
  }
  return events;
}

std::vector<IngressEvent> FramerModel::word(uint32_t data, uint64_t gap) {
  std::vector<IngressEvent> events = idle(gap);
  process(data, events);
  return events;
}

void FramerModel::reset(bool counted) {
  if (counted && in_packet()) counters.reset_drops = std::min<uint32_t>(counters.reset_drops + 1, 0xFFFF);
  state_ = kHunt;
  have_command_ = false;
  expected_seq = 0;
  previous_valid = false;
}

// BLOCK
Model::Model(const BuildConfig& build_config, MemoryFactory factory)
    : build(build_config), framers{FramerModel(build_config, 0), FramerModel(build_config, 1)},
      budget(build_config.budget_reset) {
  make_nodes(factory);
}

Model::Model(const BuildConfig& build_config, uint32_t memory_seed)
    : build(build_config), framers{FramerModel(build_config, 0), FramerModel(build_config, 1)},
      budget(build_config.budget_reset) {
  make_nodes([memory_seed](int array, bool spare, int depth, int width) {
    return std::make_unique<IdealMemory>(depth, width, memory_seed * 1000003u + array * 2 + (spare ? 1 : 0));
  });
}

void Model::make_nodes(const MemoryFactory& factory) {
  for (int node = 0; node < build.nodes; node++) nodes.push_back(std::make_unique<NodeModel>(build, node, factory));
  for (int array = 0; array < build.arrays(); array++) ranks.push_back(rank_reset(array));
  root_copy.assign(build.arrays(), RepairRegister{});
}

int Model::rank_reset(int array) const {
  int depth = build.desc(array).depth;
  int log2 = 0;
  while ((1 << log2) < depth) log2++;
  return 12 - log2;
}

std::vector<Packet> Model::receive(int port, const std::vector<uint32_t>& words, uint64_t gap) {
  std::vector<Packet> responses;
  for (size_t i = 0; i < words.size(); i++) {
    std::vector<IngressEvent> events = framers[port].word(words[i], i == 0 ? gap : 1);
    for (const IngressEvent& event : events) {
      if (event.kind == IngressEvent::kError) {
        responses.push_back(event.packet);
      } else if (port == 1) {
        // Answered here in full, so none stays on its way; a packet the wait holds is not answered
        tap_accept(event.packet);
        for (auto& [packet, answer] : tap_leave()) {
          Packet response = execute(packet);
          response.port = port;
          responses.push_back(response);
          if (tap_arrive(answer)) tap_fetched(answer);
        }
      } else if (!opcode_info(event.packet.opcode()).scan_data) {
        Packet response = execute(event.packet);
        response.port = port;
        responses.push_back(response);
      } else {
        scan_data(event.packet);
      }
    }
  }
  return responses;
}

std::vector<Packet> Model::idle(int port, uint64_t gap) {
  std::vector<Packet> responses;
  for (const IngressEvent& event : framers[port].idle(gap)) responses.push_back(event.packet);
  return responses;
}

void Model::count_stale(uint32_t count) { stale_drops[1] = std::min<uint32_t>(stale_drops[1] + count, 0xFFFFu); }

void Model::tap_reset(uint32_t answers_dropped) {
  framers[1].reset(true);
  tap_framer.clear();
  count_stale(static_cast<uint32_t>(std::min<size_t>(tap_queued.size() + answers_dropped, 0xFFFFu)));
  tap_queued.clear();
  tap_epoch = (tap_epoch + 1) & 3u;
  tap_waiting = tap_carried(tap_epoch);
}

// TAP EPOCHS
bool Model::tap_carried(uint32_t epoch) const {
  for (const auto& entry : tap_on_way) {
    if (entry.second == epoch) return true;
  }
  return false;
}

void Model::tap_accept(const Packet& packet) {
  tap_framer.push_back(packet);
  tap_framer.back().port = 1;
}

std::vector<std::pair<Packet, uint64_t>> Model::tap_leave(bool fence_holds) {
  std::vector<std::pair<Packet, uint64_t>> leaving;
  while (!tap_waiting && !tap_framer.empty()) {
    if (fence_holds && !opcode_info(tap_framer.front().opcode()).root) break;
    const uint64_t answer = tap_next_answer_++;
    tap_on_way[answer] = tap_epoch;
    leaving.emplace_back(tap_framer.front(), answer);
    tap_framer.pop_front();
  }
  return leaving;
}

bool Model::tap_arrive(uint64_t answer) {
  auto found = tap_on_way.find(answer);
  if (found == tap_on_way.end()) return false;
  const bool current = found->second == tap_epoch && !tap_waiting;
  tap_on_way.erase(found);
  if (current) {
    tap_queued.insert(answer);
    return true;
  }
  count_stale(1);
  if (tap_waiting && !tap_carried(tap_epoch)) tap_waiting = false;
  return false;
}

void Model::tap_forget(uint64_t answer) {
  tap_on_way.erase(answer);
  tap_queued.erase(answer);
  if (tap_waiting && !tap_carried(tap_epoch)) tap_waiting = false;
}

void Model::scan_data(const Packet& packet) {
  const int vectors = static_cast<int>(packet.payload.size()) / build.vector_words;
  for (auto& node : nodes) {
    const bool addressed = packet.broadcast() ? ((packet.node_mask() >> node->node) & 1u) != 0
                                              : packet.dest() == static_cast<uint32_t>(node->node);
    if (!addressed) continue;
    const int bit = node->node * build.chains_per_node;
    auto slice = [&](int vector) {
      return (packet.payload[vector * build.vector_words + bit / 32] >> (bit % 32)) & 0xFFu;
    };
    ScanNodeModel& scan = node->scan;
    if (!scan.compare) {
      for (int vector = 0; vector < vectors; vector++) scan.shift(slice(vector), -1);
    } else {
      for (int vector = 0; vector < vectors; vector += 2) {
        scan.shift(slice(vector), vector + 1 < vectors ? static_cast<int>(slice(vector + 1)) : -1);
      }
    }
  }
}

Packet Model::execute(const Packet& request) {
  if (opcode_info(request.opcode()).root) return root(request);
  if (!request.broadcast()) return nodes[request.dest()]->execute(request);

  // Multicast, merged at the root
  uint32_t responders = 0;
  uint32_t errors = 0;
  uint32_t flags = 0;
  uint32_t count = 0;
  for (int node = 0; node < build.nodes; node++) {
    if (!(request.node_mask() & (1u << node))) continue;
    Packet part = nodes[node]->execute(request);
    responders |= 1u << node;
    if (part.status() != TMB_ST_OK) errors |= 1u << node;
    if (part.payload.size() >= 2) {
      flags |= part.payload[0];
      count += part.payload[1];
    }
  }
  uint32_t route = tmb_route_multicast(responders, request.slot_mask());
  uint32_t status = errors ? TMB_ST_NODE_ERROR : TMB_ST_OK;
  Packet merged = Packet::response(route, request.opcode(), request.seq(), status, {(errors << 16) | responders, flags, count});
  merged.port = request.port;
  return merged;
}

Packet Model::root(const Packet& request) {
  const std::vector<uint32_t>& payload = request.payload;
  uint32_t route = tmb_route_unicast(TMB_DEST_ROOT, 0);
  auto answer = [&](uint32_t status, std::vector<uint32_t> words) {
    Packet response = Packet::response(route, request.opcode(), request.seq(), status, std::move(words));
    response.port = request.port;
    return response;
  };
  switch (request.opcode()) {
    case TMB_OP_ROOT_STATUS:
      return answer(TMB_ST_OK, {1u | (boot_error ? 2u : 0u), static_cast<uint32_t>(build.nodes) | (static_cast<uint32_t>(build.arrays()) << 8) |
                                        (static_cast<uint32_t>(build.nodes * build.chains_per_node) << 16),
                                budget, 0u});

    case TMB_OP_READ_COUNTERS: {
      std::vector<uint32_t> words;
      for (const FramerModel& framer : framers) {
        const PortCounters& c = framer.counters;
        for (uint32_t value : {c.accepted, c.hunt_discards, c.crc_errors, c.header_errors, c.seq_errors, c.duplicates,
                               c.addr_errors, c.timeouts, c.reset_drops}) {
          words.push_back(value);
        }
      }
      words.push_back(stale_drops[0]);
      words.push_back(stale_drops[1]);
      return answer(TMB_ST_OK, words);
    }

    case TMB_OP_SET_IDLE: {
      if (payload.size() != 2 || (payload[0] & 0x3FF00000u) || (payload[1] & 0x3FF00000u)) {
        return answer(TMB_ST_PARAM_ERROR, {});
      }
      for (int port = 0; port < 2; port++) {
        framers[port].idle_setting.limit = payload[port] & TMB_IDLE_LIMIT_MASK;
        framers[port].idle_setting.command_enable = payload[port] & TMB_IDLE_COMMAND_ENABLE;
        framers[port].idle_setting.scan_enable = payload[port] & TMB_IDLE_SCAN_ENABLE;
      }
      return answer(TMB_ST_OK, {});
    }

    case TMB_OP_SET_BUDGET: {
      if (payload.size() != 1 || (payload[0] >> 16)) return answer(TMB_ST_PARAM_ERROR, {budget});
      const BudgetCheck check = budget_check(payload[0]);
      const BudgetVerdict verdict = check.verdict();
      budget_undecided.reset();
      if (verdict == BudgetVerdict::kEither) budget_undecided = check;
      if (verdict != BudgetVerdict::kAccept) return answer(TMB_ST_BUDGET_ERROR, {budget});
      settle_budget(true, payload[0]);
      return answer(TMB_ST_OK, {budget});
    }

    case TMB_OP_SET_RANKS: {
      if (payload.size() != static_cast<size_t>(build.arrays() / 4)) return answer(TMB_ST_PARAM_ERROR, {});
      for (int array = 0; array < build.arrays(); array++) ranks[array] = (payload[array / 4] >> (8 * (array % 4))) & 0xFF;
      return answer(TMB_ST_OK, {});
    }

    case TMB_OP_READ_POWER: {
      int words = (build.arrays() + 31) / 32;
      std::vector<uint32_t> granted(words, 0);
      std::vector<uint32_t> waiting(words, 0);
      uint32_t in_use = 0;
      for (int array = 0; array < build.arrays(); array++) {
        const ArrayModel& model = *nodes[array / build.slots]->arrays[array % build.slots];
        uint32_t state = model.visible_state();
        bool holds = model.granted && model.in_flight && !model.may_be_done();
        if (holds) {
          granted[array / 32] |= 1u << (array % 32);
          in_use += weight(array);
        }
        if (state == TMB_ARRAY_WAITING) waiting[array / 32] |= 1u << (array % 32);
      }
      std::vector<uint32_t> result{budget, in_use};
      result.insert(result.end(), granted.begin(), granted.end());
      result.insert(result.end(), waiting.begin(), waiting.end());
      return answer(TMB_ST_OK, result);
    }

    case TMB_OP_SCAN_CAPTURE:
      for (auto& node : nodes) node->scan.capture(node->node, chain_capture);
      return answer(TMB_ST_OK, {});

    case TMB_OP_CHAIN_CAPTURE: {
      if (!payload.empty()) return answer(TMB_ST_PARAM_ERROR, {});
      for (int array = 0; array < build.arrays(); array++) {
        root_copy[array] = nodes[array / build.slots]->arrays[array % build.slots]->repair;
      }
      root_copy_defined = true;
      return answer(TMB_ST_OK, {chain_crc(root_copy)});
    }

    case TMB_OP_CHAIN_LOAD: {
      if (any_started()) return answer(TMB_ST_STATE_ERROR, {});
      if (!payload.empty()) return answer(TMB_ST_PARAM_ERROR, {});
      if (chain_return_broken) return answer(TMB_ST_CHAIN_ERROR, {});
      for (int array = 0; array < build.arrays(); array++) {
        nodes[array / build.slots]->arrays[array % build.slots]->repair = root_copy[array];
      }
      return answer(TMB_ST_OK, {chain_crc(root_copy)});
    }

    case TMB_OP_FUSE_PROGRAM:
    case TMB_OP_FUSE_VERIFY: {
      bool program = request.opcode() == TMB_OP_FUSE_PROGRAM;
      if (program && any_started()) return answer(TMB_ST_STATE_ERROR, {});
      if (!payload.empty()) return answer(TMB_ST_PARAM_ERROR, {});
      for (int array = 0; array < build.arrays(); array++) {
        root_copy[array] = nodes[array / build.slots]->arrays[array % build.slots]->repair;
      }
      root_copy_defined = true;
      std::vector<uint32_t> words = signature(root_copy);
      if (words.size() > TMB_FUSE_COPY_WORDS) return answer(TMB_ST_FUSE_ERROR, {});
      bool same = true;
      for (size_t i = 0; i < words.size(); i++) {
        uint64_t coded = secded_encode(words[i]);
        if (program) {
          fuse[i] |= coded;
          fuse[TMB_FUSE_COPY_WORDS + i] |= coded;
        }
        same = same && fuse[i] == coded && fuse[TMB_FUSE_COPY_WORDS + i] == coded;
      }
      if (!same) return answer(TMB_ST_FUSE_ERROR, {});
      return answer(TMB_ST_OK, {static_cast<uint32_t>(words.size())});
    }

    case TMB_OP_FUSE_BOOT: {
      if (any_started()) return answer(TMB_ST_STATE_ERROR, {});
      if (!payload.empty()) return answer(TMB_ST_PARAM_ERROR, {});
      uint32_t result = boot();
      if (boot_error) return answer(TMB_ST_FUSE_ERROR, {});
      return answer(TMB_ST_OK, {result});
    }

    case TMB_OP_FUSE_READ: {
      if (payload.size() != 1 || (payload[0] >> 6)) return answer(TMB_ST_PARAM_ERROR, {});
      uint64_t word = fuse[payload[0]];
      return answer(TMB_ST_OK, {static_cast<uint32_t>(word), static_cast<uint32_t>(word >> 32) & 0x7Fu});
    }

    default: return answer(TMB_ST_NOT_SUPPORTED, {});
  }
}

// POWER
BudgetCheck Model::budget_check(uint32_t value) const {
  BudgetCheck check;
  check.value = value;
  check.budget = budget;
  for (int array = 0; array < build.arrays(); array++) {
    const ArrayModel& model = *nodes[array / build.slots]->arrays[array % build.slots];
    BudgetArray item;
    item.weight = weight(array);
    const uint32_t state = model.visible_state();
    item.started = model.in_flight || (state != TMB_ARRAY_IDLE && state != TMB_ARRAY_DONE);
    item.may_be_done = model.may_be_done();
    item.granted = model.granted;
    check.arrays.push_back(item);
  }
  return check;
}

void Model::settle_budget(bool accepted, uint32_t value) {
  budget_undecided.reset();
  if (!accepted) return;
  budget = value;
  for (auto& node : nodes) node->budget_copy = value;
}

static bool still_running(const BudgetArray& item, const std::vector<bool>& running, size_t index) {
  return !item.may_be_done || (index < running.size() && running[index]);
}

uint64_t BudgetCheck::least_in_use(const std::vector<bool>& running) const {
  uint64_t sum = 0;
  for (size_t index = 0; index < arrays.size(); index++) {
    const BudgetArray& item = arrays[index];
    if (item.started && item.granted && still_running(item, running, index)) sum += item.weight;
  }
  return sum;
}

uint64_t BudgetCheck::most_in_use(const std::vector<bool>& running) const {
  // Surely held weight plus the heaviest fitting set of the other started arrays, any of which may
  // have been granted since or may still hold a grant whose release is on its way
  const uint64_t held = least_in_use(running);
  if (held >= budget) return held;
  const size_t room = budget - held;
  std::vector<bool> reachable(room + 1, false);
  reachable[0] = true;
  for (size_t index = 0; index < arrays.size(); index++) {
    const BudgetArray& item = arrays[index];
    if (!item.started || (item.granted && still_running(item, running, index))) continue;
    const size_t weight = static_cast<size_t>(item.weight);
    for (size_t total = room; total >= weight && weight > 0; total--) {
      if (reachable[total - weight]) reachable[total] = true;
    }
  }
  size_t most = room;
  while (!reachable[most]) most--;
  return held + most;
}

BudgetVerdict BudgetCheck::verdict(const std::vector<bool>& running) const {
  int heaviest_running = 0;
  int heaviest = 0;
  for (size_t index = 0; index < arrays.size(); index++) {
    const BudgetArray& item = arrays[index];
    if (!item.started) continue;
    heaviest = std::max(heaviest, item.weight);
    if (still_running(item, running, index)) heaviest_running = std::max(heaviest_running, item.weight);
  }
  if (value < static_cast<uint32_t>(heaviest_running) || value < least_in_use(running)) return BudgetVerdict::kRefuse;
  if (value >= static_cast<uint32_t>(heaviest) && value >= most_in_use(running)) return BudgetVerdict::kAccept;
  return BudgetVerdict::kEither;
}

bool Model::any_started() const {
  for (const auto& node : nodes) {
    for (const auto& array : node->arrays) {
      uint32_t state = array->visible_state();
      if (state == TMB_ARRAY_WAITING || state == TMB_ARRAY_RUNNING || state == TMB_ARRAY_STOPPING ||
          state == TMB_ARRAY_STOPPED || (array->in_flight && state == TMB_ARRAY_DONE)) {
        return true;
      }
    }
  }
  return false;
}

static uint64_t packed_repair(const RepairRegister& repair) {
  auto row = [](bool valid, int value) { return (static_cast<uint64_t>(valid) << 12) | (value & 0xFFF); };
  auto col = [](bool valid, int value) { return (static_cast<uint64_t>(valid) << 8) | (value & 0xFF); };
  return (col(repair.col_valid[1], repair.col[1]) << 35) | (col(repair.col_valid[0], repair.col[0]) << 26) |
         (row(repair.row_valid[1], repair.row[1]) << 13) | row(repair.row_valid[0], repair.row[0]);
}

// Bits in the order they leave the chain: the last array first, each most significant bit first
uint32_t Model::chain_crc(const std::vector<RepairRegister>& copy) const {
  uint32_t crc = 0xFFFFFFFFu;
  for (int array = build.arrays() - 1; array >= 0; array--) {
    uint64_t bits = packed_repair(copy[array]);
    for (int bit = 43; bit >= 0; bit--) {
      uint32_t in = static_cast<uint32_t>((bits >> bit) & 1u);
      crc = ((crc ^ in) & 1u) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
    }
  }
  return ~crc;
}

std::vector<uint32_t> Model::signature(const std::vector<RepairRegister>& copy) const {
  std::vector<uint32_t> words{TMB_FUSE_SIGNATURE_MAGIC << 24};
  for (int array = 0; array < build.arrays(); array++) {
    const RepairRegister& repair = copy[array];
    if (!(repair.row_valid[0] || repair.row_valid[1] || repair.col_valid[0] || repair.col_valid[1])) continue;
    uint64_t bits = packed_repair(repair);
    words.push_back((static_cast<uint32_t>(array) << 26) | static_cast<uint32_t>(bits & 0x3FFFFFFu));
    words.push_back(static_cast<uint32_t>(bits >> 26) & 0x3FFFFu);
    words[0]++;
  }
  return words;
}

// Boot: copy A corrected, copy B where A is uncorrectable; returns word 0 of FUSE_BOOT's response
uint32_t Model::boot() {
  boot_error = false;
  root_copy_defined = false;
  for (auto& repair : root_copy) repair = RepairRegister{};
  uint32_t corrected = 0;
  uint32_t from_b = 0;
  auto read = [&](size_t index, uint32_t* data) {
    int outcome = secded_decode(fuse[index], data);
    if (outcome == 1) corrected++;
    if (outcome == 2) {
      from_b++;
      outcome = secded_decode(fuse[TMB_FUSE_COPY_WORDS + index], data);
      if (outcome == 1) corrected++;
    }
    return outcome != 2;
  };
  uint32_t header = 0;
  if (!read(0, &header)) {
    boot_error = true;
    return 0;
  }
  uint32_t count = header & 0xFF;
  bool valid = header == 0 || ((header >> 24) == TMB_FUSE_SIGNATURE_MAGIC && ((header >> 8) & 0xFFFF) == 0 && count <= 15);
  if (header == 0) count = 0;
  uint32_t words = 1;
  std::vector<RepairRegister> loaded(build.arrays());
  for (uint32_t entry = 0; valid && entry < count; entry++) {
    uint32_t first = 0;
    uint32_t second = 0;
    if (!read(1 + 2 * entry, &first) || !read(2 + 2 * entry, &second)) {
      boot_error = true;
      return 0;
    }
    words += 2;
    uint32_t array = first >> 26;
    if (array >= static_cast<uint32_t>(build.arrays()) || (second >> 18)) {
      valid = false;
      break;
    }
    uint64_t bits = (static_cast<uint64_t>(second) << 26) | (first & 0x3FFFFFFu);
    RepairRegister& repair = loaded[array];
    repair.row_valid[0] = (bits >> 12) & 1;
    repair.row[0] = bits & 0xFFF;
    repair.row_valid[1] = (bits >> 25) & 1;
    repair.row[1] = (bits >> 13) & 0xFFF;
    repair.col_valid[0] = (bits >> 34) & 1;
    repair.col[0] = (bits >> 26) & 0xFF;
    repair.col_valid[1] = (bits >> 43) & 1;
    repair.col[1] = (bits >> 35) & 0xFF;
  }
  if (!valid) {
    boot_error = true;
    return 0;
  }
  root_copy = loaded;
  root_copy_defined = true;
  for (int array = 0; array < build.arrays(); array++) {
    nodes[array / build.slots]->arrays[array % build.slots]->repair = loaded[array];
  }
  return words | (corrected << 8) | (from_b << 16);
}

// SECDED
static int hamming_position(int data_bit) {
  int position = 0;
  int seen = -1;
  while (seen < data_bit) {
    position++;
    if (position & (position - 1)) seen++;
  }
  return position;
}

uint64_t secded_encode(uint32_t data) {
  uint32_t check = 0;
  for (int i = 0; i < 6; i++) {
    uint32_t parity = 0;
    for (int bit = 0; bit < 32; bit++) {
      if ((hamming_position(bit) >> i) & 1) parity ^= (data >> bit) & 1u;
    }
    check |= parity << i;
  }
  uint32_t overall = static_cast<uint32_t>(__builtin_popcount(data) + __builtin_popcount(check)) & 1u;
  check |= overall << 6;
  return (static_cast<uint64_t>(check) << 32) | data;
}

int secded_decode(uint64_t word, uint32_t* data) {
  uint32_t value = static_cast<uint32_t>(word);
  uint32_t check = static_cast<uint32_t>(word >> 32) & 0x7Fu;
  uint64_t expected = secded_encode(value);
  uint32_t syndrome = (check ^ static_cast<uint32_t>(expected >> 32)) & 0x3Fu;
  uint32_t parity = static_cast<uint32_t>(__builtin_popcountll(word & 0x7FFFFFFFFFull)) & 1u;
  *data = value;
  if (syndrome == 0 && parity == 0) return 0;
  if (parity == 1) {
    // Single error: in a data bit when the syndrome names a data position
    for (int bit = 0; bit < 32; bit++) {
      if (static_cast<uint32_t>(hamming_position(bit)) == syndrome) *data = value ^ (1u << bit);
    }
    return 1;
  }
  return 2;
}

// POWER BOUND
uint64_t lower_bound(const std::vector<ArrayRun>& runs, uint32_t budget) {
  long double energy = 0;
  uint64_t longest = 0;
  std::map<std::pair<int, uint64_t>, int> types;
  for (const ArrayRun& run : runs) {
    energy += static_cast<long double>(run.weight) * run.cycles;
    longest = std::max(longest, run.cycles);
    types[{run.weight, run.cycles}]++;
  }
  uint64_t bound = std::max<uint64_t>(static_cast<uint64_t>((energy + budget - 1) / budget), longest);
  for (const auto& [type, count] : types) {
    uint64_t per_wave = budget / type.first;
    if (per_wave == 0) continue;
    uint64_t waves = (count + per_wave - 1) / per_wave;
    bound = std::max(bound, waves * type.second);
  }
  return bound;
}

uint64_t schedule_makespan(const std::vector<ArrayRun>& runs, uint32_t budget, const std::vector<int>& ranks) {
  // Event-driven version of the scheduler: a grant every two clocks to the best-ranked waiting
  // array that fits, releases at completion
  size_t count = runs.size();
  std::vector<bool> done(count, false);
  std::vector<bool> granted(count, false);
  std::vector<uint64_t> finish(count, 0);
  uint64_t now = 0;
  uint64_t in_use = 0;
  size_t finished = 0;
  while (finished < count) {
    for (size_t a = 0; a < count; a++) {
      if (granted[a] && !done[a] && finish[a] <= now) {
        done[a] = true;
        in_use -= runs[a].weight;
        finished++;
      }
    }
    int best = -1;
    for (size_t a = 0; a < count; a++) {
      if (granted[a] || in_use + runs[a].weight > budget) continue;
      if (best < 0 || ranks[a] < ranks[best]) best = static_cast<int>(a);
    }
    if (best >= 0) {
      granted[best] = true;
      in_use += runs[best].weight;
      finish[best] = now + runs[best].cycles;
      now += 2;
      continue;
    }
    uint64_t next = UINT64_MAX;
    for (size_t a = 0; a < count; a++) {
      if (granted[a] && !done[a]) next = std::min(next, finish[a]);
    }
    if (next == UINT64_MAX) break;
    now = std::max(now + 1, next);
  }
  uint64_t makespan = 0;
  for (uint64_t f : finish) makespan = std::max(makespan, f);
  return makespan;
}

std::vector<int> pack_ranks(const std::vector<ArrayRun>& runs, uint32_t budget) {
  // Try a few orders and keep the one with the shortest simulated makespan
  size_t count = runs.size();
  std::vector<std::vector<size_t>> orders;
  std::vector<size_t> order(count);
  std::iota(order.begin(), order.end(), 0);
  auto by = [&](auto key) {
    std::vector<size_t> sorted = order;
    std::stable_sort(sorted.begin(), sorted.end(), [&](size_t a, size_t b) { return key(a) > key(b); });
    orders.push_back(sorted);
  };
  by([&](size_t a) { return static_cast<long double>(runs[a].cycles); });
  by([&](size_t a) { return static_cast<long double>(runs[a].cycles) * runs[a].weight; });
  by([&](size_t a) { return static_cast<long double>(runs[a].weight); });
  by([&](size_t a) { return static_cast<long double>(runs[a].cycles) / runs[a].weight; });

  std::vector<int> best_ranks;
  uint64_t best_span = UINT64_MAX;
  for (const std::vector<size_t>& candidate : orders) {
    std::vector<int> ranks(count);
    for (size_t position = 0; position < count; position++) {
      ranks[candidate[position]] = static_cast<int>(std::min<size_t>(position, 255));
    }
    uint64_t span = schedule_makespan(runs, budget, ranks);
    if (span < best_span) {
      best_span = span;
      best_ranks = ranks;
    }
  }
  return best_ranks;
}

// MARCH HELPERS
uint32_t march_c_minus_element(int index) {
  uint32_t r0 = tmb_march_op(TMB_KIND_READ, 0);
  uint32_t r1 = tmb_march_op(TMB_KIND_READ, 1);
  uint32_t w0 = tmb_march_op(TMB_KIND_WRITE, 0);
  uint32_t w1 = tmb_march_op(TMB_KIND_WRITE, 1);
  uint32_t ops[2];
  switch (index) {
    case 0: ops[0] = w0; return tmb_march_element(TMB_ORDER_UP, 1, ops);
    case 1: ops[0] = r0; ops[1] = w1; return tmb_march_element(TMB_ORDER_UP, 2, ops);
    case 2: ops[0] = r1; ops[1] = w0; return tmb_march_element(TMB_ORDER_UP, 2, ops);
    case 3: ops[0] = r0; ops[1] = w1; return tmb_march_element(TMB_ORDER_DOWN, 2, ops);
    case 4: ops[0] = r1; ops[1] = w0; return tmb_march_element(TMB_ORDER_DOWN, 2, ops);
    default: ops[0] = r0; return tmb_march_element(TMB_ORDER_UP, 1, ops);
  }
}

std::vector<uint32_t> march_c_minus() {
  std::vector<uint32_t> elements;
  for (int i = 0; i < 6; i++) elements.push_back(march_c_minus_element(i));
  return elements;
}

uint64_t algorithm_cycles(const std::vector<uint32_t>& elements, int depth) {
  uint64_t cycles = 0;
  for (uint32_t word : elements) {
    if (word & TMB_ELEMENT_PAUSE) {
      cycles += word & TMB_PAUSE_MASK;
    } else {
      cycles += static_cast<uint64_t>(depth) * (((word >> TMB_ELEMENT_LAST_OP_SHIFT) & 7) + 1);
    }
  }
  return cycles;
}

}  // namespace tmb
