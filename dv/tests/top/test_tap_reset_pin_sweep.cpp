#include <algorithm>
#include <array>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "model_bridge.h"
#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

constexpr uint64_t kPeriodPs = Harness::kClockPeriodPs;
constexpr uint64_t kTrstLowPs = 30000;
constexpr uint64_t kSettle = 3000;           // clocks for a whole answer to reach the TAP side
constexpr uint64_t kWordInFramer = 200;      // clocks after its Update-DR by which a word has surely left the crossing
constexpr uint64_t kFetchMarginPs = 10000;   // a response removed this close before trst_n may still be counted
constexpr uint32_t kIdleLimit = 4000;        // TAP command idle limit of the timeout probes, in clocks
constexpr int kQuietScans = 4;               // idle scans that must find no word after the session's answers

enum class Kind { kCrc, kHeader, kSeq, kDuplicate, kAddress, kTimeout, kCounters, kRootStatus, kNop, kReadStatus };

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kCrc: return "bad CRC";
    case Kind::kHeader: return "header error";
    case Kind::kSeq: return "sequence error";
    case Kind::kDuplicate: return "duplicate";
    case Kind::kAddress: return "address error";
    case Kind::kTimeout: return "timeout";
    case Kind::kCounters: return "READ_COUNTERS to the root";
    case Kind::kRootStatus: return "ROOT_STATUS to the root";
    case Kind::kNop: return "NOP to a node";
    case Kind::kReadStatus: return "READ_STATUS to a node";
  }
  return "?";
}

std::array<uint32_t, 9> counter_words(const PortCounters& counters) {
  return {counters.accepted,   counters.hunt_discards, counters.crc_errors, counters.header_errors,
          counters.seq_errors, counters.duplicates,    counters.addr_errors, counters.timeouts,
          counters.reset_drops};
}

std::string describe_counters(const std::array<uint32_t, 9>& words) {
  static const char* names[] = {"accepted",   "hunt_discards", "crc_errors", "header_errors", "seq_errors",
                                "duplicates", "addr_errors",   "timeouts",   "reset_drops"};
  std::string text;
  for (int index = 0; index < 9; index++) {
    text += std::string(index ? " " : "") + names[index] + " " + std::to_string(words[index]);
  }
  return text;
}

struct Tally {
  int dropped = 0;       // the last word never reached the framer
  int answered_cut = 0;  // the response existed and was counted
  int answered_quiet = 0;  // the packet completed and nothing was counted
};

class PinSweep {
 public:
  explicit PinSweep(Harness& harness_in)
      : harness(harness_in),
        tap(harness_in.tap()),
        build(BuildConfig::by_name(harness_in.build().nodes == 16 ? "large" : "small")),
        model(build) {}

  void boot() {
    harness.power_up();
    harness.require(harness.wait_boot(200000), "no boot");
    model.boot();
    session("after boot");
    check_counters("after boot", std::nullopt);
  }

