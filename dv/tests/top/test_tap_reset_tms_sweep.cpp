#include <algorithm>
#include <string>
#include <vector>

#include "packet.h"
#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

constexpr uint64_t kTckHalfPs = 10000;              // 50 MHz, the fastest TCK the TAP takes
constexpr uint64_t kEarliestReset = 6 * kTckHalfPs;  // Update-DR to Test-Logic-Reset through Select-DR and Select-IR
constexpr uint64_t kAnswerSettle = 3000;             // clocks for a whole answer to reach the TAP side
constexpr uint32_t kTimeoutLimit = 4000;             // TAP idle limit, well above the clocks of one scan

enum class Kind {
  kCrc,
  kHeader,
  kSequence,
  kDuplicate,
  kAddress,
  kTimeout,
  kRootStatus,
  kRootCounters,
  kNodeNop,
  kNodeStatus
};

struct Case {
  Kind kind;
  std::string name;
  uint32_t status;
};

const std::vector<Case>& all_cases() {
  // The timeout comes first, while the TAP error sum in STATUS is far from saturating
  static const std::vector<Case> cases{
      {Kind::kTimeout, "timeout", TMB_ST_TIMEOUT},
      {Kind::kCrc, "bad CRC", TMB_ST_CRC_ERROR},
      {Kind::kHeader, "header error", TMB_ST_HEADER_ERROR},
      {Kind::kSequence, "sequence error", TMB_ST_SEQ_ERROR},
      {Kind::kDuplicate, "duplicate", TMB_ST_DUPLICATE},
      {Kind::kAddress, "address error", TMB_ST_ADDR_ERROR},
      {Kind::kRootStatus, "ROOT_STATUS", TMB_ST_OK},
      {Kind::kRootCounters, "READ_COUNTERS", TMB_ST_OK},
      {Kind::kNodeNop, "NOP to the last node", TMB_ST_OK},
      {Kind::kNodeStatus, "READ_STATUS of a node", TMB_ST_OK},
  };
  return cases;
}

std::vector<Case> cases_of(const std::vector<Kind>& kinds) {
  std::vector<Case> cases;
  for (const Case& item : all_cases()) {
    if (std::find(kinds.begin(), kinds.end(), item.kind) != kinds.end()) cases.push_back(item);
  }
  return cases;
}

const std::vector<Kind> kFramerErrors{Kind::kCrc, Kind::kHeader, Kind::kSequence, Kind::kDuplicate, Kind::kAddress};
const std::vector<Kind> kAnswers{Kind::kRootStatus, Kind::kRootCounters, Kind::kNodeNop, Kind::kNodeStatus};

// Where the reset falls: on the Update-DR of the packet's last word, or of the scan that fetches a
// given word of its answer
enum class Fetch { kNone, kFirst, kAllButOne, kAll };

struct Point {
  uint64_t delay_ps = kEarliestReset;  // from the rising edge into Update-DR to the one into Test-Logic-Reset
  Fetch fetch = Fetch::kNone;
  bool settled = false;                // the answer certainly reached the egress before the reset
};

struct Plan {
  int fine_points = 0;     // reset times stepped by 0.6 to 1.8 ns from the earliest
  int widenings = 0;       // later windows, each twice as far as the one before
  bool settled = false;    // one reset long after the answer is queued
  std::vector<Fetch> fetches;
  std::vector<Kind> fetch_kinds;  // the cases that take the fetches, every case when empty
  bool traffic = false;           // parallel traffic across every reset
};

std::vector<uint32_t> framed(uint32_t route, uint32_t command, const std::vector<uint32_t>& payload) {
  std::vector<uint32_t> body{route, command};
  body.insert(body.end(), payload.begin(), payload.end());
  std::vector<uint32_t> words{TMB_SYNC_WORD};
  words.insert(words.end(), body.begin(), body.end());
  words.push_back(packet_crc(body));
  return words;
}

class TmsSweep {
 public:
  TmsSweep(Session& session_in, const Plan& plan_in)
      : session(session_in), bridge(session_in.bridge), harness(session_in.harness), tap(harness.tap()), plan(plan_in) {}

