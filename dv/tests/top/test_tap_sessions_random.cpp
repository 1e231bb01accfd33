#include <algorithm>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "tap_driver.h"
#include "top_session.h"

using namespace tmb;

namespace {

constexpr uint64_t kLeaveFramer = 300;   // clocks for a TAP packet to leave its framer when nothing holds it
constexpr uint64_t kRootToEgress = 200;  // after a parallel root answer, for the answers injected ahead of it
constexpr int kRepairBits = 44;          // repair register bits per array on the chain
constexpr int kProgramClocks = 1200;     // fuse_clk periods with fuse_busy high per programmed word, at least
constexpr uint64_t kReadClocks = 4 * 47; // a fuse read transaction, 47 fuse_clk periods

const char* port_name(int port) { return port == kParallel ? "parallel" : "TAP"; }

// FUSE TRANSACTIONS SEEN AT THE PINS
// A transaction is a period of fuse_select high, and a program is one in which fuse_busy was high
class FuseWatch {
 public:
  explicit FuseWatch(Harness& harness_in) : harness(harness_in) {
    harness.every_cycle([this] { sample(); });
  }

  Harness& harness;
  uint64_t started = 0;
  uint64_t programs = 0;
  uint64_t reads = 0;
  uint64_t read_end = 0;  // cycle the latest read ended

 private:
  void sample() {
    const bool select = harness.fuse_select();
    if (select && !select_) {
      started++;
      busy_seen_ = false;
    }
    if (select && harness.fuse_busy()) busy_seen_ = true;
    if (!select && select_) {
      if (busy_seen_) {
        programs++;
      } else {
        reads++;
        read_end = harness.cycle();
      }
    }
    select_ = select;
  }

  bool select_ = false;
  bool busy_seen_ = false;
};

// A FUSE_PROGRAM or FUSE_BOOT that holds the root for thousands of clocks
struct Holder {
  Packet request;
  bool program = true;
  uint64_t words = 0;  // signature words programmed into each copy, or read at boot
  uint64_t busy = 0;   // fuse_clk periods of each program
  uint64_t started_base = 0;
  uint64_t programs_base = 0;
  uint64_t reads_base = 0;
};

enum class Scenario { kFree, kTapHolder, kParallelHolder };
enum class HeldKind { kDraw, kProgram, kBoot };

const char* scenario_name(Scenario scenario) {
  switch (scenario) {
    case Scenario::kFree: return "no root command held";
    case Scenario::kTapHolder: return "TAP root command held";
    default: return "parallel root command held";
  }
}

// RANDOM TAP SESSIONS
// Each port owns half of the nodes (the parallel port the even ones) and sends commands that read or
// change node state only there, so the order between the ports never changes an answer. Root commands
// that change root state go out only while the other port is quiet. A held root command (a FUSE_PROGRAM
// with the slow fuse macro, or a FUSE_BOOT) is sent with every array idle or done, and while it holds the
// root either the TAP sends at most one root command, which waits at the injection, and the parallel port
// sends nothing, or the parallel port sends ring commands, which wait inside the injection, and the TAP
// sends only ring commands. That keeps every TAP packet's leaving of its framer known to the bridge.
class Sessions {
 public:
  Sessions(Session& session_in, bool long_form_in)
      : session(session_in), harness(session_in.harness), bridge(session_in.bridge), tap(session_in.harness.tap()),
        watch(session_in.harness), long_form(long_form_in) {
    bridge.root_busy = [this] { return fence_held(); };
  }

  Session& session;
  Harness& harness;
  ModelBridge& bridge;
  TapDriver& tap;
  FuseWatch watch;
  bool long_form;
  std::map<std::string, int> counts;
  int resets = 0;

  int nodes() const { return session.nodes(); }
  int owner(int node) const { return node % 2; }
  std::vector<int> own_nodes(int port) const {
    std::vector<int> list;
    for (int node = 0; node < nodes(); node++) {
      if (owner(node) == port) list.push_back(node);
    }
    return list;
  }
  uint32_t own_mask(int port) const {
    uint32_t mask = 0;
    for (int node : own_nodes(port)) mask |= 1u << node;
    return mask;
  }
  int random_own(int port) {
    const std::vector<int> own = own_nodes(port);
    return own[harness.random_range(0, own.size() - 1)];
  }
  bool busy(int array) { return bridge.array(array).in_flight; }
  bool node_busy(int node) {
    for (int slot = 0; slot < 4; slot++) {
      if (busy(node * 4 + slot)) return true;
    }
    return false;
  }
  bool any_busy() {
    for (int node = 0; node < nodes(); node++) {
      if (node_busy(node)) return true;
    }
    return false;
  }

