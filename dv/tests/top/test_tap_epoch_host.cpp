#include <algorithm>
#include <cstddef>
#include <cstdlib>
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
constexpr size_t kTapCounters = 9;
constexpr size_t kAccepted = 0;
constexpr size_t kResetDrops = 8;
constexpr size_t kParallelStaleDrops = 18;
constexpr size_t kTapStaleDrops = 19;

// Ingress sizes of the specification
constexpr int kEgressWords = 128;
constexpr int kInboundWords = 8;
constexpr int kResponseFrame = 4;  // sync, route, command and CRC

constexpr int kRunRaCommands = 16;
constexpr uint64_t kLeaveFramer = 200;
constexpr uint64_t kOldCommandCycles = 400000;
constexpr uint64_t kRootToEgress = 200;  // after a root answer is formed, for it to reach the egress

// WAIT BOUND
// Once the old answer has reached the egress, the first packet of the new session leaves its framer,
// crosses the injection, the ring and the egress, and its first word enters the outbound FIFO. On the
// ring a command leaves a node in the clock after its last word and a response crosses a node in two
// clocks, and the specification leaves the clocks of the root, the node controller and the egress
// open. We allow 400 clocks for all of it, several times what the ring's figures add up to. The host
// sees the word in a PACKET capture at least twelve TCK edges later, so three scans cover the scan
// under way, the capture's age and the next scan. The old answer leaves the root right after the
// read-back of the last fuse word, which ends with fuse_select falling.
constexpr uint64_t kAnswerClocks = 400;
constexpr int kAnswerScans = 3;

std::string number(uint64_t value) { return std::to_string(value); }

std::string signed_number(int64_t value) { return (value > 0 ? "+" : "") + std::to_string(value); }

// Edges of fuse_select and the rise of boot_done, seen after every clock
struct PinWatch {
  bool select = false;
  std::vector<uint64_t> rises;
  std::vector<uint64_t> falls;
  bool boot_done = false;
  uint64_t boot_cycle = 0;  // first clock with boot_done high since the last clear
  uint64_t boot_tck = 0;    // TCK rising edges before it
  uint64_t words_mark = ~uint64_t{0};
  uint64_t first_word = 0;  // clock whose edge took the first parallel word past words_mark
};

// One TAP packet request as sent, with the cycle of the scan that wrote its last word
struct TapRequest {
  Packet packet;
  uint64_t last_update = 0;
};

class HostBench {
 public:
  explicit HostBench(Harness& harness_in)
      : harness(harness_in), session(harness_in), bridge(session.bridge), tap(harness_in.tap()),
        pins(std::make_shared<PinWatch>()) {
    std::shared_ptr<PinWatch> watch = pins;
    Harness* target = &harness;
    harness.every_cycle([watch, target] {
      const bool select = target->top().fuse_select;
      if (select && !watch->select) watch->rises.push_back(target->cycle());
      if (!select && watch->select) watch->falls.push_back(target->cycle());
      watch->select = select;
      const bool booted = target->top().boot_done;
      if (booted && !watch->boot_done) {
        watch->boot_cycle = target->cycle();
        watch->boot_tck = target->tap().tck_cycles();
      }
      watch->boot_done = booted;
      if (!watch->first_word && target->port_in().words_sent() > watch->words_mark) watch->first_word = target->cycle();
    });
  }

  Harness& harness;
  Session session;
  ModelBridge& bridge;
  TapDriver& tap;
  std::shared_ptr<PinWatch> pins;
  uint64_t scan_cycles = 0;   // longest PACKET scan so far, from Run-Test/Idle with PACKET selected
  uint64_t first_answer = 0;  // cycle of the first scan since mark() that fetched a word
  int resets_done = 0;

  // PACKET SCANS
  TapDriver::PacketScan scan(bool in_valid, uint32_t word, const std::function<void()>& in_pause = nullptr) {
    const uint64_t start = harness.cycle();
    const bool plain = !in_pause && tap.instruction() == kIrPacket && tap.state() == TapState::kRunTestIdle;
    const TapDriver::PacketScan result = tap.packet_scan(in_valid, word, true, in_pause);
    if (plain) scan_cycles = std::max(scan_cycles, harness.cycle() - start);
    if (result.out_valid && !first_answer) first_answer = harness.cycle();
    bridge.poll();
    return result;
  }

  void mark() { first_answer = 0; }

