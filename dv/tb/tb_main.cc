// Top-level harness

#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <array>
#include <cinttypes>
#include <csignal>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <filesystem>
#include <fstream>
#include <functional>
#include <map>
#include <set>
#include <sstream>
#include <memory>
#include <string>
#include <tuple>
#include <vector>

#include "Vtb_top.h"
#include "Vtb_top__Dpi.h"
#include "cor_device.h"
#include "cor_ecc.h"
#include "cor_elf.h"
#include "cor_model.h"
#include "cor_trace.h"
#include "fi_support.h"
#include "cor_stimulus.h"
#include "tb_debug.h"
#include "svdpi.h"
#include "tb_axi_device.h"
#include "tb_dma.h"
#include "tb_resets.h"
#include "verilated.h"

#ifndef COR_BUILD
#define COR_BUILD "large"
#endif

namespace {

constexpr unsigned MAX_SLOTS = 8;
constexpr unsigned MACRO_WORDS = 2048;
constexpr unsigned DTCM_BANKS = 8;
constexpr unsigned STORE_BUFFER_ENTRIES = 16;

// Cycles after a bus reset pin rises in which a device access may still complete with its error
constexpr uint64_t BUS_RESET_WINDOW = 32;
constexpr uint32_t BUS_WRITE_CAUSE = 6;
constexpr unsigned WITHHOLD_ECC = 2;

// A DMA write may meet a core store to the same byte while the store can still be in the
// buffer, that is when the DMA write's response comes within this many cycles of its commit
constexpr uint64_t RACE_WINDOW = 64;
constexpr uint32_t FETCH_FLAG_CAUSE = 9;

struct DutSlot {
  bool valid = false;
  unsigned rd = 0;
  bool rdWrite = false;
  uint32_t rdData = 0;
  unsigned acc = 0;
  bool accWrite = false;
  uint64_t accData = 0;
  bool load = false;
  bool store = false;
  uint32_t address = 0;
  uint32_t storeData = 0;
  uint8_t strobe = 0;
};

struct DutCommit {
  uint32_t bundlePc = 0;
  DutSlot slots[MAX_SLOTS];
  bool trap = false;
  uint32_t cause = 0;
  uint32_t epc = 0;
  uint32_t tval = 0;
  uint32_t nextPc = 0;
};

std::string hex(uint64_t value, int digits = 8) {
  char text[24];
  std::snprintf(text, sizeof text, "%0*" PRIx64, digits, value);
  return text;
}

// Lockstep comparison of the commit stream against the model
class Harness {
 public:
  explicit Harness(const cor::Config& config) : config_(config), model_(config) {
    dutGprs_.assign(config.numRegs, 0);
  }

  cor::Model& model() { return model_; }
  bool failed() const { return failed_; }
  bool exited() const { return exited_; }
  int exitCode() const { return exitCode_; }
  uint64_t exitCycle() const { return exitCycle_; }
  uint64_t lastStoreCycle() const { return lastStoreCycle_; }
  uint64_t splits() const { return exited_ ? exitSplits_ : splits_; }
  uint64_t bundles() const { return exited_ ? exitBundles_ : bundles_; }
  uint64_t outsideMandatory() const { return exited_ ? exitOutsideMandatory_ : outsideMandatory_; }
  uint64_t mismatches() const { return mismatches_; }
  uint64_t withholds() const { return withholds_; }
  uint64_t pairMismatches(unsigned pair) const { return pairMismatches_[pair & 3]; }
  uint64_t splitIssues() const { return splitIssues_; }
  void setCycle(uint64_t cycle) { cycle_ = cycle; }
  void setTrace(FILE* trace) { trace_ = trace; }
  void setCommitLog(FILE* log) { commitLog_ = log; }
  void setQuiet(bool quiet) { quiet_ = quiet; }
  void setIrqBound(uint64_t bound) { irqBound_ = bound; }
  void setDtcmReplayFirst(bool on) { dtcmReplayFirst_ = on; }
  void setDevice(tb::AxiDevice* device) { device_ = device; }
  bool busWriteCut() const { return cutStores_ != 0 || resetBusErrors_ != 0; }
  unsigned busWriteErrors() const { return busWriteErrors_; }

  // Bus reset pin edges, which open the window for device accesses completed with errors
  void busReset(bool low) {
    if (low) {
      ++busResets_;
      busWindowEnd_ = UINT64_MAX;
    } else {
      busWindowEnd_ = cycle_ + BUS_RESET_WINDOW;
    }
  }
  const std::string& message() const { return message_; }
  std::function<void(uint32_t)> onCommit;
  std::function<void()> onHalt;

  // Committed store bytes, kept for the DMA writes that may meet them
  std::function<void(uint32_t address, uint8_t value)> onStoreByte;
  void trackStores() { trackStores_ = true; }
  bool storedWithin(uint32_t byteAddress, uint64_t window) const {
    auto found = storeCycles_.find(byteAddress);
    return found != storeCycles_.end() && cycle_ <= found->second + window;
  }

  void fail(const std::string& message) {
    if (failed_) return;
    failed_ = true;
    message_ = message;
    if (!quiet_) std::printf("harness: MISMATCH at cycle %" PRIu64 ": %s\n", cycle_, message.c_str());
  }

  DutSlot& slot(unsigned index) { return record_.slots[index]; }

  // Compare one commit record
  void commit(const DutCommit& dut) {
    if (onCommit) onCommit(dut.bundlePc);
    retries_.fill(0);
    if (failed_) return;
    if (halted_) {
      fail("bundle " + hex(dut.bundlePc) + " committed while the core reports halted");
      return;
    }
    if (ebreakHalt_) {
      fail("bundle " + hex(dut.bundlePc) + " committed after the EBREAK at " + hex(model_.pc()) + " without a halt");
      return;
    }
    if (!active_ && breakpointMissed()) return;
    if (!active_ && (config_.units & cor::UNIT_PRIV) && machine_ != (model_.privilege() == cor::PRIV_MACHINE)) {
      fail("bundle " + hex(dut.bundlePc) + ": trace shows " + (machine_ ? "machine" : "user") + " mode, expected " +
           (machine_ ? "user" : "machine"));
      return;
    }

    // A bundle that starts at its first slot, and is not a replay, is where a request enters
    bool boundary = !active_ && !afterWithhold_ && (model_.pc() & (config_.bundleBytes() - 1)) == 0;
    bool replayed = afterWithhold_;
    afterWithhold_ = false;
    unsigned overdueSource = 0;
    bool overdue = boundary && model_.irqOverdue(cycle_, irqBound_, overdueSource);
    bool requested = boundary && model_.irqRequested(cycle_, irqBound_);
    if (!active_) {
      if (dut.trap && busResets_ && cycle_ <= busWindowEnd_) busResetFault(dut);
      pending_ = model_.step();
      next_ = 0;
      active_ = true;
      firstGroupSeen_ = false;
      pendingReplayed_ = replayed;
      // Table regions split in every run, so only the splits that CFG_MODE adds count
      if (pending_.split && !pending_.modeFromTable) ++splits_;
      if (pending_.mode != cor::MODE_MANDATORY) ++outsideMandatory_;
      ++bundles_;
    }
    const cor::BundleResult& expected = pending_;
    std::string where = "bundle " + hex(expected.bundlePc);

    // An overdue request lets one bundle commit whose first group commits a divide, and no more.
    // Halts and replays in between leave this as it is.
    if (boundary) {
      bool divides = firstGroupDivides(expected, &dut);
      if (overdue && (!divides || irqDeferred_)) {
        fail(where + ": interrupt " + std::to_string(overdueSource) + " eligible for " + std::to_string(irqBound_) +
             " cycles and not taken" + (divides ? ", after the bundle before it went ahead of it" : ""));
        return;
      }
      irqDeferred_ = overdue;
      irqMayDefer_ = divides && requested;
    }
    if (dut.bundlePc != expected.bundlePc) {
      fail(where + ": expected bundle PC " + hex(expected.bundlePc) + ", seen " + hex(dut.bundlePc));
      return;
    }
    for (unsigned index = 0; index < MAX_SLOTS && !failed_; ++index) {
      const DutSlot& seen = dut.slots[index];
      if (!seen.valid) continue;
      traceSlot(dut.bundlePc + 4 * index, seen);
      if (index >= config_.numSlots) {
        fail(where + ": commit of slot " + std::to_string(index) + " beyond the bundle");
        return;
      }
      if ((expected.nopMask >> index) & 1u) {
        if (hasEffect(seen)) fail(where + " slot " + std::to_string(index) + ": NOP slot has effects");
        continue;
      }
      if (next_ >= expected.slots.size() || expected.slots[next_].slot != index) {
        std::string wanted = next_ < expected.slots.size()
                                 ? "slot " + std::to_string(expected.slots[next_].slot)
                                 : std::string(expected.trap ? "the trap" : "no further slot");
        fail(where + ": expected " + wanted + ", seen commit of slot " + std::to_string(index));
        return;
      }
      compareSlot(where, expected.slots[next_], seen);
      ++next_;
    }
    if (failed_) return;

    // Trap ends the bundle
    if (dut.trap) {
      if (!expected.trap || next_ != expected.slots.size()) {
        std::string wanted = expected.trap ? "commit of slot " + std::to_string(expected.slots[next_].slot)
                                           : std::string("no trap");
        fail(where + ": expected " + wanted + ", seen trap cause " + std::to_string(dut.cause));
        return;
      }
      if (dut.cause != expected.cause || dut.epc != expected.epc || dut.tval != expected.tval) {
        fail(where + ": expected trap cause " + std::to_string(expected.cause) + " epc " +
             hex(expected.epc) + " tval " + hex(expected.tval) + ", seen cause " +
             std::to_string(dut.cause) + " epc " + hex(dut.epc) + " tval " + hex(dut.tval));
        return;
      }
      if (expected.busFault) deviceRead(where + " trap", expected.tval, 0, true);

      // An uncorrectable DTCM read replays once before it faults
      bool dtcmWord = expected.tval - cor::DTCM_BASE < config_.dtcmBytes;
      if (dtcmReplayFirst_ && expected.cause == cor::CAUSE_LOAD_ACCESS && dtcmWord &&
          uncorrectable_.count(expected.tval & ~3u) && !replayed) {
        fail(where + ": load access fault on the uncorrectable word " + hex(expected.tval) +
             " without a replay of its group first");
        return;
      }
      finishBundle(where, dut);
      return;
    }
    // An EBREAK halt in the second group of a split bundle ends the bundle with that group's record
    if (expected.debugHalt && expected.split && !firstGroupSeen_) {
      firstGroupSeen_ = true;
      return;
    }
    if (next_ == expected.slots.size() && !expected.trap) {
      finishBundle(where, dut);
      return;
    }

    // Part of a split bundle, resuming inside it
    if (dut.nextPc <= dut.bundlePc || dut.nextPc >= dut.bundlePc + config_.bundleBytes()) {
      std::string wanted = next_ < expected.slots.size()
                               ? "commit of slot " + std::to_string(expected.slots[next_].slot)
                               : "trap cause " + std::to_string(expected.cause);
      fail(where + ": expected " + wanted + ", seen end of bundle with next PC " + hex(dut.nextPc));
    }
  }

  void events(bool mismatch, bool withhold, unsigned cause, bool splitIssue, unsigned mismatchPairs) {
    if (mismatch) ++mismatches_;
    for (unsigned pair = 0; mismatch && pair < pairMismatches_.size(); ++pair) {
      if ((mismatchPairs >> pair) & 1u) ++pairMismatches_[pair];
    }
    if (mismatch) failingPairs_ |= mismatchPairs;
    if (mismatch && !quiet_ && mismatches_ <= 8) {
      std::printf("harness: checker mismatch of pairs %x at cycle %" PRIu64 ", resume PC %08x\n", mismatchPairs, cycle_,
                  model_.pc());
    }
    withheldAtEdge_ = withhold;
    if (withhold) {
      ++withholds_;
      afterWithhold_ = true;
      withheldGroup(cause);
    }
    if (splitIssue) ++splitIssues_;
  }

  // A syndrome as the safety manager records it, without the field mask
  struct Syndrome {
    bool valid = false;
    unsigned cause = 0;
    unsigned pair = 0;
    uint32_t bundlePc = 0;
  };
  const Syndrome& firstSyndrome() const { return firstSyndrome_; }
  const Syndrome& lastSyndrome() const { return lastSyndrome_; }
  unsigned faultyPairs() const { return faultyPairs_; }
  bool withheldAtEdge() const { return withheldAtEdge_; }

  // Compare the GPRs rebuilt from the commit stream. A run that ends between the groups of a
  // split bundle leaves the model ahead by the slots still to commit, so their registers are skipped.
  bool compareGprs() {
    std::set<unsigned> ahead;
    for (size_t slot = next_; active_ && slot < pending_.slots.size(); ++slot) {
      if (pending_.slots[slot].rdWrite) ahead.insert(pending_.slots[slot].rd);
    }
    bool same = true;
    for (unsigned index = 1; index < config_.numRegs; ++index) {
      if (ahead.count(index)) continue;
      if (dutGprs_[index] != model_.gpr(index)) {
        std::printf("harness: x%u expected %08x, seen %08x\n", index, model_.gpr(index),
                    dutGprs_[index]);
        same = false;
      }
    }
    return same;
  }

  bool bundleOpen() const { return active_; }

  // Planted TCM upsets, to bound the correction counters from below
  void plantUncorrectable(uint32_t address) { uncorrectable_[address & ~3u] = false; }
  unsigned uncorrectableTrapped(bool code) const {
    unsigned count = 0;
    for (const auto& [address, trapped] : uncorrectable_) {
      count += trapped && ((address - cor::DTCM_BASE < config_.dtcmBytes) != code);
    }
    return count;
  }
  void plantItcm(uint32_t address) { plantedCode_[address & ~(config_.bundleBytes() - 1)] = false; }
  void plantDtcm(uint32_t address) { plantedData_[address & ~3u] = 0; }

  // A fetch-flag parity upset of the bundle in D, which its withhold must record with the flag's cause
  void plantFlag(uint32_t bundlePc) {
    flagPlanted_ = true;
    flagPc_ = bundlePc & ~(config_.bundleBytes() - 1);
  }
  bool flagPending() const { return flagPlanted_; }
  unsigned plantedCodeRun() const {
    unsigned count = 0;
    for (const auto& [bundlePc, run] : plantedCode_) count += run;
    return count;
  }
  unsigned plantedDataLoaded() const {
    unsigned count = 0;
    for (const auto& [word, first] : plantedData_) count += first == 2;
    return count;
  }

  // Core reset alone: the model restarts, and the counters of the safety manager start again
  void coreReset() {
    active_ = false;
    afterWithhold_ = false;
    halted_ = false;
    ebreakHalt_ = false;
    stepping_ = false;
    haltValid_ = false;
    irqDeferred_ = false;
    irqMayDefer_ = false;
    mismatches_ = 0;
    withholds_ = 0;
    pairMismatches_.fill(0);
    firstSyndrome_ = Syndrome();
    lastSyndrome_ = Syndrome();
    retries_.fill(0);
    failingPairs_ = 0;
    faultyPairs_ = 0;
    if (device_) {
      for (const ExpectedStore& store : expectedStores_) {
        model_.setDeviceRamWord(store.effect.address, device_->ramWord(store.effect.address));
      }
    }
    expectedStores_.clear();
    coreRelease_ = cycle_;
    dutGprs_.assign(config_.numRegs, 0);
    model_.coreReset(0);
  }