  // HOLDER
  bool holder_in_flight() const {
    if (!holder) return false;
    if (holder->program) return watch.programs - holder->programs_base < 2 * holder->words;
    // Boot reads its words and then loads the chain, which shifts it twice before any answer
    if (watch.reads - holder->reads_base < holder->words) return true;
    return harness.cycle() < watch.read_end + 2 * kRepairBits * static_cast<uint64_t>(session.arrays());
  }
  bool holder_started() const { return holder && watch.started > holder->started_base; }
  // The root surely holds the fence, so a TAP ring command stays in its framer
  bool fence_held() const { return holder_started() && holder_in_flight(); }
  // Clocks the held command surely still runs: the whole programs not yet begun, or the reads left
  // and the chain passes of a boot
  uint64_t holder_left() const {
    if (!holder_in_flight()) return 0;
    const uint64_t chain = 2 * kRepairBits * static_cast<uint64_t>(session.arrays());
    if (holder->program) {
      const uint64_t done = watch.programs - holder->programs_base;
      return (2 * holder->words - done - 1) * holder->busy * 4;
    }
    const uint64_t reads = watch.reads - holder->reads_base;
    if (reads < holder->words) return chain + (holder->words - reads - 1) * kReadClocks;
    return watch.read_end + chain - harness.cycle();
  }
  // The hold lasts beyond a packet sent now and the next reset
  bool holder_lasts() const { return holder_left() > 10 * scan_clocks; }

  // Signature words of the repair registers as the model holds them
  uint64_t signature_words() {
    uint64_t words = 1;
    for (int array = 0; array < session.arrays(); array++) {
      const RepairRegister& repair = bridge.array(array).repair;
      if (repair.row_valid[0] || repair.row_valid[1] || repair.col_valid[0] || repair.col_valid[1]) words += 2;
    }
    return words;
  }

  // SENDING
  Packet send(int port, uint32_t route, uint32_t opcode, std::vector<uint32_t> payload = {}) {
    bridge.follow_framer(port);
    const Packet packet = bridge.request(route, opcode, std::move(payload), port);
    bridge.send(packet, port);
    counts[std::string(port_name(port)) + " " + opcode_name(opcode)]++;
    if (opcode == TMB_OP_READ_STATUS || opcode == TMB_OP_READ_FAIL || opcode == TMB_OP_READ_RA) {
      reading.insert(static_cast<int>(packet.dest()));
    }
    return packet;
  }

  std::vector<uint32_t> random_words(size_t count) {
    std::vector<uint32_t> words;
    while (words.size() < count) {
      const uint32_t word = static_cast<uint32_t>(harness.random()());
      if (word != TMB_SYNC_WORD) words.push_back(word);
    }
    return words;
  }

  std::vector<uint32_t> short_algorithm() {
    const uint32_t value = harness.chance(0.5) ? 1u : 0u;
    std::vector<uint32_t> elements{march_element(TMB_ORDER_UP, {value ? kW1 : kW0})};
    elements.push_back(march_element(static_cast<uint32_t>(harness.random_range(0, 2)), {value ? kR1 : kR0}));
    return elements;
  }

  // Slots of one own node, or of several with multicast, that all meet a condition
  template <typename Condition>
  std::optional<std::pair<uint32_t, uint32_t>> pick(int port, bool multicast, Condition condition) {
    for (int attempt = 0; attempt < 6; attempt++) {
      uint32_t mask = 1u << random_own(port);
      if (multicast) mask |= static_cast<uint32_t>(harness.random()()) & own_mask(port);
      const uint32_t slots = static_cast<uint32_t>(harness.random_range(1, 15));
      bool good = true;
      for (int node = 0; node < nodes(); node++) {
        if (!(mask & (1u << node))) continue;
        good = good && !reading.count(node) && configured.count(node);
        for (int slot = 0; slot < 4; slot++) {
          if (slots & (1u << slot)) good = good && condition(node * 4 + slot);
        }
      }
      if (good) return std::make_pair(mask, slots);
    }
    return std::nullopt;
  }
  uint32_t route_of(uint32_t mask, uint32_t slots, bool multicast) const {
    return multicast ? to_nodes(mask, slots) : to_node(__builtin_ctz(mask), slots);
  }

