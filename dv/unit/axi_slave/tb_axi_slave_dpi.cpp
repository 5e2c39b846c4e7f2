// RAM hooks for the AXI slave testbench

#include <string>
#include <vector>

#include "svdpi.h"

extern "C" {
unsigned long long cor_ram_read(int index);
void cor_ram_write(int index, unsigned long long codeword);
}

namespace {

struct Hook {
  std::string tag;
  int column;
  int row;
  svScope scope;
};

std::vector<Hook>& hooks() {
  static std::vector<Hook> list;
  return list;
}

const Hook* lookup(const char* tag, int column, int row) {
  for (const Hook& hook : hooks()) {
    if (hook.tag == tag && hook.column == column && hook.row == row) {
      return &hook;
    }
  }
  return nullptr;
}

}  // namespace

extern "C" {

// Remember the scope of every macro model
void cor_ram_register(const char* tag, int column, int row) {
  hooks().push_back(Hook{tag, column, row, svGetScope()});
}

// Access one word, returning 0 when no macro holds it
int tb_axi_peek(const char* tag, int column, int row, int index, unsigned long long* codeword) {
  const Hook* hook = lookup(tag, column, row);
  if (hook == nullptr) {
    return 0;
  }
  svScope previous = svSetScope(hook->scope);
  *codeword = cor_ram_read(index);
  svSetScope(previous);
  return 1;
}

int tb_axi_poke(const char* tag, int column, int row, int index, unsigned long long codeword) {
  const Hook* hook = lookup(tag, column, row);
  if (hook == nullptr) {
    return 0;
  }
  svScope previous = svSetScope(hook->scope);
  cor_ram_write(index, codeword);
  svSetScope(previous);
  return 1;
}
}
