#include "scan_chain_model.h"

#include <numeric>

#include "harness.h"

namespace tmb {

namespace {

// Multiplier of the permutation: odd, and coprime to every length that it is used with
int permutation_step(int node, int chain, int length) {
  int step = 2 * ((node * 8 + chain) % 13) + 3;
  while (std::gcd(step, length) != 1) step += 2;
  return step % length;
}

}  // namespace

void scan_capture_cells(int node, int chain, std::deque<bool>& cells) {
  const int length = static_cast<int>(cells.size());
  if (length == 0) return;
  const int step = length == 1 ? 0 : permutation_step(node, chain, length);
  const int offset = (node * 5 + chain * 3) % length;
  auto source = [&](int cell) { return (static_cast<int64_t>(cell) * step + offset) % length; };

  std::deque<bool> captured(cells.size());
  for (int cell = 0; cell < length; cell++) {
    bool value = cells[source(cell)];
    if (cell + 1 < length) value ^= cells[source(cell + 1)];
    value ^= ((cell * 7 + node + chain) % 3) == 0;
    captured[cell] = value;
  }
  cells.swap(captured);
}

ScanChainModel::ScanChainModel(Harness& harness) : harness_(harness) {
  const int nodes = harness.build().nodes;
  lengths_.assign(nodes, static_cast<int>(harness.scan().chain(0, 0).size()));
  capture_times_.assign(nodes, {});
  capture_cycles_.assign(nodes, {});
  capture_shifts_.assign(nodes, {});
  harness.scan().capture = [this](int node, int chain, std::deque<bool>& cells) {
    if (chain == 0) {
      capture_times_[node].push_back(harness_.time_ps());
      capture_cycles_[node].push_back(harness_.cycle());
      capture_shifts_[node].push_back(shifts(node));
    }
    scan_capture_cells(node, chain, cells);
  };

  // Neither a shift nor a capture may happen while the core is held in reset
  harness.every_cycle([this] {
    const uint64_t edges = total_shifts() + [this] {
      uint64_t sum = 0;
      for (int node = 0; node < harness_.build().nodes; node++) sum += captures(node);
      return sum;
    }();
    reset_cycles_ = harness_.rst_n() ? 0 : reset_cycles_ + 1;
    if (reset_cycles_ > 2 && edges != edges_seen_) {
      edges_in_reset_ += edges - edges_seen_;
      harness_.check(false, "a scan clock edge while rst_n is low at cycle " + std::to_string(harness_.cycle()));
    }
    edges_seen_ = edges;
  });
}

void ScanChainModel::set_length(int node, int length) {
  lengths_.at(node) = length;
  for (int chain = 0; chain < harness_.build().chains_per_node; chain++) {
    harness_.scan().set_length(node, chain, length);
    std::deque<bool>& cells = harness_.scan().chain(node, chain);
    for (size_t cell = 0; cell < cells.size(); cell++) cells[cell] = harness_.random()() & 1;
  }
}

uint64_t ScanChainModel::shifts(int node) const { return harness_.scan().shifts(node); }
uint64_t ScanChainModel::captures(int node) const { return harness_.scan().captures(node); }

uint64_t ScanChainModel::total_shifts() const {
  uint64_t sum = 0;
  for (int node = 0; node < harness_.build().nodes; node++) sum += shifts(node);
  return sum;
}

bool ScanChainModel::wait_quiet(uint64_t quiet_cycles, uint64_t max_cycles) {
  const uint64_t limit = harness_.cycle() + max_cycles;
  uint64_t last = total_shifts();
  uint64_t since = harness_.cycle();
  while (harness_.cycle() - since < quiet_cycles) {
    if (harness_.cycle() >= limit) return false;
    harness_.step();
    const uint64_t now = total_shifts();
    if (now != last) {
      last = now;
      since = harness_.cycle();
    }
  }
  return true;
}

}  // namespace tmb
