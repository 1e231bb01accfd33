#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtmb_framer_bench.h"
#include "framer_model.h"

using namespace framer;

namespace {

constexpr int FLIT_BITS = 39;
constexpr int COUNTER_BITS = 16;
constexpr int PORT_COUNTER_BITS = COUNTER_BITS * COUNTER_COUNT;
constexpr int IDLE_CONFIG_BITS = 22;
constexpr int LOCK_LIMIT = 2 * MAX_PACKET_WORDS;
constexpr uint64_t STALL_WATCHDOG = 50000;  // cycles without progress

// BIT ACCESS
uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    value |= uint64_t((words[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1u) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

// RANDOM
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint32_t below(uint32_t limit) { return limit ? uint32_t(engine_() % limit) : 0; }
  int range(int low, int high) { return low + int(below(uint32_t(high - low + 1))); }
  bool chance(double probability) {
    return double(engine_() >> 11) * (1.0 / 9007199254740992.0) < probability;
  }
  uint32_t word() { return uint32_t(engine_()); }

 private:
  std::mt19937_64 engine_;
};

struct Flit {
  bool first;
  bool last;
  int port;
  int epoch;
  int verdict;
  uint32_t data;
};

Flit decode_flit(uint64_t bits) {
  return {bool((bits >> 38) & 1), bool((bits >> 37) & 1), int((bits >> 36) & 1),
          int((bits >> 34) & 3),  int((bits >> 32) & 3),  uint32_t(bits)};
}

struct Action {
  enum Kind { WORD, PORT_RESET, IDLE, WAIT_OUTPUT } kind = WORD;
  uint32_t data = 0;
  int gap = 0;           // cycles with valid low before the word
  int ready_cycles = 0;  // ready cycles to wait with valid low
  bool valid_in_reset = false;
  Tag tag;
};

struct IdleConfig {
  uint32_t limit = 1024;
  bool command_enable = false;
  bool scan_enable = true;
};

struct Episode {
  uint64_t corrupt_end = 0;  // stream index of the corrupted item's last word
  int kind = 0;
  bool model_locked = false;
  bool locked = false;
  uint64_t latency = 0;      // to the sync word of the first good packet taken
  uint64_t latency_end = 0;  // to that packet's CRC word
};

enum Corruption { FLIP, TRUNCATE, GARBAGE, SYNC_IN_PAYLOAD, RESET_MID, IDLE_MID, CORRUPTION_KINDS };
const char* const CORRUPTION_NAMES[CORRUPTION_KINDS] = {
    "bit flips", "truncation", "garbage", "sync in payload", "port reset", "idle limit"};

// PORT AGENT
class Agent {
 public:
  Agent(Port port, uint64_t seed) : port_(port), model(port), random(seed) {}

  Port port_;
  Model model;
  Random random;
  std::deque<Action> queue;
  IdleConfig idle;

  // Sink and egress behaviour
  double out_stall = 0.0;
  double error_stall = 0.0;
  double long_stall = 0.0;
  int long_stall_max = 300;
  int grant_delay_max = 0;
  int gap_max = 0;
  double gap_chance = 0.0;

  // Driver state
  int gap_left = -1;
  int idle_run = 0;
  bool driving_valid = false;
  bool driving_reset = false;
  int stall_left = 0;
  int grant_countdown = -1;
  bool grant_now = false;

  // Observed
  std::vector<ExpError> seen_errors;
  std::vector<std::vector<Flit>> seen_packets;
  std::vector<Flit> open_packet;
  bool error_first_seen = false;
  uint32_t error_route = 0;
  uint64_t accepted_words = 0;
  uint64_t last_progress = 0;
  std::vector<uint64_t> accept_cycles;
  std::vector<std::string> failures;

  // Stream bookkeeping
  int64_t next_item = 0;
  uint64_t next_index = 0;
  size_t decisions_seen = 0;

  // Frame lock
  std::vector<Episode> episodes;
  std::map<int64_t, size_t> item_episode;
  std::map<int64_t, bool> item_good;
  std::map<int64_t, size_t> item_length;

  void fail(uint64_t cycle, const std::string& text) {
    if (failures.size() < 20) {
      char prefix[64];
      std::snprintf(prefix, sizeof prefix, "[%s cycle %" PRIu64 "] ",
                    port_ == PARALLEL ? "parallel" : "tap", cycle);
      failures.push_back(prefix + text);
    }
  }

  int64_t push_item(const std::vector<uint32_t>& words, bool good = false) {
    int64_t item = next_item++;
    item_good[item] = good;
    if (good) item_length[item] = words.size();
    for (size_t offset = 0; offset < words.size(); ++offset) {
      Action action;
      action.kind = Action::WORD;
      action.data = words[offset];
      action.gap = (gap_max > 0 && random.chance(gap_chance)) ? random.range(1, gap_max) : 0;
      action.tag = {item, int(offset), next_index++};
      queue.push_back(action);
    }
    return item;
  }

  void push_port_reset(bool valid_in_reset = false, int gap = 0) {
    Action action;
    action.kind = Action::PORT_RESET;
    action.valid_in_reset = valid_in_reset;
    action.gap = gap;
    queue.push_back(action);
  }

  // Holds the input until every packet expected so far has left the framer
  void push_wait_output() {
    Action action;
    action.kind = Action::WAIT_OUTPUT;
    queue.push_back(action);
  }

  void push_idle(int ready_cycles) {
    Action action;
    action.kind = Action::IDLE;
    action.ready_cycles = ready_cycles;
    queue.push_back(action);
  }

  void clear_driver() {
    queue.clear();
    gap_left = -1;
    idle_run = 0;
    stall_left = 0;
    grant_countdown = -1;
    grant_now = false;
    open_packet.clear();
    error_first_seen = false;
  }

  bool idle_enabled() const { return model.scan_phase() ? idle.scan_enable : idle.command_enable; }
};

// BENCH
// Verilator keeps the points of each instance and generate block apart only when the main asks
bool coverage_per_instance = false;

class Bench {
 public:
  Bench(uint64_t seed, const std::string& coverage_file)
      : context_(make_context(seed)),
        top_(new Vtmb_framer_bench(context_.get())),
        coverage_file_(coverage_file) {
    agents_.emplace_back(new Agent(PARALLEL, seed * 7 + 1));
    agents_.emplace_back(new Agent(TAP, seed * 7 + 2));
    top_->clk = 0;
    top_->rst = 1;
    top_->eval();
  }

  ~Bench() {
    top_->final();
#if VM_COVERAGE
    if (!coverage_file_.empty()) {
      if (coverage_per_instance) context_->coveragep()->forcePerInstance(true);
      context_->coveragep()->write(coverage_file_.c_str());
    }
#endif
  }

  // Registers start from random values, so nothing may rely on an initial state
  static VerilatedContext* make_context(uint64_t seed) {
    VerilatedContext* context = new VerilatedContext;
    context->fatalOnError(false);
    context->randReset(2);
    context->randSeed(int(seed & 0x7FFFFFFF));
    return context;
  }

  Agent& agent(int port) { return *agents_[port]; }
  uint64_t cycle() const { return cycle_; }

  void core_reset(int cycles = 3) {
    for (int count = 0; count < cycles; ++count) step(true);
    for (auto& agent : agents_) {
      agent->model.reset();
      agent->clear_driver();
    }
    reset_done_cycle_ = cycle_;
  }

  // One clock; rst is driven for the whole cycle when asked
  void step(bool core_reset = false) {
    top_->rst = core_reset;
    uint8_t port_reset = 0;
    uint8_t in_valid = 0;
    uint64_t in_data = 0;
    uint64_t idle_bits = 0;
    uint8_t out_ready = 0;
    uint8_t error_ready = 0;
    uint8_t grant = 0;

    // Drive
    for (int port = 0; port < 2; ++port) {
      Agent& agent = *agents_[port];
      agent.driving_valid = false;
      agent.driving_reset = false;
      if (!agent.queue.empty()) {
        Action& action = agent.queue.front();
        if (action.kind == Action::WORD) {
          if (agent.gap_left < 0) agent.gap_left = action.gap;
          if (agent.gap_left == 0) {
            agent.driving_valid = true;
            in_data |= uint64_t(action.data) << (32 * port);
          }
        } else if (action.kind == Action::PORT_RESET) {
          if (agent.gap_left < 0) agent.gap_left = action.gap;
          agent.driving_reset = !core_reset && agent.gap_left == 0;
          if (agent.driving_reset && action.valid_in_reset && agent.queue.size() > 1 &&
              agent.queue[1].kind == Action::WORD) {
            agent.driving_valid = true;
            in_data |= uint64_t(agent.queue[1].data) << (32 * port);
          }
        }
      }
      if (agent.driving_valid) in_valid |= 1 << port;
      if (agent.driving_reset) port_reset |= 1 << port;

      uint64_t config = (uint64_t(agent.idle.limit & 0xFFFFF) << 2) |
                        (uint64_t(agent.idle.command_enable) << 1) |
                        uint64_t(agent.idle.scan_enable);
      idle_bits |= config << (IDLE_CONFIG_BITS * port);

      if (agent.stall_left > 0) {
        --agent.stall_left;
      } else if (agent.random.chance(agent.long_stall)) {
        agent.stall_left = agent.random.range(1, agent.long_stall_max);
      } else if (!agent.random.chance(agent.out_stall)) {
        out_ready |= 1 << port;
      }
      if (!agent.random.chance(agent.error_stall)) error_ready |= 1 << port;

      agent.grant_now = false;
      // The egress grants nothing while the port is in reset
      bool request = (top_->request >> port) & 1;
      if (request && !core_reset && !agent.driving_reset) {
        if (agent.grant_countdown < 0) {
          agent.grant_countdown = agent.random.range(0, agent.grant_delay_max);
        }
        if (agent.grant_countdown == 0) {
          agent.grant_now = true;
          agent.grant_countdown = -1;
          grant |= 1 << port;
        } else {
          --agent.grant_countdown;
        }
      } else {
        agent.grant_countdown = -1;
      }
    }

    top_->port_reset = port_reset;
    top_->in_valid = in_valid;
    top_->in_data = in_data;
    top_->idle_config = idle_bits;
    top_->out_ready = out_ready;
    top_->error_ready = error_ready;
    top_->grant = grant;
    top_->clk = 0;
    top_->eval();

    // Sample
    for (int port = 0; port < 2 && !core_reset; ++port) sample(port);
    if (core_reset) {
      for (int port = 0; port < 2; ++port) {
        if ((top_->in_ready >> port) & 1)
          agents_[port]->fail(cycle_, "input ready during core reset");
      }
    }

    top_->clk = 1;
    top_->eval();
    ++cycle_;
    if (context_->gotError() && !assertion_seen_) {
      assertion_seen_ = true;
      agents_[0]->fail(cycle_, "assertion failed in the design (see the message above)");
    }
  }

  // Run until every queue is empty and everything expected has been seen
  bool drain(uint64_t limit = 200000) {
    uint64_t start = cycle_;
    int quiet = 0;
    while (quiet < 8) {
      step();
      bool busy = false;
      for (int port = 0; port < 2; ++port) {
        Agent& agent = *agents_[port];
        drop_empty_releases(agent);
        busy |= !agent.queue.empty() || !agent.model.flits.empty() || !agent.model.errors.empty() ||
                !agent.model.reserves.empty() || !agent.model.releases.empty();
        busy |= ((top_->out_valid >> port) & 1) || ((top_->error_valid >> port) & 1) ||
                ((top_->request >> port) & 1) || ((top_->release_valid >> port) & 1);
      }
      quiet = busy ? 0 : quiet + 1;
      if (cycle_ - start > limit) {
        for (auto& agent : agents_) agent->fail(cycle_, "watchdog: drain did not finish");
        return false;
      }
      for (auto& agent : agents_) {
        if (!agent->queue.empty() && cycle_ - agent->last_progress > STALL_WATCHDOG) {
          agent->fail(cycle_, "watchdog: no input progress");
          return false;
        }
      }
    }
    compare_counters();
    return true;
  }

  void compare_counters() {
    for (int port = 0; port < 2; ++port) {
      Agent& agent = *agents_[port];
      for (int counter = 0; counter < COUNTER_COUNT; ++counter) {
        uint32_t seen = dut_counter(port, counter);
        if (seen != agent.model.counters[counter]) {
          agent.fail(cycle_, std::string("counter ") + COUNTER_NAMES[counter] + " is " +
                                 std::to_string(seen) + ", model " +
                                 std::to_string(agent.model.counters[counter]));
        }
      }
    }
  }

  uint32_t dut_counter(int port, int counter) {
    int lsb = PORT_COUNTER_BITS * port + COUNTER_BITS * (COUNTER_COUNT - 1 - counter);
    return uint32_t(get_bits(top_->counters.data(), lsb, COUNTER_BITS));
  }

  bool in_ready(int port) const { return (top_->in_ready >> port) & 1; }
  uint64_t reset_done_cycle() const { return reset_done_cycle_; }

  std::function<void(Agent&, const Tag&)> on_accepted;

 private:
  void drop_empty_releases(Agent& agent) {
    while (!agent.model.releases.empty()) {
      const ExpRelease& front = agent.model.releases.front();
      if (front.kind == RELEASE_EXCESS && front.reservation &&
          front.reservation->words == ERROR_WORDS) {
        agent.model.releases.pop_front();
      } else {
        break;
      }
    }
  }

  // A port reset flushes what has not started to leave: packets, error responses and reservations
  void apply_port_reset(Agent& agent) {
    std::deque<ExpFlit>& flits = agent.model.flits;
    if (agent.open_packet.empty()) {
      flits.clear();
    } else {
      size_t keep = 0;
      while (keep < flits.size() && !flits[keep].last) ++keep;
      if (keep < flits.size()) ++keep;
      flits.erase(flits.begin() + long(keep), flits.end());
    }
    // A response whose route word has gone is finished
    std::deque<ExpError>& errors = agent.model.errors;
    errors.erase(errors.begin() + (agent.error_first_seen && !errors.empty() ? 1 : 0),
                 errors.end());
    agent.model.reserves.clear();
    agent.model.releases.clear();
  }

  void sample(int port) {
    Agent& agent = *agents_[port];
    bool ready = (top_->in_ready >> port) & 1;
    bool port_reset_now = false;

    // Input side
    if (!agent.queue.empty()) {
      Action& action = agent.queue.front();
      if (action.kind == Action::WORD) {
        if (agent.driving_valid && ready) {
          agent.model.word(action.data, action.tag);
          ++agent.accepted_words;
          agent.accept_cycles.push_back(cycle_);
          agent.last_progress = cycle_;
          agent.idle_run = 0;
          agent.gap_left = -1;
          agent.queue.pop_front();
        } else if (!agent.driving_valid && agent.gap_left > 0) {
          --agent.gap_left;
        }
      } else if (action.kind == Action::PORT_RESET) {
        if (agent.driving_reset) {
          if (ready) agent.fail(cycle_, "input ready during port reset");
          agent.model.port_reset();
          port_reset_now = true;
          agent.idle_run = 0;
          agent.last_progress = cycle_;
          agent.gap_left = -1;
          agent.queue.pop_front();
        } else if (agent.gap_left > 0) {
          --agent.gap_left;
        }
      } else if (action.kind == Action::IDLE) {
        if (ready && --action.ready_cycles <= 0) {
          agent.queue.pop_front();
          agent.last_progress = cycle_;
        }
      } else if (action.kind == Action::WAIT_OUTPUT) {
        if (agent.model.flits.empty() && !((top_->out_valid >> port) & 1)) {
          agent.queue.pop_front();
          agent.last_progress = cycle_;
        }
      }
    }
    if (agent.queue.empty()) agent.last_progress = cycle_;

    // Idle limit
    if (!agent.driving_valid && !agent.driving_reset && ready && agent.model.in_packet()) {
      ++agent.idle_run;
      if (agent.idle_enabled() && uint64_t(agent.idle_run) > agent.idle.limit) {
        agent.model.timeout();
        agent.idle_run = 0;
      }
    } else if (!agent.model.in_packet()) {
      agent.idle_run = 0;
    }

    // Decisions drive the generator
    while (agent.decisions_seen < agent.model.decisions.size()) {
      const Decision& decision = agent.model.decisions[agent.decisions_seen++];
      if (decision.accepted && decision.sync.offset == 0) {
        auto found = agent.item_episode.find(decision.sync.item);
        if (found != agent.item_episode.end()) agent.episodes[found->second].model_locked = true;
      }
    }

    // Packet output
    bool out_valid = (top_->out_valid >> port) & 1;
    bool out_ready = (top_->out_ready >> port) & 1;
    if (out_valid && out_ready) {
      Flit flit = decode_flit(get_bits(top_->out_flit.data(), FLIT_BITS * port, FLIT_BITS));
      if (agent.model.flits.empty()) {
        char text[128];
        std::snprintf(text, sizeof text, "unexpected packet flit %08x first %d last %d", flit.data,
                      flit.first, flit.last);
        agent.fail(cycle_, text);
      } else {
        ExpFlit expected = agent.model.flits.front();
        agent.model.flits.pop_front();
        if (flit.first != expected.first || flit.last != expected.last ||
            flit.verdict != expected.verdict || flit.data != expected.data || flit.port != port ||
            flit.epoch != 0) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "packet flit %08x first %d last %d verdict %d port %d, expected %08x "
                        "first %d last %d verdict %d",
                        flit.data, flit.first, flit.last, flit.verdict, flit.port, expected.data,
                        expected.first, expected.last, expected.verdict);
          agent.fail(cycle_, text);
        }
        agent.open_packet.push_back(flit);
        if (flit.last) {
          agent.seen_packets.push_back(agent.open_packet);
          agent.open_packet.clear();
          if (flit.verdict == V_PASS || flit.verdict == V_NONE) {
            if (on_accepted) on_accepted(agent, expected.sync);
          }
        }
      }
    }

    // Error responses
    bool error_valid = (top_->error_valid >> port) & 1;
    bool error_ready = (top_->error_ready >> port) & 1;
    if (error_valid && error_ready) {
      Flit flit = decode_flit(get_bits(top_->error_flit.data(), FLIT_BITS * port, FLIT_BITS));
      if (flit.port != port || flit.epoch != 0 || flit.verdict != V_NONE) {
        agent.fail(cycle_, "error flit tags wrong");
      }
      if (!agent.error_first_seen) {
        if (!flit.first || flit.last)
          agent.fail(cycle_, "error response does not start with route");
        agent.error_route = flit.data;
        agent.error_first_seen = true;
      } else {
        agent.error_first_seen = false;
        if (flit.first || !flit.last)
          agent.fail(cycle_, "error response does not end with command");
        uint8_t opcode = flit.data >> 24;
        uint8_t seq = (flit.data >> 7) & 0xFF;
        int status = flit.data & 0xF;
        agent.seen_errors.push_back({uint8_t(opcode & 0x7F), seq, status});
        if (agent.error_route != make_route(false, DEST_ROOT, 0, 0)) {
          agent.fail(cycle_, "error response route word wrong");
        }
        if (agent.model.errors.empty()) {
          agent.fail(cycle_, "unexpected error response status " + std::to_string(status));
        } else {
          ExpError expected = agent.model.errors.front();
          agent.model.errors.pop_front();
          uint32_t want = make_command(expected.opcode | RESPONSE_BIT, 0, expected.seq, 0,
                                       uint32_t(expected.status));
          if (flit.data != want) {
            char text[128];
            std::snprintf(text, sizeof text, "error response %08x, expected %08x", flit.data, want);
            agent.fail(cycle_, text);
          }
        }
      }
    }

    // Reservations
    bool request = (top_->request >> port) & 1;
    if (agent.grant_now && request) {
      int words = int((top_->words >> (7 * port)) & 0x7F);
      if (agent.model.reserves.empty()) {
        agent.fail(cycle_, "unexpected reservation of " + std::to_string(words));
      } else {
        ExpReserve expected = agent.model.reserves.front();
        agent.model.reserves.pop_front();
        bool good = expected.exact ? words == expected.need
                                   : (words >= expected.need && words <= 64 + ERROR_WORDS);
        if (!good) {
          agent.fail(cycle_, "reservation of " + std::to_string(words) + ", needed " +
                                 std::to_string(expected.need));
        }
        expected.reservation->words = words;
      }
    }

    // Releases
    if ((top_->release_valid >> port) & 1) {
      int words = int((top_->release_words >> (7 * port)) & 0x7F);
      drop_empty_releases(agent);
      if (agent.model.releases.empty()) {
        agent.fail(cycle_, "unexpected release of " + std::to_string(words));
      } else {
        ExpRelease expected = agent.model.releases.front();
        agent.model.releases.pop_front();
        int granted = expected.reservation ? expected.reservation->words : -1;
        int want = expected.kind == RELEASE_EXCESS ? granted - ERROR_WORDS : ERROR_WORDS;
        if (granted < 0 || words != want) {
          agent.fail(cycle_,
                     "release of " + std::to_string(words) + ", expected " + std::to_string(want));
        }
      }
    }

    if (port_reset_now) apply_port_reset(agent);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtmb_framer_bench> top_;
  std::vector<std::unique_ptr<Agent>> agents_;
  uint64_t cycle_ = 0;
  uint64_t reset_done_cycle_ = 0;
  bool assertion_seen_ = false;
  std::string coverage_file_;
};

// PACKET BUILDING
std::vector<uint32_t> frame(uint32_t route, uint32_t command,
                            const std::vector<uint32_t>& payload) {
  std::vector<uint32_t> body = {route, command};
  body.insert(body.end(), payload.begin(), payload.end());
  std::vector<uint32_t> words = {SYNC};
  words.insert(words.end(), body.begin(), body.end());
  words.push_back(packet_crc(body));
  return words;
}

std::vector<uint32_t> random_payload(Random& random, int length) {
  std::vector<uint32_t> payload(length);
  for (uint32_t& word : payload) {
    word = random.word();
    if (word == SYNC) word ^= 1;
  }
  return payload;
}

uint32_t valid_route(Random& random, const Opcode& entry) {
  if (entry.root) return make_route(false, DEST_ROOT, 0, 0);
  uint32_t slots = 0;
  if (entry.slots == SLOTS_ANY) slots = random.range(1, 15);
  if (entry.slots == SLOTS_ONE) slots = 1u << random.below(4);
  if (entry.multicast && random.chance(0.3)) {
    uint32_t mask = 0;
    while (mask == 0) mask = random.word() & ((1u << NODES) - 1);
    return make_route(true, 0, mask, slots);
  }
  return make_route(false, random.below(NODES), 0, slots);
}

int scan_length(Random& random) {
  if (random.chance(0.4)) return MAX_SCAN_PAYLOAD;
  return VECTOR_WORDS * random.range(1, MAX_SCAN_PAYLOAD / VECTOR_WORDS);
}

std::vector<uint32_t> good_packet(Random& random, Port port, uint8_t seq, double scan_fraction) {
  const auto& table = opcode_table();
  const Opcode* entry = nullptr;
  if (port == PARALLEL && random.chance(scan_fraction)) {
    entry = find_opcode(OP_SCAN_DATA);
  } else {
    do {
      entry = &table[random.below(uint32_t(table.size()))];
    } while (entry->code == OP_SCAN_DATA);
  }
  int length =
      entry->code == OP_SCAN_DATA ? scan_length(random) : random.range(0, entry->max_payload);
  return frame(valid_route(random, *entry), make_command(entry->code, length, seq),
               random_payload(random, length));
}

// TEST REGISTRY
struct TestCase {
  const char* name;
  std::function<void(Bench&, std::vector<std::string>&)> run;
};

void expect(std::vector<std::string>& notes, bool condition, const std::string& text) {
  if (!condition) notes.push_back(text);
}

std::string status_list(const std::vector<ExpError>& errors) {
  std::string text;
  for (const ExpError& error : errors) text += std::to_string(error.status) + " ";
  return text;
}

void expect_statuses(std::vector<std::string>& notes, Agent& agent, const std::vector<int>& want,
                     const std::string& what) {
  std::vector<int> seen;
  for (const ExpError& error : agent.seen_errors) seen.push_back(error.status);
  if (seen != want) notes.push_back(what + ": statuses seen " + status_list(agent.seen_errors));
}

void expect_counter(std::vector<std::string>& notes, Bench& bench, int port, Counter counter,
                    uint32_t value) {
  uint32_t seen = bench.dut_counter(port, counter);
  if (seen != value) {
    notes.push_back(std::string("counter ") + COUNTER_NAMES[counter] + " is " +
                    std::to_string(seen) + ", expected " + std::to_string(value));
  }
}

void stress_sinks(Agent& agent) {
  agent.out_stall = 0.3;
  agent.error_stall = 0.3;
  agent.long_stall = 0.002;
  agent.grant_delay_max = 12;
}

uint32_t node_route(uint32_t dest = 0) { return make_route(false, dest, 0, 0); }
uint32_t root_route() { return make_route(false, DEST_ROOT, 0, 0); }

// DIRECTED TESTS
void test_good_commands(Bench& bench, std::vector<std::string>& notes) {
  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    stress_sinks(agent);
    uint8_t seq = 0;
    int expected_accepts = 0;
    for (const Opcode& entry : opcode_table()) {
      if (entry.code == OP_SCAN_DATA && port == TAP) continue;
      for (int length : {0, entry.max_payload}) {
        if (entry.code == OP_SCAN_DATA && length == 0) continue;
        agent.push_item(frame(valid_route(agent.random, entry),
                              make_command(entry.code, length, seq),
                              random_payload(agent.random, length)));
        ++seq;
        ++expected_accepts;
      }
    }
    bench.drain();
    expect_counter(notes, bench, port, C_ACCEPTED, expected_accepts);
    expect(notes, agent.seen_errors.empty(), "good commands produced error responses");
    expect(notes, int(agent.seen_packets.size()) == expected_accepts,
           "not every packet was forwarded");
  }
}

