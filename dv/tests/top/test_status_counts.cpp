#include <string>
#include <vector>

#include "top_session.h"

using namespace tmb;

namespace {

std::string port_name(int port) { return port == kParallel ? "parallel port" : "TAP"; }

std::vector<uint32_t> words_of_slot(const std::vector<uint32_t>& status, int slot) {
  return std::vector<uint32_t>(status.begin() + 1 + 5 * slot, status.begin() + 6 + 5 * slot);
}

void wait_state(Session& session, int array, uint32_t state, const std::string& name) {
  for (int polls = 0; Session::state_of(session.status(array / 4), array % 4) != state; polls++) {
    session.harness.require(polls < 400, name + ": array " + std::to_string(array) + " never reached state " +
                                             std::to_string(state));
    session.harness.step(200);
  }
}

// A cleared array reads as after a core reset, run cycles included, from either port
void check_cleared(Session& session, int array, const std::string& name) {
  Harness& harness = session.harness;
  const int node = array / 4;
  const int slot = array % 4;
  const std::vector<uint32_t> reset_words = Model(session.build()).nodes[node]->arrays[slot]->status_words();
  const std::vector<uint32_t> want = session.bridge.array(array).status_words();
  harness.check(want == reset_words, name + ": the model gives " + describe_words(want) + " after CLEAR_STATUS and " +
                                         describe_words(reset_words) + " after a reset");
  for (int port : {kParallel, kTapPort}) {
    const std::vector<uint32_t> seen = words_of_slot(session.status(node, port), slot);
    harness.check(seen == want, name + ", READ_STATUS from the " + port_name(port) + ": slot " +
                                    std::to_string(slot) + " reads " + describe_words(seen) + ", expected " +
                                    describe_words(want));
  }
}

// Clears one stopped or done array from the given port and checks it
void clear_and_check(Session& session, int array, int port, const std::string& name) {
  const std::vector<uint32_t> before = words_of_slot(session.status(array / 4), array % 4);
  session.harness.note(name + ": " + std::to_string(before[4]) + " run cycles before CLEAR_STATUS");
  session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_CLEAR_STATUS, {}, port);
  check_cleared(session, array, name);
}

}  // namespace

// RUN CYCLES AFTER CLEAR_STATUS OF A DONE ARRAY

TMB_TEST(clear_run_cycles_done, 8000000) {
  Session session(harness);
  session.boot();
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4;
  session.configure(to_node(node), march_c_minus());

  for (int port : {kParallel, kTapPort}) {
    const std::string name = "cleared from the " + port_name(port);
    session.start(to_node(node, 1u), start_flags(false, false, false, TMB_BG_SOLID));
    session.run({array}, 400000);
    const uint32_t cycles = words_of_slot(session.status(node), 0)[4];
    harness.require(cycles != 0, name + ": a DONE array reads zero run cycles");
    clear_and_check(session, array, port, name);
  }
  session.finish();
}

// RUN CYCLES AFTER CLEAR_STATUS OF A STOPPED ARRAY

TMB_TEST(clear_run_cycles_stopped, 8000000) {
  Session session(harness);
  session.boot();
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  session.configure(to_node(node), march_c_minus());

  // Stop on fail at a stuck cell
  const int fail_array = node * 4 + 1;
  const int depth = session.slot(1).depth;
  const int row = static_cast<int>(harness.random_range(1, depth - 2));
  harness.ram(node, 1, false).inject("SA1 row=" + std::to_string(row) + " bit=0", harness.cycle());
  session.start(to_node(node, 1u << 1), start_flags(false, false, true, TMB_BG_SOLID));
  wait_state(session, fail_array, TMB_ARRAY_STOPPED, "stop on fail");
  clear_and_check(session, fail_array, kParallel, "stopped on a fail");

  // STOP in the middle of a long run
  const int long_array = node * 4 + 2;
  session.start(to_node(node, 1u << 2), start_flags(false, false, false, TMB_BG_SOLID));
  harness.step(harness.random_range(300, 1500));
  session.ok(to_node(node, 1u << 2), TMB_OP_STOP);
  wait_state(session, long_array, TMB_ARRAY_STOPPED, "STOP");
  clear_and_check(session, long_array, kTapPort, "stopped by STOP");
  session.finish();
}

