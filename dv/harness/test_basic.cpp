#include <cstdio>
#include <map>
#include <set>
#include <sstream>

#include "tap_driver.h"
#include "test_registry.h"

using tmb::Harness;
using tmb::wire::Packet;
using tmb::wire::Route;

namespace {

constexpr uint32_t kSpecIdcode = 0x07B51001u;
constexpr uint64_t kBootCycles = 200000;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llX", static_cast<unsigned long long>(value));
  return text;
}

void boot(Harness& harness) {
  harness.power_up();
  harness.require(harness.wait_boot(kBootCycles), "boot_done not high within " +
                                                      std::to_string(kBootCycles) + " cycles");
  harness.check(!harness.boot_error(), "boot_error high after boot with blank fuses");
}

// Checks a node response to a NOP: route names the node, two zero words
void check_nop_response(Harness& harness, const Packet& response, uint32_t node, uint8_t seq) {
  harness.check(response.opcode() == (tmb::wire::kOpNop | tmb::wire::kResponseBit),
                "NOP answered with " + response.describe());
  harness.check(response.seq() == seq, "NOP seq " + std::to_string(seq) + " answered with seq " +
                                           std::to_string(response.seq()));
  harness.check(response.status() == tmb::wire::kStatusOk, "NOP status " + response.describe());
  harness.check(!response.route.broadcast && response.route.dest == node &&
                    response.route.node_mask == 0 && response.route.slot_mask == 0 &&
                    response.route.reserved == 0,
                "NOP response route " + hex(response.route.encode()) + " does not name node " +
                    std::to_string(node));
  harness.check(response.command.length == 2 && response.payload.size() == 2,
                "NOP response length " + std::to_string(response.command.length));
  harness.check(response.command.reserved == 0, "reserved bits set in " + response.describe());
  if (response.payload.size() == 2) {
    harness.check(response.payload[0] == 0 && response.payload[1] == 0,
                  "NOP flag and count words " + hex(response.payload[0]) + " " +
                      hex(response.payload[1]) + ", expected zero (no slots)");
  }
}

// Checks a ROOT_STATUS response after a clean boot
void check_root_status(Harness& harness, const Packet& response, uint8_t seq) {
  const tmb::BuildInfo& build = harness.build();
  harness.check(response.opcode() == (tmb::wire::kOpRootStatus | tmb::wire::kResponseBit) &&
                    response.seq() == seq && response.status() == tmb::wire::kStatusOk,
                "ROOT_STATUS answered with " + response.describe());
  harness.check(!response.route.broadcast && response.route.dest == tmb::wire::kDestRoot &&
                    response.route.node_mask == 0 && response.route.slot_mask == 0 &&
                    response.route.reserved == 0,
                "ROOT_STATUS response route " + hex(response.route.encode()));
  if (!harness.check(response.payload.size() == 4,
                     "ROOT_STATUS response length " + std::to_string(response.payload.size()))) {
    return;
  }
  harness.check((response.payload[0] & 3) == 1,
                "ROOT_STATUS boot bits " + hex(response.payload[0] & 3) + ", expected done");
  const uint32_t shape = static_cast<uint32_t>(build.nodes) |
                         (static_cast<uint32_t>(build.arrays) << 8) |
                         (static_cast<uint32_t>(build.nodes * build.chains_per_node) << 16);
  harness.check((response.payload[1] & 0xFFFFFF) == shape,
                "ROOT_STATUS build word " + hex(response.payload[1]) + ", expected " + hex(shape));
  harness.check(response.payload[2] == static_cast<uint32_t>(build.budget_reset),
                "ROOT_STATUS budget " + std::to_string(response.payload[2]) + ", expected " +
                    std::to_string(build.budget_reset));
  harness.check((response.payload[3] & 0xF) == 0, "ROOT_STATUS merge entries in use " +
                                                      std::to_string(response.payload[3] & 0xF));
}

// Parses "tmb <tag>: w0 w1 ..." lines printed by the OpenOCD script
std::vector<uint32_t> openocd_words(const std::string& output, const std::string& tag) {
  std::vector<uint32_t> words;
  std::istringstream lines(output);
  std::string line;
  const std::string key = "tmb " + tag + ":";
  while (std::getline(lines, line)) {
    const size_t found = line.find(key);
    if (found == std::string::npos) continue;
    std::istringstream fields(line.substr(found + key.size()));
    std::string field;
    words.clear();
    while (fields >> field) words.push_back(static_cast<uint32_t>(std::stoul(field, nullptr, 16)));
  }
  return words;
}

}  // namespace