void test_scan_pass(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(PARALLEL);
  stress_sinks(agent);
  uint8_t seq = 0;
  for (int length : {VECTOR_WORDS, 2 * VECTOR_WORDS, 128, MAX_SCAN_PAYLOAD}) {
    agent.push_item(frame(make_route(true, 0, (1u << NODES) - 1, 0),
                          make_command(OP_SCAN_DATA, length, seq++),
                          random_payload(agent.random, length)));
  }
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 4);
  expect(notes, agent.seen_packets.size() == 4, "scan packets not all forwarded");
  for (const auto& packet : agent.seen_packets) {
    expect(notes, packet.back().verdict == V_PASS, "scan tail verdict is not pass");
  }
}

void test_hunt(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(PARALLEL);
  std::vector<uint32_t> garbage = random_payload(agent.random, 37);
  agent.push_item(garbage);
  agent.push_item(frame(node_route(1), make_command(0x01, 0, 0), {}));
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_HUNT_DISCARDS, 37);
  expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 1);
}

void test_header_errors(Bench& bench, std::vector<std::string>& notes) {
  struct Bad {
    uint32_t route;
    uint32_t command;
  };
  std::vector<Bad> cases = {
      {make_route(false, 0, 0, 0, 0x01), make_command(0x01, 0, 0)},
      {make_route(false, 0, 0, 0, 0x20), make_command(0x01, 0, 0)},
      {node_route(), make_command(0x01, 0, 0, 0x1)},
      {node_route(), make_command(0x01, 0, 0, 0x4)},
      {node_route(), make_command(0x01, 0, 0, 0, 0x1)},
      {node_route(), make_command(0x01, 0, 0, 0, 0x8)},
      {node_route(), make_command(0x81, 0, 0)},
      {node_route(), make_command(0x03, 0, 0)},
      {node_route(), make_command(0x46, 0, 0)},
      {node_route(), make_command(0xFF, 0, 0)},
      {node_route(), make_command(0x01, 1, 0)},
      {node_route(), make_command(0x02, 33, 0)},
      {node_route(), make_command(0x10, 18, 0)},
      {node_route(), make_command(0x14, 14, 0)},
      {node_route(), make_command(0x30, 3, 0)},
      {root_route(), make_command(0x44, 17, 0)},
      {node_route(), make_command(OP_SCAN_DATA, 0, 0)},
      {node_route(), make_command(OP_SCAN_DATA, MAX_SCAN_PAYLOAD + VECTOR_WORDS, 0)},
      {node_route(), make_command(OP_SCAN_DATA, 511, 0)},
  };
  if (VECTOR_WORDS > 1) {
    cases.push_back({node_route(), make_command(OP_SCAN_DATA, VECTOR_WORDS + 1, 0)});
    cases.push_back({node_route(), make_command(OP_SCAN_DATA, 1, 0)});
  }
  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    stress_sinks(agent);
    std::vector<int> want;
    for (const Bad& bad : cases) {
      std::vector<uint32_t> words = {SYNC, bad.route, bad.command};
      std::vector<uint32_t> tail = random_payload(agent.random, 3);
      words.insert(words.end(), tail.begin(), tail.end());
      agent.push_item(words);
      want.push_back(ST_HEADER);
    }
    // Limits that must still pass
    agent.push_item(
        frame(node_route(), make_command(0x02, 32, 0), random_payload(agent.random, 32)));
    agent.push_item(frame(root_route(), make_command(0x44, ARRAYS / 4, 1),
                          random_payload(agent.random, ARRAYS / 4)));
    bench.drain();
    expect_statuses(notes, agent, want, "header errors");
    expect_counter(notes, bench, port, C_HEADER_ERRORS, cases.size());
    expect_counter(notes, bench, port, C_ACCEPTED, 2);
    expect_counter(notes, bench, port, C_HUNT_DISCARDS, 5 * cases.size());
  }
}

