#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>

#include "tmb_repair_solver.h"
#include "top_session.h"

using namespace tmb;

namespace {

constexpr uint32_t kRaNoFails = 1;
constexpr uint32_t kRaRepaired = 2;
constexpr uint32_t kRaUnrepairable = 3;

std::string cell(int row, int bit) { return "row=" + std::to_string(row) + " bit=" + std::to_string(bit); }

std::string name_of(int array) { return "array " + std::to_string(array); }

// FAULT MAPS
// Faults are drawn per array. Couplings and read disturbs stay in the data columns of main rows with
// the aggressor on the victim's own row, so that a raw-view run and a repaired-view run exercise them
// alike and only the cells that failed in the raw view can fail after repair.
class FaultMap {
 public:
  FaultMap(Session& session, int array)
      : harness_(session.harness),
        node_(array / 4),
        slot_(array % 4),
        depth_(session.slot(array % 4).depth),
        width_(session.slot(array % 4).width) {}

  int depth() const { return depth_; }
  int width() const { return width_; }
  int row() { return static_cast<int>(harness_.random_range(0, depth_ - 1)); }
  int column() { return static_cast<int>(harness_.random_range(0, width_ - 1)); }

  void clear() {
    harness_.ram(node_, slot_, false).clear_faults();
    harness_.ram(node_, slot_, true).clear_faults();
  }

  void main_cell(int row, int bit) { inject(false, cell_fault(row, bit, bit < width_)); }
  void spare_row_cell(int spare_row, int bit) { inject(true, cell_fault(spare_row, bit, false)); }

  // Word line: every cell of the row, spare columns included, stuck at a random value
  void dead_row(int row) {
    for (int bit = 0; bit < width_ + 2; bit++) inject(false, stuck(row, bit));
  }

  // Bit line of the main RAM
  void dead_column(int column) {
    for (int row = 0; row < depth_; row++) inject(false, stuck(row, column));
  }

  void spare_dead_row(int spare_row) {
    for (int bit = 0; bit < width_ + 2; bit++) inject(true, stuck(spare_row, bit));
  }

 private:
  std::string stuck(int row, int bit) {
    return std::string(harness_.chance(0.5) ? "SA1 " : "SA0 ") + cell(row, bit);
  }

  std::string cell_fault(int row, int bit, bool data_cell) {
    const int kinds = data_cell && width_ > 1 ? 7 : 4;
    switch (harness_.random_range(0, kinds - 1)) {
      case 0: return "SA0 " + cell(row, bit);
      case 1: return "SA1 " + cell(row, bit);
      case 2: return "TF " + cell(row, bit) + " fail=rise";
      case 3: return "TF " + cell(row, bit) + " fail=fall";
      case 4: return "RDF " + cell(row, bit);
      default: break;
    }
    int aggressor = static_cast<int>(harness_.random_range(0, width_ - 2));
    if (aggressor >= bit) aggressor++;
    const std::string coupling = "arow=" + std::to_string(row) + " abit=" + std::to_string(aggressor) +
                                 " vrow=" + std::to_string(row) + " vbit=" + std::to_string(bit);
    if (harness_.chance(0.5)) return "CFIN " + coupling + " on=any";
    return "CFID " + coupling + (harness_.chance(0.5) ? " on=rise value=0" : " on=fall value=1");
  }

  void inject(bool spare, const std::string& text) { harness_.ram(node_, slot_, spare).inject(text, harness_.cycle()); }

