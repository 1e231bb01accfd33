#include <algorithm>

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

// EACH RESET ALONE IN MID-TRAFFIC, BOTH PORTS USED IN ITS FIRST CYCLE

namespace {

enum class ResetKind { kTrstPin, kTmsReset, kCore };

const char* reset_name(ResetKind kind) {
  switch (kind) {
    case ResetKind::kTrstPin: return "trst_n";
    case ResetKind::kTmsReset: return "Test-Logic-Reset by TMS";
    default: return "rst_n";
  }
}

// Traffic on both ports at the moment of a reset: a running test, parallel commands and answers
// in flight, a TAP answer waiting and half a TAP packet in its framer
int mid_traffic(Session& session, int round, std::vector<Packet>& parallel) {
  ModelBridge& bridge = session.bridge;
  Harness& harness = session.harness;
  const int array = (round % session.nodes()) * 4 + 3;
  for (int fault = 0; fault < 3; fault++) {
    const int row = static_cast<int>(harness.random_range(0, session.slot(3).depth - 1));
    const int bit = static_cast<int>(harness.random_range(0, session.slot(3).width - 1));
    harness.ram(array / 4, 3).inject((fault % 2 ? "SA0 row=" : "SA1 row=") + std::to_string(row) + " bit=" + std::to_string(bit),
                                     harness.cycle());
  }
  session.configure(to_node(array / 4), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0, kW1}),
                                          march_element(TMB_ORDER_DOWN, {kR1})});
  session.start(to_node(array / 4, 1u << 3), start_flags(true, true, false, TMB_BG_CHECKERBOARD));
  bridge.send(bridge.request(to_node(session.nodes() - 1), TMB_OP_READ_STATUS, {}, kTapPort), kTapPort);
  bridge.send(bridge.request(to_node(0), TMB_OP_ECHO, random_payload(harness, 8), kTapPort), kTapPort);
  const std::vector<uint32_t> half = bridge.request(to_node(0), TMB_OP_NOP, {}, kTapPort).frame();
  bridge.send_words({half[0], half[1]}, kTapPort);
  harness.step(300);
  for (int index = 0; index < 10; index++) {
    const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
    if (index == 9) {
      parallel.push_back(bridge.request(to_nodes(session.all_nodes()), TMB_OP_NOP));
    } else if (index % 3 == 2) {
      parallel.push_back(bridge.request(to_node(node), TMB_OP_READ_STATUS));
    } else {
      parallel.push_back(bridge.request(to_node(node), TMB_OP_ECHO, random_payload(harness, 16)));
    }
    bridge.send(parallel.back());
  }
  harness.step(harness.random_range(1, 120));
  return array;
}

}  // namespace

