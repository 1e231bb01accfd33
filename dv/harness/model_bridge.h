#ifndef TMB_MODEL_BRIDGE_H
#define TMB_MODEL_BRIDGE_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "tmb_ecc_tracker.h"
#include "harness.h"
#include "tap_driver.h"
#include "tmb_model.h"

namespace tmb {

constexpr int kParallel = 0;
constexpr int kTapPort = 1;

// PACKET CONVERSION AT THE HARNESS BOUNDARY
Packet from_wire(const wire::Packet& packet, int port);

// MEMORY OF THE REFERENCE MODEL
// A copy of the harness's SRAM model of one RAM. Model time counts operations from the copy, so the
// harness cycle of an operation is the copy's cycle plus the operations before it. Stalls, stops and
// power waits are not seen, which is why retention tests keep far from their thresholds.
class SramMemory : public ArrayMemory {
 public:
  SramMemory(int depth, int width);
  void load(const SramModel& source, int64_t offset);
  Bits read(int row, uint64_t time) override;
  void write(int row, const Bits& data, uint64_t time) override;
  Bits read_during_write(int row, const Bits& data, uint64_t time) override;
  SramModel& sram() { return *sram_; }

 private:
  uint64_t cycle(uint64_t time) const;

  std::unique_ptr<SramModel> sram_;
  int64_t offset_ = 0;
};

Bits to_bits(const RowBits& row);
RowBits to_row(const Bits& bits);

// What the testbench learned about one array from the design, beyond the model's own state
struct ArrayWatch {
  bool exact_stop_seen = false;  // the design stopped where the model's address breakpoint did
  uint32_t exact_cause = 0;      // the cause it reported at the latest such stop
  bool stop_command = false;     // a STOP was accepted since the last START or RESUME
  bool stop_counted = false;     // the current stop decided by timing was counted
  bool latest_timing = false;    // the latest stop of the run was decided by timing
  int timing_stops = 0;          // stops decided by timing in this run
  int exact_stops = 0;           // address breakpoint stops in this run
  uint32_t last_cause = 0;       // of the latest timing stop
  uint32_t last_point[3] = {0, 0, 0};  // element, operation, row of that stop
  bool done_seen = false;
  uint64_t done_cycle = 0;       // cycle of the READ_STATUS that first showed DONE
  uint32_t run_cycles = 0;       // run cycles reported with DONE
  uint64_t start_queued = 0;     // cycle the START was queued
  uint64_t earliest_done = 0;    // no DONE before this cycle, from the run's length (zero after a RESUME)
  std::map<size_t, bool> returned;  // FIFO stream positions returned by READ_FAIL
  std::vector<uint32_t> elements;    // algorithm of the run, which the node may replace once it is done
  int stride_log2 = 0;
};

// A packet sent by the bridge and not yet answered
struct Outstanding {
  int port = 0;
  bool framer_error = false;  // the framer answers it with an error
  Packet request;             // accepted request, or the error response for framer errors
  bool executed = false;
  Packet prediction;
  std::set<int> nodes;        // nodes it acts on (every node for a root command)
  uint64_t queued = 0;
  std::map<int, std::pair<SramModel, SramModel>> snapshots;  // START: array contents when queued
  std::vector<bool> stopped_before;  // STOP, READ_STATUS: the model's timing stops before it
  size_t fifo_base = 0;              // READ_FAIL: stream position of its first record
  uint64_t counter_low[2] = {0, 0};  // READ_COUNTERS: history keys of each port when it was accepted
  std::vector<std::vector<uint32_t>> scan_reports;  // SCAN_READ: the reports it may return
  std::vector<bool> started_before;  // READ_POWER: arrays started and not seen done when it was executed
  std::optional<BudgetCheck> budget_check;  // SET_BUDGET whose outcome the model left to timing
  std::vector<uint64_t> earliest_done;      // and the earliest DONE of each array when it was executed
  std::map<int, uint64_t> tracked;          // ECC tracker command of each node it reaches
  uint64_t repair_window = 0;               // repair windows it opened
  bool root_copy_undefined = false;         // CHAIN_LOAD of a root copy that a failed boot left undefined
  uint64_t answer = 0;                      // TAP: the model's id of its answer once it left the framer
  uint64_t stale_assumed = 0;               // READ_COUNTERS: TAP answers counted on assumption then
  std::function<bool()> on_way;             // TAP: its answer is surely still on its way while this holds
};

// A port's nine counters in the model after a word, keyed by the parallel port's word count or by the
// cycle of a TAP word
struct CounterState {
  uint64_t key = 0;
  std::array<uint32_t, 9> words{};
};

struct Received {
  Packet packet;
  uint64_t cycle = 0;
};

// A window in which a repair register may be written, from the request's entry to its answer
struct RepairWindow {
  uint64_t low = 0;
  uint64_t high = kOpenEnd;
  RepairRegister before;
  RepairRegister after;
  uint64_t command = 0;  // request id, to close the window at the answer
};

// A functional read taken by the RAM, waiting for its data at the port
struct FunctionalRead {
  uint64_t presented = 0;  // cycle of the edge that took it
  uint64_t due = 0;        // cycle after whose edge the data is at the port
  uint32_t row = 0;
  bool spare_hit = false;
  Bits physical;  // what the RAM returned to the read
  bool have_physical = false;
  FunctionalResult result;    // under the register in force
  FunctionalResult previous;  // under the register before an open repair window
  bool have_previous = false;
  bool previous_spare = false;
  bool uncertain = false;     // a repair window overlaps it
  bool near_reset = false;    // near a core reset or boot: data not checked
  bool near_active = false;   // data zeroed by test_active: its event is left open
  bool active_at_due = false;
  FunctionalResult seen;      // what the port showed when the data was due
  bool have_cells = false;    // without a RAM map: the main row and both spare rows when it was taken
  Bits cells[3];
};

struct FunctionalStats {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t reads_checked = 0;   // data and flags compared at the port
  uint64_t writes_checked = 0;  // stored word compared in the RAM model
  uint64_t events = 0;          // syndrome events given to the ECC tracker
  uint64_t ignored = 0;         // requests while test_active was high
};

// Connects the reference model to the harness. Every word sent through the bridge also goes to the
// model's framer, and a request executes in the model as soon as the framer accepts it, in the order
// the words were sent. Every response that the design returns is matched with its request and
// compared with the prediction, and the arrays of the model use copies of the harness's SRAM models.
class ModelBridge {
 public:
  explicit ModelBridge(Harness& harness);
  ModelBridge(const ModelBridge&) = delete;
  ModelBridge& operator=(const ModelBridge&) = delete;

