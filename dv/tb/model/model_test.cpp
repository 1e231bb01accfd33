#include <cstdio>
#include <fstream>
#include <map>
#include <random>
#include <regex>
#include <string>

#include "tmb_ecc_tracker.h"
#include "tmb_model.h"
#include "tmb_repair_solver.h"

using namespace tmb;

static int passed = 0;
static int failed = 0;

static void check(bool condition, const std::string& name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", name.c_str());
  }
}

// A stuck-at cell on top of an ideal memory
class StuckMemory : public IdealMemory {
 public:
  StuckMemory(int depth, int width, int row, int bit, bool value)
      : IdealMemory(depth, width, 7), row_(row), bit_(bit), value_(value) {}
  Bits read(int row, uint64_t time) override {
    Bits data = IdealMemory::read(row, time);
    if (row == row_) data.set(bit_, value_);
    return data;
  }

 private:
  int row_;
  int bit_;
  bool value_;
};

// Stuck cells on top of an ideal memory
class FaultyMemory : public IdealMemory {
 public:
  FaultyMemory(int depth, int width) : IdealMemory(depth, width, 11) {}
  void stick(int row, int bit, bool value) { cells_[{row, bit}] = value; }
  Bits read(int row, uint64_t time) override {
    Bits data = IdealMemory::read(row, time);
    for (const auto& [cell, value] : cells_) {
      if (cell.first == row) data.set(cell.second, value);
    }
    return data;
  }

 private:
  std::map<std::pair<int, int>, bool> cells_;
};

// ECC CODE
// The column syndromes as the specification's table gives them, read from the document's text
static std::vector<int> document_syndromes(int& code_bits_checked) {
  std::vector<int> syndromes(kEccCodeBits, -1);
  std::ifstream file("doc/ecc_code.rst");
  const std::regex column(R"(\* - 72k \+ (\d+))");
  const std::regex bits(R"(``([01]{8})``)");
  const std::regex code_bit(R"(- (data|check) bit (?:64k \+ )?(\d+))");
  std::string line;
  int current = -1;
  code_bits_checked = 0;
  while (std::getline(file, line)) {
    std::smatch match;
    if (std::regex_search(line, match, column)) {
      current = std::stoi(match[1]);
    } else if (current >= 0 && std::regex_search(line, match, code_bit)) {
      // Data bit i in stored column i, check bit j in stored column 64 + j
      const int index = std::stoi(match[2]);
      if ((match[1] == "data" && index == current) || (match[1] == "check" && 64 + index == current)) code_bits_checked++;
    } else if (current >= 0 && std::regex_search(line, match, bits)) {
      syndromes.at(current) = std::stoi(match[1].str(), nullptr, 2);
      current = -1;
    }
  }
  return syndromes;
}

static void ecc_code_cases() {
  int arrangement = 0;
  const std::vector<int> table = document_syndromes(arrangement);
  bool same = true;
  for (int column = 0; column < kEccCodeBits; column++) same = same && table[column] == kEccColumnSyndrome[column];
  check(same, "column syndromes equal the specification's table (doc/ecc_code.rst)");
  check(arrangement == kEccCodeBits, "stored column arrangement: data bit i in column i, check bit j in 64 + j");

  // Distinct nonzero syndromes, unit vectors on the check columns, odd weight (Hsiao)
  bool distinct = true;
  bool odd = true;
  for (int a = 0; a < kEccCodeBits; a++) {
    odd = odd && (__builtin_popcount(kEccColumnSyndrome[a]) & 1);
    distinct = distinct && kEccColumnSyndrome[a] != 0;
    for (int b = a + 1; b < kEccCodeBits; b++) distinct = distinct && kEccColumnSyndrome[a] != kEccColumnSyndrome[b];
  }
  bool unit = true;
  for (int j = 0; j < kEccCheckBits; j++) unit = unit && kEccColumnSyndrome[kEccDataBits + j] == (1u << j);
  check(distinct && odd && unit, "syndromes distinct, of odd weight, check columns unit vectors");

  // Check bit j is the XOR of the data bits whose column syndrome has bit j set
  std::mt19937_64 random(5);
  bool parity = true;
  bool clean = true;
  for (int trial = 0; trial < 2000; trial++) {
    Bits data;
    for (uint32_t& word : data.word) word = static_cast<uint32_t>(random());
    data = data.masked(128);
    const Bits stored = ecc_encode(data, 2);
    for (int word = 0; word < 2; word++) {
      for (int j = 0; j < kEccCheckBits; j++) {
        bool bit = false;
        for (int i = 0; i < kEccDataBits; i++) {
          if ((kEccColumnSyndrome[i] >> j) & 1) bit ^= data.get(64 * word + i);
        }
        parity = parity && stored.get(72 * word + 64 + j) == bit;
      }
      for (int i = 0; i < kEccDataBits; i++) parity = parity && stored.get(72 * word + i) == data.get(64 * word + i);
    }
    const EccDecoded decoded = ecc_decode(stored, 2);
    clean = clean && decoded.data == data && !decoded.event() && !decoded.corrected() && !decoded.uncorrectable();
  }
  check(parity, "encoder: check bits are the XOR of the covered data bits, data bits in place");
  check(clean, "a written code word decodes with zero syndromes");

  // Every single-bit error in either code word is corrected with its column's syndrome
  Bits data;
  for (uint32_t& word : data.word) word = static_cast<uint32_t>(random());
  data = data.masked(128);
  const Bits stored = ecc_encode(data, 2);
  bool singles = true;
  for (int word = 0; word < 2; word++) {
    for (int column = 0; column < kEccCodeBits; column++) {
      Bits flipped = stored;
      flipped.set(72 * word + column, !flipped.get(72 * word + column));
      const EccDecoded decoded = ecc_decode(flipped, 2);
      const EccCodeStatus& hit = decoded.code[word];
      const EccCodeStatus& other = decoded.code[1 - word];
      singles = singles && hit.result == TMB_ECC_CORRECTED && hit.syndrome == kEccColumnSyndrome[column] &&
                other.result == TMB_ECC_NONE && other.syndrome == 0 && decoded.data == data &&
                ecc_syndrome_column(hit.syndrome) == column;
    }
  }
  check(singles, "every single-bit error corrected with the syndrome of its column (both code words)");

  // Every double-bit error in one code word is uncorrectable and returns the bits as read
  bool doubles = true;
  int pairs = 0;
  for (int word = 0; word < 2; word++) {
    for (int a = 0; a < kEccCodeBits; a++) {
      for (int b = a + 1; b < kEccCodeBits; b++) {
        Bits flipped = stored;
        flipped.set(72 * word + a, !flipped.get(72 * word + a));
        flipped.set(72 * word + b, !flipped.get(72 * word + b));
        const EccDecoded decoded = ecc_decode(flipped, 2);
        Bits as_read = data;
        if (a < 64) as_read.set(64 * word + a, !as_read.get(64 * word + a));
        if (b < 64) as_read.set(64 * word + b, !as_read.get(64 * word + b));
        doubles = doubles && decoded.code[word].result == TMB_ECC_UNCORRECTABLE && decoded.code[word].syndrome != 0 &&
                  decoded.code[1 - word].result == TMB_ECC_NONE && decoded.data == as_read;
        pairs++;
      }
    }
  }
  check(doubles && pairs == 2 * 72 * 71 / 2, "every double-bit error in one code word uncorrectable, data as read");

  // One error in each code word of a 144-bit row: both corrected
  Bits both = stored;
  both.set(5, !both.get(5));
  both.set(72 + 70, !both.get(72 + 70));
  const EccDecoded decoded = ecc_decode(both, 2);
  check(decoded.code[0].result == TMB_ECC_CORRECTED && decoded.code[1].result == TMB_ECC_CORRECTED &&
            decoded.data == data,
        "one error per code word: both corrected");
}

// NODE ECC STATE
static EccEvent ecc_event(int row, int result, bool test = false) {
  EccEvent event;
  event.slot = 2;
  event.row = row;
  event.test = test;
  event.code[0].result = result;
  event.code[0].syndrome = result == TMB_ECC_CORRECTED ? 0x07 : 0x03;
  return event;
}

