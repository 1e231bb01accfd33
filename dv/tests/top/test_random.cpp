#include <algorithm>
#include <map>
#include <optional>
#include <set>

#include "top_session.h"

using namespace tmb;

namespace {

const char* port_name(int port) { return port == kParallel ? "parallel" : "TAP"; }

// A request whose answer the host acts on, with the array epochs it was sent in
struct Claim {
  enum Kind { kStatus, kFail, kRa } kind = kStatus;
  Packet request;
  int node = 0;
  int array = 0;
  std::vector<uint64_t> epochs;
};

// RANDOM TRAFFIC ON BOTH PORTS
// Each port owns half of the nodes (the parallel port the even ones), and every command that reads or
// changes node state goes only to the sender's own nodes. The specification leaves the order between
// the ports free, and the model executes each request when its last word is sent, so this keeps every
// answer independent of how the injection interleaves the two ports. NOP, ECHO, READ_COUNTERS,
// ROOT_STATUS, READ_POWER and SET_RANKS go anywhere. Root commands that read or rewrite the repair
// registers, the fuses or the budget are sent only while both ports are quiet.
class Traffic {
 public:
  explicit Traffic(Session& session_in)
      : session(session_in), harness(session_in.harness), bridge(session_in.bridge),
        stopped_seen(session_in.arrays(), false), ra_synced(session_in.arrays(), false),
        epoch(session_in.arrays(), 0) {}

  Session& session;
  Harness& harness;
  ModelBridge& bridge;
  int tap_requests_max = 3;
  std::map<std::string, int> counts;  // requests and bad packets sent, by kind

  int nodes() const { return session.nodes(); }
  int owner(int node) const { return node % 2; }
  std::vector<int> own_nodes(int port) const {
    std::vector<int> list;
    for (int node = 0; node < nodes(); node++) {
      if (owner(node) == port) list.push_back(node);
    }
    return list;
  }
  uint32_t own_mask(int port) const {
    uint32_t mask = 0;
    for (int node : own_nodes(port)) mask |= 1u << node;
    return mask;
  }
  ArrayModel& array(int index) { return bridge.array(index); }
  bool busy(int index) { return array(index).in_flight; }

  // FAULTS AND ALGORITHMS
  void inject_faults() {
    for (int index = 0; index < session.arrays(); index++) {
      const SlotDesc& desc = session.slot(index % 4);
      const int cells = static_cast<int>(harness.random_range(0, 3));
      for (int cell = 0; cell < cells; cell++) {
        const int row = static_cast<int>(harness.random_range(0, desc.depth - 1));
        const int bit = static_cast<int>(harness.random_range(0, desc.width + 1));
        harness.ram(index / 4, index % 4).inject((harness.chance(0.5) ? "SA0 row=" : "SA1 row=") + std::to_string(row) +
                                                     " bit=" + std::to_string(bit),
                                                 harness.cycle());
      }
      if (harness.chance(0.2)) {
        const int row = static_cast<int>(harness.random_range(0, 1));
        const int bit = static_cast<int>(harness.random_range(0, desc.width + 1));
        harness.ram(index / 4, index % 4, true)
            .inject("SA1 row=" + std::to_string(row) + " bit=" + std::to_string(bit), harness.cycle());
      }
    }
  }

  // Reads expect what the element before them left, so only injected faults fail
  std::vector<uint32_t> random_algorithm(bool rdw) {
    uint32_t value = harness.chance(0.5) ? 1u : 0u;
    std::vector<uint32_t> elements{march_element(TMB_ORDER_UP, {value ? kW1 : kW0})};
    const int count = static_cast<int>(harness.random_range(1, 3));
    for (int index = 0; index < count; index++) {
      if (harness.chance(0.15)) {
        elements.push_back(pause_element(static_cast<uint32_t>(harness.random_range(0, 300))));
        continue;
      }
      std::vector<uint32_t> ops;
      const int length = static_cast<int>(harness.random_range(1, 3));
      for (int op = 0; op < length; op++) {
        switch (harness.random_range(0, rdw ? 2 : 1)) {
          case 0: ops.push_back(value ? kR1 : kR0); break;
          case 1:
            value = harness.chance(0.5) ? 1u : 0u;
            ops.push_back(value ? kW1 : kW0);
            break;
          default:
            // Writes the other value and reads the old one
            ops.push_back(value ? kRdw0 : kRdw1);
            value ^= 1u;
            break;
        }
      }
      elements.push_back(march_element(static_cast<uint32_t>(harness.random_range(0, 3)), ops));
    }
    return elements;
  }

  std::vector<uint32_t> random_words(size_t count) {
    std::vector<uint32_t> words;
    while (words.size() < count) {
      const uint32_t word = static_cast<uint32_t>(harness.random()());
      if (word != TMB_SYNC_WORD) words.push_back(word);
    }
    return words;
  }

  // SENDING
  Packet send(int port, uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {}) {
    bridge.follow_framer(port);
    const uint32_t accepted = bridge.model().framers[port].counters.accepted;
    Packet packet = bridge.request(route, opcode, std::move(payload), port);
    bridge.send(packet, port);
    counts[std::string(port_name(port)) + " " + opcode_name(opcode)]++;
    if (bridge.model().framers[port].counters.accepted != accepted) last_good[port] = packet;
    return packet;
  }

  void claim(Claim::Kind kind, const Packet& request, int node, int index) {
    Claim item;
    item.kind = kind;
    item.request = request;
    item.node = node;
    item.array = index;
    for (int slot = 0; slot < 4; slot++) item.epochs.push_back(epoch[node * 4 + slot]);
    claims[request.port].push_back(item);
  }