  // Halt and interrupt entry reported beside the commit record
  void sysEvents(bool irqTaken, unsigned source, bool halted, bool machine) {
    if (failed_) return;
    machine_ = machine;
    if (halted && !halted_) {
      haltEntry();
      if (onHalt) onHalt();
    }
    halted_ = halted;
    if (!irqTaken) return;
    if (active_) {
      fail("interrupt " + std::to_string(source) + " entered between the groups of bundle " + hex(pending_.bundlePc));
      return;
    }
    interruptEntry(source);
  }

  // Match the device writes whose responses returned with the committed device stores
  void deviceWrites() {
    if (!device_ || failed_) return;
    deviceOrphans();
    std::deque<tb::DeviceWrite>& writes = device_->writes();
    while (!writes.empty() && !failed_) {
      tb::DeviceWrite write = writes.front();
      writes.pop_front();
      std::string seen = "device write [" + hex(write.request.address) + "] strobe " + hex(write.strobe, 4);

      // A write requested before a core reset belongs to the run the reset ended
      if (coreRelease_ && write.requestCycle < coreRelease_) {
        model_.setDeviceRamWord(write.request.address, device_->ramWord(write.request.address));
        ++orphanWrites_;
        continue;
      }

      // Stores that a bus reset completed with an error never reach the bus
      while (!expectedStores_.empty() && !sameWrite(expectedStores_.front().effect, write) &&
             busResets_ && expectedStores_.front().cycle <= busWindowEnd_) {
        cutStore();
      }
      if (expectedStores_.empty()) {
        fail(seen + " with no committed store");
        return;
      }
      const cor::SlotEffect& store = expectedStores_.front().effect;
      if (!sameWrite(store, write)) {
        uint16_t strobe = static_cast<uint16_t>(store.storeStrobe << ((store.address & ~3u) % tb::AXI_BYTES));
        fail(expectedStores_.front().at + ": expected device write [" + hex(store.address) + "]=" +
             hex(store.storeData) + " strobe " + hex(strobe, 4) + ", seen " + seen);
        return;
      }
      lastStoreAck_ = write.cycle;
      expectedStores_.pop_front();
      if (write.resp != cor::AXI_OKAY) busWriteError(write.request.address);
    }
  }

  // A device store answered with an error sets the bus-error flag and records a syndrome
  void busWriteError(uint32_t address) {
    model_.busErrorSet(cycle_);
    Syndrome syndrome;
    syndrome.valid = true;
    syndrome.cause = BUS_WRITE_CAUSE;
    syndrome.bundlePc = address;
    if (!firstSyndrome_.valid) firstSyndrome_ = syndrome;
    lastSyndrome_ = syndrome;
    ++busWriteErrors_;
  }

  // Device state and traffic left over at the end of a run
  bool deviceFinal() {
    if (!device_) return true;
    deviceWrites();
    if (failed_) return false;
    bool same = true;
    if (!device_->error().empty()) {
      std::printf("harness: device: %s\n", device_->error().c_str());
      same = false;
    }
    while (!expectedStores_.empty() && busResets_ && expectedStores_.front().cycle <= busWindowEnd_) cutStore();
    if (!expectedStores_.empty()) {
      std::printf("harness: %s: committed device store never reached the bus\n", expectedStores_.front().at.c_str());
      same = false;
    }
    if (busResets_ || coreRelease_) {
      std::printf("harness: resets cut %u device reads and %u device stores, %u loads faulted and %u fetches\n",
                  cutReads_, cutStores_, cutLoadFaults_, cutFetchFaults_);
      std::printf("harness: %u device reads and %u device writes were requested before a core reset\n",
                  orphanReads_, orphanWrites_);
    }
    if (cutReads_ > cutLoadFaults_) {
      std::printf("harness: a bus reset cut %u device reads, but only %u loads took an access fault\n", cutReads_,
                  cutLoadFaults_);
      same = false;
    }
    for (const tb::DeviceRead& read : device_->reads()) {
      if (read.request.id != tb::ID_DEVICE) continue;
      std::printf("harness: device read [%08x] at cycle %" PRIu64 " that no committed load explains\n",
                  read.request.address, read.cycle);
      same = false;
      break;
    }
    if (device_->fifoPops() != model_.fifoPops()) {
      std::printf("harness: device FIFO popped %u times, expected %u\n", device_->fifoPops(), model_.fifoPops());
      same = false;
    }
    for (uint32_t offset = 0; offset < cor::DEVICE_RAM_BYTES; offset += 4) {
      uint32_t address = cor::DEVICE_RAM_BASE + offset;
      if (cutWords_.count(address)) continue;
      if (device_->ramWord(address) != model_.deviceRamWord(address)) {
        std::printf("harness: device RAM %08x expected %08x, seen %08x\n", address, model_.deviceRamWord(address),
                    device_->ramWord(address));
        same = false;
        break;
      }
    }
    return same;
  }

 private:
  // Syndrome of a withheld group, and the retry counts that mark a pair faulty
  void withheldGroup(unsigned cause) {
    Syndrome syndrome;
    syndrome.valid = true;
    syndrome.cause = cause;
    syndrome.pair = cause == 1 && failingPairs_ ? __builtin_ctz(failingPairs_) : 0;
    syndrome.bundlePc = active_ ? pending_.bundlePc : model_.pc() & ~(config_.bundleBytes() - 1);
    if (flagPlanted_ && cause == WITHHOLD_ECC && syndrome.bundlePc == flagPc_) {
      syndrome.cause = FETCH_FLAG_CAUSE;
      flagPlanted_ = false;
    }
    if (!firstSyndrome_.valid) firstSyndrome_ = syndrome;
    lastSyndrome_ = syndrome;
    uint32_t limits = model_.configReg(0xc00);
    unsigned limit = (limits ? limits : 0x0803u) & 0xfu;
    for (unsigned pair = 0; pair < retries_.size(); ++pair) {
      retries_[pair] = ((failingPairs_ >> pair) & 1u) ? std::min(retries_[pair] + 1, 15u) : 0;
      if (limit && retries_[pair] >= limit) faultyPairs_ |= 1u << pair;
    }
    failingPairs_ = 0;
  }

  static bool isDivide(uint32_t word) {
    return (word & 0x7fu) == 0x33u && (word >> 25) == 1u && ((word >> 12) & 7u) >= 4u;
  }

  // A divide among the slots that the bundle's first group commits, or among those of the commit
  // record when one is given
  bool firstGroupDivides(const cor::BundleResult& bundle, const DutCommit* dut) const {
    for (const cor::SlotEffect& effect : bundle.slots) {
      bool first = dut ? dut->slots[effect.slot].valid : !bundle.split || effect.slot < config_.halfSlots();
      if (isDivide(effect.word) && first) return true;
    }
    return false;
  }

  // The device load, or the window load behind a window store, that stands ahead of the first
  // group's first divide. The core retries such a load at an entry, so the divide behind it does
  // not commit.
  const cor::SlotEffect* retriedBeforeDivide(const cor::BundleResult& bundle) const {
    const cor::SlotEffect* retried = nullptr;
    bool windowStore = false;
    for (const cor::SlotEffect& effect : bundle.slots) {
      if (bundle.split && effect.slot >= config_.halfSlots()) break;
      if (isDivide(effect.word)) return retried;
      bool window = (effect.load || effect.store) && effect.address - cor::LRW_BASE < cor::LRW_REGISTERS;
      if (!retried && effect.load && (effect.device || (window && windowStore))) retried = &effect;
      windowStore = windowStore || (window && effect.store);
    }
    return nullptr;
  }

  static bool hasEffect(const DutSlot& seen) {
    return (seen.rdWrite && seen.rd != 0) || seen.accWrite || seen.load || seen.store;
  }

  void traceSlot(uint32_t pc, const DutSlot& seen) {
    if (seen.rdWrite && seen.rd != 0) {
      if (seen.rd < dutGprs_.size()) dutGprs_[seen.rd] = seen.rdData;
      cor::traceRegister(trace_, pc, seen.rd, seen.rdData);
    }
    if (seen.store) {
      lastStoreCycle_ = cycle_;
      for (unsigned byte = 0; trackStores_ && byte < 4; ++byte) {
        if (!((seen.strobe >> byte) & 1u)) continue;
        uint32_t byteAddress = (seen.address & ~3u) + byte;
        storeCycles_[byteAddress] = cycle_;
        if (onStoreByte) onStoreByte(byteAddress, static_cast<uint8_t>(seen.storeData >> (8 * byte)));
      }
      unsigned size = __builtin_popcount(seen.strobe);
      uint32_t address = (seen.address & ~3u) | (seen.strobe ? __builtin_ctz(seen.strobe) : 0);
      cor::traceStore(trace_, pc, address, size, seen.storeData);
    }
  }

  void compareSlot(const std::string& where, const cor::SlotEffect& expected, const DutSlot& seen) {
    std::string at = where + " slot " + std::to_string(expected.slot) + " (" + hex(expected.word) + ")";
    bool seenRd = seen.rdWrite && seen.rd != 0;
    if (expected.rdWrite != seenRd || (seenRd && seen.rd != expected.rd)) {
      fail(at + ": expected " + (expected.rdWrite ? "x" + std::to_string(expected.rd) + " write" : "no GPR write") +
           ", seen " + (seenRd ? "x" + std::to_string(seen.rd) + " write" : "no GPR write"));
      return;
    }
    if (seenRd && expected.load && expected.rdUnknown) {
      if (expected.rdAlternateValid && seen.rdData != expected.rdData && seen.rdData != expected.rdAlternate) {
        fail(at + ": expected x" + std::to_string(expected.rd) + "=" + hex(expected.rdData) + " or " +
             hex(expected.rdAlternate) + ", seen " + hex(seen.rdData));
        return;
      }
      model_.setGpr(expected.rd, seen.rdData);
    } else if (seenRd && !expected.rdUnknown && seen.rdData != expected.rdData) {
      fail(at + ": expected x" + std::to_string(expected.rd) + "=" + hex(expected.rdData) + ", seen " +
           hex(seen.rdData));
      return;
    }
    if (seenRd && expected.rdUnknown) model_.adoptCsrRead(expected, seen.rdData);
    if (expected.accWrite != seen.accWrite ||
        (seen.accWrite && (seen.acc != expected.acc || seen.accData != expected.accData))) {
      fail(at + ": expected " + (expected.accWrite ? "acc" + std::to_string(expected.acc) + "=" + hex(expected.accData, 16)
                                                   : std::string("no accumulator write")) +
           ", seen " + (seen.accWrite ? "acc" + std::to_string(seen.acc) + "=" + hex(seen.accData, 16)
                                      : std::string("no accumulator write")));
      return;
    }
    if (expected.load != seen.load || (seen.load && seen.address != expected.address)) {
      fail(at + ": expected " + (expected.load ? "load from " + hex(expected.address) : std::string("no load")) +
           ", seen " + (seen.load ? "load from " + hex(seen.address) : std::string("no load")));
      return;
    }
    if (expected.load && expected.device) deviceRead(at, expected.address, expected.size, false);
    auto planted = plantedData_.find(expected.address & ~3u);
    if ((expected.load || expected.store) && planted != plantedData_.end() && !planted->second) {
      planted->second = expected.load ? 2 : 1;
    }
    if (expected.store && expected.device) expectedStores_.push_back({at, expected, cycle_});
    uint32_t byteMask = 0;
    for (int byte = 0; byte < 4; ++byte) {
      if ((seen.strobe >> byte) & 1u) byteMask |= 0xffu << (8 * byte);
    }
    if (expected.store != seen.store ||
        (seen.store && ((seen.address & ~3u) != (expected.address & ~3u) ||
                        seen.strobe != expected.storeStrobe ||
                        (seen.storeData & byteMask) != expected.storeData))) {
      fail(at + ": expected " +
           (expected.store ? "store [" + hex(expected.address) + "]=" + hex(expected.storeData) + " strobe " +
                                 hex(expected.storeStrobe, 1)
                           : std::string("no store")) +
           ", seen " +
           (seen.store ? "store [" + hex(seen.address) + "]=" + hex(seen.storeData) + " strobe " + hex(seen.strobe, 1)
                       : std::string("no store")));
    }
  }

 public:
  // Debug breakpoints and steps as the debug driver sets them
  void debugBreakpoint(unsigned slot, uint32_t address, bool enable) {
    breakpoints_[slot & 3] = enable ? (address | 1u) : 0;
  }

  void debugStep() {
    stepping_ = true;
    stepBundles_ = 0;
  }

  // A GPR written over the debug port never appears in the commit stream
  void debugGprWritten(unsigned space, uint32_t index, uint64_t value) {
    if (space == 0 && index != 0 && index < dutGprs_.size()) dutGprs_[index] = static_cast<uint32_t>(value);
  }

 private:
  // A halt lands between bundles, and a step runs exactly one
  void haltEntry() {
    if (active_) fail("halt between the groups of bundle " + hex(pending_.bundlePc));
    ebreakHalt_ = false;
    if (stepping_ && stepBundles_ != 1) {
      fail("single step ran " + std::to_string(stepBundles_) + " bundles before halting at " + hex(model_.pc()));
    }
    stepping_ = false;
    haltPc_ = model_.pc();
    haltValid_ = true;

    // Fail a halt taken with a device read on the bus that no committed load explains
    if (!device_ || failed_) return;
    deviceOrphans();
    for (const tb::DeviceRead& read : device_->reads()) {
      if (read.request.id != tb::ID_DEVICE) continue;
      fail("halted before " + hex(haltPc_) + " after the device read of " + hex(read.request.address) +
           " went out for a bundle that has not committed");
      return;
    }
  }

  // A bundle at an enabled breakpoint must be preceded by a halt there
  bool breakpointMissed() {
    uint32_t bundlePc = model_.pc() & ~(config_.bundleBytes() - 1);
    // The replay of a withheld group commits before any halt, as it does before an interrupt
    bool resumed = (haltValid_ && haltPc_ == model_.pc()) || afterWithhold_;
    haltValid_ = false;
    for (uint32_t breakpoint : breakpoints_) {
      if ((breakpoint & 1u) && (breakpoint & ~3u) == bundlePc && !resumed) {
        fail("bundle " + hex(bundlePc) + " committed at an enabled breakpoint without a halt");
        return true;
      }
    }
    return false;
  }

  // Interrupt entry, which commits nothing, legal only where the model allows it
  void interruptEntry(unsigned source) {
    std::string where = "interrupt " + std::to_string(source) + " entered at " + hex(model_.pc());
    if (model_.pc() & (config_.bundleBytes() - 1)) {
      fail(where + ": the resume PC is inside a bundle");
      return;
    }
    if (afterWithhold_) {
      fail(where + ": a withheld group has not committed yet");
      return;
    }
    // A device store that a bus reset completed sets the flag at a time the bus does not show
    if (source == cor::NUM_IRQS - 1 && !model_.busError() && busResets_ && cycle_ <= busWindowEnd_ + irqBound_) {
      model_.busErrorSet(cycle_);
      ++resetBusErrors_;
    }
    // The group replaced must not commit a divide, unless the bundle before it went ahead of the
    // entry or a retried load stands ahead of the divide
    if (!irqMayDefer_) {
      cor::Model ahead = model_;
      cor::BundleResult group = ahead.step();
      const cor::SlotEffect* retried = retriedBeforeDivide(group);
      if (!retried && firstGroupDivides(group, nullptr)) {
        fail(where + ": the interrupt replaced a first group that commits a divide");
        return;
      }

      // A device load gives way only while it waits to issue
      if (retried && retried->device && deviceReadOut()) {
        fail(where + ": the entry replaced the group of the device load at " + hex(retried->pc) +
             " after the load reached the bus");
        return;
      }
    }
    irqDeferred_ = false;
    irqMayDefer_ = false;
    cor::BundleResult entry;
    std::string error;
    if (!model_.irqEntry(source, cycle_, irqBound_, entry, error)) {
      fail(where + ": " + error);
      return;
    }
    ++irqEntries_;
    ++stepBundles_;
  }