static void ecc_state_cases() {
  EccNodeState state(1u << 2);
  check(state.log_functional && state.threshold == 0 && !state.alarm(), "ECC state after reset");

  // Counts and first-uncorrectable
  state.event(ecc_event(1, TMB_ECC_CORRECTED));
  state.event(ecc_event(2, TMB_ECC_UNCORRECTABLE));
  state.event(ecc_event(3, TMB_ECC_UNCORRECTABLE));
  check(state.arrays[2].corrected == 1 && state.arrays[2].uncorrectable == 2 && state.arrays[2].first_uncorrectable &&
            state.arrays[2].first_uncorrectable->row == 2 && state.alarm() && state.any_uncorrectable(),
        "counts, first-uncorrectable and alarm");
  check(state.log.size() == 3 && state.log[0].number == 0 && state.log[2].number == 2 && state.next_number == 3,
        "entries numbered as they enter the log");

  // Full log: one event waits in the holding register, the next is not logged
  for (int row = 4; row < 9; row++) state.event(ecc_event(row, TMB_ECC_CORRECTED));
  check(state.log.size() == 8 && !state.arrays[2].holding && state.arrays[2].not_logged == 0, "log of 8 full");
  state.event(ecc_event(9, TMB_ECC_CORRECTED));
  state.event(ecc_event(10, TMB_ECC_CORRECTED));
  check(state.arrays[2].holding && state.arrays[2].holding->row == 9 && state.arrays[2].not_logged == 1 &&
            state.arrays[2].corrected == 8,
        "held event and one not logged, both counted");

  // An absolute acknowledge: entries up to number 2 go, the held event enters the log
  EccNodeState late = state;
  const std::vector<uint32_t> words = state.read(2, TMB_ECC_ACK_VALID | 2u | (3u << TMB_ECC_MAX_SHIFT), false);
  check(words.size() == 6 + 2 * 3 && (words[0] & 15u) == 3 && ((words[0] >> 4) & 15u) == 5 &&
            (words[6] & 0xFFFFu) == 3 && state.log.size() == 6 && state.log.back().number == 8,
        "READ_ECC acknowledges through number 2, returns 3 of 5, then the held event enters as number 8");
  const std::vector<uint32_t> late_words = late.read(2, TMB_ECC_ACK_VALID | 2u | (3u << TMB_ECC_MAX_SHIFT), true);
  check(((late_words[0] >> 4) & 15u) == 6 && (late_words[2] >> 16) == 9 && late == state,
        "with the held event entering first the read counts 6 entries, and the states agree");
  const std::vector<uint32_t> again = state.read(2, TMB_ECC_ACK_VALID | 2u, false);
  check(((again[0] >> 4) & 15u) == 6, "an acknowledge of a number no longer in the log removes nothing");
  check(words[1] == (8u | (2u << 16)) && (words[2] & 0xFFFFu) == 1 && (words[4] & 1u) && (words[4] >> 20) == 2,
        "counts, not logged, and first-uncorrectable with its valid bit");
  EccEvent entry = EccEvent::from_words(words[6], words[7]);
  check(entry == state.log.front().event, "entry words round trip");

  // Functional events while logging is off are counted and not logged
  state.set(1u << 2, 0, 0);
  const size_t before = state.log.size();
  state.event(ecc_event(11, TMB_ECC_CORRECTED));
  state.event(ecc_event(12, TMB_ECC_CORRECTED, true));
  check(state.arrays[2].corrected == 10 && state.log.size() == before + 1 && state.log.back().event.test &&
            state.arrays[2].not_logged == 1,
        "functional event with logging off counted and not logged; a test event logged");

  // Threshold
  state.clear(1u << 2);
  check(state.arrays[2].corrected == 0 && state.log.empty() && !state.arrays[2].first_uncorrectable && !state.alarm() &&
            state.next_number == 10,
        "CLEAR_ECC empties the log and counts, the event number goes on");
  state.set(1u << 2, TMB_ECC_LOG_FUNCTIONAL | (2u << 16), 0);
  state.event(ecc_event(1, TMB_ECC_CORRECTED));
  check(!state.alarm(), "one corrected below a threshold of 2");
  state.event(ecc_event(1, TMB_ECC_CORRECTED));
  check(state.alarm() && !state.any_uncorrectable(), "alarm at the threshold");

  // Injection: a next-write setting is taken by the first write it applies to
  const uint32_t once = TMB_INJECT_VALID0 | 5u | (TMB_INJECT_ONCE << TMB_INJECT_MODE_SHIFT) | TMB_INJECT_FUNCTIONAL;
  state.set(1u << 2, TMB_ECC_LOG_FUNCTIONAL, once);
  check(!state.write(2, true).any(), "a functional-only setting ignores test writes");
  const Bits flips = state.write(2, false);
  check(flips.get(5) && flips.popcount() == 1 && state.arrays[2].injection.mode == TMB_INJECT_OFF &&
            state.arrays[2].injection.column[0] == 5 && !state.write(2, false).any(),
        "a next-write setting inverts one write, then reads mode 0");
  state.set(1u << 2, TMB_ECC_LOG_FUNCTIONAL,
            TMB_INJECT_VALID0 | 5u | TMB_INJECT_VALID1 | (70u << 16) | (TMB_INJECT_ALWAYS << TMB_INJECT_MODE_SHIFT) | TMB_INJECT_TEST);
  check(state.write(2, true).popcount() == 2 && state.write(2, true).popcount() == 2, "every-write setting stays");
  state.set(1u << 2, TMB_ECC_LOG_FUNCTIONAL,
            TMB_INJECT_VALID0 | 9u | TMB_INJECT_VALID1 | (9u << 16) | (TMB_INJECT_ALWAYS << TMB_INJECT_MODE_SHIFT) | TMB_INJECT_TEST);
  const Bits twice = state.write(2, true);
  check(twice.get(9) && twice.popcount() == 1, "two valid equal positions invert that bit once");
  state.clear(1u << 2);
  check(state.arrays[2].injection.word() == 0, "CLEAR_ECC zeroes the injection setting, positions included");
}

// ECC COMMANDS AND THE ECC VIEW
static void ecc_command_cases() {
  const BuildConfig build = BuildConfig::small();
  Model model(build);
  NodeModel& node = *model.nodes[1];
  auto send = [&](uint32_t slots, uint32_t opcode, std::vector<uint32_t> payload) {
    return node.execute(Packet::request(tmb_route_unicast(1, slots), opcode, 0, std::move(payload)));
  };
  check(send(1u << 0, TMB_OP_SET_ECC, {1, 0}).status() == TMB_ST_PARAM_ERROR, "SET_ECC of a non-ECC slot");
  check(send(1u << 2, TMB_OP_SET_ECC, {1, 3u << TMB_INJECT_MODE_SHIFT}).status() == TMB_ST_PARAM_ERROR, "mode 3");
  check(send(1u << 2, TMB_OP_SET_ECC, {1, 72u}).status() == TMB_ST_PARAM_ERROR, "position 72 without valid bit");
  check(send(1u << 2, TMB_OP_SET_ECC, {1, 71u << 16}).status() == TMB_ST_OK, "position 71 on a 72-bit array");
  check(send(1u << 2, TMB_OP_SET_ECC, {3, 0}).status() == TMB_ST_PARAM_ERROR, "SET_ECC reserved bit of word 0");
  check(send(1u << 2, TMB_OP_SET_ECC, {1, 1u << 30}).status() == TMB_ST_PARAM_ERROR, "SET_ECC reserved bit of word 1");
  check(send(1u << 2, TMB_OP_SET_ECC, {1}).status() == TMB_ST_PARAM_ERROR, "SET_ECC length");
  const Packet refused = send((1u << 2) | 1u, TMB_OP_CLEAR_ECC, {});
  check(refused.status() == TMB_ST_PARAM_ERROR && refused.payload == std::vector<uint32_t>({0x50u, 0u}),
        "CLEAR_ECC naming a non-ECC slot refused for every slot");
  check(send(1u << 2, TMB_OP_CLEAR_ECC, {0}).status() == TMB_ST_PARAM_ERROR, "CLEAR_ECC length");
  check(send(1u << 2, TMB_OP_READ_ECC, {1u << 17}).status() == TMB_ST_PARAM_ERROR, "READ_ECC reserved bit");
  const Packet read = send(1u << 2, TMB_OP_READ_ECC, {0});
  check(read.status() == TMB_ST_OK && read.payload.size() == 6 && read.payload[0] == TMB_ECC_RESPONSE_LOGGING &&
            read.payload[3] == (71u << 16),
        "READ_ECC of an empty log");
  check(send(1u << 2, TMB_OP_SET_ECC, {1, 0}).payload == std::vector<uint32_t>({0x4u, 1u}), "SET_ECC flag and count words");

  // START: bit 6 needs an ECC array and the repaired view
  std::vector<uint32_t> alg = march_c_minus();
  std::vector<uint32_t> config{static_cast<uint32_t>(alg.size())};
  config.insert(config.end(), alg.begin(), alg.end());
  check(send(0, TMB_OP_CONFIG_ALG, config).status() == TMB_ST_OK, "config march c-");
  check(send(1u << 0, TMB_OP_START, {TMB_START_ECC_VIEW, 0}).status() == TMB_ST_PARAM_ERROR, "ECC view of a non-ECC array");
  check(send(1u << 2, TMB_OP_START, {TMB_START_ECC_VIEW | TMB_START_RAW_VIEW, 0}).status() == TMB_ST_PARAM_ERROR,
        "ECC view with the raw view");
  check(send(1u << 2, TMB_OP_START, {1u << 7, 0}).status() == TMB_ST_PARAM_ERROR, "START bit 7 reserved");
}

