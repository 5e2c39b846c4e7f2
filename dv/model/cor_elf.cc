// ELF32 loader

#include "cor_elf.h"

#include <cstring>
#include <fstream>
#include <iterator>

namespace cor {

namespace {

uint32_t read32(const std::vector<uint8_t>& file, size_t offset) {
  uint32_t value;
  std::memcpy(&value, &file[offset], 4);
  return value;
}

uint16_t read16(const std::vector<uint8_t>& file, size_t offset) {
  uint16_t value;
  std::memcpy(&value, &file[offset], 2);
  return value;
}

}  // namespace

bool loadElf(const std::string& path, std::vector<ElfSegment>& segments, uint32_t& entry,
             std::string& error) {
  std::ifstream stream(path, std::ios::binary);
  if (!stream) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> file((std::istreambuf_iterator<char>(stream)),
                            std::istreambuf_iterator<char>());

  // Check the identification
  if (file.size() < 52 || std::memcmp(file.data(), "\x7f" "ELF", 4) != 0) {
    error = path + " is not an ELF file";
    return false;
  }
  if (file[4] != 1 || file[5] != 1) {
    error = path + " is not a little-endian ELF32 file";
    return false;
  }
  if (read16(file, 18) != 243) {
    error = path + " is not a RISC-V file";
    return false;
  }

  // Collect the loadable segments
  entry = read32(file, 24);
  uint32_t headerOffset = read32(file, 28);
  uint16_t headerSize = read16(file, 42);
  uint16_t headerCount = read16(file, 44);
  segments.clear();
  for (unsigned index = 0; index < headerCount; ++index) {
    size_t header = headerOffset + static_cast<size_t>(index) * headerSize;
    if (header + 32 > file.size()) {
      error = path + " has a truncated program header";
      return false;
    }
    if (read32(file, header) != 1) continue;
    uint32_t offset = read32(file, header + 4);
    uint32_t physical = read32(file, header + 12);
    uint32_t fileSize = read32(file, header + 16);
    uint32_t memorySize = read32(file, header + 20);
    if (memorySize == 0) continue;
    if (static_cast<size_t>(offset) + fileSize > file.size()) {
      error = path + " has a truncated segment";
      return false;
    }
    ElfSegment segment;
    segment.address = physical;
    segment.bytes.assign(memorySize, 0);
    std::memcpy(segment.bytes.data(), &file[offset], fileSize);
    segments.push_back(std::move(segment));
  }
  return true;
}

}  // namespace cor
