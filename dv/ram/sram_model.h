#ifndef TMB_SRAM_MODEL_H
#define TMB_SRAM_MODEL_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace tmb {

constexpr int kSramRowWords = 3;
constexpr int kSramMaxWidth = 64 * kSramRowWords;

using RowBits = std::array<uint64_t, kSramRowWords>;

bool row_bit(const RowBits& row, int bit);
void set_row_bit(RowBits& row, int bit, bool value);

enum class FaultKind { kStuckAt, kTransition, kCouplingInversion, kCouplingIdempotent,
                       kCouplingState, kAddressMaps, kAddressAlso, kRetention, kReadDisturb,
                       kDeceptiveReadDisturb };

enum class Edge { kRise, kFall, kAny };

// Fault kinds and their text form (keys in any order, numbers decimal or 0x hex)
//   SA0 row=R bit=B, SA1 row=R bit=B
//     Stuck-at 0 or 1.
//   TF row=R bit=B fail=rise|fall
//     Transition fault: the named transition of the cell fails.
//   CFIN arow=R abit=B vrow=R vbit=B on=rise|fall|any
//     Inversion coupling: a write transition of the aggressor in the named direction inverts the
//     victim. The effect is applied after the whole written row has taken its data, so when aggressor
//     and victim share a row the victim ends inverted from the value just written.
//   CFID arow=R abit=B vrow=R vbit=B on=rise|fall|any value=0|1
//     Idempotent coupling: as CFIN, but the victim is set to the value.
//   CFST arow=R abit=B vrow=R vbit=B state=0|1 value=0|1
//     State coupling: whenever an operation ends (and at injection) with the aggressor holding the
//     state, the victim is set to the value. A write of the other value to the victim is therefore
//     overridden at the end of the same operation.
//   ADF row=A maps=B
//     Address A reaches row B instead of row A, for reads and writes. Row A is then reachable only
//     through other faults. At most one maps fault per address.
//   ADF row=A also=B [read=and|or]
//     Address A reaches row B as well as its own (or mapped) row. A write stores the data in both. A
//     read returns the bitwise AND (the default) or OR of the rows. Several also faults may name one A.
//   RET row=R bit=B level=0|1 cycles=T
//     Retention: when an operation reaches row R more than T cycles after the later of the row's last
//     write and the fault's injection, the cell is set to the level before the operation acts. Reads
//     do not restart the timer. Decay is applied only when the row is reached (or by settle()).
//   RDF row=R bit=B
//     Read-disturb: a read of the cell flips it and returns the flipped value.
//   DRDF row=R bit=B
//     Deceptive read-disturb: a read of the cell returns the stored value and then flips the cell.
struct Fault {
  FaultKind kind = FaultKind::kStuckAt;
  int row = 0;                // victim or only cell, or address A
  int bit = 0;
  int aggressor_row = 0;      // couplings
  int aggressor_bit = 0;
  int other_row = 0;          // address B
  bool value = false;         // stuck value, coupled value, decay level
  bool state = false;         // state coupling
  Edge edge = Edge::kRise;    // failing transition or triggering aggressor transition
  bool read_or = false;       // also fault combines reads by OR
  uint64_t cycles = 0;        // retention time
  uint64_t injected = 0;      // cycle of injection
};

// parse_fault throws std::invalid_argument on bad text
Fault parse_fault(const std::string& text);
std::string to_string(const Fault& fault);

// Cells and time
//   A cell is (row, bit) of one RAM instance, where row is the address presented to the RAM and bit
//   the index in its data word, both physical. Every RAM of an array is its own model (the main
//   array of depth x (W + 2) and the 2 x (W + 2) spare-row array). Time is the cycle argument of each
//   operation, which the harness takes from the clk edge counter. Rows up to 192 bits wide are held.
//   Initial contents are random, a fixed function of the seed given at construction.
//
// Order of one operation
//   1. The rows that the address reaches are found (address-decoder faults, below).
//   2. Retention decay is applied to those rows.
//   3. A read takes the stored value of every reached row. A write stores the data in every reached
//      row, cell by cell, through the stuck-at and transition filters, and restarts the rows'
//      retention timers.
//   4. Read disturbs of the read cells are applied (read), or the coupling faults whose aggressor made
//      a matching transition in step 3 are applied in injection order (write).
//   5. State couplings are enforced in injection order.
//   A 1R1W read and write in one cycle is the read followed by the write, so the read returns the old
//   data even on the same address.
//
// Filters
//   Every change of a stored bit, whatever its cause (write, coupling, disturb, decay, state
//   coupling), passes two filters. A stuck-at cell never changes from its stuck value, and is forced
//   to it at injection. A transition-fault cell never makes its failing transition (0 to 1 for rise,
//   1 to 0 for fall). A change that a filter blocks is no transition and triggers nothing. Only
//   transitions made by a write trigger coupling faults, so couplings never cascade.
//
// Out-of-range rows or bits are refused at injection and by the operations (std::out_of_range).
class SramModel {
 public:
  SramModel(int depth, int width, uint64_t seed);

  int depth() const { return depth_; }
  int width() const { return width_; }

  RowBits read(int addr, uint64_t cycle);
  void write(int addr, const RowBits& data, uint64_t cycle);
  RowBits read_during_write(int read_addr, int write_addr, const RowBits& data, uint64_t cycle);

  // Fault injection
  void inject(const Fault& fault, uint64_t cycle = 0);
  void inject(const std::string& text, uint64_t cycle = 0) { inject(parse_fault(text), cycle); }
  void clear_faults();
  const std::vector<Fault>& faults() const { return faults_; }

  // Backdoor access. peek has no side effect. poke stores the row through the stuck-at and
  // transition filters, restarts its retention timer, then enforces state couplings.
  RowBits peek(int row) const;
  void poke(int row, const RowBits& data, uint64_t cycle);
  void settle(uint64_t cycle);  // applies due retention decay to every row

  uint64_t reads() const { return reads_; }
  uint64_t writes() const { return writes_; }

 private:
  std::vector<int> reached_rows(int addr) const;
  bool address_or(int addr) const;
  void check_row(int row) const;
  void check_cell(int row, int bit) const;
  bool filter(int row, int bit, bool from, bool to) const;
  bool change(int row, int bit, bool value);  // returns true when the bit changed
  void decay(int row, uint64_t cycle);
  void enforce_state_couplings();
  RowBits mask(const RowBits& data) const;

  int depth_;
  int width_;
  std::vector<RowBits> rows_;
  std::vector<uint64_t> last_write_;
  std::vector<Fault> faults_;
  std::multimap<int, size_t> by_row_;        // cell faults by victim or only row
  std::multimap<int, size_t> by_aggressor_;  // transition couplings by aggressor row
  std::multimap<int, size_t> by_address_;    // address-decoder faults by address A
  std::vector<size_t> state_couplings_;
  uint64_t reads_ = 0;
  uint64_t writes_ = 0;
};

}  // namespace tmb

#endif
