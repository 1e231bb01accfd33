#include <algorithm>
#include <map>
#include <set>

#include "top_session.h"

using namespace tmb;

namespace {

constexpr int kEccSlot = 2;

Bits random_bits(Harness& harness, int width) {
  Bits bits;
  for (uint32_t& word : bits.word) word = static_cast<uint32_t>(harness.random()());
  return bits.masked(width);
}

std::string cell(int row, int bit) { return "row=" + std::to_string(row) + " bit=" + std::to_string(bit); }

void inject(Harness& harness, int node, bool spare, const std::string& fault) {
  harness.ram(node, kEccSlot, spare).inject(fault, harness.cycle());
}

// A stuck-at cell that reads the other value than the stored bit of the given code word
std::string stuck_against(const Bits& stored, int row, int column) {
  return std::string(stored.get(column) ? "SA0 " : "SA1 ") + cell(row, column);
}

// Distinct random rows
std::vector<int> pick_rows(Harness& harness, int depth, int count) {
  std::set<int> chosen;
  while (static_cast<int>(chosen.size()) < count) chosen.insert(static_cast<int>(harness.random_range(0, depth - 1)));
  std::vector<int> rows(chosen.begin(), chosen.end());
  std::shuffle(rows.begin(), rows.end(), harness.random());
  return rows;
}

// Stored columns that a written word differs in from the code of its data, in logical columns of
// a row that no spare column serves
Bits stored_flips(Harness& harness, int node, int row, const Bits& data, int width) {
  const Bits stored = to_bits(harness.ram(node, kEccSlot).peek(row)).masked(width);
  return stored ^ ecc_encode(data, ecc_code_words(width));
}

std::vector<int> bit_list(const Bits& bits, int width) {
  std::vector<int> list;
  for (int bit = 0; bit < width; bit++) {
    if (bits.get(bit)) list.push_back(bit);
  }
  return list;
}

// READ_ECC once the node's ECC state is settled. The answer must equal the model's state read with
// or without the held event entering ahead of the read, which the specification leaves free.
EccRead read_exact(Session& session, int array, std::optional<uint16_t> ack = std::nullopt) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  const int node = array / 4;
  harness.require(harness.wait_until([&] { return bridge.ecc_settled(node); }, 400),
                  "the ECC state of node " + std::to_string(node) + " never settled");
  const uint32_t word0 = ack ? (TMB_ECC_ACK_VALID | *ack) : 0u;
  EccNodeState early = bridge.ecc_state(node);
  EccNodeState late = early;
  const std::vector<uint32_t> want = early.read(array % 4, word0, false);
  const std::vector<uint32_t> want_late = late.read(array % 4, word0, true);
  EccRead read = session.read_ecc(array, ack);
  harness.check(read.response.payload == want || read.response.payload == want_late,
                "READ_ECC of array " + std::to_string(array) + " returned " + describe_words(read.response.payload) +
                    ", the model's state gives " + describe_words(want));
  return read;
}

// READ_ECC with acknowledges until the log and the holding register are empty; the entries in the
// order received
std::vector<EccLogEntry> drain_log(Session& session, int array) {
  ModelBridge& bridge = session.bridge;
  const int node = array / 4;
  std::vector<EccLogEntry> entries;
  std::optional<uint16_t> ack;
  for (int reads = 0;; reads++) {
    session.harness.require(reads < 40, "the log of array " + std::to_string(array) + " never drained");
    const EccRead read = read_exact(session, array, ack);
    for (const EccLogEntry& entry : read.entries) entries.push_back(entry);
    if (!read.entries.empty()) ack = read.entries.back().number;
    if (read.count > 0 || read.left > 0) continue;
    session.harness.require(session.harness.wait_until([&] { return bridge.ecc_settled(node); }, 400),
                            "the ECC state of node " + std::to_string(node) + " never settled");
    if (bridge.ecc_state(node).log.empty() && !bridge.ecc_state(node).arrays[array % 4].holding) break;
  }
  return entries;
}

// One functional write in the next clock; returns the cycle of the edge that takes it
uint64_t write_once(ModelBridge& bridge, int array, int row, const Bits& data) {
  bridge.drive_write(array, static_cast<uint32_t>(row), data);
  bridge.harness.step();
  bridge.drive_idle(array);
  return bridge.harness.cycle();
}

// One functional read; returns what the port shows when its data is due
FunctionalResult read_once(ModelBridge& bridge, int array, int row) {
  Harness& harness = bridge.harness;
  bridge.drive_read(array, static_cast<uint32_t>(row));
  harness.step();
  bridge.drive_idle(array);
  const uint64_t due = bridge.read_due(array, harness.cycle());
  harness.step(due - harness.cycle());
  FunctionalResult seen;
  seen.data = to_bits(harness.func_read_data(array));
  seen.corrected = harness.func_read_corrected(array);
  seen.uncorrectable = harness.func_read_uncorrectable(array);
  return seen;
}

std::string describe(const FunctionalResult& result) {
  return result.data.hex() + (result.corrected ? " corrected" : "") + (result.uncorrectable ? " uncorrectable" : "");
}

}  // namespace

// FUNCTIONAL TRAFFIC ON EVERY ECC ARRAY

