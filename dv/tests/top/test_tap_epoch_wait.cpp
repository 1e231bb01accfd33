#include <algorithm>
#include <string>
#include <vector>

#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

constexpr uint64_t kProgramClocks = 1200;   // fuse_clk periods with fuse_busy high for each word
constexpr uint64_t kClocksPerFuseClock = 4;
constexpr uint64_t kTckHalfFastPs = 10000;  // 50 MHz
constexpr uint64_t kTckHalfSlowPs = 15500;  // 27 MHz once the driver's 3 ns of jitter is added
constexpr uint64_t kPulseShortPs = 2000;
constexpr uint64_t kPulseLongPs = 7000;
constexpr uint64_t kSelectWait = 100000;
constexpr uint64_t kRootWait = 400000;
constexpr uint64_t kRootToEgress = 200;  // after a parallel root answer, for the TAP answer formed ahead of it
constexpr uint64_t kScanClocks = 6000;
constexpr uint64_t kNopWait = 200000;
constexpr int kQuietScans = 10;

enum class Mix { kPin, kTms, kMixed };

struct WaitCase {
  int resets;
  Mix mix;
};

// First rise of fuse_select after the watch is armed, and the end of the first busy time after it
struct SelectWatch {
  bool armed = false;
  bool previous = false;
  uint64_t rise = 0;
  uint64_t busy_rise = 0;
  uint64_t busy_end = 0;
};

// One letter per reset: P for a trst_n pulse, T for five TCK with TMS high
std::string reset_kinds(Harness& harness, const WaitCase& item) {
  std::string kinds;
  for (int reset = 0; reset < item.resets; reset++) {
    if (item.mix == Mix::kPin) {
      kinds += 'P';
    } else if (item.mix == Mix::kTms) {
      kinds += 'T';
    } else {
      kinds += harness.chance(0.5) ? 'P' : 'T';
    }
  }
  if (item.mix == Mix::kMixed && item.resets > 1 && kinds.find_first_not_of(kinds[0]) == std::string::npos) {
    const size_t flipped = harness.random_range(0, kinds.size() - 1);
    kinds[flipped] = kinds[flipped] == 'P' ? 'T' : 'P';
  }
  return kinds;
}

