#include <algorithm>
#include <deque>
#include <memory>

#include "top_session.h"

using namespace tmb;

namespace {

std::string cell(int row, int bit) { return "row=" + std::to_string(row) + " bit=" + std::to_string(bit); }

Bits random_bits(Harness& harness, int width) {
  Bits bits;
  for (uint32_t& word : bits.word) word = static_cast<uint32_t>(harness.random()());
  return bits.masked(width);
}

int ecc_slot(const Session& session) {
  for (int slot = 0; slot < session.build().slots; slot++) {
    if (session.slot(slot).ecc) return slot;
  }
  session.harness.fail("the build has no ECC slot");
}

int plain_slot(const Session& session) {
  for (int slot = session.build().slots - 1; slot >= 0; slot--) {
    if (!session.slot(slot).ecc) return slot;
  }
  session.harness.fail("the build has no slot without ECC");
}

uint32_t random_row(Harness& harness, const SlotDesc& desc, const std::vector<uint32_t>& taken = {}) {
  while (true) {
    const uint32_t row = static_cast<uint32_t>(harness.random_range(0, desc.depth - 1));
    if (std::find(taken.begin(), taken.end(), row) == taken.end()) return row;
  }
}

void write_row(ModelBridge& bridge, int array, uint32_t row, const Bits& data) {
  bridge.drive_write(array, row, data);
  bridge.harness.step();
  bridge.drive_idle(array);
  bridge.harness.step(2);
}

// Stuck cells in a row, each opposite to what the stored word of the data holds there
EccEvent stick(Harness& harness, int array, uint32_t row, const Bits& data, const std::vector<int>& columns) {
  const int slot = array % 4;
  const int code_words = ecc_code_words(harness.build().slot[slot].width);
  Bits stored = ecc_encode(data, code_words);
  for (int column : columns) {
    const bool value = !stored.get(column);
    harness.ram(array / 4, slot).inject(std::string(value ? "SA1 " : "SA0 ") + cell(static_cast<int>(row), column),
                                        harness.cycle());
    stored.set(column, value);
  }
  return EccEvent::from_read(slot, static_cast<int>(row), false, false, ecc_decode(stored, code_words));
}

// A row written with random data and one stuck cell, so each read of it is corrected
EccEvent stuck_row(Session& session, int array, uint32_t row) {
  Harness& harness = session.harness;
  const SlotDesc& desc = session.slot(array % 4);
  const Bits data = random_bits(harness, desc.data_width());
  write_row(session.bridge, array, row, data);
  const EccEvent event = stick(harness, array, row, data, {static_cast<int>(harness.random_range(0, desc.width - 1))});
  harness.require(event.corrected_words() == 1 && event.uncorrectable_words() == 0,
                  "the model does not correct one stuck cell: " + event.describe());
  return event;
}

// Two stuck cells in one code word of a row, so each read of it is uncorrectable
EccEvent double_stuck_row(Session& session, int array, uint32_t row) {
  Harness& harness = session.harness;
  const SlotDesc& desc = session.slot(array % 4);
  const Bits data = random_bits(harness, desc.data_width());
  write_row(session.bridge, array, row, data);
  const int code = static_cast<int>(harness.random_range(0, ecc_code_words(desc.width) - 1));
  const int first = static_cast<int>(harness.random_range(0, kEccCodeBits - 1));
  int second = first;
  while (second == first) second = static_cast<int>(harness.random_range(0, kEccCodeBits - 1));
  const EccEvent event = stick(harness, array, row, data, {code * kEccCodeBits + first, code * kEccCodeBits + second});
  harness.require(event.uncorrectable_words() == 1, "the model does not flag two stuck cells: " + event.describe());
  return event;
}

// Functional reads of one row, in bursts of one to four clocks, driven after every rising edge
class RowReads {
 public:
  RowReads(ModelBridge& bridge_in, int array_in, uint32_t row_in, double burst_chance_in)
      : bridge(bridge_in), array(array_in), row(row_in), burst_chance(burst_chance_in) {
    bridge.harness.every_cycle([this] { drive(); });
  }

  ModelBridge& bridge;
  int array;
  uint32_t row;
  double burst_chance;
  bool on = false;
  uint64_t presented = 0;

  void stop() {
    on = false;
    burst_ = 0;
    bridge.harness.step(24);
  }

 private:
  void drive() {
    Harness& harness = bridge.harness;
    if (on && burst_ == 0 && harness.chance(burst_chance)) burst_ = static_cast<int>(harness.random_range(1, 4));
    if (on && burst_ > 0) {
      bridge.drive_read(array, row);
      presented++;
      burst_--;
      driving_ = true;
      return;
    }
    if (driving_) bridge.drive_idle(array);
    driving_ = false;
  }

