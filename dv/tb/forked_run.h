#pragma once

#include <fcntl.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cstdio>
#include <filesystem>
#include <functional>
#include <string>
#include <system_error>
#include <type_traits>

#include "harness.h"

namespace qh {

// a child process must not write into the parent's trace file
inline void discard_trace(Harness& h) {
  if (h.options().trace.empty()) return;
  const int null = open("/dev/null", O_WRONLY);
  for (const auto& entry : std::filesystem::directory_iterator("/proc/self/fd")) {
    std::error_code error;
    const auto target = std::filesystem::read_symlink(entry.path(), error);
    if (!error && std::filesystem::equivalent(target, h.options().trace, error))
      dup2(null, std::stoi(entry.path().filename().string()));
  }
}

// A run that shares the simulation up to some point with the test's own run is forked there instead of
// run again from reset. The child hands back one value, writes its own coverage file and leaves with
// _exit, which keeps it from printing a verdict.
template <typename Value>
Value run_forked(Harness& h, const std::string& what, const std::function<Value()>& body) {
  static_assert(std::is_trivially_copyable_v<Value>);
  int link[2];
  if (pipe(link) != 0) fail("no pipe for the " + what);
  std::fflush(stdout);
  h.top().prepareClone();
  const pid_t child = fork();
  h.top().atClone();
  if (child < 0) fail("fork of the " + what + " failed");

  if (child == 0) {
    close(link[0]);
    discard_trace(h);
    int status = 1;
    try {
      const Value value = body();
      if (write(link[1], &value, sizeof value) == ssize_t(sizeof value)) status = 0;
    } catch (const std::exception& error) {
      h.log("the " + what + " failed: " + error.what());
    }
    h.top().final();
    std::fflush(stdout);
    _exit(status);
  }

  close(link[1]);
  Value value{};
  const ssize_t got = read(link[0], &value, sizeof value);
  close(link[0]);
  int status = 0;
  if (waitpid(child, &status, 0) != child || !WIFEXITED(status) || WEXITSTATUS(status) != 0 ||
      got != ssize_t(sizeof value))
    fail("the " + what + " did not finish");
  return value;
}

}  // namespace qh