TMB_TEST(reset_alone_first_cycle, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();

  // Seed 1 takes the resets in a fixed order, other seeds in a random one, and seeds from 3 twice
  std::vector<ResetKind> kinds{ResetKind::kTrstPin, ResetKind::kTmsReset, ResetKind::kCore};
  if (harness.options().seed != 1) std::shuffle(kinds.begin(), kinds.end(), harness.random());
  const int rounds = harness.options().seed >= 3 ? 2 : 1;
  int round = 0;
  for (int repeat = 0; repeat < rounds; repeat++) {
    for (ResetKind kind : kinds) {
      const std::string name = std::string(reset_name(kind)) + ", round " + std::to_string(round);
      std::vector<Packet> traffic;
      const int array = mid_traffic(session, round, traffic);
      harness.check(!harness.port_in().idle() || bridge.outstanding(kParallel) > 0,
                    name + ": no parallel traffic in flight at the reset");

      // The parallel port presents a packet from the first clock after the release, and the TAP
      // starts its first scan at once
      std::vector<Packet> first;
      auto parallel_first = [&] {
        harness.port_in().gap = 0;
        const Packet status = bridge.request(to_node(array / 4), TMB_OP_READ_STATUS);
        bridge.send(status);
        first.push_back(status);
        const Packet nop = bridge.request(to_nodes(session.all_nodes()), TMB_OP_NOP);
        bridge.send(nop);
        first.push_back(nop);
      };

      if (kind != ResetKind::kCore) {
        // Parallel words back to back through the reset pulse and the clocks after it
        harness.port_in().gap = 0;
        for (int index = 0; index < 6; index++) {
          traffic.push_back(bridge.request(to_node(index % session.nodes()), TMB_OP_ECHO, random_payload(harness, 32)));
          bridge.send(traffic.back());
        }
        const uint64_t sent_before = harness.port_in().words_sent();
        if (kind == ResetKind::kTrstPin) {
          bridge.tap_reset_pin(harness.random_range(5000, 80000), parallel_first);
        } else {
          bridge.tap_reset_tms(parallel_first);
        }

        // The parallel port never stopped: its packets are all answered, and the TAP answers from
        // sequence 0 again with nothing of the old ones
        const Packet tap_status = bridge.request(to_node(array / 4), TMB_OP_READ_STATUS, {}, kTapPort);
        bridge.send(tap_status, kTapPort);
        harness.check(bridge.wait(tap_status).status() == TMB_ST_OK, name + ": TAP READ_STATUS after the reset");
        session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);
        for (const Packet& request : traffic) bridge.wait(request);
        for (const Packet& request : first) bridge.wait(request);
        harness.check(harness.port_in().words_sent() > sent_before,
                      name + ": the parallel port took no word after the reset");

        // The run is untouched and its fail stream complete
        session.run({array}, 2000000);
        session.check_stream(array);
      } else {
        bridge.core_reset_assert();
        harness.step(harness.random_range(2, 40));
        const uint32_t in_reset = tap.read_status();
        harness.check((in_reset & 7u) == 0, name + ": STATUS bits 2:0 are " + std::to_string(in_reset & 7u) +
                                                " in reset");
        bridge.core_reset_release();
        parallel_first();

        // The first TAP scan starts right after the release: no word of an old answer, and no
        // slot before boot is done
        bool ready = false;
        for (int scan = 0; scan < 4000 && !ready; scan++) {
          const bool booted = harness.boot_done();
          const TapDriver::PacketScan result = tap.packet_scan(false, 0, false);
          harness.check(!result.out_valid, name + ": a response word came through PACKET after the reset");
          harness.check(!result.in_ready || booted, name + ": PACKET in_ready before boot_done");
          ready = result.in_ready;
        }
        harness.require(ready, name + ": PACKET never ready after the core reset");
        session.ok(to_node(array / 4), TMB_OP_READ_STATUS, {}, kTapPort);
        for (const Packet& request : first) bridge.wait(request);
        harness.check(Session::state_of(session.status(array / 4), 3) == TMB_ARRAY_IDLE,
                      name + ": the array is not IDLE after the core reset");
        session.host.clear();
      }
      harness.port_in().gap = 0.25;
      session.command(to_root(), TMB_OP_READ_COUNTERS);
      session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
      harness.require(bridge.settle_all(400000), name + ": answers missing");
      round++;
    }
  }
  session.finish();
}

// CORE RESET IN EACH FRAMER STATE

TMB_TEST(core_reset_framer_states, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();

  enum Point { kAfterSync, kReservation, kCrcGap, kCheckClock, kErrorWaiting };
  const Point points[] = {kAfterSync, kReservation, kCrcGap, kCheckClock, kErrorWaiting};
  for (int port : {kParallel, kTapPort}) {
    for (Point point : points) {
      if (port == kTapPort && (point == kReservation || point == kCheckClock)) continue;
      const std::string name = std::string(port == kParallel ? "parallel" : "TAP") + " point " + std::to_string(point);
      harness.port_in().gap = 0;
      std::vector<uint32_t> words =
          Packet::request(to_node(0), TMB_OP_ECHO, bridge.framer_seq(port), random_payload(harness, 6)).frame();
      auto sent = [&] { return harness.port_in().words_sent(); };
      const uint64_t base = sent();
      switch (point) {
        case kAfterSync: words.resize(1); break;
        case kCrcGap: words.resize(words.size() - 1); break;
        case kErrorWaiting: words.back() ^= 4u; break;
        default: break;
      }
      if (point == kErrorWaiting || point == kReservation) harness.port_out().ready = 0.0;
      if (point == kReservation) {
        for (int index = 0; index < 8; index++) bridge.send(bridge.request(to_node(index % session.nodes()), TMB_OP_READ_STATUS));
        uint64_t last = sent();
        int still = 0;
        while (still < 60) {
          harness.step(1);
          still = sent() == last ? still + 1 : 0;
          last = sent();
        }
        harness.check(!harness.port_in().idle(), name + ": the port never stalled on its egress reservation");
      } else if (port == kParallel) {
        bridge.send_words(words);
        const uint64_t target = base + words.size();
        harness.require(harness.wait_until([&] { return sent() >= target; }, 2000), name + ": the words did not go in");
        if (point == kErrorWaiting) harness.step(40);
      } else {
        bridge.send_words(words, kTapPort);
        harness.step(point == kErrorWaiting ? 400 : 200);
      }

      // Core reset here, then both ports from sequence 0 after boot
      bridge.core_reset_assert();
      harness.step(harness.random_range(2, 12));
      harness.port_out().ready = 0.75;
      bridge.core_reset_release();
      bridge.send(bridge.request(to_node(0), TMB_OP_NOP));
      harness.require(bridge.wait_boot(), name + ": no boot after the core reset");
      bool ready = false;
      for (int scan = 0; scan < 4000 && !ready; scan++) ready = tap.packet_scan(false, 0, false).in_ready;
      harness.require(ready, name + ": PACKET never ready after the core reset");
      session.ok(to_node(session.nodes() - 1), TMB_OP_NOP, {}, kTapPort);
      harness.require(bridge.settle(kParallel, 400000), name + ": the parallel NOP after the reset was not answered");
      session.command(to_root(), TMB_OP_READ_COUNTERS, {}, port);
    }
  }
  harness.port_in().gap = 0.25;
  session.finish();
}