// Reads and writes at the port's full rate on slot 2 of every node, over rows with single and double
// faults in data and check columns, in the spare rows and in the spare columns. Between bursts the log
// is read and drained, and every READ_ECC must equal the model's state.
TMB_TEST(ecc_func_traffic, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const SlotDesc& desc = session.slot(kEccSlot);
  const int width = desc.width;
  const int data_width = desc.data_width();
  const int code_words = ecc_code_words(width);
  harness.require(desc.ecc && code_words >= 1, "slot 2 is not an ECC slot");

  // FAULTS AND REPAIRS
  // Each fault is placed against the word the row holds once it is first written, so the first reads
  // see it. Later writes of random data show it or not.
  std::map<int, std::vector<int>> rows;
  std::map<int, std::map<int, Bits>> first_data;
  for (int node = 0; node < session.nodes(); node++) {
    rows[node] = pick_rows(harness, desc.depth, 32);
    const std::vector<int>& set = rows[node];
    for (int row : set) first_data[node][row] = random_bits(harness, data_width);
    auto stored = [&](int index) { return ecc_encode(first_data[node][set[index]], code_words); };
    const int last_word = code_words - 1;
    const int data_a = static_cast<int>(harness.random_range(0, 63));
    const int data_b = (data_a + 1 + static_cast<int>(harness.random_range(0, 62))) % 64;
    int data_c = static_cast<int>(harness.random_range(0, 63));
    while (data_c == data_a || data_c == data_b) data_c = (data_c + 1) % 64;
    const int check_a = static_cast<int>(harness.random_range(0, 7));

    // Single faults: a data column, a check column by transition
    inject(harness, node, false, stuck_against(stored(0), set[0], ecc_data_column(data_a)));
    inject(harness, node, false,
           "TF " + cell(set[1], ecc_check_column(0, check_a)) + (stored(1).get(ecc_check_column(0, check_a)) ? " fail=rise" : " fail=fall"));

    // Double faults in one code word
    inject(harness, node, false, stuck_against(stored(2), set[2], ecc_data_column(data_a)));
    inject(harness, node, false, stuck_against(stored(2), set[2], ecc_check_column(0, check_a)));
    inject(harness, node, false, stuck_against(stored(3), set[3], ecc_data_column(64 * last_word + data_a)));
    inject(harness, node, false, stuck_against(stored(3), set[3], ecc_data_column(64 * last_word + data_b)));

    // Spare row 0 serves set[4] and has one fault, spare row 1 serves set[5] and has two. The main
    // rows under them are broken and never read.
    inject(harness, node, true, stuck_against(stored(4), 0, ecc_data_column(data_b)));
    inject(harness, node, true, stuck_against(stored(5), 1, ecc_data_column(data_a)));
    inject(harness, node, true, stuck_against(stored(5), 1, ecc_check_column(0, (check_a + 3) % 8)));
    inject(harness, node, false, stuck_against(stored(4), set[4], ecc_data_column(data_a)));
    inject(harness, node, false, stuck_against(stored(4), set[4], ecc_data_column(data_b)));

    // Spare column 0 replaces a data column and spare column 1 a check column of the last code word.
    // The replaced columns are broken on set[6]; the spare columns have a fault on set[7] (single)
    // and on set[8] with a data fault beside it (double).
    const int replaced_data = ecc_data_column(data_c);
    const int replaced_check = ecc_check_column(last_word, (check_a + 5) % 8);
    inject(harness, node, false, stuck_against(stored(6), set[6], replaced_data));
    inject(harness, node, false, stuck_against(stored(6), set[6], replaced_check));
    inject(harness, node, false, std::string(stored(7).get(replaced_data) ? "SA0 " : "SA1 ") + cell(set[7], width));
    inject(harness, node, false, std::string(stored(8).get(replaced_check) ? "SA0 " : "SA1 ") + cell(set[8], width + 1));
    inject(harness, node, false, stuck_against(stored(8), set[8], ecc_data_column(64 * last_word + data_a)));

    // Two code words: one fault in each of set[9]
    if (code_words > 1) {
      inject(harness, node, false, stuck_against(stored(9), set[9], ecc_data_column(data_a)));
      inject(harness, node, false, stuck_against(stored(9), set[9], ecc_check_column(1, check_a)));
    }

    session.ok(to_node(node, 1u << kEccSlot), TMB_OP_WRITE_REPAIR,
               {TMB_REPAIR_ROW0_VALID | static_cast<uint32_t>(set[4]) | TMB_REPAIR_ROW1_VALID |
                    (static_cast<uint32_t>(set[5]) << TMB_REPAIR_ROW1_SHIFT),
                TMB_REPAIR_COL0_VALID | static_cast<uint32_t>(replaced_data) | TMB_REPAIR_COL1_VALID |
                    (static_cast<uint32_t>(replaced_check) << TMB_REPAIR_COL1_SHIFT)});
  }

  // Every row of the set written once, one node per clock
  for (int index = 0; index < 32; index++) {
    for (int node = 0; node < session.nodes(); node++) {
      const int row = rows[node][index];
      bridge.drive_write(node * 4 + kEccSlot, static_cast<uint32_t>(row), first_data[node][row]);
    }
    harness.step();
  }
  bridge.drive_idle_all();
  harness.step(4);

  // TRAFFIC
  // Each clock carries a read, a write, both (the single-port RAM drops the read) or neither
  uint64_t both_clocks = 0;
  auto burst = [&](uint64_t clocks) {
    for (uint64_t clock = 0; clock < clocks; clock++) {
      for (int node = 0; node < session.nodes(); node++) {
        const std::vector<int>& set = rows[node];
        const uint64_t pick = harness.random_range(0, 99);
        const bool read = pick < 60;
        const bool write = pick >= 40 && pick < 90;
        both_clocks += read && write;
        const int read_row = set[harness.random_range(0, set.size() - 1)];
        const int write_row = set[harness.random_range(0, set.size() - 1)];
        bridge.drive(node * 4 + kEccSlot, read, static_cast<uint32_t>(read_row), write, static_cast<uint32_t>(write_row),
                     random_bits(harness, data_width));
      }
      harness.step();
    }
    bridge.drive_idle_all();
    harness.step(8);
  };

  // A read and a write in one clock: the read is dropped and the port keeps the previous read's data
  {
    const int node = session.nodes() - 1;
    const int array = node * 4 + kEccSlot;
    const int row = rows[node][20];
    const FunctionalResult before = read_once(bridge, array, row);
    harness.check(before.data == first_data[node][row] && !before.corrected && !before.uncorrectable,
                  "read of clean row " + std::to_string(row) + " gave " + describe(before));
    const Bits fresh = random_bits(harness, data_width);
    bridge.drive(array, true, static_cast<uint32_t>(rows[node][0]), true, static_cast<uint32_t>(rows[node][21]), fresh);
    harness.step();
    bridge.drive_idle(array);
    harness.step(static_cast<uint64_t>(desc.latency) + 3);
    const Bits kept = to_bits(harness.func_read_data(array));
    harness.check(kept == before.data, "a read beside a write in one clock changed func_read_data to " + kept.hex() +
                                           " from " + before.data.hex());
    const FunctionalResult after = read_once(bridge, array, rows[node][21]);
    harness.check(after.data == fresh, "the write beside a dropped read stored " + describe(after) + ", written " +
                                           fresh.hex());
  }

  // Three bursts, with functional logging off in the second and a threshold in the third
  struct Round {
    bool logging;
    uint32_t threshold;
    uint64_t clocks;
  };
  std::map<int, uint32_t> corrected;
  std::map<int, uint32_t> uncorrectable;
  std::map<int, uint32_t> entries;
  for (const Round& round : {Round{true, 0, 1500}, Round{false, 0, 1000}, Round{true, 40, 1500}}) {
    session.set_ecc(to_nodes(session.all_nodes(), 1u << kEccSlot), round.logging, round.threshold, 0);
    burst(round.clocks);
    for (int node = 0; node < session.nodes(); node++) {
      const int array = node * 4 + kEccSlot;
      const EccRead read = read_exact(session, array);
      corrected[node] += read.corrected;
      uncorrectable[node] += read.uncorrectable;
      if (!round.logging) {
        harness.check(read.count == 0 && read.not_logged == 0,
                      "node " + std::to_string(node) + " logged " + std::to_string(read.count) + " entries and counted " +
                          std::to_string(read.not_logged) + " not logged with functional logging off");
      }
      const std::vector<EccLogEntry> drained = drain_log(session, array);
      entries[node] += static_cast<uint32_t>(drained.size());
      for (size_t index = 1; index < drained.size(); index++) {
        harness.check(drained[index].number == static_cast<uint16_t>(drained[index - 1].number + 1),
                      "node " + std::to_string(node) + " entry numbers " + std::to_string(drained[index - 1].number) +
                          " then " + std::to_string(drained[index].number));
      }
      session.clear_ecc(to_node(node, 1u << kEccSlot));
    }
  }

  // Both results on every node, and enough traffic compared
  for (int node = 0; node < session.nodes(); node++) {
    harness.check(corrected[node] > 50 && uncorrectable[node] > 20 && entries[node] >= 18,
                  "node " + std::to_string(node) + " counted " + std::to_string(corrected[node]) + " corrected and " +
                      std::to_string(uncorrectable[node]) + " uncorrectable code words and drained " +
                      std::to_string(entries[node]) + " entries");
  }
  const FunctionalStats& stats = bridge.functional_stats();
  harness.note("ecc traffic: " + std::to_string(stats.reads_checked) + " reads and " + std::to_string(stats.writes_checked) +
               " writes compared, " + std::to_string(stats.events) + " events, " + std::to_string(both_clocks) +
               " clocks with a read beside a write");
  harness.check(stats.reads_checked > 1000ull * session.nodes() && stats.writes_checked > 1000ull * session.nodes(),
                "too little traffic compared");
  session.finish();
}

// A WRITE THEN A READ OF THE SAME ROW IN THE NEXT CLOCK

