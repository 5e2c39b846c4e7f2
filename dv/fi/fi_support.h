// Fault injection support
#pragma once

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_syms.h"

namespace fi {

// One committed slot or trap, as the golden run saw it
struct Entry {
  uint32_t pc = 0;
  unsigned slot = 0;
  uint64_t value[6] = {};

  static constexpr unsigned TRAP = 15;

  bool sameKey(const Entry& other) const { return pc == other.pc && slot == other.slot; }
  bool sameValue(const Entry& other) const { return std::memcmp(value, other.value, sizeof value) == 0; }

  std::string text() const {
    char line[200];
    std::snprintf(line, sizeof line, "%08x/%s %" PRIx64 ":%" PRIx64 ":%" PRIx64 ":%" PRIx64 ":%" PRIx64 ":%" PRIx64, pc,
                  slot == TRAP ? "trap" : std::to_string(slot).c_str(), value[0], value[1], value[2], value[3],
                  value[4], value[5]);
    return line;
  }
};

// Golden run of one program: commits, touched TCM words and final DTCM
struct Golden {
  uint64_t cycles = 0;
  uint64_t firstCommit = 0;
  uint64_t lastCommit = 0;
  uint64_t outsideMandatory = 0;
  std::vector<Entry> entries;
  std::vector<uint32_t> fetched;
  std::vector<uint32_t> accessed;
  std::map<uint32_t, uint32_t> dtcm;

  bool save(const std::string& path) const {
    FILE* file = std::fopen(path.c_str(), "w");
    if (!file) return false;
    std::fprintf(file, "cycles %" PRIu64 "\nfirst_commit %" PRIu64 "\nlast_commit %" PRIu64 "\n", cycles,
                 firstCommit, lastCommit);
    std::fprintf(file, "outside_mandatory %" PRIu64 "\n", outsideMandatory);
    for (const Entry& entry : entries) {
      std::fprintf(file, "E %x %u", entry.pc, entry.slot);
      for (uint64_t value : entry.value) std::fprintf(file, " %" PRIx64, value);
      std::fprintf(file, "\n");
    }
    for (uint32_t address : fetched) std::fprintf(file, "F %x\n", address);
    for (uint32_t address : accessed) std::fprintf(file, "M %x\n", address);
    for (const auto& word : dtcm) std::fprintf(file, "D %x %x\n", word.first, word.second);
    return std::fclose(file) == 0;
  }

  bool load(const std::string& path) {
    std::ifstream file(path);
    if (!file) return false;
    std::string line;
    bool sawCycles = false;
    while (std::getline(file, line)) {
      std::istringstream fields(line);
      std::string tag;
      fields >> tag;
      if (tag == "cycles") {
        fields >> cycles;
        sawCycles = true;
      } else if (tag == "first_commit") {
        fields >> firstCommit;
      } else if (tag == "last_commit") {
        fields >> lastCommit;
      } else if (tag == "outside_mandatory") {
        fields >> outsideMandatory;
      } else if (tag == "E") {
        Entry entry;
        fields >> std::hex >> entry.pc >> std::dec >> entry.slot >> std::hex;
        for (uint64_t& value : entry.value) fields >> value;
        entries.push_back(entry);
      } else if (tag == "F" || tag == "M") {
        uint32_t address = 0;
        fields >> std::hex >> address;
        (tag == "F" ? fetched : accessed).push_back(address);
      } else if (tag == "D") {
        uint32_t word = 0;
        uint32_t data = 0;
        fields >> std::hex >> word >> data;
        dtcm[word] = data;
      }
    }
    return sawCycles && !entries.empty();
  }
};

// One upset: a flop bit, or a bit of a TCM codeword. A directed run may add a second upset,
// applied the given number of cycles after the first withhold.
struct Injection {
  std::string id;
  std::string target;
  unsigned bit = 0;
  uint64_t cycle = 0;
  std::string secondTarget;
  unsigned secondBit = 0;
  unsigned secondDelay = 0;

  bool parse(const std::string& line) {
    std::istringstream fields(line);
    if (!(fields >> id >> target >> bit >> cycle)) return false;
    if (fields >> secondTarget) return static_cast<bool>(fields >> secondBit >> secondDelay);
    secondTarget.clear();
    return true;
  }

  Injection second() const {
    Injection upset;
    upset.id = id;
    upset.target = secondTarget;
    upset.bit = secondBit;
    return upset;
  }
};

// Public flops of the model, by hierarchical name below the testbench top
class Flops {
 public:
  void scan(VerilatedContext* context, const std::string& strip) {
    const VerilatedScopeNameMap* scopes = context->scopeNameMap();
    if (!scopes) return;
    for (const auto& scope : *scopes) {
      const VerilatedVarNameMap* vars = scope.second->varsp();
      if (!vars) continue;
      std::string prefix = scope.first;
      if (prefix.compare(0, strip.size(), strip) == 0) prefix = prefix.substr(strip.size());
      for (const auto& var : *vars) flops_[prefix + "." + var.first] = &var.second;
    }
  }

  size_t size() const { return flops_.size(); }

