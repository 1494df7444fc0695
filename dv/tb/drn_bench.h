#pragma once

#include <sys/prctl.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cerrno>
#include <csignal>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <stdexcept>
#include <string>
#include <vector>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace drn {

// an agent drives inputs before the edge and samples handshakes at it
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive() = 0;
  virtual void sample() = 0;
  virtual void reset() {}
};

struct Watchdog : std::runtime_error {
  using std::runtime_error::runtime_error;
};

inline std::string format(const char *fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

class Results {
 public:
  void check(const std::string &name, bool ok, const std::string &why) {
    if (ok) {
      std::printf("PASS %s\n", name.c_str());
      passed++;
    } else {
      std::printf("FAIL %s: %s\n", name.c_str(), why.c_str());
      failed++;
    }
    std::fflush(stdout);
  }
  int passed = 0;
  int failed = 0;
};

// collects the first few failures of one test
class Checker {
 public:
  void fail(const std::string &why) {
    if (std::getenv("DRN_VERBOSE")) std::printf("  %s\n", why.c_str());
    if (reasons.size() < 3) reasons.push_back(why);
    count++;
  }
  bool expect(bool ok, const std::string &why) {
    if (!ok) fail(why);
    return ok;
  }
  bool ok() const { return count == 0; }
  std::string why() const {
    std::string text;
    for (const auto &reason : reasons) text += (text.empty() ? "" : "; ") + reason;
    if (count > reasons.size()) text += format(" (%zu failures)", count);
    return text;
  }
  std::vector<std::string> reasons;
  size_t count = 0;
};

// The counts live in the model, so they are written while it exists, each set to its own
// file beside DRN_COVERAGE_FILE, and then dropped before the model goes.
inline void write_coverage() {
#if VM_COVERAGE
  static int sets = 0;
  const char *file = std::getenv("DRN_COVERAGE_FILE");
  std::string path = file ? file : "coverage.dat";
  if (path.size() > 4 && path.compare(path.size() - 4, 4, ".dat") == 0) path.resize(path.size() - 4);
  Verilated::threadContextp()->coveragep()->write(path + format(".bench%d.%d.dat", int(getpid()), ++sets));
  Verilated::threadContextp()->coveragep()->clear();
#endif
}

template <class Top>
class Bench {
 public:
  ~Bench() { write_coverage(); }

  Bench() {
    // assertion failures are counted per test instead of stopping the suite
    Verilated::fatalOnError(false);

    // a falling rst_n edge at time zero, so asynchronous resets take effect at once
    top.clk = 0;
    top.rst_n = 1;
    top.eval();
    top.rst_n = 0;
    top.eval();
  }

  void add(Agent &agent) { agents.push_back(&agent); }

  void step(uint64_t cycles = 1) {
    for (uint64_t n = 0; n < cycles; n++) {
      top.clk = 0;
      Verilated::threadContextp()->timeInc(5);
      if (settle_falling_edge) top.eval();
      for (auto *agent : agents) agent->drive();
      if (before_edge) before_edge();
      top.eval();
      for (auto *agent : agents) agent->sample();
      if (at_edge) at_edge();
      top.clk = 1;
      Verilated::threadContextp()->timeInc(5);
      top.eval();
      cycle++;
      if (cycle > limit) throw Watchdog(format("cycle watchdog at %llu", (unsigned long long)cycle));
    }
  }

  // wait for a condition sampled before each edge, false on time-out
  bool wait_for(const std::function<bool()> &done, uint64_t cycles) {
    for (uint64_t n = 0; n < cycles; n++) {
      top.clk = 0;
      top.eval();
      if (done()) return true;
      step();
    }
    top.eval();
    return done();
  }

  void assert_reset() {
    top.rst_n = 0;
    for (auto *agent : agents) agent->reset();
  }

  void reset(uint64_t cycles = 4) {
    assert_reset();
    step(cycles);
    top.rst_n = 1;
  }

  // assertion failures reported by the design since the last call
  int new_errors() {
    int now = Verilated::threadContextp()->errorCount();
    int delta = now - errors_seen;
    errors_seen = now;
    return delta;
  }

  void arm_watchdog(uint64_t cycles) { limit = cycle + cycles; }

  Top top;
  // Agents that read outputs when they drive need the design settled after the falling edge. Benches whose agents
  // read none clear this and save one evaluation per cycle, which copies the sampled values of every concurrent
  // assertion although no process of the RTL is sensitive to that edge.
  bool settle_falling_edge = true;
  uint64_t cycle = 0;
  uint64_t limit = ~0ull;
  std::function<void()> before_edge;
  std::function<void()> at_edge;

 private:
  std::vector<Agent *> agents;
  int errors_seen = 0;
};

// forked tails of a scenario, each going on from the cycle of its fork in parallel with the parent
// (only a model built without threads can be forked)
class Branches {
 public:
  void fork(const std::string &name, const std::function<void(Results &)> &body) {
    Branch branch;
    branch.name = name;
    branch.log = std::tmpfile();
    std::fflush(stdout);
    std::fflush(stderr);
    branch.pid = branch.log ? ::fork() : -1;
    if (branch.pid == 0) {
      // the child dies with the parent, so a killed run leaves no simulation behind
      prctl(PR_SET_PDEATHSIG, SIGKILL);
      dup2(fileno(branch.log), STDOUT_FILENO);
      dup2(fileno(branch.log), STDERR_FILENO);
      Results results;
      try {
        body(results);
      } catch (const Watchdog &stop) {
        results.check("watchdog", false, stop.what());
      } catch (const std::exception &error) {
        results.check("exception", false, error.what());
      }
      std::printf("%d passed, %d failed\n", results.passed, results.failed);
      std::fflush(stdout);
#if VM_COVERAGE
      const char *file = std::getenv("DRN_COVERAGE_FILE");
      std::string path = file ? file : "coverage.dat";
      if (path.size() > 4 && path.compare(path.size() - 4, 4, ".dat") == 0) path.resize(path.size() - 4);
      Verilated::threadContextp()->coveragep()->write((path + "." + name + ".dat").c_str());
#endif
      std::_Exit(0);
    }
    branches.push_back(branch);
  }

  // waits for every branch and adds its verdicts; a crash, a lost closing line or a miscount fails the branch
  void collect(Results &results) {
    for (auto &branch : branches) {
      if (branch.pid < 0) {
        if (branch.log) std::fclose(branch.log);
        results.check(branch.name + "_branch", false, format("fork failed: %s", std::strerror(errno)));
        continue;
      }
      int status = 0;
      pid_t done;
      do {
        done = waitpid(branch.pid, &status, 0);
      } while (done < 0 && errno == EINTR);
      int wait_error = errno;
      int passed = 0;
      int failed = 0;
      int closing_passed = -1;
      int closing_failed = -1;
      std::fflush(stdout);
      std::rewind(branch.log);
      char line[4096];
      while (std::fgets(line, sizeof line, branch.log)) {
        int a = 0;
        int b = 0;
        if (std::sscanf(line, "%d passed, %d failed", &a, &b) == 2) {
          closing_passed = a;
          closing_failed = b;
          std::printf("  branch %s: %s", branch.name.c_str(), line);
          continue;
        }
        if (std::strncmp(line, "PASS ", 5) == 0) passed++;
        if (std::strncmp(line, "FAIL ", 5) == 0) failed++;
        std::fputs(line, stdout);
      }
      std::fclose(branch.log);
      results.passed += passed;
      results.failed += failed;
      std::fflush(stdout);

      std::string why;
      if (done != branch.pid)
        why = format("wait failed: %s", std::strerror(wait_error));
      else if (WIFSIGNALED(status))
        why = format("killed by signal %d", WTERMSIG(status));
      else if (!WIFEXITED(status) || WEXITSTATUS(status) != 0)
        why = format("exit status %d", WEXITSTATUS(status));
      else if (closing_passed < 0)
        why = "no closing count";
      else if (closing_passed != passed || closing_failed != failed)
        why = format("closing count %d passed, %d failed against %d and %d verdicts", closing_passed, closing_failed,
                     passed, failed);
      if (!why.empty()) results.check(branch.name + "_branch", false, why);
    }
    branches.clear();
  }

 private:
  struct Branch {
    std::string name;
    pid_t pid = -1;
    FILE *log = nullptr;
  };
  std::vector<Branch> branches;
};

}  // namespace drn
