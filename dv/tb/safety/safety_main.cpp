#include <cstring>

#include "recovery_watch.h"
#include "verilated_cov.h"
#include "verilated_vpi.h"

const std::string &first_failure_text();

namespace {

std::string program_file;
int saved_argc = 0;
char **saved_argv = nullptr;

bool plusarg(int argc, char **argv, const char *name, std::string &value) {
  size_t length = strlen(name);
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '+' || strncmp(argv[i] + 1, name, length) != 0) continue;
    if (argv[i][1 + length] == '=') {
      value = argv[i] + 2 + length;
      return true;
    }
    if (argv[i][1 + length] == 0) {
      value = "1";
      return true;
    }
  }
  return false;
}

}  // namespace

std::string program_path() { return program_file; }

uint64_t plusarg_number(const char *name, uint64_t fallback) {
  std::string value;
  return plusarg(saved_argc, saved_argv, name, value) ? parse_number(value) : fallback;
}

const ElfImage &program() {
  static ElfImage image;
  static bool loaded = false;
  if (!loaded) {
    loaded = true;
    if (!image.load(program_file)) fail("cannot load program %s", program_file.c_str());
  }
  return image;
}

uint32_t symbol(const char *name) {
  auto it = program().symbols.find(name);
  if (it == program().symbols.end()) {
    fail("program: symbol %s missing", name);
    return 0;
  }
  return uint32_t(it->second);
}

int main(int argc, char **argv) {
  saved_argc = argc;
  saved_argv = argv;
  std::string value;
  if (plusarg(argc, argv, "list", value)) {
    for (const TestCase &test : test_registry()) printf("%s\n", test.name);
    return 0;
  }

  // the names found by vpi, for choosing what a test flips
  if (plusarg(argc, argv, "probes", value)) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    Bench bench(context.get(), 1);
    bench.probes().list(stdout);
    DesignState state;
    state.collect();
    std::map<std::string, std::pair<int, int>> storage;
    for (const StorageWord &word : state.words) storage[word.name] = {word.width, word.depth};
    for (const auto &item : storage)
      printf("storage %s [%d] x %d\n", item.first.c_str(), item.second.first, item.second.second);
    return 0;
  }
  std::string name;
  if (!plusarg(argc, argv, "test", name) || !plusarg(argc, argv, "program", program_file)) {
    fprintf(stderr, "usage: cw_safety +test=<name> +program=<elf> [+seed=<n>] [+list]\n");
    return 2;
  }
  uint64_t seed = plusarg(argc, argv, "seed", value) ? parse_number(value) : 1;

  const TestCase *test = nullptr;
  for (const TestCase &candidate : test_registry())
    if (name == candidate.name) test = &candidate;
  if (!test) {
    printf("FAIL %s: no such test\n", name.c_str());
    return 1;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->debug(0);

  try {
    Bench bench(context.get(), seed);
    bench.set_cycle_limit(test->cycle_limit);
    test->body(bench);
    printf("cycles: %lu\n", bench.cycle());
    bench.report_assertions();
    if (bench.assertion_failures()) {
      std::string names;
      for (const auto &item : bench.unexpected_assertions())
        names += (names.empty() ? "" : ", ") + item.first.substr(item.first.rfind('.') + 1);
      fail("%lu assertion failures (%s), see the log", bench.assertion_failures(), names.c_str());
    }
#if VM_COVERAGE
    context->coveragep()->write();
#endif
  } catch (const std::exception &error) {
    fail("%s", error.what());
  }
  if (failure_count())
    printf("FAIL %s: %s\n", name.c_str(), first_failure_text().c_str());
  else
    printf("PASS %s\n", name.c_str());
  return failure_count() ? 1 : 0;
}
