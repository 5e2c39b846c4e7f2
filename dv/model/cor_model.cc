// Bundle-level reference model

#include "cor_model.h"

#include "cor_device.h"

#include <algorithm>
#include <cstdio>
#include <limits>

namespace cor {

namespace {

using Wide = __int128;

// Operation identifiers
enum Op {
  OP_ILLEGAL,
  OP_LUI, OP_AUIPC, OP_JAL, OP_JALR,
  OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU,
  OP_LB, OP_LH, OP_LW, OP_LBU, OP_LHU,
  OP_SB, OP_SH, OP_SW,
  OP_ADD, OP_SUB, OP_SLL, OP_SLT, OP_SLTU, OP_XOR, OP_SRL, OP_SRA, OP_OR, OP_AND,
  OP_MUL, OP_MULH, OP_MULHSU, OP_MULHU, OP_DIV, OP_DIVU, OP_REM, OP_REMU,
  OP_FENCE, OP_FENCE_I, OP_ECALL, OP_EBREAK, OP_MRET, OP_WFI, OP_CSR,
  OP_SADD, OP_SSUB, OP_SNEG, OP_SABS, OP_SSLL, OP_SSLLI, OP_MIN, OP_MAX, OP_MINU, OP_MAXU,
  OP_CLIP, OP_CLS, OP_MOV, OP_MULQ15, OP_MULQ31,
  OP_MAC, OP_MSU, OP_MACS, OP_MSUS, OP_ACCRD, OP_ACCRDL, OP_ACCRDH, OP_ACCWR, OP_ACCCLR,
  OP_LPSETUP
};

// Placement class for the bundle rules
enum Placement { PLACE_ANY, PLACE_MEMORY, PLACE_MULTIPLY, PLACE_LAST };

int32_t signed32(uint32_t value) { return static_cast<int32_t>(value); }

Wide saturate(Wide value, Wide low, Wide high) {
  if (value < low) return low;
  if (value > high) return high;
  return value;
}

uint32_t sat32(Wide value) {
  return static_cast<uint32_t>(static_cast<int64_t>(
      saturate(value, std::numeric_limits<int32_t>::min(), std::numeric_limits<int32_t>::max())));
}

uint64_t sat64(Wide value) {
  return static_cast<uint64_t>(static_cast<int64_t>(
      saturate(value, std::numeric_limits<int64_t>::min(), std::numeric_limits<int64_t>::max())));
}

// Divide by a power of two, rounding toward minus infinity
Wide floorShift(Wide value, unsigned shift) {
  Wide divisor = static_cast<Wide>(1) << shift;
  Wide quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return quotient;
}

uint32_t leadingSignBits(uint32_t value) {
  uint32_t sign = value >> 31;
  uint32_t count = 0;
  for (int bit = 30; bit >= 0; --bit) {
    if (((value >> bit) & 1u) != sign) break;
    ++count;
  }
  return count;
}

}  // namespace

// Decoded slot
struct Model::Decoded {
  Op op = OP_ILLEGAL;
  Placement placement = PLACE_ANY;
  unsigned rd = 0;
  unsigned rs1 = 0;
  unsigned rs2 = 0;
  unsigned funct3 = 0;
  int32_t imm = 0;
  bool writesRd = false;
  bool readsRs1 = false;
  bool readsRs2 = false;
  bool readsAcc = false;
  bool writesAcc = false;
  unsigned acc = 0;
};

bool Config::memorySlot(unsigned slot) const {
  if (paired && numSlots == 2) return slot == 0;
  return slot < 2;
}

bool Config::multiplySlot(unsigned slot) const {
  if (slot < 2) return true;
  if (!paired) return false;
  return slot == halfSlots() || slot == halfSlots() + 1;
}

bool configForBuild(const std::string& build, Config& config) {
  config.name = build;
  if (build == "large") {
    config.numSlots = 8;
    config.paired = true;
    config.numRegs = 64;
    config.itcmBytes = 128 * 1024;
    config.dtcmBytes = 256 * 1024;
  } else if (build == "small") {
    config.numSlots = 4;
    config.paired = false;
    config.numRegs = 32;
    config.itcmBytes = 32 * 1024;
    config.dtcmBytes = 64 * 1024;
    config.phaseEntries = 0;
  } else if (build == "p2") {
    config.numSlots = 2;
    config.paired = true;
    config.numRegs = 32;
    config.itcmBytes = 16 * 1024;
    config.dtcmBytes = 16 * 1024;
    config.phaseEntries = 8;
  } else if (build == "p8") {
    config.numSlots = 8;
    config.paired = true;
    config.numRegs = 64;
    config.itcmBytes = 512 * 1024;
    config.dtcmBytes = 512 * 1024;
  } else if (build == "d2") {
    config.numSlots = 2;
    config.paired = false;
    config.numRegs = 32;
    config.itcmBytes = 16 * 1024;
    config.dtcmBytes = 16 * 1024;
    config.phaseEntries = 0;
  } else {
    return false;
  }
  return true;
}

Model::Model(const Config& config) : config_(config) {
  gprs_.assign(config_.numRegs, 0);
  itcm_.assign(config_.itcmBytes, 0);
  dtcm_.assign(config_.dtcmBytes, 0);
  reset(0);
}

void Model::reset(uint32_t bootAddress) {
  coreReset(bootAddress);
  deviceRam_ = deviceImage_;
  fifoPops_ = 0;
  volatile_.clear();
}

void Model::coreReset(uint32_t bootAddress) {
  pc_ = bootAddress;
  gprs_.assign(config_.numRegs, 0);
  uncorrectableGprs_.clear();
  uncorrectableAccs_.clear();
  accs_.fill(0);

  // Every CSR resets to zero
  mstatus_ = 0;
  mstatusUnknown_ = 0;
  mie_ = 0;
  mtvec_ = 0;
  mscratch_ = 0;
  mepc_ = 0;
  mcause_ = 0;
  mtval_ = 0;
  minstret_ = 0;
  mcycle_ = 0;
  mtvecKnown_ = true;
  mscratchKnown_ = true;
  mepcKnown_ = true;
  mcauseKnown_ = true;
  mtvalKnown_ = true;
  minstretLowKnown_ = true;
  minstretHighKnown_ = true;
  splits_ = 0;
  bundles_ = 0;

  // Configuration registers take their reset values
  configRegs_.clear();
  configRegs_[CFG_MODE] = MODE_MANDATORY;
  windowWrites_.clear();
  storeLog_.clear();
  cutLoads_.clear();
  cutFetches_.clear();
  sysReset();
}

bool Model::loadBytes(uint32_t address, const std::vector<uint8_t>& bytes, std::string& error) {
  uint64_t end = static_cast<uint64_t>(address) + bytes.size();
  if (address >= ITCM_BASE && end <= ITCM_BASE + static_cast<uint64_t>(config_.itcmBytes)) {
    std::copy(bytes.begin(), bytes.end(), itcm_.begin() + (address - ITCM_BASE));
    return true;
  }
  if (address >= DTCM_BASE && end <= DTCM_BASE + static_cast<uint64_t>(config_.dtcmBytes)) {
    std::copy(bytes.begin(), bytes.end(), dtcm_.begin() + (address - DTCM_BASE));
    return true;
  }

  // Code and data outside the TCMs live in the testbench device RAM
  if (address >= DEVICE_RAM_BASE && end <= static_cast<uint64_t>(DEVICE_RAM_BASE) + DEVICE_RAM_BYTES) {
    for (size_t index = 0; index < bytes.size(); ++index) {
      uint32_t byteAddress = address + static_cast<uint32_t>(index);
      unsigned shift = 8 * (byteAddress & 3);
      uint32_t word = deviceRamWord(byteAddress);
      word = (word & ~(0xffu << shift)) | (static_cast<uint32_t>(bytes[index]) << shift);
      deviceRam_[byteAddress & ~3u] = word;
      deviceImage_[byteAddress & ~3u] = word;
    }
    return true;
  }
  char text[96];
  std::snprintf(text, sizeof text, "segment at 0x%08x of %zu bytes is outside the TCMs and the device RAM", address,
                bytes.size());
  error = text;
  return false;
}

// Instruction fetch: the ITCM, and with the I-cache the device RAM outside any failing line
bool Model::fetchable(uint32_t address) const {
  if (address >= ITCM_BASE && address < ITCM_BASE + config_.itcmBytes) return true;
  if (!config_.icache || deviceRegion(address) != DEVICE_RAM) return false;
  return !config_.refillError || (address & ~63u) != (config_.refillErrorLine & ~63u);
}

uint32_t Model::fetchWord(uint32_t address) const {
  if (address >= ITCM_BASE && address < ITCM_BASE + config_.itcmBytes) return itcmWord((address - ITCM_BASE) / 4);
  return deviceRamWord(address);
}

void Model::setGpr(unsigned index, uint32_t value) {
  if (index == 0 || index >= gprs_.size()) return;
  gprs_[index] = value;
  auto upset = gprUpsets_.find(index);
  if (upset != gprUpsets_.end() && upset->second == value) uncorrectableGprs_.insert(index);
  else uncorrectableGprs_.erase(index);
}

uint32_t Model::dtcmWord(uint32_t wordOffset) const {
  uint32_t value = 0;
  for (int byte = 3; byte >= 0; --byte) value = (value << 8) | dtcm_[wordOffset * 4 + byte];
  return value;
}

void Model::setDtcmWord(uint32_t wordOffset, uint32_t value) {
  for (unsigned byte = 0; byte < 4; ++byte) dtcm_[wordOffset * 4 + byte] = (value >> (8 * byte)) & 0xffu;
}

uint32_t Model::itcmWord(uint32_t wordOffset) const {
  uint32_t value = 0;
  for (int byte = 3; byte >= 0; --byte) value = (value << 8) | itcm_[wordOffset * 4 + byte];
  return value;
}

Model::Decoded Model::decode(uint32_t word) const {
  Decoded d;
  unsigned opcode = word & 0x7f;
  unsigned funct3 = (word >> 12) & 7;
  unsigned funct7 = word >> 25;
  d.funct3 = funct3;

  // DSP operations use 6-bit fields
  if (opcode == 0x0b || opcode == 0x2b) {
    unsigned rd = (word >> 7) & 0x3f;
    unsigned rs1 = (word >> 13) & 0x3f;
    unsigned rs2 = (word >> 19) & 0x3f;
    d.rd = rd;
    d.rs1 = rs1;
    d.rs2 = rs2;
    d.imm = static_cast<int32_t>(rs2);
    bool useRd = true;
    bool useRs1 = true;
    bool useRs2 = true;
    bool rdIsAcc = false;
    bool rs1IsAcc = false;
    bool rs2IsImm = false;
    if (opcode == 0x0b) {
      switch (funct7) {
        case 0x00: d.op = OP_SADD; break;
        case 0x01: d.op = OP_SSUB; break;
        case 0x02: d.op = OP_SNEG; useRs2 = false; break;
        case 0x03: d.op = OP_SABS; useRs2 = false; break;
        case 0x04: d.op = OP_SSLL; break;
        case 0x05: d.op = OP_SSLLI; rs2IsImm = true; break;
        case 0x06: d.op = OP_MIN; break;
        case 0x07: d.op = OP_MAX; break;
        case 0x08: d.op = OP_MINU; break;
        case 0x09: d.op = OP_MAXU; break;
        case 0x0a: d.op = OP_CLIP; rs2IsImm = true; break;
        case 0x0b: d.op = OP_CLS; useRs2 = false; break;
        case 0x0c: d.op = OP_MOV; useRs2 = false; break;
        case 0x10: d.op = OP_MULQ15; d.placement = PLACE_MULTIPLY; break;
        case 0x11: d.op = OP_MULQ31; d.placement = PLACE_MULTIPLY; break;
        default: return Decoded();
      }
      // Shift and clip amounts are 0 to 31; the model takes larger values as illegal.
      if ((d.op == OP_SSLLI || d.op == OP_CLIP) && rs2 >= 32) return Decoded();
    } else {
      d.placement = PLACE_MULTIPLY;
      switch (funct7) {
        case 0x00: d.op = OP_MAC; rdIsAcc = true; break;
        case 0x01: d.op = OP_MSU; rdIsAcc = true; break;
        case 0x02: d.op = OP_MACS; rdIsAcc = true; break;
        case 0x03: d.op = OP_MSUS; rdIsAcc = true; break;
        case 0x08: d.op = OP_ACCRD; rs1IsAcc = true; rs2IsImm = true; break;
        case 0x09: d.op = OP_ACCRDL; rs1IsAcc = true; useRs2 = false; break;
        case 0x0a: d.op = OP_ACCRDH; rs1IsAcc = true; useRs2 = false; break;
        case 0x0c: d.op = OP_ACCWR; rdIsAcc = true; break;
        case 0x0d: d.op = OP_ACCCLR; rdIsAcc = true; useRs1 = false; useRs2 = false; break;
        case 0x10: d.op = OP_LPSETUP; d.placement = PLACE_LAST; rs2IsImm = true; break;
        default: return Decoded();
      }
    }

    // Must-be-zero fields and register range
    if (!useRd && rd != 0) return Decoded();
    if (!useRs1 && rs1 != 0) return Decoded();
    if (!useRs2 && rs2 != 0) return Decoded();
    if (d.op == OP_LPSETUP) {
      if ((rd >> 1) != 0 || rs1 >= config_.numRegs) return Decoded();
      d.readsRs1 = true;
      return d;
    }
    if (rdIsAcc) {
      if ((rd >> 2) != 0) return Decoded();
      d.acc = rd & 3;
      d.writesAcc = true;
      d.readsAcc = d.op == OP_MAC || d.op == OP_MSU || d.op == OP_MACS || d.op == OP_MSUS;
    } else if (useRd) {
      if (rd >= config_.numRegs) return Decoded();
      d.writesRd = rd != 0;
    }
    if (rs1IsAcc) {
      if ((rs1 >> 2) != 0) return Decoded();
      d.acc = rs1 & 3;
      d.readsAcc = true;
    } else if (useRs1) {
      if (rs1 >= config_.numRegs) return Decoded();
      d.readsRs1 = true;
    }
    if (useRs2 && !rs2IsImm) {
      if (rs2 >= config_.numRegs) return Decoded();
      d.readsRs2 = true;
    }
    return d;
  }

  // RV32IM fields
  if ((word & 3) != 3) return Decoded();
  d.rd = (word >> 7) & 31;
  d.rs1 = (word >> 15) & 31;
  d.rs2 = (word >> 20) & 31;
  int32_t immI = signed32(word) >> 20;
  int32_t immS = ((signed32(word) >> 25) << 5) | static_cast<int32_t>((word >> 7) & 31);
  int32_t immB = ((signed32(word) >> 31) << 12) | static_cast<int32_t>(((word >> 7) & 1) << 11) |
                 static_cast<int32_t>(((word >> 25) & 0x3f) << 5) |
                 static_cast<int32_t>(((word >> 8) & 0xf) << 1);
  int32_t immJ = ((signed32(word) >> 31) << 20) | static_cast<int32_t>(word & 0xff000) |
                 static_cast<int32_t>(((word >> 20) & 1) << 11) |
                 static_cast<int32_t>(((word >> 21) & 0x3ff) << 1);

  switch (opcode) {
    case 0x37:
      d.op = OP_LUI;
      d.imm = signed32(word & 0xfffff000u);
      d.writesRd = true;
      break;
    case 0x17:
      d.op = OP_AUIPC;
      d.imm = signed32(word & 0xfffff000u);
      d.writesRd = true;
      break;
    case 0x6f:
      d.op = OP_JAL;
      d.imm = immJ;
      d.writesRd = true;
      d.placement = PLACE_LAST;
      break;
    case 0x67:
      if (funct3 != 0) return Decoded();
      d.op = OP_JALR;
      d.imm = immI;
      d.writesRd = true;
      d.readsRs1 = true;
      d.placement = PLACE_LAST;
      break;
    case 0x63: {
      static const Op branches[8] = {OP_BEQ, OP_BNE, OP_ILLEGAL, OP_ILLEGAL,
                                     OP_BLT, OP_BGE, OP_BLTU,    OP_BGEU};
      d.op = branches[funct3];
      if (d.op == OP_ILLEGAL) return Decoded();
      d.imm = immB;
      d.readsRs1 = true;
      d.readsRs2 = true;
      d.placement = PLACE_LAST;
      break;
    }
    case 0x03: {
      static const Op loads[8] = {OP_LB,  OP_LH,  OP_LW,      OP_ILLEGAL,
                                  OP_LBU, OP_LHU, OP_ILLEGAL, OP_ILLEGAL};
      d.op = loads[funct3];
      if (d.op == OP_ILLEGAL) return Decoded();
      d.imm = immI;
      d.writesRd = true;
      d.readsRs1 = true;
      d.placement = PLACE_MEMORY;
      break;
    }
    case 0x23: {
      static const Op stores[8] = {OP_SB,      OP_SH,      OP_SW,      OP_ILLEGAL,
                                   OP_ILLEGAL, OP_ILLEGAL, OP_ILLEGAL, OP_ILLEGAL};
      d.op = stores[funct3];
      if (d.op == OP_ILLEGAL) return Decoded();
      d.imm = immS;
      d.readsRs1 = true;
      d.readsRs2 = true;
      d.placement = PLACE_MEMORY;
      break;
    }
    case 0x13:
      d.imm = immI;
      d.writesRd = true;
      d.readsRs1 = true;
      switch (funct3) {
        case 0: d.op = OP_ADD; break;
        case 2: d.op = OP_SLT; break;
        case 3: d.op = OP_SLTU; break;
        case 4: d.op = OP_XOR; break;
        case 6: d.op = OP_OR; break;
        case 7: d.op = OP_AND; break;
        case 1:
          if (funct7 != 0) return Decoded();
          d.op = OP_SLL;
          d.imm &= 31;
          break;
        case 5:
          if (funct7 == 0) d.op = OP_SRL;
          else if (funct7 == 0x20) d.op = OP_SRA;
          else return Decoded();
          d.imm &= 31;
          break;
      }
      break;
    case 0x33:
      d.writesRd = true;
      d.readsRs1 = true;
      d.readsRs2 = true;
      if (funct7 == 0x01) {
        static const Op muls[8] = {OP_MUL, OP_MULH, OP_MULHSU, OP_MULHU,
                                   OP_DIV, OP_DIVU, OP_REM,    OP_REMU};
        d.op = muls[funct3];
        d.placement = PLACE_MULTIPLY;
      } else if (funct7 == 0x00) {
        static const Op alus[8] = {OP_ADD, OP_SLL, OP_SLT, OP_SLTU, OP_XOR, OP_SRL, OP_OR, OP_AND};
        d.op = alus[funct3];
      } else if (funct7 == 0x20 && funct3 == 0) {
        d.op = OP_SUB;
      } else if (funct7 == 0x20 && funct3 == 5) {
        d.op = OP_SRA;
      } else {
        return Decoded();
      }
      break;
    case 0x0f:
      // FENCE fields other than funct3 are ignored, as the base ISA allows.
      if (funct3 == 0) d.op = OP_FENCE;
      else if (funct3 == 1) d.op = OP_FENCE_I;
      else return Decoded();
      d.placement = PLACE_LAST;
      break;
    case 0x73:
      d.placement = PLACE_LAST;
      if (funct3 == 0) {
        if (word == 0x00000073u) d.op = OP_ECALL;
        else if (word == 0x00100073u) d.op = OP_EBREAK;
        else if (word == 0x30200073u) d.op = OP_MRET;
        else if (word == 0x10500073u) d.op = OP_WFI;
        else return Decoded();
      } else if (funct3 == 4) {
        return Decoded();
      } else {
        d.op = OP_CSR;
        d.imm = static_cast<int32_t>(word >> 20);
        d.writesRd = true;
        d.readsRs1 = (funct3 & 4) == 0;
      }
      break;
    default:
      return Decoded();
  }
  if (d.rd == 0) d.writesRd = false;
  return d;
}

bool Model::csrExists(uint32_t csr) const {
  switch (csr) {
    case CSR_MSTATUS: case CSR_MISA: case CSR_MIE: case CSR_MTVEC: case CSR_MSCRATCH:
    case CSR_MEPC: case CSR_MCAUSE: case CSR_MTVAL: case CSR_MIP: case CSR_MCYCLE:
    case CSR_MINSTRET: case CSR_MCYCLEH: case CSR_MINSTRETH: case CSR_MVENDORID:
    case CSR_MARCHID: case CSR_MIMPID: case CSR_MHARTID:
      return true;
    default:
      return sysCsrExists(csr);
  }
}

bool Model::csrReadOnly(uint32_t csr) const {
  switch (csr) {
    case CSR_MISA: case CSR_MIP: case CSR_MVENDORID: case CSR_MARCHID: case CSR_MIMPID:
    case CSR_MHARTID:
      return true;
    default:
      return false;
  }
}

uint32_t Model::csrRead(uint32_t csr, bool& unknown) const {
  unknown = false;
  switch (csr) {
    case CSR_MSTATUS:
      unknown = mstatusUnknown_ != 0 || sys_.mppUnknown;
      return (mstatus_ & 0x88u) | ((config_.units & UNIT_PRIV ? sys_.mpp : 3u) << 11);
    case CSR_MISA: return 0x40801100u;
    case CSR_MTVEC: unknown = !mtvecKnown_; return mtvec_;
    case CSR_MSCRATCH: unknown = !mscratchKnown_; return mscratch_;
    case CSR_MEPC: unknown = !mepcKnown_; return mepc_;
    case CSR_MCAUSE: unknown = !mcauseKnown_; return mcause_;
    case CSR_MTVAL: unknown = !mtvalKnown_; return mtval_;
    // The cycle count is left to the design. One count per bundle keeps it rising for
    // programs run on the model alone.
    case CSR_MCYCLE: unknown = true; return static_cast<uint32_t>(mcycle_);
    case CSR_MCYCLEH: unknown = true; return static_cast<uint32_t>(mcycle_ >> 32);
    case CSR_MINSTRET: unknown = !minstretLowKnown_; return static_cast<uint32_t>(minstret_);
    case CSR_MINSTRETH:
      unknown = !minstretHighKnown_;
      return static_cast<uint32_t>(minstret_ >> 32);
    default: return sysCsrRead(csr, unknown);
  }
}

void Model::csrWrite(uint32_t csr, uint32_t value) {
  switch (csr) {
    case CSR_MSTATUS:
      mstatus_ = value & 0x88u;
      mstatusUnknown_ = 0;
      sysCsrWrite(csr, value);
      break;
    case CSR_MTVEC: mtvec_ = value & ~(config_.bundleBytes() - 1); mtvecKnown_ = true; break;
    case CSR_MSCRATCH: mscratch_ = value; mscratchKnown_ = true; break;
    case CSR_MEPC: mepc_ = value & ~3u; mepcKnown_ = true; break;
    case CSR_MCAUSE: mcause_ = value; mcauseKnown_ = true; break;
    case CSR_MTVAL: mtval_ = value; mtvalKnown_ = true; break;
    case CSR_MCYCLE: mcycle_ = (mcycle_ & 0xffffffff00000000ull) | value; break;
    case CSR_MCYCLEH:
      mcycle_ = (mcycle_ & 0xffffffffull) | (static_cast<uint64_t>(value) << 32);
      break;
    case CSR_MINSTRET:
      minstret_ = (minstret_ & 0xffffffff00000000ull) | value;
      minstretLowKnown_ = true;
      break;
    case CSR_MINSTRETH:
      minstret_ = (minstret_ & 0xffffffffull) | (static_cast<uint64_t>(value) << 32);
      minstretHighKnown_ = true;
      break;
    default: sysCsrWrite(csr, value); break;
  }
}

bool Model::dtcmAccess(uint32_t address, unsigned size) const {
  return address >= DTCM_BASE && static_cast<uint64_t>(address) + size <=
                                     static_cast<uint64_t>(DTCM_BASE) + config_.dtcmBytes;
}

uint32_t Model::load(uint32_t address, unsigned size) const {
  uint32_t offset = address - DTCM_BASE;
  uint32_t value = 0;
  for (int byte = static_cast<int>(size) - 1; byte >= 0; --byte) {
    value = (value << 8) | dtcm_[offset + byte];
  }
  return value;
}

void Model::store(uint32_t address, unsigned size, uint32_t data) {
  uint32_t offset = address - DTCM_BASE;

  // Keep enough history to undo every store the buffer can still hold
  constexpr size_t LOG_DEPTH = 64;
  storeLog_.push_back({offset / 4, dtcmWord(offset / 4)});
  if (storeLog_.size() > LOG_DEPTH) storeLog_.pop_front();
  for (unsigned byte = 0; byte < size; ++byte) dtcm_[offset + byte] = (data >> (8 * byte)) & 0xff;
}

uint32_t Model::deviceRamWord(uint32_t address) const {
  auto found = deviceRam_.find(address & ~3u);
  return found == deviceRam_.end() ? deviceRamReset(address) : found->second;
}

// Loads that reach the device, which pop the receive FIFO
uint32_t Model::deviceLoad(uint32_t address, unsigned size) {
  uint32_t word = 0;
  switch (deviceRegion(address)) {
    case DEVICE_RAM: word = deviceRamWord(address); break;
    case DEVICE_FIFO: word = deviceFifoWord(fifoPops_++); break;
    case DEVICE_COUNT: word = fifoPops_; break;
    default: break;
  }
  word >>= 8 * (address & 3);
  return size == 4 ? word : word & ((1u << (8 * size)) - 1);
}

// Only the device RAM keeps store data; elsewhere a store has no effect
void Model::deviceStore(uint32_t address, unsigned size, uint32_t data) {
  if (deviceRegion(address) != DEVICE_RAM) return;
  uint32_t word = deviceRamWord(address);
  for (unsigned byte = 0; byte < size; ++byte) {
    unsigned shift = 8 * ((address & 3) + byte);
    word = (word & ~(0xffu << shift)) | (((data >> (8 * byte)) & 0xffu) << shift);
  }
  deviceRam_[address & ~3u] = word;
}

// A DMA write arrives byte by byte. A load may still return a polled word as it was before
// the whole write, so its old value is kept from the first byte of each write only.
void Model::dmaWriteBegin() { volatileWritten_.clear(); }

void Model::dmaWrite(uint32_t address, uint8_t byte) {
  // Polled words are written whole, so their old value is taken at the first byte
  auto polled = volatile_.find(address & ~3u);
  if (polled != volatile_.end() && volatileWritten_.insert(address & ~3u).second) {
    polled->second = load(address & ~3u, 4);
  }
  if (address - ITCM_BASE < config_.itcmBytes) itcm_[address - ITCM_BASE] = byte;
  if (address - DTCM_BASE < config_.dtcmBytes) dtcm_[address - DTCM_BASE] = byte;
}

void Model::setVolatile(uint32_t address) {
  if (dtcmAccess(address & ~3u, 4)) volatile_[address & ~3u] = load(address & ~3u, 4);
}

// Offsets a register decodes, as the APB would answer them without PSLVERR
static bool windowDecodes(const Config& config, uint32_t offset, bool isStore) {
  if (offset == CFG_MODE) return true;
  if (offset == CFG_ID) return !isStore;
  if (offset >= PH_BASE && offset < 0x800u) {
    uint32_t entry = (offset - PH_BASE) / PH_STRIDE;
    return config.paired && entry < config.phaseEntries && (offset & 0xc) != 0xc;
  }
  if (offset >= 0x800u && offset < 0xc00u) return offset <= 0x814u || (offset >= 0x820u && offset <= 0x83cu);
  if (offset >= 0xc00u && offset < 0xe00u) {
    if (offset == 0xc00u || offset == 0xc08u) return true;
    bool readOnly = offset == 0xc04u || (offset >= 0xc10u && offset <= 0xc1cu) ||
                    (offset >= 0xc40u && offset <= 0xc88u);
    return readOnly && !isStore;
  }
  if (offset == 0xe00u || offset == 0xe04u) return true;
  return (offset == 0xe08u || offset == 0xe0cu) && !isStore;
}

// Registers whose value the model knows, as a window load reads them
bool Model::configKnown(uint32_t offset) const {
  if (offset == CFG_MODE || offset == CFG_ID) return true;
  uint32_t entry = (offset - PH_BASE) / PH_STRIDE;
  return config_.paired && offset >= PH_BASE && entry < config_.phaseEntries && (offset & 0xc) != 0xc;
}

uint32_t Model::configRead(uint32_t offset) const {
  // A window load waits for older stores, so it sees writes the table has not taken yet
  uint32_t stored = configReg(offset);
  for (const WindowWrite& write : windowWrites_) {
    if (write.offset == offset) stored = write.data;
  }
  if (offset == CFG_MODE) return stored & 3u;
  if (offset == CFG_ID) {
    auto log2 = [](uint32_t value) { return static_cast<uint32_t>(__builtin_ctz(value)); };
    return config_.numSlots | (config_.paired ? 0u : 0x10u) | ((config_.numRegs / 32) << 8) |
           (log2(config_.itcmBytes) << 16) | (log2(config_.dtcmBytes) << 24);
  }
  if ((offset & 0xc) == 8) return stored & 7u;
  return stored & ~(config_.bundleBytes() - 1);
}

void Model::enterTrap(BundleResult& result, uint32_t cause, uint32_t epc, uint32_t tval) {
  result.trap = true;
  result.cause = cause;
  result.epc = epc;
  result.tval = tval;
  mepc_ = epc & ~3u;
  mcause_ = cause;
  mtval_ = tval;
  mepcKnown_ = true;
  mcauseKnown_ = true;
  mtvalKnown_ = true;

  // MPIE takes MIE, whose knowledge moves with it
  bool mieUnknown = (mstatusUnknown_ >> 3) & 1u;
  mstatus_ = (mstatus_ & ~0x88u) | (((mstatus_ >> 3) & 1u) << 7);
  mstatusUnknown_ = mieUnknown ? (1u << 7) : 0;
  sysTrapEntry();
  result.nextPc = mtvec_;
  result.nextPcUnknown = !mtvecKnown_;
}

unsigned Model::bundleMode(uint32_t bundlePc, bool* fromTable) const {
  auto decodeMode = [](uint32_t field) { return field == 3 ? MODE_MANDATORY : field; };

  // Lowest-numbered valid entry whose range holds the bundle wins
  const uint32_t alignMask = ~(config_.bundleBytes() - 1);
  for (unsigned entry = 0; entry < config_.phaseEntries; ++entry) {
    uint32_t base = PH_BASE + PH_STRIDE * entry;
    uint32_t control = configReg(base + 8);
    if (!(control & 1u)) continue;
    uint32_t start = configReg(base) & alignMask;
    uint32_t end = configReg(base + 4) & alignMask;
    if (bundlePc >= start && bundlePc < end) {
      if (fromTable) *fromTable = true;
      return decodeMode((control >> 1) & 3u);
    }
  }
  if (fromTable) *fromTable = false;
  return decodeMode(configReg(CFG_MODE) & 3u);
}

BundleResult Model::step() {
  BundleResult result;
  const unsigned slots = config_.numSlots;
  const uint32_t bundleBytes = config_.bundleBytes();
  const uint32_t bundlePc = pc_ & ~(bundleBytes - 1);
  const unsigned firstSlot = (pc_ - bundlePc) >> 2;
  result.bundlePc = bundlePc;
  result.firstSlot = firstSlot;
  ++bundles_;
  ++mcycle_;

  // Fetch from the ITCM or through the I-cache, where the MPU allows it
  if (cutFetches_.erase(pc_) || !fetchable(pc_) || !mpuAllows(pc_, MPU_EXECUTE)) {
    enterTrap(result, CAUSE_INSTR_ACCESS, pc_, pc_);
    pc_ = result.nextPc;
    sysBundleDone();
    return result;
  }
  uint32_t words[8];
  Decoded decoded[8];
  bool nop[8];
  for (unsigned slot = 0; slot < slots; ++slot) {
    words[slot] = fetchWord(bundlePc + 4 * slot);
    nop[slot] = words[slot] == NOP_WORD;
    if (slot >= firstSlot && !nop[slot]) decoded[slot] = decode(words[slot]);
  }

  // Only a mandatory bundle of the paired scheme splits
  result.mode = config_.paired ? bundleMode(bundlePc, &result.modeFromTable) : MODE_MANDATORY;
  if (config_.paired && result.mode == MODE_MANDATORY && firstSlot < config_.halfSlots()) {
    for (unsigned slot = config_.halfSlots(); slot < slots; ++slot) {
      if (!nop[slot]) result.split = true;
    }
  }

  // Check the bundle rules on the issued slots
  bool illegal[8] = {};
  for (unsigned slot = firstSlot; slot < slots; ++slot) {
    if (nop[slot]) continue;
    const Decoded& d = decoded[slot];
    if (d.op == OP_ILLEGAL) {
      illegal[slot] = true;
      continue;
    }
    if (d.placement == PLACE_LAST && slot != slots - 1) illegal[slot] = true;
    if (d.placement == PLACE_MEMORY && !config_.memorySlot(slot)) illegal[slot] = true;
    if (d.placement == PLACE_MULTIPLY && !config_.multiplySlot(slot)) illegal[slot] = true;
    for (unsigned other = firstSlot; other < slots; ++other) {
      if (other == slot || nop[other] || decoded[other].op == OP_ILLEGAL) continue;
      const Decoded& writer = decoded[other];
      if (writer.writesRd && ((d.readsRs1 && d.rs1 == writer.rd) ||
                              (d.readsRs2 && d.rs2 == writer.rd))) {
        illegal[slot] = true;
      }
      if (writer.writesAcc && d.readsAcc && d.acc == writer.acc) illegal[slot] = true;
    }
  }

  // Execute the slots in order
  const uint64_t minstretAtStart = minstret_;
  uint32_t nextPc = bundlePc + bundleBytes;
  bool redirected = false;
  for (unsigned slot = firstSlot; slot < slots; ++slot) {
    const uint32_t slotPc = bundlePc + 4 * slot;

    // An uncorrectable word is no NOP, and it faults in its own slot
    if (uncorrectableCode_.count(slotPc)) {
      enterTrap(result, CAUSE_INSTR_ACCESS, slotPc, slotPc);
      break;
    }
    if (nop[slot]) {
      result.nopMask |= 1u << slot;
      continue;
    }
    const uint32_t word = words[slot];
    if (illegal[slot] || (decoded[slot].op == OP_LPSETUP && !(config_.units & UNIT_LOOP))) {
      enterTrap(result, CAUSE_ILLEGAL, slotPc, word);
      break;
    }
    const Decoded& d = decoded[slot];
    if ((d.readsRs1 && uncorrectableGprs_.count(d.rs1)) || (d.readsRs2 && uncorrectableGprs_.count(d.rs2)) ||
        (d.readsAcc && uncorrectableAccs_.count(d.acc))) {
      enterTrap(result, CAUSE_MACHINE_CHECK, slotPc, 0);
      break;
    }
    const uint32_t a = gpr(d.rs1);
    const uint32_t b = gpr(d.rs2);
    const uint32_t immediate = static_cast<uint32_t>(d.imm);
    const int64_t sa = signed32(a);
    const int64_t sb = signed32(b);
    SlotEffect effect;
    effect.slot = slot;
    effect.pc = slotPc;
    effect.word = word;
    uint32_t value = 0;
    bool trapped = false;

    // Memory address check ahead of the access
    auto memoryCheck = [&](uint32_t address, unsigned size, bool isStore) {
      if (address & (size - 1)) {
        enterTrap(result, isStore ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED, slotPc,
                  address);
        return false;
      }
      if (!mpuAllows(address, isStore ? MPU_WRITE : MPU_READ)) {
        enterTrap(result, isStore ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS, slotPc, address);
        return false;
      }

      // Aligned word accesses reach the configuration registers through the window, and an
      // offset that no register takes in this direction faults
      if (config_.localWindow && address - LRW_BASE < LRW_REGISTERS && size == 4) {
        if (windowDecodes(config_, address - LRW_BASE, isStore)) return true;
        enterTrap(result, isStore ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS, slotPc, address);
        return false;
      }

      // A device load with an error response faults, a device store error is imprecise
      if (config_.deviceBus && deviceAddress(address)) {
        if (!isStore && cutLoads_.erase(address)) {
          enterTrap(result, CAUSE_LOAD_ACCESS, slotPc, address);
          return false;
        }
        if (isStore || deviceResponse(address) == AXI_OKAY) return true;
        enterTrap(result, CAUSE_LOAD_ACCESS, slotPc, address);
        result.busFault = true;
        return false;
      }
      if (!dtcmAccess(address, size)) {
        enterTrap(result, isStore ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS, slotPc, address);
        return false;
      }

      // A load of an uncorrectable word faults, and a whole-word store leaves it clean
      if (!isStore && uncorrectableData_.count(address & ~3u)) {
        enterTrap(result, CAUSE_LOAD_ACCESS, slotPc, address);
        return false;
      }
      if (isStore && size == 4) uncorrectableData_.erase(address);
      return true;
    };

    // Taken control transfer with the alignment check
    auto takeBranch = [&](uint32_t target) {
      if (target & 3) {
        enterTrap(result, CAUSE_INSTR_MISALIGNED, slotPc, target);
        return false;
      }
      nextPc = target;
      redirected = true;
      return true;
    };

    switch (d.op) {
      case OP_LUI: value = immediate; break;
      case OP_AUIPC: value = slotPc + immediate; break;
      case OP_JAL:
        trapped = !takeBranch(slotPc + immediate);
        value = slotPc + 4;
        break;
      case OP_JALR:
        trapped = !takeBranch((a + immediate) & ~1u);
        value = slotPc + 4;
        break;
      case OP_BEQ: if (a == b) trapped = !takeBranch(slotPc + immediate); break;
      case OP_BNE: if (a != b) trapped = !takeBranch(slotPc + immediate); break;
      case OP_BLT: if (sa < sb) trapped = !takeBranch(slotPc + immediate); break;
      case OP_BGE: if (sa >= sb) trapped = !takeBranch(slotPc + immediate); break;
      case OP_BLTU: if (a < b) trapped = !takeBranch(slotPc + immediate); break;
      case OP_BGEU: if (a >= b) trapped = !takeBranch(slotPc + immediate); break;
      case OP_LB: case OP_LH: case OP_LW: case OP_LBU: case OP_LHU: {
        unsigned size = (d.op == OP_LW) ? 4 : (d.op == OP_LH || d.op == OP_LHU) ? 2 : 1;
        uint32_t address = a + immediate;
        if (!memoryCheck(address, size, false)) {
          trapped = true;
          break;
        }
        effect.device = config_.deviceBus && deviceAddress(address);
        bool window = config_.localWindow && address - LRW_BASE < LRW_REGISTERS;
        if (window) {
          value = configRead(address - LRW_BASE);
          effect.rdUnknown = !configKnown(address - LRW_BASE);
        } else {
          value = effect.device ? deviceLoad(address, size) : load(address, size);
        }
        if (d.op == OP_LB) value = static_cast<uint32_t>(static_cast<int8_t>(value));
        if (d.op == OP_LH) value = static_cast<uint32_t>(static_cast<int16_t>(value));

        // A polled word may still hold its value from before the DMA write
        auto polled = volatile_.find(address & ~3u);
        if (polled != volatile_.end() && size == 4) {
          effect.rdUnknown = true;
          effect.rdAlternate = polled->second;
          effect.rdAlternateValid = true;
        }
        effect.load = true;
        effect.address = address;
        effect.size = size;
        break;
      }
      case OP_SB: case OP_SH: case OP_SW: {
        unsigned size = (d.op == OP_SW) ? 4 : (d.op == OP_SH) ? 2 : 1;
        uint32_t address = a + immediate;
        if (!memoryCheck(address, size, true)) {
          trapped = true;
          break;
        }
        uint32_t mask = size == 4 ? 0xffffffffu : ((1u << (8 * size)) - 1);
        unsigned lane = address & 3;
        effect.device = config_.deviceBus && deviceAddress(address);
        if (config_.localWindow && address - LRW_BASE < LRW_REGISTERS) windowWrites_.push_back({bundles_, address - LRW_BASE, b});
        else if (effect.device) deviceStore(address, size, b & mask);
        else store(address, size, b & mask);
        effect.store = true;
        effect.address = address;
        effect.size = size;
        effect.storeData = (b & mask) << (8 * lane);
        effect.storeStrobe = static_cast<uint8_t>(((1u << size) - 1) << lane);
        break;
      }
      case OP_ADD: value = a + (d.readsRs2 ? b : immediate); break;
      case OP_SUB: value = a - b; break;
      case OP_SLL: value = a << ((d.readsRs2 ? b : immediate) & 31); break;
      case OP_SLT: value = sa < (d.readsRs2 ? sb : d.imm) ? 1 : 0; break;
      case OP_SLTU: value = a < (d.readsRs2 ? b : immediate) ? 1 : 0; break;
      case OP_XOR: value = a ^ (d.readsRs2 ? b : immediate); break;
      case OP_SRL: value = a >> ((d.readsRs2 ? b : immediate) & 31); break;
      case OP_SRA:
        value = static_cast<uint32_t>(
            floorShift(sa, (d.readsRs2 ? b : immediate) & 31));
        break;
      case OP_OR: value = a | (d.readsRs2 ? b : immediate); break;
      case OP_AND: value = a & (d.readsRs2 ? b : immediate); break;
      case OP_MUL: value = static_cast<uint32_t>(sa * sb); break;
      case OP_MULH: value = static_cast<uint32_t>((sa * sb) >> 32); break;
      case OP_MULHSU:
        value = static_cast<uint32_t>(static_cast<uint64_t>(
            (static_cast<Wide>(sa) * static_cast<Wide>(b)) >> 32));
        break;
      case OP_MULHU:
        value = static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> 32);
        break;
      case OP_DIV:
        if (b == 0) value = 0xffffffffu;
        else if (a == 0x80000000u && b == 0xffffffffu) value = a;
        else value = static_cast<uint32_t>(sa / sb);
        break;
      case OP_DIVU: value = b == 0 ? 0xffffffffu : a / b; break;
      case OP_REM:
        if (b == 0) value = a;
        else if (a == 0x80000000u && b == 0xffffffffu) value = 0;
        else value = static_cast<uint32_t>(sa % sb);
        break;
      case OP_REMU: value = b == 0 ? a : a % b; break;
      case OP_FENCE: case OP_FENCE_I: case OP_WFI: break;
      case OP_LPSETUP: sysLoopSetup(d.rd & 1u, a, static_cast<uint32_t>(d.imm), bundlePc); break;
      case OP_ECALL:
        enterTrap(result, privilege() == PRIV_USER ? CAUSE_ECALL_U : CAUSE_ECALL_M, slotPc, 0);
        trapped = true;
        break;
      case OP_EBREAK:
        // With EBREAK entry set, halt before the EBREAK and leave the trap CSRs alone
        if (ebreakEntry_) {
          result.debugHalt = true;
          result.epc = slotPc;
          result.nextPc = slotPc;
        } else {
          enterTrap(result, CAUSE_BREAKPOINT, slotPc, 0);
        }
        trapped = true;
        break;
      case OP_MRET: {
        if (privilege() == PRIV_USER) {
          enterTrap(result, CAUSE_ILLEGAL, slotPc, word);
          trapped = true;
          break;
        }
        sysReturn();
        uint32_t mpie = (mstatus_ >> 7) & 1u;
        bool mpieUnknown = (mstatusUnknown_ >> 7) & 1u;
        mstatus_ = (mstatus_ & ~0x8u) | (mpie << 3) | 0x80u;
        mstatusUnknown_ = mpieUnknown ? (1u << 3) : 0;
        nextPc = mepc_;
        redirected = true;
        result.nextPcUnknown = !mepcKnown_;
        break;
      }
      case OP_CSR: {
        uint32_t csr = immediate & 0xfff;
        uint32_t operand = (d.funct3 & 4) ? d.rs1 : a;
        bool writes = (d.funct3 & 3) == 1 || d.rs1 != 0;
        if (!csrExists(csr) || (writes && csrReadOnly(csr)) || !sysCsrAllowed(csr)) {
          enterTrap(result, CAUSE_ILLEGAL, slotPc, word);
          trapped = true;
          break;
        }
        bool unknown = false;
        uint32_t old = csrRead(csr, unknown);
        effect.csrAccess = true;
        effect.csr = csr;
        effect.csrFunct3 = d.funct3;
        effect.csrOperand = operand;
        effect.csrWrite = writes;
        effect.rdUnknown = unknown;
        if (writes) {
          uint32_t updated = old;
          if ((d.funct3 & 3) == 1) updated = operand;
          if ((d.funct3 & 3) == 2) updated = old | operand;
          if ((d.funct3 & 3) == 3) updated = old & ~operand;
          // A set or clear leaves an unknown register unknown, except for the mstatus bits it forces.
          uint32_t unknownBefore = mstatusUnknown_;
          // A count write replaces its word of the count as it was before the bundle, whose own
          // operations are not added, so none of them carries into the other word either
          if (csr == CSR_MINSTRET || csr == CSR_MINSTRETH) minstret_ = minstretAtStart;
          csrWrite(csr, updated);
          if (unknown && (d.funct3 & 3) != 1) {
            if (csr == CSR_MSTATUS) mstatusUnknown_ = unknownBefore & ~operand;
            if (csr == CSR_MTVEC) mtvecKnown_ = false;
            if (csr == CSR_MSCRATCH) mscratchKnown_ = false;
            if (csr == CSR_MEPC) mepcKnown_ = false;
            if (csr == CSR_MCAUSE) mcauseKnown_ = false;
            if (csr == CSR_MTVAL) mtvalKnown_ = false;
            if (csr == CSR_MINSTRET) minstretLowKnown_ = false;
            if (csr == CSR_MINSTRETH) minstretHighKnown_ = false;
          }
        }
        value = old;
        break;
      }
      case OP_SADD: value = sat32(static_cast<Wide>(sa) + sb); break;
      case OP_SSUB: value = sat32(static_cast<Wide>(sa) - sb); break;
      case OP_SNEG: value = sat32(-static_cast<Wide>(sa)); break;
      case OP_SABS: value = sat32(sa < 0 ? -static_cast<Wide>(sa) : static_cast<Wide>(sa)); break;
      case OP_SSLL: value = sat32(static_cast<Wide>(sa) << (b & 31)); break;
      case OP_SSLLI: value = sat32(static_cast<Wide>(sa) << d.imm); break;
      case OP_MIN: value = sa < sb ? a : b; break;
      case OP_MAX: value = sa > sb ? a : b; break;
      case OP_MINU: value = a < b ? a : b; break;
      case OP_MAXU: value = a > b ? a : b; break;
      case OP_CLIP: {
        Wide bound = static_cast<Wide>(1) << d.imm;
        value = static_cast<uint32_t>(static_cast<int64_t>(saturate(sa, -bound, bound - 1)));
        break;
      }
      case OP_CLS: value = leadingSignBits(a); break;
      case OP_MOV: value = a; break;
      case OP_MULQ15: {
        Wide product = static_cast<Wide>(static_cast<int16_t>(a & 0xffff)) *
                       static_cast<int16_t>(b & 0xffff);
        Wide rounded = floorShift(product + (static_cast<Wide>(1) << 14), 15);
        value = static_cast<uint32_t>(static_cast<int32_t>(saturate(rounded, -32768, 32767)));
        break;
      }
      case OP_MULQ31: {
        Wide product = static_cast<Wide>(sa) * sb;
        value = sat32(floorShift(product + (static_cast<Wide>(1) << 30), 31));
        break;
      }
      case OP_MAC: case OP_MSU: case OP_MACS: case OP_MSUS: {
        Wide product = static_cast<Wide>(sa) * sb;
        Wide current = static_cast<int64_t>(accs_[d.acc]);
        Wide sum = (d.op == OP_MAC || d.op == OP_MACS) ? current + product : current - product;
        uint64_t updated = (d.op == OP_MACS || d.op == OP_MSUS)
                               ? sat64(sum)
                               : static_cast<uint64_t>(static_cast<unsigned __int128>(sum));
        effect.accWrite = true;
        effect.acc = d.acc;
        effect.accData = updated;
        break;
      }
      case OP_ACCRD: {
        unsigned shift = static_cast<unsigned>(d.imm);
        Wide round = shift > 0 ? (static_cast<Wide>(1) << (shift - 1)) : 0;
        Wide current = static_cast<int64_t>(accs_[d.acc]);
        value = sat32(floorShift(current + round, shift));
        break;
      }
      case OP_ACCRDL: value = static_cast<uint32_t>(accs_[d.acc]); break;
      case OP_ACCRDH: value = static_cast<uint32_t>(accs_[d.acc] >> 32); break;
      case OP_ACCWR:
        effect.accWrite = true;
        effect.acc = d.acc;
        effect.accData = (static_cast<uint64_t>(b) << 32) | a;
        break;
      case OP_ACCCLR:
        effect.accWrite = true;
        effect.acc = d.acc;
        effect.accData = 0;
        break;
      default:
        enterTrap(result, CAUSE_ILLEGAL, slotPc, word);
        trapped = true;
        break;
    }
    if (trapped) break;

    // Commit the slot
    if (d.writesRd) {
      effect.rdWrite = true;
      effect.rd = d.rd;
      effect.rdData = value;
      setGpr(d.rd, value);
    }
    if (effect.accWrite) {
      accs_[effect.acc] = effect.accData;
      auto upset = accUpsets_.find(effect.acc);
      if (upset != accUpsets_.end() && upset->second == effect.accData) uncorrectableAccs_.insert(effect.acc);
      else uncorrectableAccs_.erase(effect.acc);
    }
    bool countWritten = effect.csrAccess && effect.csrWrite &&
                        (effect.csr == CSR_MINSTRET || effect.csr == CSR_MINSTRETH);
    if (!countWritten) ++minstret_;
    result.slots.push_back(effect);
  }

