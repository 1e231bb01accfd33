#include <algorithm>

#include "tmb_model.h"
#include "tmb_repair_solver.h"

namespace tmb {

NodeModel::NodeModel(const BuildConfig& build_config, int node_index, const MemoryFactory& factory)
    : node(node_index), build(build_config), budget_copy(build_config.budget_reset) {
  for (int slot = 0; slot < build.slots; slot++) {
    arrays.push_back(std::make_unique<ArrayModel>(build, node, slot, factory));
    if (slot < kEccMaxSlots) slot_widths[slot] = build.slot[slot].width;
  }
  scan.chains.assign(build.chains_per_node, {});
  ecc = EccNodeState(ecc_slots());
}

// ECC
uint32_t NodeModel::ecc_slots() const {
  uint32_t slots = 0;
  for (int slot = 0; slot < build.slots && slot < kEccMaxSlots; slot++) {
    if (build.slot[slot].ecc) slots |= 1u << slot;
  }
  return slots;
}

Bits NodeModel::ecc_test_write(int slot) {
  const bool taken = ecc.arrays[slot].injection.applies(true) && ecc.arrays[slot].injection.mode == TMB_INJECT_ONCE;
  const Bits flips = ecc.write(slot, true);
  if (ecc_deferred && taken) {
    EccRunItem item;
    item.take = true;
    item.event.slot = slot;
    item.position = arrays[slot]->operations_issued;
    ecc_run_items.push_back(item);
  }
  return flips;
}

void NodeModel::ecc_test_event(const EccEvent& event) {
  if (!ecc_deferred) {
    ecc.event(event);
    return;
  }
  EccRunItem item;
  item.event = event;
  item.position = arrays[event.slot]->operations_issued;
  ecc_run_items.push_back(item);
}

// SET_ECC, CLEAR_ECC and READ_ECC are accepted in every array state
Packet NodeModel::ecc_command(const Packet& request) {
  const uint32_t opcode = request.opcode();
  const uint32_t mask = request.slot_mask();
  const uint32_t status = ecc_command_status(opcode, mask, request.payload, ecc_slots(), slot_widths);
  if (opcode == TMB_OP_READ_ECC) {
    if (status != TMB_ST_OK) return answer(request, status, {});
    return answer(request, TMB_ST_OK, ecc.read(__builtin_ctz(mask), request.payload[0], false));
  }
  if (status != TMB_ST_OK) return answer_flags(request, status, 0, mask);
  if (opcode == TMB_OP_SET_ECC) {
    ecc.set(mask, request.payload[0], request.payload[1]);
  } else {
    ecc.clear(mask);
  }
  return answer_flags(request, TMB_ST_OK, mask, 0);
}

// SCAN
void ScanNodeModel::configure(uint32_t word0, uint32_t word1) {
  chain_length = static_cast<int>(word0 & 0xFFFFu);
  capture_count = static_cast<int>((word0 >> 16) & 15u);
  compare = (word0 >> 20) & 1u;
  compare_mask = word1 & 0xFFu;
  unload_left = 0;
  unload_index = 0;
  misr = 0;
  fail_count = 0;
  fail_seen = false;
  first_fail = 0;
  fail_chains = 0;
  report_history.clear();
  report_history.emplace_back(shifts, report());
}

void ScanNodeModel::shift(uint32_t slice, int expected) {
  uint32_t leaving = 0;
  for (size_t chain = 0; chain < chains.size(); chain++) {
    if (!chains[chain].empty() && chains[chain].back()) leaving |= 1u << chain;
  }

  if (unload_left > 0) {
    unload_left--;
    if (!compare) {
      for (size_t chain = 0; chain < chains.size(); chain++) {
        const bool feedback = ((misr >> 31) ^ (leaving >> chain)) & 1u;
        misr <<= 1;
        if (feedback) misr ^= kScanMisrPolynomial;
      }
    } else if (expected >= 0) {
      const uint32_t differ = (leaving ^ static_cast<uint32_t>(expected)) & compare_mask;
      if (differ) {
        fail_count = std::min(fail_count + 1, kScanCountLimit);
        if (!fail_seen) first_fail = unload_index;
        fail_seen = true;
        fail_chains |= differ;
      }
    }
    unload_index = std::min(unload_index + 1, kScanCountLimit);
  }

  for (size_t chain = 0; chain < chains.size(); chain++) {
    if (chains[chain].empty()) continue;
    chains[chain].push_front((slice >> chain) & 1u);
    chains[chain].pop_back();
  }
  shifts++;
  if (!report_history.empty() && report_history.back().second != report()) {
    report_history.emplace_back(shifts, report());
  }
}

void ScanNodeModel::capture(int node, const ChainCapture& function) {
  strobe_starts.push_back(capture_points.size());
  for (int pulse = 0; pulse < capture_count; pulse++) {
    for (size_t chain = 0; chain < chains.size(); chain++) {
      if (function) function(node, static_cast<int>(chain), chains[chain]);
    }
    capture_points.push_back(shifts);
    captures++;
  }
  if (capture_count > 0) unload_left = chain_length;
}

std::vector<uint32_t> ScanNodeModel::report() const {
  return {misr, fail_count, (fail_seen ? 1u << 31 : 0u) | first_fail, fail_chains};
}

std::vector<std::vector<uint32_t>> ScanNodeModel::reports_between(uint64_t low, uint64_t high) const {
  if (report_history.empty()) return {report()};
  std::vector<std::vector<uint32_t>> reports;
  for (size_t i = 0; i < report_history.size(); i++) {
    const uint64_t from = report_history[i].first;
    const bool ended = i + 1 < report_history.size() && report_history[i + 1].first <= low;
    if (from <= high && !ended) reports.push_back(report_history[i].second);
  }
  return reports;
}

Packet NodeModel::answer(const Packet& request, uint32_t status, std::vector<uint32_t> payload) const {
  uint32_t route = tmb_route_unicast(static_cast<uint32_t>(node), request.slot_mask());
  Packet response = Packet::response(route, request.opcode(), request.seq(), status, std::move(payload));
  response.port = request.port;
  return response;
}

Packet NodeModel::answer_flags(const Packet& request, uint32_t status, uint32_t acted, uint32_t refused) const {
  uint32_t flags = (acted & 15u) | ((refused & 15u) << 4);
  return answer(request, status, {flags, static_cast<uint32_t>(__builtin_popcount(acted))});
}

bool NodeModel::has_rdw() const {
  for (uint32_t word : elements) {
    if (word & TMB_ELEMENT_PAUSE) continue;
    int last_op = (word >> TMB_ELEMENT_LAST_OP_SHIFT) & 7;
    for (int op = 0; op <= last_op; op++) {
      if (((word >> (TMB_ELEMENT_OPS_SHIFT + 3 * op + 1)) & 3) == TMB_KIND_RDW) return true;
    }
  }
  return false;
}

uint64_t NodeModel::operations(int slot) const {
  uint64_t count = 0;
  for (uint32_t word : elements) {
    if (word & TMB_ELEMENT_PAUSE) continue;
    count += static_cast<uint64_t>(build.slot[slot].depth) * (((word >> TMB_ELEMENT_LAST_OP_SHIFT) & 7) + 1);
  }
  return count;
}

Packet NodeModel::stop(const Packet& request, uint32_t last_issued) {
  // Every masked array must be waiting or running with its last operation still to be issued, and a
  // run of pauses alone has none
  uint32_t mask = request.slot_mask();
  for (int slot = 0; slot < build.slots; slot++) {
    if (!(mask & (1u << slot))) continue;
    const ArrayModel& array = *arrays[slot];
    bool running = array.in_flight && !array.timing_stopped && array.state != TMB_ARRAY_STOPPED;
    bool last_to_issue = operations(slot) > 0 && !(last_issued & (1u << slot));
    if (!running || !last_to_issue) return answer_flags(request, TMB_ST_STATE_ERROR, 0, mask);
  }

  // The stop point is set by timing, at or before the last operation
  for (int slot = 0; slot < build.slots; slot++) {
    if (mask & (1u << slot)) arrays[slot]->timing_stopped = true;
  }
  return answer_flags(request, TMB_ST_OK, mask, 0);
}

Packet NodeModel::config_alg(const Packet& request) {
  for (const auto& array : arrays) {
    uint32_t state = array->visible_state();
    if (state == TMB_ARRAY_WAITING || state == TMB_ARRAY_RUNNING || state == TMB_ARRAY_STOPPING ||
        state == TMB_ARRAY_STOPPED || array->in_flight) {
      return answer_flags(request, TMB_ST_STATE_ERROR, 0, 0);
    }
  }
  const std::vector<uint32_t>& payload = request.payload;
  if (payload.empty()) return answer_flags(request, TMB_ST_PARAM_ERROR, 0, 0);
  uint32_t header = payload[0];
  int count = header & TMB_ALG_COUNT_MASK;
  int stride = (header >> TMB_ALG_STRIDE_SHIFT) & 15;
  bool reserved = (header & 0xFFFF0FE0u) != 0;
  int min_addr_bits = 32;
  for (const SlotDesc& desc : build.slot) min_addr_bits = std::min(min_addr_bits, desc.addr_bits);
  bool bad = reserved || count == 0 || count > 16 || static_cast<int>(payload.size()) != count + 1 ||
             stride >= min_addr_bits;
  for (size_t i = 1; !bad && i < payload.size(); i++) {
    uint32_t word = payload[i];
    if (word & TMB_ELEMENT_PAUSE) {
      if (word & 0x7F000000u) bad = true;
    } else {
      if (word & 3u) bad = true;
      int last_op = (word >> TMB_ELEMENT_LAST_OP_SHIFT) & 7;
      for (int op = 0; op <= last_op; op++) {
        if (((word >> (TMB_ELEMENT_OPS_SHIFT + 3 * op + 1)) & 3) == 3) bad = true;
      }
    }
  }
  if (bad) return answer_flags(request, TMB_ST_PARAM_ERROR, 0, 0);
  elements.assign(payload.begin() + 1, payload.end());
  stride_log2 = stride;
  configured = true;
  return answer_flags(request, TMB_ST_OK, 0, 0);
}

Packet NodeModel::start(const Packet& request) {
  uint32_t mask = request.slot_mask();
  for (int slot = 0; slot < build.slots; slot++) {
    if (!(mask & (1u << slot))) continue;
    uint32_t state = arrays[slot]->visible_state();
    bool busy = (state != TMB_ARRAY_IDLE && state != TMB_ARRAY_DONE) || arrays[slot]->in_flight;
    if (busy) return answer_flags(request, TMB_ST_STATE_ERROR, 0, mask);
  }
  bool bad = request.payload.size() != 2 || !configured;
  if (!bad) {
    uint32_t flags = request.payload[0];
    if ((flags >> 7) != 0 || ((flags >> TMB_START_BACKGROUND_SHIFT) & 7) > TMB_BG_WORD) bad = true;
    // The ECC view needs an ECC array and the repaired view
    if ((flags & TMB_START_ECC_VIEW) && ((flags & TMB_START_RAW_VIEW) || (mask & ~ecc_slots()))) bad = true;
  }
  for (int slot = 0; !bad && slot < build.slots; slot++) {
    if ((mask & (1u << slot)) && !build.slot[slot].two_port && has_rdw()) bad = true;
  }
  if (bad) return answer_flags(request, TMB_ST_PARAM_ERROR, 0, mask);
  for (int slot = 0; slot < build.slots; slot++) {
    if ((mask & (1u << slot)) && static_cast<uint32_t>(build.slot[slot].weight()) > budget_copy) {
      return answer_flags(request, TMB_ST_BUDGET_ERROR, 0, mask);
    }
  }

  RunSettings settings;
  uint32_t flags = request.payload[0];
  settings.diagnosis = flags & TMB_START_DIAGNOSIS;
  settings.raw_view = flags & TMB_START_RAW_VIEW;
  settings.stop_on_fail = flags & TMB_START_STOP_ON_FAIL;
  settings.ecc_view = flags & TMB_START_ECC_VIEW;
  settings.background = (flags >> TMB_START_BACKGROUND_SHIFT) & 7;
  settings.background_word = request.payload[1];
  for (int slot = 0; slot < build.slots; slot++) {
    if (!(mask & (1u << slot))) continue;
    arrays[slot]->start(settings);
    arrays[slot]->run_until_stop(*this);
  }
  return answer_flags(request, TMB_ST_OK, mask, 0);
}

Packet NodeModel::set_breakpoint(const Packet& request) {
  const std::vector<uint32_t>& payload = request.payload;
  if (payload.size() < 3) return answer_flags(request, TMB_ST_PARAM_ERROR, 0, 0);
  uint32_t control = payload[0];
  int index = control & 1;
  bool vector_form = control & TMB_BP_VECTOR_FORM;
  bool data = control & TMB_BP_DATA_COMPARE;
  int slot = (control >> TMB_BP_SLOT_SHIFT) & 3;
  bool bad = (control & ~0xF1u) != 0 || payload.size() != (data ? 13u : 3u);
  Breakpoint bp;
  bp.valid = true;
  bp.data = data;
  bool armed = true;
  if (!bad && vector_form) {
    uint32_t vreg = payload[1] & 0x1F;
    uint32_t element = (payload[1] >> 16) & 0x3F;
    if ((payload[1] & ~0x003F001Fu) || payload[2] != 0 || element >= static_cast<uint32_t>(build.rf_elements)) {
      bad = true;
    } else {
      int lane = static_cast<int>(element) % build.rf_lanes;
      int bank = static_cast<int>(vreg) % build.rf_banks;
      armed = lane == node;
      slot = -1;
      for (int s = 0; s < build.slots; s++) {
        if (build.slot[s].register_file && build.slot[s].rf_bank == bank) slot = s;
      }
      bp.slot = slot;
      bp.row = (static_cast<int>(vreg) / build.rf_banks) * build.rf_elements_per_lane() +
               static_cast<int>(element) / build.rf_lanes;
      bp.row_mask = 0xFFF;
    }
  } else if (!bad) {
    if ((payload[1] & ~0xFFFu) || (payload[2] & ~0xFFFu) ||
        static_cast<int>(payload[1]) >= build.slot[slot].depth) {
      bad = true;
    }
    bp.slot = slot;
    bp.row = payload[1];
    bp.row_mask = payload[2];
  }
  if (bad) return answer_flags(request, TMB_ST_PARAM_ERROR, 0, 0);
  if (data) {
    for (int i = 0; i < 5; i++) {
      bp.data_value.word[i] = payload[3 + i];
      bp.data_mask.word[i] = payload[8 + i];
    }
  }
  if (armed) breakpoints[index] = bp;
  return answer_flags(request, TMB_ST_OK, 0, 0);
}

Packet NodeModel::read_fail(const Packet& request) {
  if (request.payload.size() != 1 || (request.payload[0] & ~0xFFu)) return answer(request, TMB_ST_PARAM_ERROR, {});
  int slot = __builtin_ctz(request.slot_mask());
  ArrayModel& array = *arrays[slot];
  int ack = request.payload[0] & 15;
  int most = (request.payload[0] >> 4) & 15;
  if (most == 0) most = 8;
  if (ack > array.fifo_occupancy()) return answer(request, TMB_ST_PARAM_ERROR, {});
  array.acknowledged += ack;
  int left = array.fifo_occupancy();
  int count = std::min({most, left, 8});
  std::vector<uint32_t> payload{static_cast<uint32_t>(count) | (static_cast<uint32_t>(left) << 4) |
                                ((array.dropped & 0xFFFF) << 8)};
  for (int i = 0; i < count; i++) {
    std::vector<uint32_t> words = array.fifo_record(i).words();
    payload.insert(payload.end(), words.begin(), words.end());
  }
  return answer(request, TMB_ST_OK, payload);
}

Packet NodeModel::execute(const Packet& request) {
  uint32_t mask = request.slot_mask();
  const std::vector<uint32_t>& payload = request.payload;
  switch (request.opcode()) {
    case TMB_OP_NOP: return answer_flags(request, TMB_ST_OK, 0, 0);
    case TMB_OP_ECHO: return answer(request, TMB_ST_OK, payload);
    case TMB_OP_CONFIG_ALG: return config_alg(request);
    case TMB_OP_START: return start(request);

    case TMB_OP_STOP: {
      const uint32_t last_issued = next_stop_last_issued;
      next_stop_last_issued = 0;
      return stop(request, last_issued);
    }

    case TMB_OP_RESUME: {
      for (int slot = 0; slot < build.slots; slot++) {
        if ((mask & (1u << slot)) && arrays[slot]->visible_state() != TMB_ARRAY_STOPPED) {
          return answer_flags(request, TMB_ST_STATE_ERROR, 0, mask);
        }
      }
      for (int slot = 0; slot < build.slots; slot++) {
        if (!(mask & (1u << slot))) continue;
        ArrayModel& array = *arrays[slot];
        if (array.timing_stopped) {
          array.timing_stopped = false;
        } else {
          array.in_flight = true;
          array.run_until_stop(*this);
        }
      }
      return answer_flags(request, TMB_ST_OK, mask, 0);
    }

    case TMB_OP_CLEAR_STATUS: {
      for (int slot = 0; slot < build.slots; slot++) {
        if (!(mask & (1u << slot))) continue;
        uint32_t state = arrays[slot]->visible_state();
        bool busy = state == TMB_ARRAY_WAITING || state == TMB_ARRAY_RUNNING || state == TMB_ARRAY_STOPPING ||
                    (arrays[slot]->in_flight && state == TMB_ARRAY_DONE);
        if (busy) return answer_flags(request, TMB_ST_STATE_ERROR, 0, mask);
      }
      for (int slot = 0; slot < build.slots; slot++) {
        if (mask & (1u << slot)) arrays[slot]->clear();
      }
      return answer_flags(request, TMB_ST_OK, mask, 0);
    }

    case TMB_OP_SET_BP: return set_breakpoint(request);

    case TMB_OP_CLEAR_BP: {
      if (payload.size() != 1 || (payload[0] & ~3u)) return answer_flags(request, TMB_ST_PARAM_ERROR, 0, 0);
      for (int index = 0; index < 2; index++) {
        if (payload[0] & (1u << index)) breakpoints[index].valid = false;
      }
      return answer_flags(request, TMB_ST_OK, 0, 0);
    }

    case TMB_OP_READ_STATUS: {
      std::vector<uint32_t> words{static_cast<uint32_t>(node) | (configured ? 1u << 8 : 0) |
                                  (ecc.alarm() ? TMB_NODE_ECC_ALARM : 0u) |
                                  (ecc.any_uncorrectable() ? TMB_NODE_ECC_UNCORRECTABLE : 0u) | (budget_copy << 16)};
      for (const auto& array : arrays) {
        std::vector<uint32_t> slot_words = array->status_words();
        words.insert(words.end(), slot_words.begin(), slot_words.end());
      }
      return answer(request, TMB_ST_OK, words);
    }

    case TMB_OP_READ_FAIL: return read_fail(request);

    case TMB_OP_READ_REPAIR: {
      int slot = __builtin_ctz(mask);
      return answer(request, TMB_ST_OK, arrays[slot]->repair.words());
    }

    case TMB_OP_WRITE_REPAIR: {
      int slot = __builtin_ctz(mask);
      ArrayModel& array = *arrays[slot];
      uint32_t state = array.visible_state();
      if ((state != TMB_ARRAY_IDLE && state != TMB_ARRAY_DONE) || (array.in_flight && state == TMB_ARRAY_DONE)) {
        return answer(request, TMB_ST_STATE_ERROR, array.repair.words());
      }
      if (payload.size() != 2) return answer(request, TMB_ST_PARAM_ERROR, array.repair.words());
      bool reserved = (payload[0] & 0xE000E000u) || (payload[1] & 0xFFFC0000u);
      RepairRegister repair = RepairRegister::from_words(payload[0], payload[1]);
      const SlotDesc& desc = build.slot[slot];
      bool range = repair.row[0] >= desc.depth || repair.row[1] >= desc.depth || repair.col[0] >= desc.width ||
                   repair.col[1] >= desc.width;
      if (reserved || range) return answer(request, TMB_ST_PARAM_ERROR, array.repair.words());
      array.repair = repair;
      return answer(request, TMB_ST_OK, repair.words());
    }

    case TMB_OP_RUN_RA: {
      for (int slot = 0; slot < build.slots; slot++) {
        if (!(mask & (1u << slot))) continue;
        // A run the testbench has not yet seen end may still be running in the design
        const ArrayModel& array = *arrays[slot];
        if (array.visible_state() != TMB_ARRAY_DONE || array.in_flight || !array.run.raw_view) {
          return answer_flags(request, TMB_ST_STATE_ERROR, 0, mask);
        }
      }
      for (int slot = 0; slot < build.slots; slot++) {
        if (!(mask & (1u << slot))) continue;
        ArrayModel& array = *arrays[slot];
        RepairSolution solution = solve_repair(array.stream, array.desc.width);
        array.ra_result = !solution.any_fail ? 1 : (solution.repairable ? 2 : 3);
        array.ra_repair = solution.repairable ? solution.repair : RepairRegister{};
        array.ra_rows = solution.repairable ? solution.rows_used : 0;
        array.ra_cols = solution.repairable ? solution.cols_used : 0;
      }
      return answer_flags(request, TMB_ST_OK, mask, 0);
    }

    case TMB_OP_READ_RA: {
      const ArrayModel& array = *arrays[__builtin_ctz(mask)];
      std::vector<uint32_t> words = array.ra_result == 2 ? array.ra_repair.words() : std::vector<uint32_t>{0, 0};
      uint32_t head = array.ra_result | (static_cast<uint32_t>(array.ra_rows) << 4) |
                      (static_cast<uint32_t>(array.ra_cols) << 8);
      return answer(request, TMB_ST_OK, {head, words[0], words[1]});
    }

    case TMB_OP_APPLY_RA: {
      for (int slot = 0; slot < build.slots; slot++) {
        if (!(mask & (1u << slot))) continue;
        const ArrayModel& array = *arrays[slot];
        uint32_t state = array.visible_state();
        if ((state != TMB_ARRAY_IDLE && state != TMB_ARRAY_DONE) || array.ra_result != 2) {
          return answer_flags(request, TMB_ST_STATE_ERROR, 0, mask);
        }
      }
      for (int slot = 0; slot < build.slots; slot++) {
        if (mask & (1u << slot)) arrays[slot]->repair = arrays[slot]->ra_repair;
      }
      return answer_flags(request, TMB_ST_OK, mask, 0);
    }

    case TMB_OP_SCAN_CONFIG: {
      bool bad = payload.size() != 2 || (payload[0] >> 21) != 0 || ((payload[0] >> 16) & 15) == 0 ||
                 (payload[1] >> 8) != 0;
      if (bad) return answer_flags(request, TMB_ST_PARAM_ERROR, 0, 0);
      scan_configured = true;
      scan.configure(payload[0], payload[1]);
      return answer_flags(request, TMB_ST_OK, 0, 0);
    }

    case TMB_OP_SCAN_READ: return answer(request, TMB_ST_OK, scan.report());
    case TMB_OP_SET_ECC:
    case TMB_OP_CLEAR_ECC:
    case TMB_OP_READ_ECC: return ecc_command(request);
    default: return answer(request, TMB_ST_NOT_SUPPORTED, {});
  }
}

}  // namespace tmb
