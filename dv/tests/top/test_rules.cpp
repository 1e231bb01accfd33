#include <map>

#include "Vtmb_harness_top.h"
#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

uint32_t field(uint32_t word, int low, int bits) { return (word >> low) & ((1u << bits) - 1); }

std::string cell(int row, int bit) { return "row=" + std::to_string(row) + " bit=" + std::to_string(bit); }

std::string name_of(int array) {
  return "array " + std::to_string(array) + " (node " + std::to_string(array / 4) + " slot " +
         std::to_string(array % 4) + ")";
}

// Random repair words that WRITE_REPAIR takes for a slot
std::vector<uint32_t> random_repair(Session& session, int array) {
  Harness& harness = session.harness;
  const SlotDesc& desc = session.slot(array % 4);
  auto row = [&] { return static_cast<uint32_t>(harness.random_range(0, desc.depth - 1)); };
  auto column = [&] { return static_cast<uint32_t>(harness.random_range(0, desc.width - 1)); };
  const uint32_t word0 = TMB_REPAIR_ROW1_VALID | (row() << TMB_REPAIR_ROW1_SHIFT) | TMB_REPAIR_ROW0_VALID | row();
  const uint32_t word1 = TMB_REPAIR_COL1_VALID | (column() << TMB_REPAIR_COL1_SHIFT) | TMB_REPAIR_COL0_VALID | column();
  return {word0, word1};
}

}  // namespace

// VECTOR-FORM BREAKPOINT WITH A SLOT FIELD

TMB_TEST(bp_vector_slot_ignored, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int nodes = session.nodes();
  const int lanes = nodes;
  const int per_lane = bridge.build().rf_elements_per_lane();
  const uint32_t index = static_cast<uint32_t>(harness.options().seed & 1u);
  const int lane = harness.options().seed == 1 ? nodes - 1 : static_cast<int>(harness.random_range(0, nodes - 1));
  const int other = (lane + 1) % nodes;

  // Element e of register v sits in lane e mod K, bank v mod 2, row (v div 2) x E_L + e div K
  const uint32_t vreg = 7;
  const uint32_t element = static_cast<uint32_t>(2 * lanes + lane);
  const int bank = static_cast<int>(vreg % 2);
  int bank_slot = -1;
  for (int slot = 0; slot < 4; slot++) {
    if (session.slot(slot).register_file && session.slot(slot).rf_bank == bank) bank_slot = slot;
  }
  harness.require(bank_slot >= 0, "no slot holds register-file bank " + std::to_string(bank));
  const int vector_row = static_cast<int>(vreg / 2) * per_lane + static_cast<int>(element) / lanes;
  const int plain_slot = 3;
  const int plain_row = 40;
  harness.require(!session.slot(plain_slot).register_file && plain_row + 1 < session.slot(plain_slot).depth &&
                      vector_row + 1 < session.slot(bank_slot).depth,
                  "the build's slots do not fit this test");

  // Every node holds a row-form breakpoint on slot 3 at the index
  session.ok(to_nodes(session.all_nodes()), TMB_OP_SET_BP,
             {index | (static_cast<uint32_t>(plain_slot) << TMB_BP_SLOT_SHIFT), static_cast<uint32_t>(plain_row), 0xFFF});

  // The vector form names slot 3, which the lane's node must ignore; a node of another lane answers
  // with zero flags and keeps its breakpoint
  const uint32_t control = index | TMB_BP_VECTOR_FORM | (static_cast<uint32_t>(plain_slot) << TMB_BP_SLOT_SHIFT);
  const uint32_t where = vreg | (element << TMB_BP_ELEMENT_SHIFT);
  if (nodes > 1) {
    const Packet unicast = session.ok(to_node(other), TMB_OP_SET_BP, {control, where, 0});
    harness.check(unicast.payload == std::vector<uint32_t>({0, 0}), "unicast vector-form SET_BP to node " +
                                                                        std::to_string(other) + ": " + unicast.describe());
  }
  session.ok(to_nodes(session.all_nodes()), TMB_OP_SET_BP, {control, where, 0});

  const std::vector<uint32_t> elements{march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})};
  session.configure(to_nodes(session.all_nodes()), elements);
  const uint32_t slots = (1u << bank_slot) | (1u << plain_slot);
  session.start(to_nodes(session.all_nodes(), slots), start_flags(false, false, false, TMB_BG_SOLID));

  // Stop rows seen per array
  std::map<int, std::vector<int>> stops;
  auto on_stop = [&](int array) {
    const std::vector<uint32_t> words = session.status(array / 4);
    const uint32_t word0 = Session::slot_word(words, array % 4, 0);
    const uint32_t cause = field(word0, 8, 3);
    harness.check(cause == TMB_STOP_BREAKPOINT0 + index,
                  name_of(array) + " stopped with cause " + std::to_string(cause) + ", expected breakpoint " +
                      std::to_string(index));
    stops[array].push_back(static_cast<int>(field(Session::slot_word(words, array % 4, 1), 0, 12)));
    session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_RESUME);
  };
  std::vector<int> arrays;
  for (int node = 0; node < nodes; node++) {
    arrays.push_back(node * 4 + bank_slot);
    arrays.push_back(node * 4 + plain_slot);
  }
  session.run(arrays, 4000000, on_stop, 200);

  // Each element stops once after its hitting write or read, with the next row as stop point
  for (int array : arrays) {
    const int node = array / 4;
    const int slot = array % 4;
    std::vector<int> want;
    if (node == lane && slot == bank_slot) want = {vector_row + 1, vector_row + 1};
    if (node != lane && slot == plain_slot) want = {plain_row + 1, plain_row + 1};
    std::string seen;
    for (int row : stops[array]) seen += " " + std::to_string(row);
    harness.check(stops[array] == want, name_of(array) + " stopped at rows [" + seen + " ], expected " +
                                            std::to_string(want.size()) + " stops" +
                                            (want.empty() ? "" : " at row " + std::to_string(want[0])));
    harness.check((bridge.watch(array).exact_stops > 0) == !want.empty(),
                  name_of(array) + (want.empty() ? ": the model bridge saw a stop at a model breakpoint"
                                                 : ": the model bridge never saw the stop at the model's breakpoint"));
  }
  session.ok(to_nodes(session.all_nodes()), TMB_OP_CLEAR_BP, {3});
  for (int node = 0; node < nodes; node++) session.clear(node, slots);
  session.finish();
}