  if (!result.trap && !result.debugHalt) result.nextPc = redirected ? nextPc : sysLoopEnd(bundlePc, nextPc);

  // A committed serializing operation orders the window stores of the bundles before it
  bool serialized = false;
  for (const SlotEffect& effect : result.slots) {
    Op op = decoded[effect.slot].op;
    serialized |= op == OP_FENCE || op == OP_FENCE_I || op == OP_CSR;
  }
  if (serialized) {
    auto older = [&](const WindowWrite& write) { return write.bundle < bundles_; };
    for (const WindowWrite& write : windowWrites_) {
      if (older(write)) configWrite(write.offset, write.data);
    }
    windowWrites_.erase(std::remove_if(windowWrites_.begin(), windowWrites_.end(), older), windowWrites_.end());
  }
  pc_ = result.nextPc;

  // A trap or an EBREAK halt in the first group flushes the second, so the split costs no cycle
  if (result.split && (result.trap || result.debugHalt) && (result.epc - bundlePc) / 4 < config_.halfSlots()) {
    result.split = false;
  }
  if (result.split) ++splits_;
  sysBundleDone();
  return result;
}

void Model::adoptCsrRead(const SlotEffect& effect, uint32_t seen) {
  if (!effect.csrAccess || !effect.rdUnknown || !effect.rdWrite) return;
  setGpr(effect.rd, seen);

  // Rebuild the register from the value seen
  uint32_t updated = seen;
  if (effect.csrWrite) {
    if ((effect.csrFunct3 & 3) == 1) updated = effect.csrOperand;
    if ((effect.csrFunct3 & 3) == 2) updated = seen | effect.csrOperand;
    if ((effect.csrFunct3 & 3) == 3) updated = seen & ~effect.csrOperand;
  }
  switch (effect.csr) {
    case CSR_MSTATUS:
    case CSR_MTVEC:
    case CSR_MSCRATCH:
    case CSR_MEPC:
    case CSR_MCAUSE:
    case CSR_MTVAL:
      csrWrite(effect.csr, updated);
      break;
    case CSR_MINSTRET:
      // The reading operation itself counts unless it wrote the counter.
      csrWrite(effect.csr, effect.csrWrite ? updated : seen + 1);
      break;
    case CSR_MINSTRETH:
      csrWrite(effect.csr, updated);
      break;
    default:
      break;
  }
}

void Model::adoptNextPc(const BundleResult& result, uint32_t seen) {
  if (!result.nextPcUnknown) return;
  if (result.trap) {
    mtvec_ = seen;
    mtvecKnown_ = true;
  } else {
    mepc_ = seen;
    mepcKnown_ = true;
  }
  pc_ = seen;
}

}  // namespace cor