void test_resync(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(PARALLEL);
  stress_sinks(agent);
  std::vector<uint32_t> good0 = frame(node_route(2), make_command(0x01, 0, 0), {});
  std::vector<uint32_t> good1 = frame(node_route(2), make_command(0x01, 0, 1), {});
  std::vector<uint32_t> good2 = frame(node_route(2), make_command(0x01, 0, 2), {});

  // Sync in the route word: the false header's route word is the real sync
  agent.push_item({SYNC});
  agent.push_item(good0);
  // Sync in the command word
  agent.push_item({SYNC, 0x12345678u});
  agent.push_item(good1);
  // Sync in both header words
  agent.push_item({SYNC, SYNC});
  agent.push_item(good2);
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 3);
  expect_counter(notes, bench, PARALLEL, C_HEADER_ERRORS, 4);
  expect_statuses(notes, agent, {ST_HEADER, ST_HEADER, ST_HEADER, ST_HEADER}, "resync");
}

void test_crc_errors(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(PARALLEL);
  stress_sinks(agent);
  std::vector<uint32_t> command =
      frame(node_route(1), make_command(0x02, 5, 0), random_payload(agent.random, 5));
  command.back() ^= 0x00010000u;
  agent.push_item(command);
  std::vector<uint32_t> scan = frame(make_route(false, 3, 0, 0), make_command(OP_SCAN_DATA, 64, 0),
                                     random_payload(agent.random, 64));
  scan[20] ^= 0x80000000u;
  agent.push_item(scan);
  agent.push_item(frame(node_route(1), make_command(0x02, 5, 0), random_payload(agent.random, 5)));
  bench.drain();
  expect_statuses(notes, agent, {ST_CRC, ST_CRC}, "crc errors");
  expect_counter(notes, bench, PARALLEL, C_CRC_ERRORS, 2);
  expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 1);
  expect(notes, agent.seen_packets.size() == 2, "packets forwarded");
  if (agent.seen_packets.size() == 2) {
    expect(notes, agent.seen_packets[0].back().verdict == V_CRC, "scan tail is not a CRC verdict");
    expect(notes, agent.seen_packets[0].size() == 66, "scan packet length");
  }
}