// TWO BREAKPOINTS ON ONE READ

namespace {

std::vector<uint32_t> breakpoint(uint32_t index, bool data_compare, int row) {
  std::vector<uint32_t> payload{index | (data_compare ? TMB_BP_DATA_COMPARE : 0u), static_cast<uint32_t>(row),
                                TMB_BP_ROW_MASK};

  // Data 0 under mask 0 matches every read
  if (data_compare) payload.resize(TMB_BP_WORDS_DATA, 0);
  return payload;
}

// The stop cause and point of the slot words against the model's
void check_stop_fields(Session& session, int array, const std::string& name) {
  const std::vector<uint32_t> seen = words_of_slot(session.status(array / 4), array % 4);
  const std::vector<uint32_t> want = session.bridge.array(array).status_words();
  const uint32_t fields0 = (7u << 8) | (0x7Fu << 16);
  const uint32_t fields1 = TMB_BP_ROW_MASK;
  session.harness.check(
      (seen[0] & fields0) == (want[0] & fields0) && (seen[1] & fields1) == (want[1] & fields1),
      name + ": state " + std::to_string(seen[0] & 7u) + ", stop cause " + std::to_string((seen[0] >> 8) & 7u) +
          " at element " + std::to_string((seen[0] >> 16) & 15u) + " op " + std::to_string((seen[0] >> 20) & 7u) +
          " row " + std::to_string(seen[1] & fields1) + ", expected cause " + std::to_string((want[0] >> 8) & 7u) +
          " at element " + std::to_string((want[0] >> 16) & 15u) + " op " + std::to_string((want[0] >> 20) & 7u) +
          " row " + std::to_string(want[1] & fields1));
}

// Breakpoints 0 and 1 on one read of slot 0, at a row from the seed and at the last row
void two_breakpoints(Harness& harness, bool data0, bool data1) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4;
  const int depth = session.slot(0).depth;
  const uint32_t raw = start_flags(false, true, false, TMB_BG_SOLID);

  for (int row : {static_cast<int>(harness.random_range(0, depth - 2)), depth - 1}) {
    const std::string name = "row " + std::to_string(row);
    const bool last = row == depth - 1;

    // Zeros in every row, then one read of each
    session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0})});
    session.start(to_node(node, 1u), raw);
    session.run({array}, 400000);
    session.clear(node, 1u);
    session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kR0})});
    session.ok(to_node(node), TMB_OP_SET_BP, breakpoint(0, data0, row));
    session.ok(to_node(node), TMB_OP_SET_BP, breakpoint(1, data1, row));

    int stops = 0;
    auto on_stop = [&](int stopped) {
      stops++;
      harness.check(bridge.array(stopped).stop_cause == TMB_STOP_BREAKPOINT0,
                    name + ": the model stops with cause " + std::to_string(bridge.array(stopped).stop_cause));
      check_stop_fields(session, stopped, name + ", STOPPED");
      session.ok(to_node(node, 1u), TMB_OP_RESUME);
    };
    session.start(to_node(node, 1u), raw);
    session.run({array}, 400000, on_stop);

    // A stop past the last read leaves the array DONE with the cause kept
    check_stop_fields(session, array, name + ", DONE");
    harness.check(stops == (last ? 0 : 1), name + ": " + std::to_string(stops) + " stops");
    harness.check(bridge.watch(array).exact_stops == stops && bridge.watch(array).timing_stops == 0,
                  name + ": " + std::to_string(bridge.watch(array).exact_stops) + " stops at the model's point and " +
                      std::to_string(bridge.watch(array).timing_stops) + " stops elsewhere");
    session.ok(to_node(node), TMB_OP_CLEAR_BP, {3});
    session.clear(node, 1u);
  }
  session.finish();
}

}  // namespace

TMB_TEST(bp_pair_data_address, 8000000) { two_breakpoints(harness, true, false); }

TMB_TEST(bp_pair_address_data, 8000000) { two_breakpoints(harness, false, true); }

TMB_TEST(bp_pair_address_address, 8000000) { two_breakpoints(harness, false, false); }