 public:
  uint64_t irqEntries() const { return irqEntries_; }

 private:
  // A store and the write that reached the device agree in address, size, strobes and data
  static bool sameWrite(const cor::SlotEffect& store, const tb::DeviceWrite& write) {
    uint32_t lane = (store.address & ~3u) % tb::AXI_BYTES;
    uint16_t strobe = static_cast<uint16_t>(store.storeStrobe << lane);
    bool same = write.request.id == tb::ID_DEVICE && write.request.address == store.address &&
                (1u << write.request.size) == store.size && write.strobe == strobe;
    for (unsigned byte = 0; byte < 4 && same; ++byte) {
      if ((store.storeStrobe >> byte) & 1u) same = write.data[lane + byte] == ((store.storeData >> (8 * byte)) & 0xffu);
    }
    return same;
  }

  // Drop a store that a bus reset cut, and accept either value of its word
  void cutStore() {
    std::printf("harness: %s: device store to %08x cut by the bus reset\n", expectedStores_.front().at.c_str(),
                expectedStores_.front().effect.address);
    cutWords_.insert(expectedStores_.front().effect.address & ~3u);
    ++cutStores_;
    expectedStores_.pop_front();
  }

  // A device read on the bus that no committed load explains
  bool deviceReadOut() {
    if (!device_) return false;
    deviceOrphans();
    for (const tb::DeviceRead& read : device_->reads()) {
      if (read.request.id == tb::ID_DEVICE) return true;
    }
    return false;
  }

  // Reads that a reset cut or whose response the core discarded, with the FIFO pops they made
  void deviceOrphans() {
    std::deque<tb::DeviceRead>& cut = device_->cutReads();
    while (!cut.empty()) {
      if (cor::deviceRegion(cut.front().request.address) == cor::DEVICE_FIFO) model_.fifoPopped();
      ++cutReads_;
      cut.pop_front();
    }
    if (!coreRelease_) return;
    std::deque<tb::DeviceRead>& reads = device_->reads();
    for (auto read = reads.begin(); read != reads.end();) {
      if (read->request.id == tb::ID_DEVICE && read->requestCycle < coreRelease_) {
        if (cor::deviceRegion(read->request.address) == cor::DEVICE_FIFO) model_.fifoPopped();
        read = reads.erase(read);
        ++orphanReads_;
      } else {
        ++read;
      }
    }
  }

  // A device load or refill that the bus reset completed with an error faults in the model too
  void busResetFault(const DutCommit& dut) {
    if (!cor::deviceAddress(dut.tval)) return;
    if (dut.cause == cor::CAUSE_LOAD_ACCESS && cor::deviceResponse(dut.tval) == cor::AXI_OKAY) {
      model_.cutDeviceLoad(dut.tval);
      ++cutLoadFaults_;
    } else if (dut.cause == cor::CAUSE_INSTR_ACCESS && dut.tval == model_.pc()) {
      model_.cutFetch(dut.tval);
      ++cutFetchFaults_;
    }
  }

  // A committed device load, or its bus fault, took exactly one read since the last one
  void deviceRead(const std::string& at, uint32_t address, unsigned size, bool fault) {
    if (!device_) return;
    std::deque<tb::DeviceRead>& reads = device_->reads();
    while (!reads.empty() && reads.front().request.id != tb::ID_DEVICE) reads.pop_front();
    if (reads.empty()) {
      fail(at + ": device load of " + hex(address) + " never reached the bus");
      return;
    }
    tb::DeviceRead read = reads.front();
    reads.pop_front();
    for (const tb::DeviceRead& later : reads) {
      if (later.request.id == tb::ID_DEVICE) {
        fail(at + ": device load of " + hex(address) + " reached the bus more than once");
        return;
      }
    }
    if (read.request.address != address || (!fault && (1u << read.request.size) != size) ||
        (read.resp != cor::AXI_OKAY) != fault) {
      fail(at + ": expected device read of " + hex(address) + (fault ? " with an error" : "") + ", seen " +
           hex(read.request.address) + " size " + std::to_string(1u << read.request.size) + " response " +
           std::to_string(read.resp));
      return;
    }

    // Older device stores must have their responses before the read goes out
    deviceWrites();
    while (!expectedStores_.empty() && busResets_ && expectedStores_.front().cycle <= busWindowEnd_) cutStore();
    if (!expectedStores_.empty() || (lastStoreAck_ && lastStoreAck_ >= read.cycle)) {
      fail(at + ": device load of " + hex(address) + " went out before an older device store was acknowledged");
    }
  }

  void finishBundle(const std::string& where, const DutCommit& dut) {
    active_ = false;
    if (commitLog_) std::fprintf(commitLog_, "%" PRIu64 " %08x %d\n", cycle_, pending_.bundlePc, pending_.split ? 1 : 0);
    if (plantedCode_.count(pending_.bundlePc)) plantedCode_[pending_.bundlePc] = true;
    bool accessFault = pending_.trap && (pending_.cause == cor::CAUSE_INSTR_ACCESS || pending_.cause == cor::CAUSE_LOAD_ACCESS);
    if (accessFault && uncorrectable_.count(pending_.tval & ~3u)) uncorrectable_[pending_.tval & ~3u] = true;
    // The replay of a withheld group commits before the halt of a step, so it adds no step
    if (!(stepping_ && stepBundles_ >= 1 && pendingReplayed_)) ++stepBundles_;
    ebreakHalt_ = pending_.debugHalt;
    if (pending_.nextPcUnknown) {
      model_.adoptNextPc(pending_, dut.nextPc);
    } else if (dut.nextPc != pending_.nextPc) {
      fail(where + ": expected next PC " + hex(pending_.nextPc) + ", seen " + hex(dut.nextPc));
      return;
    }
    if (pending_.trap && pending_.cause == cor::CAUSE_ECALL_M && model_.gpr(17) == 93 && !exited_) {
      exited_ = true;
      trace_ = nullptr;
      exitCode_ = static_cast<int>(model_.gpr(10));
      exitCycle_ = cycle_;
      exitSplits_ = splits_;
      exitBundles_ = bundles_;
      exitOutsideMandatory_ = outsideMandatory_;
    }
  }

  cor::Config config_;
  cor::Model model_;
  cor::BundleResult pending_;
  size_t next_ = 0;
  bool active_ = false;
  bool failed_ = false;
  bool quiet_ = false;
  std::string message_;
  bool exited_ = false;
  int exitCode_ = -1;
  uint64_t exitCycle_ = 0;
  uint64_t exitSplits_ = 0;
  uint64_t exitBundles_ = 0;
  uint64_t exitOutsideMandatory_ = 0;
  uint64_t cycle_ = 0;
  uint64_t lastStoreCycle_ = 0;
  uint64_t splits_ = 0;
  uint64_t bundles_ = 0;
  uint64_t outsideMandatory_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t withholds_ = 0;
  std::array<uint64_t, 4> pairMismatches_{};
  std::array<unsigned, 4> retries_{};
  unsigned failingPairs_ = 0;
  unsigned faultyPairs_ = 0;
  bool withheldAtEdge_ = false;
  Syndrome firstSyndrome_;
  Syndrome lastSyndrome_;
  std::map<uint32_t, bool> plantedCode_;
  std::map<uint32_t, bool> uncorrectable_;
  std::map<uint32_t, unsigned> plantedData_;
  bool flagPlanted_ = false;
  uint32_t flagPc_ = 0;
  bool trackStores_ = false;
  std::map<uint32_t, uint64_t> storeCycles_;
  uint64_t splitIssues_ = 0;
  std::vector<uint32_t> dutGprs_;
  DutCommit record_;
  bool afterWithhold_ = false;

  // A first group that committed a divide while a request was overdue, or while one was pending
  bool irqDeferred_ = false;
  bool irqMayDefer_ = false;
  bool machine_ = true;
  uint64_t irqBound_ = cor::IRQ_ENTRY_CYCLES;
  bool dtcmReplayFirst_ = false;
  uint64_t irqEntries_ = 0;
  bool halted_ = false;
  bool ebreakHalt_ = false;
  bool firstGroupSeen_ = false;
  bool pendingReplayed_ = false;
  bool stepping_ = false;
  unsigned stepBundles_ = 0;
  uint32_t haltPc_ = 0;
  bool haltValid_ = false;
  uint32_t breakpoints_[4] = {};
  tb::AxiDevice* device_ = nullptr;
  struct ExpectedStore {
    std::string at;
    cor::SlotEffect effect;
    uint64_t cycle = 0;
  };
  std::deque<ExpectedStore> expectedStores_;
  uint64_t lastStoreAck_ = 0;
  uint64_t busResets_ = 0;
  uint64_t busWindowEnd_ = 0;
  uint64_t coreRelease_ = 0;
  unsigned cutReads_ = 0;
  unsigned cutStores_ = 0;
  unsigned cutLoadFaults_ = 0;
  unsigned cutFetchFaults_ = 0;
  unsigned busWriteErrors_ = 0;
  unsigned resetBusErrors_ = 0;
  unsigned orphanReads_ = 0;
  unsigned orphanWrites_ = 0;
  std::set<uint32_t> cutWords_;
  FILE* trace_ = nullptr;
  FILE* commitLog_ = nullptr;
};

Harness* harness = nullptr;
cor::IrqStimulus irqStimulus;
uint64_t irqOrigin = 0;
fi::Tracker* fiTracker = nullptr;
uint64_t fiStart = 0;
uint64_t fiNow = 0;
unsigned fiSlots = 8;
bool fiCommitted = false;
std::map<uint32_t, uint32_t> fiEndDtcm;
std::map<std::tuple<std::string, int, int>, svScope> ramScopes;
bool ramScopeMissing = false;

// Plusarg value, or the fallback
std::string plusarg(int argc, char** argv, const std::string& name, const std::string& fallback) {
  std::string prefix = "+" + name + "=";
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], prefix.c_str(), prefix.size()) == 0) return argv[index] + prefix.size();
  }
  return fallback;
}

// Program word at a PC, from the loaded image
uint32_t programWord(uint32_t pc) {
  if (!harness || pc >= harness->model().config().itcmBytes) return 0;
  return harness->model().itcmWord(pc / 4);
}

// Whether a bundle holds a divide or remainder, whose replay is a known limit
bool divideBundle(uint32_t bundlePc) {
  for (unsigned slot = 0; slot < fiSlots; ++slot) {
    uint32_t word = programWord(bundlePc + 4 * slot);
    if ((word & 0x7f) == 0x33 && (word >> 25) == 1 && ((word >> 12) & 7) >= 4) return true;
  }
  return false;
}

// Reads of the cycle counter, whose value a replay changes
bool cycleCounterRead(uint32_t word) {
  uint32_t csr = word >> 20;
  bool counter = csr == 0xb00 || csr == 0xb80 || csr == 0xc00 || csr == 0xc80 || csr == 0xc01 || csr == 0xc81;
  return (word & 0x7f) == 0x73 && ((word >> 12) & 7) != 0 && counter;
}

// Slots and trap of one commit record, NOP slots without effects left out
std::vector<fi::Entry> flatten(const DutCommit& record) {
  std::vector<fi::Entry> entries;
  for (unsigned index = 0; index < MAX_SLOTS; ++index) {
    const DutSlot& seen = record.slots[index];
    if (!seen.valid) continue;
    bool rdWrite = seen.rdWrite && seen.rd != 0;
    bool effect = rdWrite || seen.accWrite || seen.load || seen.store;
    if (!effect && programWord(record.bundlePc + 4 * index) == cor::NOP_WORD) continue;
    uint32_t byteMask = 0;
    for (int byte = 0; byte < 4; ++byte) {
      if ((seen.strobe >> byte) & 1u) byteMask |= 0xffu << (8 * byte);
    }
    fi::Entry entry;
    entry.pc = record.bundlePc;
    entry.slot = index;
    entry.value[0] = rdWrite ? (seen.rd << 1 | 1u) : 0;
    entry.value[1] = rdWrite && !cycleCounterRead(programWord(record.bundlePc + 4 * index)) ? seen.rdData : 0;
    entry.value[2] = seen.accWrite ? (seen.acc << 1 | 1u) : 0;
    entry.value[3] = seen.accWrite ? seen.accData : 0;
    entry.value[4] = (seen.load || seen.store) ? (static_cast<uint64_t>(seen.address) << 8 | seen.strobe << 2 |
                                                  (seen.store ? 2u : 0u) | (seen.load ? 1u : 0u))
                                               : 0;
    entry.value[5] = seen.store ? (seen.storeData & byteMask) : 0;
    entries.push_back(entry);
  }
  if (record.trap) {
    fi::Entry entry;
    entry.pc = record.bundlePc;
    entry.slot = fi::Entry::TRAP;
    entry.value[0] = record.cause;
    entry.value[1] = record.epc;
    entry.value[2] = record.tval;
    entry.value[3] = record.nextPc;
    entries.push_back(entry);
  }
  return entries;
}

bool ramWrite(const std::string& tag, unsigned column, unsigned row, unsigned index, uint64_t codeword) {
  auto found = ramScopes.find(std::make_tuple(tag, static_cast<int>(column), static_cast<int>(row)));
  if (found == ramScopes.end()) return false;
  svSetScope(found->second);
  cor_ram_write(static_cast<int>(index), codeword);
  return true;
}

bool ramRead(const std::string& tag, unsigned column, unsigned row, unsigned index, uint64_t& codeword) {
  auto found = ramScopes.find(std::make_tuple(tag, static_cast<int>(column), static_cast<int>(row)));
  if (found == ramScopes.end()) return false;
  svSetScope(found->second);
  codeword = static_cast<uint64_t>(cor_ram_read(static_cast<int>(index)));
  return true;
}

// TCM byte at an address, from the data bits of its codeword
bool tcmByte(const cor::Config& config, uint32_t address, uint8_t& byte) {
  bool dtcm = address - cor::DTCM_BASE < config.dtcmBytes;
  uint32_t word = dtcm ? (address - cor::DTCM_BASE) / 4 : address / 4;
  unsigned columns = dtcm ? DTCM_BANKS : config.numSlots;
  uint64_t codeword = 0;
  if (!dtcm && address >= config.itcmBytes) return false;
  if (!ramRead(dtcm ? "dtcm" : "itcm", word % columns, word / columns / MACRO_WORDS, word / columns % MACRO_WORDS,
               codeword)) {
    return false;
  }
  byte = static_cast<uint8_t>(codeword >> (8 * (address & 3)));
  return true;
}