void run_case(Session& session, SelectWatch& watch, const WaitCase& item) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();

  // BLANK FUSES AND BOOT
  harness.fuse_clear();
  std::fill(std::begin(bridge.model().fuse), std::end(bridge.model().fuse), uint64_t{0});
  const uint64_t tck_half = harness.random_range(kTckHalfFastPs, kTckHalfSlowPs);
  harness.set_tck_base_half_ps(tck_half);
  session.boot();
  const std::string kinds = reset_kinds(harness, item);
  const std::string name = std::to_string(item.resets) + " TAP resets " + kinds;
  harness.note(name + ", TCK half period " + std::to_string(tck_half) + " ps plus jitter");
  const uint32_t stale_before = bridge.model().stale_drops[kTapPort];

  // FUSE_PROGRAM FROM THE TAP
  harness.require(!harness.fuse_select(), name + ": fuse_select high before FUSE_PROGRAM");
  watch.rise = 0;
  watch.busy_rise = 0;
  watch.busy_end = 0;
  watch.armed = true;
  const Packet program = bridge.request(to_root(), TMB_OP_FUSE_PROGRAM, {}, kTapPort);
  bridge.send(program, kTapPort);
  harness.require(harness.wait_until([&] { return watch.rise != 0; }, kSelectWait),
                  name + ": fuse_select did not rise after FUSE_PROGRAM");
  harness.require(bridge.outstanding(kTapPort) == 1, name + ": FUSE_PROGRAM is not outstanding");
  bridge.tap_on_way(program, [&watch] { return watch.rise != 0 && watch.busy_end == 0; });

  // TAP RESETS WHILE THE ROOT PROGRAMS
  for (char kind : kinds) {
    harness.advance_ps(harness.random_range(0, Harness::kClockPeriodPs - 1));
    if (kind == 'P') {
      bridge.tap_reset_pin(harness.random_range(kPulseShortPs, kPulseLongPs));
    } else {
      bridge.tap_reset_tms();
    }
    tap.shift_ir(kIrPacket);
  }
  harness.note(name + ": resets ended " + std::to_string(harness.cycle() - watch.rise) +
               " clocks after fuse_select rose");
  harness.require(watch.busy_end == 0, name + ": the resets outlasted the first fuse word's busy time");
  harness.require(bridge.tap_waiting() == (item.resets % 4 == 0) && bridge.tap_wait_known(),
                  name + ": the model " + (bridge.tap_waiting() ? "waits" : "does not wait") + " after the resets");

  // PARALLEL ROOT_STATUS BEHIND THE FUSE_PROGRAM
  const Packet marker = bridge.request(to_root(), TMB_OP_ROOT_STATUS);
  bridge.send(marker);
  bridge.wait(marker, kRootWait);
  watch.armed = false;
  harness.step(kRootToEgress);
  bridge.tap_answers_at_egress();
  harness.require(bridge.model().stale_drops[kTapPort] == stale_before + 1,
                  name + ": the model counted " + std::to_string(bridge.model().stale_drops[kTapPort] - stale_before) +
                      " TAP stale drops");
  const uint64_t busy_clocks = watch.busy_end - watch.busy_rise;
  harness.note(name + ": ROOT_STATUS answered " + std::to_string(harness.cycle() - watch.rise) +
               " clocks after fuse_select rose, the first word busy for " + std::to_string(busy_clocks) + " clocks");
  harness.require(watch.busy_rise != 0 && watch.busy_end != 0 &&
                      busy_clocks + kClocksPerFuseClock >= kClocksPerFuseClock * kProgramClocks &&
                      busy_clocks <= kClocksPerFuseClock * (kProgramClocks + 1),
                  name + ": the first fuse word was busy for " + std::to_string(busy_clocks) + " clocks");

  // NO WORD OF THE OLD ANSWER
  std::vector<uint32_t> stray;
  const uint64_t scan_end = harness.cycle() + kScanClocks;
  while (harness.cycle() < scan_end) {
    const TapDriver::PacketScan scan = tap.packet_scan(false, 0, false);
    if (scan.out_valid) stray.push_back(scan.word);
  }
  harness.check(stray.empty(), name + ": " + std::to_string(stray.size()) +
                                   " words came out through PACKET before the NOP: " + describe_words(stray));

  // NOP WITH SEQUENCE 0
  harness.require(bridge.peek_seq(kTapPort) == 0, name + ": TAP sequence not 0 after the resets");
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const Packet nop = bridge.request(to_node(node), TMB_OP_NOP, {}, kTapPort);
  bridge.send(nop, kTapPort);
  harness.check(bridge.expect(nop, kNopWait).has_value(), name + ": the NOP was not answered");
  int late = 0;
  for (int scan = 0; scan < kQuietScans; scan++) late += tap.packet_scan(false, 0).out_valid;
  harness.check(late == 0, name + ": " + std::to_string(late) + " words came out after the NOP answer");

  // COUNTERS
  const int reader = harness.chance(0.5) ? kTapPort : kParallel;
  const Packet counters = session.ok(to_root(), TMB_OP_READ_COUNTERS, {}, reader);
  harness.require(counters.payload.size() == 20, name + ": READ_COUNTERS " + counters.describe());
  const Model& model = bridge.model();
  static const char* names[] = {"accepted",   "hunt_discards", "crc_errors", "header_errors", "seq_errors",
                                "duplicates", "addr_errors",   "timeouts",   "reset_drops"};
  for (int port : {kParallel, kTapPort}) {
    const PortCounters& want = model.framers[port].counters;
    const uint32_t values[] = {want.accepted,   want.hunt_discards, want.crc_errors,
                               want.header_errors, want.seq_errors, want.duplicates,
                               want.addr_errors, want.timeouts,     want.reset_drops};
    const std::string port_name = port == kParallel ? "parallel " : "TAP ";
    for (int index = 0; index < 9; index++) {
      const uint32_t seen = counters.payload[9 * port + index];
      harness.check(seen == values[index], name + ": " + port_name + names[index] + " is " + std::to_string(seen) +
                                               ", expected " + std::to_string(values[index]));
    }
    const uint32_t seen = counters.payload[18 + port];
    harness.check(seen == model.stale_drops[port], name + ": " + port_name + "stale_drops is " +
                                                       std::to_string(seen) + ", expected " +
                                                       std::to_string(model.stale_drops[port]));
  }

  // FUSES
  harness.check(!harness.fuse_busy(), name + ": fuse_busy still high at the end");
  harness.check(model.fuse[0] != 0 && model.fuse[TMB_FUSE_COPY_WORDS] != 0,
                name + ": the model's FUSE_PROGRAM programmed no header");
  for (int word = 0; word < 64; word++) {
    const uint64_t stored = harness.fuse_peek(word);
    harness.check(stored == model.fuse[word], name + ": fuse word " + std::to_string(word) + " holds " +
                                                  hex_word(stored) + ", expected " + hex_word(model.fuse[word]));
  }
  session.finish();
}

void run_cases(Harness& harness, const std::vector<WaitCase>& cases) {
  Session session(harness);
  SelectWatch watch;
  harness.every_cycle([&harness, &watch] {
    const bool select = harness.fuse_select();
    if (watch.armed && select && !watch.previous && watch.rise == 0) watch.rise = harness.cycle();
    watch.previous = select;
    if (!watch.armed || watch.rise == 0 || watch.busy_end != 0) return;
    const bool busy = harness.fuse_busy();
    if (busy && watch.busy_rise == 0) watch.busy_rise = harness.cycle();
    if (!busy && watch.busy_rise != 0) watch.busy_end = harness.cycle();
  });
  harness.fuse_program_clocks(static_cast<int>(kProgramClocks));
  for (const WaitCase& item : cases) run_case(session, watch, item);
}

}  // namespace

// TAP RESETS WHILE A TAP FUSE_PROGRAM HOLDS THE ROOT

// The counts that bring the epoch back run last, eight before four in the short form
TMB_TEST(tap_epoch_wait, 4000000) {
  std::vector<WaitCase> cases;
  const uint64_t seed = harness.options().seed;
  for (int resets : {1, 2, 3, 5, 6, 7, 9, 4, 8}) cases.push_back({resets, static_cast<Mix>((resets + seed) % 3)});
  run_cases(harness, cases);
}

TMB_TEST(tap_epoch_wait_short, 1000000) {
  const bool pin_first = harness.options().seed % 2 == 1;
  run_cases(harness, {{8, Mix::kMixed}, {4, pin_first ? Mix::kPin : Mix::kTms}, {4, pin_first ? Mix::kTms : Mix::kPin}});
}