  // One probe: the packet of the kind goes in, and trst_n falls offset_ps after the Update-DR of its
  // last word
  void probe(Kind kind, uint64_t offset_ps, uint64_t phase_ps) {
    const std::string name = std::string(kind_name(kind)) + ", trst_n " + std::to_string(offset_ps) + " ps after " +
                             reference() + ", probe " + std::to_string(probes);
    probes++;
    FramerModel& framer = model.framers[kTapPort];
    std::vector<uint32_t> words = probe_words(kind);
    const uint32_t last = words.back();
    words.pop_back();
    send_tap(words, name);

    // The last word, with its update placed at a chosen phase of clk
    harness.advance_ps(phase_ps);
    const uint64_t gap = harness.cycle() - last_tap_cycle;
    timed_word(true, last, name);

    // The two outcomes the specification allows: the last word is lost in the reset, or the packet
    // completes and its response is dropped
    FramerModel dropped = framer;
    dropped.reset(true);
    FramerModel done = framer;
    std::vector<IngressEvent> events = done.word(last, gap);
    if (kind == Kind::kTimeout) events = done.idle(uint64_t{kIdleLimit} + 1);
    harness.require(events.size() == 1,
                    name + ": the model made " + std::to_string(events.size()) + " events of the packet");
    done.reset(true);
    const uint64_t complete_ps = kind == Kind::kTimeout ? uint64_t{kIdleLimit} * kPeriodPs : 0;
    const bool answered_long_ago = idle_edge && offset_ps >= complete_ps + kSettle * kPeriodPs;
    const uint64_t update_ps = harness.time_ps();
    const uint64_t update_cycle = wait_after_update(offset_ps);

    // A response that has surely reached the TAP side is seen in STATUS before the reset
    if (answered_long_ago) {
      tap.clock(false, false);  // Run-Test/Idle
      const Packet answer = predicted_answer(events.front());
      const uint32_t waiting = (tap.read_status() >> TMB_STATUS_RESPONSE_WORDS_SHIFT) & TMB_STATUS_COUNT_MASK;
      harness.check(waiting == answer.payload.size() + 4, name + ": STATUS bits 23:16 read " + std::to_string(waiting) +
                                                             " before the reset, expected " +
                                                             std::to_string(answer.payload.size() + 4));
    }
    const uint64_t reset_cycle = harness.cycle();
    tap.reset_pin(kTrstLowPs);

    // The model takes the completed outcome, and the counter check swaps in the other one when the
    // design shows it
    Outcome outcome;
    outcome.done_delta = difference(counter_words(done.counters), counter_words(framer.counters));
    outcome.dropped_delta = difference(counter_words(dropped.counters), counter_words(framer.counters));
    framer.word(last, gap);
    if (kind == Kind::kTimeout) framer.idle(uint64_t{kIdleLimit} + 1);
    framer.reset(true);
    if (!idle_edge) {
      // The word is written at the rising TCK edge that leaves Update-DR, so a trst_n before it loses the word
      outcome.need_dropped = true;
    } else if (kind == Kind::kTimeout) {
      // The idle limit counts from the word's arrival at the framer, which follows its update, and the
      // reset reaches the framer a few clocks after trst_n falls
      outcome.need_dropped = reset_cycle + 8 <= update_cycle + kIdleLimit;
      outcome.need_done = reset_cycle >= update_cycle + kIdleLimit + 64;
    } else {
      outcome.need_done = reset_cycle >= update_cycle + kWordInFramer;
    }
    outcome.stale_low = answered_long_ago ? 1 : 0;
    outcome.stale_high = 1;

    session(name);

    const bool was_done = check_counters(name, outcome);
    Tally& tally = tallies[kind];
    if (!was_done) {
      tally.dropped++;
    } else if (last_stale_delta) {
      tally.answered_cut++;
    } else {
      tally.answered_quiet++;
    }
    if (verbose) {
      harness.note(name + ": update at " + std::to_string(update_ps) + " ps, reference at cycle " +
                   std::to_string(update_cycle) + ", trst_n at cycle " + std::to_string(reset_cycle) + ", " +
                   (was_done ? "completed" : "dropped") +
                   ", stale_drops rose by " + std::to_string(last_stale_delta));
    }
  }

  // The response of a probe is fetched in part or whole, and trst_n falls offset_ps after the Update-DR
  // that fetched its last word taken
  void fetch_probe(Kind kind, int fetch_words, uint64_t offset_ps) {
    const std::string name = std::string(kind_name(kind)) + " with " + std::to_string(fetch_words) +
                             " words fetched, trst_n " + std::to_string(offset_ps) + " ps after " + reference() +
                             " of the last fetch, probe " + std::to_string(probes);
    probes++;
    FramerModel& framer = model.framers[kTapPort];
    const std::vector<uint32_t> words = probe_words(kind);
    std::vector<IngressEvent> events = send_tap(words, name);
    harness.require(events.size() == 1, name + ": the model made " + std::to_string(events.size()) + " events");
    const std::vector<uint32_t> answer = predicted_answer(events.front()).frame();
    const int whole = static_cast<int>(answer.size());
    const int take = std::min(fetch_words, whole);
    harness.step(kSettle);

    // Fetch, the last scan timed
    tap.idle(16);
    std::vector<uint32_t> fetched;
    for (int word = 0; word < take; word++) {
      TapDriver::PacketScan scan;
      if (word + 1 < take) {
        scan = tap.packet_scan(false, 0, false);
      } else {
        scan = timed_word(false, 0, name);
      }
      harness.require(scan.out_valid, name + ": no answer word in fetch scan " + std::to_string(word));
      fetched.push_back(scan.word);
    }
    harness.check(std::equal(fetched.begin(), fetched.end(), answer.begin()),
                  name + ": fetched words " + describe_words(fetched) + " are not the start of " +
                      describe_words(answer));
    const uint64_t update_ps = harness.time_ps();
    wait_after_update(offset_ps);
    const uint64_t since_update_ps = harness.time_ps() - update_ps;
    tap.reset_pin(kTrstLowPs);
    framer.reset(true);

    session(name);

    Outcome outcome;
    outcome.need_done = true;
    // The last word leaves the outbound FIFO at the rising TCK edge that leaves Update-DR, so with TCK
    // held in Update-DR the response is still whole in the block. With idle_edge the offset counts from
    // that edge.
    const bool cut = take < whole || !idle_edge;
    outcome.stale_low = cut ? 1 : 0;
    outcome.stale_high = cut || offset_ps < kFetchMarginPs ? 1 : 0;
    check_counters(name, outcome);
    if (verbose) {
      harness.note(name + ": trst_n " + std::to_string(since_update_ps) + " ps after the update, stale_drops rose by " +
                   std::to_string(last_stale_delta));
    }
  }

