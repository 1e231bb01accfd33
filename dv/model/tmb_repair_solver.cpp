#include "tmb_repair_solver.h"

#include <set>
#include <utility>

namespace tmb {

namespace {

struct Cell {
  bool spare_row;  // the cell lies in spare row `row`
  int row;
  int column;      // physical column, spare columns at width and width + 1
};

std::vector<Cell> failing_cells(const std::vector<Record>& stream, int width) {
  std::set<std::tuple<bool, int, int>> seen;
  std::vector<Cell> cells;
  for (const Record& record : stream) {
    bool spare_row = record.spare;
    for (int column = 0; column < width + 2; column++) {
      if (!record.syndrome.get(column)) continue;
      if (seen.insert({spare_row, record.row, column}).second) cells.push_back({spare_row, record.row, column});
    }
  }
  return cells;
}

bool row_replaced(const RepairRegister& repair, int row) {
  return (repair.row_valid[0] && repair.row[0] == row) || (repair.row_valid[1] && repair.row[1] == row);
}

bool col_replaced(const RepairRegister& repair, int column) {
  return (repair.col_valid[0] && repair.col[0] == column) || (repair.col_valid[1] && repair.col[1] == column);
}

// What still needs a spare: 0 none, 1 a row, 2 a column, 3 a dead end; with the row or column
int first_need(const std::vector<Cell>& cells, int width, const RepairRegister& repair, int* line) {
  for (const Cell& cell : cells) {
    if (!cell.spare_row) {
      if (cell.column < width) {
        if (!row_replaced(repair, cell.row) && !col_replaced(repair, cell.column)) {
          *line = cell.row;
          return 4 + cell.column;  // either a row or a column
        }
      } else {
        int k = cell.column - width;
        if (repair.col_valid[k] && !row_replaced(repair, cell.row)) {
          *line = cell.row;
          return 1;
        }
      }
    } else {
      int j = cell.row;
      if (!repair.row_valid[j]) continue;
      if (cell.column < width) {
        if (!col_replaced(repair, cell.column)) {
          *line = cell.column;
          return 2;
        }
      } else if (repair.col_valid[cell.column - width]) {
        return 3;
      }
    }
  }
  return 0;
}

void search(const std::vector<Cell>& cells, int width, RepairRegister& repair, RepairSolution& best) {
  int used = repair.row_valid[0] + repair.row_valid[1] + repair.col_valid[0] + repair.col_valid[1];
  if (best.repairable && used >= best.rows_used + best.cols_used) return;
  int line = 0;
  int need = first_need(cells, width, repair, &line);
  if (need == 0) {
    best.repairable = true;
    best.repair = repair;
    best.rows_used = repair.row_valid[0] + repair.row_valid[1];
    best.cols_used = repair.col_valid[0] + repair.col_valid[1];
    return;
  }
  if (need == 3) return;
  bool try_row = need == 1 || need >= 4;
  bool try_col = need == 2 || need >= 4;
  int column = need >= 4 ? need - 4 : line;
  if (try_row) {
    for (int j = 0; j < 2; j++) {
      if (repair.row_valid[j]) continue;
      repair.row_valid[j] = true;
      repair.row[j] = line;
      search(cells, width, repair, best);
      repair.row_valid[j] = false;
      repair.row[j] = 0;
    }
  }
  if (try_col) {
    for (int k = 0; k < 2; k++) {
      if (repair.col_valid[k]) continue;
      repair.col_valid[k] = true;
      repair.col[k] = column;
      search(cells, width, repair, best);
      repair.col_valid[k] = false;
      repair.col[k] = 0;
    }
  }
}

}  // namespace

RepairSolution solve_repair(const std::vector<Record>& raw_stream, int width) {
  RepairSolution best;
  std::vector<Cell> cells = failing_cells(raw_stream, width);
  best.any_fail = !cells.empty();
  RepairRegister repair;
  search(cells, width, repair, best);
  return best;
}

bool repair_covers(const std::vector<Record>& raw_stream, int width, const RepairRegister& repair) {
  int line = 0;
  return first_need(failing_cells(raw_stream, width), width, repair, &line) == 0;
}

}  // namespace tmb