// DATA COMPARE ON THE MAIN ROW'S DATA COLUMNS

TMB_TEST(bp_raw_data_columns, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int node = session.nodes() - 1;
  const int slot = 3;
  const int array = node * 4 + slot;
  const int depth = session.slot(slot).depth;
  const int width = session.slot(slot).width;
  harness.require(width + 8 <= 144, "slot 3 is too wide for this test");
  const int row = static_cast<int>(harness.random_range(2, depth - 2));
  const int spare_row_bit = static_cast<int>(harness.random_range(0, width - 1));

  // Spare column 0 of the main row and a data column of spare row 0 read as 1
  harness.ram(node, slot, false).inject("SA1 " + cell(row, width), harness.cycle());
  harness.ram(node, slot, true).inject("SA1 " + cell(0, spare_row_bit), harness.cycle());
  session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});

  auto bits = [](std::initializer_list<int> set) {
    std::vector<uint32_t> words(5, 0);
    for (int bit : set) words[bit / 32] |= 1u << (bit % 32);
    return words;
  };
  std::vector<uint32_t> every(5, 0xFFFFFFFFu);
  every[4] = 0xFFFFu;  // bits 143:128
  std::vector<uint32_t> data_columns(5, 0);
  for (int bit = 0; bit < width; bit++) data_columns[bit / 32] |= 1u << (bit % 32);
  const std::vector<uint32_t> zero(5, 0);

  struct Case {
    std::string name;
    bool raw;
    int bp_row;
    std::vector<uint32_t> value;
    std::vector<uint32_t> mask;
    bool hits;
  };
  const std::vector<Case> cases{
      {"raw view, zero under a mask of all 144 bits, spare column set", true, row, zero, every, true},
      {"raw view, bit W set and compared", true, row, bits({width}), bits({width}), false},
      {"raw view row 0, zero over the data columns, spare row's column set", true, 0, zero, data_columns, true},
      {"raw view row 0, the spare row's bit set and compared", true, 0, bits({spare_row_bit}), bits({spare_row_bit}),
       false},
      {"repaired view, zero under a mask of all 144 bits", false, row, zero, every, true},
      {"repaired view, a bit above the width set and compared", false, row, bits({width + 5}), bits({width + 5}),
       false},
  };

  for (size_t index = 0; index < cases.size(); index++) {
    const Case& item = cases[index];
    std::vector<uint32_t> payload{TMB_BP_DATA_COMPARE | (static_cast<uint32_t>(slot) << TMB_BP_SLOT_SHIFT),
                                  static_cast<uint32_t>(item.bp_row), 0xFFF};
    payload.insert(payload.end(), item.value.begin(), item.value.end());
    payload.insert(payload.end(), item.mask.begin(), item.mask.end());
    session.ok(to_node(node), TMB_OP_SET_BP, payload);
    session.start(to_node(node, 1u << slot), start_flags(true, item.raw, false, TMB_BG_SOLID));
    harness.check(bridge.array(array).timing_stop_possible == item.hits,
                  item.name + ": the model " + (item.hits ? "has no" : "has a") + " data breakpoint hit");

    int stopped = 0;
    auto on_stop = [&](int which) {
      const std::vector<uint32_t> words = session.status(node);
      const uint32_t cause = field(Session::slot_word(words, slot, 0), 8, 3);
      harness.check(cause == TMB_STOP_BREAKPOINT0, item.name + ": stop cause " + std::to_string(cause));
      stopped++;
      session.drain(which);
      session.ok(to_node(node, 1u << slot), TMB_OP_RESUME);
    };
    session.run({array}, 400000, on_stop, 100);
    session.check_stream(array);
    harness.check(stopped == (item.hits ? 1 : 0), item.name + ": " + std::to_string(stopped) +
                                                      " breakpoint stops, expected " + (item.hits ? "1" : "0"));
    session.clear(node, 1u << slot);
  }
  session.ok(to_node(node), TMB_OP_CLEAR_BP, {3});
  session.finish();
}