  // Arrays of a route that acted in the model, for the host's bookkeeping
  std::vector<int> arrays_of(uint32_t node_mask, uint32_t slots) const {
    std::vector<int> list;
    for (int node = 0; node < nodes(); node++) {
      if (!(node_mask & (1u << node))) continue;
      for (int slot = 0; slot < 4; slot++) {
        if (slots & (1u << slot)) list.push_back(node * 4 + slot);
      }
    }
    return list;
  }

  // Random slots of one node or of several of a port's nodes that all meet a condition
  template <typename Condition>
  std::optional<std::pair<uint32_t, uint32_t>> pick_targets(int port, bool multicast, Condition condition) {
    const std::vector<int> own = own_nodes(port);
    for (int attempt = 0; attempt < 8; attempt++) {
      uint32_t mask = 0;
      if (multicast) {
        mask = static_cast<uint32_t>(harness.random()()) & own_mask(port);
        if (!mask) mask = 1u << own[harness.random_range(0, own.size() - 1)];
      } else {
        mask = 1u << own[harness.random_range(0, own.size() - 1)];
      }
      const uint32_t slots = static_cast<uint32_t>(harness.random_range(1, 15));
      bool good = true;
      for (int index : arrays_of(mask, slots)) good = good && condition(index);
      if (good) return std::make_pair(mask, slots);
    }
    return std::nullopt;
  }

  uint32_t route_of(uint32_t mask, uint32_t slots, bool multicast) const {
    return multicast ? to_nodes(mask, slots) : to_node(__builtin_ctz(mask), slots);
  }

  // The model compares an answer with the array's run as it stands when the answer arrives, so no
  // command that starts, clears, resumes or analyses a run goes to a node whose state a request in
  // flight still reads
  bool reading(uint32_t node_mask) const {
    for (int port = 0; port < 2; port++) {
      for (const Claim& item : claims[port]) {
        if (node_mask & (1u << item.node)) return true;
      }
    }
    return false;
  }

  bool node_quiet(int node) {
    for (int slot = 0; slot < 4; slot++) {
      if (busy(node * 4 + slot)) return false;
    }
    return true;
  }