  // A ring command of a random kind to the port's own nodes or any node; read_only keeps to commands
  // that change no state. False when the kind drawn has no target now.
  bool ring_request(int port, bool read_only) {
    const bool tap_port = port == kTapPort;
    const bool multicast = harness.chance(0.3);
    const int node = random_own(port);
    const int slot = static_cast<int>(harness.random_range(0, 3));
    switch (harness.random_range(0, read_only ? 3 : 11)) {
      case 0:
        send(port, to_nodes(static_cast<uint32_t>(harness.random_range(1, session.all_nodes()))), TMB_OP_NOP);
        return true;
      case 1:
        send(port, to_node(static_cast<int>(harness.random_range(0, nodes() - 1))), TMB_OP_ECHO,
             random_words(harness.random_range(0, tap_port ? 3 : 32)));
        return true;
      case 2:
        send(port, to_node(node, 1u << slot), TMB_OP_READ_REPAIR);
        return true;
      case 3:
        send(port, to_node(node), TMB_OP_NOP);
        return true;
      case 4: {
        if (tap_port && harness.chance(0.6)) return false;  // 21 payload words take 26 PACKET scans
        send(port, to_node(node), TMB_OP_READ_STATUS);
        return true;
      }
      case 5: {
        uint32_t mask = 1u << node;
        if (multicast) mask |= static_cast<uint32_t>(harness.random()()) & own_mask(port);
        for (int target = 0; target < nodes(); target++) {
          if ((mask & (1u << target)) && (node_busy(target) || reading.count(target))) return false;
        }
        send(port, multicast ? to_nodes(mask) : to_node(node), TMB_OP_CONFIG_ALG, algorithm(short_algorithm()));
        for (int target = 0; target < nodes(); target++) {
          if (mask & (1u << target)) configured.insert(target);
        }
        return true;
      }
      case 6: {
        auto targets = pick(port, multicast, [&](int array) { return !busy(array); });
        if (!targets) return false;
        const uint32_t flags =
            start_flags(harness.chance(0.5), harness.chance(0.5), false, static_cast<uint32_t>(harness.random_range(0, 4)));
        send(port, route_of(targets->first, targets->second, multicast), TMB_OP_START,
             {flags, static_cast<uint32_t>(harness.random()())});
        return true;
      }
      case 7: {
        auto targets = pick(port, multicast, [&](int array) { return !busy(array); });
        if (!targets) return false;
        send(port, route_of(targets->first, targets->second, multicast),
             harness.chance(0.5) ? TMB_OP_CLEAR_STATUS : TMB_OP_RUN_RA);
        return true;
      }
      case 8:
        // No fault is placed, so a fail read returns no record and acknowledges none
        if (harness.chance(0.5)) {
          send(port, to_node(node, 1u << slot), TMB_OP_READ_RA);
        } else {
          send(port, to_node(node, 1u << slot), TMB_OP_READ_FAIL, {static_cast<uint32_t>(harness.random_range(0, 8)) << 4});
        }
        return true;
      case 9: {
        // Slot 3 of the first four nodes only, so the fuse signature always fits
        const int array = node * 4 + 3;
        if (node >= 4 || busy(array) || reading.count(node)) return false;
        uint32_t word0 = 0;
        uint32_t word1 = 0;
        if (harness.chance(0.6)) {
          const SlotDesc& desc = session.slot(3);
          word0 = TMB_REPAIR_ROW0_VALID | static_cast<uint32_t>(harness.random_range(0, desc.depth - 1));
          if (harness.chance(0.4)) word1 = TMB_REPAIR_COL0_VALID | static_cast<uint32_t>(harness.random_range(0, desc.width - 1));
        }
        send(port, to_node(node, 1u << 3), TMB_OP_WRITE_REPAIR, {word0, word1});
        return true;
      }
      case 10: {
        auto targets = pick(port, multicast, [&](int array) { return !busy(array); });
        if (!targets) return false;
        send(port, route_of(targets->first, targets->second, multicast), TMB_OP_APPLY_RA);
        return true;
      }
      default:
        send(port, to_node(node), TMB_OP_CLEAR_BP, {static_cast<uint32_t>(harness.random_range(0, 3))});
        return true;
    }
  }

  // Root commands that read root state only
  void root_read(int port) {
    switch (harness.random_range(0, 2)) {
      case 0: send(port, to_root(), TMB_OP_ROOT_STATUS); break;
      case 1: send(port, to_root(), TMB_OP_READ_COUNTERS); break;
      default: send(port, to_root(), TMB_OP_FUSE_READ, {static_cast<uint32_t>(harness.random_range(0, 63))}); break;
    }
  }