void test_sequence(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(TAP);
  stress_sinks(agent);
  auto nop = [&](uint8_t seq) { return frame(node_route(0), make_command(0x01, 0, seq), {}); };
  agent.push_item(nop(255));  // sequence error after reset, not a duplicate
  agent.push_item(nop(0));
  agent.push_item(nop(0));  // duplicate
  agent.push_item(nop(2));  // sequence error
  agent.push_item(nop(1));
  bench.drain();
  expect_statuses(notes, agent, {ST_SEQ, ST_DUPLICATE, ST_SEQ}, "sequence");
  expect_counter(notes, bench, TAP, C_ACCEPTED, 2);
  expect_counter(notes, bench, TAP, C_DUPLICATES, 1);
  expect_counter(notes, bench, TAP, C_SEQ_ERRORS, 2);

  // Wrap-around
  for (int seq = 2; seq < 260; ++seq) agent.push_item(nop(uint8_t(seq)));
  agent.push_item(nop(3));  // duplicate across the wrap
  bench.drain();
  expect_counter(notes, bench, TAP, C_ACCEPTED, 260);
  expect_counter(notes, bench, TAP, C_DUPLICATES, 2);

  // Port reset clears the previous packet flag
  agent.push_port_reset();
  agent.push_item(nop(255));
  agent.push_item(nop(0));
  bench.drain();
  expect_counter(notes, bench, TAP, C_SEQ_ERRORS, 3);
  expect_counter(notes, bench, TAP, C_ACCEPTED, 261);
}

