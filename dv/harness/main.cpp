#include <fcntl.h>
#include <signal.h>
#include <sys/file.h>
#include <sys/resource.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <filesystem>
#include <fstream>
#include <map>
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

struct Outcome {
  bool passed = false;
  uint64_t cycles = 0;
  std::string reason;
  double seconds = 0;
  double cpu_seconds = 0;
};

void usage() {
  std::printf(
      "usage: tmb_harness [options] [TEST[:SEED] ...]\n"
      "  --list             list the tests\n"
      "  --suite FILE       run the tests of a list (lines: TEST SEED [BUILD])\n"
      "  --known FILE       tests known to fail (lines: TEST BUILD|any REASON)\n"
      "  --build NAME       this binary's build, which selects list lines that name one\n"
      "  --seed N           seed of tests named without one (default 1)\n"
      "  --jobs N           tests run at once, each with its output in the log folder (default 1)\n"
      "  --job-tokens DIR   share the N places with every runner given the same folder\n"
      "  --log-dir DIR      folder for per-test logs (default .)\n"
      "  --openocd-dir DIR  OpenOCD configuration folder (default dv/openocd)\n"
      "  --timeout SECONDS  wall-clock limit per test (default 900)\n"
      "  --trace FILE       FST waveform of a single test, in a build with tracing\n"
      "  --no-fork          run tests in this process, for a debugger\n"
      "  --no-ram-map       leave the RAM map empty, as the gate-level harness has it\n"
      "  +ARG               passed to the Verilator context\n");
}

const tmb::TestCase* find_test(const std::string& name) {
  for (const tmb::TestCase& test : tmb::test_cases()) {
    if (test.name == name) return &test;
  }
  return nullptr;
}

std::string build_name = "any";

// Runs one test in the current process
Outcome run_test(const tmb::TestCase& test, uint64_t seed, const tmb::HarnessOptions& base) {
  tmb::HarnessOptions options = base;
  options.test = test.name;
  options.seed = seed;
  options.max_cycles = test.max_cycles;
  options.coverage_file = options.log_dir + "/" + test.name + "_" + std::to_string(seed) + ".dat";
  std::printf("RUN  %s seed=%llu build=%s\n", test.name.c_str(), static_cast<unsigned long long>(seed),
              build_name.c_str());
  std::fflush(stdout);

  Outcome outcome;
  try {
    tmb::Harness harness(options);
    try {
      test.body(harness);
      harness.finish();
    } catch (const tmb::TestFailure&) {
    }
    outcome.cycles = harness.cycle();
    outcome.passed = !harness.failed();
    if (!outcome.passed) outcome.reason = harness.failures().front();
  } catch (const tmb::TestFailure& failure) {
    outcome.reason = failure.what();
  } catch (const std::exception& error) {
    outcome.reason = std::string("exception: ") + error.what();
  }
  const size_t newline = outcome.reason.find('\n');
  if (newline != std::string::npos) outcome.reason.resize(newline);
  return outcome;
}

// KNOWN FAILURES
struct Known {
  std::map<std::string, std::string> reasons;  // test name to reason, for this build

  bool read(const std::string& path) {
    std::ifstream file(path);
    if (!file) return false;
    std::string line;
    while (std::getline(file, line)) {
      const size_t hash = line.find('#');
      if (hash != std::string::npos) line.resize(hash);
      std::istringstream fields(line);
      std::string name;
      std::string build;
      if (!(fields >> name >> build)) continue;
      std::string reason;
      std::getline(fields, reason);
      const size_t start = reason.find_first_not_of(" \t");
      reason = start == std::string::npos ? std::string("no reason given") : reason.substr(start);
      if (build == "any" || build == build_name) reasons[name] = reason;
    }
    return true;
  }
};

// RESULT LINES
struct Tally {
  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  int known_passed = 0;
};