  // Idle limit of the TAP port's command packets, through the parallel port
  void set_tap_idle(bool enabled) {
    const uint32_t parallel = TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET;
    const uint32_t tap_word = enabled ? TMB_IDLE_SCAN_ENABLE | TMB_IDLE_COMMAND_ENABLE | kIdleLimit : parallel;
    parallel_command(TMB_OP_SET_IDLE, {parallel, tap_word}, "SET_IDLE");
  }

  void summary() {
    for (const auto& [kind, tally] : tallies) {
      harness.note(std::string(kind_name(kind)) + ": " + std::to_string(tally.dropped) + " last words dropped, " +
                   std::to_string(tally.answered_cut) + " responses cut and counted, " +
                   std::to_string(tally.answered_quiet) + " completed with nothing counted");
    }
    harness.note(std::to_string(probes) + " probes");
  }

  bool verbose = false;
  bool idle_edge = true;  // the update is followed by the edge into Run-Test/Idle

 private:
  struct Outcome {
    std::array<uint32_t, 9> done_delta{};     // TAP counters of the probe when the packet completed
    std::array<uint32_t, 9> dropped_delta{};  // and when its last word was dropped
    bool need_done = false;
    bool need_dropped = false;
    uint32_t stale_low = 0;
    uint32_t stale_high = 0;
  };

  static std::array<uint32_t, 9> difference(const std::array<uint32_t, 9>& high, const std::array<uint32_t, 9>& low) {
    std::array<uint32_t, 9> result{};
    for (int index = 0; index < 9; index++) result[index] = high[index] - low[index];
    return result;
  }

  std::vector<uint32_t> probe_words(Kind kind) {
    FramerModel& framer = model.framers[kTapPort];
    const uint32_t seq = framer.expected_seq;
    const int node = static_cast<int>(probes % static_cast<uint64_t>(build.nodes));
    switch (kind) {
      case Kind::kCrc: {
        std::vector<uint32_t> words = Packet::request(to_node(node), TMB_OP_NOP, seq, {}).frame();
        words.back() ^= 1u << (probes % 32);
        return words;
      }
      case Kind::kHeader: {
        // The header is refused at the command word, so the packet ends there
        std::vector<uint32_t> words = Packet::request(to_node(node), TMB_OP_NOP, seq, {}).frame();
        words[2] |= 1u << 4;
        words.resize(3);
        return words;
      }
      case Kind::kSeq: return Packet::request(to_node(node), TMB_OP_NOP, (seq + 5) & 255u, {}).frame();
      case Kind::kDuplicate: return Packet::request(to_node(node), TMB_OP_NOP, (seq + 255) & 255u, {}).frame();
      case Kind::kAddress: return Packet::request(to_root(), TMB_OP_NOP, seq, {}).frame();
      case Kind::kTimeout: {
        std::vector<uint32_t> words = Packet::request(to_node(node), TMB_OP_NOP, seq, {}).frame();
        words.resize(3);
        return words;
      }
      case Kind::kCounters: return Packet::request(to_root(), TMB_OP_READ_COUNTERS, seq, {}).frame();
      case Kind::kRootStatus: return Packet::request(to_root(), TMB_OP_ROOT_STATUS, seq, {}).frame();
      case Kind::kNop: return Packet::request(to_node(node), TMB_OP_NOP, seq, {}).frame();
      case Kind::kReadStatus: return Packet::request(to_node(node), TMB_OP_READ_STATUS, seq, {}).frame();
    }
    return {};
  }