void test_address(Bench& bench, std::vector<std::string>& notes) {
  struct Case {
    uint32_t route;
    uint8_t opcode;
    int length;
    bool good;
  };
  const uint32_t all_nodes = (1u << NODES) - 1;
  std::vector<Case> cases = {
      {node_route(NODES - 1), 0x01, 0, true},
      {node_route(NODES), 0x01, 0, false},
      {node_route(30), 0x01, 0, false},
      {root_route(), 0x01, 0, false},
      {node_route(0), 0x40, 0, false},
      {root_route(), 0x40, 0, true},
      {make_route(true, 0, 1, 0), 0x40, 0, false},
      {make_route(true, DEST_ROOT, 1, 0), 0x40, 0, false},
      {make_route(false, DEST_ROOT, 0, 1), 0x40, 0, false},
      {make_route(false, DEST_ROOT, 1, 0), 0x40, 0, false},
      {make_route(true, 0, all_nodes, 0), 0x01, 0, true},
      {make_route(true, 1, all_nodes, 0), 0x01, 0, false},
      {make_route(true, 0, 0, 0), 0x01, 0, false},
      {make_route(true, 0, 1, 0), 0x02, 0, false},
      {make_route(false, 2, 1, 0), 0x01, 0, false},
      {make_route(false, 2, 0, 1), 0x01, 0, false},
      {make_route(false, 2, 0, 0), 0x11, 2, false},
      {make_route(false, 2, 0, 0xF), 0x11, 2, true},
      {make_route(false, 2, 0, 0), 0x17, 1, false},
      {make_route(false, 2, 0, 3), 0x17, 1, false},
      {make_route(false, 2, 0, 8), 0x17, 1, true},
      {make_route(true, 0, 2, 8), 0x17, 1, false},
  };
  if (NODES < 16) cases.push_back({make_route(true, 0, 1u << NODES, 0), 0x01, 0, false});
  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    stress_sinks(agent);
    uint8_t seq = 0;
    std::vector<int> want;
    int accepted = 0;
    for (const Case& item : cases) {
      agent.push_item(frame(item.route, make_command(item.opcode, item.length, seq),
                            random_payload(agent.random, item.length)));
      if (item.good) {
        ++seq;
        ++accepted;
      } else {
        want.push_back(ST_ADDR);
      }
    }
    // Scan data from the TAP port
    agent.push_item(frame(node_route(0), make_command(OP_SCAN_DATA, VECTOR_WORDS, seq),
                          random_payload(agent.random, VECTOR_WORDS)));
    if (port == TAP) {
      want.push_back(ST_ADDR);
    } else {
      ++accepted;
    }
    bench.drain();
    expect_statuses(notes, agent, want, "address errors");
    expect_counter(notes, bench, port, C_ACCEPTED, accepted);
  }
}

void test_scan_header_fail(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(PARALLEL);
  stress_sinks(agent);
  auto scan = [&](uint32_t route, uint8_t seq) {
    return frame(route, make_command(OP_SCAN_DATA, 16 * VECTOR_WORDS, seq),
                 random_payload(agent.random, 16 * VECTOR_WORDS));
  };
  agent.push_item(scan(node_route(0), 5));  // sequence error
  std::vector<uint32_t> bad = scan(node_route(0), 9);
  bad[5] ^= 4;  // sequence and CRC error
  agent.push_item(bad);
  agent.push_item(scan(make_route(false, 0, 0, 1), 0));  // address error
  agent.push_item(scan(node_route(1), 0));               // passes
  agent.push_item(scan(node_route(1), 0));               // duplicate
  bench.drain();
  expect_statuses(notes, agent, {ST_SEQ, ST_CRC, ST_ADDR, ST_DUPLICATE}, "scan header-time checks");
  expect(notes, agent.seen_packets.size() == 1, "only the passing scan packet leaves");

  // TAP: scan data with a CRC failure reports the CRC
  Agent& tap = bench.agent(TAP);
  std::vector<uint32_t> tap_scan = frame(node_route(0), make_command(OP_SCAN_DATA, VECTOR_WORDS, 0),
                                         random_payload(tap.random, VECTOR_WORDS));
  tap_scan.back() ^= 1;
  tap.push_item(tap_scan);
  bench.drain();
  expect_statuses(notes, tap, {ST_CRC}, "tap scan with CRC error");
  expect(notes, tap.seen_packets.empty(), "tap scan data forwarded");
}

void test_timeouts(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(PARALLEL);
  agent.grant_delay_max = 3;
  agent.idle = {40, true, true};
  std::vector<uint32_t> nop = frame(node_route(0), make_command(0x01, 0, 0), {});

  // A gap of exactly the limit passes, one more clock times out
  agent.push_item({nop[0], nop[1]});
  agent.push_idle(40);
  agent.push_item({nop[2], nop[3]});
  agent.push_item({nop[0], nop[1]});
  agent.push_idle(41);
  agent.push_item({nop[2], nop[3]});
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 1);
  expect_counter(notes, bench, PARALLEL, C_TIMEOUTS, 1);
  expect_counter(notes, bench, PARALLEL, C_HUNT_DISCARDS, 2);
  expect_statuses(notes, agent, {ST_TIMEOUT}, "pre-header timeout");

  // Command packet gap, enabled and disabled
  std::vector<uint32_t> echo =
      frame(node_route(0), make_command(0x02, 8, 1), random_payload(agent.random, 8));
  agent.push_item(std::vector<uint32_t>(echo.begin(), echo.begin() + 6));
  agent.push_idle(100);
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_TIMEOUTS, 2);
  agent.idle.command_enable = false;
  agent.push_item(std::vector<uint32_t>(echo.begin(), echo.begin() + 6));
  agent.push_idle(300);
  agent.push_item(std::vector<uint32_t>(echo.begin() + 6, echo.end()));
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_TIMEOUTS, 2);
  expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 2);

  // Scan packet given up after its start has left
  std::vector<uint32_t> scan =
      frame(node_route(0), make_command(OP_SCAN_DATA, 32 * VECTOR_WORDS, 2),
            random_payload(agent.random, 32 * VECTOR_WORDS));
  agent.push_item(std::vector<uint32_t>(scan.begin(), scan.begin() + 10));
  agent.push_idle(60);
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_TIMEOUTS, 3);
  expect(notes,
         !agent.seen_packets.empty() && agent.seen_packets.back().back().verdict == V_ABORTED,
         "scan timeout has no aborted tail");
  expect(notes, !agent.seen_packets.empty() && agent.seen_packets.back().size() == 9,
         "aborted scan packet length");

  // Scan packet whose payload is being dropped after a sequence error
  size_t packets_before = agent.seen_packets.size();
  std::vector<uint32_t> wrong =
      frame(node_route(0), make_command(OP_SCAN_DATA, 8 * VECTOR_WORDS, 77),
            random_payload(agent.random, 8 * VECTOR_WORDS));
  agent.push_item(std::vector<uint32_t>(wrong.begin(), wrong.begin() + 6));
  agent.push_idle(60);
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_TIMEOUTS, 4);
  expect_counter(notes, bench, PARALLEL, C_SEQ_ERRORS, 0);
  expect(notes, agent.seen_packets.size() == packets_before, "dropped scan payload forwarded");

  // Scan limit disabled
  agent.idle.scan_enable = false;
  agent.push_item(std::vector<uint32_t>(scan.begin(), scan.begin() + 10));
  agent.push_idle(200);
  agent.push_item(std::vector<uint32_t>(scan.begin() + 10, scan.end()));
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_TIMEOUTS, 4);
  expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 3);

  // Limit of zero: any idle clock inside a packet
  agent.idle = {0, true, true};
  agent.push_item({SYNC});
  agent.push_idle(1);
  bench.drain();
  expect_counter(notes, bench, PARALLEL, C_TIMEOUTS, 5);
  expect_statuses(notes, agent, {ST_TIMEOUT, ST_TIMEOUT, ST_TIMEOUT, ST_TIMEOUT, ST_TIMEOUT},
                  "timeouts");
}