// The write reaches the RAM in the clock it is presented, so a read in the next clock returns the new
// data. Rows served by a spare row, rows under both spare columns and rows with one fault are included;
// every read must return exactly the data written one clock before.
TMB_TEST(ecc_write_read_next_clock, 4000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const SlotDesc& desc = session.slot(kEccSlot);
  const int width = desc.width;
  const int data_width = desc.data_width();
  const int code_words = ecc_code_words(width);

  std::map<int, std::vector<int>> rows;
  std::map<int, std::set<int>> faulty;
  for (int node = 0; node < session.nodes(); node++) {
    rows[node] = pick_rows(harness, desc.depth, 48);
    const std::vector<int>& set = rows[node];
    const int column = static_cast<int>(harness.random_range(0, width - 1));
    session.ok(to_node(node, 1u << kEccSlot), TMB_OP_WRITE_REPAIR,
               {TMB_REPAIR_ROW0_VALID | static_cast<uint32_t>(set[0]),
                TMB_REPAIR_COL0_VALID | static_cast<uint32_t>(ecc_data_column(5)) | TMB_REPAIR_COL1_VALID |
                    (static_cast<uint32_t>(ecc_check_column(code_words - 1, 2)) << TMB_REPAIR_COL1_SHIFT)});
    for (int index = 1; index <= 4; index++) {
      inject(harness, node, false, std::string(index % 2 ? "SA1 " : "SA0 ") + cell(set[index], (column + index) % width));
      faulty[node].insert(set[index]);
    }
  }

  // Per node, pairs of clocks: write row r, then read row r. Some rows are written twice in a row.
  struct Expect {
    uint64_t due;
    int array;
    int row;
    Bits data;
    bool clean;
  };
  std::vector<Expect> expects;
  int compared = 0;
  harness.every_cycle([&] {
    for (auto it = expects.begin(); it != expects.end();) {
      if (it->due != harness.cycle()) {
        ++it;
        continue;
      }
      const Bits seen = to_bits(harness.func_read_data(it->array));
      const bool flagged = harness.func_read_corrected(it->array) || harness.func_read_uncorrectable(it->array);
      harness.check(seen == it->data && !harness.func_read_uncorrectable(it->array) && !(it->clean && flagged),
                    "array " + std::to_string(it->array) + " row " + std::to_string(it->row) + " read in the clock after its write gave " +
                        seen.hex() + (harness.func_read_corrected(it->array) ? " corrected" : "") +
                        (harness.func_read_uncorrectable(it->array) ? " uncorrectable" : "") + ", written " + it->data.hex());
      compared++;
      it = expects.erase(it);
    }
  });

  const int pairs = 300;
  for (int pair = 0; pair < pairs; pair++) {
    std::map<int, std::pair<int, Bits>> written;
    for (int node = 0; node < session.nodes(); node++) {
      const int row = rows[node][harness.random_range(0, rows[node].size() - 1)];
      const Bits data = random_bits(harness, data_width);
      bridge.drive_write(node * 4 + kEccSlot, static_cast<uint32_t>(row), data);
      written[node] = {row, data};
    }
    harness.step();
    for (int node = 0; node < session.nodes(); node++) bridge.drive_read(node * 4 + kEccSlot, static_cast<uint32_t>(written[node].first));
    harness.step();
    for (int node = 0; node < session.nodes(); node++) {
      const int array = node * 4 + kEccSlot;
      const int row = written[node].first;
      expects.push_back({bridge.read_due(array, harness.cycle()), array, row, written[node].second, !faulty[node].count(row)});
    }
    if (pair % 7 == 6) {
      bridge.drive_idle_all();
      harness.step(harness.random_range(1, 3));
    }
  }
  bridge.drive_idle_all();
  harness.step(8);
  harness.check(expects.empty() && compared == pairs * session.nodes(),
                std::to_string(compared) + " reads compared of " + std::to_string(pairs * session.nodes()));
  session.finish();
}

// ERROR INJECTION