  // One request of a random kind from a port; false when the kind drawn has no target now
  bool random_request(int port) {
    const bool tap = port == kTapPort;
    const std::vector<int> own = own_nodes(port);
    const int node = own[harness.random_range(0, own.size() - 1)];
    const int slot = static_cast<int>(harness.random_range(0, 3));
    const int index = node * 4 + slot;
    const bool multicast = harness.chance(0.3);
    switch (harness.random_range(0, 19)) {
      case 0: {
        const int target = static_cast<int>(harness.random_range(0, nodes() - 1));
        if (harness.chance(0.4)) {
          send(port, to_nodes(static_cast<uint32_t>(harness.random_range(1, session.all_nodes()))), TMB_OP_NOP);
        } else {
          send(port, to_node(target), TMB_OP_ECHO, random_words(harness.random_range(0, tap ? 4 : 32)));
        }
        return true;
      }
      case 1: {
        // Every node of the mask with nothing in flight, so the store is free
        uint32_t mask = 1u << node;
        if (multicast) mask |= static_cast<uint32_t>(harness.random()()) & own_mask(port);
        for (int target = 0; target < nodes(); target++) {
          if ((mask & (1u << target)) && !node_quiet(target)) return false;
        }
        if (reading(mask)) return false;
        bool rdw = harness.chance(0.2);
        send(port, multicast ? to_nodes(mask) : to_node(node), TMB_OP_CONFIG_ALG,
             algorithm(random_algorithm(rdw), harness.chance(0.2) ? static_cast<uint32_t>(harness.random_range(1, 5)) : 0));
        return true;
      }
      case 2:
      case 3: {
        auto targets = pick_targets(port, multicast, [&](int target) { return !busy(target) && !stopped_seen[target]; });
        if (!targets || reading(targets->first)) return false;
        uint32_t flags = start_flags(harness.chance(0.5), harness.chance(0.5), harness.chance(0.3),
                                     static_cast<uint32_t>(harness.random_range(0, 4)));
        const Packet request = send(port, route_of(targets->first, targets->second, multicast), TMB_OP_START,
                                    {flags, static_cast<uint32_t>(harness.random()())});
        for (int target : arrays_of(targets->first, targets->second)) {
          epoch[target]++;
          ra_synced[target] = false;
          if (busy(target)) session.host[target] = HostStream{};
        }
        return true;
      }
      case 4: {
        // STOP only where the model's run has no stop of its own that the design may already have made
        auto targets = pick_targets(port, multicast, [&](int target) {
          const ArrayModel& model = array(target);
          return model.in_flight && !model.timing_stopped && model.state != TMB_ARRAY_STOPPED && !stopped_seen[target] &&
                 (!multicast || !model.timing_stop_possible);
        });
        if (!targets) return false;
        send(port, route_of(targets->first, targets->second, multicast), TMB_OP_STOP);
        for (int target : arrays_of(targets->first, targets->second)) epoch[target]++;
        return true;
      }
      case 5: {
        auto targets = pick_targets(port, multicast, [&](int target) { return stopped_seen[target]; });
        if (!targets || reading(targets->first)) return false;
        send(port, route_of(targets->first, targets->second, multicast), TMB_OP_RESUME);
        for (int target : arrays_of(targets->first, targets->second)) {
          epoch[target]++;
          stopped_seen[target] = false;
        }
        return true;
      }
      case 6: {
        for (int target : own_nodes(port)) {
          if ((multicast || target == node) && (!node_quiet(target) || reading(1u << target))) return false;
        }
        const uint32_t which = static_cast<uint32_t>(harness.random_range(0, 1));
        const int bp_slot = static_cast<int>(harness.random_range(0, 3));
        const SlotDesc& desc = session.slot(bp_slot);
        std::vector<uint32_t> payload;
        if (harness.chance(0.2)) {
          payload = {which | TMB_BP_VECTOR_FORM, static_cast<uint32_t>(harness.random_range(0, 31)) |
                                                     (static_cast<uint32_t>(harness.random_range(0, 63)) << 16), 0};
        } else {
          const bool data = harness.chance(0.4);
          payload = {which | (data ? TMB_BP_DATA_COMPARE : 0u) | (static_cast<uint32_t>(bp_slot) << TMB_BP_SLOT_SHIFT),
                     static_cast<uint32_t>(harness.random_range(0, desc.depth - 1)),
                     harness.chance(0.7) ? 0xFFFu : static_cast<uint32_t>(harness.random()()) & 0xFFFu};
          if (data) {
            for (int word = 0; word < 10; word++) payload.push_back(word < 5 ? 0u : static_cast<uint32_t>(harness.random()()) & 0x3u);
          }
        }
        send(port, multicast ? to_nodes(own_mask(port)) : to_node(node), TMB_OP_SET_BP, payload);
        return true;
      }
      case 7:
        if (!node_quiet(node) || reading(1u << node)) return false;
        send(port, to_node(node), TMB_OP_CLEAR_BP, {static_cast<uint32_t>(harness.random_range(0, 3))});
        return true;
      case 8:
      case 9: {
        const Packet request = send(port, to_node(node), TMB_OP_READ_STATUS);
        claim(Claim::kStatus, request, node, index);
        return true;
      }
      case 10:
      case 11: {
        // A production run keeps the records that find room, which depends on when the host reads, so
        // its FIFO is read only once the run is over
        if (fail_read_pending.count(index) || (busy(index) && !array(index).run.diagnosis)) return false;
        HostStream& stream = session.host[index];
        const uint32_t ack = stream.pending_ack;
        stream.acknowledged += ack;
        stream.pending_ack = 0;
        const uint32_t most = tap ? static_cast<uint32_t>(harness.random_range(1, 2)) : static_cast<uint32_t>(harness.random_range(0, 8));
        const Packet request = send(port, to_node(node, 1u << slot), TMB_OP_READ_FAIL, {ack | (most << 4)});
        claim(Claim::kFail, request, node, index);
        fail_read_pending.insert(index);
        return true;
      }
      case 12: {
        auto targets = pick_targets(port, multicast, [&](int target) { return !busy(target) || stopped_seen[target]; });
        if (!targets || reading(targets->first)) return false;
        send(port, route_of(targets->first, targets->second, multicast), TMB_OP_CLEAR_STATUS);
        for (int target : arrays_of(targets->first, targets->second)) {
          epoch[target]++;
          ra_synced[target] = false;
          if (array(target).visible_state() == TMB_ARRAY_IDLE) {
            stopped_seen[target] = false;
            session.host[target] = HostStream{};
          }
        }
        return true;
      }
      case 13: {
        auto targets = pick_targets(port, multicast, [&](int target) { return !busy(target); });
        if (!targets || reading(targets->first)) return false;
        send(port, route_of(targets->first, targets->second, multicast), TMB_OP_RUN_RA);
        for (int target : arrays_of(targets->first, targets->second)) {
          epoch[target]++;
          ra_synced[target] = false;
        }
        return true;
      }
      case 14: {
        const Packet request = send(port, to_node(node, 1u << slot), TMB_OP_READ_RA);
        claim(Claim::kRa, request, node, index);
        return true;
      }
      case 15: {
        // The design may pick another repair of as few spares, which the host learns from READ_RA
        auto targets = pick_targets(port, multicast, [&](int target) {
          return (!busy(target) || stopped_seen[target]) && (array(target).ra_result != 2 || ra_synced[target]);
        });
        if (!targets || reading(targets->first)) return false;
        send(port, route_of(targets->first, targets->second, multicast), TMB_OP_APPLY_RA);
        for (int target : arrays_of(targets->first, targets->second)) epoch[target]++;
        return true;
      }
      case 16:
        send(port, to_node(node, 1u << slot), TMB_OP_READ_REPAIR);
        return true;
      case 17: {
        if (busy(index) && !stopped_seen[index]) return false;
        const SlotDesc& desc = session.slot(slot);
        const bool valid = harness.chance(0.85);
        auto row = [&] { return static_cast<uint32_t>(harness.random_range(0, valid ? desc.depth - 1 : 4095)); };
        auto column = [&] { return static_cast<uint32_t>(harness.random_range(0, valid ? desc.width - 1 : 255)); };
        uint32_t word0 = 0;
        uint32_t word1 = 0;
        if (harness.chance(0.5)) word0 |= TMB_REPAIR_ROW0_VALID | row();
        if (harness.chance(0.3)) word0 |= TMB_REPAIR_ROW1_VALID | (row() << TMB_REPAIR_ROW1_SHIFT);
        if (harness.chance(0.4)) word1 |= TMB_REPAIR_COL0_VALID | column();
        if (harness.chance(0.3)) word1 |= TMB_REPAIR_COL1_VALID | (column() << TMB_REPAIR_COL1_SHIFT);
        send(port, to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {word0, word1});
        epoch[index]++;
        return true;
      }
      case 18: {
        const uint32_t opcodes[] = {TMB_OP_ROOT_STATUS, TMB_OP_READ_COUNTERS, TMB_OP_READ_POWER, TMB_OP_SET_RANKS,
                                    TMB_OP_SET_BUDGET, TMB_OP_FUSE_READ, TMB_OP_SET_IDLE};
        const uint32_t opcode = opcodes[harness.random_range(0, 6)];
        std::vector<uint32_t> payload;
        if (opcode == TMB_OP_SET_RANKS) {
          payload.assign(session.arrays() / 4, 0);
          for (uint32_t& word : payload) word = static_cast<uint32_t>(harness.random()());
        } else if (opcode == TMB_OP_SET_BUDGET) {
          payload = {bridge.model().budget};
        } else if (opcode == TMB_OP_FUSE_READ) {
          payload = {static_cast<uint32_t>(harness.random_range(0, 63))};
        } else if (opcode == TMB_OP_SET_IDLE) {
          const uint32_t idle = TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET;
          payload = {idle, idle};
        }
        send(port, to_root(), opcode, payload);
        return true;
      }
      default:
        send_bad(port);
        return true;
    }
  }

