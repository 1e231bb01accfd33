#pragma once

#include <vector>

#include "tmb_model.h"

namespace tmb {

struct RepairSolution {
  bool any_fail = false;
  bool repairable = false;
  RepairRegister repair;
  int rows_used = 0;
  int cols_used = 0;
};

// Exhaustive search for the fewest spares that cover every fail of a raw-view fail stream, under the
// specification's rules for failing spare rows and spare columns
RepairSolution solve_repair(const std::vector<Record>& raw_stream, int width);

// Whether an assignment covers every fail under those rules
bool repair_covers(const std::vector<Record>& raw_stream, int width, const RepairRegister& repair);

}  // namespace tmb
