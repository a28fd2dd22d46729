// Coverage dump for every model of a coverage build

#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>
#include <new>
#include <string>
#include <vector>

#include <unistd.h>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

struct Model {
  const void* symbols;
  VerilatedContext* context;
};

constexpr int kModels = 256;
Model models[kModels];
int used = 0;
int dumps = 0;
bool hooked = false;

// File names carry the program and its test and seed, so that coverage-pick
// can tell which test wrote a dump.
std::string run_name() {
  std::ifstream file("/proc/self/cmdline", std::ios::binary);
  std::string text((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  std::vector<std::string> args;
  for (size_t at = 0; at < text.size();) {
    size_t end = text.find('\0', at);
    if (end == std::string::npos) end = text.size();
    args.push_back(text.substr(at, end - at));
    at = end + 1;
  }
  std::string name = args.empty() ? "run" : args[0].substr(args[0].rfind('/') + 1);
  for (size_t i = 1; i + 1 < args.size(); i++) {
    if (args[i] == "--test" || args[i] == "--seed") name += "-" + args[i + 1];
  }
  for (char& c : name) {
    if (!std::isalnum(static_cast<unsigned char>(c)) && c != '-' && c != '_') c = '_';
  }
  return name;
}

// Write the counts of a whole context, then forget its points. A second model
// of the same context (the twin of the dual test) is written with the first.
void write_context(VerilatedContext* context) {
  const char* dir = std::getenv("MG_COV_DIR");
  std::string name = std::string(dir ? dir : ".") + "/cov-" + run_name() + "-" + std::to_string(getpid()) +
                     "-" + std::to_string(dumps++) + ".dat";
  context->coveragep()->write(name);
  context->coveragep()->clear();
  for (int i = 0; i < used; i++) {
    if (models[i].context == context) models[i] = Model{};
  }
}

void write_all(void*) {
  for (int i = 0; i < used; i++) {
    if (models[i].symbols) write_context(models[i].context);
  }
}

void write_all_at_exit() { write_all(nullptr); }

void release(void* pointer) {
  if (!pointer) return;
  for (int i = 0; i < used; i++) {
    if (models[i].symbols == pointer) {
      write_context(models[i].context);
      return;
    }
  }
}

}  // namespace

extern "C" void mg_cov_register() {
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  if (!hooked) {
    hooked = true;
    std::atexit(write_all_at_exit);
    Verilated::addExitCb(write_all, nullptr);
  }
  for (int i = 0; i < kModels; i++) {
    if (!models[i].symbols) {
      models[i] = Model{scope->symsp(), scope->contextp()};
      if (i >= used) used = i + 1;
      return;
    }
  }
  std::fprintf(stderr, "coverage dump: more than %d live models\n", kModels);
  std::abort();
}

// The counters live inside the model's symbol table, so they are written just
// before its storage is freed. A bench that deletes its model without calling
// final() is covered as well.
void operator delete(void* pointer) noexcept {
  release(pointer);
  std::free(pointer);
}

void operator delete(void* pointer, std::size_t) noexcept {
  release(pointer);
  std::free(pointer);
}

void operator delete(void* pointer, std::align_val_t) noexcept {
  release(pointer);
  std::free(pointer);
}

void operator delete(void* pointer, std::size_t, std::align_val_t) noexcept {
  release(pointer);
  std::free(pointer);
}
