#include <algorithm>
#include <map>

#include "top_session.h"

using namespace tmb;

namespace {

void inject(Harness& harness, int node, int slot, bool spare, const std::string& fault) {
  harness.ram(node, slot, spare).inject(fault, harness.cycle());
}

std::string cell(int row, int bit) { return "row=" + std::to_string(row) + " bit=" + std::to_string(bit); }

uint32_t field(uint32_t word, int low, int bits) { return (word >> low) & ((1u << bits) - 1); }

// Operation positions of an algorithm whose march elements all run up
struct Positions {
  std::vector<uint32_t> elements;
  int depth = 0;

  uint64_t total() const {
    uint64_t count = 0;
    for (uint32_t word : elements) {
      if (!(word & TMB_ELEMENT_PAUSE)) count += static_cast<uint64_t>(depth) * (field(word, TMB_ELEMENT_LAST_OP_SHIFT, 3) + 1);
    }
    return count;
  }

  uint64_t of(int element, int op, int row) const {
    uint64_t position = 0;
    for (int index = 0; index < element && index < static_cast<int>(elements.size()); index++) {
      const uint32_t word = elements[index];
      if (!(word & TMB_ELEMENT_PAUSE)) position += static_cast<uint64_t>(depth) * (field(word, TMB_ELEMENT_LAST_OP_SHIFT, 3) + 1);
    }
    if (element >= static_cast<int>(elements.size()) || (elements[element] & TMB_ELEMENT_PAUSE)) return position;
    return position + static_cast<uint64_t>(row) * (field(elements[element], TMB_ELEMENT_LAST_OP_SHIFT, 3) + 1) + op;
  }
};

// What one STOP arrival did to each masked array
struct Arrival {
  uint64_t delay = 0;   // clocks between queuing the START and queuing the STOP
  int64_t offset = 0;   // clocks from the START's last word to the STOP's last word, as driven
  bool acted = false;
  std::map<int, uint32_t> state;  // once the STOP's effect has settled
  std::map<int, uint32_t> cause;
  std::map<int, uint64_t> point;
  std::map<int, uint32_t> final_cause;  // at DONE
};

// STOP ARRIVAL AGAINST THE END OF A RUN
class StopSweep {
 public:
  StopSweep(Session& session_in, int node_in, uint32_t slots_in, const std::vector<uint32_t>& elements_in,
            uint32_t flags_in)
      : session(session_in), harness(session_in.harness), bridge(session_in.bridge), node(node_in), slots(slots_in),
        elements(elements_in), flags(flags_in) {}

  Session& session;
  Harness& harness;
  ModelBridge& bridge;
  int node;
  uint32_t slots;
  std::vector<uint32_t> elements;
  uint32_t flags;

  std::vector<int> arrays() const {
    std::vector<int> list;
    for (int slot = 0; slot < 4; slot++) {
      if (slots & (1u << slot)) list.push_back(node * 4 + slot);
    }
    return list;
  }

  Positions positions(int array) const { return Positions{elements, session.slot(array % 4).depth}; }

  // Cycle at which the latest packet's last word entered the parallel port
  uint64_t last_word() {
    harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 2000),
                    "a request never entered the parallel port");
    return bridge.last_word_cycle();
  }

  // Polls until no masked array is waiting, running or stopping
  std::vector<uint32_t> settle_states(const std::string& what) {
    for (int poll = 0;; poll++) {
      harness.require(poll < 400, what + ": the arrays never settled");
      const std::vector<uint32_t> words = session.status(node);
      bool moving = false;
      for (int array : arrays()) {
        const uint32_t state = Session::state_of(words, array % 4);
        moving = moving || (state != TMB_ARRAY_STOPPED && state != TMB_ARRAY_DONE);
      }
      if (!moving) return words;
      harness.step(20);
    }
  }

  // One run with the STOP queued `delay` clocks after the START, or after the run is seen DONE
  Arrival probe(uint64_t delay, bool after_done = false) {
    Arrival arrival;
    arrival.delay = delay;
    session.clear(node, slots);
    for (int array : arrays()) session.host[array] = HostStream{};

    // Even cycle, so the two-clock grant sees every START alike
    if (harness.cycle() % 2) harness.step(1);
    const Packet start = bridge.request(to_node(node, slots), TMB_OP_START, {flags, 0});
    bridge.send(start);
    const uint64_t start_word = last_word();
    if (after_done) {
      bridge.wait(start);
      settle_states("run before a late STOP");
    } else {
      harness.step(delay);
    }
    const Packet stop = bridge.request(to_node(node, slots), TMB_OP_STOP);
    bridge.send(stop);
    arrival.offset = static_cast<int64_t>(last_word()) - static_cast<int64_t>(start_word);
    if (!after_done) bridge.wait(start);
    const Packet answer = bridge.wait(stop);
    arrival.acted = answer.status() == TMB_ST_OK;
    const uint32_t want_flags = arrival.acted ? slots : slots << 4;
    harness.check(answer.payload.size() == 2 && answer.payload[0] == want_flags,
                  "STOP at offset " + std::to_string(arrival.offset) + ": flags " + describe_words(answer.payload));

    const std::vector<uint32_t> words = settle_states("STOP at offset " + std::to_string(arrival.offset));
    for (int array : arrays()) {
      const int slot = array % 4;
      const uint32_t word0 = Session::slot_word(words, slot, 0);
      arrival.state[array] = field(word0, 0, 3);
      arrival.cause[array] = field(word0, 8, 3);
      arrival.point[array] = positions(array).of(static_cast<int>(field(word0, 16, 4)), static_cast<int>(field(word0, 20, 3)),
                                                 static_cast<int>(field(Session::slot_word(words, slot, 1), 0, 12)));
    }

    // Resume to the end; the stream must be the uninterrupted run's
    auto resume = [&](int array) { session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_RESUME); };
    session.run(arrays(), 400000, resume, 50);
    const std::vector<uint32_t> done = session.status(node);
    for (int array : arrays()) {
      session.check_stream(array);
      arrival.final_cause[array] = field(Session::slot_word(done, array % 4, 0), 8, 3);
    }
    return arrival;
  }

  // First delay at which the STOP is refused, between a delay that acts and one that does not
  uint64_t boundary(uint64_t acting, uint64_t refused) {
    while (refused - acting > 1) {
      const uint64_t middle = (acting + refused) / 2;
      if (probe(middle).acted) {
        acting = middle;
      } else {
        refused = middle;
      }
    }
    return refused;
  }

  // Probes every delay of a window around the boundary and checks the rule of the end of a run for
  // the array `deciding`, whose last operation decides the answer
  std::vector<Arrival> sweep(uint64_t first, uint64_t last, int deciding, uint32_t refused_cause) {
    std::vector<Arrival> list;
    for (uint64_t delay = first; delay <= last; delay++) list.push_back(probe(delay));
    const uint64_t final_position = positions(deciding).total() - 1;
    const std::string name = "array " + std::to_string(deciding);

    bool seen_refusal = false;
    bool seen_action = false;
    for (size_t index = 0; index < list.size(); index++) {
      const Arrival& arrival = list[index];
      const std::string where = name + ", STOP at offset " + std::to_string(arrival.offset);
      if (arrival.acted) {
        harness.check(!seen_refusal, where + " acted after an earlier arrival was refused");
        for (int array : arrays()) {
          harness.check(arrival.state.at(array) == TMB_ARRAY_STOPPED && arrival.cause.at(array) == TMB_STOP_COMMAND,
                        where + ": array " + std::to_string(array) + " in state " + std::to_string(arrival.state.at(array)) +
                            " with cause " + std::to_string(arrival.cause.at(array)) + ", expected STOPPED by the command");
          harness.check(arrival.point.at(array) <= positions(array).total() - 1,
                        where + ": stop point " + std::to_string(arrival.point.at(array)) + " past the last operation");
        }
        seen_action = true;
      } else {
        seen_refusal = true;
        for (int array : arrays()) {
          harness.check(arrival.cause.at(array) == refused_cause && arrival.final_cause.at(array) == refused_cause,
                        where + " was refused, yet array " + std::to_string(array) + " reports cause " +
                            std::to_string(arrival.cause.at(array)) + ", then " + std::to_string(arrival.final_cause.at(array)) +
                            " at DONE, expected " + std::to_string(refused_cause));
        }
      }

      // One operation issues per clock, so a STOP one clock later stops one operation later
      if (index > 0 && arrival.acted && list[index - 1].acted && arrival.offset == list[index - 1].offset + 1 &&
          list[index - 1].point.at(deciding) > 0) {
        harness.check(arrival.point.at(deciding) == list[index - 1].point.at(deciding) + 1,
                      where + " stopped at " + std::to_string(arrival.point.at(deciding)) + ", one clock earlier at " +
                          std::to_string(list[index - 1].point.at(deciding)));
      }

      // The latest STOP that acts is decoded just before the last operation issues
      if (index > 0 && !arrival.acted && list[index - 1].acted) {
        harness.check(arrival.offset == list[index - 1].offset + 1,
                      where + " is the first refusal, but the arrival before it was " +
                          std::to_string(list[index - 1].offset));
        harness.check(list[index - 1].point.at(deciding) == final_position,
                      name + ": the last STOP that acted (offset " + std::to_string(list[index - 1].offset) +
                          ") stopped at operation " + std::to_string(list[index - 1].point.at(deciding)) +
                          ", expected the last operation " + std::to_string(final_position));
      }
    }
    harness.check(seen_action && seen_refusal, name + ": the window of offsets " + std::to_string(list.front().offset) +
                                                   " to " + std::to_string(list.back().offset) +
                                                   " does not hold both answers");
    return list;
  }
};

