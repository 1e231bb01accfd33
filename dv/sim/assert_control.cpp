// Answers to the simulator runtime's assertion-control queries, kept until a control changes.
#include <cstdint>
#include <cstring>

#include "verilated.h"

// The runtime builds a control mask in a loop on each query, and the model queries two or three
// times at every evaluation of each assertion and cover point, which took about half of a test's
// processor time. The link sends the model's calls here (the linker's --wrap option), so each answer
// is asked of the runtime once. Every call from outside the runtime that can change the controls
// clears the answers. Inside it, only commandArgs changes them (+verilator+noassert).

extern "C" {
uint32_t __real__ZNK16VerilatedContext12assertCtlGetE23VerilatedAssertCtlQueryhh(
    const VerilatedContext* context, VerilatedAssertCtlQuery query, VerilatedAssertType_t type,
    VerilatedAssertDirectiveType_t directive);
void __real__ZN16VerilatedContextC1Ev(VerilatedContext* context);
void __real__ZN16VerilatedContext8assertOnEb(VerilatedContext* context, bool flag);
void __real__ZN16VerilatedContext11assertOnSetEhh(VerilatedContext* context, VerilatedAssertType_t types,
                                                  VerilatedAssertDirectiveType_t directives);
void __real__ZN16VerilatedContext13assertOnClearEhh(VerilatedContext* context, VerilatedAssertType_t types,
                                                    VerilatedAssertDirectiveType_t directives);
void __real__ZN16VerilatedContext9assertCtlEjhh(VerilatedContext* context, uint32_t control,
                                               VerilatedAssertType_t types,
                                               VerilatedAssertDirectiveType_t directives);
void __real__ZN16VerilatedContext11commandArgsEiPPKc(VerilatedContext* context, int argc, const char** argv);
void __real__ZN16VerilatedContext14commandArgsAddEiPPKc(VerilatedContext* context, int argc, const char** argv);
}

namespace {

// ANSWER TABLE
// Indexed by query, assertion type and directive type, for the types below 8 that the model uses
constexpr unsigned kQueryCount = 5;
constexpr unsigned kTypeBits = 3;
constexpr unsigned kTableSize = kQueryCount << (2 * kTypeBits);
constexpr uint32_t kUnknown = ~0u;

const VerilatedContext* answered_context = nullptr;
uint32_t answers[kTableSize];

void forget() {
  answered_context = nullptr;
}

}  // namespace

extern "C" {

uint32_t __wrap__ZNK16VerilatedContext12assertCtlGetE23VerilatedAssertCtlQueryhh(
    const VerilatedContext* context, VerilatedAssertCtlQuery query, VerilatedAssertType_t type,
    VerilatedAssertDirectiveType_t directive) {
  const unsigned index = (static_cast<unsigned>(query) << (2 * kTypeBits)) | (type << kTypeBits) | directive;
  const bool tabled = ((type | directive) >> kTypeBits) == 0 && index < kTableSize;
  if (tabled && context == answered_context && answers[index] != kUnknown) return answers[index];

  const uint32_t value =
      __real__ZNK16VerilatedContext12assertCtlGetE23VerilatedAssertCtlQueryhh(context, query, type, directive);
  if (tabled && value != kUnknown) {
    if (context != answered_context) {
      std::memset(answers, 0xff, sizeof(answers));
      answered_context = context;
    }
    answers[index] = value;
  }
  return value;
}

// CONTROL CHANGES
void __wrap__ZN16VerilatedContextC1Ev(VerilatedContext* context) {
  forget();
  __real__ZN16VerilatedContextC1Ev(context);
}

void __wrap__ZN16VerilatedContext8assertOnEb(VerilatedContext* context, bool flag) {
  forget();
  __real__ZN16VerilatedContext8assertOnEb(context, flag);
}

void __wrap__ZN16VerilatedContext11assertOnSetEhh(VerilatedContext* context, VerilatedAssertType_t types,
                                                  VerilatedAssertDirectiveType_t directives) {
  forget();
  __real__ZN16VerilatedContext11assertOnSetEhh(context, types, directives);
}

void __wrap__ZN16VerilatedContext13assertOnClearEhh(VerilatedContext* context, VerilatedAssertType_t types,
                                                    VerilatedAssertDirectiveType_t directives) {
  forget();
  __real__ZN16VerilatedContext13assertOnClearEhh(context, types, directives);
}

void __wrap__ZN16VerilatedContext9assertCtlEjhh(VerilatedContext* context, uint32_t control,
                                               VerilatedAssertType_t types,
                                               VerilatedAssertDirectiveType_t directives) {
  forget();
  __real__ZN16VerilatedContext9assertCtlEjhh(context, control, types, directives);
}

void __wrap__ZN16VerilatedContext11commandArgsEiPPKc(VerilatedContext* context, int argc, const char** argv) {
  forget();
  __real__ZN16VerilatedContext11commandArgsEiPPKc(context, argc, argv);
}

void __wrap__ZN16VerilatedContext14commandArgsAddEiPPKc(VerilatedContext* context, int argc, const char** argv) {
  forget();
  __real__ZN16VerilatedContext14commandArgsAddEiPPKc(context, argc, argv);
}
}