void test_port_reset(Bench& bench, std::vector<std::string>& notes) {
  // Every cut point of a command and a scan packet, valid held through the reset clock
  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    stress_sinks(agent);
    agent.grant_delay_max = 4;
    std::vector<uint32_t> echo =
        frame(node_route(1), make_command(0x02, 6, 0), random_payload(agent.random, 6));
    int drops = 0;
    int accepted = 0;
    for (int delay = 0; delay < 6; ++delay) {
      for (size_t cut = 0; cut <= echo.size(); ++cut) {
        agent.push_item(std::vector<uint32_t>(echo.begin(), echo.begin() + cut));
        agent.push_port_reset(delay % 2 == 0, delay);
        if (cut > 0 && cut < echo.size()) ++drops;
        agent.push_item(echo);
        agent.push_port_reset(false, delay);
        accepted += 1 + (cut == echo.size());
      }
    }
    bench.drain();
    expect_counter(notes, bench, port, C_RESET_DROPS, drops);
    expect_counter(notes, bench, port, C_ACCEPTED, accepted);

    // A header error decided just before a port reset is counted, and its response goes only if
    // the egress took it before the reset
    std::vector<uint32_t> route_sync = {SYNC, SYNC, make_route(false, 0, 0, 0, 1)};
    std::vector<uint32_t> command_sync = {SYNC, 0x11111111u, SYNC};
    std::vector<uint32_t> plain = {SYNC, node_route(), make_command(0x03, 0, 0)};
    int header_errors = 0;
    for (int delay = 0; delay < 8; ++delay) {
      for (const auto* bad : {&route_sync, &command_sync, &plain}) {
        agent.push_item(*bad);
        agent.push_port_reset(false, delay);
        ++header_errors;
        if (bad != &plain) ++drops;
      }
    }
    agent.push_item(echo);
    bench.drain();
    expect_counter(notes, bench, port, C_HEADER_ERRORS, header_errors);
    expect_counter(notes, bench, port, C_RESET_DROPS, drops);
    expect(notes, int(agent.seen_errors.size()) <= header_errors,
           "more responses than header errors");
  }
  Agent& agent = bench.agent(PARALLEL);
  std::vector<uint32_t> scan = frame(node_route(2), make_command(OP_SCAN_DATA, 8 * VECTOR_WORDS, 0),
                                     random_payload(agent.random, 8 * VECTOR_WORDS));
  for (size_t cut = 1; cut < scan.size(); ++cut) {
    agent.push_item(std::vector<uint32_t>(scan.begin(), scan.begin() + cut));
    agent.push_port_reset(cut % 2 == 0, int(cut % 5));
  }
  agent.push_item(scan);
  bench.drain();
  int aborted = 0;
  int passed = 0;
  for (const auto& packet : agent.seen_packets) {
    aborted += packet.back().verdict == V_ABORTED;
    passed += packet.back().verdict == V_PASS;
  }
  expect(
      notes, aborted > 0 && passed == 1,
      "scan tails: " + std::to_string(aborted) + " aborted, " + std::to_string(passed) + " passed");
}

void test_core_reset(Bench& bench, std::vector<std::string>& notes) {
  for (int port = 0; port < 2; ++port) stress_sinks(bench.agent(port));
  Agent& agent = bench.agent(PARALLEL);
  std::vector<uint32_t> scan =
      frame(node_route(2), make_command(OP_SCAN_DATA, 64 * VECTOR_WORDS, 0),
            random_payload(agent.random, 64 * VECTOR_WORDS));
  for (int cut : {3, int(scan.size()) / 3, int(scan.size()) - 2}) {
    agent.push_item(scan);
    bench.agent(TAP).push_item(
        frame(node_route(1), make_command(0x02, 32, 0), random_payload(agent.random, 32)));
    int run = 0;
    while (agent.accepted_words < uint64_t(cut) && run++ < 100000) bench.step();
    expect(notes, agent.accepted_words == uint64_t(cut), "reset point not reached");
    bench.core_reset(1 + cut % 3);
    expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 0);

    // A word offered in the first clock after reset is taken
    agent.push_item(frame(node_route(1), make_command(0x01, 0, 0), {}));
    agent.accepted_words = 0;
    agent.accept_cycles.clear();
    agent.gap_max = 0;
    bench.step();
    expect(notes,
           agent.accept_cycles.size() == 1 && agent.accept_cycles[0] == bench.reset_done_cycle(),
           "no word taken in the first clock after reset");
    bench.drain();
    expect_counter(notes, bench, PARALLEL, C_ACCEPTED, 1);
    bench.core_reset();
    agent.accepted_words = 0;
  }
}

void test_backpressure(Bench& bench, std::vector<std::string>& notes) {
  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    agent.out_stall = 0.9;
    agent.error_stall = 0.9;
    agent.long_stall = 0.01;
    agent.long_stall_max = 2000;
    agent.grant_delay_max = 60;
    uint8_t seq = 0;
    for (int count = 0; count < 300; ++count) {
      agent.push_item(good_packet(agent.random, agent.port_, seq++, 0.2));
      if (count % 7 == 3) agent.push_item(random_payload(agent.random, 5));
    }
    bench.drain(5000000);
    expect_counter(notes, bench, port, C_ACCEPTED, 300);
  }
}

void test_saturation(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(TAP);
  for (int block = 0; block < 70; ++block) agent.push_item(random_payload(agent.random, 1000));
  bench.drain(1000000);
  expect_counter(notes, bench, TAP, C_HUNT_DISCARDS, 0xFFFF);
  std::vector<uint32_t> bad = {SYNC, make_route(false, 0, 0, 0, 1), make_command(0x01, 0, 0)};
  for (int count = 0; count < 0x10002; ++count) agent.push_item(bad);
  bench.drain(5000000);
  expect_counter(notes, bench, TAP, C_HEADER_ERRORS, 0xFFFF);
}