  Harness& harness;
  Model& model() { return *model_; }
  const BuildConfig& build() const { return build_; }
  TapDriver& tap() { return harness.tap(); }
  ArrayModel& array(int index) { return *model_->nodes[index / 4]->arrays[index % 4]; }
  ArrayWatch& watch(int index) { return watches_.at(index); }

  // RESETS
  void power_up(bool wait_for_boot = true);
  void core_reset_assert();    // rst_n low; expectations and the model are dropped
  void core_reset_release();   // rst_n high; a fresh model, both ports restart at sequence 0
  // at_release runs as soon as the reset ends, for an access in its first cycle. With answers_queued
  // the model counts every outstanding TAP answer now, as if it had reached the egress, and then does
  // not wait for it. A test may pass it early only when nothing reads the counters or sends a TAP
  // packet before the answers arrive. Otherwise the answers stay owed until the test says they have
  // arrived (tap_answers_at_egress) or an answer of a packet held by the wait shows it.
  void tap_reset_pin(uint64_t low_ps = 40000, const std::function<void()>& at_release = nullptr,
                     bool answers_queued = false);
  void tap_reset_tms(const std::function<void()>& at_release = nullptr, bool answers_queued = false);
  // A TAP reset that the test drove on the pins itself and that has ended, taken by the model now
  void tap_reset_driven(bool answers_queued = false);

  // TAP EPOCHS
  // A TAP packet leaves its framer in the model as soon as it is accepted, unless the port waits after
  // a reset that brought back an epoch still carried, or unless root_busy says that a root command
  // surely holds the fence, which keeps a TAP ring command and the packets behind it in the framer.
  // A reset drops the packets still held. Answers of earlier sessions are dropped at the egress and
  // counted when they arrive, which the test tells the bridge, or which an answer of a held packet
  // shows (the wait is then over).
  std::function<bool()> root_busy;
  // The answer to a TAP request is surely still on its way while still holds. The bridge then knows
  // that the port waits when a reset brings its epoch back, and fails the test when a packet held by
  // that wait is answered while still holds.
  void tap_on_way(const Packet& request, std::function<bool()> still);
  // Every TAP answer that left its framer has reached the egress, for example because a parallel root
  // command sent after the packets left has been answered
  void tap_answers_at_egress();
  bool tap_waiting() const { return model_->tap_waiting; }
  // The model's wait, or its absence, is certain now: an answer it waits for is surely on its way
  bool tap_wait_known() const { return !model_->tap_waiting || tap_wait_sure(); }
  // Whether the model will know if the port waits after the next reset
  bool tap_next_wait_known() const;
  // Packets the model holds in the TAP framer are surely still held there
  bool tap_hold_sure() const;
  // Answers of earlier TAP sessions not yet counted, and dropped packets that may have left their framer
  uint64_t tap_stale_open() const { return owed_.size() + maybe_left_ + stale_allowance_[kTapPort]; }
  // Answers of earlier sessions counted before anything showed that they had arrived
  uint64_t tap_stale_assumed() const { return assumed_; }
  // How often the model's wait was exercised: resets after which it waited for an answer surely on
  // its way, packets held by such a wait that a reset dropped, and held packets answered while an
  // answer they waited for had its on-way condition checked
  uint64_t tap_sure_waits() const { return sure_waits_; }
  uint64_t tap_held_dropped() const { return held_dropped_; }
  uint64_t tap_held_answered() const { return held_answered_; }
  bool wait_boot(uint64_t max_cycles = 200000);

