#ifndef TMB_TAP_DRIVER_H
#define TMB_TAP_DRIVER_H

#include <cstdint>
#include <deque>
#include <functional>
#include <optional>
#include <string>
#include <vector>

#include "packet.h"

namespace tmb {

class Harness;

// INSTRUCTIONS
constexpr uint32_t kIrIdcode = 0x2;
constexpr uint32_t kIrPacket = 0x8;
constexpr uint32_t kIrStatus = 0x9;
constexpr uint32_t kIrBypass = 0xF;
constexpr uint32_t kIrCapture = 0x5;
constexpr int kIrBits = 4;
constexpr int kPacketDrBits = 34;

enum class TapState {
  kTestLogicReset, kRunTestIdle, kSelectDr, kCaptureDr, kShiftDr, kExit1Dr, kPauseDr, kExit2Dr,
  kUpdateDr, kSelectIr, kCaptureIr, kShiftIr, kExit1Ir, kPauseIr, kExit2Ir, kUpdateIr
};

const char* tap_state_name(TapState state);
TapState tap_next(TapState state, bool tms);

// Drives the TAP pins of the harness directly. Every scan starts and ends in Run-Test/Idle.
class TapDriver {
 public:
  explicit TapDriver(Harness& harness) : harness_(harness) {}

  bool clock(bool tms, bool tdi);  // one TCK cycle, returns TDO sampled before the rising edge
  // Five TMS high, then Run-Test/Idle; at_release runs right after the edge that leaves Test-Logic-Reset
  void reset_tms(const std::function<void()>& at_release = nullptr);
  // trst_n pulse with TMS high, then Run-Test/Idle; at_release runs right after trst_n rises
  void reset_pin(uint64_t low_ps = 40000, const std::function<void()>& at_release = nullptr);
  // trst_n rises with TMS high, and the next rising TCK edge of this driver keeps TMS high
  void release_trst();
  void idle(int cycles);
  uint32_t shift_ir(uint32_t instruction);  // returns the captured IR
  // Least significant first. With in_pause set, the scan waits in Pause-DR before Update-DR and
  // calls it there with TCK stopped, so a test can time the update against the core clock.
  std::vector<bool> shift_dr(const std::vector<bool>& bits, const std::function<void()>& in_pause = nullptr);
  uint64_t shift_dr(uint64_t value, int length, const std::function<void()>& in_pause = nullptr);
  void select(uint32_t instruction);        // shift_ir unless already selected
  uint32_t read_idcode();
  uint32_t read_status();

  // PACKET register
  struct PacketScan {
    bool in_ready = false;
    bool out_valid = false;
    uint32_t word = 0;
  };
  // A captured response word goes to the response assembler unless collect is false
  PacketScan packet_scan(bool in_valid, uint32_t word, bool collect = true,
                         const std::function<void()>& in_pause = nullptr);
  // Sends every word, repeating a word until a scan captures in_ready; false after max_scans
  bool send(const wire::Packet& packet, int max_scans = 20000);
  bool send_words(const std::vector<uint32_t>& words, int max_scans = 20000);
  // Shifts idle words until a whole response has arrived
  std::optional<wire::Packet> wait_response(int max_scans = 2000);
  std::deque<wire::Packet>& packets() { return assembler_.packets(); }
  const std::vector<std::string>& errors() const { return assembler_.errors(); }
  uint8_t next_seq() { return seq_++; }
  void set_next_seq(uint8_t seq) { seq_ = seq; }

  // trst_n asserted, by this driver or anyone else
  void on_trst();
  // Core reset flushes the TAP crossing, so a partial response is gone
  void on_core_reset();
  // Another driver (OpenOCD) moved the TAP; the next scan starts with a TMS reset
  void forget_state();

  TapState state() const { return state_; }
  uint32_t instruction() const { return instruction_; }
  uint64_t tck_cycles() const { return tck_cycles_; }
  uint64_t refused_words() const { return refused_; }
  uint64_t words_fetched() const { return fetched_; }  // scans that captured out_valid
  bool check_tdo_enable = true;

 private:
  void go_idle();
  void on_tap_reset();

  Harness& harness_;
  TapState state_ = TapState::kTestLogicReset;
  bool state_known_ = true;
  bool tms_held_ = false;  // trst_n has risen and TCK has not
  uint32_t instruction_ = kIrIdcode;
  uint64_t tck_cycles_ = 0;
  uint64_t refused_ = 0;
  uint64_t fetched_ = 0;
  uint8_t seq_ = 0;
  wire::PacketAssembler assembler_;
};

}  // namespace tmb

#endif
