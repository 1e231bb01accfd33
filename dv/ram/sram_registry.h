#ifndef TMB_SRAM_REGISTRY_H
#define TMB_SRAM_REGISTRY_H

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "sram_model.h"

namespace tmb {

// Every RAM model instance registers here under its hierarchical path at time zero. The node and
// slot of an instance are the indices of the first path scopes whose names contain "node" and
// "slot" (or "slice"). A path with neither but an indexed "array" scope takes that index as the
// array number, node * 4 + slot. An instance is a spare-row RAM when a scope below the slot
// contains "spare".
// One access of a RAM as its model served it: the address and data the design presented, and the data
// the model returned to a read
struct SramAccess {
  uint64_t cycle = 0;
  bool read = false;
  int read_addr = 0;
  RowBits read_data{};
  bool write = false;
  int write_addr = 0;
  RowBits write_data{};
};

struct SramInstance {
  std::string path;
  int depth = 0;
  int width = 0;
  bool two_port = false;
  int node = -1;
  int slot = -1;
  bool spare = false;
  std::unique_ptr<SramModel> model;
  std::vector<SramAccess> accesses;  // while the registry records, until the reader takes them
};

class SramRegistry {
 public:
  static SramRegistry& get();

  void reset(uint64_t seed);
  void set_cycle(uint64_t cycle) { cycle_ = cycle; }
  bool record = false;  // keep every access in its instance's list
  uint64_t cycle() const { return cycle_; }

  int add(const std::string& path, int depth, int width, bool two_port);
  SramInstance& at(int handle) { return *instances_.at(handle); }
  size_t size() const { return instances_.size(); }
  const std::vector<std::unique_ptr<SramInstance>>& instances() const { return instances_; }

  // Fills node, slot and spare from the paths; false with a message on a missing or double match
  bool map_instances(std::string& message);
  SramInstance* find(int node, int slot, bool spare);

  // Access faults (an address beyond the depth) seen by the DPI calls
  void note_error(const std::string& message);
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  uint64_t seed_ = 0;
  uint64_t cycle_ = 0;
  std::vector<std::unique_ptr<SramInstance>> instances_;
  std::vector<std::string> errors_;
};

}  // namespace tmb

#endif
