#include <algorithm>
#include <map>

#include "top_session.h"

using namespace tmb;

namespace {

void inject(Harness& harness, int node, int slot, bool spare, const std::string& fault) {
  harness.ram(node, slot, spare).inject(fault, harness.cycle());
}

std::string cell(int row, int bit) { return "row=" + std::to_string(row) + " bit=" + std::to_string(bit); }

std::vector<int> arrays_of(int node, uint32_t slots) {
  std::vector<int> arrays;
  for (int slot = 0; slot < 4; slot++) {
    if (slots & (1u << slot)) arrays.push_back(node * 4 + slot);
  }
  return arrays;
}

// Faults of every kind, placed so that each slot sees several kinds
void inject_mixed(Session& session, int node) {
  Harness& harness = session.harness;
  const int w0 = session.slot(0).width;
  const int w1 = session.slot(1).width;
  const int depth2 = session.slot(2).depth;
  const int w2 = session.slot(2).width;

  inject(harness, node, 0, false, "SA0 " + cell(5, 3));
  inject(harness, node, 0, false, "SA1 " + cell(9, w0 + 1));
  inject(harness, node, 0, false, "TF " + cell(12, 7) + " fail=rise");
  inject(harness, node, 0, false, "CFIN arow=20 abit=1 vrow=21 vbit=1 on=rise");
  inject(harness, node, 0, false, "RDF " + cell(33, 0));
  inject(harness, node, 0, true, "SA1 " + cell(1, 2));

  inject(harness, node, 1, false, "CFID arow=3 abit=4 vrow=40 vbit=4 on=fall value=1");
  inject(harness, node, 1, false, "CFST arow=50 abit=0 vrow=51 vbit=0 state=1 value=0");
  inject(harness, node, 1, false, "DRDF " + cell(60, w1 - 1));
  inject(harness, node, 1, false, "ADF row=7 maps=8");
  inject(harness, node, 1, true, "TF " + cell(0, 5) + " fail=fall");

  inject(harness, node, 2, false, "ADF row=100 also=200 read=or");
  inject(harness, node, 2, false, "SA0 " + cell(depth2 - 1, w2 - 1));
  inject(harness, node, 2, false, "CFIN arow=" + std::to_string(depth2 / 2) + " abit=3 vrow=1 vbit=3 on=any");

  inject(harness, node, 3, false, "ADF row=3 also=4");
  inject(harness, node, 3, false, "TF " + cell(10, 2) + " fail=fall");
  inject(harness, node, 3, false, "CFIN arow=15 abit=0 vrow=15 vbit=1 on=any");
  inject(harness, node, 3, true, "SA0 " + cell(0, 4));
}

// Runs the listed arrays to the end and checks every array's fail stream against the model's
void run_and_check(Session& session, const std::vector<int>& arrays, uint64_t max_cycles) {
  session.run(arrays, max_cycles);
  for (int array : arrays) session.check_stream(array);
}

void clear_all(Session& session, const std::vector<int>& arrays) {
  for (int array : arrays) session.clear(array / 4, 1u << (array % 4));
}

}  // namespace

// EVERY ORDER, BACKGROUND AND OPERATION, WITH INJECTED FAULTS

