#include <optional>

#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

uint32_t field(uint32_t word, int low, int bits) { return (word >> low) & ((1u << bits) - 1); }

// One packet of the host, or the point at which the testbench saw every started array end
struct HostStep {
  int port = kParallel;
  std::vector<uint32_t> words;
  bool runs_ended = false;
};

// A host on both ports whose every answer comes from a fresh model fed with the packets so far. A
// race between the ports is predicted in both orders, and each order that matches the design's
// answers stays a candidate history.
class RaceHost {
 public:
  explicit RaceHost(Harness& harness_in)
      : harness(harness_in), build(BuildConfig::by_name(harness_in.build().nodes == 16 ? "large" : "small")) {
    candidates.push_back({});
  }

  Harness& harness;
  const BuildConfig build;
  std::vector<std::vector<HostStep>> candidates;
  int orders[3] = {0, 0, 0};  // races answered parallel first, TAP first, or alike in both orders

  Packet request(int port, uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {}) {
    Packet packet = Packet::request(route, opcode, seq_[port]++, std::move(payload));
    packet.port = port;
    return packet;
  }

  void runs_ended() {
    for (auto& history : candidates) history.push_back({kParallel, {}, true});
  }

  Packet exchange(const Packet& packet) {
    send(packet);
    const Packet seen = receive(packet.port);
    const HostStep step{packet.port, packet.frame(), false};
    std::vector<std::vector<HostStep>> kept;
    Packet first;
    for (size_t index = 0; index < candidates.size(); index++) {
      std::vector<HostStep> history = candidates[index];
      history.push_back(step);
      const std::vector<Packet> predicted = replay(history, history.size() - 1);
      if (index == 0 && !predicted.empty()) first = predicted[0];
      if (predicted.size() == 1 && predicted[0] == seen) kept.push_back(history);
    }
    if (!harness.check(!kept.empty(), "answer " + seen.describe() + " to " + packet.describe() + ", the model gives " +
                                          first.describe())) {
      for (auto& history : candidates) history.push_back(step);
      return seen;
    }
    candidates = kept;
    return seen;
  }

