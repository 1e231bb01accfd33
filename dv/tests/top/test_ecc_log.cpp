#include <algorithm>
#include <map>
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

// Functional reads of one row per array, driven after every rising edge. A read is presented in
// every clock while on, or in bursts when a burst chance is set.
class RowReads {
 public:
  RowReads(ModelBridge& bridge_in, int array_in, uint32_t row_in) : bridge(bridge_in), array(array_in), row(row_in) {
    bridge.harness.every_cycle([this] { drive(); });
  }

  ModelBridge& bridge;
  int array;
  uint32_t row;
  bool on = false;
  double burst_chance = 0;  // chance per clock that a burst of one to four reads starts
  uint64_t presented = 0;

  // Stops and waits until the last read's event has reached the log
  void stop() {
    on = false;
    burst_ = 0;
    bridge.harness.step(24);
  }

 private:
  void drive() {
    Harness& harness = bridge.harness;
    if (on && burst_chance > 0 && burst_ == 0 && harness.chance(burst_chance)) {
      burst_ = static_cast<int>(harness.random_range(1, 4));
    }
    const bool read = on && (burst_chance == 0 || burst_ > 0);
    if (read) {
      bridge.drive_read(array, row);
      presented++;
      if (burst_ > 0) burst_--;
    } else if (driving_) {
      bridge.drive_idle(array);
    }
    driving_ = read;
  }

  int burst_ = 0;
  bool driving_ = false;  // the pins hold this reader's read
};

// A row written with random data and one stuck cell, so each read of it is corrected
struct StuckRow {
  int array = 0;
  uint32_t row = 0;
  Bits data;
  Bits stored;  // the stored columns the row holds with the stuck cell
  EccEvent event;
};

void write_row(ModelBridge& bridge, int array, uint32_t row, const Bits& data) {
  bridge.drive_write(array, row, data);
  bridge.harness.step();
  bridge.drive_idle(array);
  bridge.harness.step(2);
}

StuckRow stuck_row(Session& session, int array, uint32_t row, int column = -1) {
  Harness& harness = session.harness;
  const SlotDesc& desc = session.slot(array % 4);
  const int code_words = ecc_code_words(desc.width);
  StuckRow result;
  result.array = array;
  result.row = row;
  result.data = random_bits(harness, desc.data_width());
  write_row(session.bridge, array, row, result.data);
  if (column < 0) column = static_cast<int>(harness.random_range(0, desc.width - 1));
  result.stored = ecc_encode(result.data, code_words);
  const bool value = !result.stored.get(column);
  harness.ram(array / 4, array % 4).inject(std::string(value ? "SA1 " : "SA0 ") + cell(static_cast<int>(row), column),
                                           harness.cycle());
  result.stored.set(column, value);
  result.event = EccEvent::from_read(array % 4, static_cast<int>(row), false, false, ecc_decode(result.stored, code_words));
  harness.require(result.event.corrected_words() == 1 && result.event.uncorrectable_words() == 0,
                  "the model does not correct one stuck cell: " + result.event.describe());
  return result;
}

// A code word of random data with two stored columns inverted in one code word, as the physical word
// of a RAM row with no spare column in use
Bits double_error_word(Harness& harness, const SlotDesc& desc, int& first, int& second) {
  const int code_words = ecc_code_words(desc.width);
  Bits word = ecc_encode(random_bits(harness, desc.data_width()), code_words);
  const int code = static_cast<int>(harness.random_range(0, code_words - 1));
  first = code * kEccCodeBits + static_cast<int>(harness.random_range(0, kEccCodeBits - 1));
  do {
    second = code * kEccCodeBits + static_cast<int>(harness.random_range(0, kEccCodeBits - 1));
  } while (second == first);
  word.set(first, !word.get(first));
  word.set(second, !word.get(second));
  return word;
}

std::string entry_text(const EccLogEntry& entry) {
  return "entry " + std::to_string(entry.number) + " (" + entry.event.describe() + ")";
}

}  // namespace

// READ_ECC THROUGH THE TAP WITH LOST ANSWERS AND TAP RESETS