TMB_TEST(march_orders, 60000000) {
  Session session(harness);
  session.boot();
  const int last = session.nodes() - 1;
  const uint32_t all_slots = 0xF;
  const uint32_t two_port = session.two_port_slots();
  inject_mixed(session, 0);
  inject_mixed(session, last);

  // Retention on a node of its own, so that no FIFO stall stretches the time between accesses: one
  // cell decays across a pause, and the other is far from its time
  const int quiet = 1;
  inject(harness, quiet, 0, false, "RET " + cell(10, 4) + " level=0 cycles=2000");
  inject(harness, quiet, 0, false, "RET " + cell(11, 4) + " level=0 cycles=400000");
  inject(harness, quiet, 1, false, "RET " + cell(30, 6) + " level=0 cycles=2000");
  inject(harness, quiet, 3, false, "SA1 " + cell(2, 0));

  const uint32_t three = (1u << last) | (1u << quiet) | 1u;
  std::vector<int> both;
  for (int node : {0, quiet, last}) {
    for (int array : arrays_of(node, all_slots)) both.push_back(array);
  }

  // Every address order, checkerboard, raw view
  const std::vector<uint32_t> orders{
      march_element(TMB_ORDER_UP, {kW0}),
      march_element(TMB_ORDER_UP, {kR0, kW1}),
      march_element(TMB_ORDER_DOWN, {kR1, kW0}),
      march_element(TMB_ORDER_COMPLEMENT, {kR0, kW1}),
      march_element(TMB_ORDER_STRIDE, {kR1, kW0, kR0}),
      march_element(TMB_ORDER_UP, {kR0}),
  };
  session.configure(to_nodes(three), orders, 2);
  session.start(to_nodes(three, all_slots), start_flags(true, true, false, TMB_BG_CHECKERBOARD));
  run_and_check(session, both, 4000000);
  clear_all(session, both);

  // Read-during-write on the two-port slots, row stripe, repaired view with a spare row and column
  for (int node : {0, last}) {
    session.ok(to_node(node, 1), TMB_OP_WRITE_REPAIR, {TMB_REPAIR_ROW0_VALID | 5u, TMB_REPAIR_COL0_VALID | 7u});
    session.ok(to_node(node, 2), TMB_OP_WRITE_REPAIR,
               {TMB_REPAIR_ROW1_VALID | (8u << TMB_REPAIR_ROW1_SHIFT), TMB_REPAIR_COL1_VALID | (4u << TMB_REPAIR_COL1_SHIFT)});
  }
  const std::vector<uint32_t> read_during_write{
      march_element(TMB_ORDER_UP, {kW1}),
      march_element(TMB_ORDER_UP, {kRdw0, kR0}),
      march_element(TMB_ORDER_DOWN, {kRdw1}),
      march_element(TMB_ORDER_COMPLEMENT, {kR1, kRdw0}),
      march_element(TMB_ORDER_STRIDE, {kR0}),
  };
  session.configure(to_nodes((1u << last) | 1u), read_during_write, 3);
  std::vector<int> two_port_arrays;
  for (int node : {0, last}) {
    for (int array : arrays_of(node, two_port)) two_port_arrays.push_back(array);
  }
  session.start(to_nodes((1u << last) | 1u, two_port), start_flags(true, false, false, TMB_BG_ROW_STRIPE));
  run_and_check(session, two_port_arrays, 2000000);
  clear_all(session, two_port_arrays);

  // Read-during-write is refused on a single-port slot
  Packet refused = session.start(to_node(0, 1u << 2), start_flags(true, false, false, TMB_BG_SOLID));
  harness.check(refused.status() == TMB_ST_PARAM_ERROR, "read-during-write START on a single-port slot: " +
                                                            refused.describe());

  // Programmed word and pauses: the retention cells are read across a pause
  const uint32_t word = 0x0F0F00FFu;
  const std::vector<uint32_t> paused{
      march_element(TMB_ORDER_UP, {kW0}),
      pause_element(8000),
      march_element(TMB_ORDER_UP, {kR0, kW1}),
      pause_element(8000),
      march_element(TMB_ORDER_DOWN, {kR1, kW0}),
      march_element(TMB_ORDER_UP, {kR0}),
  };
  const uint32_t short_slots = 0xF & ~(session.slot(2).depth > 1024 ? 4u : 0u);
  std::vector<int> paused_arrays = arrays_of(quiet, short_slots);
  for (int array : arrays_of(last, short_slots)) paused_arrays.push_back(array);
  session.configure(to_nodes((1u << quiet) | (1u << last)), paused);
  session.start(to_nodes((1u << quiet) | (1u << last), short_slots), start_flags(true, true, false, TMB_BG_WORD), word);
  run_and_check(session, paused_arrays, 2000000);
  clear_all(session, paused_arrays);

  // Column stripe in the repaired view, and solid in production mode on node 0
  session.configure(to_node(0), march_c_minus());
  session.start(to_node(0, 0x9), start_flags(true, false, false, TMB_BG_COLUMN_STRIPE));
  run_and_check(session, arrays_of(0, 0x9), 2000000);
  clear_all(session, arrays_of(0, 0x9));
  session.start(to_node(0, 0xB), start_flags(false, true, false, TMB_BG_SOLID));
  run_and_check(session, arrays_of(0, 0xB), 2000000);
  clear_all(session, arrays_of(0, 0xB));
  session.finish();
}

