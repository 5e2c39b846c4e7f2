// ELF32 loader
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace cor {

struct ElfSegment {
  uint32_t address;
  std::vector<uint8_t> bytes;
};

// Reads the loadable segments of a little-endian RISC-V ELF32 file
bool loadElf(const std::string& path, std::vector<ElfSegment>& segments, uint32_t& entry,
             std::string& error);

}  // namespace cor
