// SECDED encoders
#pragma once

#include <cstdint>

namespace cor {

// Columns of the (39,32), (72,64) and address codes
struct EccColumns {
  uint8_t data32[32];
  uint8_t data64[64];
  uint8_t address[17] = {0x6a, 0x56, 0x4b, 0x41, 0x55, 0x65, 0x48, 0x5c, 0x66,
                         0x69, 0x60, 0x50, 0x72, 0x44, 0x42, 0x53, 0x4d};

  EccColumns() {
    int count32 = 0;
    for (int value = 0; value < 128; ++value) {
      if (__builtin_popcount(value) == 3 && count32 < 32) data32[count32++] = static_cast<uint8_t>(value);
    }
    int count64 = 0;
    for (int value = 0; value < 256 && count64 < 56; ++value) {
      if (__builtin_popcount(value) == 3) data64[count64++] = static_cast<uint8_t>(value);
    }
    for (int value = 0; value < 256 && count64 < 64; ++value) {
      if (__builtin_popcount(value) == 5) data64[count64++] = static_cast<uint8_t>(value);
    }
  }
};

inline const EccColumns& eccColumns() {
  static const EccColumns columns;
  return columns;
}

// Encode a (39,32) word, optionally folding a DTCM word offset
inline uint64_t encode32(uint32_t data, bool foldAddress = false, uint32_t wordOffset = 0) {
  const EccColumns& columns = eccColumns();
  uint8_t check = 0;
  for (int bit = 0; bit < 32; ++bit) {
    if ((data >> bit) & 1u) check ^= columns.data32[bit];
  }
  if (foldAddress) {
    for (int bit = 0; bit < 17; ++bit) {
      if ((wordOffset >> bit) & 1u) check ^= columns.address[bit];
    }
  }
  return (static_cast<uint64_t>(check & 0x7f) << 32) | data;
}

// Encode a (72,64) accumulator, check bits returned separately
inline uint8_t check64(uint64_t data) {
  const EccColumns& columns = eccColumns();
  uint8_t check = 0;
  for (int bit = 0; bit < 64; ++bit) {
    if ((data >> bit) & 1u) check ^= columns.data64[bit];
  }
  return check;
}

}  // namespace cor