  // Sends words, each repeated until PACKET takes it. Returns the index of the first word refused, or
  // -1, and counts the refused scans.
  int send(const std::vector<uint32_t>& words, int& refusals, const std::function<void()>& hold_last = nullptr) {
    int first_refused = -1;
    for (size_t index = 0; index < words.size(); index++) {
      const bool last = index + 1 == words.size();
      for (int attempt = 0;; attempt++) {
        harness.require(attempt < 20000, "PACKET refused a word for 20,000 scans");
        if (scan(true, words[index], last && attempt == 0 ? hold_last : nullptr).in_ready) break;
        refusals++;
        if (first_refused < 0) first_refused = static_cast<int>(index);
      }
      bridge.tap_word_written(words[index], harness.cycle());
    }
    return first_refused;
  }

  TapRequest send_request(uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {},
                          const std::function<void()>& hold_last = nullptr) {
    TapRequest request{bridge.request(route, opcode, std::move(payload), kTapPort), 0};
    int refusals = 0;
    send(request.packet.frame(), refusals, hold_last);
    request.last_update = harness.cycle();
    return request;
  }

  // Fetch scans until every TAP answer is in
  void fetch_all(const std::string& name, uint64_t max_cycles = 600000) {
    const uint64_t limit = harness.cycle() + max_cycles;
    while (bridge.outstanding(kTapPort) > 0) {
      harness.require(harness.cycle() < limit, name + ": " + number(bridge.outstanding(kTapPort)) +
                                                   " TAP answers missing after " + number(max_cycles) + " cycles");
      scan(false, 0);
    }
  }

  // TAP RESETS
  // Resets alternate, starting with a trst_n pulse of 2 to 7 ns, then five TCK with TMS high.
  // With outstanding_left the outstanding answers stay owed until they reach the egress, otherwise the
  // model forgets them, as the reset drops their packets in the framer.
  void reset(bool outstanding_left) {
    if (!outstanding_left) bridge.forget_outstanding(kTapPort, true);
    if (resets_done % 2 == 0) {
      bridge.tap_reset_pin(harness.random_range(2000, 7000));
    } else {
      bridge.tap_reset_tms();
    }
    resets_done++;
  }

  // SETUP
  void boot() {
    session.boot();
    resets_done = 0;
  }

  // A spare row on each of the first arrays, so that FUSE_PROGRAM programs 1 + 2 x count words per copy
  void repair(int count) {
    for (int array = 0; array < count; array++) {
      session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_WRITE_REPAIR, {(1u << 12) | 5u, 0});
    }
  }

  // Fuse transactions of one FUSE_PROGRAM of the signature in force: n words programmed into each copy
  // and read back from both
  int program_transactions() const { return 4 * signature_words; }
  int signature_words = 1;

  // Cycle of the last fall of fuse_select in a FUSE_PROGRAM whose first transaction is rises[first]
  std::optional<uint64_t> program_end(size_t first) const {
    const size_t last = first + program_transactions() - 1;
    if (pins->falls.size() <= last) return std::nullopt;
    return pins->falls[last];
  }

  void wait_rises(size_t count, const std::string& name) {
    harness.require(harness.wait_until([&] { return pins->rises.size() >= count; }, 100000),
                    name + ": no fuse transaction began");
  }

  // READ_COUNTERS from the parallel port, compared with the model's TAP counts and both stale counts
  void check_counters(const std::string& name) {
    const Packet counters = session.ok(to_root(), TMB_OP_READ_COUNTERS);
    harness.require(counters.payload.size() == 20, name + ": READ_COUNTERS " + counters.describe());
    const PortCounters& model = bridge.model().framers[kTapPort].counters;
    const std::pair<size_t, uint32_t> expected[] = {
        {kTapCounters + kAccepted, model.accepted},
        {kTapCounters + kResetDrops, model.reset_drops},
        {kParallelStaleDrops, bridge.model().stale_drops[kParallel]},
        {kTapStaleDrops, bridge.model().stale_drops[kTapPort]},
    };
    const char* names[] = {"TAP accepted", "TAP reset_drops", "parallel stale_drops", "TAP stale_drops"};
    for (size_t index = 0; index < 4; index++) {
      const uint32_t seen = counters.payload[expected[index].first];
      harness.check(seen == expected[index].second, name + ": " + names[index] + " is " + number(seen) + ", expected " +
                                                        number(expected[index].second));
    }
  }

  // The TAP answers that arrived since `from` are those of the requests, in their order
  void check_order(const std::string& name, size_t from, const std::vector<Packet>& requests) {
    const auto& arrivals = bridge.arrivals(kTapPort);
    std::string seen;
    for (size_t index = from; index < arrivals.size(); index++) {
      seen += std::string(seen.empty() ? "" : ", ") + opcode_name(arrivals[index].first) + " " +
              number(arrivals[index].second);
    }
    std::string want;
    bool same = arrivals.size() - from == requests.size();
    for (size_t index = 0; index < requests.size(); index++) {
      const Packet& request = requests[index];
      want += std::string(want.empty() ? "" : ", ") + opcode_name(request.opcode()) + " " + number(request.seq());
      if (same && (arrivals[from + index].first != request.opcode() || arrivals[from + index].second != request.seq())) {
        same = false;
      }
    }
    harness.check(same, name + ": TAP answers in the order " + seen + ", expected " + want);
  }

  // The first answer of the new session came after the old answer left and within the bound
  void check_answer_time(const std::string& name, uint64_t old_end, uint64_t last_update) {
    harness.require(first_answer != 0, name + ": no TAP answer was fetched");
    harness.check(first_answer > old_end, name + ": a TAP answer word came out " + number(old_end - first_answer) +
                                              " clocks before the old command ended");
    const uint64_t reference = std::max(old_end, last_update);
    const uint64_t bound = kAnswerClocks + kAnswerScans * scan_cycles;
    harness.check(first_answer <= reference + bound,
                  name + ": the first answer came " + number(first_answer - reference) +
                      " clocks after the old command ended or the packet was complete, bound " + number(bound));
    harness.note(name + ": first answer " + number(first_answer - reference) + " clocks after the reference, bound " +
                 number(bound));
  }
};