  // A packet with a damaged CRC word, or a sequence number out of turn, answered by the framer
  void bad_packet(int port) {
    bridge.follow_framer(port);
    const uint32_t seq = bridge.framer_seq(port);
    std::vector<uint32_t> words;
    if (harness.chance(0.5)) {
      words = Packet::request(to_node(random_own(port)), TMB_OP_NOP, seq, {}).frame();
      words.back() ^= 1u << harness.random_range(0, 31);
      counts[std::string(port_name(port)) + " bad CRC"]++;
    } else {
      words = Packet::request(to_node(random_own(port)), TMB_OP_NOP, (seq + harness.random_range(2, 200)) & 255u, {})
                  .frame();
      counts[std::string(port_name(port)) + " bad sequence"]++;
    }
    bridge.send_words(words, port);
  }

  // What a request may be
  enum Allow : unsigned {
    kState = 1,  // ring commands that change node state
    kRoot = 2,   // root commands that read root state
    kBad = 4,    // packets answered by the framer
    kAny = kState | kRoot | kBad,
  };

  void request(int port, unsigned allow) {
    for (int attempt = 0; attempt < 6; attempt++) {
      if ((allow & kRoot) && harness.chance(0.12)) {
        root_read(port);
        return;
      }
      if ((allow & kBad) && harness.chance(0.08)) {
        bad_packet(port);
        return;
      }
      if (ring_request(port, !(allow & kState))) return;
    }
  }

  // PACKET fetches with pauses: TCK stopped for a while, idle in Run-Test/Idle, or a few idle scans
  void tap_fetch() {
    switch (harness.random_range(0, 3)) {
      case 0: harness.step(harness.random_range(0, 2500)); break;
      case 1: tap.idle(static_cast<int>(harness.random_range(1, 60))); break;
      default: {
        const int scans = static_cast<int>(harness.random_range(1, 6));
        for (int scan = 0; scan < scans; scan++) tap.packet_scan(false, 0);
        break;
      }
    }
  }

  void knobs() {
    const double ready[] = {1.0, 0.6, 0.25, 0.05};
    const double gap[] = {0.0, 0.25, 0.6};
    harness.port_out().ready = ready[harness.random_range(0, 3)];
    harness.port_in().gap = gap[harness.random_range(0, 2)];
  }

  // A budget that every array fits, so no START is refused for it
  uint32_t random_budget() {
    int heaviest = 0;
    for (int array = 0; array < session.arrays(); array++) heaviest = std::max(heaviest, session.build().desc(array).weight());
    return static_cast<uint32_t>(harness.random_range(heaviest, 2 * session.build().budget_reset));
  }

  // SET_BUDGET from either port with the other quiet and nothing started
  void quiet_budget() {
    settle();
    if (any_busy()) return;
    send(harness.chance(0.5) ? kParallel : kTapPort, to_root(), TMB_OP_SET_BUDGET, {random_budget()});
    settle();
  }

  // Requests on both ports at once, the TAP's between the parallel port's
  void traffic(int tap_requests) {
    if (harness.chance(0.3)) quiet_budget();
    knobs();
    for (int index = 0; index < tap_requests; index++) {
      const int parallel = static_cast<int>(harness.random_range(0, 3));
      for (int count = 0; count < parallel; count++) request(kParallel, kAny);
      request(kTapPort, kAny);
      tap_fetch();
    }
    const int parallel = static_cast<int>(harness.random_range(1, 4));
    for (int count = 0; count < parallel; count++) request(kParallel, kAny);
  }

  // ANSWERS
  void settle() {
    harness.port_out().ready = std::max(harness.port_out().ready, 0.25);
    harness.require(bridge.settle(kParallel, 3000000), "parallel answers missing");
    harness.require(bridge.settle(kTapPort, 3000000), "TAP answers missing");
    reading.clear();
  }

  // A parallel root command answered after every TAP packet that left its framer was, so every TAP
  // answer has reached the egress
  void marker() {
    harness.step(kLeaveFramer);
    const Packet request = send(kParallel, to_root(), TMB_OP_ROOT_STATUS);
    bridge.wait(request, 3000000);
    harness.step(kRootToEgress);
    bridge.tap_answers_at_egress();
  }

  // Every array seen done, so nothing is started. Nothing is in flight on the TAP, so the parallel port
  // reads the TAP's nodes too.
  void finish_runs() {
    settle();
    for (int round = 0; any_busy(); round++) {
      harness.require(round < 400, "arrays still running after 400 status reads");
      for (int node = 0; node < nodes(); node++) {
        if (node_busy(node)) send(kParallel, to_node(node), TMB_OP_READ_STATUS);
      }
      settle();
      if (any_busy()) harness.step(500);
    }
  }