// After a core reset the program's DTCM holds every committed store but the newest few, which
// were still in the store buffer and drain in order. Find how many were lost and take the DTCM as
// it stands. DMA traffic beside the program stays above the program's 16 KiB.
bool dtcmAfterCoreReset(cor::Model& model, const cor::Config& config, const std::set<uint32_t>& skip,
                        unsigned& lost, std::string& error) {
  constexpr uint32_t PROGRAM_WORDS = 16 * 1024 / 4;
  const std::deque<cor::Model::StoreRecord>& log = model.storeLog();
  std::set<uint32_t> touched;
  for (const cor::Model::StoreRecord& record : log) touched.insert(record.wordOffset);
  std::map<uint32_t, uint32_t> seen;
  for (uint32_t word = 0; word < std::min(config.dtcmBytes / 4, PROGRAM_WORDS); ++word) {
    if (skip.count(word)) continue;
    uint64_t codeword = 0;
    ramRead("dtcm", word % DTCM_BANKS, word / DTCM_BANKS / MACRO_WORDS, word / DTCM_BANKS % MACRO_WORDS, codeword);
    uint32_t data = static_cast<uint32_t>(codeword);
    uint32_t expected = touched.count(word) ? data : model.dtcmWord(word);
    if (codeword != cor::encode32(expected, true, word)) {
      error = "DTCM " + hex(cor::DTCM_BASE + 4 * word) + " holds " + hex(codeword, 10) + ", expected " +
              hex(cor::encode32(expected, true, word), 10);
      return false;
    }
    if (touched.count(word)) seen[word] = data;
  }

  // Undo the newest stores one at a time until the DTCM agrees
  std::map<uint32_t, uint32_t> undone;
  for (const auto& [word, data] : seen) undone[word] = model.dtcmWord(word);
  for (lost = 0; lost <= std::min<size_t>(STORE_BUFFER_ENTRIES, log.size()); ++lost) {
    if (lost) undone[log[log.size() - lost].wordOffset] = log[log.size() - lost].before;
    bool same = true;
    for (const auto& [word, data] : seen) same = same && undone[word] == data;
    if (same) {
      for (const auto& [word, data] : seen) model.setDtcmWord(word, data);
      return true;
    }
  }
  error = "the DTCM matches no state in which only the newest " + std::to_string(STORE_BUFFER_ENTRIES) +
          " committed stores are lost";
  for (const auto& [word, data] : seen) {
    if (data != model.dtcmWord(word)) {
      error += " (" + hex(cor::DTCM_BASE + 4 * word) + " holds " + hex(data) + ", all stores give " +
               hex(model.dtcmWord(word)) + ")";
      break;
    }
  }
  return false;
}

// Golden run of one program, for fault injection
bool saveGolden(const std::string& path, const fi::Tracker& tracker, const cor::Config& config,
                uint64_t outsideMandatory) {
  fi::Golden golden;
  golden.cycles = tracker.lastCommit;
  golden.outsideMandatory = outsideMandatory;
  golden.firstCommit = tracker.firstCommit;
  golden.lastCommit = tracker.lastCommit;
  golden.entries = tracker.recorded;
  std::set<uint32_t> fetched;
  std::set<uint32_t> accessed;
  for (const fi::Entry& entry : golden.entries) {
    for (unsigned slot = 0; slot < config.numSlots && entry.pc < config.itcmBytes; ++slot) {
      fetched.insert(entry.pc + 4 * slot);
    }
    uint32_t address = static_cast<uint32_t>(entry.value[4] >> 8) & ~3u;
    if (entry.slot != fi::Entry::TRAP && (entry.value[4] & 3u) && address >= cor::DTCM_BASE &&
        address < cor::DTCM_BASE + config.dtcmBytes) {
      accessed.insert(address);
    }
  }
  golden.fetched.assign(fetched.begin(), fetched.end());
  golden.accessed.assign(accessed.begin(), accessed.end());
  golden.dtcm = fiEndDtcm;
  return golden.save(path);
}

// Injection runs, each forked from the golden run just before its upset
struct FaultRun {
  int argc;
  char** argv;
  Vtb_top* top;
  VerilatedContext* context;
  Harness& checker;
  const cor::Config& config;
  std::function<void(const std::function<void()>&)> tick;
  uint64_t& cycle;
  uint64_t startCycle;

  uint64_t done() const { return cycle - startCycle; }

  // TCM word of the upset, to tell whether the core corrected it in place
  struct UpsetWord {
    std::string tag;
    unsigned column = 0;
    unsigned row = 0;
    unsigned index = 0;
    uint64_t codeword = 0;
    bool valid = false;
  } upsetWord;

  static std::string clean(std::string text) {
    std::replace(text.begin(), text.end(), ',', ';');
    std::replace(text.begin(), text.end(), '\n', ' ');
    return text;
  }

  static std::string row(const fi::Injection& injection, const std::string& kind, const std::string& detail,
                         const std::string& counts = ",,,,,,,") {
    return injection.id + "," + injection.target + "," + std::to_string(injection.bit) + "," +
           std::to_string(injection.cycle) + "," + kind + counts + "," + clean(detail);
  }

  // Flip a flop bit or a TCM codeword bit
  bool apply(const fi::Injection& injection, const fi::Flops& flops, std::string& error) {
    const std::string& target = injection.target;
    std::string tag = target.substr(0, 5);
    if (tag != "itcm:" && tag != "dtcm:") return flops.flip(target, injection.bit, error);
    uint32_t address = static_cast<uint32_t>(std::strtoul(target.c_str() + 5, nullptr, 0));
    unsigned column = 0;
    unsigned row = 0;
    unsigned index = 0;
    if (tag == "itcm:") {
      uint32_t word = address / 4;
      if (address >= config.itcmBytes) {
        error = "address outside the ITCM";
        return false;
      }
      column = word % config.numSlots;
      row = word / config.numSlots / MACRO_WORDS;
      index = word / config.numSlots % MACRO_WORDS;
    } else {
      uint32_t word = (address - cor::DTCM_BASE) / 4;
      if (address < cor::DTCM_BASE || address >= cor::DTCM_BASE + config.dtcmBytes) {
        error = "address outside the DTCM";
        return false;
      }
      column = word % DTCM_BANKS;
      row = word / DTCM_BANKS / MACRO_WORDS;
      index = word / DTCM_BANKS % MACRO_WORDS;
    }
    uint64_t codeword = 0;
    std::string name = target.substr(0, 4);
    if (injection.bit >= 39 || !ramRead(name, column, row, index, codeword)) {
      error = "no such TCM bit";
      return false;
    }
    ramWrite(name, column, row, index, codeword ^ (uint64_t{1} << injection.bit));
    upsetWord = {name, column, row, index, codeword, true};
    return true;
  }

  // One injection run to its verdict
  std::string child(const fi::Injection& injection, const fi::Golden& golden, const fi::Flops& flops) {
    fi::Tracker tracker = *fiTracker;
    fiTracker = &tracker;
    checker.setQuiet(true);

    // Upset at the clock edge of the injection cycle
    std::string error;
    bool applied = false;
    tick([&]() { applied = apply(injection, flops, error); });
    if (!applied) return row(injection, "error", error);

    // Run to the end of the program, a divergence or the bound
    uint64_t bound = golden.cycles + 1000;
    bool fatal = false;
    bool finished = false;
    uint64_t corrected = 0;
    uint64_t assertions = 0;
    unsigned secondWait = 0;
    while (true) {
      if (top->fault_fatal_o) fatal = true;
      if (top->fault_corrected_o) ++corrected;
      // Report an assertion and carry on, because a failed assertion also stops the simulator
      if (context->gotError()) {
        ++assertions;
        context->gotError(false);
        context->gotFinish(false);
      }
      if (context->gotFinish()) {
        finished = true;
        break;
      }
      if (tracker.diverged || fatal) break;
      uint64_t now = done();
      if (tracker.ended && ((now >= tracker.endCycle + 64 && now >= tracker.lastStoreCycle + 64) ||
                            now >= tracker.endCycle + 1000)) {
        break;
      }
      if (!tracker.ended && now >= bound) break;
      if (!injection.secondTarget.empty() && tracker.withholds > 0 && secondWait++ == injection.secondDelay) {
        bool secondApplied = false;
        tick([&]() { secondApplied = apply(injection.second(), flops, error); });
        if (!secondApplied) return row(injection, "error", error);
        continue;
      }
      tick(nullptr);
    }

    // A TCM word holding its original codeword again was corrected by the core
    bool fixedInPlace = false;
    if (upsetWord.valid) {
      uint64_t codeword = 0;
      ramRead(upsetWord.tag, upsetWord.column, upsetWord.row, upsetWord.index, codeword);
      fixedInPlace = codeword == upsetWord.codeword;
    }

    // Compare the final DTCM, where a single flipped bit still holds the right data. Words that
    // the exit loop stored to after the end hold no result of the program.
    unsigned latent = 0;
    std::string memoryDifference;
    if (tracker.ended && !tracker.diverged && !fatal && !finished) {
      for (uint32_t word = 0; word < config.dtcmBytes / 4; ++word) {
        if (tracker.storedAfterEnd.count(cor::DTCM_BASE + 4 * word)) continue;
        auto found = golden.dtcm.find(word);
        uint64_t expected = cor::encode32(found == golden.dtcm.end() ? 0 : found->second, true, word);
        uint64_t codeword = 0;
        ramRead("dtcm", word % DTCM_BANKS, word / DTCM_BANKS / MACRO_WORDS, word / DTCM_BANKS % MACRO_WORDS,
                codeword);
        int flipped = __builtin_popcountll(codeword ^ expected);
        if (flipped == 1) ++latent;
        if (flipped > 1 && memoryDifference.empty()) {
          memoryDifference = "DTCM " + hex(cor::DTCM_BASE + 4 * word) + " expected " + hex(expected, 10) +
                             ", seen " + hex(codeword, 10);
        }
      }
    }

    // Classify
    std::string kind;
    std::string detail;
    if (finished) {
      kind = "simulation";
      detail = "the design called $finish";
    } else if (tracker.diverged) {
      kind = "flow";
      detail = tracker.difference;
    } else if (fatal) {
      kind = "flow";
      detail = "fault_fatal_o rose";
    } else if (!tracker.ended) {
      kind = "flow";
      detail = "no end within " + std::to_string(bound) + " cycles, " + std::to_string(tracker.index) + " of " +
               std::to_string(golden.entries.size()) + " commits";
    } else if (tracker.dataDiffers) {
      kind = "data";
      detail = tracker.difference;
    } else if (!memoryDifference.empty()) {
      kind = "data";
      detail = memoryDifference;
    } else if (tracker.withholds || corrected || fixedInPlace) {
      kind = "corrected";
      if (fixedInPlace) detail = "TCM word corrected in place";
      if (fixedInPlace && !tracker.withholds && !corrected) detail += " without a withhold or fault_corrected_o";
    } else {
      kind = "masked";
    }
    if (!checker.message().empty() && kind != "masked" && kind != "corrected") {
      detail += "; model: " + checker.message();
    }

    // Replay latencies as cycles:cause, with m for a mismatch and d for a divide
    std::string latencies;
    for (const fi::Latency& latency : tracker.latencies) {
      latencies += (latencies.empty() ? "" : " ") + std::to_string(latency.cycles) + ":" +
                   std::to_string(latency.cause) + (latency.mismatch ? "m" : "") + (latency.divide ? "d" : "");
    }
    if (tracker.episodeOpen) {
      latencies += (latencies.empty() ? "" : " ") + std::string("open:") + std::to_string(tracker.episode.cause);
    }
    std::string counts = "," + std::to_string(done()) + "," + std::to_string(tracker.withholds) + "," +
                         std::to_string(tracker.mismatches) + "," + std::to_string(corrected) + "," +
                         std::to_string(assertions) + "," + std::to_string(latent) + "," + latencies;
    return row(injection, kind, detail, counts);
  }

  // Fork one run and collect its verdict
  std::string fork(const fi::Injection& injection, const fi::Golden& golden, const fi::Flops& flops,
                   unsigned wallSeconds) {
    if (fiTracker->diverged || fiTracker->withholds || fiTracker->mismatches) {
      return row(injection, "error", "the golden run no longer follows its record");
    }
    int channel[2];
    if (pipe(channel) != 0) return row(injection, "error", "no pipe");
    std::fflush(nullptr);
    pid_t pid = ::fork();
    if (pid < 0) return row(injection, "error", "fork failed");
    if (pid == 0) {
      close(channel[0]);
      alarm(wallSeconds);
      std::string line = child(injection, golden, flops);
      size_t written = 0;
      while (written < line.size()) {
        ssize_t count = write(channel[1], line.data() + written, line.size() - written);
        if (count <= 0) break;
        written += static_cast<size_t>(count);
      }
      close(channel[1]);
      _exit(0);
    }
    close(channel[1]);
    std::string line;
    char buffer[4096];
    ssize_t count = 0;
    while ((count = read(channel[0], buffer, sizeof buffer)) > 0) line.append(buffer, static_cast<size_t>(count));
    close(channel[0]);
    int status = 0;
    waitpid(pid, &status, 0);

    // A wall-clock limit leaves the run unclassified, any other stop is a simulation failure
    if (WIFSIGNALED(status) && WTERMSIG(status) == SIGALRM) return row(injection, "timeout", "wall-clock limit");
    if (WIFSIGNALED(status)) return row(injection, "simulation", "signal " + std::to_string(WTERMSIG(status)));
    if (line.empty() || WEXITSTATUS(status) != 0) {
      return row(injection, "simulation", "exit status " + std::to_string(WEXITSTATUS(status)) + " without a verdict");
    }
    return line;
  }

  int campaign(const std::string& goldenPath) {
    // Golden run and the injection list
    fi::Golden golden;
    if (!golden.load(goldenPath)) {
      std::printf("FAIL: cannot read the golden run %s\n", goldenPath.c_str());
      return 1;
    }
    std::vector<fi::Injection> injections;
    std::string listPath = plusarg(argc, argv, "fi_list", "");
    if (!listPath.empty()) {
      std::ifstream file(listPath);
      std::string line;
      while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        fi::Injection injection;
        if (!injection.parse(line)) {
          std::printf("FAIL: bad injection line: %s\n", line.c_str());
          return 1;
        }
        injections.push_back(injection);
      }
    } else {
      fi::Injection injection;
      injection.id = "single";
      injection.target = plusarg(argc, argv, "fi_flop", plusarg(argc, argv, "fi_tcm", ""));
      injection.bit = static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "fi_bit", "0").c_str(), nullptr, 0));
      injection.cycle = std::strtoull(plusarg(argc, argv, "fi_cycle", "0").c_str(), nullptr, 0);
      if (!injection.target.empty()) injections.push_back(injection);
    }
    if (injections.empty()) {
      std::printf("FAIL: no injections (give +fi_list=FILE, or +fi_flop=NAME or +fi_tcm=itcm:ADDR|dtcm:ADDR "
                  "with +fi_bit=N and +fi_cycle=N)\n");
      return 1;
    }
    std::stable_sort(injections.begin(), injections.end(),
                     [](const fi::Injection& a, const fi::Injection& b) { return a.cycle < b.cycle; });
    unsigned wallSeconds =
        static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "fi_wall", "600").c_str(), nullptr, 0));
    std::string outPath = plusarg(argc, argv, "fi_out", "");
    FILE* out = outPath.empty() ? stdout : std::fopen(outPath.c_str(), "w");
    if (!out) {
      std::printf("FAIL: cannot write %s\n", outPath.c_str());
      return 1;
    }
    fi::Flops flops;
    flops.scan(context, "tb.tb_top.");
    fi::Tracker parent(&golden);
    fiTracker = &parent;
    fiCommitted = false;
    std::printf("harness: %zu injections, %zu public flops, golden run of %" PRIu64 " cycles\n", injections.size(),
                flops.size(), golden.cycles);

    // Advance the golden run to each injection cycle and fork there
    size_t count = 0;
    for (const fi::Injection& injection : injections) {
      while (done() + 1 < injection.cycle && !checker.failed()) tick(nullptr);
      if (checker.failed()) {
        std::printf("FAIL: the golden run diverged from the model: %s\n", checker.message().c_str());
        return 1;
      }
      std::string line = injection.cycle == 0 || done() + 1 != injection.cycle
                             ? row(injection, "error", "injection cycle out of range")
                             : fork(injection, golden, flops, wallSeconds);
      std::fprintf(out, "%s\n", line.c_str());
      std::fflush(out);
      if (++count % 25 == 0 || count == injections.size()) {
        std::printf("harness: %zu of %zu injections done\n", count, injections.size());
        std::fflush(stdout);
      }
    }
    if (out != stdout) std::fclose(out);
    std::printf("PASS\n");
    return 0;
  }
};

}  // namespace

