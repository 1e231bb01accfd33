#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>

#include "scan_chain_model.h"
#include "top_session.h"

using namespace tmb;

namespace {

// SCAN STEPS ON TOP OF THE SESSION
class ScanBench {
 public:
  explicit ScanBench(Session& session_in)
      : session(session_in), harness(session_in.harness), bridge(session_in.bridge), chains(session_in.harness) {
    rebase();
    shifts_before_.assign(nodes(), 0);
    shifts_now_.assign(nodes(), 0);
    arrival_cycles_.assign(bridge.arrivals(kParallel).size(), 0);
    harness.every_cycle([this] {
      const uint64_t sent = harness.port_in().words_sent();
      for (auto& [target, cycle] : marks_) {
        if (!cycle && sent >= target) cycle = harness.cycle();
      }
      for (auto& [target, cycle] : shift_marks_) {
        if (!cycle && chains.shifts(target.first) - shift_base_[target.first] >= target.second) cycle = harness.cycle();
      }
      arrival_cycles_.resize(bridge.arrivals(kParallel).size(), harness.cycle());
      shifts_before_ = shifts_now_;
      for (int node = 0; node < nodes(); node++) shifts_now_[node] = chains.shifts(node);
    });

    // A node's report takes in a shift one clock after the chain clock edge, so only the shifts
    // seen by the previous clock are surely in it
    bridge.scan_shifts_done = [this](int node) {
      const uint64_t done = shifts_before_.at(node);
      return done > shift_base_.at(node) ? done - shift_base_.at(node) : 0;
    };
  }
  ~ScanBench() { bridge.scan_shifts_done = nullptr; }

  Session& session;
  Harness& harness;
  ModelBridge& bridge;
  ScanChainModel chains;

  int nodes() const { return session.nodes(); }
  int vector_words() const { return session.build().vector_words; }
  ScanNodeModel& model(int node) { return bridge.model().nodes[node]->scan; }

  // The model's counts start again with each new model, the chains' counts never do
  void rebase() {
    shift_base_.assign(nodes(), 0);
    capture_base_.assign(nodes(), 0);
    for (int node = 0; node < nodes(); node++) {
      shift_base_[node] = chains.shifts(node) - model(node).shifts;
      capture_base_[node] = chains.capture_shifts(node).size() - model(node).capture_points.size();
    }
  }

  // New chain lengths and configuration of the nodes in the mask, while nothing shifts
  void setup(uint32_t mask, int length, int pulses, bool compare = false, uint32_t compare_mask = 0xFF) {
    for (int node = 0; node < nodes(); node++) {
      if ((mask >> node) & 1u) chains.set_length(node, length);
    }
    bridge.sync_chains();
    const uint32_t word0 = static_cast<uint32_t>(length) | (static_cast<uint32_t>(pulses) << 16) |
                           (compare ? 1u << 20 : 0u);
    session.ok(route_to(mask), TMB_OP_SCAN_CONFIG, {word0, compare_mask});
  }

  uint32_t route_to(uint32_t mask) const {
    if (__builtin_popcount(mask) == 1 && mask != session.all_nodes()) return to_node(__builtin_ctz(mask));
    return to_nodes(mask);
  }

  std::vector<uint32_t> random_vectors(int vectors) {
    std::vector<uint32_t> words(static_cast<size_t>(vectors) * vector_words());
    for (uint32_t& word : words) word = static_cast<uint32_t>(harness.random()());
    return words;
  }

  void set_slice(std::vector<uint32_t>& words, int vector, int node, uint32_t slice) const {
    const int bit = node * session.build().chains_per_node;
    uint32_t& word = words[static_cast<size_t>(vector) * vector_words() + bit / 32];
    word = (word & ~(0xFFu << (bit % 32))) | ((slice & 0xFFu) << (bit % 32));
  }

  // Sends the words as scan data packets of random whole-vector sizes up to the largest. In compare
  // mode a packet holds whole pairs of stimulus and expected vectors. Returns the packet count.
  int load(uint32_t route, const std::vector<uint32_t>& words, int largest = TMB_MAX_SCAN_PAYLOAD,
           bool random_sizes = true, bool pairs = false) {
    const int step = vector_words() * (pairs ? 2 : 1);
    size_t at = 0;
    int packets = 0;
    while (at < words.size()) {
      const int left = static_cast<int>(words.size() - at);
      const int most = std::min(left, largest) / step;
      const int vectors = random_sizes ? static_cast<int>(harness.random_range(1, most)) : most;
      const std::vector<uint32_t> chunk(words.begin() + at, words.begin() + at + vectors * step);
      bridge.send(bridge.request(route, TMB_OP_SCAN_DATA, chunk));
      at += chunk.size();
      payload_words += chunk.size();
      packets++;
    }
    return packets;
  }

  // The capture answers once every chain has stopped, which takes four clocks per vector still to shift
  void capture(uint64_t max_cycles = 60000) {
    const Packet response = bridge.command(to_root(), TMB_OP_SCAN_CAPTURE, {}, kParallel, max_cycles);
    harness.require(response.status() == TMB_ST_OK, "SCAN_CAPTURE: " + response.describe());
  }
  void capture_posted() { bridge.send(bridge.request(to_root(), TMB_OP_SCAN_CAPTURE)); }

  // Index that the port's word counter reaches when every word queued so far has entered
  uint64_t queued_end() const { return harness.port_in().words_sent() + harness.port_in().pending(); }
  void mark(uint64_t target) { marks_.emplace(target, 0); }
  uint64_t marked(uint64_t target) const { return marks_.count(target) ? marks_.at(target) : 0; }
  // Cycle at which a node's chains have made that many shifts, counted as the model counts them
  void mark_shift(int node, uint64_t count) { shift_marks_.emplace(std::make_pair(node, count), 0); }
  uint64_t shift_marked(int node, uint64_t count) const {
    const auto found = shift_marks_.find(std::make_pair(node, count));
    return found == shift_marks_.end() ? 0 : found->second;
  }

  // Cycle at which the answer to a parallel-port request arrived, looking only at answers that
  // arrived after the first given ones; zero before it has arrived
  size_t arrivals() const { return bridge.arrivals(kParallel).size(); }
  uint64_t answered_at(const Packet& request, size_t after) const {
    const auto& list = bridge.arrivals(kParallel);
    for (size_t index = after; index < list.size() && index < arrival_cycles_.size(); index++) {
      if ((list[index].first & 0x7Fu) == (request.opcode() & 0x7Fu) && list[index].second == request.seq()) {
        return arrival_cycles_[index];
      }
    }
    return 0;
  }

  // Expected vectors of an unload in compare mode: what the model's chains will give out, with
  // every flip_every-th vector of each node disturbed in one chain of the compare mask
  std::vector<uint32_t> compare_unload(uint32_t mask, int length, int flip_every, uint32_t compare_mask) {
    std::vector<int> compared;
    for (int chain = 0; chain < 8; chain++) {
      if ((compare_mask >> chain) & 1u) compared.push_back(chain);
    }
    std::vector<uint32_t> words = random_vectors(2 * length);
    for (int node = 0; node < nodes(); node++) {
      if (!((mask >> node) & 1u)) continue;
      const std::vector<std::deque<bool>>& cells = model(node).chains;
      for (int vector = 0; vector < length; vector++) {
        uint32_t expected = 0;
        for (size_t chain = 0; chain < cells.size(); chain++) {
          const std::deque<bool>& chain_cells = cells[chain];
          const int index = static_cast<int>(chain_cells.size()) - 1 - vector;
          if (index >= 0 && chain_cells[index]) expected |= 1u << chain;
        }
        if (flip_every > 0 && (vector + node) % flip_every == 0 && !compared.empty()) {
          expected ^= 1u << compared[harness.random_range(0, compared.size() - 1)];
        }
        set_slice(words, 2 * vector + 1, node, expected);
      }
    }
    return words;
  }

  // Every word sent has entered the port and every node has shifted what the model shifted
  bool delivered() {
    for (int node = 0; node < nodes(); node++) {
      if (chains.shifts(node) - shift_base_[node] < model(node).shifts) return false;
    }
    return harness.port_in().idle();
  }

  // Waits until every node has shifted exactly what the model shifted, then compares the chain
  // contents and the shift count at every capture pulse with the model
  bool check_delivered(const std::string& where, uint64_t max_cycles = 400000) {
    const bool done = harness.wait_until([this] { return delivered(); }, max_cycles);
    harness.step(64);
    bool good = true;
    for (int node = 0; node < nodes(); node++) {
      const uint64_t seen = chains.shifts(node) - shift_base_[node];
      const uint64_t want = model(node).shifts;
      if (seen != want) {
        good = harness.check(false, where + ": node " + std::to_string(node) + " shifted " + std::to_string(seen) +
                                        " vectors, the model " + std::to_string(want) +
                                        (done ? "" : " (timed out)"));
        continue;
      }
      for (int chain = 0; chain < session.build().chains_per_node; chain++) {
        const std::deque<bool>& cells = harness.scan().chain(node, chain);
        const std::deque<bool>& expected = model(node).chains[chain];
        if (cells != expected) {
          size_t cell = 0;
          while (cell < cells.size() && cell < expected.size() && cells[cell] == expected[cell]) cell++;
          good = harness.check(false, where + ": node " + std::to_string(node) + " chain " + std::to_string(chain) +
                                          " differs from the model first at cell " + std::to_string(cell) + " of " +
                                          std::to_string(cells.size()));
          break;
        }
      }
      const std::vector<uint64_t>& seen_points = chains.capture_shifts(node);
      const std::vector<uint64_t>& want_points = model(node).capture_points;
      if (seen_points.size() - capture_base_[node] != want_points.size()) {
        good = harness.check(false, where + ": node " + std::to_string(node) + " gave " +
                                        std::to_string(seen_points.size() - capture_base_[node]) +
                                        " capture pulses, the model " + std::to_string(want_points.size()));
        continue;
      }
      for (size_t pulse = 0; pulse < want_points.size(); pulse++) {
        const uint64_t seen_point = seen_points[capture_base_[node] + pulse] - shift_base_[node];
        if (seen_point != want_points[pulse]) {
          good = harness.check(false, where + ": node " + std::to_string(node) + " capture pulse " +
                                          std::to_string(pulse) + " came after " + std::to_string(seen_point) +
                                          " shifts, the model after " + std::to_string(want_points[pulse]));
          break;
        }
      }
    }
    return good && check_same_clock(where);
  }