  int burst_ = 0;
  bool driving_ = false;  // the pins hold this reader's read
};

// Reads of a row in n consecutive clocks, then time for their events to reach the log
void read_clocks(ModelBridge& bridge, int array, uint32_t row, int clocks) {
  bridge.drive_read(array, row);
  bridge.harness.step(static_cast<uint64_t>(clocks));
  bridge.drive_idle(array);
  bridge.harness.step(24);
}

std::string read_text(const EccRead& read) { return describe_words(read.response.payload, 40); }

}  // namespace

// CORE RESET UNDER FUNCTIONAL TRAFFIC AND AN ECC-VIEW RUN

// Reads of a stuck row and of a repaired row go on in every clock through the reset and boot. In
// reset the repaired row reads its main row. A write in reset goes to a row with a stuck cell and takes
// no injection, and the one read presented in the first clock with boot_done high is the only event
// counted after boot. The second round cuts an ECC-view run as well.
TMB_TEST(ecc_core_reset, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int slot = ecc_slot(session);
  const SlotDesc& desc = session.slot(slot);
  const int code_words = ecc_code_words(desc.width);
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + slot;
  const uint32_t route = to_node(node, 1u << slot);
  const uint64_t latency = static_cast<uint64_t>(desc.latency);

  // Traffic state, driven after every rising edge
  struct Traffic {
    bool on = false;
    uint32_t rows[2] = {0, 0};  // read in turn
    int turn = 0;
    uint64_t write_at = 0;      // a write of write_row in the clock after this edge
    uint32_t write_row = 0;
    Bits write_data;
    bool first_boot_read = false;  // one read of write_row in the first clock with boot_done high
    bool booted = true;
    bool driving = false;          // the pins hold this traffic's request
    uint64_t check_from = 0;    // reads taken from this edge up to check_to are compared in reset
    uint64_t check_to = 0;
    struct Due {
      uint64_t cycle;
      uint32_t row;
      FunctionalResult want;
    };
    std::deque<Due> due;
    uint64_t checked = 0;
  };
  auto traffic = std::make_shared<Traffic>();
  harness.every_cycle([&harness, &bridge, &desc, traffic, array, latency] {
    Traffic& state = *traffic;
    const uint64_t cycle = harness.cycle();

    // Reads in reset return the unrepaired row through the decoder
    while (!state.due.empty() && state.due.front().cycle <= cycle) {
      const Traffic::Due& item = state.due.front();
      const Bits port = to_bits(harness.func_read_data(array));
      const bool corrected = harness.func_read_corrected(array);
      const bool uncorrectable = harness.func_read_uncorrectable(array);
      harness.check(port == item.want.data && corrected == item.want.corrected && uncorrectable == item.want.uncorrectable,
                    "read of row " + std::to_string(item.row) + " in reset returned " + port.hex() +
                        (corrected ? " corrected" : "") + (uncorrectable ? " uncorrectable" : "") + " at cycle " +
                        std::to_string(cycle) + ", the unrepaired row gives " + item.want.data.hex() +
                        (item.want.corrected ? " corrected" : "") + (item.want.uncorrectable ? " uncorrectable" : ""));
      state.checked++;
      state.due.pop_front();
    }

    const bool first_booted = !state.booted && harness.boot_done();
    if (first_booted) state.booted = true;
    if (state.write_at && cycle == state.write_at) {
      bridge.drive_write(array, state.write_row, state.write_data);
      state.driving = true;
      return;
    }
    if (first_booted && state.first_boot_read) {
      state.on = false;
      bridge.drive_read(array, state.write_row);
      state.driving = true;
      return;
    }
    if (!state.on) {
      if (state.driving) bridge.drive_idle(array);
      state.driving = false;
      return;
    }
    const uint32_t row = state.rows[state.turn];
    state.turn ^= 1;
    bridge.drive_read(array, row);
    state.driving = true;
    const uint64_t taken = cycle + 1;
    if (taken >= state.check_from && taken + latency <= state.check_to) {
      const SramModel& ram = harness.ram(array / 4, array % 4);
      const Bits physical = to_bits(ram.peek(static_cast<int>(row))).masked(desc.width + 2);
      state.due.push_back({taken + latency, row, functional_result(desc, RepairRegister{}, physical)});
    }
  });

  for (int round = 0; round < 2; round++) {
    const std::string name = round ? "reset in an ECC-view run" : "reset in functional traffic";
    std::vector<uint32_t> taken;

    // A stuck row, and a repaired row whose spare row and main row hold different words
    const uint32_t stuck = random_row(harness, desc, taken);
    taken.push_back(stuck);
    stuck_row(session, array, stuck);
    const uint32_t repaired = random_row(harness, desc, taken);
    taken.push_back(repaired);
    session.ok(route, TMB_OP_WRITE_REPAIR, {TMB_REPAIR_ROW0_VALID | repaired, 0});
    const Bits spare_data = random_bits(harness, desc.data_width());
    write_row(bridge, array, repaired, spare_data);
    const Bits main_data = random_bits(harness, desc.data_width());
    harness.ram(node, slot).poke(static_cast<int>(repaired), to_row(ecc_encode(main_data, code_words)), harness.cycle());

    // The row written in reset has a stuck cell for the data it will get
    const uint32_t reset_row = random_row(harness, desc, taken);
    taken.push_back(reset_row);
    const Bits reset_data = random_bits(harness, desc.data_width());
    const EccEvent reset_event = stick(harness, array, reset_row, reset_data,
                                       {static_cast<int>(harness.random_range(0, desc.width - 1))});
    harness.require(reset_event.corrected_words() == 1, name + ": the model gives " + reset_event.describe());

    // ECC state to be cleared: counts, entries, event numbers, first-uncorrectable, threshold,
    // injection, and functional logging off
    const uint32_t bad = random_row(harness, desc, taken);
    taken.push_back(bad);
    read_clocks(bridge, array, stuck, static_cast<int>(harness.random_range(12, 40)));
    double_stuck_row(session, array, bad);
    read_clocks(bridge, array, bad, 2);
    session.set_ecc(route, false, 3, inject_word(static_cast<int>(harness.random_range(0, desc.width - 1)), true, 0, false,
                                                 TMB_INJECT_ALWAYS, true, false));
    const EccRead held = session.read_ecc(array);
    harness.require(held.corrected > 0 && held.uncorrectable > 0 && held.next_number > 0 && held.count > 0 &&
                        held.first_uncorrectable && !held.log_functional && held.threshold == 3 &&
                        held.injection.mode == TMB_INJECT_ALWAYS,
                    name + ": the state before the reset is " + read_text(held));

    if (round == 1) {
      // An ECC-view run of long reads, cut by the reset
      session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0, kR0, kR0}),
                                        march_element(TMB_ORDER_DOWN, {kR0, kR0})});
      session.start(route, start_flags(false, false, false, TMB_BG_SOLID) | TMB_START_ECC_VIEW);
    }

    // Reads in every clock, then the reset with a write in its fifth clock
    traffic->rows[0] = stuck;
    traffic->rows[1] = repaired;
    traffic->on = true;
    harness.step(harness.random_range(round ? 2 * desc.depth : 100, round ? 3 * desc.depth : 2000));
    const uint64_t fall = harness.cycle();
    traffic->write_at = fall + 5;
    traffic->write_row = reset_row;
    traffic->write_data = reset_data;
    traffic->check_from = fall + 2;
    traffic->check_to = kOpenEnd;
    bridge.core_reset_assert();
    harness.step(harness.random_range(20, 60));
    harness.check(!harness.irq_ecc(), name + ": irq_ecc high in reset");

    // READ_ECC enters in the first clock with boot_done high, and one read is presented in that clock
    traffic->check_to = harness.cycle() + 4;
    traffic->booted = false;
    traffic->first_boot_read = true;
    harness.port_in().gap = 0;
    bridge.core_reset_release();
    const Packet first = bridge.request(route, TMB_OP_READ_ECC, {0});
    bridge.send(first);
    const Packet answer = bridge.wait(first, 400000);
    harness.port_in().gap = 0.25;
    harness.require(answer.status() == TMB_ST_OK, name + ": READ_ECC after boot answered " + answer.describe());
    harness.require(traffic->booted && !traffic->on, name + ": boot not seen");
    traffic->first_boot_read = false;
    traffic->write_at = 0;

    // Everything cleared, logging on; the first read after boot may have reached the log
    const EccRead cleared = parse_read_ecc(answer);
    harness.check(cleared.threshold == 0 && cleared.log_functional && cleared.injection.word() == 0 &&
                      cleared.uncorrectable == 0 && cleared.not_logged == 0 && !cleared.first_uncorrectable &&
                      cleared.corrected <= 1 && cleared.next_number <= 1 && cleared.count == static_cast<int>(cleared.next_number),
                  name + ": first READ_ECC after boot " + read_text(cleared));
    harness.step(40);
    const EccRead after = session.read_ecc(array);
    harness.check(after.corrected == 1 && after.next_number == 1 && after.count == 1 && after.entries.size() == 1 &&
                      after.entries[0].number == 0 && after.entries[0].event == reset_event,
                  name + ": after boot the one read in the first clock should be the only event, " + read_text(after) +
                      ", expected " + reset_event.describe());

    // The row written in reset holds the data with no injection, and the repaired row is unrepaired
    const Bits main_word = to_bits(harness.ram(node, slot).peek(static_cast<int>(repaired))).masked(desc.width + 2);
    const FunctionalResult unrepaired = functional_result(desc, RepairRegister{}, main_word);
    if (round == 0) {
      harness.require(unrepaired.data == main_data && !unrepaired.corrected && !unrepaired.uncorrectable,
                      name + ": the model decodes the main row to " + unrepaired.data.hex() + ", written " + main_data.hex());
    }
    bridge.drive_read(array, reset_row);
    harness.step();
    bridge.drive_read(array, repaired);
    harness.step();
    bridge.drive_idle(array);
    harness.step(latency + 2);
    const Bits port = to_bits(harness.func_read_data(array));
    harness.check(port == unrepaired.data && harness.func_read_corrected(array) == unrepaired.corrected &&
                      harness.func_read_uncorrectable(array) == unrepaired.uncorrectable,
                  name + ": the repaired row reads " + port.hex() + " after boot, its main row gives " + unrepaired.data.hex());
    harness.step(24);
    const EccRead later = session.read_ecc(array);
    harness.check(later.corrected == 2 && later.uncorrectable == 0,
                  name + ": the row written in reset counted " + read_text(later));
    const std::vector<uint32_t> status = session.status(node);
    harness.check(Session::state_of(status, slot) == TMB_ARRAY_IDLE && !(status[0] & (TMB_NODE_ECC_ALARM | TMB_NODE_ECC_UNCORRECTABLE)),
                  name + ": READ_STATUS after boot " + describe_words(status));
    const uint32_t tap = session.tap_status();
    harness.check(!(tap & (TMB_STATUS_ECC_ALARM | TMB_STATUS_ECC_UNCORRECTABLE)), name + ": TAP STATUS " + hex_word(tap));
    harness.check(!harness.irq_ecc(), name + ": irq_ecc high after boot");
    harness.check(traffic->checked > 8, name + ": only " + std::to_string(traffic->checked) + " reads compared in reset");
    traffic->checked = 0;
    traffic->check_to = 0;
    session.clear_ecc(route);
    harness.ram(node, slot).clear_faults();
  }
  session.finish();
}

