#include <algorithm>
#include <optional>

#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

uint64_t distance(uint64_t a, uint64_t b) { return a > b ? a - b : b - a; }

}  // namespace

// STATUS BITS 3 TO 5 AND THE TAP ERROR SUM WHILE THEY ARE SET

namespace {

class StatusCheck {
 public:
  explicit StatusCheck(Session& session_in) : session(session_in) {}
  Session& session;

  // The array bits that the states of every array give, from READ_STATUS
  uint32_t from_states() {
    uint32_t bits = 0;
    for (int node = 0; node < session.nodes(); node++) {
      const std::vector<uint32_t> words = session.status(node);
      for (int slot = 0; slot < 4; slot++) {
        const uint32_t word = Session::slot_word(words, slot);
        const uint32_t state = word & 7u;
        if (state == TMB_ARRAY_RUNNING || state == TMB_ARRAY_STOPPING) bits |= TMB_STATUS_RUNNING;
        if (word & 8u) bits |= TMB_STATUS_FAILED;
        if (state == TMB_ARRAY_DONE) bits |= TMB_STATUS_DONE;
      }
    }
    return bits;
  }

  uint32_t tap_errors() {
    const PortCounters& counters = session.bridge.model().framers[kTapPort].counters;
    return counters.crc_errors + counters.header_errors + counters.seq_errors + counters.duplicates +
           counters.addr_errors + counters.timeouts;
  }

  // The arrays hold their states across the capture, which comes more than 12 TCK edges after the
  // first READ_STATUS
  void check(const std::string& name, uint32_t want) {
    Harness& harness = session.harness;
    harness.require(session.bridge.settle_all(400000), name + ": answers missing");
    const uint32_t before = from_states();
    harness.tap().idle(16);
    const uint32_t seen = harness.tap().read_status();
    const uint32_t after = from_states();
    harness.require(before == want && after == want, name + ": the arrays give STATUS bits " + hex_word(before) +
                                                         " before the capture and " + hex_word(after) + " after it, not " +
                                                         hex_word(want));
    const uint32_t errors = std::min<uint32_t>(tap_errors(), 255u);
    const uint32_t expected = TMB_STATUS_BOOT_DONE | TMB_STATUS_PACKET_READY | want | (errors << TMB_STATUS_ERRORS_SHIFT);
    harness.check(seen == expected, name + ": STATUS " + hex_word(seen) + ", expected " + hex_word(expected));
  }
};

}  // namespace