static void ecc_view_cases() {
  const BuildConfig build = BuildConfig::small();
  FaultyMemory* memory = nullptr;
  Model model(build, [&](int array, bool spare, int depth, int width) -> std::unique_ptr<ArrayMemory> {
    if (array == 2 && !spare) {
      auto faulty = std::make_unique<FaultyMemory>(depth, width);
      memory = faulty.get();
      return faulty;
    }
    return std::make_unique<IdealMemory>(depth, width, static_cast<uint32_t>(array * 2 + spare));
  });
  NodeModel& node = *model.nodes[0];
  ArrayModel& array = *node.arrays[2];
  auto send = [&](uint32_t slots, uint32_t opcode, std::vector<uint32_t> payload) {
    return node.execute(Packet::request(tmb_route_unicast(0, slots), opcode, 0, std::move(payload)));
  };
  std::vector<uint32_t> alg = march_c_minus();
  std::vector<uint32_t> config{static_cast<uint32_t>(alg.size())};
  config.insert(config.end(), alg.begin(), alg.end());
  send(0, TMB_OP_CONFIG_ALG, config);
  const uint32_t diagnosis_ecc = TMB_START_DIAGNOSIS | TMB_START_ECC_VIEW;

  // A stuck data column: every read of the row that expects the other value is corrected, no fail
  memory->stick(5, 10, true);
  check(send(1u << 2, TMB_OP_START, {diagnosis_ecc, 0}).status() == TMB_ST_OK && array.state == TMB_ARRAY_DONE,
        "ECC-view March C- runs");
  check(array.stream.empty() && node.ecc.arrays[2].corrected == 3 && node.ecc.arrays[2].uncorrectable == 0 &&
            node.ecc.log.size() == 3 && node.ecc.log[0].event.test && node.ecc.log[0].event.row == 5 &&
            node.ecc.log[0].event.code[0].syndrome == kEccColumnSyndrome[10],
        "stuck data bit: three corrected reads logged as test events, no fail record");
  const Packet status = send(0, TMB_OP_READ_STATUS, {});
  check(status.payload.size() == 21 && ((status.payload[1 + 5 * 2] >> 7) & 1u) && !(status.payload[0] & TMB_NODE_ECC_ALARM),
        "READ_STATUS shows the ECC view and no alarm");

  // A second stuck column in the same code word: the reads of zeros are uncorrectable and fail. The
  // testbench's view of the run's end is what lets the array start again.
  memory->stick(5, 20, true);
  array.in_flight = false;
  send(1u << 2, TMB_OP_CLEAR_STATUS, {});
  send(1u << 2, TMB_OP_CLEAR_ECC, {});
  check(send(1u << 2, TMB_OP_START, {diagnosis_ecc, 0}).status() == TMB_ST_OK && !array.stream.empty(),
        "two stuck columns in one code word fail");
  bool uncorrectable = true;
  for (const Record& record : array.stream) {
    const std::vector<uint32_t> words = record.words();
    uncorrectable = uncorrectable && record.row == 5 && record.ecc_result[0] == TMB_ECC_UNCORRECTABLE &&
                    ((words[0] >> 12) & 3u) == TMB_ECC_UNCORRECTABLE && (words[6] & 0xFFu) != 0 &&
                    Record::from_words(words.data()) == record;
  }
  check(uncorrectable && node.ecc.any_uncorrectable() && node.ecc.alarm() && node.ecc.arrays[2].first_uncorrectable,
        "uncorrectable records carry result and check syndrome; the alarm is up");

  // Injection of one column on every test write: every read corrected, nothing fails
  memory = nullptr;
  Model clean(build);
  NodeModel& fresh = *clean.nodes[0];
  auto send_clean = [&](uint32_t slots, uint32_t opcode, std::vector<uint32_t> payload) {
    return fresh.execute(Packet::request(tmb_route_unicast(0, slots), opcode, 0, std::move(payload)));
  };
  send_clean(0, TMB_OP_CONFIG_ALG, config);
  send_clean(1u << 2, TMB_OP_SET_ECC,
             {TMB_ECC_LOG_FUNCTIONAL, TMB_INJECT_VALID0 | 66u | (TMB_INJECT_ALWAYS << TMB_INJECT_MODE_SHIFT) | TMB_INJECT_TEST});
  check(send_clean(1u << 2, TMB_OP_START, {diagnosis_ecc | (TMB_BG_CHECKERBOARD << TMB_START_BACKGROUND_SHIFT), 0})
                .status() == TMB_ST_OK &&
            fresh.arrays[2]->stream.empty() && fresh.ecc.arrays[2].corrected == 5 * 1024 &&
            fresh.ecc.arrays[2].not_logged == 5 * 1024 - 9,
        "one injected check column on every test write: 5N corrected reads, 8 logged and one held");

  // A next-write injection of two columns: the first row written is uncorrectable until rewritten
  fresh.arrays[2]->in_flight = false;
  send_clean(1u << 2, TMB_OP_CLEAR_STATUS, {});
  send_clean(1u << 2, TMB_OP_CLEAR_ECC, {});
  send_clean(1u << 2, TMB_OP_SET_ECC,
             {TMB_ECC_LOG_FUNCTIONAL,
              TMB_INJECT_VALID0 | 1u | TMB_INJECT_VALID1 | (2u << 16) | (TMB_INJECT_ONCE << TMB_INJECT_MODE_SHIFT) | TMB_INJECT_TEST});
  send_clean(1u << 2, TMB_OP_START, {diagnosis_ecc, 0});
  const std::vector<Record>& stream = fresh.arrays[2]->stream;
  check(stream.size() == 1 && stream[0].row == 0 && stream[0].element == 1 && fresh.ecc.arrays[2].uncorrectable == 1 &&
            fresh.ecc.arrays[2].injection.mode == TMB_INJECT_OFF,
        "a next-write injection hits the first test write only: one uncorrectable read of row 0");
}

// ECC TRACKER: placements of events, writes and commands within their spans
static EccItem tracked_event(uint64_t low, uint64_t high, int row) {
  EccItem item;
  item.low = low;
  item.high = high;
  item.alternatives = {{ecc_event(row, TMB_ECC_CORRECTED)}};
  return item;
}

