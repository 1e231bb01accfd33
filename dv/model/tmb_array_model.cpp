#include <algorithm>
#include <cstdio>

#include "tmb_model.h"

namespace tmb {

// RECORDS
std::vector<uint32_t> Record::words() const {
  std::vector<uint32_t> result(TMB_RECORD_WORDS, 0);
  result[0] = (static_cast<uint32_t>(slot) << TMB_RECORD_SLOT_SHIFT) |
              (static_cast<uint32_t>(element) << TMB_RECORD_ELEMENT_SHIFT) |
              (static_cast<uint32_t>(op) << TMB_RECORD_OP_SHIFT) | (spare ? TMB_RECORD_SPARE : 0) |
              (register_file ? TMB_RECORD_REGISTER_FILE : 0) | (static_cast<uint32_t>(row) & TMB_RECORD_ROW_MASK) |
              ((static_cast<uint32_t>(ecc_result[0]) & TMB_RECORD_ECC_RESULT_MASK) << TMB_RECORD_ECC_RESULT0_SHIFT) |
              ((static_cast<uint32_t>(ecc_result[1]) & TMB_RECORD_ECC_RESULT_MASK) << TMB_RECORD_ECC_RESULT1_SHIFT);
  if (register_file) result[1] = (static_cast<uint32_t>(vreg) << 8) | static_cast<uint32_t>(vector_element);
  for (int i = 0; i < 5; i++) result[2 + i] = syndrome.word[i];
  return result;
}

Record Record::from_words(const uint32_t* words) {
  Record record;
  record.slot = words[0] >> TMB_RECORD_SLOT_SHIFT;
  record.element = (words[0] >> TMB_RECORD_ELEMENT_SHIFT) & 15;
  record.op = (words[0] >> TMB_RECORD_OP_SHIFT) & 7;
  record.spare = words[0] & TMB_RECORD_SPARE;
  record.register_file = words[0] & TMB_RECORD_REGISTER_FILE;
  record.row = words[0] & TMB_RECORD_ROW_MASK;
  record.vreg = (words[1] >> 8) & 0xFF;
  record.vector_element = words[1] & 0xFF;
  for (int i = 0; i < 5; i++) record.syndrome.word[i] = words[2 + i];
  record.ecc_result[0] = static_cast<int>((words[0] >> TMB_RECORD_ECC_RESULT0_SHIFT) & TMB_RECORD_ECC_RESULT_MASK);
  record.ecc_result[1] = static_cast<int>((words[0] >> TMB_RECORD_ECC_RESULT1_SHIFT) & TMB_RECORD_ECC_RESULT_MASK);
  return record;
}

// An ECC-view record whose code words both decoded clean has zero code syndromes in word 6, so the word
// is cleared only when a result is set
Bits Record::column_bits() const {
  Bits bits = syndrome;
  if (ecc_result[0] != TMB_ECC_NONE || ecc_result[1] != TMB_ECC_NONE) bits.word[TMB_RECORD_ECC_SYNDROME_WORD - 2] = 0;
  return bits;
}

std::string Record::describe() const {
  char text[200];
  std::snprintf(text, sizeof text, "slot=%d element=%d op=%d row=%d%s%s v%d[%d] syndrome=%s", slot, element, op,
                row, spare ? " spare" : "", register_file ? " rf" : "", vreg, vector_element,
                syndrome.hex().c_str());
  std::string result = text;
  if (ecc_result[0] || ecc_result[1]) {
    result += " ecc results " + std::to_string(ecc_result[0]) + "," + std::to_string(ecc_result[1]);
  }
  return result;
}

std::vector<uint32_t> RepairRegister::words() const {
  uint32_t word0 = (row_valid[1] ? TMB_REPAIR_ROW1_VALID : 0) |
                   ((static_cast<uint32_t>(row[1]) & TMB_REPAIR_ROW_MASK) << TMB_REPAIR_ROW1_SHIFT) |
                   (row_valid[0] ? TMB_REPAIR_ROW0_VALID : 0) | (static_cast<uint32_t>(row[0]) & TMB_REPAIR_ROW_MASK);
  uint32_t word1 = (col_valid[1] ? TMB_REPAIR_COL1_VALID : 0) |
                   ((static_cast<uint32_t>(col[1]) & TMB_REPAIR_COL_MASK) << TMB_REPAIR_COL1_SHIFT) |
                   (col_valid[0] ? TMB_REPAIR_COL0_VALID : 0) | (static_cast<uint32_t>(col[0]) & TMB_REPAIR_COL_MASK);
  return {word0, word1};
}

RepairRegister RepairRegister::from_words(uint32_t word0, uint32_t word1) {
  RepairRegister repair;
  repair.row_valid[1] = word0 & TMB_REPAIR_ROW1_VALID;
  repair.row[1] = (word0 >> TMB_REPAIR_ROW1_SHIFT) & TMB_REPAIR_ROW_MASK;
  repair.row_valid[0] = word0 & TMB_REPAIR_ROW0_VALID;
  repair.row[0] = word0 & TMB_REPAIR_ROW_MASK;
  repair.col_valid[1] = word1 & TMB_REPAIR_COL1_VALID;
  repair.col[1] = (word1 >> TMB_REPAIR_COL1_SHIFT) & TMB_REPAIR_COL_MASK;
  repair.col_valid[0] = word1 & TMB_REPAIR_COL0_VALID;
  repair.col[0] = word1 & TMB_REPAIR_COL_MASK;
  return repair;
}

// FUNCTIONAL PATH
int spare_row_of(const RepairRegister& repair, int row) {
  if (repair.row_valid[0] && repair.row[0] == row) return 0;
  if (repair.row_valid[1] && repair.row[1] == row) return 1;
  return -1;
}

static int physical_column_of(const RepairRegister& repair, int width, int logical) {
  if (repair.col_valid[0] && repair.col[0] == logical) return width;
  if (repair.col_valid[1] && repair.col[1] == logical) return width + 1;
  return logical;
}

// Logical columns to physical: data columns in place, spare column k takes the bit it replaces
static Bits steer_to_physical(const RepairRegister& repair, int width, const Bits& logical) {
  Bits physical = logical.masked(width);
  for (int k = 0; k < 2; k++) {
    if (repair.col_valid[k]) physical.set(width + k, logical.get(repair.col[k]));
  }
  return physical;
}

static Bits steer_to_logical(const RepairRegister& repair, int width, const Bits& physical) {
  Bits logical;
  for (int column = 0; column < width; column++) {
    logical.set(column, physical.get(physical_column_of(repair, width, column)));
  }
  return logical;
}

Bits functional_stored_word(const SlotDesc& desc, const RepairRegister& repair, const Bits& data, const Bits& flips) {
  const Bits logical = desc.ecc ? ecc_encode(data.masked(desc.data_width()), ecc_code_words(desc.width)) ^ flips
                                : data.masked(desc.width);
  return steer_to_physical(repair, desc.width, logical.masked(desc.width));
}

FunctionalResult functional_result(const SlotDesc& desc, const RepairRegister& repair, const Bits& physical) {
  FunctionalResult result;
  const Bits logical = steer_to_logical(repair, desc.width, physical);
  if (!desc.ecc) {
    result.data = logical;
    return result;
  }
  result.decoded = ecc_decode(logical, ecc_code_words(desc.width));
  result.data = result.decoded.data;
  result.corrected = result.decoded.corrected();
  result.uncorrectable = result.decoded.uncorrectable();
  result.event = result.decoded.event();
  return result;
}

// ARRAY
ArrayModel::ArrayModel(const BuildConfig& build_config, int node_index, int slot_index, const MemoryFactory& factory)
    : node(node_index),
      slot(slot_index),
      index(node_index * build_config.slots + slot_index),
      desc(build_config.slot[slot_index]),
      lane(node_index),
      build(build_config) {
  main = factory(index, false, desc.depth, desc.width + 2);
  spare = factory(index, true, 2, desc.width + 2);
}

void ArrayModel::start(const RunSettings& settings) {
  ra_result = 0;
  ra_repair = RepairRegister{};
  ra_rows = 0;
  ra_cols = 0;
  run = settings;
  cursor = Cursor{};
  operations_issued = 0;
  stop_cause = TMB_STOP_NONE;
  stop_element = 0;
  stop_op = 0;
  stop_row = 0;
  timing_stop_possible = false;
  timing_stopped = false;
  stream.clear();
  production_kept.clear();
  acknowledged = 0;
  dropped = 0;
  fail_reads = 0;
  fail_rows = 0;
  column_map = Bits{};
  failed_rows.clear();
  state = TMB_ARRAY_WAITING;
  granted = false;
  in_flight = true;
}

void ArrayModel::clear() {
  ra_result = 0;
  ra_repair = RepairRegister{};
  ra_rows = 0;
  ra_cols = 0;
  state = TMB_ARRAY_IDLE;
  run = RunSettings{};
  stop_cause = TMB_STOP_NONE;
  stop_element = 0;
  stop_op = 0;
  stop_row = 0;
  timing_stopped = false;
  timing_stop_possible = false;
  stream.clear();
  production_kept.clear();
  acknowledged = 0;
  dropped = 0;
  fail_reads = 0;
  fail_rows = 0;
  column_map = Bits{};
  failed_rows.clear();
  granted = false;
  in_flight = false;
}

uint32_t ArrayModel::visible_state() const { return timing_stopped ? static_cast<uint32_t>(TMB_ARRAY_STOPPED) : state; }

int ArrayModel::fifo_occupancy() const {
  const std::vector<Record>& fifo = run.diagnosis ? stream : production_kept;
  return static_cast<int>(fifo.size() - acknowledged);
}

const Record& ArrayModel::fifo_record(int offset) const {
  const std::vector<Record>& fifo = run.diagnosis ? stream : production_kept;
  return fifo.at(acknowledged + offset);
}

int ArrayModel::address_at(int order, int step, int stride_log2) const {
  int depth = desc.depth;
  int bits = desc.addr_bits;
  switch (order) {
    case TMB_ORDER_UP: return step;
    case TMB_ORDER_DOWN: return depth - 1 - step;
    case TMB_ORDER_COMPLEMENT: return (step % 2 == 0) ? step / 2 : depth - 1 - (step - 1) / 2;
    default: {
      int k = stride_log2;
      if (k == 0) return step;
      return ((step << k) | (step >> (bits - k))) & (depth - 1);
    }
  }
}

bool ArrayModel::background_bit(int row, int column) const {
  switch (run.background) {
    case TMB_BG_CHECKERBOARD: return ((row ^ column) & 1) != 0;
    case TMB_BG_ROW_STRIPE: return (row & 1) != 0;
    case TMB_BG_COLUMN_STRIPE: return (column & 1) != 0;
    case TMB_BG_WORD: return ((run.background_word >> (column % 32)) & 1u) != 0;
    default: return false;
  }
}

Bits ArrayModel::pattern(int row, bool polarity, int width) const {
  Bits bits;
  for (int column = 0; column < width; column++) bits.set(column, background_bit(row, column) != polarity);
  return bits;
}

int ArrayModel::physical_column(int logical) const { return physical_column_of(repair, desc.width, logical); }

// Logical data to the physical word of a repaired-view write
Bits ArrayModel::to_physical(const Bits& logical) const { return steer_to_physical(repair, desc.width, logical); }

Bits ArrayModel::to_logical(const Bits& physical) const { return steer_to_logical(repair, desc.width, physical); }

int ArrayModel::spare_for(int row) const { return spare_row_of(repair, row); }

Record ArrayModel::make_record(int element, int op, int row, bool spare_row_record, bool spare_flag,
                               const Bits& syndrome) const {
  Record record;
  record.slot = slot;
  record.element = element;
  record.op = op;
  record.spare = spare_flag;
  record.row = row;
  record.syndrome = syndrome;
  if (desc.register_file && !spare_row_record) {
    int per_lane = build.rf_elements_per_lane();
    record.register_file = true;
    record.vreg = (row / per_lane) * build.rf_banks + desc.rf_bank;
    record.vector_element = (row % per_lane) * build.rf_lanes + lane;
  }
  return record;
}

void ArrayModel::append(const Record& record) {
  stream.push_back(record);
  if (!run.diagnosis) {
    if (production_kept.size() - acknowledged < TMB_FAIL_FIFO_DEPTH) {
      production_kept.push_back(record);
    } else {
      dropped = std::min<uint32_t>(dropped + 1, 0xFFFF);
    }
  }
}

unsigned ArrayModel::note_compare(const NodeModel& node_model, int element, int op, int row, bool spare_hit,
                                  const Bits& main_syndrome, bool spare_valid, const Bits& spare_syndrome,
                                  const Bits& read_data, unsigned bp_pending, const EccDecoded* ecc) {
  bool main_fail = main_syndrome.any() || (ecc && ecc->uncorrectable());
  bool spare_fail = spare_valid && spare_syndrome.any();

  // Records, main row first
  if (main_fail && ecc) {
    Record record = make_record(element, op, row, false, spare_hit, main_syndrome);
    for (int k = 0; k < kEccMaxCodeWords; k++) {
      record.ecc_result[k] = ecc->code[k].result;
      record.syndrome.word[TMB_RECORD_ECC_SYNDROME_WORD - 2] |= static_cast<uint32_t>(ecc->code[k].syndrome) << (8 * k);
    }
    append(record);
  } else if (main_fail) {
    append(make_record(element, op, row, false, spare_hit, main_syndrome));
  }
  if (spare_fail) append(make_record(element, op, row, true, true, spare_syndrome));

  // Counters
  if (main_fail || spare_fail) fail_reads = std::min<uint32_t>(fail_reads + 1, 0xFFFF);
  if (main_fail && failed_rows.insert({element, row}).second) fail_rows = std::min<uint32_t>(fail_rows + 1, 0xFFFF);
  if (spare_fail && failed_rows.insert({element, -1 - row}).second) {
    fail_rows = std::min<uint32_t>(fail_rows + 1, 0xFFFF);
  }
  column_map = column_map | main_syndrome;
  if (spare_valid) column_map = column_map | spare_syndrome;

  // Stops decided at compare depend on pipeline timing
  if ((main_fail || spare_fail) && run.stop_on_fail) timing_stop_possible = true;
  unsigned data_hits = 0;
  for (int index = 0; index < 2; index++) {
    if (!(bp_pending & (1u << index))) continue;
    const Breakpoint& bp = node_model.breakpoints[index];
    Bits mask = bp.data_mask.masked(144);
    Bits equal = ~(read_data ^ bp.data_value) & mask;
    if (equal == mask) {
      timing_stop_possible = true;
      data_hits |= 1u << index;
    }
  }
  return data_hits;
}

uint32_t ArrayModel::fail_cols() const { return std::min(column_map.popcount(), 0xFFFF); }

// One operation of an ECC-view run: the repaired view through the encoder and the decoder
void ArrayModel::ecc_view_operation(NodeModel& node_model, int kind, int row, bool polarity, unsigned bp_pending,
                                    bool& fail_here, unsigned& data_hits) {
  const int code_words = ecc_code_words(desc.width);
  const int data_width = desc.data_width();
  const int spare_row = spare_for(row);
  ArrayMemory& memory = spare_row >= 0 ? *spare : *main;
  const int physical_row = spare_row >= 0 ? spare_row : row;
  const Bits data = pattern(row, polarity, data_width);
  const int element = cursor.element;
  const int op = cursor.op;
  auto stored = [&]() { return to_physical((ecc_encode(data, code_words) ^ node_model.ecc_test_write(slot)).masked(desc.width)); };
  if (kind == TMB_KIND_WRITE) {
    const Bits word = stored();
    memory.write(physical_row, word, time);
    if (spare_row >= 0) main->write(row, word, time);
    return;
  }
  const Bits expected = kind == TMB_KIND_READ ? data : pattern(row, !polarity, data_width);
  Bits physical;
  if (kind == TMB_KIND_READ) {
    physical = memory.read(physical_row, time);
  } else {
    const Bits word = stored();
    physical = memory.read_during_write(physical_row, word, time);
    if (spare_row >= 0) main->write(row, word, time);
  }
  const EccDecoded decoded = ecc_decode(to_logical(physical), code_words);
  if (decoded.event()) node_model.ecc_test_event(EccEvent::from_read(slot, row, spare_row >= 0, true, decoded));
  const Bits syndrome = (decoded.data ^ expected).masked(data_width);
  fail_here = syndrome.any() || decoded.uncorrectable();
  data_hits = note_compare(node_model, element, op, row, spare_row >= 0, syndrome, false, Bits{}, decoded.data, bp_pending,
                           &decoded);
}

void ArrayModel::run_until_stop(NodeModel& node_model) {
  const std::vector<uint32_t>& elements = node_model.elements;
  int count = static_cast<int>(elements.size());
  int width = desc.width;
  int physical_width = width + 2;
  state = TMB_ARRAY_RUNNING;

  while (cursor.element < count) {
    uint32_t element_word = elements[cursor.element];
    if (element_word & TMB_ELEMENT_PAUSE) {
      time += element_word & TMB_PAUSE_MASK;
      cursor = Cursor{cursor.element + 1, 0, 0};
      continue;
    }
    int order = (element_word >> TMB_ELEMENT_ORDER_SHIFT) & 3;
    int last_op = (element_word >> TMB_ELEMENT_LAST_OP_SHIFT) & 7;
    int row = address_at(order, cursor.step, node_model.stride_log2);
    int op_code = (element_word >> (TMB_ELEMENT_OPS_SHIFT + 3 * cursor.op)) & 7;
    int kind = op_code >> 1;
    bool polarity = op_code & 1;

    // Breakpoints at issue
    int address_hit = -1;
    unsigned bp_pending = 0;
    for (int index = 1; index >= 0; index--) {
      const Breakpoint& bp = node_model.breakpoints[index];
      if (!bp.valid || bp.slot != slot) continue;
      if ((row & bp.row_mask) != (bp.row & bp.row_mask)) continue;
      if (bp.data) {
        if (kind != TMB_KIND_WRITE) bp_pending |= 1u << index;
      } else {
        address_hit = index;
      }
    }

    // Operation
    bool fail_here = false;
    unsigned data_hits = 0;
    if (run.ecc_view) {
      ecc_view_operation(node_model, kind, row, polarity, bp_pending, fail_here, data_hits);
    } else if (run.raw_view) {
      Bits data = pattern(row, polarity, physical_width);
      bool spare_valid = row < 2;
      if (kind == TMB_KIND_WRITE) {
        main->write(row, data, time);
        if (spare_valid) spare->write(row, data, time);
      } else {
        Bits expected = kind == TMB_KIND_READ ? data : pattern(row, !polarity, physical_width);
        Bits actual = kind == TMB_KIND_READ ? main->read(row, time) : main->read_during_write(row, data, time);
        Bits spare_syndrome;
        if (spare_valid) {
          Bits spare_actual =
              kind == TMB_KIND_READ ? spare->read(row, time) : spare->read_during_write(row, data, time);
          spare_syndrome = (spare_actual ^ expected).masked(physical_width);
        }
        Bits main_syndrome = (actual ^ expected).masked(physical_width);
        fail_here = main_syndrome.any() || spare_syndrome.any();
        data_hits = note_compare(node_model, cursor.element, cursor.op, row, false, main_syndrome, spare_valid,
                                 spare_syndrome, actual.masked(width), bp_pending);
      }
    } else {
      int spare_row = spare_for(row);
      ArrayMemory& memory = spare_row >= 0 ? *spare : *main;
      int physical_row = spare_row >= 0 ? spare_row : row;
      Bits data = pattern(row, polarity, width);
      if (kind == TMB_KIND_WRITE) {
        memory.write(physical_row, to_physical(data), time);
        if (spare_row >= 0) main->write(row, to_physical(data), time);
      } else {
        Bits expected = kind == TMB_KIND_READ ? data : pattern(row, !polarity, width);
        Bits physical = kind == TMB_KIND_READ ? memory.read(physical_row, time)
                                              : memory.read_during_write(physical_row, to_physical(data), time);
        if (kind == TMB_KIND_RDW && spare_row >= 0) main->write(row, to_physical(data), time);
        Bits actual = to_logical(physical);
        Bits syndrome = (actual ^ expected).masked(width);
        fail_here = syndrome.any();
        data_hits = note_compare(node_model, cursor.element, cursor.op, row, spare_row >= 0, syndrome, false, Bits{},
                                 actual, bp_pending);
      }
    }
    time++;
    operations_issued++;

    // Next operation
    if (cursor.op < last_op) {
      cursor.op++;
    } else if (cursor.step < desc.depth - 1) {
      cursor.op = 0;
      cursor.step++;
    } else {
      cursor = Cursor{cursor.element + 1, 0, 0};
    }

    if (address_hit < 0) continue;

    // Breakpoint 0 is the cause whenever it hits the same operation, data compare or not
    uint32_t cause = (address_hit == 0 || (data_hits & 1u)) ? TMB_STOP_BREAKPOINT0 : TMB_STOP_BREAKPOINT1;
    if (fail_here && run.stop_on_fail) cause = TMB_STOP_FAIL;
    if (cursor.element >= count) {
      // The stop point lies past the last operation: the run ends, the cause stays
      state = TMB_ARRAY_DONE;
      stop_cause = cause;
      stop_element = 0;
      stop_op = 0;
      stop_row = 0;
      return;
    }
    state = TMB_ARRAY_STOPPED;
    stop_cause = cause;
    stop_element = cursor.element;
    stop_op = cursor.op;
    stop_row = 0;
    if (!(elements[cursor.element] & TMB_ELEMENT_PAUSE)) {
      int next_order = (elements[cursor.element] >> TMB_ELEMENT_ORDER_SHIFT) & 3;
      stop_row = address_at(next_order, cursor.step, node_model.stride_log2);
    }
    return;
  }
  state = TMB_ARRAY_DONE;
}

std::vector<uint32_t> ArrayModel::status_words() const {
  uint32_t visible = visible_state();
  uint32_t word0 = visible | ((fail_reads != 0) << 3) | (run.diagnosis << 4) | (run.raw_view << 5) |
                   (run.stop_on_fail << 6) | (static_cast<uint32_t>(run.ecc_view) << 7) | (stop_cause << 8) |
                   (static_cast<uint32_t>(std::min(fifo_occupancy(), 15)) << 12) |
                   (static_cast<uint32_t>(stop_element) << 16) | (static_cast<uint32_t>(stop_op) << 20);
  uint32_t word1 = (static_cast<uint32_t>(stop_row) & 0xFFF) | (dropped << 16);
  uint32_t word2 = fail_reads | (fail_rows << 16);
  uint32_t word3 = fail_cols();
  uint32_t word4 = 0;  // run cycles: zero while IDLE, otherwise set by timing and checked against a range
  return {word0, word1, word2, word3, word4};
}

}  // namespace tmb
