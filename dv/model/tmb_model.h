#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tmb_bits.h"
#include "tmb_build.h"
#include "tmb_ecc.h"
#include "tmb_memory.h"
#include "tmb_packet.h"

namespace tmb {

// FAIL RECORDS
struct Record {
  int slot = 0;
  int element = 0;
  int op = 0;
  bool spare = false;
  bool register_file = false;
  int row = 0;
  int vreg = 0;
  int vector_element = 0;
  Bits syndrome;  // words 2 to 6; in the ECC view the data syndrome, with the code syndromes in word 6
  int ecc_result[kEccMaxCodeWords] = {TMB_ECC_NONE, TMB_ECC_NONE};  // ECC view only

  // The bits that count as failing columns
  Bits column_bits() const;
  std::vector<uint32_t> words() const;
  static Record from_words(const uint32_t* words);
  bool operator==(const Record& other) const { return words() == other.words(); }
  std::string describe() const;
};

struct RepairRegister {
  bool row_valid[2] = {false, false};
  int row[2] = {0, 0};
  bool col_valid[2] = {false, false};
  int col[2] = {0, 0};

  std::vector<uint32_t> words() const;
  static RepairRegister from_words(uint32_t word0, uint32_t word1);
  bool operator==(const RepairRegister& other) const { return words() == other.words(); }
  bool operator!=(const RepairRegister& other) const { return !(*this == other); }
};

// FUNCTIONAL PATH of an array under a given repair register
// Spare row serving a logical row, or -1
int spare_row_of(const RepairRegister& repair, int row);
// The physical word (W + 2 bits) that a functional write of data stores. An ECC array takes D data
// bits, encodes them and inverts the stored columns in flips (before the steering).
Bits functional_stored_word(const SlotDesc& desc, const RepairRegister& repair, const Bits& data,
                            const Bits& flips = Bits{});
struct FunctionalResult {
  Bits data;  // as it appears at func_read_data: W bits, or the D corrected bits of an ECC array
  bool corrected = false;
  bool uncorrectable = false;
  EccDecoded decoded;  // ECC arrays
  bool event = false;  // a nonzero syndrome in some code word
};
// What a functional read returns for the physical word that the RAM gave
FunctionalResult functional_result(const SlotDesc& desc, const RepairRegister& repair, const Bits& physical);

struct Breakpoint {
  bool valid = false;
  int slot = 0;
  int row = 0;
  int row_mask = 0;
  bool data = false;
  Bits data_value;
  Bits data_mask;
};

struct RunSettings {
  bool diagnosis = false;
  bool raw_view = false;
  bool stop_on_fail = false;
  bool ecc_view = false;
  int background = 0;
  uint32_t background_word = 0;
};

// Position of the next operation to issue
struct Cursor {
  int element = 0;
  int step = 0;
  int op = 0;
};

class NodeModel;

// SCAN
// Capture of one chain, cells indexed from the scan-in end; supplied by whoever models the chains
using ChainCapture = std::function<void(int node, int chain, std::deque<bool>& cells)>;

constexpr uint32_t kScanMisrPolynomial = 0x00400007u;  // x^32 + x^22 + x^2 + x + 1 without x^32
constexpr uint32_t kScanCountLimit = 0xFFFFu;

struct ScanNodeModel {
  int chain_length = 0;  // vectors, the unload window after a capture
  int capture_count = 1;  // one pulse per strobe until the first SCAN_CONFIG
  bool compare = false;
  uint32_t compare_mask = 0;
  std::vector<std::deque<bool>> chains;  // front is the scan-in end

  int unload_left = 0;
  uint32_t unload_index = 0;
  uint32_t misr = 0;
  uint32_t fail_count = 0;
  bool fail_seen = false;
  uint32_t first_fail = 0;
  uint32_t fail_chains = 0;
  uint64_t shifts = 0;
  uint64_t captures = 0;
  std::vector<uint64_t> capture_points;  // shifts before each capture pulse
  std::vector<size_t> strobe_starts;     // index of each strobe's first pulse in capture_points
  // Every report since SCAN_CONFIG, each with the shift count from which it held
  std::vector<std::pair<uint64_t, std::vector<uint32_t>>> report_history;

  void configure(uint32_t word0, uint32_t word1);
  // One shift vector of the node; expected is the compare vector, or negative for none
  void shift(uint32_t slice, int expected);
  void capture(int node, const ChainCapture& function);
  std::vector<uint32_t> report() const;
  // The reports that held at some shift count from low to high
  std::vector<std::vector<uint32_t>> reports_between(uint64_t low, uint64_t high) const;
};

// ARRAY
class ArrayModel {
 public:
  ArrayModel(const BuildConfig& build, int node, int slot, const MemoryFactory& factory);

