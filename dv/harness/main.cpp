#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "test_registry.h"

namespace tmb {

std::vector<TestCase>& test_cases() {
  static std::vector<TestCase> cases;
  return cases;
}

}  // namespace tmb

namespace {

struct Selection {
  std::string name;
  uint64_t seed;
};

void usage() {
  std::printf(
      "usage: tmb_harness [options] [TEST[:SEED] ...]\n"
      "  --list             list the tests\n"
      "  --suite FILE       run the tests of a list (lines: TEST SEED [BUILD])\n"
      "  --build NAME       this binary's build, which selects list lines that name one\n"
      "  --seed N           seed of tests named without one (default 1)\n"
      "  --log-dir DIR      folder for per-test logs (default .)\n"
      "  --openocd-dir DIR  OpenOCD configuration folder (default dv/openocd)\n"
      "  --timeout SECONDS  wall-clock limit per test (default 900)\n"
      "  --trace FILE       FST waveform of a single test, in a build with tracing\n"
      "  --no-fork          run tests in this process, for a debugger\n"
      "  +ARG               passed to the Verilator context\n");
}

const tmb::TestCase* find_test(const std::string& name) {
  for (const tmb::TestCase& test : tmb::test_cases()) {
    if (test.name == name) return &test;
  }
  return nullptr;
}

// Runs one test in the current process; 0 pass, 1 fail
std::string build_name = "any";

int run_test(const tmb::TestCase& test, uint64_t seed, const tmb::HarnessOptions& base) {
  tmb::HarnessOptions options = base;
  options.test = test.name;
  options.seed = seed;
  options.max_cycles = test.max_cycles;
  std::printf("RUN  %s seed=%llu build=%s\n", test.name.c_str(),
              static_cast<unsigned long long>(seed), build_name.c_str());
  std::fflush(stdout);

  std::string reason;
  uint64_t cycles = 0;
  bool passed = false;
  try {
    tmb::Harness harness(options);
    try {
      test.body(harness);
      harness.finish();
    } catch (const tmb::TestFailure&) {
    }
    cycles = harness.cycle();
    passed = !harness.failed();
    if (!passed) reason = harness.failures().front();
  } catch (const tmb::TestFailure& failure) {
    reason = failure.what();
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  }

  if (passed) {
    std::printf("PASS %s seed=%llu cycles=%llu\n", test.name.c_str(),
                static_cast<unsigned long long>(seed), static_cast<unsigned long long>(cycles));
  } else {
    const size_t newline = reason.find('\n');
    std::printf("FAIL %s seed=%llu cycles=%llu: %s\n", test.name.c_str(),
                static_cast<unsigned long long>(seed), static_cast<unsigned long long>(cycles),
                reason.substr(0, newline).c_str());
  }
  std::fflush(stdout);
  return passed ? 0 : 1;
}

// Runs one test in a child process, so an abort in the model counts as one failure
bool run_forked(const tmb::TestCase& test, uint64_t seed, const tmb::HarnessOptions& options,
                double timeout_seconds) {
  std::fflush(stdout);
  const pid_t child = fork();
  if (child < 0) {
    std::printf("FAIL %s seed=%llu: fork failed\n", test.name.c_str(),
                static_cast<unsigned long long>(seed));
    return false;
  }
  if (child == 0) {
    const int result = run_test(test, seed, options);
    std::fflush(stdout);
    _exit(result);
  }

  const auto deadline = std::chrono::steady_clock::now() +
                        std::chrono::milliseconds(static_cast<int64_t>(timeout_seconds * 1000));
  int status = 0;
  while (true) {
    const pid_t done = waitpid(child, &status, WNOHANG);
    if (done == child) break;
    if (std::chrono::steady_clock::now() > deadline) {
      kill(child, SIGKILL);
      waitpid(child, &status, 0);
      std::printf("FAIL %s seed=%llu: wall-clock limit of %.0f s exceeded\n", test.name.c_str(),
                  static_cast<unsigned long long>(seed), timeout_seconds);
      return false;
    }
    std::this_thread::sleep_for(std::chrono::milliseconds(20));
  }
  if (WIFEXITED(status) && WEXITSTATUS(status) <= 1) return WEXITSTATUS(status) == 0;
  std::printf("FAIL %s seed=%llu: test process %s %d\n", test.name.c_str(),
              static_cast<unsigned long long>(seed),
              WIFSIGNALED(status) ? "killed by signal" : "exited with status",
              WIFSIGNALED(status) ? WTERMSIG(status) : WEXITSTATUS(status));
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  tmb::HarnessOptions options;
  std::vector<Selection> selections;
  uint64_t default_seed = 1;
  double timeout_seconds = 900;
  bool fork_tests = true;
  std::vector<std::string> names;
  std::vector<std::string> suites;

  for (int index = 1; index < argc; ++index) {
    const std::string argument = argv[index];
    auto value = [&]() -> std::string {
      if (index + 1 >= argc) {
        std::printf("%s needs a value\n", argument.c_str());
        std::exit(2);
      }
      return argv[++index];
    };
    if (argument == "--list") {
      for (const tmb::TestCase& test : tmb::test_cases()) std::printf("%s\n", test.name.c_str());
      return 0;
    } else if (argument == "--suite") {
      suites.push_back(value());
    } else if (argument == "--build") {
      build_name = value();
    } else if (argument == "--seed") {
      default_seed = std::stoull(value());
    } else if (argument == "--log-dir") {
      options.log_dir = value();
    } else if (argument == "--openocd-dir") {
      options.openocd_dir = value();
    } else if (argument == "--timeout") {
      timeout_seconds = std::stod(value());
    } else if (argument == "--trace") {
      options.trace_file = value();
    } else if (argument == "--no-fork") {
      fork_tests = false;
    } else if (argument == "--help" || argument == "-h") {
      usage();
      return 0;
    } else if (!argument.empty() && argument[0] == '+') {
      options.plusargs.push_back(argument);
    } else if (!argument.empty() && argument[0] == '-') {
      std::printf("unknown option %s\n", argument.c_str());
      usage();
      return 2;
    } else {
      names.push_back(argument);
    }
  }

  // Test lists
  int failed = 0;
  for (const std::string& suite : suites) {
    std::ifstream file(suite);
    if (!file) {
      std::printf("FAIL suite %s: cannot be read\n", suite.c_str());
      ++failed;
      continue;
    }
    std::string line;
    while (std::getline(file, line)) {
      const size_t hash = line.find('#');
      if (hash != std::string::npos) line.resize(hash);
      std::istringstream fields(line);
      std::string name;
      std::string seed;
      std::string build;
      if (!(fields >> name)) continue;
      if (!(fields >> seed)) seed = std::to_string(default_seed);
      if (fields >> build && build != build_name) continue;
      selections.push_back({name, std::stoull(seed)});
    }
  }
  for (const std::string& name : names) {
    const size_t colon = name.find(':');
    if (colon == std::string::npos) {
      selections.push_back({name, default_seed});
    } else {
      selections.push_back({name.substr(0, colon), std::stoull(name.substr(colon + 1))});
    }
  }
  if (selections.empty() && failed == 0) {
    usage();
    return 2;
  }

  int passed = 0;
  for (const Selection& selection : selections) {
    const tmb::TestCase* test = find_test(selection.name);
    if (!test) {
      std::printf("FAIL %s: no such test\n", selection.name.c_str());
      ++failed;
      continue;
    }
    const bool ok = fork_tests ? run_forked(*test, selection.seed, options, timeout_seconds)
                               : run_test(*test, selection.seed, options) == 0;
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