  // BAD PACKETS
  // Feeds words that no framer takes for a sync word until the port's framer hunts again, so the
  // next request starts a packet of its own
  void resync(int port) {
    for (int word = 0; bridge.model().framers[port].in_packet(); word++) {
      harness.require(word < 300, std::string(port_name(port)) + " framer never left its packet");
      bridge.send_words(random_words(1), port);
    }
  }

  // A request with no claimed answer, as the body of a bad packet
  Packet harmless(int port) {
    const std::vector<int> own = own_nodes(port);
    const int node = own[harness.random_range(0, own.size() - 1)];
    const uint32_t slot = 1u << harness.random_range(0, 3);
    switch (harness.random_range(0, 6)) {
      case 0: return Packet::request(to_node(node, slot), TMB_OP_START, 0, {TMB_START_DIAGNOSIS, 0});
      case 1: return Packet::request(to_node(node, slot), TMB_OP_CLEAR_STATUS, 0, {});
      case 2: return Packet::request(to_node(node, slot), TMB_OP_WRITE_REPAIR, 0, {TMB_REPAIR_ROW0_VALID | 1u, 0});
      case 3: return Packet::request(to_root(), TMB_OP_CHAIN_LOAD, 0, {});
      case 4: return Packet::request(to_root(), TMB_OP_SET_BUDGET, 0, {1});
      case 5: return Packet::request(to_node(node), TMB_OP_NOP, 0, {});
      default: return Packet::request(to_node(node), TMB_OP_ECHO, 0, random_words(harness.random_range(0, 4)));
    }
  }

  std::vector<uint32_t> frame(uint32_t route, uint32_t command, const std::vector<uint32_t>& payload) {
    std::vector<uint32_t> body{route, command};
    body.insert(body.end(), payload.begin(), payload.end());
    std::vector<uint32_t> words{TMB_SYNC_WORD};
    words.insert(words.end(), body.begin(), body.end());
    words.push_back(packet_crc(body));
    return words;
  }

  // Kind 0 to 7, or a random one
  void send_bad(int port, int pick = -1) {
    Packet packet = harmless(port);
    const uint32_t expected = bridge.framer_seq(port);
    auto command = [&](uint32_t seq) { return tmb_command(packet.opcode(), static_cast<uint32_t>(packet.payload.size()), seq); };
    std::vector<uint32_t> words;
    std::string kind;
    switch (pick >= 0 ? pick : static_cast<int>(harness.random_range(0, 7))) {
      case 0:
        kind = "CRC";
        words = frame(packet.route, command(expected), packet.payload);
        words.back() ^= 1u << harness.random_range(0, 31);
        break;
      case 1:
        kind = "length";
        words = frame(packet.route, tmb_command(TMB_OP_NOP, static_cast<uint32_t>(harness.random_range(1, 511)), expected),
                      random_words(2));
        break;
      case 2:
        kind = "sequence";
        words = frame(packet.route, command((expected + harness.random_range(2, 254)) & 0xFFu), packet.payload);
        break;
      case 3:
        // Sent again unchanged; unless it was a request whose answer is claimed
        if (last_good[port] && last_good[port]->opcode() != TMB_OP_READ_STATUS &&
            last_good[port]->opcode() != TMB_OP_READ_FAIL && last_good[port]->opcode() != TMB_OP_READ_RA) {
          kind = "duplicate";
          words = last_good[port]->frame();
        } else {
          kind = "sequence";
          words = frame(packet.route, command((expected + 100) & 0xFFu), packet.payload);
        }
        break;
      case 4: {
        kind = "address";
        uint32_t route = packet.route;
        switch (harness.random_range(0, 4)) {
          case 0: route = to_node(static_cast<int>(harness.random_range(nodes(), 30))); break;
          case 1: route = to_root(); packet = Packet::request(route, TMB_OP_START, 0, {0, 0}); break;
          case 2: route = to_node(0); packet = Packet::request(route, TMB_OP_SET_BUDGET, 0, {1}); break;
          case 3: route = to_nodes(own_mask(port)) | (1u << TMB_ROUTE_SLOT_MASK_SHIFT);
                  packet = Packet::request(route, TMB_OP_READ_REPAIR, 0, {}); break;
          default: route = to_node(0, 3); packet = Packet::request(route, TMB_OP_WRITE_REPAIR, 0, {0, 0}); break;
        }
        words = frame(route, command(expected), packet.payload);
        break;
      }
      case 5: {
        kind = "truncated";
        words = frame(packet.route, command(expected), packet.payload);
        words.resize(harness.random_range(1, words.size() - 1));
        break;
      }
      case 6: {
        kind = "garbage";
        words = random_words(harness.random_range(1, port == kTapPort ? 3 : 12));
        if (harness.chance(0.3)) words.insert(words.begin() + harness.random_range(0, words.size() - 1), TMB_SYNC_WORD);
        break;
      }
      default: {
        kind = "CRC";
        words = frame(packet.route, command(expected), packet.payload);
        words[2 + harness.random_range(0, packet.payload.size())] ^= 1u << harness.random_range(0, 31);
        break;
      }
    }
    counts[std::string(port_name(port)) + " bad " + kind]++;
    bridge.send_words(words, port);
    resync(port);
  }