TMB_TEST(status_bits_set, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  StatusCheck status(session);
  const uint32_t array_bits = TMB_STATUS_RUNNING | TMB_STATUS_FAILED | TMB_STATUS_DONE;
  auto check_status = [&](const std::string& name, uint32_t want) { status.check(name, want); };
  auto tap_errors = [&] { return status.tap_errors(); };

  check_status("after boot", 0);

  // One error of each kind that the sum counts on the TAP port, and one on the parallel port
  // Each with an opcode and number of its own, so the answers tell them apart
  std::vector<uint32_t> words = bridge.request(to_node(0), TMB_OP_ECHO, {1}, kTapPort).frame();
  words.back() ^= 0x100u;
  bridge.send_words(words, kTapPort);
  bridge.follow_framer(kTapPort);
  Packet header = bridge.request(to_node(0), TMB_OP_READ_STATUS, {}, kTapPort);
  header.command |= 1u << 5;
  bridge.send_words(header.frame(), kTapPort);
  bridge.follow_framer(kTapPort);
  Packet sequence = Packet::request(to_node(0), TMB_OP_NOP, static_cast<uint8_t>(bridge.framer_seq(kTapPort) + 7), {});
  bridge.send_words(sequence.frame(), kTapPort);
  bridge.send_words(bridge.request(tmb_route_unicast(20, 0), TMB_OP_SCAN_READ, {}, kTapPort).frame(), kTapPort);
  bridge.follow_framer(kTapPort);
  words = bridge.request(to_node(0), TMB_OP_ECHO, {2}).frame();
  words.back() ^= 0x100u;
  bridge.send_words(words);
  bridge.follow_framer(kParallel);
  harness.require(bridge.settle_all(400000), "error answers missing");
  session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);
  check_status("four TAP errors", 0);
  harness.check(tap_errors() == 4, "the model counts " + std::to_string(tap_errors()) + " TAP errors");

  // Node 0 fails every read and then pauses; node 1 pauses first
  const uint32_t pause = 20000;
  session.configure(to_node(0), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR1}), pause_element(pause)});
  session.configure(to_node(1), {pause_element(pause), march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});
  const int failing = 0 * 4 + 3;
  const int clean = 1 * 4 + 3;
  const uint64_t operations = 2 * static_cast<uint64_t>(session.slot(3).depth);
  auto wait_state = [&](int array, uint32_t state) {
    for (int polls = 0; Session::state_of(session.status(array / 4), array % 4) != state; polls++) {
      harness.require(polls < 400, "array " + std::to_string(array) + " never reached state " + std::to_string(state));
      harness.step(200);
    }
  };

  session.start(to_node(0, 1u << 3), start_flags(false, false, false, TMB_BG_SOLID));
  harness.step(operations + 200);
  check_status("failing array in its pause", TMB_STATUS_RUNNING | TMB_STATUS_FAILED);
  wait_state(failing, TMB_ARRAY_DONE);
  check_status("failing array done", TMB_STATUS_FAILED | TMB_STATUS_DONE);
  session.start(to_node(1, 1u << 3), start_flags(false, false, false, TMB_BG_SOLID));
  check_status("clean array in its pause beside the done one", array_bits);
  session.clear(0, 1u << 3);
  check_status("done array cleared", TMB_STATUS_RUNNING);
  wait_state(clean, TMB_ARRAY_DONE);
  check_status("clean array done", TMB_STATUS_DONE);
  session.clear(1, 1u << 3);

  // A stopped array is neither running nor done
  session.ok(to_node(0), TMB_OP_SET_BP, {3u << TMB_BP_SLOT_SHIFT, 5, TMB_BP_ROW_MASK});
  session.start(to_node(0, 1u << 3), start_flags(false, false, false, TMB_BG_SOLID));
  wait_state(failing, TMB_ARRAY_STOPPED);
  check_status("array stopped at a breakpoint", 0);
  session.ok(to_node(0), TMB_OP_CLEAR_BP, {3});
  session.ok(to_node(0, 1u << 3), TMB_OP_RESUME);
  harness.step(operations + 200);
  check_status("resumed array in its pause", TMB_STATUS_RUNNING | TMB_STATUS_FAILED);
  wait_state(failing, TMB_ARRAY_DONE);
  session.clear(0, 1u << 3);
  check_status("all cleared", 0);
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// THE TAP ERROR SUM OF STATUS AT ITS LIMIT

TMB_TEST(status_error_saturation, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();
  StatusCheck status(session);
  auto check_status = [&](const std::string& name, uint32_t want) { status.check(name, want); };
  auto tap_errors = [&] { return status.tap_errors(); };

  // A run of sync words fails a header at every word, which takes the sum past 255
  std::vector<uint32_t> syncs(300, TMB_SYNC_WORD);
  syncs.push_back(0);
  syncs.push_back(0);
  bridge.send_words(syncs, kTapPort);
  bridge.follow_framer(kTapPort);
  harness.require(bridge.settle(kTapPort, 4000000), "header error answers missing");
  session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);
  harness.check(tap_errors() > 255, "the model counts only " + std::to_string(tap_errors()) + " TAP errors");
  check_status("saturated error sum", 0);
  bridge.tap_reset_tms();
  tap.idle(40);
  check_status("saturated error sum after a TAP reset", 0);
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// CLEARING OF THE TAP FIFOS AFTER A CORE RESET WITH TCK STOPPED