void report(const Selection& selection, const Outcome& outcome, const Known& known, Tally& tally) {
  const auto listed = known.reasons.find(selection.name);
  const unsigned long long seed = selection.seed;
  const unsigned long long cycles = outcome.cycles;
  if (listed == known.reasons.end()) {
    if (outcome.passed) {
      std::printf("PASS %s seed=%llu cycles=%llu wall=%.1fs cpu=%.1fs\n", selection.name.c_str(), seed, cycles,
                  outcome.seconds, outcome.cpu_seconds);
      tally.passed++;
    } else {
      std::printf("FAIL %s seed=%llu cycles=%llu wall=%.1fs cpu=%.1fs: %s\n", selection.name.c_str(), seed, cycles,
                  outcome.seconds, outcome.cpu_seconds, outcome.reason.c_str());
      tally.failed++;
    }
  } else if (outcome.passed) {
    std::printf("XPASS %s seed=%llu cycles=%llu wall=%.1fs cpu=%.1fs: listed as known failing (%s)\n",
                selection.name.c_str(), seed, cycles, outcome.seconds, outcome.cpu_seconds, listed->second.c_str());
    tally.passed++;
    tally.known_passed++;
  } else {
    std::printf("XFAIL %s seed=%llu cycles=%llu wall=%.1fs cpu=%.1fs: %s [known: %s]\n", selection.name.c_str(), seed,
                cycles, outcome.seconds, outcome.cpu_seconds, outcome.reason.c_str(), listed->second.c_str());
    tally.known_failed++;
  }
  std::fflush(stdout);
}

// CHILD PROCESSES
// A child writes its outcome to a pipe, so an abort in the model costs one test and not the run
struct Child {
  pid_t pid = -1;
  int pipe = -1;
  Selection selection;
  std::chrono::steady_clock::time_point started;
  std::chrono::steady_clock::time_point deadline;
  std::string log;
};

Child start_child(const tmb::TestCase& test, const Selection& selection, const tmb::HarnessOptions& options,
                  double timeout_seconds, bool to_log) {
  Child child;
  child.selection = selection;
  child.started = std::chrono::steady_clock::now();
  child.deadline = child.started +
                   std::chrono::milliseconds(static_cast<int64_t>(timeout_seconds * 1000));
  if (to_log) child.log = options.log_dir + "/" + test.name + "_" + std::to_string(selection.seed) + ".log";
  int fds[2];
  if (pipe(fds) != 0) return child;
  std::fflush(stdout);
  child.pid = fork();
  if (child.pid < 0) {
    close(fds[0]);
    close(fds[1]);
    return child;
  }
  if (child.pid == 0) {
    close(fds[0]);
    if (to_log) {
      const int file = open(child.log.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
      if (file >= 0) {
        dup2(file, 1);
        dup2(file, 2);
        close(file);
      }
    }
    const Outcome outcome = run_test(test, selection.seed, options);
    std::fflush(stdout);
    const std::string text = std::string(outcome.passed ? "1" : "0") + " " + std::to_string(outcome.cycles) + " " +
                             outcome.reason;
    if (write(fds[1], text.data(), text.size()) < 0) _exit(3);
    close(fds[1]);
    _exit(0);
  }
  close(fds[1]);
  child.pipe = fds[0];
  return child;
}

Outcome finish_child(Child& child, int status, const rusage& usage, bool killed, double timeout_seconds) {
  std::string text;
  char buffer[512];
  ssize_t count;
  while ((count = read(child.pipe, buffer, sizeof buffer)) > 0) text.append(buffer, static_cast<size_t>(count));
  close(child.pipe);
  Outcome outcome;
  if (killed) {
    char message[96];
    std::snprintf(message, sizeof message, "wall-clock limit of %.0f s exceeded", timeout_seconds);
    outcome.reason = message;
  } else if (!WIFEXITED(status) || WEXITSTATUS(status) != 0 || text.empty()) {
    outcome.reason = std::string("test process ") + (WIFSIGNALED(status) ? "killed by signal " : "exited with status ") +
                     std::to_string(WIFSIGNALED(status) ? WTERMSIG(status) : WEXITSTATUS(status));
  } else {
    std::istringstream fields(text);
    std::string passed;
    fields >> passed >> outcome.cycles;
    std::getline(fields, outcome.reason);
    if (!outcome.reason.empty() && outcome.reason[0] == ' ') outcome.reason.erase(0, 1);
    outcome.passed = passed == "1";
  }
  if (!outcome.passed && !child.log.empty()) outcome.reason += " (log " + child.log + ")";
  outcome.seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - child.started).count();
  outcome.cpu_seconds = static_cast<double>(usage.ru_utime.tv_sec + usage.ru_stime.tv_sec) +
                        static_cast<double>(usage.ru_utime.tv_usec + usage.ru_stime.tv_usec) / 1e6;
  return outcome;
}

// JOB TOKENS
// Runners of both builds started together share their places through locked files, so neither build
// leaves cores idle while the other still has tests waiting. A child holds its token until it exits.
int take_token(const std::string& folder, int jobs) {
  for (int index = 0; index < jobs; index++) {
    const std::string path = folder + "/token-" + std::to_string(index);
    const int file = open(path.c_str(), O_RDWR | O_CREAT | O_CLOEXEC, 0644);
    if (file < 0) continue;
    if (flock(file, LOCK_EX | LOCK_NB) == 0) return file;
    close(file);
  }
  return -1;
}

