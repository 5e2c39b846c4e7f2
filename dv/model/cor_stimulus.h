// Interrupt stimulus for the harness and the model runner
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

namespace cor {

struct IrqEvent {
  uint64_t cycle = 0;
  unsigned source = 0;
  bool level = false;
};

// Drives irq_i from timed events, cycles counted from fetch enable
class IrqStimulus {
 public:
  // Read "CYCLE SOURCE LEVEL" lines, with # comments
  bool load(const std::string& path, std::string& error) {
    std::ifstream file(path);
    if (!file) {
      error = "cannot read " + path;
      return false;
    }
    std::string line;
    unsigned number = 0;
    while (std::getline(file, line)) {
      ++number;
      size_t hash = line.find('#');
      if (hash != std::string::npos) line.resize(hash);
      std::istringstream fields(line);
      std::string cycleText;
      if (!(fields >> cycleText)) continue;
      IrqEvent event;
      unsigned level = 0;
      std::string rest;
      if (!(fields >> event.source >> level) || (fields >> rest) || event.source >= 64 || level > 1) {
        error = path + ":" + std::to_string(number) + ": expected CYCLE SOURCE LEVEL";
        return false;
      }
      event.cycle = std::strtoull(cycleText.c_str(), nullptr, 0);
      event.level = level != 0;
      events_.push_back(event);
    }
    sortEvents();
    return true;
  }

  // Random pulses on random sources over the first span cycles
  void randomize(uint32_t seed, unsigned pulses, uint64_t span) {
    std::mt19937 random(seed ^ 0x1f0e5a5au);
    for (unsigned pulse = 0; pulse < pulses; ++pulse) {
      IrqEvent rise;
      rise.source = random() % 64;
      rise.cycle = random() % span;
      rise.level = true;
      IrqEvent fall = rise;
      fall.cycle = rise.cycle + 1 + random() % 32;
      fall.level = false;
      events_.push_back(rise);
      events_.push_back(fall);
    }
    sortEvents();
  }

  size_t size() const { return events_.size(); }

  // A one-cycle pulse added during the run, at a cycle not yet driven
  void pulse(uint64_t cycle, unsigned source) {
    IrqEvent rise;
    rise.cycle = cycle;
    rise.source = source;
    rise.level = true;
    IrqEvent fall = rise;
    fall.cycle = cycle + 1;
    fall.level = false;
    for (const IrqEvent& event : {rise, fall}) {
      auto at = std::upper_bound(events_.begin() + static_cast<std::ptrdiff_t>(next_), events_.end(), event,
                                 [](const IrqEvent& left, const IrqEvent& right) { return left.cycle < right.cycle; });
      events_.insert(at, event);
    }
  }

  // Lines in one cycle, after every event up to it
  uint64_t lines(uint64_t cycle) {
    while (next_ < events_.size() && events_[next_].cycle <= cycle) {
      const IrqEvent& event = events_[next_++];
      uint64_t bit = 1ull << event.source;
      lines_ = event.level ? (lines_ | bit) : (lines_ & ~bit);
    }
    return lines_;
  }

 private:
  void sortEvents() {
    std::stable_sort(events_.begin(), events_.end(),
                     [](const IrqEvent& left, const IrqEvent& right) { return left.cycle < right.cycle; });
  }

  std::vector<IrqEvent> events_;
  size_t next_ = 0;
  uint64_t lines_ = 0;
};

}  // namespace cor
