// RAM hook registry for the fetch testbench

#include <string>
#include <vector>

#include "svdpi.h"

extern "C" {
unsigned long long cor_ram_read(int index);
void cor_ram_write(int index, unsigned long long codeword);
}

namespace {

struct Macro {
  std::string tag;
  int column;
  int row;
  svScope scope;
};

std::vector<Macro>& macros() {
  static std::vector<Macro> list;
  return list;
}

const Macro* find_macro(const char* tag, int column, int row) {
  for (const Macro& macro : macros()) {
    if (macro.tag == tag && macro.column == column && macro.row == row) {
      return &macro;
    }
  }
  return nullptr;
}

}  // namespace

extern "C" {

// Keep the scope of each macro model
void cor_ram_register(const char* tag, int column, int row) {
  macros().push_back(Macro{tag, column, row, svGetScope()});
}

// Count the macros of one tag
int tb_ram_count(const char* tag) {
  int count = 0;
  for (const Macro& macro : macros()) {
    if (macro.tag == tag) {
      count++;
    }
  }
  return count;
}

// Write one word, 0 when no macro holds it
int tb_ram_write(const char* tag, int column, int row, int index, unsigned long long codeword) {
  const Macro* macro = find_macro(tag, column, row);
  if (macro == nullptr) {
    return 0;
  }
  svScope previous = svSetScope(macro->scope);
  cor_ram_write(index, codeword);
  svSetScope(previous);
  return 1;
}

// Read one word, 0 when no macro holds it
int tb_ram_read(const char* tag, int column, int row, int index, unsigned long long* codeword) {
  const Macro* macro = find_macro(tag, column, row);
  if (macro == nullptr) {
    return 0;
  }
  svScope previous = svSetScope(macro->scope);
  *codeword = cor_ram_read(index);
  svSetScope(previous);
  return 1;
}

}
