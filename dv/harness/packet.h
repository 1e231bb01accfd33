#ifndef TMB_PACKET_H
#define TMB_PACKET_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

// Packets as words on a port. The reference model has its own packet type in namespace tmb.
namespace tmb::wire {

// PACKET CONSTANTS
constexpr uint32_t kSyncWord = 0x7E4DB15Au;
constexpr uint32_t kDestRoot = 31;
constexpr uint32_t kResponseBit = 0x80;
constexpr int kMaxCommandPayload = 32;
constexpr int kMaxScanPayload = 256;
constexpr int kMaxResponsePayload = 64;

enum Opcode : uint8_t {
  kOpNop = 0x01,
  kOpEcho = 0x02,
  kOpConfigAlg = 0x10,
  kOpStart = 0x11,
  kOpStop = 0x12,
  kOpResume = 0x13,
  kOpSetBreakpoint = 0x14,
  kOpClearBreakpoint = 0x15,
  kOpReadStatus = 0x16,
  kOpReadFail = 0x17,
  kOpClearStatus = 0x18,
  kOpRunRa = 0x20,
  kOpReadRa = 0x21,
  kOpApplyRa = 0x22,
  kOpReadRepair = 0x23,
  kOpWriteRepair = 0x24,
  kOpScanConfig = 0x30,
  kOpScanData = 0x31,
  kOpScanRead = 0x32,
  kOpRootStatus = 0x40,
  kOpReadCounters = 0x41,
  kOpSetIdle = 0x42,
  kOpSetBudget = 0x43,
  kOpSetRanks = 0x44,
  kOpReadPower = 0x45,
  kOpScanCapture = 0x48,
  kOpChainLoad = 0x50,
  kOpChainCapture = 0x51,
  kOpFuseProgram = 0x52,
  kOpFuseVerify = 0x53,
  kOpFuseBoot = 0x54,
  kOpFuseRead = 0x55,
};

enum Status : uint8_t {
  kStatusOk = 0,
  kStatusDuplicate = 1,
  kStatusCrcError = 2,
  kStatusHeaderError = 3,
  kStatusSeqError = 4,
  kStatusAddrError = 5,
  kStatusTimeout = 6,
  kStatusStateError = 7,
  kStatusParamError = 8,
  kStatusBudgetError = 9,
  kStatusNotSupported = 10,
  kStatusNodeError = 11,
  kStatusFuseError = 12,
  kStatusChainError = 13,
};

// ROUTE AND COMMAND WORDS
struct Route {
  bool broadcast = false;
  uint32_t dest = 0;
  uint32_t node_mask = 0;
  uint32_t slot_mask = 0;
  uint32_t reserved = 0;

  static Route node(uint32_t node, uint32_t slot_mask = 0);
  static Route root();
  static Route multicast(uint32_t node_mask, uint32_t slot_mask = 0);
  uint32_t encode() const;
  static Route decode(uint32_t word);
};

struct Command {
  uint32_t opcode = 0;  // with the response bit
  uint32_t length = 0;
  uint32_t seq = 0;
  uint32_t reserved = 0;
  uint32_t status = 0;

  uint32_t encode() const;
  static Command decode(uint32_t word);
};

// zlib crc32 over the route, command and payload words, each least significant byte first
uint32_t packet_crc(const std::vector<uint32_t>& body);

// One packet. For a request, length follows the payload unless set by hand with raw_length.
struct Packet {
  Route route;
  Command command;
  std::vector<uint32_t> payload;
  uint32_t crc = 0;        // received CRC, or the one words() computed
  bool crc_ok = true;      // received CRC matches
  uint64_t cycle = 0;      // clk cycle of the last word when received
  bool raw_length = false;

  static Packet request(uint8_t opcode, uint8_t seq, const Route& route,
                        const std::vector<uint32_t>& payload = {});

  uint8_t opcode() const { return static_cast<uint8_t>(command.opcode); }
  uint8_t seq() const { return static_cast<uint8_t>(command.seq); }
  uint8_t status() const { return static_cast<uint8_t>(command.status); }
  bool is_response() const { return (command.opcode & kResponseBit) != 0; }

  // Sync, route, command, payload and a correct CRC
  std::vector<uint32_t> words() const;
  std::string describe() const;
};

std::string opcode_name(uint32_t opcode);
std::string status_name(uint32_t status);

// Rebuilds packets from a word stream. Words outside a packet and packets with bad CRC or an
// over-long length are noted as errors, because a response stream carries only whole packets.
class PacketAssembler {
 public:
  explicit PacketAssembler(int max_payload = kMaxResponsePayload) : max_payload_(max_payload) {}

  void push(uint32_t word, uint64_t cycle);
  // Drops a partial packet (the port was reset); returns true when one was dropped
  bool abort();
  bool busy() const { return !partial_.empty(); }

  std::deque<Packet>& packets() { return packets_; }
  const std::vector<std::string>& errors() const { return errors_; }
  void clear_errors() { errors_.clear(); }

 private:
  void finish(uint64_t cycle);

  int max_payload_;
  std::vector<uint32_t> partial_;
  size_t expected_ = 0;
  std::deque<Packet> packets_;
  std::vector<std::string> errors_;
};

}  // namespace tmb::wire

#endif
