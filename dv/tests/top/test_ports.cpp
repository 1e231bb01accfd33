#include <algorithm>

#include "top_session.h"

using namespace tmb;

namespace {

const char* port_name(int port) { return port == kParallel ? "parallel" : "TAP"; }

std::vector<uint32_t> random_words(Harness& harness, size_t count) {
  std::vector<uint32_t> words;
  while (words.size() < count) {
    const uint32_t word = static_cast<uint32_t>(harness.random()());
    if (word != TMB_SYNC_WORD) words.push_back(word);
  }
  return words;
}

// A packet whose CRC is computed over edited header words
std::vector<uint32_t> framed(uint32_t route, uint32_t command, const std::vector<uint32_t>& payload) {
  std::vector<uint32_t> body{route, command};
  body.insert(body.end(), payload.begin(), payload.end());
  std::vector<uint32_t> words{TMB_SYNC_WORD};
  words.insert(words.end(), body.begin(), body.end());
  words.push_back(packet_crc(body));
  return words;
}

uint32_t command_word(uint32_t opcode, uint32_t length, uint32_t seq) { return tmb_command(opcode, length, seq); }

// Read-back of every state that a bad packet could have touched
void read_back(Session& session, int port) {
  session.command(to_root(), TMB_OP_READ_COUNTERS, {}, port);
  session.command(to_root(), TMB_OP_ROOT_STATUS, {}, port);
  session.command(to_node(0, 1u << 3), TMB_OP_READ_REPAIR, {}, port);
  session.command(to_node(session.nodes() - 1), TMB_OP_READ_STATUS, {}, port);
}

}  // namespace

// SMOKE