  // ANSWERS
  void collect(int port) {
    for (const Claim& item : claims[port]) {
      const Packet answer = bridge.wait(item.request);
      if (item.kind == Claim::kFail) fail_read_pending.erase(item.array);
      if (answer.status() != TMB_ST_OK) continue;
      if (item.kind == Claim::kStatus) {
        if (answer.payload.size() != 21) continue;
        for (int slot = 0; slot < 4; slot++) {
          const int index = item.node * 4 + slot;
          if (epoch[index] != item.epochs[slot]) continue;
          stopped_seen[index] = Session::state_of(answer.payload, slot) == TMB_ARRAY_STOPPED;
        }
      } else if (item.kind == Claim::kRa) {
        if (epoch[item.array] == item.epochs[item.array % 4]) ra_synced[item.array] = true;
      } else {
        if (epoch[item.array] != item.epochs[item.array % 4] || answer.payload.empty()) continue;
        HostStream& stream = session.host[item.array];
        const int count = static_cast<int>(answer.payload[0] & 15u);
        if (answer.payload.size() != 1 + 7 * static_cast<size_t>(count)) continue;
        if (harness.chance(0.1)) {
          stream.lost++;
          continue;
        }
        for (int record = 0; record < count; record++) {
          const size_t position = stream.acknowledged + record;
          const Record seen = Record::from_words(&answer.payload[1 + 7 * record]);
          if (stream.records.size() <= position) {
            stream.records.resize(position + 1);
            stream.have.resize(position + 1, false);
          }
          if (stream.have[position]) {
            harness.check(stream.records[position] == seen, "array " + std::to_string(item.array) + " record " +
                                                                std::to_string(position) + " changed between reads");
          }
          stream.records[position] = seen;
          stream.have[position] = true;
        }
        stream.pending_ack = static_cast<uint32_t>(count);
      }
    }
    claims[port].clear();

    // Answers nobody claims, so that no later request meets them under a sequence number come round
    bridge.forget_outstanding(port);
  }

  // After a TAP reset the TAP's answers in flight are gone; the requests behind them ran
  void tap_reset_done() {
    for (const Claim& item : claims[kTapPort]) {
      if (item.kind == Claim::kFail) fail_read_pending.erase(item.array);
    }
    claims[kTapPort].clear();
    last_good[kTapPort].reset();
  }

  // After a core reset the arrays are idle, the nodes unconfigured and the fail FIFOs empty
  void core_reset_done() {
    for (int port = 0; port < 2; port++) {
      claims[port].clear();
      last_good[port].reset();
    }
    fail_read_pending.clear();
    session.host.clear();
    std::fill(stopped_seen.begin(), stopped_seen.end(), false);
    std::fill(ra_synced.begin(), ra_synced.end(), false);
    for (uint64_t& value : epoch) value++;
  }

  // BURSTS
  void set_knobs() {
    const double ready[] = {1.0, 0.75, 0.4, 0.1, 0.03};
    const double gap[] = {0.0, 0.25, 0.6};
    harness.port_out().ready = ready[harness.random_range(0, 4)];
    harness.port_in().gap = gap[harness.random_range(0, 2)];
  }

  void parallel_requests(int count) {
    for (int index = 0; index < count; index++) {
      for (int attempt = 0; attempt < 6 && !random_request(kParallel); attempt++) {
      }
    }
  }

  void tap_request() {
    for (int attempt = 0; attempt < 6 && !random_request(kTapPort); attempt++) {
    }
  }

  // Requests on both ports at once, the TAP's between the parallel port's, then a pause of TCK while
  // the parallel answers drain, then every TAP answer
  void burst() {
    set_knobs();
    const int tap_count = static_cast<int>(harness.random_range(0, tap_requests_max));
    parallel_requests(static_cast<int>(harness.random_range(1, 4)));
    for (int index = 0; index < tap_count; index++) {
      tap_request();
      parallel_requests(static_cast<int>(harness.random_range(0, 3)));
    }
    parallel_requests(static_cast<int>(harness.random_range(0, 4)));
    harness.step(harness.random_range(0, 3000));
    settle();
  }

  void settle() {
    harness.require(bridge.settle(kParallel, 2000000), "parallel answers missing");
    collect(kParallel);
    harness.require(bridge.settle(kTapPort, 4000000), "TAP answers missing");
    collect(kTapPort);
  }

  // Status of every node with an array in flight, from the parallel port while the TAP is quiet
  void poll_all() {
    harness.port_out().ready = 1.0;
    for (int node = 0; node < nodes(); node++) {
      if (node_quiet(node)) continue;
      const Packet request = send(kParallel, to_node(node), TMB_OP_READ_STATUS);
      claim(Claim::kStatus, request, node, node * 4);
    }
    settle();
  }

  bool nothing_started() {
    for (int index = 0; index < session.arrays(); index++) {
      if (busy(index) || stopped_seen[index]) return false;
    }
    return true;
  }