  // From the parallel port with nothing in flight on the TAP
  void configure_all() {
    settle();
    for (int node = 0; node < nodes(); node++) {
      send(kParallel, to_node(node), TMB_OP_CONFIG_ALG, algorithm(short_algorithm()));
      configured.insert(node);
    }
    settle();
  }

  // Fuse words in the macro model against the model, with no fuse command under way
  void check_fuses(const std::string& name) {
    int differ = 0;
    for (int word = 0; word < 2 * static_cast<int>(TMB_FUSE_COPY_WORDS); word++) {
      if (harness.fuse_peek(word) != bridge.model().fuse[word]) differ++;
    }
    harness.check(differ == 0, name + ": " + std::to_string(differ) + " fuse words differ from the model");
  }

  // Counters of both ports with nothing left to timing: stale_drops exact
  void check_counters(const std::string& name) {
    harness.check(bridge.tap_stale_open() == 0 && bridge.tap_stale_assumed() == 0,
                  name + ": " + std::to_string(bridge.tap_stale_open() + bridge.tap_stale_assumed()) +
                      " TAP answers whose count the model leaves to timing");
    const Packet counters = session.command(to_root(), TMB_OP_READ_COUNTERS);
    harness.require(counters.payload.size() == 20, name + ": READ_COUNTERS " + counters.describe());
    harness.check(counters.payload[19] == bridge.model().stale_drops[kTapPort],
                  name + ": TAP stale_drops " + std::to_string(counters.payload[19]) + ", the model's " +
                      std::to_string(bridge.model().stale_drops[kTapPort]));
  }

  // Words a boot reads when copy A holds a valid signature with no bit to correct, or zero. Only then
  // does boot read exactly those words and go on to load the chain.
  uint64_t clean_signature_words() {
    const uint64_t* fuse = bridge.model().fuse;
    uint32_t header = 0;
    if (secded_decode(fuse[0], &header) != 0) return 0;
    if (header == 0) return 1;
    const uint32_t entries = header & 0xFFu;
    if ((header >> 24) != TMB_FUSE_SIGNATURE_MAGIC || (header & 0x00FFFF00u) || entries > 15) return 0;
    for (uint32_t entry = 0; entry < entries; entry++) {
      uint32_t word0 = 0;
      uint32_t word1 = 0;
      if (secded_decode(fuse[1 + 2 * entry], &word0) != 0 || secded_decode(fuse[2 + 2 * entry], &word1) != 0) return 0;
      if ((word0 >> 26) >= static_cast<uint32_t>(session.arrays()) || (word1 >> 18)) return 0;
    }
    return 1 + 2 * static_cast<uint64_t>(entries);
  }

  // HOLDERS
  // Sends the held command; false when the model says it would not hold the root
  bool start_holder(int port, int reset_count, HeldKind kind) {
    if (any_busy()) return false;
    Holder item;
    const uint64_t boot_words = clean_signature_words();
    if (kind == HeldKind::kBoot) harness.require(boot_words != 0, "no clean fuse signature for a FUSE_BOOT");
    item.program = kind == HeldKind::kProgram || (kind == HeldKind::kDraw && (harness.chance(0.7) || boot_words == 0));
    item.words = item.program ? signature_words() : boot_words;
    if (item.words > TMB_FUSE_COPY_WORDS) return false;

    // Programs long enough for the burst: a reset, an IR scan and a packet between resets take about
    // five PACKET scans. Each word is programmed twice, at four clocks a fuse_clk period.
    const uint64_t burst_clocks = 5 * static_cast<uint64_t>(reset_count) * scan_clocks;
    item.busy = std::clamp<uint64_t>(burst_clocks / (8 * item.words) + 200, kProgramClocks, 20000);
    harness.fuse_program_clocks(static_cast<int>(item.busy));
    item.started_base = watch.started;
    item.programs_base = watch.programs;
    item.reads_base = watch.reads;
    item.request = send(port, to_root(), item.program ? TMB_OP_FUSE_PROGRAM : TMB_OP_FUSE_BOOT);
    holder = item;
    if (port == kTapPort) bridge.tap_on_way(item.request, [this] { return holder_in_flight(); });

    // The root takes it after the ring commands ahead of it
    const bool started = harness.wait_until([this] { return holder_started(); }, 400000);
    harness.require(started, std::string(opcode_name(item.request.opcode())) + " from the " + port_name(port) +
                                 " port never began a fuse transaction");
    return true;
  }

