// Common commit-trace text format
#pragma once

#include <cstdint>
#include <cstdio>

namespace cor {

// Write one committed GPR write
inline void traceRegister(FILE* file, uint32_t pc, unsigned rd, uint32_t data) {
  if (file && rd != 0) std::fprintf(file, "pc=%08x x%u=%08x\n", pc, rd, data);
}

// Write one store, its data shifted down to bit 0
inline void traceStore(FILE* file, uint32_t pc, uint32_t address, unsigned size, uint32_t laneData) {
  if (!file) return;
  uint32_t data = laneData >> (8 * (address & 3));
  if (size < 4) data &= (1u << (8 * size)) - 1;
  std::fprintf(file, "pc=%08x mem%u[%08x]=%08x\n", pc, size, address, data);
}

}  // namespace cor