// MARCH C- CYCLE BUDGET ON THE 4,096-WORD SLOT

TMB_TEST(march_c_budget, 2000000) {
  Session session(harness);
  session.boot();
  const int slot = 2;
  const int depth = session.slot(slot).depth;
  harness.require(depth == 4096, "this test needs the large build's 4,096-word slot");
  const uint64_t limit = 10ull * depth + 32;

  uint64_t irq_cycle = 0;
  uint64_t inactive_cycle = 0;
  harness.every_cycle([&] {
    if (!irq_cycle && harness.irq_done()) irq_cycle = harness.cycle();
    if (!inactive_cycle && !harness.test_active(slot) && irq_cycle) inactive_cycle = harness.cycle();
  });

  session.configure(to_node(0), march_c_minus());
  struct View {
    const char* name;
    uint32_t flags;
  };
  for (const View& view : {View{"raw view, diagnosis mode", start_flags(true, true, false, TMB_BG_SOLID)},
                           View{"repaired view, production mode", start_flags(false, false, false, TMB_BG_CHECKERBOARD)}}) {
    harness.check(!harness.irq_done(), "irq_done high before the START");
    irq_cycle = 0;
    inactive_cycle = 0;
    session.start(to_node(0, 1u << slot), view.flags);
    const uint64_t start_cycle = session.bridge.last_word_cycle();
    harness.require(start_cycle != 0, "the START's last word was not seen entering the port");
    harness.require(harness.wait_until([&] { return irq_cycle != 0; }, limit + 20000), "irq_done never rose");
    session.run({slot}, 200000);
    const uint64_t measured = irq_cycle - start_cycle;
    const uint32_t run_cycles = session.bridge.watch(slot).run_cycles;
    harness.note(std::string("March C- on 4,096 words, ") + view.name + ": " + std::to_string(measured) +
                 " cycles from the START's last word entering the port to irq_done (limit " + std::to_string(limit) +
                 "), run cycles " + std::to_string(run_cycles) + ", test_active low at +" +
                 std::to_string(inactive_cycle ? inactive_cycle - start_cycle : 0));
    harness.check(measured <= limit, std::string("March C- took ") + std::to_string(measured) + " cycles in the " +
                                         view.name + ", over 10N+32 = " + std::to_string(limit));
    harness.check(run_cycles >= 10ull * depth && run_cycles <= limit,
                  "run cycles " + std::to_string(run_cycles) + " outside 10N to 10N+32");
    session.clear(0, 1u << slot);
  }
  session.finish();
}

// FOUR ARRAYS IN DIAGNOSIS MODE AT FULL RATE

TMB_TEST(diag_full_rate, 4000000) {
  Session session(harness);
  session.boot();
  const int last = session.nodes() - 1;
  session.configure(to_nodes((1u << last) | 1u), march_c_minus());

  for (bool raw : {true, false}) {
    session.start(to_nodes((1u << last) | 1u, 0xF), start_flags(true, raw, false, TMB_BG_CHECKERBOARD));
    std::vector<int> arrays = arrays_of(0, 0xF);
    for (int array : arrays_of(last, 0xF)) arrays.push_back(array);
    session.run(arrays, 1000000);

    // Grant to done: the operations, then the 6 clocks of fill and drain and 2 for the grant's return
    for (int array : arrays) {
      const uint64_t operations = 10ull * session.slot(array % 4).depth;
      const uint32_t cycles = session.bridge.watch(array).run_cycles;
      harness.check(cycles >= operations && cycles <= operations + 8,
                    "array " + std::to_string(array) + (raw ? " raw" : " repaired") + " view ran " +
                        std::to_string(cycles) + " cycles for " + std::to_string(operations) + " operations");
      harness.note("array " + std::to_string(array) + (raw ? " raw" : " repaired") + ": " + std::to_string(cycles) +
                   " run cycles for " + std::to_string(operations) + " operations");
      session.check_stream(array);
    }
    clear_all(session, arrays);
  }
  session.finish();
}