// Words that PACKET takes while the TAP port waits with an empty egress: the framer takes every word up to
// the command word of the first packet whose reservation does not fit, and the inbound FIFO fills behind
// it. The packets here are short, so the store (68 words) never fills first.
int words_until_full(const std::vector<Packet>& packets) {
  int taken = 0;
  int reserved = 0;
  for (const Packet& packet : packets) {
    const int reservation = opcode_info(packet.opcode()).max_response + kResponseFrame;
    if (reserved + reservation > kEgressWords) return taken + 3 + kInboundWords;
    reserved += reservation;
    taken += static_cast<int>(packet.frame().size());
  }
  return -1;
}

// OLD COMMANDS

// A FUSE_PROGRAM from the TAP, alone at the root or waiting behind one from the parallel port, and the
// index of its first fuse transaction among the rises of fuse_select
struct OldProgram {
  std::optional<Packet> parallel;
  size_t first_rise = 0;
};

OldProgram start_program(HostBench& bench, bool behind_parallel, const std::string& name) {
  OldProgram old;
  const size_t rises = bench.pins->rises.size();
  if (behind_parallel) {
    old.parallel = bench.bridge.request(to_root(), TMB_OP_FUSE_PROGRAM);
    bench.bridge.send(*old.parallel);
    bench.wait_rises(rises + 1, name);
    old.first_rise = rises + bench.program_transactions();
  } else {
    old.first_rise = rises;
  }
  const Packet program = bench.send_request(to_root(), TMB_OP_FUSE_PROGRAM).packet;
  bench.harness.step(kLeaveFramer);
  bench.harness.require(bench.bridge.outstanding(kTapPort) == 1, name + ": the TAP FUSE_PROGRAM is not outstanding");
  const size_t first = old.first_rise;
  bench.bridge.tap_on_way(program, [&bench, first] { return !bench.program_end(first); });
  return old;
}

// Waits for the old command's last fuse transaction and returns the clock in which fuse_select fell
uint64_t program_end(HostBench& bench, const OldProgram& old, const std::string& name) {
  std::optional<uint64_t> end;
  bench.harness.require(bench.harness.wait_until([&] { return (end = bench.program_end(old.first_rise)).has_value(); },
                                                 kOldCommandCycles),
                        name + ": the old FUSE_PROGRAM did not end");
  if (old.parallel) bench.harness.check(bench.bridge.wait(*old.parallel, 400000).status() == TMB_ST_OK,
                                        name + ": parallel FUSE_PROGRAM");
  if (bench.harness.cycle() < *end + kRootToEgress) bench.harness.step(*end + kRootToEgress - bench.harness.cycle());
  bench.bridge.tap_answers_at_egress();
  return *end;
}

bool program_running(HostBench& bench, const OldProgram& old) { return !bench.program_end(old.first_rise); }

// FRAMER FILLED DURING THE WAIT