TMB_TEST(smoke, 4000000) {
  Session session(harness);
  session.boot();
  const int last = session.nodes() - 1;
  const uint32_t slot3 = 1u << 3;

  // Every node and the root answer
  for (int node = 0; node < session.nodes(); node++) session.ok(to_node(node), TMB_OP_NOP);
  session.ok(to_nodes(session.all_nodes()), TMB_OP_NOP);
  session.ok(to_root(), TMB_OP_ROOT_STATUS);
  for (size_t length : {size_t{0}, size_t{1}, size_t{32}}) {
    session.ok(to_node(last), TMB_OP_ECHO, random_words(harness, length));
  }

  // Root settings, written with their reset values
  const uint32_t idle = TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET;
  session.ok(to_root(), TMB_OP_SET_IDLE, {idle, idle});
  session.ok(to_root(), TMB_OP_SET_BUDGET, {static_cast<uint32_t>(session.build().budget_reset)});
  std::vector<uint32_t> ranks(session.arrays() / 4, 0);
  for (int array = 0; array < session.arrays(); array++) {
    ranks[array / 4] |= static_cast<uint32_t>(session.bridge.model().rank_reset(array)) << (8 * (array % 4));
  }
  session.ok(to_root(), TMB_OP_SET_RANKS, ranks);
  session.ok(to_root(), TMB_OP_READ_POWER);

  // Breakpoints set and cleared
  session.ok(to_node(last), TMB_OP_SET_BP, {1u | (2u << TMB_BP_SLOT_SHIFT), 5, 0xFFF});
  session.ok(to_node(last), TMB_OP_CLEAR_BP, {3});

  // A March C- run in the raw view, with its state, stop, resume and fail reads
  session.configure(to_node(last), march_c_minus());
  session.start(to_node(last, slot3), start_flags(false, true, false, TMB_BG_CHECKERBOARD));
  session.run({last * 4 + 3}, 400000);
  session.command(to_node(last, slot3), TMB_OP_STOP);
  session.command(to_node(last, slot3), TMB_OP_RESUME);
  session.command(to_node(last, slot3), TMB_OP_READ_FAIL, {0});
  session.command(to_node(last, slot3), TMB_OP_RUN_RA);
  session.command(to_node(last, slot3), TMB_OP_READ_RA);
  session.command(to_node(last, slot3), TMB_OP_APPLY_RA);
  session.ok(to_node(last, slot3), TMB_OP_CLEAR_STATUS);

  // Repair registers
  const uint32_t row_words = TMB_REPAIR_ROW0_VALID | 7u;
  const uint32_t column_words = TMB_REPAIR_COL0_VALID | 3u;
  session.ok(to_node(last, slot3), TMB_OP_WRITE_REPAIR, {row_words, column_words});
  session.ok(to_node(last, slot3), TMB_OP_READ_REPAIR);
  session.ok(to_node(last, slot3), TMB_OP_WRITE_REPAIR, {0, 0});

  // Scan, repair chain and fuse commands
  session.command(to_node(last), TMB_OP_SCAN_CONFIG, {16u | (1u << 16), 0xFF});
  session.bridge.send(session.bridge.request(to_nodes(session.all_nodes()), TMB_OP_SCAN_DATA,
                                             random_words(harness, session.build().vector_words)));
  session.command(to_node(last), TMB_OP_SCAN_READ);
  session.command(to_root(), TMB_OP_SCAN_CAPTURE);
  session.command(to_root(), TMB_OP_CHAIN_CAPTURE);
  session.command(to_root(), TMB_OP_CHAIN_LOAD);
  session.command(to_root(), TMB_OP_FUSE_VERIFY);
  session.command(to_root(), TMB_OP_FUSE_READ, {0});
  session.command(to_root(), TMB_OP_FUSE_BOOT);
  session.command(to_root(), TMB_OP_FUSE_PROGRAM);

  // Counters last: every packet above was accepted
  session.ok(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
  harness.note(std::to_string(session.bridge.compared()) + " responses compared with the model");
}

// BAD PACKETS

TMB_TEST(packet_errors, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const uint32_t nodes = static_cast<uint32_t>(session.nodes());
  const uint32_t slot3 = 1u << 3;
  const std::vector<uint32_t> repair{TMB_REPAIR_ROW0_VALID | 9u, TMB_REPAIR_COL0_VALID | 2u};
  const std::vector<uint32_t> repair_bad{TMB_REPAIR_ROW1_VALID | (3u << TMB_REPAIR_ROW1_SHIFT),
                                        TMB_REPAIR_COL1_VALID | (5u << TMB_REPAIR_COL1_SHIFT)};

  for (int port : {kParallel, kTapPort}) {
    const std::string name = port_name(port);
    auto seq = [&] { return static_cast<uint32_t>(bridge.framer_seq(port)); };
    auto bad = [&](const std::vector<uint32_t>& words, const std::string& what) {
      bridge.send_words(words, port);
      harness.require(bridge.settle(port, 200000), name + ": no error response to " + what);
    };
    auto repair_words = [&](uint32_t route, const std::vector<uint32_t>& payload) {
      return framed(route, command_word(TMB_OP_WRITE_REPAIR, static_cast<uint32_t>(payload.size()), seq()), payload);
    };
    bridge.follow_framer(port);

    // CRC
    std::vector<uint32_t> words = repair_words(to_node(0, slot3), repair_bad);
    words.back() ^= 1u;
    bad(words, "a bad CRC word");
    words = repair_words(to_node(0, slot3), repair_bad);
    words[3] ^= 0x80u;
    bad(words, "a flipped payload bit");

    // Header checks
    bad(framed(to_node(0, slot3) | 1u, command_word(TMB_OP_WRITE_REPAIR, 2, seq()), repair_bad), "a reserved route bit");
    bad(framed(to_node(0, slot3), command_word(TMB_OP_WRITE_REPAIR, 2, seq()) | (1u << 5), repair_bad),
        "a reserved command bit");
    bad(framed(to_node(0, slot3), command_word(TMB_OP_WRITE_REPAIR, 2, seq()) | 3u, repair_bad),
        "a non-zero status field in a request");
    bad(framed(to_node(0, slot3), command_word(TMB_OP_WRITE_REPAIR | TMB_RESPONSE_BIT, 2, seq()), repair_bad),
        "the response bit");
    bad(framed(to_node(0), command_word(0x03, 0, seq()), {}), "unknown opcode 0x03");
    bad(framed(to_node(0), command_word(0x7F, 1, seq()), {1}), "unknown opcode 0x7F");
    bad(framed(to_node(0), command_word(TMB_OP_NOP, 1, seq()), {0}), "NOP with a payload");
    bad(framed(to_node(0), command_word(TMB_OP_ECHO, 33, seq()), random_words(harness, 33)), "ECHO of 33 words");
    bad(framed(to_node(0), command_word(TMB_OP_CONFIG_ALG, 18, seq()), std::vector<uint32_t>(18, 0)),
        "CONFIG_ALG of 18 words");
    bad(framed(to_root(), command_word(TMB_OP_SET_RANKS, 17, seq()), std::vector<uint32_t>(17, 0)),
        "SET_RANKS of 17 words");
    bad(framed(to_nodes(1), command_word(TMB_OP_SCAN_DATA, 0, seq()), {}), "SCAN_DATA of no words");
    if (session.build().vector_words > 1) {
      bad(framed(to_nodes(1), command_word(TMB_OP_SCAN_DATA, 3, seq()), {1, 2, 3}),
          "SCAN_DATA that is not whole shift vectors");
    }

    read_back(session, port);

    // Sequence: an executed packet, one ahead of the expected number, and a duplicate of the executed
    // one with other contents
    bridge.follow_framer(port);
    session.ok(to_node(0, slot3), TMB_OP_WRITE_REPAIR, repair, port);
    bad(framed(to_node(0, slot3), command_word(TMB_OP_WRITE_REPAIR, 2, (seq() + 3) & 255), repair_bad),
        "a sequence number ahead");
    const uint32_t previous = (seq() + 255) & 255;
    bad(framed(to_node(0, slot3), command_word(TMB_OP_WRITE_REPAIR, 2, previous), repair_bad), "a duplicate");

    // Address checks
    const uint32_t budget_low = 100;
    auto root_words = [&](uint32_t route) {
      return framed(route, command_word(TMB_OP_SET_BUDGET, 1, seq()), {budget_low});
    };
    bad(repair_words(to_node(static_cast<int>(nodes), slot3), repair_bad), "a node beyond the build");
    bad(repair_words(to_node(30, slot3), repair_bad), "node 30");
    bad(root_words(to_node(0)), "a root opcode to node 0");
    bad(repair_words(to_root() | (slot3 << TMB_ROUTE_SLOT_MASK_SHIFT), repair_bad), "a node opcode to the root");
    bad(root_words(to_root() | (1u << 6)), "a root opcode with a slot mask");
    bad(root_words(to_nodes(1)), "a root opcode sent as multicast");
    bad(framed(to_nodes(1) | (1u << TMB_ROUTE_DEST_SHIFT), command_word(TMB_OP_NOP, 0, seq()), {}),
        "multicast with a non-zero dest");
    bad(framed(to_nodes(0), command_word(TMB_OP_NOP, 0, seq()), {}), "multicast with an empty node mask");
    if (nodes < 16) {
      bad(framed(to_nodes(1u << nodes), command_word(TMB_OP_NOP, 0, seq()), {}), "multicast to a missing node");
    }
    bad(framed(to_node(0) | (1u << TMB_ROUTE_NODE_MASK_SHIFT), command_word(TMB_OP_NOP, 0, seq()), {}),
        "unicast with a node mask");
    bad(repair_words(to_nodes(3, slot3), repair_bad), "WRITE_REPAIR as multicast");
    bad(framed(to_nodes(1), command_word(TMB_OP_READ_STATUS, 0, seq()), {}), "READ_STATUS as multicast");
    bad(framed(to_nodes(1, 1), command_word(TMB_OP_READ_FAIL, 1, seq()), {0}), "READ_FAIL as multicast");
    bad(framed(to_nodes(1), command_word(TMB_OP_ECHO, 1, seq()), {7}), "ECHO as multicast");
    bad(framed(to_node(0, 1), command_word(TMB_OP_NOP, 0, seq()), {}), "NOP with a slot mask");
    bad(framed(to_node(0, 0), command_word(TMB_OP_START, 2, seq()), {0, 0}), "START with no slot");
    bad(framed(to_node(0, 3), command_word(TMB_OP_READ_FAIL, 1, seq()), {0}), "READ_FAIL of two slots");
    bad(repair_words(to_node(0, 0), repair_bad), "WRITE_REPAIR of no slot");
    if (port == kTapPort) {
      bad(framed(to_nodes(1), command_word(TMB_OP_SCAN_DATA, static_cast<uint32_t>(session.build().vector_words), seq()),
                 std::vector<uint32_t>(session.build().vector_words, 0x5A5A5A5Au)),
          "SCAN_DATA on the TAP port");
    }
    read_back(session, port);

    // Idle limit on for command packets, then a packet left unfinished after its command word and
    // another after its route word
    const uint32_t parallel_limit = 200;
    const uint32_t tap_limit = 40000;
    const uint32_t enable = TMB_IDLE_COMMAND_ENABLE | TMB_IDLE_SCAN_ENABLE;
    session.ok(to_root(), TMB_OP_SET_IDLE, {enable | parallel_limit, enable | tap_limit}, port);
    const uint64_t wait = port == kParallel ? 4 * parallel_limit : tap_limit + 2000;
    for (size_t cut : {size_t{3}, size_t{2}}) {
      words = repair_words(to_node(0, slot3), repair_bad);
      words.resize(cut);
      bridge.send_words(words, port);
      if (port == kParallel) {
        harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 1000), "port did not take the words");
      }
      bridge.idle(port, wait);
      harness.step(wait);
      harness.require(bridge.settle(port, 200000), name + ": no TIMEOUT response");
    }
    session.ok(to_root(), TMB_OP_SET_IDLE,
               {TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET, TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET}, port);
    read_back(session, port);
  }

  // A TAP reset in the middle of a packet drops it without a response
  std::vector<uint32_t> words =
      framed(to_node(0, slot3), command_word(TMB_OP_WRITE_REPAIR, 2, bridge.framer_seq(kTapPort)), repair);
  words.resize(3);
  bridge.send_words(words, kTapPort);
  harness.step(400);
  bridge.tap_reset_pin();
  read_back(session, kParallel);
  read_back(session, kTapPort);
  session.finish();
}