static void ecc_tracker_cases() {
  const uint32_t route = tmb_route_unicast(0, 1u << 2);
  auto read_response = [](EccNodeState state) {
    return Packet::response(0, TMB_OP_READ_ECC, 0, TMB_ST_OK, state.read(2, 0, false));
  };

  // Ten events reach the log in cycles 100 to 112; a READ_ECC queued at 95 and answered at 120 may see
  // any number of them, one answered at 104 at most the four that can have come by then
  bool prefixes = true;
  for (int seen = 0; seen <= 10; seen++) {
    EccTracker tracker(0, 1u << 2);
    for (int i = 0; i < 10; i++) tracker.add_event(tracked_event(100 + i, 103 + i, i));
    const uint64_t id = tracker.add_command(Packet::request(route, TMB_OP_READ_ECC, 0, {0}), 95);
    EccNodeState state(1u << 2);
    for (int i = 0; i < seen; i++) state.event(ecc_event(i, TMB_ECC_CORRECTED));
    tracker.answer(id, read_response(state), 120);
    prefixes = prefixes && tracker.take_errors().empty() && tracker.hypotheses() == 1;
  }
  check(prefixes, "tracker: a READ_ECC may see any prefix of the events its span allows, and fixes it");
  {
    EccTracker tracker(0, 1u << 2);
    for (int i = 0; i < 10; i++) tracker.add_event(tracked_event(100 + i, 103 + i, i));
    const uint64_t id = tracker.add_command(Packet::request(route, TMB_OP_READ_ECC, 0, {0}), 95);
    EccNodeState state(1u << 2);
    for (int i = 0; i < 5; i++) state.event(ecc_event(i, TMB_ECC_CORRECTED));
    tracker.answer(id, read_response(state), 104);
    check(!tracker.take_errors().empty(), "tracker: an event that cannot have come before the answer is refused");
  }

  // An event counted in cycle 100 waits a clock in its holding register. A READ_ECC decoded from 101 on
  // may count it without its entry and without its number, one decoded from 102 on must return it, and
  // no READ_ECC gives its number without returning it.
  auto held_read = [&](uint64_t queued, int variant) {
    EccTracker tracker(0, 1u << 2);
    tracker.add_event(tracked_event(100, 100, 0));
    const uint64_t id = tracker.add_command(Packet::request(route, TMB_OP_READ_ECC, 0, {0}), queued);
    EccNodeState state(1u << 2);
    state.count(ecc_event(0, TMB_ECC_CORRECTED));
    if (variant > 0) state.settle(1u << 2);
    std::vector<uint32_t> words = state.read(2, 0, false);
    if (variant == 2) {
      words.resize(6);
      words[0] &= ~0xFFu;
    }
    tracker.answer(id, Packet::response(0, TMB_OP_READ_ECC, 0, TMB_ST_OK, words), 130);
    return tracker.take_errors().empty();
  };
  check(held_read(101, 0) && held_read(101, 1) && !held_read(101, 2),
        "tracker: a READ_ECC in the clock after an event may count it before its entry enters the log");
  check(!held_read(102, 0) && held_read(102, 1) && !held_read(102, 2),
        "tracker: a READ_ECC two clocks after an event returns its entry");
  {
    EccTracker tracker(0, 1u << 2);
    tracker.add_event(tracked_event(100, 100, 0));
    const uint64_t id = tracker.add_command(Packet::request(route, TMB_OP_SET_ECC, 0, {1, 0}), 101);
    tracker.answer(id, Packet::response(0, TMB_OP_SET_ECC, 0, TMB_ST_OK, {4, 1}), 110);
    tracker.advance(120);
    check(tracker.take_errors().empty() && tracker.settled(),
          "tracker: a SET_ECC while an entry may still be held leaves one placement");
  }

  // SET_ECC arms a next-write injection somewhere between 100 and 125: exactly one later write inverts
  for (int variant = 0; variant < 3; variant++) {
    EccTracker tracker(0, 1u << 2);
    const uint32_t injection =
        TMB_INJECT_VALID0 | 3u | (TMB_INJECT_ONCE << TMB_INJECT_MODE_SHIFT) | TMB_INJECT_FUNCTIONAL;
    const uint64_t id = tracker.add_command(Packet::request(route, TMB_OP_SET_ECC, 0, {1, injection}), 100);
    Bits flips;
    flips.set(3, true);
    for (uint64_t cycle = 100; cycle < 140; cycle++) {
      EccItem write;
      write.low = write.high = cycle;
      write.slot = 2;
      const bool inverted = (variant == 0 && cycle == 115) || (variant == 1 && (cycle == 115 || cycle == 116)) ||
                            (variant == 2 && cycle == 135);
      if (inverted) write.flips = flips;
      tracker.add_write(write);
    }
    tracker.answer(id, Packet::response(0, TMB_OP_SET_ECC, 0, TMB_ST_OK, {4, 1}), 125);
    tracker.advance(200);
    const bool refused = !tracker.take_errors().empty();
    if (variant == 0) {
      check(!refused && tracker.settled() && tracker.state().arrays[2].injection.mode == TMB_INJECT_OFF,
            "tracker: a next-write injection taken by one write after the SET_ECC");
    } else {
      check(refused, variant == 1 ? "tracker: a next-write injection taken twice is refused"
                                  : "tracker: a write after the answer that missed the injection is refused");
    }
  }

  // READ_STATUS polls during a long run filter the placements without multiplying them
  {
    EccTracker tracker(0, 1u << 2);
    for (int i = 0; i < 5000; i++) {
      EccItem item = tracked_event(1000, kOpenEnd, i % 1024);
      item.run = 2;
      tracker.add_event(item);
    }
    bool quiet = true;
    for (int poll = 0; poll < 10; poll++) {
      const uint64_t id = tracker.add_command(Packet::request(tmb_route_unicast(0, 0), TMB_OP_READ_STATUS, 0, {}), 2000 + 400 * poll);
      std::vector<uint32_t> words(21, 0);
      tracker.answer(id, Packet::response(0, TMB_OP_READ_STATUS, 0, TMB_ST_OK, words), 2100 + 400 * poll);
      quiet = quiet && tracker.hypotheses() == 1 && tracker.take_errors().empty();
    }
    const uint64_t id = tracker.add_command(Packet::request(tmb_route_unicast(0, 0), TMB_OP_READ_STATUS, 0, {}), 7000);
    std::vector<uint32_t> words(21, 0);
    words[0] = TMB_NODE_ECC_ALARM;
    tracker.answer(id, Packet::response(0, TMB_OP_READ_STATUS, 0, TMB_ST_OK, words), 7100);
    check(quiet && !tracker.take_errors().empty(), "tracker: READ_STATUS polls keep one placement, and a false alarm bit is refused");
  }

  // CLEAR_ECC placed among events; the READ_ECC behind it decides where
  {
    EccTracker tracker(0, 1u << 2);
    for (int i = 0; i < 4; i++) tracker.add_event(tracked_event(10 + i, 13 + i, i));
    tracker.advance(50);
    const uint64_t clear = tracker.add_command(Packet::request(route, TMB_OP_CLEAR_ECC, 0, {}), 60);
    for (int i = 4; i < 8; i++) tracker.add_event(tracked_event(60 + i, 63 + i, i));
    const uint64_t read = tracker.add_command(Packet::request(route, TMB_OP_READ_ECC, 0, {0}), 70);
    tracker.answer(clear, Packet::response(0, TMB_OP_CLEAR_ECC, 0, TMB_ST_OK, {4, 1}), 80);
    const bool open = tracker.hypotheses() > 1;
    EccNodeState state(1u << 2);
    for (int i = 0; i < 6; i++) state.event(ecc_event(i, TMB_ECC_CORRECTED));
    state.clear(1u << 2);
    for (int i = 6; i < 8; i++) state.event(ecc_event(i, TMB_ECC_CORRECTED));
    tracker.answer(read, read_response(state), 90);
    tracker.advance(200);
    check(open && tracker.take_errors().empty() && tracker.settled() && tracker.state().next_number == 8,
          "tracker: the READ_ECC after a CLEAR_ECC fixes which events came before the clear");
  }

  // An event counted in cycle 100 and a CLEAR_ECC decoded in 101 (answered at 102) or in 102 (answered
  // at 103). In 101 the entry is still held and is emptied without a number, so the READ_ECC behind the
  // clear shows the next number 0. In 102 the entry entered the log in 101 and took number 0.
  auto held_clear = [&](uint64_t decode, bool numbered) {
    EccTracker tracker(0, 1u << 2);
    tracker.add_event(tracked_event(100, 100, 0));
    const uint64_t clear = tracker.add_command(Packet::request(route, TMB_OP_CLEAR_ECC, 0, {}), decode);
    const uint64_t read = tracker.add_command(Packet::request(route, TMB_OP_READ_ECC, 0, {0}), decode + 5);
    tracker.answer(clear, Packet::response(0, TMB_OP_CLEAR_ECC, 0, TMB_ST_OK, {4, 1}), decode + 1);
    EccNodeState state(1u << 2);
    if (numbered) state.event(ecc_event(0, TMB_ECC_CORRECTED));
    state.clear(1u << 2);
    tracker.answer(read, read_response(state), decode + 20);
    tracker.advance(decode + 40);
    return tracker.take_errors().empty() && tracker.settled() && tracker.state().next_number == (numbered ? 1 : 0);
  };
  check(held_clear(101, false) && !held_clear(101, true),
        "tracker: an entry still held in the decode clock of CLEAR_ECC is emptied and takes no number");
  check(held_clear(102, true) && !held_clear(102, false),
        "tracker: an entry that entered the log before the decode clock of CLEAR_ECC keeps its number");
}

