#ifndef TMB_HARNESS_H
#define TMB_HARNESS_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "packet.h"
#include "sram_registry.h"

class VerilatedContext;
class VerilatedFstC;
class Vtmb_harness_top;

namespace tmb {

// BUILD CONSTANTS (reported by the harness top at time zero)
struct SlotInfo {
  bool two_port = false;
  int depth = 0;
  int addr_bits = 0;
  int width = 0;
  int latency = 0;
  bool register_file = false;
  int rf_bank = 0;
  bool ecc = false;
};

struct BuildInfo {
  int nodes = 0;
  int slots = 0;
  int arrays = 0;
  int chains_per_node = 0;
  int vector_words = 0;
  int budget_reset = 0;
  int rf_vregs = 0;
  int rf_elements = 0;
  uint32_t idcode = 0;
  std::vector<SlotInfo> slot;
};

// A failed require() or fail(), the watchdog, or an assertion in the design
struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct HarnessOptions {
  std::string test = "test";
  uint64_t seed = 1;
  uint64_t max_cycles = 100000;        // watchdog
  std::string log_dir = ".";
  std::string openocd_dir = "dv/openocd";
  std::string trace_file;              // FST, when the model was built with tracing
  std::vector<std::string> plusargs;   // passed to the Verilator context
  std::string coverage_file;           // written at the end, in a build with coverage
  bool ram_map = true;                 // false leaves the RAM map empty, as in the gate-level harness
};

// Parallel test port input with random gaps between words
class PortDriver {
 public:
  void send(const std::vector<uint32_t>& words) { queue_.insert(queue_.end(), words.begin(), words.end()); }
  void send(const wire::Packet& packet) { send(packet.words()); }
  void clear() { queue_.clear(); }
  bool idle() const { return queue_.empty(); }
  size_t pending() const { return queue_.size(); }
  uint64_t words_sent() const { return words_sent_; }

  double gap = 0.25;                 // chance of an idle cycle before each word
  bool garbage_when_idle = true;     // random data while valid is low

 private:
  friend class Harness;
  std::deque<uint32_t> queue_;
  bool valid_ = false;
  uint32_t data_ = 0;
  uint64_t words_sent_ = 0;
};

// Parallel test port output with random backpressure and packet checking
class ResponseMonitor {
 public:
  std::deque<wire::Packet>& packets() { return assembler_.packets(); }
  uint64_t words_received() const { return words_received_; }
  uint64_t truncated() const { return truncated_; }
  bool busy() const { return assembler_.busy(); }

  double ready = 0.75;  // chance of port_out_ready in a cycle

 private:
  friend class Harness;
  wire::PacketAssembler assembler_;
  bool ready_ = false;
  uint64_t words_received_ = 0;
  uint64_t truncated_ = 0;
};

// Per-node scan chains: shift registers clocked by the node's scan_clk
class ScanChains {
 public:
  void set_length(int node, int chain, int length);
  std::deque<bool>& chain(int node, int chain) { return chains_.at(node).at(chain); }
  uint64_t shifts(int node) const { return shifts_.at(node); }
  uint64_t captures(int node) const { return captures_.at(node); }

  // Capture with scan enable low; the default inverts every cell
  std::function<void(int node, int chain, std::deque<bool>& cells)> capture;

 private:
  friend class Harness;
  std::vector<std::vector<std::deque<bool>>> chains_;  // front is the scan_in end
  std::vector<uint64_t> shifts_;
  std::vector<uint64_t> captures_;
};

class TapDriver;

class Harness {
 public:
  explicit Harness(const HarnessOptions& options);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  const HarnessOptions& options() const { return options_; }
  const BuildInfo& build() const { return build_; }
  std::mt19937_64& random() { return random_; }
  uint64_t random_range(uint64_t low, uint64_t high);  // inclusive
  bool chance(double probability);

  // TIME
  void step(uint64_t cycles = 1);
  void advance_ps(uint64_t picoseconds);
  bool wait_until(const std::function<bool()>& condition, uint64_t max_cycles);
  uint64_t cycle() const { return cycle_; }
  uint64_t time_ps() const { return now_ps_; }
  static constexpr uint64_t kClockPeriodPs = 2353;
  void at_cycle(uint64_t cycle, std::function<void()> action);  // runs after that rising edge
  void every_cycle(std::function<void()> action);               // after every rising edge
  void before_edge(std::function<void()> action);               // just before every rising edge

  // RESETS
  void set_rst_n(bool value);
  void set_trst_n(bool value);
  void power_up(uint64_t hold_cycles = 8);       // both resets low, then released
  void core_reset(uint64_t hold_cycles = 4);     // rst_n alone
  bool wait_boot(uint64_t max_cycles = 200000);  // boot_done high
  bool rst_n() const;
  bool trst_n() const;

  // PARALLEL PORT
  PortDriver& port_in() { return port_in_; }
  ResponseMonitor& port_out() { return port_out_; }
  void send(const wire::Packet& packet) { port_in_.send(packet); }
  void drop_port_in();  // forgets queued words and lowers port_in_valid at once
  std::optional<wire::Packet> wait_response(uint64_t max_cycles);
  wire::Packet transact(const wire::Packet& request, uint64_t max_cycles = 20000);  // send, wait, match seq
  uint8_t next_seq() { return parallel_seq_++; }   // the parallel port's sequence counter
  void set_next_seq(uint8_t seq) { parallel_seq_ = seq; }