// TAP

TMB_TEST(tap_idcode, 400000) {
  tmb::TapDriver& tap = harness.tap();
  harness.power_up();
  harness.check(harness.build().idcode == kSpecIdcode,
                "IDCODE_DEFAULT " + hex(harness.build().idcode) + " differs from the specification");

  // IDCODE is the reset instruction
  tap.reset_pin();
  const uint64_t after_trst = tap.shift_dr(0xA5A5A5A5C3C3C3C3ull, 64);
  harness.check((after_trst & 0xFFFFFFFF) == kSpecIdcode,
                "IDCODE after trst_n " + hex(after_trst & 0xFFFFFFFF));
  harness.check((after_trst >> 32) == 0xC3C3C3C3ull,
                "IDCODE register is not 32 bits long: bits 63:32 " + hex(after_trst >> 32));

  // Capture-IR and an explicit IDCODE instruction
  harness.check(tap.shift_ir(tmb::kIrBypass) == tmb::kIrCapture, "Capture-IR is not 0101");
  harness.check(tap.shift_ir(tmb::kIrIdcode) == tmb::kIrCapture, "Capture-IR is not 0101");
  harness.check(tap.shift_dr(0, 32) == kSpecIdcode, "IDCODE by instruction");

  // TMS reset returns to IDCODE
  tap.shift_ir(tmb::kIrBypass);
  tap.reset_tms();
  harness.check(tap.shift_dr(0, 32) == kSpecIdcode, "IDCODE after a TMS reset");

  // BYPASS for its own code and for unused codes
  for (uint32_t code : {0xFu, 0x0u, 0x1u, 0x3u, 0x7u, 0xCu}) {
    tap.shift_ir(code);
    const uint64_t pattern = 0x9D3B5;
    const uint64_t captured = tap.shift_dr(pattern, 24);
    harness.check(captured == ((pattern << 1) & 0xFFFFFF),
                  "BYPASS under IR " + hex(code) + " gave " + hex(captured) + " for " +
                      hex(pattern));
  }

  // IDCODE and BYPASS keep working under core reset
  harness.set_rst_n(false);
  harness.step(20);
  tap.shift_ir(tmb::kIrIdcode);
  harness.check(tap.shift_dr(0, 32) == kSpecIdcode, "IDCODE while rst_n is low");
  tap.shift_ir(tmb::kIrBypass);
  harness.check(tap.shift_dr(0x5, 4) == 0xA, "BYPASS while rst_n is low");
  harness.set_rst_n(true);
  harness.step(20);
}

TMB_TEST(tap_packet_not_ready_in_reset, 400000) {
  tmb::TapDriver& tap = harness.tap();
  harness.power_up();

  // Booting: PACKET refuses words
  tmb::TapDriver::PacketScan scan = tap.packet_scan(true, tmb::wire::kSyncWord);
  harness.check(!scan.in_ready || harness.boot_done(), "PACKET in_ready high while booting");
  harness.require(harness.wait_boot(kBootCycles), "boot_done not high within " +
                                                      std::to_string(kBootCycles) + " cycles");

  // Core reset: PACKET refuses words until boot is done again
  harness.set_rst_n(false);
  harness.step(10);
  scan = tap.packet_scan(true, tmb::wire::kSyncWord);
  harness.check(!scan.in_ready, "PACKET in_ready high while rst_n is low");
  harness.set_rst_n(true);
  while (!harness.boot_done()) {
    scan = tap.packet_scan(false, 0);
    const bool done = harness.boot_done();
    harness.check(!scan.in_ready || done, "PACKET in_ready high while booting after rst_n");
    if (scan.in_ready || harness.cycle() > kBootCycles * 2) break;
  }
  harness.require(harness.wait_boot(kBootCycles), "boot_done not high after core reset");

  // Words refused above were discarded, so a fresh packet from seq 0 works
  tap.reset_tms();
  const Packet request = Packet::request(tmb::wire::kOpNop, tap.next_seq(), Route::node(0));
  harness.require(tap.send(request), "PACKET never accepted the NOP");
  std::optional<Packet> response = tap.wait_response();
  harness.require(response.has_value(), "no TAP response to NOP");
  check_nop_response(harness, *response, 0, request.seq());

  // STATUS after a clean boot with nothing running: boot done and PACKET ready only
  tap.idle(200);
  const uint32_t status = tap.read_status();
  harness.check(status == 0x5, "STATUS " + hex(status) + ", expected 0x5");
}

