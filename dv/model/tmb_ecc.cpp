#include "tmb_ecc.h"

#include <algorithm>
#include <cstdio>

namespace tmb {

// Typed from the table of stored columns in the specification
const uint8_t kEccColumnSyndrome[kEccCodeBits] = {
    0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19, 0x1A, 0x1C, 0x23, 0x25, 0x26, 0x29, 0x2A, 0x2C, 0x31, 0x32,
    0x34, 0x38, 0x43, 0x45, 0x46, 0x49, 0x4A, 0x4C, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62, 0x64, 0x68, 0x70, 0x83,
    0x85, 0x86, 0x89, 0x8A, 0x8C, 0x91, 0x92, 0x94, 0x98, 0xA1, 0xA2, 0xA4, 0xA8, 0xB0, 0xC1, 0xC2, 0xC4, 0xC8,
    0xD0, 0xE0, 0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F, 0x01, 0x02, 0x04, 0x08, 0x10, 0x20, 0x40, 0x80,
};

namespace {

uint16_t saturated(uint32_t value) { return static_cast<uint16_t>(std::min<uint32_t>(value, 0xFFFFu)); }

uint64_t data_word(const Bits& data, int word) {
  return static_cast<uint64_t>(data.word[2 * word]) | (static_cast<uint64_t>(data.word[2 * word + 1]) << 32);
}

}  // namespace

// CODE
uint8_t ecc_check_bits(uint64_t data) {
  uint8_t check = 0;
  for (int bit = 0; bit < kEccDataBits; bit++) {
    if ((data >> bit) & 1u) check ^= kEccColumnSyndrome[bit];
  }
  return check;
}

int ecc_syndrome_column(uint8_t syndrome) {
  for (int column = 0; column < kEccCodeBits; column++) {
    if (kEccColumnSyndrome[column] == syndrome) return column;
  }
  return -1;
}

Bits ecc_encode(const Bits& data, int code_words) {
  Bits stored;
  for (int word = 0; word < code_words; word++) {
    const uint64_t bits = data_word(data, word);
    for (int bit = 0; bit < kEccDataBits; bit++) stored.set(word * kEccCodeBits + bit, (bits >> bit) & 1u);
    const uint8_t check = ecc_check_bits(bits);
    for (int j = 0; j < kEccCheckBits; j++) stored.set(ecc_check_column(word, j), (check >> j) & 1u);
  }
  return stored;
}

bool EccDecoded::corrected() const {
  return std::any_of(code.begin(), code.end(), [](const EccCodeStatus& s) { return s.result == TMB_ECC_CORRECTED; });
}

bool EccDecoded::uncorrectable() const {
  return std::any_of(code.begin(), code.end(),
                     [](const EccCodeStatus& s) { return s.result == TMB_ECC_UNCORRECTABLE; });
}

bool EccDecoded::event() const {
  return std::any_of(code.begin(), code.end(), [](const EccCodeStatus& s) { return s.syndrome != 0; });
}

EccDecoded ecc_decode(const Bits& stored, int code_words) {
  EccDecoded decoded;
  for (int word = 0; word < code_words; word++) {
    uint8_t syndrome = 0;
    for (int column = 0; column < kEccCodeBits; column++) {
      if (stored.get(word * kEccCodeBits + column)) syndrome ^= kEccColumnSyndrome[column];
    }
    for (int bit = 0; bit < kEccDataBits; bit++) {
      decoded.data.set(word * kEccDataBits + bit, stored.get(word * kEccCodeBits + bit));
    }
    EccCodeStatus& status = decoded.code[word];
    status.syndrome = syndrome;
    const int column = syndrome ? ecc_syndrome_column(syndrome) : -1;
    if (syndrome == 0) {
      status.result = TMB_ECC_NONE;
    } else if (column >= 0) {
      status.result = TMB_ECC_CORRECTED;
      if (column < kEccDataBits) {
        const int bit = word * kEccDataBits + column;
        decoded.data.set(bit, !decoded.data.get(bit));
      }
    } else {
      status.result = TMB_ECC_UNCORRECTABLE;
    }
  }
  return decoded;
}

// EVENTS
EccEvent EccEvent::from_read(int slot, int row, bool spare, bool test, const EccDecoded& decoded) {
  EccEvent event;
  event.slot = slot;
  event.row = row;
  event.spare = spare;
  event.test = test;
  event.code = decoded.code;
  return event;
}

uint32_t EccEvent::corrected_words() const {
  return static_cast<uint32_t>(
      std::count_if(code.begin(), code.end(), [](const EccCodeStatus& s) { return s.result == TMB_ECC_CORRECTED; }));
}

uint32_t EccEvent::uncorrectable_words() const {
  return static_cast<uint32_t>(std::count_if(
      code.begin(), code.end(), [](const EccCodeStatus& s) { return s.result == TMB_ECC_UNCORRECTABLE; }));
}

uint32_t EccEvent::word0() const {
  return ((static_cast<uint32_t>(slot) & TMB_ECC_ENTRY_SLOT_MASK) << TMB_ECC_ENTRY_SLOT_SHIFT) |
         (spare ? TMB_ECC_ENTRY_SPARE : 0u) | (test ? TMB_ECC_ENTRY_TEST : 0u) |
         ((static_cast<uint32_t>(row) & TMB_ECC_ENTRY_ROW_MASK) << TMB_ECC_ENTRY_ROW_SHIFT);
}

uint32_t EccEvent::word1() const {
  uint32_t word = 0;
  for (int k = 0; k < kEccMaxCodeWords; k++) {
    const uint32_t part = static_cast<uint32_t>(code[k].syndrome) |
                          ((static_cast<uint32_t>(code[k].result) & TMB_ECC_ENTRY_RESULT_MASK) << TMB_ECC_ENTRY_RESULT_SHIFT);
    word |= part << (k * TMB_ECC_ENTRY_CODE1_SHIFT);
  }
  return word;
}

EccEvent EccEvent::from_words(uint32_t word0, uint32_t word1) {
  EccEvent event;
  event.slot = static_cast<int>((word0 >> TMB_ECC_ENTRY_SLOT_SHIFT) & TMB_ECC_ENTRY_SLOT_MASK);
  event.spare = word0 & TMB_ECC_ENTRY_SPARE;
  event.test = word0 & TMB_ECC_ENTRY_TEST;
  event.row = static_cast<int>((word0 >> TMB_ECC_ENTRY_ROW_SHIFT) & TMB_ECC_ENTRY_ROW_MASK);
  for (int k = 0; k < kEccMaxCodeWords; k++) {
    const uint32_t part = word1 >> (k * TMB_ECC_ENTRY_CODE1_SHIFT);
    event.code[k].syndrome = static_cast<uint8_t>(part & TMB_ECC_ENTRY_SYNDROME_MASK);
    event.code[k].result = static_cast<int>((part >> TMB_ECC_ENTRY_RESULT_SHIFT) & TMB_ECC_ENTRY_RESULT_MASK);
  }
  return event;
}

std::string EccEvent::describe() const {
  char text[160];
  std::snprintf(text, sizeof text, "slot %d row %d%s %s, code word 0 result %d syndrome 0x%02x, code word 1 result %d syndrome 0x%02x",
                slot, row, spare ? " spare" : "", test ? "test" : "functional", code[0].result, code[0].syndrome,
                code[1].result, code[1].syndrome);
  return text;
}

// INJECTION
uint32_t EccInjection::word() const {
  return ((static_cast<uint32_t>(column[0]) & TMB_INJECT_COLUMN_MASK) << TMB_INJECT_COLUMN0_SHIFT) |
         (valid[0] ? TMB_INJECT_VALID0 : 0u) |
         ((static_cast<uint32_t>(column[1]) & TMB_INJECT_COLUMN_MASK) << TMB_INJECT_COLUMN1_SHIFT) |
         (valid[1] ? TMB_INJECT_VALID1 : 0u) |
         ((static_cast<uint32_t>(mode) & TMB_INJECT_MODE_MASK) << TMB_INJECT_MODE_SHIFT) |
         (functional ? TMB_INJECT_FUNCTIONAL : 0u) | (test ? TMB_INJECT_TEST : 0u);
}

EccInjection EccInjection::from_word(uint32_t word) {
  EccInjection injection;
  injection.column[0] = static_cast<int>((word >> TMB_INJECT_COLUMN0_SHIFT) & TMB_INJECT_COLUMN_MASK);
  injection.valid[0] = word & TMB_INJECT_VALID0;
  injection.column[1] = static_cast<int>((word >> TMB_INJECT_COLUMN1_SHIFT) & TMB_INJECT_COLUMN_MASK);
  injection.valid[1] = word & TMB_INJECT_VALID1;
  injection.mode = static_cast<int>((word >> TMB_INJECT_MODE_SHIFT) & TMB_INJECT_MODE_MASK);
  injection.functional = word & TMB_INJECT_FUNCTIONAL;
  injection.test = word & TMB_INJECT_TEST;
  return injection;
}

Bits EccInjection::flips() const {
  Bits bits;
  for (int k = 0; k < 2; k++) {
    if (valid[k]) bits.set(column[k], true);
  }
  return bits;
}

// COMMAND PARAMETERS
uint32_t ecc_command_status(uint32_t opcode, uint32_t slot_mask, const std::vector<uint32_t>& payload,
                            uint32_t ecc_slots, const int* slot_widths) {
  if ((slot_mask & ~ecc_slots) != 0) return TMB_ST_PARAM_ERROR;
  switch (opcode) {
    case TMB_OP_SET_ECC: {
      if (payload.size() != 2) return TMB_ST_PARAM_ERROR;
      const uint32_t known0 = TMB_ECC_LOG_FUNCTIONAL | (TMB_ECC_THRESHOLD_MASK << TMB_ECC_THRESHOLD_SHIFT);
      const uint32_t known1 = (TMB_INJECT_COLUMN_MASK << TMB_INJECT_COLUMN0_SHIFT) | TMB_INJECT_VALID0 |
                              (TMB_INJECT_COLUMN_MASK << TMB_INJECT_COLUMN1_SHIFT) | TMB_INJECT_VALID1 |
                              (TMB_INJECT_MODE_MASK << TMB_INJECT_MODE_SHIFT) | TMB_INJECT_FUNCTIONAL | TMB_INJECT_TEST;
      if ((payload[0] & ~known0) || (payload[1] & ~known1)) return TMB_ST_PARAM_ERROR;
      const EccInjection injection = EccInjection::from_word(payload[1]);
      if (injection.mode == 3) return TMB_ST_PARAM_ERROR;
      for (int slot = 0; slot < kEccMaxSlots; slot++) {
        if (!(slot_mask & (1u << slot))) continue;
        if (injection.column[0] >= slot_widths[slot] || injection.column[1] >= slot_widths[slot]) {
          return TMB_ST_PARAM_ERROR;
        }
      }
      return TMB_ST_OK;
    }
    case TMB_OP_CLEAR_ECC: return payload.empty() ? TMB_ST_OK : TMB_ST_PARAM_ERROR;
    case TMB_OP_READ_ECC: {
      const uint32_t known = TMB_ECC_ACK_MASK | TMB_ECC_ACK_VALID | (TMB_ECC_MAX_MASK << TMB_ECC_MAX_SHIFT);
      return payload.size() == 1 && !(payload[0] & ~known) ? TMB_ST_OK : TMB_ST_PARAM_ERROR;
    }
    default: return TMB_ST_PARAM_ERROR;
  }
}

// NODE STATE
void EccNodeState::reset() { *this = EccNodeState(ecc_slots); }

void EccNodeState::move_holding(uint32_t slot_mask) {
  for (int slot = 0; slot < kEccMaxSlots && log.size() < TMB_ECC_LOG_DEPTH; slot++) {
    std::optional<EccEvent>& holding = arrays[slot].holding;
    if (!holding || !(slot_mask & (1u << slot))) continue;
    log.push_back({next_number, *holding});
    next_number = static_cast<uint16_t>(next_number + 1);
    holding.reset();
  }
}

bool EccNodeState::count(const EccEvent& event) {
  EccArrayState& array = arrays[event.slot];
  array.corrected = saturated(array.corrected + event.corrected_words());
  array.uncorrectable = saturated(array.uncorrectable + event.uncorrectable_words());
  if (event.uncorrectable_words() && !array.first_uncorrectable) array.first_uncorrectable = event;
  if (!event.test && !log_functional) return false;

  // The holding register moves in this clock when the log has room
  move_holding();
  if (array.holding) {
    array.not_logged = saturated(array.not_logged + 1u);
    return false;
  }
  array.holding = event;
  return true;
}

void EccNodeState::event(const EccEvent& event) {
  count(event);
  move_holding();
}

void EccNodeState::settle(uint32_t slot_mask) { move_holding(slot_mask); }

Bits EccNodeState::write(int slot, bool test_write) {
  EccInjection& injection = arrays[slot].injection;
  if (!injection.applies(test_write)) return Bits{};
  const Bits flips = injection.flips();
  if (injection.mode == TMB_INJECT_ONCE) injection.mode = TMB_INJECT_OFF;
  return flips;
}

void EccNodeState::set(uint32_t slot_mask, uint32_t word0, uint32_t word1) {
  log_functional = word0 & TMB_ECC_LOG_FUNCTIONAL;
  threshold = static_cast<uint16_t>((word0 >> TMB_ECC_THRESHOLD_SHIFT) & TMB_ECC_THRESHOLD_MASK);
  for (int slot = 0; slot < kEccMaxSlots; slot++) {
    if (slot_mask & (1u << slot)) arrays[slot].injection = EccInjection::from_word(word1);
  }
}

void EccNodeState::clear(uint32_t slot_mask) {
  for (int slot = 0; slot < kEccMaxSlots; slot++) {
    if (!(slot_mask & (1u << slot))) continue;
    EccArrayState& array = arrays[slot];
    array.corrected = 0;
    array.uncorrectable = 0;
    array.not_logged = 0;
    array.first_uncorrectable.reset();
    array.injection = EccInjection{};
    array.holding.reset();
  }
  log.clear();
}

std::vector<uint32_t> EccNodeState::read(int slot, uint32_t word0, bool late_entry) {
  const uint16_t ack = static_cast<uint16_t>(word0 & TMB_ECC_ACK_MASK);
  if (word0 & TMB_ECC_ACK_VALID) {
    const auto found = std::find_if(log.begin(), log.end(), [ack](const EccLogEntry& e) { return e.number == ack; });
    if (found != log.end()) log.erase(log.begin(), found + 1);
  }
  if (late_entry) move_holding();

  uint32_t most = (word0 >> TMB_ECC_MAX_SHIFT) & TMB_ECC_MAX_MASK;
  if (most == 0 || most > TMB_ECC_LOG_DEPTH) most = TMB_ECC_LOG_DEPTH;
  const uint32_t left = static_cast<uint32_t>(log.size());
  const uint32_t count = std::min(most, left);
  const EccArrayState& array = arrays[slot];
  std::vector<uint32_t> words{
      count | (left << TMB_ECC_LEFT_SHIFT) | (log_functional ? TMB_ECC_RESPONSE_LOGGING : 0u) |
          (static_cast<uint32_t>(threshold) << TMB_ECC_THRESHOLD_SHIFT),
      static_cast<uint32_t>(array.corrected) | (static_cast<uint32_t>(array.uncorrectable) << TMB_ECC_UNCORRECTABLE_SHIFT),
      static_cast<uint32_t>(array.not_logged) | (static_cast<uint32_t>(next_number) << TMB_ECC_NEXT_NUMBER_SHIFT),
      array.injection.word(),
      array.first_uncorrectable ? array.first_uncorrectable->word0() | TMB_ECC_FIRST_VALID : 0u,
      array.first_uncorrectable ? array.first_uncorrectable->word1() : 0u,
  };
  for (uint32_t i = 0; i < count; i++) {
    words.push_back(log[i].event.word0() | log[i].number);
    words.push_back(log[i].event.word1());
  }
  if (!late_entry) move_holding();
  return words;
}

bool EccNodeState::alarm() const {
  for (int slot = 0; slot < kEccMaxSlots; slot++) {
    if (!(ecc_slots & (1u << slot))) continue;
    const EccArrayState& array = arrays[slot];
    if (array.uncorrectable != 0 || (threshold != 0 && array.corrected >= threshold)) return true;
  }
  return false;
}

bool EccNodeState::any_uncorrectable() const {
  for (int slot = 0; slot < kEccMaxSlots; slot++) {
    if ((ecc_slots & (1u << slot)) && arrays[slot].uncorrectable != 0) return true;
  }
  return false;
}

bool EccNodeState::operator==(const EccNodeState& other) const {
  return ecc_slots == other.ecc_slots && arrays == other.arrays && log == other.log &&
         next_number == other.next_number && log_functional == other.log_functional && threshold == other.threshold;
}

size_t EccNodeState::hash() const {
  size_t value = next_number * 1000003u + threshold * 131u + log_functional + log.size() * 7919u;
  auto mix = [&value](uint64_t item) { value = (value ^ item) * 0x100000001b3ull; };
  for (const EccArrayState& array : arrays) {
    mix(array.corrected);
    mix(array.uncorrectable);
    mix(array.not_logged);
    mix(array.injection.word());
    mix(array.holding ? array.holding->word1() + 1 : 0);
    mix(array.first_uncorrectable ? array.first_uncorrectable->word0() + 1 : 0);
  }
  for (const EccLogEntry& entry : log) mix((static_cast<uint64_t>(entry.event.word0() | entry.number) << 32) | entry.event.word1());
  return value;
}

}  // namespace tmb