// One multicast STOP meeting three nodes at the ends of their runs, defined with the multicast steps
void multicast_stop_at_end(Session& session);

std::vector<int> arrays_of(int node, uint32_t slots) {
  std::vector<int> list;
  for (int slot = 0; slot < 4; slot++) {
    if (slots & (1u << slot)) list.push_back(node * 4 + slot);
  }
  return list;
}

}  // namespace

// STOP SWEPT ACROSS THE LAST OPERATIONS OF A RUN

TMB_TEST(stop_at_end_sweep, 12000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  const int node = session.nodes() - 1;
  const int depth0 = session.slot(0).depth;
  const std::vector<uint32_t> plain{march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})};
  const uint32_t production = start_flags(false, false, false, TMB_BG_SOLID);
  inject(harness, node, 0, false, "SA1 " + cell(5, 2));
  inject(harness, node, 0, false, "SA1 " + cell(depth0 / 2, 7));

  // Plain run: before the first operation, across the last ones, and after DONE
  session.configure(to_node(node), plain);
  StopSweep sweep(session, node, 1u << 0, plain, production);
  const Arrival early = sweep.probe(0);
  harness.check(early.acted && early.state.at(node * 4) == TMB_ARRAY_STOPPED && early.cause.at(node * 4) == TMB_STOP_COMMAND,
                "STOP at offset " + std::to_string(early.offset) + ", right behind the START: acted " +
                    std::to_string(early.acted) + ", state " + std::to_string(early.state.at(node * 4)) + ", cause " +
                    std::to_string(early.cause.at(node * 4)));
  uint64_t late = 64;
  while (sweep.probe(late).acted) {
    harness.require(late < 20000, "no STOP refused within 20,000 clocks of the START");
    late *= 2;
  }
  const uint64_t edge = sweep.boundary(0, late);
  harness.note("plain run: the first STOP refused is queued " + std::to_string(edge) + " clocks after the START");
  sweep.sweep(edge > 6 ? edge - 6 : 0, edge + 3, node * 4, TMB_STOP_NONE);
  const Arrival after = sweep.probe(0, true);
  harness.check(!after.acted && after.final_cause.at(node * 4) == TMB_STOP_NONE,
                "STOP after DONE: acted " + std::to_string(after.acted) + ", cause " +
                    std::to_string(after.final_cause.at(node * 4)));

  // A trailing pause does not count: a STOP that meets it is refused and the pause runs out
  std::vector<uint32_t> paused = plain;
  paused.push_back(pause_element(600));
  session.configure(to_node(node), paused);
  StopSweep pause_sweep(session, node, 1u << 0, paused, production);
  pause_sweep.sweep(edge > 3 ? edge - 3 : 0, edge + 2, node * 4, TMB_STOP_NONE);
  session.clear(node, 1u << 0);
  session.start(to_node(node, 1u << 0), production);
  harness.step(edge + 150);
  Packet response = session.command(to_node(node, 1u << 0), TMB_OP_STOP);
  harness.check(response.status() == TMB_ST_STATE_ERROR, "STOP in the trailing pause: " + response.describe());
  const uint32_t in_pause = Session::state_of(session.status(node), 0);
  harness.check(in_pause == TMB_ARRAY_RUNNING,
                "the array is in state " + std::to_string(in_pause) + " right after a STOP met its trailing pause");
  session.run({node * 4}, 200000);

  // Pauses alone: STOP is refused while waiting, while pausing and when done
  session.configure(to_node(node), {pause_element(3000)});
  session.clear(node, 1u << 0);
  session.host[node * 4] = HostStream{};
  bridge.send(bridge.request(to_node(node, 1u << 0), TMB_OP_START, {production, 0}));
  response = session.command(to_node(node, 1u << 0), TMB_OP_STOP);
  harness.check(response.status() == TMB_ST_STATE_ERROR, "STOP of a pause-only run at its start: " + response.describe());
  harness.step(1000);
  response = session.command(to_node(node, 1u << 0), TMB_OP_STOP);
  harness.check(response.status() == TMB_ST_STATE_ERROR, "STOP of a pause-only run in its pause: " + response.describe());
  session.run({node * 4}, 200000);
  response = session.command(to_node(node, 1u << 0), TMB_OP_STOP);
  harness.check(response.status() == TMB_ST_STATE_ERROR, "STOP of a finished pause-only run: " + response.describe());

  // Two slots of different lengths: once the short one has issued its last operation the STOP is
  // refused for both, and the long one runs on without a stop
  session.configure(to_node(node), plain);
  StopSweep pair(session, node, (1u << 0) | (1u << 3), plain, production);
  const uint64_t pair_edge = pair.boundary(0, late);
  const std::vector<Arrival> pair_list = pair.sweep(pair_edge > 3 ? pair_edge - 3 : 0, pair_edge + 2, node * 4, TMB_STOP_NONE);
  for (const Arrival& arrival : pair_list) {
    if (arrival.acted) continue;
    harness.check(arrival.state.at(node * 4 + 3) == TMB_ARRAY_DONE,
                  "a refused STOP of both slots left slot 3 in state " + std::to_string(arrival.state.at(node * 4 + 3)));
  }

  // A fail on the last read with stop on fail, on an array of another node with no other fault: its
  // stop lies past the end and keeps cause 1. The grant path differs by node, so the boundary is
  // searched again.
  const int other = (node + 1) % session.nodes();
  inject(harness, other, 0, false, "SA1 " + cell(depth0 - 1, 4));
  session.configure(to_node(other), plain);
  const uint32_t stop_on_fail = start_flags(false, false, true, TMB_BG_SOLID);
  StopSweep fail_sweep(session, other, 1u << 0, plain, stop_on_fail);
  const uint64_t fail_edge = fail_sweep.boundary(0, late);
  const std::vector<Arrival> fail_list =
      fail_sweep.sweep(fail_edge > 3 ? fail_edge - 3 : 0, fail_edge + 2, other * 4, TMB_STOP_FAIL);
  for (const Arrival& arrival : fail_list) {
    harness.check(arrival.final_cause.at(other * 4) == TMB_STOP_FAIL,
                  "STOP at offset " + std::to_string(arrival.offset) + " with a fail on the last read: cause " +
                      std::to_string(arrival.final_cause.at(other * 4)) + " at DONE, expected the fail");
  }

  // Snapshots across the end of the failing run. STOP and READ_STATUS are packets of one length on
  // one path, so a delay that puts the READ_STATUS in the first clock showing DONE puts a STOP there too.
  const int array = other * 4;
  struct Snapshot {
    bool acted = false;
    uint32_t state = 0;
  };
  int snapshots = 0;
  int done_snapshots = 0;
  auto snapshot = [&](int64_t stop_delay, uint64_t status_delay) {
    Snapshot result;
    session.clear(other, 1u << 0);
    session.host[array] = HostStream{};
    if (harness.cycle() % 2) harness.step(1);
    const Packet start = bridge.request(to_node(other, 1u << 0), TMB_OP_START, {stop_on_fail, 0});
    bridge.send(start);
    harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 2000), "the START never went in");
    const bool stop_first = stop_delay >= 0 && static_cast<uint64_t>(stop_delay) <= status_delay;
    uint64_t elapsed = 0;
    auto send_at = [&](uint64_t delay, uint32_t route, uint32_t opcode) {
      if (delay > elapsed) harness.step(delay - elapsed);
      elapsed = std::max(elapsed, delay);
      const Packet packet = bridge.request(route, opcode);
      bridge.send(packet);
      return packet;
    };
    Packet stop;
    if (stop_first) stop = send_at(static_cast<uint64_t>(stop_delay), to_node(other, 1u << 0), TMB_OP_STOP);
    const Packet status = send_at(status_delay, to_node(other), TMB_OP_READ_STATUS);
    if (stop_delay >= 0 && !stop_first) stop = send_at(static_cast<uint64_t>(stop_delay), to_node(other, 1u << 0), TMB_OP_STOP);
    bridge.wait(start);
    const Packet answer = bridge.wait(status);
    if (stop_delay >= 0) result.acted = bridge.wait(stop).status() == TMB_ST_OK;
    harness.require(answer.status() == TMB_ST_OK && answer.payload.size() == 21, "READ_STATUS: " + answer.describe());

    // DONE only with the final read's fail at point zero, STOPPED only by a STOP that acted, and no
    // cause while the run goes on
    const uint32_t word0 = Session::slot_word(answer.payload, 0, 0);
    const uint32_t word1 = Session::slot_word(answer.payload, 0, 1);
    result.state = field(word0, 0, 3);
    const uint32_t cause = field(word0, 8, 3);
    const std::string where = "array " + std::to_string(array) + ", READ_STATUS " + std::to_string(status_delay) +
                              " clocks after the START" +
                              (stop_delay >= 0 ? ", STOP " + std::to_string(stop_delay) + " (" +
                                                     (result.acted ? "acted" : "refused") + ")"
                                               : std::string(", no STOP"));
    snapshots++;
    switch (result.state) {
      case TMB_ARRAY_DONE:
        done_snapshots++;
        harness.check(!result.acted && cause == TMB_STOP_FAIL && field(word0, 16, 7) == 0 && field(word1, 0, 12) == 0,
                      where + ": DONE with stop cause " + std::to_string(cause) + " at element " +
                          std::to_string(field(word0, 16, 4)) + " op " + std::to_string(field(word0, 20, 3)) + " row " +
                          std::to_string(field(word1, 0, 12)) + ", expected cause 1 (fail) at point 0");
        break;
      case TMB_ARRAY_STOPPED:
        harness.check(result.acted && cause == TMB_STOP_COMMAND,
                      where + ": STOPPED with stop cause " + std::to_string(cause) + ", expected 4 by the STOP");
        break;
      case TMB_ARRAY_STOPPING:
        harness.check(cause == TMB_STOP_NONE, where + ": STOPPING with stop cause " + std::to_string(cause) +
                                                  ", expected none before the first stop of the run");
        break;
      case TMB_ARRAY_RUNNING:
      case TMB_ARRAY_WAITING:
        harness.check(cause == TMB_STOP_NONE, where + ": state " + std::to_string(result.state) +
                                                  " with stop cause " + std::to_string(cause));
        break;
      default: harness.check(false, where + ": state " + std::to_string(result.state)); break;
    }

    // Resume to the end; the stream is the uninterrupted run's and the run ends on the fail
    auto resume = [&](int which) { session.ok(to_node(which / 4, 1u << (which % 4)), TMB_OP_RESUME); };
    session.run({array}, 400000, resume, 50);
    session.check_stream(array);
    const uint32_t final_word = Session::slot_word(session.status(other), 0, 0);
    harness.check(field(final_word, 0, 3) == TMB_ARRAY_DONE && field(final_word, 8, 3) == TMB_STOP_FAIL,
                  where + ": the run ended in state " + std::to_string(field(final_word, 0, 3)) + " with cause " +
                      std::to_string(field(final_word, 8, 3)));
    return result;
  };

  // First READ_STATUS delay that shows DONE, with no STOP
  uint64_t running = 0;
  uint64_t done = fail_edge + 64;
  harness.require(snapshot(-1, running).state != TMB_ARRAY_DONE, "DONE right after the START");
  harness.require(snapshot(-1, done).state == TMB_ARRAY_DONE, "not DONE 64 clocks after the last STOP that acts");
  while (done - running > 1) {
    const uint64_t middle = (running + done) / 2;
    if (snapshot(-1, middle).state == TMB_ARRAY_DONE) {
      done = middle;
    } else {
      running = middle;
    }
  }
  harness.note("array " + std::to_string(array) + ": the first refused STOP is queued " + std::to_string(fail_edge) +
               " clocks after the START, the first READ_STATUS showing DONE " + std::to_string(done));
  harness.check(done > fail_edge, "READ_STATUS shows DONE at delay " + std::to_string(done) +
                                      ", no later than the first refused STOP at " + std::to_string(fail_edge));

  // Every STOP from the last that acts to past the DONE clock, each with READ_STATUS around that clock.
  // A READ_STATUS queued just ahead of the STOP delays it, so acting is not compared with the sweep.
  int acted = 0;
  int refused_done = 0;
  for (uint64_t stop_delay = fail_edge - 2; stop_delay <= done + 2; stop_delay++) {
    for (uint64_t status_delay = done - 3; status_delay <= done + 2; status_delay++) {
      const Snapshot seen = snapshot(static_cast<int64_t>(stop_delay), status_delay);
      acted += seen.acted;
      refused_done += !seen.acted && seen.state == TMB_ARRAY_DONE;
    }
  }
  harness.note(std::to_string(snapshots) + " snapshots around the end of the failing run, " +
               std::to_string(done_snapshots) + " of them DONE, " + std::to_string(acted) + " with a STOP that acted");
  harness.check(acted > 0 && refused_done > 0, "no snapshot with a STOP that acted, or none DONE after a refused STOP");

  multicast_stop_at_end(session);
  session.finish();
}