  // Every node gives the pulses of each strobe on the same clock edges, whatever its pulse count
  bool check_same_clock(const std::string& where) {
    auto pulses = [this](int node, size_t strobe) {
      const std::vector<size_t>& starts = model(node).strobe_starts;
      const size_t end = strobe + 1 < starts.size() ? starts[strobe + 1] : model(node).capture_points.size();
      return end - starts[strobe];
    };
    const std::vector<size_t>& reference = model(0).strobe_starts;
    const std::vector<uint64_t>& first = chains.capture_times(0);
    for (int node = 1; node < nodes(); node++) {
      const std::vector<size_t>& starts = model(node).strobe_starts;
      if (starts.size() != reference.size()) {
        return harness.check(false, where + ": the model has " + std::to_string(starts.size()) + " strobes at node " +
                                        std::to_string(node) + " and " + std::to_string(reference.size()) +
                                        " at node 0");
      }
      const std::vector<uint64_t>& times = chains.capture_times(node);
      for (size_t strobe = 0; strobe < starts.size(); strobe++) {
        const size_t count = std::min(pulses(0, strobe), pulses(node, strobe));
        for (size_t pulse = 0; pulse < count; pulse++) {
          const size_t here = capture_base_[node] + starts[strobe] + pulse;
          const size_t there = capture_base_[0] + reference[strobe] + pulse;
          // A missing pulse is reported by the count check
          if (here >= times.size() || there >= first.size()) break;
          if (times[here] != first[there]) {
            return harness.check(false, where + ": pulse " + std::to_string(pulse) + " of strobe " +
                                            std::to_string(strobe) + " is at " + std::to_string(times[here]) +
                                            " ps on node " + std::to_string(node) + " and at " +
                                            std::to_string(first[there]) + " ps on node 0");
          }
        }
      }
    }
    return true;
  }

  // SCAN_READ of every node; the bridge compares each answer with the model
  void read_all() {
    std::string summary = "SCAN_READ:";
    for (int node = 0; node < nodes(); node++) {
      const Packet response = bridge.command(to_node(node), TMB_OP_SCAN_READ);
      if (harness.check(response.status() == TMB_ST_OK && response.payload.size() == 4,
                        "SCAN_READ of node " + std::to_string(node) + ": " + response.describe())) {
        summary += " " + hex_word(response.payload[0]) + "/" + std::to_string(response.payload[1]);
      }
    }
    harness.note(summary);
  }

  uint64_t payload_words = 0;

 private:
  std::vector<uint64_t> shift_base_;
  std::vector<uint64_t> capture_base_;
  std::vector<uint64_t> shifts_before_;  // chain shifts seen after the previous clock
  std::vector<uint64_t> shifts_now_;
  std::map<uint64_t, uint64_t> marks_;
  std::map<std::pair<int, uint64_t>, uint64_t> shift_marks_;
  std::vector<uint64_t> arrival_cycles_;
};

uint32_t random_mask(Harness& harness, uint32_t all) {
  uint32_t mask = 0;
  while (mask == 0 || mask == all) mask = static_cast<uint32_t>(harness.random()()) & all;
  return mask;
}

// Loads, captures and unloads in MISR and compare mode for one chain length
void load_capture_round(ScanBench& bench, int length, int patterns) {
  Harness& harness = bench.harness;
  const uint32_t all = bench.session.all_nodes();
  const std::string name = std::to_string(length) + "-vector chains";
  const int pulses = static_cast<int>(harness.random_range(1, 3));
  bench.setup(all, length, pulses);

  // Broadcast, multicast and unicast patterns back to back, a capture after each
  for (int pattern = 0; pattern < patterns; pattern++) {
    switch (pattern % 3) {
      case 0: bench.load(to_nodes(all), bench.random_vectors(length)); break;
      case 1: bench.load(to_nodes(random_mask(harness, all)), bench.random_vectors(length)); break;
      default:
        for (int node = 0; node < bench.nodes(); node++) bench.load(to_node(node), bench.random_vectors(length));
        break;
    }
    bench.capture();
  }
  bench.load(to_nodes(all), bench.random_vectors(length));
  bench.check_delivered(name + ", MISR unload");
  bench.read_all();
  bool signature = false;
  for (int node = 0; node < bench.nodes(); node++) signature |= bench.model(node).misr != 0;
  harness.check(signature, name + ": every node's MISR is zero, so the unload shows nothing");

  // Compare mode with planted mismatches under a random chain mask
  const uint32_t compare_mask = static_cast<uint32_t>(harness.random_range(1, 254));
  bench.setup(all, length, pulses, true, compare_mask);
  bench.load(to_nodes(all), bench.random_vectors(2 * length), TMB_MAX_SCAN_PAYLOAD, true, true);
  bench.capture();
  bench.load(to_nodes(all), bench.compare_unload(all, length, 3, compare_mask), TMB_MAX_SCAN_PAYLOAD, true, true);
  bench.check_delivered(name + ", compare unload");
  bench.read_all();
  uint32_t fails = 0;
  for (int node = 0; node < bench.nodes(); node++) fails += bench.model(node).fail_count;
  harness.check(fails > 0, name + ": no mismatch was planted under the compare mask");
}

}  // namespace

// LOADS, CAPTURES AND UNLOADS

TMB_TEST(scan_load_capture, 20000000) {
  Session session(harness);
  session.boot();
  ScanBench bench(session);
  for (int length : {1, 13, 64}) load_capture_round(bench, length, 3);
  session.finish();
}

// The longest chain that SCAN_CONFIG can describe
TMB_TEST(scan_longest_chain, 80000000) {
  Session session(harness);
  session.boot();
  ScanBench bench(session);
  const uint32_t all = session.all_nodes();
  const int length = 0xFFFF;
  bench.setup(all, length, 1);
  bench.load(to_nodes(all), bench.random_vectors(length), TMB_MAX_SCAN_PAYLOAD, false);
  bench.capture(8 * static_cast<uint64_t>(length) * bench.vector_words() + 60000);
  bench.load(to_nodes(all), bench.random_vectors(length), TMB_MAX_SCAN_PAYLOAD, false);
  bench.check_delivered("65,535-vector chains", 40000000);
  bench.read_all();
  session.finish();
}

// CAPTURE RIGHT AFTER A LOAD TO THE LAST NODE

TMB_TEST(scan_capture_after_load, 8000000) {
  Session session(harness);
  session.boot();
  ScanBench bench(session);
  harness.port_in().gap = 0;
  const int last = session.nodes() - 1;
  for (int length : {3, 16, 64, 1}) {
    bench.setup(session.all_nodes(), length, static_cast<int>(harness.random_range(1, 2)));
    for (int round = 0; round < 3; round++) {
      bench.load(to_node(last), bench.random_vectors(length));
      bench.capture_posted();
    }
    bench.load(to_node(last), bench.random_vectors(length));
    harness.require(bench.bridge.settle(kParallel, 400000), "SCAN_CAPTURE not answered");
    bench.check_delivered("capture after a load of " + std::to_string(length) + " vectors to node " +
                          std::to_string(last));
    bench.read_all();
  }
  session.finish();
}

// CUT-OFF AND CORRUPTED SCAN PACKETS, EACH FOLLOWED BY A GOOD ONE

TMB_TEST(scan_cut_then_good, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  ScanBench bench(session);
  const uint32_t all = session.all_nodes();
  const int length = 16;
  const uint64_t wait = 4 * TMB_IDLE_LIMIT_RESET;
  bench.setup(all, length, 1);

  enum Cut { kAfterHeader, kFirstVector, kMidPayload, kBeforeCrc, kBadCrc };
  for (int behind_good = 0; behind_good < 2; behind_good++) {
    for (Cut cut : {kAfterHeader, kFirstVector, kMidPayload, kBeforeCrc, kBadCrc}) {
      // The second pass sends a good packet right in front of the bad one
      harness.port_in().gap = behind_good ? 0.0 : 0.25;
      if (behind_good) bench.load(to_nodes(all), bench.random_vectors(8), TMB_MAX_SCAN_PAYLOAD, false);

      const std::vector<uint32_t> payload = bench.random_vectors(8);
      std::vector<uint32_t> words = bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, payload).frame();
      switch (cut) {
        case kAfterHeader: words.resize(3); break;
        case kFirstVector: words.resize(3 + bench.vector_words()); break;
        case kMidPayload: words.resize(3 + payload.size() / 2); break;
        case kBeforeCrc: words.resize(words.size() - 1); break;
        case kBadCrc: words.back() ^= 0x00010000u; break;
      }
      bridge.send_words(words);
      if (cut != kBadCrc) {
        harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 20000),
                        "the port did not take the cut packet");
        bridge.idle(kParallel, wait);
        harness.step(wait);
      }
      harness.require(bridge.settle(kParallel, 200000), "no error response to the bad scan packet");
      bridge.follow_framer(kParallel);

      harness.port_in().gap = 0.25;
      bench.load(to_nodes(all), bench.random_vectors(8), TMB_MAX_SCAN_PAYLOAD, false);
      bench.check_delivered("good packet after cut " + std::to_string(cut) + (behind_good ? " behind a good one" : ""));
    }
  }

  // Back to back: a setup of nodes 0 and 1, a packet cut after its first vector, a good packet for
  // every node and a capture
  bridge.send(bridge.request(to_nodes(3), TMB_OP_SCAN_CONFIG, {static_cast<uint32_t>(length) | (1u << 16), 0xFF}));
  std::vector<uint32_t> cut_words = bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, bench.random_vectors(8)).frame();
  cut_words.resize(3 + bench.vector_words());
  bridge.send_words(cut_words);
  harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 20000),
                  "the port did not take the cut packet");
  bridge.idle(kParallel, wait);
  harness.step(wait);
  bridge.follow_framer(kParallel);
  bench.load(to_nodes(all), bench.random_vectors(length), TMB_MAX_SCAN_PAYLOAD, false);
  bench.capture_posted();
  harness.require(bridge.settle(kParallel, 200000), "responses missing after the setup and the capture");
  bench.check_delivered("capture behind a cut packet and a good one");

  // The chains hold only good data: capture it and unload into the MISR
  bench.capture();
  bench.load(to_nodes(all), bench.random_vectors(length));
  bench.check_delivered("unload after the bad packets");
  bench.read_all();
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// RESETS WHILE THE CHAINS SHIFT

