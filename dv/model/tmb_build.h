#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace tmb {

struct SlotDesc {
  bool two_port;
  int depth;
  int addr_bits;
  int width;
  int latency;
  bool register_file;
  int rf_bank;
  bool ecc = false;  // stores (72,64) code words; functional data width D = width / 72 * 64

  int data_width() const { return ecc ? width / 72 * 64 : width; }

  int weight() const { return (width + 2) * (two_port ? 2 : 1); }
};

struct BuildConfig {
  std::string name;
  int nodes;
  int slots = 4;
  std::vector<SlotDesc> slot;
  int rf_lanes;
  int rf_banks = 2;
  int rf_vregs = 32;
  int rf_elements;
  int chains_per_node = 8;
  int vector_words;
  int budget_reset;

  int arrays() const { return nodes * slots; }
  int rf_elements_per_lane() const { return rf_elements / rf_lanes; }
  const SlotDesc& desc(int array) const { return slot[array % slots]; }

  static BuildConfig large();
  static BuildConfig small();
  static BuildConfig by_name(const std::string& name);
};

}  // namespace tmb