  // SENDING
  uint8_t next_seq(int port) { return seq_[port]++; }
  uint8_t peek_seq(int port) const { return seq_[port]; }
  void set_next_seq(int port, uint8_t seq) { seq_[port] = seq; }
  // The sequence number the model's framer expects next, which garbage cannot move
  uint8_t framer_seq(int port) const { return static_cast<uint8_t>(model_->framers[port].expected_seq); }
  void follow_framer(int port) { seq_[port] = framer_seq(port); }
  Packet request(uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {}, int port = kParallel);
  void send(const Packet& packet, int port = kParallel);
  // On the TAP, before_last_update runs in Pause-DR of the scan that carries the last word, before
  // its Update-DR writes the word
  void send_words(const std::vector<uint32_t>& words, int port = kParallel,
                  const std::function<void()>& before_last_update = nullptr);
  // A TAP word that the test wrote with a PACKET scan of its own, in the given cycle, given to the
  // model's framer now
  void tap_word_written(uint32_t word, uint64_t cycle);
  // The idle limit, checked by the model for a pause of the given length on a port
  void idle(int port, uint64_t cycles);
  // Copies the harness's chain contents into the model, while nothing shifts or waits to
  void sync_chains();
  uint64_t scan_packets() const { return scan_packets_; }  // scan data packets that passed
  // Shifts a node's report already holds in the design, counted as the model counts them. When set,
  // a SCAN_READ may return any report the model held from that count to the request's own entry;
  // otherwise it must return the model's report at its entry.
  std::function<uint64_t(int node)> scan_shifts_done;

  // RECEIVING
  // The checked response to (opcode, seq) on a port; fails the test when it does not come
  Packet wait(int port, uint32_t opcode, uint8_t seq, uint64_t max_cycles = 60000);
  Packet wait(const Packet& request, uint64_t max_cycles = 60000) {
    return wait(request.port, request.opcode(), static_cast<uint8_t>(request.seq()), max_cycles);
  }
  Packet command(uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {}, int port = kParallel,
                 uint64_t max_cycles = 60000);
  // As wait, but a missing response is recorded as an error and forgotten, and the test goes on
  std::optional<Packet> expect(const Packet& request, uint64_t max_cycles = 60000);
  // Waits until every response of the port has come; TAP responses are fetched with idle scans
  bool settle(int port, uint64_t max_cycles = 200000);
  bool settle_all(uint64_t max_cycles = 200000);
  size_t outstanding(int port) const { return outstanding_[port].size(); }
  // Every matched response of a port as (opcode, seq), in the order it arrived
  const std::vector<std::pair<uint32_t, uint8_t>>& arrivals(int port) const { return arrivals_[port]; }
  // Responses the design drops by rule (a port reset advances its epoch); counted ones are in the model
  void forget_outstanding(int port, bool counted = false);
  // Words of the model's answers to every request accepted on a port so far, framer errors included
  uint64_t predicted_words(int port) const { return predicted_words_[port]; }
  // Processes responses that arrived; also called after every rising edge
  void poll();
  // Cycle at which the last word of the latest packet sent on the parallel port entered it
  uint64_t last_word_cycle() const { return last_word_cycle_; }
  void finish();

  // ARRAYS
  bool settled(int index);  // the model's state of the array holds exactly in the design
  // Fail records of the array in the model's order; positions the design returned so far
  const std::vector<Record>& model_stream(int index);
  bool stream_complete(int index, std::string& reason);