// PARALLEL PORT

TMB_TEST(smoke_parallel, 400000) {
  boot(harness);
  const Packet request = Packet::request(tmb::wire::kOpNop, harness.next_seq(), Route::node(0));
  harness.send(request);
  std::optional<Packet> response = harness.wait_response(20000);
  harness.require(response.has_value(), "no response to " + request.describe());
  check_nop_response(harness, *response, 0, request.seq());

  // Exactly one response
  harness.step(5000);
}

TMB_TEST(smoke_root_status, 400000) {
  boot(harness);
  const Packet request = Packet::request(tmb::wire::kOpRootStatus, harness.next_seq(), Route::root());
  check_root_status(harness, harness.transact(request), request.seq());
  harness.step(5000);
}

TMB_TEST(smoke_every_node, 800000) {
  boot(harness);
  harness.port_out().ready = 0.5;
  const int nodes = harness.build().nodes;
  for (int node = 0; node < nodes; ++node) {
    harness.send(Packet::request(tmb::wire::kOpNop, harness.next_seq(), Route::node(node)));
  }
  // Nodes answer in any order, each exactly once
  std::set<uint32_t> answered;
  for (int node = 0; node < nodes; ++node) {
    std::optional<Packet> response = harness.wait_response(40000);
    harness.require(response.has_value(), "missing NOP response " + std::to_string(node));
    check_nop_response(harness, *response, response->route.dest, response->seq());
    harness.check(response->seq() == response->route.dest,
                  "node " + std::to_string(response->route.dest) + " answered seq " +
                      std::to_string(response->seq()));
    harness.check(answered.insert(response->seq()).second,
                  "second response for seq " + std::to_string(response->seq()));
  }
  harness.step(5000);
}

// RESETS

TMB_TEST(reset_core_mid_packet, 800000) {
  boot(harness);

  // Core reset after part of a packet went in
  harness.port_in().gap = 0.0;
  harness.send(Packet::request(tmb::wire::kOpNop, harness.next_seq(), Route::node(0)));
  harness.require(harness.wait_until([&] { return harness.port_in().words_sent() >= 2; }, 1000),
                  "parallel port took no words");
  harness.set_rst_n(false);
  harness.drop_port_in();
  harness.step(harness.random_range(1, 12));

  // A packet waits on the port from the first cycle after the release
  harness.port_in().gap = 0.25;
  harness.set_rst_n(true);
  harness.set_next_seq(0);
  const Packet request = Packet::request(tmb::wire::kOpNop, harness.next_seq(), Route::node(0));
  harness.send(request);
  harness.require(harness.wait_boot(kBootCycles), "boot_done not high after core reset");
  std::optional<Packet> response = harness.wait_response(40000);
  harness.require(response.has_value(), "no response to the packet sent across the reset");
  check_nop_response(harness, *response, 0, request.seq());
  harness.step(5000);
}

TMB_TEST(reset_tap_during_parallel_traffic, 1500000) {
  tmb::TapDriver& tap = harness.tap();
  boot(harness);
  harness.port_out().ready = 0.4;

  // Parallel traffic, with a TAP reset pulse in the middle of it
  const int count = 12;
  std::vector<Packet> requests;
  for (int index = 0; index < count; ++index) {
    requests.push_back(Packet::request(tmb::wire::kOpNop, harness.next_seq(),
                                       Route::node(index % harness.build().nodes)));
    harness.send(requests.back());
  }
  harness.step(harness.random_range(20, 200));
  tap.reset_pin(harness.random_range(5000, 60000));

  // TAP access right after the reset: IDCODE, then a packet from seq 0
  harness.check(tap.shift_dr(0, 32) == kSpecIdcode, "IDCODE right after trst_n");
  const Packet tap_request = Packet::request(tmb::wire::kOpNop, tap.next_seq(), Route::node(0));
  harness.require(tap.send(tap_request), "PACKET never accepted the NOP after trst_n");

  // Every parallel packet answered exactly once; nodes answer in any order
  std::map<uint32_t, int> answered;
  for (int index = 0; index < count; ++index) {
    std::optional<Packet> response = harness.wait_response(60000);
    harness.require(response.has_value(), "parallel response " + std::to_string(index) +
                                              " missing after a TAP reset");
    const Packet& request = requests.at(response->seq() % count);
    check_nop_response(harness, *response, request.route.dest, request.seq());
    harness.check(++answered[response->seq()] == 1,
                  "second response for seq " + std::to_string(response->seq()));
  }
  std::optional<Packet> tap_response = tap.wait_response();
  harness.require(tap_response.has_value(), "no TAP response after trst_n");
  check_nop_response(harness, *tap_response, 0, tap_request.seq());
  harness.step(5000);
}

