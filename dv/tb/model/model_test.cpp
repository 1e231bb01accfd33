#include <cstdio>
#include <string>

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

int main() {
  secded_cases();
  repair_cases();
  crc_cases();
  bound_cases();
  march_cases();
  stop_cases();
  framer_cases();
  scan_cases();
  budget_cases();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