  Harness& harness_;
  int node_;
  int slot_;
  int depth_;
  int width_;
};

std::vector<int> distinct(Harness& harness, int count, int low, int high) {
  std::set<int> values;
  while (static_cast<int>(values.size()) < count) values.insert(static_cast<int>(harness.random_range(low, high)));
  std::vector<int> result(values.begin(), values.end());
  std::shuffle(result.begin(), result.end(), harness.random());
  return result;
}

// Faults on at most two rows and two columns, with cells in spare rows and columns that the rules
// allow to go with them. Bit lines are left out where the run would return thousands of records.
void repairable_map(FaultMap& map, Harness& harness, bool long_column_ok) {
  int rows = static_cast<int>(harness.random_range(0, 2));
  const int columns = static_cast<int>(harness.random_range(rows == 0 ? 1 : 0, 2));
  const std::vector<int> row_list = distinct(harness, rows, 0, map.depth() - 1);
  const std::vector<int> column_list = distinct(harness, columns, 0, map.width() - 1);
  for (int row : row_list) {
    if (harness.chance(0.35)) {
      map.dead_row(row);
      continue;
    }
    const int cells = static_cast<int>(harness.random_range(1, 3));
    for (int index = 0; index < cells; index++) {
      map.main_cell(row, static_cast<int>(harness.random_range(0, map.width() + 1)));
    }
  }
  for (int column : column_list) {
    if (harness.chance(0.35) && (long_column_ok || map.depth() <= 256)) {
      map.dead_column(column);
      continue;
    }
    const int cells = static_cast<int>(harness.random_range(1, 3));
    for (int index = 0; index < cells; index++) map.main_cell(map.row(), column);
  }

  // A spare row that fails in a replaced column, and a spare column that fails on a replaced row
  if (!column_list.empty() && harness.chance(0.3)) {
    map.spare_row_cell(static_cast<int>(harness.random_range(0, 1)), column_list.front());
  }
  if (!row_list.empty() && harness.chance(0.3)) {
    map.main_cell(row_list.front(), map.width() + static_cast<int>(harness.random_range(0, 1)));
  }
}

// More lines than spares, in one of several shapes
void unrepairable_map(FaultMap& map, Harness& harness) {
  switch (harness.random_range(0, 3)) {
    case 0: {
      const std::vector<int> rows = distinct(harness, 5, 0, map.depth() - 1);
      const std::vector<int> columns = distinct(harness, 5, 0, map.width() - 1);
      for (int index = 0; index < 5; index++) map.main_cell(rows[index], columns[index]);
      break;
    }
    case 1:
      for (int row : distinct(harness, 3, 0, map.depth() - 1)) map.dead_row(row);
      break;
    case 2: {
      for (int column : distinct(harness, 3, 0, map.width() - 1)) {
        for (int row : distinct(harness, 3, 0, map.depth() - 1)) map.main_cell(row, column);
      }
      break;
    }
    default: {
      // A dead row and a dead bit line, then three cells off both lines
      const std::vector<int> rows = distinct(harness, 4, 0, map.depth() - 1);
      const std::vector<int> columns = distinct(harness, 4, 0, map.width() - 1);
      map.dead_row(rows[0]);
      for (int index = 0; index < 3; index++) map.main_cell(rows[index + 1], columns[index + 1]);
      if (map.depth() <= 256) {
        map.dead_column(columns[0]);
      } else {
        for (int row : distinct(harness, 3, 0, map.depth() - 1)) map.main_cell(row, columns[0]);
      }
      break;
    }
  }
}

// RUN SETTINGS PER NODE
struct NodeRun {
  bool diagnosis = true;
  uint32_t background = TMB_BG_SOLID;
  uint32_t word = 0;
};

std::map<int, uint32_t> slots_by_node(const std::vector<int>& arrays) {
  std::map<int, uint32_t> masks;
  for (int array : arrays) masks[array / 4] |= 1u << (array % 4);
  return masks;
}

uint32_t node_mask(const std::map<int, uint32_t>& masks) {
  uint32_t mask = 0;
  for (const auto& entry : masks) mask |= 1u << entry.first;
  return mask;
}

std::map<int, NodeRun> draw_runs(Harness& harness, const std::vector<int>& arrays, double diagnosis_chance) {
  std::map<int, NodeRun> runs;
  for (const auto& entry : slots_by_node(arrays)) {
    NodeRun run;
    run.diagnosis = harness.chance(diagnosis_chance);
    run.background = static_cast<uint32_t>(harness.random_range(TMB_BG_SOLID, TMB_BG_WORD));
    run.word = static_cast<uint32_t>(harness.random()());
    runs[entry.first] = run;
  }
  return runs;
}

// One START per node, each with its own mode and background, then every array run to its end
void march(Session& session, const std::vector<int>& arrays, const std::map<int, NodeRun>& runs, bool raw_view,
           uint64_t max_cycles) {
  const std::map<int, uint32_t> masks = slots_by_node(arrays);
  session.configure(to_nodes(node_mask(masks)), march_c_minus());
  for (const auto& entry : masks) {
    const NodeRun& run = runs.at(entry.first);
    const Packet response = session.start(to_node(entry.first, entry.second),
                                          start_flags(run.diagnosis, raw_view, false, run.background), run.word);
    session.harness.require(response.status() == TMB_ST_OK, "START of node " + std::to_string(entry.first) + ": " +
                                                                 response.describe());
  }
  session.run(arrays, max_cycles);
  for (int array : arrays) session.check_stream(array);
}

// REDUNDANCY ANALYSIS
struct Analysis {
  std::vector<int> repaired;
  std::vector<int> unrepairable;
  std::vector<int> clean;
  std::map<int, std::vector<uint32_t>> repair_words;  // READ_RA words 1 and 2 of repaired arrays
  int solver_repairable = 0;
  int repaired_of_solver = 0;
  int misses = 0;
};

// RUN_RA and READ_RA after a raw-view run; every answer is judged by the exhaustive solver
Analysis analyse(Session& session, const std::vector<int>& arrays) {
  Harness& harness = session.harness;
  Analysis analysis;
  for (const auto& entry : slots_by_node(arrays)) session.ok(to_node(entry.first, entry.second), TMB_OP_RUN_RA);
  for (int array : arrays) {
    const Packet response = session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_READ_RA);
    harness.require(response.payload.size() == 3, "READ_RA of " + name_of(array) + ": " + response.describe());
    const uint32_t result = response.payload[0] & 3u;
    const RepairSolution solution = solve_repair(session.bridge.array(array).stream, session.slot(array % 4).width);
    if (solution.repairable && solution.any_fail) analysis.solver_repairable++;

    if (result == kRaRepaired) {
      analysis.repaired.push_back(array);
      analysis.repair_words[array] = {response.payload[1], response.payload[2]};
      if (solution.repairable) analysis.repaired_of_solver++;
      harness.check(solution.repairable, name_of(array) + " declared repaired where the solver finds no solution");
    } else if (result == kRaUnrepairable) {
      analysis.unrepairable.push_back(array);
      if (solution.repairable) {
        analysis.misses++;
        harness.note(name_of(array) + " declared unrepairable where the solver repairs it with " +
                     std::to_string(solution.rows_used) + " rows and " + std::to_string(solution.cols_used) +
                     " columns");
      }
    } else {
      harness.check(result == kRaNoFails && !solution.any_fail,
                    name_of(array) + " READ_RA result " + std::to_string(result) + " after a run with " +
                        std::to_string(session.bridge.array(array).stream.size()) + " fail records");
      analysis.clean.push_back(array);
    }
  }
  return analysis;
}

