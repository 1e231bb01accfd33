#include <algorithm>
#include <set>

#include "top_session.h"

using namespace tmb;

namespace {

constexpr int kEccSlot = 2;

std::string cell(int row, int bit) { return "row=" + std::to_string(row) + " bit=" + std::to_string(bit); }

void inject(Harness& harness, int node, bool spare, const std::string& fault) {
  harness.ram(node, kEccSlot, spare).inject(fault, harness.cycle());
}

// READ_ECC once the node's ECC state is settled; the answer must equal the model's state
EccRead read_exact(Session& session, int array) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  const int node = array / 4;
  harness.require(harness.wait_until([&] { return bridge.ecc_settled(node); }, 400),
                  "the ECC state of node " + std::to_string(node) + " never settled");
  EccNodeState early = bridge.ecc_state(node);
  EccNodeState late = early;
  const std::vector<uint32_t> want = early.read(array % 4, 0, false);
  const std::vector<uint32_t> want_late = late.read(array % 4, 0, true);
  EccRead read = session.read_ecc(array);
  harness.check(read.response.payload == want || read.response.payload == want_late,
                "READ_ECC of array " + std::to_string(array) + " returned " + describe_words(read.response.payload) +
                    ", the model's state gives " + describe_words(want));
  return read;
}

uint32_t ecc_view(bool diagnosis, bool stop_on_fail, uint32_t background) {
  return start_flags(diagnosis, false, stop_on_fail, background) | TMB_START_ECC_VIEW;
}

// Results of the code words of an ECC-view record
int record_result(const Record& record, int word) {
  return static_cast<int>((record.words()[0] >> (word ? TMB_RECORD_ECC_RESULT1_SHIFT : TMB_RECORD_ECC_RESULT0_SHIFT)) &
                          TMB_RECORD_ECC_RESULT_MASK);
}

}  // namespace

// MARCH C- IN THE ECC VIEW ON THE 4,096-WORD SLOT

