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
