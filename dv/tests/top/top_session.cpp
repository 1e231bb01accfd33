#include "top_session.h"

#include <algorithm>
#include <set>

namespace tmb {

uint32_t march_element(uint32_t order, const std::vector<uint32_t>& ops) {
  return tmb_march_element(order, static_cast<uint32_t>(ops.size()), ops.data());
}

uint32_t pause_element(uint32_t cycles) { return TMB_ELEMENT_PAUSE | (cycles & TMB_PAUSE_MASK); }

std::vector<uint32_t> algorithm(const std::vector<uint32_t>& elements, uint32_t stride_log2) {
  std::vector<uint32_t> payload{static_cast<uint32_t>(elements.size()) | (stride_log2 << TMB_ALG_STRIDE_SHIFT)};
  payload.insert(payload.end(), elements.begin(), elements.end());
  return payload;
}

uint32_t start_flags(bool diagnosis, bool raw_view, bool stop_on_fail, uint32_t background) {
  return (diagnosis ? TMB_START_DIAGNOSIS : 0) | (raw_view ? TMB_START_RAW_VIEW : 0) |
         (stop_on_fail ? TMB_START_STOP_ON_FAIL : 0) | (background << TMB_START_BACKGROUND_SHIFT);
}

uint32_t inject_word(int column0, bool valid0, int column1, bool valid1, int mode, bool functional, bool test) {
  EccInjection injection;
  injection.column[0] = column0;
  injection.valid[0] = valid0;
  injection.column[1] = column1;
  injection.valid[1] = valid1;
  injection.mode = mode;
  injection.functional = functional;
  injection.test = test;
  return injection.word();
}

EccRead parse_read_ecc(const Packet& response) {
  EccRead read;
  read.response = response;
  const std::vector<uint32_t>& words = response.payload;
  if (response.status() != TMB_ST_OK || words.size() < TMB_ECC_HEAD_WORDS) return read;
  read.count = static_cast<int>(words[0] & TMB_ECC_COUNT_MASK);
  read.left = static_cast<int>((words[0] >> TMB_ECC_LEFT_SHIFT) & TMB_ECC_COUNT_MASK);
  read.log_functional = words[0] & TMB_ECC_RESPONSE_LOGGING;
  read.threshold = words[0] >> TMB_ECC_THRESHOLD_SHIFT;
  read.corrected = words[1] & TMB_ECC_COUNTER_MASK;
  read.uncorrectable = words[1] >> TMB_ECC_UNCORRECTABLE_SHIFT;
  read.not_logged = words[2] & TMB_ECC_COUNTER_MASK;
  read.next_number = words[2] >> TMB_ECC_NEXT_NUMBER_SHIFT;
  read.injection = EccInjection::from_word(words[3]);
  if (words[4] & TMB_ECC_FIRST_VALID) read.first_uncorrectable = EccEvent::from_words(words[4], words[5]);
  for (int i = 0; i < read.count && TMB_ECC_HEAD_WORDS + 2 * i + 1 < words.size(); i++) {
    const uint32_t word0 = words[TMB_ECC_HEAD_WORDS + 2 * i];
    const uint32_t word1 = words[TMB_ECC_HEAD_WORDS + 2 * i + 1];
    read.entries.push_back({static_cast<uint16_t>(word0 & TMB_ECC_ENTRY_NUMBER_MASK), EccEvent::from_words(word0, word1)});
  }
  return read;
}

std::string join_numbers(const std::vector<int>& values) {
  std::string text;
  for (size_t i = 0; i < values.size(); i++) text += (i ? "," : "") + std::to_string(values[i]);
  return text;
}

uint32_t Session::two_port_slots() const {
  uint32_t slots = 0;
  for (int index = 0; index < build().slots; index++) {
    if (slot(index).two_port) slots |= 1u << index;
  }
  return slots;
}

Packet Session::ok(uint32_t route, uint32_t opcode, std::vector<uint32_t> payload, int port) {
  Packet response = bridge.command(route, opcode, std::move(payload), port);
  harness.require(response.status() == TMB_ST_OK, "expected OK: " + response.describe());
  return response;
}

void Session::configure(uint32_t route, const std::vector<uint32_t>& elements, uint32_t stride_log2, int port) {
  ok(route, TMB_OP_CONFIG_ALG, algorithm(elements, stride_log2), port);
}

Packet Session::start(uint32_t route, uint32_t flags, uint32_t word, int port) {
  Packet response = bridge.command(route, TMB_OP_START, {flags, word}, port);
  if (response.status() == TMB_ST_OK || response.status() == TMB_ST_NODE_ERROR) {
    Packet request = Packet::request(route, TMB_OP_START, 0, {});
    for (int node = 0; node < nodes(); node++) {
      const bool addressed = request.broadcast() ? ((request.node_mask() >> node) & 1u) : request.dest() == static_cast<uint32_t>(node);
      if (!addressed) continue;
      for (int index = 0; index < build().slots; index++) {
        if (request.slot_mask() & (1u << index)) host[node * build().slots + index] = HostStream{};
      }
    }
  }
  return response;
}

std::vector<uint32_t> Session::status(int node, int port) {
  Packet response = bridge.command(to_node(node), TMB_OP_READ_STATUS, {}, port);
  harness.require(response.status() == TMB_ST_OK && response.payload.size() == 21,
                  "READ_STATUS: " + response.describe());
  return response.payload;
}

FailRead Session::read_fails(int array, int most, int port) {
  HostStream& stream = host[array];
  const uint32_t ack = stream.pending_ack;
  stream.acknowledged += ack;
  stream.pending_ack = 0;
  const int node = array / build().slots;
  const int slot_index = array % build().slots;
  Packet response = bridge.command(to_node(node, 1u << slot_index), TMB_OP_READ_FAIL,
                                   {ack | (static_cast<uint32_t>(most & 15) << 4)}, port);
  harness.require(response.status() == TMB_ST_OK && !response.payload.empty(),
                  "READ_FAIL of array " + std::to_string(array) + ": " + response.describe());
  FailRead result;
  result.count = static_cast<int>(response.payload[0] & 15u);
  result.left = static_cast<int>((response.payload[0] >> 4) & 15u);
  harness.require(response.payload.size() == 1 + 7 * static_cast<size_t>(result.count),
                  "READ_FAIL length " + std::to_string(response.payload.size()));

  // A response lost on the link: the host read again from the same head with nothing acknowledged
  if (lose_chance > 0 && harness.chance(lose_chance)) {
    result.lost = true;
    stream.lost++;
    return result;
  }
  for (int record = 0; record < result.count; record++) {
    const size_t position = stream.acknowledged + record;
    const Record seen = Record::from_words(&response.payload[1 + 7 * record]);
    if (stream.records.size() <= position) {
      stream.records.resize(position + 1);
      stream.have.resize(position + 1, false);
    }
    if (stream.have[position]) {
      harness.check(stream.records[position] == seen, "array " + std::to_string(array) + " record " +
                                                          std::to_string(position) + " changed between reads");
    }
    stream.records[position] = seen;
    stream.have[position] = true;
  }
  stream.pending_ack = static_cast<uint32_t>(result.count);
  return result;
}

void Session::drain(int array, int port) {
  for (int reads = 0;; reads++) {
    harness.require(reads < 10000, "array " + std::to_string(array) + " FIFO never drained");
    const FailRead read = read_fails(array, 0, port);
    if (!read.lost && read.count == 0 && read.left == 0) return;
  }
}

void Session::run(const std::vector<int>& arrays, uint64_t max_cycles, const std::function<void(int)>& on_stop,
                  uint64_t poll_cycles) {
  const uint64_t limit = harness.cycle() + max_cycles;
  std::set<int> nodes_used;
  for (int array : arrays) nodes_used.insert(array / build().slots);
  while (true) {
    harness.require(harness.cycle() < limit, "arrays " + join_numbers(arrays) + " not done within " +
                                                 std::to_string(max_cycles) + " cycles");
    bool all_done = true;
    for (int node : nodes_used) {
      const std::vector<uint32_t> words = status(node);
      for (int array : arrays) {
        if (array / build().slots != node) continue;
        const int index = array % build().slots;
        const uint32_t state = state_of(words, index);
        const bool diagnosis = (slot_word(words, index) >> 4) & 1u;
        const uint32_t occupancy = (slot_word(words, index) >> 12) & 15u;
        if (state == TMB_ARRAY_STOPPED) {
          harness.require(static_cast<bool>(on_stop), "array " + std::to_string(array) + " stopped unexpectedly");
          on_stop(array);
          all_done = false;
          continue;
        }
        if (state != TMB_ARRAY_DONE) {
          all_done = false;
          const int port = read_port.count(array) ? read_port[array] : kParallel;
          if (diagnosis && occupancy > 0) {
            for (int reads = 0; reads < 4; reads++) {
              const FailRead read = read_fails(array, 0, port);
              if (!read.lost && read.count < static_cast<int>(TMB_FAIL_FIFO_DEPTH)) break;
            }
          }
          continue;
        }
        if (occupancy > 0 || host[array].pending_ack > 0) drain(array, read_port.count(array) ? read_port[array] : kParallel);
      }
    }
    if (all_done) break;
    harness.step(poll_cycles);
  }
  for (int array : arrays) drain(array, read_port.count(array) ? read_port[array] : kParallel);
}

void Session::check_stream(int array) {
  const std::vector<Record>& want = bridge.model_stream(array);
  const HostStream& seen = host[array];
  size_t have = 0;
  for (bool flag : seen.have) have += flag;
  if (!harness.check(seen.records.size() == want.size() && have == want.size(),
                     "array " + std::to_string(array) + ": the host read " + std::to_string(have) +
                         " records, the model's stream has " + std::to_string(want.size()))) {
    return;
  }
  for (size_t i = 0; i < want.size(); i++) {
    if (!harness.check(seen.records[i] == want[i], "array " + std::to_string(array) + " record " + std::to_string(i) +
                                                       " is " + seen.records[i].describe() + ", expected " +
                                                       want[i].describe())) {
      return;
    }
  }
}

EccRead Session::read_ecc(int array, std::optional<uint16_t> ack, int most, int port) {
  const int node = array / build().slots;
  const uint32_t word = (ack ? (TMB_ECC_ACK_VALID | *ack) : 0u) | (static_cast<uint32_t>(most & 15) << TMB_ECC_MAX_SHIFT);
  const Packet response = bridge.command(to_node(node, 1u << (array % build().slots)), TMB_OP_READ_ECC, {word}, port);
  harness.require(response.status() == TMB_ST_OK, "READ_ECC of array " + std::to_string(array) + ": " + response.describe());
  return parse_read_ecc(response);
}

uint32_t Session::tap_status() {
  // Twelve or more TCK edges pass between this point and the capturing edge
  const uint64_t since = harness.cycle();
  harness.tap().idle(4);
  const uint32_t status = harness.tap().read_status();
  const std::optional<uint32_t> bits = bridge.tap_status_ecc_bits(since);
  const uint32_t mask = TMB_STATUS_ECC_ALARM | TMB_STATUS_ECC_UNCORRECTABLE;
  if (bits) {
    harness.check((status & mask) == *bits, "TAP STATUS " + hex_word(status) + " has ECC bits " + hex_word(status & mask) +
                                                ", expected " + hex_word(*bits));
  }
  return status;
}

void Session::finish() {
  harness.check(bridge.settle_all(400000), "responses still missing at the end of the test");
  bridge.finish();
}

}  // namespace tmb