TMB_TEST(reset_tap_mid_packet, 1500000) {
  tmb::TapDriver& tap = harness.tap();
  boot(harness);

  // Sync and route go in, then a TAP reset while the framer waits for the command word
  const Packet partial = Packet::request(tmb::wire::kOpNop, tap.next_seq(), Route::node(0));
  const std::vector<uint32_t> words = partial.words();
  harness.require(tap.send_words({words[0], words[1]}), "PACKET refused the first words");
  harness.step(300);
  tap.reset_pin(harness.random_range(5000, 60000));

  // The first scan after the reset carries a whole packet from seq 0
  const Packet request = Packet::request(tmb::wire::kOpNop, tap.next_seq(), Route::node(0));
  harness.check(request.seq() == 0, "TAP sequence does not restart at 0");
  harness.require(tap.send(request), "PACKET never accepted the NOP after trst_n");
  std::optional<Packet> response = tap.wait_response();
  harness.require(response.has_value(), "no TAP response after trst_n");
  check_nop_response(harness, *response, 0, request.seq());

  // The dropped packet is counted once, and nothing else went wrong on the TAP port
  const Packet counters = harness.transact(
      Packet::request(tmb::wire::kOpReadCounters, harness.next_seq(), Route::root()));
  harness.require(counters.status() == tmb::wire::kStatusOk && counters.payload.size() == 20,
                  "READ_COUNTERS: " + counters.describe());
  const char* names[] = {"accepted",   "hunt_discards", "crc_errors", "header_errors", "seq_errors",
                         "duplicates", "addr_errors",   "timeouts",   "reset_drops"};
  for (int index = 1; index < 9; ++index) {
    const uint32_t expected = index == 8 ? 1 : 0;
    harness.check((counters.payload[9 + index] & 0xFFFF) == expected,
                  std::string("TAP ") + names[index] + " is " +
                      std::to_string(counters.payload[9 + index] & 0xFFFF) + ", expected " +
                      std::to_string(expected));
  }
  harness.step(2000);
}

TMB_TEST(reset_core_tap_in_flight, 2000000) {
  tmb::TapDriver& tap = harness.tap();
  boot(harness);

  // An ECHO whose response waits in the crossing, and half of a second packet
  std::vector<uint32_t> payload;
  for (int index = 0; index < 16; ++index) payload.push_back(static_cast<uint32_t>(harness.random()()));
  const Packet echo = Packet::request(tmb::wire::kOpEcho, tap.next_seq(), Route::node(0), payload);
  harness.require(tap.send(echo), "PACKET refused the ECHO");
  harness.step(500);
  const Packet second = Packet::request(tmb::wire::kOpNop, tap.next_seq(), Route::node(0));
  const std::vector<uint32_t> words = second.words();
  harness.require(tap.send_words({words[0], words[1], words[2]}), "PACKET refused the NOP words");

  // Core reset alone
  harness.set_rst_n(false);
  harness.step(harness.random_range(2, 20));
  harness.set_rst_n(true);

  // PACKET is not ready before boot. Words captured while the crossing flushes are only noted,
  // since no bound is set on the time the flush takes.
  bool ready = false;
  int stale = 0;
  for (int scan = 0; scan < 5000 && !ready; ++scan) {
    const bool booted = harness.boot_done();
    const tmb::TapDriver::PacketScan result = tap.packet_scan(false, 0, false);
    ready = result.in_ready;
    stale += result.out_valid;
    harness.check(!ready || booted, "PACKET in_ready high before boot_done after rst_n");
  }
  harness.require(ready, "PACKET never ready after the core reset");
  if (stale > 0) harness.note(std::to_string(stale) + " response words captured before ready");

  // A new session from seq 0 gets exactly its own response
  tap.set_next_seq(0);
  const Packet request = Packet::request(tmb::wire::kOpNop, tap.next_seq(), Route::node(0));
  harness.require(tap.send(request), "PACKET refused the NOP after the core reset");
  std::optional<Packet> response = tap.wait_response();
  harness.require(response.has_value(), "no TAP response after the core reset");
  check_nop_response(harness, *response, 0, request.seq());
  for (int scan = 0; scan < 40; ++scan) {
    harness.check(!tap.packet_scan(false, 0).out_valid, "stale response word after the core reset");
  }
}