// Three runs of March C- in the ECC view: no fault, single faults (corrected, no fail) and a double
// fault in one code word (fails). Each run takes at most 10N + 32 clocks from the START to DONE,
// measured as for the other views, and its fail stream and ECC counts equal the model's. The failing
// run is in production mode, because in diagnosis mode records that the host has not yet read hold
// fail FIFO slots, and the ECC view's longer compare then stalls the read-only last element.
TMB_TEST(ecc_view_march_c, 3000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int node = 0;
  const int array = node * 4 + kEccSlot;
  const SlotDesc& desc = session.slot(kEccSlot);
  const int depth = desc.depth;
  harness.require(depth == 4096 && desc.ecc, "this test needs the large build's 4,096-word ECC slot");
  const uint64_t limit = 10ull * depth + 32;
  const int code_words = ecc_code_words(desc.width);

  uint64_t irq_cycle = 0;
  harness.every_cycle([&] {
    if (!irq_cycle && harness.irq_done()) irq_cycle = harness.cycle();
  });

  // Rows for the faults
  std::set<int> chosen;
  while (chosen.size() < 5) chosen.insert(static_cast<int>(harness.random_range(0, depth - 1)));
  const std::vector<int> rows(chosen.begin(), chosen.end());

  session.configure(to_node(node), march_c_minus());
  struct Run {
    const char* name;
    uint32_t flags;
    std::function<void()> faults;
    bool fails;
  };
  const std::vector<Run> runs{
      {"no fault", ecc_view(true, false, TMB_BG_SOLID), nullptr, false},
      {"single faults", ecc_view(false, false, TMB_BG_CHECKERBOARD),
       [&] {
         // A stuck data bit, a check bit with a transition fault, one fault in each code word
         inject(harness, node, false, "SA1 " + cell(rows[0], ecc_data_column(17)));
         inject(harness, node, false, "TF " + cell(rows[1], ecc_check_column(code_words - 1, 3)) + " fail=rise");
         inject(harness, node, false, "SA0 " + cell(rows[2], ecc_data_column(40)));
         inject(harness, node, false, "SA1 " + cell(rows[2], ecc_check_column(code_words - 1, 6)));
       },
       false},
      {"a double fault", ecc_view(false, false, TMB_BG_SOLID),
       [&] {
         // Two data bits of one code word that hold the same background bit, both stuck at 0
         inject(harness, node, false, "SA0 " + cell(rows[3], ecc_data_column(64 * (code_words - 1) + 8)));
         inject(harness, node, false, "SA0 " + cell(rows[3], ecc_data_column(64 * (code_words - 1) + 30)));
       },
       true},
  };

  uint32_t corrected_seen = 0;
  for (const Run& run : runs) {
    if (run.faults) run.faults();
    harness.check(!harness.irq_done(), std::string(run.name) + ": irq_done high before the START");
    irq_cycle = 0;
    session.start(to_node(node, 1u << kEccSlot), run.flags);
    const uint64_t start_cycle = bridge.last_word_cycle();
    harness.require(start_cycle != 0, "the START's last word was not seen entering the port");
    harness.require(harness.wait_until([&] { return irq_cycle != 0; }, limit + 20000), std::string(run.name) + ": irq_done never rose");
    session.run({array}, 200000);
    session.check_stream(array);
    const uint64_t measured = irq_cycle - start_cycle;
    const uint32_t run_cycles = bridge.watch(array).run_cycles;
    harness.note(std::string("March C- in the ECC view on 4,096 words, ") + run.name + ": " + std::to_string(measured) +
                 " cycles from the START's last word entering the port to irq_done (limit " + std::to_string(limit) +
                 "), run cycles " + std::to_string(run_cycles));
    harness.check(measured <= limit, std::string("March C- in the ECC view took ") + std::to_string(measured) +
                                         " cycles with " + run.name + ", over 10N+32 = " + std::to_string(limit));
    harness.check(run_cycles >= 10ull * depth && run_cycles <= limit,
                  "run cycles " + std::to_string(run_cycles) + " outside 10N to 10N+32");

    // A corrected read is not a fail; an uncorrectable code word is
    const std::vector<uint32_t> status = session.status(node);
    const bool failed = Session::slot_word(status, kEccSlot) & TMB_SLOT_FAILED;
    harness.check(failed == run.fails, std::string(run.name) + ": the run " + (failed ? "failed" : "passed"));
    const std::vector<Record>& stream = bridge.model_stream(array);
    for (const Record& record : stream) {
      harness.check(record.row == rows[3] && record_result(record, code_words - 1) == TMB_ECC_UNCORRECTABLE,
                    std::string(run.name) + ": record " + record.describe() + " in the model's stream");
    }
    harness.check(run.fails == !stream.empty(), std::string(run.name) + ": " + std::to_string(stream.size()) + " records");

    const EccRead read = read_exact(session, array);
    corrected_seen += read.corrected;
    harness.check((read.uncorrectable > 0) == run.fails, std::string(run.name) + ": READ_ECC counts " +
                                                              std::to_string(read.uncorrectable) + " uncorrectable code words");
    session.clear_ecc(to_node(node, 1u << kEccSlot));
    session.clear(node, 1u << kEccSlot);
  }
  harness.check(corrected_seen > 0, "no corrected code word in the runs with single faults");
  session.finish();
}

// STOPS AND RESUMES IN THE ECC VIEW