// READ_STATUS SWEPT ACROSS A FAILING FINAL READ WITH STOP ON FAIL

// The final read fails with stop on fail set, so the stop its compare requests lies past the last
// operation and the array ends DONE with cause fail and a stop point of zero. State and cause change
// together, so no snapshot may show DONE without the cause. One READ_STATUS per run is decoded one
// clock later than in the run before, across the clocks in which the run ends.
TMB_TEST(final_read_fail_status, 12000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  const std::vector<uint32_t> plain{march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})};

  // Every slot, in both views and both modes, on different nodes
  struct Variant {
    int node;
    int slot;
    uint32_t flags;
  };
  const int last = session.nodes() - 1;
  const Variant variants[] = {{last, 0, start_flags(false, false, true, TMB_BG_SOLID)},
                              {0, 2, start_flags(true, true, true, TMB_BG_SOLID)},
                              {1, 1, start_flags(true, false, true, TMB_BG_SOLID)},
                              {2, 3, start_flags(false, true, true, TMB_BG_SOLID)}};
  int probes = 0;
  int done_seen = 0;
  for (const Variant& variant : variants) {
    const int array = variant.node * 4 + variant.slot;
    const int depth = session.slot(variant.slot).depth;
    const int bit = static_cast<int>(harness.random_range(0, session.slot(variant.slot).width - 1));
    inject(harness, variant.node, variant.slot, false, "SA1 " + cell(depth - 1, bit));
    session.configure(to_node(variant.node), plain);
    const std::string name = "array " + std::to_string(array);

    // State and stop fields of the slot in one READ_STATUS decoded `delay` clocks after the START
    auto probe = [&](uint64_t delay) {
      session.clear(variant.node, 1u << variant.slot);
      session.host[array] = HostStream{};
      if (harness.cycle() % 2) harness.step(1);
      const Packet start = bridge.request(to_node(variant.node, 1u << variant.slot), TMB_OP_START, {variant.flags, 0});
      bridge.send(start);
      harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 2000), "the START never went in");
      harness.step(delay);
      const Packet status = bridge.request(to_node(variant.node), TMB_OP_READ_STATUS);
      bridge.send(status);
      bridge.wait(start);
      const Packet answer = bridge.wait(status);
      harness.require(answer.status() == TMB_ST_OK && answer.payload.size() == 21, "READ_STATUS: " + answer.describe());
      const uint32_t word0 = Session::slot_word(answer.payload, variant.slot, 0);
      const uint32_t word1 = Session::slot_word(answer.payload, variant.slot, 1);
      const uint32_t state = field(word0, 0, 3);
      const uint32_t cause = field(word0, 8, 3);
      const std::string where = name + ", READ_STATUS " + std::to_string(delay) + " clocks after the START";
      probes++;
      if (state == TMB_ARRAY_DONE) {
        done_seen++;
        harness.check(cause == TMB_STOP_FAIL && field(word0, 16, 7) == 0 && field(word1, 0, 12) == 0,
                      where + ": DONE with stop cause " + std::to_string(cause) + " at element " +
                          std::to_string(field(word0, 16, 4)) + " op " + std::to_string(field(word0, 20, 3)) + " row " +
                          std::to_string(field(word1, 0, 12)) + ", expected cause 1 (fail) at point 0");
      } else {
        harness.check(state == TMB_ARRAY_RUNNING || state == TMB_ARRAY_STOPPING || state == TMB_ARRAY_WAITING,
                      where + ": state " + std::to_string(state));
        harness.check(state == TMB_ARRAY_STOPPING || cause == TMB_STOP_NONE,
                      where + ": state " + std::to_string(state) + " with stop cause " + std::to_string(cause));
      }

      // The run ends DONE on its own, with the whole fail stream
      session.run({array}, 400000);
      session.check_stream(array);
      const uint32_t final_word = Session::slot_word(session.status(variant.node), variant.slot, 0);
      harness.check(field(final_word, 0, 3) == TMB_ARRAY_DONE && field(final_word, 8, 3) == TMB_STOP_FAIL,
                    where + ": the run ended in state " + std::to_string(field(final_word, 0, 3)) + " with cause " +
                        std::to_string(field(final_word, 8, 3)));
      return state == TMB_ARRAY_DONE;
    };

    // First clock that shows DONE, then every clock around it
    uint64_t running = 0;
    uint64_t done = 2 * static_cast<uint64_t>(depth) + 200;
    harness.require(!probe(running), name + ": DONE right after the START");
    harness.require(probe(done), name + ": not DONE " + std::to_string(done) + " clocks after the START");
    while (done - running > 1) {
      const uint64_t middle = (running + done) / 2;
      if (probe(middle)) {
        done = middle;
      } else {
        running = middle;
      }
    }
    harness.note(name + ": READ_STATUS first shows DONE when queued " + std::to_string(done) + " clocks after the START");
    for (uint64_t delay = done > 8 ? done - 8 : 0; delay <= done + 4; delay++) probe(delay);
  }
  harness.note(std::to_string(probes) + " snapshots, " + std::to_string(done_seen) + " of them DONE");
  session.finish();
}