// Next-write and every-write injection at one and two positions, on functional writes, ECC-view test
// writes and both, and at positions that a spare column serves. Each written row is read back: one
// inverted column per code word is corrected, two in one code word are uncorrectable.
TMB_TEST(ecc_inject, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const SlotDesc& desc = session.slot(kEccSlot);
  const int width = desc.width;
  const int data_width = desc.data_width();
  const int code_words = ecc_code_words(width);
  const int node = harness.options().seed == 1 ? session.nodes() - 1 : static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + kEccSlot;
  const uint32_t route = to_node(node, 1u << kEccSlot);
  std::vector<int> free_rows = pick_rows(harness, desc.depth, 64);
  auto next_row = [&] {
    harness.require(!free_rows.empty(), "out of rows");
    const int row = free_rows.back();
    free_rows.pop_back();
    return row;
  };

  // The result the specification gives for a set of inverted stored columns
  auto classify = [&](const std::vector<int>& columns) {
    int per_word[2] = {0, 0};
    for (int column : columns) per_word[column / 72]++;
    FunctionalResult result;
    for (int word = 0; word < code_words; word++) {
      result.uncorrectable = result.uncorrectable || per_word[word] >= 2;
      result.corrected = result.corrected || per_word[word] == 1;
    }
    return result;
  };
  auto check_read = [&](int row, const Bits& data, const std::vector<int>& columns, const std::string& name) {
    const FunctionalResult want = classify(columns);
    const FunctionalResult seen = read_once(bridge, array, row);
    harness.check(seen.corrected == want.corrected && seen.uncorrectable == want.uncorrectable &&
                      (want.uncorrectable || seen.data == data),
                  name + ": row " + std::to_string(row) + " reads " + describe(seen) + ", written " + data.hex() + " with " +
                      std::to_string(columns.size()) + " column(s) inverted");
  };
  auto check_setting = [&](uint32_t want, const std::string& name) {
    const EccRead read = read_exact(session, array);
    harness.check(read.injection.word() == want, name + ": READ_ECC injection " + hex_word(read.injection.word()) +
                                                     ", expected " + hex_word(want));
  };

  // Positions: two in code word 0, and one in the last code word
  const int first = static_cast<int>(harness.random_range(0, 71));
  const int second = (first + 1 + static_cast<int>(harness.random_range(0, 70))) % 72;
  const int far = (code_words - 1) * 72 + static_cast<int>(harness.random_range(0, 71));
  struct Case {
    const char* name;
    std::vector<int> columns;
  };
  std::vector<Case> cases{{"one position", {first}}, {"two positions in one code word", {first, second}}};
  if (code_words > 1) cases.push_back({"one position in each code word", {first, far}});

  // NEXT WRITE, FUNCTIONAL
  for (const Case& item : cases) {
    const uint32_t setting = inject_word(item.columns[0], true, item.columns.size() > 1 ? item.columns[1] : 0,
                                         item.columns.size() > 1, TMB_INJECT_ONCE, true, false);
    session.set_ecc(route, true, 0, setting);
    check_setting(setting, std::string("next write, ") + item.name + ", armed");
    const int taken = next_row();
    const int after = next_row();
    const Bits data = random_bits(harness, data_width);
    const Bits later = random_bits(harness, data_width);
    write_once(bridge, array, taken, data);
    write_once(bridge, array, after, later);
    harness.step(4);
    const std::vector<int> flips = bit_list(stored_flips(harness, node, taken, data, width), width);
    std::vector<int> want = item.columns;
    std::sort(want.begin(), want.end());
    harness.check(flips == want, std::string("next write, ") + item.name + ": the write inverted " +
                                     std::to_string(flips.size()) + " columns");
    harness.check(!stored_flips(harness, node, after, later, width).any(),
                  std::string("next write, ") + item.name + ": the second write was injected too");
    check_setting(setting & ~(TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT), std::string("next write, ") + item.name + ", taken");
    check_read(taken, data, item.columns, std::string("next write, ") + item.name);
    check_read(after, later, {}, std::string("next write, ") + item.name + ", next row");
  }

  // EVERY WRITE, FUNCTIONAL
  for (const Case& item : cases) {
    const uint32_t setting = inject_word(item.columns[0], true, item.columns.size() > 1 ? item.columns[1] : 0,
                                         item.columns.size() > 1, TMB_INJECT_ALWAYS, true, false);
    session.set_ecc(route, true, 0, setting);
    for (int write = 0; write < 3; write++) {
      const int row = next_row();
      const Bits data = random_bits(harness, data_width);
      write_once(bridge, array, row, data);
      check_read(row, data, item.columns, std::string("every write, ") + item.name);
    }
    check_setting(setting, std::string("every write, ") + item.name + ", still armed");
  }

  // A position whose column a spare column serves lands in the spare column
  const int served = static_cast<int>(harness.random_range(0, width - 1));
  session.ok(route, TMB_OP_WRITE_REPAIR, {0, TMB_REPAIR_COL1_VALID | (static_cast<uint32_t>(served) << TMB_REPAIR_COL1_SHIFT)});
  for (const std::vector<int>& columns : {std::vector<int>{served}, std::vector<int>{served, served % 72 == 0 ? served + 1 : served - 1}}) {
    const uint32_t setting = inject_word(columns[0], true, columns.size() > 1 ? columns[1] : 0, columns.size() > 1,
                                         TMB_INJECT_ONCE, true, false);
    session.set_ecc(route, true, 0, setting);
    const int row = next_row();
    const Bits data = random_bits(harness, data_width);
    write_once(bridge, array, row, data);
    harness.step(4);
    const Bits code = ecc_encode(data, code_words);
    const RowBits cells = harness.ram(node, kEccSlot).peek(row);
    harness.check(row_bit(cells, width + 1) == !code.get(served),
                  "spare column 1 of row " + std::to_string(row) + " holds " + std::to_string(row_bit(cells, width + 1)) +
                      " after an injection at the column it serves, the code bit is " + std::to_string(code.get(served)));
    check_read(row, data, columns, "injection at a column served by spare column 1");
  }
  session.ok(route, TMB_OP_WRITE_REPAIR, {0, 0});

  // TEST WRITES
  // An ECC-view run writes every row and reads it back. With one position every read is corrected and
  // nothing fails; with two in one code word every read fails. Functional writes are left alone.
  session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});
  const uint32_t ecc_view = start_flags(false, false, false, TMB_BG_CHECKERBOARD) | TMB_START_ECC_VIEW;
  auto run_view = [&](const std::string& name, const std::function<void()>& during = nullptr) {
    session.start(route, ecc_view);
    harness.require(harness.wait_until([&] { return harness.test_active(array); }, 4000), name + ": test_active never rose");
    if (during) during();
    harness.require(harness.wait_until([&] { return !harness.test_active(array); }, 40ull * desc.depth + 4000),
                    name + ": test_active never fell");
    session.run({array}, 400000);
    session.check_stream(array);
    const uint32_t word = Session::slot_word(session.status(node), kEccSlot);
    session.clear(node, 1u << kEccSlot);
    return (word & TMB_SLOT_FAILED) != 0;
  };
  for (const Case& item : cases) {
    const uint32_t setting = inject_word(item.columns[0], true, item.columns.size() > 1 ? item.columns[1] : 0,
                                         item.columns.size() > 1, TMB_INJECT_ALWAYS, false, true);
    session.clear_ecc(route);
    session.set_ecc(route, true, 0, setting);
    const int row = next_row();
    const Bits data = random_bits(harness, data_width);
    write_once(bridge, array, row, data);
    harness.step(4);
    harness.check(!stored_flips(harness, node, row, data, width).any(), std::string("test writes only, ") + item.name +
                                                                            ": a functional write was injected");
    const bool failed = run_view(std::string("every test write, ") + item.name);
    const FunctionalResult want = classify(item.columns);
    harness.check(failed == want.uncorrectable, std::string("every test write, ") + item.name + ": the run " +
                                                    (failed ? "failed" : "passed"));
    const EccRead read = read_exact(session, array);
    int corrected_words = 0;
    int uncorrectable_words = 0;
    int per_word[2] = {0, 0};
    for (int column : item.columns) per_word[column / 72]++;
    for (int word = 0; word < code_words; word++) {
      corrected_words += per_word[word] == 1;
      uncorrectable_words += per_word[word] >= 2;
    }
    harness.check(read.corrected == std::min(0xFFFFu, static_cast<uint32_t>(corrected_words * desc.depth)) &&
                      read.uncorrectable == std::min(0xFFFFu, static_cast<uint32_t>(uncorrectable_words * desc.depth)),
                  std::string("every test write, ") + item.name + ": READ_ECC counts " + std::to_string(read.corrected) +
                      " corrected and " + std::to_string(read.uncorrectable) + " uncorrectable code words");
    session.clear_ecc(route);
  }

  // Next write on test writes only: the first test write takes it (row 0 of an up order)
  {
    const uint32_t setting = inject_word(first, true, 0, false, TMB_INJECT_ONCE, false, true);
    session.set_ecc(route, true, 0, setting);
    const int row = next_row();
    const Bits data = random_bits(harness, data_width);
    write_once(bridge, array, row, data);
    harness.step(4);
    harness.check(!stored_flips(harness, node, row, data, width).any(), "a next-write test injection was taken by a functional write");
    check_setting(setting, "next test write, before the run");
    const bool failed = run_view("next test write");
    harness.check(!failed, "next test write, one position: the run failed");
    const EccRead read = read_exact(session, array);
    harness.check(read.injection.word() == (setting & ~(TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT)) && read.corrected == 1,
                  "next test write: READ_ECC injection " + hex_word(read.injection.word()) + ", corrected " +
                      std::to_string(read.corrected) + " after the run");
    session.clear_ecc(route);
  }

  // Both kinds: a next-write setting is taken by the first write of either kind. Functional writes
  // presented while the run holds the array are ignored and take nothing.
  {
    const uint32_t setting = inject_word(second, true, 0, false, TMB_INJECT_ONCE, true, true);
    session.set_ecc(route, true, 0, setting);
    const int row = next_row();
    const bool failed = run_view("next write of both kinds, ignored functional writes", [&] {
      bridge.drive_write(array, static_cast<uint32_t>(row), random_bits(harness, data_width));
      harness.step(50);
      bridge.drive_idle(array);
    });
    harness.check(!failed, "next write of both kinds: the run failed");
    check_setting(setting & ~(TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT), "next write of both kinds, taken by the run");
    session.set_ecc(route, true, 0, setting);
    const Bits data = random_bits(harness, data_width);
    write_once(bridge, array, row, data);
    harness.step(4);
    harness.check(bit_list(stored_flips(harness, node, row, data, width), width) == std::vector<int>{second},
                  "next write of both kinds: a functional write did not take it");
    check_setting(setting & ~(TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT), "next write of both kinds, taken by a functional write");

    // Every write of both kinds: functional and test writes inverted
    const uint32_t always = inject_word(second, true, 0, false, TMB_INJECT_ALWAYS, true, true);
    session.set_ecc(route, true, 0, always);
    const Bits more = random_bits(harness, data_width);
    write_once(bridge, array, row, more);
    check_read(row, more, {second}, "every write of both kinds, functional");
    harness.check(!run_view("every write of both kinds"), "every write of both kinds, one position: the run failed");
    check_setting(always, "every write of both kinds, after the run");
  }

  // Raw-view and repaired-view test writes are never injected. A SET_ECC decoded while each run goes on
  // swaps the two positions, which no write of the run may take either.
  {
    uint32_t always = inject_word(first, true, second, true, TMB_INJECT_ALWAYS, true, true);
    session.set_ecc(route, true, 0, always);
    for (bool raw : {true, false}) {
      const std::string view = raw ? "raw" : "repaired";
      session.start(route, start_flags(false, raw, false, TMB_BG_SOLID));
      harness.require(harness.wait_until([&] { return harness.test_active(array); }, 4000),
                      view + " view run: test_active never rose");
      always = raw ? inject_word(second, true, first, true, TMB_INJECT_ALWAYS, true, true)
                   : inject_word(first, true, second, true, TMB_INJECT_ALWAYS, true, true);
      session.set_ecc(route, true, 0, always);
      harness.require(harness.test_active(array), view + " view run ended before the SET_ECC sent during it was answered");
      session.run({array}, 400000);
      session.check_stream(array);
      const uint32_t word = Session::slot_word(session.status(node), kEccSlot);
      harness.check(!(word & TMB_SLOT_FAILED), view + " view run with injection armed failed");
      session.clear(node, 1u << kEccSlot);
      check_setting(always, view + " view run, SET_ECC during the run");
    }
    check_setting(always, "every write, after raw and repaired runs");
  }
  session.finish();
}

// BOTH POSITIONS AT ONE COLUMN