void run_children(const std::vector<Selection>& selections, const tmb::HarnessOptions& options,
                  double timeout_seconds, int jobs, const std::string& token_folder, const Known& known,
                  Tally& tally) {
  std::deque<Selection> queue(selections.begin(), selections.end());
  std::vector<Child> running;
  const bool to_log = jobs > 1;
  while (!queue.empty() || !running.empty()) {
    while (!queue.empty() && static_cast<int>(running.size()) < jobs) {
      int token = -1;
      if (!token_folder.empty()) {
        token = take_token(token_folder, jobs);
        if (token < 0) break;
      }
      const Selection selection = queue.front();
      queue.pop_front();
      const tmb::TestCase* test = find_test(selection.name);
      if (!test) {
        if (token >= 0) close(token);
        report(selection, Outcome{false, 0, "no such test"}, known, tally);
        continue;
      }
      Child child = start_child(*test, selection, options, timeout_seconds, to_log);
      if (token >= 0) close(token);
      if (child.pid < 0) {
        report(selection, Outcome{false, 0, "fork failed"}, known, tally);
        continue;
      }
      running.push_back(child);
    }
    bool progress = false;
    for (size_t index = 0; index < running.size();) {
      Child& child = running[index];
      int status = 0;
      rusage usage{};
      const pid_t done = wait4(child.pid, &status, WNOHANG, &usage);
      bool killed = false;
      if (done != child.pid && std::chrono::steady_clock::now() > child.deadline) {
        kill(child.pid, SIGKILL);
        wait4(child.pid, &status, 0, &usage);
        killed = true;
      } else if (done != child.pid) {
        index++;
        continue;
      }
      report(child.selection, finish_child(child, status, usage, killed, timeout_seconds), known, tally);
      running.erase(running.begin() + static_cast<long>(index));
      progress = true;
    }
    if (!progress) std::this_thread::sleep_for(std::chrono::milliseconds(20));
  }
}

}  // namespace

int main(int argc, char** argv) {
  tmb::HarnessOptions options;
  std::vector<Selection> selections;
  uint64_t default_seed = 1;
  double timeout_seconds = 900;
  bool fork_tests = true;
  int jobs = 1;
  std::string token_folder;
  std::vector<std::string> names;
  std::vector<std::string> suites;
  std::vector<std::string> known_files;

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
    } else if (argument == "--known") {
      known_files.push_back(value());
    } else if (argument == "--build") {
      build_name = value();
    } else if (argument == "--seed") {
      default_seed = std::stoull(value());
    } else if (argument == "--jobs") {
      jobs = std::max(1, std::stoi(value()));
    } else if (argument == "--job-tokens") {
      token_folder = value();
    } else if (argument == "--log-dir") {
      options.log_dir = value();
      std::filesystem::create_directories(options.log_dir);
    } else if (argument == "--openocd-dir") {
      options.openocd_dir = value();
    } else if (argument == "--timeout") {
      timeout_seconds = std::stod(value());
    } else if (argument == "--trace") {
      options.trace_file = value();
    } else if (argument == "--no-fork") {
      fork_tests = false;
    } else if (argument == "--no-ram-map") {
      options.ram_map = false;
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
  Tally tally;
  for (const std::string& suite : suites) {
    std::ifstream file(suite);
    if (!file) {
      std::printf("FAIL suite %s: cannot be read\n", suite.c_str());
      ++tally.failed;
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
  Known known;
  for (const std::string& path : known_files) {
    if (!known.read(path)) {
      std::printf("FAIL known-failure list %s: cannot be read\n", path.c_str());
      ++tally.failed;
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
  // A list may hold no test for this build
  if (names.empty() && suites.empty()) {
    usage();
    return 2;
  }

  if (fork_tests) {
    run_children(selections, options, timeout_seconds, jobs, token_folder, known, tally);
  } else {
    for (const Selection& selection : selections) {
      const tmb::TestCase* test = find_test(selection.name);
      report(selection, test ? run_test(*test, selection.seed, options) : Outcome{false, 0, "no such test"}, known,
             tally);
    }
  }
  if (!known_files.empty()) {
    std::printf("%d known failures, %d known-failing tests passed\n", tally.known_failed, tally.known_passed);
  }
  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
