// =============================================================================
// shm_harness.cpp
// Harness entry point: test selection and reporting
// =============================================================================

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "shm_test.h"
#include "verilated.h"

#ifndef SHM_BUILD
#define SHM_BUILD 0
#endif

namespace shm_tb {
int    g_argc = 0;
char** g_argv = nullptr;
}  // namespace shm_tb

using namespace shm_tb;

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;

  std::vector<std::string> names;
  uint64_t    seed = 1;
  std::string trace;
  std::string coverage;
  TestContext context;
  context.vectors = "build/vectors";

  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "missing value after %s\n", arg.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--test") names.push_back(value());
    else if (arg == "--seed") seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--trace") trace = value();
    else if (arg == "--coverage") coverage = value();
    else if (arg == "--vectors") context.vectors = value();
    else if (arg == "--list") {
      for (const auto& entry : registry()) std::printf("%s\n", entry.name);
      return 0;
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  if (names.empty() || (names.size() == 1 && names[0] == "all")) {
    names.clear();
    for (const auto& entry : registry()) names.push_back(entry.name);
  }

  int passed = 0, failed = 0;
  for (const auto& name : names) {
    const TestEntry* entry = nullptr;
    for (const auto& candidate : registry())
      if (name == candidate.name) entry = &candidate;
    if (!entry) {
      std::printf("FAIL %s: no such test\n", name.c_str());
      failed++;
      continue;
    }

    std::printf("RUN  %s build %d seed %llu\n", name.c_str(), SHM_BUILD,
                static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    bool ok = false;
    const auto wall_start = std::chrono::steady_clock::now();
    {
      Bench bench(SHM_BUILD, seed, trace);
      bench.watchdog = entry->watchdog;
      if (!coverage.empty()) bench.coverage_file = coverage + "_" + name + ".dat";
      try {
        entry->fn(bench, context);
        bench.check_protocol();
        ok = bench.errors == 0;
      } catch (const Hang& hang) {
        bench.check_protocol();
        std::printf("  FAIL hang: %s\n", hang.what());
        const auto& mem = bench.mem;
        std::printf("    AXI at the hang: %d reads and %d writes outstanding, %zu read and %zu write bursts,"
                    " last AR at %llu, last AW at %llu\n",
                    mem.reads_outstanding, mem.writes_outstanding, mem.reads.size(), mem.writes.size(),
                    static_cast<unsigned long long>(mem.reads.empty() ? 0 : mem.reads.back().ar_cycle),
                    static_cast<unsigned long long>(mem.writes.empty() ? 0 : mem.writes.back().aw_cycle));
        std::printf("    %s\n", mem.state().c_str());
      } catch (const std::exception& error) {
        std::printf("  FAIL exception: %s\n", error.what());
      }
      const double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
      std::printf("  %llu cycles in %.1f s\n", static_cast<unsigned long long>(bench.cycle), wall);
    }
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
    std::fflush(stdout);
    ok ? passed++ : failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