// LOST READ_FAIL RESPONSES

TMB_TEST(read_fail_lost, 20000000) {
  Session session(harness);
  session.boot();
  const int width = session.slot(3).width;
  for (int index = 0; index < 24; index++) {
    const int row = (index * 5 + 3) % session.slot(3).depth;
    inject(harness, 0, 3, false, std::string(index % 2 ? "SA1 " : "SA0 ") + cell(row, index % width));
  }
  for (int index = 0; index < 12; index++) {
    inject(harness, 0, 0, false, "SA1 " + cell(index * 4 + 1, (index * 7) % session.slot(0).width));
  }
  inject(harness, 0, 1, false, "SA0 " + cell(6, 1));
  inject(harness, 0, 1, false, "SA1 " + cell(40, 2));

  // Slot 1 is read through the TAP, the others on the parallel port
  session.read_port[1] = kTapPort;
  session.lose_chance = 0.3;
  session.configure(to_node(0), march_c_minus());
  session.start(to_node(0, 0xB), start_flags(true, true, false, TMB_BG_SOLID));
  run_and_check(session, arrays_of(0, 0xB), 16000000);

  int lost = 0;
  for (int array : arrays_of(0, 0xB)) lost += static_cast<int>(session.host[array].lost);
  harness.note(std::to_string(lost) + " READ_FAIL responses dropped");
  harness.check(lost > 0, "no READ_FAIL response was dropped, so the case was not exercised");
  session.finish();
}

// READ_FAIL SENT AGAIN WITH ITS OWN SEQUENCE NUMBER