// RESYNCHRONIZATION

TMB_TEST(resync, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();

  for (int port : {kParallel, kTapPort}) {
    const bool tap = port == kTapPort;
    auto good = [&](uint32_t opcode, std::vector<uint32_t> payload) {
      bridge.follow_framer(port);
      return bridge.request(to_node(static_cast<int>(harness.random_range(0, session.nodes() - 1))), opcode,
                            std::move(payload), port);
    };
    auto push = [&](const std::vector<uint32_t>& words) { bridge.send_words(words, port); };

    // Garbage, then a good packet
    push(random_words(harness, tap ? 6 : 40));
    push(good(TMB_OP_NOP, {}).frame());

    // A packet cut short, swallowing the start of the next one
    std::vector<uint32_t> cut = good(TMB_OP_ECHO, random_words(harness, 5)).frame();
    cut.resize(4);
    push(cut);
    push(good(TMB_OP_NOP, {}).frame());
    push(good(TMB_OP_NOP, {}).frame());
    push(good(TMB_OP_ECHO, {1, 2}).frame());

    // Sync words and headers inside a payload are data
    const Packet inner = good(TMB_OP_NOP, {});
    std::vector<uint32_t> payload = inner.frame();
    payload.push_back(TMB_SYNC_WORD);
    payload.push_back(TMB_SYNC_WORD);
    bridge.set_next_seq(port, static_cast<uint8_t>(inner.seq()));
    push(bridge.request(to_node(0), TMB_OP_ECHO, payload, port).frame());

    // A false sync in garbage, a lone sync, then good packets
    push({TMB_SYNC_WORD, 0xFFFFFFFFu, 0x12345678u});
    push({TMB_SYNC_WORD});
    push(good(TMB_OP_NOP, {}).frame());

    // Random damage to good packets: flipped bits, lost and added words, truncation. The CRC is not
    // recomputed, so nothing damaged can execute.
    const int rounds = tap ? 12 : 160;
    for (int round = 0; round < rounds; round++) {
      std::vector<uint32_t> words =
          good(round % 3 ? TMB_OP_ECHO : TMB_OP_READ_STATUS, round % 3 ? random_words(harness, harness.random_range(0, 6))
                                                                        : std::vector<uint32_t>{})
              .frame();
      switch (harness.random_range(0, 4)) {
        case 0: {
          const size_t word = harness.random_range(0, words.size() - 1);
          words[word] ^= 1u << harness.random_range(0, 31);
          break;
        }
        case 1: words.erase(words.begin() + static_cast<long>(harness.random_range(0, words.size() - 1))); break;
        case 2:
          words.insert(words.begin() + static_cast<long>(harness.random_range(1, words.size() - 1)),
                       static_cast<uint32_t>(harness.random()()));
          break;
        case 3: words.resize(harness.random_range(1, words.size() - 1)); break;
        default: break;
      }
      push(words);
      if (harness.chance(0.5)) push(random_words(harness, harness.random_range(1, 5)));
      if (tap) harness.require(bridge.settle(port, 400000), "TAP responses missing during the damage rounds");
    }

    // Frame lock comes back: the stream is flushed by enough idle words for any open packet
    if (!tap) {
      push(random_words(harness, 300));
      harness.require(bridge.settle(port, 400000), "responses missing after the damage rounds");
    }
    for (int count = 0; count < 3; count++) {
      const Packet last = good(TMB_OP_NOP, {});
      bridge.send(last, port);
    }
    harness.require(bridge.settle(port, 400000), std::string(port_name(port)) + ": good packets not answered");
    session.command(to_root(), TMB_OP_READ_COUNTERS, {}, port);
  }
  session.finish();
}

