#include "top_session.h"

using namespace tmb;

namespace {

std::vector<uint32_t> random_payload(Harness& harness, size_t count) {
  std::vector<uint32_t> words(count);
  for (uint32_t& word : words) word = static_cast<uint32_t>(harness.random()());
  return words;
}

// Parallel requests that stay in flight while something else happens
void parallel_traffic(Session& session, int count) {
  for (int index = 0; index < count; index++) {
    const int node = static_cast<int>(session.harness.random_range(0, session.nodes() - 1));
    if (index % 3 == 2) {
      session.bridge.send(session.bridge.request(to_node(node), TMB_OP_READ_STATUS));
    } else {
      session.bridge.send(session.bridge.request(to_node(node), TMB_OP_ECHO, random_payload(session.harness, 16)));
    }
  }
}

}  // namespace

// TAP WORDS WHILE THE INBOUND FIFO IS FULL

TMB_TEST(tap_full_fifo, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();

  // Each READ_STATUS is 4 words in and 25 out, so the TAP's egress buffer fills, the framer waits for
  // its reservation and the inbound FIFO backs up
  for (int index = 0; index < 24; index++) {
    const int node = index % session.nodes();
    const uint32_t opcode = index % 4 == 3 ? TMB_OP_ECHO : TMB_OP_READ_STATUS;
    std::vector<uint32_t> payload;
    if (opcode == TMB_OP_ECHO) payload = random_payload(harness, harness.random_range(0, 8));
    bridge.send(bridge.request(to_node(node), opcode, payload, kTapPort), kTapPort);
  }
  harness.require(bridge.settle(kTapPort, 40000000), "TAP responses missing");
  harness.note(std::to_string(bridge.refused_words()) + " TAP words refused and sent again");
  harness.check(bridge.refused_words() > 0, "no TAP word was refused, so the inbound FIFO never filled");
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// CORE RESET WITH WORDS IN FLIGHT BOTH WAYS

TMB_TEST(core_reset_in_flight, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();

  for (int repeat = 0; repeat < 2; repeat++) {
    // A running test, parallel requests in flight, a TAP response waiting and half a TAP packet
    session.configure(to_node(0), march_c_minus());
    session.start(to_node(0, 1u << 3), start_flags(true, true, false, TMB_BG_SOLID));
    bridge.send(bridge.request(to_node(session.nodes() - 1), TMB_OP_READ_STATUS, {}, kTapPort), kTapPort);
    parallel_traffic(session, 12);
    const std::vector<uint32_t> half = bridge.request(to_node(0), TMB_OP_NOP, {}, kTapPort).frame();
    bridge.send_words({half[0], half[1]}, kTapPort);
    harness.step(harness.random_range(1, 200));

    // Core reset alone
    bridge.core_reset_assert();
    harness.step(harness.random_range(2, 20));
    const uint32_t in_reset = tap.read_status();
    harness.check((in_reset & 7u) == 0, "STATUS bits 2:0 are " + std::to_string(in_reset & 7u) + " in core reset");
    harness.check(tap.read_idcode() == TMB_IDCODE_DEFAULT, "IDCODE in core reset");

    // Both ports are used in the first cycle after the release
    harness.port_in().gap = 0;
    bridge.core_reset_release();
    bridge.send(bridge.request(to_node(0), TMB_OP_NOP));
    harness.port_in().gap = 0.25;
    const uint32_t booting = tap.read_status();
    harness.check((booting & 7u) == 0 || harness.boot_done(),
                  "STATUS bits 2:0 are " + std::to_string(booting & 7u) + " while booting");

    // PACKET stays not ready until boot is done, and no old response word comes out
    bool ready = false;
    for (int scan = 0; scan < 4000 && !ready; scan++) {
      const bool booted = harness.boot_done();
      const TapDriver::PacketScan result = tap.packet_scan(false, 0, false);
      harness.check(!result.out_valid, "a response word came through PACKET after the core reset");
      harness.check(!result.in_ready || booted, "PACKET in_ready before boot_done");
      ready = result.in_ready;
    }
    harness.require(ready, "PACKET never ready after the core reset");

    // New sessions from sequence 0 on both ports, and the array back in IDLE
    session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);
    harness.require(bridge.settle(kParallel, 400000), "the NOP held across boot was not answered");
    session.status(0);
    session.command(to_root(), TMB_OP_READ_COUNTERS);
    const uint32_t after = tap.read_status();
    harness.check((after & 7u) == (TMB_STATUS_BOOT_DONE | TMB_STATUS_PACKET_READY),
                  "STATUS bits 2:0 are " + std::to_string(after & 7u) + " after boot");
  }
  session.finish();
}