TMB_TEST(scan_resets, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  ScanBench bench(session);
  const uint32_t all = session.all_nodes();
  const int last = session.nodes() - 1;
  const int length = 40;

  for (int round = 0; round < 2; round++) {
    // A core reset with several packets shifting and more on the way
    bench.setup(all, length, 2);
    bench.load(to_nodes(all), bench.random_vectors(4 * length));
    const uint64_t before = bench.chains.total_shifts();
    harness.require(harness.wait_until([&] { return bench.chains.total_shifts() > before + 8; }, 100000),
                    "the chains never started to shift");
    bridge.core_reset_assert();
    harness.step(harness.random_range(4, 30));

    // First word in the first cycle after the release, a load in one round and a configuration in the other
    harness.port_in().gap = 0;
    bridge.core_reset_release();
    bench.rebase();
    if (round == 0) {
      bench.load(to_nodes(all), bench.random_vectors(length), TMB_MAX_SCAN_PAYLOAD, false);
      session.ok(to_nodes(all), TMB_OP_SCAN_CONFIG, {static_cast<uint32_t>(length) | (2u << 16), 0xFF});
    } else {
      // Every node controller busy, then a compare-mode setup with its data right behind it. Data
      // shifted before the setup has run would shift every vector instead of every other one.
      for (int node = 0; node < session.nodes(); node++) bridge.send(bridge.request(to_node(node), TMB_OP_READ_STATUS));
      bridge.send(bridge.request(to_nodes(all), TMB_OP_SCAN_CONFIG,
                                 {static_cast<uint32_t>(length) | (2u << 16) | (1u << 20), 0xFF}));
      bench.load(to_nodes(all), bench.random_vectors(2 * length), TMB_MAX_SCAN_PAYLOAD, false, true);
    }
    harness.port_in().gap = 0.25;
    harness.require(bench.bridge.settle(kParallel, 400000), "commands after the core reset not answered");
    bench.check_delivered("load after the core reset");
    bench.capture();
    if (round == 0) {
      bench.load(to_nodes(all), bench.random_vectors(length));
    } else {
      bench.load(to_nodes(all), bench.compare_unload(all, length, 3, 0xFF), TMB_MAX_SCAN_PAYLOAD, true, true);
    }
    bench.check_delivered("unload after the core reset");
    bench.read_all();
  }

  // A TAP reset while node 0 shifts, then a scan command through the TAP in the first scan after it
  bench.setup(all, length, 1);
  bench.load(to_node(0), bench.random_vectors(4 * length));
  const uint64_t before = bench.chains.shifts(0);
  harness.require(harness.wait_until([&] { return bench.chains.shifts(0) > before + 8; }, 100000),
                  "node 0 never started to shift");
  const uint64_t at_reset = bench.chains.shifts(0);
  bridge.tap_reset_pin();
  harness.check(at_reset - before < static_cast<uint64_t>(4 * length),
                "node 0 finished shifting before the TAP reset, so the reset met no shift");
  session.ok(to_node(last), TMB_OP_SCAN_CONFIG, {static_cast<uint32_t>(length) | (1u << 16), 0xFF}, kTapPort);
  const Packet read = bridge.command(to_node(last), TMB_OP_SCAN_READ, {}, kTapPort);
  harness.check(read.status() == TMB_ST_OK, "SCAN_READ through the TAP after its reset: " + read.describe());
  bench.capture();
  bench.load(to_nodes(all), bench.random_vectors(length));
  bench.check_delivered("unload after the TAP reset");
  bench.read_all();
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// LOADS STAGED BEHIND A WAITING CAPTURE

TMB_TEST(scan_overlap, 8000000) {
  Session session(harness);
  session.boot();
  ScanBench bench(session);
  const uint32_t all = session.all_nodes();
  const int length = 2 * TMB_MAX_SCAN_PAYLOAD / bench.vector_words();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;

  // Two full packets in front of the capture, so it waits at least one packet's shift time
  for (int round = 0; round < 3; round++) {
    bench.setup(all, length, 1);
    bench.load(to_nodes(all), bench.random_vectors(length), TMB_MAX_SCAN_PAYLOAD, false);
    bench.capture_posted();

    // Two packets fill both halves of every node's buffer and a third must wait for the strobe
    const int vectors = 32 / bench.vector_words() * (round + 1);
    const uint64_t first_start = bench.queued_end();
    bench.load(to_nodes(all), bench.random_vectors(vectors), TMB_MAX_SCAN_PAYLOAD, false);
    const uint64_t first_end = bench.queued_end();
    bench.mark(first_end);
    bench.load(to_nodes(all), bench.random_vectors(vectors), TMB_MAX_SCAN_PAYLOAD, false);
    bench.load(to_nodes(all), bench.random_vectors(vectors), TMB_MAX_SCAN_PAYLOAD, false);
    const size_t strobes = bench.chains.capture_cycles(0).size();
    harness.require(bench.bridge.settle(kParallel, 400000), "SCAN_CAPTURE not answered");
    bench.check_delivered("loads behind a capture, round " + std::to_string(round));

    // The first packet behind the capture entered the port before the strobe
    const std::vector<uint64_t>& cycles = bench.chains.capture_cycles(0);
    if (harness.check(cycles.size() > strobes, "no capture pulse on node 0")) {
      const uint64_t strobe = cycles[strobes];
      const uint64_t entered = bench.marked(first_end);
      harness.note("round " + std::to_string(round) + ": first packet behind the capture, " +
                   std::to_string(first_end - first_start) + " words, in by cycle " + std::to_string(entered) +
                   ", strobe at cycle " + std::to_string(strobe));
      harness.check(entered != 0 && entered < strobe,
                    "the packet sent behind SCAN_CAPTURE was not taken in before the strobe, so loading does not "
                    "overlap the capture's wait");
    }
    bench.capture();
    bench.load(to_nodes(all), bench.random_vectors(length));
    bench.check_delivered("unload, round " + std::to_string(round));
    bench.read_all();
  }

  // TWO CAPTURES WAITING WITH A BAD PACKET BETWEEN THEM
  // The last packet ahead of the first capture is a full one, which shifts only after its tail, so
  // the first strobe comes at least that shift time after its last word. The short idle limit cuts a
  // packet off well within that time.
  ModelBridge& bridge = session.bridge;
  const uint32_t limit = 16;
  session.ok(to_root(), TMB_OP_SET_IDLE,
             {limit | TMB_IDLE_SCAN_ENABLE, TMB_IDLE_LIMIT_RESET | TMB_IDLE_SCAN_ENABLE});
  const bool large = bench.vector_words() > 1;
  const int stimulus = TMB_MAX_SCAN_PAYLOAD / bench.vector_words();
  const int chain = large ? 6 : 32;
  for (int round = 0; round < 4; round++) {
    const bool compare = round >= 2;
    const bool cut = round % 2 == 1;
    const int pulses = static_cast<int>(harness.random_range(1, 3));
    const uint32_t compare_mask = compare ? static_cast<uint32_t>(harness.random_range(1, 255)) : 0xFFu;
    // Where the second pattern's load goes: 0 behind the second capture, 1 ahead of the bad packet,
    // 2 behind it. In the small build a second packet behind a capture waits for the shift of the
    // first pattern, so there the bad packet goes alone between the captures.
    const int place = large ? round % 3 : 0;
    const char* const places[] = {"after both captures", "ahead of the bad packet", "behind the bad packet"};
    const std::string name = std::string(cut ? "cut-off" : "bad-CRC") + " packet between two waiting captures, " +
                             (compare ? "compare" : "MISR") + " unload, second load " + places[place];
    auto second_load = [&] {
      const std::vector<uint32_t> words =
          compare ? bench.compare_unload(all, chain, 3, compare_mask) : bench.random_vectors(chain);
      bench.load(to_nodes(all), words, TMB_MAX_SCAN_PAYLOAD, false, compare);
    };

    bench.setup(all, chain, pulses, compare, compare_mask);
    bench.load(to_nodes(all), bench.random_vectors(stimulus), TMB_MAX_SCAN_PAYLOAD, false, compare);
    const size_t strobes = bench.chains.capture_cycles(0).size();
    bench.capture_posted();
    if (place == 1) second_load();

    std::vector<uint32_t> bad = bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, bench.random_vectors(4)).frame();
    if (cut) {
      bad.resize(3 + bench.vector_words());
    } else {
      bad.back() ^= 0x00000100u;
    }
    bridge.send_words(bad);
    if (cut) {
      harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 20000),
                      name + ": the port did not take the cut packet");
      bridge.idle(kParallel, 2 * limit);
      harness.step(2 * limit);
    }
    bridge.follow_framer(kParallel);

    if (place == 2) second_load();
    bench.capture_posted();
    const uint64_t capture_end = bench.queued_end();
    bench.mark(capture_end);
    if (place == 0) second_load();
    bench.load(to_nodes(all), compare ? bench.compare_unload(all, chain, 2, compare_mask) : bench.random_vectors(chain),
               TMB_MAX_SCAN_PAYLOAD, false, compare);
    harness.require(bridge.settle(kParallel, 400000), name + ": answers missing");
    bench.check_delivered(name);
    bench.read_all();

    const std::vector<uint64_t>& cycles = bench.chains.capture_cycles(0);
    if (harness.check(cycles.size() > strobes, name + ": no capture pulse on node 0")) {
      const uint64_t entered = bench.marked(capture_end);
      harness.note(name + ": second capture in by cycle " + std::to_string(entered) + ", first strobe at cycle " +
                   std::to_string(cycles[strobes]));
      harness.check(entered != 0 && entered < cycles[strobes],
                    name + ": the second SCAN_CAPTURE entered the port at cycle " + std::to_string(entered) +
                        " and the first strobe came at cycle " + std::to_string(cycles[strobes]) +
                        ", so the two captures never waited together");
    }
    uint32_t signature = 0;
    for (int node = 0; node < bench.nodes(); node++) {
      signature |= compare ? bench.model(node).fail_count : bench.model(node).misr;
    }
    harness.check(signature != 0, name + ": the unload shows nothing in the model, so the check is empty");
  }
  session.finish();
}