  int node;
  int slot;
  int index;
  SlotDesc desc;
  int lane;
  const BuildConfig& build;
  std::unique_ptr<ArrayMemory> main;
  std::unique_ptr<ArrayMemory> spare;

  uint32_t state = TMB_ARRAY_IDLE;
  RunSettings run;
  Cursor cursor;
  uint32_t stop_cause = TMB_STOP_NONE;
  int stop_element = 0;
  int stop_op = 0;
  int stop_row = 0;
  bool timing_stop_possible = false;  // a stop decided at compare may come, at a point set by timing
  bool timing_stopped = false;        // the testbench saw such a stop; the model's run is complete
  bool granted = false;               // the design showed a grant for this run, held until done or cleared
  bool in_flight = false;             // started and not yet seen done by the testbench
  uint64_t time = 0;
  uint64_t operations_issued = 0;  // of the current run, counted from its START
  RepairRegister repair;
  uint32_t ra_result = 0;  // 0 not run, 1 no fails, 2 repaired, 3 unrepairable
  RepairRegister ra_repair;
  int ra_rows = 0;
  int ra_cols = 0;

  // Fail stream of the run in issue order, and how much of the FIFO the host has acknowledged
  std::vector<Record> stream;
  std::vector<Record> production_kept;  // production mode, records that found room
  size_t acknowledged = 0;
  uint32_t dropped = 0;
  uint32_t fail_reads = 0;
  uint32_t fail_rows = 0;
  Bits column_map;
  std::set<std::pair<int, int>> failed_rows;  // (element, row), spare rows as -1 - j

  void start(const RunSettings& settings);
  void clear();
  // Runs from the cursor to the end or to an address breakpoint
  void run_until_stop(NodeModel& node_model);
  std::vector<uint32_t> status_words() const;
  uint32_t visible_state() const;
  // The design may have ended the run, so the array may be DONE and its weight released
  bool may_be_done() const { return in_flight && state == TMB_ARRAY_DONE && !timing_stopped; }
  int fifo_occupancy() const;
  const Record& fifo_record(int offset) const;
  uint32_t fail_cols() const;

 private:
  int address_at(int order, int step, int stride_log2) const;
  bool background_bit(int row, int column) const;
  Bits pattern(int row, bool polarity, int width) const;
  int physical_column(int logical) const;
  Bits to_physical(const Bits& logical) const;
  Bits to_logical(const Bits& physical) const;
  int spare_for(int row) const;
  void append(const Record& record);
  // ecc is the decode of an ECC-view read, whose record carries the code words' results. Returns the
  // data breakpoints that hit
  unsigned note_compare(const NodeModel& node_model, int element, int op, int row, bool spare_hit,
                        const Bits& main_syndrome, bool spare_valid, const Bits& spare_syndrome,
                        const Bits& read_data, unsigned bp_pending, const EccDecoded* ecc = nullptr);
  Record make_record(int element, int op, int row, bool spare_row_record, bool spare_flag,
                     const Bits& syndrome) const;
  void ecc_view_operation(NodeModel& node_model, int kind, int row, bool polarity, unsigned bp_pending,
                          bool& fail_here, unsigned& data_hits);
};

// Test writes and reads of an ECC-view run as they reach the node's ECC state, in issue order
struct EccRunItem {
  bool take = false;      // a test write took a next-write injection
  EccEvent event;         // otherwise a test read's event
  uint64_t position = 0;  // operation of the run that made it, counted from 0
};

// NODE
class NodeModel {
 public:
  NodeModel(const BuildConfig& build, int node, const MemoryFactory& factory);

  int node;
  const BuildConfig& build;
  std::vector<std::unique_ptr<ArrayModel>> arrays;
  bool configured = false;
  std::vector<uint32_t> elements;
  int stride_log2 = 0;
  uint32_t budget_copy;
  Breakpoint breakpoints[2];
  bool scan_configured = false;
  ScanNodeModel scan;
  // Slots whose last operation will have issued when the node decodes its next STOP, set by a test
  // that derives it from the timing rules; the STOP uses it once and clears it
  uint32_t next_stop_last_issued = 0;

  // ECC state. With ecc_deferred set, the test events and injection takes of ECC-view runs are kept in
  // ecc_run_items for a caller that places them in time, and do not enter ecc.
  EccNodeState ecc;
  bool ecc_deferred = false;
  std::vector<EccRunItem> ecc_run_items;
  uint32_t ecc_slots() const;
  int slot_widths[kEccMaxSlots] = {0, 0, 0, 0};
  // ECC-view test write and test read event, as a run issues them
  Bits ecc_test_write(int slot);
  void ecc_test_event(const EccEvent& event);

