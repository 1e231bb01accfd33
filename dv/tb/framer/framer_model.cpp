#include "framer_model.h"

#include <zlib.h>

namespace framer {

const char* const COUNTER_NAMES[COUNTER_COUNT] = {"accepted",      "hunt_discards", "crc_errors",
                                                  "header_errors", "seq_errors",    "duplicates",
                                                  "addr_errors",   "timeouts",      "reset_drops"};

// COMMAND TABLE
const std::vector<Opcode>& opcode_table() {
  static const int power_words = 6;  // largest READ_POWER response of either build
  static const std::vector<Opcode> table = {
      {0x01, "NOP", false, true, SLOTS_ZERO, 0, 3},
      {0x02, "ECHO", false, false, SLOTS_ZERO, 32, 32},
      {0x10, "CONFIG_ALG", false, true, SLOTS_ZERO, 17, 3},
      {0x11, "START", false, true, SLOTS_ANY, 2, 3},
      {0x12, "STOP", false, true, SLOTS_ANY, 0, 3},
      {0x13, "RESUME", false, true, SLOTS_ANY, 0, 3},
      {0x14, "SET_BP", false, true, SLOTS_ZERO, 13, 3},
      {0x15, "CLEAR_BP", false, true, SLOTS_ZERO, 1, 3},
      {0x16, "READ_STATUS", false, false, SLOTS_ZERO, 0, 1 + 5 * SLOTS},
      {0x17, "READ_FAIL", false, false, SLOTS_ONE, 1, 1 + 7 * 8},
      {0x18, "CLEAR_STATUS", false, true, SLOTS_ANY, 0, 3},
      {0x20, "RUN_RA", false, true, SLOTS_ANY, 0, 3},
      {0x21, "READ_RA", false, false, SLOTS_ONE, 0, 3},
      {0x22, "APPLY_RA", false, true, SLOTS_ANY, 0, 3},
      {0x23, "READ_REPAIR", false, false, SLOTS_ONE, 0, 2},
      {0x24, "WRITE_REPAIR", false, false, SLOTS_ONE, 2, 2},
      {0x28, "SET_ECC", false, true, SLOTS_ANY, 2, 3},
      {0x29, "CLEAR_ECC", false, true, SLOTS_ANY, 0, 3},
      {0x2A, "READ_ECC", false, false, SLOTS_ONE, 1, 6 + 2 * 8},
      {0x30, "SCAN_CONFIG", false, true, SLOTS_ZERO, 2, 3},
      {0x31, "SCAN_DATA", false, true, SLOTS_ZERO, MAX_SCAN_PAYLOAD, 0},
      {0x32, "SCAN_READ", false, false, SLOTS_ZERO, 0, 4},
      {0x40, "ROOT_STATUS", true, false, SLOTS_ZERO, 0, 4},
      {0x41, "READ_COUNTERS", true, false, SLOTS_ZERO, 0, 20},
      {0x42, "SET_IDLE", true, false, SLOTS_ZERO, 2, 0},
      {0x43, "SET_BUDGET", true, false, SLOTS_ZERO, 1, 1},
      {0x44, "SET_RANKS", true, false, SLOTS_ZERO, 16, 0},
      {0x45, "READ_POWER", true, false, SLOTS_ZERO, 0, power_words},
      {0x48, "SCAN_CAPTURE", true, false, SLOTS_ZERO, 0, 0},
      {0x50, "CHAIN_LOAD", true, false, SLOTS_ZERO, 0, 1},
      {0x51, "CHAIN_CAPTURE", true, false, SLOTS_ZERO, 0, 1},
      {0x52, "FUSE_PROGRAM", true, false, SLOTS_ZERO, 0, 1},
      {0x53, "FUSE_VERIFY", true, false, SLOTS_ZERO, 0, 1},
      {0x54, "FUSE_BOOT", true, false, SLOTS_ZERO, 0, 1},
      {0x55, "FUSE_READ", true, false, SLOTS_ZERO, 1, 2},
  };
  return table;
}

const Opcode* find_opcode(uint8_t code) {
  for (const Opcode& entry : opcode_table()) {
    if (entry.code == code) return &entry;
  }
  return nullptr;
}

// WORD FIELDS
uint32_t make_route(bool broadcast, uint32_t dest, uint32_t node_mask, uint32_t slot_mask,
                    uint32_t reserved) {
  return (uint32_t(broadcast) << 31) | ((dest & 0x1F) << 26) | ((node_mask & 0xFFFF) << 10) |
         ((slot_mask & 0xF) << 6) | (reserved & 0x3F);
}

uint32_t make_command(uint8_t opcode, uint32_t length, uint8_t seq, uint32_t reserved,
                      uint32_t status) {
  return (uint32_t(opcode) << 24) | ((length & 0x1FF) << 15) | (uint32_t(seq) << 7) |
         ((reserved & 0x7) << 4) | (status & 0xF);
}

uint32_t packet_crc(const std::vector<uint32_t>& words_after_sync) {
  std::vector<unsigned char> bytes;
  bytes.reserve(words_after_sync.size() * 4);
  for (uint32_t word : words_after_sync) {
    for (int byte = 0; byte < 4; ++byte) bytes.push_back((word >> (8 * byte)) & 0xFF);
  }
  return uint32_t(crc32(0L, bytes.data(), uInt(bytes.size())));
}

// MODEL
Model::Model(Port port) : port_(port) { reset(); }

void Model::reset() {
  state_ = HUNT;
  for (uint32_t& counter : counters) counter = 0;
  flits.clear();
  errors.clear();
  reserves.clear();
  releases.clear();
  decisions.clear();
  expected_seq_ = 0;
  previous_ = false;
  forward_ = false;
  scan_ = false;
  reservation_.reset();
}

void Model::count(Counter counter) {
  if (counters[counter] < 0xFFFF) ++counters[counter];
}

void Model::respond(uint8_t opcode, uint8_t seq, int status) {
  errors.push_back({opcode, seq, status});
}

void Model::hunt_word(uint32_t data, const Tag& tag) {
  if (data == SYNC) {
    state_ = ROUTE;
    sync_tag_ = tag;
  } else {
    count(C_HUNT_DISCARDS);
  }
}

void Model::word(uint32_t data, const Tag& tag) {
  switch (state_) {
    case HUNT:
      hunt_word(data, tag);
      break;
    case ROUTE:
      route_ = data;
      route_tag_ = tag;
      state_ = COMMAND;
      break;
    case COMMAND:
      command_ = data;
      command_tag_ = tag;
      header();
      break;
    case PAYLOAD:
      payload_.push_back(data);
      if (forward_) {
        flits.push_back(pending_);
        pending_ = {false, false, V_NONE, data, sync_tag_};
      }
      if (--remaining_ == 0) state_ = CRC;
      break;
    case CRC:
      check(data);
      state_ = HUNT;
      break;
  }
}

int Model::header_status() const {
  uint8_t opcode = command_ >> 24;
  uint32_t length = (command_ >> 15) & 0x1FF;
  const Opcode* entry = find_opcode(opcode);
  if ((route_ & 0x3F) != 0 || (command_ & 0x7F) != 0) return ST_HEADER;
  if (opcode & RESPONSE_BIT) return ST_HEADER;
  if (entry == nullptr) return ST_HEADER;
  if (int(length) > entry->max_payload) return ST_HEADER;
  if (entry->code == OP_SCAN_DATA && (length == 0 || length % VECTOR_WORDS != 0)) return ST_HEADER;
  return ST_OK;
}

bool Model::address_ok() const {
  const Opcode* entry = find_opcode(command_ >> 24);
  bool broadcast = route_ >> 31;
  uint32_t dest = (route_ >> 26) & 0x1F;
  uint32_t node_mask = (route_ >> 10) & 0xFFFF;
  uint32_t slot_mask = (route_ >> 6) & 0xF;
  if (broadcast) {
    if (dest != 0 || node_mask == 0 || (node_mask >> NODES) != 0) return false;
    if (!entry->multicast || entry->root) return false;
  } else {
    if (node_mask != 0) return false;
    if (!(dest < uint32_t(NODES) || dest == uint32_t(DEST_ROOT))) return false;
    if (entry->root != (dest == uint32_t(DEST_ROOT))) return false;
  }
  int slots = __builtin_popcount(slot_mask);
  if (entry->root && slots != 0) return false;
  if (entry->slots == SLOTS_ZERO && slots != 0) return false;
  if (entry->slots == SLOTS_ANY && slots == 0) return false;
  if (entry->slots == SLOTS_ONE && slots != 1) return false;
  if (entry->code == OP_SCAN_DATA && port_ == TAP) return false;
  return true;
}

void Model::header() {
  uint8_t opcode = command_ >> 24;
  uint8_t seq = (command_ >> 7) & 0xFF;
  if (header_status() != ST_OK) {
    count(C_HEADER_ERRORS);
    respond(opcode, seq, ST_HEADER);
    reserves.push_back({true, ERROR_WORDS, true, std::make_shared<Reservation>()});

    // Hunting restarts at the word after the false sync
    uint32_t route = route_;
    uint32_t command = command_;
    Tag route_tag = route_tag_;
    Tag command_tag = command_tag_;
    state_ = HUNT;
    hunt_word(route, route_tag);
    if (state_ == ROUTE) {
      route_ = command;
      route_tag_ = command_tag;
      state_ = COMMAND;
    } else {
      hunt_word(command, command_tag);
    }
    return;
  }

  const Opcode* entry = find_opcode(opcode);
  scan_ = entry->code == OP_SCAN_DATA;
  payload_.clear();
  remaining_ = (command_ >> 15) & 0x1FF;
  seq_ok_ = seq == expected_seq_;
  duplicate_ = previous_ && seq == uint8_t(expected_seq_ - 1);
  address_ok_ = address_ok();
  reservation_ = std::make_shared<Reservation>();
  reserves.push_back({false, entry->max_response + ERROR_WORDS, scan_, reservation_});
  forward_ = scan_ && seq_ok_ && address_ok_;
  if (forward_) {
    flits.push_back({true, false, V_NONE, route_, sync_tag_});
    pending_ = {false, false, V_NONE, command_, sync_tag_};
  }
  state_ = remaining_ ? PAYLOAD : CRC;
}

void Model::give_up_tail() {
  pending_.last = true;
  pending_.verdict = V_ABORTED;
  flits.push_back(pending_);
  forward_ = false;
}

void Model::check(uint32_t crc_word) {
  std::vector<uint32_t> words = {route_, command_};
  words.insert(words.end(), payload_.begin(), payload_.end());
  bool crc_ok = crc_word == packet_crc(words);
  uint8_t opcode = command_ >> 24;
  uint8_t seq = (command_ >> 7) & 0xFF;

  int status = ST_OK;
  if (!crc_ok) {
    status = ST_CRC;
  } else if (!seq_ok_) {
    status = duplicate_ ? ST_DUPLICATE : ST_SEQ;
  } else if (!address_ok_) {
    status = ST_ADDR;
  }
  decisions.push_back({sync_tag_, status == ST_OK, status, scan_});

  if (status == ST_OK) {
    count(C_ACCEPTED);
    ++expected_seq_;
    previous_ = true;
    if (scan_) {
      pending_.last = true;
      pending_.verdict = V_PASS;
      flits.push_back(pending_);
      releases.push_back({RELEASE_FOUR, reservation_});
    } else {
      for (size_t index = 0; index < words.size(); ++index) {
        flits.push_back({index == 0, index + 1 == words.size(), V_NONE, words[index], sync_tag_});
      }
    }
  } else {
    switch (status) {
      case ST_CRC:
        count(C_CRC_ERRORS);
        break;
      case ST_DUPLICATE:
        count(C_DUPLICATES);
        break;
      case ST_SEQ:
        count(C_SEQ_ERRORS);
        break;
      default:
        count(C_ADDR_ERRORS);
        break;
    }
    respond(opcode, seq, status);
    if (forward_) {
      pending_.last = true;
      pending_.verdict = V_CRC;
      flits.push_back(pending_);
    }
    if (!scan_) releases.push_back({RELEASE_EXCESS, reservation_});
  }
  forward_ = false;
}

void Model::timeout() {
  count(C_TIMEOUTS);
  if (state_ == ROUTE || state_ == COMMAND) {
    respond(0, 0, ST_TIMEOUT);
    reserves.push_back({true, ERROR_WORDS, true, std::make_shared<Reservation>()});
  } else {
    if (forward_) give_up_tail();
    respond(command_ >> 24, (command_ >> 7) & 0xFF, ST_TIMEOUT);
    if (!scan_) releases.push_back({RELEASE_EXCESS, reservation_});
  }
  state_ = HUNT;
}

void Model::port_reset() {
  if (state_ != HUNT) count(C_RESET_DROPS);
  if ((state_ == PAYLOAD || state_ == CRC) && forward_) give_up_tail();
  state_ = HUNT;
  forward_ = false;
  expected_seq_ = 0;
  previous_ = false;
}

}  // namespace framer