// TAP RESET UNDER ECC TRAFFIC

// The TAP reset touches no ECC state. A READ_ECC cut before its CRC removes nothing, and one that has
// left the framer runs. The alarm stays high throughout.
TMB_TEST(ecc_tap_reset, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int slot = ecc_slot(session);
  const SlotDesc& desc = session.slot(slot);
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + slot;
  const uint32_t route = to_node(node, 1u << slot);
  const uint32_t row = random_row(harness, desc);
  const EccEvent event = stuck_row(session, array, row);

  read_clocks(bridge, array, row, 3);
  session.set_ecc(route, true, 1, 0);
  harness.step(8);
  RowReads reads(bridge, array, row, 1.0 / 300);
  reads.on = true;

  // irq_ecc high in every clock from here
  bool watching = false;
  uint64_t low_clocks = 0;
  harness.every_cycle([&] {
    if (watching && !harness.irq_ecc()) low_clocks++;
  });
  harness.require(harness.irq_ecc(), "irq_ecc low with a corrected count at the threshold");
  watching = true;

  for (int round = 0; round < 4; round++) {
    const std::string name = "round " + std::to_string(round);
    auto tap_reset = [&] {
      if (round % 2) {
        bridge.tap_reset_tms();
      } else {
        bridge.tap_reset_pin(harness.random_range(5000, 60000));
      }
    };

    // A READ_ECC that would acknowledge every entry, cut before its CRC
    reads.stop();
    const EccRead before = session.read_ecc(array);
    harness.require(before.count > 0, name + ": no entry in the log");
    const Packet cut = bridge.request(route, TMB_OP_READ_ECC, {TMB_ECC_ACK_VALID | before.entries.back().number}, kTapPort);
    const std::vector<uint32_t> words = cut.frame();
    bridge.send_words(std::vector<uint32_t>(words.begin(), words.begin() + harness.random_range(1, words.size() - 1)), kTapPort);
    tap_reset();

    // The first TAP request after the reset sees the log as it was
    const Packet first = bridge.command(route, TMB_OP_READ_ECC, {0}, kTapPort, 400000);
    harness.check(first.status() == TMB_ST_OK && first.payload == before.response.payload,
                  name + ": READ_ECC on the TAP after the reset " + describe_words(first.payload, 40) + ", before it " +
                      read_text(before));
    const EccRead parallel = session.read_ecc(array);
    harness.check(parallel.response.payload == before.response.payload,
                  name + ": READ_ECC on the parallel port after the reset " + read_text(parallel));

    // A READ_ECC acknowledging the first entry leaves the framer, then the reset drops its answer
    reads.on = true;
    const uint16_t acknowledged = before.entries.front().number;
    bridge.send(bridge.request(route, TMB_OP_READ_ECC, {TMB_ECC_ACK_VALID | acknowledged}, kTapPort), kTapPort);
    harness.step(600);
    tap_reset();
    harness.step(harness.random_range(200, 2000));
    reads.stop();
    const EccRead after = session.read_ecc(array);
    harness.check(!after.entries.empty() && after.entries.front().number == static_cast<uint16_t>(acknowledged + 1),
                  name + ": the log starts at " +
                      (after.entries.empty() ? std::string("no entry") : std::to_string(after.entries.front().number)) +
                      " after the acknowledge of " + std::to_string(acknowledged));
    harness.check(after.corrected >= before.corrected && after.next_number >= before.next_number && after.threshold == 1 &&
                      after.log_functional,
                  name + ": state after the TAP reset " + read_text(after) + ", before it " + read_text(before));
    for (const EccLogEntry& entry : after.entries) {
      harness.check(entry.event == event, name + ": entry " + std::to_string(entry.number) + " is " + entry.event.describe());
    }
    const uint32_t tap = session.tap_status();
    harness.check((tap & TMB_STATUS_ECC_ALARM) && !(tap & TMB_STATUS_ECC_UNCORRECTABLE), name + ": TAP STATUS " + hex_word(tap));
    reads.on = true;
  }
  reads.stop();
  watching = false;
  harness.check(low_clocks == 0, "irq_ecc was low in " + std::to_string(low_clocks) + " clocks across the TAP resets");

  // SET_ECC and CLEAR_ECC through the TAP
  const uint32_t setting = inject_word(static_cast<int>(harness.random_range(0, desc.width - 1)), true, 0, false,
                                       TMB_INJECT_ONCE, true, false);
  session.set_ecc(route, true, 2, setting, kTapPort);
  const EccRead set = session.read_ecc(array);
  harness.check(set.threshold == 2 && set.log_functional && set.injection.word() == setting,
                "after SET_ECC on the TAP " + read_text(set));
  session.clear_ecc(route, kTapPort);
  const EccRead cleared = session.read_ecc(array);
  harness.check(cleared.corrected == 0 && cleared.left == 0 && cleared.injection.word() == 0 && cleared.threshold == 2,
                "after CLEAR_ECC on the TAP " + read_text(cleared));
  session.finish();
}