// Packets after four resets while the old TAP FUSE_PROGRAM runs. The first two reservations leave no
// room for the third, so the framer stops at its header, the inbound FIFO fills behind it and PACKET
// refuses the next word until the old answer has gone.
void fill_during_wait(HostBench& bench, bool behind_parallel) {
  Harness& harness = bench.harness;
  const std::string name = std::string("packets during the wait, TAP FUSE_PROGRAM") +
                           (behind_parallel ? " behind a parallel one" : "");
  const OldProgram old = start_program(bench, behind_parallel, name);
  bench.reset(true);
  for (int index = 1; index < 4; index++) bench.reset(false);
  harness.require(program_running(bench, old), name + ": the old FUSE_PROGRAM ended during the resets");

  // Framer intake, once the crossing has been cleared after the last reset
  ModelBridge& bridge = bench.bridge;
  bench.tap.idle(40);
  harness.require(bridge.peek_seq(kTapPort) == 0, name + ": TAP sequence not 0 after the resets");
  const std::vector<Packet> requests{
      bridge.request(to_node(0, 1u), TMB_OP_READ_FAIL, {0}, kTapPort),
      bridge.request(to_node(0), TMB_OP_ECHO, {}, kTapPort),
      bridge.request(to_node(0), TMB_OP_ECHO, {}, kTapPort),
      bridge.request(to_root(), TMB_OP_ROOT_STATUS, {}, kTapPort),
      bridge.request(to_node(0), TMB_OP_NOP, {}, kTapPort),
  };
  std::vector<uint32_t> words;
  for (const Packet& request : requests) {
    const std::vector<uint32_t> frame = request.frame();
    words.insert(words.end(), frame.begin(), frame.end());
  }
  const int full = words_until_full(requests);
  harness.require(full > 0 && full < static_cast<int>(words.size()), name + ": the packets do not fill the framer");

  const size_t arrivals = bridge.arrivals(kTapPort).size();
  bench.mark();
  int refusals = 0;
  const int first_refused = bench.send(words, refusals);
  harness.check(first_refused == full, name + ": PACKET first refused word " + number(first_refused) +
                                           ", expected word " + number(full) + " (framer and inbound FIFO full)");
  harness.require(refusals > 0, name + ": the old FUSE_PROGRAM ended before the framer was full");
  harness.note(name + ": " + number(refusals) + " refused scans");

  // Answers after the wait, in order, from sequence 0
  bench.fetch_all(name);
  const uint64_t old_end = program_end(bench, old, name);
  bench.check_order(name, arrivals, requests);
  bench.check_answer_time(name, old_end, 0);
  bench.check_counters(name);
}

// RING ANSWER IN FLIGHT

// A TAP node command queued at node 0 behind RUN_RA commands from the parallel port, each of which
// keeps the node for 41 clocks per array, then TAP resets. The parallel port's commands during the
// wait go on.
void ring_in_flight(HostBench& bench, uint32_t opcode, int resets) {
  Harness& harness = bench.harness;
  ModelBridge& bridge = bench.bridge;
  Session& session = bench.session;
  const std::string name = std::string("TAP ") + opcode_name(opcode) + " behind RUN_RA at node 0, " + number(resets) +
                           " resets";

  // Every array of node 0 DONE after a raw-view run
  session.configure(to_node(0), {march_element(TMB_ORDER_UP, {kW0})});
  session.start(to_node(0, 0xF), start_flags(false, true, false, TMB_BG_SOLID));
  session.run({0, 1, 2, 3}, 400000);

  // The TAP command's CRC word is held in Pause-DR until the RUN_RA queue is in, so that the command
  // leaves its framer right behind the queue
  const size_t parallel_base = bridge.arrivals(kParallel).size();
  std::vector<Packet> analyses;
  auto queue = [&] {
    harness.port_in().gap = 0;
    for (int index = 0; index < kRunRaCommands; index++) {
      analyses.push_back(bridge.request(to_node(0, 0xF), TMB_OP_RUN_RA));
      bridge.send(analyses.back());
    }
    harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 20000),
                    name + ": the RUN_RA commands did not go in");
    harness.step(60);
    harness.port_in().gap = 0.25;
  };
  bench.send_request(to_node(0), opcode, {}, queue);
  const Packet marker = analyses.back();
  bench.tap.idle(8);

  // Resets while the command waits at node 0
  const uint64_t first_reset = harness.cycle();
  bench.reset(true);
  for (int index = 1; index < resets; index++) bench.reset(false);
  auto position = [&](const Packet& request) {
    const auto& list = bridge.arrivals(kParallel);
    const auto key = std::make_pair(request.opcode(), static_cast<uint8_t>(request.seq()));
    return std::find(list.begin() + static_cast<std::ptrdiff_t>(parallel_base), list.end(), key) - list.begin();
  };
  auto arrived = [&](const Packet& request) {
    return position(request) < static_cast<std::ptrdiff_t>(bridge.arrivals(kParallel).size());
  };
  harness.require(!arrived(marker), name + ": node 0 answered the last RUN_RA during the resets, " +
                                        number(harness.cycle() - first_reset) + " clocks");

  // The parallel port during the wait: ring commands to other nodes answered before node 0 is free,
  // and a root command after the ring commands ahead of it
  const Packet nop = bridge.request(to_node(1), TMB_OP_NOP);
  const Packet status = bridge.request(to_node(session.nodes() - 1), TMB_OP_READ_STATUS);
  const Packet root = bridge.request(to_root(), TMB_OP_ROOT_STATUS);
  for (const Packet* request : {&nop, &status, &root}) bridge.send(*request);
  harness.require(harness.wait_until([&] { return arrived(nop) && arrived(status); }, 20000),
                  name + ": parallel ring commands during the wait not answered");
  harness.check(!arrived(marker), name + ": the parallel ring commands were answered after node 0 was free");
  bridge.wait(marker, 100000);
  bridge.wait(root, 100000);
  harness.check(position(root) > position(marker),
                name + ": the parallel ROOT_STATUS was answered before the RUN_RA ahead of it");
  for (size_t index = 0; index + 1 < analyses.size(); index++) bridge.wait(analyses[index], 100000);

  // The root command waited for the old command's answer at node 0
  harness.step(kRootToEgress);
  bridge.tap_answers_at_egress();

  // The new session from sequence 0, with nothing of the old answer
  harness.require(bridge.peek_seq(kTapPort) == 0, name + ": TAP sequence not 0 after the resets");
  const size_t arrivals = bridge.arrivals(kTapPort).size();
  std::vector<Packet> requests;
  bench.mark();
  const TapRequest first = bench.send_request(to_node(0), TMB_OP_NOP);
  requests.push_back(first.packet);
  requests.push_back(bench.send_request(to_node(0), TMB_OP_READ_STATUS).packet);
  bench.fetch_all(name);
  bench.check_order(name, arrivals, requests);
  bench.check_counters(name);
  harness.port_in().gap = 0.25;
}

