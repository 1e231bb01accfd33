#include "sram_registry.h"

#include <algorithm>
#include <cctype>
#include <cstring>
#include <exception>
#include <sstream>

#include "svdpi.h"

// The harness build checks the definitions below against the header that Verilator writes
#ifdef TMB_CHECK_DPI
#include "Vtmb_harness_top__Dpi.h"
#endif

namespace tmb {

namespace {

constexpr int kSlotsPerNode = 4;

uint64_t path_hash(const std::string& path) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (unsigned char character : path) {
    hash ^= character;
    hash *= 0x100000001B3ull;
  }
  return hash;
}

std::string lower(std::string text) {
  std::transform(text.begin(), text.end(), text.begin(),
                 [](unsigned char character) { return std::tolower(character); });
  return text;
}

// Index of one scope name: "gen_node[3]", "gen_node__BRA__3__KET__" or a trailing number
bool scope_index(const std::string& scope, std::string& name, int& index) {
  const size_t bracket = scope.find('[');
  if (bracket != std::string::npos) {
    name = scope.substr(0, bracket);
    index = std::atoi(scope.c_str() + bracket + 1);
    return true;
  }
  const size_t escaped = scope.find("__BRA__");
  if (escaped != std::string::npos) {
    name = scope.substr(0, escaped);
    index = std::atoi(scope.c_str() + escaped + 7);
    return true;
  }
  size_t digits = scope.size();
  while (digits > 0 && std::isdigit(static_cast<unsigned char>(scope[digits - 1]))) --digits;
  if (digits == scope.size() || digits == 0) return false;
  name = scope.substr(0, digits);
  index = std::atoi(scope.c_str() + digits);
  return true;
}

}  // namespace

SramRegistry& SramRegistry::get() {
  static SramRegistry registry;
  return registry;
}

void SramRegistry::reset(uint64_t seed) {
  seed_ = seed;
  cycle_ = 0;
  instances_.clear();
  errors_.clear();
}

int SramRegistry::add(const std::string& path, int depth, int width, bool two_port) {
  auto instance = std::make_unique<SramInstance>();
  instance->path = path;
  instance->depth = depth;
  instance->width = width;
  instance->two_port = two_port;
  instance->model = std::make_unique<SramModel>(depth, width, seed_ ^ path_hash(path));
  instances_.push_back(std::move(instance));
  return static_cast<int>(instances_.size() - 1);
}

bool SramRegistry::map_instances(std::string& message) {
  std::ostringstream problems;
  for (auto& instance : instances_) {
    instance->node = -1;
    instance->slot = -1;
    instance->spare = false;
    std::istringstream scopes(instance->path);
    std::string scope;
    while (std::getline(scopes, scope, '.')) {
      std::string name;
      int index = 0;
      const std::string low = lower(scope);
      if (instance->slot >= 0 && low.find("spare") != std::string::npos) instance->spare = true;
      if (!scope_index(low, name, index)) continue;
      if (instance->node < 0 && name.find("node") != std::string::npos) {
        instance->node = index;
      } else if (instance->slot < 0 && (name.find("slot") != std::string::npos ||
                                        name.find("slice") != std::string::npos)) {
        instance->slot = index;
      } else if (instance->node < 0 && instance->slot < 0 &&
                 name.find("array") != std::string::npos) {
        instance->node = index / kSlotsPerNode;
        instance->slot = index % kSlotsPerNode;
      }
    }
    if (instance->node < 0 || instance->slot < 0) {
      problems << "no node or slot index in " << instance->path << "\n";
    }
  }
  for (size_t first = 0; first < instances_.size(); ++first) {
    for (size_t second = first + 1; second < instances_.size(); ++second) {
      const SramInstance& a = *instances_[first];
      const SramInstance& b = *instances_[second];
      if (a.node >= 0 && a.slot >= 0 && a.node == b.node && a.slot == b.slot &&
          a.spare == b.spare) {
        problems << "two RAMs for one place: " << a.path << " and " << b.path << "\n";
      }
    }
  }
  message = problems.str();
  return message.empty();
}

SramInstance* SramRegistry::find(int node, int slot, bool spare) {
  for (auto& instance : instances_) {
    if (instance->node == node && instance->slot == slot && instance->spare == spare) {
      return instance.get();
    }
  }
  return nullptr;
}