// The harness can lose a packet only at the ports. A READ_FAIL whose sync word or CRC is damaged on
// the link never passes its framer, so the same packet sent again runs. One whose answer is lost has
// run, so the same packet again is a DUPLICATE, and the next read acknowledges zero and finds the
// lost answer's records at the head.
TMB_TEST(read_fail_resend, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int node = session.nodes() - 1;
  const int slot = 3;
  const int array = node * 4 + slot;
  const int depth = session.slot(slot).depth;
  const int width = session.slot(slot).width;
  for (int index = 0; index < 20; index++) {
    const int row = static_cast<int>(harness.random_range(0, depth - 1));
    inject(harness, node, slot, false, std::string(index % 2 ? "SA1 " : "SA0 ") + cell(row, index % width));
  }
  session.configure(to_node(node), march_c_minus());
  session.start(to_node(node, 1u << slot), start_flags(true, false, false, TMB_BG_SOLID));

  HostStream& stream = session.host[array];
  auto keep = [&](const Packet& answer) {
    harness.require(answer.status() == TMB_ST_OK && !answer.payload.empty(), "READ_FAIL: " + answer.describe());
    const int count = static_cast<int>(answer.payload[0] & 15u);
    for (int record = 0; record < count; record++) {
      const size_t position = stream.acknowledged + record;
      if (stream.records.size() <= position) {
        stream.records.resize(position + 1);
        stream.have.resize(position + 1, false);
      }
      stream.records[position] = Record::from_words(&answer.payload[1 + 7 * record]);
      stream.have[position] = true;
    }
    stream.pending_ack = static_cast<uint32_t>(count);
  };
  auto records_of = [](const Packet& answer) {
    return std::vector<uint32_t>(answer.payload.begin() + 1, answer.payload.end());
  };

  const int rounds = 12;
  int lost_commands = 0;
  int duplicates = 0;
  for (int round = 0; round < rounds; round++) {
    const int port = (round / 3) % 2 ? kTapPort : kParallel;
    const int kind = round % 3;
    const std::string name = std::string(port == kTapPort ? "TAP" : "parallel") + " round " + std::to_string(round);
    harness.step(harness.random_range(50, 400));
    const uint32_t ack = stream.pending_ack;
    const Packet read = bridge.request(to_node(node, 1u << slot), TMB_OP_READ_FAIL, {ack}, port);

    if (kind < 2) {
      // Lost on the link: no answer for a damaged sync word, CRC_ERROR for a damaged CRC
      std::vector<uint32_t> words = read.frame();
      if (kind == 0) {
        words.front() ^= 1u << harness.random_range(0, 31);
      } else {
        words.back() ^= 1u << harness.random_range(0, 31);
      }
      const size_t before = bridge.arrivals(port).size();
      bridge.send_words(words, port);
      if (kind == 1) {
        const Packet error = bridge.wait(port, TMB_OP_READ_FAIL, static_cast<uint8_t>(read.seq()));
        harness.check(error.status() == TMB_ST_CRC_ERROR, name + ": damaged CRC answered " + error.describe());
      } else {
        harness.step(port == kTapPort ? 4000 : 400);
        harness.check(bridge.arrivals(port).size() == before, name + ": a packet with a damaged sync word was answered");
      }
      lost_commands++;
      bridge.send(read, port);
      const Packet answer = bridge.wait(read, 400000);
      harness.check(answer.status() == TMB_ST_OK, name + ": the READ_FAIL sent again after a loss on the link answered " +
                                                      answer.describe());
      stream.acknowledged += ack;
      keep(answer);
      continue;
    }

    // Answer lost: the same packet again is a duplicate, and a read with acknowledge zero sees the lost
    // answer's records again
    bridge.send(read, port);
    const Packet first = bridge.wait(read, 400000);
    harness.require(first.status() == TMB_ST_OK, name + ": READ_FAIL answered " + first.describe());
    stream.acknowledged += ack;
    stream.pending_ack = 0;
    bridge.send(read, port);
    const Packet again = bridge.wait(read, 400000);
    duplicates += harness.check(again.status() == TMB_ST_DUPLICATE && again.payload.empty(),
                                name + ": the READ_FAIL sent again after its answer was lost answered " + again.describe());
    const Packet next = bridge.command(to_node(node, 1u << slot), TMB_OP_READ_FAIL, {0}, port, 400000);
    harness.require(next.status() == TMB_ST_OK, name + ": READ_FAIL after the duplicate answered " + next.describe());
    const std::vector<uint32_t> lost = records_of(first);
    const std::vector<uint32_t> found = records_of(next);
    harness.check(found.size() >= lost.size() && std::equal(lost.begin(), lost.end(), found.begin()),
                  name + ": the read after the duplicate returned " + describe_words(next.payload) +
                      ", not first the records of the lost answer " + describe_words(first.payload));
    keep(next);
  }
  harness.note(std::to_string(lost_commands) + " READ_FAILs lost on the link and sent again, " +
               std::to_string(duplicates) + " sent again after a lost answer and refused as duplicates");

  // The rest of the run; the host's stream must be the uninterrupted run's
  session.run({array}, 4000000);
  session.check_stream(array);
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
  session.finish();
}

// STOPS AND RESUMES KEEP THE FAIL STREAM