  Packet predicted_answer(const IngressEvent& event) {
    if (event.kind == IngressEvent::kError) return event.packet;
    Packet answer = model.execute(event.packet);
    answer.port = kTapPort;
    return answer;
  }

  // Sends TAP words, repeating a word until a scan reserves a slot, and feeds the model
  std::vector<IngressEvent> send_tap(const std::vector<uint32_t>& words, const std::string& name) {
    std::vector<IngressEvent> events;
    for (uint32_t word : words) {
      int scans = 0;
      while (!tap.packet_scan(true, word).in_ready) {
        harness.require(++scans < 2000, name + ": PACKET refused a word for 2,000 scans");
      }
      const uint64_t gap = last_tap_cycle ? harness.cycle() - last_tap_cycle : 1;
      last_tap_cycle = harness.cycle();
      for (IngressEvent& event : model.framers[kTapPort].word(word, gap)) events.push_back(event);
    }
    return events;
  }

  const char* reference() const {
    return idle_edge ? "the Run-Test/Idle edge after the update" : "the update with TCK held in Update-DR";
  }

  // Waits offset_ps from the update with TCK stopped in Update-DR, or with idle_edge from the rising
  // TCK edge into Run-Test/Idle that follows it, and returns the cycle of that update or edge. TCK is
  // left low unless trst_n is due within the edge's high half.
  uint64_t wait_after_update(uint64_t offset_ps) {
    if (!idle_edge) {
      const uint64_t cycle = harness.cycle();
      harness.advance_ps(offset_ps);
      return cycle;
    }
    harness.set_tap(false, false, false);
    harness.advance_ps(harness.tck_half_ps());
    harness.set_tap(true, false, false);
    const uint64_t cycle = harness.cycle();
    const uint64_t high_ps = harness.tck_half_ps();
    if (offset_ps < high_ps) {
      harness.advance_ps(offset_ps);
      return cycle;
    }
    harness.advance_ps(high_ps);
    harness.set_tap(false, false, false);
    harness.advance_ps(offset_ps - high_ps);
    return cycle;
  }

  // A PACKET scan that stops in Update-DR with TCK low, right after the update edge, so that trst_n can
  // be placed against it. A refused word is sent again by a whole scan.
  TapDriver::PacketScan timed_word(bool in_valid, uint32_t word, const std::string& name) {
    const uint64_t shifted = (uint64_t{word} << 2) | (uint64_t{in_valid} << 1);
    for (int attempt = 0;; attempt++) {
      harness.require(attempt < 2000, name + ": PACKET refused the timed word for 2,000 scans");
      tap.select(kIrPacket);
      tap.idle(0);
      tap.clock(true, false);   // Select-DR
      tap.clock(false, false);  // Capture-DR
      tap.clock(false, false);  // Shift-DR
      uint64_t captured = 0;
      for (int bit = 0; bit < kPacketDrBits; bit++) {
        if (tap.clock(bit + 1 == kPacketDrBits, (shifted >> bit) & 1)) captured |= uint64_t{1} << bit;
      }
      tap.clock(true, false);  // Update-DR
      TapDriver::PacketScan scan;
      scan.in_ready = captured & 1;
      scan.out_valid = (captured >> 1) & 1;
      scan.word = static_cast<uint32_t>(captured >> 2);
      if (in_valid && !in_ready_or_retry(scan)) continue;
      if (in_valid) last_tap_cycle = harness.cycle();
      return scan;
    }
  }

  bool in_ready_or_retry(const TapDriver::PacketScan& scan) {
    if (scan.in_ready) return true;
    harness.check(!scan.out_valid, "a response word came out while the timed word was refused");
    tap.clock(false, false);  // Run-Test/Idle
    return false;
  }