  // Root commands on the whole block, with both ports quiet; pick 0 to 4, or a random one
  void quiet_commands(int pick = -1, int port = -1) {
    if (port < 0) port = harness.chance(0.5) ? kParallel : kTapPort;
    if (pick < 0) pick = static_cast<int>(harness.random_range(0, 4));
    switch (pick) {
      case 0: send(port, to_root(), TMB_OP_CHAIN_CAPTURE); break;
      case 1: send(port, to_root(), TMB_OP_FUSE_VERIFY); break;
      case 2:
        if (!nothing_started()) return;
        send(port, to_root(), TMB_OP_CHAIN_LOAD);
        break;
      case 3:
        if (!nothing_started()) return;
        send(port, to_root(), TMB_OP_FUSE_BOOT);
        break;
      default: {
        if (!nothing_started()) return;
        uint32_t budget = static_cast<uint32_t>(session.build().budget_reset);
        if (harness.chance(0.6)) budget = static_cast<uint32_t>(harness.random_range(40, budget));
        send(port, to_root(), TMB_OP_SET_BUDGET, {budget});
        break;
      }
    }
    settle();
  }

  // Every run to its end, every FIFO drained, and each host stream equal to the model's
  void finish_runs() {
    harness.port_out().ready = 1.0;
    harness.port_in().gap = 0.25;
    std::vector<int> list;
    for (int index = 0; index < session.arrays(); index++) {
      if (busy(index) || stopped_seen[index]) list.push_back(index);
    }
    auto resume = [&](int index) {
      session.ok(to_node(index / 4, 1u << (index % 4)), TMB_OP_RESUME);
      stopped_seen[index] = false;
      epoch[index]++;
    };
    if (!list.empty()) session.run(list, 8000000, resume, 400);
    for (int index = 0; index < session.arrays(); index++) {
      session.drain(index);
      session.check_stream(index);
    }
  }

  void note_counts() {
    std::string text = "sent:";
    for (const auto& [name, count] : counts) text += " " + name + " " + std::to_string(count) + ",";
    text.pop_back();
    harness.note(text);
  }

  std::vector<bool> stopped_seen;   // READ_STATUS showed STOPPED since the last command that moves it
  std::vector<bool> ra_synced;      // READ_RA answered since the last analysis
  std::vector<uint64_t> epoch;      // commands sent to the array, so an answer from before one is known
  std::set<int> fail_read_pending;  // arrays with a READ_FAIL in flight
  std::vector<Claim> claims[2];
  std::optional<Packet> last_good[2];
};

void configure_all(Traffic& traffic) {
  for (int node = 0; node < traffic.nodes(); node++) {
    const int port = traffic.owner(node);
    traffic.send(port, to_node(node), TMB_OP_CONFIG_ALG, algorithm(traffic.random_algorithm(false)));
  }
  traffic.settle();
}

}  // namespace

// RANDOM TRAFFIC ON BOTH PORTS

TMB_TEST(random_traffic, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  Traffic traffic(session);
  traffic.inject_faults();
  configure_all(traffic);

  // Every kind of bad packet and every root command of the whole block once from each port, then
  // random bursts
  for (int port : {kParallel, kTapPort}) {
    for (int kind = 0; kind < 8; kind++) traffic.send_bad(port, kind);
    traffic.settle();
    for (int pick = 0; pick < 5; pick++) traffic.quiet_commands(pick, port);
  }
  const int bursts = harness.options().seed == 1 ? 40 : 150;
  for (int burst = 0; burst < bursts; burst++) {
    traffic.burst();
    if (burst % 4 == 3) traffic.poll_all();
    if (burst % 10 == 9) traffic.quiet_commands();
  }
  traffic.finish_runs();
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
  traffic.note_counts();
  harness.note(std::to_string(bridge.compared()) + " answers compared with the model, " +
               std::to_string(bridge.refused_words()) + " TAP words refused and sent again");
  session.finish();
}

// EACH RESET ALONE AT RANDOM POINTS OF THE RANDOM TRAFFIC

namespace {

enum ResetKind { kTrstPin, kTmsReset, kCoreReset };

const char* reset_name(int kind) {
  switch (kind) {
    case kTrstPin: return "trst_n";
    case kTmsReset: return "Test-Logic-Reset by TMS";
    default: return "rst_n";
  }
}

// The TAP's first scans after a core reset: nothing of an old answer, and no inbound slot before boot
void tap_through_boot(Harness& harness, const std::string& name) {
  TapDriver& tap = harness.tap();
  bool ready = false;
  for (int scan = 0; scan < 4000 && !ready; scan++) {
    const bool booted = harness.boot_done();
    const TapDriver::PacketScan result = tap.packet_scan(false, 0, false);
    harness.check(!result.out_valid, name + ": a response word came through PACKET after the core reset");
    harness.check(!result.in_ready || booted, name + ": PACKET in_ready captured as 1 before boot_done");
    ready = result.in_ready;
  }
  harness.require(ready, name + ": PACKET never ready after the core reset");
}

}  // namespace