// MULTICAST STOP AT THE END OF SEVERAL RUNS

namespace {

// W0, a pause, R0 and an optional trailing pause
std::vector<uint32_t> paused_run(uint32_t pause, uint32_t trailing) {
  std::vector<uint32_t> list{march_element(TMB_ORDER_UP, {kW0}), pause_element(pause), march_element(TMB_ORDER_UP, {kR0})};
  if (trailing) list.push_back(pause_element(trailing));
  return list;
}

// What one multicast STOP did at every node of its mask
struct MulticastArrival {
  uint64_t delay = 0;
  int64_t offset = 0;
  uint32_t refused = 0;                // error bitmap of the merged answer
  std::map<int, uint32_t> state;       // per node, once the STOP's effect has settled
  std::map<int, uint32_t> cause;
  std::map<int, uint64_t> point;
  std::map<int, uint32_t> final_cause;
  std::map<int, std::map<int, uint32_t>> others;  // state of every other slot per node, once settled
  std::vector<uint32_t> answer;                   // payload of the merged answer
};

class MulticastStop {
 public:
  // `slot` decides each node's answer; `slots`, when given, are every slot the commands name
  MulticastStop(Session& session_in, uint32_t nodes_in, int slot_in, uint32_t flags_in, uint32_t slots_in = 0)
      : session(session_in), harness(session_in.harness), bridge(session_in.bridge), nodes(nodes_in), slot(slot_in),
        slots(slots_in ? slots_in : 1u << slot_in), flags(flags_in) {}

  Session& session;
  Harness& harness;
  ModelBridge& bridge;
  uint32_t nodes;
  int slot;
  uint32_t slots;
  uint32_t flags;
  std::map<int, std::vector<uint32_t>> elements;  // algorithm of every node

  std::vector<int> node_list() const {
    std::vector<int> list;
    for (int node = 0; node < session.nodes(); node++) {
      if (nodes & (1u << node)) list.push_back(node);
    }
    return list;
  }
  std::vector<int> arrays() const {
    std::vector<int> list;
    for (int node : node_list()) {
      for (int index = 0; index < 4; index++) {
        if (slots & (1u << index)) list.push_back(node * 4 + index);
      }
    }
    return list;
  }
  Positions positions(int node) const { return Positions{elements.at(node), session.slot(slot).depth}; }

  void configure(int node, const std::vector<uint32_t>& algorithm_elements) {
    elements[node] = algorithm_elements;
    session.configure(to_node(node), algorithm_elements);
  }