// CORE RESET IN THE CHECK CLOCK AND WITH AN ERROR RESPONSE HELD

namespace {

// The scan of one PACKET word from Run-Test/Idle to Update-DR, leaving TCK low after the falling edge
// there; returns the captured in_ready
bool scan_to_update(TapDriver& tap, uint32_t word) {
  tap.select(kIrPacket);
  const uint64_t shifted = (uint64_t{word} << TMB_PACKET_WORD_SHIFT) | TMB_PACKET_VALID;
  tap.clock(true, false);   // Select-DR
  tap.clock(false, false);  // Capture-DR
  tap.clock(false, false);  // Shift-DR
  bool in_ready = false;
  for (int bit = 0; bit < kPacketDrBits; bit++) {
    const bool captured = tap.clock(bit + 1 == kPacketDrBits, (shifted >> bit) & 1u);
    if (bit == 0) in_ready = captured;
  }
  tap.clock(true, false);   // Update-DR
  return in_ready;
}

}  // namespace

// A packet with a bad CRC, and the core reset swept clock by clock over its check, so that the reset
// meets each framer in its check clock and holding its error response. The testbench cannot see when a
// TAP word reaches clk, so the TAP sweep is timed from the falling edge of TCK in Update-DR and again
// from the rising edge that leaves it, one of which writes the word.
TMB_TEST(core_reset_check_states, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();
  auto sent = [&] { return harness.port_in().words_sent(); };
  constexpr uint64_t kOffsets = 8;

  for (int port : {kParallel, kTapPort}) {
    for (int edge = 0; edge < (port == kParallel ? 1 : 2); edge++) {
      for (uint64_t offset = 0; offset < kOffsets; offset++) {
        const std::string name = std::string(port == kParallel ? "parallel" : edge == 0 ? "TAP falling edge" : "TAP rising edge") +
                                 ", reset " + std::to_string(offset) + " clocks after the last word";
        std::vector<uint32_t> words =
            Packet::request(to_node(0), TMB_OP_ECHO, bridge.framer_seq(port), random_payload(harness, 6)).frame();
        words.back() ^= 4u;
        if (port == kParallel) {
          harness.port_in().gap = 0;
          bridge.send_words(words);
          const uint64_t target = sent() + harness.port_in().pending();
          harness.require(harness.wait_until([&] { return sent() >= target; }, 2000), name + ": the words did not go in");
          harness.step(offset);
          bridge.core_reset_assert();
        } else {
          // The last word is not given to the model, which the reset replaces
          bridge.send_words(std::vector<uint32_t>(words.begin(), words.end() - 1), kTapPort);
          harness.step(200);
          harness.require(scan_to_update(tap, words.back()), name + ": the last word found no inbound slot");
          if (edge == 1) {
            harness.advance_ps(harness.tck_half_ps());
            harness.set_tap(true, false, false);
          }
          harness.step(offset);
          bridge.core_reset_assert();
          harness.set_tap(false, false, false);
          tap.clock(false, false);  // Run-Test/Idle, where the driver expects the TAP
        }

        // Both ports from sequence 0 after boot, and counters of the new session
        harness.step(harness.random_range(2, 12));
        bridge.core_reset_release();
        bridge.send(bridge.request(to_node(0), TMB_OP_NOP));
        harness.require(bridge.wait_boot(), name + ": no boot after the core reset");
        bool ready = false;
        for (int scan = 0; scan < 4000 && !ready; scan++) ready = tap.packet_scan(false, 0, false).in_ready;
        harness.require(ready, name + ": PACKET never ready after the core reset");
        session.ok(to_node(session.nodes() - 1), TMB_OP_NOP, {}, kTapPort);
        harness.require(bridge.settle(kParallel, 400000), name + ": the parallel NOP after the reset was not answered");
        session.command(to_root(), TMB_OP_READ_COUNTERS);
      }
    }
  }
  harness.port_in().gap = 0.25;
  session.finish();
}

// TAP RESET IN EACH TAP FRAMER STATE

