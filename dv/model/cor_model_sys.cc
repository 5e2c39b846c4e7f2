// Privilege, interrupts, MPU, hardware loops and debug access of the reference model

#include <sstream>

#include "cor_model.h"

namespace cor {

namespace {

constexpr uint32_t MSTATUS_MIE = 1u << 3;
constexpr uint32_t MIE_MEIE = 1u << 11;

}  // namespace

bool parseUnits(const std::string& text, unsigned& units) {
  units = 0;
  std::istringstream list(text);
  std::string name;
  while (std::getline(list, name, ',')) {
    if (name == "all") units |= UNIT_ALL;
    else if (name == "none" || name.empty()) continue;
    else if (name == "priv") units |= UNIT_PRIV;
    else if (name == "irq") units |= UNIT_IRQ;
    else if (name == "mpu") units |= UNIT_MPU;
    else if (name == "loop") units |= UNIT_LOOP;
    else if (name == "debug") units |= UNIT_DEBUG;
    else return false;
  }
  return true;
}

void Model::sysReset() {
  SystemState fresh;
  sys_ = fresh;
}

bool Model::sysCsrExists(uint32_t csr) const {
  const unsigned units = config_.units;
  if (csr == CSR_MINTLEVEL) return units & UNIT_IRQ;
  if (csr >= CSR_LPSTART0 && csr < CSR_LPCOUNT0 + NUM_HW_LOOPS) return units & UNIT_LOOP;
  if (csr >= CSR_MPUBASE0 && csr < CSR_MPUCFG0 + MPU_REGIONS / 4) return units & UNIT_MPU;
  return false;
}

// User mode reaches no CSR
bool Model::sysCsrAllowed(uint32_t) const {
  return !(config_.units & UNIT_PRIV) || sys_.priv == PRIV_MACHINE;
}

uint32_t Model::sysCsrRead(uint32_t csr, bool& unknown) const {
  unknown = false;
  const unsigned units = config_.units;
  switch (csr) {
    case CSR_MIE: return (units & UNIT_IRQ) && sys_.meie ? MIE_MEIE : 0;
    case CSR_MIP:
      // The pending view depends on the cycle, which the model does not know
      unknown = (units & UNIT_IRQ) != 0;
      return 0;
    case CSR_MINTLEVEL: return sys_.mintlevel;
    default: break;
  }
  if (csr >= CSR_MPUBASE0 && csr < CSR_MPUBASE0 + MPU_REGIONS) return sys_.mpuBase[csr - CSR_MPUBASE0];
  if (csr >= CSR_MPULIMIT0 && csr < CSR_MPULIMIT0 + MPU_REGIONS) {
    return sys_.mpuLimit[csr - CSR_MPULIMIT0];
  }
  if (csr >= CSR_MPUCFG0 && csr < CSR_MPUCFG0 + MPU_REGIONS / 4) {
    unsigned first = 4 * (csr - CSR_MPUCFG0);
    uint32_t value = 0;
    for (unsigned byte = 0; byte < 4; ++byte) value |= static_cast<uint32_t>(sys_.mpuCfg[first + byte]) << (8 * byte);
    return value;
  }
  if (csr >= CSR_LPSTART0 && csr < CSR_LPSTART0 + NUM_HW_LOOPS) return sys_.loopStart[csr - CSR_LPSTART0];
  if (csr >= CSR_LPEND0 && csr < CSR_LPEND0 + NUM_HW_LOOPS) return sys_.loopEnd[csr - CSR_LPEND0];
  if (csr >= CSR_LPCOUNT0 && csr < CSR_LPCOUNT0 + NUM_HW_LOOPS) return sys_.loopCount[csr - CSR_LPCOUNT0];
  return 0;
}

void Model::sysCsrWrite(uint32_t csr, uint32_t value) {
  const unsigned units = config_.units;
  switch (csr) {
    case CSR_MSTATUS: {
      if (!(units & UNIT_PRIV)) return;
      unsigned mpp = (value >> 11) & 3u;
      sys_.mppUnknown = false;
      sys_.mpp = mpp == PRIV_MACHINE ? PRIV_MACHINE : PRIV_USER;
      return;
    }
    case CSR_MIE:
      if (units & UNIT_IRQ) sys_.meie = (value & MIE_MEIE) != 0;
      return;
    case CSR_MINTLEVEL: sys_.mintlevel = value & 0xffu; return;
    default: break;
  }

  // Locked regions keep their base, limit and fields until the core reset
  if (csr >= CSR_MPUBASE0 && csr < CSR_MPUBASE0 + MPU_REGIONS) {
    unsigned region = csr - CSR_MPUBASE0;
    if (!(sys_.mpuCfg[region] & MPU_LOCK)) sys_.mpuBase[region] = value & ~(config_.bundleBytes() - 1);
    return;
  }
  if (csr >= CSR_MPULIMIT0 && csr < CSR_MPULIMIT0 + MPU_REGIONS) {
    unsigned region = csr - CSR_MPULIMIT0;
    if (!(sys_.mpuCfg[region] & MPU_LOCK)) sys_.mpuLimit[region] = value & ~(config_.bundleBytes() - 1);
    return;
  }
  if (csr >= CSR_MPUCFG0 && csr < CSR_MPUCFG0 + MPU_REGIONS / 4) {
    unsigned first = 4 * (csr - CSR_MPUCFG0);
    for (unsigned byte = 0; byte < 4; ++byte) {
      uint8_t& fields = sys_.mpuCfg[first + byte];
      if (!(fields & MPU_LOCK)) fields = static_cast<uint8_t>((value >> (8 * byte)) & MPU_FIELDS);
    }
    return;
  }
  if (csr >= CSR_LPSTART0 && csr < CSR_LPSTART0 + NUM_HW_LOOPS) {
    sys_.loopStart[csr - CSR_LPSTART0] = value & ~3u;
  } else if (csr >= CSR_LPEND0 && csr < CSR_LPEND0 + NUM_HW_LOOPS) {
    sys_.loopEnd[csr - CSR_LPEND0] = value & ~3u;
  } else if (csr >= CSR_LPCOUNT0 && csr < CSR_LPCOUNT0 + NUM_HW_LOOPS) {
    sys_.loopCount[csr - CSR_LPCOUNT0] = value;
  }
}

void Model::sysTrapEntry() {
  if (config_.units & UNIT_IRQ) sys_.mintlevel = ((sys_.mintlevel & 0xfu) << 4) | (sys_.mintlevel & 0xfu);
  if (!(config_.units & UNIT_PRIV)) return;
  sys_.mpp = sys_.priv;
  sys_.mppUnknown = false;
  sys_.priv = PRIV_MACHINE;
}

void Model::sysReturn() {
  if (config_.units & UNIT_IRQ) sys_.mintlevel = (sys_.mintlevel & 0xf0u) | (sys_.mintlevel >> 4);
  if (!(config_.units & UNIT_PRIV)) return;
  sys_.priv = sys_.mpp;
  sys_.mpp = PRIV_USER;
  sys_.mppUnknown = false;
}

// Lowest-numbered region that holds the bundle decides
bool Model::mpuAllows(uint32_t address, uint8_t permission) const {
  const unsigned units = config_.units;
  const bool user = (units & UNIT_PRIV) && sys_.priv == PRIV_USER;
  if (!(units & UNIT_MPU)) return true;
  const uint32_t bundleBytes = config_.bundleBytes();
  for (unsigned region = 0; region < MPU_REGIONS; ++region) {
    uint32_t bundle = address / bundleBytes;
    if (bundle < sys_.mpuBase[region] / bundleBytes || bundle > sys_.mpuLimit[region] / bundleBytes) continue;
    uint8_t fields = sys_.mpuCfg[region];
    bool granted = (fields & permission) != 0;
    if (user) return granted && (fields & MPU_USER);
    return granted || !(fields & MPU_LOCK);
  }
  return !user;
}

void Model::irqConfigure(uint32_t address, uint32_t data) {
  for (unsigned half = 0; half < 2; ++half) {
    for (unsigned bit = 0; bit < 32; ++bit) {
      IrqSource& source = sys_.irqs[32 * half + bit];
      bool set = (data >> bit) & 1u;
      if (address == IRQ_ENABLE0 + 4 * half) source.enabled = set;
      // A source switched to edge triggering starts not pending
      if (address == IRQ_EDGE0 + 4 * half && set != source.edge) {
        source.edge = set;
        source.pending = set ? false : source.line;
      }
      if (address == IRQ_PENDING0 + 4 * half && set && source.edge) source.pending = false;
    }
  }

  // Writing 1 to the top pending bit clears the bus-error flag of the last source
  if (address == IRQ_PENDING0 + 4 && (data >> 31) && sys_.busError) {
    IrqSource& source = sys_.irqs[NUM_IRQS - 1];
    sys_.busError = false;
    source.pending = source.edge ? false : source.line;
  }
  if (address >= IRQ_PRIO0 && address < IRQ_PRIO0 + 32 && (address & 3u) == 0) {
    unsigned first = 8 * ((address - IRQ_PRIO0) / 4);
    for (unsigned index = 0; index < 8; ++index) sys_.irqs[first + index].priority = (data >> (4 * index)) & 0xfu;
  }
}

void Model::irqSample(uint64_t cycle, uint64_t lines) {
  sys_.cycle = cycle;
  for (unsigned index = 0; index < NUM_IRQS; ++index) {
    IrqSource& source = sys_.irqs[index];
    bool line = (lines >> index) & 1u;
    bool wasPending = source.pending;
    if (source.edge) {
      if (line && !source.line) source.pending = true;
    } else {
      source.pending = line;
    }
    if (index == NUM_IRQS - 1 && sys_.busError) source.pending = true;
    if (source.pending && !wasPending) source.pendingSince = cycle;
    if (source.pending) {
      source.lastPending = cycle;
      source.everPending = true;
    }
    source.line = line;
  }
}

// A device store's error response sets the bus-error flag, which holds the last source pending
void Model::busErrorSet(uint64_t cycle) {
  IrqSource& source = sys_.irqs[NUM_IRQS - 1];
  sys_.busError = true;
  if (!source.pending) source.pendingSince = cycle;
  source.pending = true;
  source.lastPending = cycle;
  source.everPending = true;
}

bool Model::busError() const { return sys_.busError; }

// Entry needs mstatus.MIE in user mode too
bool Model::irqEligible() const {
  return (config_.units & UNIT_IRQ) && sys_.meie && (mstatus_ & MSTATUS_MIE);
}

// Highest priority above the level, lowest number on a tie, among sources pending since a cycle
int Model::irqWinner(uint64_t since) const {
  int winner = -1;
  unsigned best = sys_.mintlevel & 0xfu;
  for (unsigned index = 0; index < NUM_IRQS; ++index) {
    const IrqSource& source = sys_.irqs[index];
    if (!source.enabled || !source.pending || source.pendingSince > since) continue;
    if (source.priority > best) {
      best = source.priority;
      winner = static_cast<int>(index);
    }
  }
  return winner;
}

bool Model::irqEntry(unsigned source, uint64_t cycle, uint64_t bound, BundleResult& result,
                     std::string& error) {
  std::ostringstream text;
  if (!(config_.units & UNIT_IRQ)) {
    error = "interrupt taken, but the interrupt controller is not part of the specification";
    return false;
  }
  if (source >= NUM_IRQS) {
    text << "interrupt source " << source << " does not exist";
    error = text.str();
    return false;
  }
  const IrqSource& taken = sys_.irqs[source];
  unsigned level = sys_.mintlevel & 0xfu;
  if (!irqEligible()) {
    text << "interrupt " << source << " taken with mstatus.MIE or mie.MEIE clear";
  } else if (!taken.enabled) {
    text << "interrupt " << source << " taken while disabled";
  } else if (!taken.pending && !(taken.everPending && cycle - taken.lastPending <= bound)) {
    text << "interrupt " << source << " taken while not pending";
  } else if (taken.priority <= level) {
    text << "interrupt " << source << " of priority " << taken.priority << " taken at level " << level;
  } else {
    // A source pending for the whole bound must have been seen, so it must not beat the winner
    int better = irqWinner(cycle > bound ? cycle - bound : 0);
    if (better >= 0 && better != static_cast<int>(source)) {
      const IrqSource& other = sys_.irqs[better];
      if (other.priority > taken.priority ||
          (other.priority == taken.priority && better < static_cast<int>(source))) {
        text << "interrupt " << source << " of priority " << taken.priority << " taken over source " << better
             << " of priority " << other.priority << ", pending since cycle " << other.pendingSince;
      }
    }
  }
  if (!text.str().empty()) {
    error = text.str();
    return false;
  }

  // Enter the handler at the resume PC
  const uint32_t bundleBytes = config_.bundleBytes();
  result = BundleResult();
  result.bundlePc = pc_ & ~(bundleBytes - 1);
  result.firstSlot = (pc_ - result.bundlePc) >> 2;
  uint32_t resume = pc_;
  enterTrap(result, CAUSE_INTERRUPT + IRQ_CAUSE_BASE + source, resume, 0);
  result.nextPc = mtvec_ + source * bundleBytes;
  pc_ = result.nextPc;
  sys_.mintlevel = ((level << 4) | taken.priority) & 0xffu;
  if (taken.edge && !(source == NUM_IRQS - 1 && sys_.busError)) sys_.irqs[source].pending = false;
  sys_.eligibleSince = cycle;
  sys_.eligibleKey = (irqEligible() ? 0x100u : 0u) | (sys_.mintlevel & 0xfu);
  return true;
}

// Body from the next bundle to imm6 bundles beyond it, the end held as its last bundle
void Model::sysLoopSetup(unsigned loop, uint32_t count, uint32_t lastOffset, uint32_t bundlePc) {
  const uint32_t bundleBytes = config_.bundleBytes();
  sys_.loopStart[loop] = bundlePc + bundleBytes;
  sys_.loopEnd[loop] = sys_.loopStart[loop] + lastOffset * bundleBytes;
  sys_.loopCount[loop] = count;
}

// Loop 0 is checked first, so it is the inner loop where both end on one bundle. A count of
// 0 or 1 runs the body once.
uint32_t Model::sysLoopEnd(uint32_t bundlePc, uint32_t nextPc) {
  if (!(config_.units & UNIT_LOOP)) return nextPc;
  for (unsigned loop = 0; loop < NUM_HW_LOOPS; ++loop) {
    uint32_t& count = sys_.loopCount[loop];
    if (bundlePc != sys_.loopEnd[loop] || count == 0) continue;
    --count;
    if (count != 0) return sys_.loopStart[loop];
  }
  return nextPc;
}

// Restart the latency count whenever the level or the enables change
void Model::sysBundleDone() {
  uint32_t key = (irqEligible() ? 0x100u : 0u) | (sys_.mintlevel & 0xfu);
  if (key != sys_.eligibleKey) sys_.eligibleSince = sys_.cycle;
  sys_.eligibleKey = key;
}

bool Model::irqRequested(uint64_t cycle, uint64_t bound) const {
  if (!irqEligible()) return false;
  unsigned level = sys_.mintlevel & 0xfu;
  for (const IrqSource& source : sys_.irqs) {
    bool recent = source.pending || (source.everPending && cycle - source.lastPending <= bound);
    if (source.enabled && recent && source.priority > level) return true;
  }
  return false;
}

bool Model::irqOverdue(uint64_t cycle, uint64_t bound, unsigned& source) const {
  if (!irqEligible() || cycle < bound || sys_.eligibleSince > cycle - bound) return false;
  int winner = irqWinner(cycle - bound);
  if (winner < 0) return false;
  source = static_cast<unsigned>(winner);
  return true;
}

// Register commands see the state between bundles; false where the model cannot know it
bool Model::debugRead(unsigned space, uint32_t index, uint64_t& value) const {
  bool unknown = false;
  switch (space) {
    case 0: value = gpr(index); return true;
    case 1: value = accs_[index & 3u]; return true;
    case 2:
      if (!csrExists(index)) return false;
      value = csrRead(index, unknown);
      return !unknown;
    case 3: value = pc_; return true;
    default: return false;
  }
}

void Model::debugWrite(unsigned space, uint32_t index, uint64_t value) {
  switch (space) {
    case 0: setGpr(index, static_cast<uint32_t>(value)); break;
    case 1: accs_[index & 3u] = value; break;
    case 2: csrWrite(index, static_cast<uint32_t>(value)); break;
    case 3: pc_ = static_cast<uint32_t>(value); break;
    default: break;
  }
}

}  // namespace cor