// PACKET SCANS LONGER AND SHORTER THAN THE REGISTER

TMB_TEST(tap_long_packet_scan, 4000000) {
  harness.power_up();
  harness.require(harness.wait_boot(200000), "no boot");
  const BuildConfig build = BuildConfig::by_name(harness.build().nodes == 16 ? "large" : "small");
  Model model(build);
  TapDriver& tap = harness.tap();
  wire::PacketAssembler responses;
  int long_scans = 0;
  int short_scans = 0;

  // One PACKET scan of 34 + extra bits; the extra bits go in first, so the register keeps the last 34
  auto scan = [&](bool in_valid, uint32_t word, int extra, uint32_t decoy) {
    tap.select(kIrPacket);
    std::vector<bool> shifted;
    const uint64_t decoy_bits = (uint64_t{decoy} << 2) | 2u;
    for (int bit = 0; bit < extra; bit++) shifted.push_back((decoy_bits >> (bit % kPacketDrBits)) & 1u);
    const uint64_t value = (uint64_t{word} << 2) | (uint64_t{in_valid} << 1);
    for (int bit = 0; bit < kPacketDrBits; bit++) shifted.push_back((value >> bit) & 1u);
    const std::vector<bool> captured = tap.shift_dr(shifted);
    uint64_t head = 0;
    for (int bit = 0; bit < kPacketDrBits; bit++) head |= uint64_t{captured[bit]} << bit;
    if (head & 2u) responses.push(static_cast<uint32_t>(head >> 2), harness.cycle());
    return (head & 1u) != 0;
  };
  // A scan that stops short of 34 bits writes nothing and loses any captured response word
  auto short_scan = [&](uint32_t decoy) {
    tap.select(kIrPacket);
    const int length = static_cast<int>(harness.random_range(3, kPacketDrBits - 1));
    tap.shift_dr((uint64_t{decoy} << 2) | 2u, length);
    short_scans++;
  };

  auto exchange = [&](const Packet& request) {
    const std::vector<uint32_t> words = request.frame();
    for (uint32_t word : words) {
      if (harness.chance(0.5)) short_scan(word ^ 0x5A5A5A5Au);
      int tries = 0;
      while (!scan(true, word, static_cast<int>(harness.random_range(1, 40)), ~word)) {
        harness.require(++tries < 2000, "PACKET refused a word for 2,000 scans");
      }
      long_scans++;
    }
    std::vector<Packet> predicted = model.receive(kTapPort, words);
    harness.require(predicted.size() == 1, "the model predicts " + std::to_string(predicted.size()) + " responses");
    for (int tries = 0; responses.packets().empty(); tries++) {
      harness.require(tries < 2000, "no TAP response to " + request.describe());
      scan(false, 0, static_cast<int>(harness.random_range(0, 40)), TMB_SYNC_WORD);
    }
    const Packet seen = from_wire(responses.packets().front(), kTapPort);
    responses.packets().pop_front();
    harness.check(seen == predicted[0], "TAP response " + seen.describe() + ", expected " + predicted[0].describe());
  };

  uint8_t seq = 0;
  exchange(Packet::request(to_node(0), TMB_OP_ECHO, seq++, {TMB_SYNC_WORD, 0xFFFFFFFFu}));
  exchange(Packet::request(to_node(build.nodes - 1), TMB_OP_NOP, seq++, {}));
  exchange(Packet::request(to_root(), TMB_OP_ROOT_STATUS, seq++, {}));
  for (const std::string& error : responses.errors()) harness.check(false, "TAP response stream: " + error);

  // Nothing else reached the TAP port's framer
  const Packet counters = Packet::request(to_root(), TMB_OP_READ_COUNTERS, harness.next_seq(), {});
  std::vector<Packet> predicted = model.receive(kParallel, counters.frame());
  harness.require(predicted.size() == 1, "no model answer to READ_COUNTERS");
  const wire::Packet seen = harness.transact(tmb::wire::Packet::request(
      tmb::wire::kOpReadCounters, static_cast<uint8_t>(counters.seq()), tmb::wire::Route::root()));
  harness.check(from_wire(seen, kParallel) == predicted[0],
                "READ_COUNTERS " + from_wire(seen, kParallel).describe() + ", expected " + predicted[0].describe());
  harness.note(std::to_string(long_scans) + " long scans, " + std::to_string(short_scans) + " short scans");
}