  void run(const std::vector<Case>& cases) {
    session.boot();
    harness.note("TCK half period of the scans about " + std::to_string(harness.tck_half_ps() / 1000) + " ns");
    read_stale("after boot", 0, 0);

    // The TAP framer has accepted a packet, as after every later session, so a duplicate exists
    good_packet("warm-up");
    for (const Case& item : cases) {
      if (item.kind == Kind::kTimeout) set_tap_limit(true);
      const std::vector<Point> points = schedule(item);
      counted_unfetched = unfetched = 0;
      for (size_t index = 0; index < points.size(); index++) run_point(item, points[index], index);
      harness.note(item.name + ": " + std::to_string(points.size()) + " resets, stale_drops rose in " +
                   std::to_string(counted_unfetched) + " of the " + std::to_string(unfetched) +
                   " with no word fetched");
      if (item.kind == Kind::kTimeout) set_tap_limit(false);
    }
    const bool timed = std::any_of(cases.begin(), cases.end(), [](const Case& item) { return item.kind == Kind::kTimeout; });
    harness.note(std::to_string(resets) + " TMS resets" +
                 (timed ? ", " + std::to_string(timeouts_before) + " of them after the timeout" : std::string()));
    session.finish();
  }

 private:
  Session& session;
  ModelBridge& bridge;
  Harness& harness;
  TapDriver& tap;
  Plan plan;
  uint32_t stale_seen = 0;
  int resets = 0;
  int timeouts_before = 0;
  int traffic_round = 0;
  int unfetched = 0;
  int counted_unfetched = 0;

  uint64_t step_ps() { return harness.random_range(600, 1800); }

  // RESET TIMES
  std::vector<Point> schedule(const Case& item) {
    const bool timeout = item.kind == Kind::kTimeout;
    const uint64_t birth = timeout ? (kTimeoutLimit - 6) * Harness::kClockPeriodPs : 0;
    const int fine = timeout ? 3 * plan.fine_points : plan.fine_points;
    std::vector<Point> points;
    uint64_t delay = std::max(kEarliestReset, birth) + harness.random_range(0, 600);
    for (int index = 0; index < fine; index++) {
      points.push_back(Point{delay});
      delay += step_ps();
    }
    uint64_t widen = 40000;
    for (int index = 0; index < plan.widenings; index++) {
      delay += widen;
      widen *= 2;
      for (int burst = 0; burst < 3; burst++) {
        points.push_back(Point{delay});
        delay += step_ps();
      }
    }
    if (plan.settled) {
      const uint64_t late = (kAnswerSettle + (timeout ? kTimeoutLimit : 0)) * Harness::kClockPeriodPs;
      points.push_back(Point{late + harness.random_range(0, 2400), Fetch::kNone, true});
    }
    const bool fetching = plan.fetch_kinds.empty() ||
                          std::find(plan.fetch_kinds.begin(), plan.fetch_kinds.end(), item.kind) != plan.fetch_kinds.end();
    for (Fetch fetch : fetching ? plan.fetches : std::vector<Fetch>{}) {
      points.push_back(Point{kEarliestReset + harness.random_range(0, 6000), fetch, true});
    }
    return points;
  }

