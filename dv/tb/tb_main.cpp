#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "tb_tests.h"
#include "verilated.h"

namespace {

void usage() {
  std::fprintf(stderr, "usage: mg_tb --test NAME --seed N [--max-cycles M] [--node-aw A] [--trace] [--list]\n");
}

std::string one_line(std::string text) {
  for (char& c : text)
    if (c == '\n' || c == '\r') c = ' ';
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  tb::Options options;
  options.argc = argc;
  options.argv = argv;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc) {
      options.test = argv[++i];
    } else if (arg == "--seed" && i + 1 < argc) {
      options.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--max-cycles" && i + 1 < argc) {
      options.max_cycles = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--node-aw" && i + 1 < argc) {
      options.node_aw = std::atoi(argv[++i]);
      if (options.node_aw < 1 || options.node_aw > 16) {
        usage();
        return 1;
      }
    } else if (arg == "--trace") {
      options.trace = true;
    } else if (arg == "--list") {
      list = true;
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else {
      usage();
      return 1;
    }
  }
  if (list) {
    for (const auto& entry : tb::test_registry()) std::printf("%s\n", entry.name);
    return 0;
  }
  const tb::TestEntry* entry = nullptr;
  for (const auto& candidate : tb::test_registry())
    if (options.test == candidate.name) entry = &candidate;
  if (!entry) {
    std::printf("FAIL %s %" PRIu64 " unknown test\n", options.test.c_str(), options.seed);
    return 1;
  }
  options.twin = entry->twin;
  if (!options.max_cycles) options.max_cycles = entry->max_cycles;

  std::string reason;
  uint64_t cycles = 0;
  std::unique_ptr<tb::Env> env;
  try {
    env = std::make_unique<tb::Env>(options);
    entry->run(*env);
    cycles = env->cycle();
    if (env->metrics_missed()) reason = "metric target missed";
  } catch (const tb::Fail& e) {
    reason = e.what();
  } catch (const mg::Mismatch& e) {
    reason = std::string("model mismatch: ") + e.what();
  } catch (const mg::StimulusError& e) {
    reason = std::string("stimulus error: ") + e.what();
  } catch (const std::exception& e) {
    reason = std::string("exception: ") + e.what();
  }
  if (!reason.empty()) {
    if (env) {
      env->print_history();
      reason += " (cycle " + std::to_string(env->cycle()) + ")";
    }
    std::printf("FAIL %s %" PRIu64 " %s\n", options.test.c_str(), options.seed, one_line(reason).c_str());
    std::fflush(stdout);
    return 1;
  }
  std::printf("PASS %s %" PRIu64 " %" PRIu64 "\n", options.test.c_str(), options.seed, cycles);
  std::fflush(stdout);
  return 0;
}
