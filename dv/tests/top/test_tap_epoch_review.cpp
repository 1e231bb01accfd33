#include <algorithm>
#include <cstdint>
#include <map>
#include <memory>
#include <optional>
#include <string>
#include <utility>
#include <vector>

#include "Vtmb_harness_top.h"
#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

// READ_COUNTERS payload
constexpr size_t kTapAccepted = 9;
constexpr size_t kTapResetDrops = 17;
constexpr size_t kTapStaleDrops = 19;

constexpr uint64_t kTckHalfPs = 10000;   // 50 MHz before the driver's jitter
constexpr uint64_t kWordInFramer = 200;  // clocks after its update by which a TAP word has reached its framer
constexpr uint64_t kPulseShortPs = 2000;
constexpr uint64_t kPulseLongPs = 7000;
constexpr int kQuietScans = 10;
constexpr int kProgramClocks = 600;     // fuse_clk periods with fuse_busy high for each programmed word
constexpr int64_t kBufferAhead = 16;     // RUN_RA commands at node 0 with its buffer full, one of them running
constexpr uint64_t kRootToEgress = 200;  // after a parallel answer, for a TAP answer formed ahead of it

std::string number(int64_t value) { return std::to_string(value); }

std::string signed_number(int64_t value) { return (value > 0 ? "+" : "") + std::to_string(value); }

Packet read_counters(Session& session, const std::string& name) {
  const Packet counters = session.ok(to_root(), TMB_OP_READ_COUNTERS);
  session.harness.require(counters.payload.size() == 20, name + ": READ_COUNTERS " + counters.describe());
  return counters;
}

// A PACKET capture with out_valid is a word of some TAP answer
std::vector<uint32_t> stray_words(TapDriver& tap, Harness& harness, uint64_t clocks) {
  std::vector<uint32_t> words;
  const uint64_t end = harness.cycle() + clocks;
  while (harness.cycle() < end) {
    const TapDriver::PacketScan scan = tap.packet_scan(false, 0, false);
    if (scan.out_valid) words.push_back(scan.word);
  }
  return words;
}

// PACKET UNDER WAY AT THE RESET THAT MAKES THE PORT WAIT

void tap_reset(Session& session, bool pin, bool counted) {
  Harness& harness = session.harness;
  if (pin) {
    session.bridge.tap_reset_pin(harness.random_range(kPulseShortPs, kPulseLongPs), nullptr, counted);
  } else {
    session.bridge.tap_reset_tms(nullptr, counted);
  }
}

// No word of an old answer, then a NOP with sequence 0 answered and nothing after it. A NOP already
// sent during the wait is only fetched.
void new_session(Session& session, std::optional<Packet> nop, const std::string& name) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  if (!nop) {
    const std::vector<uint32_t> stray = stray_words(tap, harness, 3000);
    harness.check(stray.empty(), name + ": " + number(static_cast<int64_t>(stray.size())) +
                                     " words came out through PACKET before the NOP: " + describe_words(stray));
    harness.require(bridge.peek_seq(kTapPort) == 0, name + ": TAP sequence not 0 before the NOP");
    nop = bridge.request(to_node(1), TMB_OP_NOP, {}, kTapPort);
    bridge.send(*nop, kTapPort);
  }
  harness.check(bridge.expect(*nop, 200000).has_value(), name + ": the NOP was not answered");
  int late = 0;
  for (int scan = 0; scan < kQuietScans; scan++) late += tap.packet_scan(false, 0).out_valid;
  harness.check(late == 0, name + ": " + number(late) + " words came out after the NOP answer");
}