// TAP RESET WITH A RESPONSE IN FLIGHT

TMB_TEST(tap_reset_in_flight, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();
  session.configure(to_node(0), march_c_minus());

  // Queued response, trst_n, then the first scan after the reset carries seq 0
  parallel_traffic(session, 10);
  bridge.send(bridge.request(to_node(session.nodes() - 1), TMB_OP_READ_STATUS, {}, kTapPort), kTapPort);
  harness.step(400);
  bridge.tap_reset_pin();
  harness.check(tap.read_idcode() == TMB_IDCODE_DEFAULT, "IDCODE after trst_n");
  session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);

  // A response half shifted out, then a TMS reset
  parallel_traffic(session, 10);
  bridge.send(bridge.request(to_node(0), TMB_OP_READ_STATUS, {}, kTapPort), kTapPort);
  harness.step(400);
  for (int scan = 0; scan < 6; scan++) tap.packet_scan(false, 0);
  bridge.tap_reset_tms();
  session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);
  for (int scan = 0; scan < 40; scan++) {
    harness.check(!tap.packet_scan(false, 0, false).out_valid, "a word of the old response came out after the reset");
  }

  // A test started from the TAP keeps running across a TAP reset
  const Packet start = bridge.request(to_node(0, 1u << 3), TMB_OP_START,
                                      {start_flags(true, true, false, TMB_BG_CHECKERBOARD), 0}, kTapPort);
  bridge.send(start, kTapPort);
  harness.step(100);
  bridge.tap_reset_pin();
  session.host[3] = HostStream{};
  session.run({3}, 400000);
  session.check_stream(3);

  harness.require(bridge.settle(kParallel, 400000), "parallel responses missing");
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// A STOPPED TAP READER DOES NOT STALL THE PARALLEL PORT

TMB_TEST(tap_stopped_reader, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();

  // More response words for the TAP than its egress buffer holds. ECHO answers the same whenever the
  // blocked TAP framer lets it through.
  for (int index = 0; index < 6; index++) {
    bridge.send(bridge.request(to_node(index % session.nodes()), TMB_OP_ECHO, random_payload(harness, 32), kTapPort),
                kTapPort);
  }

  // TCK stops; the parallel port carries on with traffic, multicasts and a test run
  const uint64_t stopped = harness.cycle();
  session.configure(to_nodes(session.all_nodes()), march_c_minus());
  for (int round = 0; round < 4; round++) {
    parallel_traffic(session, 12);
    bridge.send(bridge.request(to_nodes(session.all_nodes()), TMB_OP_NOP));
    harness.require(bridge.settle(kParallel, 200000), "parallel port stalled while the TAP reader is stopped");
  }
  session.start(to_node(0, 1u << 3), start_flags(true, true, false, TMB_BG_SOLID));
  session.run({3}, 400000);
  session.check_stream(3);
  harness.check(bridge.outstanding(kTapPort) > 0, "the TAP responses were all fetched, so the case was not exercised");
  harness.note(std::to_string(harness.cycle() - stopped) + " cycles of parallel traffic with TCK stopped");

  // The TAP reader comes back and gets every response intact
  harness.require(bridge.settle(kTapPort, 40000000), "TAP responses lost while its reader was stopped");
  session.finish();
}