// A TAP NOP sent while a parallel FUSE_PROGRAM runs. The fence keeps a TAP ring command in its framer,
// so four resets drop it there: no answer, no stale drop, and no wait after them.
void ring_behind_fence(HostBench& bench) {
  Harness& harness = bench.harness;
  ModelBridge& bridge = bench.bridge;
  const std::string name = "TAP NOP behind a parallel FUSE_PROGRAM, 4 resets";
  const size_t rises = bench.pins->rises.size();
  const Packet program = bridge.request(to_root(), TMB_OP_FUSE_PROGRAM);
  bridge.send(program);
  bench.wait_rises(rises + 1, name);
  bench.send_request(to_node(0), TMB_OP_NOP);
  bench.tap.idle(8);
  for (int index = 0; index < 4; index++) bench.reset(false);
  OldProgram old;
  old.first_rise = rises;
  harness.require(program_running(bench, old), name + ": the parallel FUSE_PROGRAM ended during the resets");

  const size_t arrivals = bridge.arrivals(kTapPort).size();
  bench.mark();
  const TapRequest request = bench.send_request(to_node(0), TMB_OP_NOP);
  bench.fetch_all(name);
  const uint64_t end = *bench.program_end(rises);
  harness.check(bridge.wait(program, 100000).status() == TMB_ST_OK, name + ": parallel FUSE_PROGRAM");
  bench.check_order(name, arrivals, {request.packet});
  bench.check_answer_time(name, end, request.last_update);
  bench.check_counters(name);
}

// RESETS DURING THE WAIT

// What the host sends after each TAP reset while the old FUSE_PROGRAM runs, before the next reset
enum class Between { kNothing, kRootStatus, kNop };

struct ResetSchedule {
  int resets = 0;
  std::vector<Between> sent;  // after reset 1, 2, ...; missing entries send nothing
};