// SCAN_READ WHILE THE UNLOAD SHIFTS

TMB_TEST(scan_read_while_shifting, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  ScanBench bench(session);
  const int length = 8;
  const int chains = session.build().chains_per_node;
  int reads = 0;
  int partial = 0;

  for (int round = 0; round < 40; round++) {
    const int node = round % session.nodes();
    const double ready[] = {1.0, 0.5, 0.2};
    harness.port_out().ready = ready[round % 3];
    harness.port_in().gap = 0;
    bench.setup(1u << node, length, 1, true, 0xFF);
    bench.load(to_node(node), bench.random_vectors(2 * length), TMB_MAX_SCAN_PAYLOAD, true, true);
    bench.capture();

    // Every unload step fails in a chain of its own, so the fail count, the first fail and the sticky
    // chain bits all move at each step and a report mixed from two steps matches none
    std::vector<int> order(chains);
    for (int chain = 0; chain < chains; chain++) order[chain] = chain;
    std::shuffle(order.begin(), order.end(), harness.random());
    std::vector<uint32_t> words = bench.random_vectors(2 * length);
    const std::vector<std::deque<bool>>& cells = bench.model(node).chains;
    for (int vector = 0; vector < length; vector++) {
      uint32_t expected = 0;
      for (int chain = 0; chain < chains; chain++) {
        const std::deque<bool>& chain_cells = cells[chain];
        const int index = static_cast<int>(chain_cells.size()) - 1 - vector;
        if (index >= 0 && chain_cells[index]) expected |= 1u << chain;
      }
      bench.set_slice(words, 2 * vector + 1, node, expected ^ (1u << order[vector % chains]));
    }

    // Packets of one to three steps, each followed by SCAN_READs while its steps shift
    std::vector<Packet> requests;
    const int step_words = 2 * bench.vector_words();
    size_t at = 0;
    while (at < words.size()) {
      const int left = static_cast<int>((words.size() - at) / step_words);
      const int steps = static_cast<int>(harness.random_range(1, std::min(left, 3)));
      const std::vector<uint32_t> chunk(words.begin() + at, words.begin() + at + steps * step_words);
      bridge.send(bridge.request(to_node(node), TMB_OP_SCAN_DATA, chunk));
      at += chunk.size();
      const int count = static_cast<int>(harness.random_range(1, 2));
      for (int read = 0; read < count; read++) {
        const Packet request = bridge.request(to_node(node), TMB_OP_SCAN_READ);
        bridge.send(request);
        requests.push_back(request);
      }
      harness.step(harness.random_range(0, 12));
    }
    harness.require(bridge.settle(kParallel, 400000), "SCAN_READ answers missing");
    for (const Packet& request : requests) {
      const Packet seen = bridge.wait(request);
      reads++;
      if (seen.payload.size() == 4 && seen.payload[1] > 0 && seen.payload[1] < static_cast<uint32_t>(length)) partial++;
    }
    bench.check_delivered("unload with reads, round " + std::to_string(round));
    harness.check(bench.model(node).fail_count == static_cast<uint32_t>(length),
                  "round " + std::to_string(round) + ": the model counts " +
                      std::to_string(bench.model(node).fail_count) + " failing steps of " + std::to_string(length));
    bench.read_all();
  }
  harness.note(std::to_string(reads) + " SCAN_READs behind unload packets, " + std::to_string(partial) +
               " answered part way through the unload");
  harness.check(partial >= 20, "only " + std::to_string(partial) + " SCAN_READs fell inside an unload");
  session.finish();
}

// SCAN_READ WITH SCAN DATA RIGHT BEHIND IT

// Echo responses of the nodes upstream hold the last node's SCAN_READ answer on the response channel,
// while a one-shift compare packet waits behind the read. Each probe's expected vector is wrong in one
// chain of its own, so a read that saw that shift would show the chain's sticky bit. SCAN_CONFIG
// clears the sticky bits for the next round.
TMB_TEST(scan_read_before_data, 1000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  ScanBench bench(session);
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;
  const int last = session.nodes() - 1;
  const uint32_t node_bit = 1u << last;
  const int chains = session.build().chains_per_node;
  const int slice_bit = last * chains;
  const size_t pair_words = 2 * static_cast<size_t>(bench.vector_words());

  for (int round = 0; round < 4; round++) {
    // Compare mode with an unload window of one shift per probe
    bench.setup(node_bit, chains, 1, true, 0xFF);
    bench.load(to_node(last), bench.random_vectors(2 * chains), TMB_MAX_SCAN_PAYLOAD, false, true);
    bench.capture();
    bench.check_delivered("load before the probes of round " + std::to_string(round));
    const std::vector<uint32_t> unload = bench.compare_unload(node_bit, chains, 0, 0xFF);

    for (int probe = 0; probe < chains; probe++) {
      const int echoes = static_cast<int>(harness.random_range(1, 4));
      for (int echo = 0; echo < echoes; echo++) {
        std::vector<uint32_t> payload(TMB_MAX_CMD_PAYLOAD);
        for (uint32_t& word : payload) word = static_cast<uint32_t>(harness.random()());
        const int node = static_cast<int>(harness.random_range(0, last - 1));
        bridge.send(bridge.request(to_node(node), TMB_OP_ECHO, payload));
      }
      bridge.send(bridge.request(to_node(last), TMB_OP_SCAN_READ));

      std::vector<uint32_t> pair(unload.begin() + probe * pair_words, unload.begin() + (probe + 1) * pair_words);
      const uint32_t expected = (pair[pair_words / 2 + slice_bit / 32] >> (slice_bit % 32)) & 0xFFu;
      bench.set_slice(pair, 1, last, expected ^ (1u << probe));
      bench.load(to_node(last), pair, TMB_MAX_SCAN_PAYLOAD, false, true);
      harness.require(bridge.settle(kParallel, 100000),
                      "round " + std::to_string(round) + ", probe " + std::to_string(probe) + " not answered");
    }

    bench.check_delivered("probes behind SCAN_READ, round " + std::to_string(round));
    bench.read_all();
    const ScanNodeModel& model = bench.model(last);
    harness.check(model.fail_count == static_cast<uint32_t>(chains) && model.fail_chains == 0xFFu,
                  "the probes did not fail where planted: " + std::to_string(model.fail_count) + " fails, chains " +
                      hex_word(model.fail_chains));
  }
  session.finish();
}

// CAPTURES WHILE THE NODE CONTROLLERS ARE BUSY

namespace {

// Requests whose answers pace a test that keeps many posted
class Posted {
 public:
  explicit Posted(ModelBridge& bridge_in) : bridge(bridge_in) {}
  ModelBridge& bridge;
  std::vector<Packet> list;

  Packet send(const Packet& request, int port = kParallel) {
    bridge.send(request, port);
    list.push_back(request);
    return request;
  }

  // Takes the answers of the first count requests, so that none is left for a later request that
  // reuses its sequence number
  void collect(size_t count) {
    count = std::min(count, list.size());
    for (size_t index = 0; index < count; index++) bridge.wait(list[index], 2000000);
    list.erase(list.begin(), list.begin() + static_cast<long>(count));
  }
};

// Ring commands that keep every node controller busy for a few hundred clocks: ECHOs to every node
// and long ones to one, a READ_STATUS of that node and the last, a READ_FAIL of a running diagnosis
// array and a multicast NOP, then four redundancy analyses of slots 0 and 1 on every node, 41 clocks
// per array each. SCAN_READs of some nodes come last, so that scan data behind them waits at those
// nodes. The parallel port's egress reserves 8 words for each SCAN_READ and holds 128, so at most 8
// nodes are read at a time, from the far end of the ring back to node 0. Returns the SCAN_READs.
std::vector<Packet> busy_commands(ScanBench& bench, Posted& posted, int busy, int echoes, int fail_array,
                                  int first_read) {
  Harness& harness = bench.harness;
  ModelBridge& bridge = bench.bridge;
  const int nodes = bench.nodes();
  auto echo = [&](int node, size_t words) {
    std::vector<uint32_t> payload(words);
    for (uint32_t& word : payload) word = static_cast<uint32_t>(harness.random()());
    posted.send(bridge.request(to_node(node), TMB_OP_ECHO, payload));
  };
  for (int index = 0; index < echoes; index++) echo(busy, TMB_MAX_CMD_PAYLOAD);
  for (int node = 0; node < nodes; node++) echo(node, 1);
  posted.send(bridge.request(to_node(busy), TMB_OP_READ_STATUS));
  posted.send(bridge.request(to_node(nodes - 1), TMB_OP_READ_STATUS));
  posted.send(bridge.request(to_node(fail_array / 4, 1u << (fail_array % 4)), TMB_OP_READ_FAIL, {0}));
  posted.send(bridge.request(to_nodes(bench.session.all_nodes()), TMB_OP_NOP));
  for (int run = 0; run < 4; run++) posted.send(bridge.request(to_nodes(bench.session.all_nodes(), 3u), TMB_OP_RUN_RA));

  std::vector<int> read_nodes;
  for (int index = 0; index < std::min(nodes, 8); index++) read_nodes.push_back((first_read + index) % nodes);
  std::sort(read_nodes.rbegin(), read_nodes.rend());
  std::vector<Packet> reads;
  for (int node : read_nodes) reads.push_back(posted.send(bridge.request(to_node(node), TMB_OP_SCAN_READ)));
  return reads;
}

// Scan data that entered the port while the nodes read by a busy set still had their SCAN_READ to answer
struct BusyCheck {
  std::vector<Packet> reads;
  size_t arrivals = 0;  // answers that had arrived before the reads were sent
  uint64_t data_start = 0;  // port word count at the first word of the scan data behind them
  std::string what;
};

}  // namespace