static void crc_cases() {
  // "123456789" as bytes is the standard check value 0xCBF43926; here 8 bytes "12345678"
  uint32_t crc = packet_crc({0x34333231u, 0x38373635u});
  check(crc == 0x9AE0DAAFu, "crc of 12345678");
}

static void bound_cases() {
  // Sixteen identical arrays of which thirteen fit: the wave term decides
  std::vector<ArrayRun> runs(16, ArrayRun{76, 1000});
  uint32_t budget = 1000;
  uint64_t bound = lower_bound(runs, budget);
  check(bound == 2000, "wave term of sixteen arrays, thirteen per wave");
  std::vector<int> ranks = pack_ranks(runs, budget);
  uint64_t span = schedule_makespan(runs, budget, ranks);
  check(span >= bound && span <= bound * 11 / 10, "identical arrays scheduled within 110%");
}

static void march_cases() {
  BuildConfig build = BuildConfig::small();
  Model model(build);
  NodeModel& node = *model.nodes[0];
  std::vector<uint32_t> alg = march_c_minus();
  std::vector<uint32_t> config{static_cast<uint32_t>(alg.size())};
  config.insert(config.end(), alg.begin(), alg.end());
  Packet response = node.execute(Packet::request(tmb_route_unicast(0, 0), TMB_OP_CONFIG_ALG, 0, config));
  check(response.status() == TMB_ST_OK, "config march c-");
  response = node.execute(Packet::request(tmb_route_unicast(0, 1), TMB_OP_START, 1, {TMB_START_DIAGNOSIS, 0}));
  check(response.status() == TMB_ST_OK, "start");
  check(node.arrays[0]->state == TMB_ARRAY_DONE && node.arrays[0]->stream.empty(), "fault-free march c-");
  check(algorithm_cycles(alg, 4096) == 40960, "march c- is 10N");

  // Stuck-at 0 at row 5 bit 3 of node 1 slot 3 (1R1W, 16 bits)
  Model faulty(build, [](int array, bool spare, int depth, int width) -> std::unique_ptr<ArrayMemory> {
    if (array == 7 && !spare) return std::make_unique<StuckMemory>(depth, width, 5, 3, false);
    return std::make_unique<IdealMemory>(depth, width, 3);
  });
  NodeModel& node1 = *faulty.nodes[1];
  node1.execute(Packet::request(tmb_route_unicast(1, 0), TMB_OP_CONFIG_ALG, 0, config));
  node1.execute(Packet::request(tmb_route_unicast(1, 8), TMB_OP_START, 1, {TMB_START_DIAGNOSIS, 0}));
  const ArrayModel& array = *node1.arrays[3];
  // r1 fails in elements 2 and 4: two records
  check(array.stream.size() == 2, "stuck-at 0 gives two records");
  if (array.stream.size() == 2) {
    check(array.stream[0].element == 2 && array.stream[0].op == 0 && array.stream[0].row == 5,
          "first record position");
    check(array.stream[0].syndrome.word[0] == 8u, "syndrome bit 3");
  }
  check(array.fail_rows == 2 && array.fail_cols() == 1 && array.fail_reads == 2, "counters");

  // Raw view: the same fault is also seen with spare columns in the width
  node1.execute(Packet::request(tmb_route_unicast(1, 8), TMB_OP_CLEAR_STATUS, 2, {}));
  node1.execute(Packet::request(tmb_route_unicast(1, 8), TMB_OP_START, 3, {TMB_START_DIAGNOSIS | TMB_START_RAW_VIEW, 0}));
  check(array.stream.size() == 2, "raw view records");
}

static void stop_cases() {
  BuildConfig build = BuildConfig::small();
  Model model(build);
  NodeModel& node = *model.nodes[0];
  auto request = [](uint32_t slots, uint32_t opcode, uint32_t seq, std::vector<uint32_t> payload) {
    return Packet::request(tmb_route_unicast(0, slots), opcode, seq, std::move(payload));
  };
  std::vector<uint32_t> config{2u, tmb_march_element(TMB_ORDER_UP, 1, std::vector<uint32_t>{2}.data()),
                               tmb_march_element(TMB_ORDER_UP, 1, std::vector<uint32_t>{0}.data())};
  node.execute(request(0, TMB_OP_CONFIG_ALG, 0, config));
  check(node.operations(0) == 128 && node.operations(3) == 256, "operations of w0, r0 on 64 and 128 words");

  // Idle array, then a run whose last operation is still to be issued
  Packet response = node.execute(request(1, TMB_OP_STOP, 1, {}));
  check(response.status() == TMB_ST_STATE_ERROR && response.payload == std::vector<uint32_t>{0x10u, 0u},
        "STOP of an idle array refused");
  node.execute(request(1, TMB_OP_START, 2, {0, 0}));
  response = node.execute(request(1, TMB_OP_STOP, 3, {}));
  check(response.status() == TMB_ST_OK && response.payload == std::vector<uint32_t>{1u, 1u} &&
            node.arrays[0]->visible_state() == TMB_ARRAY_STOPPED,
        "STOP before the last operation acts");
  response = node.execute(request(1, TMB_OP_RESUME, 4, {}));
  check(response.status() == TMB_ST_OK && node.arrays[0]->visible_state() == TMB_ARRAY_DONE, "RESUME finishes the run");

  // Last operation issued by the decode clock: refused, no effect
  response = node.stop(request(1, TMB_OP_STOP, 5, {}), 1u);
  check(response.status() == TMB_ST_STATE_ERROR && response.payload == std::vector<uint32_t>{0x10u, 0u} &&
            !node.arrays[0]->timing_stopped && node.arrays[0]->stop_cause == TMB_STOP_NONE,
        "STOP after the last operation refused without effect");

  // Two slots, one of them finished: refused for both
  node.arrays[0]->in_flight = false;
  node.execute(request(9, TMB_OP_START, 6, {0, 0}));
  response = node.stop(request(9, TMB_OP_STOP, 7, {}), 1u);
  check(response.status() == TMB_ST_STATE_ERROR && response.payload == std::vector<uint32_t>{0x90u, 0u} &&
            !node.arrays[0]->timing_stopped && !node.arrays[3]->timing_stopped,
        "STOP of two slots refused as a whole");

  // A run of pauses alone has no operation to stop before
  Model paused(build);
  NodeModel& quiet = *paused.nodes[0];
  quiet.execute(request(0, TMB_OP_CONFIG_ALG, 0, {1u, TMB_ELEMENT_PAUSE | 100u}));
  quiet.execute(request(1, TMB_OP_START, 1, {0, 0}));
  response = quiet.execute(request(1, TMB_OP_STOP, 2, {}));
  check(quiet.operations(0) == 0 && response.status() == TMB_ST_STATE_ERROR, "STOP of a pause-only run refused");
}

