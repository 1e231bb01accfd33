#include "harness.h"

#include <cstdio>
#include <sstream>
#include <type_traits>

#include "Vtmb_harness_top.h"
#include "tap_driver.h"
#include "svdpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#if VM_TRACE
#include "verilated_fst_c.h"
#endif

namespace {

tmb::BuildInfo reported_build;

// PORT BIT ACCESS
// Port types change with the build (CData to QData, or VlWide), so every access goes through these.

template <typename T>
void put_bits(T& signal, int low, int width, uint64_t value) {
  static_assert(std::is_integral<T>::value, "integral port");
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  uint64_t word = static_cast<uint64_t>(signal);
  word = (word & ~(mask << low)) | ((value & mask) << low);
  signal = static_cast<T>(word);
}

template <std::size_t N>
void put_bits(VlWide<N>& signal, int low, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int index = low + bit;
    const uint32_t one = 1u << (index % 32);
    if ((value >> bit) & 1) {
      signal[index / 32] |= one;
    } else {
      signal[index / 32] &= ~one;
    }
  }
}

template <typename T>
uint64_t get_bits(const T& signal, int low, int width) {
  static_assert(std::is_integral<T>::value, "integral port");
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return (static_cast<uint64_t>(signal) >> low) & mask;
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, int low, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int index = low + bit;
    value |= uint64_t{(signal[index / 32] >> (index % 32)) & 1u} << bit;
  }
  return value;
}

constexpr int kRowBits = 12;
constexpr int kDataBits = 144;

}  // namespace

// BUILD CONSTANTS FROM THE HARNESS TOP

extern "C" void tmb_harness_build(int nodes, int slots, int chains_per_node, int vector_words,
                                  int budget_reset, int rf_vregs, int rf_elements, int idcode) {
  reported_build.nodes = nodes;
  reported_build.slots = slots;
  reported_build.arrays = nodes * slots;
  reported_build.chains_per_node = chains_per_node;
  reported_build.vector_words = vector_words;
  reported_build.budget_reset = budget_reset;
  reported_build.rf_vregs = rf_vregs;
  reported_build.rf_elements = rf_elements;
  reported_build.idcode = static_cast<uint32_t>(idcode);
  reported_build.slot.assign(slots, tmb::SlotInfo{});
}

extern "C" void tmb_harness_slot(int slot, int two_port, int depth, int addr_bits, int width,
                                 int latency, int register_file, int rf_bank, int ecc) {
  if (slot < 0 || slot >= static_cast<int>(reported_build.slot.size())) return;
  tmb::SlotInfo& info = reported_build.slot[slot];
  info.two_port = two_port != 0;
  info.depth = depth;
  info.addr_bits = addr_bits;
  info.width = width;
  info.latency = latency;
  info.register_file = register_file != 0;
  info.rf_bank = rf_bank;
  info.ecc = ecc != 0;
}