  // TAP RESETS
  // A packet sent between resets, whose fate the model knows: held by a wait it is sure of or by the
  // fence until the next reset drops it or the wait ends, or left its framer with nothing to hold it.
  // No framer error is left for a reset, whose count would be left to timing.
  void between_resets(bool last, bool tap_root_allowed) {
    const bool waiting = bridge.tap_waiting();
    if (waiting && (!bridge.tap_wait_known() || (!last && !holder_lasts()))) return;
    if (waiting) {
      request(kTapPort, kState | kRoot);
      return;
    }
    if (holder) {
      if (tap_root_allowed && !root_at_injection && holder_in_flight() && harness.chance(0.4)) {
        const Packet request = send(kTapPort, to_root(), harness.chance(0.5) ? TMB_OP_ROOT_STATUS : TMB_OP_READ_COUNTERS);
        bridge.tap_on_way(request, [this] { return holder_in_flight(); });
        root_at_injection = true;
        return;
      }
      if (!fence_held() || !holder_lasts()) return;
      request(kTapPort, kState);
      return;
    }
    request(kTapPort, kState | kRoot);
    harness.step(kLeaveFramer);
  }

  // Part of a packet, which the next reset drops and counts in reset_drops
  void partial_packet() {
    bridge.follow_framer(kTapPort);
    std::vector<uint32_t> words =
        Packet::request(to_node(random_own(kTapPort)), TMB_OP_ECHO, bridge.framer_seq(kTapPort), random_words(3)).frame();
    words.resize(harness.random_range(1, words.size() - 1));
    bridge.send_words(words, kTapPort);
    counts["TAP partial packet"]++;
  }

  void burst(int count, bool tap_root_allowed, bool parallel_ring) {
    for (int index = 0; index < count; index++) {
      const bool last = index + 1 == count;

      // Between resets: none, a few TCK cycles, a TCK stop, or an IR scan selecting PACKET
      if (index > 0) {
        switch (harness.random_range(0, 4)) {
          case 0: break;
          case 1: tap.idle(static_cast<int>(harness.random_range(1, 6))); break;
          case 2: harness.step(harness.random_range(1, 400)); break;
          default: tap.shift_ir(kIrPacket); break;
        }
      }

      // The model must know whether the port will wait, and that what it holds in the framer is still
      // held by the wait or the fence
      if (!bridge.tap_next_wait_known() || !bridge.tap_hold_sure()) {
        marker();
        counts["marker inside a burst"]++;
      }

      // Parallel ring commands only, so no parallel root command holds a TAP packet by its fence
      if ((parallel_ring || !holder) && harness.chance(0.6)) request(kParallel, kState | kBad);

      bool sent = false;
      auto first_cycles = [&] {
        if (harness.chance(0.4)) {
          between_resets(last, tap_root_allowed);
          sent = true;
        }
      };
      if (harness.chance(0.5)) {
        const uint64_t low_ps = harness.chance(0.7) ? harness.random_range(2000, 7000) : harness.random_range(8000, 80000);
        bridge.tap_reset_pin(low_ps, first_cycles);
        counts["trst_n reset"]++;
      } else {
        bridge.tap_reset_tms(first_cycles);
        counts["TMS reset"]++;
      }
      resets++;
      if (bridge.verbose) {
        harness.note("reset " + std::to_string(index + 1) + " of " + std::to_string(count) + ": epoch " +
                     std::to_string(bridge.model().tap_epoch) + (bridge.tap_waiting() ? ", waiting" : "") +
                     (bridge.tap_stale_assumed() ? ", old answers assumed arrived" : "") + ", model stale_drops " +
                     std::to_string(bridge.model().stale_drops[kTapPort]) + ", open " +
                     std::to_string(bridge.tap_stale_open()) + ", held " + (holder_in_flight() ? "in flight" : "done") +
                     ", fuse programs " + std::to_string(watch.programs) + " reads " + std::to_string(watch.reads) +
                     (sent ? ", packet in the first TCK cycles" : ""));
      }

      // The old answer may have reached the egress just before the reset, which the model assumes when
      // nothing says it is still on its way; the marker settles it before anything more is sent
      if (!bridge.tap_wait_known() || bridge.tap_stale_assumed() > 0) {
        marker();
        counts["marker after an undecided wait"]++;
      }
      if (!sent && harness.chance(0.5)) between_resets(last, tap_root_allowed);
      if (!last && harness.chance(0.15)) partial_packet();
    }
  }