  uint64_t last_word() {
    harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 2000),
                    "a request never entered the parallel port");
    return bridge.last_word_cycle();
  }

  // One run of every node with the STOP queued `delay` clocks after the START's last word. A
  // prediction, when given, is the set of nodes whose last operation has issued by the STOP's decode.
  MulticastArrival probe(uint64_t delay, const uint32_t* prediction = nullptr) {
    MulticastArrival arrival;
    arrival.delay = delay;
    session.ok(to_nodes(nodes, slots), TMB_OP_CLEAR_STATUS);
    for (int array : arrays()) session.host[array] = HostStream{};

    if (harness.cycle() % 2) harness.step(1);
    const Packet start = bridge.request(to_nodes(nodes, slots), TMB_OP_START, {flags, 0});
    bridge.send(start);
    const uint64_t start_word = last_word();
    harness.step(delay);
    if (prediction) {
      for (int node : node_list()) {
        bridge.model().nodes[node]->next_stop_last_issued = (*prediction >> node) & 1u ? 1u << slot : 0u;
      }
    }
    const Packet stop = bridge.request(to_nodes(nodes, slots), TMB_OP_STOP);
    bridge.send(stop);
    arrival.offset = static_cast<int64_t>(last_word()) - static_cast<int64_t>(start_word);
    const Packet started = bridge.wait(start);
    harness.check(started.status() == TMB_ST_OK, "multicast START: " + started.describe());
    const Packet answer = bridge.wait(stop);
    harness.require(answer.payload.size() == 3, "multicast STOP answer: " + answer.describe());
    harness.check((answer.payload[0] & 0xFFFFu) == nodes,
                  "multicast STOP answered by nodes " + hex_word(answer.payload[0] & 0xFFFFu) + ", sent to " + hex_word(nodes));
    arrival.refused = answer.payload[0] >> 16;
    arrival.answer = answer.payload;

    // Until no array is waiting, running or stopping
    for (int poll = 0;; poll++) {
      harness.require(poll < 400, "STOP at offset " + std::to_string(arrival.offset) + ": the arrays never settled");
      bool moving = false;
      for (int node : node_list()) {
        const std::vector<uint32_t> words = session.status(node);
        const uint32_t word0 = Session::slot_word(words, slot, 0);
        arrival.state[node] = field(word0, 0, 3);
        arrival.cause[node] = field(word0, 8, 3);
        arrival.point[node] = positions(node).of(static_cast<int>(field(word0, 16, 4)), static_cast<int>(field(word0, 20, 3)),
                                                 static_cast<int>(field(Session::slot_word(words, slot, 1), 0, 12)));
        moving = moving || (arrival.state[node] != TMB_ARRAY_STOPPED && arrival.state[node] != TMB_ARRAY_DONE);
        for (int index = 0; index < 4; index++) {
          if (index == slot || !(slots & (1u << index))) continue;
          const uint32_t state = Session::state_of(words, index);
          arrival.others[node][index] = state;
          moving = moving || (state != TMB_ARRAY_STOPPED && state != TMB_ARRAY_DONE);
        }
      }
      if (!moving) break;
      harness.step(20);
    }

    // Every stopped array resumes to the end, and the stream is the uninterrupted run's
    auto resume = [&](int array) { session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_RESUME); };
    session.run(arrays(), 400000, resume, 50);
    for (int array : arrays()) session.check_stream(array);
    for (int node : node_list()) {
      arrival.final_cause[node] = field(Session::slot_word(session.status(node), slot, 0), 8, 3);
    }
    return arrival;
  }

  // Each node's first refused delay with every node running W0, a pause of `base` clocks and R0,
  // searched with multicast STOPs, which each node answers for itself
  std::map<int, uint64_t> calibrate(uint32_t base, std::map<uint64_t, MulticastArrival>& probes) {
    for (int node : node_list()) configure(node, paused_run(base, 0));
    auto probe = [&](uint64_t delay) -> const MulticastArrival& {
      if (!probes.count(delay)) probes.emplace(delay, this->probe(delay));
      return probes.at(delay);
    };
    uint64_t high = 64;
    while (probe(high).refused != nodes) {
      harness.require(high < 40000, "no multicast STOP refused by every node within 40,000 clocks");
      high *= 2;
    }
    std::map<int, uint64_t> acting;
    std::map<int, uint64_t> edge;
    for (int node : node_list()) {
      acting[node] = 0;
      edge[node] = high;
    }
    harness.require((probe(0).refused & nodes) == 0, "a multicast STOP right behind the START was refused by nodes " +
                                                         hex_word(probe(0).refused));
    while (true) {
      int widest = -1;
      for (int node : node_list()) {
        for (const auto& [delay, arrival] : probes) {
          if ((arrival.refused >> node) & 1u) {
            edge[node] = std::min(edge[node], delay);
          } else {
            acting[node] = std::max(acting[node], delay);
          }
        }
        harness.require(acting[node] < edge[node], "node " + std::to_string(node) + " acted on a STOP after refusing an earlier one");
        if (edge[node] - acting[node] > 1 && (widest < 0 || edge[node] - acting[node] > edge[widest] - acting[widest])) {
          widest = node;
        }
      }
      if (widest < 0) break;
      probe((acting[widest] + edge[widest]) / 2);
    }
    return edge;
  }

  // The rule at the end of a run for one node: refused exactly when its last operation had issued,
  // with no effect on the run; acted otherwise, stopping at the operation the decode clock reached
  void check_node(const MulticastArrival& arrival, int node, bool want_refused, int64_t clocks_past) {
    const std::string where = "node " + std::to_string(node) + ", STOP " + std::to_string(arrival.delay) +
                              " clocks after the START (offset " + std::to_string(arrival.offset) + ")";
    const bool refused = (arrival.refused >> node) & 1u;
    harness.check(refused == want_refused, where + ": " + (refused ? "refused" : "acted") + ", expected " +
                                               (want_refused ? "refused" : "acted") + " with the last operation " +
                                               std::to_string(clocks_past) + " clocks from the decode");
    const uint64_t last = positions(node).total() - 1;
    if (want_refused) {
      harness.check(arrival.state.at(node) == TMB_ARRAY_DONE && arrival.cause.at(node) == TMB_STOP_NONE &&
                        arrival.final_cause.at(node) == TMB_STOP_NONE,
                    where + ": refused, yet state " + std::to_string(arrival.state.at(node)) + " cause " +
                        std::to_string(arrival.cause.at(node)) + ", then cause " +
                        std::to_string(arrival.final_cause.at(node)) + " at DONE");
      return;
    }
    const uint64_t want_point = static_cast<uint64_t>(static_cast<int64_t>(last) + 1 + clocks_past);
    harness.check(arrival.state.at(node) == TMB_ARRAY_STOPPED && arrival.cause.at(node) == TMB_STOP_COMMAND &&
                      arrival.point.at(node) == want_point && arrival.final_cause.at(node) == TMB_STOP_COMMAND,
                  where + ": state " + std::to_string(arrival.state.at(node)) + " cause " +
                      std::to_string(arrival.cause.at(node)) + " at operation " + std::to_string(arrival.point.at(node)) +
                      ", expected STOPPED by the command at operation " + std::to_string(want_point) + " of " +
                      std::to_string(last + 1) + ", and cause " + std::to_string(arrival.final_cause.at(node)) +
                      " at DONE");
  }
};

// The first node acts and the other two refuse, so the merged answer carries an error bitmap of two
// nodes, both halves of the flag word and a count of one
void multicast_stop_at_end(Session& session) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  const int slot = 3;
  const uint32_t nodes = (1u << (session.nodes() - 1)) | 3u;
  MulticastStop stops(session, nodes, slot, start_flags(false, false, false, TMB_BG_SOLID));
  const uint32_t base = 64;
  std::map<uint64_t, MulticastArrival> probes;
  const std::map<int, uint64_t> edge = stops.calibrate(base, probes);

  // Last operations one clock before, in and two clocks after the STOP's decode clock
  const std::vector<int> list = stops.node_list();
  const int64_t chosen[] = {-1, 0, 2};
  std::map<int, int64_t> past;
  for (size_t index = 0; index < list.size(); index++) past[list[index]] = chosen[index];
  int64_t delay = 0;
  for (int node : list) delay = std::max(delay, static_cast<int64_t>(edge.at(node)) - base + past[node] + 1);
  uint32_t prediction = 0;
  for (int node : list) {
    const int64_t pause = static_cast<int64_t>(base) + delay - static_cast<int64_t>(edge.at(node)) - past[node];
    harness.require(pause >= 1 && pause < (1 << 24), "pause out of range");
    stops.configure(node, paused_run(static_cast<uint32_t>(pause), 0));
    if (past[node] >= 0) prediction |= 1u << node;
  }
  bridge.stop_predicted = true;
  const MulticastArrival arrival = stops.probe(static_cast<uint64_t>(delay), &prediction);
  bridge.stop_predicted = false;

  // The merged answer by the rule for merged responses, and each node's own outcome
  const uint32_t slots = 1u << slot;
  const uint32_t acted = nodes & ~prediction;
  const uint32_t want_flags = (acted ? slots : 0u) | (prediction ? slots << 4 : 0u);
  const uint32_t want_count = static_cast<uint32_t>(__builtin_popcount(acted));
  harness.check(arrival.answer.size() == 3 && arrival.answer[0] == ((prediction << 16) | nodes) &&
                    arrival.answer[1] == want_flags && arrival.answer[2] == want_count,
                "multicast STOP " + std::to_string(delay) + " clocks after the START: merged answer " +
                    describe_words(arrival.answer) + ", expected " + hex_word((prediction << 16) | nodes) + " " +
                    hex_word(want_flags) + " " + hex_word(want_count));
  for (int node : list) stops.check_node(arrival, node, past[node] >= 0, past[node]);
  harness.note("multicast STOP to nodes " + hex_word(nodes) + ": merged answer " + describe_words(arrival.answer));
}

}  // namespace