// Both valid positions name the same column, once at a random column and once at the last check
// column. Functional writes (next write and every write) and an ECC-view run (every test write) must
// store that column inverted once, so every read of an injected row is corrected.
TMB_TEST(ecc_inject_same_position, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const SlotDesc& desc = session.slot(kEccSlot);
  const int width = desc.width;
  const int data_width = desc.data_width();
  const int node = harness.options().seed == 1 ? session.nodes() - 1 : static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + kEccSlot;
  const uint32_t route = to_node(node, 1u << kEccSlot);
  const uint32_t mode_bits = TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT;
  std::vector<int> free_rows = pick_rows(harness, desc.depth, 16);
  auto next_row = [&] {
    harness.require(!free_rows.empty(), "out of rows");
    const int row = free_rows.back();
    free_rows.pop_back();
    return row;
  };

  // Expected stored word and read from the model
  auto check_row = [&](int row, const Bits& data, const Bits& want_flips, const std::string& name) {
    harness.step(4);
    const Bits flips = stored_flips(harness, node, row, data, width);
    harness.check(flips == want_flips, name + ": row " + std::to_string(row) + " stored with columns " + flips.hex() +
                                           " inverted, the model gives " + want_flips.hex());
    const Bits physical = functional_stored_word(desc, RepairRegister{}, data, want_flips);
    const FunctionalResult want = functional_result(desc, RepairRegister{}, physical);
    const FunctionalResult seen = read_once(bridge, array, row);
    harness.check(seen.data == want.data && seen.corrected == want.corrected && seen.uncorrectable == want.uncorrectable,
                  name + ": row " + std::to_string(row) + " reads " + describe(seen) + ", the model gives " + describe(want));
  };
  auto check_setting = [&](uint32_t want, const std::string& name) {
    const EccRead read = read_exact(session, array);
    harness.check(read.injection.word() == want, name + ": READ_ECC injection " + hex_word(read.injection.word()) +
                                                     ", expected " + hex_word(want));
  };

  session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});
  const uint32_t ecc_view = start_flags(false, false, false, TMB_BG_CHECKERBOARD) | TMB_START_ECC_VIEW;

  const int column_list[2] = {static_cast<int>(harness.random_range(0, width - 1)), width - 1};
  for (int column : column_list) {
    const std::string at = "column " + std::to_string(column) + " twice";

    // Next functional write
    const uint32_t once = inject_word(column, true, column, true, TMB_INJECT_ONCE, true, false);
    const Bits want_flips = EccInjection::from_word(once).flips();
    harness.check(want_flips.popcount() == 1 && want_flips.get(column), at + ": the model inverts " + want_flips.hex());
    session.set_ecc(route, true, 0, once);
    check_setting(once, at + ", next write armed");
    const int taken = next_row();
    const int after = next_row();
    const Bits data = random_bits(harness, data_width);
    const Bits later = random_bits(harness, data_width);
    write_once(bridge, array, taken, data);
    write_once(bridge, array, after, later);
    check_row(taken, data, want_flips, at + ", next write");
    check_row(after, later, Bits{}, at + ", the write after the next write");
    check_setting(once & ~mode_bits, at + ", next write taken");

    // Every functional write
    const uint32_t always = inject_word(column, true, column, true, TMB_INJECT_ALWAYS, true, false);
    session.set_ecc(route, true, 0, always);
    for (int write = 0; write < 3; write++) {
      const int row = next_row();
      const Bits more = random_bits(harness, data_width);
      write_once(bridge, array, row, more);
      check_row(row, more, want_flips, at + ", every write");
    }
    check_setting(always, at + ", every write still armed");

    // Every ECC-view test write: each read is corrected in one code word and nothing fails
    session.clear_ecc(route);
    session.set_ecc(route, true, 0, inject_word(column, true, column, true, TMB_INJECT_ALWAYS, false, true));
    session.start(route, ecc_view);
    harness.require(harness.wait_until([&] { return harness.test_active(array); }, 4000), at + ": test_active never rose");
    harness.require(harness.wait_until([&] { return !harness.test_active(array); }, 40ull * desc.depth + 4000),
                    at + ": test_active never fell");
    session.run({array}, 400000);
    session.check_stream(array);
    const uint32_t word = Session::slot_word(session.status(node), kEccSlot);
    session.clear(node, 1u << kEccSlot);
    harness.check(!(word & TMB_SLOT_FAILED), at + ": the ECC-view run failed");
    const EccRead read = read_exact(session, array);
    harness.check(read.corrected == std::min(0xFFFFu, static_cast<uint32_t>(desc.depth)) && read.uncorrectable == 0,
                  at + ": READ_ECC counts " + std::to_string(read.corrected) + " corrected and " +
                      std::to_string(read.uncorrectable) + " uncorrectable code words after the ECC-view run");
    session.clear_ecc(route);
  }
  session.finish();
}

// SET_ECC IN THE CLOCK OF A FUNCTIONAL WRITE

// The node holds a next-write injection at one position when a SET_ECC arrives with a new setting at
// another. One functional write is swept across the clocks around the command's decode. A write before
// or in the decode clock uses the old setting and the new one stands after it; a later write uses the
// new setting.
TMB_TEST(ecc_set_during_write, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  const SlotDesc& desc = session.slot(kEccSlot);
  const int width = desc.width;
  const int data_width = desc.data_width();
  const uint32_t mode_bits = TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT;

  struct Outcome {
    int64_t offset = 0;
    bool old_used = false;
    uint32_t setting = 0;
  };

  for (int node : {0, session.nodes() - 1}) {
    const int array = node * 4 + kEccSlot;
    const uint32_t route = to_node(node, 1u << kEccSlot);
    const int old_column = static_cast<int>(harness.random_range(0, width - 1));
    const int new_column = (old_column + 1 + static_cast<int>(harness.random_range(0, width - 2))) % width;
    const uint32_t old_setting = inject_word(old_column, true, 0, false, TMB_INJECT_ONCE, true, false);
    int row = static_cast<int>(harness.random_range(0, desc.depth - 1));

    for (int new_mode : {TMB_INJECT_ONCE, TMB_INJECT_ALWAYS}) {
      const uint32_t new_setting = inject_word(new_column, true, 0, false, new_mode, true, false);
      const std::string name = "node " + std::to_string(node) + ", new mode " + std::to_string(new_mode);

      // One write `delay` clocks after the SET_ECC's last word entered the port
      auto probe = [&](uint64_t delay) {
        Outcome outcome;
        session.set_ecc(route, true, 0, old_setting);
        row = (row + 1) % desc.depth;
        const Bits data = random_bits(harness, data_width);
        if (harness.cycle() % 2) harness.step();
        const Packet request = bridge.request(route, TMB_OP_SET_ECC, {TMB_ECC_LOG_FUNCTIONAL, new_setting});
        bridge.send(request);
        harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 2000), name + ": SET_ECC not sent");
        const uint64_t entered = bridge.last_word_cycle();
        if (harness.cycle() + 1 < entered + delay) harness.step(entered + delay - 1 - harness.cycle());
        const uint64_t taken = write_once(bridge, array, row, data);
        outcome.offset = static_cast<int64_t>(taken) - static_cast<int64_t>(entered);
        harness.check(bridge.wait(request).status() == TMB_ST_OK, name + ": SET_ECC refused");
        harness.step(4);
        const std::vector<int> flips = bit_list(stored_flips(harness, node, row, data, width), width);
        harness.require(flips.size() == 1 && (flips[0] == old_column || flips[0] == new_column),
                        name + ", write at offset " + std::to_string(outcome.offset) + ": " + std::to_string(flips.size()) +
                            " columns inverted" + (flips.empty() ? "" : ", first " + std::to_string(flips[0])));
        outcome.old_used = flips[0] == old_column;
        outcome.setting = read_exact(session, array).injection.word();
        return outcome;
      };

      // The rule: the old setting's write leaves the new setting standing, and a write that takes a
      // new next-write setting turns it off
      auto check_rule = [&](const Outcome& outcome) {
        const uint32_t want = outcome.old_used || new_mode == TMB_INJECT_ALWAYS ? new_setting : (new_setting & ~mode_bits);
        harness.check(outcome.setting == want, name + ", write at offset " + std::to_string(outcome.offset) + " used the " +
                                                   (outcome.old_used ? "old" : "new") + " setting, then READ_ECC showed " +
                                                   hex_word(outcome.setting) + ", expected " + hex_word(want));
      };

      // The first delay whose write uses the new setting
      uint64_t early = 1;
      harness.require(probe(early).old_used, name + ": a write right behind the SET_ECC used the new setting");
      uint64_t late = 64;
      while (probe(late).old_used) {
        harness.require(late < 4000, name + ": no write used the new setting within 4,000 clocks");
        late *= 2;
      }
      while (late - early > 1) {
        const uint64_t middle = (early + late) / 2;
        if (probe(middle).old_used) {
          early = middle;
        } else {
          late = middle;
        }
      }

      // Every delay around it: old up to the decode clock, new after it, each by the rule
      std::vector<Outcome> sweep;
      for (uint64_t delay = late - 4; delay <= late + 3; delay++) sweep.push_back(probe(delay));
      int old_count = 0;
      for (size_t index = 0; index < sweep.size(); index++) {
        check_rule(sweep[index]);
        old_count += sweep[index].old_used;
        if (index > 0) {
          harness.check(sweep[index].offset == sweep[index - 1].offset + 1 && !(sweep[index].old_used && !sweep[index - 1].old_used),
                        name + ": write at offset " + std::to_string(sweep[index].offset) + " used the " +
                            (sweep[index].old_used ? "old" : "new") + " setting after offset " +
                            std::to_string(sweep[index - 1].offset));
        }
      }
      harness.check(old_count > 0 && old_count < static_cast<int>(sweep.size()),
                    name + ": " + std::to_string(old_count) + " of the writes around the edge used the old setting");
      harness.note(name + ": the first write that used the new setting came " + std::to_string(sweep[old_count].offset) +
                   " clocks after the SET_ECC's last word");
    }
    session.clear_ecc(route);
  }
  session.finish();
}

