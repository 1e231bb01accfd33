#include <algorithm>

#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

constexpr bool kAnswersQueued = true;
constexpr uint64_t kAnswerSettle = 3000;  // clocks for a whole answer to reach the TAP side

// A request for the TAP port, numbered when it is sent
struct Ask {
  uint32_t opcode = TMB_OP_NOP;
  std::vector<uint32_t> payload;
  int node = 0;
};

Ask echo(size_t words, int node = 0) {
  Ask ask{TMB_OP_ECHO, {}, node};
  for (size_t index = 0; index < words; index++) ask.payload.push_back(0x5A000000u + static_cast<uint32_t>(index));
  return ask;
}

Ask read_status(int node) { return Ask{TMB_OP_READ_STATUS, {}, node}; }

std::vector<Packet> send_all(Session& session, const std::vector<Ask>& asks) {
  std::vector<Packet> sent;
  for (const Ask& ask : asks) {
    sent.push_back(session.bridge.request(to_node(ask.node), ask.opcode, ask.payload, kTapPort));
    session.bridge.send(sent.back(), kTapPort);
  }
  return sent;
}

// STATUS bits 23:16 once the host has idled in Run-Test/Idle
uint32_t words_waiting(Session& session) {
  session.harness.tap().idle(40);
  return (session.tap_status() >> TMB_STATUS_RESPONSE_WORDS_SHIFT) & TMB_STATUS_COUNT_MASK;
}

// Fetches words of the queued answers; every scan must find one. The first scan after TCK was stopped
// may still capture out_valid as 0, so the host idles first as the capture rules ask.
void fetch(Session& session, int words, const std::string& name) {
  session.harness.tap().idle(16);
  for (int word = 0; word < words; word++) {
    const TapDriver::PacketScan scan = session.harness.tap().packet_scan(false, 0);
    session.harness.require(scan.out_valid, name + ": no answer word in fetch scan " + std::to_string(word));
  }
}

// The TAP answers sent from a mark on, in the model's words, and what the host fetched of them
class WaitingLedger {
 public:
  explicit WaitingLedger(Session& session_in)
      : session(session_in),
        predicted(session_in.bridge.predicted_words(kTapPort)),
        fetched(session_in.harness.tap().words_fetched()) {}

  uint32_t expected() const {
    const uint64_t answers = session.bridge.predicted_words(kTapPort) - predicted;
    const uint64_t taken = session.harness.tap().words_fetched() - fetched;
    session.harness.require(taken <= answers, "the host fetched more words than the model answered");
    return static_cast<uint32_t>(std::min<uint64_t>(answers - taken, 255));
  }

  void check(const std::string& name) const {
    const uint32_t want = expected();
    const uint32_t seen = words_waiting(session);
    session.harness.check(seen == want, name + ": STATUS bits 23:16 read " + std::to_string(seen) + ", expected " +
                                            std::to_string(want) + " (" +
                                            std::to_string(session.bridge.predicted_words(kTapPort) - predicted) +
                                            " answer words, " +
                                            std::to_string(session.harness.tap().words_fetched() - fetched) +
                                            " fetched)");
  }

 private:
  Session& session;
  uint64_t predicted;
  uint64_t fetched;
};

}  // namespace

// STATUS BITS 23:16 WHILE ANSWERS WAIT FOR THE TAP

TMB_TEST(tap_words_waiting, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int last = session.nodes() - 1;

  struct Case {
    std::string name;
    std::vector<Ask> asks;
  };
  const std::vector<Case> cases{
      {"NOP", {Ask{}}},
      {"ECHO of 1 word", {echo(1)}},
      {"ECHO of 9 words", {echo(9, last)}},
      {"READ_STATUS", {read_status(1)}},
      {"ECHO of 28 words", {echo(28)}},
      {"ECHO of 32 words", {echo(32, last)}},
      {"READ_STATUS and ECHO of 9 words", {read_status(0), echo(9, last)}},
      {"two NOPs", {Ask{}, Ask{TMB_OP_NOP, {}, last}}},
      {"five READ_STATUS", {read_status(0), read_status(1), read_status(2), read_status(last), read_status(0)}},
  };
  harness.check(words_waiting(session) == 0, "STATUS bits 23:16 not zero after boot");

  for (const Case& item : cases) {
    harness.require(bridge.outstanding(kTapPort) == 0, item.name + ": earlier TAP answers still outstanding");
    const WaitingLedger ledger(session);
    send_all(session, item.asks);
    harness.step(kAnswerSettle * item.asks.size());
    ledger.check(item.name + ", whole answer waiting");

    // The host then fetches it all
    harness.require(bridge.settle(kTapPort, 400000), item.name + ": TAP answers missing");
    harness.check(words_waiting(session) == 0, item.name + ": STATUS bits 23:16 not zero once every answer is fetched");
  }

  // Part of an answer fetched: first from the egress, then down to the words in the outbound FIFO
  const WaitingLedger ledger(session);
  send_all(session, {read_status(2)});
  harness.step(kAnswerSettle);
  for (int words : {5, 12, 7}) {
    fetch(session, words, "READ_STATUS fetched in part");
    harness.step(kAnswerSettle);
    ledger.check("READ_STATUS after fetching " + std::to_string(words) + " more words");
  }
  harness.require(bridge.settle(kTapPort, 400000), "the READ_STATUS answer fetched in part did not complete");
  harness.check(words_waiting(session) == 0, "STATUS bits 23:16 not zero after the last word is fetched");
  session.finish();
}