// Both answers dropped and counted once each, nothing lost in a framer. With old_open the old packet
// may have been dropped in its framer, which leaves its answer uncounted.
void check_two_stale(Session& session, const Packet& before, uint32_t model_before, bool old_open,
                     const std::string& name) {
  Harness& harness = session.harness;
  const Packet after = read_counters(session, name);
  const int64_t stale = static_cast<int64_t>(after.payload[kTapStaleDrops]) - before.payload[kTapStaleDrops];
  const int64_t want = static_cast<int64_t>(session.bridge.model().stale_drops[kTapPort]) - model_before;
  harness.check(stale == 2 || (old_open && stale == 1),
                name + ": TAP stale_drops rose by " + number(stale) + ", expected 2 (old answer and packet)" +
                    (old_open ? " or 1 (packet only)" : ""));
  harness.check(stale >= want && stale <= want + (old_open ? 1 : 0),
                name + ": TAP stale_drops rose by " + number(stale) + ", the model's by " + number(want) +
                    (old_open ? " with one more left open" : ""));
  if (old_open) harness.note(name + ": the old ECHO " + (stale == 2 ? "had left" : "was dropped in") + " its framer");
  harness.check(after.payload[kTapResetDrops] == before.payload[kTapResetDrops],
                name + ": TAP reset_drops rose by " +
                    number(static_cast<int64_t>(after.payload[kTapResetDrops]) - before.payload[kTapResetDrops]));
}

// A LONG ECHO STALLED ON THE RING'S CREDITS
// RUN_RA commands from the parallel port keep node 0 busy for 41 clocks per array each and fill its
// command buffer, so credits come back two words per analysis. The old answer is a TAP ECHO queued at
// node 0 in the session before. The new session's long ECHO starts to leave its framer and stalls on
// the credits, and four resets come while it is leaving, the last of them bringing back its own epoch.
struct CreditCase {
  int payload = 16;         // ECHO payload words of the packet under way
  bool nop_in_wait = false;  // the new session's NOP is written during the wait
  int analyses = 90;
  bool early_reset = false;  // the first reset comes 200 clocks after the old ECHO is complete
};

