#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <set>
#include <utility>
#include <vector>

#include "Vtb_ra.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kSlots = 4;
constexpr int kPhysBits = 146;
constexpr int kMaps = 20000;
constexpr int kOpenMaps = 2000;  // maps taken without the repairable filter
constexpr uint64_t kSeed = 20261220;
constexpr uint64_t kBatchCycleLimit = 200000;

// FAULT MAP
struct Cell {
  bool spare_row;  // row is a spare row index
  int row;
  int col;         // physical column, spare columns at width and width + 1
  bool operator<(const Cell& other) const {
    if (spare_row != other.spare_row) return spare_row < other.spare_row;
    if (row != other.row) return row < other.row;
    return col < other.col;
  }
};

struct Map {
  int width = 0;
  int depth = 0;
  std::set<Cell> cells;
};

struct Repair {
  bool row_valid[2] = {false, false};
  int row[2] = {0, 0};
  bool col_valid[2] = {false, false};
  int col[2] = {0, 0};
  int spares() const { return row_valid[0] + row_valid[1] + col_valid[0] + col_valid[1]; }
};

bool row_replaced(const Repair& repair, int row) {
  return (repair.row_valid[0] && repair.row[0] == row) || (repair.row_valid[1] && repair.row[1] == row);
}

bool col_replaced(const Repair& repair, int col) {
  return (repair.col_valid[0] && repair.col[0] == col) || (repair.col_valid[1] && repair.col[1] == col);
}

// The rules for main cells, failing spare rows and failing spare columns
bool covers(const Map& map, const Repair& repair) {
  for (const Cell& cell : map.cells) {
    bool spare_col = cell.col >= map.width;
    int k = cell.col - map.width;
    if (!cell.spare_row) {
      if (!spare_col) {
        if (!row_replaced(repair, cell.row) && !col_replaced(repair, cell.col)) return false;
      } else if (repair.col_valid[k] && !row_replaced(repair, cell.row)) {
        return false;
      }
    } else if (repair.row_valid[cell.row]) {
      if (!spare_col) {
        if (!col_replaced(repair, cell.col)) return false;
      } else if (repair.col_valid[k]) {
        return false;
      }
    }
  }
  return true;
}

// EXHAUSTIVE SOLVER
// Every assignment of the two spare rows to rows holding a fail (or to nothing) is tried. A column
// that no spare row covers must take a spare column, and further columns only add constraints, so
// each row assignment leaves at most two column sets, both tried.
struct Solution {
  bool repairable = false;
  Repair repair;
};

Solution solve(const Map& map) {
  std::set<int> row_set;
  for (const Cell& cell : map.cells) {
    if (!cell.spare_row) row_set.insert(cell.row);
  }
  std::vector<int> rows(row_set.begin(), row_set.end());
  int choices = static_cast<int>(rows.size()) + 1;  // choice 0 leaves the spare row unused

  Solution best;
  for (int a = 0; a < choices; a++) {
    for (int b = 0; b < choices; b++) {
      if (a != 0 && a == b) continue;
      Repair repair;
      repair.row_valid[0] = a != 0;
      repair.row[0] = a ? rows[a - 1] : 0;
      repair.row_valid[1] = b != 0;
      repair.row[1] = b ? rows[b - 1] : 0;

      std::set<int> needed;
      for (const Cell& cell : map.cells) {
        if (cell.col >= map.width) continue;
        if (!cell.spare_row && !row_replaced(repair, cell.row)) needed.insert(cell.col);
        if (cell.spare_row && repair.row_valid[cell.row]) needed.insert(cell.col);
      }
      if (needed.size() > 2) continue;

      std::vector<int> cols(needed.begin(), needed.end());
      for (int swap = 0; swap < 2; swap++) {
        Repair trial = repair;
        for (size_t i = 0; i < cols.size(); i++) {
          int k = static_cast<int>(i) ^ swap;
          trial.col_valid[k] = true;
          trial.col[k] = cols[i];
        }
        if (!covers(map, trial)) continue;
        if (!best.repairable || trial.spares() < best.repair.spares()) {
          best.repairable = true;
          best.repair = trial;
        }
      }
    }
  }
  return best;
}

