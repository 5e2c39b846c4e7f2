// TCM images and expected end state for a gate-level run

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "../tb/tb_debug.h"
#include "cor_device.h"
#include "cor_ecc.h"
#include "cor_elf.h"
#include "cor_model.h"

namespace {

constexpr unsigned MACRO_WORDS = 2048;
constexpr unsigned DTCM_BANKS = 8;
constexpr unsigned EXIT_SYSCALL = 93;

void usage() {
  std::fprintf(stderr, "usage: gl_image --build=large|small|p2|p8|d2 [--mode=off|opp|mand] PROGRAM.elf OUT_DIR\n");
}

// One file per macro, one word a line, in the order of the macro's addresses
bool writeMacro(const std::string& path, const std::vector<uint64_t>& words, unsigned digits) {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) {
    std::printf("FAIL: cannot write %s\n", path.c_str());
    return false;
  }
  for (uint64_t word : words) std::fprintf(file, "%0*" PRIx64 "\n", static_cast<int>(digits), word);
  std::fclose(file);
  return true;
}

// Codewords of every TCM macro as the harness loads them, or the data words of the DTCM
bool writeTcms(const cor::Config& config, const cor::Model& model, const std::string& dir, bool expected) {
  unsigned itcmRows = (config.itcmBytes / 4 / config.numSlots + MACRO_WORDS - 1) / MACRO_WORDS;
  unsigned dtcmRows = (config.dtcmBytes / 4 / DTCM_BANKS + MACRO_WORDS - 1) / MACRO_WORDS;
  for (unsigned column = 0; column < config.numSlots && !expected; ++column) {
    for (unsigned row = 0; row < itcmRows; ++row) {
      std::vector<uint64_t> words(MACRO_WORDS);
      for (unsigned index = 0; index < MACRO_WORDS; ++index) {
        uint32_t word = (row * MACRO_WORDS + index) * config.numSlots + column;
        words[index] = cor::encode32(word < config.itcmBytes / 4 ? model.itcmWord(word) : 0);
      }
      if (!writeMacro(dir + "/itcm_" + std::to_string(column) + "_" + std::to_string(row) + ".hex", words, 10)) {
        return false;
      }
    }
  }
  for (unsigned column = 0; column < DTCM_BANKS; ++column) {
    for (unsigned row = 0; row < dtcmRows; ++row) {
      std::vector<uint64_t> words(MACRO_WORDS);
      for (unsigned index = 0; index < MACRO_WORDS; ++index) {
        uint32_t word = (row * MACRO_WORDS + index) * DTCM_BANKS + column;
        uint32_t data = word < config.dtcmBytes / 4 ? model.dtcmWord(word) : 0;
        words[index] = expected ? data : cor::encode32(data, true, word);
      }
      std::string name = dir + "/dtcm_" + std::to_string(column) + "_" + std::to_string(row);
      if (!writeMacro(name + (expected ? ".expect" : ".hex"), words, expected ? 8 : 10)) return false;
    }
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  std::string build;
  std::string modeName = "mand";
  std::vector<std::string> paths;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    if (argument.rfind("--build=", 0) == 0) build = argument.substr(8);
    else if (argument.rfind("--mode=", 0) == 0) modeName = argument.substr(7);
    else if (!argument.empty() && argument[0] != '-') paths.push_back(argument);
    else {
      usage();
      return 2;
    }
  }
  cor::Config config;
  unsigned mode = modeName == "off" ? 0 : modeName == "opp" ? 1 : modeName == "mand" ? 2 : 99;
  if (paths.size() != 2 || !cor::configForBuild(build, config) || mode > 2) {
    usage();
    return 2;
  }
  const std::string& elfPath = paths[0];
  const std::string& dir = paths[1];

  // Load the program and write the images of its start state
  std::vector<cor::ElfSegment> segments;
  uint32_t entry = 0;
  std::string error;
  cor::Model model(config);
  if (!cor::loadElf(elfPath, segments, entry, error)) {
    std::printf("FAIL: %s\n", error.c_str());
    return 1;
  }
  for (const cor::ElfSegment& segment : segments) {
    if (cor::deviceRegion(segment.address) == cor::DEVICE_RAM || !model.loadBytes(segment.address, segment.bytes, error)) {
      std::printf("FAIL: %s\n", error.empty() ? "the program has a segment in device memory" : error.c_str());
      return 1;
    }
  }
  model.reset(0);
  model.configWrite(cor::CFG_MODE, mode);
  if (!writeTcms(config, model, dir, false)) return 1;

  // Run the model to the exit call
  int exitCode = -1;
  while (model.bundleCount() < 2000000) {
    cor::BundleResult result = model.step();
    if (result.trap && result.cause == cor::CAUSE_ECALL_M && model.gpr(17) == EXIT_SYSCALL) {
      exitCode = static_cast<int>(model.gpr(10));
      break;
    }
  }
  if (exitCode < 0) {
    std::printf("FAIL: the model made no exit call\n");
    return 1;
  }
  if (!writeTcms(config, model, dir, true)) return 1;

  // The end loop of the start-up code, where the core waits once the program has ended
  std::map<std::string, uint32_t> symbols;
  if (!cor::elfSymbols(elfPath, symbols) || !symbols.count("test_trap_default") || !symbols.count("test_trap_end")) {
    std::printf("FAIL: %s has no test_trap_default or test_trap_end symbol\n", elfPath.c_str());
    return 1;
  }
  uint32_t loopLow = std::min(symbols["test_trap_default"], symbols["test_trap_end"]) & ~(config.bundleBytes() - 1);
  uint32_t loopHigh = std::max(symbols["test_trap_default"], symbols["test_trap_end"]) + 4 * config.bundleBytes();

  // Registers at the exit call, and a run length with room for stalls and replays
  std::string expectPath = dir + "/expect.txt";
  FILE* expect = std::fopen(expectPath.c_str(), "w");
  if (!expect) {
    std::printf("FAIL: cannot write %s\n", expectPath.c_str());
    return 1;
  }
  std::fprintf(expect, "mode %x\n", mode);
  std::fprintf(expect, "cycles %" PRIx64 "\n", 8 * model.bundleCount() + 2000);
  std::fprintf(expect, "loop_low %08x\n", loopLow);
  std::fprintf(expect, "loop_high %08x\n", loopHigh);
  std::fprintf(expect, "exit_code %08x\n", static_cast<uint32_t>(exitCode));
  std::fprintf(expect, "registers %x\n", config.numRegs);
  for (unsigned index = 1; index < config.numRegs; ++index) std::fprintf(expect, "gpr_%u %08x\n", index, model.gpr(index));
  std::fclose(expect);
  std::printf("gl_image: %s, %" PRIu64 " bundles in the model, exit code %d, images in %s\n", elfPath.c_str(),
              model.bundleCount(), exitCode, dir.c_str());
  return exitCode == 0 ? 0 : 1;
}
