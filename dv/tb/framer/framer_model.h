#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

namespace framer {

// BUILD
#ifdef FRAMER_BUILD_SMALL
constexpr int NODES = 4;
constexpr int VECTOR_WORDS = 1;
#else
constexpr int NODES = 16;
constexpr int VECTOR_WORDS = 4;
#endif
constexpr int SLOTS = 4;
constexpr int ARRAYS = NODES * SLOTS;

// PACKET FORMAT
constexpr uint32_t SYNC = 0x7E4DB15Au;
constexpr int DEST_ROOT = 31;
constexpr int MAX_SCAN_PAYLOAD = 256;
constexpr int MAX_PACKET_WORDS = MAX_SCAN_PAYLOAD + 4;
constexpr int ERROR_WORDS = 4;
constexpr uint8_t RESPONSE_BIT = 0x80;
constexpr uint8_t OP_SCAN_DATA = 0x31;

enum Status {
  ST_OK = 0,
  ST_DUPLICATE = 1,
  ST_CRC = 2,
  ST_HEADER = 3,
  ST_SEQ = 4,
  ST_ADDR = 5,
  ST_TIMEOUT = 6
};
enum Verdict { V_NONE = 0, V_PASS = 1, V_CRC = 2, V_ABORTED = 3 };
enum SlotRule { SLOTS_ZERO, SLOTS_ANY, SLOTS_ONE };
enum Port { PARALLEL = 0, TAP = 1 };

enum Counter {
  C_ACCEPTED,
  C_HUNT_DISCARDS,
  C_CRC_ERRORS,
  C_HEADER_ERRORS,
  C_SEQ_ERRORS,
  C_DUPLICATES,
  C_ADDR_ERRORS,
  C_TIMEOUTS,
  C_RESET_DROPS,
  COUNTER_COUNT
};
extern const char* const COUNTER_NAMES[COUNTER_COUNT];

struct Opcode {
  uint8_t code;
  const char* name;
  bool root;
  bool multicast;
  SlotRule slots;
  int max_payload;
  int max_response;  // largest response payload, merged multicast responses included
};

const std::vector<Opcode>& opcode_table();
const Opcode* find_opcode(uint8_t code);

// WORD FIELDS
uint32_t make_route(bool broadcast, uint32_t dest, uint32_t node_mask, uint32_t slot_mask,
                    uint32_t reserved = 0);
uint32_t make_command(uint8_t opcode, uint32_t length, uint8_t seq, uint32_t reserved = 0,
                      uint32_t status = 0);
uint32_t packet_crc(const std::vector<uint32_t>& words_after_sync);

// Where a word came from, for frame-lock bookkeeping
struct Tag {
  int64_t item = -1;   // generated item
  int offset = -1;     // word position in the item
  uint64_t index = 0;  // position in the port's whole input stream
};

struct Reservation {
  int words = -1;  // granted size, known once the grant is seen
};

struct ExpFlit {
  bool first;
  bool last;
  int verdict;
  uint32_t data;
  Tag sync;  // sync word of the packet the flit belongs to
};

struct ExpError {
  uint8_t opcode;
  uint8_t seq;
  int status;
};

struct ExpReserve {
  bool error;  // a 4-word reservation for an error response
  int need;    // smallest size that covers the packet's largest response
  bool exact;  // size must equal need
  std::shared_ptr<Reservation> reservation;
};

enum ReleaseKind { RELEASE_EXCESS, RELEASE_FOUR };

struct ExpRelease {
  ReleaseKind kind;
  std::shared_ptr<Reservation> reservation;
};

struct Decision {
  Tag sync;
  bool accepted;
  int status;
  bool scan;
};

class Model {
 public:
  explicit Model(Port port);

  void reset();  // core reset
  void word(uint32_t data, const Tag& tag);
  void port_reset();
  void timeout();

  bool in_packet() const { return state_ != HUNT; }
  bool scan_phase() const { return (state_ == PAYLOAD || state_ == CRC) && scan_; }
  uint8_t expected_seq() const { return expected_seq_; }
  bool previous_valid() const { return previous_; }

  uint32_t counters[COUNTER_COUNT];
  std::deque<ExpFlit> flits;
  std::deque<ExpError> errors;
  std::deque<ExpReserve> reserves;
  std::deque<ExpRelease> releases;
  std::vector<Decision> decisions;  // every packet that reached its CRC word

 private:
  enum State { HUNT, ROUTE, COMMAND, PAYLOAD, CRC };

  void hunt_word(uint32_t data, const Tag& tag);
  void header();
  void check(uint32_t crc_word);
  void give_up_tail();
  void count(Counter counter);
  void respond(uint8_t opcode, uint8_t seq, int status);
  int header_status() const;
  bool address_ok() const;

  Port port_;
  State state_ = HUNT;
  uint32_t route_ = 0;
  uint32_t command_ = 0;
  Tag sync_tag_;
  Tag route_tag_;
  Tag command_tag_;
  std::vector<uint32_t> payload_;
  int remaining_ = 0;
  bool scan_ = false;
  bool forward_ = false;  // cut-through packet whose flits leave the framer
  int held_status_ = ST_OK;
  bool seq_ok_ = false;
  bool duplicate_ = false;
  bool address_ok_ = false;
  ExpFlit pending_{};
  std::shared_ptr<Reservation> reservation_;
  uint8_t expected_seq_ = 0;
  bool previous_ = false;
};

}  // namespace framer