// MAP GENERATOR
Map random_map(std::mt19937_64& rng, int width, int depth) {
  auto pick = [&](int n) { return static_cast<int>(rng() % static_cast<uint64_t>(n)); };
  Map map;
  map.width = width;
  map.depth = depth;
  int objects = 1 + pick(6);
  // Whole-column faults stop at 128 rows, to keep the solver and the streams short on deep arrays
  int span = depth < 128 ? depth : 128;
  for (int n = 0; n < objects; n++) {
    int kind = pick(100);
    int row = pick(depth);
    int col = pick(width);
    if (kind < 45) {
      map.cells.insert({false, row, col});
    } else if (kind < 55) {
      // Row fault, dense or a few columns
      if (pick(2)) {
        for (int c = 0; c < width + 2; c++) map.cells.insert({false, row, c});
      } else {
        for (int i = 0; i < 3 + pick(4); i++) map.cells.insert({false, row, pick(width)});
      }
    } else if (kind < 65) {
      // Column fault over some rows, sometimes every row
      if (pick(4) == 0) {
        for (int r = 0; r < span; r++) map.cells.insert({false, r, col});
      } else {
        for (int i = 0; i < 2 + pick(8); i++) map.cells.insert({false, pick(depth), col});
      }
    } else if (kind < 73) {
      map.cells.insert({false, row, width + pick(2)});
    } else if (kind < 81) {
      map.cells.insert({true, pick(2), pick(width + 2)});
    } else if (kind < 86) {
      int j = pick(2);
      for (int c = 0; c < width + 2; c++) map.cells.insert({true, j, c});
    } else if (kind < 90) {
      // Spare column dead on every row
      int k = width + pick(2);
      for (int r = 0; r < span; r++) map.cells.insert({false, r, k});
    } else {
      int r2 = (row + 1) % depth;
      int c2 = (col + 1) % width;
      map.cells.insert({false, row, col});
      map.cells.insert({false, row, c2});
      map.cells.insert({false, r2, col});
      map.cells.insert({false, r2, c2});
    }
  }
  return map;
}

// COMPARE RESULT STREAM
struct Read {
  bool idle = false;
  int row = 0;
  std::vector<int> main_bits;
  bool spare_valid = false;
  std::vector<int> spare_bits;
};

// Each element reads every failing row, rows 0 and 1 (which also test the spare rows) and a few
// passing rows, up or down. A cell shows in an element with probability 3/4 and in the first
// element always, so its union over the run is the map.
std::deque<Read> make_stream(std::mt19937_64& rng, const Map& map) {
  std::set<int> row_set = {0, 1};
  for (const Cell& cell : map.cells) {
    if (!cell.spare_row) row_set.insert(cell.row);
  }
  for (int i = 0; i < 3; i++) row_set.insert(static_cast<int>(rng() % static_cast<uint64_t>(map.depth)));
  std::vector<int> rows(row_set.begin(), row_set.end());

  std::deque<Read> stream;
  int elements = 2 + static_cast<int>(rng() % 2);
  for (int e = 0; e < elements; e++) {
    bool down = rng() % 2;
    for (size_t i = 0; i < rows.size(); i++) {
      int row = down ? rows[rows.size() - 1 - i] : rows[i];
      Read read;
      read.row = row;
      read.spare_valid = row < 2;
      for (const Cell& cell : map.cells) {
        bool show = e == 0 || rng() % 4 != 0;
        if (!show) continue;
        if (!cell.spare_row && cell.row == row) read.main_bits.push_back(cell.col);
        if (cell.spare_row && read.spare_valid && cell.row == row) read.spare_bits.push_back(cell.col);
      }
      stream.push_back(read);
      if (rng() % 8 == 0) {
        Read gap;
        gap.idle = true;
        stream.push_back(gap);
      }
    }
  }
  return stream;
}

// One read per failing main row in ascending order, with no gap, so the last read brings a new cell
std::deque<Read> make_late_stream(const Map& map) {
  std::deque<Read> stream;
  for (const Cell& cell : map.cells) {
    if (cell.spare_row) continue;
    if (stream.empty() || stream.back().row != cell.row) {
      Read read;
      read.row = cell.row;
      read.spare_valid = cell.row < 2;
      stream.push_back(read);
    }
    stream.back().main_bits.push_back(cell.col);
  }
  return stream;
}