  // CASE PACKETS
  std::vector<uint32_t> case_words(Kind kind) {
    const uint32_t seq = bridge.framer_seq(kTapPort);
    const int last = session.nodes() - 1;
    switch (kind) {
      case Kind::kCrc: {
        std::vector<uint32_t> words = Packet::request(to_node(0), TMB_OP_NOP, seq, {}).frame();
        words.back() ^= 1u;
        return words;
      }
      case Kind::kHeader: {
        std::vector<uint32_t> words = framed(to_node(last), tmb_command(TMB_OP_NOP, 0, seq) | (1u << 4), {});
        words.resize(3);  // the error is decided on the command word
        return words;
      }
      case Kind::kSequence:
        return Packet::request(to_node(0), TMB_OP_NOP, (seq + 5) & 255, {}).frame();
      case Kind::kDuplicate:
        return Packet::request(to_node(0), TMB_OP_NOP, (seq + 255) & 255, {}).frame();
      case Kind::kAddress:
        return Packet::request(to_node(30), TMB_OP_NOP, seq, {}).frame();
      case Kind::kTimeout: {
        std::vector<uint32_t> words = Packet::request(to_node(0), TMB_OP_NOP, seq, {}).frame();
        words.resize(3);  // given up while the CRC word is due
        return words;
      }
      case Kind::kRootStatus:
        return Packet::request(to_root(), TMB_OP_ROOT_STATUS, seq, {}).frame();
      case Kind::kRootCounters:
        return Packet::request(to_root(), TMB_OP_READ_COUNTERS, seq, {}).frame();
      case Kind::kNodeNop:
        return Packet::request(to_node(last), TMB_OP_NOP, seq, {}).frame();
      case Kind::kNodeStatus:
        return Packet::request(to_node(static_cast<int>(harness.random_range(0, last))), TMB_OP_READ_STATUS, seq, {})
            .frame();
    }
    return {};
  }

  // TCK BY HAND
  // One TCK cycle at 50 MHz whose rising edge falls at at_ps, from TCK low
  void rise(uint64_t at_ps, bool tms) {
    harness.require(at_ps >= harness.time_ps() + kTckHalfPs, "TCK edges placed too close");
    harness.set_tap(false, tms, false);
    harness.advance_ps(at_ps - harness.time_ps());
    harness.set_tap(true, tms, false);
    harness.advance_ps(kTckHalfPs);
    harness.set_tap(false, tms, false);
  }

  // Exit2-DR and Update-DR from Pause-DR, at a random phase to clk; returns the Update-DR edge
  uint64_t update_by_hand(const std::function<void()>& at_update) {
    const uint64_t exit2 = harness.time_ps() + kTckHalfPs + harness.random_range(0, Harness::kClockPeriodPs - 1);
    const uint64_t update = exit2 + 2 * kTckHalfPs;
    rise(exit2, true);
    rise(update, true);
    if (at_update) at_update();
    return update;
  }

  // Called in Pause-DR. The scan is finished by hand straight into Test-Logic-Reset, so the reset
  // lands as early after the Update-DR as TMS allows. The driver is told of the reset, so its own
  // Exit2-DR, Update-DR and Run-Test/Idle clocks keep the TAP in Test-Logic-Reset and then leave it.
  void reset_in_pause(uint64_t delay_ps, const std::function<void()>& at_update) {
    const uint64_t update = update_by_hand(at_update);
    rise(update + 2 * kTckHalfPs, true);  // Select-DR
    rise(update + 4 * kTckHalfPs, true);  // Select-IR
    rise(update + delay_ps, true);        // Test-Logic-Reset
    tap.on_trst();
    resets++;
  }

  // Called in Pause-DR. After the Update-DR the TAP goes round through Capture-DR back to Pause-DR, so
  // the driver's own Exit2-DR and Update-DR end a scan of no bits, which writes and removes nothing.
  // The bridge then takes the word with the gap of an ordinary scan.
  uint64_t update_and_pause(const std::function<void()>& at_update) {
    const uint64_t update = update_by_hand(at_update);
    rise(update + 2 * kTckHalfPs, true);   // Select-DR
    rise(update + 4 * kTckHalfPs, false);  // Capture-DR
    rise(update + 6 * kTckHalfPs, true);   // Exit1-DR
    rise(update + 8 * kTckHalfPs, false);  // Pause-DR
    return update;
  }

  // From Run-Test/Idle, Test-Logic-Reset entered at at_ps
  void reset_from_idle(uint64_t at_ps) {
    harness.require(tap.state() == TapState::kRunTestIdle, "TMS reset by hand not started in Run-Test/Idle");
    rise(at_ps - 4 * kTckHalfPs, true);  // Select-DR
    rise(at_ps - 2 * kTckHalfPs, true);  // Select-IR
    rise(at_ps, true);                   // Test-Logic-Reset
    tap.on_trst();
    tap.idle(0);
    resets++;
  }