  // The first session after a reset: a packet that fails a check gets one error response, and a good
  // one gets its answer, both from sequence 0; then nothing more comes out
  void session(const std::string& name) {
    const size_t errors = tap.errors().size();
    harness.require(tap.packets().empty(), name + ": TAP responses left before the session");
    const int node = static_cast<int>(sessions % static_cast<uint64_t>(build.nodes));
    std::vector<uint32_t> bad = Packet::request(to_node(node), TMB_OP_NOP, 0, {}).frame();
    switch (sessions % 3) {
      case 0: bad.back() ^= 0x00010000u; break;
      case 1: bad[2] |= 1u << 5; break;
      default: bad = Packet::request(to_node(build.nodes), TMB_OP_NOP, 0, {}).frame(); break;
    }
    const uint32_t node_opcode = sessions % 2 ? TMB_OP_READ_STATUS : TMB_OP_NOP;
    const Packet good = sessions % 3 == 2 ? Packet::request(to_root(), TMB_OP_ROOT_STATUS, 0, {})
                                          : Packet::request(to_node(node), node_opcode, 0, {});
    sessions++;

    for (const bool is_bad : {true, false}) {
      const std::vector<IngressEvent> events = send_tap(is_bad ? bad : good.frame(), name);
      harness.require(events.size() == 1, name + ": the model made " + std::to_string(events.size()) +
                                              " events of the session's packet");
      harness.require((events.front().kind == IngressEvent::kError) == is_bad,
                      name + ": the model judged the session's packet " + events.front().packet.describe());
      const Packet want = predicted_answer(events.front());
      const std::optional<wire::Packet> seen = tap.wait_response(600);
      if (!harness.check(seen.has_value(), name + ": no response to the session's " +
                                               (is_bad ? "bad packet" : "request") + " after the reset, expected " +
                                               want.describe())) {
        recover(name);
        return;
      }
      const Packet got = from_wire(*seen, kTapPort);
      if (!harness.check(got == want, name + ": session " + (is_bad ? "error response " : "answer ") + got.describe() +
                                          ", expected " + want.describe())) {
        recover(name);
        return;
      }
    }
    for (int scan = 0; scan < kQuietScans; scan++) {
      harness.check(!tap.packet_scan(false, 0, false).out_valid,
                    name + ": a word came out after the session's answers");
    }
    harness.check(tap.packets().empty() && tap.errors().size() == errors,
                  name + ": stray TAP words after the reset" +
                      (tap.errors().size() > errors ? " (" + tap.errors().back() + ")" : std::string()));
  }

  // After a failed session the TAP and the model's TAP framer start again, so the sweep goes on
  void recover(const std::string& name) {
    failures++;
    harness.require(failures < 4, name + ": too many failing probes, the sweep stops");
    tap.reset_pin(kTrstLowPs);
    harness.step(kSettle);
    tap.idle(400);
    while (!tap.packets().empty()) tap.packets().pop_front();
    model.framers[kTapPort].reset(true);
    resync = true;
  }