  static unsigned width(const VerilatedVar* var) {
    return var->pdims() == 0 ? 1 : static_cast<unsigned>(var->elements(0));
  }

  static unsigned elements(const VerilatedVar* var) {
    unsigned count = 1;
    for (int dim = 1; dim <= var->udims(); ++dim) count *= var->elements(dim);
    return count;
  }

  // Write name, width and element count of every flop
  bool list(const std::string& path) const {
    FILE* file = std::fopen(path.c_str(), "w");
    if (!file) return false;
    for (const auto& flop : flops_) {
      std::fprintf(file, "%s %u %u\n", flop.first.c_str(), width(flop.second), elements(flop.second));
    }
    return std::fclose(file) == 0;
  }

  // Invert one bit, name[element] or name
  bool flip(const std::string& target, unsigned bit, std::string& error) const {
    std::string name = target;
    unsigned element = 0;
    size_t open = target.rfind('[');
    if (open != std::string::npos && target.back() == ']') {
      name = target.substr(0, open);
      element = static_cast<unsigned>(std::strtoul(target.c_str() + open + 1, nullptr, 0));
    }
    auto found = flops_.find(name);
    if (found == flops_.end()) {
      error = "no public flop " + name;
      return false;
    }
    const VerilatedVar* var = found->second;
    if (bit >= width(var) || element >= elements(var)) {
      error = "bit or element out of range for " + name;
      return false;
    }
    uint8_t* data = static_cast<uint8_t*>(var->datap()) + static_cast<size_t>(element) * var->entSize();
    data[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
    return true;
  }

 private:
  std::map<std::string, const VerilatedVar*> flops_;
};

// Cycles from a mismatch or withhold to the next commit
struct Latency {
  uint64_t start = 0;
  uint64_t cycles = 0;
  unsigned cause = 0;
  bool mismatch = false;
  bool divide = false;
};

// Commit stream against the golden run, and the events of one run
class Tracker {
 public:
  explicit Tracker(const Golden* golden) : golden_(golden) {}

  std::vector<Entry> recorded;
  uint64_t firstCommit = 0;
  uint64_t lastCommit = 0;
  size_t index = 0;
  bool diverged = false;
  bool dataDiffers = false;
  bool ended = false;
  uint64_t endCycle = 0;
  uint64_t lastStoreCycle = 0;
  std::string difference;
  uint64_t mismatches = 0;
  uint64_t withholds = 0;
  std::vector<Latency> latencies;
  bool episodeOpen = false;
  Latency episode;
  std::set<uint32_t> storedAfterEnd;

  // Compare or record the entries of one commit record
  void commit(const std::vector<Entry>& entries, uint64_t cycle) {
    // Note the words that the exit loop stores to after the end
    if (ended) {
      for (const Entry& entry : entries) {
        if (entry.value[4] & 2u) storedAfterEnd.insert(static_cast<uint32_t>(entry.value[4] >> 8) & ~3u);
      }
      return;
    }
    if (!firstCommit) firstCommit = cycle;
    lastCommit = cycle;
    for (const Entry& entry : entries) {
      if (entry.value[4] & 2u) lastStoreCycle = cycle;
      if (!golden_) {
        recorded.push_back(entry);
        continue;
      }
      if (diverged) return;
      if (index >= golden_->entries.size()) {
        diverged = true;
        difference = "extra commit " + entry.text() + " after the end";
        return;
      }
      const Entry& expected = golden_->entries[index];
      if (!entry.sameKey(expected)) {
        diverged = true;
        difference = "commit " + std::to_string(index) + " expected " + expected.text() + ", seen " + entry.text();
        return;
      }
      if (!entry.sameValue(expected) && !dataDiffers) {
        dataDiffers = true;
        difference = "commit " + std::to_string(index) + " expected " + expected.text() + ", seen " + entry.text();
      }
      ++index;
      if (index == golden_->entries.size()) {
        ended = true;
        endCycle = cycle;
        return;
      }
    }
  }

  // End the golden record at the exit call
  void close(uint64_t cycle) {
    ended = true;
    endCycle = cycle;
  }

  // Close a replay episode at the next commit free of a withhold, then open one at the
  // first mismatch or withhold
  void events(bool mismatch, bool withhold, unsigned cause, uint64_t cycle, bool committed, bool divide) {
    if (mismatch) ++mismatches;
    if (withhold) ++withholds;
    if (episodeOpen && committed && cycle > episode.start && !withhold) {
      episode.cycles = cycle - episode.start;
      latencies.push_back(episode);
      episodeOpen = false;
    }
    if ((mismatch || withhold) && !episodeOpen) {
      episodeOpen = true;
      episode = Latency();
      episode.start = cycle;
      episode.cause = cause;
      episode.divide = divide;
    }
    if (episodeOpen && mismatch) episode.mismatch = true;
    if (episodeOpen && withhold && !episode.cause) episode.cause = cause;
  }

  uint32_t pendingPc() const {
    if (!golden_ || index >= golden_->entries.size()) return 0;
    return golden_->entries[index].pc;
  }

 private:
  const Golden* golden_;
};

}  // namespace fi
