#include "packet.h"

#include <zlib.h>

#include <cstdio>
#include <sstream>

namespace tmb::wire {

// ROUTE AND COMMAND WORDS

Route Route::node(uint32_t node, uint32_t slot_mask) {
  Route route;
  route.dest = node;
  route.slot_mask = slot_mask;
  return route;
}

Route Route::root() {
  Route route;
  route.dest = kDestRoot;
  return route;
}

Route Route::multicast(uint32_t node_mask, uint32_t slot_mask) {
  Route route;
  route.broadcast = true;
  route.node_mask = node_mask;
  route.slot_mask = slot_mask;
  return route;
}

uint32_t Route::encode() const {
  return (uint32_t{broadcast} << 31) | ((dest & 0x1F) << 26) | ((node_mask & 0xFFFF) << 10) |
         ((slot_mask & 0xF) << 6) | (reserved & 0x3F);
}

Route Route::decode(uint32_t word) {
  Route route;
  route.broadcast = (word >> 31) & 1;
  route.dest = (word >> 26) & 0x1F;
  route.node_mask = (word >> 10) & 0xFFFF;
  route.slot_mask = (word >> 6) & 0xF;
  route.reserved = word & 0x3F;
  return route;
}

uint32_t Command::encode() const {
  return ((opcode & 0xFF) << 24) | ((length & 0x1FF) << 15) | ((seq & 0xFF) << 7) |
         ((reserved & 0x7) << 4) | (status & 0xF);
}

Command Command::decode(uint32_t word) {
  Command command;
  command.opcode = (word >> 24) & 0xFF;
  command.length = (word >> 15) & 0x1FF;
  command.seq = (word >> 7) & 0xFF;
  command.reserved = (word >> 4) & 0x7;
  command.status = word & 0xF;
  return command;
}

uint32_t packet_crc(const std::vector<uint32_t>& body) {
  std::vector<unsigned char> bytes;
  bytes.reserve(body.size() * 4);
  for (uint32_t word : body) {
    for (int byte = 0; byte < 4; ++byte) bytes.push_back(static_cast<unsigned char>(word >> (8 * byte)));
  }
  return static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), bytes.data(), bytes.size()));
}

// PACKETS

Packet Packet::request(uint8_t opcode, uint8_t seq, const Route& route,
                       const std::vector<uint32_t>& payload) {
  Packet packet;
  packet.route = route;
  packet.command.opcode = opcode;
  packet.command.seq = seq;
  packet.command.length = static_cast<uint32_t>(payload.size());
  packet.payload = payload;
  return packet;
}

std::vector<uint32_t> Packet::words() const {
  Command header = command;
  if (!raw_length) header.length = static_cast<uint32_t>(payload.size());
  std::vector<uint32_t> body{route.encode(), header.encode()};
  body.insert(body.end(), payload.begin(), payload.end());
  std::vector<uint32_t> result{kSyncWord};
  result.insert(result.end(), body.begin(), body.end());
  result.push_back(packet_crc(body));
  return result;
}

std::string opcode_name(uint32_t opcode) {
  static const std::pair<uint32_t, const char*> names[] = {
      {kOpNop, "NOP"}, {kOpEcho, "ECHO"}, {kOpConfigAlg, "CONFIG_ALG"}, {kOpStart, "START"},
      {kOpStop, "STOP"}, {kOpResume, "RESUME"}, {kOpSetBreakpoint, "SET_BP"},
      {kOpClearBreakpoint, "CLEAR_BP"}, {kOpReadStatus, "READ_STATUS"},
      {kOpReadFail, "READ_FAIL"}, {kOpClearStatus, "CLEAR_STATUS"}, {kOpRunRa, "RUN_RA"},
      {kOpReadRa, "READ_RA"}, {kOpApplyRa, "APPLY_RA"}, {kOpReadRepair, "READ_REPAIR"},
      {kOpWriteRepair, "WRITE_REPAIR"}, {kOpScanConfig, "SCAN_CONFIG"},
      {kOpScanData, "SCAN_DATA"}, {kOpScanRead, "SCAN_READ"}, {kOpRootStatus, "ROOT_STATUS"},
      {kOpReadCounters, "READ_COUNTERS"}, {kOpSetIdle, "SET_IDLE"},
      {kOpSetBudget, "SET_BUDGET"}, {kOpSetRanks, "SET_RANKS"}, {kOpReadPower, "READ_POWER"},
      {kOpScanCapture, "SCAN_CAPTURE"}, {kOpChainLoad, "CHAIN_LOAD"},
      {kOpChainCapture, "CHAIN_CAPTURE"}, {kOpFuseProgram, "FUSE_PROGRAM"},
      {kOpFuseVerify, "FUSE_VERIFY"}, {kOpFuseBoot, "FUSE_BOOT"}, {kOpFuseRead, "FUSE_READ"},
  };
  const uint32_t base = opcode & ~kResponseBit;
  for (const auto& name : names) {
    if (name.first == base) {
      return std::string(name.second) + ((opcode & kResponseBit) ? "+R" : "");
    }
  }
  char text[16];
  std::snprintf(text, sizeof(text), "0x%02X", opcode);
  return text;
}