// RAM models announce themselves at time 0
extern "C" void cor_ram_register(const char* tag, int column, int row) {
  svScope scope = svGetScope();
  if (!scope) ramScopeMissing = true;
  ramScopes[std::make_tuple(std::string(tag), column, row)] = scope;
}

extern "C" void cor_tb_commit_slot(int slot, svBit valid, int rd, svBit rdWrite, int rdData, int acc,
                                   svBit accWrite, long long accData, svBit load, svBit store,
                                   int address, int storeData, int strobe) {
  if (!harness || slot < 0 || slot >= static_cast<int>(MAX_SLOTS)) return;
  DutSlot& record = harness->slot(static_cast<unsigned>(slot));
  record.valid = valid;
  record.rd = static_cast<unsigned>(rd);
  record.rdWrite = rdWrite;
  record.rdData = static_cast<uint32_t>(rdData);
  record.acc = static_cast<unsigned>(acc);
  record.accWrite = accWrite;
  record.accData = static_cast<uint64_t>(accData);
  record.load = load;
  record.store = store;
  record.address = static_cast<uint32_t>(address);
  record.storeData = static_cast<uint32_t>(storeData);
  record.strobe = static_cast<uint8_t>(strobe & 0xf);
}

extern "C" void cor_tb_commit(int bundlePc, svBit trap, int cause, int epc, int tval, int nextPc) {
  if (!harness) return;
  DutCommit record;
  record.bundlePc = static_cast<uint32_t>(bundlePc);
  for (unsigned index = 0; index < MAX_SLOTS; ++index) record.slots[index] = harness->slot(index);
  record.trap = trap;
  record.cause = static_cast<uint32_t>(cause);
  record.epc = static_cast<uint32_t>(epc);
  record.tval = static_cast<uint32_t>(tval);
  record.nextPc = static_cast<uint32_t>(nextPc);
  harness->commit(record);
  if (fiTracker) {
    fiTracker->commit(flatten(record), fiNow);
    fiCommitted = true;
    // Keep the DTCM of the golden run at the exit call, before the exit loop stores on
    if (harness->exited() && !fiTracker->ended && fiTracker->recorded.size()) {
      fiTracker->close(fiNow);
      for (uint32_t word = 0; word < harness->model().config().dtcmBytes / 4; ++word) {
        uint32_t data = harness->model().dtcmWord(word);
        if (data) fiEndDtcm[word] = data;
      }
    }
  }
}

extern "C" void cor_tb_flag_upset(int bundlePc) {
  if (harness) harness->plantFlag(static_cast<uint32_t>(bundlePc));
}

extern "C" void cor_tb_sys(svBit irqTaken, int irqSource, svBit halted, int priv) {
  if (harness) harness->sysEvents(irqTaken, static_cast<unsigned>(irqSource), halted, priv != 0);
}

extern "C" void cor_tb_events(svBit mismatch, svBit withhold, int withholdCause, svBit splitIssue,
                              int mismatchPairs, svBit) {
  if (harness) {
    harness->events(mismatch, withhold, static_cast<unsigned>(withholdCause), splitIssue,
                    static_cast<unsigned>(mismatchPairs));
  }
  if (fiTracker) {
    bool divide = (mismatch || withhold) && !fiTracker->episodeOpen && divideBundle(fiTracker->pendingPc());
    fiTracker->events(mismatch, withhold, static_cast<unsigned>(withholdCause), fiNow, fiCommitted, divide);
    fiCommitted = false;
  }
}

int main(int argc, char** argv) {
  // Options
  std::string build = plusarg(argc, argv, "build", COR_BUILD);
  std::string elfPath = plusarg(argc, argv, "elf", "");
  std::string modeName = plusarg(argc, argv, "mode", "mand");
  std::string tracePath = plusarg(argc, argv, "trace", "");
  uint32_t seed = static_cast<uint32_t>(std::strtoul(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0));
  uint64_t maxCycles = std::strtoull(plusarg(argc, argv, "max_cycles", "200000").c_str(), nullptr, 0);
  bool allowMismatch = plusarg(argc, argv, "allow_mismatch", "0") != "0";
  bool expectFatal = plusarg(argc, argv, "expect_fatal", "0") != "0";
  bool expectFatalHeld = plusarg(argc, argv, "expect_fatal_held", "0") != "0";
  // A run whose testbench moves a group's bundle PC leaves the syndrome PC to the program
  bool syndromePcMoved = plusarg(argc, argv, "syndrome_pc_moved", "0") != "0";
  bool expectFatalReset = plusarg(argc, argv, "expect_fatal_reset", "0") != "0";
  bool gprDoubleUpset = plusarg(argc, argv, "gpr_upset", "0") == "2";
  bool accDoubleUpset = plusarg(argc, argv, "acc_upset", "0") == "2";
  bool stuckAny = plusarg(argc, argv, "stuck_lane", "-1") != "-1" || plusarg(argc, argv, "div_stuck_lane", "-1") != "-1";
  bool stuckDetectMand = stuckAny && plusarg(argc, argv, "stuck_detect_mand", "0") != "0";
  bool dtcmReplayFirst = plusarg(argc, argv, "dtcm_replay_first", "0") != "0";
  bool deviceBus = plusarg(argc, argv, "device_bus", "0") != "0";
  bool localWindow = plusarg(argc, argv, "local_window", "1") != "0";
  unsigned busReady = static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "bus_ready", "70").c_str(), nullptr, 0));
  unsigned busDelay = static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "bus_delay", "6").c_str(), nullptr, 0));
  unsigned busDelayMin = static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "bus_delay_min", "0").c_str(), nullptr, 0));
  unsigned dmaTransfers = static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "dma", "0").c_str(), nullptr, 0));
  bool dmaMailbox = plusarg(argc, argv, "dma_mailbox", "0") != "0";
  bool dmaShared = plusarg(argc, argv, "dma_data", "0") != "0";
  std::string dmaRace = plusarg(argc, argv, "dma_race", "");
  uint16_t dmaRaceLanes = static_cast<uint16_t>(
      std::strtoul(plusarg(argc, argv, "dma_race_lanes", std::to_string(tb::RACE_LANES)).c_str(), nullptr, 0));
  std::string flopFlipText = plusarg(argc, argv, "flop_flip", "");
  unsigned icacheParity =
      static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "icache_parity", "0").c_str(), nullptr, 0));
  bool safety = plusarg(argc, argv, "safety", "1") != "0";
  std::string flopListPath = plusarg(argc, argv, "fi_flops", "");
  std::string goldenOutPath = plusarg(argc, argv, "fi_golden_out", "");
  std::string goldenPath = plusarg(argc, argv, "fi_golden", "");
  unsigned mode = modeName == "off" ? 0 : modeName == "opp" ? 1 : modeName == "mand" ? 2 : 99;
  if (build != COR_BUILD) {
    std::printf("FAIL: harness was built for %s, asked for %s\n", COR_BUILD, build.c_str());
    return 1;
  }
  cor::Config config;
  bool known = cor::configForBuild(build, config);
  config.deviceBus = deviceBus;
  config.localWindow = localWindow;
  config.icache = plusarg(argc, argv, "icache", "0") != "0";
  std::string units = plusarg(argc, argv, "units", "");
  if (!known || elfPath.empty() || mode > 2 || (!units.empty() && !cor::parseUnits(units, config.units))) {
    std::printf("FAIL: usage: +elf=FILE [+mode=off|opp|mand] [+seed=N] [+max_cycles=N] [+trace=FILE] [+commit_log=FILE] "
                "[+cfg_file=FILE] [+flip_file=FILE] [+device_bus=1] [+local_window=1] [+bus_ready=PERCENT] [+bus_delay=N] [+bus_delay_min=N] "
                "[+device_read_delays=N,...] [+irq_after_store=SOURCE@ADDR+DELAY,...] [+dma=N] [+dma_mailbox=1] "
                "[+safety=0] [+units=priv,irq,mpu,loop|all] [+irq_file=FILE] [+irq_random=N] [+irq_bound=N] "
                "[+dbg_file=FILE] [+core_reset=WHEN:CYCLES,...] [+bus_reset=WHEN:CYCLES,...] [+dma_race=SYMBOL] "
                "[+dbg_reset=WHEN:CYCLES,...] [+cfg_traffic=1|2] [+cfg_edge=EDGE@PULSE:w|r:ADDR[:DATA],...] [+dma_data=1] [+icache=1] [+refill_delay=N] [+refill_error=ADDR] "
                "[+syndrome_pc_moved=1]\n");
    return 1;
  }
  std::printf("harness: build %s, mode %s, seed %u, %s\n", build.c_str(), modeName.c_str(), seed,
              elfPath.c_str());

  // Random initial state of every flop
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  context->fatalOnError(false);
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_top>(context.get(), "tb");
#if VM_COVERAGE
  // Write the coverage counters on every way out of the run
  struct CoverageWriter {
    VerilatedContext* context;
    std::string folder;
    std::string build;
    ~CoverageWriter() {
      if (folder.empty()) return;
      std::error_code error;
      std::filesystem::create_directories(folder, error);
      std::string path = folder + "/" + build + "-XXXXXX.dat";
      int handle = ::mkstemps(path.data(), 4);
      if (handle < 0) {
        std::printf("harness: cannot write coverage into %s\n", folder.c_str());
        return;
      }
      ::close(handle);
      context->coveragep()->write(path.c_str());
    }
  };
  const char* coverageFolder = std::getenv("COR_COVERAGE_DIR");
  CoverageWriter coverageWriter{context.get(), coverageFolder ? coverageFolder : "", build};