TMB_TEST(stop_multicast_end, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  const bool directed = harness.options().seed == 1;

  // Nodes and slot: every node on a short slot, or a random set of up to eight on a random slot whose
  // weights fit the reset budget together
  uint32_t nodes = session.all_nodes();
  int slot = 3;
  if (session.nodes() > 8) nodes = 0xD2A5u;
  if (!directed) {
    const int slots[] = {0, 1, 3};
    slot = slots[harness.random_range(0, 2)];
    do {
      nodes = static_cast<uint32_t>(harness.random()()) & session.all_nodes();
    } while (__builtin_popcount(nodes) < 3 || __builtin_popcount(nodes) > 8);
  }
  const int depth = session.slot(slot).depth;
  const uint32_t flags = start_flags(!directed && harness.chance(0.5), !directed && harness.chance(0.5), false,
                                     static_cast<uint32_t>(harness.random_range(0, 3)));
  MulticastStop stops(session, nodes, slot, flags);
  harness.note("nodes " + hex_word(nodes) + ", slot " + std::to_string(slot) + ", START flags " + hex_word(flags));

  // Calibration: every node runs W0, a pause of base clocks, R0
  const uint32_t base = 64;
  std::map<uint64_t, MulticastArrival> probes;
  auto probe = [&](uint64_t delay) -> const MulticastArrival& {
    if (!probes.count(delay)) probes.emplace(delay, stops.probe(delay));
    return probes.at(delay);
  };
  const std::map<int, uint64_t> edge = stops.calibrate(base, probes);

  // The latest STOP that acts stops at the last operation, and the first refused one leaves the run
  // alone
  std::string edges = "first refused delay per node:";
  for (int node : stops.node_list()) {
    edges += " " + std::to_string(node) + ":" + std::to_string(edge.at(node));
    stops.check_node(probe(edge.at(node) - 1), node, false, -1);
    stops.check_node(probe(edge.at(node)), node, true, 0);
  }
  harness.note(edges);

  // Checked rounds: each node gets a pause that puts its last operation a chosen number of clocks
  // before or after the decode of one multicast STOP. The model predicts every node's answer, the
  // merged response and the states after it.
  bridge.stop_predicted = true;
  const int rounds = directed ? 2 : 3;
  for (int round = 0; round < rounds; round++) {
    std::map<int, int64_t> past;  // clocks from the last operation's issue to the STOP's decode
    const std::vector<int> list = stops.node_list();
    const int64_t directed_past[] = {-1, 0, 1, -2, 5, -depth / 2, depth, -7};
    for (size_t index = 0; index < list.size(); index++) {
      int64_t value = directed_past[(index + static_cast<size_t>(round) * 3) % 8];
      if (!directed) value = static_cast<int64_t>(harness.random_range(0, depth)) - depth / 2;
      if (!directed && index < 2) value = -static_cast<int64_t>(index) ;  // both sides of the edge, every round
      past[list[index]] = value;
    }
    int64_t delay = 0;
    for (int node : list) delay = std::max(delay, static_cast<int64_t>(edge.at(node)) - base + past[node] + 1);
    uint32_t prediction = 0;
    for (int node : list) {
      const int64_t pause = static_cast<int64_t>(base) + delay - static_cast<int64_t>(edge.at(node)) - past[node];
      harness.require(pause >= 1 && pause < (1 << 24), "pause out of range");
      const uint32_t trailing = (round + node) % 3 == 0 ? 300u : 0u;
      stops.configure(node, paused_run(static_cast<uint32_t>(pause), trailing));
      if (past[node] >= 0) prediction |= 1u << node;
    }
    const MulticastArrival arrival = stops.probe(static_cast<uint64_t>(delay), &prediction);
    std::string text = "round " + std::to_string(round) + ", STOP " + std::to_string(delay) + " clocks after the START:";
    for (int node : list) {
      text += " " + std::to_string(node) + (((arrival.refused >> node) & 1u) ? " refused" : " acted") + " (" +
              std::to_string(past[node]) + ")";
      stops.check_node(arrival, node, past[node] >= 0, past[node]);
    }
    harness.note(text);
  }
  bridge.stop_predicted = false;
  session.finish();
}

// MULTICAST STOP OF TWO SLOTS PER NODE AT THE ENDS OF THEIR RUNS

// Every node runs its slot 0 and its longer slot 3 together. A node acts on the STOP only while slot
// 0 still has its last operation to issue, and then stops both, so the merged answer carries the
// responder and error bitmaps, the OR of the nodes' flag words and the sum of their counts.
TMB_TEST(stop_multicast_slots, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  const bool directed = harness.options().seed == 1;
  uint32_t nodes = session.nodes() > 8 ? 0x5A3Cu : session.all_nodes();
  if (!directed) {
    do {
      nodes = static_cast<uint32_t>(harness.random()()) & session.all_nodes();
    } while (__builtin_popcount(nodes) < 3 || __builtin_popcount(nodes) > 8);
  }
  const int slot = 0;
  const uint32_t slots = (1u << 0) | (1u << 3);
  const int depth = session.slot(slot).depth;
  const uint32_t flags = start_flags(!directed && harness.chance(0.5), !directed && harness.chance(0.5), false,
                                     static_cast<uint32_t>(harness.random_range(0, 3)));
  harness.require(session.slot(3).depth > depth, "slot 3 is not longer than slot 0");
  MulticastStop stops(session, nodes, slot, flags, slots);
  harness.note("nodes " + hex_word(nodes) + ", START flags " + hex_word(flags));

  const uint32_t base = 64;
  std::map<uint64_t, MulticastArrival> probes;
  const std::map<int, uint64_t> edge = stops.calibrate(base, probes);

  // Rounds: each node's slot 0 ends a chosen number of clocks before or after the decode of one
  // multicast STOP, and the model predicts each node's answer and the merge of them
  bridge.stop_predicted = true;
  const int rounds = directed ? 3 : 4;
  for (int round = 0; round < rounds; round++) {
    const std::vector<int> list = stops.node_list();
    std::map<int, int64_t> past;
    const int64_t directed_past[] = {-1, 0, 2, -3, 1, -depth / 2, 7, -2};
    for (size_t index = 0; index < list.size(); index++) {
      int64_t value = directed_past[(index + static_cast<size_t>(round) * 3) % 8];
      if (!directed) value = static_cast<int64_t>(harness.random_range(0, depth)) - depth / 2;
      if (round == rounds - 1) value = -1 - static_cast<int64_t>(index);  // every node acts
      past[list[index]] = value;
    }
    int64_t delay = 0;
    for (int node : list) delay = std::max(delay, static_cast<int64_t>(edge.at(node)) - base + past[node] + 1);
    uint32_t prediction = 0;
    for (int node : list) {
      const int64_t pause = static_cast<int64_t>(base) + delay - static_cast<int64_t>(edge.at(node)) - past[node];
      harness.require(pause >= 1 && pause < (1 << 24), "pause out of range");
      stops.configure(node, paused_run(static_cast<uint32_t>(pause), 0));
      if (past[node] >= 0) prediction |= 1u << node;
    }
    const MulticastArrival arrival = stops.probe(static_cast<uint64_t>(delay), &prediction);

    // The merged answer against the nodes' answers the timing gives
    const uint32_t acted = nodes & ~prediction;
    const uint32_t want_flags = (acted ? slots : 0u) | (prediction ? slots << 4 : 0u);
    const uint32_t want_count = static_cast<uint32_t>(__builtin_popcount(slots) * __builtin_popcount(acted));
    const std::string name = "round " + std::to_string(round) + ", STOP " + std::to_string(delay) + " clocks after the START";
    harness.check(arrival.answer.size() == 3 && arrival.answer[0] == ((prediction << 16) | nodes) &&
                      arrival.answer[1] == want_flags && arrival.answer[2] == want_count,
                  name + ": merged answer " + describe_words(arrival.answer) + ", expected " +
                      hex_word((prediction << 16) | nodes) + " " + hex_word(want_flags) + " " + hex_word(want_count));
    std::string text = name + ":";
    for (int node : list) {
      text += " " + std::to_string(node) + (((arrival.refused >> node) & 1u) ? " refused" : " acted") + " (" +
              std::to_string(past[node]) + ")";
      stops.check_node(arrival, node, past[node] >= 0, past[node]);
      const uint32_t other = arrival.others.at(node).at(3);
      const uint32_t want_other = past[node] >= 0 ? TMB_ARRAY_DONE : TMB_ARRAY_STOPPED;
      harness.check(other == want_other, name + ": node " + std::to_string(node) + " slot 3 settled in state " +
                                             std::to_string(other) + ", expected " + std::to_string(want_other));
    }
    harness.note(text);
  }
  bridge.stop_predicted = false;
  session.finish();
}