void echo_on_credits(Session& session, const CreditCase& item) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  const std::string name = "ECHO of " + number(item.payload) + " words stalled on credits" +
                           (item.nop_in_wait ? ", NOP written during the wait" : "") +
                           (item.early_reset ? ", early first reset" : "");

  // Every array of node 0 DONE after a raw-view run
  session.configure(to_node(0), {march_element(TMB_ORDER_UP, {kW0})});
  session.start(to_node(0, 0xF), start_flags(false, true, false, TMB_BG_SOLID));
  session.run({0, 1, 2, 3}, 400000);
  const Packet before = read_counters(session, name);
  const uint32_t model_before = bridge.model().stale_drops[kTapPort];
  harness.require(harness.port_in().idle() && bridge.outstanding(kParallel) == 0 && bridge.outstanding(kTapPort) == 0,
                  name + ": traffic left before the analyses");

  // RUN_RA COMMANDS AT NODE 0
  harness.port_in().gap = 0;
  const uint64_t words_base = harness.port_in().words_sent();
  const size_t answers_base = bridge.arrivals(kParallel).size();
  std::vector<Packet> analyses;
  for (int index = 0; index < item.analyses; index++) {
    analyses.push_back(bridge.request(to_node(0, 0xF), TMB_OP_RUN_RA));
    bridge.send(analyses.back());
  }
  const uint64_t packet_words = analyses.front().frame().size();
  auto answered = [&] { return static_cast<int64_t>(bridge.arrivals(kParallel).size() - answers_base); };
  auto in_flight = [&] {
    return static_cast<int64_t>((harness.port_in().words_sent() - words_base) / packet_words) - answered();
  };

  // OLD ANSWER
  // The injection alternates between the ports, so the old ECHO has left its framer once two more
  // analyses are done, and its answer stays owed until the model is told or assumes that it arrived.
  // The specification gives no time for the take, so an early reset may find the ECHO still in its
  // framer, which drops it uncounted. Its count is then left open.
  const Packet old = bridge.request(to_node(0), TMB_OP_ECHO, {0x0DDC0DE0u, 0x0DDC0DE1u}, kTapPort);
  bridge.send(old, kTapPort);
  harness.step(kWordInFramer);
  const int64_t old_answers = answered();
  harness.require(item.early_reset || harness.wait_until([&] { return answered() >= old_answers + 2; }, 20000),
                  name + ": no RUN_RA answer after the old ECHO");
  if (item.early_reset) bridge.forget_outstanding(kTapPort);
  tap_reset(session, true, false);

  // PACKET UNDER WAY
  // The harness cannot see the injection, so the ECHO is known to be leaving from timing. The size of
  // node 0's command buffer is taken from the design notes (38 words), as the specification does not
  // give it. With at least 17 analyses taken and not answered, the buffer holds at least 15 of them
  // behind the one it runs, so the ECHO can take at most 8 of its words at once and then two per
  // analysis. The injection alternates between the ports, so the ECHO's turn comes after at most one
  // more parallel command. Two answers after the ECHO is complete it has started, and it cannot have
  // left whole before the answers that follow.
  harness.require(bridge.peek_seq(kTapPort) == 0, name + ": TAP sequence not 0 after the reset");
  std::vector<uint32_t> payload;
  for (int word = 0; word < item.payload; word++) payload.push_back(0xEC400000u + static_cast<uint32_t>(word));
  const Packet echo = bridge.request(to_node(0), TMB_OP_ECHO, payload, kTapPort);
  bridge.send(echo, kTapPort);
  harness.step(kWordInFramer);
  const int64_t backlog = in_flight();
  harness.require(backlog >= 17, name + ": only " + number(backlog) + " RUN_RA commands in flight at the ECHO");
  harness.require(!harness.port_in().idle(), name + ": the parallel port has no RUN_RA left to send");
  const int64_t echo_answers = answered();

  // The analyses in node 0's buffer and the one it runs were injected before the ECHO started to leave,
  // because the injection takes a packet whole, and node 0 answers in command order. So the ECHO's
  // answer is formed only after kBufferAhead more analyses. Two of margin cover a parallel answer's way
  // to the host.
  const int64_t ahead = echo_answers + kBufferAhead;
  bridge.tap_on_way(echo, [&answered, ahead] { return answered() + 2 < ahead; });
  const int64_t leave_free = 38 - 2 * (backlog - 2);
  const int64_t leaving = (item.payload + 2 - std::max<int64_t>(leave_free, 0)) / 2;  // analyses until whole
  harness.require(harness.wait_until([&] { return answered() >= echo_answers + 2; }, 20000),
                  name + ": no RUN_RA answer after the ECHO");
  const uint64_t first_reset = harness.cycle();
  for (int reset = 0; reset < 4; reset++) tap_reset(session, true, false);
  const int64_t during = answered() - echo_answers;
  harness.require(during + 1 < 2 + leaving,
                  name + ": " + number(during) + " analyses ended by the fourth reset, and the ECHO leaves whole after " +
                      number(2 + leaving));
  harness.require(bridge.tap_waiting() && bridge.tap_wait_known(),
                  name + ": the model does not wait with the ECHO's answer surely on its way (" + number(answered()) +
                      " analyses answered, the ECHO's answer after analysis " + number(ahead) + ")");
  harness.note(name + ": " + number(backlog) + " analyses in flight, resets from " + number(first_reset) + " to " +
               number(harness.cycle()) + ", " + number(during) + " analyses ended by then");

  // PACKET scanned while the analyses run, so that a NOP answered inside the wait is seen
  std::optional<Packet> nop;
  if (item.nop_in_wait) {
    nop = bridge.request(to_node(1), TMB_OP_NOP, {}, kTapPort);
    bridge.send(*nop, kTapPort);
  }
  const size_t tap_arrivals = bridge.arrivals(kTapPort).size();
  int64_t nop_after = -1;
  const uint64_t limit = harness.cycle() + 2000000;
  while (answered() < static_cast<int64_t>(analyses.size())) {
    harness.require(harness.cycle() < limit, name + ": RUN_RA answers missing");
    harness.tap().packet_scan(false, 0);
    bridge.poll();
    if (nop_after < 0 && bridge.arrivals(kTapPort).size() > tap_arrivals) nop_after = answered();
  }
  for (const Packet& analysis : analyses) bridge.wait(analysis, 200000);
  if (nop) {
    harness.check(nop_after < 0 || nop_after + 2 >= ahead,
                  name + ": the NOP was answered " + number(nop_after - echo_answers) +
                      " analyses after the ECHO was complete, before its answer could reach the egress (" +
                      number(kBufferAhead) + " analyses)");
    harness.note(name + ": NOP answered " +
                 (nop_after < 0 ? std::string("after the analyses")
                                : number(nop_after - echo_answers) + " analyses after the ECHO was complete"));
  }
  harness.step(kRootToEgress);
  bridge.tap_answers_at_egress();
  harness.port_in().gap = 0.25;
  new_session(session, nop, name);
  check_two_stale(session, before, model_before, item.early_reset, name);
}