// The TAP port waits after reset k when a response still on its way carries epoch k mod 4 (the old
// command carries 0). A TAP ROOT_STATUS sent with no wait leaves its framer and waits for the root, and
// its answer is then owed. A NOP is a ring command, which the fence of the running FUSE_PROGRAM keeps
// in its framer, and so is every packet sent while the port waits.
void resets_during_wait(HostBench& bench, const ResetSchedule& schedule) {
  Harness& harness = bench.harness;
  ModelBridge& bridge = bench.bridge;
  std::string plan;
  for (size_t index = 0; index < schedule.sent.size(); index++) {
    if (schedule.sent[index] == Between::kNothing) continue;
    plan += std::string(", ") + (schedule.sent[index] == Between::kNop ? "NOP" : "ROOT_STATUS") + " after reset " +
            number(index + 1);
  }
  const std::string name = number(schedule.resets) + " resets" + plan;
  const OldProgram old = start_program(bench, false, name);

  std::vector<int> owed{0};
  bool left = true;  // the TAP packets outstanding have left the framer
  for (int reset = 1; reset <= schedule.resets; reset++) {
    bench.reset(left);
    const int epoch = reset % 4;
    const bool waiting = std::find(owed.begin(), owed.end(), epoch) != owed.end();
    const Between what = reset <= static_cast<int>(schedule.sent.size()) ? schedule.sent[reset - 1] : Between::kNothing;
    left = false;
    if (reset == schedule.resets) break;
    if (what == Between::kRootStatus) {
      const Packet status = bench.send_request(to_root(), TMB_OP_ROOT_STATUS).packet;
      left = !waiting;
      if (left) {
        owed.push_back(epoch);
        bridge.tap_on_way(status, [&bench, &old] { return program_running(bench, old); });
      }
    } else if (what == Between::kNop) {
      bench.send_request(to_node(0), TMB_OP_NOP);
    }
    bench.tap.idle(8);
    harness.require(program_running(bench, old), name + ": the old FUSE_PROGRAM ended after reset " + number(reset));
  }

  // The new session
  const bool waiting = std::find(owed.begin(), owed.end(), schedule.resets % 4) != owed.end();
  harness.note(name + ": " + (waiting ? "wait" : "no wait") + " expected after the last reset, " +
               number(owed.size() - 1) + " ROOT_STATUS answers owed besides the old one");
  const size_t arrivals = bridge.arrivals(kTapPort).size();
  bench.mark();
  std::vector<Packet> requests;
  const TapRequest first = bench.send_request(to_node(0), TMB_OP_NOP);
  requests.push_back(first.packet);
  requests.push_back(bench.send_request(to_root(), TMB_OP_ROOT_STATUS).packet);
  bench.fetch_all(name);
  const uint64_t end = program_end(bench, old, name);
  bench.check_order(name, arrivals, requests);
  bench.check_answer_time(name, end, first.last_update);
  bench.check_counters(name);
}

// CORE RESET DURING THE WAIT

void core_reset_during_wait(HostBench& bench) {
  Harness& harness = bench.harness;
  ModelBridge& bridge = bench.bridge;
  const std::string name = "core reset during the wait";
  const OldProgram old = start_program(bench, false, name);
  bench.reset(true);
  for (int index = 1; index < 4; index++) bench.reset(false);

  // A whole packet and a partial one in the framer
  bench.send_request(to_root(), TMB_OP_ROOT_STATUS);
  const std::vector<uint32_t> words = bridge.request(to_node(0), TMB_OP_NOP, {}, kTapPort).frame();
  int partial = 0;
  bench.send(std::vector<uint32_t>(words.begin(), words.begin() + 2), partial);
  harness.require(program_running(bench, old), name + ": the old FUSE_PROGRAM ended before the core reset");

  // Core reset. TCK runs through it, so that no capture after the release shows the status from before
  // it, and both ports offer a packet from the release on.
  bridge.core_reset_assert();
  bench.tap.idle(16);
  harness.step(harness.random_range(2, 40));
  bench.pins->boot_done = false;
  bench.pins->boot_cycle = 0;
  bench.pins->first_word = 0;
  bench.pins->words_mark = harness.port_in().words_sent();
  bridge.core_reset_release();
  const uint64_t release_tck = bench.tap.tck_cycles();
  harness.port_in().gap = 0;
  const Packet parallel_nop = bridge.request(to_node(1), TMB_OP_NOP);
  bridge.send(parallel_nop);

  // PACKET scans from the release. The capture is made at the third rising TCK edge of a scan.
  // in_ready may be 1 only once boot_done has risen before that edge, and must be 1 once boot_done
  // has been high since before the twelfth edge ahead of it and no reset has ended in the last 32.
  const Packet tap_nop = bridge.request(to_node(0), TMB_OP_NOP, {}, kTapPort);
  const std::vector<uint32_t> frame = tap_nop.frame();
  bool taken = false;
  int scans = 0;
  while (!taken) {
    harness.require(++scans < 4000, name + ": PACKET never ready after the core reset");
    const uint64_t capture = bench.tap.tck_cycles() + 3;
    const TapDriver::PacketScan result = bench.scan(true, frame[0]);
    const PinWatch& pins = *bench.pins;
    const bool booted = pins.boot_cycle != 0 && pins.boot_tck < capture;
    harness.check(!result.out_valid, name + ": a response word came through PACKET after the core reset");
    harness.check(!result.in_ready || booted, name + ": PACKET in_ready captured as 1 before boot_done rose");
    if (booted && capture >= pins.boot_tck + 13 && capture >= release_tck + 33) {
      harness.check(result.in_ready, name + ": PACKET refused the first word in a scan that the capture rules allow, " +
                                         number(capture - pins.boot_tck) + " TCK edges after boot_done");
    }
    taken = result.in_ready;
  }
  bridge.tap_word_written(frame[0], harness.cycle());

  // The parallel port took its first word in the first clock with boot_done high
  const PinWatch& pins = *bench.pins;
  harness.require(pins.boot_cycle != 0 && pins.first_word != 0, name + ": boot_done or the first parallel word not seen");
  harness.check(pins.first_word == pins.boot_cycle + 1,
                name + ": the parallel port took its first word " +
                    signed_number(static_cast<int64_t>(pins.first_word) - static_cast<int64_t>(pins.boot_cycle)) +
                    " clocks from the edge that raised boot_done, expected at the next edge");
  harness.note(name + ": boot " + number(pins.boot_cycle) + ", first PACKET word taken in scan " + number(scans));
  int refusals = 0;
  bench.send(std::vector<uint32_t>(frame.begin() + 1, frame.end()), refusals);
  bench.fetch_all(name);
  bridge.wait(parallel_nop);
  harness.port_in().gap = 0.25;

  // Both ports go on, the TAP with no wait
  bench.session.ok(to_node(0), TMB_OP_READ_STATUS, {}, kTapPort);
  bench.session.ok(to_root(), TMB_OP_ROOT_STATUS, {}, kTapPort);
  bench.session.ok(to_node(0), TMB_OP_READ_STATUS);
  bench.check_counters(name);
  bench.resets_done = 0;
}