  // The model's side of the reset. An answer whose count timing decides widens the bridge's range.
  void reset_model(uint32_t low, uint32_t high) {
    bridge.model().tap_reset(low);
    bridge.forget_outstanding(kTapPort, low == high);
    bridge.set_next_seq(kTapPort, 0);
  }

  // PARALLEL TRAFFIC
  // Queued at the Update-DR, so its words and answers are under way while the TAP resets
  void parallel_traffic() {
    const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
    const uint32_t seq = bridge.framer_seq(kParallel);
    harness.port_in().gap = 0.1 * static_cast<double>(harness.random_range(0, 5));
    harness.port_out().ready = 0.25 + 0.25 * static_cast<double>(harness.random_range(0, 3));
    switch (traffic_round++ % 4) {
      case 0: {
        std::vector<uint32_t> words = Packet::request(to_node(node), TMB_OP_ECHO, seq, {0x1234u, seq}).frame();
        words.back() ^= 0x100u;
        bridge.send_words(words, kParallel);
        bridge.send(bridge.request(to_node(node), TMB_OP_READ_STATUS));
        break;
      }
      case 1:
        bridge.send(bridge.request(to_node(node), TMB_OP_ECHO, {seq, ~seq, 0x5A5A5A5Au}));
        bridge.send_words(Packet::request(to_node(node), TMB_OP_NOP, (seq + 9) & 255, {}).frame(), kParallel);
        break;
      case 2:
        bridge.send_words(Packet::request(to_root(), TMB_OP_NOP, seq, {}).frame(), kParallel);
        bridge.send(bridge.request(to_root(), TMB_OP_ROOT_STATUS));
        break;
      default:
        bridge.send(bridge.request(to_node(node), TMB_OP_NOP));
        bridge.send_words(Packet::request(to_node(node), TMB_OP_NOP, seq, {}).frame(), kParallel);
        break;
    }
  }