TMB_TEST(scan_capture_busy_nodes, 30000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  ScanBench bench(session);
  const uint32_t all = session.all_nodes();
  const int nodes = session.nodes();
  const int busy = 1 % nodes;
  const int last = nodes - 1;
  const bool directed = harness.options().seed == 1;

  // Slots 0 and 1 of every node finish a raw-view run first, so that redundancy analysis can keep
  // every node controller busy later
  session.configure(to_nodes(all), march_c_minus());
  session.start(to_nodes(all, 3u), start_flags(false, true, false, TMB_BG_CHECKERBOARD));
  std::vector<int> analysed;
  for (int node = 0; node < nodes; node++) {
    analysed.push_back(node * 4);
    analysed.push_back(node * 4 + 1);
  }
  session.run(analysed, 2000000);

  // Marches that run through every capture: a diagnosis run with faults on slot 3 of the busy node
  // and the last node, whose FIFOs fill and stall until read, and production runs on slot 2
  std::vector<int> diagnosed{busy * 4 + 3, last * 4 + 3};
  for (int array : diagnosed) {
    const int depth = session.slot(3).depth;
    const int width = session.slot(3).width;
    for (int fault = 0; fault < 12; fault++) {
      const int row = static_cast<int>(harness.random_range(0, depth - 1));
      const int bit = static_cast<int>(harness.random_range(0, width - 1));
      harness.ram(array / 4, 3).inject((fault % 2 ? "SA1 row=" : "SA0 row=") + std::to_string(row) + " bit=" +
                                           std::to_string(bit), harness.cycle());
    }
  }
  session.start(to_nodes(all, 1u << 2), start_flags(false, false, false, TMB_BG_CHECKERBOARD));
  session.start(to_node(busy, 1u << 3), start_flags(true, true, false, TMB_BG_SOLID));
  if (last != busy) session.start(to_node(last, 1u << 3), start_flags(true, false, false, TMB_BG_ROW_STRIPE));

  const int sets = directed ? 2 : 3;
  int overlapped = 0;  // TAP commands sent while parallel words still waited
  std::vector<BusyCheck> busy_checks;
  for (int set = 0; set < sets; set++) {
    const bool compare = set % 2 == 1;
    const int length = directed ? (set == 0 ? 24 : 40) : static_cast<int>(harness.random_range(4, 48));
    const int pulses = static_cast<int>(harness.random_range(1, 3));
    const uint32_t compare_mask = compare ? static_cast<uint32_t>(harness.random_range(1, 255)) : 0xFFu;
    const int patterns = directed ? 3 : static_cast<int>(harness.random_range(2, 4));
    const std::string name = std::string(compare ? "compare" : "MISR") + " set " + std::to_string(set) + ", " +
                             std::to_string(length) + "-vector chains";
    harness.port_in().gap = directed ? 0.0 : 0.1;
    harness.port_out().ready = directed ? 1.0 : 0.9;
    Posted posted(bridge);
    auto pattern_data = [&](int flip_every) {
      return compare ? bench.compare_unload(all, length, flip_every, compare_mask) : bench.random_vectors(length);
    };
    auto busy_set = [&](const std::string& what, int echoes, int fail_array) {
      BusyCheck check;
      check.arrivals = bench.arrivals();
      check.reads = busy_commands(bench, posted, busy, echoes, fail_array, 8 * static_cast<int>(busy_checks.size()));
      check.what = name + ", " + what;
      busy_checks.push_back(check);
    };
    auto data_follows = [&] {
      busy_checks.back().data_start = bench.queued_end() + 1;
      bench.mark(busy_checks.back().data_start);
    };

    // The setup goes in behind the busy commands. In the first set it names nodes 0 and 1 only and a
    // packet cut off by the idle limit comes next, as in the ring model's case; the other nodes keep
    // the configuration after reset.
    for (int node = 0; node < nodes; node++) bench.chains.set_length(node, length);
    bridge.sync_chains();
    busy_set("setup", 6, diagnosed[0]);
    const uint32_t word0 = static_cast<uint32_t>(length) | (static_cast<uint32_t>(pulses) << 16) | (compare ? 1u << 20 : 0u);
    posted.send(bridge.request(to_nodes(set == 0 ? 3u & all : all), TMB_OP_SCAN_CONFIG, {word0, compare_mask}));
    data_follows();
    if (set == 0) {
      std::vector<uint32_t> words = bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, bench.random_vectors(4)).frame();
      words.resize(3 + bench.vector_words());
      bridge.send_words(words);
      harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 200000),
                      "the port did not take the cut packet");
      const uint64_t wait = 2 * TMB_IDLE_LIMIT_RESET;
      bridge.idle(kParallel, wait);
      harness.step(wait);
      bridge.follow_framer(kParallel);
    }
    bench.load(to_nodes(all), pattern_data(3), TMB_MAX_SCAN_PAYLOAD, !directed, compare);

    // Each pattern: busy commands, the capture, and at once the next load, which passes the waiting
    // capture and waits at every node behind its SCAN_READ. TAP commands come in every other pattern
    // while the parallel port's words are still going in.
    for (int pattern = 0; pattern < patterns; pattern++) {
      const size_t earlier = posted.list.size();
      busy_set("pattern " + std::to_string(pattern), 4, diagnosed[pattern % 2]);
      posted.send(bridge.request(to_root(), TMB_OP_SCAN_CAPTURE));
      data_follows();
      bench.load(to_nodes(all), pattern_data(pattern + 1 < patterns ? 3 : 2), TMB_MAX_SCAN_PAYLOAD, !directed, compare);

      // A status snapshot from the TAP can overtake the parallel port's older ones in the bridge, so
      // the TAP sends commands that answer alike at any time
      if (pattern % 2 == 1) {
        overlapped += !harness.port_in().idle();
        posted.send(bridge.request(to_node(last), TMB_OP_ECHO, bench.random_vectors(1), kTapPort), kTapPort);
        posted.send(bridge.request(to_nodes(all), TMB_OP_NOP, {}, kTapPort), kTapPort);
      }
      posted.collect(earlier);
    }

    harness.require(bridge.settle_all(2000000), name + ": answers missing");
    posted.collect(posted.list.size());
    bench.check_delivered(name);
    bench.read_all();
    uint32_t signature = 0;
    for (int node = 0; node < nodes; node++) signature |= compare ? bench.model(node).fail_count : bench.model(node).misr;
    harness.check(signature != 0, name + ": the unload shows nothing in the model, so the check is empty");
  }
  harness.port_in().gap = 0.25;
  harness.port_out().ready = 0.75;
  harness.note(std::to_string(overlapped) + " TAP commands went in while parallel words waited");

  // The scan data behind each busy set entered the port at least one analysis of slots 0 and 1 before
  // the node answered its SCAN_READ. Without the analyses the answers come a few clocks after the data.
  const int64_t analysis = 2 * 41;
  int held = 0;
  int64_t least = INT64_MAX;
  for (const BusyCheck& check : busy_checks) {
    const uint64_t entered = bench.marked(check.data_start);
    for (const Packet& read : check.reads) {
      const uint64_t answered = bench.answered_at(read, check.arrivals);
      const int64_t after = static_cast<int64_t>(answered) - static_cast<int64_t>(entered);
      least = std::min(least, after);
      held += harness.check(entered != 0 && answered != 0 && after >= analysis,
                            check.what + ": node " + std::to_string(read.dest()) + " answered its SCAN_READ at cycle " +
                                std::to_string(answered) + ", less than one analysis after the scan data behind it " +
                                "entered the port at cycle " + std::to_string(entered) + ", so the node was not busy");
    }
  }
  harness.note(std::to_string(held) + " node SCAN_READs answered at least one analysis after the scan data behind them "
               "came in, the earliest " + std::to_string(least) + " clocks after");

  // The marches kept running through every capture
  std::vector<int> runs = diagnosed;
  for (int node = 0; node < nodes; node++) runs.push_back(node * 4 + 2);
  std::sort(runs.begin(), runs.end());
  runs.erase(std::unique(runs.begin(), runs.end()), runs.end());
  session.run(runs, 8000000, nullptr, 2000);
  for (int array : diagnosed) session.check_stream(array);
  session.finish();
}

// CAPTURE AFTER POSTED SCAN DATA WITH THE NODE CONTROLLERS BUSY