// Every read of a row with one stuck cell gives the same event, so only the event number tells two
// entries apart. The host reads the log through the TAP, drops some answers as if corrupted, resets
// the TAP between reads and under a read in flight, and always acknowledges the last number it holds.
TMB_TEST(ecc_read_resend, 80000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int slot = ecc_slot(session);
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + slot;
  const uint32_t row = static_cast<uint32_t>(harness.random_range(0, session.slot(slot).depth - 1));
  const StuckRow target = stuck_row(session, array, row);

  RowReads reads(bridge, array, row);
  reads.burst_chance = 1.0 / 3000;
  reads.on = true;

  // The host's copy of the log by event number, and the last number it holds
  std::map<uint32_t, EccEvent> log;
  std::optional<uint16_t> held;
  auto keep = [&](const EccRead& read, const std::string& name) {
    uint32_t number = held ? static_cast<uint32_t>(*held) + 1 : 0;
    for (const EccLogEntry& entry : read.entries) {
      harness.check(entry.number == number, name + ": " + entry_text(entry) + " where the host expects number " +
                                                std::to_string(number));
      harness.check(entry.event == target.event, name + ": " + entry_text(entry) + ", every read gives " +
                                                     target.event.describe());
      const auto known = log.find(entry.number);
      if (known != log.end()) {
        harness.check(known->second == entry.event, name + ": " + entry_text(entry) + " changed between reads");
      }
      log[entry.number] = entry.event;
      held = entry.number;
      number = static_cast<uint32_t>(entry.number) + 1;
    }
  };
  auto read_word = [&] {
    const uint32_t most = static_cast<uint32_t>(harness.random_range(0, 9));
    return (held ? (TMB_ECC_ACK_VALID | *held) : 0u) | (most << TMB_ECC_MAX_SHIFT);
  };
  auto tap_reset = [&](int round) {
    if (round % 2) {
      bridge.tap_reset_tms();
    } else {
      bridge.tap_reset_pin(harness.random_range(5000, 60000));
    }
  };

  // Every kind once, then kept answers in half of the rounds
  const int rounds = 18;
  int kept = 0;
  int dropped = 0;
  int cut_in_flight = 0;
  int cut_partial = 0;
  int duplicates = 0;
  int between = 0;
  for (int round = 0; round < rounds; round++) {
    const int kind = round < 5 ? round : harness.chance(0.5) ? 0 : static_cast<int>(harness.random_range(1, 4));
    const std::string name = "round " + std::to_string(round);
    harness.step(harness.random_range(100, 3000));
    const Packet read = bridge.request(to_node(node, 1u << slot), TMB_OP_READ_ECC, {read_word()}, kTapPort);
    switch (kind) {
      case 0: {
        bridge.send(read, kTapPort);
        const Packet answer = bridge.wait(read, 2000000);
        harness.require(answer.status() == TMB_ST_OK, name + ": READ_ECC answered " + answer.describe());
        keep(parse_read_ecc(answer), name);
        kept++;
        if (round == 0 || harness.chance(0.3)) {
          tap_reset(round);
          between++;
        }
        break;
      }
      case 1: {
        // The answer is lost on the link, so the host keeps nothing of it
        bridge.send(read, kTapPort);
        const Packet answer = bridge.wait(read, 2000000);
        harness.require(answer.status() == TMB_ST_OK, name + ": READ_ECC answered " + answer.describe());
        dropped++;
        break;
      }
      case 2: {
        // The read leaves the framer and runs, and the TAP reset drops its answer
        bridge.send(read, kTapPort);
        harness.step(600);
        tap_reset(round);
        cut_in_flight++;
        break;
      }
      case 3: {
        // A TAP reset cuts the request before its CRC, so it never runs
        const std::vector<uint32_t> words = read.frame();
        bridge.send_words(std::vector<uint32_t>(words.begin(), words.begin() + harness.random_range(1, words.size() - 1)),
                          kTapPort);
        tap_reset(round);
        cut_partial++;
        break;
      }
      default: {
        // The answer is lost, and the same packet sent again is a duplicate that does not run
        bridge.send(read, kTapPort);
        const Packet first = bridge.wait(read, 2000000);
        harness.require(first.status() == TMB_ST_OK, name + ": READ_ECC answered " + first.describe());
        bridge.send(read, kTapPort);
        const Packet again = bridge.wait(read, 2000000);
        duplicates += harness.check(again.status() == TMB_ST_DUPLICATE && again.payload.empty(),
                                    name + ": the same READ_ECC again answered " + again.describe());
        break;
      }
    }
  }

  // The rest of the log once the reads stop. A held event enters the log after the read whose
  // acknowledge made room, so the log is empty only when two reads in a row find it so.
  reads.stop();
  EccRead last;
  bool empty_before = false;
  for (int count = 0;; count++) {
    harness.require(count < 40, "the log never emptied");
    const Packet answer = bridge.command(to_node(node, 1u << slot), TMB_OP_READ_ECC,
                                         {held ? (TMB_ECC_ACK_VALID | *held) : 0u}, kTapPort, 400000);
    harness.require(answer.status() == TMB_ST_OK, "READ_ECC answered " + answer.describe());
    last = parse_read_ecc(answer);
    keep(last, "final read " + std::to_string(count));
    const bool empty = last.count == 0 && last.left == 0;
    if (empty && empty_before) break;
    empty_before = empty;
  }

  // Every logged event exactly once and in order, and every read counted
  const uint32_t logged = last.next_number;
  harness.check(log.size() == logged && (log.empty() || log.rbegin()->first + 1 == logged),
                "the host holds " + std::to_string(log.size()) + " entries up to number " +
                    (log.empty() ? std::string("none") : std::to_string(log.rbegin()->first)) + ", the node logged " +
                    std::to_string(logged));
  harness.check(last.corrected == reads.presented && last.uncorrectable == 0,
                std::to_string(reads.presented) + " reads, counted " + std::to_string(last.corrected) + " corrected and " +
                    std::to_string(last.uncorrectable) + " uncorrectable");
  harness.check(last.not_logged + logged == reads.presented,
                std::to_string(logged) + " events logged and " + std::to_string(last.not_logged) + " not logged, for " +
                    std::to_string(reads.presented) + " reads");
  harness.check(!last.first_uncorrectable, "a first-uncorrectable event with no uncorrectable read");
  harness.note(std::to_string(reads.presented) + " reads, " + std::to_string(logged) + " logged; " + std::to_string(kept) +
               " answers kept, " + std::to_string(dropped) + " dropped, " + std::to_string(cut_in_flight) +
               " cut by a TAP reset in flight, " + std::to_string(cut_partial) + " requests cut, " +
               std::to_string(duplicates) + " duplicates, " + std::to_string(between) + " TAP resets between reads");
  harness.check(logged > 16 && last.not_logged > 0, "the case needs more than 16 logged events and some not logged");
  session.finish();
}

