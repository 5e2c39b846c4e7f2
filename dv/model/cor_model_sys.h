// Privilege, MPU, interrupt and hardware-loop state of the reference model
#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace cor {

// Units whose behaviour the model follows, one bit each
enum SystemUnit : unsigned {
  UNIT_PRIV = 1u << 0,
  UNIT_IRQ = 1u << 1,
  UNIT_MPU = 1u << 2,
  UNIT_LOOP = 1u << 3,
  UNIT_DEBUG = 1u << 4,
  UNIT_ALL = (1u << 5) - 1
};

// Units the specification describes as built. A unit joins this set in the same merge as
// its specification text, so the model never runs ahead of the design in CI.
constexpr unsigned UNITS_BUILT = UNIT_PRIV | UNIT_IRQ | UNIT_MPU | UNIT_LOOP | UNIT_DEBUG;

// Parse a comma list such as "priv,irq", or "all" and "none"; false for an unknown name
bool parseUnits(const std::string& text, unsigned& units);

enum Privilege : unsigned { PRIV_USER = 0, PRIV_MACHINE = 3 };

constexpr uint32_t CAUSE_ECALL_U = 8;
constexpr uint32_t CAUSE_INTERRUPT = 0x80000000u;
constexpr uint32_t IRQ_CAUSE_BASE = 16;
constexpr unsigned NUM_IRQS = 64;
constexpr unsigned MPU_REGIONS = 8;
constexpr unsigned NUM_HW_LOOPS = 2;

// Cycles from a source being pending and eligible to its entry where every bundle boundary
// is free, as the specification gives them
constexpr uint64_t IRQ_ENTRY_CYCLES = 4;

// CSRs of the units
enum SystemCsr : uint32_t {
  CSR_MINTLEVEL = 0x7c0,
  CSR_LPSTART0 = 0x7c4,
  CSR_LPEND0 = 0x7c6,
  CSR_LPCOUNT0 = 0x7c8,
  CSR_MPUBASE0 = 0x7d0,
  CSR_MPULIMIT0 = 0x7d8,
  CSR_MPUCFG0 = 0x7e0
};

// MPU region fields in each byte of mpucfg
enum MpuField : uint8_t {
  MPU_READ = 1u << 0,
  MPU_WRITE = 1u << 1,
  MPU_EXECUTE = 1u << 2,
  MPU_USER = 1u << 3,
  MPU_LOCK = 1u << 7,
  MPU_FIELDS = 0x8f
};

// Interrupt controller registers on the configuration port
enum IrqRegister : uint32_t {
  IRQ_ENABLE0 = 0x800,
  IRQ_PENDING0 = 0x808,
  IRQ_EDGE0 = 0x810,
  IRQ_PRIO0 = 0x820
};

// Interrupt source as the model sees it from the input lines
struct IrqSource {
  bool enabled = false;
  bool edge = false;
  unsigned priority = 0;
  bool line = false;
  bool pending = false;

  // First cycle of the current pending stretch, and the last cycle pending
  uint64_t pendingSince = 0;
  uint64_t lastPending = 0;
  bool everPending = false;
};

struct SystemState {
  unsigned priv = PRIV_MACHINE;
  unsigned mpp = PRIV_MACHINE;
  bool mppUnknown = false;

  // Interrupt level and controller
  uint32_t mintlevel = 0;
  bool meie = false;
  std::array<IrqSource, NUM_IRQS> irqs{};
  bool busError = false;
  uint64_t eligibleSince = 0;
  uint32_t eligibleKey = 0;
  uint64_t cycle = 0;

  // MPU regions
  std::array<uint32_t, MPU_REGIONS> mpuBase{};
  std::array<uint32_t, MPU_REGIONS> mpuLimit{};
  std::array<uint8_t, MPU_REGIONS> mpuCfg{};

  // Hardware loops
  std::array<uint32_t, NUM_HW_LOOPS> loopStart{};
  std::array<uint32_t, NUM_HW_LOOPS> loopEnd{};
  std::array<uint32_t, NUM_HW_LOOPS> loopCount{};
};

}  // namespace cor
