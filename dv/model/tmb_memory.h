#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "tmb_bits.h"

namespace tmb {

// One RAM of an array as the reference model sees it; time counts operation cycles
class ArrayMemory {
 public:
  virtual ~ArrayMemory() = default;
  virtual Bits read(int row, uint64_t time) = 0;
  virtual void write(int row, const Bits& data, uint64_t time) = 0;
  // Read-during-write on a 1R1W array: the old value is returned, then the write takes place
  virtual Bits read_during_write(int row, const Bits& data, uint64_t time) {
    Bits old = read(row, time);
    write(row, data, time);
    return old;
  }
};

class IdealMemory : public ArrayMemory {
 public:
  IdealMemory(int depth, int width, uint32_t seed) : width_(width), cells_(depth) {
    std::mt19937 random(seed);
    for (Bits& cell : cells_) {
      for (uint32_t& word : cell.word) word = random();
      cell = cell.masked(width);
    }
  }
  Bits read(int row, uint64_t) override { return cells_.at(row); }
  void write(int row, const Bits& data, uint64_t) override { cells_.at(row) = data.masked(width_); }

 private:
  int width_;
  std::vector<Bits> cells_;
};

// Builds the memory of one array: main RAM (spare false) or spare-row RAM (spare true)
using MemoryFactory =
    std::function<std::unique_ptr<ArrayMemory>(int array, bool spare, int depth, int width)>;

}  // namespace tmb