// SEQUENCE AFTER EACH RESET

TMB_TEST(seq_after_reset, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();

  auto probe = [&](int port) {
    // 255 right after a reset is a sequence error, not a duplicate; then 0 runs and 0 again is a duplicate
    const std::string name = port_name(port);
    bridge.set_next_seq(port, 255);
    Packet request = bridge.request(to_node(0), TMB_OP_NOP, {}, port);
    bridge.send(request, port);
    std::optional<Packet> response = bridge.expect(request, 100000);
    if (response) {
      harness.check(response->status() == TMB_ST_SEQ_ERROR, name + ": seq 255 after a reset answered " + response->describe());
    }
    bridge.set_next_seq(port, 0);
    session.ok(to_node(0), TMB_OP_NOP, {}, port);
    bridge.set_next_seq(port, 0);
    request = bridge.request(to_node(0), TMB_OP_NOP, {}, port);
    bridge.send(request, port);
    response = bridge.expect(request, 100000);
    if (response) {
      harness.check(response->status() == TMB_ST_DUPLICATE, name + ": repeated seq 0 answered " + response->describe());
    }
    session.ok(to_node(0), TMB_OP_NOP, {}, port);
  };

  // Power-up
  probe(kParallel);
  probe(kTapPort);

  // TAP reset by trst_n and by TMS: the parallel port keeps its sequence
  bridge.tap_reset_pin();
  probe(kTapPort);
  session.ok(to_node(0), TMB_OP_NOP, {}, kParallel);
  bridge.tap_reset_tms();
  probe(kTapPort);
  session.ok(to_node(0), TMB_OP_NOP, {}, kParallel);

  // Core reset: both ports start again
  bridge.core_reset_assert();
  harness.step(6);
  bridge.core_reset_release();
  harness.require(bridge.wait_boot(), "no boot after the core reset");
  probe(kParallel);
  probe(kTapPort);
  session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kParallel);
  session.finish();
}

