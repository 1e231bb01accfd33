#include "../tests/top/top_session.h"

using namespace tmb;

namespace {

Bits random_bits(Harness& harness, int width) {
  Bits bits;
  for (uint32_t& word : bits.word) word = static_cast<uint32_t>(harness.random()());
  return bits.masked(width);
}

}  // namespace

// RANDOM FUNCTIONAL TRAFFIC ON ONE NODE

// Reads and writes in random clocks on every array of one node, with stuck cells in data and check
// columns, a spare row and a spare column, and a few clocks of injection on the ECC array. The bridge
// checks every RAM access, every read's data and flags, and every ECC event through READ_ECC.
TMB_TEST(functional_traffic, 3000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));

  // Faults and repairs
  for (int slot = 0; slot < 4; slot++) {
    const SlotDesc& desc = session.slot(slot);
    const int rows = std::min(desc.depth, 16);
    for (int fault = 0; fault < 3; fault++) {
      const int row = static_cast<int>(harness.random_range(0, rows - 1));
      const int bit = static_cast<int>(harness.random_range(0, desc.width - 1));
      harness.ram(node, slot).inject(std::string(fault % 2 ? "SA1" : "SA0") + " row=" + std::to_string(row) +
                                         " bit=" + std::to_string(bit),
                                     harness.cycle());
    }
    const uint32_t spare_row = static_cast<uint32_t>(harness.random_range(0, rows - 1));
    const uint32_t spare_column = static_cast<uint32_t>(harness.random_range(0, desc.width - 1));
    session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR,
               {TMB_REPAIR_ROW0_VALID | spare_row, TMB_REPAIR_COL1_VALID | (spare_column << TMB_REPAIR_COL1_SHIFT)});
  }

  // Traffic on the first rows, so that reads meet written rows and faults
  auto traffic = [&](uint64_t clocks) {
    for (uint64_t clock = 0; clock < clocks; clock++) {
      for (int slot = 0; slot < 4; slot++) {
        const SlotDesc& desc = session.slot(slot);
        const uint32_t rows = static_cast<uint32_t>(std::min(desc.depth, 16));
        const bool read = harness.chance(0.6);
        const bool write = harness.chance(0.3);
        bridge.drive(node * 4 + slot, read, static_cast<uint32_t>(harness.random_range(0, rows - 1)), write,
                     static_cast<uint32_t>(harness.random_range(0, rows - 1)), random_bits(harness, desc.data_width()));
      }
      harness.step();
    }
    bridge.drive_idle_all();
    harness.step(8);
  };
  traffic(600);

  // ECC state of the node's ECC arrays, read while the traffic goes on
  for (int slot = 0; slot < 4; slot++) {
    if (!session.slot(slot).ecc) continue;
    const int array = node * 4 + slot;
    session.read_ecc(array);
    session.set_ecc(to_node(node, 1u << slot), true, 4,
                    inject_word(3, true, 70, harness.chance(0.5), TMB_INJECT_ONCE, true, false));
    traffic(200);
    session.set_ecc(to_node(node, 1u << slot), true, 0,
                    inject_word(static_cast<int>(harness.random_range(0, session.slot(slot).width - 1)), true, 0, false,
                                TMB_INJECT_ALWAYS, true, false));
    traffic(100);
    EccRead read = session.read_ecc(array);
    uint16_t last = 0;
    for (const EccLogEntry& entry : read.entries) last = entry.number;
    if (!read.entries.empty()) session.read_ecc(array, last);
    session.clear_ecc(to_node(node, 1u << slot));
    traffic(300);
    session.read_ecc(array);
    session.tap_status();
  }
  const FunctionalStats& stats = bridge.functional_stats();
  harness.check(stats.reads_checked > 500 && stats.writes_checked > 300,
                "too little checked traffic: " + std::to_string(stats.reads_checked) + " reads, " +
                    std::to_string(stats.writes_checked) + " writes");
  session.finish();
}
