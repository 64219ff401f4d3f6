#include <cstring>
#include <exception>

#include "tb_tests.h"

using namespace tb;

namespace {

void usage() {
  printf("usage: bnt_tb --test NAME --seed N [--cycles N] [--full] [--sweep] [--verbose] [+plusargs]\n");
  printf("       bnt_tb --list\n");
}

}  // namespace

int main(int argc, char** argv) {
  RunOptions options;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&](const char* what) -> std::string {
      if (i + 1 >= argc) {
        fprintf(stderr, "%s needs a value\n", what);
        exit(2);
      }
      return argv[++i];
    };
    if (arg == "--test") {
      options.test = value("--test");
    } else if (arg == "--seed") {
      options.seed = std::stoull(value("--seed"));
    } else if (arg == "--cycles") {
      options.cycles = std::stoull(value("--cycles"));
    } else if (arg == "--full") {
      options.full = true;
    } else if (arg == "--sweep") {
      options.sweep = true;
    } else if (arg == "--verbose") {
      options.verbose = true;
    } else if (arg == "--list") {
      list = true;
    } else if (arg == "--help" || arg == "-h") {
      usage();
      return 0;
    } else if (!arg.empty() && arg[0] == '+') {
      options.plusargs.push_back(arg);
    } else {
      fprintf(stderr, "unknown argument %s\n", arg.c_str());
      usage();
      return 2;
    }
  }

  if (list) {
    for (const auto& test : all_tests()) printf("%s\n", test.name);
    return 0;
  }
  const TestCase* chosen = nullptr;
  for (const auto& test : all_tests()) {
    if (options.test == test.name) chosen = &test;
  }
  if (!chosen) {
    fprintf(stderr, "no test named '%s' (--list shows them)\n", options.test.c_str());
    return 2;
  }

  std::string label = std::string(chosen->name) + "/seed" + std::to_string(options.seed);
  Env env(options);
  if (options.verbose) env.log.set_limit(1000000);
  env.watchdog_limit = options.cycles ? options.cycles : chosen->watchdog;
  try {
    chosen->body(env);
  } catch (const WatchdogExpired&) {
    // the watchdog has logged the reason
  } catch (const std::exception& error) {
    env.log.error(env.cycle(), "harness", "exception: %s", error.what());
  }

  int errors = env.log.errors();
  std::string notes;
  for (const auto& text : env.notes) notes += (notes.empty() ? "" : "; ") + text;
  if (errors == 0) {
    printf("PASS %s (%llu cycles%s%s)\n", label.c_str(), static_cast<unsigned long long>(env.cycle()),
           notes.empty() ? "" : "; ", notes.c_str());
  } else {
    printf("FAIL %s: %d errors, first: %s (%llu cycles%s%s)\n", label.c_str(), errors, env.log.first().c_str(),
           static_cast<unsigned long long>(env.cycle()), notes.empty() ? "" : "; ", notes.c_str());
  }
  fflush(stdout);
  return errors == 0 ? 0 : 1;
}