// EVERY OPCODE THROUGH THE TAP

TMB_TEST(tap_every_opcode, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int last = session.nodes() - 1;
  const uint32_t all = session.all_nodes();
  const int array = last * 4 + 2;
  const uint32_t slot2 = 1u << 2;
  auto tap = [&](uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {}) {
    return session.command(route, opcode, std::move(payload), kTapPort);
  };

  // Node commands around a run that a TAP STOP meets in the middle. Its fails fill the FIFO in
  // diagnosis mode, so the run stalls until read, however slow TCK is.
  for (int fault = 0; fault < 20; fault++) {
    const int row = static_cast<int>(harness.random_range(0, session.slot(2).depth - 1));
    const int bit = static_cast<int>(harness.random_range(0, session.slot(2).width - 1));
    harness.ram(last, 2).inject("SA1 row=" + std::to_string(row) + " bit=" + std::to_string(bit), harness.cycle());
  }
  tap(to_nodes(all), TMB_OP_NOP);
  tap(to_node(last), TMB_OP_ECHO, random_words(harness, 5));
  tap(to_nodes(all), TMB_OP_CONFIG_ALG, algorithm(march_c_minus()));
  tap(to_node(last), TMB_OP_SET_BP, {1u | (3u << TMB_BP_SLOT_SHIFT), 9, 0xFFF});
  tap(to_nodes(all), TMB_OP_CLEAR_BP, {3});
  tap(to_node(last, slot2), TMB_OP_START, {start_flags(true, true, false, TMB_BG_ROW_STRIPE), 0});
  session.host[array] = HostStream{};
  const Packet stop = tap(to_node(last, slot2), TMB_OP_STOP);
  harness.check(stop.status() == TMB_ST_OK, "TAP STOP in the middle of a March C- run: " + stop.describe());
  for (int poll = 0; poll < 200 && Session::state_of(session.status(last), 2) != TMB_ARRAY_STOPPED; poll++) harness.step(50);
  tap(to_node(last), TMB_OP_READ_STATUS);
  tap(to_node(last, slot2), TMB_OP_READ_FAIL, {0});
  tap(to_node(last, slot2), TMB_OP_RESUME);
  session.run({array}, 4000000);
  tap(to_node(last, slot2), TMB_OP_RUN_RA);
  tap(to_node(last, slot2), TMB_OP_READ_RA);
  tap(to_node(last, slot2), TMB_OP_APPLY_RA);
  tap(to_node(last, slot2), TMB_OP_CLEAR_STATUS);
  tap(to_node(last, 1u << 3), TMB_OP_WRITE_REPAIR, {TMB_REPAIR_ROW1_VALID | (5u << TMB_REPAIR_ROW1_SHIFT), 0});
  tap(to_node(last, 1u << 3), TMB_OP_READ_REPAIR);
  tap(to_node(last), TMB_OP_SCAN_CONFIG, {8u | (1u << 16), 0xFF});
  tap(to_node(last), TMB_OP_SCAN_READ);

  // Root commands, each with its reset value or a harmless one
  tap(to_root(), TMB_OP_ROOT_STATUS);
  tap(to_root(), TMB_OP_SET_IDLE, {TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET, TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET});
  tap(to_root(), TMB_OP_SET_BUDGET, {static_cast<uint32_t>(session.build().budget_reset)});
  std::vector<uint32_t> ranks(session.arrays() / 4, 0);
  for (int index = 0; index < session.arrays(); index++) {
    ranks[index / 4] |= static_cast<uint32_t>(bridge.model().rank_reset(index)) << (8 * (index % 4));
  }
  tap(to_root(), TMB_OP_SET_RANKS, ranks);
  tap(to_root(), TMB_OP_READ_POWER);
  tap(to_root(), TMB_OP_SCAN_CAPTURE);
  tap(to_root(), TMB_OP_CHAIN_CAPTURE);
  tap(to_root(), TMB_OP_CHAIN_LOAD);
  tap(to_root(), TMB_OP_FUSE_PROGRAM);
  tap(to_root(), TMB_OP_FUSE_VERIFY);
  tap(to_root(), TMB_OP_FUSE_READ, {0});
  tap(to_root(), TMB_OP_FUSE_READ, {TMB_FUSE_COPY_WORDS});
  tap(to_root(), TMB_OP_FUSE_BOOT);
  tap(to_root(), TMB_OP_READ_COUNTERS);

  // Scan data is an address error on the TAP, checked after the CRC and the sequence number, and a
  // scan packet given up in its payload or before its CRC word times out
  const std::vector<uint32_t> payload = random_words(harness, static_cast<size_t>(2 * session.build().vector_words));
  bridge.send(bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, payload, kTapPort), kTapPort);
  std::vector<uint32_t> words = bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, payload, kTapPort).frame();
  words.back() ^= 1u;
  bridge.send_words(words, kTapPort);
  bridge.follow_framer(kTapPort);
  session.ok(to_node(last), TMB_OP_NOP, {}, kTapPort);
  bridge.set_next_seq(kTapPort, static_cast<uint8_t>(bridge.framer_seq(kTapPort) - 1));
  bridge.send(bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, payload, kTapPort), kTapPort);
  bridge.set_next_seq(kTapPort, static_cast<uint8_t>(bridge.framer_seq(kTapPort) + 9));
  bridge.send(bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, payload, kTapPort), kTapPort);
  bridge.follow_framer(kTapPort);
  for (int cut = 0; cut < 2; cut++) {
    words = bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, payload, kTapPort).frame();
    words.resize(cut == 0 ? 3 + payload.size() / 2 : words.size() - 1);
    bridge.send_words(words, kTapPort);
    const uint64_t wait = 2 * TMB_IDLE_LIMIT_RESET;
    bridge.idle(kTapPort, wait);
    harness.step(wait);
    harness.require(bridge.settle(kTapPort, 400000), "no TAP answer to a scan packet cut off");
    bridge.follow_framer(kTapPort);
  }
  harness.require(bridge.settle(kTapPort, 400000), "TAP answers to scan packets missing");
  tap(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// GIVE-UPS, RESYNCHRONIZATION AND SCAN DATA REFUSED ON ITS HEADER

TMB_TEST(framer_gaps, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const uint32_t all = session.all_nodes();
  const int vector_words = session.build().vector_words;

  for (int port : {kParallel, kTapPort}) {
    const std::string name = port_name(port);
    auto seq = [&] { return static_cast<uint32_t>(bridge.framer_seq(port)); };
    bridge.follow_framer(port);

    // Command packets given up after their sync word and right before their CRC word
    const uint32_t limit = port == kParallel ? 200 : 40000;
    const uint32_t enable = TMB_IDLE_COMMAND_ENABLE | TMB_IDLE_SCAN_ENABLE;
    session.ok(to_root(), TMB_OP_SET_IDLE,
               {enable | (port == kParallel ? limit : TMB_IDLE_LIMIT_RESET), enable | (port == kTapPort ? limit : 40000)},
               port);
    const uint64_t wait = port == kParallel ? 4 * limit : limit + 2000;
    for (int cut = 0; cut < 2; cut++) {
      std::vector<uint32_t> words = framed(to_node(0), command_word(TMB_OP_ECHO, 3, seq()), random_words(harness, 3));
      words.resize(cut == 0 ? 1 : words.size() - 1);
      bridge.send_words(words, port);
      if (port == kParallel) {
        harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 1000), "port did not take the words");
      }
      bridge.idle(port, wait);
      harness.step(wait);
      harness.require(bridge.settle(port, 400000), name + ": no TIMEOUT response to a packet cut off");
      bridge.follow_framer(port);
    }
    session.ok(to_root(), TMB_OP_SET_IDLE,
               {TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET, TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET}, port);

    // A sync word in the command word: the header fails and hunting finds the packet that begins there
    std::vector<uint32_t> words{TMB_SYNC_WORD, to_node(0)};
    const std::vector<uint32_t> good = framed(to_node(session.nodes() - 1), command_word(TMB_OP_NOP, 0, seq()), {});
    words.insert(words.end(), good.begin(), good.end());
    bridge.send_words(words, port);
    harness.require(bridge.settle(port, 400000), name + ": answers to the resynchronized packets missing");
    bridge.follow_framer(port);
  }

  // Parallel scan data refused on its header: duplicate, sequence and address. Nothing shifts.
  std::vector<uint64_t> shifts;
  for (int node = 0; node < session.nodes(); node++) shifts.push_back(harness.scan().shifts(node));
  const std::vector<uint32_t> payload = random_words(harness, static_cast<size_t>(3 * vector_words));
  session.ok(to_node(0), TMB_OP_NOP);
  const uint32_t expected = bridge.framer_seq(kParallel);
  bridge.send_words(framed(to_nodes(all), command_word(TMB_OP_SCAN_DATA, static_cast<uint32_t>(payload.size()),
                                                       (expected - 1) & 0xFFu), payload));
  bridge.send_words(framed(to_nodes(all), command_word(TMB_OP_SCAN_DATA, static_cast<uint32_t>(payload.size()),
                                                       (expected + 5) & 0xFFu), payload));
  bridge.send_words(framed(to_nodes(all, 1u), command_word(TMB_OP_SCAN_DATA, static_cast<uint32_t>(payload.size()),
                                                           expected), payload));
  bridge.send_words(framed(to_root(), command_word(TMB_OP_SCAN_DATA, static_cast<uint32_t>(payload.size()), expected),
                           payload));
  harness.require(bridge.settle(kParallel, 400000), "answers to the refused scan packets missing");
  harness.step(400);
  for (int node = 0; node < session.nodes(); node++) {
    harness.check(harness.scan().shifts(node) == shifts[node],
                  "node " + std::to_string(node) + " shifted a scan packet that its header check refused");
  }
  bridge.follow_framer(kParallel);
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
  session.finish();
}