// The ring model's case run back to back behind redundancy analyses on every node: a scan setup of
// nodes 0 and 1, a scan packet cut off by the idle limit after its first vector, a packet for every
// node and SCAN_CAPTURE. The next load follows at once, then ring commands from the parallel port,
// and ring commands from the TAP keep coming until the capture has answered.
TMB_TEST(scan_capture_posted_busy, 20000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  ScanBench bench(session);
  const uint32_t all = session.all_nodes();
  const int nodes = session.nodes();
  const int busy = 1 % nodes;
  const bool directed = harness.options().seed == 1;

  // Finished raw-view runs on every slot, so that each redundancy analysis keeps a node busy for
  // 4 x 41 clocks
  session.configure(to_nodes(all), march_c_minus());
  session.start(to_nodes(all, 0xFu), start_flags(false, true, false, TMB_BG_CHECKERBOARD));
  std::vector<int> analysed;
  for (int array = 0; array < session.arrays(); array++) analysed.push_back(array);
  session.run(analysed, 4000000, nullptr, 2000);

  // A short idle limit for scan packets on the parallel port, so that the cut packet is given up a few
  // clocks after its last word
  const uint32_t limit = 16;
  session.ok(to_root(), TMB_OP_SET_IDLE,
             {TMB_IDLE_SCAN_ENABLE | limit, TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET});
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;

  const int rounds = directed ? 2 : 3;
  const int64_t analysis = 2 * 41;  // two arrays' search
  int tap_during = 0;
  int64_t least_setup = INT64_MAX;
  for (int round = 0; round < rounds; round++) {
    const bool compare = round % 2 == 1;
    const int length = directed ? (round == 0 ? 16 : 24) : static_cast<int>(harness.random_range(4, 32));
    // The first setup's pulse count differs from the reset value, so a strobe ahead of the setup
    // would show at nodes 0 and 1
    const int pulses = static_cast<int>(harness.random_range(round == 0 ? 2 : 1, 3));
    const uint32_t compare_mask = compare ? static_cast<uint32_t>(harness.random_range(1, 255)) : 0xFFu;
    const uint32_t setup_nodes = round == 0 ? 3u & all : all;
    const std::string name = std::string(compare ? "compare" : "MISR") + " round " + std::to_string(round) + ", " +
                             std::to_string(length) + "-vector chains";
    for (int node = 0; node < nodes; node++) bench.chains.set_length(node, length);
    bridge.sync_chains();
    Posted posted(bridge);
    auto pattern = [&](int flip_every) {
      return compare ? bench.compare_unload(all, length, flip_every, compare_mask) : bench.random_vectors(length);
    };
    auto echo = [&](int node, size_t words, int port) {
      std::vector<uint32_t> payload(words);
      for (uint32_t& word : payload) word = static_cast<uint32_t>(harness.random()());
      return posted.send(bridge.request(to_node(node), TMB_OP_ECHO, payload, port), port);
    };

    // All but the last word of a TAP ring command wait in the TAP framer. The case runs on the parallel
    // port while the scan with the last word waits in Pause-DR, and its Update-DR comes once the
    // capture has entered the port.
    const Packet held = bridge.request(to_node(nodes - 1), TMB_OP_ECHO, bench.random_vectors(1), kTapPort);
    posted.list.push_back(held);
    const std::vector<uint32_t> held_words = held.frame();
    bridge.send_words(std::vector<uint32_t>(held_words.begin(), held_words.end() - 1), kTapPort);
    const size_t before = bench.arrivals();
    Packet setup;
    Packet capture;
    uint64_t data_start = 0;
    std::vector<Packet> behind;
    bridge.send_words({held_words.back()}, kTapPort, [&] {
      // Node commands ahead of the case: long ECHOs to one node, then analyses on every node
      for (int index = 0; index < 4; index++) echo(busy, TMB_MAX_CMD_PAYLOAD, kParallel);
      for (int run = 0; run < 4; run++) posted.send(bridge.request(to_nodes(all, 0xFu), TMB_OP_RUN_RA));

      // Setup and cut packet; the cut packet must be given up before the next sync word comes
      const uint32_t word0 =
          static_cast<uint32_t>(length) | (static_cast<uint32_t>(pulses) << 16) | (compare ? 1u << 20 : 0u);
      setup = posted.send(bridge.request(to_nodes(setup_nodes), TMB_OP_SCAN_CONFIG, {word0, compare_mask}));
      const Packet cut_packet = bridge.request(to_nodes(all), TMB_OP_SCAN_DATA, bench.random_vectors(4));
      std::vector<uint32_t> cut = cut_packet.frame();
      cut.resize(3 + bench.vector_words());
      bridge.send_words(cut);
      harness.require(harness.wait_until([&] { return harness.port_in().idle(); }, 200000),
                      name + ": the port did not take the cut packet");
      bridge.idle(kParallel, 4 * limit);
      const Packet timeout = bridge.wait(kParallel, TMB_OP_SCAN_DATA, static_cast<uint8_t>(cut_packet.seq()), 200000);
      harness.check(timeout.status() == TMB_ST_TIMEOUT, name + ": the cut packet was answered " + timeout.describe());
      bridge.follow_framer(kParallel);

      // Packet for every node and the capture, then the next load and more node commands right behind
      data_start = bench.queued_end() + 1;
      bench.mark(data_start);
      bench.load(to_nodes(all), pattern(3), TMB_MAX_SCAN_PAYLOAD, false, compare);
      capture = posted.send(bridge.request(to_root(), TMB_OP_SCAN_CAPTURE));
      const uint64_t capture_end = bench.queued_end();
      bench.mark(capture_end);
      bench.load(to_nodes(all), pattern(2), TMB_MAX_SCAN_PAYLOAD, false, compare);
      behind.push_back(echo(busy, 8, kParallel));
      behind.push_back(posted.send(bridge.request(to_node(nodes - 1), TMB_OP_READ_STATUS)));
      behind.push_back(posted.send(bridge.request(to_nodes(all), TMB_OP_NOP)));
      harness.require(harness.wait_until([&] { return bench.marked(capture_end) != 0; }, 400000),
                      name + ": the capture never entered the port");
      harness.step(harness.random_range(0, 48));
    });
    tap_during += !bench.answered_at(capture, before);

    // More TAP ring commands while the capture is still to answer
    for (int index = 0; index < 8 && !bench.answered_at(capture, before); index++) {
      if (index % 2) {
        posted.send(bridge.request(to_nodes(all), TMB_OP_NOP, {}, kTapPort), kTapPort);
      } else {
        echo(index / 2 % nodes, 2, kTapPort);
      }
      tap_during += !bench.answered_at(capture, before);
    }

    harness.require(bridge.settle_all(2000000), name + ": answers missing");
    posted.collect(posted.list.size());
    bench.check_delivered(name);
    bench.read_all();

    // The setup waited behind the analyses while the packet for every node went in
    const uint64_t entered = bench.marked(data_start);
    const uint64_t setup_answer = bench.answered_at(setup, before);
    const int64_t after = static_cast<int64_t>(setup_answer) - static_cast<int64_t>(entered);
    least_setup = std::min(least_setup, after);
    harness.check(entered != 0 && setup_answer != 0 && after >= analysis,
                  name + ": the scan setup was answered at cycle " + std::to_string(setup_answer) +
                      ", less than two arrays' analysis after the packet for every node entered at cycle " +
                      std::to_string(entered) + ", so the nodes were not busy");

    // Ring commands of the parallel port behind a capture wait for its answer
    const uint64_t captured = bench.answered_at(capture, before);
    for (const Packet& command : behind) {
      const uint64_t answered = bench.answered_at(command, before);
      harness.check(captured != 0 && answered > captured,
                    name + ": " + command.describe() + " sent behind the capture was answered at cycle " +
                        std::to_string(answered) + ", the capture at cycle " + std::to_string(captured));
    }

    uint32_t signature = 0;
    for (int node = 0; node < nodes; node++) signature |= compare ? bench.model(node).fail_count : bench.model(node).misr;
    harness.check(signature != 0, name + ": the unload shows nothing in the model, so the check is empty");
  }
  harness.note(std::to_string(tap_during) + " TAP ring commands sent while a capture was still to answer, the " +
               "scan setup answered at least " + std::to_string(least_setup) + " clocks after the packet behind it");
  harness.check(tap_during > 0, "no TAP ring command was sent while a capture was still to answer");
  session.ok(to_root(), TMB_OP_SET_IDLE,
             {TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET, TMB_IDLE_SCAN_ENABLE | TMB_IDLE_LIMIT_RESET});
  session.command(to_root(), TMB_OP_READ_COUNTERS);
  session.finish();
}

// COMPARE COUNTS AT THEIR LIMIT

TMB_TEST(scan_count_saturation, 40000000) {
  Session session(harness);
  session.boot();
  ScanBench bench(session);
  const uint32_t all = session.all_nodes();
  const int length = 16384;
  const uint32_t compare_mask = harness.options().seed == 1 ? 0xFFu : static_cast<uint32_t>(harness.random_range(1, 255));
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;

  // Every unload shift differs: the fail count stops at 65,535 in the fourth window
  bench.setup(all, length, 1, true, compare_mask);
  bench.load(to_nodes(all), bench.random_vectors(2 * length), TMB_MAX_SCAN_PAYLOAD, false, true);
  for (int window = 0; window < 4; window++) {
    bench.capture(8 * static_cast<uint64_t>(length) + 60000);
    bench.load(to_nodes(all), bench.compare_unload(all, length, 1, compare_mask), TMB_MAX_SCAN_PAYLOAD, false, true);
  }
  bench.check_delivered("four windows of failing shifts", 4000000);
  bench.read_all();
  for (int node = 0; node < bench.nodes(); node++) {
    harness.check(bench.model(node).fail_count == kScanCountLimit,
                  "node " + std::to_string(node) + ": the model's fail count is " +
                      std::to_string(bench.model(node).fail_count) + ", so the limit was not reached");
  }

  // No difference in the first 65,536 unload shifts, then one in every shift: the first failing
  // index stops at 65,535
  bench.setup(all, length, 1, true, compare_mask);
  bench.load(to_nodes(all), bench.random_vectors(2 * length), TMB_MAX_SCAN_PAYLOAD, false, true);
  for (int window = 0; window < 5; window++) {
    bench.capture(8 * static_cast<uint64_t>(length) + 60000);
    bench.load(to_nodes(all), bench.compare_unload(all, length, window < 4 ? 0 : 1, compare_mask),
               TMB_MAX_SCAN_PAYLOAD, false, true);
  }
  bench.check_delivered("a first failure past 65,535 shifts", 4000000);
  bench.read_all();
  for (int node = 0; node < bench.nodes(); node++) {
    harness.check(bench.model(node).fail_seen && bench.model(node).first_fail == kScanCountLimit,
                  "node " + std::to_string(node) + ": the model's first failing index is " +
                      std::to_string(bench.model(node).first_fail) + ", so the limit was not reached");
  }
  session.finish();
}