TMB_TEST(tap_clear_after_tck_stop, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();

  for (int round = 0; round < 2; round++) {
    const std::string name = "round " + std::to_string(round);
    session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);

    // A READ_STATUS answer waits in the crossing, whole or with its first words taken
    bridge.send(bridge.request(to_node(0), TMB_OP_READ_STATUS, {}, kTapPort), kTapPort);
    harness.step(2000);
    if (round == 1) {
      for (int scan = 0; scan < 3; scan++) tap.packet_scan(false, 0, false);
    }

    // TCK stays stopped through the reset, boot and parallel traffic
    const uint64_t tck_before = tap.tck_cycles();
    bridge.core_reset_assert();
    harness.step(harness.random_range(4, 40));
    bridge.core_reset_release();
    harness.require(harness.wait_boot(200000), name + ": no boot");
    harness.step(harness.random_range(1000, 20000));
    session.ok(to_root(), TMB_OP_ROOT_STATUS);
    session.ok(to_node(session.nodes() - 1), TMB_OP_NOP);
    session.status(0);
    harness.check(tap.tck_cycles() == tck_before, name + ": TCK ran while it should be stopped");

    // TCK again: no word of the old answer comes out, and PACKET becomes ready
    int first_ready = -1;
    for (int scan = 0; scan < 40; scan++) {
      const TapDriver::PacketScan result = tap.packet_scan(false, 0, false);
      harness.check(!result.out_valid, name + ": PACKET returned word " + hex_word(result.word) + " in scan " +
                                           std::to_string(scan) + " after TCK started again");
      if (result.in_ready && first_ready < 0) first_ready = scan;
    }
    harness.check(first_ready >= 0, name + ": PACKET not ready in 40 scans after TCK started again");
    harness.note(name + ": PACKET first captured in_ready in scan " + std::to_string(first_ready));
    const uint32_t status = tap.read_status();
    harness.check((status & 0xFF0007u) == (TMB_STATUS_BOOT_DONE | TMB_STATUS_PACKET_READY),
                  name + ": STATUS " + hex_word(status) + " after TCK started again");
    const Packet nop = session.command(to_node(1 % session.nodes()), TMB_OP_NOP, {}, kTapPort);
    harness.check(nop.seq() == 0 && nop.status() == TMB_ST_OK, name + ": first TAP NOP " + nop.describe());
  }
  session.finish();
}

// SET_IDLE WHILE A PARALLEL PACKET WAITS FOR ITS NEXT WORD