// DUT ACCESS
void set_bit(uint32_t* words, int bit) { words[bit / 32] |= 1u << (bit % 32); }

uint64_t field(const uint32_t* words, int low, int bits) {
  uint64_t value = 0;
  for (int i = 0; i < bits; i++) {
    int bit = low + i;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

struct Bench {
  Vtb_ra* top;
  uint64_t cycles = 0;

  void tick() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    cycles++;
  }

  void drive(int slot, const Read* read) {
    uint32_t* main_words = top->main_syndrome.data();
    uint32_t* spare_words = top->spare_syndrome.data();
    for (int b = 0; b < kPhysBits; b++) {
      int bit = slot * kPhysBits + b;
      main_words[bit / 32] &= ~(1u << (bit % 32));
      spare_words[bit / 32] &= ~(1u << (bit % 32));
    }
    top->valid &= ~(1u << slot);
    top->main_fail &= ~(1u << slot);
    top->spare_valid &= ~(1u << slot);
    top->spare_fail &= ~(1u << slot);
    if (!read || read->idle) return;

    top->valid |= 1u << slot;
    top->row = (top->row & ~(0xFFFull << (12 * slot))) | (static_cast<uint64_t>(read->row) << (12 * slot));
    for (int b : read->main_bits) set_bit(main_words, slot * kPhysBits + b);
    for (int b : read->spare_bits) set_bit(spare_words, slot * kPhysBits + b);
    if (!read->main_bits.empty()) top->main_fail |= 1u << slot;
    if (read->spare_valid) top->spare_valid |= 1u << slot;
    if (!read->spare_bits.empty()) top->spare_fail |= 1u << slot;
  }
};

struct Tally {
  int maps = 0;
  int fault_free = 0;
  int repairable = 0;
  int rtl_repaired = 0;
  int rtl_good = 0;        // repairable, repaired and every check passed
  int rtl_missed = 0;      // repairable, reported unrepairable
  int wrong = 0;           // any check failed
  int passed = 0;
};

// Drives the streams from the clock after a clear, asks for the run run_delay clocks after the
// last read and waits for the search. Junk reads, when given, come ahead of the clear, which is
// asserted clear_delay clocks after the last of them, so the intake stages still hold them.
bool drive_batch(Bench& bench, std::deque<Read>* streams, int run_delay,
                 const std::deque<Read>* junk = nullptr, int clear_delay = 0) {
  Vtb_ra* top = bench.top;
  int junk_length = 0;
  if (junk) {
    for (int s = 0; s < kSlots; s++) junk_length = std::max(junk_length, static_cast<int>(junk[s].size()));
  } else {
    clear_delay = 0;
  }
  for (int t = 0; t < junk_length + clear_delay; t++) {
    for (int s = 0; s < kSlots; s++) {
      bench.drive(s, t < static_cast<int>(junk[s].size()) ? &junk[s][t] : nullptr);
    }
    top->clear = (t + 1 == junk_length + clear_delay) ? 0xF : 0;
    bench.tick();
  }
  if (!junk) {
    top->clear = 0xF;
    bench.tick();
  }
  top->clear = 0;

  uint64_t start = bench.cycles;
  int length = 0;
  for (int s = 0; s < kSlots; s++) length = std::max(length, static_cast<int>(streams[s].size()));
  for (int t = 0; t < length + run_delay; t++) {
    for (int s = 0; s < kSlots; s++) {
      if (streams[s].empty()) {
        bench.drive(s, nullptr);
      } else {
        bench.drive(s, &streams[s].front());
        streams[s].pop_front();
      }
    }
    top->run = (t == length - 1 + run_delay) ? 0xF : 0;
    bench.tick();
  }
  top->run = 0;
  for (int s = 0; s < kSlots; s++) bench.drive(s, nullptr);
  bench.tick();
  while (top->busy) {
    bench.tick();
    if (bench.cycles - start > kBatchCycleLimit) {
      printf("ERROR watchdog: search still busy after %llu cycles\n",
             static_cast<unsigned long long>(bench.cycles - start));
      return false;
    }
  }
  return true;
}

// Checks each slot's result against the exhaustive solver
void check_batch(Bench& bench, const std::vector<Map>& maps, Tally& tally) {
  Vtb_ra* top = bench.top;
  const uint32_t* repair_words = top->repair.data();
  for (int s = 0; s < kSlots; s++) {
    const Map& map = maps[s];
    Solution reference = solve(map);
    int result = static_cast<int>((top->result >> (2 * s)) & 3u);
    int rows_used = static_cast<int>((top->rows_used >> (2 * s)) & 3u);
    int cols_used = static_cast<int>((top->cols_used >> (2 * s)) & 3u);
    // repair_t is {col1, col0, row1, row0} with 13-bit rows and 9-bit columns
    int base = s * 44;
    Repair repair;
    repair.row[0] = static_cast<int>(field(repair_words, base, 12));
    repair.row_valid[0] = field(repair_words, base + 12, 1);
    repair.row[1] = static_cast<int>(field(repair_words, base + 13, 12));
    repair.row_valid[1] = field(repair_words, base + 25, 1);
    repair.col[0] = static_cast<int>(field(repair_words, base + 26, 8));
    repair.col_valid[0] = field(repair_words, base + 34, 1);
    repair.col[1] = static_cast<int>(field(repair_words, base + 35, 8));
    repair.col_valid[1] = field(repair_words, base + 43, 1);

    tally.maps++;
    if (map.cells.empty()) tally.fault_free++;
    else if (reference.repairable) tally.repairable++;
    bool ok = true;
    const char* why = "";
    if (map.cells.empty()) {
      if (result != 1) {
        ok = false;
        why = "fault-free map not reported as no fails";
      }
    } else if (result == 2) {
      tally.rtl_repaired++;
      int rows = repair.row_valid[0] + repair.row_valid[1];
      int cols = repair.col_valid[0] + repair.col_valid[1];
      if (!reference.repairable) {
        ok = false;
        why = "repaired where the exhaustive solver finds no repair";
      } else if (!covers(map, repair)) {
        ok = false;
        why = "repair does not cover the map";
      } else if (repair.spares() != reference.repair.spares()) {
        ok = false;
        why = "more spares than the fewest";
      } else if (rows != rows_used || cols != cols_used) {
        ok = false;
        why = "spare counts differ from the repair words";
      } else if ((repair.row_valid[0] && repair.row[0] >= map.depth) ||
                 (repair.row_valid[1] && repair.row[1] >= map.depth) ||
                 (repair.col_valid[0] && repair.col[0] >= map.width) ||
                 (repair.col_valid[1] && repair.col[1] >= map.width)) {
        ok = false;
        why = "line outside the array";
      }
    } else if (result == 3) {
      if (reference.repairable) {
        tally.rtl_missed++;
        if (getenv("TB_RA_SHOW_MISSED")) {
          printf("MISSED slot %d width %d cells:", s, map.width);
          for (const Cell& cell : map.cells) printf(" %s%d.%d", cell.spare_row ? "S" : "", cell.row, cell.col);
          printf("\n");
        }
      }
    } else {
      ok = false;
      why = "result neither repaired nor unrepairable";
    }
    if (ok) {
      tally.passed++;
      if (result == 2) tally.rtl_good++;
    } else {
      tally.wrong++;
      if (tally.wrong <= 10) {
        printf("FAIL slot %d width %d depth %d cells %zu result %d: %s\n", s, map.width, map.depth,
               map.cells.size(), result, why);
      }
    }
  }
}

// Runs one batch of four maps, one per slot, and checks each result. A late batch asks for the
// run in the clock of its last read, before the intakes hold it, and a plain one three clocks
// after the streams have ended.
bool run_batch(Bench& bench, std::mt19937_64& rng, const std::vector<Map>& maps, Tally& tally,
               bool late = false) {
  std::deque<Read> streams[kSlots];
  for (int s = 0; s < kSlots; s++) {
    streams[s] = late ? make_late_stream(maps[s]) : make_stream(rng, maps[s]);
  }
  if (!drive_batch(bench, streams, late ? 0 : 4)) return false;
  check_batch(bench, maps, tally);
  return true;
}

// DIRECTED STREAMS
// One read per failing main cell, in row order, so the cells of one row come on consecutive reads
std::deque<Read> make_cell_stream(const Map& map) {
  std::deque<Read> stream;
  for (const Cell& cell : map.cells) {
    if (cell.spare_row) continue;
    Read read;
    read.row = cell.row;
    read.spare_valid = cell.row < 2;
    read.main_bits.push_back(cell.col);
    stream.push_back(read);
  }
  return stream;
}

// Reads of whole failing rows, each a must-repair row on its own
std::deque<Read> make_junk_stream(int width, int first_row) {
  std::deque<Read> stream;
  for (int i = 0; i < 3; i++) {
    Read read;
    read.row = first_row + i;
    for (int c = 0; c < width + 2; c++) read.main_bits.push_back(c);
    stream.push_back(read);
  }
  return stream;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Vtb_ra* top = new Vtb_ra;
  Bench bench{top};

  top->rst = 1;
  top->clear = 0;
  top->run = 0;
  for (int i = 0; i < 4; i++) bench.tick();
  top->rst = 0;
  bench.tick();

  int width[kSlots];
  int depth[kSlots];
  for (int s = 0; s < kSlots; s++) {
    width[s] = static_cast<int>((top->slot_width >> (16 * s)) & 0xFFFFu);
    depth[s] = static_cast<int>((top->slot_depth >> (16 * s)) & 0xFFFFu);
  }

  int map_target = kMaps;
  int open_target = kOpenMaps;
  const char* arg = Verilated::commandArgsPlusMatch("maps=");
  if (arg[0]) {
    map_target = atoi(arg + 6);
    open_target = map_target / 10;
  }

  std::mt19937_64 rng(kSeed);
  int failed_checks = 0;
  int passed_checks = 0;

  // Repairable maps for the target, plus fault-free maps in every 50th batch
  Tally target;
  int drawn = 0;
  int batch_count = 0;
  bool alive = true;
  while (alive && target.maps - target.fault_free < map_target) {
    std::vector<Map> maps(kSlots);
    for (int s = 0; s < kSlots; s++) {
      if (batch_count % 50 == 49) {
        maps[s].width = width[s];
        maps[s].depth = depth[s];
        continue;
      }
      do {
        maps[s] = random_map(rng, width[s], depth[s]);
        drawn++;
      } while (!solve(maps[s]).repairable);
    }
    alive = run_batch(bench, rng, maps, target);
    batch_count++;
  }

  // Maps without the filter, so unrepairable ones reach the search too
  Tally open;
  while (alive && open.maps < open_target) {
    std::vector<Map> maps(kSlots);
    for (int s = 0; s < kSlots; s++) maps[s] = random_map(rng, width[s], depth[s]);
    alive = run_batch(bench, rng, maps, open);
  }

  // One or two cells on distinct rows and columns, the last one read just before the run
  Tally late;
  for (int i = 0; alive && i < 8; i++) {
    std::vector<Map> maps(kSlots);
    for (int s = 0; s < kSlots; s++) {
      maps[s].width = width[s];
      maps[s].depth = depth[s];
      maps[s].cells.insert({false, 2 + i, i % width[s]});
      if (i % 2 == 1) maps[s].cells.insert({false, 3 + i, (i + 5) % width[s]});
    }
    alive = run_batch(bench, rng, maps, late, true);
  }

  // Cells of one row on consecutive reads (a must-repair row), or of one column on consecutive
  // rows (a must-repair column), with the run in the clock of the last read or right behind it.
  // The second half first streams whole failing rows and clears them from the intake stages.
  Tally directed;
  for (int i = 0; alive && i < 8; i++) {
    std::vector<Map> maps(kSlots);
    std::deque<Read> streams[kSlots];
    std::deque<Read> junk[kSlots];
    for (int s = 0; s < kSlots; s++) {
      Map& map = maps[s];
      int w = width[s];
      int row = 4 + i;
      int col = (3 * i) % w;
      map.width = w;
      map.depth = depth[s];
      if (i % 2 == 0) {
        map.cells.insert({false, row, col});
        map.cells.insert({false, row, (col + 1) % w});
        map.cells.insert({false, row, (col + 5) % w});
        map.cells.insert({false, row + 9, (col + 2) % w});
        streams[s] = make_cell_stream(map);
      } else {
        for (int k = 0; k < 3 + i % 4 / 2; k++) map.cells.insert({false, row + k, col});
        map.cells.insert({false, row + 10, (col + 4) % w});
        streams[s] = make_late_stream(map);
      }
      junk[s] = make_junk_stream(w, 40);
    }
    int run_delay = (i / 2) % 2;
    alive = drive_batch(bench, streams, run_delay, i >= 4 ? junk : nullptr, 1 + i % 2);
    if (alive) check_batch(bench, maps, directed);
  }

  // Three fails on one row in three consecutive reads, or on one column in three consecutive rows,
  // then lines that fit the table only once the first line is a must-repair line. Every read holds
  // one cell, so the cells of one line come on consecutive clocks.
  Tally repeated;
  for (int i = 0; alive && i < 4; i++) {
    std::vector<Map> maps(kSlots);
    std::deque<Read> streams[kSlots];
    for (int s = 0; s < kSlots; s++) {
      Map& map = maps[s];
      map.width = width[s];
      map.depth = depth[s];
      if (i % 2 == 0) {
        for (int c = 0; c < 3; c++) map.cells.insert({false, 5, c});
        map.cells.insert({false, 7, 3});
        map.cells.insert({false, 9, 3});
        map.cells.insert({false, 8, 4});
        map.cells.insert({false, 10, 4});
        map.cells.insert({false, 12, 5});
        map.cells.insert({false, 12, 6});
      } else {
        for (int r = 20; r < 23; r++) map.cells.insert({false, r, 2});
        map.cells.insert({false, 24, 5});
        map.cells.insert({false, 24, 6});
        map.cells.insert({false, 26, 7});
        map.cells.insert({false, 26, 8});
        map.cells.insert({false, 28, 9});
        map.cells.insert({false, 30, 9});
      }
      streams[s] = make_cell_stream(map);
    }
    alive = drive_batch(bench, streams, i / 2);
    if (alive) check_batch(bench, maps, repeated);
  }

  passed_checks = target.passed + open.passed + late.passed + directed.passed + repeated.passed;
  failed_checks =
      target.wrong + open.wrong + late.wrong + directed.wrong + repeated.wrong + (alive ? 0 : 1);

  double rate = target.repairable ? static_cast<double>(target.rtl_good) / target.repairable : 0.0;
  printf("repairable maps %d (from %d drawn), fault-free maps %d, reported unrepairable %d\n",
         target.repairable, drawn, target.fault_free, target.rtl_missed);
  printf("REPAIR RATE %.4f%% of the exhaustive solver (target 99%%)\n", 100.0 * rate);
  printf("open maps %d: exhaustive solver repairable %d, search repaired %d, missed %d\n", open.maps,
         open.repairable, open.rtl_repaired, open.rtl_missed);
  printf("late-fail maps %d: search repaired %d\n", late.maps, late.rtl_repaired);
  printf("directed maps %d: search repaired %d\n", directed.maps, directed.rtl_repaired);
  printf("repeated-line maps %d: search repaired %d\n", repeated.maps, repeated.rtl_repaired);
  printf("cycles %llu\n", static_cast<unsigned long long>(bench.cycles));

  if (late.rtl_good == late.maps) {
    passed_checks++;
  } else {
    failed_checks++;
    printf("FAIL late-fail maps not all repaired with the fewest spares\n");
  }

  if (directed.rtl_good == directed.maps) {
    passed_checks++;
  } else {
    failed_checks++;
    printf("FAIL directed maps not all repaired with the fewest spares\n");
  }

  if (repeated.rtl_good == repeated.maps) {
    passed_checks++;
  } else {
    failed_checks++;
    printf("FAIL repeated-line maps not all repaired with the fewest spares\n");
  }

  if (rate >= 0.99) {
    passed_checks++;
  } else {
    failed_checks++;
    printf("FAIL repair rate below 99%%\n");
  }

  top->final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  delete top;
  printf("%d passed, %d failed\n", passed_checks, failed_checks);
  return failed_checks == 0 ? 0 : 1;
}