// MORE EVENTS THAN THE LOG HOLDS

// Reads in every clock of rows with a stuck cell and no READ_ECC: the log takes 8 entries and the
// holding register one, and every later event is counted as not logged. The counts, the first
// uncorrectable event and the entries follow from the specification and must also equal the model.
TMB_TEST(ecc_log_overflow, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const SlotDesc& desc = session.slot(kEccSlot);
  const int width = desc.width;
  const int data_width = desc.data_width();
  const int code_words = ecc_code_words(width);

  struct Plan {
    int single_row = 0;
    int first_row = 0;
    int double_row = 0;
    int single_column = 0;
    int double_columns[2] = {0, 0};
    std::vector<int> order;  // rows read, one per clock
  };
  std::map<int, Plan> plans;
  for (int node = 0; node < session.nodes(); node++) {
    Plan& plan = plans[node];
    const std::vector<int> rows = pick_rows(harness, desc.depth, 3);
    plan.single_row = rows[0];
    plan.first_row = rows[1];
    plan.double_row = rows[2];
    plan.single_column = static_cast<int>(harness.random_range(0, 71));
    plan.double_columns[0] = static_cast<int>(harness.random_range(0, 71));
    plan.double_columns[1] = (plan.double_columns[0] + 1 + static_cast<int>(harness.random_range(0, 70))) % 72;
    const int array = node * 4 + kEccSlot;
    for (int row : rows) {
      const Bits data = random_bits(harness, data_width);
      write_once(bridge, array, row, data);
      const Bits code = ecc_encode(data, code_words);
      if (row == plan.single_row) {
        inject(harness, node, false, stuck_against(code, row, plan.single_column));
      } else {
        for (int column : plan.double_columns) inject(harness, node, false, stuck_against(code, row, column));
      }
    }

    // One uncorrectable read first, then the single row with every fifth read on the other double row
    plan.order.push_back(plan.first_row);
    const int reads = 40 + 7 * node;
    for (int index = 0; index < reads; index++) plan.order.push_back(index % 5 == 4 ? plan.double_row : plan.single_row);
  }
  harness.step(4);

  // Reads in every clock on every node at once
  size_t longest = 0;
  for (const auto& [node, plan] : plans) longest = std::max(longest, plan.order.size());
  for (size_t clock = 0; clock < longest; clock++) {
    for (const auto& [node, plan] : plans) {
      if (clock < plan.order.size()) {
        bridge.drive_read(node * 4 + kEccSlot, static_cast<uint32_t>(plan.order[clock]));
      } else {
        bridge.drive_idle(node * 4 + kEccSlot);
      }
    }
    harness.step();
  }
  bridge.drive_idle_all();
  harness.step(10);

  for (const auto& [node, plan] : plans) {
    const int array = node * 4 + kEccSlot;
    const std::string name = "node " + std::to_string(node);

    // The events the specification gives, in read order
    auto event_of = [&](int row) {
      EccEvent event;
      event.slot = kEccSlot;
      event.row = row;
      if (row == plan.single_row) {
        event.code[0] = {TMB_ECC_CORRECTED, kEccColumnSyndrome[plan.single_column]};
      } else {
        event.code[0] = {TMB_ECC_UNCORRECTABLE,
                         static_cast<uint8_t>(kEccColumnSyndrome[plan.double_columns[0]] ^ kEccColumnSyndrome[plan.double_columns[1]])};
      }
      return event;
    };
    uint32_t corrected = 0;
    uint32_t uncorrectable = 0;
    for (int row : plan.order) (row == plan.single_row ? corrected : uncorrectable)++;
    const uint32_t events = static_cast<uint32_t>(plan.order.size());
    const uint32_t kept = TMB_ECC_LOG_DEPTH + 1;

    const EccRead read = read_exact(session, array);
    harness.check(read.corrected == corrected && read.uncorrectable == uncorrectable && read.not_logged == events - kept,
                  name + ": READ_ECC counts " + std::to_string(read.corrected) + " corrected, " +
                      std::to_string(read.uncorrectable) + " uncorrectable, " + std::to_string(read.not_logged) +
                      " not logged; expected " + std::to_string(corrected) + ", " + std::to_string(uncorrectable) + ", " +
                      std::to_string(events - kept));
    harness.check(read.first_uncorrectable && *read.first_uncorrectable == event_of(plan.first_row),
                  name + ": first uncorrectable " + (read.first_uncorrectable ? read.first_uncorrectable->describe() : "none") +
                      ", expected " + event_of(plan.first_row).describe());
    harness.check(read.count == static_cast<int>(TMB_ECC_LOG_DEPTH) && read.left == static_cast<int>(TMB_ECC_LOG_DEPTH) &&
                      read.next_number == TMB_ECC_LOG_DEPTH,
                  name + ": READ_ECC returned " + std::to_string(read.count) + " entries, " + std::to_string(read.left) +
                      " left, next number " + std::to_string(read.next_number));

    // Draining returns the first nine events, numbered from 0, and changes no count
    const std::vector<EccLogEntry> entries = drain_log(session, array);
    harness.check(entries.size() == kept, name + ": drained " + std::to_string(entries.size()) + " entries");
    for (size_t index = 0; index < entries.size() && index < kept; index++) {
      const EccEvent want = event_of(plan.order[index]);
      harness.check(entries[index].number == index && entries[index].event == want,
                    name + " entry " + std::to_string(index) + ": number " + std::to_string(entries[index].number) + ", " +
                        entries[index].event.describe() + ", expected " + want.describe());
    }
    const EccRead after = read_exact(session, array);
    harness.check(after.count == 0 && after.left == 0 && after.corrected == corrected && after.uncorrectable == uncorrectable &&
                      after.not_logged == events - kept && after.next_number == kept,
                  name + ": after the drain READ_ECC has " + std::to_string(after.left) + " entries, counts " +
                      std::to_string(after.corrected) + ", " + std::to_string(after.uncorrectable) + ", " +
                      std::to_string(after.not_logged) + ", next number " + std::to_string(after.next_number));

    // Logging goes on from the next number once there is room
    for (int index = 0; index < 3; index++) read_once(bridge, array, plan.single_row);
    harness.step(6);
    const EccRead more = read_exact(session, array);
    harness.check(more.count == 3 && more.entries.front().number == kept && more.corrected == corrected + 3,
                  name + ": three more reads gave " + std::to_string(more.count) + " entries from number " +
                      (more.entries.empty() ? std::string("none") : std::to_string(more.entries.front().number)));
  }
  session.finish();
}