  // FUNCTIONAL TRAFFIC
  // Drives the functional ports of an array for the next clock. The values stay until changed, as the
  // pins do, so a read held high reads in every clock. data holds D bits on an ECC array and W bits on
  // the others. Any of these turns the functional checks on.
  void drive(int index, bool read, uint32_t read_row, bool write, uint32_t write_row, const Bits& data = Bits{});
  void drive_read(int index, uint32_t row) { drive(index, true, row, false, 0); }
  void drive_write(int index, uint32_t row, const Bits& data) { drive(index, false, 0, true, row, data); }
  void drive_idle(int index) { drive(index, false, 0, false, 0); }
  void drive_idle_all();
  // The bridge samples every array's functional pins before each rising edge, and from the first
  // functional request, however driven, checks the RAM accesses, the read data and flags, and the
  // ECC events
  bool functional_checks = false;
  const FunctionalStats& functional_stats() const { return functional_stats_; }
  // Cycle, after its edge, at which the data of a read taken at the edge of cycle c is at the port:
  // c + L - 1, or c + L on an ECC array
  uint64_t read_due(int index, uint64_t taken) const;
  // The data and flags the port must show now, when they are defined
  std::optional<FunctionalResult> expected_read(int index) const;

  // ECC STATE
  EccTracker& ecc(int node) { return *trackers_.at(node); }
  // Settled, with no read across a repair change still waiting to be placed
  bool ecc_settled(int node) const { return trackers_.at(node)->settled() && !window_reads_open(node); }
  // The node's ECC state once settled; otherwise one of the states that timing still allows
  const EccNodeState& ecc_state(int node) const { return trackers_.at(node)->state(); }
  // STATUS bits 7:6 (ECC alarm, uncorrectable count) that a TAP capture must show when every node's
  // ECC state has held since the cycle given, which lies before the twelfth TCK edge ahead of the capture
  std::optional<uint32_t> tap_status_ecc_bits(uint64_t since) const;
  bool check_irq_ecc = true;  // irq_ecc in every clock in which the model decides it

  // COMPARISON LOG
  uint64_t compared() const { return compared_; }
  uint64_t refused_words() const { return refused_; }  // TAP words repeated because in_ready was 0
  uint64_t budget_timing_answers() const { return budget_timing_; }  // SET_BUDGET answers timing decided
  bool verbose = false;
  // The test predicts every STOP answer at the end of a run through the model's nodes, so a refusal
  // that the model did not predict is an error
  bool stop_predicted = false;

 private:
  void make_model();
  void tap_flush(bool fence_free = false);
  void take_tap_reset(bool answers_queued);
  void drop_outstanding(const Outstanding& item);
  void end_tap_wait(const std::string& answered);
  bool tap_wait_sure() const;
  std::vector<IngressEvent> feed(int port, uint32_t word, uint64_t gap);
  void accept_events(int port, std::vector<IngressEvent>& events);
  void take_response(int port, const Packet& response, uint64_t cycle);
  void execute(Outstanding& item);
  void compare(const Outstanding& item, const Packet& seen);
  void compare_status(const Outstanding& item, const Packet& seen);
  void compare_slot_status(int node, int slot, const uint32_t* model_words, const uint32_t* seen_words,
                           bool stopped_at_request, const std::string& where);
  void compare_read_fail(const Outstanding& item, const Packet& seen);
  void compare_power(const Outstanding& item, const Packet& seen);
  void compare_budget(const Outstanding& item, const Packet& seen);
  void note_grant(int index, const uint32_t* seen_words);
  void compare_counters(const Outstanding& item, const Packet& seen);
  void compare_root_status(const Outstanding& item, const Packet& seen);
  void compare_stop(Outstanding& item, const Packet& seen);
  void undo_stop(const Outstanding& stop, int index);
  void compare_read_ra(const Outstanding& item, const Packet& seen);
  void compare_scan_read(const Outstanding& item, const Packet& seen);
  bool check_header(const Packet& expected, const Packet& seen, bool length_too);
  void check_failing_prefix(int index, const uint32_t* seen_words, const std::string& where);
  void note_counters(int port, uint64_t key);
  bool same(const Packet& expected, const Packet& seen, const std::string& what);
  void check_stop_point(int index, const uint32_t* seen_words, const std::string& where);
  std::set<int> nodes_of(const Packet& request) const;
  bool any_in_flight() const;
  std::string describe_power();
  uint64_t op_position(int index, int element, int op, int row) const;
  const std::vector<uint32_t>& run_elements(int index) const;
  void before_edge();
  void after_edge();
  struct PendingWrite {
    uint64_t cycle = 0;
    uint32_t row = 0;
    Bits data;
  };
  struct LoggedAccess {
    SramAccess access;
    bool held = false;           // a test held the array in that clock
    bool read_claimed = false;   // a functional request accounts for its read
    bool write_claimed = false;  // and for its write
  };
  const SramAccess* find_access(int index, bool spare, bool write, int address, uint64_t from, uint64_t to);
  void check_write(int index, const PendingWrite& write);
  // Without a RAM map the model's own memories stand in for the RAMs
  bool unmapped(int index) const { return array_rams_[index][0] == nullptr; }
  void store_unmapped(int index, uint64_t cycle, uint32_t row, const Bits& data);
  void take_read(int index, uint64_t cycle, uint32_t row);
  void finish_read(int index, FunctionalRead& read);
  void place_ecc_run(int node, uint64_t queued);
  void prepare_ecc_run(const Packet& request);
  void place_staged(int index, uint64_t cycle);
  void open_repair_windows(Outstanding& item, const std::vector<RepairRegister>& before);
  void close_repair_windows(const Outstanding& item);
  void track_command(Outstanding& item);
  void answer_tracked(const Outstanding& item, const std::optional<Packet>& seen);
  void collect_tracker_messages();
  void check_irq();
  RepairRegister repair_at(int index) const;
  bool repair_open(int index, uint64_t from, uint64_t to) const;