// Two breakpoints on one read of row 'row', and a clear after the run
static void breakpoint_cases() {
  BuildConfig build = BuildConfig::small();
  auto request = [](uint32_t slots, uint32_t opcode, std::vector<uint32_t> payload) {
    static uint32_t seq = 0;
    return Packet::request(tmb_route_unicast(0, slots), opcode, seq++, std::move(payload));
  };
  auto address_bp = [](uint32_t index, int row) { return std::vector<uint32_t>{index, static_cast<uint32_t>(row), 0xFFFu}; };
  auto data_bp = [](uint32_t index, int row) {
    std::vector<uint32_t> payload{index | TMB_BP_DATA_COMPARE, static_cast<uint32_t>(row), 0xFFFu};
    payload.resize(TMB_BP_WORDS_DATA, 0);
    return payload;
  };
  const uint32_t up_w0 = tmb_march_element(TMB_ORDER_UP, 1, std::vector<uint32_t>{2}.data());
  const uint32_t up_r0 = tmb_march_element(TMB_ORDER_UP, 1, std::vector<uint32_t>{0}.data());
  struct Case {
    const char* name;
    bool data0;
    bool data1;
  };
  const Case cases[] = {{"data compare on 0, address on 1", true, false},
                        {"address on 0, data compare on 1", false, true},
                        {"address on both", false, false}};
  for (const Case& item : cases) {
    for (int row : {17, 63}) {
      Model model(build);
      NodeModel& node = *model.nodes[0];
      ArrayModel& array = *node.arrays[0];
      const std::string name = std::string(item.name) + ", row " + std::to_string(row);
      node.execute(request(0, TMB_OP_CONFIG_ALG, {1u, up_w0}));
      node.execute(request(1, TMB_OP_START, {TMB_START_RAW_VIEW, 0}));
      array.in_flight = false;  // the testbench saw DONE
      node.execute(request(1, TMB_OP_CLEAR_STATUS, {}));
      node.execute(request(0, TMB_OP_CONFIG_ALG, {1u, up_r0}));
      node.execute(request(0, TMB_OP_SET_BP, item.data0 ? data_bp(0, row) : address_bp(0, row)));
      node.execute(request(0, TMB_OP_SET_BP, item.data1 ? data_bp(1, row) : address_bp(1, row)));
      const Packet started = node.execute(request(1, TMB_OP_START, {TMB_START_RAW_VIEW, 0}));
      const bool last = row == build.slot[0].depth - 1;
      const uint32_t state = last ? TMB_ARRAY_DONE : TMB_ARRAY_STOPPED;
      const int point_row = last ? 0 : row + 1;
      check(started.status() == TMB_ST_OK && array.state == state && array.stop_cause == TMB_STOP_BREAKPOINT0 &&
                array.stop_element == 0 && array.stop_op == 0 && array.stop_row == point_row,
            name + ": breakpoint 0 is the cause, stop point after the read");
    }
  }

  // CLEAR_STATUS leaves the slot's words as a reset does
  Model model(build);
  NodeModel& node = *model.nodes[0];
  const std::vector<uint32_t> reset_words = node.arrays[0]->status_words();
  node.execute(request(0, TMB_OP_CONFIG_ALG, {1u, up_w0}));
  node.execute(request(0, TMB_OP_SET_BP, address_bp(0, 5)));
  node.execute(request(1, TMB_OP_START, {TMB_START_RAW_VIEW | TMB_START_STOP_ON_FAIL, 0}));
  const bool stopped = node.arrays[0]->state == TMB_ARRAY_STOPPED;
  const Packet cleared = node.execute(request(1, TMB_OP_CLEAR_STATUS, {}));
  check(stopped && cleared.status() == TMB_ST_OK && reset_words == std::vector<uint32_t>(5, 0) &&
            node.arrays[0]->status_words() == reset_words,
        "slot words of a stopped array after CLEAR_STATUS equal those after reset");
  node.execute(request(0, TMB_OP_CLEAR_BP, {1}));
  node.execute(request(1, TMB_OP_START, {TMB_START_DIAGNOSIS, 0}));
  const bool done = node.arrays[0]->state == TMB_ARRAY_DONE && node.arrays[0]->status_words() != reset_words;
  node.arrays[0]->in_flight = false;
  const Packet done_cleared = node.execute(request(1, TMB_OP_CLEAR_STATUS, {}));
  check(done && done_cleared.status() == TMB_ST_OK && node.arrays[0]->status_words() == reset_words,
        "slot words of a done array after CLEAR_STATUS equal those after reset");
}

static void framer_cases() {
  BuildConfig build = BuildConfig::small();
  Model model(build);
  Packet nop = Packet::request(tmb_route_unicast(0, 0), TMB_OP_NOP, 0, {});
  std::vector<Packet> responses = model.receive_packet(0, nop);
  check(responses.size() == 1 && responses[0].status() == TMB_ST_OK, "nop accepted");

  // Duplicate of the previous packet
  responses = model.receive_packet(0, nop);
  check(responses.size() == 1 && responses[0].status() == TMB_ST_DUPLICATE, "duplicate");

  // Bad CRC
  std::vector<uint32_t> words = Packet::request(tmb_route_unicast(0, 0), TMB_OP_NOP, 1, {}).frame();
  words.back() ^= 1;
  responses = model.receive(0, words);
  check(responses.size() == 1 && responses[0].status() == TMB_ST_CRC_ERROR, "crc error");

  // A false sync followed by a real packet in its header words
  std::vector<uint32_t> good = Packet::request(tmb_route_unicast(0, 0), TMB_OP_NOP, 1, {}).frame();
  std::vector<uint32_t> stream{TMB_SYNC_WORD, 0xFFFFFFFFu};
  stream.insert(stream.end(), good.begin(), good.end());
  responses = model.receive(0, stream);
  check(responses.size() == 2 && responses[0].status() == TMB_ST_HEADER_ERROR && responses[1].status() == TMB_ST_OK,
        "rehunt after a false sync");

  // After a reset, 255 is a sequence error
  model.tap_reset();
  responses = model.receive_packet(1, Packet::request(tmb_route_unicast(0, 0), TMB_OP_NOP, 255, {}));
  check(responses.size() == 1 && responses[0].status() == TMB_ST_SEQ_ERROR, "seq 255 after reset");

  // Address errors
  responses = model.receive_packet(0, Packet::request(tmb_route_unicast(9, 0), TMB_OP_NOP, 2, {}));
  check(responses.size() == 1 && responses[0].status() == TMB_ST_ADDR_ERROR, "node out of range");
  responses = model.receive_packet(0, Packet::request(tmb_route_multicast(0xF, 1), TMB_OP_READ_FAIL, 2, {0}));
  check(responses.size() == 1 && responses[0].status() == TMB_ST_ADDR_ERROR, "multicast read");
  responses = model.receive_packet(0, Packet::request(tmb_route_multicast(0xF, 0), TMB_OP_NOP, 2, {}));
  check(responses.size() == 1 && responses[0].status() == TMB_ST_OK && responses[0].payload.size() == 3 &&
            responses[0].payload[0] == 0xF,
        "merged nop");
}

static Record cell(bool spare, int row, std::vector<int> columns) {
  Record record;
  record.spare = spare;
  record.row = row;
  for (int column : columns) record.syndrome.set(column, true);
  return record;
}

static void repair_cases() {
  const int width = 16;
  // A dead main row that also fails in both spare columns, and a dead data column
  std::vector<Record> stream;
  std::vector<int> all;
  for (int column = 0; column < width + 2; column++) all.push_back(column);
  stream.push_back(cell(false, 7, all));
  for (int row = 0; row < 64; row++) {
    if (row != 7) stream.push_back(cell(false, row, {3}));
  }
  RepairSolution solution = solve_repair(stream, width);
  check(solution.repairable && solution.rows_used == 1 && solution.cols_used == 1,
        "dead row and dead column repaired with one of each");
  check(repair_covers(stream, width, solution.repair), "solution covers");

  // Three dead rows and three dead columns cannot be repaired
  std::vector<Record> hopeless;
  for (int row : {1, 2, 3}) hopeless.push_back(cell(false, row, {row + 5}));
  for (int row : {10, 11, 12}) hopeless.push_back(cell(false, row, {row}));
  check(!solve_repair(hopeless, width).repairable, "six scattered fails are unrepairable");

  // A failing spare row is used only where its failing column is replaced
  std::vector<Record> spare_case{cell(false, 4, {2}), cell(false, 9, {5}), cell(false, 20, {8}), cell(true, 0, {11})};
  RepairSolution spare_solution = solve_repair(spare_case, width);
  check(spare_solution.repairable && repair_covers(spare_case, width, spare_solution.repair),
        "failing spare row avoided or covered");
  RepairRegister bad;
  bad.row_valid[0] = true;
  bad.row[0] = 4;
  bad.row_valid[1] = true;
  bad.row[1] = 9;
  bad.col_valid[0] = true;
  bad.col[0] = 8;
  check(!repair_covers(spare_case, width, bad), "spare row 0 with an uncovered fail is refused");
}

static void secded_cases() {
  uint32_t data = 0;
  uint64_t word = secded_encode(0xA5000002u);
  check(secded_decode(word, &data) == 0 && data == 0xA5000002u, "secded clean word");
  bool singles = true;
  for (int bit = 0; bit < 39; bit++) {
    singles = singles && secded_decode(word ^ (1ull << bit), &data) == 1 && data == 0xA5000002u;
  }
  check(singles, "secded corrects every single error");
  check(secded_decode(word ^ 3ull, &data) == 2 && secded_decode(word ^ (1ull << 5) ^ (1ull << 36), &data) == 2,
        "secded detects double errors");
  check(secded_encode(0) == 0, "blank fuse word is a valid zero");
}