TMB_TEST(tap_reset_framer_states, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  for (int round = 0; round < 2; round++) {
    for (int point = 0; point < 4; point++) {
      const std::string name = "TAP reset after point " + std::to_string(point) + ", round " + std::to_string(round);
      std::vector<uint32_t> words =
          Packet::request(to_node(0), TMB_OP_ECHO, bridge.framer_seq(kTapPort), random_payload(harness, 4)).frame();
      switch (point) {
        case 0: words.resize(1); break;              // waiting for the route word
        case 1: words.resize(2); break;              // waiting for the command word
        case 2: words.resize(words.size() - 1); break;  // waiting for the CRC word
        default: words.back() ^= 8u; break;          // its error response waiting for the reader
      }
      bridge.send_words(words, kTapPort);
      parallel_traffic(session, 4);
      harness.step(300);

      // Pin and TMS resets in turn; the parallel port goes on throughout
      if ((point + round) % 2 == 0) {
        bridge.tap_reset_pin(harness.random_range(5000, 60000));
      } else {
        bridge.tap_reset_tms();
      }
      session.ok(to_node(session.nodes() - 1), TMB_OP_NOP, {}, kTapPort);
      harness.require(bridge.settle(kParallel, 400000), name + ": parallel answers missing");
      session.command(to_root(), TMB_OP_READ_COUNTERS);
    }
  }
  session.finish();
}

// TAP RESET WHILE THE TAP FRAMER WAITS FOR ITS EGRESS RESERVATION

TMB_TEST(tap_reset_reservation_wait, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  TapDriver& tap = harness.tap();
  session.boot();
  constexpr uint32_t kEgressWords = 128;
  constexpr uint32_t kOutboundWords = 8;        // the TAP's outbound FIFO, which may hold words counted as waiting
  constexpr uint32_t kStatusReservation = 25;   // READ_STATUS answer and its four framing words
  constexpr uint32_t kEchoReservation = 36;     // longest ECHO answer and its four framing words
  auto waiting_words = [&] { return (tap.read_status() >> 16) & 0xFFu; };

  // Odd seeds take trst_n first, even seeds the TMS reset
  const bool pin_first = harness.options().seed % 2 == 1;
  for (int round = 0; round < 2; round++) {
    const bool pin = (round == 0) == pin_first;
    const std::string name = std::string(pin ? "trst_n" : "TMS reset") + ", round " + std::to_string(round);

    // Each READ_STATUS is 4 words in and 25 out, so the answers pile up until no further reservation fits
    uint32_t waiting = waiting_words();
    int requests = 0;
    while (waiting + kStatusReservation <= kEgressWords + kOutboundWords) {
      harness.require(requests < 12, name + ": " + std::to_string(waiting) + " TAP words waiting after " +
                                         std::to_string(requests) + " READ_STATUS requests");
      bridge.send(bridge.request(to_node(requests % session.nodes()), TMB_OP_READ_STATUS, {}, kTapPort), kTapPort);
      requests++;
      harness.step(400);
      waiting = waiting_words();
    }

    // The header and half the payload of an ECHO, whose reservation cannot be granted
    const std::vector<uint32_t> echo =
        bridge.request(to_node(session.nodes() - 1), TMB_OP_ECHO, random_payload(harness, 16), kTapPort).frame();
    bridge.send_words(std::vector<uint32_t>(echo.begin(), echo.begin() + 11), kTapPort);
    parallel_traffic(session, 6);
    harness.step(200);
    waiting = waiting_words();
    harness.require(waiting + kEchoReservation > kEgressWords + kOutboundWords,
                    name + ": only " + std::to_string(waiting) + " TAP words waiting, so the ECHO's reservation fits");
    const bool slot_free = tap.packet_scan(false, 0).in_ready;
    harness.note(name + ": " + std::to_string(waiting) + " TAP words waiting, inbound slot " +
                 (slot_free ? "free" : "not free") + " before the reset");

    // The reset drops the partial ECHO and every queued answer; the parallel port goes on
    if (pin) {
      bridge.tap_reset_pin(harness.random_range(5000, 60000));
    } else {
      bridge.tap_reset_tms();
    }
    for (int scan = 0; scan < 20; scan++) {
      harness.check(!tap.packet_scan(false, 0, false).out_valid, name + ": an old TAP answer came out after the reset");
    }
    harness.check(waiting_words() == 0, name + ": TAP words still waiting after the reset");
    session.ok(to_node(0), TMB_OP_NOP, {}, kTapPort);
    session.ok(to_node(session.nodes() - 1), TMB_OP_ECHO, random_payload(harness, 32), kTapPort);
    harness.require(bridge.settle(kParallel, 400000), name + ": parallel answers missing");
    session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
    session.command(to_root(), TMB_OP_READ_COUNTERS);
  }
  session.finish();
}