void apply_repairs(Session& session, const std::vector<int>& arrays) {
  for (const auto& entry : slots_by_node(arrays)) session.ok(to_node(entry.first, entry.second), TMB_OP_APPLY_RA);
}

// A full March C- in the repaired view must end with no fail in the design
void rerun_repaired(Session& session, const std::vector<int>& arrays, const std::map<int, NodeRun>& runs,
                    const std::string& when, uint64_t max_cycles) {
  if (arrays.empty()) return;
  Harness& harness = session.harness;
  march(session, arrays, runs, false, max_cycles);
  for (const auto& entry : slots_by_node(arrays)) {
    const std::vector<uint32_t> words = session.status(entry.first);
    for (int slot = 0; slot < 4; slot++) {
      if (!(entry.second & (1u << slot))) continue;
      const int array = entry.first * 4 + slot;
      const uint32_t state_word = Session::slot_word(words, slot);
      const uint32_t failing_reads = Session::slot_word(words, slot, 2) & 0xFFFFu;
      harness.check(((state_word >> 3) & 1u) == 0 && failing_reads == 0,
                    name_of(array) + " fails " + std::to_string(failing_reads) + " reads in the repaired view " + when);
      harness.check(session.host[array].records.empty(),
                    name_of(array) + " returned " + std::to_string(session.host[array].records.size()) +
                        " fail records in the repaired view " + when);
      harness.check(session.bridge.array(array).stream.empty(),
                    "the model predicts " + std::to_string(session.bridge.array(array).stream.size()) +
                        " fails for " + name_of(array) + " in the repaired view " + when);
    }
  }
  for (const auto& entry : slots_by_node(arrays)) session.clear(entry.first, entry.second);
}

void clear_arrays(Session& session, const std::vector<int>& arrays) {
  for (const auto& entry : slots_by_node(arrays)) session.clear(entry.first, entry.second);
}

// Every slot type on two different nodes
std::vector<int> draw_targets(Session& session) {
  Harness& harness = session.harness;
  std::vector<int> arrays;
  for (int slot = 0; slot < 4; slot++) {
    for (int node : distinct(harness, 2, 0, session.nodes() - 1)) arrays.push_back(node * 4 + slot);
  }
  std::sort(arrays.begin(), arrays.end());
  return arrays;
}

std::vector<uint32_t> repair_words(const RepairRegister& repair) { return repair.words(); }

// A valid repair register for the array
std::vector<uint32_t> random_repair(Session& session, int array) {
  Harness& harness = session.harness;
  RepairRegister repair;
  const SlotDesc& desc = session.slot(array % 4);
  for (int k = 0; k < 2; k++) {
    repair.row_valid[k] = harness.chance(0.7);
    repair.row[k] = static_cast<int>(harness.random_range(0, desc.depth - 1));
    repair.col_valid[k] = harness.chance(0.7);
    repair.col[k] = static_cast<int>(harness.random_range(0, desc.width - 1));
  }
  if (!repair.row_valid[0] && !repair.row_valid[1] && !repair.col_valid[0] && !repair.col_valid[1]) {
    repair.row_valid[0] = true;
  }
  return repair_words(repair);
}

// Core reset in the middle of traffic, a request in the first cycle after it, and boot to its end.
// adjust_model runs right after the release, for damage that the model cannot see.
void reset_core(Session& session, const std::function<void(Model&)>& adjust_model = nullptr) {
  Harness& harness = session.harness;
  ModelBridge& bridge = session.bridge;
  for (int node = 0; node < session.nodes(); node += 2) bridge.send(bridge.request(to_node(node), TMB_OP_READ_STATUS));
  harness.step(harness.random_range(1, 300));
  bridge.core_reset_assert();
  harness.step(harness.random_range(2, 40));
  harness.port_in().gap = 0;
  bridge.core_reset_release();
  if (adjust_model) adjust_model(bridge.model());
  bridge.send(bridge.request(to_root(), TMB_OP_ROOT_STATUS));
  harness.require(bridge.wait_boot(), "boot_done not high after the core reset");
  harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 20000),
                  "the ROOT_STATUS held across boot did not enter the port");
  harness.port_in().gap = 0.25;
  harness.require(bridge.settle(kParallel, 400000), "the ROOT_STATUS held across boot was not answered");
}

// Every repair register against what the test wrote or applied, and zero elsewhere
void check_registers(Session& session, const std::map<int, std::vector<uint32_t>>& expected, const std::string& when) {
  for (int array = 0; array < session.arrays(); array++) {
    const Packet response = session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_READ_REPAIR);
    const auto found = expected.find(array);
    const std::vector<uint32_t> want = found == expected.end() ? std::vector<uint32_t>{0, 0} : found->second;
    session.harness.check(response.payload == want, "READ_REPAIR of " + name_of(array) + " " + when + ": " +
                                                        describe_words(response.payload) + ", expected " +
                                                        describe_words(want));
  }
}