  // The TAP packet's last word is written offset clocks after the parallel packet went in, or the
  // parallel packet goes in -offset clocks after that word was written. Orders that give the same
  // answers and leave the same state are kept once when alike is set.
  void race(const Packet& parallel, const Packet& tap_packet, int offset, bool alike, const std::string& name) {
    TapDriver& tap = harness.tap();
    const std::vector<uint32_t> tap_words = tap_packet.frame();
    harness.require(tap.send_words(std::vector<uint32_t>(tap_words.begin(), tap_words.end() - 1)),
                    name + ": the TAP refused words");
    bool parallel_sent = false;
    auto in_pause = [&] {
      if (parallel_sent) return;
      parallel_sent = true;
      if (offset >= 0) {
        harness.port_in().send(parallel.frame());
        harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 2000),
                        name + ": the parallel port took no word");
        harness.step(static_cast<uint64_t>(offset));
      } else {
        const std::vector<uint32_t> words = parallel.frame();
        harness.at_cycle(harness.cycle() + static_cast<uint64_t>(-offset), [this, words] { harness.port_in().send(words); });
      }
    };
    int scans = 0;
    while (!tap.packet_scan(true, tap_words.back(), true, in_pause).in_ready) {
      harness.require(++scans < 2000, name + ": PACKET refused the last word");
    }
    if (scans) harness.note(name + ": the last TAP word was refused " + std::to_string(scans) + " times");

    const Packet seen_parallel = receive(kParallel);
    const Packet seen_tap = receive(kTapPort);
    const HostStep step_parallel{kParallel, parallel.frame(), false};
    const HostStep step_tap{kTapPort, tap_words, false};
    std::vector<std::vector<HostStep>> kept;
    std::string predictions;
    bool parallel_first = false;
    bool tap_first = false;
    for (const std::vector<HostStep>& base : candidates) {
      for (int order = 0; order < 2; order++) {
        std::vector<HostStep> history = base;
        history.push_back(order == 0 ? step_parallel : step_tap);
        history.push_back(order == 0 ? step_tap : step_parallel);
        const std::vector<Packet> predicted = replay(history, base.size());
        if (predicted.size() != 2) continue;
        const Packet& want_parallel = order == 0 ? predicted[0] : predicted[1];
        const Packet& want_tap = order == 0 ? predicted[1] : predicted[0];
        predictions += std::string(order == 0 ? " parallel first: " : " TAP first: ") + want_parallel.describe() + " and " +
                       want_tap.describe() + ";";
        if (want_parallel == seen_parallel && want_tap == seen_tap) {
          (order == 0 ? parallel_first : tap_first) = true;
          if (order == 0 || !alike || !parallel_first) kept.push_back(history);
        }
      }
    }
    orders[parallel_first && tap_first ? 2 : (tap_first ? 1 : 0)] += parallel_first || tap_first;
    harness.note(name + ": " + (parallel_first && tap_first ? "alike in both orders" : (tap_first ? "TAP first" : "parallel first")));
    if (!harness.check(!kept.empty(), name + ": answers " + seen_parallel.describe() + " and " + seen_tap.describe() +
                                          " fit neither order of the model," + predictions)) {
      for (auto& history : candidates) {
        history.push_back(step_parallel);
        history.push_back(step_tap);
      }
      return;
    }
    harness.check(kept.size() <= 16, name + ": " + std::to_string(kept.size()) + " candidate histories");
    candidates = kept;
  }

 private:
  void send(const Packet& packet) {
    if (packet.port == kParallel) {
      harness.port_in().send(packet.frame());
    } else {
      harness.require(harness.tap().send_words(packet.frame()), "the TAP refused " + packet.describe());
    }
  }

  Packet receive(int port) {
    std::optional<wire::Packet> packet =
        port == kParallel ? harness.wait_response(400000) : harness.tap().wait_response(4000);
    harness.require(packet.has_value(), std::string("no answer on the ") + (port == kParallel ? "parallel" : "TAP") +
                                            " port");
    return from_wire(*packet, port);
  }

  std::vector<Packet> replay(const std::vector<HostStep>& history, size_t from) const {
    Model model(build);
    std::vector<Packet> responses;
    for (size_t index = 0; index < history.size(); index++) {
      const HostStep& step = history[index];
      if (step.runs_ended) {
        for (auto& node : model.nodes) {
          for (auto& array : node->arrays) {
            if (array->in_flight && array->state == TMB_ARRAY_DONE) array->in_flight = false;
          }
        }
        continue;
      }
      const std::vector<Packet> answers = model.receive(step.port, step.words);
      if (index >= from) responses.insert(responses.end(), answers.begin(), answers.end());
    }
    return responses;
  }

  uint8_t seq_[2] = {0, 0};
};

}  // namespace

// READ_FAIL OF ONE ARRAY FROM BOTH PORTS

TMB_TEST(read_fail_both_ports, 20000000) {
  harness.power_up();
  harness.require(harness.wait_boot(200000), "no boot");
  RaceHost host(harness);
  harness.port_in().gap = 0;
  const int node = harness.build().nodes - 1;
  const int slot = 0;
  const int array = node * 4 + slot;
  const uint32_t route = to_node(node, 1u << slot);

  // Every read of the second element fails, so a production run keeps the first eight records
  host.exchange(host.request(kParallel, to_node(node), TMB_OP_CONFIG_ALG,
                             algorithm({march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR1})})));
  const std::vector<int> offsets{-40, -4, 0, 12};
  for (size_t round = 0; round < offsets.size(); round++) {
    const int offset = offsets[round];
    const std::string name = "offset " + std::to_string(offset);
    host.exchange(host.request(kParallel, route, TMB_OP_START, {start_flags(false, false, false, TMB_BG_SOLID), 0}));
    harness.require(harness.wait_until([&] { return !harness.test_active(array); }, 400000), name + ": the run never ended");
    host.runs_ended();

    // Reads that remove nothing, then reads that remove records of the same FIFO
    host.race(host.request(kParallel, route, TMB_OP_READ_FAIL, {3u << 4}),
              host.request(kTapPort, route, TMB_OP_READ_FAIL, {1u << 4}), offset, true, name + ", no acknowledge");
    host.race(host.request(kParallel, route, TMB_OP_READ_FAIL, {3u | (2u << 4)}),
              host.request(kTapPort, route, TMB_OP_READ_FAIL, {2u | (1u << 4)}), offset, false,
              name + ", acknowledges 3 and 2");
    const Packet rest = host.exchange(host.request(kParallel, route, TMB_OP_READ_FAIL, {0}));
    harness.check(rest.payload.size() == 1 + 7 * 3 && field(rest.payload[0], 4, 4) == 3,
                  name + ": the FIFO does not hold three records after both reads, " + rest.describe());
    host.exchange(host.request(kParallel, route, TMB_OP_CLEAR_STATUS));
  }
  harness.note("races answered parallel first " + std::to_string(host.orders[0]) + ", TAP first " +
               std::to_string(host.orders[1]) + ", alike in both orders " + std::to_string(host.orders[2]) + " times");
}