// Edges of fuse_select after every clock
struct SelectEdges {
  bool level = false;
  std::vector<uint64_t> rises;
  std::vector<uint64_t> falls;
};

std::shared_ptr<SelectEdges> watch_select(Harness& harness) {
  auto edges = std::make_shared<SelectEdges>();
  Harness* target = &harness;
  harness.every_cycle([edges, target] {
    const bool select = target->top().fuse_select;
    if (select && !edges->level) edges->rises.push_back(target->cycle());
    if (!select && edges->level) edges->falls.push_back(target->cycle());
    edges->level = select;
  });
  return edges;
}

// Fuse transactions of a FUSE_PROGRAM of the model's repair registers: each signature word is
// programmed into both copies and read back from both
uint64_t program_transactions(ModelBridge& bridge) {
  uint64_t words = 1;
  for (int array = 0; array < bridge.build().arrays(); array++) {
    const RepairRegister& repair = bridge.array(array).repair;
    if (repair.row_valid[0] || repair.row_valid[1] || repair.col_valid[0] || repair.col_valid[1]) words += 2;
  }
  return 4 * words;
}

// A ROOT COMMAND WAITING AT THE INJECTION
// The old answer is a TAP FUSE_PROGRAM that the slow fuse macro keeps at the root. After three resets a
// TAP SET_BUDGET of the new session leaves its framer and waits for the root, and the fourth reset
// brings back the FUSE_PROGRAM's epoch.
void root_command_waiting(Session& session, bool pin, bool nop_in_wait) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  const std::string name = std::string("SET_BUDGET waiting for the root, ") + (pin ? "trst_n" : "TMS") + " resets" +
                           (nop_in_wait ? ", NOP written during the wait" : "");
  const Packet before = read_counters(session, name);
  const uint32_t model_before = bridge.model().stale_drops[kTapPort];
  const uint32_t budget = bridge.model().budget;

  // The FUSE_PROGRAM runs until the last of its transactions ends, and its answer follows
  const std::shared_ptr<SelectEdges> edges = watch_select(harness);
  const uint64_t transactions = program_transactions(bridge);
  auto running = [edges, transactions] { return edges->falls.size() < transactions; };
  const Packet program = bridge.request(to_root(), TMB_OP_FUSE_PROGRAM, {}, kTapPort);
  bridge.send(program, kTapPort);
  harness.require(harness.wait_until([&] { return harness.fuse_select(); }, 100000),
                  name + ": fuse_select did not rise after FUSE_PROGRAM");
  bridge.tap_on_way(program, running);
  for (int reset = 1; reset <= 3; reset++) tap_reset(session, pin, false);

  // The root runs one command at a time and a TAP root command is not held in its framer, so the
  // SET_BUDGET complete for 200 clocks has left its framer and waits for the root. It runs after the
  // FUSE_PROGRAM only when it had left before the reset.
  const uint32_t new_budget = budget - 1 - static_cast<uint32_t>(harness.random_range(0, 15));
  const Packet set = bridge.request(to_root(), TMB_OP_SET_BUDGET, {new_budget}, kTapPort);
  bridge.send(set, kTapPort);
  bridge.tap_on_way(set, running);
  harness.step(kWordInFramer);
  harness.require(running(), name + ": the FUSE_PROGRAM ended before the fourth reset");
  tap_reset(session, pin, false);
  harness.require(bridge.tap_waiting() && bridge.tap_wait_known(), name + ": the model does not wait after four resets");

  std::optional<Packet> nop;
  if (nop_in_wait) {
    nop = bridge.request(to_node(1), TMB_OP_NOP, {}, kTapPort);
    bridge.send(*nop, kTapPort);
  }
  const Packet power = bridge.request(to_root(), TMB_OP_READ_POWER);
  bridge.send(power);
  const Packet seen = bridge.wait(power, 400000);
  harness.check(!seen.payload.empty() && seen.payload[0] == new_budget,
                name + ": READ_POWER shows budget " + (seen.payload.empty() ? std::string("none") : number(seen.payload[0])) +
                    " after the FUSE_PROGRAM, so the SET_BUDGET did not run");
  harness.require(!running() && edges->falls.size() == transactions,
                  name + ": FUSE_PROGRAM made " + number(static_cast<int64_t>(edges->falls.size())) +
                      " fuse transactions, expected " + number(static_cast<int64_t>(transactions)));
  harness.step(kRootToEgress);
  bridge.tap_answers_at_egress();
  new_session(session, nop, name);
  check_two_stale(session, before, model_before, false, name);
}