// REPAIR CHANGES UNDER FUNCTIONAL READS

namespace {

// Reads of a row in every clock around a change of its array's repair register. With a read in every
// clock, the reads presented from L + 1 clocks before the clock of the change up to that clock are in
// flight across it: L + 2 reads that give no event.
struct ChangeCase {
  Session& session;
  int slot;
  uint64_t latency;

  uint64_t in_flight() const { return latency + 2; }

  std::vector<uint64_t> under_reads(const std::vector<RowReads*>& readers, const std::function<void()>& change) {
    Harness& harness = session.harness;
    for (RowReads* reader : readers) {
      reader->presented = 0;
      reader->on = true;
    }
    harness.step(harness.random_range(40, 200));
    change();
    harness.step(harness.random_range(40, 200));
    std::vector<uint64_t> counts;
    for (RowReads* reader : readers) reader->on = false;
    harness.step(24);
    for (RowReads* reader : readers) counts.push_back(reader->presented);
    return counts;
  }

  // The counts after reads on both sides of the change: every read but those in flight gave an event
  void check_counts(const std::string& name, const EccRead& read, uint64_t reads, bool changed_rows) {
    Harness& harness = session.harness;
    const uint64_t counted = read.corrected + read.uncorrectable;
    harness.check(counted + in_flight() == reads,
                  name + ": " + std::to_string(reads) + " reads with one error each, counted " +
                      std::to_string(read.corrected) + " corrected and " + std::to_string(read.uncorrectable) +
                      " uncorrectable, where the " + std::to_string(in_flight()) + " reads in flight give none");
    if (changed_rows) {
      harness.check(read.corrected > 0 && read.uncorrectable > 0,
                    name + ": the reads did not straddle the change (" + std::to_string(read.corrected) + " corrected, " +
                        std::to_string(read.uncorrectable) + " uncorrectable)");
    }
  }
};

}  // namespace