// An ECC-view run with double and triple faults, single faults, a faulty spare row and a spare column,
// stopped on every fail and by STOP commands. The fail stream read with READ_FAIL, ECC fields
// included, must equal the model's uninterrupted run, and the ECC counts the model's.
TMB_TEST(ecc_view_stop_resume, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const SlotDesc& desc = session.slot(kEccSlot);
  const int depth = desc.depth;
  const int width = desc.width;
  const int code_words = ecc_code_words(width);
  const int last = session.nodes() - 1;

  for (int node : {0, last}) {
    std::set<int> chosen;
    while (chosen.size() < 12) chosen.insert(static_cast<int>(harness.random_range(2, depth - 1)));
    const std::vector<int> rows(chosen.begin(), chosen.end());
    const int word = static_cast<int>(harness.random_range(0, code_words - 1));
    auto data_column = [&](int bit) { return ecc_data_column(64 * word + bit); };

    // Doubles in one code word: two data bits that hold the same background bit, and a data bit with
    // a check bit
    for (int index = 0; index < 5; index++) {
      inject(harness, node, false, "SA1 " + cell(rows[index], data_column(index * 10)));
      inject(harness, node, false, "SA1 " + cell(rows[index], data_column(index * 10 + 2)));
    }
    inject(harness, node, false, "SA0 " + cell(rows[10], data_column(13)));
    inject(harness, node, false, "SA1 " + cell(rows[10], ecc_check_column(word, 4)));

    // Triples, which the code may miscorrect
    inject(harness, node, false, "SA1 " + cell(rows[5], data_column(1)));
    inject(harness, node, false, "SA1 " + cell(rows[5], data_column(2)));
    inject(harness, node, false, "SA1 " + cell(rows[5], data_column(4)));

    // Singles, corrected and never failing
    inject(harness, node, false, "SA0 " + cell(rows[6], data_column(60)));
    inject(harness, node, false, "TF " + cell(rows[7], ecc_check_column(word, 7)) + " fail=fall");

    // Spare row 0 serves rows[8] and has a double; spare column 1 serves a data column, and the
    // column it replaces is broken on rows[9]
    inject(harness, node, true, "SA1 " + cell(0, data_column(33)));
    inject(harness, node, true, "SA1 " + cell(0, data_column(34)));
    inject(harness, node, false, "SA0 " + cell(rows[8], data_column(10)));
    inject(harness, node, false, "SA1 " + cell(rows[9], data_column(50)));
    inject(harness, node, false, "SA0 " + cell(rows[9], data_column(51)));
    session.ok(to_node(node, 1u << kEccSlot), TMB_OP_WRITE_REPAIR,
               {TMB_REPAIR_ROW0_VALID | static_cast<uint32_t>(rows[8]),
                TMB_REPAIR_COL1_VALID | (static_cast<uint32_t>(data_column(50)) << TMB_REPAIR_COL1_SHIFT)});
  }
  session.configure(to_nodes((1u << last) | 1u), march_c_minus());

  auto resume = [&](int array) {
    session.drain(array);
    harness.step(harness.random_range(10, 400));
    session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_RESUME);
  };
  const std::vector<int> arrays{kEccSlot, last * 4 + kEccSlot};

  // Stop on every fail, on both nodes at once
  session.start(to_nodes((1u << last) | 1u, 1u << kEccSlot), ecc_view(true, true, TMB_BG_CHECKERBOARD));
  session.run(arrays, 8000000, resume);
  for (int array : arrays) {
    session.check_stream(array);
    harness.check(bridge.watch(array).timing_stops > 0, "stop on fail never stopped array " + std::to_string(array));
    const std::vector<Record>& stream = bridge.model_stream(array);
    harness.check(stream.size() >= 5, "array " + std::to_string(array) + " has " + std::to_string(stream.size()) +
                                          " records in the model's stream");
    for (const Record& record : stream) {
      int failing = 0;
      for (int word = 0; word < code_words; word++) failing += record_result(record, word) != TMB_ECC_NONE;
      harness.check(failing > 0 || record.syndrome.any(), "record " + record.describe() + " has no ECC result and no syndrome");
    }
    read_exact(session, array);
    session.clear_ecc(to_node(array / 4, 1u << kEccSlot));
    session.clear(array / 4, 1u << kEccSlot);
  }

  // STOP commands at random points of a run on node 0, with stop on fail as well
  session.start(to_node(0, 1u << kEccSlot), ecc_view(true, true, TMB_BG_SOLID));
  for (int stop = 0; stop < 4; stop++) {
    harness.step(harness.random_range(200, static_cast<uint64_t>(depth)));
    const Packet response = session.command(to_node(0, 1u << kEccSlot), TMB_OP_STOP);
    if (response.status() != TMB_ST_OK) break;
    for (int poll = 0;; poll++) {
      harness.require(poll < 400, "array 2 never reached STOPPED after STOP");
      if (Session::state_of(session.status(0), kEccSlot) == TMB_ARRAY_STOPPED) break;
      session.read_fails(kEccSlot);
      harness.step(50);
    }
    resume(kEccSlot);
  }
  session.run({kEccSlot}, 8000000, resume);
  session.check_stream(kEccSlot);
  read_exact(session, kEccSlot);

  // Production mode with no stop: the records that find room in the FIFO
  session.clear(0, 1u << kEccSlot);
  session.clear_ecc(to_node(0, 1u << kEccSlot));
  session.start(to_node(0, 1u << kEccSlot), ecc_view(false, false, TMB_BG_SOLID));
  session.run({kEccSlot}, 8000000);
  session.check_stream(kEccSlot);
  read_exact(session, kEccSlot);
  session.finish();
}
