#ifndef TMB_SCAN_CHAIN_MODEL_H
#define TMB_SCAN_CHAIN_MODEL_H

#include <cstdint>
#include <deque>
#include <vector>

namespace tmb {

class Harness;

// Capture of one chain: a fixed permutation per chain, each cell XORed with its permuted neighbour,
// then a constant per chain. The map is invertible, so two different loads never capture the same
// contents. Cells are indexed from the scan-in end.
void scan_capture_cells(int node, int chain, std::deque<bool>& cells);

// The chains behind every node's scan pins, with monitors of their clocks
class ScanChainModel {
 public:
  explicit ScanChainModel(Harness& harness);
  ScanChainModel(const ScanChainModel&) = delete;
  ScanChainModel& operator=(const ScanChainModel&) = delete;

  // Every chain of the node gets the length, with random contents
  void set_length(int node, int length);
  int length(int node) const { return lengths_.at(node); }
  uint64_t shifts(int node) const;
  uint64_t captures(int node) const;
  uint64_t total_shifts() const;

  // Time in picoseconds, clock cycle and shifts before every capture pulse edge, per node
  const std::vector<uint64_t>& capture_times(int node) const { return capture_times_.at(node); }
  const std::vector<uint64_t>& capture_cycles(int node) const { return capture_cycles_.at(node); }
  const std::vector<uint64_t>& capture_shifts(int node) const { return capture_shifts_.at(node); }
  // Shift or capture edges seen while rst_n was held low past its first clock
  uint64_t edges_in_reset() const { return edges_in_reset_; }

  // Waits until no node has shifted for quiet_cycles clocks; false after max_cycles
  bool wait_quiet(uint64_t quiet_cycles, uint64_t max_cycles);

 private:
  Harness& harness_;
  std::vector<int> lengths_;
  std::vector<std::vector<uint64_t>> capture_times_;
  std::vector<std::vector<uint64_t>> capture_cycles_;
  std::vector<std::vector<uint64_t>> capture_shifts_;
  uint64_t edges_seen_ = 0;
  uint64_t edges_in_reset_ = 0;
  uint64_t reset_cycles_ = 0;
};

}  // namespace tmb

#endif