TMB_TEST(random_resets, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();
  Traffic traffic(session);
  traffic.inject_faults();
  configure_all(traffic);

  // Seed 1 takes each reset twice in a fixed order, other seeds draw them
  const bool directed = harness.options().seed == 1;
  const int rounds = directed ? 6 : 12;
  int partial_drops = 0;
  for (int round = 0; round < rounds; round++) {
    const int kind = directed ? round % 3 : static_cast<int>(harness.random_range(0, 2));
    const std::string name = std::string(reset_name(kind)) + ", round " + std::to_string(round);
    const int before = static_cast<int>(harness.random_range(1, 3));
    for (int burst = 0; burst < before; burst++) traffic.burst();
    if (round % 2) traffic.poll_all();

    // Mid-traffic: TAP requests whose answers are left queued, then parallel requests under
    // backpressure. A TAP reset drops only TAP packets that have not left the framer, which the
    // model cannot tell apart, so the complete TAP packets get time to leave it first.
    traffic.set_knobs();
    const int tap_count = static_cast<int>(harness.random_range(0, 2));
    for (int index = 0; index < tap_count; index++) traffic.tap_request();
    traffic.parallel_requests(static_cast<int>(harness.random_range(2, 6)));
    if (kind != kCoreReset && tap_count > 0) harness.step(harness.random_range(1500, 2500));

    // Half a TAP packet in its framer, dropped by the reset
    if (harness.chance(0.7)) {
      bridge.follow_framer(kTapPort);
      Packet partial = traffic.harmless(kTapPort);
      partial = Packet::request(partial.route, partial.opcode(), bridge.framer_seq(kTapPort), partial.payload);
      std::vector<uint32_t> words = partial.frame();
      words.resize(harness.random_range(1, words.size() - 1));
      bridge.send_words(words, kTapPort);
      harness.step(80);
      partial_drops++;
    }

    // Parallel words back to back through the reset
    harness.port_in().gap = 0;
    traffic.parallel_requests(static_cast<int>(harness.random_range(2, 6)));
    for (int index = 0; index < 3; index++) {
      traffic.send(kParallel, to_node(static_cast<int>(harness.random_range(0, session.nodes() - 1))), TMB_OP_ECHO,
                   traffic.random_words(32));
    }
    harness.step(harness.random_range(0, 300));
    harness.check(!harness.port_in().idle() || bridge.outstanding(kParallel) > 0,
                  name + ": no parallel traffic in flight at the reset");
    harness.note(name + ": " + std::to_string(bridge.outstanding(kTapPort)) + " TAP and " +
                 std::to_string(bridge.outstanding(kParallel)) + " parallel answers outstanding, " +
                 std::to_string(harness.port_in().pending()) + " parallel words queued");

    // The parallel port presents a packet in the first clock after the release
    auto parallel_first = [&] {
      harness.port_in().gap = 0;
      traffic.send(kParallel, to_nodes(session.all_nodes()), TMB_OP_NOP);
      traffic.send(kParallel, to_node(0), TMB_OP_ECHO, traffic.random_words(4));
    };

    if (kind != kCoreReset) {
      const uint64_t sent_before = harness.port_in().words_sent();
      if (kind == kTrstPin) {
        bridge.tap_reset_pin(harness.random_range(5000, 80000), parallel_first);
      } else {
        bridge.tap_reset_tms(parallel_first);
      }
      traffic.tap_reset_done();

      // The TAP's first scan reads IDCODE with no instruction shifted, and no old answer comes out
      const uint32_t idcode = tap.read_idcode();
      harness.check(idcode == harness.build().idcode, name + ": first scan after the reset read " + hex_word(idcode) +
                                                         " from the reset instruction, expected IDCODE " +
                                                         hex_word(harness.build().idcode));
      for (int scan = 0; scan < 6; scan++) {
        harness.check(!tap.packet_scan(false, 0, false).out_valid, name + ": an old TAP answer came out after the reset");
      }

      // Sequence 0 again on the TAP, and the parallel port never stopped
      const Packet nop = traffic.send(kTapPort, to_node(1 % session.nodes()), TMB_OP_NOP);
      harness.check(nop.seq() == 0, name + ": the model expects TAP sequence " + std::to_string(nop.seq()));
      traffic.settle();
      harness.check(harness.port_in().words_sent() > sent_before, name + ": the parallel port took no word across the reset");
    } else {
      bridge.core_reset_assert();
      traffic.core_reset_done();
      harness.step(harness.random_range(2, 40));
      const uint32_t in_reset = tap.read_status();
      harness.check((in_reset & 7u) == 0, name + ": STATUS bits 2:0 are " + std::to_string(in_reset & 7u) + " in reset");
      harness.check(tap.read_idcode() == harness.build().idcode, name + ": IDCODE in core reset");
      bridge.core_reset_release();
      parallel_first();
      tap_through_boot(harness, name);
      const uint32_t booted = tap.read_status();
      harness.check((booted & 7u) == (TMB_STATUS_BOOT_DONE | TMB_STATUS_PACKET_READY),
                    name + ": STATUS bits 2:0 are " + std::to_string(booted & 7u) + " after boot");

      // Both ports from sequence 0, every array IDLE, and the nodes configured again
      const Packet nop = traffic.send(kTapPort, to_node(1 % session.nodes()), TMB_OP_NOP);
      harness.check(nop.seq() == 0, name + ": the model expects TAP sequence " + std::to_string(nop.seq()));
      traffic.settle();
      for (int node = 0; node < session.nodes(); node++) {
        const std::vector<uint32_t> words = session.status(node);
        for (int slot = 0; slot < 4; slot++) {
          harness.check(Session::state_of(words, slot) == TMB_ARRAY_IDLE,
                        name + ": array " + std::to_string(node * 4 + slot) + " in state " +
                            std::to_string(Session::state_of(words, slot)) + " after the core reset");
        }
      }
      configure_all(traffic);
    }

    // Counters of both ports: partial packets dropped, stale answers dropped, sequence restarted
    session.command(to_root(), TMB_OP_READ_COUNTERS);
    session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
    traffic.settle();
  }
  traffic.finish_runs();
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
  traffic.note_counts();
  harness.note(std::to_string(partial_drops) + " partial TAP packets at a reset, " + std::to_string(bridge.compared()) +
               " answers compared with the model");
  session.finish();
}

// CORE RESET WHILE THE TAP FRAMER WAITS ON A PACKET