// The main row has one stuck cell and the spare row that the change adds holds a word with two
// errors in one code word, as a spare row the tile never wrote. WRITE_REPAIR, APPLY_RA after a raw run
// and CHAIN_LOAD each add the spare row under reads of the row in every clock.
TMB_TEST(ecc_repair_change, 60000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int slot = ecc_slot(session);
  const SlotDesc& desc = session.slot(slot);
  const int code_words = ecc_code_words(desc.width);
  ChangeCase change{session, slot, static_cast<uint64_t>(desc.latency)};
  std::vector<std::unique_ptr<RowReads>> all_readers;  // their hooks run to the end of the test

  // A spare row holding a double error, and the event a read of the row through it gives
  auto spoil_spare = [&](int node, int spare_row, uint32_t row) {
    int first = 0;
    int second = 0;
    const Bits word = double_error_word(harness, desc, first, second);
    harness.ram(node, slot, true).poke(spare_row, to_row(word), harness.cycle());
    const EccEvent event = EccEvent::from_read(slot, static_cast<int>(row), true, false, ecc_decode(word, code_words));
    harness.require(event.uncorrectable_words() == 1 && event.corrected_words() == 0,
                    "the model does not flag columns " + std::to_string(first) + " and " + std::to_string(second) +
                        " uncorrectable: " + event.describe());
    return event;
  };

  // After the change, the row is rewritten and its reads come clean from the spare row
  auto rewrite = [&](const std::string& name, RowReads& reader, const EccRead& before) {
    write_row(bridge, reader.array, reader.row, random_bits(harness, desc.data_width()));
    reader.on = true;
    harness.step(harness.random_range(100, 300));
    reader.stop();
    const EccRead after = session.read_ecc(reader.array);
    harness.check(after.corrected == before.corrected && after.uncorrectable == before.uncorrectable,
                  name + ": reads of the rewritten spare row were counted (" + std::to_string(after.corrected) +
                      " corrected and " + std::to_string(after.uncorrectable) + " uncorrectable, before " +
                      std::to_string(before.corrected) + " and " + std::to_string(before.uncorrectable) + ")");
  };

  auto check_first = [&](const std::string& name, const EccRead& read, const EccEvent& want) {
    harness.check(read.first_uncorrectable && *read.first_uncorrectable == want,
                  name + ": first-uncorrectable " +
                      (read.first_uncorrectable ? read.first_uncorrectable->describe() : std::string("not valid")) +
                      ", expected " + want.describe());
  };

  // WRITE_REPAIR
  {
    const std::string name = "WRITE_REPAIR";
    const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
    const int array = node * 4 + slot;
    const uint32_t row = static_cast<uint32_t>(harness.random_range(0, desc.depth - 1));
    stuck_row(session, array, row);
    const EccEvent spare_event = spoil_spare(node, 0, row);
    std::vector<RowReads*> readers{all_readers.emplace_back(std::make_unique<RowReads>(bridge, array, row)).get()};
    const std::vector<uint64_t> reads = change.under_reads(readers, [&] {
      session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {TMB_REPAIR_ROW0_VALID | row, 0});
    });
    const EccRead read = session.read_ecc(array);
    change.check_counts(name, read, reads[0], true);
    check_first(name, read, spare_event);
    rewrite(name, *readers[0], read);
    harness.ram(node, slot).clear_faults();
    session.clear_ecc(to_node(node, 1u << slot));
    session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {0, 0});
  }

  // APPLY_RA AFTER A RAW RUN
  {
    const std::string name = "APPLY_RA";
    const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
    const int array = node * 4 + slot;
    const uint32_t row = static_cast<uint32_t>(harness.random_range(2, desc.depth - 1));

    // Three stuck-at-0 cells in the row's first code word make it a must-repair row. Data with a 1 in
    // the last of them leaves one error for the functional reads.
    std::vector<int> columns;
    while (columns.size() < 3) {
      const int column = static_cast<int>(harness.random_range(0, kEccDataBits - 1));
      if (std::find(columns.begin(), columns.end(), column) == columns.end()) columns.push_back(column);
    }
    for (int column : columns) harness.ram(node, slot).inject("SA0 " + cell(static_cast<int>(row), column), harness.cycle());
    session.configure(to_node(node), march_c_minus());
    session.start(to_node(node, 1u << slot), start_flags(true, true, false, TMB_BG_CHECKERBOARD));
    session.run({array}, 4000000);
    session.ok(to_node(node, 1u << slot), TMB_OP_RUN_RA);
    const Packet analysis = session.ok(to_node(node, 1u << slot), TMB_OP_READ_RA);
    harness.require(!analysis.payload.empty() && (analysis.payload[0] & TMB_RA_RESULT_MASK) == TMB_RA_REPAIRED &&
                        ((analysis.payload[0] >> TMB_RA_ROWS_SHIFT) & TMB_RA_SPARES_MASK) > 0,
                    name + ": the analysis gave " + analysis.describe());

    Bits data = random_bits(harness, desc.data_width());
    data.set(columns[0], false);
    data.set(columns[1], false);
    data.set(columns[2], true);
    write_row(bridge, array, row, data);
    Bits stored = ecc_encode(data, code_words);
    stored.set(columns[2], false);
    const EccEvent main_event = EccEvent::from_read(slot, static_cast<int>(row), false, false, ecc_decode(stored, code_words));
    harness.require(main_event.corrected_words() == 1, name + ": the model gives " + main_event.describe());
    const EccEvent spare_event = spoil_spare(node, 0, row);
    harness.ram(node, slot, true).poke(1, harness.ram(node, slot, true).peek(0), harness.cycle());

    std::vector<RowReads*> readers{all_readers.emplace_back(std::make_unique<RowReads>(bridge, array, row)).get()};
    const std::vector<uint64_t> reads =
        change.under_reads(readers, [&] { session.ok(to_node(node, 1u << slot), TMB_OP_APPLY_RA); });
    const EccRead read = session.read_ecc(array);
    change.check_counts(name, read, reads[0], true);
    check_first(name, read, spare_event);
    rewrite(name, *readers[0], read);
    session.clear_ecc(to_node(node, 1u << slot));
    session.ok(to_node(node, 1u << slot), TMB_OP_CLEAR_STATUS);
    session.ok(to_node(node, 1u << slot), TMB_OP_WRITE_REPAIR, {0, 0});
    harness.ram(node, slot).clear_faults();
  }

  // CHAIN_LOAD
  {
    // The root copy gets the target's spare row, the register is cleared, and the load puts it back.
    // The load writes every register, so the reads of the other nodes lose their reads in flight too.
    const std::string name = "CHAIN_LOAD";
    const int target = static_cast<int>(harness.random_range(0, session.nodes() - 1));
    const uint32_t row = static_cast<uint32_t>(harness.random_range(0, desc.depth - 1));
    session.ok(to_node(target, 1u << slot), TMB_OP_WRITE_REPAIR, {TMB_REPAIR_ROW0_VALID | row, 0});
    session.ok(to_root(), TMB_OP_CHAIN_CAPTURE);
    session.ok(to_node(target, 1u << slot), TMB_OP_WRITE_REPAIR, {0, 0});

    std::vector<RowReads*> readers;
    EccEvent spare_event;
    for (int node = 0; node < session.nodes(); node++) {
      const uint32_t own_row = node == target ? row : static_cast<uint32_t>(harness.random_range(0, desc.depth - 1));
      stuck_row(session, node * 4 + slot, own_row);
      if (node == target) spare_event = spoil_spare(node, 0, row);
      readers.push_back(all_readers.emplace_back(std::make_unique<RowReads>(bridge, node * 4 + slot, own_row)).get());
    }
    const std::vector<uint64_t> reads = change.under_reads(readers, [&] { session.ok(to_root(), TMB_OP_CHAIN_LOAD); });
    for (int node = 0; node < session.nodes(); node++) {
      const std::string where = name + ", node " + std::to_string(node);
      const EccRead read = session.read_ecc(node * 4 + slot);
      change.check_counts(where, read, reads[node], node == target);
      if (node == target) {
        check_first(where, read, spare_event);
        rewrite(where, *readers[node], read);
      } else {
        harness.check(read.uncorrectable == 0 && !read.first_uncorrectable, where + ": uncorrectable reads counted");
      }
    }
    const Packet repair = session.ok(to_node(target, 1u << slot), TMB_OP_READ_REPAIR);
    harness.check(repair.payload == std::vector<uint32_t>({TMB_REPAIR_ROW0_VALID | row, 0}),
                  name + ": repair words " + describe_words(repair.payload));
  }
  session.finish();
}

