// Bundle-level reference model
#pragma once

#include <array>
#include <deque>
#include <map>
#include <set>
#include <cstdint>
#include <string>
#include <vector>

#include "cor_model_sys.h"

namespace cor {

struct Config {
  std::string name;
  unsigned numSlots = 8;
  bool paired = true;
  unsigned numRegs = 64;
  uint32_t itcmBytes = 128 * 1024;
  uint32_t dtcmBytes = 256 * 1024;
  unsigned units = UNITS_BUILT;
  unsigned phaseEntries = 64;

  // Device accesses go to the AXI master, otherwise they fault
  bool deviceBus = false;

  // Word accesses to the local register window reach the configuration registers
  bool localWindow = false;

  // Code in the testbench device RAM is fetched through the I-cache
  bool icache = false;

  // Refills of the 64-byte line at this address answer with an error
  bool refillError = false;
  uint32_t refillErrorLine = 0;

  unsigned bundleBytes() const { return 4 * numSlots; }
  unsigned halfSlots() const { return numSlots / 2; }
  bool memorySlot(unsigned slot) const;
  bool multiplySlot(unsigned slot) const;
};

// Returns false for an unknown build name
bool configForBuild(const std::string& build, Config& config);

constexpr uint32_t ITCM_BASE = 0x00000000u;
constexpr uint32_t DTCM_BASE = 0x00100000u;
constexpr uint32_t APERTURE_BYTES = 0x00100000u;
constexpr uint32_t NOP_WORD = 0x00000013u;

// Checking modes, as CFG_MODE and PH_CTRL encode them
enum Mode : unsigned { MODE_OFF = 0, MODE_OPPORTUNISTIC = 1, MODE_MANDATORY = 2 };

// Configuration register offsets
constexpr uint32_t CFG_MODE = 0x000u;
constexpr uint32_t PH_BASE = 0x400u;
constexpr uint32_t PH_STRIDE = 16u;
constexpr uint32_t CFG_ID = 0x004u;
constexpr uint32_t LRW_BASE = 0x00200000u;
constexpr uint32_t LRW_REGISTERS = 0x1000u;

enum Cause : uint32_t {
  CAUSE_INSTR_MISALIGNED = 0,
  CAUSE_INSTR_ACCESS = 1,
  CAUSE_ILLEGAL = 2,
  CAUSE_BREAKPOINT = 3,
  CAUSE_LOAD_MISALIGNED = 4,
  CAUSE_LOAD_ACCESS = 5,
  CAUSE_STORE_MISALIGNED = 6,
  CAUSE_STORE_ACCESS = 7,
  CAUSE_ECALL_M = 11,
  CAUSE_MACHINE_CHECK = 24
};

enum Csr : uint32_t {
  CSR_MSTATUS = 0x300,
  CSR_MISA = 0x301,
  CSR_MIE = 0x304,
  CSR_MTVEC = 0x305,
  CSR_MSCRATCH = 0x340,
  CSR_MEPC = 0x341,
  CSR_MCAUSE = 0x342,
  CSR_MTVAL = 0x343,
  CSR_MIP = 0x344,
  CSR_MCYCLE = 0xb00,
  CSR_MINSTRET = 0xb02,
  CSR_MCYCLEH = 0xb80,
  CSR_MINSTRETH = 0xb82,
  CSR_MVENDORID = 0xf11,
  CSR_MARCHID = 0xf12,
  CSR_MIMPID = 0xf13,
  CSR_MHARTID = 0xf14
};

// Effects of one committed slot
struct SlotEffect {
  unsigned slot = 0;
  uint32_t pc = 0;
  uint32_t word = 0;
  bool rdWrite = false;
  unsigned rd = 0;
  uint32_t rdData = 0;
  bool rdUnknown = false;
  uint32_t rdAlternate = 0;
  bool rdAlternateValid = false;
  bool accWrite = false;
  unsigned acc = 0;
  uint64_t accData = 0;
  bool load = false;
  bool store = false;
  uint32_t address = 0;
  unsigned size = 0;
  uint32_t storeData = 0;
  uint8_t storeStrobe = 0;
  bool device = false;

  // CSR access, kept so an unknown old value can be replaced later
  bool csrAccess = false;
  uint32_t csr = 0;
  unsigned csrFunct3 = 0;
  uint32_t csrOperand = 0;
  bool csrWrite = false;
};

// Outcome of one bundle entry
struct BundleResult {
  uint32_t bundlePc = 0;
  unsigned firstSlot = 0;
  std::vector<SlotEffect> slots;
  uint32_t nopMask = 0;
  bool trap = false;
  uint32_t cause = 0;
  uint32_t epc = 0;
  uint32_t tval = 0;
  uint32_t nextPc = 0;
  bool nextPcUnknown = false;
  bool busFault = false;
  unsigned mode = MODE_MANDATORY;
  bool modeFromTable = false;
  bool split = false;

