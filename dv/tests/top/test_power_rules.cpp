#include <algorithm>

#include "top_session.h"

using namespace tmb;

namespace {

// Last rise and fall of every test_active pin, as the cycle after which it was seen
struct ActiveEdges {
  std::vector<uint64_t> rise;
  std::vector<uint64_t> fall;
  std::vector<bool> level;

  void watch(Harness& harness) {
    const int arrays = harness.build().arrays;
    rise.assign(arrays, 0);
    fall.assign(arrays, 0);
    level.assign(arrays, false);
    harness.every_cycle([this, &harness, arrays] {
      for (int array = 0; array < arrays; array++) {
        const bool active = harness.test_active(array);
        if (active && !level[array]) rise[array] = harness.cycle();
        if (!active && level[array]) fall[array] = harness.cycle();
        level[array] = active;
      }
    });
  }
};

uint64_t distance(uint64_t a, uint64_t b) { return a > b ? a - b : b - a; }

}  // namespace

// SET_BUDGET MEETING A RELEASE AND THE GRANTS IT FREES

TMB_TEST(budget_meets_grant, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.require(session.nodes() >= 2, "this test needs two nodes");
  ActiveEdges edges;
  edges.watch(harness);

  // Z holds power alone; X and Y fit the budget together but not beside Z, so both wait for Z's
  // release and are granted right after it. The new budget takes either Z or one of X and Y.
  const int heavy = 0 * 4 + 2;
  const int first = 1 * 4 + 0;
  const int second = 1 * 4 + 1;
  const uint32_t weight_heavy = static_cast<uint32_t>(session.slot(2).weight());
  const uint32_t weight_pair = static_cast<uint32_t>(session.slot(0).weight() + session.slot(1).weight());
  const uint32_t weight_light = static_cast<uint32_t>(std::max(session.slot(0).weight(), session.slot(1).weight()));
  const uint32_t budget = weight_pair;
  const uint32_t above_heavy = (weight_heavy + weight_pair) / 2;
  const uint32_t below_heavy = weight_light;
  harness.require(weight_heavy > weight_light && weight_heavy < weight_pair &&
                      budget < weight_heavy + static_cast<uint32_t>(std::min(session.slot(0).weight(), session.slot(1).weight())),
                  "the build's weights do not fit this test");

  session.configure(to_node(0), {march_element(TMB_ORDER_UP, {kW0})});
  session.configure(to_node(1), march_c_minus());
  const uint64_t pair_run = algorithm_cycles(march_c_minus(), session.slot(0).depth);

  struct Trial {
    int offset;
    bool accepted;
  };
  uint64_t heavy_run = 0;  // test_active of Z from rise to fall

  // One trial: the SET_BUDGET's last word enters offset clocks after Z's expected DONE, or no
  // SET_BUDGET when value is zero
  auto trial = [&](uint32_t value, int offset) -> Trial {
    const std::string name = "budget " + std::to_string(value) + ", offset " + std::to_string(offset);
    session.set_budget(budget);
    harness.port_in().gap = 0;
    harness.port_out().ready = 1.0;
    session.start(to_node(0, 1u << 2), start_flags(false, false, false, TMB_BG_SOLID));
    const uint64_t heavy_rise = edges.rise[heavy];
    session.start(to_node(1, 3u), start_flags(false, false, false, TMB_BG_SOLID));
    harness.require(edges.level[heavy] && edges.fall[heavy] < heavy_rise, name + ": Z ended before X and Y started");

    Trial result{offset, false};
    if (value) {
      // The packet's five words go one per clock
      const int64_t send = static_cast<int64_t>(heavy_rise + heavy_run) + offset - 5;
      harness.require(send > static_cast<int64_t>(harness.cycle()), name + ": the START answers came too late");
      harness.step(static_cast<uint64_t>(send) - harness.cycle());
      const Packet request = bridge.request(to_root(), TMB_OP_SET_BUDGET, {value});
      bridge.send(request);
      const Packet answer = bridge.wait(request);
      const uint64_t answered = harness.cycle();
      result.accepted = answer.status() == TMB_ST_OK;
      harness.check(answer.status() == TMB_ST_OK || answer.status() == TMB_ST_BUDGET_ERROR, name + ": " + answer.describe());
      harness.check(answer.payload == std::vector<uint32_t>{result.accepted ? value : budget},
                    name + ": the answer does not carry the budget in force, " + answer.describe());
      harness.check(!result.accepted || edges.fall[heavy] > heavy_rise || value >= weight_heavy,
                    name + ": accepted below Z's weight before Z entered DONE, answered at " + std::to_string(answered));
    }
    session.run({heavy, first, second}, 400000, nullptr, 500);
    session.ok(to_root(), TMB_OP_ROOT_STATUS);

    // X and Y waited for Z; after an accepted budget they ran one after the other, and after a
    // refusal both held power when the budget was decided
    harness.check(edges.fall[first] > edges.fall[heavy] + pair_run / 2 &&
                      edges.fall[second] > edges.fall[heavy] + pair_run / 2,
                  name + ": X or Y ran beside Z (falls at " + std::to_string(edges.fall[first]) + ", " +
                      std::to_string(edges.fall[second]) + ", Z at " + std::to_string(edges.fall[heavy]) + ")");
    const uint64_t apart = distance(edges.fall[first], edges.fall[second]);
    const bool serial = apart > pair_run / 2;
    if (value) {
      harness.check(serial == result.accepted || (!result.accepted && value < weight_heavy),
                    name + ": " + (result.accepted ? "accepted" : "refused") + " while X and Y ended " +
                        std::to_string(apart) + " clocks apart, a run being " + std::to_string(pair_run));
      harness.note(name + ": " + (result.accepted ? "OK" : "BUDGET_ERROR") + ", X and Y " +
                   (serial ? "one after the other" : "together"));
    } else {
      heavy_run = edges.fall[heavy] - heavy_rise;
      harness.check(!serial, "with the budget unchanged X and Y ended " + std::to_string(apart) + " clocks apart");
    }
    session.clear(0, 1u << 2);
    session.clear(1, 3u);
    return result;
  };

  trial(0, 0);
  harness.note("Z runs " + std::to_string(heavy_run) + " clocks from test_active rising to falling");

  // A budget that keeps Z but not X and Y together: accepted up to the second grant, refused after
  std::vector<Trial> coarse;
  int turn = 1000;
  for (int offset = -40; offset <= 40; offset += 4) {
    coarse.push_back(trial(above_heavy, offset));
    if (!coarse.back().accepted && turn == 1000) turn = offset;
  }
  harness.check(coarse.front().accepted && !coarse.back().accepted && turn != 1000,
                "the sweep never met the grants: the first SET_BUDGET was " +
                    std::string(coarse.front().accepted ? "accepted" : "refused") + ", the last " +
                    (coarse.back().accepted ? "accepted" : "refused"));
  for (const Trial& item : coarse) {
    harness.check(item.offset < turn || !item.accepted,
                  "SET_BUDGET accepted at offset " + std::to_string(item.offset) + " after a refusal at " +
                      std::to_string(turn));
  }

  // A budget below Z's weight: refused while Z holds power or both of X and Y do, and accepted only
  // between Z's release and the second grant
  int accepted_below = 0;
  if (turn != 1000) {
    for (int offset = turn - 16; offset <= turn + 4; offset++) accepted_below += trial(below_heavy, offset).accepted;
  }
  harness.note(std::to_string(accepted_below) + " SET_BUDGET below Z's weight accepted between its release and the grants");

  session.set_budget(static_cast<uint32_t>(session.build().budget_reset));
  session.finish();
}