// EVERY REFUSAL OF THE ECC COMMANDS

// Each refusal is followed by a READ_ECC of every node, which must return what it returned before.
TMB_TEST(ecc_refusals, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int slot = ecc_slot(session);
  const int plain = plain_slot(session);
  const SlotDesc& desc = session.slot(slot);
  const uint32_t width = static_cast<uint32_t>(desc.width);
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + slot;
  const uint32_t ecc_mask = 1u << slot;

  // An ECC-view run with a corrected and an uncorrectable row; RUN_RA is refused after it
  std::vector<uint32_t> rows{random_row(harness, desc)};
  rows.push_back(random_row(harness, desc, rows));
  stick(harness, array, rows[0], Bits{}, {static_cast<int>(harness.random_range(0, desc.width - 1))});
  const int code = static_cast<int>(harness.random_range(0, ecc_code_words(desc.width) - 1)) * kEccCodeBits;
  const int first = static_cast<int>(harness.random_range(0, kEccCodeBits - 2));
  stick(harness, array, rows[1], Bits{}, {code + first, code + first + 1});
  session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});
  session.start(to_node(node, ecc_mask), start_flags(false, false, false, TMB_BG_SOLID) | TMB_START_ECC_VIEW);
  session.run({array}, 4000000);
  const Packet run_ra = session.command(to_node(node, ecc_mask), TMB_OP_RUN_RA);
  harness.check(run_ra.status() == TMB_ST_STATE_ERROR, "RUN_RA after an ECC-view run answered " + run_ra.describe());
  session.ok(to_node(node, ecc_mask), TMB_OP_READ_RA);

  // Functional events as well, then settings that no refused SET_ECC may change
  const uint32_t stuck = random_row(harness, desc, rows);
  stuck_row(session, array, stuck);
  read_clocks(bridge, array, stuck, static_cast<int>(harness.random_range(12, 40)));
  session.set_ecc(to_node(node, ecc_mask), false, 9,
                  inject_word(1, true, static_cast<int>(width - 1), true, TMB_INJECT_ALWAYS, true, false));
  std::vector<EccRead> baseline;
  for (int index = 0; index < session.nodes(); index++) baseline.push_back(session.read_ecc(index * 4 + slot));
  harness.require(baseline[node].count >= 3 && baseline[node].uncorrectable > 0 && baseline[node].first_uncorrectable,
                  "the state before the refusals is " + read_text(baseline[node]));

  auto unchanged = [&](const std::string& name) {
    for (int index = 0; index < session.nodes(); index++) {
      const EccRead now = session.read_ecc(index * 4 + slot);
      harness.check(now.response.payload == baseline[index].response.payload,
                    name + ": node " + std::to_string(index) + " READ_ECC " + read_text(now) + ", before the refusal " +
                        read_text(baseline[index]));
    }
  };
  auto refuse = [&](const std::string& name, uint32_t route, uint32_t opcode, const std::vector<uint32_t>& payload,
                    uint32_t status) {
    const Packet answer = session.command(route, opcode, payload);
    bridge.follow_framer(kParallel);
    harness.check(answer.status() == status, name + ": answered " + answer.describe());
    unchanged(name);
  };

  // Words that would change every setting if they were taken
  const uint32_t set_word0 = TMB_ECC_LOG_FUNCTIONAL | (1u << TMB_ECC_THRESHOLD_SHIFT);
  const uint32_t set_word1 = inject_word(5, true, 0, false, TMB_INJECT_ONCE, false, true);
  const uint32_t acknowledge_all = TMB_ECC_ACK_VALID | baseline[node].entries.back().number;
  const uint32_t here = to_node(node, ecc_mask);

  // Slots without ECC, and slot masks the opcode does not allow
  refuse("SET_ECC of a slot without ECC", to_node(node, 1u << plain), TMB_OP_SET_ECC, {set_word0, set_word1}, TMB_ST_PARAM_ERROR);
  refuse("SET_ECC of an ECC slot and a slot without ECC", to_node(node, ecc_mask | (1u << plain)), TMB_OP_SET_ECC,
         {set_word0, set_word1}, TMB_ST_PARAM_ERROR);
  refuse("CLEAR_ECC of a slot without ECC", to_node(node, 1u << plain), TMB_OP_CLEAR_ECC, {}, TMB_ST_PARAM_ERROR);
  refuse("CLEAR_ECC of an ECC slot and a slot without ECC", to_node(node, ecc_mask | (1u << plain)), TMB_OP_CLEAR_ECC, {},
         TMB_ST_PARAM_ERROR);
  refuse("READ_ECC of a slot without ECC", to_node(node, 1u << plain), TMB_OP_READ_ECC, {acknowledge_all}, TMB_ST_PARAM_ERROR);
  refuse("SET_ECC with no slot", to_node(node), TMB_OP_SET_ECC, {set_word0, set_word1}, TMB_ST_ADDR_ERROR);
  refuse("CLEAR_ECC with no slot", to_node(node), TMB_OP_CLEAR_ECC, {}, TMB_ST_ADDR_ERROR);
  refuse("READ_ECC of two slots", to_node(node, ecc_mask | (1u << plain)), TMB_OP_READ_ECC, {acknowledge_all},
         TMB_ST_ADDR_ERROR);
  refuse("multicast READ_ECC", to_nodes(session.all_nodes(), ecc_mask), TMB_OP_READ_ECC, {acknowledge_all}, TMB_ST_ADDR_ERROR);
  refuse("multicast SET_ECC with a slot without ECC", to_nodes(session.all_nodes(), ecc_mask | (1u << plain)), TMB_OP_SET_ECC,
         {set_word0, set_word1}, TMB_ST_NODE_ERROR);
  refuse("multicast CLEAR_ECC with a slot without ECC", to_nodes(session.all_nodes(), ecc_mask | (1u << plain)),
         TMB_OP_CLEAR_ECC, {}, TMB_ST_NODE_ERROR);

  // Lengths: short ones at the node, long ones at the header check
  refuse("SET_ECC of no word", here, TMB_OP_SET_ECC, {}, TMB_ST_PARAM_ERROR);
  refuse("SET_ECC of one word", here, TMB_OP_SET_ECC, {set_word0}, TMB_ST_PARAM_ERROR);
  refuse("SET_ECC of three words", here, TMB_OP_SET_ECC, {set_word0, set_word1, 0}, TMB_ST_HEADER_ERROR);
  refuse("CLEAR_ECC of one word", here, TMB_OP_CLEAR_ECC, {0}, TMB_ST_HEADER_ERROR);
  refuse("READ_ECC of no word", here, TMB_OP_READ_ECC, {}, TMB_ST_PARAM_ERROR);
  refuse("READ_ECC of two words", here, TMB_OP_READ_ECC, {acknowledge_all, 0}, TMB_ST_HEADER_ERROR);

  // Reserved bits, one at a time
  for (int bit = 1; bit < 16; bit++) {
    refuse("SET_ECC word 0 bit " + std::to_string(bit), here, TMB_OP_SET_ECC, {set_word0 | (1u << bit), set_word1},
           TMB_ST_PARAM_ERROR);
  }
  for (int bit : {9, 10, 11, 12, 13, 14, 15, 25, 30, 31}) {
    refuse("SET_ECC word 1 bit " + std::to_string(bit), here, TMB_OP_SET_ECC, {set_word0, set_word1 | (1u << bit)},
           TMB_ST_PARAM_ERROR);
  }
  for (int bit : {17, 18, 19, 24, 25, 26, 27, 28, 29, 30, 31}) {
    refuse("READ_ECC bit " + std::to_string(bit), here, TMB_OP_READ_ECC, {acknowledge_all | (1u << bit)}, TMB_ST_PARAM_ERROR);
  }

  // Mode 3, and positions at or above W whether valid or not
  refuse("SET_ECC mode 3", here, TMB_OP_SET_ECC,
         {set_word0, (set_word1 & ~(TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT)) | (3u << TMB_INJECT_MODE_SHIFT)},
         TMB_ST_PARAM_ERROR);
  const uint32_t above = static_cast<uint32_t>(harness.random_range(width + 1, 255));
  for (uint32_t position : {width, above}) {
    for (bool valid : {true, false}) {
      refuse("SET_ECC position 0 at " + std::to_string(position) + (valid ? ", valid" : ", not valid"), here, TMB_OP_SET_ECC,
             {set_word0, inject_word(static_cast<int>(position), valid, 3, true, TMB_INJECT_ALWAYS, true, true)},
             TMB_ST_PARAM_ERROR);
      refuse("SET_ECC position 1 at " + std::to_string(position) + (valid ? ", valid" : ", not valid"), here, TMB_OP_SET_ECC,
             {set_word0, inject_word(3, true, static_cast<int>(position), valid, TMB_INJECT_ALWAYS, true, true)},
             TMB_ST_PARAM_ERROR);
    }
    refuse("SET_ECC position 0 at " + std::to_string(position) + ", neither valid", here, TMB_OP_SET_ECC,
           {set_word0, inject_word(static_cast<int>(position), false, 3, false, TMB_INJECT_ALWAYS, true, true)},
           TMB_ST_PARAM_ERROR);
    refuse("SET_ECC position 1 at " + std::to_string(position) + ", neither valid", here, TMB_OP_SET_ECC,
           {set_word0, inject_word(3, false, static_cast<int>(position), false, TMB_INJECT_OFF, false, false)},
           TMB_ST_PARAM_ERROR);
  }

  // START with the ECC view where it is not allowed; the array stays DONE
  const uint32_t ecc_view = start_flags(false, false, false, TMB_BG_SOLID) | TMB_START_ECC_VIEW;
  refuse("START in the ECC view of a slot without ECC", to_node(node, 1u << plain), TMB_OP_START, {ecc_view, 0},
         TMB_ST_PARAM_ERROR);
  refuse("START in the ECC view of an ECC slot and a slot without ECC", to_node(node, ecc_mask | (1u << plain)), TMB_OP_START,
         {ecc_view, 0}, TMB_ST_PARAM_ERROR);
  refuse("START in the raw and the ECC view", here, TMB_OP_START, {ecc_view | TMB_START_RAW_VIEW, 0}, TMB_ST_PARAM_ERROR);
  const std::vector<uint32_t> status = session.status(node);
  harness.check(Session::state_of(status, slot) == TMB_ARRAY_DONE && Session::state_of(status, plain) == TMB_ARRAY_IDLE,
                "states after the refused STARTs " + describe_words(status));
  const Packet second_ra = session.command(here, TMB_OP_RUN_RA);
  harness.check(second_ra.status() == TMB_ST_STATE_ERROR, "RUN_RA after the refused STARTs answered " + second_ra.describe());
  unchanged("RUN_RA after an ECC-view run");

  // Acknowledges of numbers no longer or not yet held remove nothing and are answered OK
  const std::vector<EccLogEntry> entries = baseline[node].entries;
  session.read_ecc(array, entries[1].number);
  baseline[node] = session.read_ecc(array);
  harness.check(!baseline[node].entries.empty() && baseline[node].entries.front().number == entries[2].number,
                "an acknowledge of the second entry left " + read_text(baseline[node]));
  const uint32_t next = baseline[node].next_number;
  for (uint32_t number : {static_cast<uint32_t>(entries[0].number), static_cast<uint32_t>(entries[1].number), next,
                          (next + 1000u) & 0xFFFFu}) {
    const std::string name = "READ_ECC acknowledging " + std::to_string(number);
    const EccRead read = session.read_ecc(array, static_cast<uint16_t>(number));
    harness.check(read.response.payload == baseline[node].response.payload,
                  name + ": " + read_text(read) + ", before it " + read_text(baseline[node]));
    unchanged(name);
  }
  session.finish();
}

