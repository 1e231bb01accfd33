#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tmb_regs.h"

namespace tmb {

// CRC-32 of words taken least significant byte first, computed with zlib
uint32_t packet_crc(const std::vector<uint32_t>& words);

struct Packet {
  uint32_t route = 0;
  uint32_t command = 0;
  std::vector<uint32_t> payload;
  int port = 0;

  uint32_t opcode() const { return command >> TMB_CMD_OPCODE_SHIFT; }
  uint32_t length() const { return (command >> TMB_CMD_LENGTH_SHIFT) & TMB_CMD_LENGTH_MASK; }
  uint32_t seq() const { return (command >> TMB_CMD_SEQ_SHIFT) & TMB_CMD_SEQ_MASK; }
  uint32_t status() const { return command & TMB_CMD_STATUS_MASK; }
  bool broadcast() const { return route >> TMB_ROUTE_BROADCAST_SHIFT; }
  uint32_t dest() const { return (route >> TMB_ROUTE_DEST_SHIFT) & TMB_ROUTE_DEST_MASK; }
  uint32_t node_mask() const { return (route >> TMB_ROUTE_NODE_MASK_SHIFT) & TMB_ROUTE_NODE_MASK_MASK; }
  uint32_t slot_mask() const { return (route >> TMB_ROUTE_SLOT_MASK_SHIFT) & TMB_ROUTE_SLOT_MASK_MASK; }

  // Words 1 to 2+L
  std::vector<uint32_t> body() const;
  // Sync word, body and CRC word
  std::vector<uint32_t> frame() const;
  std::string describe() const;

  static Packet request(uint32_t route, uint32_t opcode, uint32_t seq, std::vector<uint32_t> payload);
  static Packet response(uint32_t route, uint32_t opcode, uint32_t seq, uint32_t status,
                         std::vector<uint32_t> payload);
  bool operator==(const Packet& other) const {
    return route == other.route && command == other.command && payload == other.payload;
  }
};

const char* opcode_name(uint32_t opcode);
const char* status_name(uint32_t status);

struct OpcodeInfo {
  bool known = false;
  bool root = false;
  bool multicast_ok = false;
  bool scan_data = false;
  int slot_rule = 0;  // 0 zero, 1 at least one, 2 exactly one
  int max_payload = 0;
  int max_response = 0;
};

OpcodeInfo opcode_info(uint32_t opcode);

}  // namespace tmb