  // ONE ROUND: traffic, maybe a held root command, a burst of resets and a last session
  void round(int index, Scenario scenario, int reset_count, HeldKind kind, bool core_reset) {
    const std::string name = "round " + std::to_string(index) + " (" + scenario_name(scenario) + ", " +
                             std::to_string(reset_count) + " TAP resets)";
    traffic(static_cast<int>(harness.random_range(1, long_form ? 5 : 2)));
    if (core_reset) reset_core(name);

    bool tap_root_allowed = false;
    bool parallel_ring = false;
    if (scenario != Scenario::kFree) {
      settle();
      finish_runs();
      harness.require(start_holder(scenario == Scenario::kTapHolder ? kTapPort : kParallel, reset_count, kind),
                      name + ": the held command could not be sent");
    }
    if (scenario == Scenario::kFree) {
      // Answers left queued or partly fetched at the first reset, each counted once there
      settle();
      for (int count = static_cast<int>(harness.random_range(0, 2)); count > 0; count--) request(kTapPort, kState | kRoot);
      marker();
      if (harness.chance(0.5)) tap.packet_scan(false, 0);
    } else {
      // Either a TAP root command waiting at the injection, or parallel ring commands inside it
      parallel_ring = harness.chance(0.5);
      tap_root_allowed = !parallel_ring;
      if (scenario == Scenario::kParallelHolder && tap_root_allowed) {
        Packet behind;
        switch (harness.random_range(0, 2)) {
          case 0: behind = send(kTapPort, to_root(), TMB_OP_ROOT_STATUS); break;
          case 1: behind = send(kTapPort, to_root(), TMB_OP_SET_BUDGET, {random_budget()}); break;
          default:
            behind = send(kTapPort, to_root(), TMB_OP_FUSE_READ, {static_cast<uint32_t>(harness.random_range(0, 3))});
            break;
        }
        bridge.tap_on_way(behind, [this] { return holder_in_flight(); });
        root_at_injection = true;
      }
      if (parallel_ring) {
        for (int count = static_cast<int>(harness.random_range(1, 3)); count > 0; count--) request(kParallel, kState | kBad);
      }
      if (fence_held() && holder_lasts() && harness.chance(0.5)) request(kTapPort, kState);
    }

    const uint64_t waits_before = bridge.tap_sure_waits();
    burst(reset_count, tap_root_allowed, parallel_ring);
    harness.note(name + ": the model waited after " + std::to_string(bridge.tap_sure_waits() - waits_before) +
                 " of the resets" +
                 (holder ? (holder_in_flight() ? ", the held command still runs" : ", the held command has ended")
                         : std::string()));

    // Last session: answered after any wait. While the fence holds and the port does not wait, ring
    // commands only, as in the burst.
    const int last_requests = static_cast<int>(harness.random_range(0, 3));
    for (int count = 0; count < last_requests; count++) {
      const bool waiting = bridge.tap_waiting();
      if (waiting) {
        request(kTapPort, kAny);
      } else if (holder_in_flight()) {
        if (!fence_held()) break;
        request(kTapPort, kState);
      } else {
        request(kTapPort, kAny);
      }
      tap_fetch();
    }

    // A packet held by a wait the model is sure of, answered before any marker, so that its answer is
    // checked against the old answer still on its way
    if (bridge.tap_waiting() && bridge.tap_wait_known()) {
      if (bridge.model().tap_framer.empty()) send(kTapPort, to_node(random_own(kTapPort)), TMB_OP_NOP);
      settle();
    }

    // The held command ends, then every answer and the counters
    marker();
    settle();
    bridge.tap_answers_at_egress();
    holder.reset();
    root_at_injection = false;
    check_fuses(name);
    check_counters(name);
  }

  // Core reset in the middle of the traffic, then both ports from sequence 0 after boot
  void reset_core(const std::string& name) {
    request(kParallel, kAny);
    request(kTapPort, kAny);
    harness.step(harness.random_range(0, 600));
    bridge.core_reset_assert();
    harness.step(harness.random_range(2, 40));
    bridge.core_reset_release();
    reading.clear();
    configured.clear();
    for (int scan = 0; scan < 6; scan++) {
      harness.check(!tap.packet_scan(false, 0, false).out_valid, name + ": a TAP answer came out after the core reset");
    }
    harness.require(bridge.wait_boot(), name + ": no boot after the core reset");
    const Packet nop = send(kParallel, to_node(0), TMB_OP_NOP);
    const Packet tap_nop = send(kTapPort, to_node(1 % nodes()), TMB_OP_NOP);
    harness.check(nop.seq() == 0 && tap_nop.seq() == 0, name + ": sequence numbers not 0 after the core reset");
    settle();
    configure_all();
    counts["core reset"]++;
  }