  // An EBREAK with EBREAK entry set halts the core at its own slot (epc and nextPc)
  bool debugHalt = false;
};

class Model {
 public:
  explicit Model(const Config& config);

  const Config& config() const { return config_; }

  // Loading and reset
  void reset(uint32_t bootAddress);

  // Core reset alone: the TCMs and the testbench device keep their contents
  void coreReset(uint32_t bootAddress);
  bool loadBytes(uint32_t address, const std::vector<uint8_t>& bytes, std::string& error);

  // Refills of the line holding this address answer with an error
  void setRefillError(uint32_t address) {
    config_.refillError = true;
    config_.refillErrorLine = address & ~63u;
  }

  // A bus reset completed a device load or a refill with an error, once
  void cutDeviceLoad(uint32_t address) { cutLoads_.insert(address); }
  void cutFetch(uint32_t address) { cutFetches_.insert(address); }

  // Bus-error flag of the last interrupt source, set by a device store's error response
  void busErrorSet(uint64_t cycle);
  bool busError() const;

  // A read popped the receive FIFO before a bus reset dropped its response
  void fifoPopped() { ++fifoPops_; }

  // Device RAM word that the harness found on the bus side
  void setDeviceRamWord(uint32_t address, uint32_t value) { deviceRam_[address & ~3u] = value; }

  // A planted double upset: fetches of an ITCM word and loads of a DTCM word fault
  void plantUncorrectable(uint32_t address) {
    if (address - DTCM_BASE < config_.dtcmBytes) uncorrectableData_.insert(address & ~3u);
    else uncorrectableCode_.insert(address & ~3u);
  }

  // A double upset of a GPR that the testbench plants when the register is written with mark.
  // Every read of it then raises a machine check until the register is written again.
  void armGprUpset(unsigned index, uint32_t mark) { gprUpsets_[index] = mark; }

  // The same for an accumulator, whose readers then raise a machine check
  void armAccUpset(unsigned index, uint64_t mark) { accUpsets_[index & 3] = mark; }

  // Configuration register write over the configuration port
  void configWrite(uint32_t address, uint32_t data) {
    configRegs_[address & 0xfffu] = data;
    irqConfigure(address & 0xfffu, data);
  }
  uint32_t configReg(uint32_t address) const {
    auto found = configRegs_.find(address & 0xfffu);
    return found == configRegs_.end() ? 0 : found->second;
  }

  // Value of a configuration register that the model holds, as a read returns it
  bool configValue(uint32_t offset, uint32_t& value) const {
    if (!configKnown(offset)) return false;
    value = configRead(offset);
    return true;
  }

  // Checking mode of a bundle, from the phase table or CFG_MODE
  unsigned bundleMode(uint32_t bundlePc, bool* fromTable = nullptr) const;

  // DMA write taken at its write response, announced once and then given byte by byte
  void dmaWriteBegin();
  void dmaWrite(uint32_t address, uint8_t byte);

  // A word that DMA writes while the program polls it, so a load may see it before or after
  void setVolatile(uint32_t address);

  // Execute the bundle at the resume PC
  BundleResult step();

  // Architectural state
  uint32_t pc() const { return pc_; }
  void setPc(uint32_t pc) { pc_ = pc; }
  uint32_t gpr(unsigned index) const { return index < gprs_.size() ? gprs_[index] : 0; }
  void setGpr(unsigned index, uint32_t value);
  uint64_t acc(unsigned index) const { return accs_[index & 3]; }
  uint32_t dtcmWord(uint32_t wordOffset) const;
  void setDtcmWord(uint32_t wordOffset, uint32_t value);

  // DTCM stores in commit order with the word each replaced, newest last
  struct StoreRecord {
    uint32_t wordOffset;
    uint32_t before;
  };
  const std::deque<StoreRecord>& storeLog() const { return storeLog_; }
  uint32_t itcmWord(uint32_t wordOffset) const;
  uint32_t deviceRamWord(uint32_t address) const;
  uint32_t fifoPops() const { return fifoPops_; }
  uint64_t splitCount() const { return splits_; }
  uint64_t bundleCount() const { return bundles_; }

  // Replace a value that the model cannot know from the specification
  void adoptCsrRead(const SlotEffect& effect, uint32_t seen);
  void adoptNextPc(const BundleResult& result, uint32_t seen);

  // Privilege, MPU and interrupts (cor_model_sys.cc)
  unsigned privilege() const { return sys_.priv; }
  void irqConfigure(uint32_t address, uint32_t data);
  void irqSample(uint64_t cycle, uint64_t lines);
  bool irqEntry(unsigned source, uint64_t cycle, uint64_t bound, BundleResult& result,
                std::string& error);
  bool irqOverdue(uint64_t cycle, uint64_t bound, unsigned& source) const;

