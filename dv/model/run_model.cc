// Standalone model runner

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>

#include "cor_elf.h"
#include "cor_model.h"
#include "cor_stimulus.h"
#include "cor_trace.h"

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: run_model [--build=large|small|p2|p8|d2] [--mode=off|opp|mand] [--cfg=FILE] [--device-bus] [--local-window] [--icache] [--refill-error=ADDR] "
               "[--trace[=FILE]] [--max-bundles=N] [--units=priv,irq,mpu,loop|all] [--irq-file=FILE] "
               "[--verbose] PROGRAM.elf\n");
}

}  // namespace

int main(int argc, char** argv) {
  std::string build = "large";
  std::string elfPath;
  std::string tracePath;
  std::string modeName = "mand";
  std::string cfgPath;
  bool deviceBus = false;
  bool localWindow = false;
  uint64_t maxBundles = 2000000;
  bool verbose = false;
  bool icache = false;
  std::string refillError;
  std::string units;
  std::string irqPath;

  // Parse the options, where a bare --trace writes the trace to standard output
  bool traceToOutput = false;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    if (argument.rfind("--build=", 0) == 0) build = argument.substr(8);
    else if (argument == "--build" && index + 1 < argc) build = argv[++index];
    else if (argument.rfind("--mode=", 0) == 0) modeName = argument.substr(7);
    else if (argument.rfind("--cfg=", 0) == 0) cfgPath = argument.substr(6);
    else if (argument.rfind("--trace=", 0) == 0) tracePath = argument.substr(8);
    else if (argument == "--trace") traceToOutput = true;
    else if (argument.rfind("--max-bundles=", 0) == 0) maxBundles = std::strtoull(argument.c_str() + 14, nullptr, 0);
    else if (argument.rfind("--elf=", 0) == 0) elfPath = argument.substr(6);
    else if (argument == "--verbose") verbose = true;
    else if (argument == "--device-bus") deviceBus = true;
    else if (argument == "--local-window") localWindow = true;
    else if (argument == "--icache") icache = true;
    else if (argument.rfind("--refill-error=", 0) == 0) refillError = argument.substr(15);
    else if (argument.rfind("--units=", 0) == 0) units = argument.substr(8);
    else if (argument.rfind("--irq-file=", 0) == 0) irqPath = argument.substr(11);
    else if (!argument.empty() && argument[0] != '-') elfPath = argument;
    else {
      usage();
      return 2;
    }
  }
  cor::Config config;
  bool known = cor::configForBuild(build, config);
  config.deviceBus = deviceBus;
  config.localWindow = localWindow;
  config.icache = icache;
  unsigned mode = modeName == "off" ? 0 : modeName == "opp" ? 1 : modeName == "mand" ? 2 : 99;
  if (elfPath.empty() || !known || mode > 2 || (!units.empty() && !cor::parseUnits(units, config.units))) {
    usage();
    return 2;
  }

  // Load the program
  std::vector<cor::ElfSegment> segments;
  uint32_t entry = 0;
  std::string error;
  cor::Model model(config);
  if (!refillError.empty()) model.setRefillError(static_cast<uint32_t>(std::strtoul(refillError.c_str(), nullptr, 0)));
  if (!cor::loadElf(elfPath, segments, entry, error)) {
    std::printf("FAIL: %s\n", error.c_str());
    return 1;
  }
  for (const cor::ElfSegment& segment : segments) {
    if (!model.loadBytes(segment.address, segment.bytes, error)) {
      std::printf("FAIL: %s\n", error.c_str());
      return 1;
    }
  }
  model.reset(0);

  // Default mode, then the program's own configuration writes
  model.configWrite(0x000, mode);
  if (!cfgPath.empty()) {
    std::ifstream cfgFile(cfgPath);
    if (!cfgFile) {
      std::printf("FAIL: cannot read %s\n", cfgPath.c_str());
      return 1;
    }
    std::string line;
    while (std::getline(cfgFile, line)) {
      line = line.substr(0, line.find('#'));
      std::istringstream fields(line);
      std::string addrText, dataText;
      if (!(fields >> addrText)) continue;
      if (!(fields >> dataText)) {
        std::printf("FAIL: %s: line without data: %s\n", cfgPath.c_str(), line.c_str());
        return 1;
      }
      model.configWrite(static_cast<uint32_t>(std::strtoul(addrText.c_str(), nullptr, 0)),
                        static_cast<uint32_t>(std::strtoul(dataText.c_str(), nullptr, 0)));
    }
  }
  FILE* trace = traceToOutput ? stdout : nullptr;
  if (!tracePath.empty()) {
    trace = std::fopen(tracePath.c_str(), "w");
    if (!trace) {
      std::printf("FAIL: cannot write %s\n", tracePath.c_str());
      return 1;
    }
  }
  std::printf("model: build %s, %s\n", build.c_str(), elfPath.c_str());

  // Run to the exit call
  int exitCode = -1;
  uint64_t traps = 0;
  // Interrupt events, counted in bundles here, taken at the first boundary that allows them
  cor::IrqStimulus irqStimulus;
  if (!irqPath.empty() && !irqStimulus.load(irqPath, error)) {
    std::printf("FAIL: %s\n", error.c_str());
    return 1;
  }
  uint64_t interrupts = 0;
  while (model.bundleCount() < maxBundles) {
    uint64_t now = model.bundleCount() + interrupts;
    model.irqSample(now, irqStimulus.lines(now));
    unsigned source = 0;
    if (model.irqOverdue(now, 0, source)) {
      cor::BundleResult entry;
      if (!model.irqEntry(source, now, 0, entry, error)) {
        std::printf("FAIL: %s\n", error.c_str());
        return 1;
      }
      ++interrupts;
      if (verbose) std::printf("  interrupt %u epc %08x\n", source, entry.epc);
      continue;
    }
    cor::BundleResult result = model.step();
    for (const cor::SlotEffect& effect : result.slots) {
      if (effect.rdWrite) cor::traceRegister(trace, effect.pc, effect.rd, effect.rdData);
      if (effect.store) cor::traceStore(trace, effect.pc, effect.address, effect.size, effect.storeData);
      if (verbose) {
        std::printf("  %08x slot %u word %08x", effect.pc, effect.slot, effect.word);
        if (effect.rdWrite) std::printf(" x%u=%08x", effect.rd, effect.rdData);
        if (effect.accWrite) std::printf(" acc%u=%016" PRIx64, effect.acc, effect.accData);
        if (effect.load) std::printf(" load [%08x]", effect.address);
        if (effect.store) std::printf(" store [%08x]=%08x/%x", effect.address, effect.storeData, effect.storeStrobe);
        std::printf("\n");
      }
    }
    if (result.trap) {
      ++traps;
      if (verbose || result.cause != cor::CAUSE_ECALL_M) {
        std::printf("  trap cause %u epc %08x tval %08x\n", result.cause, result.epc, result.tval);
      }
      if (result.cause == cor::CAUSE_ECALL_M && model.gpr(17) == 93) {
        exitCode = static_cast<int>(model.gpr(10));
        break;
      }
    }
  }
  if (trace && trace != stdout) std::fclose(trace);

  // Report
  std::printf("model: %" PRIu64 " bundles, %" PRIu64 " split, %" PRIu64 " traps, %" PRIu64 " interrupts\n",
              model.bundleCount(), model.splitCount(), traps, interrupts);
  if (exitCode < 0) {
    std::printf("FAIL: no exit call within %" PRIu64 " bundles\n", maxBundles);
    return 1;
  }
  if (exitCode != 0) {
    std::printf("FAIL: exit code %d\n", exitCode);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