namespace tmb {

// SCAN CHAINS

void ScanChains::set_length(int node, int chain, int length) {
  std::deque<bool>& cells = chains_.at(node).at(chain);
  cells.resize(static_cast<size_t>(length), false);
}

// SET-UP

Harness::Harness(const HarnessOptions& options) : options_(options), random_(options.seed) {
  SramRegistry::get().reset(options.seed);
  reported_build = BuildInfo{};

  context_ = std::make_unique<VerilatedContext>();
  std::vector<std::string> arguments{"tmb_harness", "+verilator+rand+reset+2",
                                     "+verilator+seed+" + std::to_string(options.seed % 2147483646 + 1)};
  arguments.insert(arguments.end(), options.plusargs.begin(), options.plusargs.end());
  std::vector<const char*> argv;
  for (const std::string& argument : arguments) argv.push_back(argument.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->fatalOnError(false);
  context_->errorLimit(1000);
  top_ = std::make_unique<Vtmb_harness_top>(context_.get(), "tmb_harness_top");

#if VM_TRACE
  if (!options.trace_file.empty()) {
    context_->traceEverOn(true);
    trace_ = new VerilatedFstC;
    top_->trace(trace_, 99);
    trace_->open(options.trace_file.c_str());
  }
#else
  if (!options.trace_file.empty()) note("this build has no tracing, --trace ignored");
#endif

  tap_ = std::make_unique<TapDriver>(*this);
  tck_base_half_ps_ = random_range(10000, 30000);
  const uint64_t phase = random_range(0, kClockPeriodPs - 1);
  next_rise_ps_ = phase + kClockPeriodPs;
  next_fall_ps_ = next_rise_ps_ + kClockPeriodPs / 2;

  // Inputs at time zero, everything idle. Both resets start high and fall at once, because an
  // asynchronous reset that is low from time zero gives no edge and would never act.
  top_->clk = 0;
  top_->rst_n = 1;
  top_->tck = 0;
  top_->trst_n = 1;
  top_->tms = 1;
  top_->tdi = 0;
  top_->port_in_valid = 0;
  top_->port_in_data = 0;
  top_->port_out_ready = 0;
  top_->fuse_data_in = 0;
  top_->fuse_busy = 0;
  eval();

  build_ = reported_build;
  if (build_.nodes == 0) fail("the harness top did not report the build constants");
  for (int array = 0; array < build_.arrays; ++array) {
    func_read(array, false);
    func_write(array, false);
  }

  std::string message;
  if (options_.ram_map && !SramRegistry::get().map_instances(message)) {
    fail("RAM instances could not be mapped to node and slot:\n" + message + ram_map());
  }

  scan_.chains_.assign(build_.nodes, std::vector<std::deque<bool>>(build_.chains_per_node));
  scan_.shifts_.assign(build_.nodes, 0);
  scan_.captures_.assign(build_.nodes, 0);
  for (auto& node : scan_.chains_) {
    for (auto& chain : node) {
      chain.resize(16);
      for (size_t cell = 0; cell < chain.size(); ++cell) chain[cell] = random_() & 1;
    }
  }
  scan_.capture = [](int, int, std::deque<bool>& cells) {
    for (size_t cell = 0; cell < cells.size(); ++cell) cells[cell] = !cells[cell];
  };
  drive_scan_out();
  eval();
  top_->rst_n = 0;
  top_->trst_n = 0;
  eval();
}

Harness::~Harness() {
#if VM_TRACE
  if (trace_) {
    trace_->close();
    delete trace_;
  }
#endif
  if (top_) top_->final();
#if VM_COVERAGE
  // Cover points in generate loops stay apart only in per-instance data
  if (top_ && !options_.coverage_file.empty()) {
    context_->coveragep()->forcePerInstance(true);
    context_->coveragep()->write(options_.coverage_file);
  }
#endif
}

uint64_t Harness::random_range(uint64_t low, uint64_t high) {
  return std::uniform_int_distribution<uint64_t>(low, high)(random_);
}

bool Harness::chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(random_) < probability;
}

TapDriver& Harness::tap() { return *tap_; }

// EVALUATION AND CLOCKS

void Harness::eval() {
  context_->time(now_ps_);
  top_->eval();
#if VM_TRACE
  if (trace_) trace_->dump(now_ps_);
#endif
  // The error limit keeps the simulation running after a failed assertion, so gotError alone would
  // only report the thousandth failure
  if (context_->gotError() || context_->errorCount() > 0) {
    context_->gotError(false);
    context_->errorCount(0);
    fail("the design reported an error (assertion or $error) at cycle " + std::to_string(cycle_));
  }
  if (context_->gotFinish()) fail("the design called $finish at cycle " + std::to_string(cycle_));
}

void Harness::advance_to(uint64_t time_ps) {
  while (std::min(next_rise_ps_, next_fall_ps_) <= time_ps) {
    if (next_rise_ps_ < next_fall_ps_) {
      now_ps_ = next_rise_ps_;
      next_rise_ps_ += kClockPeriodPs;
      clock_rise();
    } else {
      now_ps_ = next_fall_ps_;
      next_fall_ps_ += kClockPeriodPs;
      clock_fall();
    }
  }
  if (time_ps > now_ps_) now_ps_ = time_ps;
}

void Harness::advance_ps(uint64_t picoseconds) { advance_to(now_ps_ + picoseconds); }

void Harness::step(uint64_t cycles) {
  const uint64_t target = cycle_ + cycles;
  while (cycle_ < target) advance_to(next_rise_ps_);
}

bool Harness::wait_until(const std::function<bool()>& condition, uint64_t max_cycles) {
  const uint64_t limit = cycle_ + max_cycles;
  while (!condition()) {
    if (cycle_ >= limit) return false;
    step();
  }
  return true;
}

void Harness::at_cycle(uint64_t cycle, std::function<void()> action) {
  scheduled_.emplace(cycle, std::move(action));
}

void Harness::every_cycle(std::function<void()> action) { hooks_.push_back(std::move(action)); }

void Harness::before_edge(std::function<void()> action) { edge_hooks_.push_back(std::move(action)); }

void Harness::clock_rise() {
  // Values seen by the design at this edge
  const bool in_transfer = top_->port_in_valid && top_->port_in_ready;
  const bool out_valid = top_->port_out_valid;
  const bool out_ready = top_->port_out_ready;
  const uint32_t out_data = top_->port_out_data;
  const bool reset_low = !top_->rst_n;

  // Port rules
  if (reset_low) reset_seen_ = true;
  const bool in_reset = reset_low && reset_edges_ >= 1;
  const bool booting = !reset_low && !top_->boot_done;
  if (check_ready_in_reset && top_->port_in_ready && (in_reset || booting)) {
    check(false, std::string("port_in_ready high while ") + (in_reset ? "rst_n is low" : "booting"));
  }
  if (check_ready_in_reset && out_valid && in_reset) check(false, "port_out_valid high while rst_n is low");
  if (check_output_hold && !reset_seen_ && last_out_valid_ && !last_out_ready_) {
    if (!out_valid || out_data != last_out_data_) {
      check(false, "port_out valid or data changed before ready");
    }
  }
  last_out_valid_ = out_valid;
  last_out_ready_ = out_ready;
  last_out_data_ = out_data;
  reset_seen_ = reset_low;
  reset_edges_ = reset_low ? reset_edges_ + 1 : 0;

  sample_scan_before();
  for (auto& hook : edge_hooks_) hook();
  SramRegistry::get().set_cycle(cycle_ + 1);
  top_->clk = 1;
  eval();
  ++cycle_;
  scan_after();

  // Transfers of this edge
  if (in_transfer) {
    if (!port_in_.queue_.empty()) port_in_.queue_.pop_front();
    port_in_.valid_ = false;
    ++port_in_.words_sent_;
  }
  if (out_valid && out_ready) {
    ++port_out_.words_received_;
    port_out_.assembler_.push(out_data, cycle_);
  }

  // The reset is synchronized, so a word can still leave at the first edge after rst_n falls. It
  // belongs to the packet that the reset cuts.
  if (reset_low && port_out_.assembler_.abort()) ++port_out_.truncated_;

  post_edge();

  if (cycle_ > options_.max_cycles) {
    fail("watchdog: cycle budget of " + std::to_string(options_.max_cycles) + " exceeded");
  }
}

void Harness::post_edge() {
  // Scheduled actions and hooks
  while (!scheduled_.empty() && scheduled_.begin()->first <= cycle_) {
    auto action = std::move(scheduled_.begin()->second);
    scheduled_.erase(scheduled_.begin());
    action();
  }
  for (auto& hook : hooks_) hook();

  // Input port driver
  if (!port_in_.valid_) {
    if (!port_in_.queue_.empty() && !chance(port_in_.gap)) {
      port_in_.valid_ = true;
      port_in_.data_ = port_in_.queue_.front();
    } else if (port_in_.garbage_when_idle) {
      port_in_.data_ = static_cast<uint32_t>(random_());
    }
  }
  top_->port_in_valid = port_in_.valid_;
  top_->port_in_data = port_in_.data_;

  // Output backpressure
  port_out_.ready_ = chance(port_out_.ready);
  top_->port_out_ready = port_out_.ready_;

  if (fuse_model) fuse_model(*this);
  eval();

  // Errors found by the monitors and the RAM models
  const auto& assembly = port_out_.assembler_.errors();
  for (; assembler_errors_seen_ < assembly.size(); ++assembler_errors_seen_) {
    check(false, "parallel port response stream: " + assembly[assembler_errors_seen_]);
  }
  const auto& ram_errors = SramRegistry::get().errors();
  for (; ram_errors_seen_ < ram_errors.size(); ++ram_errors_seen_) {
    check(false, "RAM model: " + ram_errors[ram_errors_seen_]);
  }
}

void Harness::clock_fall() {
  sample_scan_before();
  top_->clk = 0;
  eval();
  scan_after();
}

// SCAN CHAIN MODELS

void Harness::sample_scan_before() {
  scan_clk_before_.assign(build_.nodes, 0);
  scan_in_before_.assign(build_.nodes, 0);
  scan_enable_before_.assign(build_.nodes, 0);
  for (int node = 0; node < build_.nodes; ++node) {
    scan_clk_before_[node] = static_cast<uint32_t>(get_bits(top_->scan_clk, node, 1));
    scan_enable_before_[node] = static_cast<uint32_t>(get_bits(top_->scan_enable, node, 1));
    scan_in_before_[node] = static_cast<uint32_t>(
        get_bits(top_->scan_in, node * build_.chains_per_node, build_.chains_per_node));
  }
}

void Harness::scan_after() {
  bool changed = false;
  for (int node = 0; node < build_.nodes; ++node) {
    const bool rising = !scan_clk_before_[node] && get_bits(top_->scan_clk, node, 1);
    if (!rising) continue;
    changed = true;
    if (scan_enable_before_[node]) {
      ++scan_.shifts_[node];
      for (int chain = 0; chain < build_.chains_per_node; ++chain) {
        std::deque<bool>& cells = scan_.chains_[node][chain];
        if (cells.empty()) continue;
        cells.push_front((scan_in_before_[node] >> chain) & 1);
        cells.pop_back();
      }
    } else {
      ++scan_.captures_[node];
      for (int chain = 0; chain < build_.chains_per_node; ++chain) {
        scan_.capture(node, chain, scan_.chains_[node][chain]);
      }
    }
  }
  if (changed) {
    drive_scan_out();
    eval();
  }
}

void Harness::drive_scan_out() {
  for (int node = 0; node < build_.nodes; ++node) {
    for (int chain = 0; chain < build_.chains_per_node; ++chain) {
      const std::deque<bool>& cells = scan_.chains_[node][chain];
      const bool value = cells.empty() ? false : cells.back();
      put_bits(top_->scan_out, node * build_.chains_per_node + chain, 1, value);
    }
  }
}

// RESETS

void Harness::set_rst_n(bool value) {
  if (!value && top_->rst_n) tap_->on_core_reset();
  top_->rst_n = value;
  eval();
}

void Harness::set_trst_n(bool value) {
  if (!value) tap_->on_trst();
  top_->trst_n = value;
  eval();
}

bool Harness::rst_n() const { return top_->rst_n; }
bool Harness::trst_n() const { return top_->trst_n; }

void Harness::power_up(uint64_t hold_cycles) {
  set_rst_n(false);
  set_trst_n(false);
  step(hold_cycles);
  tap_->release_trst();
  step(1);
  set_rst_n(true);
  parallel_seq_ = 0;
  tap_->set_next_seq(0);
}

void Harness::core_reset(uint64_t hold_cycles) {
  set_rst_n(false);
  step(hold_cycles);
  set_rst_n(true);
  parallel_seq_ = 0;
}

bool Harness::wait_boot(uint64_t max_cycles) {
  return wait_until([this] { return static_cast<bool>(top_->boot_done); }, max_cycles);
}

// PARALLEL PORT

void Harness::drop_port_in() {
  port_in_.queue_.clear();
  port_in_.valid_ = false;
  top_->port_in_valid = 0;
  eval();
}

std::optional<wire::Packet> Harness::wait_response(uint64_t max_cycles) {
  auto& packets = port_out_.packets();
  if (!wait_until([&packets] { return !packets.empty(); }, max_cycles)) return std::nullopt;
  wire::Packet packet = packets.front();
  packets.pop_front();
  return packet;
}

wire::Packet Harness::transact(const wire::Packet& request, uint64_t max_cycles) {
  send(request);
  std::optional<wire::Packet> response = wait_response(max_cycles);
  require(response.has_value(), "no response to " + request.describe() + " within " +
                                    std::to_string(max_cycles) + " cycles");
  require(response->seq() == request.seq() &&
              response->opcode() == (request.opcode() | wire::kResponseBit),
          "response " + response->describe() + " does not answer " + request.describe());
  return *response;
}

// TAP PINS

void Harness::set_tap(bool tck, bool tms, bool tdi) {
  top_->tck = tck;
  top_->tms = tms;
  top_->tdi = tdi;
  eval();
}

bool Harness::tdo() const { return top_->tdo; }
bool Harness::tdo_enable() const { return top_->tdo_enable; }

uint64_t Harness::tck_half_ps() { return tck_base_half_ps_ + random_range(0, 3000); }

void Harness::set_tck_base_half_ps(uint64_t picoseconds) {
  require(picoseconds >= 10000, "a TCK half period below 10 ns exceeds 50 MHz");
  tck_base_half_ps_ = picoseconds;
}

// FUNCTIONAL PORTS

void Harness::func_read(int array, bool enable, uint32_t addr) {
  put_bits(top_->func_read, array, 1, enable);
  put_bits(top_->func_read_addr, array * kRowBits, kRowBits, addr);
  eval();
}

void Harness::func_write(int array, bool enable, uint32_t addr, const RowBits& data) {
  put_bits(top_->func_write, array, 1, enable);
  put_bits(top_->func_write_addr, array * kRowBits, kRowBits, addr);
  for (int low = 0; low < kDataBits; low += 64) {
    const int width = std::min(64, kDataBits - low);
    put_bits(top_->func_write_data, array * kDataBits + low, width, data[low / 64]);
  }
  eval();
}

RowBits Harness::func_read_data(int array) const {
  RowBits data{};
  for (int low = 0; low < kDataBits; low += 64) {
    const int width = std::min(64, kDataBits - low);
    data[low / 64] = get_bits(top_->func_read_data, array * kDataBits + low, width);
  }
  return data;
}

bool Harness::test_active(int array) const { return get_bits(top_->test_active, array, 1); }

bool Harness::func_read_corrected(int array) const { return get_bits(top_->func_read_corrected, array, 1); }

bool Harness::func_read_uncorrectable(int array) const {
  return get_bits(top_->func_read_uncorrectable, array, 1);
}

bool Harness::func_read_enabled(int array) const { return get_bits(top_->func_read, array, 1); }

uint32_t Harness::func_read_address(int array) const {
  return static_cast<uint32_t>(get_bits(top_->func_read_addr, array * kRowBits, kRowBits));
}

bool Harness::func_write_enabled(int array) const { return get_bits(top_->func_write, array, 1); }

uint32_t Harness::func_write_address(int array) const {
  return static_cast<uint32_t>(get_bits(top_->func_write_addr, array * kRowBits, kRowBits));
}

RowBits Harness::func_write_value(int array) const {
  RowBits data{};
  for (int low = 0; low < kDataBits; low += 64) {
    const int width = std::min(64, kDataBits - low);
    data[low / 64] = get_bits(top_->func_write_data, array * kDataBits + low, width);
  }
  return data;
}

// FUSE MACRO MODEL
extern "C" void tmb_fuse_flip(int word, int bit_index);
extern "C" long long tmb_fuse_peek(int word);
extern "C" void tmb_fuse_clear();
extern "C" void tmb_fuse_program_clocks(int clocks);
extern "C" int tmb_fuse_busy();

// REPAIR CHAIN DAMAGE
namespace {

struct ChainDamage {
  int chain_bits = 0;
  int offset = 0;
  bool every_pass = false;
  int64_t base = -1;
  uint64_t count = 0;
};

ChainDamage chain_damage;

}  // namespace

extern "C" int tmb_chain_damage_due(int shift) {
  ChainDamage& damage = chain_damage;
  if (damage.chain_bits <= 0) return 0;
  if (damage.base < 0) damage.base = shift;
  const int64_t position = shift - damage.base;
  if (position < damage.chain_bits || position % damage.chain_bits != damage.offset) return 0;
  if (!damage.every_pass && position >= 2 * damage.chain_bits) return 0;
  damage.count++;
  return 1;
}

void Harness::damage_chain(int chain_bits, int offset, bool every_pass) {
  require(chain_bits == 0 || (offset >= 0 && offset < chain_bits), "chain damage offset out of range");
  chain_damage.chain_bits = chain_bits;
  chain_damage.offset = offset;
  chain_damage.every_pass = every_pass;
  chain_damage.base = -1;
}

uint64_t Harness::chain_damage_count() const { return chain_damage.count; }

// Scope names start with the model's own name, here the same as the top module's
void Harness::fuse_scope() {
  Verilated::threadContextp(context_.get());
  const std::string name = std::string(top_->name()) + ".tmb_harness_top";
  const svScope scope = svGetScopeFromName(name.c_str());
  require(scope != nullptr, "the harness top's scope for the fuse hooks is missing");
  svSetScope(scope);
}

void Harness::fuse_flip(int word, int bit) {
  require(word >= 0 && word < 64 && bit >= 0 && bit < 39, "fuse bit out of range");
  fuse_scope();
  tmb_fuse_flip(word, bit);
}

uint64_t Harness::fuse_peek(int word) {
  require(word >= 0 && word < 64, "fuse word out of range");
  fuse_scope();
  return static_cast<uint64_t>(tmb_fuse_peek(word)) & ((uint64_t{1} << 39) - 1);
}

void Harness::fuse_clear() {
  fuse_scope();
  tmb_fuse_clear();
}

void Harness::fuse_program_clocks(int clocks) {
  require(clocks >= 1, "a fuse program needs at least one busy period");
  fuse_scope();
  tmb_fuse_program_clocks(clocks);
}

bool Harness::fuse_busy() {
  fuse_scope();
  return tmb_fuse_busy() != 0;
}

bool Harness::fuse_select() const { return top_->fuse_select; }

// STATUS PINS

bool Harness::boot_done() const { return top_->boot_done; }
bool Harness::boot_error() const { return top_->boot_error; }
bool Harness::irq_done() const { return top_->irq_done; }
bool Harness::irq_fail() const { return top_->irq_fail; }
bool Harness::irq_ecc() const { return top_->irq_ecc; }
bool Harness::port_in_ready() const { return top_->port_in_ready; }

// RAMS

SramInstance* Harness::find_ram(int node, int slot, bool spare) {
  return options_.ram_map ? SramRegistry::get().find(node, slot, spare) : nullptr;
}

SramModel& Harness::ram(int node, int slot, bool spare) {
  SramInstance* instance = find_ram(node, slot, spare);
  if (!instance) {
    fail("no " + std::string(spare ? "spare-row" : "main") + " RAM for node " +
         std::to_string(node) + " slot " + std::to_string(slot) + "\n" + ram_map());
  }
  return *instance->model;
}

std::string Harness::ram_map() const {
  if (!options_.ram_map) return "the RAM map is left empty\n";
  std::ostringstream text;
  const auto& instances = SramRegistry::get().instances();
  text << instances.size() << " RAM instances\n";
  for (const auto& instance : instances) {
    text << "  node " << instance->node << " slot " << instance->slot
         << (instance->spare ? " spare " : " main  ") << instance->depth << " x "
         << instance->width << (instance->two_port ? " 1R1W " : " 1P   ") << instance->path
         << "\n";
  }
  return text.str();
}

// CHECKS

bool Harness::check(bool condition, const std::string& message) {
  if (condition) return true;
  const int count = ++repeats_[message];
  if (count <= 3) {
    failures_.push_back(message);
    std::printf("  [cycle %llu] error: %s%s\n", static_cast<unsigned long long>(cycle_),
                message.c_str(), count == 3 ? " (further repeats not shown)" : "");
    std::fflush(stdout);
  }
  return false;
}

void Harness::require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

void Harness::fail(const std::string& message) {
  check(false, message);
  throw TestFailure(message);
}

void Harness::note(const std::string& message) {
  std::printf("  [cycle %llu] %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
  std::fflush(stdout);
}

void Harness::finish() {
  for (const std::string& error : tap_->errors()) check(false, "TAP response stream: " + error);
  check(tap_->packets().empty(),
        std::to_string(tap_->packets().size()) + " unexpected TAP response(s), first " +
            (tap_->packets().empty() ? std::string() : tap_->packets().front().describe()));
  check(port_out_.packets().empty(),
        std::to_string(port_out_.packets().size()) + " unexpected parallel port response(s), first " +
            (port_out_.packets().empty() ? std::string() : port_out_.packets().front().describe()));
}

}  // namespace tmb