  // A request that may be seen now: eligible, and pending within the last bound cycles
  bool irqRequested(uint64_t cycle, uint64_t bound) const;

  // Register commands of the debug port: space 0 GPR, 1 accumulator, 2 CSR, 3 PC
  bool debugRead(unsigned space, uint32_t index, uint64_t& value) const;
  void debugWrite(unsigned space, uint32_t index, uint64_t value);

  // EBREAK entry of the debug control register, which a core reset leaves alone
  void setEbreakEntry(bool on) { ebreakEntry_ = on; }

 private:
  struct Decoded;

  Decoded decode(uint32_t word) const;
  bool csrExists(uint32_t csr) const;
  bool csrReadOnly(uint32_t csr) const;
  uint32_t csrRead(uint32_t csr, bool& unknown) const;
  void csrWrite(uint32_t csr, uint32_t value);
  bool dtcmAccess(uint32_t address, unsigned size) const;
  bool fetchable(uint32_t address) const;
  uint32_t fetchWord(uint32_t address) const;
  uint32_t load(uint32_t address, unsigned size) const;
  void store(uint32_t address, unsigned size, uint32_t data);
  uint32_t deviceLoad(uint32_t address, unsigned size);
  bool configKnown(uint32_t offset) const;
  uint32_t configRead(uint32_t offset) const;
  void deviceStore(uint32_t address, unsigned size, uint32_t data);
  void enterTrap(BundleResult& result, uint32_t cause, uint32_t epc, uint32_t tval);

  // Privilege, MPU and interrupt hooks (cor_model_sys.cc)
  void sysReset();
  bool sysCsrExists(uint32_t csr) const;
  bool sysCsrAllowed(uint32_t csr) const;
  uint32_t sysCsrRead(uint32_t csr, bool& unknown) const;
  void sysCsrWrite(uint32_t csr, uint32_t value);
  void sysTrapEntry();
  void sysReturn();
  void sysBundleDone();
  void sysLoopSetup(unsigned loop, uint32_t count, uint32_t lastOffset, uint32_t bundlePc);
  uint32_t sysLoopEnd(uint32_t bundlePc, uint32_t nextPc);
  bool mpuAllows(uint32_t address, uint8_t permission) const;
  int irqWinner(uint64_t since) const;
  bool irqEligible() const;

  Config config_;
  uint32_t pc_ = 0;
  std::vector<uint32_t> gprs_;
  std::array<uint64_t, 4> accs_{};
  std::vector<uint8_t> itcm_;
  std::vector<uint8_t> dtcm_;

  // CSRs, with a flag for values that reset leaves open
  uint32_t mstatus_ = 0;
  uint32_t mie_ = 0;
  uint32_t mtvec_ = 0;
  uint32_t mscratch_ = 0;
  uint32_t mepc_ = 0;
  uint32_t mcause_ = 0;
  uint32_t mtval_ = 0;
  uint64_t minstret_ = 0;
  uint64_t mcycle_ = 0;
  uint32_t mstatusUnknown_ = 0;
  bool mtvecKnown_ = false;
  bool mscratchKnown_ = false;
  bool mepcKnown_ = false;
  bool mcauseKnown_ = false;
  bool mtvalKnown_ = false;
  bool minstretLowKnown_ = false;
  bool minstretHighKnown_ = false;

  std::map<uint32_t, uint32_t> configRegs_;
  SystemState sys_;

  // Window stores that take effect at the next serializing bundle
  struct WindowWrite {
    uint64_t bundle;
    uint32_t offset;
    uint32_t data;
  };
  std::vector<WindowWrite> windowWrites_;

  // Device RAM words written so far, those the program image holds, and receive FIFO words read
  std::map<uint32_t, uint32_t> deviceRam_;
  std::map<uint32_t, uint32_t> deviceImage_;
  uint32_t fifoPops_ = 0;

  // Polled words with their value before the latest DMA write
  std::map<uint32_t, uint32_t> volatile_;
  std::set<uint32_t> volatileWritten_;

  std::deque<StoreRecord> storeLog_;
  std::map<unsigned, uint32_t> gprUpsets_;
  std::set<unsigned> uncorrectableGprs_;
  std::map<unsigned, uint64_t> accUpsets_;
  std::set<unsigned> uncorrectableAccs_;
  std::set<uint32_t> uncorrectableCode_;
  std::set<uint32_t> uncorrectableData_;
  std::set<uint32_t> cutLoads_;
  std::set<uint32_t> cutFetches_;

  uint64_t splits_ = 0;
  uint64_t bundles_ = 0;
  bool ebreakEntry_ = false;
};

}  // namespace cor