// TRAFFIC AND INJECTION WITHOUT THE RAM MAP

// Short enough for the gate-level netlist, where the harness has no RAM map: no fault is placed in a
// RAM model and every row is written before it is read. Four nodes run functional traffic at the port's
// full rate, each round with its own SET_ECC injection per node, and after each round READ_ECC, the
// drained log, READ_STATUS and irq_ecc are compared with the model. An ECC-view run with injection on
// test writes then rewrites every row of one node, and the traffic reads its words back.
TMB_TEST(ecc_gate_traffic, 200000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const SlotDesc& desc = session.slot(kEccSlot);
  const int width = desc.width;
  const int data_width = desc.data_width();
  const int code_words = ecc_code_words(width);
  harness.require(desc.ecc && code_words >= 1, "slot 2 is not an ECC slot");

  std::vector<int> nodes;
  uint32_t node_mask = 0;
  for (int part = 0; part < 4; part++) {
    const int node = part * (session.nodes() - 1) / 3;
    nodes.push_back(node);
    node_mask |= 1u << node;
  }
  const uint32_t all_route = to_nodes(node_mask, 1u << kEccSlot);
  auto array_of = [](int node) { return node * 4 + kEccSlot; };
  uint64_t irq_clocks = 0;
  harness.every_cycle([&] { irq_clocks += harness.irq_ecc(); });

  // WORKING SET
  // Every row is written once, one row per node and clock, before any read
  constexpr int kRows = 24;
  std::map<int, std::vector<int>> rows;
  std::map<int, std::map<int, Bits>> first_data;
  for (int node : nodes) rows[node] = pick_rows(harness, desc.depth, kRows);
  for (int index = 0; index < kRows; index++) {
    for (int node : nodes) {
      const int row = rows[node][index];
      first_data[node][row] = random_bits(harness, data_width);
      bridge.drive_write(array_of(node), static_cast<uint32_t>(row), first_data[node][row]);
    }
    harness.step();
  }
  bridge.drive_idle_all();
  harness.step(4);

  // Read latency: the port keeps the previous read's data until the (L + 1)-th clock after a read
  {
    const int node = nodes.front();
    const int array = array_of(node);
    const int row_a = rows[node][0];
    const int row_b = rows[node][1];
    const FunctionalResult first = read_once(bridge, array, row_a);
    harness.check(first.data == first_data[node][row_a] && !first.corrected && !first.uncorrectable,
                  "row " + std::to_string(row_a) + " reads " + describe(first) + ", written " + first_data[node][row_a].hex());
    bridge.drive_read(array, static_cast<uint32_t>(row_b));
    harness.step();
    bridge.drive_idle(array);
    const uint64_t due = harness.cycle() + static_cast<uint64_t>(desc.latency);
    harness.step(due - 1 - harness.cycle());
    const Bits early = to_bits(harness.func_read_data(array));
    harness.step();
    const Bits late = to_bits(harness.func_read_data(array));
    harness.check(early == first_data[node][row_a] && late == first_data[node][row_b],
                  "a read of row " + std::to_string(row_b) + " showed " + early.hex() + " one clock before its data was due and " +
                      late.hex() + " when due, written " + first_data[node][row_b].hex());
  }

  // TRAFFIC
  // Each clock of a node carries a read or a write, now and then both (the read is dropped) or neither
  auto burst = [&](uint64_t clocks) {
    for (uint64_t clock = 0; clock < clocks; clock++) {
      for (int node : nodes) {
        const uint64_t pick = harness.random_range(0, 99);
        const bool read = pick < 45 || (pick >= 90 && pick < 95);
        const bool write = pick >= 45 && pick < 95;
        const int read_row = rows[node][harness.random_range(0, kRows - 1)];
        const int write_row = rows[node][harness.random_range(0, kRows - 1)];
        bridge.drive(array_of(node), read, static_cast<uint32_t>(read_row), write, static_cast<uint32_t>(write_row),
                     random_bits(harness, data_width));
      }
      harness.step();
    }
    bridge.drive_idle_all();
    harness.step(8);
  };

  // A SET_ECC or CLEAR_ECC must be placed before the next write, whose stored word the model then knows
  // The TAP's STATUS once every node's ECC state has held long enough for the model to decide bits 7:6
  auto settled_tap_status = [&](const std::string& name) {
    harness.require(harness.wait_until(
                        [&] {
                          for (int node = 0; node < session.nodes(); node++) {
                            if (!bridge.ecc_settled(node)) return false;
                          }
                          return true;
                        },
                        400),
                    name + ": the ECC state never settled");
    harness.step(6);
    const uint64_t since = harness.cycle();
    const uint32_t status = session.tap_status();
    harness.check(bridge.tap_status_ecc_bits(since).has_value(), name + ": the model left the TAP STATUS ECC bits open");
    return status;
  };

  auto settings_placed = [&](const std::string& name) {
    harness.require(harness.wait_until(
                        [&] {
                          return std::none_of(nodes.begin(), nodes.end(), [&](int node) { return bridge.ecc(node).settings_open(); });
                        },
                        400),
                    name + ": an ECC setting was never placed");
  };

  // INJECTION ROUNDS
  // Positions: two in code word 0, one in the last code word
  const int first = static_cast<int>(harness.random_range(0, 71));
  const int second = (first + 1 + static_cast<int>(harness.random_range(0, 70))) % 72;
  const int far = (code_words - 1) * 72 + static_cast<int>(harness.random_range(0, 71));
  struct Kind {
    const char* name;
    int mode;
    std::vector<int> columns;
  };
  std::vector<Kind> kinds{{"off", TMB_INJECT_OFF, {}},
                          {"next write, one position", TMB_INJECT_ONCE, {first}},
                          {"next write, two positions", TMB_INJECT_ONCE, {first, second}},
                          {"every write, one position", TMB_INJECT_ALWAYS, {far}},
                          {"every write, two positions", TMB_INJECT_ALWAYS, {first, second}}};
  if (code_words > 1) kinds.push_back({"every write, one position per code word", TMB_INJECT_ALWAYS, {second, far}});
  auto setting_of = [](const Kind& kind) {
    if (kind.mode == TMB_INJECT_OFF) return 0u;
    return inject_word(kind.columns[0], true, kind.columns.size() > 1 ? kind.columns[1] : 0, kind.columns.size() > 1, kind.mode,
                       true, false);
  };

  struct Round {
    bool logging;
    uint32_t threshold;
  };
  const std::vector<Round> round_list{{true, 0}, {false, 0}, {true, 3}, {true, 0}, {true, 0}};
  uint64_t corrected_total = 0;
  uint64_t uncorrectable_total = 0;
  uint64_t entries_total = 0;
  bool alarm_status_read = false;
  for (size_t round = 0; round < round_list.size(); round++) {
    const Round& settings = round_list[round];
    const std::string name = "round " + std::to_string(round);
    std::map<int, const Kind*> armed;
    for (size_t part = 0; part < nodes.size(); part++) {
      const Kind& kind = kinds[(round + part) % kinds.size()];
      armed[nodes[part]] = &kind;
      session.set_ecc(to_node(nodes[part], 1u << kEccSlot), settings.logging, settings.threshold, setting_of(kind));
    }
    settings_placed(name);
    burst(700);

    for (int node : nodes) {
      const int array = array_of(node);
      const Kind& kind = *armed[node];
      const std::string where = name + ", node " + std::to_string(node) + " (" + kind.name + ")";
      const EccRead read = read_exact(session, array);
      corrected_total += read.corrected;
      uncorrectable_total += read.uncorrectable;

      // A next-write setting is taken by the first write, an every-write setting stays
      const uint32_t want_setting = kind.mode == TMB_INJECT_ONCE ? setting_of(kind) & ~(TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT)
                                                                 : setting_of(kind);
      harness.check(read.injection.word() == want_setting,
                    where + ": READ_ECC injection " + hex_word(read.injection.word()) + ", expected " + hex_word(want_setting));
      if (kind.mode == TMB_INJECT_ALWAYS && kind.columns.size() == 2 && kind.columns[0] / 72 == kind.columns[1] / 72) {
        harness.check(read.uncorrectable > 0 && read.first_uncorrectable.has_value(),
                      where + ": no uncorrectable read after " + std::to_string(read.corrected) + " corrected");
      }
      if (kind.mode == TMB_INJECT_ALWAYS && kind.columns.size() == 1) {
        harness.check(read.corrected > 0, where + ": no corrected read");
      }
      if (!settings.logging) {
        harness.check(read.count == 0 && read.not_logged == 0,
                      where + ": " + std::to_string(read.count) + " entries and " + std::to_string(read.not_logged) +
                          " not logged with functional logging off");
      }

      // The log drains in number order
      const std::vector<EccLogEntry> drained = drain_log(session, array);
      entries_total += drained.size();
      for (size_t index = 1; index < drained.size(); index++) {
        harness.check(drained[index].number == static_cast<uint16_t>(drained[index - 1].number + 1),
                      where + ": entry numbers " + std::to_string(drained[index - 1].number) + " then " +
                          std::to_string(drained[index].number));
      }
    }

    // The node word of READ_STATUS is compared by the bridge, and the TAP's STATUS once with the alarm up
    session.status(nodes.front());
    if (!alarm_status_read && uncorrectable_total > 0) {
      const uint32_t status = settled_tap_status(name);
      harness.check((status & TMB_STATUS_ECC_UNCORRECTABLE) && (status & TMB_STATUS_ECC_ALARM),
                    name + ": TAP STATUS " + hex_word(status) + " after uncorrectable reads");
      alarm_status_read = true;
    }
    session.clear_ecc(all_route);
    settings_placed(name + " CLEAR_ECC");
  }
  harness.check(corrected_total > 100 && uncorrectable_total > 100 && entries_total >= 3 * nodes.size(),
                std::to_string(corrected_total) + " corrected and " + std::to_string(uncorrectable_total) +
                    " uncorrectable code words counted, " + std::to_string(entries_total) + " entries drained");

  // TEST WRITES
  // An ECC-view run of the first node with every test write injected at one position. Every read is
  // corrected, nothing fails, and the first nine events are logged. Functional writes are left alone.
  {
    const int node = nodes.front();
    const int array = array_of(node);
    const uint32_t route = to_node(node, 1u << kEccSlot);
    const uint32_t setting = inject_word(far, true, 0, false, TMB_INJECT_ALWAYS, false, true);
    session.set_ecc(route, true, 0, setting);
    settings_placed("test writes");
    session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});
    session.start(route, start_flags(false, false, false, TMB_BG_CHECKERBOARD) | TMB_START_ECC_VIEW);
    session.run({array}, 100000);
    session.check_stream(array);
    const uint32_t word = Session::slot_word(session.status(node), kEccSlot);
    harness.check(!(word & TMB_SLOT_FAILED), "ECC-view run with one injected position per test write failed");
    session.clear(node, 1u << kEccSlot);
    const EccRead read = read_exact(session, array);
    const uint32_t logged = TMB_ECC_LOG_DEPTH + 1;
    harness.check(read.corrected == static_cast<uint32_t>(desc.depth) && read.uncorrectable == 0 &&
                      read.not_logged == static_cast<uint32_t>(desc.depth) - logged && read.injection.word() == setting,
                  "after the ECC-view run READ_ECC counts " + std::to_string(read.corrected) + " corrected, " +
                      std::to_string(read.uncorrectable) + " uncorrectable, " + std::to_string(read.not_logged) +
                      " not logged, injection " + hex_word(read.injection.word()));
    const std::vector<EccLogEntry> drained = drain_log(session, array);
    harness.check(drained.size() == logged && std::all_of(drained.begin(), drained.end(), [](const EccLogEntry& entry) {
                    return entry.event.test;
                  }),
                  "the ECC-view run logged " + std::to_string(drained.size()) + " entries");
  }

  // The working set now holds the run's words on the first node: reads are corrected until rewritten
  burst(300);
  for (int node : nodes) {
    const EccRead read = read_exact(session, array_of(node));
    if (node == nodes.front()) {
      harness.check(read.corrected > static_cast<uint32_t>(desc.depth) && read.uncorrectable == 0,
                    "reads of the rows the ECC-view run wrote counted " + std::to_string(read.corrected - desc.depth) +
                        " corrected and " + std::to_string(read.uncorrectable) + " uncorrectable code words");
    }
  }
  session.clear_ecc(all_route);
  settings_placed("final CLEAR_ECC");
  const uint32_t status = settled_tap_status("final CLEAR_ECC");
  harness.check(!(status & (TMB_STATUS_ECC_ALARM | TMB_STATUS_ECC_UNCORRECTABLE)) && !harness.irq_ecc(),
                "after CLEAR_ECC the TAP STATUS is " + hex_word(status) + " and irq_ecc " + std::to_string(harness.irq_ecc()));

  const FunctionalStats& stats = bridge.functional_stats();
  harness.note("ecc gate traffic: " + std::to_string(stats.reads_checked) + " reads compared of " + std::to_string(stats.reads) +
               ", " + std::to_string(stats.writes) + " writes, " + std::to_string(stats.events) + " events, irq_ecc high " +
               std::to_string(irq_clocks) + " clocks");
  harness.check(stats.reads_checked > 1000ull * nodes.size() && irq_clocks > 0,
                std::to_string(stats.reads_checked) + " reads compared, irq_ecc high in " + std::to_string(irq_clocks) + " clocks");
  session.finish();
}

