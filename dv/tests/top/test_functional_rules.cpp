#include <memory>

#include "top_session.h"

using namespace tmb;

namespace {

RowBits ones_below(int width) {
  RowBits row{};
  for (int bit = 0; bit < width; bit++) set_row_bit(row, bit, true);
  return row;
}

std::string row_hex(const RowBits& row, int bits) {
  std::string text;
  for (int word = (bits - 1) / 64; word >= 0; word--) text += hex_word(row[word]) + (word ? "_" : "");
  return text;
}

}  // namespace

// FUNCTIONAL READS UP TO THE CLOCK IN WHICH TEST_ACTIVE RISES

TMB_TEST(func_read_before_active, 8000000) {
  Session session(harness);
  session.boot();
  const int node = 0;
  session.configure(to_node(node), {march_element(TMB_ORDER_UP, {kW0}), march_element(TMB_ORDER_UP, {kR0})});

  for (int slot = 0; slot < 4; slot++) {
    const int array = node * 4 + slot;
    const SlotDesc& desc = session.slot(slot);
    // An ECC array takes and returns D data bits, one clock after its read latency
    const int latency = desc.latency + (desc.ecc ? 1 : 0);
    const std::string name = "slot " + std::to_string(slot) + " (latency " + std::to_string(latency) + ")";
    const uint32_t row = static_cast<uint32_t>(harness.random_range(0, desc.depth - 1));
    RowBits data = ones_below(desc.data_width());
    set_row_bit(data, static_cast<int>(harness.random_range(0, desc.data_width() - 1)), false);
    harness.func_write(array, true, row, data);
    harness.step(1);
    harness.func_write(array, false);

    // A read of the row in every clock; the data of a read presented before the rise comes out
    // in a clock in which test_active is high for the last L of them
    struct Watch {
      bool reading = true;
      int high_clocks = 0;
      int data_clocks = 0;
    };
    auto watch = std::make_shared<Watch>();
    const uint64_t reads_from = harness.cycle() + static_cast<uint64_t>(latency) + 2;
    const int width = desc.data_width();
    harness.func_read(array, true, row);
    harness.every_cycle([&harness, watch, array, data, reads_from, name, width] {
      if (!watch->reading) return;
      const RowBits seen = harness.func_read_data(array);
      if (harness.test_active(array)) {
        watch->high_clocks++;
        harness.check(seen == RowBits{}, name + ": func_read_data " + row_hex(seen, width) +
                                             " while test_active is high, at cycle " + std::to_string(harness.cycle()));
      } else if (watch->high_clocks == 0 && harness.cycle() >= reads_from) {
        watch->data_clocks++;
        harness.check(seen == data, name + ": func_read_data " + row_hex(seen, width) + " before the test, written " +
                                        row_hex(data, width));
      }
    });
    harness.step(harness.random_range(5, 40));
    session.start(to_node(node, 1u << slot), start_flags(false, false, false, TMB_BG_SOLID));
    session.run({array}, 400000);
    watch->reading = false;
    harness.func_read(array, false);
    harness.check(watch->high_clocks > 2 * desc.depth && watch->data_clocks > 0,
                  name + ": " + std::to_string(watch->high_clocks) + " clocks with test_active high, " +
                      std::to_string(watch->data_clocks) + " before the rise");
    session.clear(node, 1u << slot);
  }
  session.finish();
}

// FUNCTIONAL WRITES ACROSS A CHANGE OF THE REPAIR REGISTERS