// CLEAR_ECC AND THE THRESHOLD UNDER FUNCTIONAL TRAFFIC

TMB_TEST(ecc_clear_threshold, 40000000) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  const int slot = ecc_slot(session);
  const int node = static_cast<int>(harness.random_range(0, session.nodes() - 1));
  const int array = node * 4 + slot;
  const uint32_t route = to_node(node, 1u << slot);
  const StuckRow target = stuck_row(session, array, static_cast<uint32_t>(harness.random_range(0, session.slot(slot).depth - 1)));

  // Reads of the row in the clocks of a window set per round
  uint64_t window_from = 0;
  uint64_t window_to = 0;
  uint64_t window_reads = 0;
  bool window_driving = false;
  harness.every_cycle([&] {
    const uint64_t next = harness.cycle() + 1;
    if (next >= window_from && next < window_to) {
      bridge.drive_read(array, target.row);
      window_reads++;
      window_driving = true;
    } else if (window_driving) {
      bridge.drive_idle(array);
      window_driving = false;
    }
  });

  // EVENTS IN THE CLOCK OF A CLEAR

  // A burst of reads whose events reach the log in consecutive clocks, moved by one clock per round
  // across the CLEAR_ECC. An event that reaches the log in the clear's clock is kept and counted after
  // it. An event that waits in the holding register in that clock is emptied: it is not counted or
  // logged and takes no number. Which event waits there is timing that the testbench does not see, so
  // a round may lose at most one event, and the model places it.
  const uint64_t burst = 4;
  harness.port_in().gap = 0;
  const Packet probe = bridge.request(route, TMB_OP_CLEAR_ECC);
  const uint64_t probe_sent = harness.cycle();
  bridge.send(probe);
  harness.require(bridge.wait(probe).status() == TMB_ST_OK, "CLEAR_ECC refused");
  const uint64_t answer_delay = harness.cycle() - probe_sent;
  EccRead before = session.read_ecc(array);
  int inside = 0;
  int kept_rounds = 0;
  int emptied_rounds = 0;
  for (uint64_t offset = 2; offset + burst <= answer_delay + 8; offset++) {
    const std::string name = "clear with reads from offset " + std::to_string(offset);
    const Packet clear = bridge.request(route, TMB_OP_CLEAR_ECC);
    const uint64_t sent = harness.cycle();
    window_from = sent + offset;
    window_to = window_from + burst;
    window_reads = 0;
    bridge.send(clear);
    harness.require(bridge.wait(clear).status() == TMB_ST_OK, name + ": CLEAR_ECC refused");
    harness.require(harness.wait_until([&] { return harness.cycle() > window_to + 16; }, 4000), name + ": reads not done");
    harness.require(window_reads == burst, name + ": " + std::to_string(window_reads) + " reads presented");
    const EccRead after = session.read_ecc(array);

    // Every event but one emptied by the clear was logged, and those after the clear are counted and
    // still in the log
    const uint64_t count = after.corrected;
    const uint64_t numbered = (after.next_number + 0x10000u - before.next_number) & 0xFFFFu;
    const uint64_t emptied = burst - std::min(numbered, burst);
    harness.check(numbered == burst || numbered + 1 == burst,
                  name + ": event number " + std::to_string(after.next_number) + " after " + std::to_string(burst) +
                      " events from " + std::to_string(before.next_number) + ", where at most one is emptied");
    harness.check(after.count == static_cast<int>(count) && after.left == static_cast<int>(count) && count <= numbered,
                  name + ": " + std::to_string(count) + " corrected counted after the clear, " +
                      std::to_string(after.count) + " entries in the log, " + std::to_string(numbered) + " numbered");
    for (size_t index = 0; index < after.entries.size(); index++) {
      const EccLogEntry& entry = after.entries[index];
      const uint32_t want = (after.next_number + 0x10000u - after.entries.size() + index) & 0xFFFFu;
      harness.check(entry.number == want && entry.event == target.event,
                    name + ": " + entry_text(entry) + ", expected number " + std::to_string(want) + " with " +
                        target.event.describe());
    }
    harness.check(after.not_logged == 0 && after.uncorrectable == 0, name + ": events not logged or uncorrectable");
    if (count > 0 && count < burst) inside++;
    if (count == burst) kept_rounds++;
    if (emptied > 0) emptied_rounds++;
    before = after;
  }
  harness.port_in().gap = 0.25;
  harness.note("clear answered " + std::to_string(answer_delay) + " clocks after it was sent; " + std::to_string(inside) +
               " rounds met the clear inside a burst, " + std::to_string(emptied_rounds) +
               " emptied an event from the holding register");
  harness.check(inside > 0 && kept_rounds > 0, "no round met the clear inside a burst of events");

  // THRESHOLD

  // irq_ecc edges, after each rising edge
  uint64_t irq_rise = 0;
  uint64_t irq_fall = 0;
  bool irq_last = harness.irq_ecc();
  harness.every_cycle([&] {
    const bool now = harness.irq_ecc();
    if (now && !irq_last) irq_rise = harness.cycle();
    if (!now && irq_last) irq_fall = harness.cycle();
    irq_last = now;
  });

  // Alarm bits of READ_STATUS and of the TAP's STATUS, and irq_ecc, for the alarm the threshold gives
  auto check_alarm = [&](const std::string& name, bool want) {
    harness.require(bridge.settle_all(400000), name + ": answers missing");
    harness.step(8);
    harness.require(bridge.ecc_settled(node), name + ": the model's ECC state of node " + std::to_string(node) + " is open");
    harness.check(bridge.ecc_state(node).alarm() == want,
                  name + ": the model's alarm is " + (want ? "low" : "high") + " where the counts give the opposite");
    const std::vector<uint32_t> status = session.status(node);
    harness.check(((status[0] & TMB_NODE_ECC_ALARM) != 0) == want && !(status[0] & TMB_NODE_ECC_UNCORRECTABLE),
                  name + ": READ_STATUS node word " + hex_word(status[0]));
    const uint32_t tap = session.tap_status();
    harness.check(((tap & TMB_STATUS_ECC_ALARM) != 0) == want && !(tap & TMB_STATUS_ECC_UNCORRECTABLE),
                  name + ": TAP STATUS " + hex_word(tap));
    harness.check(harness.irq_ecc() == want, name + ": irq_ecc is " + (harness.irq_ecc() ? "high" : "low"));
  };

  // A SET_ECC of the threshold; the alarm edge must follow its last word and come before its answer
  auto set_threshold = [&](const std::string& name, uint32_t threshold, bool want) {
    const Packet set = bridge.request(route, TMB_OP_SET_ECC, {TMB_ECC_LOG_FUNCTIONAL | (threshold << TMB_ECC_THRESHOLD_SHIFT), 0});
    const bool was = harness.irq_ecc();
    irq_rise = irq_fall = 0;
    bridge.send(set);
    harness.require(harness.wait_until([&] { return bridge.last_word_cycle() != 0; }, 2000), name + ": not sent");
    const uint64_t sent = bridge.last_word_cycle();
    harness.require(bridge.wait(set).status() == TMB_ST_OK, name + ": SET_ECC refused");
    const uint64_t answered = harness.cycle();
    check_alarm(name, want);
    if (was != want) {
      const uint64_t edge = want ? irq_rise : irq_fall;
      harness.check(edge > sent && edge <= answered + 3, name + ": irq_ecc changed at cycle " + std::to_string(edge) +
                                                             ", the request's last word went in at " + std::to_string(sent) +
                                                             " and its answer came at " + std::to_string(answered));
    }
  };

  const uint64_t corrected_reads = harness.random_range(5, 8);
  session.clear_ecc(route);
  window_from = harness.cycle() + 2;
  window_to = window_from + corrected_reads;
  harness.step(corrected_reads + 24);
  const EccRead counted = session.read_ecc(array);
  harness.require(counted.corrected == corrected_reads,
                  std::to_string(counted.corrected) + " corrected counted for " + std::to_string(corrected_reads) + " reads");
  check_alarm("no threshold", false);
  set_threshold("threshold above the count", static_cast<uint32_t>(corrected_reads) + 1, false);
  set_threshold("threshold lowered to the count", static_cast<uint32_t>(corrected_reads), true);
  set_threshold("threshold raised again", 0xFFFFu, false);
  set_threshold("threshold lowered below the count", static_cast<uint32_t>(corrected_reads) - 3, true);
  set_threshold("threshold off", 0, false);
  set_threshold("threshold of one", 1, true);

  // CLEAR_ECC zeroes the count, so the alarm falls, and the threshold stays
  irq_fall = 0;
  const Packet clear = bridge.request(route, TMB_OP_CLEAR_ECC);
  bridge.send(clear);
  harness.require(bridge.wait(clear).status() == TMB_ST_OK, "CLEAR_ECC refused");
  const uint64_t cleared = harness.cycle();
  check_alarm("after CLEAR_ECC", false);
  harness.check(irq_fall != 0 && irq_fall <= cleared + 3, "irq_ecc fell at cycle " + std::to_string(irq_fall) +
                                                              " for a CLEAR_ECC answered at " + std::to_string(cleared));
  const EccRead after_clear = session.read_ecc(array);
  harness.check(after_clear.threshold == 1 && after_clear.corrected == 0,
                "after CLEAR_ECC the threshold is " + std::to_string(after_clear.threshold) + " and the count " +
                    std::to_string(after_clear.corrected));

  // MULTICAST

  // Events on every node, then SET_ECC and CLEAR_ECC to all nodes with merged answers
  std::vector<std::unique_ptr<RowReads>> readers;
  for (int other = 0; other < session.nodes(); other++) {
    if (other == node) continue;
    const StuckRow row = stuck_row(session, other * 4 + slot, static_cast<uint32_t>(harness.random_range(0, session.slot(slot).depth - 1)));
    readers.push_back(std::make_unique<RowReads>(bridge, other * 4 + slot, row.row));
    readers.back()->burst_chance = 1.0 / 40;
    readers.back()->on = true;
  }
  window_from = harness.cycle() + 2;
  window_to = window_from + 6;
  harness.step(300);
  const uint32_t nodes = session.all_nodes();
  const Packet set = session.set_ecc(to_nodes(nodes, 1u << slot), true, 2, 0);
  harness.check(set.payload.size() == 3 && (set.payload[0] & 0xFFFFu) == nodes && (set.payload[1] & 0xFFu) == (1u << slot) &&
                    set.payload[2] == static_cast<uint32_t>(session.nodes()),
                "multicast SET_ECC answered " + set.describe());
  for (auto& reader : readers) reader->stop();
  check_alarm("multicast threshold of two", true);
  for (int other = 0; other < session.nodes(); other++) {
    const EccRead read = session.read_ecc(other * 4 + slot);
    harness.check(read.threshold == 2 && read.log_functional, "node " + std::to_string(other) + " after the multicast SET_ECC: threshold " +
                                                                  std::to_string(read.threshold));
  }
  const Packet merged = session.clear_ecc(to_nodes(nodes, 1u << slot));
  harness.check(merged.payload.size() == 3 && (merged.payload[0] & 0xFFFFu) == nodes && merged.payload[2] == static_cast<uint32_t>(session.nodes()),
                "multicast CLEAR_ECC answered " + merged.describe());
  check_alarm("after the multicast CLEAR_ECC", false);
  for (int other = 0; other < session.nodes(); other++) {
    const EccRead read = session.read_ecc(other * 4 + slot);
    harness.check(read.corrected == 0 && read.count == 0 && read.threshold == 2,
                  "node " + std::to_string(other) + " after the multicast CLEAR_ECC: " + std::to_string(read.corrected) +
                      " corrected, " + std::to_string(read.count) + " entries");
  }
  session.finish();
}