// READ_ECC ACROSS A BURST OF EVENTS

// Four reads of a row with one stuck cell start 0 to 63 clocks after a READ_ECC of its node is handed to
// the port, so some READ_ECC is decoded while the burst's events enter the log. The bridge checks every
// answer against the model, and at least one answer must hold part of the burst.
TMB_TEST(ecc_read_during_events, 4000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  const SlotDesc& desc = session.slot(kEccSlot);
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + kEccSlot;
  const uint32_t route = to_node(node, 1u << kEccSlot);
  const int row = static_cast<int>(harness.random_range(0, desc.depth - 1));
  const Bits data = random_bits(harness, desc.data_width());
  write_once(bridge, array, row, data);
  inject(harness, node, false,
         stuck_against(ecc_encode(data, ecc_code_words(desc.width)), row,
                       static_cast<int>(harness.random_range(0, desc.width - 1))));
  harness.step(4);

  constexpr int kBurst = 4;
  int none = 0;
  int partial = 0;
  int whole = 0;
  for (uint64_t delay = 0; delay < 64; delay++) {
    drain_log(session, array);
    if (harness.cycle() % 2) harness.step();
    const Packet request = bridge.request(route, TMB_OP_READ_ECC, {0});
    bridge.send(request);
    if (delay > 0) harness.step(delay);
    bridge.drive_read(array, static_cast<uint32_t>(row));
    harness.step(kBurst);
    bridge.drive_idle(array);
    const EccRead read = parse_read_ecc(bridge.wait(request));
    harness.check(read.response.status() == TMB_ST_OK && read.count <= kBurst && read.count == read.left,
                  "READ_ECC with reads from " + std::to_string(delay) + " clocks after it returned " +
                      describe_words(read.response.payload));
    (read.count == 0 ? none : read.count == kBurst ? whole : partial)++;
  }
  harness.check(partial > 0, "no READ_ECC of the sweep returned part of the burst (" + std::to_string(whole) +
                                 " returned all of it, " + std::to_string(none) + " none)");
  harness.note("READ_ECC sweep: " + std::to_string(whole) + " answers held the whole burst, " + std::to_string(partial) +
               " part of it, " + std::to_string(none) + " none");
  drain_log(session, array);
  session.finish();
}