  // READ_COUNTERS from the parallel port: the TAP counters show one of the probe's outcomes, stale_drops
  // rose within the bounds, and then every word equals the model's answer. Returns true when the probe's
  // packet completed.
  bool check_counters(const std::string& name, const std::optional<Outcome>& outcome) {
    const Packet request = Packet::request(to_root(), TMB_OP_READ_COUNTERS, parallel_seq++, {});
    harness.port_in().send(request.frame());
    const std::optional<wire::Packet> response = harness.wait_response(20000);
    harness.require(response.has_value(), name + ": no READ_COUNTERS response");
    const Packet seen = from_wire(*response, kParallel);
    harness.require(seen.payload.size() == 20, name + ": READ_COUNTERS " + seen.describe());

    FramerModel& framer = model.framers[kTapPort];
    std::array<uint32_t, 9> tap_seen{};
    std::copy(seen.payload.begin() + 9, seen.payload.begin() + 18, tap_seen.begin());
    bool done = true;
    last_stale_delta = seen.payload[19] - model.stale_drops[kTapPort];
    if (resync) {
      // Counts after a failed probe are taken as seen, to keep the sweep going
      resync = false;
      framer.counters = PortCounters{tap_seen[0], tap_seen[1], tap_seen[2], tap_seen[3], tap_seen[4],
                                     tap_seen[5], tap_seen[6], tap_seen[7], tap_seen[8]};
      model.stale_drops[kTapPort] = seen.payload[19];
    } else if (outcome) {
      const std::array<uint32_t, 9> as_done = counter_words(framer.counters);
      std::array<uint32_t, 9> as_dropped{};
      for (int index = 0; index < 9; index++) {
        as_dropped[index] = as_done[index] - outcome->done_delta[index] + outcome->dropped_delta[index];
      }
      done = tap_seen == as_done;
      const bool dropped = tap_seen == as_dropped && !done;
      harness.check(done || dropped, name + ": TAP counters " + describe_counters(tap_seen) +
                                         " match neither outcome: packet completed " + describe_counters(as_done) +
                                         ", last word dropped " + describe_counters(as_dropped));
      harness.check(!outcome->need_done || !dropped,
                    name + ": the last word was dropped, though the reset came long after it");
      harness.check(!outcome->need_dropped || !done, name + ": the packet completed before its idle limit ran out");
      if (dropped) {
        framer.counters = PortCounters{as_dropped[0], as_dropped[1], as_dropped[2], as_dropped[3], as_dropped[4],
                                       as_dropped[5], as_dropped[6], as_dropped[7], as_dropped[8]};
      }
      const uint32_t low = done ? outcome->stale_low : 0;
      const uint32_t high = done ? outcome->stale_high : 0;
      harness.check(last_stale_delta >= low && last_stale_delta <= high,
                    name + ": TAP stale_drops rose by " + std::to_string(last_stale_delta) + ", expected " +
                        std::to_string(low) + (high != low ? " to " + std::to_string(high) : std::string()) + " (" +
                        (done ? "packet completed" : "last word dropped") + ")");
      // Out of bounds the count is taken as seen, after the error, so later probes are judged alone
      model.stale_drops[kTapPort] = seen.payload[19];
    } else {
      harness.check(last_stale_delta == 0, name + ": TAP stale_drops rose by " + std::to_string(last_stale_delta));
      model.stale_drops[kTapPort] = seen.payload[19];
    }

    const std::vector<Packet> predicted = model.receive(kParallel, request.frame());
    harness.require(predicted.size() == 1, name + ": the model did not answer READ_COUNTERS");
    harness.check(predicted.front() == seen, name + ": READ_COUNTERS " + seen.describe() + ", expected " +
                                                 predicted.front().describe());
    return done;
  }

  void parallel_command(uint32_t opcode, const std::vector<uint32_t>& payload, const std::string& name) {
    const Packet request = Packet::request(to_root(), opcode, parallel_seq++, payload);
    harness.port_in().send(request.frame());
    const std::optional<wire::Packet> response = harness.wait_response(20000);
    harness.require(response.has_value(), name + ": no response");
    const std::vector<Packet> predicted = model.receive(kParallel, request.frame());
    harness.require(predicted.size() == 1, name + ": the model did not answer");
    harness.check(predicted.front() == from_wire(*response, kParallel),
                  name + ": " + response->describe() + ", expected " + predicted.front().describe());
  }

  Harness& harness;
  TapDriver& tap;
  BuildConfig build;
  Model model;
  uint8_t parallel_seq = 0;
  uint64_t last_tap_cycle = 0;
  uint64_t probes = 0;
  uint64_t sessions = 0;
  int failures = 0;
  bool resync = false;
  uint32_t last_stale_delta = 0;
  std::map<Kind, Tally> tallies;
};

struct FetchCase {
  Kind kind;
  int words;  // words fetched before the reset, past the length for the whole response
};

struct SweepPlan {
  std::vector<Kind> kinds;
  std::vector<uint64_t> offsets;          // trst_n after the update of the last word, or the edge after it
  std::vector<uint64_t> timeout_offsets;  // the same for timeouts, which come an idle limit later
  std::vector<FetchCase> fetches;
  std::vector<uint64_t> fetch_offsets;    // the same after the last fetch scan
  bool idle_edge = true;
};

// A fine sweep from first_ps, then a window widened in coarse steps
std::vector<uint64_t> sweep_offsets(uint64_t first_ps, uint64_t fine_end_ps, uint64_t step_ps, uint64_t coarse_end_ps) {
  std::vector<uint64_t> offsets;
  for (uint64_t offset = first_ps; offset <= fine_end_ps; offset += step_ps) offsets.push_back(offset);
  for (uint64_t width = (fine_end_ps - first_ps) * 3 / 2; first_ps + width <= coarse_end_ps; width = width * 3 / 2) {
    offsets.push_back(first_ps + width);
  }
  return offsets;
}