// Signature entry of one array, built from its repair words as the specification packs them
std::vector<uint32_t> signature_entry(int array, const std::vector<uint32_t>& words) {
  const uint32_t rows = ((words[0] >> 16) & 0x1FFFu) << 13 | (words[0] & 0x1FFFu);
  return {static_cast<uint32_t>(array) << 26 | rows, words[1] & 0x3FFFFu};
}

}  // namespace

// RANDOM FAULT MAPS THROUGH ANALYSIS, REPAIR, CHAIN, FUSES AND BOOT

TMB_TEST(repair_flow, 40000000) {
  Session session(harness);
  session.boot();
  const bool large = session.nodes() == 16;
  std::set<int> holding;
  std::vector<int> faulty;
  Analysis last;
  std::map<int, NodeRun> last_runs;
  int repairable_drawn = 0;
  int unrepairable_drawn = 0;

  for (int round = 0; round < 2; round++) {
    for (int array : faulty) FaultMap(session, array).clear();
    faulty = draw_targets(session);

    // Both kinds of map in every round
    const size_t forced_repairable = harness.random_range(0, faulty.size() - 1);
    size_t forced_unrepairable = harness.random_range(0, faulty.size() - 2);
    if (forced_unrepairable >= forced_repairable) forced_unrepairable++;
    const std::map<int, NodeRun> runs = draw_runs(harness, faulty, 0.5);
    for (size_t index = 0; index < faulty.size(); index++) {
      FaultMap map(session, faulty[index]);
      const bool repairable =
          index == forced_repairable || (index != forced_unrepairable && harness.chance(0.65));
      if (repairable) {
        repairable_map(map, harness, !large && !runs.at(faulty[index] / 4).diagnosis);
        repairable_drawn++;
      } else {
        unrepairable_map(map, harness);
        unrepairable_drawn++;
      }
    }

    march(session, faulty, runs, true, 20000000);
    Analysis analysis = analyse(session, faulty);
    harness.note("round " + std::to_string(round) + ": " + std::to_string(analysis.repaired.size()) + " repaired, " +
                 std::to_string(analysis.unrepairable.size()) + " unrepairable, " +
                 std::to_string(analysis.clean.size()) + " without fails, " + std::to_string(analysis.misses) +
                 " missed against the solver");

    // Repairs of an earlier round are dropped, so that the fuses receive this round's alone
    for (int array : holding) {
      if (!analysis.repair_words.count(array)) session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_WRITE_REPAIR, {0, 0});
    }
    holding.clear();
    apply_repairs(session, analysis.repaired);
    for (int array : analysis.repaired) holding.insert(array);
    clear_arrays(session, analysis.unrepairable);
    clear_arrays(session, analysis.clean);
    rerun_repaired(session, analysis.repaired, runs, "after APPLY_RA", 20000000);
    last = analysis;
    last_runs = runs;
  }
  harness.note(std::to_string(repairable_drawn) + " maps drawn repairable and " + std::to_string(unrepairable_drawn) +
               " unrepairable");
  harness.require(!last.repaired.empty(), "the last round repaired no array, so the chain and fuses are not exercised");

  // Chain: capture, overwrite two registers, and restore them with the checked load
  session.ok(to_root(), TMB_OP_CHAIN_CAPTURE);
  for (int index = 0; index < 2; index++) {
    const int array = static_cast<int>(harness.random_range(0, session.arrays() - 1));
    session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_WRITE_REPAIR, random_repair(session, array));
  }
  session.ok(to_root(), TMB_OP_CHAIN_LOAD);
  check_registers(session, last.repair_words, "after CHAIN_LOAD");

  // Fuses: program, verify and read back both copies
  const Packet programmed = session.ok(to_root(), TMB_OP_FUSE_PROGRAM);
  const uint32_t words = 1 + 2 * static_cast<uint32_t>(last.repaired.size());
  harness.check(!programmed.payload.empty() && (programmed.payload[0] & 0xFFu) == words,
                "FUSE_PROGRAM reports " + describe_words(programmed.payload) + " for " + std::to_string(words) +
                    " signature words");
  session.ok(to_root(), TMB_OP_FUSE_VERIFY);
  for (uint32_t word = 0; word < words; word++) {
    session.ok(to_root(), TMB_OP_FUSE_READ, {word});
    session.ok(to_root(), TMB_OP_FUSE_READ, {TMB_FUSE_COPY_WORDS + word});
  }

  // A raw-view run on the repaired arrays is cut by the core reset, and boot loads the fuses
  session.configure(to_nodes(node_mask(slots_by_node(last.repaired))), march_c_minus());
  for (const auto& entry : slots_by_node(last.repaired)) {
    session.start(to_node(entry.first, entry.second), start_flags(true, true, false, TMB_BG_CHECKERBOARD));
  }
  harness.step(harness.random_range(200, 2000));
  reset_core(session);
  harness.check(!harness.boot_error(), "boot_error after booting from the programmed fuses");
  session.ok(to_root(), TMB_OP_ROOT_STATUS);
  check_registers(session, last.repair_words, "after boot");
  rerun_repaired(session, last.repaired, last_runs, "after boot", 20000000);
  session.finish();
}

// A FAULTY SPARE ROW