  void note_counts() {
    std::string text = "sent:";
    for (const auto& [kind, count] : counts) text += " " + kind + " " + std::to_string(count) + ",";
    text.pop_back();
    harness.note(text);
  }

  uint64_t scan_clocks = 0;  // clocks of one PACKET scan at this test's TCK
  std::optional<Holder> holder;
  bool root_at_injection = false;  // a TAP root command waits for the held one
  std::set<int> reading;           // nodes with a state read in flight since the last settle
  std::set<int> configured;
};

void run_sessions(Harness& harness, bool long_form) {
  Session session(harness);
  ModelBridge& bridge = session.bridge;
  session.boot();
  harness.fuse_program_clocks(kProgramClocks);
  Sessions sessions(session, long_form);
  const uint64_t scan_start = harness.cycle();
  harness.tap().packet_scan(false, 0);
  sessions.scan_clocks = harness.cycle() - scan_start;
  sessions.configure_all();

  // The CI form runs a fixed plan (a TAP FUSE_PROGRAM, a parallel FUSE_BOOT, a round with no held
  // command, then a TAP FUSE_PROGRAM across nine resets). The long form draws 16 rounds and ends with
  // the first round of that plan, whose last reset brings back the epoch of the held command.
  struct Plan {
    Scenario scenario;
    int resets;
    HeldKind kind;
  };
  std::vector<Plan> plans;
  if (!long_form) {
    plans = {{Scenario::kTapHolder, 4, HeldKind::kProgram},
             {Scenario::kParallelHolder, 8, HeldKind::kBoot},
             {Scenario::kFree, 5, HeldKind::kDraw},
             {Scenario::kTapHolder, 9, HeldKind::kProgram}};
  } else {
    const int rounds = 16;
    for (int index = 0; index < rounds; index++) {
      const Scenario scenario = static_cast<Scenario>(harness.random_range(0, 2));
      plans.push_back({scenario, static_cast<int>(harness.random_range(1, 9)), HeldKind::kDraw});
    }
    plans.push_back({Scenario::kTapHolder, 4, HeldKind::kProgram});
  }
  const int core_round = long_form ? static_cast<int>(harness.random_range(1, plans.size() - 1)) : -1;
  for (size_t index = 0; index < plans.size(); index++) {
    sessions.round(static_cast<int>(index), plans[index].scenario, plans[index].resets, plans[index].kind,
                   static_cast<int>(index) == core_round);
  }

  // Both ports answer at the end, and nothing is left to timing
  sessions.settle();
  sessions.finish_runs();
  const Packet nop = session.command(to_node(0), TMB_OP_NOP);
  const Packet tap_nop = session.command(to_node(1 % session.nodes()), TMB_OP_NOP, {}, kTapPort);
  harness.check(nop.status() == TMB_ST_OK && tap_nop.status() == TMB_ST_OK,
                "NOP at the end: " + nop.describe() + ", " + tap_nop.describe());
  session.command(to_root(), TMB_OP_READ_COUNTERS, {}, kTapPort);
  sessions.check_counters("end");
  sessions.check_fuses("end");
  sessions.note_counts();
  const uint64_t waits = bridge.tap_sure_waits();
  const uint64_t dropped = bridge.tap_held_dropped();
  const uint64_t answered = bridge.tap_held_answered();
  const std::string exercised = std::to_string(waits) + " resets followed by a wait of the model, " +
                                std::to_string(dropped) + " packets held by a wait and dropped by a reset, " +
                                std::to_string(answered) + " held packets answered while an old answer was followed";
  harness.note(std::to_string(sessions.resets) + " TAP resets, " + exercised + ", " +
               std::to_string(bridge.compared()) + " answers compared with the model");

  // The plan must reach the wait and answer a packet held by it, and the long form must also drop one
  harness.check(waits > 0 && answered > 0 && (!long_form || dropped > 0), "the wait was not exercised: " + exercised);
  session.finish();
}

}  // namespace

// RANDOM TAP SESSIONS ACROSS EPOCH WRAPS

TMB_TEST(tap_sessions_random, 3000000) { run_sessions(harness, false); }

TMB_TEST(tap_sessions_random_long, 20000000) { run_sessions(harness, true); }