TMB_TEST(stop_resume_stream, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int last = session.nodes() - 1;
  const int depth3 = session.slot(3).depth;
  const int depth2 = session.slot(2).depth;
  for (int node : {0, last}) {
    for (int index = 0; index < 10; index++) {
      inject(harness, node, 2, false, "SA1 " + cell((index * 97 + 11) % depth2, index));
      inject(harness, node, 3, false, "SA0 " + cell((index * 13 + 2) % depth3, index % 16));
    }
    inject(harness, node, 3, false, "SA1 " + cell(9, 3));
    inject(harness, node, 1, false, "SA0 " + cell(9, 0));
    inject(harness, node, 3, true, "SA1 " + cell(0, 1));
  }
  session.configure(to_nodes((1u << last) | 1u), march_c_minus());

  // Resume after the FIFO is read
  auto resume = [&](int array) {
    session.drain(array);
    harness.step(harness.random_range(10, 400));
    session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_RESUME);
  };

  // STOP commands at random points of a long run
  const int long_array = 2;
  session.start(to_node(0, 1u << 2), start_flags(true, true, false, TMB_BG_SOLID));
  for (int stop = 0; stop < 3; stop++) {
    harness.step(harness.random_range(300, 1500));
    const Packet response = session.command(to_node(0, 1u << 2), TMB_OP_STOP);
    if (response.status() != TMB_ST_OK) break;
    for (int poll = 0;; poll++) {
      harness.require(poll < 200, "array 2 never reached STOPPED after STOP");
      if (Session::state_of(session.status(0), 2) == TMB_ARRAY_STOPPED) break;
      session.read_fails(long_array);
      harness.step(50);
    }
    resume(long_array);
  }
  run_and_check(session, {long_array}, 8000000);
  session.clear(0, 1u << 2);

  // Stop on fail, in the raw view with spare-row fails
  session.start(to_node(0, 1u << 3), start_flags(true, true, true, TMB_BG_SOLID));
  session.run({3}, 8000000, resume);
  session.check_stream(3);
  harness.check(bridge.watch(3).timing_stops > 0, "stop on fail never stopped the run");
  session.clear(0, 1u << 3);

  // Address breakpoints: one row, and a masked pair of rows
  session.ok(to_node(0), TMB_OP_SET_BP, {0u | (3u << TMB_BP_SLOT_SHIFT), 17, 0xFFF});
  session.ok(to_node(0), TMB_OP_SET_BP, {1u | (0u << TMB_BP_SLOT_SHIFT), 0x20, 0xFFE});
  session.start(to_node(0, 0x9), start_flags(true, true, false, TMB_BG_CHECKERBOARD));
  session.run({0, 3}, 8000000, resume);
  session.check_stream(0);
  session.check_stream(3);
  session.ok(to_node(0), TMB_OP_CLEAR_BP, {3});
  session.clear(0, 0x9);

  // A data breakpoint that matches only the stuck cell's reads
  const int width3 = session.slot(3).width;
  std::vector<uint32_t> data_bp{0u | TMB_BP_DATA_COMPARE | (3u << TMB_BP_SLOT_SHIFT), 0, 0, 0x8, 0, 0, 0, 0, 0xF, 0, 0, 0, 0};
  harness.require(width3 >= 4, "slot 3 is too narrow");
  session.ok(to_node(0), TMB_OP_SET_BP, data_bp);
  session.start(to_node(0, 1u << 3), start_flags(true, false, false, TMB_BG_SOLID));
  session.run({3}, 8000000, resume);
  session.check_stream(3);
  session.ok(to_node(0), TMB_OP_CLEAR_BP, {1});
  session.clear(0, 1u << 3);

  // A breakpoint in vector form, armed only by the node of the element's lane
  const uint32_t lanes = static_cast<uint32_t>(session.nodes());
  const uint32_t vreg = 5;
  const uint32_t element = lanes * 2 + static_cast<uint32_t>(last);
  session.ok(to_nodes(session.all_nodes()), TMB_OP_SET_BP, {1u | TMB_BP_VECTOR_FORM, vreg | (element << 16), 0});
  session.start(to_nodes((1u << last) | 1u, 1u << 1), start_flags(true, true, false, TMB_BG_SOLID));
  session.run({1, last * 4 + 1}, 8000000, resume);
  session.check_stream(1);
  session.check_stream(last * 4 + 1);
  harness.check(bridge.watch(1).exact_stops == 0, "node 0 stopped on a breakpoint of another lane");
  harness.check(bridge.watch(last * 4 + 1).exact_stops > 0, "the vector-form breakpoint never stopped its lane");
  session.ok(to_nodes(session.all_nodes()), TMB_OP_CLEAR_BP, {2});
  session.clear(0, 1u << 1);
  session.clear(last, 1u << 1);

  // A breakpoint on a row that a spare row replaces still fires
  session.ok(to_node(last, 1u << 3), TMB_OP_WRITE_REPAIR, {TMB_REPAIR_ROW0_VALID | 12u, 0});
  inject(harness, last, 3, true, "SA1 " + cell(0, 2));
  session.ok(to_node(last), TMB_OP_SET_BP, {0u | (3u << TMB_BP_SLOT_SHIFT), 12, 0xFFF});
  session.start(to_node(last, 1u << 3), start_flags(true, false, false, TMB_BG_SOLID));
  session.run({last * 4 + 3}, 8000000, resume);
  session.check_stream(last * 4 + 3);
  harness.check(bridge.watch(last * 4 + 3).exact_stops > 0, "the breakpoint on the remapped row never fired");
  session.ok(to_node(last), TMB_OP_CLEAR_BP, {1});
  session.clear(last, 1u << 3);
  session.ok(to_node(last, 1u << 3), TMB_OP_WRITE_REPAIR, {0, 0});

  session.finish();
}