// Truncation at every position of a longest scan packet and of a longest command
void test_truncation(Bench& bench, std::vector<std::string>& notes) {
  Agent& agent = bench.agent(PARALLEL);
  stress_sinks(agent);
  std::vector<uint32_t> scan = frame(node_route(1), make_command(OP_SCAN_DATA, MAX_SCAN_PAYLOAD, 0),
                                     random_payload(agent.random, MAX_SCAN_PAYLOAD));
  std::vector<uint32_t> echo =
      frame(node_route(1), make_command(0x02, 32, 0), random_payload(agent.random, 32));
  uint64_t worst = 0;
  for (const auto* packet : {&scan, &echo}) {
    for (size_t cut = 1; cut < packet->size(); ++cut) {
      agent.push_item(std::vector<uint32_t>(packet->begin(), packet->begin() + cut));
      uint64_t end = agent.next_index - 1;
      // Good packets back to back until one is taken
      size_t decisions = agent.model.decisions.size();
      uint64_t lock = 0;
      for (int follow = 0; follow < 200 && lock == 0; ++follow) {
        uint8_t next_seq = agent.model.expected_seq();
        std::vector<uint32_t> good = good_packet(agent.random, PARALLEL, next_seq, 0.5);
        int64_t item = agent.push_item(good, true);
        const uint64_t pushed = bench.cycle();
        while (!agent.queue.empty() &&
               bench.cycle() - std::max(pushed, agent.last_progress) <= STALL_WATCHDOG) {
          bench.step();
        }
        if (!agent.queue.empty()) {
          agent.fail(bench.cycle(), "watchdog: no input progress");
          return;
        }
        for (size_t index = decisions; index < agent.model.decisions.size(); ++index) {
          const Decision& decision = agent.model.decisions[index];
          if (decision.accepted && decision.sync.item == item && decision.sync.offset == 0) {
            lock = decision.sync.index - end;
          }
        }
        decisions = agent.model.decisions.size();
      }
      expect(notes, lock != 0, "no lock after truncation at " + std::to_string(cut));
      worst = std::max(worst, lock);
    }
  }
  bench.drain();
  expect(notes, worst <= uint64_t(LOCK_LIMIT),
         "truncation lock beyond two packets: " + std::to_string(worst));
}

// RANDOM FRAME-LOCK RUN
struct LockResult {
  uint64_t cases = 0;
  uint64_t within = 0;
  uint64_t worst = 0;
  uint64_t total = 0;
  uint64_t within_end = 0;
  uint64_t worst_end = 0;
  uint64_t per_kind[CORRUPTION_KINDS] = {};
  uint64_t per_kind_within[CORRUPTION_KINDS] = {};
};

std::vector<uint32_t> corrupt(Agent& agent, int kind, uint8_t seq, bool& reset_after,
                              int& idle_after) {
  Random& random = agent.random;
  std::vector<uint32_t> words = good_packet(random, agent.port_, seq, 0.35);
  reset_after = false;
  idle_after = 0;
  switch (kind) {
    case FLIP: {
      int flips = random.range(1, 3);
      for (int count = 0; count < flips; ++count) {
        size_t position;
        double pick = random.below(100) / 100.0;
        if (pick < 0.5) {
          position = 1 + random.below(2);
        } else if (pick < 0.6) {
          position = 0;
        } else if (pick < 0.7 || words.size() <= 4) {
          position = words.size() - 1;
        } else {
          position = 3 + random.below(uint32_t(words.size() - 4));
        }
        words[position] ^= 1u << random.below(32);
      }
      break;
    }
    case TRUNCATE:
    case RESET_MID:
    case IDLE_MID: {
      words.resize(random.range(1, int(words.size()) - 1));
      if (words.size() >= 3 && random.chance(0.2))
        words[1 + random.below(2)] ^= 1u << random.below(32);
      if (kind == RESET_MID) reset_after = true;
      if (kind == IDLE_MID) idle_after = int(agent.idle.limit) + 1 + random.range(0, 20);
      break;
    }
    case GARBAGE: {
      int count = random.range(1, 8);
      size_t position = random.below(uint32_t(words.size() + 1));
      std::vector<uint32_t> garbage(count);
      for (uint32_t& word : garbage) word = random.chance(0.1) ? SYNC : random.word();
      words.insert(words.begin() + position, garbage.begin(), garbage.end());
      break;
    }
    case SYNC_IN_PAYLOAD: {
      int length = agent.port_ == PARALLEL ? scan_length(random) : 32;
      uint8_t opcode = agent.port_ == PARALLEL ? OP_SCAN_DATA : 0x02;
      std::vector<uint32_t> payload = random_payload(random, length);
      int syncs = random.range(1, 3);
      for (int count = 0; count < syncs; ++count) {
        int position = random.below(uint32_t(length));
        payload[position] = SYNC;
        if (random.chance(0.3) && position + 2 < length) {
          const Opcode& entry = opcode_table()[random.below(uint32_t(opcode_table().size()))];
          int fake_length =
              entry.code == OP_SCAN_DATA ? scan_length(random) : random.range(0, entry.max_payload);
          payload[position + 1] = valid_route(random, entry);
          payload[position + 2] = make_command(entry.code, fake_length, random.below(256));
        }
      }
      words = frame(valid_route(random, *find_opcode(opcode)), make_command(opcode, length, seq),
                    payload);
      if (random.chance(0.7)) words[0] ^= 1u << random.below(32);
      break;
    }
  }
  return words;
}

void random_run(Bench& bench, std::vector<std::string>& notes, uint64_t episodes_wanted,
                std::vector<LockResult>& results) {
  results.assign(2, LockResult());
  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    agent.out_stall = 0.2;
    agent.error_stall = 0.2;
    agent.long_stall = 0.0005;
    agent.long_stall_max = 400;
    agent.grant_delay_max = 6;
    agent.gap_max = 4;
    agent.gap_chance = 0.05;
    agent.idle = {64, true, true};
  }

  bench.on_accepted = [&](Agent& agent, const Tag& sync) {
    if (sync.offset != 0 || !agent.item_good[sync.item]) return;
    auto found = agent.item_episode.find(sync.item);
    if (found == agent.item_episode.end()) return;
    Episode& episode = agent.episodes[found->second];
    if (episode.locked) return;
    episode.locked = true;
    episode.latency = sync.index - episode.corrupt_end;
    episode.latency_end = episode.latency + agent.item_length[sync.item] - 1;
  };

  std::vector<uint64_t> started(2, 0);
  std::vector<bool> good_phase(2, false);
  uint64_t guard = 0;
  while (true) {
    bool done = true;
    for (int port = 0; port < 2; ++port) {
      Agent& agent = bench.agent(port);
      if (!agent.queue.empty()) {
        done = false;
        continue;
      }
      bool need_corrupt = !good_phase[port] || agent.episodes.back().model_locked;
      if (need_corrupt && started[port] >= episodes_wanted) {
        continue;
      }
      done = false;
      if (need_corrupt) {
        int kind = int(agent.random.below(CORRUPTION_KINDS));
        bool reset_after = false;
        int idle_after = 0;
        std::vector<uint32_t> words =
            corrupt(agent, kind, agent.model.expected_seq(), reset_after, idle_after);
        // A port reset flushes accepted packets that have not left, so the packet that showed
        // the previous lock is let out first; the measure counts words, not clocks.
        if (reset_after) agent.push_wait_output();
        agent.push_item(words);
        if (reset_after) agent.push_port_reset(agent.random.chance(0.5), agent.random.range(0, 6));
        if (idle_after) agent.push_idle(idle_after);
        Episode episode;
        episode.corrupt_end = agent.next_index - 1;
        episode.kind = kind;
        agent.episodes.push_back(episode);
        ++started[port];
        good_phase[port] = true;
      } else {
        // The sequence number is the one the port expects once every earlier word is in
        std::vector<uint32_t> words =
            good_packet(agent.random, agent.port_, agent.model.expected_seq(), 0.35);
        int64_t item = agent.push_item(words, true);
        agent.item_episode[item] = agent.episodes.size() - 1;
      }
    }
    if (done) break;
    bench.step();
    if (++guard > 400000000ull) {
      notes.push_back("watchdog: random run did not finish");
      break;
    }
    for (int port = 0; port < 2; ++port) {
      Agent& agent = bench.agent(port);
      if (!agent.queue.empty() && bench.cycle() - agent.last_progress > STALL_WATCHDOG) {
        agent.fail(bench.cycle(), "watchdog: no input progress");
        return;
      }
    }
    if (!bench.agent(0).failures.empty() || !bench.agent(1).failures.empty()) break;
  }
  bench.drain(2000000);
  bench.on_accepted = nullptr;

  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    LockResult& result = results[port];
    for (const Episode& episode : agent.episodes) {
      ++result.cases;
      ++result.per_kind[episode.kind];
      if (episode.locked != episode.model_locked) {
        notes.push_back("frame lock seen by the model and on the output differ");
      }
      uint64_t latency = episode.locked ? episode.latency : ~0ull;
      if (latency <= uint64_t(LOCK_LIMIT)) {
        ++result.within;
        ++result.per_kind_within[episode.kind];
      }
      if (episode.locked) {
        result.worst = std::max(result.worst, latency);
        result.total += latency;
        result.worst_end = std::max(result.worst_end, episode.latency_end);
        if (episode.latency_end <= uint64_t(LOCK_LIMIT)) ++result.within_end;
      }
    }
  }
}

