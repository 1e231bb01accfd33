#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <optional>
#include <string>
#include <vector>

#include "tmb_bits.h"
#include "tmb_regs.h"

namespace tmb {

// CODE
constexpr int kEccDataBits = 64;
constexpr int kEccCheckBits = 8;
constexpr int kEccCodeBits = 72;
constexpr int kEccMaxCodeWords = 2;
constexpr int kEccMaxSlots = 4;

// Syndrome of each stored column of a code word: data bits 0 to 63, then check bits 0 to 7
extern const uint8_t kEccColumnSyndrome[kEccCodeBits];

inline int ecc_code_words(int width) { return width / kEccCodeBits; }
inline int ecc_data_width(int width) { return ecc_code_words(width) * kEccDataBits; }
// Stored (logical) column of data bit b and of check bit j of code word k
inline int ecc_data_column(int bit) { return (bit / kEccDataBits) * kEccCodeBits + bit % kEccDataBits; }
inline int ecc_check_column(int word, int check) { return word * kEccCodeBits + kEccDataBits + check; }

uint8_t ecc_check_bits(uint64_t data);
// Stored column within a code word whose syndrome this is, or -1
int ecc_syndrome_column(uint8_t syndrome);
// D data bits to the W stored columns of a row
Bits ecc_encode(const Bits& data, int code_words);

struct EccCodeStatus {
  int result = TMB_ECC_NONE;
  uint8_t syndrome = 0;
  bool operator==(const EccCodeStatus& other) const { return result == other.result && syndrome == other.syndrome; }
};

struct EccDecoded {
  Bits data;  // the D corrected data bits
  std::array<EccCodeStatus, kEccMaxCodeWords> code{};
  bool corrected() const;
  bool uncorrectable() const;
  bool event() const;  // a nonzero syndrome in some code word
};

EccDecoded ecc_decode(const Bits& stored, int code_words);

// EVENTS AND ENTRIES
struct EccEvent {
  int slot = 0;
  int row = 0;         // logical row
  bool spare = false;  // a spare row served the read
  bool test = false;   // source: ECC-view test read
  std::array<EccCodeStatus, kEccMaxCodeWords> code{};

  static EccEvent from_read(int slot, int row, bool spare, bool test, const EccDecoded& decoded);
  uint32_t corrected_words() const;
  uint32_t uncorrectable_words() const;
  // Word 0 without the event number or valid bit, and word 1
  uint32_t word0() const;
  uint32_t word1() const;
  static EccEvent from_words(uint32_t word0, uint32_t word1);
  std::string describe() const;
  bool operator==(const EccEvent& other) const {
    return slot == other.slot && row == other.row && spare == other.spare && test == other.test && code == other.code;
  }
  bool operator!=(const EccEvent& other) const { return !(*this == other); }
};

struct EccInjection {
  int column[2] = {0, 0};
  bool valid[2] = {false, false};
  int mode = TMB_INJECT_OFF;
  bool functional = false;
  bool test = false;

  uint32_t word() const;  // as SET_ECC word 1
  static EccInjection from_word(uint32_t word);
  bool applies(bool test_write) const { return mode != TMB_INJECT_OFF && (test_write ? test : functional); }
  Bits flips() const;  // stored columns inverted by a write it applies to
  bool operator==(const EccInjection& other) const { return word() == other.word(); }
};

struct EccArrayState {
  uint16_t corrected = 0;
  uint16_t uncorrectable = 0;
  uint16_t not_logged = 0;
  std::optional<EccEvent> first_uncorrectable;
  EccInjection injection;
  std::optional<EccEvent> holding;  // waits for room in the log
  bool operator==(const EccArrayState& other) const {
    return corrected == other.corrected && uncorrectable == other.uncorrectable && not_logged == other.not_logged &&
           first_uncorrectable == other.first_uncorrectable && injection == other.injection && holding == other.holding;
  }
};

struct EccLogEntry {
  uint16_t number = 0;
  EccEvent event;
  bool operator==(const EccLogEntry& other) const { return number == other.number && event == other.event; }
};

// Parameter check of SET_ECC, CLEAR_ECC and READ_ECC at a node: TMB_ST_OK or TMB_ST_PARAM_ERROR
uint32_t ecc_command_status(uint32_t opcode, uint32_t slot_mask, const std::vector<uint32_t>& payload,
                            uint32_t ecc_slots, const int* slot_widths);

// ECC state of one node: per ECC array the counts, the first-uncorrectable register, the injection
// setting and the holding register, and the node's log, event number, logging enable and threshold.
// Every method is one step in the order the node sees them; the caller decides the order.
class EccNodeState {
 public:
  explicit EccNodeState(uint32_t ecc_slots = 0) : ecc_slots(ecc_slots) {}

  uint32_t ecc_slots;
  std::array<EccArrayState, kEccMaxSlots> arrays{};
  std::deque<EccLogEntry> log;
  uint16_t next_number = 0;
  bool log_functional = true;
  uint16_t threshold = 0;

  void reset();
  // An event counted in the clock it reaches its holding register, whose entry then waits there for
  // settle or a later step. True when it took the register, false when it was dropped or not logged.
  bool count(const EccEvent& event);
  // An event counted and its entry moved into the log in the same step
  void event(const EccEvent& event);
  // The held entries of the masked arrays enter the log while it has room
  void settle(uint32_t slot_mask);
  // A write that the array's injection applies to or not: the stored columns to invert. A next-write
  // setting is taken by it.
  Bits write(int slot, bool test_write);
  // Commands in their decode clock, parameters already checked
  void set(uint32_t slot_mask, uint32_t word0, uint32_t word1);
  void clear(uint32_t slot_mask);
  // READ_ECC response payload. With late_entry the held events that have room, also room that the
  // acknowledge makes, enter the log ahead of the read, in its decode clock, which the specification
  // leaves free.
  std::vector<uint32_t> read(int slot, uint32_t word0, bool late_entry);
  bool alarm() const;
  bool any_uncorrectable() const;

  bool operator==(const EccNodeState& other) const;
  bool operator!=(const EccNodeState& other) const { return !(*this == other); }
  size_t hash() const;

 private:
  void move_holding(uint32_t slot_mask = ~0u);
};

}  // namespace tmb
