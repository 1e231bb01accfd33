#include <algorithm>
#include <numeric>

#include "top_session.h"

using namespace tmb;

namespace {

// Polls READ_STATUS until the array shows the state
void wait_state(Session& session, int array, uint32_t state, uint64_t max_cycles) {
  const uint64_t limit = session.harness.cycle() + max_cycles;
  while (Session::state_of(session.status(array / 4), array % 4) != state) {
    session.harness.require(session.harness.cycle() < limit, "array " + std::to_string(array) + " never reached state " +
                                                                  std::to_string(state));
    session.harness.step(100);
  }
}

uint32_t weight(Session& session, int slot) { return static_cast<uint32_t>(session.slot(slot).weight()); }

}  // namespace

// OVERLAPPING MULTICASTS WHILE ONE NODE IS BUSY

TMB_TEST(multicast_overlap, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int nodes = session.nodes();
  const int busy = 1 % nodes;
  const uint32_t all = session.all_nodes();
  session.configure(to_nodes(all), march_c_minus());
  session.start(to_node(busy, 1u << 2), start_flags(false, true, false, TMB_BG_SOLID));

  // Requests go in without waiting: ECHOs fill the busy node's queue, multicasts of several masks
  // overlap them and each other, and the merge table fills
  std::vector<uint32_t> echo(32);
  for (uint32_t& word : echo) word = static_cast<uint32_t>(harness.random()());
  for (int round = 0; round < 16; round++) {
    bridge.send(bridge.request(to_node(busy), TMB_OP_ECHO, echo));
    uint32_t mask = static_cast<uint32_t>(harness.random_range(1, all));
    if (round % 4 == 0) mask = all;
    if (round % 4 == 1) mask |= 1u << busy;
    switch (round % 5) {
      case 0: bridge.send(bridge.request(to_nodes(mask), TMB_OP_NOP)); break;
      case 1: bridge.send(bridge.request(to_nodes(mask), TMB_OP_CLEAR_BP, {3})); break;
      case 2:
        bridge.send(bridge.request(to_nodes(mask), TMB_OP_SET_BP,
                                   {1u | (3u << TMB_BP_SLOT_SHIFT), static_cast<uint32_t>(round), 0xFFF}));
        break;
      case 3: bridge.send(bridge.request(to_nodes(mask), TMB_OP_CONFIG_ALG, algorithm(march_c_minus()))); break;
      default: bridge.send(bridge.request(to_nodes(mask, 1u << 3), TMB_OP_CLEAR_STATUS)); break;
    }
    if (round % 6 == 5) bridge.send(bridge.request(to_nodes(all), TMB_OP_NOP, {}, kTapPort), kTapPort);
  }
  harness.require(bridge.settle_all(2000000), "multicast responses missing");
  session.ok(to_root(), TMB_OP_ROOT_STATUS);
  session.ok(to_nodes(all), TMB_OP_CLEAR_BP, {3});
  session.run({busy * 4 + 2}, 2000000);
  session.finish();
}

// CONFIG_ALG REFUSED WHILE AN ARRAY IS STOPPED OR WAITS FOR POWER

