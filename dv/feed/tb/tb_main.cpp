#include <cstring>
#include <exception>

#include "tb_tests.h"

using namespace feedtb;

namespace {

void usage() {
  printf("usage: feed_tb --test NAME --seed N [--cycles N] [--full] [--reference] [--keep-going] [--verbose] [+plusargs]\n");
  printf("       feed_tb --list\n");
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
    } else if (arg == "--keep-going") {
      options.keep_going = true;
    } else if (arg == "--reference") {
      options.reference = true;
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

  std::string label = std::string(chosen->name) + "/seed" + std::to_string(options.seed) + (options.full ? "/full" : "");
  uint64_t cycles = 0;
  int errors = 0;
  std::string first;
  std::string notes;
  {
    Env env(options);
    if (options.verbose) env.log.set_limit(1000000);
    env.log.set_verbose(options.verbose);
    if (options.keep_going) {
      env.assertion_limit = UINT64_MAX;
      env.error_limit = INT32_MAX;
    }
    env.watchdog_limit = options.cycles ? options.cycles : chosen->watchdog * (options.full ? 40 : 1);
    try {
      chosen->body(env);
    } catch (const WatchdogExpired&) {
      // the watchdog has logged the reason
    } catch (const std::exception& error) {
      env.log.error(env.cycle(), "harness", "exception: %s", error.what());
    }
    cycles = env.cycle();
    errors = env.log.errors();
    first = env.log.first();
    for (const auto& text : env.notes) notes += (notes.empty() ? "" : "; ") + text;
  }

  if (errors == 0) {
    printf("PASS %s (%llu cycles%s%s)\n", label.c_str(), static_cast<unsigned long long>(cycles),
           notes.empty() ? "" : "; ", notes.c_str());
  } else {
    printf("FAIL %s: %d errors, first: %s (%llu cycles%s%s)\n", label.c_str(), errors, first.c_str(),
           static_cast<unsigned long long>(cycles), notes.empty() ? "" : "; ", notes.c_str());
  }
  fflush(stdout);
  return errors == 0 ? 0 : 1;
}