// SET_RANKS WHILE ARRAYS WAIT

TMB_TEST(ranks_while_waiting, 20000000) {
  Session session(harness);
  session.boot();
  harness.require(session.nodes() >= 4, "this test needs four nodes");
  ActiveEdges edges;
  edges.watch(harness);

  // Slot 2 of every node, one at a time; node 0 holds power while the others wait
  const uint32_t weight = static_cast<uint32_t>(session.slot(2).weight());
  session.set_budget(weight + weight / 2);
  session.configure(to_nodes(session.all_nodes()), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});
  const uint64_t run = algorithm_cycles({march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})},
                                        session.slot(2).depth);

  for (int round = 0; round < 2; round++) {
    std::vector<int> order;
    for (int node = 1; node < session.nodes(); node++) order.push_back(node);
    std::shuffle(order.begin(), order.end(), harness.random());

    // Equal reset ranks would go by array index; the new ranks give the shuffled order
    session.start(to_node(0, 1u << 2), start_flags(false, false, false, TMB_BG_SOLID));
    const uint64_t granted_first = harness.cycle();
    session.start(to_nodes(session.all_nodes() & ~1u, 1u << 2), start_flags(false, false, false, TMB_BG_SOLID));
    std::vector<uint32_t> ranks(session.arrays() / 4, 0xFFFFFFFFu);
    ranks[0] = static_cast<uint32_t>(round) << 16;  // node 0 keeps its grant whatever its rank
    for (size_t place = 0; place < order.size(); place++) {
      const uint32_t rank = round == 0 ? static_cast<uint32_t>(place + 1) : static_cast<uint32_t>(200 - place);
      ranks[order[place]] = (ranks[order[place]] & ~(0xFFu << 16)) | (rank << 16);
    }
    if (round == 1) std::reverse(order.begin(), order.end());
    session.ok(to_root(), TMB_OP_SET_RANKS, ranks);
    harness.check(harness.cycle() < granted_first + run / 2, "SET_RANKS answered late in node 0's run");

    std::vector<int> arrays;
    for (int node = 0; node < session.nodes(); node++) arrays.push_back(node * 4 + 2);
    session.run(arrays, 2000000, nullptr, 1000);

    // Each waiting array went after node 0 and in rank order
    std::vector<std::pair<uint64_t, int>> ends;
    for (int node = 1; node < session.nodes(); node++) ends.push_back({edges.fall[node * 4 + 2], node});
    std::sort(ends.begin(), ends.end());
    std::vector<int> seen;
    for (const auto& item : ends) seen.push_back(item.second);
    harness.check(seen == order, "round " + std::to_string(round) + ": nodes ended in the order " + join_numbers(seen) +
                                     ", ranks give " + join_numbers(order));
    harness.check(ends.front().first > edges.fall[2], "a waiting array ended before node 0's run");
    for (int node = 0; node < session.nodes(); node++) session.clear(node, 1u << 2);
  }
  session.ok(to_root(), TMB_OP_SET_RANKS, std::vector<uint32_t>(session.arrays() / 4, 0));
  session.set_budget(static_cast<uint32_t>(session.build().budget_reset));
  session.finish();
}