// STATUS BITS AND IRQ_ECC AGAINST THE MODEL

TMB_TEST(ecc_status_bits, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int slot = ecc_slot(session);
  const int plain = plain_slot(session);
  const SlotDesc& desc = session.slot(slot);

  // Node roles: one over its threshold, one with uncorrectable reads, one with an ECC-view run
  std::vector<int> order(session.nodes());
  for (int index = 0; index < session.nodes(); index++) order[index] = index;
  std::shuffle(order.begin(), order.end(), harness.random());
  const int over = order[0];
  const int broken = order[1];
  const int viewed = order[2];
  std::vector<bool> alarm(session.nodes(), false);
  std::vector<bool> uncorrectable(session.nodes(), false);

  // Every node's bits, irq_ecc and the TAP's bits against the model and against the counts set up
  auto check_all = [&](const std::string& name) {
    harness.require(bridge.settle_all(400000), name + ": answers missing");
    harness.step(8);
    bool any_alarm = false;
    bool any_uncorrectable = false;
    for (int node = 0; node < session.nodes(); node++) {
      const std::string where = name + ", node " + std::to_string(node);
      harness.require(bridge.ecc_settled(node), where + ": the model's ECC state is open");
      const bool model_alarm = bridge.ecc_state(node).alarm();
      const bool model_uncorrectable = bridge.ecc_state(node).any_uncorrectable();
      harness.check(model_alarm == alarm[node] && model_uncorrectable == uncorrectable[node],
                    where + ": the model's alarm and uncorrectable summary differ from the counts set up");
      const std::vector<uint32_t> status = session.status(node);
      harness.check(((status[0] & TMB_NODE_ECC_ALARM) != 0) == model_alarm &&
                        ((status[0] & TMB_NODE_ECC_UNCORRECTABLE) != 0) == model_uncorrectable,
                    where + ": READ_STATUS node word " + hex_word(status[0]));
      any_alarm = any_alarm || model_alarm;
      any_uncorrectable = any_uncorrectable || model_uncorrectable;
    }
    const uint32_t tap = session.tap_status();
    const uint32_t want = (any_alarm ? TMB_STATUS_ECC_ALARM : 0u) | (any_uncorrectable ? TMB_STATUS_ECC_UNCORRECTABLE : 0u);
    harness.check((tap & (TMB_STATUS_ECC_ALARM | TMB_STATUS_ECC_UNCORRECTABLE)) == want,
                  name + ": TAP STATUS " + hex_word(tap) + ", ECC bits expected " + hex_word(want));
    harness.check(harness.irq_ecc() == any_alarm, name + ": irq_ecc is " + (harness.irq_ecc() ? "high" : "low"));
  };
  auto view_bit = [&](int node, int which) {
    return (Session::slot_word(session.status(node), which) & TMB_SLOT_ECC_VIEW) != 0;
  };

  check_all("after boot");

  // Corrected reads with no threshold raise nothing, and a threshold reached raises the alarm
  const uint32_t over_route = to_node(over, 1u << slot);
  const uint32_t row = random_row(harness, desc);
  stuck_row(session, over * 4 + slot, row);
  read_clocks(bridge, over * 4 + slot, row, static_cast<int>(harness.random_range(3, 12)));
  check_all("corrected reads and no threshold");
  const EccRead counted = session.read_ecc(over * 4 + slot);
  harness.require(counted.corrected >= 2, "too few corrected reads: " + read_text(counted));
  session.set_ecc(over_route, true, counted.corrected + 1, 0);
  check_all("threshold above the count");
  session.set_ecc(over_route, true, counted.corrected, 0);
  alarm[over] = true;
  check_all("threshold at the count");

  // An uncorrectable read raises both bits on its own node
  const uint32_t bad = random_row(harness, desc);
  double_stuck_row(session, broken * 4 + slot, bad);
  read_clocks(bridge, broken * 4 + slot, bad, static_cast<int>(harness.random_range(1, 4)));
  alarm[broken] = true;
  uncorrectable[broken] = true;
  check_all("uncorrectable reads");

  // The ECC-view bit of the current run: set in an ECC-view run and at its end, clear in others
  const uint32_t viewed_route = to_node(viewed, 1u << slot);
  harness.ram(viewed, slot).inject("SA1 " + cell(static_cast<int>(random_row(harness, desc)),
                                                 static_cast<int>(harness.random_range(0, desc.width - 1))),
                                   harness.cycle());
  session.configure(to_node(viewed), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0, kR0})});
  session.start(viewed_route, start_flags(false, false, false, TMB_BG_SOLID) | TMB_START_ECC_VIEW);
  harness.check(view_bit(viewed, slot), "no ECC-view bit in the run's READ_STATUS");
  session.run({viewed * 4 + slot}, 4000000);
  harness.check(view_bit(viewed, slot), "no ECC-view bit once the ECC-view run is done");
  check_all("after an ECC-view run with corrected reads");
  session.clear(viewed, 1u << slot);
  harness.check(!view_bit(viewed, slot), "the ECC-view bit stays after CLEAR_STATUS");
  for (bool raw : {false, true}) {
    session.start(viewed_route, start_flags(false, raw, false, TMB_BG_SOLID));
    session.run({viewed * 4 + slot}, 4000000);
    harness.check(!view_bit(viewed, slot), std::string("ECC-view bit in a ") + (raw ? "raw" : "repaired") + "-view run");
    session.clear(viewed, 1u << slot);
  }
  session.start(to_node(viewed, 1u << plain), start_flags(false, false, false, TMB_BG_SOLID));
  session.run({viewed * 4 + plain}, 4000000);
  harness.check(!view_bit(viewed, plain), "ECC-view bit on a slot without ECC");
  session.clear(viewed, 1u << plain);

  // CLEAR_ECC of each node brings its bits down
  session.clear_ecc(over_route);
  alarm[over] = false;
  check_all("threshold node cleared");
  session.clear_ecc(to_node(broken, 1u << slot));
  alarm[broken] = false;
  uncorrectable[broken] = false;
  check_all("every node cleared");
  session.finish();
}