TMB_TEST(repair_change_under_writes, 8000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int slot = 2;
  const SlotDesc& desc = session.slot(slot);
  const int depth = desc.depth;
  // The replaced column holds a 1 in the stored word of the data written: on an ECC array a data column
  const int data_bit = static_cast<int>(harness.random_range(0, desc.data_width() - 1));
  const int column = desc.ecc ? ecc_data_column(data_bit) : data_bit;
  const uint32_t spare_column = TMB_REPAIR_COL0_VALID | static_cast<uint32_t>(column);  // new value, spare column 0

  // Every clock writes ones to row (cycle mod depth) of slot 2 of every node. Spare column 0 takes
  // the replaced bit once the new register is in force and zero before, so after depth clocks
  // each row tells which register its write used.
  bool writing = false;
  auto write_rows = [&] {
    for (int node = 0; node < session.nodes(); node++) {
      harness.func_write(node * 4 + slot, writing, static_cast<uint32_t>((harness.cycle() + 1) % depth),
                         ones_below(desc.data_width()));
    }
  };
  harness.every_cycle(write_rows);

  // The first cycle whose write used the new register, and whether the rows show one change only
  auto change_cycle = [&](int node, uint64_t end, bool& single) {
    const SramModel& ram = harness.ram(node, slot);
    uint64_t first = 0;
    single = true;
    bool previous = false;
    for (uint64_t cycle = end - depth + 1; cycle <= end; cycle++) {
      const RowBits cells = ram.peek(static_cast<int>(cycle % depth));
      const bool now = row_bit(cells, desc.width);
      if (now && !previous) {
        single = single && first == 0;
        first = cycle;
      }
      if (!now && previous) single = false;
      previous = now;
    }
    return first;
  };
  auto stop_writes = [&](const std::string& name) {
    writing = false;
    harness.step(2);
    for (int node = 0; node < session.nodes(); node++) harness.func_write(node * 4 + slot, false);
    const uint64_t end = harness.cycle() - 1;  // the write set up before the flag fell
    harness.require(end >= static_cast<uint64_t>(depth), name + ": too few writes");
    return end;
  };

  // WRITE_REPAIR changes one array's register before its node answers
  for (int round = 0; round < 3; round++) {
    const std::string name = "WRITE_REPAIR, round " + std::to_string(round);
    const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
    writing = true;
    harness.step(static_cast<uint64_t>(depth) / 2);
    const Packet request = bridge.request(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {0, spare_column});
    bridge.send(request);
    harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 2000), name + ": not sent");
    const uint64_t sent = bridge.last_word_cycle();
    harness.check(bridge.wait(request).status() == TMB_ST_OK, name + ": refused");
    const uint64_t answered = harness.cycle();
    harness.step(static_cast<uint64_t>(depth) / 2);
    const uint64_t end = stop_writes(name);
    bool single = false;
    const uint64_t first = change_cycle(node, end, single);
    harness.check(single && first > sent && first <= answered,
                  name + ": writes used the new register from cycle " + std::to_string(first) + (single ? "" : " with gaps") +
                      ", the command's last word went in at " + std::to_string(sent) + " and the answer came at " +
                      std::to_string(answered));
    session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {0, 0});
  }

  // A chain load changes node n's registers n + 1 clocks after the root drives the update
  for (int node = 0; node < session.nodes(); node++) {
    session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {0, spare_column});
  }
  session.ok(to_root(), TMB_OP_CHAIN_CAPTURE);
  for (int node = 0; node < session.nodes(); node++) session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {0, 0});
  writing = true;
  const Packet load = bridge.request(to_root(), TMB_OP_CHAIN_LOAD);
  bridge.send(load);
  harness.check(bridge.wait(load).status() == TMB_ST_OK, "CHAIN_LOAD refused");
  const uint64_t end = stop_writes("CHAIN_LOAD");
  std::vector<uint64_t> changes;
  for (int node = 0; node < session.nodes(); node++) {
    bool single = false;
    changes.push_back(change_cycle(node, end, single));
    harness.check(single && changes.back() != 0, "CHAIN_LOAD: node " + std::to_string(node) + " writes used the new register from cycle " +
                                                     std::to_string(changes.back()) + (single ? "" : " with gaps"));
  }
  for (int node = 1; node < session.nodes(); node++) {
    harness.check(changes[node] == changes[0] + static_cast<uint64_t>(node),
                  "CHAIN_LOAD: node " + std::to_string(node) + " changed at cycle " + std::to_string(changes[node]) +
                      ", node 0 at " + std::to_string(changes[0]));
  }
  for (int node = 0; node < session.nodes(); node++) {
    const Packet read = session.ok(to_node(node, 1u << slot), TMB_OP_READ_REPAIR);
    harness.check(read.payload == std::vector<uint32_t>({0, spare_column}), "node " + std::to_string(node) + " repair " + read.describe());
  }
  session.finish();
}
