#include "tap_driver.h"

#include <cstdio>

#include "harness.h"

namespace tmb {

const char* tap_state_name(TapState state) {
  static const char* names[] = {"Test-Logic-Reset", "Run-Test/Idle", "Select-DR", "Capture-DR",
                                "Shift-DR",         "Exit1-DR",      "Pause-DR",  "Exit2-DR",
                                "Update-DR",        "Select-IR",     "Capture-IR", "Shift-IR",
                                "Exit1-IR",         "Pause-IR",      "Exit2-IR",  "Update-IR"};
  return names[static_cast<int>(state)];
}

TapState tap_next(TapState state, bool tms) {
  using S = TapState;
  switch (state) {
    case S::kTestLogicReset: return tms ? S::kTestLogicReset : S::kRunTestIdle;
    case S::kRunTestIdle: return tms ? S::kSelectDr : S::kRunTestIdle;
    case S::kSelectDr: return tms ? S::kSelectIr : S::kCaptureDr;
    case S::kCaptureDr: return tms ? S::kExit1Dr : S::kShiftDr;
    case S::kShiftDr: return tms ? S::kExit1Dr : S::kShiftDr;
    case S::kExit1Dr: return tms ? S::kUpdateDr : S::kPauseDr;
    case S::kPauseDr: return tms ? S::kExit2Dr : S::kPauseDr;
    case S::kExit2Dr: return tms ? S::kUpdateDr : S::kShiftDr;
    case S::kUpdateDr: return tms ? S::kSelectDr : S::kRunTestIdle;
    case S::kSelectIr: return tms ? S::kTestLogicReset : S::kCaptureIr;
    case S::kCaptureIr: return tms ? S::kExit1Ir : S::kShiftIr;
    case S::kShiftIr: return tms ? S::kExit1Ir : S::kShiftIr;
    case S::kExit1Ir: return tms ? S::kUpdateIr : S::kPauseIr;
    case S::kPauseIr: return tms ? S::kExit2Ir : S::kPauseIr;
    case S::kExit2Ir: return tms ? S::kUpdateIr : S::kShiftIr;
    case S::kUpdateIr: return tms ? S::kSelectDr : S::kRunTestIdle;
  }
  return S::kTestLogicReset;
}

// PIN LEVEL

bool TapDriver::clock(bool tms, bool tdi) {
  harness_.set_tap(false, tms, tdi);
  harness_.advance_ps(harness_.tck_half_ps());

  const bool tdo = harness_.tdo();
  if (check_tdo_enable && state_known_) {
    const bool shifting = state_ == TapState::kShiftDr || state_ == TapState::kShiftIr;
    if (harness_.tdo_enable() != shifting) {
      harness_.check(false, std::string("tdo_enable is ") + (shifting ? "low" : "high") + " in " +
                                tap_state_name(state_));
    }
  }

  if (tms_held_ && !tms) harness_.check(false, "TMS low at the first rising TCK edge after trst_n rose");
  tms_held_ = false;
  harness_.set_tap(true, tms, tdi);
  state_ = tap_next(state_, tms);
  ++tck_cycles_;
  if (state_ == TapState::kTestLogicReset) on_tap_reset();
  harness_.advance_ps(harness_.tck_half_ps());
  harness_.set_tap(false, tms, tdi);
  return tdo;
}

void TapDriver::on_tap_reset() {
  instruction_ = kIrIdcode;
  assembler_.abort();
  seq_ = 0;
}

void TapDriver::on_core_reset() { assembler_.abort(); }

void TapDriver::on_trst() {
  state_ = TapState::kTestLogicReset;
  state_known_ = true;
  on_tap_reset();
}

void TapDriver::forget_state() {
  state_known_ = false;
  instruction_ = ~0u;
  assembler_.abort();
}

void TapDriver::go_idle() {
  if (state_known_ && state_ == TapState::kRunTestIdle) return;
  if (state_known_ && state_ == TapState::kTestLogicReset) {
    if (tms_held_) clock(true, false);
    clock(false, false);
    return;
  }
  // From any other state, or an unknown one, a TMS reset is always safe
  reset_tms();
}

void TapDriver::reset_tms(const std::function<void()>& at_release) {
  for (int count = 0; count < 5; ++count) clock(true, false);
  state_ = TapState::kTestLogicReset;
  state_known_ = true;
  on_tap_reset();
  clock(false, false);
  if (at_release) at_release();
}

// The specification asks for TMS high while trst_n rises and at the next rising TCK edge, so the
// TAP stays in Test-Logic-Reset for one TCK cycle after the release and the core sees the reset
void TapDriver::reset_pin(uint64_t low_ps, const std::function<void()>& at_release) {
  harness_.set_tap(false, true, false);
  harness_.set_trst_n(false);
  harness_.advance_ps(low_ps);
  release_trst();
  if (at_release) at_release();
  harness_.advance_ps(harness_.tck_half_ps());
  go_idle();
}

void TapDriver::release_trst() {
  harness_.set_tap(false, true, false);
  harness_.set_trst_n(true);
  tms_held_ = true;
}

void TapDriver::idle(int cycles) {
  go_idle();
  for (int count = 0; count < cycles; ++count) clock(false, false);
}

// SCANS

uint32_t TapDriver::shift_ir(uint32_t instruction) {
  go_idle();
  clock(true, false);   // Select-DR
  clock(true, false);   // Select-IR
  clock(false, false);  // Capture-IR
  clock(false, false);  // Shift-IR
  uint32_t captured = 0;
  for (int bit = 0; bit < kIrBits; ++bit) {
    const bool last = bit == kIrBits - 1;
    if (clock(last, (instruction >> bit) & 1)) captured |= 1u << bit;
  }
  clock(true, false);   // Update-IR
  clock(false, false);  // Run-Test/Idle
  instruction_ = instruction & 0xF;
  return captured;
}

std::vector<bool> TapDriver::shift_dr(const std::vector<bool>& bits, const std::function<void()>& in_pause) {
  go_idle();
  clock(true, false);   // Select-DR
  clock(false, false);  // Capture-DR
  clock(false, false);  // Shift-DR
  std::vector<bool> captured(bits.size());
  for (size_t bit = 0; bit < bits.size(); ++bit) {
    captured[bit] = clock(bit + 1 == bits.size(), bits[bit]);
  }
  if (in_pause) {
    clock(false, false);  // Pause-DR
    in_pause();
    clock(true, false);   // Exit2-DR
  }
  clock(true, false);   // Update-DR
  clock(false, false);  // Run-Test/Idle
  return captured;
}

uint64_t TapDriver::shift_dr(uint64_t value, int length, const std::function<void()>& in_pause) {
  std::vector<bool> bits(length);
  for (int bit = 0; bit < length; ++bit) bits[bit] = (value >> bit) & 1;
  const std::vector<bool> captured = shift_dr(bits, in_pause);
  uint64_t result = 0;
  for (int bit = 0; bit < length; ++bit) result |= uint64_t{captured[bit]} << bit;
  return result;
}

void TapDriver::select(uint32_t instruction) {
  if (instruction_ != instruction || state_ == TapState::kTestLogicReset) shift_ir(instruction);
}

uint32_t TapDriver::read_idcode() {
  select(kIrIdcode);
  return static_cast<uint32_t>(shift_dr(0, 32));
}

uint32_t TapDriver::read_status() {
  // The snapshot moves only while TCK runs, so a host that may have stopped TCK idles first
  idle(8);
  select(kIrStatus);
  return static_cast<uint32_t>(shift_dr(0, 32));
}

// PACKET REGISTER

TapDriver::PacketScan TapDriver::packet_scan(bool in_valid, uint32_t word, bool collect,
                                              const std::function<void()>& in_pause) {
  select(kIrPacket);
  const uint64_t shifted = (uint64_t{word} << 2) | (uint64_t{in_valid} << 1);
  const uint64_t captured = shift_dr(shifted, kPacketDrBits, in_pause);
  PacketScan scan;
  scan.in_ready = captured & 1;
  scan.out_valid = (captured >> 1) & 1;
  scan.word = static_cast<uint32_t>(captured >> 2);
  if (scan.out_valid) ++fetched_;
  if (scan.out_valid && collect) assembler_.push(scan.word, harness_.cycle());
  return scan;
}

bool TapDriver::send_words(const std::vector<uint32_t>& words, int max_scans) {
  int scans = 0;
  for (uint32_t word : words) {
    while (true) {
      if (scans++ >= max_scans) return false;
      if (packet_scan(true, word).in_ready) break;
      ++refused_;
    }
  }
  return true;
}

bool TapDriver::send(const wire::Packet& packet, int max_scans) {
  return send_words(packet.words(), max_scans);
}

std::optional<wire::Packet> TapDriver::wait_response(int max_scans) {
  for (int scan = 0; scan <= max_scans; ++scan) {
    if (!assembler_.packets().empty()) {
      wire::Packet packet = assembler_.packets().front();
      assembler_.packets().pop_front();
      return packet;
    }
    if (scan < max_scans) packet_scan(false, 0);
  }
  return std::nullopt;
}

}  // namespace tmb
