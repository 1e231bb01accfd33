#ifndef TMB_TEST_REGISTRY_H
#define TMB_TEST_REGISTRY_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"

namespace tmb {

struct TestCase {
  std::string name;
  uint64_t max_cycles;
  std::function<void(Harness&)> body;
};

std::vector<TestCase>& test_cases();

struct TestRegistration {
  TestRegistration(const char* name, uint64_t max_cycles, std::function<void(Harness&)> body) {
    test_cases().push_back({name, max_cycles, std::move(body)});
  }
};

}  // namespace tmb

// Defines a test with its watchdog budget in clk cycles; the body sees `harness`
#define TMB_TEST(name, max_cycles)                                                        \
  static void tmb_test_##name(tmb::Harness& harness);                                     \
  static const tmb::TestRegistration tmb_registration_##name(#name, max_cycles, tmb_test_##name); \
  static void tmb_test_##name(tmb::Harness& harness)

#endif