  // ONE RESET
  void run_point(const Case& item, const Point& point, size_t index) {
    const std::string name = item.name + ", point " + std::to_string(index) + ", reset " +
                             std::to_string(point.delay_ps) + " ps after Update-DR" +
                             (point.fetch == Fetch::kNone ? "" : " of fetch scan");
    harness.require(bridge.outstanding(kTapPort) == 0, name + ": TAP answers outstanding before the case");
    const bool timeout = item.kind == Kind::kTimeout;
    const uint32_t errors_before = timeout ? error_sum() : 0;
    harness.require(errors_before < TMB_STATUS_COUNT_MASK,
                    name + ": the TAP error sum is saturated, so a timeout cannot be told from a dropped packet");
    const std::vector<uint32_t> words = case_words(item.kind);
    const uint64_t predicted = bridge.predicted_words(kTapPort);
    uint32_t low = 0;
    uint32_t high = 0;

    // All but the last word, then a pause so that the last word finds its slot
    bridge.send_words(std::vector<uint32_t>(words.begin(), words.end() - 1), kTapPort);
    harness.step(60);
    const uint64_t refused = bridge.refused_words();
    auto traffic = [&] {
      if (plan.traffic) parallel_traffic();
    };

    if (point.fetch == Fetch::kNone) {
      // The idle limit is far longer than a scan, so the timeout's reset comes from Run-Test/Idle
      bool placed = false;
      uint64_t update = 0;
      bridge.send_words({words.back()}, kTapPort, [&] {
        if (placed) return;
        placed = true;
        if (timeout) {
          update = update_and_pause(traffic);
        } else {
          reset_in_pause(point.delay_ps, traffic);
        }
      });
      harness.require(bridge.refused_words() == refused, name + ": the last word was refused, so no reset was placed");
      if (timeout) reset_from_idle(update + point.delay_ps);
      bool timed_out = true;
      if (timeout) {
        const uint32_t errors = error_sum();
        harness.check(errors == errors_before || errors == errors_before + 1,
                      name + ": the TAP error sum moved from " + std::to_string(errors_before) + " to " +
                          std::to_string(errors));
        timed_out = errors != errors_before;
        if (timed_out) {
          timeouts_before++;
          bridge.idle(kTapPort, kTimeoutLimit + 2000);
        }
        harness.check(timed_out || !point.settled, name + ": no timeout long after the idle limit");
      }
      const uint32_t answers = static_cast<uint32_t>(bridge.outstanding(kTapPort));
      harness.require(answers == (timed_out ? 1u : 0u),
                      name + ": the model holds " + std::to_string(answers) + " TAP answers after the case packet");
      high = answers;
      low = point.settled ? answers : 0;
      reset_model(low, high);
    } else {
      bridge.send_words({words.back()}, kTapPort);
      harness.require(bridge.refused_words() == refused, name + ": the last word was refused");
      if (timeout) {
        harness.step(kTimeoutLimit + 200);
        bridge.idle(kTapPort, kTimeoutLimit + 2000);
      }
      harness.step(kAnswerSettle);
      harness.require(bridge.outstanding(kTapPort) == 1, name + ": the case packet has no answer in the model");
      const int length = static_cast<int>(bridge.predicted_words(kTapPort) - predicted);
      const int fetched = point.fetch == Fetch::kFirst ? 1 : point.fetch == Fetch::kAllButOne ? length - 1 : length;
      wire::PacketAssembler assembler;
      tap.idle(16);
      for (int word = 0; word < fetched; word++) {
        const bool last = word + 1 == fetched;
        const TapDriver::PacketScan scan = tap.packet_scan(false, 0, false, last ? std::function<void()>([&] {
          reset_in_pause(point.delay_ps, traffic);
        }) : nullptr);
        harness.require(scan.out_valid, name + ": no answer word in fetch scan " + std::to_string(word));
        assembler.push(scan.word, harness.cycle());
      }
      harness.check(assembler.errors().empty(), name + ": the words fetched do not form an answer");
      if (fetched == length) {
        harness.require(assembler.packets().size() == 1, name + ": the whole answer was not fetched");
        const wire::Packet& answer = assembler.packets().front();
        const uint32_t opcode = words[2] >> TMB_CMD_OPCODE_SHIFT;
        harness.check(answer.opcode() == (opcode | wire::kResponseBit) && answer.status() == item.status,
                      name + ": fetched " + answer.describe() + ", expected status " + status_name(item.status));
      }
      low = high = fetched == length ? 0 : 1;
      reset_model(low, high);
    }

    const uint32_t before = stale_seen;
    next_session(name, index, low, high);
    if (point.fetch == Fetch::kNone) {
      unfetched++;
      if (stale_seen != before) counted_unfetched++;
    }
  }

  // THE FIRST SESSION AFTER THE RESET
  void next_session(const std::string& name, size_t index, uint32_t low, uint32_t high) {
    harness.require(bridge.peek_seq(kTapPort) == 0 && bridge.framer_seq(kTapPort) == 0,
                    name + ": TAP sequence not 0 after the reset");

    // A packet with sequence 0 that fails a check gets its one error response
    std::vector<uint32_t> bad;
    switch (index % 3) {
      case 0:
        bad = Packet::request(to_node(0), TMB_OP_ECHO, 0, {0xC0FFEEu}).frame();
        bad.back() ^= 4u;
        break;
      case 1:
        bad = framed(to_node(0) | 1u, tmb_command(TMB_OP_ECHO, 1, 0), {0xC0FFEEu});
        break;
      default:
        bad = Packet::request(to_root(), TMB_OP_ECHO, 0, {0xC0FFEEu}).frame();
        break;
    }
    bridge.send_words(bad, kTapPort);
    const Packet counters = bridge.request(to_root(), TMB_OP_READ_COUNTERS);
    bridge.send(counters);
    harness.require(bridge.settle(kTapPort, 200000), name + ": no error response to the first packet after the reset");

    // A good packet gets its answer, and nothing of the old answers follows
    good_packet(name);
    for (int scan = 0; scan < 3; scan++) {
      harness.check(!tap.packet_scan(false, 0, false).out_valid, name + ": a word of an old answer came out");
    }
    const Packet seen = bridge.wait(counters);
    read_stale(name, low, high, &seen);
    harness.require(bridge.settle(kParallel, 200000), name + ": parallel answers missing");
  }