  Packet execute(const Packet& request);
  bool has_rdw() const;
  // Operations of the configured algorithm on a slot, pauses excluded
  uint64_t operations(int slot) const;
  // STOP by the rule at the end of a run. last_issued holds the slots whose last operation had issued
  // by the clock the node decoded the STOP, which only the design's timing decides
  Packet stop(const Packet& request, uint32_t last_issued);

 private:
  Packet answer(const Packet& request, uint32_t status, std::vector<uint32_t> payload) const;
  Packet answer_flags(const Packet& request, uint32_t status, uint32_t acted, uint32_t refused) const;
  Packet config_alg(const Packet& request);
  Packet start(const Packet& request);
  Packet set_breakpoint(const Packet& request);
  Packet read_fail(const Packet& request);
  Packet ecc_command(const Packet& request);
};

// INGRESS
struct PortCounters {
  uint32_t accepted = 0;
  uint32_t hunt_discards = 0;
  uint32_t crc_errors = 0;
  uint32_t header_errors = 0;
  uint32_t seq_errors = 0;
  uint32_t duplicates = 0;
  uint32_t addr_errors = 0;
  uint32_t timeouts = 0;
  uint32_t reset_drops = 0;
};

struct IdleSetting {
  uint32_t limit = TMB_IDLE_LIMIT_RESET;
  bool command_enable = false;
  bool scan_enable = true;
};

// What a framer makes of the words it receives
struct IngressEvent {
  enum Kind { kAccepted, kError } kind;
  Packet packet;  // accepted request, or the framer's error response
};

class FramerModel {
 public:
  FramerModel(const BuildConfig& build, int port) : build_(build), port_(port) {}

  // One word, with the clocks since the previous word of this port
  std::vector<IngressEvent> word(uint32_t data, uint64_t gap);
  // The idle limit checked while no word arrives
  std::vector<IngressEvent> idle(uint64_t gap);
  void reset(bool counted);
  // Between a sync word and the end of its packet
  bool in_packet() const { return state_ != kHunt; }

  PortCounters counters;
  IdleSetting idle_setting;
  uint32_t expected_seq = 0;
  bool previous_valid = false;

 private:
  enum State { kHunt, kRoute, kCommand, kPayload, kCrc };
  void process(uint32_t data, std::vector<IngressEvent>& events);
  void finish(uint32_t crc_word, std::vector<IngressEvent>& events);
  uint32_t address_check(const Packet& packet) const;
  void error(uint32_t status, std::vector<IngressEvent>& events);
  bool idle_enabled() const;

  const BuildConfig& build_;
  int port_;
  State state_ = kHunt;
  Packet current_;
  bool have_command_ = false;
  uint32_t header_time_status_ = TMB_ST_OK;
  bool scan_ = false;
};

// POWER
enum class BudgetVerdict { kAccept, kRefuse, kEither };

// What a SET_BUDGET sees of each array when the model executes it. Only granted arrays hold weight, and
// the weight in use never exceeds the budget, so the weight in use lies between the arrays that surely
// still hold their grant and the heaviest set of possible holders that fits the budget.
struct BudgetArray {
  int weight = 0;
  bool started = false;      // started and not seen done
  bool may_be_done = false;  // the run may have ended in the design
  bool granted = false;      // a grant was seen for this run
};

struct BudgetCheck {
  uint32_t value = 0;
  uint32_t budget = 0;
  std::vector<BudgetArray> arrays;
  // running marks arrays that the caller knows to be still running at the check (by elapsed time)
  BudgetVerdict verdict(const std::vector<bool>& running = {}) const;
  uint64_t least_in_use(const std::vector<bool>& running = {}) const;
  uint64_t most_in_use(const std::vector<bool>& running = {}) const;
};

// WHOLE BLOCK
class Model {
 public:
  Model(const BuildConfig& build, MemoryFactory factory);
  explicit Model(const BuildConfig& build, uint32_t memory_seed = 1);

  const BuildConfig& build;
  std::vector<std::unique_ptr<NodeModel>> nodes;
  FramerModel framers[2];
  uint32_t budget;
  std::vector<int> ranks;
  uint32_t stale_drops[2] = {0, 0};
  uint64_t fuse[64] = {};  // 39-bit words: check bits 38:32, data 31:0
  std::vector<RepairRegister> root_copy;
  // A boot or FUSE_BOOT that fails leaves the root copy undefined until a chain capture (CHAIN_CAPTURE,
  // FUSE_PROGRAM or FUSE_VERIFY) or a boot that passes fills it again
  bool root_copy_defined = true;
  bool boot_error = false;
  // Every checked pass of the repair chain comes back damaged, as a test can make it, so each
  // chain load fails its CRC check twice
  bool chain_return_broken = false;