// ROOT COMMANDS FROM BOTH PORTS AT ONCE

TMB_TEST(root_commands_both_ports, 20000000) {
  harness.power_up();
  harness.require(harness.wait_boot(200000), "no boot");
  RaceHost host(harness);
  harness.port_in().gap = 0;
  const int arrays = harness.build().arrays;

  // Registers that differ from the root copy, which boot left at zero
  auto write_repairs = [&] {
    for (int array = 0; array < arrays; array += 5) {
      const SlotDesc& desc = host.build.slot[array % 4];
      const uint32_t row = static_cast<uint32_t>(harness.random_range(0, desc.depth - 1));
      const uint32_t column = static_cast<uint32_t>(harness.random_range(0, desc.width - 1));
      host.exchange(host.request(kParallel, to_node(array / 4, 1u << (array % 4)), TMB_OP_WRITE_REPAIR,
                                 {TMB_REPAIR_ROW0_VALID | row, TMB_REPAIR_COL1_VALID | (column << TMB_REPAIR_COL1_SHIFT)}));
    }
  };
  auto read_repairs = [&] {
    for (int array = 0; array < arrays; array += 5) {
      host.exchange(host.request(kParallel, to_node(array / 4, 1u << (array % 4)), TMB_OP_READ_REPAIR));
    }
  };

  const std::vector<int> offsets{-30, 0, 30};
  for (size_t round = 0; round < offsets.size(); round++) {
    const int offset = offsets[round];
    const std::string name = "offset " + std::to_string(offset);

    // A capture and a load of the repair chain: whichever runs first decides what both return
    write_repairs();
    host.race(host.request(kParallel, to_root(), TMB_OP_CHAIN_CAPTURE), host.request(kTapPort, to_root(), TMB_OP_CHAIN_LOAD),
              offset, false, name + ", CHAIN_CAPTURE and CHAIN_LOAD");
    read_repairs();
    write_repairs();
    host.race(host.request(kParallel, to_root(), TMB_OP_CHAIN_LOAD), host.request(kTapPort, to_root(), TMB_OP_CHAIN_CAPTURE),
              offset, false, name + ", CHAIN_LOAD and CHAIN_CAPTURE");
    read_repairs();

    // Two budgets: the later one stands
    const uint32_t parallel_budget = static_cast<uint32_t>(harness.random_range(100, 999));
    const uint32_t tap_budget = parallel_budget + 1000;
    host.race(host.request(kParallel, to_root(), TMB_OP_SET_BUDGET, {parallel_budget}),
              host.request(kTapPort, to_root(), TMB_OP_SET_BUDGET, {tap_budget}), offset, false, name + ", two budgets");
    host.exchange(host.request(kParallel, to_root(), TMB_OP_ROOT_STATUS));
    host.race(host.request(kParallel, to_root(), TMB_OP_SET_BUDGET, {parallel_budget + 2000}),
              host.request(kTapPort, to_root(), TMB_OP_READ_POWER), offset, false, name + ", a budget and READ_POWER");
  }
  host.exchange(host.request(kParallel, to_root(), TMB_OP_SET_BUDGET, {static_cast<uint32_t>(host.build.budget_reset)}));
  harness.note("races answered parallel first " + std::to_string(host.orders[0]) + ", TAP first " +
               std::to_string(host.orders[1]) + ", alike in both orders " + std::to_string(host.orders[2]) + " times");
}