// TAP RESET SWEPT ACROSS THE TAKE OF A PACKET'S FIRST WORD

// A parallel FUSE_READ holds the root, and the fence keeps a TAP ring command in its framer until the
// root is free, so the injection takes the TAP packet's first word a fixed number of clocks after
// fuse_select falls. The sweep places trst_n relative to that fall.
struct TakePoint {
  bool multicast = false;
  int offset = 0;         // clocks from the predicted fall of fuse_select to the clock of trst_n falling
  uint64_t phase_ps = 0;  // within that clock
};

struct TakeResult {
  TakePoint point;
  int64_t seen = 0;  // clocks from the actual fall
  bool ran = false;
};

// A reset this many clocks before the root is free drops the packet in its framer, and one this many
// after it finds the packet answered
constexpr int64_t kSurelyBefore = 10;
constexpr int64_t kSurelyAfter = 200;

class TakeSweep {
 public:
  explicit TakeSweep(Session& session_in)
      : session(session_in), harness(session_in.harness), bridge(session_in.bridge),
        edges(std::make_shared<SelectEdges>()) {
    std::shared_ptr<SelectEdges> watch = edges;
    Harness* target = &harness;
    harness.every_cycle([watch, target] {
      const bool select = target->top().fuse_select;
      if (select && !watch->level) watch->rises.push_back(target->cycle());
      if (!select && watch->level) watch->falls.push_back(target->cycle());
      watch->level = select;
    });
  }

  // Length of one FUSE_READ from the rise to the fall of fuse_select
  void measure() {
    const size_t rises = edges->rises.size();
    session.ok(to_root(), TMB_OP_FUSE_READ, {5});
    harness.require(edges->rises.size() == rises + 1 && edges->falls.size() == rises + 1,
                    "FUSE_READ made " + number(static_cast<int64_t>(edges->rises.size() - rises)) +
                        " fuse transactions, expected 1");
    length = edges->falls.back() - edges->rises.back();
    counters = read_counters(session, "before the sweep");
    accepted_before = bridge.model().framers[kTapPort].counters.accepted;
  }

