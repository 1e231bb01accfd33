#include "tmb_packet.h"

#include <zlib.h>

#include <cstdio>

namespace tmb {

uint32_t packet_crc(const std::vector<uint32_t>& words) {
  std::vector<uint8_t> bytes;
  bytes.reserve(words.size() * 4);
  for (uint32_t word : words) {
    for (int byte = 0; byte < 4; byte++) bytes.push_back(static_cast<uint8_t>(word >> (8 * byte)));
  }
  return static_cast<uint32_t>(crc32(0L, bytes.data(), static_cast<uInt>(bytes.size())));
}

std::vector<uint32_t> Packet::body() const {
  std::vector<uint32_t> words{route, command};
  words.insert(words.end(), payload.begin(), payload.end());
  return words;
}

std::vector<uint32_t> Packet::frame() const {
  std::vector<uint32_t> words{TMB_SYNC_WORD};
  std::vector<uint32_t> inner = body();
  words.insert(words.end(), inner.begin(), inner.end());
  words.push_back(packet_crc(inner));
  return words;
}

Packet Packet::request(uint32_t route, uint32_t opcode, uint32_t seq, std::vector<uint32_t> payload) {
  Packet packet;
  packet.route = route;
  packet.command = tmb_command(opcode, static_cast<uint32_t>(payload.size()), seq);
  packet.payload = std::move(payload);
  return packet;
}

Packet Packet::response(uint32_t route, uint32_t opcode, uint32_t seq, uint32_t status,
                        std::vector<uint32_t> payload) {
  Packet packet;
  packet.route = route;
  packet.command = tmb_command(opcode | TMB_RESPONSE_BIT, static_cast<uint32_t>(payload.size()), seq) |
                   (status & TMB_CMD_STATUS_MASK);
  packet.payload = std::move(payload);
  return packet;
}

std::string Packet::describe() const {
  char text[160];
  std::snprintf(text, sizeof text, "%s%s seq=%u len=%u status=%s route=%08x",
                opcode_name(opcode() & 0x7F), (opcode() & TMB_RESPONSE_BIT) ? "/rsp" : "", seq(), length(),
                status_name(status()), route);
  std::string result = text;
  for (size_t i = 0; i < payload.size() && i < 24; i++) {
    std::snprintf(text, sizeof text, " %08x", payload[i]);
    result += text;
  }
  if (payload.size() > 24) result += " ...";
  return result;
}

const char* opcode_name(uint32_t opcode) {
  switch (opcode) {
    case TMB_OP_NOP: return "NOP";
    case TMB_OP_ECHO: return "ECHO";
    case TMB_OP_CONFIG_ALG: return "CONFIG_ALG";
    case TMB_OP_START: return "START";
    case TMB_OP_STOP: return "STOP";
    case TMB_OP_RESUME: return "RESUME";
    case TMB_OP_SET_BP: return "SET_BP";
    case TMB_OP_CLEAR_BP: return "CLEAR_BP";
    case TMB_OP_READ_STATUS: return "READ_STATUS";
    case TMB_OP_READ_FAIL: return "READ_FAIL";
    case TMB_OP_CLEAR_STATUS: return "CLEAR_STATUS";
    case TMB_OP_RUN_RA: return "RUN_RA";
    case TMB_OP_READ_RA: return "READ_RA";
    case TMB_OP_APPLY_RA: return "APPLY_RA";
    case TMB_OP_READ_REPAIR: return "READ_REPAIR";
    case TMB_OP_WRITE_REPAIR: return "WRITE_REPAIR";
    case TMB_OP_SET_ECC: return "SET_ECC";
    case TMB_OP_CLEAR_ECC: return "CLEAR_ECC";
    case TMB_OP_READ_ECC: return "READ_ECC";
    case TMB_OP_SCAN_CONFIG: return "SCAN_CONFIG";
    case TMB_OP_SCAN_DATA: return "SCAN_DATA";
    case TMB_OP_SCAN_READ: return "SCAN_READ";
    case TMB_OP_ROOT_STATUS: return "ROOT_STATUS";
    case TMB_OP_READ_COUNTERS: return "READ_COUNTERS";
    case TMB_OP_SET_IDLE: return "SET_IDLE";
    case TMB_OP_SET_BUDGET: return "SET_BUDGET";
    case TMB_OP_SET_RANKS: return "SET_RANKS";
    case TMB_OP_READ_POWER: return "READ_POWER";
    case TMB_OP_SCAN_CAPTURE: return "SCAN_CAPTURE";
    case TMB_OP_CHAIN_LOAD: return "CHAIN_LOAD";
    case TMB_OP_CHAIN_CAPTURE: return "CHAIN_CAPTURE";
    case TMB_OP_FUSE_PROGRAM: return "FUSE_PROGRAM";
    case TMB_OP_FUSE_VERIFY: return "FUSE_VERIFY";
    case TMB_OP_FUSE_BOOT: return "FUSE_BOOT";
    case TMB_OP_FUSE_READ: return "FUSE_READ";
    default: return "UNKNOWN";
  }
}

const char* status_name(uint32_t status) {
  static const char* names[] = {"OK",          "DUPLICATE",   "CRC_ERROR",     "HEADER_ERROR",
                                "SEQ_ERROR",   "ADDR_ERROR",  "TIMEOUT",       "STATE_ERROR",
                                "PARAM_ERROR", "BUDGET_ERROR", "NOT_SUPPORTED", "NODE_ERROR",
                                "FUSE_ERROR",  "CHAIN_ERROR", "STATUS14",      "STATUS15"};
  return names[status & 15];
}

// Opcode table of the specification
OpcodeInfo opcode_info(uint32_t opcode) {
  OpcodeInfo info;
  info.known = true;
  auto node = [&](bool multicast, int rule, int payload, int response) {
    info.multicast_ok = multicast;
    info.slot_rule = rule;
    info.max_payload = payload;
    info.max_response = response;
  };
  auto root = [&](int payload, int response) {
    info.root = true;
    info.max_payload = payload;
    info.max_response = response;
  };
  switch (opcode) {
    case TMB_OP_NOP: node(true, 0, 0, 3); break;
    case TMB_OP_ECHO: node(false, 0, 32, 32); break;
    case TMB_OP_CONFIG_ALG: node(true, 0, 17, 3); break;
    case TMB_OP_START: node(true, 1, 2, 3); break;
    case TMB_OP_STOP:
    case TMB_OP_RESUME:
    case TMB_OP_CLEAR_STATUS:
    case TMB_OP_RUN_RA:
    case TMB_OP_APPLY_RA: node(true, 1, 0, 3); break;
    case TMB_OP_SET_BP: node(true, 0, 13, 3); break;
    case TMB_OP_CLEAR_BP: node(true, 0, 1, 3); break;
    case TMB_OP_READ_STATUS: node(false, 0, 0, 21); break;
    case TMB_OP_READ_FAIL: node(false, 2, 1, 57); break;
    case TMB_OP_READ_RA: node(false, 2, 0, 3); break;
    case TMB_OP_READ_REPAIR: node(false, 2, 0, 2); break;
    case TMB_OP_WRITE_REPAIR: node(false, 2, 2, 2); break;
    case TMB_OP_SET_ECC: node(true, 1, 2, 3); break;
    case TMB_OP_CLEAR_ECC: node(true, 1, 0, 3); break;
    case TMB_OP_READ_ECC: node(false, 2, 1, 6 + 2 * 8); break;
    case TMB_OP_SCAN_CONFIG: node(true, 0, 2, 3); break;
    case TMB_OP_SCAN_DATA:
      node(true, 0, 256, 0);
      info.scan_data = true;
      break;
    case TMB_OP_SCAN_READ: node(false, 0, 0, 4); break;
    case TMB_OP_ROOT_STATUS: root(0, 4); break;
    case TMB_OP_READ_COUNTERS: root(0, 20); break;
    case TMB_OP_SET_IDLE: root(2, 0); break;
    case TMB_OP_SET_BUDGET: root(1, 1); break;
    case TMB_OP_SET_RANKS: root(16, 0); break;
    case TMB_OP_READ_POWER: root(0, 6); break;
    case TMB_OP_SCAN_CAPTURE: root(0, 0); break;
    case TMB_OP_CHAIN_LOAD:
    case TMB_OP_CHAIN_CAPTURE:
    case TMB_OP_FUSE_PROGRAM:
    case TMB_OP_FUSE_VERIFY:
    case TMB_OP_FUSE_BOOT: root(0, 1); break;
    case TMB_OP_FUSE_READ: root(1, 2); break;
    default: info.known = false; break;
  }
  return info;
}

}  // namespace tmb