TMB_TEST(spare_row_faulty, 20000000) {
  Session session(harness);
  session.boot();
  const int last = session.nodes() - 1;
  struct Case {
    const char* what;
    int array;
    std::function<void(FaultMap&)> inject;
  };
  auto row_pick = [&](FaultMap& map, int index) { return (index * 7 + 3) % map.depth(); };

  // Each case on its own array, every slot type used
  const std::vector<Case> cases{
      {"dead row, spare row 0 fails in a data column", 0 * 4 + 0,
       [&](FaultMap& map) {
         map.dead_row(row_pick(map, 1));
         map.spare_row_cell(0, 3);
       }},
      {"two dead rows, spare row 0 fails in a data column", 0 * 4 + 1,
       [&](FaultMap& map) {
         map.dead_row(row_pick(map, 1));
         map.dead_row(row_pick(map, 2));
         map.spare_row_cell(0, 5);
       }},
      {"dead row and dead bit line, spare row 1 fails in another column", 0 * 4 + 3,
       [&](FaultMap& map) {
         map.dead_row(row_pick(map, 3));
         map.dead_column(2);
         map.spare_row_cell(1, 6);
       }},
      {"dead row and dead bit line, both spare rows fail on that bit line", last * 4 + 3,
       [&](FaultMap& map) {
         map.dead_row(row_pick(map, 4));
         map.dead_column(9);
         map.spare_row_cell(0, 9);
         map.spare_row_cell(1, 9);
       }},
      {"dead row, both spare rows fail in different columns", last * 4 + 0,
       [&](FaultMap& map) {
         map.dead_row(row_pick(map, 5));
         map.spare_row_cell(0, 1);
         map.spare_row_cell(1, 2);
       }},
      {"two dead rows, spare row 1 dead", last * 4 + 1,
       [&](FaultMap& map) {
         map.dead_row(row_pick(map, 6));
         map.dead_row(row_pick(map, 7));
         map.spare_dead_row(1);
       }},
      {"two dead rows, spare row 0 fails in spare column 0, spare row 1 in three columns", 1 * 4 + 2,
       [&](FaultMap& map) {
         map.dead_row(row_pick(map, 8));
         map.dead_row(row_pick(map, 9));
         map.spare_row_cell(0, map.width());
         for (int column : {4, 10, 12}) map.spare_row_cell(1, column);
       }},
      {"dead row, spare row 0 fails in spare column 1, cell in a data column", 1 * 4 + 3,
       [&](FaultMap& map) {
         map.dead_row(row_pick(map, 10));
         map.spare_row_cell(0, map.width() + 1);
         map.main_cell(row_pick(map, 11), 7);
         map.main_cell(row_pick(map, 12), 8);
       }},
  };

  std::vector<int> arrays;
  for (const Case& item : cases) {
    FaultMap map(session, item.array);
    item.inject(map);
    arrays.push_back(item.array);
  }
  std::sort(arrays.begin(), arrays.end());
  std::map<int, NodeRun> runs;
  for (const auto& entry : slots_by_node(arrays)) runs[entry.first] = NodeRun{entry.first != last, TMB_BG_CHECKERBOARD, 0};
  march(session, arrays, runs, true, 16000000);
  const Analysis analysis = analyse(session, arrays);

  // Here the analysis must agree with the solver exactly
  for (const Case& item : cases) {
    const RepairSolution solution =
        solve_repair(session.bridge.array(item.array).stream, session.slot(item.array % 4).width);
    const bool repaired = analysis.repair_words.count(item.array) > 0;
    harness.note(std::string(item.what) + ": solver " + (solution.repairable ? "repairs" : "cannot repair") +
                 ", analysis " + (repaired ? "repaired" : "unrepairable"));
    harness.check(repaired == solution.repairable, name_of(item.array) + " (" + item.what + ") is " +
                                                       (repaired ? "repaired" : "declared unrepairable") +
                                                       " where the solver " +
                                                       (solution.repairable ? "repairs it" : "finds no solution"));
  }
  apply_repairs(session, analysis.repaired);
  clear_arrays(session, analysis.unrepairable);
  rerun_repaired(session, analysis.repaired, runs, "after APPLY_RA", 16000000);
  session.finish();
}

// FLIPPED FUSE BITS AT BOOT

