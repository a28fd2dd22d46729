// Design state reached through the Verilator root
#pragma once

#include <cstdint>
#include <vector>

#include "tb_env.h"

namespace tb {

// Word layouts of the build, from the localparams of the model (tb_root.vlt)
struct Layout {
  unsigned node_aw, list_count, page_shift, super_shift, hyper_shift;
  unsigned info_w, entry_w, state_w, list_w, gen_w, class_w, key_w, count_w;
  unsigned state_lsb, list_lsb, gen_lsb, class_lsb, key_lsb;
  unsigned head_lsb, tail_lsb, count_lsb;
  unsigned linked;
  unsigned ptr_code_w, info_code_w, entry_code_w;

  unsigned data_width(Ram ram) const { return ram == Ram::kInfo ? info_w : ram == Ram::kSlots ? entry_w : node_aw; }
  unsigned code_width(Ram ram) const {
    return ram == Ram::kInfo ? info_code_w : ram == Ram::kSlots ? entry_code_w : ptr_code_w;
  }
};

const Layout& layout();

uint64_t mask(unsigned width);
uint64_t field(uint64_t word, unsigned lsb, unsigned width);
uint64_t with_field(uint64_t word, unsigned lsb, unsigned width, uint64_t value);

// RAM words

uint64_t ram_read(Env& env, Ram ram, unsigned addr);
void ram_write(Env& env, Ram ram, unsigned addr, uint64_t word);
const char* ram_name(Ram ram);
bool is_codeword(Ram ram, uint64_t word);

// Data of a stored word, which must be a clean codeword before we plant anything
uint64_t clean_data(Env& env, Ram ram, unsigned addr);

// A valid codeword with new data, which only a walk can tell from the truth
void write_data(Env& env, Ram ram, unsigned addr, uint64_t data);

unsigned list_of(Env& env, unsigned handle);

// Handles of a list, head first, from the RAM words
std::vector<unsigned> walk(Env& env, unsigned list);

// Checker counters

// Cycles in which the pair lock met the audit hold, from the list checker
uint32_t pair_holds(Env& env);

}  // namespace tb