#endif
  Harness checker(config);
  harness = &checker;
  if (gprDoubleUpset) checker.model().armGprUpset(7, 0x5afe0003u);
  if (accDoubleUpset) checker.model().armAccUpset(1, 0x5afe00045afe0004ull);
  checker.setDtcmReplayFirst(dtcmReplayFirst);

  // Interrupt stimulus from the program's sidecar or at random
  std::string irqPath = plusarg(argc, argv, "irq_file", "");
  unsigned irqPulses = static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "irq_random", "0").c_str(), nullptr, 0));
  checker.setIrqBound(std::strtoull(plusarg(argc, argv, "irq_bound", std::to_string(cor::IRQ_ENTRY_CYCLES)).c_str(), nullptr, 0));
  std::string irqError;
  if (!irqPath.empty() && !irqStimulus.load(irqPath, irqError)) {
    std::printf("FAIL: %s\n", irqError.c_str());
    return 1;
  }
  if (irqPulses) irqStimulus.randomize(seed, irqPulses, 4000);

  // Timed debug commands from the program's sidecar
  cor::DebugDriver::Hooks debugHooks;
  debugHooks.fail = [&checker](const std::string& message) { checker.fail(message); };
  debugHooks.modelRead = [&checker](unsigned space, uint32_t index, uint64_t& value) {
    return checker.model().debugRead(space, index, value);
  };
  debugHooks.modelWrite = [&checker](unsigned space, uint32_t index, uint64_t value) {
    checker.model().debugWrite(space, index, value);
    checker.debugGprWritten(space, index, value);
  };
  debugHooks.breakpoint = [&checker](unsigned slot, uint32_t address, bool enable) {
    checker.debugBreakpoint(slot, address, enable);
  };
  debugHooks.stepStarted = [&checker]() { checker.debugStep(); };
  debugHooks.control = [&checker](uint32_t control) { checker.model().setEbreakEntry((control & 0x10u) != 0); };
  cor::DebugDriver debugDriver(debugHooks);
  std::string debugPath = plusarg(argc, argv, "dbg_file", "");
  std::map<std::string, uint32_t> symbols;
  if (!debugPath.empty() && (!cor::elfSymbols(elfPath, symbols) || !debugDriver.load(debugPath, symbols, irqError))) {
    if (irqError.empty()) irqError = "cannot read the symbols of " + elfPath;
    std::printf("FAIL: %s\n", irqError.c_str());
    return 1;
  }

  // Resets in mid-run, each pulse at a cycle after fetch enable or after a symbol's bundle commits
  tb::ResetPulses corePulses("core");
  tb::ResetPulses busPulses("bus");
  tb::ResetPulses debugPulses("dbg");
  for (tb::ResetPulses* pulses : {&corePulses, &busPulses, &debugPulses}) {
    std::string text = plusarg(argc, argv, pulses->name() + "_reset", "");
    if (text.empty()) continue;
    if (symbols.empty() && !cor::elfSymbols(elfPath, symbols)) {
      std::printf("FAIL: cannot read the symbols of %s\n", elfPath.c_str());
      return 1;
    }
    if (!pulses->parse(text, symbols, config.bundleBytes(), irqError)) {
      std::printf("FAIL: %s\n", irqError.c_str());
      return 1;
    }
  }
  unsigned cfgBackground =
      static_cast<unsigned>(std::strtoul(plusarg(argc, argv, "cfg_traffic", "0").c_str(), nullptr, 0));
  bool resetsAsked = corePulses.any() || busPulses.any() || debugPulses.any() || cfgBackground != 0;
  tb::EdgeTransfers edgeTransfers;
  std::string edgeText = plusarg(argc, argv, "cfg_edge", "");
  if (!edgeText.empty() && !edgeTransfers.parse(edgeText, busPulses, irqError)) {
    std::printf("FAIL: %s\n", irqError.c_str());
    return 1;
  }
  edgeTransfers.onWrite = [&](uint32_t address, uint32_t data) { checker.model().configWrite(address, data); };
  edgeTransfers.expected = [&](uint32_t address, uint32_t& value) {
    const cor::Model& model = checker.model();
    bool irq = (address >= 0x800 && address <= 0x814 && address != 0x808 && address != 0x80c) ||
               (address >= 0x820 && address <= 0x83c);
    if (model.configValue(address, value)) return true;
    if (irq) value = model.configReg(address);
    return irq;
  };
  tb::CfgTraffic cfgTraffic(seed, cfgBackground);
  cfgTraffic.onWrite = [&](uint32_t address, uint32_t data) { checker.model().configWrite(address, data); };
  tb::DebugProbe debugProbe;
  bool resetsLive = false;
  std::set<uint32_t> flippedWords;
  std::map<uint32_t, std::set<uint8_t>> uncertainBytes;

  // DMA bytes of the current cycle by word, and the words where a DMA write met a core store to
  // the same bytes, with the values that the other orders leave
  bool byteRace = false;
  std::map<uint32_t, std::vector<std::pair<uint32_t, uint8_t>>> raceBytes;
  std::map<uint32_t, std::set<uint32_t>> raceAlternates;
  auto setByte = [](uint32_t word, uint32_t address, uint8_t value) {
    unsigned shift = 8 * (address & 3);
    return (word & ~(0xffu << shift)) | (static_cast<uint32_t>(value) << shift);
  };

  // Apply each word's DMA bytes once per cycle. The model takes them last, and a word whose bytes
  // a core store wrote within the window also keeps the value with that store's bytes last.
  auto raceFlush = [&]() {
    for (const auto& [address, bytes] : raceBytes) {
      uint32_t offset = (address - cor::DTCM_BASE) / 4;
      std::set<uint32_t> candidates = raceAlternates[address];
      candidates.insert(checker.model().dtcmWord(offset));
      uint8_t raced = 0;
      for (const auto& [byteAddress, value] : bytes) {
        if (checker.storedWithin(byteAddress, RACE_WINDOW)) raced |= static_cast<uint8_t>(1u << (byteAddress & 3));
        checker.model().dmaWrite(byteAddress, value);
      }
      std::set<uint32_t> alternates;
      for (uint32_t candidate : candidates) {
        uint32_t dmaLast = candidate;
        uint32_t storeLast = candidate;
        for (const auto& [byteAddress, value] : bytes) {
          dmaLast = setByte(dmaLast, byteAddress, value);
          if (!((raced >> (byteAddress & 3)) & 1u)) storeLast = setByte(storeLast, byteAddress, value);
        }
        alternates.insert(dmaLast);
        alternates.insert(storeLast);
      }
      alternates.erase(checker.model().dtcmWord(offset));
      if (alternates.empty()) raceAlternates.erase(address);
      else raceAlternates[address] = alternates;
    }
    raceBytes.clear();
  };

  bool debugRequest = false;
  bool debugWrite = false;
  uint32_t debugAddress = 0;
  uint32_t debugData = 0;
  tb::AxiDevice device(seed, busReady, busDelay, busDelayMin);
  checker.setDevice(&device);

  // Interrupt pulses that follow device stores, SOURCE@ADDRESS+DELAY each: source SOURCE is
  // raised for one cycle DELAY cycles after a store to ADDRESS reaches the device
  struct StoreIrq {
    unsigned source = 0;
    uint32_t address = 0;
    uint64_t delay = 0;
  };
  std::vector<StoreIrq> storeIrqs;
  std::string storeIrqText = plusarg(argc, argv, "irq_after_store", "");
  if (!storeIrqText.empty()) {
    std::istringstream items(storeIrqText);
    std::string item;
    while (std::getline(items, item, ',')) {
      StoreIrq rule;
      size_t at = item.find('@');
      size_t plus = item.find('+', at == std::string::npos ? 0 : at);
      if (at == std::string::npos || plus == std::string::npos) {
        std::printf("FAIL: +irq_after_store item %s needs SOURCE@ADDRESS+DELAY\n", item.c_str());
        return 1;
      }
      rule.source = static_cast<unsigned>(std::strtoul(item.c_str(), nullptr, 0));
      rule.address = static_cast<uint32_t>(std::strtoul(item.c_str() + at + 1, nullptr, 0));
      rule.delay = std::strtoull(item.c_str() + plus + 1, nullptr, 0);
      if (rule.source >= 64 || rule.delay == 0) {
        std::printf("FAIL: +irq_after_store item %s needs a source below 64 and a delay\n", item.c_str());
        return 1;
      }
      storeIrqs.push_back(rule);
    }
  }
  device.onWrite = [storeIrqs](uint32_t address, uint64_t now) {
    for (const StoreIrq& rule : storeIrqs) {
      if (rule.address == address) irqStimulus.pulse(now - irqOrigin + rule.delay, rule.source);
    }
  };

  // Fixed delays of the first device reads, a comma-separated list
  std::string readDelayText = plusarg(argc, argv, "device_read_delays", "");
  if (!readDelayText.empty()) {
    std::vector<uint64_t> readDelays;
    std::istringstream items(readDelayText);
    std::string item;
    while (std::getline(items, item, ',')) {
      readDelays.push_back(std::strtoull(item.c_str(), nullptr, 0));
      if (readDelays.back() == 0) {
        std::printf("FAIL: +device_read_delays=%s needs delays of at least one cycle\n", readDelayText.c_str());
        return 1;
      }
    }
    device.readDelays(readDelays);
  }

  // A public flop of an injection build flipped once, NAME:BIT@SYMBOL+DELAY, DELAY cycles after
  // the bundle at SYMBOL first commits
  struct FlopFlip {
    std::string target;
    unsigned bit = 0;
    uint32_t bundlePc = 0;
    uint64_t delay = 0;
    uint64_t at = UINT64_MAX;
    bool done = false;
  } flopFlip;
  if (!flopFlipText.empty()) {
    size_t marker = flopFlipText.rfind('@');
    size_t colon = flopFlipText.rfind(':', marker);
    std::string symbol = marker == std::string::npos ? "" : flopFlipText.substr(marker + 1);
    size_t plus = symbol.find('+');
    if (plus != std::string::npos) {
      flopFlip.delay = std::strtoull(symbol.c_str() + plus + 1, nullptr, 0);
      symbol.resize(plus);
    }
    if (symbols.empty()) cor::elfSymbols(elfPath, symbols);
    if (colon == std::string::npos || !symbols.count(symbol)) {
      std::printf("FAIL: +flop_flip=%s needs NAME:BIT@SYMBOL+DELAY with a symbol of the program\n",
                  flopFlipText.c_str());
      return 1;
    }
    flopFlip.target = flopFlipText.substr(0, colon);
    flopFlip.bit = static_cast<unsigned>(std::strtoul(flopFlipText.c_str() + colon + 1, nullptr, 0));
    flopFlip.bundlePc = symbols[symbol] & ~(config.bundleBytes() - 1);
  }
  fi::Flops flipFlops;
  if (!flopFlip.target.empty()) flipFlops.scan(context.get(), "tb.tb_top.");

  // Refills at a fixed delay, apart from the device accesses
  std::string refillDelayText = plusarg(argc, argv, "refill_delay", "");
  if (!refillDelayText.empty()) {
    device.refillDelay(static_cast<unsigned>(std::strtoul(refillDelayText.c_str(), nullptr, 0)));
  }

  // A code line whose refills answer with an error, by address or symbol
  std::string refillText = plusarg(argc, argv, "refill_error", "");
  if (!refillText.empty()) {
    uint32_t address = static_cast<uint32_t>(std::strtoul(refillText.c_str(), nullptr, 0));
    if (!std::isdigit(static_cast<unsigned char>(refillText[0]))) {
      if (symbols.empty()) cor::elfSymbols(elfPath, symbols);
      if (!symbols.count(refillText)) {
        std::printf("FAIL: +refill_error names the unknown symbol %s\n", refillText.c_str());
        return 1;
      }
      address = symbols[refillText];
    }
    checker.model().setRefillError(address);
    device.refillError(address);
  }

  std::unique_ptr<tb::DmaMaster> dma;
  fiSlots = config.numSlots;

  // List the public flops of an injection build and stop
  if (!flopListPath.empty()) {
    fi::Flops flops;
    flops.scan(context.get(), "tb.tb_top.");
    if (flops.size() == 0 || !flops.list(flopListPath)) {
      std::printf("FAIL: no public flops listed (the harness needs the injection build)\n");
      return 1;
    }
    std::printf("harness: %zu public flops written to %s\nPASS\n", flops.size(), flopListPath.c_str());
    return 0;
  }

  // Time 0, where the RAM models register
  top->clk_i = 0;
  top->bus_rst_ni = 1;
  top->rst_ni = 1;
  top->dbg_rst_ni = 1;
  top->fetch_enable_i = 0;
  top->cfg_req_i = 0;
  top->cfg_keep_i = 0;
  top->cfg_write_i = 1;
  top->cfg_addr_i = 0;
  top->cfg_wdata_i = 0;
  top->dbg_req_i = 0;
  top->irq_i = 0;
  device.drive(*top);
  top->s_axi_awvalid_i = 0;
  top->s_axi_wvalid_i = 0;
  top->s_axi_bready_i = 0;
  top->s_axi_arvalid_i = 0;
  top->s_axi_rready_i = 0;
  top->eval();

  // Assert every reset with a falling edge, so asynchronous resets act before the first clock
  top->bus_rst_ni = 0;
  top->rst_ni = 0;
  top->dbg_rst_ni = 0;
  top->eval();
  uint64_t cycle = 0;

  // Reset edges in mid-run, and the port accesses in the first cycle after each
  auto coreResetEdge = [&](bool low, uint64_t now) {
    std::printf("harness: core reset %s at cycle %" PRIu64 "\n", low ? "asserted" : "released", now);
    cfgTraffic.coreReset(low, now);
    if (low) return;
    std::set<uint32_t> skip = flippedWords;
    for (const auto& [address, values] : uncertainBytes) {
      if (address - cor::DTCM_BASE < config.dtcmBytes) skip.insert((address - cor::DTCM_BASE) / 4);
    }
    unsigned lost = 0;
    std::string problem;
    if (!dtcmAfterCoreReset(checker.model(), config, skip, lost, problem)) {
      checker.fail("core reset at cycle " + std::to_string(now) + ": " + problem);
    } else {
      std::printf("harness: %u committed stores were lost from the store buffer\n", lost);
    }
    checker.coreReset();
    if (dma) dma->probe();
  };
  auto busResetEdge = [&](bool low, uint64_t now) {
    std::printf("harness: bus reset %s at cycle %" PRIu64 "\n", low ? "asserted" : "released", now);
    cfgTraffic.busReset(low, now);
    edgeTransfers.busReset(low, now);
    checker.busReset(low);
    if (!low && dma) dma->probe();
  };
  auto debugResetEdge = [&](bool low, uint64_t now) {
    std::printf("harness: debug reset %s at cycle %" PRIu64 "\n", low ? "asserted" : "released", now);
    if (!low) debugProbe.release(now);
  };

  auto tick = [&](const std::function<void()>& upset = nullptr) {
    fiNow = cycle + 1 - fiStart;
    uint64_t now = cycle - irqOrigin;
    if (resetsLive) {
      bool coreLow = corePulses.low(now);
      bool busLow = busPulses.low(now);
      bool debugLow = debugPulses.low(now);
      if (coreLow == static_cast<bool>(top->rst_ni)) coreResetEdge(coreLow, now);
      if (busLow == static_cast<bool>(top->bus_rst_ni)) busResetEdge(busLow, now);
      if (debugLow == static_cast<bool>(top->dbg_rst_ni)) debugResetEdge(debugLow, now);
      top->rst_ni = !coreLow;
      top->bus_rst_ni = !busLow;
      top->dbg_rst_ni = !debugLow;
    }
    uint64_t lines = top->fetch_enable_i ? irqStimulus.lines(cycle - irqOrigin) : 0;
    top->irq_i = lines;
    checker.model().irqSample(cycle, lines);
    if (top->fetch_enable_i) {
      debugDriver.cycle(cycle - irqOrigin, top->dbg_done_o, top->dbg_error_o, top->dbg_rdata_o, debugRequest,
                        debugWrite, debugAddress, debugData);
    }
    top->dbg_req_i = debugRequest;
    top->dbg_write_i = debugWrite;
    top->dbg_addr_i = debugAddress;
    top->dbg_wdata_i = debugData;
    if (resetsLive) {
      // Placed transfers own the configuration port, so the probe and background traffic stay off
      if (edgeTransfers.any()) edgeTransfers.cycle(*top, now);
      else cfgTraffic.cycle(*top, now);
      debugProbe.cycle(*top, now);
    }
    if (resetsLive) {
      bool refill = top->m_axi_arvalid_o && top->m_axi_arready_i && top->m_axi_arid_o == 0;
      bool narrow = dma && dma->narrowBeat(*top);
      for (tb::ResetPulses* pulses : {&corePulses, &busPulses, &debugPulses}) {
        if (refill) pulses->event("refill", now);
        if (narrow) pulses->event("dma_narrow", now);
      }
    }
    device.sample(*top, cycle);
    if (dma) dma->sample(*top, cycle);
    raceFlush();
    top->clk_i = 1;
    top->eval();
    if (upset) {
      upset();
      top->eval();
    }
    device.drive(*top);
    if (dma) dma->drive(*top);
    checker.deviceWrites();
    context->timeInc(1);
    top->clk_i = 0;
    top->eval();
    context->timeInc(1);
    ++cycle;
    checker.setCycle(cycle);
  };

  // Symbol-timed reset pulses and debug halts count from the commits
  checker.onCommit = [&](uint32_t bundlePc) {
    debugDriver.committed(bundlePc, cycle - irqOrigin);
    for (tb::ResetPulses* pulses : {&corePulses, &busPulses, &debugPulses}) pulses->commit(bundlePc, cycle - irqOrigin);
    if (!flopFlip.target.empty() && flopFlip.at == UINT64_MAX && bundlePc == flopFlip.bundlePc) {
      flopFlip.at = cycle + flopFlip.delay;
    }
  };

  checker.onHalt = [&]() { debugDriver.haltSeen(cycle - irqOrigin); };

  // The flip of the planted flop, once it is due
  auto flopUpset = [&]() -> std::function<void()> {
    if (flopFlip.done || cycle < flopFlip.at) return nullptr;
    flopFlip.done = true;
    return [&]() {
      std::string error;
      if (!flipFlops.flip(flopFlip.target, flopFlip.bit, error)) {
        checker.fail("flop flip: " + error);
        return;
      }
      std::printf("harness: bit %u of %s flipped at cycle %" PRIu64 "\n", flopFlip.bit, flopFlip.target.c_str(),
                  cycle - irqOrigin);
    };
  };

  // One configuration-port transfer, false when it got no response
  auto cfgTransfer = [&](bool write, uint32_t address, uint32_t data, uint32_t& readData, bool& error) {
    top->cfg_write_i = write;
    top->cfg_addr_i = address;
    top->cfg_wdata_i = data;
    top->cfg_req_i = 1;
    unsigned waited = 0;
    while (!top->cfg_done_o && waited < 100) {
      tick();
      ++waited;
    }
    bool done = top->cfg_done_o;
    error = top->cfg_error_o;
    readData = top->cfg_rdata_o;
    top->cfg_req_i = 0;
    top->cfg_write_i = 1;
    tick();
    tick();
    return done;
  };

  // Check that every TCM macro registered
  unsigned itcmRows = (config.itcmBytes / 4 / config.numSlots + MACRO_WORDS - 1) / MACRO_WORDS;
  unsigned dtcmRows = (config.dtcmBytes / 4 / DTCM_BANKS + MACRO_WORDS - 1) / MACRO_WORDS;
  size_t expectedMacros = config.numSlots * itcmRows + DTCM_BANKS * dtcmRows;
  std::printf("harness: %zu RAM models registered, %zu TCM macros expected\n", ramScopes.size(), expectedMacros);
  if (ramScopeMissing) {
    std::printf("FAIL: a RAM model registered without a DPI scope (the import must be a context import)\n");
    return 1;
  }
  for (unsigned column = 0; column < config.numSlots; ++column) {
    for (unsigned row = 0; row < itcmRows; ++row) {
      if (!ramScopes.count(std::make_tuple(std::string("itcm"), column, row))) {
        std::printf("FAIL: ITCM macro column %u row %u did not register\n", column, row);
        return 1;
      }
    }
  }
  for (unsigned column = 0; column < DTCM_BANKS; ++column) {
    for (unsigned row = 0; row < dtcmRows; ++row) {
      if (!ramScopes.count(std::make_tuple(std::string("dtcm"), column, row))) {
        std::printf("FAIL: DTCM macro bank %u row %u did not register\n", column, row);
        return 1;
      }
    }
  }

  // Load the program into the model and both TCMs
  std::vector<cor::ElfSegment> segments;
  uint32_t entry = 0;
  std::string error;
  if (!cor::loadElf(elfPath, segments, entry, error)) {
    std::printf("FAIL: %s\n", error.c_str());
    return 1;
  }
  for (const cor::ElfSegment& segment : segments) {
    if (!checker.model().loadBytes(segment.address, segment.bytes, error)) {
      std::printf("FAIL: %s\n", error.c_str());
      return 1;
    }
    if (cor::deviceRegion(segment.address) != cor::DEVICE_RAM) continue;
    for (size_t index = 0; index < segment.bytes.size(); ++index) {
      device.preload(segment.address + static_cast<uint32_t>(index), segment.bytes[index]);
    }
    std::printf("harness: %zu bytes at %08x placed in the device RAM\n", segment.bytes.size(), segment.address);
  }

  // Hold every reset, then release the bus side first. The core runs from its random start
  // state until the synchronized reset reaches it, three edges into reset, so the TCMs are
  // loaded only after that. Assertions count from time 0.
  unsigned resetCycles = 4 + seed % 8;
  for (unsigned count = 0; count < resetCycles; ++count) tick();
  checker.model().reset(0);
  for (const auto& entryScope : ramScopes) {
    const std::string& tag = std::get<0>(entryScope.first);
    unsigned column = static_cast<unsigned>(std::get<1>(entryScope.first));
    unsigned row = static_cast<unsigned>(std::get<2>(entryScope.first));
    for (unsigned index = 0; index < MACRO_WORDS; ++index) {
      if (tag == "itcm") {
        uint32_t word = (row * MACRO_WORDS + index) * config.numSlots + column;
        uint32_t data = word < config.itcmBytes / 4 ? checker.model().itcmWord(word) : 0;
        ramWrite(tag, column, row, index, cor::encode32(data));
      } else if (tag == "dtcm") {
        uint32_t word = (row * MACRO_WORDS + index) * DTCM_BANKS + column;
        uint32_t data = word < config.dtcmBytes / 4 ? checker.model().dtcmWord(word) : 0;
        ramWrite(tag, column, row, index, cor::encode32(data, true, word));
      }
    }
  }
  std::printf("harness: loaded %zu segments\n", segments.size());

  // Plant the program's own TCM upsets, one "ADDR BIT" pair a line
  std::map<uint32_t, unsigned> plantedBits;
  std::string flipPath = plusarg(argc, argv, "flip_file", "");
  if (!flipPath.empty()) {
    std::ifstream flipFile(flipPath);
    if (!flipFile) {
      std::printf("FAIL: cannot read %s\n", flipPath.c_str());
      return 1;
    }
    std::string line;
    unsigned flips = 0;
    while (std::getline(flipFile, line)) {
      line = line.substr(0, line.find('#'));
      std::istringstream fields(line);
      std::string addrText, bitText;
      if (!(fields >> addrText)) continue;
      uint32_t address = static_cast<uint32_t>(std::strtoul(addrText.c_str(), nullptr, 0));
      unsigned bit = (fields >> bitText) ? static_cast<unsigned>(std::strtoul(bitText.c_str(), nullptr, 0)) : 99;
      bool dtcm = address - cor::DTCM_BASE < config.dtcmBytes;
      uint32_t word = dtcm ? (address - cor::DTCM_BASE) / 4 : address / 4;
      unsigned columns = dtcm ? DTCM_BANKS : config.numSlots;
      uint64_t codeword = 0;
      if (bit >= 39 || (!dtcm && address >= config.itcmBytes) ||
          !ramRead(dtcm ? "dtcm" : "itcm", word % columns, word / columns / MACRO_WORDS, word / columns % MACRO_WORDS,
                   codeword)) {
        std::printf("FAIL: %s: no such TCM bit: %s\n", flipPath.c_str(), line.c_str());
        return 1;
      }
      ramWrite(dtcm ? "dtcm" : "itcm", word % columns, word / columns / MACRO_WORDS, word / columns % MACRO_WORDS,
               codeword ^ (uint64_t{1} << bit));
      if (dtcm) flippedWords.insert(word);
      ++plantedBits[address & ~3u];
      ++flips;
    }

    // One flip in a word is correctable, two are not
    for (const auto& [address, bits] : plantedBits) {
      bool dtcm = address - cor::DTCM_BASE < config.dtcmBytes;
      if (bits >= 2) {
        checker.model().plantUncorrectable(address);
        checker.plantUncorrectable(address);
      } else if (dtcm) {
        checker.plantDtcm(address);
      } else {
        checker.plantItcm(address);
      }
    }
    std::printf("harness: %u TCM bits flipped from %s\n", flips, flipPath.c_str());
  }

  // DMA into TCM space that the program leaves alone: the DTCM above the 16 KiB that programs
  // link into, and the top 8 KiB of the ITCM
  if (dmaTransfers || dmaMailbox || resetsAsked || !dmaRace.empty()) {
    uint32_t textEnd = 0;
    for (const cor::ElfSegment& segment : segments) {
      if (segment.address < config.itcmBytes) {
        textEnd = std::max<uint32_t>(textEnd, segment.address + static_cast<uint32_t>(segment.bytes.size()));
      }
    }
    std::vector<tb::DmaArea> areas;
    constexpr uint32_t programDtcm = 16 * 1024;
    if (config.dtcmBytes > programDtcm) {
      areas.push_back({cor::DTCM_BASE + programDtcm, std::min<uint32_t>(config.dtcmBytes - programDtcm, 32 * 1024)});
    }
    if (textEnd + 8192 <= config.itcmBytes) areas.push_back({config.itcmBytes - 8192, 8192});
    dma = std::make_unique<tb::DmaMaster>(seed, areas, dmaTransfers, dmaMailbox, 200 + seed % 800);
    for (const tb::DmaArea& area : areas) {
      for (uint32_t address = area.base; address < area.base + area.bytes; address += 4) {
        uint32_t word = address >= cor::DTCM_BASE ? checker.model().dtcmWord((address - cor::DTCM_BASE) / 4)
                                                  : checker.model().itcmWord(address / 4);
        for (unsigned byte = 0; byte < 4; ++byte) dma->preload(address + byte, static_cast<uint8_t>(word >> (8 * byte)));
      }
    }
    dma->onWriteBegin = [&]() { checker.model().dmaWriteBegin(); };
    dma->onWrite = [&](uint32_t address, uint8_t byte) {
      uncertainBytes.erase(address);
      if (byteRace && address - cor::DTCM_BASE < config.dtcmBytes) raceBytes[address & ~3u].push_back({address, byte});
      else checker.model().dmaWrite(address, byte);
    };
    dma->onUncertain = [&](uint32_t address, uint8_t byte) {
      std::set<uint8_t>& values = uncertainBytes[address];
      if (values.empty()) {
        uint32_t word = address >= cor::DTCM_BASE ? checker.model().dtcmWord((address - cor::DTCM_BASE) / 4)
                                                  : checker.model().itcmWord(address / 4);
        values.insert(static_cast<uint8_t>(word >> (8 * (address & 3))));
      }
      values.insert(byte);
    };
    if (dmaMailbox) checker.model().setVolatile(tb::MAILBOX_FLAG);
    if (dmaShared) {
      dma->share({tb::SHARED_DATA, tb::SHARED_BYTES});
      for (uint32_t address = tb::SHARED_DATA; address < tb::SHARED_DATA + tb::SHARED_BYTES; address += 4) {
        checker.model().setVolatile(address);
      }
      dma->onSharedBeat = [&](uint32_t address, uint8_t byte) { checker.model().dmaWrite(address, byte); };
    }

    // The program stores to the lower halfword of each race word, and DMA writes the upper one
    if (!dmaRace.empty()) {
      if (symbols.empty()) cor::elfSymbols(elfPath, symbols);
      auto found = symbols.find(dmaRace);
      if (found == symbols.end() || (found->second & (tb::DmaMaster::BYTES - 1)) != 0) {
        std::printf("FAIL: +dma_race names %s, which is no 16-byte aligned symbol\n", dmaRace.c_str());
        return 1;
      }
      dma->race({found->second, tb::RACE_BYTES}, dmaRaceLanes);
      std::printf("harness: half of the DMA writes go to lanes %04x of %s at %08x\n", dmaRaceLanes, dmaRace.c_str(),
                  found->second);

      // Where DMA writes the bytes that the program stores, either order of a meeting pair is allowed
      byteRace = (dmaRaceLanes & ~tb::RACE_LANES) != 0;
      if (byteRace) {
        checker.trackStores();
        checker.onStoreByte = [&](uint32_t address, uint8_t value) {
          auto found = raceAlternates.find(address & ~3u);
          if (found == raceAlternates.end()) return;
          std::set<uint32_t> updated;
          for (uint32_t alternate : found->second) updated.insert(setByte(alternate, address, value));
          found->second = updated;
        };
      }
    }

    // Flip one bit in a few DTCM words of the area, which DMA reads must return corrected
    if (!areas.empty() && areas[0].base >= cor::DTCM_BASE) {
      for (unsigned count = 0; count < 4; ++count) {
        uint32_t word = (areas[0].base - cor::DTCM_BASE) / 4 + (seed * 977u + count * 313u) % (areas[0].bytes / 4);
        uint64_t codeword = 0;
        unsigned bank = word % DTCM_BANKS;
        unsigned row = word / DTCM_BANKS / MACRO_WORDS;
        unsigned index = word / DTCM_BANKS % MACRO_WORDS;
        if (ramRead("dtcm", bank, row, index, codeword)) {
          ramWrite("dtcm", bank, row, index, codeword ^ (uint64_t{1} << ((seed + count * 11u) % 39)));
          flippedWords.insert(word);
        }
      }
    }
    std::printf("harness: DMA over %zu areas, %u transfers%s%s\n", areas.size(), dmaTransfers,
                dmaMailbox ? ", mailbox" : "", dmaShared ? ", half of the writes into the program's shared words" : "");
  }
  top->bus_rst_ni = 1;
  tick();
  top->rst_ni = 1;
  top->dbg_rst_ni = 1;
  for (unsigned count = 0; count < 4; ++count) tick();

  // Program the default checking mode over the configuration port. A stuck lane is found only
  // by checked pairs, so such a run starts in mandatory mode and switches to its own mode once
  // a pair is marked.
  unsigned startMode = stuckDetectMand ? 2 : mode;
  top->cfg_addr_i = 0x000;
  top->cfg_wdata_i = startMode;
  top->cfg_req_i = 1;
  unsigned waited = 0;
  while (!top->cfg_done_o && waited < 100) {
    tick();
    ++waited;
  }
  if (!top->cfg_done_o) {
    std::printf("FAIL: configuration write of CFG_MODE got no response in 100 cycles\n");
    return 1;
  }
  if (top->cfg_error_o) {
    std::printf("FAIL: configuration write of CFG_MODE answered with an error\n");
    return 1;
  }
  checker.model().configWrite(0x000, startMode);
  top->cfg_req_i = 0;
  tick();
  tick();

  // Apply the program's own configuration writes, one "ADDR DATA" pair a line
  std::string cfgPath = plusarg(argc, argv, "cfg_file", "");
  if (!cfgPath.empty()) {
    std::ifstream cfgFile(cfgPath);
    if (!cfgFile) {
      std::printf("FAIL: cannot read %s\n", cfgPath.c_str());
      return 1;
    }
    std::string line;
    unsigned writes = 0;
    while (std::getline(cfgFile, line)) {
      size_t hash = line.find('#');
      if (hash != std::string::npos) line.resize(hash);
      std::istringstream fields(line);
      std::string addrText, dataText;
      if (!(fields >> addrText)) continue;
      if (!(fields >> dataText)) {
        std::printf("FAIL: %s: line without data: %s\n", cfgPath.c_str(), line.c_str());
        return 1;
      }
      uint32_t addr = static_cast<uint32_t>(std::strtoul(addrText.c_str(), nullptr, 0));
      uint32_t data = static_cast<uint32_t>(std::strtoul(dataText.c_str(), nullptr, 0));
      top->cfg_addr_i = addr;
      top->cfg_wdata_i = data;
      top->cfg_req_i = 1;
      waited = 0;
      tick();
      while (!top->cfg_done_o && waited < 100) {
        tick();
        ++waited;
      }
      if (!top->cfg_done_o || top->cfg_error_o) {
        std::printf("FAIL: configuration write %08x = %08x %s\n", addr, data,
                    top->cfg_done_o ? "answered with an error" : "got no response in 100 cycles");
        return 1;
      }
      checker.model().configWrite(addr, data);
      if (addr == tb::CfgTraffic::REGISTER) cfgTraffic.preset(data);
      top->cfg_req_i = 0;
      tick();
      tick();
      ++writes;
    }
    std::printf("harness: %u configuration writes from %s\n", writes, cfgPath.c_str());
  }

  // Run in lockstep with the model
  FILE* trace = nullptr;
  if (!tracePath.empty()) {
    trace = std::fopen(tracePath.c_str(), "w");
    if (!trace) {
      std::printf("FAIL: cannot write %s\n", tracePath.c_str());
      return 1;
    }
    checker.setTrace(trace);
  }

  // Cycle of every commit record, to find where two modes part
  std::string commitLogPath = plusarg(argc, argv, "commit_log", "");
  FILE* commitLog = commitLogPath.empty() ? nullptr : std::fopen(commitLogPath.c_str(), "w");
  if (!commitLogPath.empty() && !commitLog) {
    std::printf("FAIL: cannot write %s\n", commitLogPath.c_str());
    return 1;
  }
  checker.setCommitLog(commitLog);
  fi::Tracker goldenTracker(nullptr);
  if (!goldenOutPath.empty()) fiTracker = &goldenTracker;
  top->fetch_enable_i = 1;
  resetsLive = true;
  if (dma) dma->start();
  uint64_t startCycle = cycle;
  irqOrigin = startCycle;
  fiStart = startCycle;
  std::printf("harness: fetch enabled at cycle %" PRIu64 "\n", startCycle);
  if (!goldenPath.empty()) {
    FaultRun run{argc, argv, top.get(), context.get(), checker, config, tick, cycle, startCycle};
    return run.campaign(goldenPath);
  }
  auto stopped = [&]() {
    if (context->gotError()) checker.fail("an assertion or $error fired");
    if (context->gotFinish()) checker.fail("the design called $finish");
    return checker.failed();
  };
  // Fault outputs in every cycle: the corrected pulse follows each withheld group, and neither a
  // fatal fault nor a faulty pair appears that the events do not explain. Runs with forced lane
  // faults end at the fatal fault or look only for the marked pair, so they skip this.
  unsigned parityPulses = 0;
  auto faultOutputs = [&]() {
    if (checker.failed() || expectFatal || allowMismatch) return;
    std::string now = " at cycle " + std::to_string(cycle - startCycle);
    if (top->fault_corrected_o && !checker.withheldAtEdge() && parityPulses < icacheParity) {
      std::printf("harness: fault_corrected_o pulsed%s with no withheld group, taken for an I-cache parity error\n",
                  now.c_str());
      ++parityPulses;
    } else if (static_cast<bool>(top->fault_corrected_o) != checker.withheldAtEdge()) {
      checker.fail(std::string("fault_corrected_o is ") + (top->fault_corrected_o ? "high" : "low") + now +
                   (checker.withheldAtEdge() ? ", after a withheld group" : ", after no withheld group"));
    } else if (top->fault_fatal_o && !expectFatalHeld && !expectFatalReset) {
      checker.fail("fault_fatal_o rose" + now + " with no fatal fault");
    } else if (top->fault_pairs_o & ~checker.faultyPairs()) {
      checker.fail("fault_pairs_o shows " + hex(top->fault_pairs_o, 1) + now + ", where the retry counts mark " +
                   hex(checker.faultyPairs(), 1));
    }
  };

  // A fatal fault that must hold until the next core reset and stay clear after it
  enum FatalPhase { FATAL_LOW, FATAL_HIGH, FATAL_CLEARED };
  FatalPhase fatalPhase = FATAL_LOW;
  bool coreResetSinceFatal = false;
  auto fatalAcrossReset = [&]() {
    if (!expectFatalReset || checker.failed()) return;
    std::string now = " at cycle " + std::to_string(cycle - startCycle);
    if (fatalPhase == FATAL_HIGH && !top->rst_ni) coreResetSinceFatal = true;
    if (fatalPhase == FATAL_LOW && top->fault_fatal_o) {
      std::printf("harness: fault_fatal_o rose%s\n", now.c_str());
      fatalPhase = FATAL_HIGH;
    } else if (fatalPhase == FATAL_HIGH && !top->fault_fatal_o) {
      if (!coreResetSinceFatal) {
        checker.fail("fault_fatal_o fell" + now + " before a core reset");
        return;
      }
      std::printf("harness: fault_fatal_o cleared by the core reset%s\n", now.c_str());
      fatalPhase = FATAL_CLEARED;
    } else if (fatalPhase == FATAL_CLEARED && top->fault_fatal_o) {
      checker.fail("fault_fatal_o rose again" + now + " after the core reset");
    }
  };

  bool fatalSeen = false;
  while (!stopped() && !checker.exited() && cycle - startCycle < maxCycles) {
    if (expectFatal && top->fault_fatal_o) {
      fatalSeen = true;
      std::printf("harness: fault_fatal_o rose at cycle %" PRIu64 " after %" PRIu64 " bundles\n",
                  cycle - startCycle, checker.bundles());
      break;
    }
    tick(flopUpset());
    if (stuckDetectMand && startMode != mode && top->fault_pairs_o != 0) {
      uint32_t unused = 0;
      bool error = false;
      if (!cfgTransfer(true, 0x000, mode, unused, error) || error) {
        std::printf("FAIL: configuration write of CFG_MODE after the pair was marked %s\n",
                    error ? "answered with an error" : "got no response");
        return 1;
      }
      checker.model().configWrite(0x000, mode);
      startMode = mode;
      std::printf("harness: CFG_MODE set to %s at cycle %" PRIu64 "\n", modeName.c_str(), cycle - startCycle);
    }
    faultOutputs();
    fatalAcrossReset();
    if ((cycle - startCycle) % 20000 == 0) {
      std::printf("harness: cycle %" PRIu64 ", %" PRIu64 " bundles\n", cycle - startCycle, checker.bundles());
      std::fflush(stdout);
    }
  }

  // Let the stores drain, still in lockstep
  uint64_t drainEnd = cycle + 64;
  while (!stopped() && checker.exited() && (cycle < drainEnd || cycle < checker.lastStoreCycle() + 64) &&
         cycle < drainEnd + 1000) {
    tick();
    faultOutputs();
    fatalAcrossReset();
  }
  uint64_t dmaEnd = cycle + 50000;
  while (dma && !stopped() && !dma->done() && dma->error().empty() && cycle < dmaEnd) tick();
  cfgTraffic.stop();
  uint64_t quietEnd = cycle + 200;
  while (!stopped() && (!cfgTraffic.idle() || !edgeTransfers.finished()) && cycle < quietEnd) tick();
  resetsLive = false;
  checker.setTrace(nullptr);
  if (trace) std::fclose(trace);
  checker.setCommitLog(nullptr);
  if (commitLog) std::fclose(commitLog);

  // A run that expects the fatal fault ends there, with every commit before it checked
  if (expectFatal) {
    bool pass = !checker.failed() && fatalSeen;
    if (!fatalSeen) std::printf("harness: fault_fatal_o never rose\n");
    std::printf("%s\n", pass ? "PASS" : "FAIL");
    return pass ? 0 : 1;
  }

  // Verdict
  bool pass = !checker.failed();
  uint64_t cycles = checker.exited() ? checker.exitCycle() - startCycle : cycle - startCycle;
  std::printf("harness: cycles=%" PRIu64 " bundles=%" PRIu64 " splits=%" PRIu64 " split_issues=%" PRIu64
              " mismatches=%" PRIu64 " withholds=%" PRIu64 "\n",
              cycles, checker.bundles(), checker.splits(), checker.splitIssues(), checker.mismatches(),
              checker.withholds());
  if (pass && !checker.exited()) {
    std::printf("harness: watchdog, no exit call within %" PRIu64 " cycles\n", maxCycles);
    pass = false;
  }
  if (pass && checker.mismatches() != 0 && !allowMismatch) {
    std::printf("harness: checker reported mismatches in a fault-free run\n");
    pass = false;
  }
  if (pass && !checker.deviceFinal()) pass = false;

  // Every reset pulse asked for must have happened, and the ports must have answered around it
  for (const tb::ResetPulses* pulses : {&corePulses, &busPulses, &debugPulses}) {
    if (pass && !pulses->finished()) {
      std::printf("harness: a %s reset pulse of %zu never ended\n", pulses->name().c_str(), pulses->count());
      pass = false;
    }
  }
  if (edgeTransfers.any() && !edgeTransfers.finished() && edgeTransfers.error().empty()) {
    std::printf("harness: a configuration transfer placed at a bus reset edge never completed\n");
    pass = false;
  }
  for (const std::string& problem : {cfgTraffic.error(), debugProbe.error(), edgeTransfers.error()}) {
    if (pass && !problem.empty()) {
      std::printf("harness: %s\n", problem.c_str());
      pass = false;
    }
  }
  if (resetsAsked) std::printf("harness: %u configuration transfers beside the program\n", cfgTraffic.transfers());

  if (pass && checker.flagPending()) {
    std::printf("harness: the bundle with the planted fetch-flag upset was never withheld\n");
    pass = false;
  }

  // Read the safety manager back and compare it with the events seen
  if (pass && safety) {
    std::vector<std::pair<uint32_t, uint64_t>> expected = {
        {0xc04, allowMismatch ? top->fault_pairs_o : checker.faultyPairs()}, {0xc50, checker.withholds()}, {0xc54, 0}, {0xc58, 0}, {0xc5c, 0}, {0xc60, 0},
        {0xc64, 0}, {0xc68, 0}, {0xc6c, 0},       {0xc70, 0},          {0xc74, icacheParity}, {0xc78, 0}, {0xc7c, 0}};
    for (unsigned pair = 0; pair < 4; ++pair) expected.push_back({0xc40 + 4 * pair, checker.pairMismatches(pair)});
    uint32_t limits = checker.model().configReg(0xc00);
    expected.push_back({0xc00, limits ? limits : 0x0803u});
    bool fresh = checker.withholds() == 0 && checker.mismatches() == 0;
    bool plantedOnly = checker.mismatches() == 0 && !allowMismatch && !flipPath.empty();
    for (auto& [address, value] : expected) {
      // Corrections and faulty pairs follow from injected upsets, which the events do not fully tell
      if (!fresh && address != 0xc00 && address != 0xc04 && address != 0xc50 && (address < 0xc40 || address > 0xc4c)) {
        continue;
      }
      if (plantedOnly && address >= 0xc54) continue;
      uint32_t seen = 0;
      bool error = false;
      if (!cfgTransfer(false, address, 0, seen, error) || error) {
        std::printf("harness: safety register %03x %s\n", address, error ? "answered with an error" : "gave no response");
        pass = false;
      } else if (seen != std::min<uint64_t>(value, 0xffffffffu)) {
        std::printf("harness: safety register %03x expected %08" PRIx64 ", seen %08x\n", address, value, seen);
        pass = false;
      }
    }
    for (uint32_t address : {0xc10u, 0xc18u}) {
      uint32_t seen = 0;
      uint32_t seenPc = 0;
      bool error = false;
      const Harness::Syndrome& syndrome = address == 0xc10u ? checker.firstSyndrome() : checker.lastSyndrome();
      if (!cfgTransfer(false, address, 0, seen, error) || error || !cfgTransfer(false, address + 4, 0, seenPc, error) ||
          error) {
        std::printf("harness: safety register %03x %s\n", address, error ? "answered with an error" : "gave no response");
        pass = false;
      } else if (checker.busWriteCut() && (seen >> 31) && (seen & 0xfu) == BUS_WRITE_CAUSE) {
        // A device store cut by a bus reset records a bus write error at a time the trace does not give
        std::printf("harness: safety syndrome %03x holds the bus write error of a cut store\n", address);
      } else if (((seen >> 31) != 0) != (!fresh || checker.busWriteErrors() != 0)) {
        std::printf("harness: safety syndrome %03x is %s after %s\n", address, seen >> 31 ? "valid" : "empty",
                    fresh ? "a run with no withhold" : "withheld groups");
        pass = false;
      } else if (syndrome.valid && ((seen & 0xfu) != syndrome.cause || ((seen >> 8) & 3u) != syndrome.pair ||
                                    (!syndromePcMoved && seenPc != syndrome.bundlePc))) {
        std::printf("harness: safety syndrome %03x holds cause %u pair %u PC %08x, expected cause %u pair %u PC %08x\n",
                    address, seen & 0xfu, (seen >> 8) & 3u, seenPc, syndrome.cause, syndrome.pair, syndrome.bundlePc);
        pass = false;
      }
    }
    // With planted TCM upsets as the only faults, the counters of other units stay at zero, and
    // every planted bundle that ran and every planted word first loaded was corrected at least once
    std::vector<std::tuple<uint32_t, uint64_t, const char*>> bounds = {
        {0xc54, 0, "exactly"}, {0xc58, 0, "exactly"}, {0xc5c, 0, "exactly"}, {0xc60, 0, "exactly"},
        {0xc68, checker.uncorrectableTrapped(true), "at least"}, {0xc70, checker.uncorrectableTrapped(false), "at least"},
        {0xc74, 0, "exactly"}, {0xc78, 0, "exactly"},
        {0xc7c, 0, "exactly"}, {0xc64, checker.plantedCodeRun(), "at least"},
        {0xc6c, checker.plantedDataLoaded(), "at least"}};
    if (plantedOnly) {
      std::printf("harness: planted single upsets in %u bundles that ran and %u words first loaded, double upsets in "
                  "%u code and %u data words that faulted\n",
                  checker.plantedCodeRun(), checker.plantedDataLoaded(), checker.uncorrectableTrapped(true),
                  checker.uncorrectableTrapped(false));
    }
    for (auto& [address, value, relation] : bounds) {
      uint32_t seen = 0;
      bool error = false;
      if (!plantedOnly) break;
      bool exact = std::string(relation) == "exactly";
      if (!cfgTransfer(false, address, 0, seen, error) || error) {
        std::printf("harness: safety register %03x %s\n", address, error ? "answered with an error" : "gave no response");
        pass = false;
      } else if (exact ? seen != value : seen < value) {
        std::printf("harness: safety register %03x is %u, expected %s %" PRIu64 " after planted TCM upsets\n", address,
                    seen, relation, value);
        pass = false;
      }
    }
    if (!allowMismatch && top->fault_pairs_o != checker.faultyPairs()) {
      std::printf("harness: fault_pairs_o is %x, expected %x\n", top->fault_pairs_o, checker.faultyPairs());
      pass = false;
    }
    if (fresh && top->fault_fatal_o) {
      std::printf("harness: fault_fatal_o is high after a run with no withhold\n");
      pass = false;
    }
  }
  if (pass && dma && !dma->error().empty()) {
    std::printf("harness: %s\n", dma->error().c_str());
    pass = false;
  }
  if (pass && dma && !dma->done()) {
    std::printf("harness: DMA finished %u of %u transfers%s\n", dma->completed(), dmaTransfers,
                dma->mailboxDone() ? "" : ", mailbox not written");
    pass = false;
  }
  // The model steps a whole bundle at its first group, and the register reads above let the core
  // run on, so finish a half-committed split bundle before the registers are compared
  uint64_t closeEnd = cycle + 100;
  while (pass && checker.bundleOpen() && !stopped() && cycle < closeEnd) tick();
  if (pass && !flopFlip.target.empty() && !flopFlip.done) {
    std::printf("harness: the flip of %s never came due\n", flopFlip.target.c_str());
    pass = false;
  }
  if (pass && parityPulses != icacheParity) {
    std::printf("harness: %u fault_corrected_o pulses without a withheld group, expected %u for I-cache parity errors\n",
                parityPulses, icacheParity);
    pass = false;
  }
  if (pass && expectFatalReset && fatalPhase != FATAL_CLEARED) {
    std::printf("harness: fault_fatal_o %s\n", fatalPhase == FATAL_LOW ? "never rose" : "was not cleared by a core reset");
    pass = false;
  }
  if (pass && expectFatalHeld && !top->fault_fatal_o) {
    std::printf("harness: fault_fatal_o is low at the end of a run that expects a fatal fault\n");
    pass = false;
  }
  if (pass && !checker.compareGprs()) pass = false;

  // A word where a DMA write met a core store holds the result of one of the orders
  unsigned otherOrder = 0;
  for (const auto& [address, alternates] : raceAlternates) {
    uint32_t seen = 0;
    bool readable = true;
    for (unsigned byte = 0; byte < 4; ++byte) {
      uint8_t value = 0;
      readable = readable && tcmByte(config, address + byte, value);
      seen |= static_cast<uint32_t>(value) << (8 * byte);
    }
    if (readable && alternates.count(seen)) {
      checker.model().setDtcmWord((address - cor::DTCM_BASE) / 4, seen);
      ++otherOrder;
    }
  }
  if (byteRace) {
    std::printf("harness: %zu words where DMA met a core store, %u of them ended in another order than the model's\n",
                raceAlternates.size(), otherOrder);
  }

  // Bytes that a reset cut from a DMA write hold their old or their new value
  for (const auto& [address, values] : uncertainBytes) {
    uint8_t byte = 0;
    if (!pass) break;
    if (!tcmByte(config, address, byte) || !values.count(byte)) {
      std::printf("harness: byte %08x of a DMA write cut by a reset holds %02x, neither its old nor its new value\n",
                  address, byte);
      pass = false;
    }
    checker.model().dmaWrite(address, byte);
  }
  if (pass) {
    unsigned differences = 0;
    for (uint32_t word = 0; word < config.dtcmBytes / 4; ++word) {
      uint64_t codeword = 0;
      uint64_t expected = cor::encode32(checker.model().dtcmWord(word), true, word);
      ramRead("dtcm", word % DTCM_BANKS, word / DTCM_BANKS / MACRO_WORDS, word / DTCM_BANKS % MACRO_WORDS,
              codeword);
      auto bits = plantedBits.find(cor::DTCM_BASE + 4 * word);
      int flipped = __builtin_popcountll(codeword ^ expected);
      bool planted = flippedWords.count(word) && flipped >= 1 &&
                     flipped <= static_cast<int>(bits == plantedBits.end() ? 1 : bits->second);
      if (codeword != expected && !planted) {
        if (differences < 8) {
          std::printf("harness: DTCM %08x expected %s, seen %s\n", cor::DTCM_BASE + 4 * word,
                      hex(expected, 10).c_str(), hex(codeword, 10).c_str());
        }
        ++differences;
      }
    }
    if (differences != 0) {
      std::printf("harness: %u DTCM words differ\n", differences);
      pass = false;
    }
  }
  if (pass && !debugDriver.finished()) {
    std::printf("harness: debug commands left when the program ended\n");
    pass = false;
  }
  if (pass && checker.exitCode() != 0) {
    std::printf("harness: program exit code %d\n", checker.exitCode());
    pass = false;
  }

  // Keep the golden run for fault injection
  if (pass && !goldenOutPath.empty()) {
    if (checker.withholds() != 0 || goldenTracker.recorded.empty()) {
      std::printf("harness: golden run withheld groups or committed nothing\n");
      pass = false;
    } else if (!saveGolden(goldenOutPath, goldenTracker, config, checker.outsideMandatory())) {
      std::printf("harness: cannot write %s\n", goldenOutPath.c_str());
      pass = false;
    } else {
      std::printf("harness: golden run written to %s\n", goldenOutPath.c_str());
    }
  }
  top->final();
  std::printf("%s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