TMB_TEST(config_refused, 20000000) {
  Session session(harness);
  session.boot();
  const int other = 1 % session.nodes();
  session.configure(to_nodes(1u | (1u << other)), march_c_minus());

  // Stopped at an address breakpoint
  session.ok(to_node(0), TMB_OP_SET_BP, {0u | (3u << TMB_BP_SLOT_SHIFT), 5, 0xFFF});
  session.start(to_node(0, 1u << 3), start_flags(false, true, false, TMB_BG_SOLID));
  wait_state(session, 3, TMB_ARRAY_STOPPED, 200000);
  Packet response = session.command(to_node(0), TMB_OP_CONFIG_ALG, algorithm(march_c_minus()));
  harness.check(response.status() == TMB_ST_STATE_ERROR, "CONFIG_ALG with a stopped array: " + response.describe());
  session.ok(to_node(0), TMB_OP_CLEAR_BP, {1});
  session.ok(to_node(0, 1u << 3), TMB_OP_RESUME);
  session.run({3}, 400000);
  session.ok(to_node(0), TMB_OP_CONFIG_ALG, algorithm(march_c_minus()));

  // Waiting for power: the budget leaves room for one 4,096 or 1,024-word array at a time
  const uint32_t budget = weight(session, 2) + 10;
  session.set_budget(budget);
  session.start(to_node(0, 1u << 2), start_flags(false, true, false, TMB_BG_SOLID));
  session.start(to_node(other, 1u << 2), start_flags(false, true, false, TMB_BG_SOLID));
  const int waiting = other * 4 + 2;
  wait_state(session, waiting, TMB_ARRAY_WAITING, 2000);
  response = session.command(to_node(other), TMB_OP_CONFIG_ALG, algorithm(march_c_minus()));
  harness.check(response.status() == TMB_ST_STATE_ERROR, "CONFIG_ALG with a waiting array: " + response.describe());
  response = session.command(to_node(other, 1u << 2), TMB_OP_CLEAR_STATUS);
  harness.check(response.status() == TMB_ST_STATE_ERROR, "CLEAR_STATUS of a waiting array: " + response.describe());
  session.ok(to_root(), TMB_OP_READ_POWER);

  // A waiting array stops before its first operation and keeps its place
  session.ok(to_node(other, 1u << 2), TMB_OP_STOP);
  wait_state(session, waiting, TMB_ARRAY_STOPPED, 2000);
  response = session.command(to_node(other), TMB_OP_CONFIG_ALG, algorithm(march_c_minus()));
  harness.check(response.status() == TMB_ST_STATE_ERROR,
                "CONFIG_ALG with a stopped waiting array: " + response.describe());
  session.ok(to_node(other, 1u << 2), TMB_OP_RESUME);
  session.run({2, waiting}, 4000000);
  session.set_budget(static_cast<uint32_t>(session.build().budget_reset));
  session.ok(to_node(other), TMB_OP_CONFIG_ALG, algorithm(march_c_minus()));
  session.finish();
}

// START OF AN ARRAY HEAVIER THAN THE BUDGET

TMB_TEST(start_over_budget, 6000000) {
  Session session(harness);
  session.boot();
  const uint32_t all = session.all_nodes();
  session.configure(to_nodes(all), march_c_minus());
  const uint32_t light = weight(session, 3);
  session.set_budget(light);
  session.status(0);

  Packet response = session.start(to_node(0, 1u << 2), start_flags(false, true, false, TMB_BG_SOLID));
  harness.check(response.status() == TMB_ST_BUDGET_ERROR, "START over the budget: " + response.describe());
  response = session.start(to_node(0, 0xC), start_flags(false, true, false, TMB_BG_SOLID));
  harness.check(response.status() == TMB_ST_BUDGET_ERROR, "START with one slot over the budget: " + response.describe());
  response = session.start(to_nodes(all, 1u << 0), start_flags(false, true, false, TMB_BG_SOLID));
  harness.check(response.status() == TMB_ST_NODE_ERROR, "multicast START over the budget: " + response.describe());
  session.ok(to_root(), TMB_OP_READ_POWER);

  // Exactly the budget fits
  response = session.start(to_node(0, 1u << 3), start_flags(false, true, false, TMB_BG_SOLID));
  harness.check(response.status() == TMB_ST_OK, "START at the budget: " + response.describe());
  session.run({3}, 400000);
  session.set_budget(static_cast<uint32_t>(session.build().budget_reset));
  response = session.start(to_node(0, 1u << 2), start_flags(false, true, false, TMB_BG_SOLID));
  harness.check(response.status() == TMB_ST_OK, "START after the budget was restored: " + response.describe());
  session.run({2}, 2000000);
  session.finish();
}

// BUDGET WRITE BELOW A STARTED ARRAY'S WEIGHT