// STALE DROPS OF TAP ANSWERS QUEUED AT A TAP RESET

TMB_TEST(tap_reset_stale_drops, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();
  const int last = session.nodes() - 1;

  // READ_COUNTERS on the parallel port, against the model, with the rise since the previous read
  uint32_t seen_before[2] = {0, 0};
  uint32_t want_before[2] = {0, 0};
  auto check_counters = [&](const std::string& name) {
    const Packet counters = session.ok(to_root(), TMB_OP_READ_COUNTERS);
    harness.require(counters.payload.size() == 20, name + ": READ_COUNTERS " + counters.describe());
    for (int port : {kParallel, kTapPort}) {
      const uint32_t seen = counters.payload[18 + port];
      const uint32_t want = bridge.model().stale_drops[port];
      harness.check(seen == want, name + ": " + (port == kParallel ? "parallel" : "TAP") + " stale_drops is " +
                                      std::to_string(seen) + " (rose by " + std::to_string(seen - seen_before[port]) +
                                      "), expected " + std::to_string(want) + " (rose by " +
                                      std::to_string(want - want_before[port]) + ")");
      seen_before[port] = seen;
      want_before[port] = want;
    }
  };
  check_counters("after boot");

  enum class Reset { kTms, kPin };
  struct Case {
    std::string name;
    Reset reset;
    std::vector<Ask> asks;
    int fetched;  // words fetched before the reset, -1 for every answer whole
    uint32_t dropped;
  };
  // The second request of a pair is the shorter, so the scans that carry it cannot fetch the first
  // answer whole
  const std::vector<Case> cases{
      {"READ_STATUS queued whole, TMS reset", Reset::kTms, {read_status(1)}, 0, 1},
      {"READ_STATUS queued whole, trst_n", Reset::kPin, {read_status(last)}, 0, 1},
      {"ECHO of 9 words queued whole, TMS reset", Reset::kTms, {echo(9)}, 0, 1},
      {"READ_STATUS with 10 words fetched, TMS reset", Reset::kTms, {read_status(0)}, 10, 1},
      {"READ_STATUS with 20 words fetched, trst_n", Reset::kPin, {read_status(2)}, 20, 1},
      {"READ_STATUS fetched whole, TMS reset", Reset::kTms, {read_status(1)}, -1, 0},
      {"NOP fetched whole, trst_n", Reset::kPin, {Ask{}}, -1, 0},
      {"READ_STATUS and ECHO queued, trst_n", Reset::kPin, {read_status(last), echo(9, 1)}, 0, 2},
      {"ECHO and NOP queued, TMS reset", Reset::kTms, {echo(16), Ask{TMB_OP_NOP, {}, last}}, 0, 2},
  };

  for (const Case& item : cases) {
    const std::vector<Packet> sent = send_all(session, item.asks);
    harness.step(kAnswerSettle * item.asks.size());
    if (item.fetched < 0) {
      for (const Packet& request : sent) bridge.wait(request);
    } else {
      fetch(session, item.fetched, item.name);
    }
    harness.require(bridge.outstanding(kTapPort) == item.dropped,
                    item.name + ": " + std::to_string(bridge.outstanding(kTapPort)) + " TAP answers outstanding, not " +
                        std::to_string(item.dropped));
    const uint32_t before = bridge.model().stale_drops[kTapPort];
    if (item.reset == Reset::kTms) {
      bridge.tap_reset_tms(nullptr, kAnswersQueued);
    } else {
      bridge.tap_reset_pin(200000, nullptr, kAnswersQueued);
    }
    harness.require(bridge.model().stale_drops[kTapPort] == before + item.dropped,
                    item.name + ": the model counted " + std::to_string(bridge.model().stale_drops[kTapPort] - before) +
                        " stale drops");

    // The next session starts at sequence 0 and no word of the old answers comes out
    harness.require(bridge.peek_seq(kTapPort) == 0, item.name + ": TAP sequence not 0 after the reset");
    session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);
    for (int scan = 0; scan < 40; scan++) {
      harness.check(!tap.packet_scan(false, 0, false).out_valid, item.name + ": a word of an old answer came out");
    }
    check_counters(item.name);
  }
  session.finish();
}