TMB_TEST(fuse_flipped_bit, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int last = session.nodes() - 1;
  const std::vector<int> arrays{0, 1 * 4 + 3, last * 4 + 2};
  std::map<int, std::vector<uint32_t>> written;
  for (int array : arrays) {
    written[array] = random_repair(session, array);
    session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_WRITE_REPAIR, written[array]);
  }
  const Packet programmed = session.ok(to_root(), TMB_OP_FUSE_PROGRAM);
  const int words = 1 + 2 * static_cast<int>(arrays.size());
  harness.require(!programmed.payload.empty() && static_cast<int>(programmed.payload[0] & 0xFFu) == words,
                  "FUSE_PROGRAM: " + programmed.describe());

  // The same damage in the macro and in the model's copy of it
  auto flip = [&](int word, int bit) {
    harness.fuse_flip(word, bit);
    bridge.model().fuse[word] ^= uint64_t{1} << bit;
  };
  auto boot_counts = [&](const char* when, uint32_t corrected, uint32_t from_copy_b) {
    const Packet response = session.ok(to_root(), TMB_OP_FUSE_BOOT);
    const uint32_t word = response.payload.empty() ? 0 : response.payload[0];
    harness.check((word & 0xFFu) == static_cast<uint32_t>(words) && ((word >> 8) & 0xFFu) == corrected &&
                      ((word >> 16) & 0xFFu) == from_copy_b,
                  std::string("FUSE_BOOT ") + when + ": " + hex_word(word) + ", expected " +
                      std::to_string(words) + " words, " + std::to_string(corrected) + " corrected, " +
                      std::to_string(from_copy_b) + " from copy B");
  };
  const std::vector<int> damaged = distinct(harness, 2, 0, words - 1);

  // One bit in copy A is corrected
  const int single_bit = static_cast<int>(harness.random_range(0, 38));
  flip(damaged[0], single_bit);
  reset_core(session);
  harness.check(!harness.boot_error(), "boot_error with one flipped bit in copy A");
  check_registers(session, written, "after boot with one flipped bit");
  boot_counts("with one flipped bit", 1, 0);
  session.ok(to_root(), TMB_OP_FUSE_READ, {static_cast<uint32_t>(damaged[0])});

  // Two bits in one word of copy A: that word comes from copy B
  const std::vector<int> pair = distinct(harness, 2, 0, 38);
  flip(damaged[1], pair[0]);
  flip(damaged[1], pair[1]);
  reset_core(session);
  harness.check(!harness.boot_error(), "boot_error with a double error in copy A");
  check_registers(session, written, "after boot with a double error in copy A");
  boot_counts("with a double error in copy A", 1, 1);

  // The same word damaged in copy B as well ends boot with its error
  const std::vector<int> pair_b = distinct(harness, 2, 0, 38);
  flip(TMB_FUSE_COPY_WORDS + damaged[1], pair_b[0]);
  flip(TMB_FUSE_COPY_WORDS + damaged[1], pair_b[1]);
  reset_core(session);
  harness.check(harness.boot_done() && harness.boot_error(), "boot with both copies damaged: boot_done " +
                                                                 std::to_string(harness.boot_done()) + ", boot_error " +
                                                                 std::to_string(harness.boot_error()));
  const uint32_t tap_status = harness.tap().read_status();
  harness.check((tap_status & 7u) == (TMB_STATUS_BOOT_DONE | TMB_STATUS_BOOT_ERROR | TMB_STATUS_PACKET_READY),
                "TAP STATUS bits 2:0 are " + std::to_string(tap_status & 7u) + " after a failed boot");

  // Both ports still work, the registers stay zero, and FUSE_BOOT fails again
  session.ok(to_root(), TMB_OP_ROOT_STATUS);
  session.ok(to_root(), TMB_OP_ROOT_STATUS, {}, kTapPort);
  session.ok(to_nodes(session.all_nodes()), TMB_OP_NOP);
  check_registers(session, {}, "after a failed boot");
  const Packet failed = session.command(to_root(), TMB_OP_FUSE_BOOT);
  harness.check(failed.status() == TMB_ST_FUSE_ERROR && failed.payload.empty(),
                "FUSE_BOOT with both copies damaged: " + failed.describe());
  harness.check(harness.boot_done() && harness.boot_error(), "boot_done and boot_error after the failed FUSE_BOOT");
  session.configure(to_node(last), march_c_minus());
  session.start(to_node(last, 1u << 3), start_flags(true, false, false, TMB_BG_SOLID));
  session.run({last * 4 + 3}, 2000000);
  session.check_stream(last * 4 + 3);
  session.clear(last, 1u << 3);

  // One of the two bits of copy B restored: FUSE_BOOT corrects it and loads the registers
  flip(TMB_FUSE_COPY_WORDS + damaged[1], pair_b[1]);
  boot_counts("with copy B corrected", 2, 1);
  harness.check(!harness.boot_error(), "boot_error stays high after a FUSE_BOOT that passed");
  check_registers(session, written, "after FUSE_BOOT");

  // A returning chain bit inverted in the second load pass at boot: the load is repeated and passes
  const int chain_bits = session.arrays() * static_cast<int>(TMB_REPAIR_BITS);
  const int offset = static_cast<int>(harness.random_range(0, chain_bits - 1));
  harness.damage_chain(chain_bits, offset, false);
  reset_core(session);
  harness.check(harness.chain_damage_count() == 1,
                std::to_string(harness.chain_damage_count()) + " chain bits inverted at boot, expected 1");
  harness.check(!harness.boot_error(), "boot_error after one chain bit damaged in the second pass");
  check_registers(session, written, "after boot with a damaged chain bit");

  // Damage in every pass fails both loads, so boot ends with its error and no register is updated
  harness.damage_chain(chain_bits, offset, true);
  reset_core(session, [&](Model& model) {
    model.boot_error = true;
    model.root_copy_defined = false;
    for (auto& node : model.nodes) {
      for (auto& array : node->arrays) array->repair = RepairRegister{};
    }
  });
  harness.check(harness.chain_damage_count() >= 3,
                std::to_string(harness.chain_damage_count()) + " chain bits inverted at boot, expected one per pass");
  harness.check(harness.boot_done() && harness.boot_error(), "boot with every chain pass damaged: boot_error " +
                                                                 std::to_string(harness.boot_error()));
  session.ok(to_root(), TMB_OP_ROOT_STATUS);
  check_registers(session, {}, "after boot with every chain pass damaged");

  // With the chain whole again FUSE_BOOT loads the registers
  harness.damage_chain(0, 0, false);
  boot_counts("after the chain damage", 2, 1);
  harness.check(!harness.boot_error(), "boot_error after FUSE_BOOT with the chain whole");
  check_registers(session, written, "after FUSE_BOOT with the chain whole");
  session.finish();
}