// Root copy across boots that fail
static void boot_cases() {
  const BuildConfig build = BuildConfig::small();
  Model model(build);
  auto root = [&](uint32_t opcode) {
    return model.execute(Packet::request(tmb_route_unicast(TMB_DEST_ROOT, 0), opcode, 0, {}));
  };
  check(model.boot() == 1 && !model.boot_error && model.root_copy_defined, "blank fuses boot and fill the root copy");

  // A header that is not valid
  model.fuse[0] = secded_encode(0x5A000000u);
  check(root(TMB_OP_FUSE_BOOT).status() == TMB_ST_FUSE_ERROR && model.boot_error && !model.root_copy_defined,
        "a FUSE_BOOT with a header that is not valid leaves the root copy undefined");
  check(root(TMB_OP_CHAIN_CAPTURE).status() == TMB_ST_OK && model.root_copy_defined, "CHAIN_CAPTURE fills it again");

  // A header word uncorrectable in both copies, then FUSE_VERIFY, whose capture fills the copy
  model.fuse[0] = secded_encode(0) ^ 3u;
  model.fuse[TMB_FUSE_COPY_WORDS] = secded_encode(0) ^ 5u;
  check(model.boot() == 0 && model.boot_error && !model.root_copy_defined,
        "boot with the header uncorrectable in both copies leaves the root copy undefined");
  check(root(TMB_OP_FUSE_VERIFY).status() == TMB_ST_FUSE_ERROR && model.root_copy_defined,
        "FUSE_VERIFY captures the chain into the root copy even when the compare fails");

  // A boot that passes fills it as well
  check(model.boot() == 0 && !model.root_copy_defined, "the failed boot again");
  model.fuse[0] = 0;
  model.fuse[TMB_FUSE_COPY_WORDS] = 0;
  check(root(TMB_OP_FUSE_BOOT).status() == TMB_ST_OK && !model.boot_error && model.root_copy_defined,
        "a FUSE_BOOT that passes fills the root copy");
}

// Chains of one cell whose capture inverts, so the unload is worked out by hand
static void scan_cases() {
  BuildConfig build = BuildConfig::small();
  Model model(build);
  model.chain_capture = [](int, int, std::deque<bool>& cells) {
    for (size_t cell = 0; cell < cells.size(); cell++) cells[cell] = !cells[cell];
  };
  for (auto& node : model.nodes) node->scan.chains.assign(8, std::deque<bool>(1, false));
  uint8_t seq = 0;
  auto send = [&](uint32_t route, uint32_t opcode, std::vector<uint32_t> payload) {
    Packet packet = Packet::request(route, opcode, seq++, std::move(payload));
    return model.receive_packet(0, packet);
  };

  std::vector<Packet> responses = send(tmb_route_multicast(15, 0), TMB_OP_SCAN_CONFIG, {1u | (1u << 16), 0xFF});
  check(responses.size() == 1 && responses[0].status() == TMB_ST_OK, "scan config");

  // Node 0 loads 0x01, captures 0xFE, and unloads it into the MISR with the next load
  check(send(tmb_route_unicast(0, 0), TMB_OP_SCAN_DATA, {0x01}).empty(), "scan data is posted");
  send(tmb_route_unicast(TMB_DEST_ROOT, 0), TMB_OP_SCAN_CAPTURE, {});
  send(tmb_route_unicast(0, 0), TMB_OP_SCAN_DATA, {0x00});
  responses = send(tmb_route_unicast(0, 0), TMB_OP_SCAN_READ, {});
  check(responses.size() == 1 && responses[0].payload == std::vector<uint32_t>{0x1FC0017Du, 0, 0, 0},
        "misr of one unload of 0xfe");

  // Compare mode on node 1 with chains 0 to 3 compared: the captured 0x5A against 0xA5 fails on all four
  send(tmb_route_unicast(1, 0), TMB_OP_SCAN_CONFIG, {1u | (1u << 16) | (1u << 20), 0x0F});
  send(tmb_route_unicast(1, 0), TMB_OP_SCAN_DATA, {0xA5u << 8, 0});
  send(tmb_route_unicast(TMB_DEST_ROOT, 0), TMB_OP_SCAN_CAPTURE, {});
  send(tmb_route_unicast(1, 0), TMB_OP_SCAN_DATA, {0, 0xA5u << 8});
  responses = send(tmb_route_unicast(1, 0), TMB_OP_SCAN_READ, {});
  check(responses.size() == 1 && responses[0].payload == std::vector<uint32_t>{0, 1, 0x80000000u, 0x0F},
        "compare fail count, first index and chains");

  // A packet with a bad CRC shifts nothing
  Packet bad = Packet::request(tmb_route_unicast(1, 0), TMB_OP_SCAN_DATA, seq, {0, 0});
  std::vector<uint32_t> frame = bad.frame();
  frame.back() ^= 1;
  responses = model.receive(0, frame);
  check(responses.size() == 1 && responses[0].status() == TMB_ST_CRC_ERROR && model.nodes[1]->scan.shifts == 2,
        "scan data with a bad crc is not shifted");
}

static void budget_cases() {
  BuildConfig build = BuildConfig::small();
  check(build.slot[0].weight() == 68 && build.slot[1].weight() == 68 && build.slot[2].weight() == 74 &&
            build.slot[3].weight() == 36,
        "small build weights 68, 68, 74 and 36");
  Model model(build);
  uint32_t seq = 0;
  auto root = [&](uint32_t opcode, std::vector<uint32_t> payload) {
    return model.execute(Packet::request(tmb_route_unicast(TMB_DEST_ROOT, 0), opcode, seq++, std::move(payload)));
  };
  auto start = [&](int array) {
    NodeModel& node = *model.nodes[array / 4];
    if (!node.configured) {
      node.execute(Packet::request(tmb_route_unicast(node.node, 0), TMB_OP_CONFIG_ALG, seq++,
                                   {1u, tmb_march_element(TMB_ORDER_UP, 1, std::vector<uint32_t>{2}.data())}));
    }
    return node.execute(Packet::request(tmb_route_unicast(node.node, 1u << (array % 4)), TMB_OP_START, seq++, {0, 0}));
  };
  auto status = [&](uint32_t value) { return root(TMB_OP_SET_BUDGET, {value}).status(); };

  // Nothing started: any budget goes
  check(status(175) == TMB_ST_OK && model.budget == 175, "budget 175 with nothing started");

  // Arrays 14 and 13 granted and stopped, array 9 waiting behind them (142 + 68 does not fit 175)
  check(start(14).status() == TMB_ST_OK && start(13).status() == TMB_ST_OK && start(9).status() == TMB_ST_OK,
        "three starts under 175");
  for (int array : {13, 14}) {
    model.nodes[array / 4]->arrays[array % 4]->timing_stopped = true;
    model.nodes[array / 4]->arrays[array % 4]->granted = true;
  }
  model.nodes[2]->arrays[1]->timing_stopped = true;
  check(status(175) == TMB_ST_OK && !model.budget_undecided, "the budget in force is accepted with a waiting array");
  check(status(150) == TMB_ST_OK && model.budget == 150, "a budget that still covers the stopped holders");
  check(status(141) == TMB_ST_BUDGET_ERROR && !model.budget_undecided && model.budget == 150,
        "a budget below the weight held by stopped arrays");
  Packet power = root(TMB_OP_READ_POWER, {});
  check(power.payload.size() == 4 && power.payload[1] == 142 && power.payload[2] == ((1u << 13) | (1u << 14)),
        "READ_POWER of the two holders");

  // The waiting array may run and finish once it is resumed: below its weight, timing decides
  model.nodes[3]->arrays[2]->timing_stopped = false;
  model.nodes[3]->arrays[2]->in_flight = false;
  model.nodes[3]->arrays[2]->granted = false;
  model.nodes[2]->arrays[1]->timing_stopped = false;
  check(status(67) == TMB_ST_BUDGET_ERROR && !model.budget_undecided, "below the stopped holder");
  check(status(68) == TMB_ST_BUDGET_ERROR && model.budget_undecided && model.budget_undecided->most_in_use() == 136,
        "under 150 the waiting array may have joined the holder: left to timing");
  model.settle_budget(true, 68);
  check(status(68) == TMB_ST_OK && !model.budget_undecided, "under 68 the waiting array cannot join the holder");
  model.nodes[3]->arrays[1]->timing_stopped = false;
  check(status(40) == TMB_ST_BUDGET_ERROR && model.budget_undecided && model.budget == 68,
        "two arrays that may have finished: left to timing");
  const BudgetCheck undecided = *model.budget_undecided;
  std::vector<bool> running(build.arrays(), false);
  check(undecided.verdict() == BudgetVerdict::kEither && undecided.most_in_use() == 68 && undecided.least_in_use() == 0,
        "weight in use 0 to 68");
  running[9] = true;
  check(undecided.verdict(running) == BudgetVerdict::kRefuse, "refused when array 9 is known to run");
  model.settle_budget(true, 40);
  check(model.budget == 40 && model.nodes[3]->budget_copy == 40 && !model.budget_undecided, "outcome applied");
}