  BuildConfig build_;
  std::unique_ptr<Model> model_;
  std::vector<ArrayWatch> watches_;
  std::vector<SramMemory*> main_memory_;
  std::vector<SramMemory*> spare_memory_;
  std::deque<Outstanding> outstanding_[2];
  std::vector<CounterState> counter_history_[2];
  uint64_t feed_key_[2] = {0, 0};
  std::map<std::pair<uint32_t, uint8_t>, std::deque<Received>> received_[2];
  std::vector<std::pair<uint32_t, uint8_t>> arrivals_[2];
  uint8_t seq_[2] = {0, 0};
  uint64_t last_word_[2] = {0, 0};   // cycle of the previous word, for the idle gap
  uint64_t stale_allowance_[2] = {0, 0};
  struct Owed {
    Packet request;
    std::function<bool()> on_way;
  };
  std::map<uint64_t, Owed> owed_;  // TAP answers of earlier sessions, by the model's id
  uint64_t maybe_left_ = 0;
  uint64_t assumed_ = 0;
  uint64_t sure_waits_ = 0;
  uint64_t held_dropped_ = 0;
  uint64_t held_answered_ = 0;
  uint64_t predicted_words_[2] = {0, 0};
  uint64_t last_word_cycle_ = 0;
  uint64_t last_word_target_ = 0;
  bool polling_ = false;
  uint64_t compared_ = 0;
  uint64_t scan_packets_ = 0;
  uint64_t refused_ = 0;
  int budget_open_ = 0;  // SET_BUDGET requests whose outcome is left to timing and not yet answered
  uint64_t budget_timing_ = 0;

  // Functional traffic and ECC
  struct Sampled {
    bool read = false;
    uint32_t read_row = 0;
    bool write = false;
    uint32_t write_row = 0;
    Bits data;
    bool active = false;  // test_active as the design saw it at the edge
  };
  std::vector<Sampled> sampled_;
  std::vector<std::deque<FunctionalRead>> reads_;
  std::vector<std::deque<PendingWrite>> writes_;
  std::vector<std::array<std::deque<LoggedAccess>, 2>> ram_log_;  // main and spare-row RAM
  std::vector<std::optional<FunctionalResult>> shown_;  // what the port must hold, when defined
  std::vector<std::vector<RepairWindow>> repair_windows_;
  std::vector<SramInstance*> ram_instances_;
  std::vector<std::array<SramInstance*, 2>> array_rams_;  // main and spare-row RAM of each array
  uint64_t next_window_ = 1;
  struct Staged {
    bool window = false;  // a read across a repair change, placed once the change is known
    FunctionalRead read;
    EccItem item;
  };
  std::vector<std::deque<Staged>> staged_;
  bool window_reads_open(int node) const;
  bool reset_event_free(const FunctionalRead& read) const;
  std::vector<RepairRegister> repair_before_reset_;
  std::vector<std::unique_ptr<EccTracker>> trackers_;
  FunctionalStats functional_stats_;
  uint64_t reset_low_cycle_ = 0;   // latest cycle rst_n was low
  uint64_t reset_start_cycle_ = 0;  // first cycle rst_n was low in the latest core reset
  bool reset_seen_ = false;
  uint64_t boot_done_cycle_ = 0;   // first cycle boot_done was seen high after it
  std::vector<bool> irq_history_;
};

// FORMAT HELPERS
std::string hex_word(uint64_t value);
std::string describe_words(const std::vector<uint32_t>& words, size_t limit = 24);

}  // namespace tmb

#endif