// BUS EFFICIENCY OF SCAN LOADS

namespace {

// MISR-mode patterns on the parallel port with a capture after each. The figure is the scan payload
// against the port clocks from the first word of the first load to the last word of the last one. With
// status_every set, the TAP sends a READ_STATUS each time the port has taken that many more patterns,
// as fast as the TAP allows.
void efficiency_set(ScanBench& bench, int length, int patterns, int status_every) {
  Harness& harness = bench.harness;
  ModelBridge& bridge = bench.bridge;
  const uint32_t all = bench.session.all_nodes();
  bench.setup(all, length, 1);
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;

  const uint64_t first = bench.queued_end() + 1;
  bench.mark(first);
  const int last_node = bench.nodes() - 1;
  const uint64_t first_shift = bench.model(last_node).shifts + 1;
  bench.mark_shift(last_node, first_shift);
  const uint64_t words_before = bench.payload_words;
  std::vector<uint64_t> pattern_ends;
  for (int pattern = 0; pattern < patterns; pattern++) {
    bench.load(to_nodes(all), bench.random_vectors(length), TMB_MAX_SCAN_PAYLOAD, false);
    pattern_ends.push_back(bench.queued_end());
    if (pattern + 1 < patterns) bench.capture_posted();
  }
  const uint64_t last = pattern_ends.back();
  bench.mark(last);
  const uint64_t last_shift = bench.model(last_node).shifts;
  bench.mark_shift(last_node, last_shift);
  const uint64_t payload = bench.payload_words - words_before;
  bench.capture_posted();
  bench.load(to_nodes(all), bench.random_vectors(length), TMB_MAX_SCAN_PAYLOAD, false);

  // Status reads through the TAP while the patterns go in
  int reads = 0;
  size_t next_read = static_cast<size_t>(status_every);
  while (status_every > 0 && harness.port_in().words_sent() < last) {
    const uint64_t sent = harness.port_in().words_sent();
    const size_t taken =
        static_cast<size_t>(std::upper_bound(pattern_ends.begin(), pattern_ends.end(), sent) - pattern_ends.begin());
    if (taken >= next_read) {
      bridge.send(bridge.request(to_node(reads % bench.nodes()), TMB_OP_READ_STATUS, {}, kTapPort), kTapPort);
      reads++;
      next_read = taken + status_every;
    } else {
      harness.tap().packet_scan(false, 0);
    }
  }

  const std::string name = std::to_string(length) + "-bit chains" +
                           (status_every > 0 ? ", READ_STATUS from the TAP" : "");
  harness.require(harness.wait_until([&] { return bench.marked(last) != 0; }, 4000000),
                  name + ": the port did not take the last load");
  const uint64_t start = bench.marked(first);
  const uint64_t end = bench.marked(last);
  if (harness.check(start != 0 && end >= start, name + ": the window of the set was not seen")) {
    const uint64_t clocks = end - start + 1;
    const double efficiency = static_cast<double>(payload) / static_cast<double>(clocks);
    char line[300];
    std::snprintf(line, sizeof line,
                  "scan efficiency, %s: %d patterns, %llu payload words in %llu port clocks, %.2f%% of the payload "
                  "bits (target 95%%)",
                  name.c_str(), patterns, static_cast<unsigned long long>(payload),
                  static_cast<unsigned long long>(clocks), 100.0 * efficiency);
    std::string report = line;
    if (status_every > 0) {
      report += ", " + std::to_string(reads) + " READ_STATUS sent, at most one every " + std::to_string(status_every) +
                " patterns";
    }
    std::printf("%s\n", report.c_str());
    harness.note(report);
    harness.check(efficiency >= 0.95, "below the 95% target: " + report);
    if (status_every > 0) harness.check(reads >= 2, name + ": fewer than two status reads in the window");
  }

  harness.require(bridge.settle_all(4000000), name + ": answers missing");
  bench.check_delivered(name);
  bench.read_all();

  // The same payload against the clocks in which the last node's chains took it, from the set's first
  // shift to its last. Loads staged behind the port's last word are in this figure and not in the
  // port's.
  const uint64_t shift_start = bench.shift_marked(last_node, first_shift);
  const uint64_t shift_end = bench.shift_marked(last_node, last_shift);
  if (harness.check(shift_start != 0 && shift_end >= shift_start, name + ": the shifts of the set were not seen")) {
    const uint64_t clocks = shift_end - shift_start + 4;
    char line[200];
    std::snprintf(line, sizeof line, "%s: the chains took the %llu payload words in %llu clocks, %.2f%%", name.c_str(),
                  static_cast<unsigned long long>(payload), static_cast<unsigned long long>(clocks),
                  100.0 * static_cast<double>(payload) / static_cast<double>(clocks));
    std::printf("%s\n", line);
    harness.note(line);
  }
}

// The target is a figure of the large build
void require_large(Session& session) {
  session.harness.require(session.build().vector_words == 4 && session.nodes() == 16,
                          "the scan efficiency target applies to the large build only");
}

}  // namespace

TMB_TEST(scan_efficiency, 4000000) {
  Session session(harness);
  require_large(session);
  session.boot();
  ScanBench bench(session);
  efficiency_set(bench, 512, 4, 0);
  efficiency_set(bench, 64, 16, 0);
  session.finish();
}

// A ring command taken while a capture waits holds the scan data behind it until the capture answers
TMB_TEST(scan_efficiency_status_reads, 8000000) {
  Session session(harness);
  require_large(session);
  session.boot();
  ScanBench bench(session);
  efficiency_set(bench, 512, 12, 2);
  efficiency_set(bench, 64, 96, 4);
  session.finish();
}

// TAP COMMANDS IN THE WAIT OF A STREAMED CAPTURE

namespace {

enum TapCommand { kTapNone, kTapStatus, kTapEcho, kTapCounters, kTapKinds };
const char* const kTapNames[] = {"no TAP command", "READ_STATUS", "ECHO", "READ_COUNTERS"};

// Each round streams five loads with a capture between each two. The TAP command of the round
// meets the wait of the second capture, which is held or parked when its Update-DR comes.
constexpr int kRoundLoads = 5;
constexpr int kMetCapture = 1;

struct TapSent {
  Packet request;
  int node = -1;  // the root for READ_COUNTERS
};

class TapCaptureRounds {
 public:
  explicit TapCaptureRounds(ScanBench& bench_in)
      : bench(bench_in), harness(bench_in.harness), bridge(bench_in.bridge) {}

  ScanBench& bench;
  Harness& harness;
  ModelBridge& bridge;
  std::vector<TapSent> tap_sent;
  std::vector<std::vector<int64_t>> lost = std::vector<std::vector<int64_t>>(kTapKinds);  // per round, by command
  int met = 0;          // TAP commands whose Update-DR came before the met capture's strobe
  int commands = 0;

  // Every TAP answer but the latest fetched, so the next command finds room in the TAP's egress and
  // two answers can still be in flight together
  void fetch_tap_answers() {
    for (int scan = 0; bridge.outstanding(kTapPort) > 1; scan++) {
      harness.require(scan < 2000, "TAP answers not fetched within 2,000 scans");
      harness.tap().packet_scan(false, 0);
    }
  }

  Packet tap_request(int kind, int round) {
    const int nodes = bench.nodes();
    switch (kind) {
      case kTapStatus:
        tap_sent.push_back({bridge.request(to_node(round % nodes), TMB_OP_READ_STATUS, {}, kTapPort), round % nodes});
        break;
      case kTapEcho:
        tap_sent.push_back({bridge.request(to_node((round + 1) % nodes), TMB_OP_ECHO, bench.random_vectors(1), kTapPort),
                            (round + 1) % nodes});
        break;
      default:
        tap_sent.push_back({bridge.request(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort), -1});
        break;
    }
    return tap_sent.back().request;
  }

  std::vector<uint32_t> pattern(bool compare, int length, uint32_t compare_mask) {
    const uint32_t all = bench.session.all_nodes();
    return compare ? bench.compare_unload(all, length, 3, compare_mask) : bench.random_vectors(length);
  }

