#include <algorithm>
#include <map>

#include "top_session.h"

using namespace tmb;

// MERGE TABLE FULL

// Two multicast RUN_RAs hold every node for about 6 x 41 clocks, so the multicasts that follow them
// on the parallel port fill the 8-entry merge table and the later ones wait at the injection. Every
// answer is checked against the model. The specification orders no merged answer against another, so
// the only order checked is the table's own: a multicast is answered after enough earlier ones have
// left the table to make room for it.
TMB_TEST(merge_table_full, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int nodes = session.nodes();
  const uint32_t all = session.all_nodes();
  const uint32_t slots = (1u << 0) | (1u << 1) | (1u << 3);  // the short arrays
  constexpr int kTableEntries = 8;

  // Every short array DONE after a raw-view run, with a few faults for the analysis
  std::vector<int> arrays;
  for (int node = 0; node < nodes; node++) {
    for (int slot : {0, 1, 3}) {
      arrays.push_back(node * 4 + slot);
      const int row = static_cast<int>(harness.random_range(0, session.slot(slot).depth - 1));
      const int bit = static_cast<int>(harness.random_range(0, session.slot(slot).width - 1));
      if (harness.chance(0.5)) {
        harness.ram(node, slot).inject("SA1 row=" + std::to_string(row) + " bit=" + std::to_string(bit),
                                       harness.cycle());
      }
    }
  }
  session.configure(to_nodes(all), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_DOWN, {kR0})});
  const Packet started = session.start(to_nodes(all, slots), start_flags(false, true, false, TMB_BG_SOLID));
  harness.require(started.status() == TMB_ST_OK, "START: " + started.describe());
  session.run(arrays, 4000000);

  for (int round = 0; round < 3; round++) {
    const std::string name = "round " + std::to_string(round);
    const size_t first_arrival = bridge.arrivals(kParallel).size();
    harness.port_in().gap = 0;
    harness.port_out().ready = round == 1 ? 0.3 : 1.0;

    // Back to back: both RUN_RAs, then multicasts of random masks and kinds
    std::vector<Packet> sent;
    auto multicast = [&](uint32_t mask, uint32_t slot_mask, uint32_t opcode, std::vector<uint32_t> payload) {
      sent.push_back(bridge.request(to_nodes(mask, slot_mask), opcode, std::move(payload)));
      bridge.send(sent.back());
    };
    multicast(all, slots, TMB_OP_RUN_RA, {});
    multicast(all, slots, TMB_OP_RUN_RA, {});
    for (int index = 0; index < 12; index++) {
      uint32_t mask = static_cast<uint32_t>(harness.random_range(1, all));
      if (index == 5) mask = 1u << harness.random_range(0, nodes - 1);
      switch (harness.random_range(0, 4)) {
        case 0: multicast(mask, 0, TMB_OP_NOP, {}); break;
        case 1: multicast(mask, 0, TMB_OP_CLEAR_BP, {static_cast<uint32_t>(harness.random_range(1, 3))}); break;
        case 2: {
          const uint32_t row = static_cast<uint32_t>(harness.random_range(0, session.slot(3).depth - 1));
          multicast(mask, 0, TMB_OP_SET_BP, {(round & 1u) | (3u << TMB_BP_SLOT_SHIFT), row, 0xFFF});
          break;
        }
        case 3: multicast(mask, 1u << 3, TMB_OP_RUN_RA, {}); break;
        default:
          multicast(mask, 0, TMB_OP_CONFIG_ALG,
                    algorithm({march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_DOWN, {kR0})}));
          break;
      }
    }
    harness.require(bridge.settle(kParallel, 400000), name + ": multicast answers missing");
    harness.port_out().ready = 0.75;
    harness.port_in().gap = 0.25;

    // Position of each answer among this round's arrivals
    std::map<uint8_t, size_t> position;
    const auto& arrivals = bridge.arrivals(kParallel);
    for (size_t index = first_arrival; index < arrivals.size(); index++) {
      harness.check(!position.count(arrivals[index].second),
                    name + ": a second answer with seq " + std::to_string(arrivals[index].second));
      position[arrivals[index].second] = index - first_arrival;
    }
    harness.require(position.size() == sent.size(), name + ": " + std::to_string(position.size()) + " answers to " +
                                                        std::to_string(sent.size()) + " multicasts");
    std::string order;
    for (size_t later = 0; later < sent.size(); later++) {
      const size_t at = position.at(static_cast<uint8_t>(sent[later].seq()));
      order += (later ? " " : "") + std::to_string(at);
      size_t answered_before = 0;
      for (size_t earlier = 0; earlier < later; earlier++) {
        if (position.at(static_cast<uint8_t>(sent[earlier].seq())) < at) answered_before++;
      }
      if (later >= kTableEntries) {
        harness.check(answered_before + kTableEntries - 1 >= later,
                      name + ": multicast " + std::to_string(later) + " answered with only " +
                          std::to_string(answered_before) + " earlier multicasts answered, so the table held more than " +
                          std::to_string(kTableEntries));
      }
    }
    harness.note(name + ": answer positions in send order " + order);

    // The table is empty again
    session.ok(to_root(), TMB_OP_ROOT_STATUS);
  }

  // The analysis results are the model's
  for (int array : arrays) session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_READ_RA);
  session.finish();
}