// A FAIL ON THE LAST ADDRESS OF THE LAST ELEMENT WHILE A BREAKPOINT ON IT FIRES

TMB_TEST(stop_last_address, 8000000) {
  Session session(harness);
  session.boot();
  const int depth = session.slot(3).depth;
  inject(harness, 0, 3, false, "SA1 " + cell(depth - 1, 0));
  inject(harness, 0, 3, false, "SA0 " + cell(depth / 2, 1));
  session.configure(to_node(0), march_c_minus());
  session.ok(to_node(0), TMB_OP_SET_BP, {0u | (3u << TMB_BP_SLOT_SHIFT), static_cast<uint32_t>(depth - 1), 0xFFF});
  auto resume = [&](int array) {
    session.drain(array);
    session.ok(to_node(0, 1u << (array % 4)), TMB_OP_RESUME);
  };
  session.start(to_node(0, 1u << 3), start_flags(true, true, true, TMB_BG_SOLID));
  session.run({3}, 4000000, resume);
  session.check_stream(3);
  session.finish();
}

// FUNCTIONAL ACCESSES THROUGH THE REPAIRED VIEW

namespace {

RowBits random_row(Harness& harness) {
  RowBits row{};
  for (uint64_t& word : row) word = harness.random()();
  return row;
}

RowBits low_bits(const RowBits& row, int bits) {
  RowBits result{};
  for (int bit = 0; bit < bits; bit++) set_row_bit(result, bit, row_bit(row, bit));
  return result;
}

std::string row_text(const RowBits& row, int bits) {
  std::string text;
  for (int bit = bits - 1; bit >= 0; bit--) text += row_bit(row, bit) ? '1' : '0';
  return text;
}

}  // namespace