// AN ERROR RESPONSE AHEAD OF A SLOWER ONE ON THE SAME PORT

TMB_TEST(error_response_overtakes, 4000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();

  // The root command shifts the whole repair chain twice, so it completes long after the framer has
  // judged the packets behind it; the ring command behind it waits for it at the fence
  const uint8_t base = bridge.peek_seq(kParallel);
  Packet capture = Packet::request(to_root(), TMB_OP_CHAIN_CAPTURE, base, {});
  Packet bad_crc = Packet::request(to_node(0), TMB_OP_ECHO, static_cast<uint8_t>(base + 1), {1, 2, 3});
  Packet bad_header = Packet::request(to_node(0), TMB_OP_READ_STATUS, static_cast<uint8_t>(base + 1), {});
  bad_header.command |= 1u << 4;
  Packet bad_seq = Packet::request(to_node(0), TMB_OP_SCAN_READ, static_cast<uint8_t>(base + 9), {});
  Packet nop = Packet::request(to_node(0), TMB_OP_NOP, static_cast<uint8_t>(base + 1), {});
  for (Packet* packet : {&capture, &bad_crc, &bad_header, &bad_seq, &nop}) packet->port = kParallel;

  const size_t before = bridge.arrivals(kParallel).size();
  bridge.send(capture);
  std::vector<uint32_t> words = bad_crc.frame();
  words.back() ^= 0x00010000u;
  bridge.send_words(words);
  bridge.send_words(bad_header.frame());
  bridge.send(bad_seq);
  bridge.send(nop);
  bridge.set_next_seq(kParallel, static_cast<uint8_t>(base + 2));

  const std::vector<const Packet*> order{&bad_crc, &bad_header, &bad_seq, &capture, &nop};
  const std::vector<uint32_t> statuses{TMB_ST_CRC_ERROR, TMB_ST_HEADER_ERROR, TMB_ST_SEQ_ERROR, TMB_ST_OK, TMB_ST_OK};
  for (size_t index = 0; index < order.size(); index++) {
    const Packet response = bridge.wait(kParallel, order[index]->opcode(), static_cast<uint8_t>(order[index]->seq()));
    harness.check(response.status() == statuses[index], response.describe() + ", expected status " +
                                                             std::to_string(statuses[index]));
  }

  // Responses leave in the order they are completed. The error responses are complete within a few
  // clocks of their packets, long before the capture's two passes end, and the NOP cannot be injected
  // until then. The order of those two is not checked here.
  const std::vector<std::pair<uint32_t, uint8_t>>& arrivals = bridge.arrivals(kParallel);
  harness.require(arrivals.size() >= before + order.size(), "responses missing from the arrival list");
  for (size_t index = 0; index < 3; index++) {
    const std::pair<uint32_t, uint8_t>& seen = arrivals[before + index];
    harness.check(seen.first == order[index]->opcode() && seen.second == order[index]->seq(),
                  "response " + std::to_string(index) + " on the parallel port is " + opcode_name(seen.first) +
                      " seq " + std::to_string(seen.second) + ", expected " + opcode_name(order[index]->opcode()) +
                      " seq " + std::to_string(order[index]->seq()));
  }
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// INTERRUPT LEVELS BEHIND THE ARRAY STATES

TMB_TEST(irq_lag, 4000000) {
  Session session(harness);
  session.boot();
  const int node = 0;
  const int faulty = 3;
  const int clean = 1;
  const int depth = session.slot(faulty).depth;

  // Rise and fall cycles of the pins, after each rising edge
  struct Edges {
    uint64_t rise = 0;
    uint64_t fall = 0;
    bool last = false;
  };
  std::map<std::string, Edges> edges;
  auto watch = [&](const std::string& name, bool value) {
    Edges& pin = edges[name];
    if (value && !pin.last) pin.rise = harness.cycle();
    if (!value && pin.last) pin.fall = harness.cycle();
    pin.last = value;
  };
  harness.every_cycle([&] {
    watch("active " + std::to_string(faulty), harness.test_active(node * 4 + faulty));
    watch("active " + std::to_string(clean), harness.test_active(node * 4 + clean));
    watch("irq_done", harness.irq_done());
    watch("irq_fail", harness.irq_fail());
  });
  auto reset_edges = [&] {
    for (auto& entry : edges) entry.second.rise = entry.second.fall = 0;
  };
  auto check_lag = [&](const std::string& what, uint64_t array_edge, uint64_t pin_edge) {
    harness.check(array_edge != 0 && pin_edge == array_edge + 2,
                  what + ": array edge at cycle " + std::to_string(array_edge) + ", pin edge at " +
                      std::to_string(pin_edge) + ", expected two clocks later");
  };

  harness.ram(node, faulty).inject("SA0 " + cell(static_cast<int>(harness.random_range(0, depth - 1)), 0), harness.cycle());
  session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW1}), march_element(TMB_ORDER_UP, {kR1})});
  const std::string active_faulty = "active " + std::to_string(faulty);
  const std::string active_clean = "active " + std::to_string(clean);

  // A run with a failing read: both levels rise, irq_done exactly two clocks after DONE
  harness.check(!harness.irq_done() && !harness.irq_fail(), "interrupts high after boot");
  session.start(to_node(node, 1u << faulty), start_flags(false, false, false, TMB_BG_SOLID));
  session.run({node * 4 + faulty}, 400000);
  harness.step(4);
  check_lag("irq_done rise after the first run", edges[active_faulty].fall, edges["irq_done"].rise);
  harness.check(edges["irq_fail"].rise > edges[active_faulty].rise + 2 &&
                    edges["irq_fail"].rise <= edges[active_faulty].fall + 2,
                "irq_fail rose at cycle " + std::to_string(edges["irq_fail"].rise) + ", outside the run (" +
                    std::to_string(edges[active_faulty].rise) + " to " + std::to_string(edges[active_faulty].fall) +
                    ")");

  // START leaves DONE and clears the failed flag in its clock: both levels fall two clocks later
  reset_edges();
  session.start(to_node(node, 1u << faulty), start_flags(false, false, false, TMB_BG_SOLID));
  session.run({node * 4 + faulty}, 400000);
  harness.step(4);
  check_lag("irq_done fall at the second START", edges[active_faulty].rise, edges["irq_done"].fall);
  check_lag("irq_fail fall at the second START", edges[active_faulty].rise, edges["irq_fail"].fall);
  check_lag("irq_done rise after the second run", edges[active_faulty].fall, edges["irq_done"].rise);
  harness.check(harness.irq_fail() && harness.irq_done(), "interrupts low after the second failing run");

  // CLEAR_STATUS returns the array to IDLE with no failed flag
  session.clear(node, 1u << faulty);
  harness.step(4);
  harness.check(!harness.irq_done() && !harness.irq_fail(), "interrupts high after CLEAR_STATUS");

  // A clean run: irq_done alone
  reset_edges();
  session.start(to_node(node, 1u << clean), start_flags(false, false, false, TMB_BG_SOLID));
  session.run({node * 4 + clean}, 400000);
  harness.step(4);
  check_lag("irq_done rise after the clean run", edges[active_clean].fall, edges["irq_done"].rise);
  harness.check(edges["irq_fail"].rise == 0 && !harness.irq_fail(), "irq_fail rose in a run with no failing read");
  session.clear(node, 1u << clean);
  session.finish();
}