// END OF THE WAIT

// The first new packet's first or last word written by a scan held in Pause-DR, so that the write
// falls `offset` TCK cycles from the predicted end of the old FUSE_PROGRAM (the last fall of
// fuse_select). The prediction uses the length of an earlier FUSE_PROGRAM of the same signature.
struct SweepPoint {
  bool last_word = false;
  int offset = 0;
};

void sweep_point(HostBench& bench, const SweepPoint& point, uint64_t program_length, double tck_clocks,
                 std::vector<int64_t>& seen) {
  Harness& harness = bench.harness;
  ModelBridge& bridge = bench.bridge;
  const std::string name = std::string(point.last_word ? "last" : "first") + " word " + signed_number(point.offset) +
                           " TCK from the end of the wait";
  const OldProgram old = start_program(bench, false, name);
  bench.reset(true);
  for (int index = 1; index < 4; index++) bench.reset(false);
  bench.tap.idle(40);

  const Packet nop = bridge.request(to_node(0), TMB_OP_NOP, {}, kTapPort);
  const std::vector<uint32_t> words = nop.frame();
  const size_t held = point.last_word ? words.size() - 1 : 0;
  int refusals = 0;
  if (held > 0) bench.send(std::vector<uint32_t>(words.begin(), words.begin() + held), refusals);

  // Held in Pause-DR: the word is written at the third rising TCK edge after the hold ends
  uint64_t predicted_end = 0;
  auto hold = [&] {
    bench.wait_rises(old.first_rise + 1, name);
    predicted_end = bench.pins->rises[old.first_rise] + program_length;
    const double target = static_cast<double>(predicted_end) + point.offset * tck_clocks - 2.5 * tck_clocks;
    harness.require(static_cast<double>(harness.cycle()) <= target,
                    name + ": the held scan reached Pause-DR after its target");
    while (static_cast<double>(harness.cycle()) < target) harness.step();
  };
  const size_t arrivals = bridge.arrivals(kTapPort).size();
  bench.mark();
  const TapDriver::PacketScan scan = bench.scan(true, words[held], hold);
  harness.require(scan.in_ready, name + ": PACKET refused the held word");
  bridge.tap_word_written(words[held], harness.cycle());
  const uint64_t written = harness.cycle() - static_cast<uint64_t>(tck_clocks / 2);  // the scan ends half a TCK after
  if (held + 1 < words.size()) bench.send(std::vector<uint32_t>(words.begin() + held + 1, words.end()), refusals);
  const uint64_t last_update = harness.cycle();

  bench.fetch_all(name);
  const uint64_t end = program_end(bench, old, name);
  const int64_t miss = static_cast<int64_t>(end) - static_cast<int64_t>(predicted_end);
  harness.require(static_cast<double>(std::abs(miss)) <= tck_clocks,
                  name + ": the FUSE_PROGRAM ended " + signed_number(miss) + " clocks from the prediction");
  seen.push_back(static_cast<int64_t>(written) - static_cast<int64_t>(end));
  bench.check_order(name, arrivals, {nop});
  bench.check_answer_time(name, end, last_update);
}