TMB_TEST(budget_refused, 6000000) {
  Session session(harness);
  session.boot();
  session.configure(to_node(0), march_c_minus());
  const uint32_t heavy = weight(session, 2);
  session.start(to_node(0, 1u << 2), start_flags(false, true, false, TMB_BG_SOLID));

  Packet response = session.command(to_root(), TMB_OP_SET_BUDGET, {heavy - 1});
  harness.check(response.status() == TMB_ST_BUDGET_ERROR, "budget below a running array: " + response.describe());
  session.ok(to_root(), TMB_OP_ROOT_STATUS);
  session.status(0);

  // A stopped array keeps its weight
  session.ok(to_node(0, 1u << 2), TMB_OP_STOP);
  wait_state(session, 2, TMB_ARRAY_STOPPED, 2000);
  response = session.command(to_root(), TMB_OP_SET_BUDGET, {heavy - 1});
  harness.check(response.status() == TMB_ST_BUDGET_ERROR, "budget below a stopped array: " + response.describe());
  session.ok(to_root(), TMB_OP_READ_POWER);
  session.set_budget(heavy);
  session.status(0);
  session.ok(to_node(0, 1u << 2), TMB_OP_RESUME);
  session.run({2}, 2000000);

  // Nothing started: any budget goes
  session.set_budget(1);
  session.ok(to_root(), TMB_OP_ROOT_STATUS);
  session.set_budget(static_cast<uint32_t>(session.build().budget_reset));
  session.finish();
}

// RANDOM STARTS UNDER RANDOM BUDGETS

TMB_TEST(power_budget, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const uint32_t all = session.all_nodes();
  session.configure(to_nodes(all), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});
  uint32_t heaviest = 0;
  uint32_t total = 0;
  for (int array = 0; array < session.arrays(); array++) {
    heaviest = std::max(heaviest, weight(session, array % 4));
    total += weight(session, array % 4);
  }

  for (int round = 0; round < 5; round++) {
    const uint32_t budget = static_cast<uint32_t>(harness.random_range(heaviest, std::max(heaviest, total / 2)));
    session.set_budget(budget);
    std::vector<uint32_t> ranks(session.arrays() / 4, 0);
    for (uint32_t& word : ranks) word = static_cast<uint32_t>(harness.random()());
    session.ok(to_root(), TMB_OP_SET_RANKS, ranks);

    // Random slots of random nodes, started back to back
    std::vector<int> started;
    for (int node = 0; node < session.nodes(); node++) {
      const uint32_t slots = static_cast<uint32_t>(harness.random_range(0, 15));
      if (!slots) continue;
      bridge.send(bridge.request(to_node(node, slots), TMB_OP_START, {start_flags(false, harness.chance(0.5), false, 0), 0}));
      for (int slot = 0; slot < 4; slot++) {
        if (slots & (1u << slot)) started.push_back(node * 4 + slot);
      }
    }
    harness.require(bridge.settle(kParallel, 100000), "START responses missing");
    for (int poll = 0; poll < 20; poll++) {
      session.ok(to_root(), TMB_OP_READ_POWER);
      harness.step(harness.random_range(50, 400));
    }
    session.run(started, 8000000, nullptr, 2000);
    for (int node = 0; node < session.nodes(); node++) session.clear(node, 0xF);
    session.ok(to_root(), TMB_OP_READ_POWER);
  }
  session.set_budget(static_cast<uint32_t>(session.build().budget_reset));
  session.finish();
}

// FULL RUN AGAINST THE MODEL'S LOWER BOUND