// RAM MODELS

TMB_TEST(ram_instances, 1000) {
  harness.power_up();
  const tmb::BuildInfo& build = harness.build();
  harness.note(harness.ram_map());
  for (int node = 0; node < build.nodes; ++node) {
    for (int slot = 0; slot < build.slots; ++slot) {
      const tmb::SlotInfo& info = build.slot[slot];
      const std::string where = "node " + std::to_string(node) + " slot " + std::to_string(slot);
      tmb::SramInstance* main = harness.find_ram(node, slot, false);
      tmb::SramInstance* spare = harness.find_ram(node, slot, true);
      if (harness.check(main != nullptr, "no main RAM for " + where)) {
        harness.check(main->depth == info.depth && main->width == info.width + 2,
                      "main RAM of " + where + " is " + std::to_string(main->depth) + " x " +
                          std::to_string(main->width));
        harness.check(main->two_port == info.two_port, "main RAM port type of " + where);
      }
      if (harness.check(spare != nullptr, "no spare-row RAM for " + where)) {
        harness.check(spare->depth == 2 && spare->width == info.width + 2,
                      "spare-row RAM of " + where + " is " + std::to_string(spare->depth) +
                          " x " + std::to_string(spare->width));
      }
    }
  }
}

TMB_TEST(march_stuck_at, 600000) {
  boot(harness);
  const int slot = 3;
  const int row = 5;
  const int bit = 3;
  harness.ram(0, slot).inject("SA0 row=5 bit=3", harness.cycle());

  // March C-: up w0; up r0 w1; up r1 w0; down r0 w1; down r1 w0; up r0
  auto element = [](uint32_t order, std::vector<uint32_t> operations) {
    uint32_t word = (order << 29) | ((static_cast<uint32_t>(operations.size()) - 1) << 26);
    for (size_t index = 0; index < operations.size(); ++index) {
      word |= operations[index] << (3 * index + 2);
    }
    return word;
  };
  const uint32_t r0 = 0, r1 = 1, w0 = 2, w1 = 3;
  const std::vector<uint32_t> algorithm = {
      6, element(0, {w0}), element(0, {r0, w1}), element(0, {r1, w0}),
      element(1, {r0, w1}), element(1, {r1, w0}), element(0, {r0})};
  Packet response = harness.transact(
      Packet::request(tmb::wire::kOpConfigAlg, harness.next_seq(), Route::node(0), algorithm));
  harness.require(response.status() == tmb::wire::kStatusOk, "CONFIG_ALG: " + response.describe());

  // Diagnosis mode, raw view, solid background
  response = harness.transact(Packet::request(tmb::wire::kOpStart, harness.next_seq(),
                                              Route::node(0, 1u << slot), {0x3, 0}));
  harness.require(response.status() == tmb::wire::kStatusOk, "START: " + response.describe());
  harness.check(response.payload.size() == 2 && response.payload[0] == (1u << slot) &&
                    response.payload[1] == 1,
                "START flag and count words: " + response.describe());

  // Poll until DONE
  const uint32_t status_word = 1 + 5 * slot;
  Packet status;
  for (int poll = 0;; ++poll) {
    harness.require(poll < 100, "slot " + std::to_string(slot) + " never reached DONE");
    status = harness.transact(
        Packet::request(tmb::wire::kOpReadStatus, harness.next_seq(), Route::node(0)));
    harness.require(status.payload.size() == 21, "READ_STATUS length " + status.describe());
    if ((status.payload[status_word] & 7) == 5) break;
    harness.step(1000);
  }
  const uint32_t state = status.payload[status_word];
  harness.check(((state >> 3) & 1) == 1, "failed bit not set: " + hex(state));
  harness.check((status.payload[status_word + 2] & 0xFFFF) == 2,
                "failing reads " + std::to_string(status.payload[status_word + 2] & 0xFFFF));
  harness.check((status.payload[status_word + 2] >> 16) == 2,
                "failing rows " + std::to_string(status.payload[status_word + 2] >> 16));
  harness.check((status.payload[status_word + 3] & 0xFFFF) == 1,
                "failing columns " + std::to_string(status.payload[status_word + 3] & 0xFFFF));

  // Two records: r1 of elements 2 and 4 on the stuck row
  response = harness.transact(Packet::request(tmb::wire::kOpReadFail, harness.next_seq(),
                                              Route::node(0, 1u << slot), {0}));
  harness.require(response.status() == tmb::wire::kStatusOk && !response.payload.empty(),
                  "READ_FAIL: " + response.describe());
  harness.check((response.payload[0] & 0xF) == 2 && ((response.payload[0] >> 4) & 0xF) == 2 &&
                    ((response.payload[0] >> 8) & 0xFFFF) == 0,
                "READ_FAIL word 0 " + hex(response.payload[0]));
  harness.require(response.payload.size() == 1 + 2 * 7,
                  "READ_FAIL length " + std::to_string(response.payload.size()));
  const uint32_t elements[] = {2, 4};
  for (int record = 0; record < 2; ++record) {
    const uint32_t* words = &response.payload[1 + 7 * record];
    const uint32_t expected = (static_cast<uint32_t>(slot) << 30) | (elements[record] << 26) |
                              static_cast<uint32_t>(row);
    harness.check((words[0] & 0xFFE00FFF) == expected,
                  "record " + std::to_string(record) + " word 0 " + hex(words[0]) + ", expected " +
                      hex(expected));
    harness.check(words[2] == (1u << bit) && words[3] == 0 && words[4] == 0 && words[5] == 0 &&
                      words[6] == 0,
                  "record " + std::to_string(record) + " syndrome " + hex(words[2]));
  }
  harness.step(2000);
}