  void probe(const TakePoint& point) {
    const uint32_t route = point.multicast ? to_nodes(session.all_nodes()) : to_node(probes % session.nodes());
    const std::string name = std::string(point.multicast ? "multicast" : "unicast") + " NOP, trst_n " +
                             signed_number(point.offset) + " clocks and " + number(point.phase_ps) +
                             " ps from the end of the root command, probe " + number(probes);
    probes++;

    // A new session, so the packet carries sequence 0
    tap_reset(session, true, false);
    harness.require(bridge.outstanding(kTapPort) == 0 && bridge.peek_seq(kTapPort) == 0,
                    name + ": the session does not start empty at sequence 0");

    // All but the last word, then the last word held in Pause-DR until the root runs
    const Packet nop = bridge.request(route, TMB_OP_NOP, {}, kTapPort);
    const std::vector<uint32_t> words = nop.frame();
    bridge.send_words(std::vector<uint32_t>(words.begin(), words.end() - 1), kTapPort);
    const Packet read = bridge.request(to_root(), TMB_OP_FUSE_READ, {static_cast<uint32_t>(probes % 64)});
    const size_t rises = edges->rises.size();
    uint64_t predicted = 0;
    auto hold = [&] {
      bridge.send(read);
      harness.require(harness.wait_until([&] { return edges->rises.size() > rises; }, 20000),
                      name + ": FUSE_READ did not start");
      predicted = edges->rises[rises] + length;
    };
    bridge.send_words({words.back()}, kTapPort, hold);
    harness.require(harness.cycle() + 40 <= predicted,
                    name + ": the last word was written " + number(static_cast<int64_t>(harness.cycle()) -
                                                                   static_cast<int64_t>(predicted)) +
                        " clocks from the end of the root command");

    // TAP reset at the swept clock and phase
    const int64_t target = static_cast<int64_t>(predicted) + point.offset;
    harness.require(static_cast<int64_t>(harness.cycle()) < target, name + ": the sweep point has passed");
    harness.step(static_cast<uint64_t>(target - static_cast<int64_t>(harness.cycle())));
    harness.advance_ps(point.phase_ps);
    const uint64_t reset_cycle = harness.cycle();
    tap_reset(session, true, false);

    // Answers done: the ROOT_STATUS waits at the fence for the NOP when it was taken
    bridge.wait(read, 100000);
    harness.require(edges->falls.size() == rises + 1, name + ": fuse_select did not fall once");
    const int64_t seen = static_cast<int64_t>(reset_cycle) - static_cast<int64_t>(edges->falls.back());
    const Packet status = session.ok(to_root(), TMB_OP_ROOT_STATUS);
    harness.check(status.payload.size() == 4 && (status.payload[3] & 0xFu) == 0,
                  name + ": ROOT_STATUS shows " +
                      number(status.payload.size() == 4 ? status.payload[3] & 0xFu : 99) + " merge table entries in use");

    // Outcome: taken and answered (counted stale), or dropped in the framer (nothing counted), and the
    // packet stays counted in accepted either way
    const Packet now = read_counters(session, name);
    const int64_t stale = static_cast<int64_t>(now.payload[kTapStaleDrops]) - counters.payload[kTapStaleDrops];
    const int64_t accepted = static_cast<int64_t>(now.payload[kTapAccepted]) - counters.payload[kTapAccepted];
    const int64_t reset_drops = static_cast<int64_t>(now.payload[kTapResetDrops]) - counters.payload[kTapResetDrops];
    const uint32_t model_accepted = bridge.model().framers[kTapPort].counters.accepted;
    counters = now;
    harness.check(stale == 0 || stale == 1, name + ": TAP stale_drops rose by " + number(stale));
    harness.check(accepted == model_accepted - accepted_before,
                  name + ": TAP accepted rose by " + number(accepted) + ", the model's by " +
                      number(model_accepted - accepted_before));
    accepted_before = model_accepted;
    harness.check(reset_drops == 0, name + ": TAP reset_drops rose by " + number(reset_drops) +
                                        (stale ? " and its answer was counted stale" : ""));
    const bool ran = stale == 1;
    harness.check(ran || seen < kSurelyAfter, name + ": the packet was dropped in its framer " + number(seen) +
                                                  " clocks after the root command ended");
    harness.check(!ran || seen > -kSurelyBefore, name + ": the packet ran, though the reset came " + number(-seen) +
                                                     " clocks before the root command ended");
    results.push_back({point, seen, ran});

    // Three more resets bring the epoch of the packet back, and the same NOP with sequence 0 is answered
    for (int reset = 0; reset < 3; reset++) tap_reset(session, reset % 2 == 0, false);
    const Packet again = bridge.request(route, TMB_OP_NOP, {}, kTapPort);
    harness.require(again.seq() == 0, name + ": the repeated NOP does not carry sequence 0");
    bridge.send(again, kTapPort);
    harness.check(bridge.expect(again, 100000).has_value(),
                  name + ": the same NOP with sequence 0 was not answered after three more resets");
  }

  // A later reset finds the packet at least as far along, so each kind and phase changes outcome once
  void summary() {
    std::map<std::pair<bool, uint64_t>, std::vector<const TakeResult*>> runs;
    for (const TakeResult& result : results) runs[{result.point.multicast, result.point.phase_ps}].push_back(&result);
    std::map<bool, std::pair<int, int>> outcomes;
    for (auto& [key, list] : runs) {
      std::sort(list.begin(), list.end(), [](const TakeResult* a, const TakeResult* b) { return a->seen < b->seen; });
      std::string text;
      int changes = 0;
      for (size_t index = 0; index < list.size(); index++) {
        text += " " + signed_number(list[index]->seen) + (list[index]->ran ? ":ran" : ":dropped");
        if (index > 0 && list[index]->ran != list[index - 1]->ran) changes++;
        (list[index]->ran ? outcomes[key.first].first : outcomes[key.first].second)++;
      }
      const std::string kind = std::string(key.first ? "multicast" : "unicast") + " at " + number(key.second) + " ps";
      harness.note(kind + ", clocks from the end of the root command:" + text);
      harness.check(changes <= 1 && (list.empty() || !list.front()->ran || changes == 0),
                    kind + ": the outcome changes " + number(changes) + " times across the sweep");
    }
    for (bool multicast : {false, true}) {
      if (!outcomes.count(multicast)) continue;
      const auto [ran, dropped] = outcomes[multicast];
      harness.check(ran > 0 && dropped > 0, std::string(multicast ? "multicast" : "unicast") + ": " + number(ran) +
                                                " probes ran and " + number(dropped) +
                                                " were dropped, so the sweep did not cross the take");
    }
  }

