#include <algorithm>
#include <cstdio>
#include <optional>
#include <string>
#include <vector>

#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

constexpr uint64_t kFirstDelayPs = 2000;  // trst_n fall after the rising TCK edge that leaves Update-DR
constexpr uint64_t kDelayStepPs = 1800;
constexpr uint64_t kLastDelayPs = 24000;
constexpr uint64_t kShortLastDelayPs = 13000;  // last step of the CI sweep
constexpr uint64_t kAnswerCycles = 40000;  // a few dozen PACKET scans

// READ_COUNTERS payload
constexpr size_t kTapCounters = 9;
constexpr size_t kCrcErrors = 2;
constexpr size_t kResetDrops = 8;
constexpr size_t kTapStaleDrops = 19;

struct HeldScan {
  bool in_ready = false;
  bool out_valid = false;
  uint64_t update_cycle = 0;
};

// One PACKET scan that writes a word, after which the host scans no further and pulls trst_n low
// delay_ps after the rising TCK edge that leaves Update-DR. TCK keeps its half period, so trst_n
// may fall and rise while TCK is still high.
HeldScan write_then_trst(Harness& harness, uint32_t word, uint64_t delay_ps, uint64_t low_ps) {
  TapDriver& tap = harness.tap();
  tap.select(kIrPacket);
  tap.idle(0);
  tap.clock(true, false);   // Select-DR
  tap.clock(false, false);  // Capture-DR
  tap.clock(false, false);  // Shift-DR
  const uint64_t shifted = (uint64_t{word} << 2) | 2u;
  uint64_t captured = 0;
  for (int bit = 0; bit < kPacketDrBits; bit++) {
    if (tap.clock(bit + 1 == kPacketDrBits, (shifted >> bit) & 1)) captured |= uint64_t{1} << bit;
  }
  tap.clock(true, false);  // Update-DR
  HeldScan scan;
  scan.in_ready = captured & 1;
  scan.out_valid = (captured >> 1) & 1;
  scan.update_cycle = harness.cycle();

  // Rising edge to Run-Test/Idle
  harness.advance_ps(harness.tck_half_ps());
  harness.set_tap(true, false, false);
  const uint64_t edge = harness.time_ps();
  const uint64_t tck_fall = edge + harness.tck_half_ps();

  bool tck = true;
  bool tms = false;
  auto run_to = [&](uint64_t time) {
    if (tck && tck_fall <= time) {
      harness.advance_ps(tck_fall - std::min(tck_fall, harness.time_ps()));
      harness.set_tap(false, tms, false);
      tck = false;
    }
    harness.advance_ps(time - std::min(time, harness.time_ps()));
  };

  // Pulse, with TMS high from the fall
  run_to(edge + delay_ps);
  tms = true;
  harness.set_tap(tck, tms, false);
  harness.set_trst_n(false);
  run_to(edge + delay_ps + low_ps);
  if (tck) {
    harness.set_trst_n(true);
    run_to(tck_fall);
  }
  tap.release_trst();
  return scan;
}

// STATUS bits 15:8 as the model's TAP counters give them
uint32_t model_error_sum(ModelBridge& bridge) {
  const PortCounters& counters = bridge.model().framers[kTapPort].counters;
  const uint32_t sum = counters.crc_errors + counters.header_errors + counters.seq_errors + counters.duplicates +
                       counters.addr_errors + counters.timeouts;
  return std::min<uint32_t>(sum, TMB_STATUS_COUNT_MASK);
}

std::string nanoseconds(uint64_t picoseconds) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1f ns", picoseconds / 1000.0);
  return text;
}