// OPENOCD

TMB_TEST(openocd_idcode, 20000000) {
  harness.power_up();
  harness.step(50);
  std::string output;
  std::string reason;
  const bool ok = harness.run_openocd({"init", "tmb_check_idcode", "tmb_check_bypass", "shutdown"},
                                      120, output, reason);
  if (!ok) harness.note("OpenOCD output:\n" + output);
  harness.require(ok, reason);
  harness.check(output.find("tmb idcode ok") != std::string::npos, "no IDCODE line from OpenOCD");
  harness.check(output.find("tmb bypass ok") != std::string::npos, "no BYPASS line from OpenOCD");

  // The harness can drive the TAP again after OpenOCD
  harness.check(harness.tap().read_idcode() == kSpecIdcode, "IDCODE after OpenOCD");
}

TMB_TEST(openocd_packet, 40000000) {
  boot(harness);
  std::string output;
  std::string reason;
  const bool ok = harness.run_openocd(
      {"init", "tmb_check_idcode", "tmb_exchange 0x40 31 0 4", "shutdown"}, 300, output, reason);
  if (!ok) harness.note("OpenOCD output:\n" + output);
  harness.require(ok, reason);

  // The script's own CRC is checked here again with zlib
  const std::vector<uint32_t> request = openocd_words(output, "request");
  const std::vector<uint32_t> response = openocd_words(output, "response");
  harness.require(request.size() == 4, "no request words from OpenOCD");
  harness.check(tmb::wire::packet_crc({request[1], request[2]}) == request[3],
                "the script's request CRC differs from zlib's");
  harness.require(response.size() >= 4, "no response words from OpenOCD");
  tmb::wire::PacketAssembler assembler;
  for (uint32_t word : response) assembler.push(word, harness.cycle());
  for (const std::string& error : assembler.errors()) harness.check(false, "OpenOCD response: " + error);
  harness.require(assembler.packets().size() == 1, "OpenOCD response is not one packet");
  check_root_status(harness, assembler.packets().front(), 0);
}