  Session& session;
  Harness& harness;
  ModelBridge& bridge;
  std::shared_ptr<SelectEdges> edges;
  uint64_t length = 0;
  Packet counters;
  uint32_t accepted_before = 0;
  int probes = 0;
  std::vector<TakeResult> results;
};

// With far set, each phase adds a point well before the root command ends and one long after
std::vector<TakePoint> take_points(bool multicast, int earliest, int latest, const std::vector<uint64_t>& phases,
                                   bool far) {
  std::vector<TakePoint> points;
  for (uint64_t phase : phases) {
    for (int offset = earliest; offset <= latest; offset++) points.push_back({multicast, offset, phase});
    if (!far) continue;
    if (earliest > -kSurelyBefore - 2) points.push_back({multicast, static_cast<int>(-kSurelyBefore - 2), phase});
    points.push_back({multicast, static_cast<int>(kSurelyAfter) + 40, phase});
  }
  return points;
}

void take_sweep(Session& session, int earliest, int latest, const std::vector<uint64_t>& phases, bool far) {
  TakeSweep sweep(session);
  sweep.measure();
  std::vector<TakePoint> points = take_points(false, earliest, latest, phases, far);
  const std::vector<TakePoint> multicast = take_points(true, earliest, latest, phases, far);
  points.insert(points.end(), multicast.begin(), multicast.end());
  for (const TakePoint& point : points) sweep.probe(point);
  sweep.summary();
  sweep.harness.note("FUSE_READ holds the root for " + number(static_cast<int64_t>(sweep.length)) +
                     " clocks from the rise of fuse_select, " + number(sweep.probes) + " probes");
}

void setup(Session& session) {
  session.harness.set_tck_base_half_ps(kTckHalfPs);
  session.boot();
}

}  // namespace

// PACKET UNDER WAY AT THE RESET THAT MAKES THE TAP PORT WAIT

TMB_TEST(tap_epoch_wait_packet_under_way, 3000000) {
  Session session(harness);
  setup(session);
  echo_on_credits(session, {16, false, 90});
  echo_on_credits(session, {12, false, 90});
  echo_on_credits(session, {20, false, 100});
  harness.fuse_program_clocks(kProgramClocks);
  root_command_waiting(session, true, false);
  root_command_waiting(session, false, true);
  root_command_waiting(session, harness.options().seed % 2 == 0, false);
  session.finish();
}

// The new session's NOP waits in its framer while the parallel port's RUN_RA commands go on past it
TMB_TEST(tap_epoch_wait_nop_past_parallel, 1000000) {
  Session session(harness);
  setup(session);
  echo_on_credits(session, {16, false, 90, true});
  echo_on_credits(session, {20, true, 100, true});
  echo_on_credits(session, {16, true, 90});
  echo_on_credits(session, {20, true, 100});
  session.finish();
}

// TAP RESET ACROSS THE INJECTION'S TAKE OF A PACKET

TMB_TEST(tap_reset_take_sweep, 8000000) {
  Session session(harness);
  setup(session);
  const uint64_t period = Harness::kClockPeriodPs;
  take_sweep(session, -12, 30, {0, period / 4, period / 2, 3 * period / 4}, true);
  session.finish();
}

// SHORT FORMS FOR CI

TMB_TEST(tap_epoch_review_short, 1500000) {
  Session session(harness);
  setup(session);
  echo_on_credits(session, {16, false, 90});
  harness.fuse_program_clocks(kProgramClocks);
  root_command_waiting(session, harness.options().seed % 2 == 1, false);
  const uint64_t period = Harness::kClockPeriodPs;
  take_sweep(session, 10, 13, {harness.random_range(0, period / 2 - 1), period / 2 + harness.random_range(0, period / 2 - 1)},
             false);
  session.finish();
}