// A FUSE PROGRAM RIGHT BEHIND A REPAIR WRITE

TMB_TEST(fuse_behind_repair_write, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int near = static_cast<int>(harness.random_range(0, 3));
  const int far = session.arrays() - 1 - static_cast<int>(harness.random_range(0, 3));
  std::map<int, std::vector<uint32_t>> written{{near, random_repair(session, near)}, {far, random_repair(session, far)}};

  // Both writes and the program leave back to back, the farthest node's write last
  const Packet first = bridge.request(to_node(near / 4, 1u << (near % 4)), TMB_OP_WRITE_REPAIR, written[near]);
  const Packet second = bridge.request(to_node(far / 4, 1u << (far % 4)), TMB_OP_WRITE_REPAIR, written[far]);
  const Packet program = bridge.request(to_root(), TMB_OP_FUSE_PROGRAM);
  harness.port_in().gap = 0;
  bridge.send(first);
  bridge.send(second);
  bridge.send(program);
  harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 20000), "the requests did not leave");
  harness.port_in().gap = 0.25;
  bridge.wait(first);
  bridge.wait(second);
  const Packet programmed = bridge.wait(program);
  harness.check(programmed.status() == TMB_ST_OK && !programmed.payload.empty() && (programmed.payload[0] & 0xFFu) == 5,
                "FUSE_PROGRAM behind the writes: " + programmed.describe());

  // The stored words hold both entries, checked against the specification's packing and SECDED
  std::vector<uint32_t> signature{TMB_FUSE_SIGNATURE_MAGIC << 24 | 2u};
  for (int array : {std::min(near, far), std::max(near, far)}) {
    for (uint32_t word : signature_entry(array, written[array])) signature.push_back(word);
  }
  for (size_t word = 0; word < signature.size(); word++) {
    for (int copy = 0; copy < 2; copy++) {
      const uint64_t stored = harness.fuse_peek(static_cast<int>(word + copy * TMB_FUSE_COPY_WORDS));
      harness.check(stored == secded_encode(signature[word]),
                    "fuse word " + std::to_string(word + copy * TMB_FUSE_COPY_WORDS) + " holds " + hex_word(stored) +
                        ", expected the code of " + hex_word(signature[word]));
    }
    session.ok(to_root(), TMB_OP_FUSE_READ, {static_cast<uint32_t>(word)});
  }
  session.ok(to_root(), TMB_OP_FUSE_VERIFY, {}, kTapPort);

  // Cleared registers come back from the fuses at boot
  session.ok(to_node(near / 4, 1u << (near % 4)), TMB_OP_WRITE_REPAIR, {0, 0});
  reset_core(session);
  harness.check(!harness.boot_error(), "boot_error after programming behind the writes");
  check_registers(session, written, "after boot");
  session.finish();
}

// A DATA BREAKPOINT ON BREAKPOINT 1

TMB_TEST(bp1_data_stop, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int last = session.nodes() - 1;
  const int slot = 3;
  const int array = last * 4 + slot;
  const int depth = session.slot(slot).depth;
  const int width = session.slot(slot).width;
  const int row = static_cast<int>(harness.random_range(12, depth - 13));
  const int bit = static_cast<int>(harness.random_range(0, width - 1));
  harness.ram(last, slot, false).inject("SA1 " + cell(row, bit), harness.cycle());

  // With a solid background only the stuck cell's zero reads return this word
  std::vector<uint32_t> value(5, 0);
  std::vector<uint32_t> mask(5, 0);
  value[bit / 32] = 1u << (bit % 32);
  for (int index = 0; index < width; index++) mask[index / 32] |= 1u << (index % 32);
  std::vector<uint32_t> payload{TMB_BP_INDEX | TMB_BP_DATA_COMPARE | (static_cast<uint32_t>(slot) << TMB_BP_SLOT_SHIFT),
                                0, 0};
  payload.insert(payload.end(), value.begin(), value.end());
  payload.insert(payload.end(), mask.begin(), mask.end());
  session.ok(to_node(last), TMB_OP_SET_BP, payload);

  // Breakpoint 0 stays armed on a slot that does not run
  session.ok(to_node(last), TMB_OP_SET_BP, {0u | (2u << TMB_BP_SLOT_SHIFT), 1, 0xFFF});
  session.configure(to_node(last), march_c_minus());

  int stops = 0;
  auto on_stop = [&](int stopped) {
    const std::vector<uint32_t> words = session.status(last);
    const uint32_t cause = (Session::slot_word(words, stopped % 4) >> 8) & 7u;
    harness.check(cause == TMB_STOP_BREAKPOINT1, name_of(stopped) + " stopped with cause " + std::to_string(cause) +
                                                     ", expected breakpoint 1");
    stops++;
    session.drain(stopped);
    session.ok(to_node(last, 1u << (stopped % 4)), TMB_OP_RESUME);
  };
  for (bool diagnosis : {true, false}) {
    stops = 0;
    session.start(to_node(last, 1u << slot), start_flags(diagnosis, false, false, TMB_BG_SOLID));
    session.run({array}, 4000000, on_stop);
    session.check_stream(array);

    // March C- reads the stuck cell as zero in three elements
    harness.check(stops == 3, std::string(diagnosis ? "diagnosis" : "production") + " mode: " +
                                  std::to_string(stops) + " breakpoint 1 stops, expected 3");
    harness.check(bridge.watch(array).timing_stops == stops,
                  std::to_string(bridge.watch(array).timing_stops) + " stops seen by the model bridge");
    session.clear(last, 1u << slot);
  }
  session.ok(to_node(last), TMB_OP_CLEAR_BP, {3});
  session.finish();
}

