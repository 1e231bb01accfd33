#include "sram_model.h"

#include <algorithm>
#include <sstream>
#include <stdexcept>

namespace tmb {

namespace {

uint64_t splitmix64(uint64_t& state) {
  state += 0x9E3779B97F4A7C15ull;
  uint64_t value = state;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

const char* kind_name(FaultKind kind, bool value) {
  switch (kind) {
    case FaultKind::kStuckAt: return value ? "SA1" : "SA0";
    case FaultKind::kTransition: return "TF";
    case FaultKind::kCouplingInversion: return "CFIN";
    case FaultKind::kCouplingIdempotent: return "CFID";
    case FaultKind::kCouplingState: return "CFST";
    case FaultKind::kAddressMaps:
    case FaultKind::kAddressAlso: return "ADF";
    case FaultKind::kRetention: return "RET";
    case FaultKind::kReadDisturb: return "RDF";
    case FaultKind::kDeceptiveReadDisturb: return "DRDF";
  }
  return "?";
}

const char* edge_name(Edge edge) {
  switch (edge) {
    case Edge::kRise: return "rise";
    case Edge::kFall: return "fall";
    case Edge::kAny: return "any";
  }
  return "?";
}

bool is_cell_fault(FaultKind kind) {
  return kind == FaultKind::kStuckAt || kind == FaultKind::kTransition ||
         kind == FaultKind::kRetention || kind == FaultKind::kReadDisturb ||
         kind == FaultKind::kDeceptiveReadDisturb;
}

bool is_coupling(FaultKind kind) {
  return kind == FaultKind::kCouplingInversion || kind == FaultKind::kCouplingIdempotent ||
         kind == FaultKind::kCouplingState;
}

}  // namespace

bool row_bit(const RowBits& row, int bit) { return (row[bit / 64] >> (bit % 64)) & 1u; }

void set_row_bit(RowBits& row, int bit, bool value) {
  const uint64_t one = uint64_t{1} << (bit % 64);
  if (value) {
    row[bit / 64] |= one;
  } else {
    row[bit / 64] &= ~one;
  }
}

// TEXT FORM

Fault parse_fault(const std::string& text) {
  std::istringstream stream(text);
  std::string kind;
  if (!(stream >> kind)) throw std::invalid_argument("empty fault text");
  std::map<std::string, std::string> keys;
  std::string item;
  while (stream >> item) {
    const size_t equals = item.find('=');
    if (equals == std::string::npos || equals == 0 || equals + 1 == item.size()) {
      throw std::invalid_argument("bad field '" + item + "' in fault '" + text + "'");
    }
    keys[item.substr(0, equals)] = item.substr(equals + 1);
  }

  auto take = [&](const std::string& key) -> std::string {
    auto found = keys.find(key);
    if (found == keys.end()) throw std::invalid_argument("fault '" + text + "' needs " + key);
    std::string value = found->second;
    keys.erase(found);
    return value;
  };
  auto number = [&](const std::string& key) -> uint64_t {
    const std::string value = take(key);
    size_t used = 0;
    uint64_t result = 0;
    try {
      result = std::stoull(value, &used, 0);
    } catch (const std::exception&) {
      used = 0;
    }
    if (used != value.size()) throw std::invalid_argument("bad number in fault '" + text + "'");
    return result;
  };
  auto level = [&](const std::string& key) -> bool {
    const uint64_t value = number(key);
    if (value > 1) throw std::invalid_argument(key + " must be 0 or 1 in fault '" + text + "'");
    return value == 1;
  };
  auto edge = [&](const std::string& key, bool allow_any) -> Edge {
    const std::string value = take(key);
    if (value == "rise") return Edge::kRise;
    if (value == "fall") return Edge::kFall;
    if (value == "any" && allow_any) return Edge::kAny;
    throw std::invalid_argument("bad " + key + " in fault '" + text + "'");
  };

  Fault fault;
  if (kind == "SA0" || kind == "SA1") {
    fault.kind = FaultKind::kStuckAt;
    fault.value = kind == "SA1";
    fault.row = static_cast<int>(number("row"));
    fault.bit = static_cast<int>(number("bit"));
  } else if (kind == "TF") {
    fault.kind = FaultKind::kTransition;
    fault.row = static_cast<int>(number("row"));
    fault.bit = static_cast<int>(number("bit"));
    fault.edge = edge("fail", false);
  } else if (kind == "CFIN" || kind == "CFID" || kind == "CFST") {
    fault.kind = kind == "CFIN"   ? FaultKind::kCouplingInversion
                 : kind == "CFID" ? FaultKind::kCouplingIdempotent
                                  : FaultKind::kCouplingState;
    fault.aggressor_row = static_cast<int>(number("arow"));
    fault.aggressor_bit = static_cast<int>(number("abit"));
    fault.row = static_cast<int>(number("vrow"));
    fault.bit = static_cast<int>(number("vbit"));
    if (fault.kind == FaultKind::kCouplingState) {
      fault.state = level("state");
    } else {
      fault.edge = edge("on", true);
    }
    if (fault.kind != FaultKind::kCouplingInversion) fault.value = level("value");
  } else if (kind == "ADF") {
    fault.row = static_cast<int>(number("row"));
    if (keys.count("maps")) {
      fault.kind = FaultKind::kAddressMaps;
      fault.other_row = static_cast<int>(number("maps"));
    } else {
      fault.kind = FaultKind::kAddressAlso;
      fault.other_row = static_cast<int>(number("also"));
      if (keys.count("read")) {
        const std::string combine = take("read");
        if (combine != "and" && combine != "or") {
          throw std::invalid_argument("read must be and or or in fault '" + text + "'");
        }
        fault.read_or = combine == "or";
      }
    }
  } else if (kind == "RET") {
    fault.kind = FaultKind::kRetention;
    fault.row = static_cast<int>(number("row"));
    fault.bit = static_cast<int>(number("bit"));
    fault.value = level("level");
    fault.cycles = number("cycles");
  } else if (kind == "RDF" || kind == "DRDF") {
    fault.kind = kind == "RDF" ? FaultKind::kReadDisturb : FaultKind::kDeceptiveReadDisturb;
    fault.row = static_cast<int>(number("row"));
    fault.bit = static_cast<int>(number("bit"));
  } else {
    throw std::invalid_argument("unknown fault kind '" + kind + "'");
  }
  if (!keys.empty()) {
    throw std::invalid_argument("unexpected field " + keys.begin()->first + " in fault '" + text +
                                "'");
  }
  return fault;
}

std::string to_string(const Fault& fault) {
  std::ostringstream text;
  text << kind_name(fault.kind, fault.value);
  switch (fault.kind) {
    case FaultKind::kStuckAt:
      text << " row=" << fault.row << " bit=" << fault.bit;
      break;
    case FaultKind::kTransition:
      text << " row=" << fault.row << " bit=" << fault.bit << " fail=" << edge_name(fault.edge);
      break;
    case FaultKind::kCouplingInversion:
    case FaultKind::kCouplingIdempotent:
    case FaultKind::kCouplingState:
      text << " arow=" << fault.aggressor_row << " abit=" << fault.aggressor_bit
           << " vrow=" << fault.row << " vbit=" << fault.bit;
      if (fault.kind == FaultKind::kCouplingState) {
        text << " state=" << fault.state;
      } else {
        text << " on=" << edge_name(fault.edge);
      }
      if (fault.kind != FaultKind::kCouplingInversion) text << " value=" << fault.value;
      break;
    case FaultKind::kAddressMaps:
      text << " row=" << fault.row << " maps=" << fault.other_row;
      break;
    case FaultKind::kAddressAlso:
      text << " row=" << fault.row << " also=" << fault.other_row
           << " read=" << (fault.read_or ? "or" : "and");
      break;
    case FaultKind::kRetention:
      text << " row=" << fault.row << " bit=" << fault.bit << " level=" << fault.value
           << " cycles=" << fault.cycles;
      break;
    case FaultKind::kReadDisturb:
    case FaultKind::kDeceptiveReadDisturb:
      text << " row=" << fault.row << " bit=" << fault.bit;
      break;
  }
  return text.str();
}

// MODEL

SramModel::SramModel(int depth, int width, uint64_t seed)
    : depth_(depth), width_(width), rows_(depth), last_write_(depth, 0) {
  if (depth <= 0 || width <= 0 || width > kSramMaxWidth) {
    throw std::invalid_argument("SRAM model of " + std::to_string(depth) + " x " +
                                std::to_string(width) + " is not supported");
  }
  uint64_t state = seed;
  for (RowBits& row : rows_) {
    for (uint64_t& word : row) word = splitmix64(state);
    row = mask(row);
  }
}

RowBits SramModel::mask(const RowBits& data) const {
  RowBits result = data;
  for (int word = 0; word < kSramRowWords; ++word) {
    const int low = word * 64;
    if (width_ <= low) {
      result[word] = 0;
    } else if (width_ < low + 64) {
      result[word] &= (uint64_t{1} << (width_ - low)) - 1;
    }
  }
  return result;
}

void SramModel::check_row(int row) const {
  if (row < 0 || row >= depth_) {
    throw std::out_of_range("row " + std::to_string(row) + " outside depth " +
                            std::to_string(depth_));
  }
}

void SramModel::check_cell(int row, int bit) const {
  check_row(row);
  if (bit < 0 || bit >= width_) {
    throw std::out_of_range("bit " + std::to_string(bit) + " outside width " +
                            std::to_string(width_));
  }
}

std::vector<int> SramModel::reached_rows(int addr) const {
  check_row(addr);
  std::vector<int> rows{addr};
  auto range = by_address_.equal_range(addr);
  for (auto entry = range.first; entry != range.second; ++entry) {
    const Fault& fault = faults_[entry->second];
    if (fault.kind == FaultKind::kAddressMaps) rows[0] = fault.other_row;
  }
  for (auto entry = range.first; entry != range.second; ++entry) {
    const Fault& fault = faults_[entry->second];
    if (fault.kind == FaultKind::kAddressAlso &&
        std::find(rows.begin(), rows.end(), fault.other_row) == rows.end()) {
      rows.push_back(fault.other_row);
    }
  }
  return rows;
}

bool SramModel::address_or(int addr) const {
  auto range = by_address_.equal_range(addr);
  for (auto entry = range.first; entry != range.second; ++entry) {
    const Fault& fault = faults_[entry->second];
    if (fault.kind == FaultKind::kAddressAlso && fault.read_or) return true;
  }
  return false;
}

bool SramModel::filter(int row, int bit, bool from, bool to) const {
  if (from == to) return from;
  auto range = by_row_.equal_range(row);
  for (auto entry = range.first; entry != range.second; ++entry) {
    const Fault& fault = faults_[entry->second];
    if (fault.bit != bit) continue;
    if (fault.kind == FaultKind::kStuckAt) return fault.value;
    if (fault.kind == FaultKind::kTransition &&
        ((fault.edge == Edge::kRise && to) || (fault.edge == Edge::kFall && !to))) {
      return from;
    }
  }
  return to;
}

bool SramModel::change(int row, int bit, bool value) {
  const bool from = row_bit(rows_[row], bit);
  const bool to = filter(row, bit, from, value);
  set_row_bit(rows_[row], bit, to);
  return from != to;
}

void SramModel::decay(int row, uint64_t cycle) {
  auto range = by_row_.equal_range(row);
  for (auto entry = range.first; entry != range.second; ++entry) {
    const Fault& fault = faults_[entry->second];
    if (fault.kind != FaultKind::kRetention) continue;
    const uint64_t start = std::max(last_write_[row], fault.injected);
    if (cycle > start && cycle - start > fault.cycles) change(row, fault.bit, fault.value);
  }
}

void SramModel::enforce_state_couplings() {
  for (size_t index : state_couplings_) {
    const Fault& fault = faults_[index];
    if (row_bit(rows_[fault.aggressor_row], fault.aggressor_bit) == fault.state) {
      change(fault.row, fault.bit, fault.value);
    }
  }
}

RowBits SramModel::read(int addr, uint64_t cycle) {
  ++reads_;
  const std::vector<int> rows = reached_rows(addr);
  for (int row : rows) decay(row, cycle);

  const bool combine_or = address_or(addr);
  RowBits result{};
  bool first = true;
  for (int row : rows) {
    RowBits seen = rows_[row];
    auto range = by_row_.equal_range(row);
    for (auto entry = range.first; entry != range.second; ++entry) {
      const Fault& fault = faults_[entry->second];
      if (fault.kind == FaultKind::kReadDisturb) {
        change(row, fault.bit, !row_bit(rows_[row], fault.bit));
        set_row_bit(seen, fault.bit, row_bit(rows_[row], fault.bit));
      } else if (fault.kind == FaultKind::kDeceptiveReadDisturb) {
        change(row, fault.bit, !row_bit(rows_[row], fault.bit));
      }
    }
    for (int word = 0; word < kSramRowWords; ++word) {
      if (first) {
        result[word] = seen[word];
      } else if (combine_or) {
        result[word] |= seen[word];
      } else {
        result[word] &= seen[word];
      }
    }
    first = false;
  }

  enforce_state_couplings();
  return result;
}

void SramModel::write(int addr, const RowBits& data, uint64_t cycle) {
  ++writes_;
  const std::vector<int> rows = reached_rows(addr);
  for (int row : rows) decay(row, cycle);

  // Store the data and note aggressor transitions
  const RowBits value = mask(data);
  struct Transition {
    int row;
    int bit;
    bool rising;
  };
  std::vector<Transition> transitions;
  for (int row : rows) {
    const RowBits before = rows_[row];
    for (int bit = 0; bit < width_; ++bit) change(row, bit, row_bit(value, bit));
    last_write_[row] = cycle;
    for (int word = 0; word < kSramRowWords; ++word) {
      uint64_t changed = before[word] ^ rows_[row][word];
      while (changed) {
        const int low = __builtin_ctzll(changed);
        changed &= changed - 1;
        const int bit = word * 64 + low;
        transitions.push_back({row, bit, row_bit(rows_[row], bit)});
      }
    }
  }

  // Transition couplings in injection order
  if (!transitions.empty() && !by_aggressor_.empty()) {
    std::vector<size_t> triggered;
    for (const Transition& transition : transitions) {
      auto range = by_aggressor_.equal_range(transition.row);
      for (auto entry = range.first; entry != range.second; ++entry) {
        const Fault& fault = faults_[entry->second];
        if (fault.aggressor_bit != transition.bit) continue;
        if (fault.edge == Edge::kAny || (fault.edge == Edge::kRise) == transition.rising) {
          triggered.push_back(entry->second);
        }
      }
    }
    std::sort(triggered.begin(), triggered.end());
    for (size_t index : triggered) {
      const Fault& fault = faults_[index];
      const bool target = fault.kind == FaultKind::kCouplingInversion
                              ? !row_bit(rows_[fault.row], fault.bit)
                              : fault.value;
      change(fault.row, fault.bit, target);
    }
  }

  enforce_state_couplings();
}

RowBits SramModel::read_during_write(int read_addr, int write_addr, const RowBits& data,
                                     uint64_t cycle) {
  const RowBits result = read(read_addr, cycle);
  write(write_addr, data, cycle);
  return result;
}

// FAULTS

void SramModel::inject(const Fault& fault_in, uint64_t cycle) {
  Fault fault = fault_in;
  fault.injected = cycle;
  if (is_cell_fault(fault.kind) || is_coupling(fault.kind)) check_cell(fault.row, fault.bit);
  if (is_coupling(fault.kind)) {
    check_cell(fault.aggressor_row, fault.aggressor_bit);
    if (fault.aggressor_row == fault.row && fault.aggressor_bit == fault.bit) {
      throw std::invalid_argument("coupling fault with the same aggressor and victim");
    }
  }
  if (fault.kind == FaultKind::kAddressMaps || fault.kind == FaultKind::kAddressAlso) {
    check_row(fault.row);
    check_row(fault.other_row);
    if (fault.row == fault.other_row) throw std::invalid_argument("address fault onto itself");
    if (fault.kind == FaultKind::kAddressMaps) {
      auto range = by_address_.equal_range(fault.row);
      for (auto entry = range.first; entry != range.second; ++entry) {
        if (faults_[entry->second].kind == FaultKind::kAddressMaps) {
          throw std::invalid_argument("second maps fault on row " + std::to_string(fault.row));
        }
      }
    }
  }

  const size_t index = faults_.size();
  faults_.push_back(fault);
  if (is_cell_fault(fault.kind) || is_coupling(fault.kind)) by_row_.emplace(fault.row, index);
  if (fault.kind == FaultKind::kCouplingInversion || fault.kind == FaultKind::kCouplingIdempotent) {
    by_aggressor_.emplace(fault.aggressor_row, index);
  }
  if (fault.kind == FaultKind::kCouplingState) state_couplings_.push_back(index);
  if (fault.kind == FaultKind::kAddressMaps || fault.kind == FaultKind::kAddressAlso) {
    by_address_.emplace(fault.row, index);
  }

  if (fault.kind == FaultKind::kStuckAt) set_row_bit(rows_[fault.row], fault.bit, fault.value);
  enforce_state_couplings();
}

void SramModel::clear_faults() {
  faults_.clear();
  by_row_.clear();
  by_aggressor_.clear();
  by_address_.clear();
  state_couplings_.clear();
}

RowBits SramModel::peek(int row) const {
  check_row(row);
  return rows_[row];
}

void SramModel::poke(int row, const RowBits& data, uint64_t cycle) {
  check_row(row);
  const RowBits value = mask(data);
  for (int bit = 0; bit < width_; ++bit) change(row, bit, row_bit(value, bit));
  last_write_[row] = cycle;
  enforce_state_couplings();
}

void SramModel::settle(uint64_t cycle) {
  for (const auto& entry : by_row_) {
    if (faults_[entry.second].kind == FaultKind::kRetention) decay(entry.first, cycle);
  }
  enforce_state_couplings();
}

}  // namespace tmb