  void good_packet(const std::string& name) {
    const Packet request = bridge.request(to_node(0), TMB_OP_NOP, {}, kTapPort);
    bridge.send(request, kTapPort);
    harness.require(bridge.settle(kTapPort, 200000), name + ": no answer to NOP after the reset");
  }

  // STALE DROPS
  void read_stale(const std::string& name, uint32_t low, uint32_t high, const Packet* given = nullptr) {
    const Packet counters = given ? *given : session.ok(to_root(), TMB_OP_READ_COUNTERS);
    harness.require(counters.payload.size() == 20, name + ": READ_COUNTERS " + counters.describe());
    const uint32_t seen = counters.payload[19];
    const uint32_t rise = seen - stale_seen;
    harness.check(rise >= low && rise <= high, name + ": TAP stale_drops rose by " + std::to_string(rise) +
                                                   ", expected " + std::to_string(low) +
                                                   (high == low ? "" : " to " + std::to_string(high)));
    harness.check(counters.payload[18] == 0,
                  name + ": parallel stale_drops is " + std::to_string(counters.payload[18]));
    stale_seen = seen;
  }

  // IDLE LIMIT AND ERROR SUM
  void set_tap_limit(bool enabled) {
    const uint32_t parallel = TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET;
    const uint32_t tap_word = enabled ? TMB_IDLE_SCAN_ENABLE | TMB_IDLE_COMMAND_ENABLE | kTimeoutLimit : parallel;
    session.ok(to_root(), TMB_OP_SET_IDLE, {parallel, tap_word});
  }

  uint32_t error_sum() {
    tap.idle(48);
    return (tap.read_status() >> TMB_STATUS_ERRORS_SHIFT) & TMB_STATUS_COUNT_MASK;
  }
};

}  // namespace

// TMS RESETS ACROSS THE LIFE OF EVERY KIND OF TAP ANSWER

TMB_TEST(tap_reset_tms_sweep_timeout, 200000000) {
  Session session(harness);
  const Plan plan{20, 4, true, {Fetch::kFirst, Fetch::kAllButOne, Fetch::kAll}, {}, false};
  TmsSweep(session, plan).run(cases_of({Kind::kTimeout}));
}

TMB_TEST(tap_reset_tms_sweep_errors, 200000000) {
  Session session(harness);
  const Plan plan{6, 3, true, {Fetch::kFirst, Fetch::kAll}, {}, false};
  TmsSweep(session, plan).run(cases_of(kFramerErrors));
}

TMB_TEST(tap_reset_tms_sweep_answers, 200000000) {
  Session session(harness);
  const Plan plan{10, 3, true, {Fetch::kFirst, Fetch::kAllButOne, Fetch::kAll}, {}, false};
  TmsSweep(session, plan).run(cases_of(kAnswers));
}

// The same while the parallel port carries its own requests and error responses

TMB_TEST(tap_reset_tms_sweep_two_ports_errors, 200000000) {
  Session session(harness);
  std::vector<Kind> kinds{Kind::kTimeout};
  kinds.insert(kinds.end(), kFramerErrors.begin(), kFramerErrors.end());
  const Plan plan{4, 2, true, {Fetch::kAllButOne}, {}, true};
  TmsSweep(session, plan).run(cases_of(kinds));
}

TMB_TEST(tap_reset_tms_sweep_two_ports_answers, 200000000) {
  Session session(harness);
  const Plan plan{8, 2, true, {Fetch::kAllButOne}, {}, true};
  TmsSweep(session, plan).run(cases_of(kAnswers));
}

TMB_TEST(tap_reset_tms_sweep_short, 40000000) {
  Session session(harness);
  const Plan plan{1, 0, false, {Fetch::kAllButOne}, {Kind::kCrc, Kind::kNodeStatus}, true};
  TmsSweep(session, plan).run(all_cases());
}