TMB_TEST(core_reset_tap_framer_waits, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();
  Traffic traffic(session);
  constexpr uint32_t kEgressWords = 128;
  constexpr uint32_t kOutboundWords = 8;       // the TAP's outbound FIFO, whose words may count as waiting
  constexpr uint32_t kStatusReservation = 25;  // READ_STATUS answer and its four framing words
  constexpr uint32_t kEchoReservation = 36;    // longest ECHO answer and its four framing words
  auto waiting_words = [&] { return (tap.read_status() >> 16) & 0xFFu; };
  const int last = session.nodes() - 1;

  // Core reset, then a parallel packet and the TAP's first scan in the first cycle after the release,
  // and a TAP packet exchange from sequence 0 once boot is done
  auto reset_and_exchange = [&](const std::string& name) {
    bridge.core_reset_assert();
    traffic.core_reset_done();
    harness.step(harness.random_range(2, 40));
    harness.check((tap.read_status() & 7u) == 0, name + ": STATUS bits 2:0 not zero in reset");
    harness.port_in().gap = 0;
    bridge.core_reset_release();
    bridge.send(bridge.request(to_node(0), TMB_OP_NOP));
    tap_through_boot(harness, name);
    harness.check(waiting_words() == 0, name + ": TAP words waiting after the core reset");
    const Packet nop = session.command(to_node(last), TMB_OP_NOP, {}, kTapPort);
    harness.check(nop.seq() == 0 && nop.status() == TMB_ST_OK, name + ": first TAP NOP " + nop.describe());
    session.ok(to_node(last), TMB_OP_ECHO, traffic.random_words(32), kTapPort);
    session.command(to_node(0), TMB_OP_READ_STATUS, {}, kTapPort);
    harness.require(bridge.settle(kParallel, 400000), name + ": the parallel NOP after the reset was not answered");
    session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
    session.command(to_root(), TMB_OP_READ_COUNTERS);
    harness.port_in().gap = 0.25;
  };

  // Waiting for egress room: queued READ_STATUS answers leave no room for an ECHO's reservation
  const int rounds = harness.options().seed == 1 ? 2 : 4;
  for (int round = 0; round < rounds; round++) {
    const std::string name = "egress wait, round " + std::to_string(round);
    uint32_t waiting = waiting_words();
    int requests = 0;
    while (waiting + kStatusReservation <= kEgressWords + kOutboundWords) {
      harness.require(requests < 12, name + ": " + std::to_string(waiting) + " TAP words waiting after " +
                                         std::to_string(requests) + " READ_STATUS requests");
      bridge.send(bridge.request(to_node(requests % session.nodes()), TMB_OP_READ_STATUS, {}, kTapPort), kTapPort);
      requests++;
      harness.step(400);
      waiting = waiting_words();
    }
    const std::vector<uint32_t> echo =
        bridge.request(to_node(last), TMB_OP_ECHO, traffic.random_words(32), kTapPort).frame();
    // Each scan also takes a waiting word, so only a few words follow the header
    bridge.send_words(std::vector<uint32_t>(echo.begin(), echo.begin() + harness.random_range(3, 8)), kTapPort);
    for (int index = 0; index < 6; index++) {
      bridge.send(bridge.request(to_node(index % session.nodes()), TMB_OP_ECHO, traffic.random_words(16)));
    }
    harness.step(200);
    waiting = waiting_words();
    harness.require(waiting + kEchoReservation > kEgressWords + kOutboundWords,
                    name + ": only " + std::to_string(waiting) + " TAP words waiting, so the ECHO's reservation fits");
    harness.step(harness.random_range(0, 400));
    reset_and_exchange(name);
  }

  // Waiting at the injection fence: the TAP packet's CRC word arrives while a CHAIN_LOAD from the
  // parallel port runs at the root, so the checked packet may not enter the ring
  for (int round = 0; round < rounds; round++) {
    const std::string name = "fence wait, round " + std::to_string(round);
    const Packet nop = bridge.request(to_node(last), TMB_OP_NOP, {}, kTapPort);
    const std::vector<uint32_t> words = nop.frame();
    bridge.send_words({words[0], words[1], words[2]}, kTapPort);

    // The CHAIN_LOAD goes in about 200 clocks before the scan carrying the CRC word ends, timed by
    // an idle scan of the same length
    harness.port_out().ready = 1.0;
    harness.port_in().gap = 0;
    uint64_t started = harness.cycle();
    tap.packet_scan(false, 0);
    const uint64_t scan = harness.cycle() - started;
    const Packet load = bridge.request(to_root(), TMB_OP_CHAIN_LOAD);
    bool queued = false;
    harness.at_cycle(harness.cycle() + (scan > 220 ? scan - 200 : 1), [&] {
      bridge.send(load);
      queued = true;
    });
    bridge.send_words({words[3]}, kTapPort);
    started = harness.cycle();
    harness.require(harness.wait_until([&] { return queued && bridge.last_word_cycle() != 0; }, 2000),
                    name + ": the CHAIN_LOAD never entered the parallel port");
    const uint64_t root_start = bridge.last_word_cycle();

    if (round == 0) {
      // Without a reset: the NOP is answered after the load and both answers are the model's
      bridge.wait(load);
      bridge.wait(nop);
      harness.require(bridge.settle_all(400000), name + ": answers missing");
      harness.note(name + ": a PACKET scan takes " + std::to_string(scan) + " clocks, the load entered " +
                   std::to_string(static_cast<int64_t>(started) - static_cast<int64_t>(root_start)) +
                   " clocks before the CRC word's scan ended");
      continue;
    }
    harness.step(harness.random_range(10, 500));
    harness.require(bridge.outstanding(kParallel) > 0,
                    name + ": the CHAIN_LOAD was answered before the reset, " + std::to_string(harness.cycle() - root_start) +
                        " clocks after it entered, so the TAP packet no longer waited at the fence");
    reset_and_exchange(name);
  }
  session.finish();
}