// STOP DURING A PAUSE AND IN FRONT OF IT

TMB_TEST(stop_in_pause, 12000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  const int node = session.nodes() - 1;
  const int slot = 3;
  const int array = node * 4 + slot;
  const int depth = session.slot(slot).depth;
  const uint32_t pause = harness.options().seed == 1 ? 1200u : static_cast<uint32_t>(harness.random_range(600, 2000));
  const std::vector<uint32_t> elements{march_element(TMB_ORDER_UP, {kW0}), pause_element(pause),
                                       march_element(TMB_ORDER_UP, {kR0})};
  const uint32_t production = start_flags(false, false, false, TMB_BG_SOLID);
  harness.ram(node, slot).inject("SA1 " + cell(depth / 2, 1), harness.cycle());
  session.configure(to_node(node), elements);

  // The first refused STOP marks the last operation, and every operation before it issues one clock
  // earlier per position, with the pause's clocks between the two march elements
  StopSweep sweep(session, node, 1u << slot, elements, production);
  uint64_t late = 256;
  while (sweep.probe(late).acted) {
    harness.require(late < 40000, "no STOP refused within 40,000 clocks of the START");
    late *= 2;
  }
  const uint64_t edge = sweep.boundary(0, late);
  const uint64_t read_start = edge - static_cast<uint64_t>(depth);  // delay at which R0's first operation is the stop point
  harness.note("pause " + std::to_string(pause) + ": the first refused STOP is queued " + std::to_string(edge) +
               " clocks after the START");
  harness.require(read_start > pause + static_cast<uint64_t>(depth), "the run is shorter than its operations and pause");

  auto status_word = [&](int word) { return Session::slot_word(session.status(node), slot, word); };
  auto until_done = [&](uint64_t from) {
    while (Session::state_of(session.status(node), slot) != TMB_ARRAY_DONE) {
      harness.require(harness.cycle() - from < 200000, "the run never ended after RESUME");
      harness.step(16);
    }
    return harness.cycle() - from;
  };

  // A STOP decoded in the middle of the pause, and one decoded in the middle of the write element
  for (int position = 0; position < 2; position++) {
    const bool in_pause = position == 0;
    const uint64_t delay = in_pause ? read_start - pause / 2 : read_start - pause - static_cast<uint64_t>(depth) / 2;
    const std::string name = std::string(in_pause ? "STOP in the pause" : "STOP in front of the pause") + " (" +
                             std::to_string(delay) + " clocks after the START)";
    session.clear(node, 1u << slot);
    if (harness.cycle() % 2) harness.step(1);
    const Packet start = bridge.request(to_node(node, 1u << slot), TMB_OP_START, {production, 0});
    bridge.send(start);
    session.host[array] = HostStream{};
    harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 2000), "the START never went in");
    harness.step(delay);
    const Packet stop = bridge.request(to_node(node, 1u << slot), TMB_OP_STOP);
    bridge.send(stop);
    bridge.wait(start);
    const Packet answer = bridge.wait(stop);
    harness.check(answer.status() == TMB_ST_OK, name + ": " + answer.describe());

    // Taken during the pause, the stop waits for its end; taken before it, the array drains at once
    harness.step(40);
    const uint32_t early = status_word(0);
    harness.check(field(early, 0, 3) == (in_pause ? TMB_ARRAY_STOPPING : TMB_ARRAY_STOPPED),
                  name + ": state " + std::to_string(field(early, 0, 3)) + " 40 clocks after the answer, expected " +
                      (in_pause ? "STOPPING until the pause ends" : "STOPPED"));
    while (Session::state_of(session.status(node), slot) != TMB_ARRAY_STOPPED) {
      harness.require(harness.cycle() < harness.options().max_cycles, name + ": never stopped");
      harness.step(16);
    }
    const uint32_t word0 = status_word(0);
    const uint32_t word1 = status_word(1);
    const uint64_t point = Positions{elements, depth}.of(static_cast<int>(field(word0, 16, 4)),
                                                        static_cast<int>(field(word0, 20, 3)),
                                                        static_cast<int>(field(word1, 0, 12)));
    if (in_pause) {
      harness.check(field(word0, 8, 3) == TMB_STOP_COMMAND && field(word0, 16, 4) == 2 && field(word0, 20, 3) == 0 &&
                        field(word1, 0, 12) == 0,
                    name + ": cause " + std::to_string(field(word0, 8, 3)) + " at element " +
                        std::to_string(field(word0, 16, 4)) + " op " + std::to_string(field(word0, 20, 3)) + " row " +
                        std::to_string(field(word1, 0, 12)) + ", expected the STOP at the first read after the pause");
    } else {
      harness.check(field(word0, 8, 3) == TMB_STOP_COMMAND && field(word0, 16, 4) == 0 && point > 0 &&
                        point < static_cast<uint64_t>(depth),
                    name + ": cause " + std::to_string(field(word0, 8, 3)) + " at operation " + std::to_string(point) +
                        ", expected the STOP inside the write element");
    }

    // After RESUME the pause runs whole only when the stop came in front of it
    const uint64_t resumed = harness.cycle();
    session.ok(to_node(node, 1u << slot), TMB_OP_RESUME);
    const uint64_t rest = until_done(resumed);
    const uint64_t operations = 2 * static_cast<uint64_t>(depth) - point;
    if (in_pause) {
      harness.check(rest < operations + pause / 2,
                    name + ": DONE " + std::to_string(rest) + " clocks after RESUME for " + std::to_string(operations) +
                        " operations, so the pause ran again");
    } else {
      harness.check(rest >= operations + pause, name + ": DONE " + std::to_string(rest) + " clocks after RESUME for " +
                                                    std::to_string(operations) + " operations and a pause of " +
                                                    std::to_string(pause));
    }
    session.run({array}, 200000);
    session.check_stream(array);
  }
  session.finish();
}

// DATA BREAKPOINT ON A ROW THAT A SPARE ROW REPLACES