TMB_TEST(functional_repaired, 4000000) {
  Session session(harness);
  session.boot();
  const int node = harness.options().seed == 1 ? 0 : static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int slot = 3;
  const int array = node * 4 + slot;
  const SlotDesc& desc = session.slot(slot);
  const int width = desc.width;
  const int latency = desc.latency;
  const uint32_t high_address = ~0u << desc.addr_bits & 0xFFFu;  // ignored on input

  // Spare row 0 for one row and spare column 1 for one bit, each over a stuck cell
  const int spare_row = static_cast<int>(harness.random_range(0, desc.depth - 1));
  int other_row = static_cast<int>(harness.random_range(0, desc.depth - 1));
  if (other_row == spare_row) other_row = (other_row + 1) % desc.depth;
  const int column = static_cast<int>(harness.random_range(0, width - 1));
  const int stuck_bit = static_cast<int>(harness.random_range(0, width - 1));
  harness.ram(node, slot).inject("SA1 row=" + std::to_string(spare_row) + " bit=" + std::to_string(stuck_bit), harness.cycle());
  harness.ram(node, slot).inject("SA0 row=" + std::to_string(other_row) + " bit=" + std::to_string(column), harness.cycle());
  harness.ram(node, slot).inject("SA1 row=" + std::to_string(other_row) + " bit=" + std::to_string(width), harness.cycle());
  session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR,
             {TMB_REPAIR_ROW0_VALID | static_cast<uint32_t>(spare_row),
              TMB_REPAIR_COL1_VALID | (static_cast<uint32_t>(column) << TMB_REPAIR_COL1_SHIFT)});
  harness.check(!harness.test_active(array), "test_active high with no test started");

  auto write = [&](int row, const RowBits& data) {
    harness.func_write(array, true, static_cast<uint32_t>(row) | high_address, data);
    harness.step(1);
    harness.func_write(array, false);
  };
  auto read = [&](int row) {
    harness.func_read(array, true, static_cast<uint32_t>(row) | high_address);
    harness.step(1);
    harness.func_read(array, false);
    harness.step(static_cast<uint64_t>(latency) + 1);
    return harness.func_read_data(array);
  };

  // Writes and reads of the replaced row, the row with the stuck column and others
  std::map<int, RowBits> written;
  std::vector<int> rows{spare_row, other_row};
  for (int index = 0; index < 6; index++) rows.push_back(static_cast<int>(harness.random_range(0, desc.depth - 1)));
  for (int row : rows) {
    const RowBits data = random_row(harness);
    write(row, data);
    written[row] = low_bits(data, width);
  }
  harness.step(4);
  for (const auto& [row, data] : written) {
    const RowBits seen = read(row);
    harness.check(seen == data, "functional read of row " + std::to_string(row) + ": " + row_text(seen, width + 8) +
                                    ", written " + row_text(data, width + 8));

    // Physical columns: data bits in place, spare column 1 holds the replaced bit, spare column 0 zero
    const bool replaced = row == spare_row;
    const RowBits cells = replaced ? harness.ram(node, slot, true).peek(0) : harness.ram(node, slot).peek(row);
    RowBits want = data;
    set_row_bit(want, width + 1, row_bit(data, column));
    for (int bit = 0; bit < width + 2; bit++) {
      if (!replaced && row == other_row && (bit == column || bit == width)) continue;  // stuck cells
      if (row_bit(cells, bit) != row_bit(want, bit)) {
        harness.check(false, std::string(replaced ? "spare row 0" : "main row ") + (replaced ? "" : std::to_string(row)) +
                                 " physical column " + std::to_string(bit) + " holds " +
                                 std::to_string(row_bit(cells, bit)) + " after a functional write");
        break;
      }
    }
    if (replaced) {
      const RowBits main = harness.ram(node, slot).peek(row);
      for (int bit = 0; bit < width; bit++) {
        if (bit != stuck_bit && row_bit(main, bit) != row_bit(data, bit)) {
          harness.check(false, "main row " + std::to_string(row) + " under the spare row missed the write at bit " +
                                   std::to_string(bit));
          break;
        }
      }
    }
  }

  // One clock with a read and a write of one row: a single-port array drops the read and keeps its
  // data, a 1R1W array returns the old value
  const int row = rows.back();
  const RowBits before = read(spare_row);
  const RowBits fresh = random_row(harness);
  harness.func_write(array, true, static_cast<uint32_t>(row), fresh);
  harness.func_read(array, true, static_cast<uint32_t>(row));
  harness.step(1);
  harness.func_write(array, false);
  harness.func_read(array, false);
  harness.step(static_cast<uint64_t>(latency) + 1);
  const RowBits same_clock = harness.func_read_data(array);
  const RowBits want_same = desc.two_port ? written[row] : before;
  harness.check(same_clock == want_same, std::string(desc.two_port ? "1R1W" : "single-port") +
                                             " read and write of row " + std::to_string(row) + " in one clock read " +
                                             row_text(same_clock, width) + ", expected " + row_text(want_same, width));
  written[row] = low_bits(fresh, width);
  harness.check(read(row) == written[row], "the write of the shared clock did not land");

  // While a test runs, functional reads give zero and writes are ignored
  session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW1}), march_element(TMB_ORDER_UP, {kR1}),
                                    pause_element(3000)});
  session.start(to_node(node, 1u << slot), start_flags(false, false, false, TMB_BG_SOLID));
  harness.require(harness.wait_until([&] { return harness.test_active(array); }, 2000), "test_active never rose");
  harness.step(2 * static_cast<uint64_t>(desc.depth) + 200);
  const RowBits during = read(other_row);
  harness.check(during == RowBits{}, "functional read during a test returned " + row_text(during, width));
  write(other_row, fresh);
  session.run({array}, 200000);
  harness.require(harness.wait_until([&] { return !harness.test_active(array); }, 2000), "test_active stayed high after DONE");
  RowBits ones{};
  for (int bit = 0; bit < width; bit++) set_row_bit(ones, bit, true);
  const RowBits after = read(other_row);
  harness.check(after == ones, "row " + std::to_string(other_row) + " after the test reads " + row_text(after, width) +
                                   ": the functional write during the test was not ignored");
  session.finish();
}