std::string status_name(uint32_t status) {
  static const char* names[] = {"OK",           "DUPLICATE",   "CRC_ERROR",    "HEADER_ERROR",
                                "SEQ_ERROR",    "ADDR_ERROR",  "TIMEOUT",      "STATE_ERROR",
                                "PARAM_ERROR",  "BUDGET_ERROR", "NOT_SUPPORTED", "NODE_ERROR",
                                "FUSE_ERROR",   "CHAIN_ERROR"};
  if (status < sizeof(names) / sizeof(names[0])) return names[status];
  return "status " + std::to_string(status);
}

std::string Packet::describe() const {
  std::ostringstream text;
  text << opcode_name(command.opcode) << " seq=" << command.seq;
  if (is_response()) text << " status=" << status_name(command.status);
  if (route.broadcast) {
    text << " multicast mask=0x" << std::hex << route.node_mask << std::dec;
  } else if (route.dest == kDestRoot) {
    text << " root";
  } else {
    text << " node=" << route.dest;
  }
  text << " slots=0x" << std::hex << route.slot_mask << std::dec << " length=" << command.length;
  if (!payload.empty()) {
    text << " payload=" << std::hex;
    for (size_t index = 0; index < payload.size() && index < 8; ++index) {
      text << (index ? "," : "") << payload[index];
    }
    if (payload.size() > 8) text << ",...";
    text << std::dec;
  }
  if (!crc_ok) text << " BAD-CRC";
  return text.str();
}

// ASSEMBLER

void PacketAssembler::push(uint32_t word, uint64_t cycle) {
  if (partial_.empty()) {
    if (word != kSyncWord) {
      char text[64];
      std::snprintf(text, sizeof(text), "word 0x%08X outside a packet", word);
      errors_.push_back(text);
      return;
    }
    partial_.push_back(word);
    expected_ = 3;
    return;
  }
  partial_.push_back(word);
  if (partial_.size() == 3) {
    const Command command = Command::decode(word);
    int length = static_cast<int>(command.length);
    if (length > max_payload_) {
      errors_.push_back("packet length " + std::to_string(length) + " above " +
                        std::to_string(max_payload_));
    }
    expected_ = 4 + static_cast<size_t>(length);
  }
  if (partial_.size() == expected_) finish(cycle);
}

void PacketAssembler::finish(uint64_t cycle) {
  Packet packet;
  packet.route = Route::decode(partial_[1]);
  packet.command = Command::decode(partial_[2]);
  packet.raw_length = true;
  packet.payload.assign(partial_.begin() + 3, partial_.end() - 1);
  packet.crc = partial_.back();
  const std::vector<uint32_t> body(partial_.begin() + 1, partial_.end() - 1);
  packet.crc_ok = packet_crc(body) == packet.crc;
  packet.cycle = cycle;
  if (!packet.crc_ok) {
    char text[96];
    std::snprintf(text, sizeof(text), "CRC 0x%08X, expected 0x%08X, in ", packet.crc,
                  packet_crc(body));
    errors_.push_back(text + packet.describe());
  }
  packets_.push_back(packet);
  partial_.clear();
}

bool PacketAssembler::abort() {
  const bool dropped = !partial_.empty();
  partial_.clear();
  return dropped;
}

}  // namespace tmb::wire