void print_lock(const char* port, const LockResult& result) {
  double percent = result.cases ? 100.0 * double(result.within) / double(result.cases) : 0.0;
  std::printf("frame lock, %s port: %" PRIu64 " corrupted packets, %" PRIu64
              " locked within %d words (%.3f%%), worst %" PRIu64 " words, mean %.1f words\n",
              port, result.cases, result.within, LOCK_LIMIT, percent, result.worst,
              result.cases ? double(result.total) / double(result.cases) : 0.0);
  std::printf("  counted to the CRC word of that packet instead: %" PRIu64
              " within %d words (%.3f%%), worst %" PRIu64 " words\n",
              result.within_end, LOCK_LIMIT,
              result.cases ? 100.0 * double(result.within_end) / double(result.cases) : 0.0,
              result.worst_end);
  for (int kind = 0; kind < CORRUPTION_KINDS; ++kind) {
    std::printf("  %-16s %7" PRIu64 " cases, %7" PRIu64 " within\n", CORRUPTION_NAMES[kind],
                result.per_kind[kind], result.per_kind_within[kind]);
  }
}

uint64_t random_episodes = 100000;

void test_frame_lock(Bench& bench, std::vector<std::string>& notes) {
  std::vector<LockResult> results;
  random_run(bench, notes, random_episodes, results);
  print_lock("parallel", results[0]);
  print_lock("TAP", results[1]);
  for (const LockResult& result : results) {
    expect(notes, result.cases == random_episodes, "not every corrupted packet was measured");
    expect(notes, result.within * 1000 >= result.cases * 999, "frame-lock target missed");
  }
}

// Port resets at random points of random traffic, with the output backed up
void test_reset_storm(Bench& bench, std::vector<std::string>& notes) {
  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    agent.out_stall = 0.6;
    agent.error_stall = 0.5;
    agent.long_stall = 0.002;
    agent.long_stall_max = 300;
    agent.grant_delay_max = 10;
    agent.idle = {64, true, true};
  }
  int resets[2] = {0, 0};
  uint64_t guard = 0;
  while ((resets[0] < 600 || resets[1] < 600) && ++guard < 5000000) {
    for (int port = 0; port < 2; ++port) {
      Agent& agent = bench.agent(port);
      if (!agent.queue.empty() || resets[port] >= 600) continue;
      std::vector<uint32_t> words =
          good_packet(agent.random, agent.port_, agent.model.expected_seq(), 0.4);
      if (agent.random.chance(0.2))
        words[1 + agent.random.below(2)] ^= 1u << agent.random.below(32);
      if (agent.random.chance(0.3)) {
        words.resize(agent.random.range(1, int(words.size())));
        agent.push_item(words);
        agent.push_port_reset(agent.random.chance(0.5), agent.random.range(0, 40));
        ++resets[port];
      } else {
        agent.push_item(words);
      }
    }
    bench.step();
  }
  bench.drain(2000000);
  expect(notes, resets[0] == 600 && resets[1] == 600, "too few resets");
}

// Back-to-back packets, passing and failing, with an egress that grants at once and sinks that
// never stall. Each packet may hold the input for at most two clocks beyond its own words.
void test_throughput(Bench& bench, std::vector<std::string>& notes) {
  constexpr int PACKETS = 400;
  constexpr int HOLD_LIMIT = 2;
  size_t first[2];
  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    first[port] = agent.accept_cycles.size();
    uint8_t seq = 0;
    for (int index = 0; index < PACKETS; ++index) {
      std::vector<uint32_t> words;
      switch (agent.random.below(8)) {
        case 0:
          words = good_packet(agent.random, agent.port_, seq, 0.3);
          words.back() ^= 1u << agent.random.below(32);
          break;
        case 1:
          words = good_packet(agent.random, agent.port_, uint8_t(seq + 7), 0.3);
          break;
        case 2:
          words = frame(make_route(false, 0, 0, 0, 0x01), make_command(0x01, 0, seq), {});
          break;
        default:
          words = good_packet(agent.random, agent.port_, seq++, 0.5);
          break;
      }
      agent.push_item(words);
    }
  }
  bench.drain(4000000);

  for (int port = 0; port < 2; ++port) {
    Agent& agent = bench.agent(port);
    size_t words = agent.accept_cycles.size() - first[port];
    if (words == 0) {
      notes.push_back("no word taken");
      continue;
    }
    uint64_t span = agent.accept_cycles.back() - agent.accept_cycles[first[port]] + 1;
    uint64_t held = span - words;
    std::printf("throughput, %s port: %d packets, %zu words in %" PRIu64
                " clocks, %.3f held clocks per packet\n",
                port == PARALLEL ? "parallel" : "TAP", PACKETS, words, span,
                double(held) / PACKETS);
    expect(notes, held <= uint64_t(HOLD_LIMIT) * PACKETS,
           std::string(port == PARALLEL ? "parallel" : "TAP") + " port held " +
               std::to_string(held) + " clocks for " + std::to_string(PACKETS) + " packets");
  }
}

const std::vector<TestCase> TESTS = {
    {"good_commands", test_good_commands},
    {"scan_pass", test_scan_pass},
    {"hunt", test_hunt},
    {"header_errors", test_header_errors},
    {"resync", test_resync},
    {"crc_errors", test_crc_errors},
    {"sequence", test_sequence},
    {"address", test_address},
    {"scan_header_fail", test_scan_header_fail},
    {"timeouts", test_timeouts},
    {"port_reset", test_port_reset},
    {"core_reset", test_core_reset},
    {"backpressure", test_backpressure},
    {"truncation", test_truncation},
    {"saturation", test_saturation},
    {"throughput", test_throughput},
    {"reset_storm", test_reset_storm},
    {"frame_lock", test_frame_lock},
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string coverage_dir;
  std::vector<std::string> selected;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    if (argument == "--seed" && index + 1 < argc) {
      seed = std::strtoull(argv[++index], nullptr, 0);
    } else if (argument == "--coverage-dir" && index + 1 < argc) {
      coverage_dir = argv[++index];
    } else if (argument == "--coverage-per-instance") {
      coverage_per_instance = true;
    } else if (argument == "--episodes" && index + 1 < argc) {
      random_episodes = std::strtoull(argv[++index], nullptr, 0);
    } else if (argument.rfind("+", 0) == 0) {
      continue;
    } else {
      selected.push_back(argument);
    }
  }

  int passed = 0;
  int failed = 0;
  for (const TestCase& test : TESTS) {
    if (!selected.empty() &&
        std::find(selected.begin(), selected.end(), test.name) == selected.end()) {
      continue;
    }
    Bench bench(seed, coverage_dir.empty() ? "" : coverage_dir + "/" + test.name + ".dat");
    bench.core_reset();
    std::vector<std::string> notes;
    test.run(bench, notes);
    bench.drain();
    for (int port = 0; port < 2; ++port) {
      for (const std::string& failure : bench.agent(port).failures) notes.push_back(failure);
    }
    if (notes.empty()) {
      ++passed;
      std::printf("PASS %s (%" PRIu64 " cycles)\n", test.name, bench.cycle());
    } else {
      ++failed;
      std::printf("FAIL %s\n", test.name);
      for (size_t index = 0; index < notes.size() && index < 20; ++index) {
        std::printf("    %s\n", notes[index].c_str());
      }
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