// REPAIR RATE AGAINST THE SOLVER

TMB_TEST(repair_rate_top, 400000000) {
  Session session(harness);
  session.boot();
  std::vector<int> arrays(session.arrays());
  for (int array = 0; array < session.arrays(); array++) arrays[array] = array;
  const int rounds = session.nodes() == 16 ? 5 : 16;
  int solver_repairable = 0;
  int repaired = 0;
  int misses = 0;
  int maps = 0;

  for (int round = 0; round < rounds; round++) {
    for (int array : arrays) {
      FaultMap map(session, array);
      map.clear();
      repairable_map(map, harness, false);
      maps++;
    }
    const std::map<int, NodeRun> runs = draw_runs(harness, arrays, 0.125);
    march(session, arrays, runs, true, 100000000);
    const Analysis analysis = analyse(session, arrays);
    solver_repairable += analysis.solver_repairable;
    repaired += analysis.repaired_of_solver;
    misses += analysis.misses;
    apply_repairs(session, analysis.repaired);
    clear_arrays(session, analysis.unrepairable);
    clear_arrays(session, analysis.clean);
    rerun_repaired(session, analysis.repaired, runs, "after APPLY_RA", 100000000);
    harness.note("round " + std::to_string(round) + ": " + std::to_string(repaired) + " of " +
                 std::to_string(solver_repairable) + " repairable maps repaired so far");
  }

  const double rate = solver_repairable ? 100.0 * repaired / solver_repairable : 0.0;
  char line[160];
  std::snprintf(line, sizeof line, "repair rate at top level: %d of %d solver-repairable maps repaired (%.2f%%), %d maps drawn, target 99%%",
                repaired, solver_repairable, rate, maps);
  std::printf("%s\n", line);
  harness.note(line);
  harness.check(solver_repairable > 0 && rate >= 99.0, line);
  session.finish();
}

// CHAIN LOADS AND CAPTURES WITH A DAMAGED RETURN

TMB_TEST(chain_return_damaged, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int chain_bits = session.arrays() * static_cast<int>(TMB_REPAIR_BITS);
  auto scatter = [&](int count) {
    for (int index = 0; index < count; index++) {
      const int array = static_cast<int>(harness.random_range(0, session.arrays() - 1));
      session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_WRITE_REPAIR, random_repair(session, array));
    }
  };
  auto read_all = [&] {
    for (int array = 0; array < session.arrays(); array++) {
      session.ok(to_node(array / 4, 1u << (array % 4)), TMB_OP_READ_REPAIR);
    }
  };

  // A capture whose second pass comes back damaged repeats its pair and keeps the right CRC
  scatter(6);
  harness.damage_chain(chain_bits, static_cast<int>(harness.random_range(0, chain_bits - 1)), false);
  session.ok(to_root(), TMB_OP_CHAIN_CAPTURE);
  harness.check(harness.chain_damage_count() == 1,
                std::to_string(harness.chain_damage_count()) + " bits inverted in the capture, expected 1");

  // A load whose checked pass comes back damaged once loads again and passes
  scatter(6);
  uint64_t before = harness.chain_damage_count();
  harness.damage_chain(chain_bits, static_cast<int>(harness.random_range(0, chain_bits - 1)), false);
  session.ok(to_root(), TMB_OP_CHAIN_LOAD);
  harness.check(harness.chain_damage_count() - before == 1,
                std::to_string(harness.chain_damage_count() - before) + " bits inverted in the load, expected 1");
  read_all();

  // Damaged in every pass, both attempts fail: CHAIN_ERROR and no register changes
  scatter(6);
  before = harness.chain_damage_count();
  harness.damage_chain(chain_bits, static_cast<int>(harness.random_range(0, chain_bits - 1)), true);
  bridge.model().chain_return_broken = true;
  const Packet failed = session.command(to_root(), TMB_OP_CHAIN_LOAD);
  harness.check(failed.status() == TMB_ST_CHAIN_ERROR && failed.payload.empty(),
                "CHAIN_LOAD with every pass damaged: " + failed.describe());
  harness.check(harness.chain_damage_count() - before >= 2,
                std::to_string(harness.chain_damage_count() - before) +
                    " bits inverted in the failed load, expected one per checked pass");
  read_all();

  // With the return whole again the root copy loads
  harness.damage_chain(0, 0, false);
  bridge.model().chain_return_broken = false;
  session.ok(to_root(), TMB_OP_CHAIN_LOAD);
  read_all();
  session.ok(to_root(), TMB_OP_CHAIN_CAPTURE);
  session.finish();
}