  void round(int index, int kind, bool compare, int length, uint32_t compare_mask, const std::string& set) {
    const uint32_t all = bench.session.all_nodes();
    const std::string name = set + ", round " + std::to_string(index) + " (" + kTapNames[kind] + ")";

    // All but the last word of the TAP command wait in the TAP framer
    std::vector<uint32_t> tap_words;
    if (kind != kTapNone) {
      fetch_tap_answers();
      tap_words = tap_request(kind, index).frame();
      bridge.send_words(std::vector<uint32_t>(tap_words.begin(), tap_words.end() - 1), kTapPort);
    }

    // The round's loads and captures back to back on the parallel port, which starts with every
    // earlier load shifted so that each round meets the same empty pipeline
    harness.require(bridge.settle(kParallel, 400000), name + ": parallel answers of the last round missing");
    harness.require(harness.wait_until([this] { return bench.delivered(); }, 400000),
                    name + ": the loads of the last round were not shifted");
    const size_t arrivals_before = bench.arrivals();
    const size_t pulses_before = bench.chains.capture_cycles(0).size();
    const int pulses = bench.model(0).capture_count;
    std::vector<uint64_t> load_ends;
    std::vector<uint64_t> capture_ends;
    std::vector<Packet> captures;
    uint64_t ideal = 0;  // n + 2 clocks for each packet of n words after the first load
    auto stream = [&] {
      if (!captures.empty()) return;
      for (int load = 0; load < kRoundLoads; load++) {
        if (load > 0) {
          captures.push_back(bridge.request(to_root(), TMB_OP_SCAN_CAPTURE));
          bridge.send(captures.back());
          capture_ends.push_back(bench.queued_end());
          bench.mark(capture_ends.back());
          ideal += 4 + 2;
        }
        const uint64_t first = bench.queued_end();
        const int packets = bench.load(to_nodes(all), pattern(compare, length, compare_mask), TMB_MAX_SCAN_PAYLOAD,
                                       false, compare);
        load_ends.push_back(bench.queued_end());
        bench.mark(load_ends.back());
        if (load > 0) ideal += load_ends.back() - first + 2 * static_cast<uint64_t>(packets);
      }
    };

    // The scan with the last TAP word waits in Pause-DR while the stream starts, and its Update-DR
    // comes once the met capture has entered the port
    uint64_t update = 0;
    if (kind == kTapNone) {
      stream();
    } else {
      bridge.send_words({tap_words.back()}, kTapPort, [&] {
        stream();
        const uint64_t target = capture_ends[kMetCapture];
        harness.require(harness.wait_until([&] { return bench.marked(target) != 0; }, 400000),
                        name + ": the capture never entered the port");
        harness.step(harness.random_range(0, 48));
      });
      update = harness.cycle();
      commands++;
    }
    harness.require(harness.wait_until([&] { return bench.marked(load_ends.back()) != 0; }, 400000),
                    name + ": the port did not take the last load");
    harness.require(bridge.settle(kParallel, 400000), name + ": capture answers missing");

    // Captures are answered in the order they were sent
    const auto& arrivals = bridge.arrivals(kParallel);
    size_t next = 0;
    for (size_t position = arrivals_before; position < arrivals.size(); position++) {
      if (arrivals[position].first != TMB_OP_SCAN_CAPTURE) continue;
      harness.check(next < captures.size() && arrivals[position].second == captures[next].seq(),
                    name + ": SCAN_CAPTURE seq " + std::to_string(arrivals[position].second) +
                        " answered where seq " +
                        (next < captures.size() ? std::to_string(captures[next].seq()) : std::string("none")) +
                        " was due");
      next++;
    }
    harness.check(next == captures.size(), name + ": " + std::to_string(next) + " of " +
                                               std::to_string(captures.size()) + " capture answers seen");

    // The TAP command went in while the met capture waited: after it entered the port and before
    // its answer left the port
    if (kind != kTapNone) {
      const uint64_t entered = bench.marked(capture_ends[kMetCapture]);
      const uint64_t answered = bench.answered_at(captures[kMetCapture], arrivals_before);
      const std::vector<uint64_t>& strobes = bench.chains.capture_cycles(0);
      const size_t strobe_index = pulses_before + static_cast<size_t>(kMetCapture * pulses);
      const uint64_t strobe = strobe_index < strobes.size() ? strobes[strobe_index] : 0;
      met += strobe != 0 && update < strobe;
      harness.check(entered != 0 && answered != 0 && entered < update && update < answered,
                    name + ": the TAP command's Update-DR at cycle " + std::to_string(update) +
                        " is not inside the capture's wait (in the port at cycle " + std::to_string(entered) +
                        ", answered at cycle " + std::to_string(answered) + ")");
    }

    // Port clocks the scan stream lost, from the end of the first load to the end of the last
    const int64_t window = static_cast<int64_t>(bench.marked(load_ends.back()) - bench.marked(load_ends.front()));
    const int64_t loss = window - static_cast<int64_t>(ideal);
    lost[kind].push_back(loss);
    harness.note(name + ": " + std::to_string(window) + " port clocks for " + std::to_string(ideal) +
                 " at full rate, " + std::to_string(loss) + " lost" +
                 (kind != kTapNone ? ", TAP update at cycle " + std::to_string(update) : std::string()));
  }

  // Every order the specification fixes between the TAP's answers: a root command is a fence, and
  // one node answers in its command order
  void check_tap_order() {
    const auto& arrivals = bridge.arrivals(kTapPort);
    std::vector<size_t> position;
    for (const TapSent& sent : tap_sent) {
      size_t found = arrivals.size();
      for (size_t index = 0; index < arrivals.size(); index++) {
        if (arrivals[index].first == sent.request.opcode() && arrivals[index].second == sent.request.seq()) found = index;
      }
      harness.check(found < arrivals.size(), "no TAP answer to " + sent.request.describe());
      position.push_back(found);
    }
    for (size_t first = 0; first < tap_sent.size(); first++) {
      for (size_t second = first + 1; second < tap_sent.size(); second++) {
        const bool ordered = tap_sent[first].node < 0 || tap_sent[second].node < 0 ||
                             tap_sent[first].node == tap_sent[second].node;
        if (!ordered || position[first] >= arrivals.size() || position[second] >= arrivals.size()) continue;
        harness.check(position[first] < position[second],
                      "TAP answer to " + tap_sent[second].request.describe() + " came before the answer to " +
                          tap_sent[first].request.describe());
      }
    }
  }

  void report(const std::string& build) {
    const auto mean = [](const std::vector<int64_t>& values) {
      int64_t sum = 0;
      for (int64_t value : values) sum += value;
      return values.empty() ? 0.0 : static_cast<double>(sum) / static_cast<double>(values.size());
    };
    std::string text = build + " build, port clocks the scan stream lost per round of " +
                       std::to_string(kRoundLoads - 1) + " captures:";
    for (int kind = 0; kind < kTapKinds; kind++) {
      char item[160];
      std::snprintf(item, sizeof item, " %s %.1f (%zu rounds)%s", kTapNames[kind], mean(lost[kind]), lost[kind].size(),
                    kind + 1 < kTapKinds ? "," : "");
      text += item;
    }
    text += "; more than without a TAP command:";
    for (int kind = kTapStatus; kind < kTapKinds; kind++) {
      if (lost[kind].empty() || lost[kTapNone].empty()) continue;
      char item[160];
      std::snprintf(item, sizeof item, " %s %+.1f%s", kTapNames[kind], mean(lost[kind]) - mean(lost[kTapNone]),
                    kind + 1 < kTapKinds ? "," : "");
      text += item;
    }
    text += "; " + std::to_string(met) + " of " + std::to_string(commands) +
            " TAP commands were written before the strobe of the capture they met";
    std::printf("%s\n", text.c_str());
    harness.note(text);
  }
};

}  // namespace

TMB_TEST(scan_capture_with_tap_reads, 2000000) {
  Session session(harness);
  session.boot();
  const uint32_t all = session.all_nodes();
  harness.port_in().gap = 0;
  harness.port_out().ready = 1.0;

  // Finished diagnosis runs with fails on slot 3, so that every READ_STATUS has counts to show
  session.configure(to_nodes(all), march_c_minus());
  std::vector<int> runs;
  for (int node = 0; node < session.nodes(); node++) {
    const SlotDesc& desc = session.slot(3);
    harness.ram(node, 3).inject("SA1 row=" + std::to_string(harness.random_range(0, desc.depth - 1)) + " bit=" +
                                    std::to_string(harness.random_range(0, desc.width - 1)),
                                harness.cycle());
    runs.push_back(node * 4 + 3);
  }
  session.start(to_nodes(all, 1u << 3), start_flags(true, false, false, TMB_BG_CHECKERBOARD));
  session.run(runs, 2000000);
  harness.port_out().ready = 1.0;

  ScanBench bench(session);
  TapCaptureRounds rounds(bench);
  const int length = 64;
  const int pulses = static_cast<int>(harness.random_range(1, 3));

  // MISR unload
  bench.setup(all, length, pulses);
  const std::vector<int> misr_kinds{kTapNone, kTapStatus, kTapEcho,   kTapStatus,
                                    kTapCounters, kTapStatus, kTapNone, kTapEcho};
  for (size_t index = 0; index < misr_kinds.size(); index++) {
    rounds.round(static_cast<int>(index), misr_kinds[index], false, length, 0xFF, "MISR unload");
  }
  bench.check_delivered("MISR unload behind TAP commands");
  bench.read_all();
  uint32_t signature = 0;
  for (int node = 0; node < session.nodes(); node++) signature |= bench.model(node).misr;
  harness.check(signature != 0, "every node's MISR is zero, so the unload shows nothing");

  // Compare unload with planted mismatches
  const uint32_t compare_mask = static_cast<uint32_t>(harness.random_range(1, 254));
  bench.setup(all, length, pulses, true, compare_mask);
  const std::vector<int> compare_kinds{kTapStatus, kTapNone, kTapEcho, kTapCounters};
  for (size_t index = 0; index < compare_kinds.size(); index++) {
    rounds.round(static_cast<int>(misr_kinds.size() + index), compare_kinds[index], true, length, compare_mask,
                 "compare unload");
  }
  bench.check_delivered("compare unload behind TAP commands");
  bench.read_all();
  uint32_t fails = 0;
  for (int node = 0; node < session.nodes(); node++) fails += bench.model(node).fail_count;
  harness.check(fails > 0, "no mismatch was planted under the compare mask");

  harness.require(session.bridge.settle(kTapPort, 4000000), "TAP answers missing");
  rounds.check_tap_order();
  rounds.report(session.nodes() == 16 ? "large" : "small");
  session.finish();
}
