// ============================================================================
// tb_main.cpp : testbench entry, plusargs and test dispatch
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "dk_cov.h"
#include "tb_tests.h"
#include "verilated.h"

static const char* plusarg(int argc, char** argv, const char* name) {
  const size_t len = std::strlen(name);
  for (int i = 1; i < argc; ++i)
    if (argv[i][0] == '+' && std::strncmp(argv[i] + 1, name, len) == 0 && argv[i][1 + len] == '=') return argv[i] + 2 + len;
  return nullptr;
}

// A failing check leaves through std::exit with the design still alive, so its
// coverage is written from an exit handler.
static VerilatedContext* coverage_context = nullptr;

static void write_coverage() {
  dk_cov_write(coverage_context, "top");
  coverage_context = nullptr;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(true);

  tb::Options options;
  if (const char* v = plusarg(argc, argv, "test")) options.test = v;
  if (const char* v = plusarg(argc, argv, "cases")) options.case_dir = v;
  if (const char* v = plusarg(argc, argv, "seed")) options.seed = std::strtoull(v, nullptr, 0);
  if (const char* v = plusarg(argc, argv, "max_cycles")) options.max_cycles = std::strtoull(v, nullptr, 0);
  for (int i = 1; i < argc; ++i)
    if (std::strcmp(argv[i], "+long") == 0) options.long_run = true;
  for (int i = 1; i < argc; ++i)
    if (std::strcmp(argv[i], "+guard_dump") == 0) options.guard_dump = true;
  for (int i = 1; i < argc; ++i)
    if (std::strcmp(argv[i], "+trace") == 0) options.trace = true;

  auto& registry = tb::test_registry();
  if (options.test.empty() || plusarg(argc, argv, "list")) {
    for (const auto& t : registry) std::printf("%s\n", t.first.c_str());
    return options.test.empty() ? 1 : 0;
  }

  // a trailing _ap or _full only names the build
  std::string name = options.test;
  for (const char* suffix : {"_ap", "_full"}) {
    const size_t n = std::strlen(suffix);
    if (!registry.count(name) && name.size() > n && name.compare(name.size() - n, n, suffix) == 0) name.resize(name.size() - n);
  }
  auto it = registry.find(name);
  if (it == registry.end()) {
    std::printf("RESULT FAIL %s: no such test in the %s build\n", options.test.c_str(), tb::kApBuild ? "ap" : "full");
    return 1;
  }

  std::printf("TEST %s build %s seed %llu\n", options.test.c_str(), tb::kApBuild ? "ap" : "full",
              static_cast<unsigned long long>(options.seed));
  tb::Bench bench(options, context.get());
  coverage_context = context.get();
  std::atexit(write_coverage);
  it->second(bench);
  write_coverage();
  std::printf("CYCLES %s %llu\n", options.test.c_str(), static_cast<unsigned long long>(bench.cycle));
  std::printf("RESULT PASS %s\n", options.test.c_str());
  return 0;
}