// Runs the sweep points after a FUSE_PROGRAM that measures the length of the signature's program
void end_of_wait_sweep(HostBench& bench, const std::vector<SweepPoint>& points) {
  Harness& harness = bench.harness;
  const std::string name = "sweep over the end of the wait";
  const size_t first = bench.pins->rises.size();
  const uint64_t tck_before = bench.tap.tck_cycles();
  const uint64_t cycle_before = harness.cycle();
  bench.session.ok(to_root(), TMB_OP_FUSE_PROGRAM, {}, kTapPort);
  const double tck_clocks =
      static_cast<double>(harness.cycle() - cycle_before) / static_cast<double>(bench.tap.tck_cycles() - tck_before);
  const std::optional<uint64_t> end = bench.program_end(first);
  harness.require(end.has_value() && bench.pins->rises.size() == first + bench.program_transactions(),
                  name + ": FUSE_PROGRAM made " + number(bench.pins->rises.size() - first) + " fuse transactions, expected " +
                      number(bench.program_transactions()));
  const uint64_t length = *end - bench.pins->rises[first];

  std::vector<int64_t> seen;
  for (const SweepPoint& point : points) sweep_point(bench, point, length, tck_clocks, seen);
  std::string offsets;
  for (int64_t value : seen) offsets += " " + signed_number(value);
  harness.note(name + ": FUSE_PROGRAM " + number(length) + " clocks from its first transaction, " +
               std::to_string(tck_clocks).substr(0, 5) + " clocks per TCK, held word written at" + offsets +
               " clocks from its end");
  bench.check_counters(name);
}

std::vector<SweepPoint> sweep_points(bool last_word, int earliest, int latest) {
  std::vector<SweepPoint> points;
  for (int offset = earliest; offset <= latest; offset++) points.push_back({last_word, offset});
  return points;
}

}  // namespace

// TAP PORT WAIT AFTER A RESET THAT BRINGS BACK AN OWED EPOCH

TMB_TEST(tap_epoch_wait_host, 3000000) {
  HostBench bench(harness);
  bench.boot();
  bench.repair(15);
  bench.signature_words = 31;

  fill_during_wait(bench, true);
  ring_in_flight(bench, TMB_OP_NOP, 4);
  end_of_wait_sweep(bench, {{true, -3}, {true, 0}});
  bench.session.finish();
}

TMB_TEST(tap_epoch_wait_fill, 6000000) {
  HostBench bench(harness);
  bench.boot();
  bench.repair(15);
  bench.signature_words = 31;
  fill_during_wait(bench, false);
  fill_during_wait(bench, true);
  bench.session.finish();
}

TMB_TEST(tap_epoch_wait_ring, 6000000) {
  HostBench bench(harness);
  bench.boot();
  ring_in_flight(bench, TMB_OP_NOP, 4);
  ring_in_flight(bench, TMB_OP_READ_STATUS, 4);
  ring_in_flight(bench, TMB_OP_NOP, 8);
  bench.repair(15);
  bench.signature_words = 31;
  ring_behind_fence(bench);
  bench.session.finish();
}

TMB_TEST(tap_epoch_wait_resets, 12000000) {
  HostBench bench(harness);
  bench.boot();
  bench.repair(15);
  bench.signature_words = 31;
  const std::vector<ResetSchedule> schedules{
      {5, {Between::kNothing, Between::kNothing, Between::kNothing, Between::kRootStatus}},
      {6, {Between::kNothing, Between::kNothing, Between::kNothing, Between::kRootStatus, Between::kRootStatus}},
      {7,
       {Between::kNothing, Between::kNothing, Between::kNothing, Between::kRootStatus, Between::kRootStatus,
        Between::kNop}},
      {9,
       {Between::kNothing, Between::kNothing, Between::kNothing, Between::kRootStatus, Between::kNop, Between::kNothing,
        Between::kNothing, Between::kRootStatus}},
      {9, {Between::kNothing, Between::kNothing, Between::kNothing, Between::kRootStatus, Between::kRootStatus}},
  };
  for (const ResetSchedule& schedule : schedules) {
    bench.resets_done = 0;
    resets_during_wait(bench, schedule);
  }
  bench.session.finish();
}

TMB_TEST(tap_epoch_wait_core_reset, 4000000) {
  HostBench bench(harness);
  bench.boot();
  bench.repair(15);
  bench.signature_words = 31;
  bench.session.ok(to_root(), TMB_OP_FUSE_PROGRAM);
  core_reset_during_wait(bench);
  bench.session.finish();
}

TMB_TEST(tap_epoch_wait_sweep, 20000000) {
  HostBench bench(harness);
  bench.boot();
  bench.repair(3);
  bench.signature_words = 7;
  std::vector<SweepPoint> points = sweep_points(true, -16, 2);
  const std::vector<SweepPoint> first = sweep_points(false, -16, 2);
  points.insert(points.end(), first.begin(), first.end());
  end_of_wait_sweep(bench, points);
  bench.session.finish();
}
