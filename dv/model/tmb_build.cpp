#include "tmb_build.h"

#include <stdexcept>

namespace tmb {

BuildConfig BuildConfig::large() {
  BuildConfig config;
  config.name = "large";
  config.nodes = 16;
  config.slot = {
      {true, 64, 6, 64, 1, true, 0},
      {true, 64, 6, 64, 1, true, 1},
      {false, 4096, 12, 144, 2, false, 0, true},
      {false, 256, 8, 16, 1, false, 0},
  };
  config.rf_lanes = 16;
  config.rf_elements = 64;
  config.vector_words = 4;
  config.budget_reset = 2048;
  return config;
}

BuildConfig BuildConfig::small() {
  BuildConfig config;
  config.name = "small";
  config.nodes = 4;
  config.slot = {
      {true, 64, 6, 32, 1, true, 0},
      {true, 64, 6, 32, 1, true, 1},
      {false, 1024, 10, 72, 2, false, 0, true},
      {true, 128, 7, 16, 2, false, 0},
  };
  config.rf_lanes = 4;
  config.rf_elements = 16;
  config.vector_words = 1;
  config.budget_reset = 512;
  return config;
}

BuildConfig BuildConfig::by_name(const std::string& name) {
  if (name == "large") return large();
  if (name == "small") return small();
  throw std::runtime_error("unknown build " + name);
}

}  // namespace tmb