TMB_TEST(bp_data_remapped_row, 8000000) {
  Session session(harness);
  session.boot();
  const int node = harness.options().seed == 1 ? session.nodes() - 1 : static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int slot = 3;
  const int array = node * 4 + slot;
  const int depth = session.slot(slot).depth;
  const int width = session.slot(slot).width;
  const int row = harness.options().seed == 1 ? depth / 3 : static_cast<int>(harness.random_range(2, depth - 1));
  const int bit = static_cast<int>(harness.random_range(0, width - 1));
  const uint32_t spare = static_cast<uint32_t>(harness.random_range(0, 1));

  // The main row reads with one bit stuck at 1, and a spare row stands in for it
  harness.ram(node, slot).inject("SA1 " + cell(row, bit), harness.cycle());
  const uint32_t repair_word = spare ? TMB_REPAIR_ROW1_VALID | (static_cast<uint32_t>(row) << TMB_REPAIR_ROW1_SHIFT)
                                     : TMB_REPAIR_ROW0_VALID | static_cast<uint32_t>(row);
  session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {repair_word, 0});
  const std::vector<uint32_t> elements{march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0}),
                                       march_element(TMB_ORDER_DOWN, {kW1, kR1})};
  session.configure(to_node(node), elements);
  const Positions positions{elements, depth};

  // Data breakpoint on the row: value and mask over the slot's width
  auto set_bp = [&](uint32_t index, const std::vector<uint32_t>& value) {
    std::vector<uint32_t> payload{index | TMB_BP_DATA_COMPARE | (static_cast<uint32_t>(slot) << TMB_BP_SLOT_SHIFT),
                                  static_cast<uint32_t>(row), 0xFFF};
    payload.insert(payload.end(), value.begin(), value.end());
    for (int word = 0; word < 5; word++) {
      const int bits = std::max(0, std::min(32, width - 32 * word));
      payload.push_back(bits == 32 ? 0xFFFFFFFFu : (1u << bits) - 1u);
    }
    session.ok(to_node(node), TMB_OP_SET_BP, payload);
  };
  std::vector<uint32_t> zeros(5, 0);
  std::vector<uint32_t> faulty(5, 0);
  faulty[bit / 32] = 1u << (bit % 32);

  // The main row's faulty data never matches in the repaired view, since the spare row serves the reads
  for (int round = 0; round < 2; round++) {
    const bool hit = round == 1;
    const uint32_t index = hit ? 1u : 0u;
    set_bp(index, hit ? zeros : faulty);
    session.start(to_node(node, 1u << slot), start_flags(round == 0, false, false, TMB_BG_SOLID));
    bool stopped = false;
    auto on_stop = [&](int which) {
      const std::vector<uint32_t> words = session.status(node);
      const uint32_t word0 = Session::slot_word(words, slot, 0);
      const uint64_t point = positions.of(static_cast<int>(field(word0, 16, 4)), static_cast<int>(field(word0, 20, 3)),
                                          static_cast<int>(field(Session::slot_word(words, slot, 1), 0, 12)));
      const uint64_t read = positions.of(1, 0, row);
      harness.check(hit && !stopped && field(word0, 8, 3) == TMB_STOP_BREAKPOINT0 + index && point > read,
                    "round " + std::to_string(round) + ": stopped with cause " + std::to_string(field(word0, 8, 3)) +
                        " at operation " + std::to_string(point) + ", the read of row " + std::to_string(row) +
                        " is operation " + std::to_string(read) + (hit ? "" : " and the breakpoint should not hit"));
      stopped = true;
      session.ok(to_node(which / 4, 1u << (which % 4)), TMB_OP_RESUME);
    };
    session.run({array}, 400000, on_stop, 100);
    session.check_stream(array);
    harness.check(session.bridge.model_stream(array).empty(), "the model's repaired view fails on the remapped row");
    harness.check(stopped == hit, "round " + std::to_string(round) + ": the data breakpoint on the remapped row " +
                                      (hit ? "never stopped the run" : "stopped the run"));
    session.ok(to_node(node), TMB_OP_CLEAR_BP, {3});
    session.clear(node, 1u << slot);
  }
  session.finish();
}

// READ_STATUS AND READ_COUNTERS AS ONE SNAPSHOT

TMB_TEST(status_snapshot, 30000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.port_out().ready = 1.0;
  const int node = 0;

  // Every failing read of the first read element brings a new row and a new column, so the failing
  // reads, rows and columns of one slot move together while the element passes those rows
  for (int slot = 0; slot < 4; slot++) {
    const int rows = std::min(session.slot(slot).depth, session.slot(slot).width);
    for (int row = 0; row < rows; row++) inject(harness, node, slot, false, "SA1 " + cell(row, row));
  }
  inject(harness, node, 1, true, "SA1 " + cell(0, 3));
  session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});

  // Trains of READ_STATUS through the read element of every slot. The long slot 2 runs in every third
  // round, and a STOP meets it in two of those.
  const int short_depth = std::max({session.slot(0).depth, session.slot(1).depth, session.slot(3).depth});
  const int long_depth = session.slot(2).depth;
  int moving = 0;
  int snapshots = 0;
  for (int round = 0; round < 12; round++) {
    const bool long_run = round % 3 == 0;
    const uint32_t slots = long_run ? 0xFu : 0xBu;
    session.clear(node, 0xF);
    session.start(to_node(node, slots & 0xDu), start_flags(false, false, false, TMB_BG_SOLID));
    session.start(to_node(node, 0x2), start_flags(false, true, false, TMB_BG_SOLID));
    const uint64_t started = harness.cycle();
    std::vector<Packet> reads;
    auto train = [&](uint64_t until) {
      while (harness.cycle() < until) {
        const Packet request = bridge.request(to_node(node), TMB_OP_READ_STATUS);
        bridge.send(request);
        reads.push_back(request);
        harness.step(harness.random_range(6, 20));
      }
    };
    harness.step(harness.random_range(0, 30));
    train(started + 2 * short_depth + 100);
    if (long_run && round % 2) bridge.send(bridge.request(to_node(node, 1u << 2), TMB_OP_STOP));
    if (long_run) {
      harness.step(started + long_depth - 60 > harness.cycle() ? started + long_depth - 60 - harness.cycle() : 0);
      train(started + long_depth + session.slot(2).width + 100);
    }
    harness.require(bridge.settle(kParallel, 400000), "READ_STATUS answers missing");
    for (const Packet& request : reads) {
      const Packet seen = bridge.wait(request);
      snapshots++;
      for (int slot = 0; slot < 4; slot++) {
        if (!(slots & (1u << slot))) continue;
        const uint32_t failing = field(Session::slot_word(seen.payload, slot, 2), 0, 16);
        const uint32_t columns = field(Session::slot_word(seen.payload, slot, 3), 0, 16);
        const uint32_t width = static_cast<uint32_t>(session.slot(slot).width);
        if (failing > 0 && columns < width) moving++;
      }
    }
    auto resume = [&](int array) { session.ok(to_node(node, 1u << (array % 4)), TMB_OP_RESUME); };
    session.run(arrays_of(node, slots), 2000000, resume, 200);
    for (int array : arrays_of(node, slots)) session.check_stream(array);
  }
  harness.note(std::to_string(snapshots) + " READ_STATUS snapshots, " + std::to_string(moving) +
               " slot views taken while failing columns were still growing");
  harness.check(moving >= 20, "only " + std::to_string(moving) + " slot views fell while the counters moved");

  // Counters while a stream of packets, each moving one counter, passes the parallel port; reads
  // come from both ports
  session.clear(node, 0xF);
  harness.port_in().gap = 0;
  const int nodes = session.nodes();
  int counter_reads = 0;
  std::vector<Packet> counter_requests;
  for (int round = 0; round < 3; round++) {
    for (int index = 0; index < 600; index++) {
      const uint8_t seq = bridge.framer_seq(kParallel);
      std::vector<uint32_t> words;
      // Accepted packets alternate with errors of the other counters, one packet every four clocks
      if (index % 2 == 0) {
        words = Packet::request(to_node(0), TMB_OP_NOP, seq, {}).frame();
      } else {
        switch ((index / 2) % 4) {
          case 0: words = Packet::request(to_node(nodes + 2), TMB_OP_NOP, seq, {}).frame(); break;
          case 1:
            words = Packet::request(to_node(0), TMB_OP_NOP, seq, {}).frame();
            words.back() ^= 0x10u;
            break;
          case 2: words = Packet::request(to_node(0), TMB_OP_NOP, static_cast<uint8_t>(seq + 7), {}).frame(); break;
          default: words = Packet::request(to_node(0), TMB_OP_NOP, static_cast<uint8_t>(seq - 1), {}).frame(); break;
        }
      }
      bridge.send_words(words);
      if (index % 16 == 15) {
        bridge.follow_framer(kParallel);
        const Packet request = bridge.request(to_root(), TMB_OP_READ_COUNTERS);
        bridge.send(request);
        counter_requests.push_back(request);
      }
    }
    bridge.follow_framer(kParallel);
    const Packet tap_request = bridge.request(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
    bridge.send(tap_request, kTapPort);
    bridge.wait(tap_request, 400000);
    counter_reads++;
    harness.require(bridge.settle(kParallel, 400000), "answers to the packet stream missing");
  }
  for (const Packet& request : counter_requests) {
    bridge.wait(request);
    counter_reads++;
  }
  harness.note(std::to_string(counter_reads) + " READ_COUNTERS snapshots taken in the packet stream");
  session.finish();
}