static void stale_drop_cases() {
  BuildConfig build = BuildConfig::small();
  Model model(build);
  uint32_t parallel_seq = 0;
  auto read_counters = [&]() {
    const Packet request = Packet::request(tmb_route_unicast(TMB_DEST_ROOT, 0), TMB_OP_READ_COUNTERS, parallel_seq++, {});
    const std::vector<Packet> responses = model.receive_packet(0, request);
    return responses.size() == 1 && responses[0].payload.size() == 20 ? responses[0].payload : std::vector<uint32_t>{};
  };
  auto tap_answer = [&](uint32_t opcode, uint32_t seq, std::vector<uint32_t> payload) {
    return model.receive_packet(1, Packet::request(tmb_route_unicast(0, 0), opcode, seq, std::move(payload))).size();
  };

  // One answer queued for the TAP at the reset
  check(tap_answer(TMB_OP_READ_STATUS, 0, {}) == 1, "TAP READ_STATUS answered");
  model.tap_reset(1);
  std::vector<uint32_t> counters = read_counters();
  check(counters.size() == 20 && counters[18] == 0 && counters[19] == 1, "queued TAP answer counted once at the reset");

  // The TAP framer starts again from sequence 0, and a reset with nothing queued counts nothing
  check(tap_answer(TMB_OP_NOP, 0, {}) == 1 && model.framers[1].counters.seq_errors == 0, "sequence 0 after the reset");
  model.tap_reset();
  counters = read_counters();
  check(counters.size() == 20 && counters[19] == 1, "reset with nothing queued counts nothing");

  // Two answers, one of them partly fetched, then saturation at 16 bits
  tap_answer(TMB_OP_READ_STATUS, 0, {});
  tap_answer(TMB_OP_ECHO, 1, {1, 2, 3});
  model.tap_reset(2);
  counters = read_counters();
  check(counters.size() == 20 && counters[19] == 3, "two dropped answers count two");
  model.tap_reset(0x20000u);
  counters = read_counters();
  check(counters.size() == 20 && counters[19] == 0xFFFFu && counters[18] == 0, "stale_drops saturates");
}

// TAP EPOCHS
static void tap_epoch_cases() {
  BuildConfig build = BuildConfig::small();
  Model model(build);
  uint32_t seq = 0;
  auto accept = [&](uint32_t opcode) {
    const uint32_t route = opcode_info(opcode).root ? tmb_route_unicast(TMB_DEST_ROOT, 0) : tmb_route_unicast(1, 0);
    model.tap_accept(Packet::request(route, opcode, seq++ & 255u, {}));
  };
  // The one packet that leaves now, or zero
  auto leave_one = [&](bool fence = false) -> uint64_t {
    const auto leaving = model.tap_leave(fence);
    return leaving.size() == 1 ? leaving[0].second : 0;
  };
  auto tag = [&](uint64_t answer) {
    auto found = model.tap_on_way.find(answer);
    return found == model.tap_on_way.end() ? -1 : static_cast<int>(found->second);
  };
  auto resets = [&](int count) {
    for (int reset = 0; reset < count; reset++) model.tap_reset();
  };

  // The epoch is taken as a packet leaves its framer, and three resets bring no earlier value back
  accept(TMB_OP_NOP);
  const uint64_t first = leave_one();
  check(first != 0 && tag(first) == 0, "a TAP packet leaves with epoch 0");
  resets(3);
  check(model.tap_epoch == 3 && !model.tap_waiting, "three resets with an answer on its way: no wait");
  accept(TMB_OP_ECHO);
  const uint64_t second = leave_one();
  check(second != 0 && tag(second) == 3, "a packet sent after three resets carries epoch 3");

  // The fourth reset brings back the first answer's epoch, so the port waits and holds its packets
  model.tap_reset();
  check(model.tap_epoch == 0 && model.tap_waiting, "the fourth reset brings back a carried epoch: wait");
  accept(TMB_OP_NOP);
  check(model.tap_leave().empty() && model.tap_framer.size() == 1, "no TAP packet leaves its framer during the wait");
  check(!model.tap_arrive(second) && model.stale_drops[1] == 1 && model.tap_waiting,
        "an answer of another earlier epoch is dropped and counted, and the wait goes on");

  // A reset during the wait drops the held packet and decides the wait again for the new epoch
  model.tap_reset();
  check(model.tap_epoch == 1 && !model.tap_waiting && model.tap_framer.empty() && model.stale_drops[1] == 1,
        "a reset during the wait drops the held packet and waits only for a carried epoch");
  accept(TMB_OP_READ_STATUS);
  const uint64_t third = leave_one();
  check(third != 0 && tag(third) == 1, "a packet sent after the wait's reset carries epoch 1");
  resets(3);
  check(model.tap_epoch == 0 && model.tap_waiting, "eight resets bring epoch 0 back while the first answer is owed");
  accept(TMB_OP_NOP);
  accept(TMB_OP_ROOT_STATUS);

  // The first answer ends the wait, counted once, and the held packets leave in order with epoch 0
  check(!model.tap_arrive(first) && model.stale_drops[1] == 2 && !model.tap_waiting,
        "the answer the wait was for is dropped and counted, and the wait ends");
  auto leaving = model.tap_leave();
  check(leaving.size() == 2 && leaving[0].first.opcode() == TMB_OP_NOP &&
            leaving[1].first.opcode() == TMB_OP_ROOT_STATUS && tag(leaving[0].second) == 0 &&
            tag(leaving[1].second) == 0,
        "packets held by the wait leave in order with the current epoch");
  leaving.resize(2, {Packet{}, 0});
  check(!model.tap_arrive(first) && model.stale_drops[1] == 2, "an answer is counted only once");
  check(model.tap_arrive(leaving[0].second) && model.tap_queued.count(leaving[0].second) == 1,
        "an answer of the current epoch after the wait is queued for the host");
  model.tap_fetched(leaving[0].second);

  // At the next reset the unfetched answer queued at the egress counts now, the one on its way when it
  // arrives, and the old answer of epoch 1 makes the port wait
  check(model.tap_arrive(leaving[1].second), "second answer queued");
  model.tap_reset();
  check(model.stale_drops[1] == 3 && model.tap_queued.empty(), "a queued answer is counted at the reset, a fetched one is not");
  check(model.tap_epoch == 1 && model.tap_waiting, "an answer of epoch 1 still owed makes the port wait after the ninth reset");
  check(!model.tap_arrive(third) && model.stale_drops[1] == 4 && !model.tap_waiting,
        "the owed answer of epoch 1 is counted once and ends the wait");

  // The root fence keeps a ring command and every packet behind it in the framer
  accept(TMB_OP_ROOT_STATUS);
  accept(TMB_OP_NOP);
  accept(TMB_OP_READ_COUNTERS);
  auto fenced = model.tap_leave(true);
  check(fenced.size() == 1 && fenced[0].first.opcode() == TMB_OP_ROOT_STATUS && model.tap_framer.size() == 2,
        "the fence holds a TAP ring command and the root command behind it");
  auto freed = model.tap_leave();
  check(freed.size() == 2 && freed[0].first.opcode() == TMB_OP_NOP && freed[1].first.opcode() == TMB_OP_READ_COUNTERS,
        "the fenced packets leave in order once the fence is free");
  accept(TMB_OP_NOP);
  model.tap_leave(true);
  model.tap_reset();
  check(model.tap_framer.empty() && model.stale_drops[1] == 4, "a reset drops a fenced packet uncounted");

  // The count saturates at 16 bits
  model.stale_drops[1] = 0xFFFE;
  for (const auto& item : fenced) model.tap_arrive(item.second);
  for (const auto& item : freed) model.tap_arrive(item.second);
  model.tap_reset(1);
  check(model.stale_drops[1] == 0xFFFFu, "stale_drops saturates with answers counted on arrival and at a reset");
}

int main() {
  ecc_code_cases();
  ecc_state_cases();
  ecc_command_cases();
  ecc_view_cases();
  ecc_tracker_cases();
  secded_cases();
  boot_cases();
  repair_cases();
  crc_cases();
  bound_cases();
  march_cases();
  stop_cases();
  breakpoint_cases();
  framer_cases();
  stale_drop_cases();
  tap_epoch_cases();
  scan_cases();
  budget_cases();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