TMB_TEST(full_run_bound, 100000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.require(session.nodes() == 16, "this test needs the large build");
  const uint32_t all = session.all_nodes();
  session.configure(to_nodes(all), march_c_minus());

  std::vector<ArrayRun> runs;
  std::vector<int> arrays;
  for (int array = 0; array < session.arrays(); array++) {
    const SlotDesc& desc = session.slot(array % 4);
    runs.push_back({desc.weight(), algorithm_cycles(march_c_minus(), desc.depth)});
    arrays.push_back(array);
  }

  for (uint32_t budget : {static_cast<uint32_t>(session.build().budget_reset), 1000u, 4096u}) {
    session.set_budget(budget);
    const std::vector<int> ranks = pack_ranks(runs, budget);
    std::vector<uint32_t> words(session.arrays() / 4, 0);
    for (int array = 0; array < session.arrays(); array++) {
      words[array / 4] |= static_cast<uint32_t>(ranks[array] & 0xFF) << (8 * (array % 4));
    }
    session.ok(to_root(), TMB_OP_SET_RANKS, words);

    session.start(to_nodes(all, 0xF), start_flags(false, false, false, TMB_BG_SOLID));
    const uint64_t start_cycle = bridge.last_word_cycle();
    uint64_t end_cycle = 0;
    for (int poll = 0;; poll++) {
      harness.require(poll < 4000, "the full run did not end");
      const Packet power = session.ok(to_root(), TMB_OP_READ_POWER);
      bool busy = false;
      for (size_t word = 2; word < power.payload.size(); word++) busy = busy || power.payload[word] != 0;
      if (!busy) {
        end_cycle = harness.cycle();
        break;
      }
      harness.step(256);
    }
    session.run(arrays, 400000, nullptr, 2000);

    const uint64_t bound = lower_bound(runs, budget);
    const uint64_t span = end_cycle - start_cycle;
    const uint64_t predicted = schedule_makespan(runs, budget, ranks);
    harness.note("budget " + std::to_string(budget) + ": full run " + std::to_string(span) + " cycles, lower bound " +
                 std::to_string(bound) + " (" + std::to_string(span * 1000 / bound / 10.0).substr(0, 5) +
                 "%), model schedule " + std::to_string(predicted));
    harness.check(span * 10 <= bound * 11, "budget " + std::to_string(budget) + ": the full run took " +
                                               std::to_string(span) + " cycles, over 110% of the bound " +
                                               std::to_string(bound));
    for (int node = 0; node < session.nodes(); node++) session.clear(node, 0xF);
  }
  session.set_budget(static_cast<uint32_t>(session.build().budget_reset));
  session.finish();
}

// PARAMETER AND STATE ERRORS OF THE NODE AND ROOT COMMANDS

