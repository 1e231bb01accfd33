#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

constexpr uint64_t kResetLowPs = 20000;
constexpr int kIdleBetweenResets = 2;  // TCK cycles in Run-Test/Idle
constexpr uint64_t kBootStart = 20000;
constexpr uint64_t kLeaveFramer = 60;
constexpr uint64_t kRootToHost = 200;  // root answer to parallel arrival, several times over
constexpr uint64_t kAnswerSettle = 3000;
constexpr int kQuietScans = 10;  // the longest old answer and two more

// Which old TAP answer is still on its way when the resets come
enum class Held {
  kTapBoot,         // FUSE_BOOT from the TAP, answered when boot ends
  kBehindParallel,  // TAP ROOT_STATUS waiting at the injection behind a parallel FUSE_BOOT
};

struct EpochCase {
  Held held;
  int resets;
};

std::string case_name(const EpochCase& item) {
  return std::string(item.held == Held::kTapBoot ? "TAP FUSE_BOOT" : "TAP ROOT_STATUS behind parallel FUSE_BOOT") +
         ", " + std::to_string(item.resets) + " TAP resets";
}

// PACKET scans with nothing to send; returns the scans that fetched a word
int fetch_words(Harness& harness, int scans) {
  TapDriver& tap = harness.tap();
  tap.idle(16);
  int words = 0;
  for (int scan = 0; scan < scans; scan++) {
    if (tap.packet_scan(false, 0).out_valid) words++;
  }
  return words;
}

void run_case(Session& session, const EpochCase& item) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  const std::string name = case_name(item);
  session.boot();

  // OLD REQUEST
  std::optional<Packet> parallel_boot;
  Packet old;
  if (item.held == Held::kTapBoot) {
    old = bridge.request(to_root(), TMB_OP_FUSE_BOOT, {}, kTapPort);
    bridge.send(old, kTapPort);
  } else {
    // The CRC word is held back until the parallel FUSE_BOOT holds the root
    old = bridge.request(to_root(), TMB_OP_ROOT_STATUS, {}, kTapPort);
    std::vector<uint32_t> words = old.frame();
    const uint32_t crc_word = words.back();
    words.pop_back();
    bridge.send_words(words, kTapPort);
    parallel_boot = bridge.request(to_root(), TMB_OP_FUSE_BOOT);
    bridge.send(*parallel_boot);
    harness.require(harness.wait_until([&] { return harness.fuse_select(); }, kBootStart),
                    name + ": the parallel FUSE_BOOT did not start");
    bridge.send_words({crc_word}, kTapPort);
  }
  harness.step(kLeaveFramer);
  harness.require(bridge.outstanding(kTapPort) == 1, name + ": the old TAP request is not outstanding");

  // The old answer is formed only once the root is free again, which the marker below shows to come
  // after the resets
  bool root_free_seen = false;
  bridge.tap_on_way(old, [&root_free_seen] { return !root_free_seen; });

  // TAP RESETS
  for (int reset = 0; reset < item.resets; reset++) {
    bridge.tap_reset_pin(kResetLowPs);
    tap.idle(kIdleBetweenResets);
  }
  const uint64_t last_reset = harness.cycle();
  harness.require(bridge.tap_waiting() == (item.resets % 4 == 0) && bridge.tap_wait_known(),
                  name + ": the model " + (bridge.tap_waiting() ? "waits" : "does not wait") + " after the resets");

  // ROOT FREE AGAIN
  // A parallel root command behind the old one is answered only after it, so a late answer shows
  // that the old answer was formed after the last reset
  const Packet marker = bridge.request(to_root(), TMB_OP_ROOT_STATUS);
  bridge.send(marker);
  if (parallel_boot) {
    harness.check(bridge.wait(*parallel_boot, 400000).status() == TMB_ST_OK, name + ": parallel FUSE_BOOT refused");
  }
  bridge.wait(marker, 400000);
  const uint64_t root_free = harness.cycle();
  harness.require(root_free > last_reset + kRootToHost,
                  name + ": the root was free " + std::to_string(root_free - last_reset) +
                      " clocks after the last reset, so the old answer may have been queued before it");
  harness.note(name + ": root free " + std::to_string(root_free - last_reset) + " clocks after the last reset");
  harness.step(kRootToHost);
  root_free_seen = true;
  bridge.tap_answers_at_egress();
  harness.require(bridge.model().stale_drops[kTapPort] == 1,
                  name + ": the model counted " + std::to_string(bridge.model().stale_drops[kTapPort]) +
                      " TAP stale drops");
  harness.step(kAnswerSettle);

  // NO WORD OF THE OLD ANSWER
  const int old_words = fetch_words(harness, kQuietScans);
  harness.check(old_words == 0, name + ": " + std::to_string(old_words) + " words of the old answer came out");

  // NEW SESSION
  harness.require(bridge.peek_seq(kTapPort) == 0, name + ": TAP sequence not 0 after the resets");
  const Packet nop = bridge.request(to_node(0), TMB_OP_NOP, {}, kTapPort);
  bridge.send(nop, kTapPort);
  const std::optional<Packet> answer = bridge.expect(nop);
  if (answer) harness.check(answer->status() == TMB_ST_OK, name + ": NOP " + answer->describe());
  const int late_words = fetch_words(harness, kQuietScans);
  harness.check(late_words == 0, name + ": " + std::to_string(late_words) + " words came out after the NOP answer");

  // STALE DROPS
  const Packet counters = session.ok(to_root(), TMB_OP_READ_COUNTERS);
  harness.require(counters.payload.size() == 20, name + ": READ_COUNTERS " + counters.describe());
  for (int port : {kParallel, kTapPort}) {
    const uint32_t seen = counters.payload[18 + port];
    const uint32_t want = bridge.model().stale_drops[port];
    harness.check(seen == want, name + ": " + (port == kParallel ? "parallel" : "TAP") + " stale_drops is " +
                                    std::to_string(seen) + ", expected " + std::to_string(want));
  }
  session.finish();
}

}  // namespace

// TAP ANSWER IN FLIGHT ACROSS A WRAP OF THE EPOCH

TMB_TEST(tap_reset_epoch_wrap, 2000000) {
  Session session(harness);

  // Four resets bring the 2-bit epoch back to the old answer's tag
  const std::vector<EpochCase> cases{
      {Held::kBehindParallel, 3}, {Held::kBehindParallel, 5}, {Held::kTapBoot, 3},
      {Held::kTapBoot, 5},        {Held::kBehindParallel, 4}, {Held::kTapBoot, 4},
  };
  for (const EpochCase& item : cases) run_case(session, item);
}