void run_plan(Harness& harness, const SweepPlan& plan) {
  PinSweep sweep(harness);
  sweep.verbose = std::getenv("TMB_SWEEP_VERBOSE") != nullptr;
  sweep.idle_edge = plan.idle_edge;
  sweep.boot();

  // Each probe's update lands at a new phase of clk
  uint64_t phase = harness.random_range(0, kPeriodPs - 1);
  auto next_phase = [&phase] {
    phase = (phase + 977) % kPeriodPs;
    return phase;
  };

  for (Kind kind : plan.kinds) {
    if (kind != Kind::kTimeout) {
      for (uint64_t offset : plan.offsets) sweep.probe(kind, offset, next_phase());
      continue;
    }
    sweep.set_tap_idle(true);
    for (uint64_t offset : plan.timeout_offsets) sweep.probe(kind, offset, next_phase());
    sweep.set_tap_idle(false);
  }
  for (const FetchCase& fetch : plan.fetches) {
    for (uint64_t offset : plan.fetch_offsets) sweep.fetch_probe(fetch.kind, fetch.words, offset);
  }
  sweep.summary();
}

constexpr uint64_t kClock = kPeriodPs;
const uint64_t kLimitPs = uint64_t{kIdleLimit} * kPeriodPs;
const uint64_t kLatePs = (kSettle + 200) * kPeriodPs;

}  // namespace

// FRAMER ERROR RESPONSES

TMB_TEST(tap_reset_pin_sweep_errors, 20000000) {
  SweepPlan plan;
  plan.kinds = {Kind::kCrc, Kind::kHeader, Kind::kSeq, Kind::kDuplicate, Kind::kAddress};
  plan.offsets = sweep_offsets(0, 30 * kClock, 1700, kLatePs);
  run_plan(harness, plan);
}

TMB_TEST(tap_reset_pin_sweep_timeout, 10000000) {
  SweepPlan plan;
  plan.kinds = {Kind::kTimeout};
  plan.timeout_offsets = sweep_offsets(kLimitPs - 20 * kClock, kLimitPs + 40 * kClock, 1700, kLimitPs + kLatePs);
  run_plan(harness, plan);
}

// ANSWERS OF THE ROOT AND OF A NODE

TMB_TEST(tap_reset_pin_sweep_answers, 25000000) {
  SweepPlan plan;
  plan.kinds = {Kind::kCounters, Kind::kRootStatus, Kind::kNop, Kind::kReadStatus};
  plan.offsets = sweep_offsets(0, 50 * kClock, 1700, kLatePs);
  run_plan(harness, plan);
}

// RESPONSES FETCHED IN PART OR WHOLE

TMB_TEST(tap_reset_pin_sweep_fetch, 10000000) {
  SweepPlan plan;
  plan.fetches = {{Kind::kCrc, 1}, {Kind::kNop, 5}, {Kind::kCrc, 99}, {Kind::kNop, 99}};
  plan.fetch_offsets = sweep_offsets(0, 14000, 1100, 2000000);
  run_plan(harness, plan);
}

// TCK STOPPED IN UPDATE-DR UNTIL THE RESET

TMB_TEST(tap_reset_pin_update_held, 3000000) {
  SweepPlan plan;
  plan.idle_edge = false;
  plan.kinds = {Kind::kCrc, Kind::kReadStatus};
  plan.offsets = {0, 3000, 9000, 30000, 300000};
  plan.fetches = {{Kind::kNop, 3}, {Kind::kReadStatus, 12}};
  plan.fetch_offsets = {12000, 1000000};
  run_plan(harness, plan);
}

// SHORT VARIANTS FOR CI

TMB_TEST(tap_reset_pin_sweep_short, 3000000) {
  SweepPlan plan;
  plan.kinds = {Kind::kCrc, Kind::kAddress, Kind::kReadStatus};
  plan.offsets = {0, 4100, 7600, 11000, 1000000};
  plan.fetches = {{Kind::kNop, 3}};
  plan.fetch_offsets = {5000};
  run_plan(harness, plan);
}

TMB_TEST(tap_reset_pin_fetch_whole, 1000000) {
  SweepPlan plan;
  plan.idle_edge = false;
  plan.fetches = {{Kind::kCrc, 99}};
  plan.fetch_offsets = {12000, 1000000};
  run_plan(harness, plan);
}
