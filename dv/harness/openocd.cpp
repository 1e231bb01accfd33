#include <arpa/inet.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <poll.h>
#include <signal.h>
#include <sys/socket.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cerrno>
#include <chrono>
#include <cstring>
#include <fstream>
#include <sstream>

#include "harness.h"
#include "tap_driver.h"

namespace tmb {

namespace {

// Closes a descriptor and ends a child process on every path out, including a failed test
struct Cleanup {
  int listener = -1;
  int client = -1;
  pid_t child = -1;
  ~Cleanup() {
    if (client >= 0) close(client);
    if (listener >= 0) close(listener);
    if (child > 0) {
      kill(child, SIGKILL);
      waitpid(child, nullptr, 0);
    }
  }
};

std::string read_text(const std::string& path) {
  std::ifstream file(path);
  std::stringstream text;
  text << file.rdbuf();
  return text.str();
}

}  // namespace

// REMOTE BITBANG SERVER
// Simulation time moves only when a command arrives: each pin write first advances half a TCK
// period, so TCK never exceeds 50 MHz however fast OpenOCD sends.

bool Harness::run_openocd(const std::vector<std::string>& commands, double timeout_seconds,
                          std::string& output, std::string& reason) {
  Cleanup cleanup;
  output.clear();

  // Listening socket on a free loopback port
  cleanup.listener = socket(AF_INET, SOCK_STREAM, 0);
  if (cleanup.listener < 0) {
    reason = std::string("socket: ") + std::strerror(errno);
    return false;
  }
  sockaddr_in address{};
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = 0;
  socklen_t length = sizeof(address);
  if (bind(cleanup.listener, reinterpret_cast<sockaddr*>(&address), sizeof(address)) != 0 ||
      listen(cleanup.listener, 1) != 0 ||
      getsockname(cleanup.listener, reinterpret_cast<sockaddr*>(&address), &length) != 0) {
    reason = std::string("listen on loopback: ") + std::strerror(errno);
    return false;
  }
  const int port = ntohs(address.sin_port);

  // OpenOCD as a child with its output in the log folder
  const std::string log_path = options_.log_dir + "/" + options_.test + "_openocd.log";
  std::vector<std::string> arguments{"openocd", "-s", options_.openocd_dir, "-f", "tmb.cfg",
                                     "-c", "remote_bitbang port " + std::to_string(port),
                                     "-f", "tmb_tap.tcl"};
  for (const std::string& command : commands) {
    arguments.push_back("-c");
    arguments.push_back(command);
  }
  std::string command_line;
  for (const std::string& argument : arguments) command_line += " '" + argument + "'";
  note("openocd" + command_line.substr(command_line.find(' ', 1)));

  std::fflush(stdout);
  cleanup.child = fork();
  if (cleanup.child < 0) {
    reason = std::string("fork: ") + std::strerror(errno);
    return false;
  }
  if (cleanup.child == 0) {
    const int log = open(log_path.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (log >= 0) {
      dup2(log, STDOUT_FILENO);
      dup2(log, STDERR_FILENO);
    }
    std::vector<char*> argv;
    for (std::string& argument : arguments) argv.push_back(argument.data());
    argv.push_back(nullptr);
    execvp("openocd", argv.data());
    std::fprintf(stderr, "cannot run openocd: %s\n", std::strerror(errno));
    _exit(127);
  }

  // Serve until OpenOCD exits
  const auto deadline = std::chrono::steady_clock::now() +
                        std::chrono::milliseconds(static_cast<int64_t>(timeout_seconds * 1000));
  TapState state = TapState::kTestLogicReset;
  bool state_known = false;
  int tms_high = 0;
  bool tck = false;
  bool tms = false;
  bool tdi = false;
  int status = 0;
  bool exited = false;
  bool timed_out = false;
  char buffer[4096];
  std::string reply;

  while (!exited) {
    if (std::chrono::steady_clock::now() > deadline) {
      timed_out = true;
      break;
    }
    const pid_t done = waitpid(cleanup.child, &status, WNOHANG);
    if (done == cleanup.child) {
      exited = true;
      cleanup.child = -1;
      break;
    }

    pollfd poll_entry{};
    poll_entry.fd = cleanup.client >= 0 ? cleanup.client : cleanup.listener;
    poll_entry.events = POLLIN;
    if (poll(&poll_entry, 1, 20) <= 0) continue;

    if (cleanup.client < 0) {
      cleanup.client = accept(cleanup.listener, nullptr, nullptr);
      continue;
    }
    const ssize_t received = read(cleanup.client, buffer, sizeof(buffer));
    if (received <= 0) {
      close(cleanup.client);
      cleanup.client = -1;
      continue;
    }

    reply.clear();
    for (ssize_t index = 0; index < received; ++index) {
      const char command = buffer[index];
      if (command >= '0' && command <= '7') {
        const bool next_tck = command & 4;
        advance_ps(tck_half_ps());
        if (next_tck && !tck) {
          state = tap_next(state, command & 2);
          tms_high = (command & 2) ? tms_high + 1 : 0;
          if (tms_high >= 5) state_known = true;
        }
        tck = next_tck;
        tms = command & 2;
        tdi = command & 1;
        set_tap(tck, tms, tdi);
      } else if (command == 'R') {
        if (state_known && tap().check_tdo_enable && !tck) {
          const bool shifting = state == TapState::kShiftDr || state == TapState::kShiftIr;
          if (tdo_enable() != shifting) {
            check(false, std::string("tdo_enable is ") + (shifting ? "low" : "high") + " in " +
                             tap_state_name(state) + " under OpenOCD");
          }
        }
        reply.push_back(tdo() ? '1' : '0');
      } else if (command >= 'r' && command <= 'u') {
        const bool trst = (command - 'r') & 2;
        set_trst_n(!trst);
        if (trst) {
          state = TapState::kTestLogicReset;
          state_known = true;
        }
        advance_ps(tck_half_ps());
      } else if (command == 'z' || command == 'Z') {
        advance_ps(command == 'z' ? 1000000 : 10000000);
      } else if (command == 'Q') {
        close(cleanup.client);
        cleanup.client = -1;
        break;
      } else if (command != 'B' && command != 'b' && command != '\n' && command != '\r') {
        check(false, std::string("unknown remote_bitbang command '") + command + "'");
      }
    }
    if (!reply.empty() && cleanup.client >= 0) {
      size_t sent = 0;
      while (sent < reply.size()) {
        const ssize_t written = write(cleanup.client, reply.data() + sent, reply.size() - sent);
        if (written <= 0) break;
        sent += static_cast<size_t>(written);
      }
    }
  }

  tap().forget_state();
  output = read_text(log_path);
  if (timed_out) {
    reason = "openocd did not finish within " + std::to_string(timeout_seconds) + " s";
    return false;
  }
  if (!WIFEXITED(status) || WEXITSTATUS(status) != 0) {
    reason = WIFEXITED(status) ? "openocd exited with status " + std::to_string(WEXITSTATUS(status))
                               : "openocd ended by a signal";
    return false;
  }
  return true;
}

}  // namespace tmb