// The sweep of trst_n over the steps, once for each phase offset of the held scan
void error_pick_sweep(Harness& harness, uint64_t phases, uint64_t last_delay_ps) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();

  // One packet accepted first, so the packet cut off by each reset carries sequence 1 and its answer
  // cannot pass for the answer to the packet sent after the reset
  session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);

  Packet counters = session.ok(to_root(), TMB_OP_READ_COUNTERS);
  harness.require(counters.payload.size() == 20, "READ_COUNTERS " + counters.describe());
  uint32_t stale_before = counters.payload[kTapStaleDrops];

  for (uint64_t phase = 0; phase < phases; phase++) {
    std::string outcomes;
    for (uint64_t delay = kFirstDelayPs; delay <= last_delay_ps; delay += kDelayStepPs) {
      const std::string name = "phase " + std::to_string(phase) + ", trst_n " + nanoseconds(delay) + " after the edge";
      const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));

      // A NOP with the expected sequence number and one CRC bit inverted, the CRC word in the held scan
      std::vector<uint32_t> words = Packet::request(to_node(node), TMB_OP_NOP, bridge.framer_seq(kTapPort), {}).frame();
      words.back() ^= 1u << harness.random_range(0, 31);
      bridge.send_words(std::vector<uint32_t>(words.begin(), words.end() - 1), kTapPort);
      const uint64_t error_sum = model_error_sum(bridge);
      harness.require(error_sum + 1 < TMB_STATUS_COUNT_MASK, name + ": STATUS error sum about to saturate");

      // TCK edges carry up to 3 ns of jitter, and the offset spreads the phase of the scan further
      harness.advance_ps(phase * Harness::kClockPeriodPs / phases);
      const HeldScan scan = write_then_trst(harness, words.back(), delay, harness.random_range(3000, 7000));
      harness.require(scan.in_ready, name + ": PACKET refused the CRC word");
      harness.require(!scan.out_valid, name + ": a response word came out in the scan of the CRC word");

      // Whether the CRC word left the inbound FIFO before the reset flushed it is left to timing. If it
      // did, the CRC error counts and shows in STATUS, otherwise the reset drops a partial packet.
      tap.idle(40);
      const uint32_t seen_sum = (tap.read_status() >> TMB_STATUS_ERRORS_SHIFT) & TMB_STATUS_COUNT_MASK;
      harness.require(seen_sum == error_sum || seen_sum == error_sum + 1,
                      name + ": STATUS error sum " + std::to_string(seen_sum) + ", expected " +
                          std::to_string(error_sum) + " or " + std::to_string(error_sum + 1));
      const bool taken = seen_sum == error_sum + 1;
      if (taken) bridge.tap_word_written(words.back(), scan.update_cycle);
      bridge.tap_reset_driven();

      // After the reset a NOP with sequence 0 and a bad CRC gets its CRC_ERROR answer, and only one
      const Packet bad = bridge.request(to_node(node), TMB_OP_NOP, {}, kTapPort);
      harness.require(bad.seq() == 0, name + ": TAP sequence not 0 after the reset");
      std::vector<uint32_t> bad_words = bad.frame();
      bad_words.back() ^= 1u << harness.random_range(0, 31);
      bridge.send_words(bad_words, kTapPort);
      const std::optional<Packet> answer = bridge.expect(bad, kAnswerCycles);
      if (answer) {
        harness.check(answer->status() == TMB_ST_CRC_ERROR, name + ": answer " + answer->describe());
      } else {
        harness.check(false, name + ": the NOP with a bad CRC after the reset got no CRC_ERROR answer");
      }

      // The port still expects sequence 0, and a good NOP is answered
      bridge.follow_framer(kTapPort);
      harness.check(bridge.peek_seq(kTapPort) == 0, name + ": the model's TAP framer left sequence 0");
      session.ok(to_node(node), TMB_OP_NOP, {}, kTapPort);

      // Counters from the parallel port. The bridge compares them with the model, which follows the
      // fate of the CRC word seen above. The specification counts an answer in stale_drops once when
      // the reset drops a word of it from the egress buffer or the outbound FIFO, and an error answer
      // that has not reached them by then may go uncounted, so the first answer counts at most once.
      counters = session.ok(to_root(), TMB_OP_READ_COUNTERS);
      harness.require(counters.payload.size() == 20, name + ": READ_COUNTERS " + counters.describe());
      const PortCounters& model = bridge.model().framers[kTapPort].counters;
      harness.check(counters.payload[kTapCounters + kCrcErrors] == model.crc_errors,
                    name + ": TAP crc_errors " + std::to_string(counters.payload[kTapCounters + kCrcErrors]) +
                        ", expected " + std::to_string(model.crc_errors));
      harness.check(counters.payload[kTapCounters + kResetDrops] == model.reset_drops,
                    name + ": TAP reset_drops " + std::to_string(counters.payload[kTapCounters + kResetDrops]) +
                        ", expected " + std::to_string(model.reset_drops));
      const uint32_t stale = counters.payload[kTapStaleDrops];
      const uint32_t allowed = stale_before + (taken ? 1 : 0);
      harness.check(stale >= stale_before && stale <= allowed,
                    name + ": TAP stale_drops " + std::to_string(stale) + ", expected " + std::to_string(stale_before) +
                        (taken ? " or " + std::to_string(allowed) : std::string()));
      outcomes += !taken ? " lost" : stale > stale_before ? " counted" : " dropped";
      stale_before = stale;
    }
    harness.note("phase " + std::to_string(phase) + ", first CRC word by step:" + outcomes);
  }
  session.finish();
}

}  // namespace

// TAP RESET JUST AFTER A PACKET THAT FAILS ITS CRC

TMB_TEST(tap_reset_error_pick, 12000000) { error_pick_sweep(harness, 4, kLastDelayPs); }

TMB_TEST(tap_reset_error_pick_short, 4000000) { error_pick_sweep(harness, 2, kShortLastDelayPs); }
