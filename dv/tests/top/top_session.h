#ifndef TMB_TOP_SESSION_H
#define TMB_TOP_SESSION_H

#include <cstdint>
#include <functional>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "model_bridge.h"
#include "test_registry.h"

namespace tmb {

// MARCH MICROCODE
constexpr uint32_t kR0 = 0;  // {kind, polarity}
constexpr uint32_t kR1 = 1;
constexpr uint32_t kW0 = 2;
constexpr uint32_t kW1 = 3;
constexpr uint32_t kRdw0 = 4;
constexpr uint32_t kRdw1 = 5;

uint32_t march_element(uint32_t order, const std::vector<uint32_t>& ops);
uint32_t pause_element(uint32_t cycles);
// CONFIG_ALG payload: header and elements
std::vector<uint32_t> algorithm(const std::vector<uint32_t>& elements, uint32_t stride_log2 = 0);
uint32_t start_flags(bool diagnosis, bool raw_view, bool stop_on_fail, uint32_t background);

// ROUTES
inline uint32_t to_node(int node, uint32_t slots = 0) { return tmb_route_unicast(static_cast<uint32_t>(node), slots); }
inline uint32_t to_nodes(uint32_t mask, uint32_t slots = 0) { return tmb_route_multicast(mask, slots); }
inline uint32_t to_root() { return tmb_route_unicast(TMB_DEST_ROOT, 0); }

// What the host has read of one array's fail stream
struct HostStream {
  size_t acknowledged = 0;
  uint32_t pending_ack = 0;
  std::vector<Record> records;
  std::vector<bool> have;
  uint32_t lost = 0;
};

struct FailRead {
  int count = 0;
  int left = 0;
  bool lost = false;
};

// SET_ECC word 1
uint32_t inject_word(int column0, bool valid0, int column1, bool valid1, int mode, bool functional, bool test);

// A READ_ECC response taken apart
struct EccRead {
  Packet response;
  int count = 0;
  int left = 0;
  bool log_functional = false;
  uint32_t threshold = 0;
  uint32_t corrected = 0;
  uint32_t uncorrectable = 0;
  uint32_t not_logged = 0;
  uint32_t next_number = 0;
  EccInjection injection;
  std::optional<EccEvent> first_uncorrectable;
  std::vector<EccLogEntry> entries;
};
EccRead parse_read_ecc(const Packet& response);

// Common steps of the top-level tests on top of the model bridge
class Session {
 public:
  explicit Session(Harness& harness_in) : harness(harness_in), bridge(harness_in) {}

  Harness& harness;
  ModelBridge bridge;
  std::map<int, HostStream> host;
  double lose_chance = 0;  // READ_FAIL responses the host drops, as if corrupted on the link
  std::map<int, int> read_port;  // port that reads an array's fails, parallel unless named

  const BuildConfig& build() const { return bridge.build(); }
  int nodes() const { return build().nodes; }
  int arrays() const { return build().arrays(); }
  const SlotDesc& slot(int index) const { return build().slot[index]; }
  uint32_t all_nodes() const { return nodes() >= 16 ? 0xFFFFu : (1u << nodes()) - 1; }
  uint32_t two_port_slots() const;

  void boot() { bridge.power_up(); }
  Packet command(uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {}, int port = kParallel) {
    return bridge.command(route, opcode, std::move(payload), port);
  }
  // A command that must succeed
  Packet ok(uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {}, int port = kParallel);
  void configure(uint32_t route, const std::vector<uint32_t>& elements, uint32_t stride_log2 = 0,
                 int port = kParallel);
  Packet start(uint32_t route, uint32_t flags, uint32_t word = 0, int port = kParallel);
  std::vector<uint32_t> status(int node, int port = kParallel);
  static uint32_t slot_word(const std::vector<uint32_t>& status, int slot, int word = 0) {
    return status.at(1 + 5 * slot + word);
  }
  static uint32_t state_of(const std::vector<uint32_t>& status, int slot) { return slot_word(status, slot) & 7u; }

  // One READ_FAIL, acknowledging the records the host kept from the previous one
  FailRead read_fails(int array, int most = 0, int port = kParallel);
  // READ_FAIL until the FIFO is empty and everything is acknowledged
  void drain(int array, int port = kParallel);
  // Polls until every listed array is DONE and drained; on_stop handles an array seen STOPPED
  void run(const std::vector<int>& arrays, uint64_t max_cycles, const std::function<void(int)>& on_stop = nullptr,
           uint64_t poll_cycles = 400);
  // The host's stream of an array equals the model's uninterrupted stream
  void check_stream(int array);
  void clear(int node, uint32_t slots) { ok(to_node(node, slots), TMB_OP_CLEAR_STATUS); }
  void set_budget(uint32_t budget) { ok(to_root(), TMB_OP_SET_BUDGET, {budget}); }

  // ECC: the answers are checked by the bridge's ECC tracker
  Packet set_ecc(uint32_t route, bool log_functional, uint32_t threshold, uint32_t injection, int port = kParallel) {
    return ok(route, TMB_OP_SET_ECC,
              {(log_functional ? TMB_ECC_LOG_FUNCTIONAL : 0u) | (threshold << TMB_ECC_THRESHOLD_SHIFT), injection}, port);
  }
  Packet clear_ecc(uint32_t route, int port = kParallel) { return ok(route, TMB_OP_CLEAR_ECC, {}, port); }
  // READ_ECC of one array; ack is the number of the last entry the host holds
  EccRead read_ecc(int array, std::optional<uint16_t> ack = std::nullopt, int most = 0, int port = kParallel);
  // The TAP's STATUS register, with bits 7:6 checked whenever the model decides them
  uint32_t tap_status();
  // Ends the test: every response in, nothing unexpected
  void finish();
};

std::string join_numbers(const std::vector<int>& values);

}  // namespace tmb

#endif