void SramRegistry::note_error(const std::string& message) {
  if (errors_.size() < 100) errors_.push_back(message);
}

}  // namespace tmb

// DPI ENTRY POINTS

namespace {

constexpr int kDpiWords = 5;  // 160 bits, matching DPI_BITS of the RAM package

tmb::RowBits from_dpi(const svBitVecVal* data) {
  tmb::RowBits row{};
  for (int word = 0; word < kDpiWords; ++word) {
    row[word / 2] |= static_cast<uint64_t>(data[word]) << (32 * (word % 2));
  }
  return row;
}

void to_dpi(const tmb::RowBits& row, svBitVecVal* data) {
  for (int word = 0; word < kDpiWords; ++word) {
    data[word] = static_cast<svBitVecVal>(row[word / 2] >> (32 * (word % 2)));
  }
}

tmb::SramInstance* instance_of(int handle) {
  tmb::SramRegistry& registry = tmb::SramRegistry::get();
  if (handle < 0 || static_cast<size_t>(handle) >= registry.size()) {
    registry.note_error("RAM access with unknown handle " + std::to_string(handle));
    return nullptr;
  }
  return &registry.at(handle);
}

}  // namespace

extern "C" int tmb_ram_register(const char* path, int depth, int width, int two_port) {
  try {
    return tmb::SramRegistry::get().add(path, depth, width, two_port != 0);
  } catch (const std::exception& error) {
    tmb::SramRegistry::get().note_error(std::string(path) + ": " + error.what());
    return -1;
  }
}

extern "C" void tmb_ram_read(int handle, int addr, svBitVecVal* data) {
  std::memset(data, 0, sizeof(svBitVecVal) * kDpiWords);
  tmb::SramInstance* instance = instance_of(handle);
  if (!instance) return;
  try {
    const tmb::RowBits row = instance->model->read(addr, tmb::SramRegistry::get().cycle());
    to_dpi(row, data);
    if (tmb::SramRegistry::get().record) {
      tmb::SramAccess access;
      access.cycle = tmb::SramRegistry::get().cycle();
      access.read = true;
      access.read_addr = addr;
      access.read_data = row;
      instance->accesses.push_back(access);
    }
  } catch (const std::exception& error) {
    tmb::SramRegistry::get().note_error(instance->path + " read: " + error.what());
  }
}

extern "C" void tmb_ram_write(int handle, int addr, const svBitVecVal* data) {
  tmb::SramInstance* instance = instance_of(handle);
  if (!instance) return;
  try {
    instance->model->write(addr, from_dpi(data), tmb::SramRegistry::get().cycle());
    if (tmb::SramRegistry::get().record) {
      tmb::SramAccess access;
      access.cycle = tmb::SramRegistry::get().cycle();
      access.write = true;
      access.write_addr = addr;
      access.write_data = from_dpi(data);
      instance->accesses.push_back(access);
    }
  } catch (const std::exception& error) {
    tmb::SramRegistry::get().note_error(instance->path + " write: " + error.what());
  }
}

extern "C" void tmb_ram_read_write(int handle, int read_addr, int write_addr,
                                   const svBitVecVal* write_data, svBitVecVal* read_data) {
  std::memset(read_data, 0, sizeof(svBitVecVal) * kDpiWords);
  tmb::SramInstance* instance = instance_of(handle);
  if (!instance) return;
  try {
    const tmb::RowBits row = instance->model->read_during_write(read_addr, write_addr, from_dpi(write_data),
                                                                tmb::SramRegistry::get().cycle());
    to_dpi(row, read_data);
    if (tmb::SramRegistry::get().record) {
      tmb::SramAccess access;
      access.cycle = tmb::SramRegistry::get().cycle();
      access.read = true;
      access.read_addr = read_addr;
      access.read_data = row;
      access.write = true;
      access.write_addr = write_addr;
      access.write_data = from_dpi(write_data);
      instance->accesses.push_back(access);
    }
  } catch (const std::exception& error) {
    tmb::SramRegistry::get().note_error(instance->path + " read-during-write: " + error.what());
  }
}