// PORT_IN_READY AGAINST PORT_IN_VALID

TMB_TEST(ready_without_valid, 4000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  uint64_t probes = 0;
  uint64_t seen[2][2] = {{0, 0}, {0, 0}};  // [valid as driven][ready]

  // After the inputs of a clock are driven, flip port_in_valid alone and compare port_in_ready
  auto probe = [&] {
    auto& top = harness.top();
    const bool valid = top.port_in_valid;
    const bool ready = top.port_in_ready;
    top.port_in_valid = !valid;
    harness.eval();
    const bool flipped = top.port_in_ready;
    top.port_in_valid = valid;
    harness.eval();
    harness.check(flipped == ready && static_cast<bool>(top.port_in_ready) == ready,
                  "port_in_ready is " + std::to_string(ready) + " with port_in_valid " + std::to_string(valid) +
                      " and " + std::to_string(flipped) + " with it flipped, at cycle " +
                      std::to_string(harness.cycle()));
    seen[valid][ready]++;
    probes++;
  };
  auto run = [&](uint64_t cycles) {
    for (uint64_t cycle = 0; cycle < cycles; cycle++) {
      harness.step(1);
      probe();
    }
  };

  // Reset and boot
  bridge.power_up(false);
  for (int cycles = 0; !harness.boot_done(); cycles++) {
    harness.require(cycles < 200000, "no boot");
    harness.step(1);
    probe();
  }

  // Traffic that fills the command store and waits on the egress
  for (int round = 0; round < 3; round++) {
    harness.port_out().ready = round == 1 ? 0.02 : 0.75;
    harness.port_in().gap = round == 2 ? 0.6 : 0.1;
    for (int packet = 0; packet < 6; packet++) {
      std::vector<uint32_t> payload(static_cast<size_t>(harness.random_range(0, 32)));
      for (uint32_t& word : payload) word = static_cast<uint32_t>(harness.random_range(0, 0xFFFFFFFFu));
      bridge.send(bridge.request(to_node(static_cast<int>(harness.random_range(0, session.nodes() - 1))), TMB_OP_ECHO,
                                 payload));
      bridge.send(bridge.request(to_root(), TMB_OP_ROOT_STATUS));
      Packet broken = bridge.request(to_node(0), TMB_OP_NOP);
      std::vector<uint32_t> words = broken.frame();
      words.back() ^= 1u;
      bridge.send_words(words);
      bridge.follow_framer(kParallel);
    }
    run(3000);
    harness.port_out().ready = 0.75;
    harness.require(bridge.settle(kParallel, 200000), "responses missing");
  }
  run(200);

  harness.note(std::to_string(probes) + " clocks probed; with valid low ready was 0 in " + std::to_string(seen[0][0]) +
               " and 1 in " + std::to_string(seen[0][1]) + ", with valid high 0 in " + std::to_string(seen[1][0]) +
               " and 1 in " + std::to_string(seen[1][1]));
  for (int valid = 0; valid < 2; valid++) {
    for (int ready = 0; ready < 2; ready++) {
      harness.check(seen[valid][ready] > 0, "no clock probed with port_in_valid " + std::to_string(valid) +
                                                " and port_in_ready " + std::to_string(ready));
    }
  }
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// CHAIN_ERROR AFTER A FIRST ATTEMPT THAT UPDATED

TMB_TEST(chain_error_after_update, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int arrays = session.arrays();
  const int chain_bits = arrays * static_cast<int>(TMB_REPAIR_BITS);

  // The root copy takes one set of words and the registers another
  std::vector<std::vector<uint32_t>> sent(arrays);
  std::vector<std::vector<uint32_t>> old(arrays);
  for (int array = 0; array < arrays; array++) {
    sent[array] = random_repair(session, array);
    session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_WRITE_REPAIR, sent[array]);
  }
  session.ok(to_root(), TMB_OP_CHAIN_CAPTURE);
  for (int array = 0; array < arrays; array++) {
    do {
      old[array] = random_repair(session, array);
    } while (old[array] == sent[array]);
    session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_WRITE_REPAIR, old[array]);
  }

  // A probe marks every 16th shift, so the test sees the first pass under way
  const int probe_period = 16;
  harness.damage_chain(probe_period, 0, true);
  bridge.model().chain_return_broken = true;
  const Packet load = bridge.request(to_root(), TMB_OP_CHAIN_LOAD);
  bridge.send(load);
  const uint64_t target = static_cast<uint64_t>(chain_bits) * 5 / (8 * probe_period);
  harness.require(harness.wait_until([&] { return harness.chain_damage_count() >= target; }, 200000),
                  "the chain load never shifted");
  const int shifted = static_cast<int>(harness.chain_damage_count() + 1) * probe_period;

  // Counted from the next shift, the second pass of the hook is the middle of the load's third pass,
  // the capture, and every later pass is damaged too. So the first attempt's checked pass is whole
  // and updates, its capture check fails, and the second attempt fails its load check.
  const int offset = chain_bits + chain_bits / 2 - shifted;
  harness.require(shifted < chain_bits - 2 * probe_period && offset > 0 && offset < chain_bits,
                  "the probe saw " + std::to_string(shifted) + " shifts, past the first pass");
  const uint64_t before = harness.chain_damage_count();
  harness.damage_chain(chain_bits, offset, true);
  const Packet failed = bridge.wait(load);
  harness.check(failed.status() == TMB_ST_CHAIN_ERROR && failed.payload.empty(),
                "CHAIN_LOAD with the capture pass damaged: " + failed.describe());
  harness.check(harness.chain_damage_count() - before >= 2,
                std::to_string(harness.chain_damage_count() - before) + " bits inverted after the first pass");
  harness.damage_chain(0, 0, false);
  bridge.model().chain_return_broken = false;

  // The first attempt's update stands: every register holds the words sent
  for (int array = 0; array < arrays; array++) {
    RepairRegister& repair = bridge.array(array).repair;
    repair = bridge.model().root_copy.at(array);
    harness.require(repair.words() == sent[array], "the model's root copy differs from the captured words");
  }
  int holding_sent = 0;
  int holding_old = 0;
  for (int array = 0; array < arrays; array++) {
    const Packet response = session.command(to_node(array / 4, 1u << (array % 4)), TMB_OP_READ_REPAIR);
    holding_sent += response.payload == sent[array];
    holding_old += response.payload == old[array];
  }
  harness.check(holding_sent == arrays, std::to_string(holding_sent) + " arrays hold the words sent and " +
                                            std::to_string(holding_old) + " their earlier words, of " +
                                            std::to_string(arrays));

  // A clean load passes again
  session.ok(to_root(), TMB_OP_CHAIN_LOAD);
  session.finish();
}