TMB_TEST(idle_change_under_way, 20000000) {
  harness.power_up();
  harness.require(harness.wait_boot(200000), "no boot");
  const BuildConfig build = BuildConfig::by_name(harness.build().nodes == 16 ? "large" : "small");
  Model model(build);
  TapDriver& tap = harness.tap();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  uint8_t seq[2] = {0, 0};
  const uint32_t tap_setting = TMB_IDLE_LIMIT_RESET | TMB_IDLE_SCAN_ENABLE;

  auto request = [&](int port, uint32_t route, uint32_t opcode, std::vector<uint32_t> payload) {
    Packet packet = Packet::request(route, opcode, seq[port]++, std::move(payload));
    packet.port = port;
    return packet;
  };
  auto expect = [&](const std::string& name, const std::vector<Packet>& predicted, int port) {
    std::optional<wire::Packet> packet = port == kParallel ? harness.wait_response(200000) : tap.wait_response(4000);
    harness.require(packet.has_value(), name + ": no answer");
    const Packet seen = from_wire(*packet, port);
    harness.require(predicted.size() == 1, name + ": the model predicts " + std::to_string(predicted.size()) + " answers");
    harness.check(seen == predicted[0], name + ": " + seen.describe() + ", the model gives " + predicted[0].describe());
    return packet->cycle;
  };
  auto parallel_idle = [&](uint32_t setting) {
    const Packet packet = request(kParallel, to_root(), TMB_OP_SET_IDLE, {setting, tap_setting});
    harness.port_in().send(packet.frame());
    expect("SET_IDLE", model.receive(kParallel, packet.frame()), kParallel);
  };

  // The first three words of an ECHO; the packet is then given up, so its number is used again
  auto partial = [&] {
    const Packet echo = Packet::request(to_node(0), TMB_OP_ECHO, seq[kParallel], {1, 2, 3, 4});
    std::vector<uint32_t> words = echo.frame();
    words.resize(3);
    harness.port_in().send(words);
    harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 2000), "the parallel port took no word");
    harness.require(model.receive(kParallel, words).empty(), "the model answers a partial packet");
    return harness.cycle();
  };

  // From the TAP, with its last word written after a parallel packet has waited the given clocks
  auto tap_idle = [&](uint32_t limit, uint64_t wait, uint64_t& last_word, uint64_t& written) {
    const Packet packet = request(kTapPort, to_root(), TMB_OP_SET_IDLE, {limit | TMB_IDLE_COMMAND_ENABLE, tap_setting});
    const std::vector<uint32_t> words = packet.frame();
    harness.require(tap.send_words(std::vector<uint32_t>(words.begin(), words.end() - 1)), "the TAP refused words");
    bool done = false;
    auto in_pause = [&] {
      if (done) return;
      done = true;
      last_word = partial();
      harness.step(wait);
      written = harness.cycle();
    };
    for (int scans = 0; !tap.packet_scan(true, words.back(), true, in_pause).in_ready; scans++) {
      harness.require(scans < 100, "PACKET refused the last SET_IDLE word");
    }
    return packet;
  };

  // Reference: the packet is given up when its gap passes the limit
  const uint32_t first_limit = 1000;
  parallel_idle(first_limit | TMB_IDLE_COMMAND_ENABLE);
  uint64_t last_word = partial();
  std::vector<Packet> predicted = model.idle(kParallel, first_limit + 1);
  const uint64_t reference = expect("timeout at the set limit", predicted, kParallel) - last_word;
  harness.note("a packet gap of " + std::to_string(first_limit) + " clocks is answered " + std::to_string(reference) +
               " clocks after the last word");
  harness.check(reference > first_limit && reference < first_limit + 100,
                "TIMEOUT answered " + std::to_string(reference) + " clocks after the last word at a limit of " +
                    std::to_string(first_limit));

  // A higher limit written while the packet waits still counts the gap from its last word
  const uint32_t higher = 3000;
  uint64_t written = 0;
  Packet packet = tap_idle(higher, 500, last_word, written);
  const std::vector<Packet> tap_answer = model.receive(kTapPort, packet.frame());
  predicted = model.idle(kParallel, higher + 1);
  const uint64_t raised = expect("timeout at the raised limit", predicted, kParallel) - last_word;
  harness.check(distance(raised, reference - first_limit + higher) <= 2,
                "with the limit raised to " + std::to_string(higher) + " " + std::to_string(written - last_word) +
                    " clocks into the gap, TIMEOUT answered " + std::to_string(raised) +
                    " clocks after the last word, expected " + std::to_string(reference - first_limit + higher));
  expect("SET_IDLE from the TAP", tap_answer, kTapPort);

  // A lower limit that the gap has already passed gives the packet up at once
  const uint32_t lower = 200;
  packet = tap_idle(lower, 2000, last_word, written);
  harness.check(harness.port_out().packets().empty(), "an answer left the parallel port before the SET_IDLE");
  const std::vector<Packet> lower_answer = model.receive(kTapPort, packet.frame());
  predicted = model.idle(kParallel, 2000);
  const uint64_t given_up = expect("timeout at the lowered limit", predicted, kParallel);
  harness.check(given_up > written && given_up < written + 400,
                "with the limit lowered to " + std::to_string(lower) + " after a gap of " +
                    std::to_string(written - last_word) + " clocks, TIMEOUT answered " +
                    std::to_string(given_up - written) + " clocks after the TAP word was written");
  expect("SET_IDLE from the TAP", lower_answer, kTapPort);

  // Back to the reset settings, and the port takes a packet with the given-up number
  parallel_idle(TMB_IDLE_LIMIT_RESET | TMB_IDLE_SCAN_ENABLE);
  const Packet nop = request(kParallel, to_node(0), TMB_OP_NOP, {});
  harness.port_in().send(nop.frame());
  expect("NOP after the timeouts", model.receive(kParallel, nop.frame()), kParallel);
}
