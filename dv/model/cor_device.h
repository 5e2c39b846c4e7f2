// Simulation device address map
#pragma once

#include <cstdint>

namespace cor {

constexpr uint32_t DEVICE_RAM_BASE = 0x80000000u;
constexpr uint32_t DEVICE_RAM_BYTES = 0x00010000u;
constexpr uint32_t DEVICE_FIFO_DATA = 0x80010000u;
constexpr uint32_t DEVICE_FIFO_COUNT = 0x80010004u;
constexpr uint32_t DEVICE_ERROR_BASE = 0x80020000u;
constexpr uint32_t DEVICE_ERROR_BYTES = 0x00010000u;

// AXI responses
constexpr unsigned AXI_OKAY = 0;
constexpr unsigned AXI_SLVERR = 2;
constexpr unsigned AXI_DECERR = 3;

enum DeviceRegion { DEVICE_RAM, DEVICE_FIFO, DEVICE_COUNT, DEVICE_ERROR, DEVICE_UNMAPPED };

// Addresses outside the ITCM, DTCM and local register apertures
inline bool deviceAddress(uint32_t address) { return address >= 0x00210000u; }

inline DeviceRegion deviceRegion(uint32_t address) {
  if (address - DEVICE_RAM_BASE < DEVICE_RAM_BYTES) return DEVICE_RAM;
  if ((address & ~3u) == DEVICE_FIFO_DATA) return DEVICE_FIFO;
  if ((address & ~3u) == DEVICE_FIFO_COUNT) return DEVICE_COUNT;
  if (address - DEVICE_ERROR_BASE < DEVICE_ERROR_BYTES) return DEVICE_ERROR;
  return DEVICE_UNMAPPED;
}

inline unsigned deviceResponse(uint32_t address) {
  DeviceRegion region = deviceRegion(address);
  if (region == DEVICE_ERROR) return AXI_SLVERR;
  if (region == DEVICE_UNMAPPED) return AXI_DECERR;
  return AXI_OKAY;
}

// Device RAM word after reset
inline uint32_t deviceRamReset(uint32_t address) { return (address & ~3u) ^ 0x5a5a5a5au; }

// Word n of the receive FIFO sequence
inline uint32_t deviceFifoWord(uint32_t index) { return 0x12345678u + index * 0x9e3779b9u; }

}  // namespace cor
