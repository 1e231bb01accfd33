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

// ECC VIEW UNDER THE MODEL

// An ECC-view March C- on one node's ECC array with a stuck data cell (corrected, not a fail), two
// stuck cells in one code word (uncorrectable fails) and a next-write test injection, with READ_ECC
// polls while it runs. The fail stream, the counts and the log are the model's.
TMB_TEST(ecc_view_run, 6000000) {
  Session session(harness);
  session.boot();
  int slot = -1;
  for (int index = 0; index < 4; index++) {
    if (session.slot(index).ecc) slot = index;
  }
  harness.require(slot >= 0, "no ECC slot in this build");
  const SlotDesc& desc = session.slot(slot);
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + slot;
  const int stuck_row = static_cast<int>(harness.random_range(0, desc.depth - 1));
  const int double_row = (stuck_row + 1 + static_cast<int>(harness.random_range(0, desc.depth - 2))) % desc.depth;
  auto stick = [&](int row, int column, bool value) {
    harness.ram(node, slot).inject(std::string(value ? "SA1" : "SA0") + " row=" + std::to_string(row) +
                                       " bit=" + std::to_string(column),
                                   harness.cycle());
  };
  stick(stuck_row, ecc_data_column(static_cast<int>(harness.random_range(0, desc.data_width() - 1))), true);
  stick(double_row, ecc_data_column(3), true);
  stick(double_row, ecc_data_column(41), true);  // same checkerboard phase as bit 3

  session.configure(to_node(node), march_c_minus());
  session.set_ecc(to_node(node, 1u << slot), true, 0,
                  inject_word(7, true, 0, false, TMB_INJECT_ONCE, false, true));
  const uint32_t flags = start_flags(true, false, false, TMB_BG_CHECKERBOARD) | TMB_START_ECC_VIEW;
  harness.check(session.start(to_node(node, 1u << slot), flags).status() == TMB_ST_OK, "ECC-view START refused");
  for (int poll = 0; poll < 3; poll++) {
    harness.step(static_cast<uint64_t>(desc.depth));
    session.read_ecc(array);
  }
  session.run({array}, 4000000);
  session.check_stream(array);
  const EccRead read = session.read_ecc(array);
  harness.check(read.uncorrectable > 0 && read.corrected > 0 && read.first_uncorrectable &&
                    read.first_uncorrectable->row == double_row,
                "ECC-view run: " + std::to_string(read.corrected) + " corrected, " +
                    std::to_string(read.uncorrectable) + " uncorrectable code words");
  const std::vector<uint32_t> status = session.status(node);
  harness.check((status[0] & TMB_NODE_ECC_ALARM) && (Session::slot_word(status, slot) & TMB_SLOT_ECC_VIEW),
                "READ_STATUS shows no alarm or no ECC view after the run");
  session.tap_status();
  session.finish();
}