// FUSE_BOOT HOLDS RING PACKETS

TMB_TEST(fuse_boot_fence, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int last = session.nodes() - 1;
  bool boot_dropped = false;
  harness.every_cycle([&] {
    if (!harness.boot_done()) boot_dropped = true;
  });

  // Parallel port: a repair write queued right behind FUSE_BOOT takes effect after boot's chain load
  const int first = 3;
  session.ok(to_node(0, 1u << first), TMB_OP_WRITE_REPAIR, random_repair(session, first));
  const std::vector<uint32_t> after_boot = random_repair(session, first);
  const size_t arrived = bridge.arrivals(kParallel).size();
  const Packet boot = bridge.request(to_root(), TMB_OP_FUSE_BOOT);
  const Packet write = bridge.request(to_node(0, 1u << first), TMB_OP_WRITE_REPAIR, after_boot);
  bridge.send(boot);
  bridge.send(write);
  harness.check(bridge.wait(boot).status() == TMB_ST_OK, "FUSE_BOOT refused");
  harness.check(bridge.wait(write).status() == TMB_ST_OK, "WRITE_REPAIR refused");
  const std::vector<std::pair<uint32_t, uint8_t>>& order = bridge.arrivals(kParallel);
  harness.check(order.size() >= arrived + 2 && order[arrived].first == TMB_OP_FUSE_BOOT,
                "the WRITE_REPAIR behind FUSE_BOOT was answered first");
  const Packet first_read = session.ok(to_node(0, 1u << first), TMB_OP_READ_REPAIR);
  harness.check(first_read.payload == after_boot, "array " + std::to_string(first) + " reads " +
                                                      first_read.describe() + " after the write behind FUSE_BOOT");

  // TAP port: the last word of a repair write is written while FUSE_BOOT from the parallel port runs
  const int second = last * 4 + 1;
  session.ok(to_node(last, 1u << 1), TMB_OP_WRITE_REPAIR, random_repair(session, second));
  const std::vector<uint32_t> tap_words = random_repair(session, second);
  const Packet tap_write = bridge.request(to_node(last, 1u << 1), TMB_OP_WRITE_REPAIR, tap_words, kTapPort);
  const Packet boot_again = bridge.request(to_root(), TMB_OP_FUSE_BOOT);
  uint64_t boot_entered = 0;
  bridge.send_words(tap_write.frame(), kTapPort, [&] {
    bridge.send(boot_again);
    harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 20000),
                    "FUSE_BOOT never entered the parallel port");
    boot_entered = bridge.last_word_cycle();
    harness.step(100);
  });
  const uint64_t written = harness.cycle();
  harness.check(bridge.wait(boot_again).status() == TMB_ST_OK, "second FUSE_BOOT refused");
  harness.check(bridge.wait(tap_write).status() == TMB_ST_OK, "TAP WRITE_REPAIR refused");
  harness.note("the TAP word went in " + std::to_string(written - boot_entered) +
               " cycles after FUSE_BOOT's last word");
  const Packet second_read = session.ok(to_node(last, 1u << 1), TMB_OP_READ_REPAIR);
  harness.check(second_read.payload == tap_words, "array " + std::to_string(second) + " reads " +
                                                      second_read.describe() + " after the TAP write during FUSE_BOOT");

  harness.check(!boot_dropped, "boot_done fell during FUSE_BOOT");
  session.finish();
}