  // Words arriving on a port (0 parallel, 1 TAP), with the gap in clocks before each; returns the
  // responses predicted for packets that complete with these words, in order
  std::vector<Packet> receive(int port, const std::vector<uint32_t>& words, uint64_t gap = 1);
  std::vector<Packet> receive_packet(int port, const Packet& packet) { return receive(port, packet.frame()); }
  std::vector<Packet> idle(int port, uint64_t gap);
  // TAP reset. The answers the model holds as queued at the egress are dropped and counted once each,
  // and so are answers_dropped more that the caller tracks itself. Accepted packets still in the framer
  // are dropped and stay counted in accepted. The epoch advances, and the port waits when an answer on
  // its way carries the new epoch.
  void tap_reset(uint32_t answers_dropped = 0);

  // TAP EPOCHS
  // A TAP packet takes the port's epoch as it leaves its framer. Its answer reaches the egress later
  // and is queued there only when it carries the current epoch and the port does not wait. Otherwise it
  // is dropped and counted once in stale_drops. The caller says when a packet is accepted, when an
  // answer reaches the egress and when the host has fetched it whole, because only timing decides that.
  uint32_t tap_epoch = 0;
  bool tap_waiting = false;
  std::deque<Packet> tap_framer;            // accepted TAP packets that have not left the framer
  std::map<uint64_t, uint32_t> tap_on_way;  // answers on their way to the egress, with their epoch
  std::set<uint64_t> tap_queued;            // answers queued at the egress and not fetched whole
  void tap_accept(const Packet& packet);
  // The packets that leave the framer now, in order, each with its answer's id. None while the port
  // waits. With fence_holds the root fence keeps the first ring command and everything behind it.
  std::vector<std::pair<Packet, uint64_t>> tap_leave(bool fence_holds = false);
  // An answer reaches the egress; true when it is queued for the host, false when dropped and counted.
  // The wait ends when no answer on its way carries the current epoch.
  bool tap_arrive(uint64_t answer);
  void tap_fetched(uint64_t answer) { tap_queued.erase(answer); }
  // An answer that the caller has counted or dropped from its own books
  void tap_forget(uint64_t answer);
  bool tap_carried(uint32_t epoch) const;
  // Executes a request that passed the ingress
  Packet execute(const Packet& request);
  // Shifts a scan data packet whose verdict was pass into the chains of its nodes
  void scan_data(const Packet& packet);
  ChainCapture chain_capture;
  // Lets every started array run to its end or its next address breakpoint
  void settle();

  // A SET_BUDGET whose outcome the rules leave to timing is answered as refused and kept here, and the
  // caller applies the design's answer with settle_budget
  std::optional<BudgetCheck> budget_undecided;
  BudgetCheck budget_check(uint32_t value) const;
  void settle_budget(bool accepted, uint32_t value);

  int weight(int array) const { return build.desc(array).weight(); }
  int rank_reset(int array) const;
  // Boot after a core reset: reads the fuses into the root copy and the repair registers; returns
  // word 0 of a FUSE_BOOT response
  uint32_t boot();

 private:
  Packet root(const Packet& request);
  bool any_started() const;
  uint32_t chain_crc(const std::vector<RepairRegister>& copy) const;
  std::vector<uint32_t> signature(const std::vector<RepairRegister>& copy) const;
  void make_nodes(const MemoryFactory& factory);
  void count_stale(uint32_t count);
  uint64_t tap_next_answer_ = 1;
};

// POWER BOUND
struct ArrayRun {
  int weight;
  uint64_t cycles;
};
// Largest of the three terms of the specification's lower bound
uint64_t lower_bound(const std::vector<ArrayRun>& runs, uint32_t budget);
// Ranks from a longest-processing-time packing under the budget, lower served first
std::vector<int> pack_ranks(const std::vector<ArrayRun>& runs, uint32_t budget);
// Makespan of the two-clock grant scheduler with the given ranks (no overheads)
uint64_t schedule_makespan(const std::vector<ArrayRun>& runs, uint32_t budget, const std::vector<int>& ranks);

// SECDED (39,32) of the fuse words
uint64_t secded_encode(uint32_t data);
// Decodes a fuse word: 0 clean, 1 corrected, 2 uncorrectable
int secded_decode(uint64_t word, uint32_t* data);

// MARCH HELPERS
uint32_t march_c_minus_element(int index);
std::vector<uint32_t> march_c_minus();
uint64_t algorithm_cycles(const std::vector<uint32_t>& elements, int depth);

}  // namespace tmb