  // TAP PINS (the TapDriver and the remote_bitbang server use these)
  void set_tap(bool tck, bool tms, bool tdi);
  bool tdo() const;
  bool tdo_enable() const;
  uint64_t tck_half_ps();  // random half period of TCK, at least 10 ns
  void set_tck_base_half_ps(uint64_t picoseconds);  // replaces the test's draw; jitter adds up to 3 ns
  TapDriver& tap();

  // FUNCTIONAL PORTS (idle unless driven)
  void func_read(int array, bool enable, uint32_t addr = 0);
  void func_write(int array, bool enable, uint32_t addr = 0, const RowBits& data = {});
  RowBits func_read_data(int array) const;
  bool test_active(int array) const;
  bool func_read_corrected(int array) const;
  bool func_read_uncorrectable(int array) const;
  // The functional inputs as driven now, which the design takes at the next rising edge
  bool func_read_enabled(int array) const;
  uint32_t func_read_address(int array) const;
  bool func_write_enabled(int array) const;
  uint32_t func_write_address(int array) const;
  RowBits func_write_value(int array) const;

  // STATUS PINS
  bool boot_done() const;
  bool boot_error() const;
  bool irq_done() const;
  bool irq_fail() const;
  bool irq_ecc() const;
  bool port_in_ready() const;

  // RAMS: node, slot, and main array or spare rows
  SramModel& ram(int node, int slot, bool spare = false);
  SramInstance* find_ram(int node, int slot, bool spare = false);
  std::string ram_map() const;

  // SCAN AND FUSE
  ScanChains& scan() { return scan_; }
  std::function<void(Harness&)> fuse_model;  // called after each rising edge when set
  void fuse_flip(int word, int bit);          // flips one stored bit of the fuse macro model
  uint64_t fuse_peek(int word);               // a stored 39-bit fuse word
  void fuse_clear();                          // blanks every stored word
  void fuse_program_clocks(int clocks);       // fuse_clk periods with busy high for each later program
  bool fuse_busy();
  bool fuse_select() const;
  // Inverts the returning chain bit at offset in the second pass of chain_bits shifts, counted from
  // the next shift, and in every later pass as well with every_pass; chain_bits 0 turns it off
  void damage_chain(int chain_bits, int offset, bool every_pass);
  uint64_t chain_damage_count() const;        // bits inverted so far

  // OPENOCD: runs openocd against the remote_bitbang server; false with the reason on failure
  bool run_openocd(const std::vector<std::string>& commands, double timeout_seconds,
                   std::string& output, std::string& reason);

  // CHECKS
  bool check(bool condition, const std::string& message);  // records a failure and goes on
  void require(bool condition, const std::string& message);  // records and stops the test
  [[noreturn]] void fail(const std::string& message);
  void note(const std::string& message);
  bool failed() const { return !failures_.empty(); }
  const std::vector<std::string>& failures() const { return failures_; }
  bool check_ready_in_reset = true;   // port_in_ready low in reset and boot
  bool check_output_hold = true;      // port_out valid and data held until ready
  void finish();                      // end-of-test checks

  Vtmb_harness_top& top() { return *top_; }
  void eval();

 private:
  void advance_to(uint64_t time_ps);
  void clock_rise();
  void clock_fall();
  void sample_scan_before();
  void scan_after();
  void drive_scan_out();
  void post_edge();
  void fuse_scope();

  HarnessOptions options_;
  BuildInfo build_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtmb_harness_top> top_;
  VerilatedFstC* trace_ = nullptr;  // owned, only in builds with tracing
  std::unique_ptr<TapDriver> tap_;

  uint64_t now_ps_ = 0;
  uint64_t next_rise_ps_ = 0;
  uint64_t next_fall_ps_ = 0;
  uint64_t cycle_ = 0;
  uint64_t tck_base_half_ps_ = 10000;

  PortDriver port_in_;
  ResponseMonitor port_out_;
  uint8_t parallel_seq_ = 0;
  bool last_out_valid_ = false;
  bool last_out_ready_ = false;
  uint32_t last_out_data_ = 0;
  bool reset_seen_ = false;
  uint64_t reset_edges_ = 0;  // rising edges since rst_n went low

  ScanChains scan_;
  std::vector<uint32_t> scan_clk_before_;
  std::vector<uint32_t> scan_in_before_;
  std::vector<uint32_t> scan_enable_before_;

  std::multimap<uint64_t, std::function<void()>> scheduled_;
  std::vector<std::function<void()>> hooks_;
  std::vector<std::function<void()>> edge_hooks_;
  std::vector<std::string> failures_;
  std::map<std::string, int> repeats_;  // printed errors by text, to cut floods
  size_t assembler_errors_seen_ = 0;
  size_t ram_errors_seen_ = 0;
};

}  // namespace tmb

#endif