TMB_TEST(param_errors, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const bool directed = harness.options().seed == 1;
  const int nodes = session.nodes();
  const int node = nodes - 1;
  const int other = 0;
  const uint32_t all = session.all_nodes();
  int checked = 0;

  // Each answer is compared with the model by the bridge, and its status with the rule here
  bool parallel_only = directed;
  auto expect = [&](uint32_t route, uint32_t opcode, std::vector<uint32_t> payload, uint32_t status,
                    const std::string& what) {
    const int port = parallel_only || !harness.chance(0.25) ? kParallel : kTapPort;
    const Packet response = bridge.command(route, opcode, std::move(payload), port);
    harness.check(response.status() == status, what + ": " + response.describe() + ", expected status " +
                                                    std::to_string(status));
    checked++;
    return response;
  };
  const uint32_t production = start_flags(false, true, false, TMB_BG_SOLID);
  const std::vector<uint32_t> plain{march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})};

  // START before any algorithm, alone and in a multicast with a configured node
  expect(to_node(node, 1u << 3), TMB_OP_START, {production, 0}, TMB_ST_PARAM_ERROR, "START with no algorithm");
  session.configure(to_node(other), plain);
  if (nodes > 1) {
    const Packet merged = expect(to_nodes((1u << other) | (1u << node), 1u << 3), TMB_OP_START, {production, 0},
                                 TMB_ST_NODE_ERROR, "multicast START with one node unconfigured");
    harness.check(merged.payload.size() == 3 && (merged.payload[0] >> 16) == (1u << node),
                  "multicast START error bitmap: " + merged.describe());
    session.run({other * 4 + 3}, 400000);
  }

  // CONFIG_ALG: count, length, stride, operation kind and reserved fields
  const int narrow_bits = std::min({session.slot(0).addr_bits, session.slot(1).addr_bits, session.slot(2).addr_bits,
                                    session.slot(3).addr_bits});
  expect(to_node(node), TMB_OP_CONFIG_ALG, {0u, plain[0]}, TMB_ST_PARAM_ERROR, "CONFIG_ALG with a count of 0");
  expect(to_node(node), TMB_OP_CONFIG_ALG, std::vector<uint32_t>(17, plain[0]), TMB_ST_PARAM_ERROR,
         "CONFIG_ALG with a march element for a header");
  {
    std::vector<uint32_t> sixteen(17, plain[0]);
    sixteen[0] = 17;
    expect(to_node(node), TMB_OP_CONFIG_ALG, sixteen, TMB_ST_PARAM_ERROR, "CONFIG_ALG count 17 in a 17-word payload");
  }
  expect(to_node(node), TMB_OP_CONFIG_ALG, {2u, plain[0]}, TMB_ST_PARAM_ERROR, "CONFIG_ALG one element short");
  expect(to_node(node), TMB_OP_CONFIG_ALG, algorithm(plain, static_cast<uint32_t>(narrow_bits)), TMB_ST_PARAM_ERROR,
         "CONFIG_ALG stride exponent of the narrowest slot's address width");
  expect(to_node(node), TMB_OP_CONFIG_ALG, algorithm({march_element(TMB_ORDER_UP, {6u})}), TMB_ST_PARAM_ERROR,
         "CONFIG_ALG with operation kind 3");
  expect(to_node(node), TMB_OP_CONFIG_ALG, {1u | (1u << 5), plain[0]}, TMB_ST_PARAM_ERROR,
         "CONFIG_ALG with a reserved header bit");
  expect(to_node(node), TMB_OP_CONFIG_ALG, {1u, plain[0] | 1u}, TMB_ST_PARAM_ERROR,
         "CONFIG_ALG with a reserved element bit");
  expect(to_node(node), TMB_OP_CONFIG_ALG, {1u, pause_element(10) | (1u << 24)}, TMB_ST_PARAM_ERROR,
         "CONFIG_ALG with a pause element's reserved bit");
  session.ok(to_node(node), TMB_OP_CONFIG_ALG, algorithm(plain, static_cast<uint32_t>(narrow_bits - 1)));
  session.configure(to_node(node), plain);

  // START payload
  expect(to_node(node, 1u << 3), TMB_OP_START, {production}, TMB_ST_PARAM_ERROR, "START of one word");
  // Bit 6 selects the ECC view, which slot 3 does not have; bit 7 is the lowest reserved bit
  expect(to_node(node, 1u << 3), TMB_OP_START, {production | TMB_START_ECC_VIEW, 0}, TMB_ST_PARAM_ERROR,
         "START in the ECC view of an array without ECC");
  expect(to_node(node, 1u << 3), TMB_OP_START, {production | (1u << 7), 0}, TMB_ST_PARAM_ERROR,
         "START with a reserved bit");
  expect(to_node(node, 1u << 3), TMB_OP_START, {production | (5u << TMB_START_BACKGROUND_SHIFT), 0},
         TMB_ST_PARAM_ERROR, "START with background 5");

  // Breakpoints
  const uint32_t slot3 = 3u << TMB_BP_SLOT_SHIFT;
  const int depth3 = session.slot(3).depth;
  expect(to_node(node), TMB_OP_SET_BP, {slot3, 5, 0xFFF, 0}, TMB_ST_PARAM_ERROR, "SET_BP of four words");
  expect(to_node(node), TMB_OP_SET_BP, {slot3, static_cast<uint32_t>(depth3), 0xFFF}, TMB_ST_PARAM_ERROR,
         "SET_BP on a row at the slot's depth");
  expect(to_node(node), TMB_OP_SET_BP, {slot3 | (1u << 8), 5, 0xFFF}, TMB_ST_PARAM_ERROR,
         "SET_BP with a reserved control bit");
  expect(to_node(node), TMB_OP_SET_BP, {slot3 | TMB_BP_DATA_COMPARE, 5, 0xFFF}, TMB_ST_PARAM_ERROR,
         "SET_BP with data compare in three words");
  expect(to_node(node), TMB_OP_CLEAR_BP, {}, TMB_ST_PARAM_ERROR, "CLEAR_BP of no word");
  expect(to_node(node), TMB_OP_CLEAR_BP, {4u}, TMB_ST_PARAM_ERROR, "CLEAR_BP with a reserved bit");

  // Repair registers: rows and columns out of range whether valid or not, length and reserved bits;
  // every answer carries the words in force
  const int width3 = session.slot(3).width;
  expect(to_node(node, 1u << 3), TMB_OP_WRITE_REPAIR, {0}, TMB_ST_PARAM_ERROR, "WRITE_REPAIR of one word");
  expect(to_node(node, 1u << 3), TMB_OP_WRITE_REPAIR, {static_cast<uint32_t>(depth3), 0}, TMB_ST_PARAM_ERROR,
         "WRITE_REPAIR with an invalid spare row at the depth");
  expect(to_node(node, 1u << 3), TMB_OP_WRITE_REPAIR,
         {0, TMB_REPAIR_COL1_VALID | (static_cast<uint32_t>(width3) << TMB_REPAIR_COL1_SHIFT)}, TMB_ST_PARAM_ERROR,
         "WRITE_REPAIR with spare column 1 at the width");
  expect(to_node(node, 1u << 3), TMB_OP_WRITE_REPAIR, {1u << 13, 0}, TMB_ST_PARAM_ERROR,
         "WRITE_REPAIR with a reserved bit");
  session.ok(to_node(node, 1u << 3), TMB_OP_WRITE_REPAIR, {TMB_REPAIR_ROW0_VALID | 3u, 0});

  // Scan setup
  expect(to_node(node), TMB_OP_SCAN_CONFIG, {16u, 0xFF}, TMB_ST_PARAM_ERROR, "SCAN_CONFIG with no capture pulse");
  expect(to_node(node), TMB_OP_SCAN_CONFIG, {16u | (1u << 16) | (1u << 21), 0xFF}, TMB_ST_PARAM_ERROR,
         "SCAN_CONFIG with a reserved bit");
  expect(to_node(node), TMB_OP_SCAN_CONFIG, {16u | (1u << 16), 0x1FF}, TMB_ST_PARAM_ERROR,
         "SCAN_CONFIG with a compare mask bit above 7");

  // Root payloads
  const size_t rank_words = static_cast<size_t>(session.arrays() / 4);
  expect(to_root(), TMB_OP_SET_RANKS, std::vector<uint32_t>(rank_words - 1, 0x0A0A0A0Au), TMB_ST_PARAM_ERROR,
         "SET_RANKS one word short");
  if (rank_words < 16) {
    expect(to_root(), TMB_OP_SET_RANKS, std::vector<uint32_t>(rank_words + 1, 0x0A0A0A0Au), TMB_ST_PARAM_ERROR,
           "SET_RANKS one word long");
  }
  expect(to_root(), TMB_OP_FUSE_READ, {1u << 6}, TMB_ST_PARAM_ERROR, "FUSE_READ of address 64");
  expect(to_root(), TMB_OP_FUSE_READ, {0x80000003u}, TMB_ST_PARAM_ERROR, "FUSE_READ with bit 31 set");
  expect(to_root(), TMB_OP_FUSE_READ, {}, TMB_ST_PARAM_ERROR, "FUSE_READ with no address");

  // A running array: state is checked before parameters, and the repair commands are refused. The
  // parallel port alone is fast enough to meet the run.
  parallel_only = true;
  session.configure(to_node(node), march_c_minus());
  session.start(to_node(node, 1u << 2), production);
  expect(to_node(node, 1u << 2), TMB_OP_START, {production | (1u << 7), 0}, TMB_ST_STATE_ERROR,
         "START with a reserved bit on a running array");
  expect(to_node(node), TMB_OP_CONFIG_ALG, {0u, plain[0]}, TMB_ST_STATE_ERROR, "bad CONFIG_ALG while an array runs");
  expect(to_node(node, 1u << 2), TMB_OP_WRITE_REPAIR, {static_cast<uint32_t>(4096), 0}, TMB_ST_STATE_ERROR,
         "bad WRITE_REPAIR on a running array");
  expect(to_node(node, 1u << 2), TMB_OP_CLEAR_STATUS, {}, TMB_ST_STATE_ERROR, "CLEAR_STATUS of a running array");
  expect(to_node(node, 1u << 2), TMB_OP_RESUME, {}, TMB_ST_STATE_ERROR, "RESUME of a running array");
  expect(to_node(node, 1u << 2), TMB_OP_APPLY_RA, {}, TMB_ST_STATE_ERROR, "APPLY_RA of a running array");
  expect(to_node(node, 1u << 2), TMB_OP_RUN_RA, {}, TMB_ST_STATE_ERROR, "RUN_RA of a running array");
  expect(to_root(), TMB_OP_CHAIN_LOAD, {}, TMB_ST_STATE_ERROR, "CHAIN_LOAD while an array runs");
  expect(to_root(), TMB_OP_FUSE_BOOT, {}, TMB_ST_STATE_ERROR, "FUSE_BOOT while an array runs");
  expect(to_root(), TMB_OP_FUSE_PROGRAM, {}, TMB_ST_STATE_ERROR, "FUSE_PROGRAM while an array runs");
  expect(to_nodes(all, 1u << 2), TMB_OP_RESUME, {}, TMB_ST_NODE_ERROR, "multicast RESUME of idle and running arrays");
  session.run({node * 4 + 2}, 2000000);
  parallel_only = directed;

  // After the run: READ_FAIL parameters, and RUN_RA of a repaired-view run
  expect(to_node(node, 1u << 2), TMB_OP_READ_FAIL, {}, TMB_ST_PARAM_ERROR, "READ_FAIL of no word");
  expect(to_node(node, 1u << 2), TMB_OP_READ_FAIL, {1u}, TMB_ST_PARAM_ERROR, "READ_FAIL acknowledging a record of an empty FIFO");
  expect(to_node(node, 1u << 2), TMB_OP_READ_FAIL, {1u << 8}, TMB_ST_PARAM_ERROR, "READ_FAIL with a reserved bit");
  session.start(to_node(node, 1u << 2), start_flags(false, false, false, TMB_BG_SOLID));
  session.run({node * 4 + 2}, 2000000);
  expect(to_node(node, 1u << 2), TMB_OP_RUN_RA, {}, TMB_ST_STATE_ERROR, "RUN_RA after a repaired-view run");
  expect(to_node(node, 1u << 2), TMB_OP_APPLY_RA, {}, TMB_ST_STATE_ERROR, "APPLY_RA with no result");
  expect(to_node(node, 1u << 2), TMB_OP_RESUME, {}, TMB_ST_STATE_ERROR, "RESUME of a finished array");
  expect(to_node(node, 1u << 2), TMB_OP_STOP, {}, TMB_ST_STATE_ERROR, "STOP of a finished array");

  // Last, as a budget taken in spite of the bit would change what follows
  expect(to_root(), TMB_OP_SET_BUDGET, {0x10000u | 100u}, TMB_ST_PARAM_ERROR, "SET_BUDGET with a bit above 15 set");
  session.ok(to_root(), TMB_OP_READ_POWER);

  harness.note(std::to_string(checked) + " refused commands checked");
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}
