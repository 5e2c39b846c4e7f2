// Reset pulses and port traffic around them
#pragma once

#include <algorithm>
#include <cctype>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_top.h"

namespace tb {

// Cycles after a reset pin rises in which a port may still answer with an error
constexpr uint64_t RESET_MARGIN = 8;

// Pulses of one reset input, each WHEN:CYCLES. WHEN is a cycle after fetch enable,
// SYMBOL+DELAY for DELAY cycles after the bundle at SYMBOL commits, or @EVENT+DELAY for DELAY
// cycles after a bus event of the testbench, each counted once the previous pulse is over.
class ResetPulses {
 public:
  explicit ResetPulses(const std::string& name) : name_(name) {}

  const std::string& name() const { return name_; }
  bool any() const { return !pulses_.empty(); }
  bool finished() const { return next_ >= pulses_.size(); }
  size_t count() const { return pulses_.size(); }

  bool parse(const std::string& text, const std::map<std::string, uint32_t>& symbols, uint32_t bundleBytes,
             std::string& error) {
    size_t begin = 0;
    while (begin < text.size()) {
      size_t end = text.find(',', begin);
      if (end == std::string::npos) end = text.size();
      std::string item = text.substr(begin, end - begin);
      begin = end + 1;
      size_t colon = item.rfind(':');
      if (colon == std::string::npos) {
        error = "+" + name_ + "_reset item " + item + " needs WHEN:CYCLES";
        return false;
      }
      Pulse pulse;
      pulse.length = std::strtoull(item.c_str() + colon + 1, nullptr, 0);
      std::string when = item.substr(0, colon);
      if (!when.empty() && std::isdigit(static_cast<unsigned char>(when[0]))) {
        pulse.at = std::strtoull(when.c_str(), nullptr, 0);
      } else if (!when.empty() && when[0] == '@') {
        size_t plus = when.find('+');
        pulse.event = when.substr(1, plus == std::string::npos ? std::string::npos : plus - 1);
        if (pulse.event != "refill" && pulse.event != "dma_narrow") {
          error = "+" + name_ + "_reset names the unknown event " + pulse.event;
          return false;
        }
        pulse.at = plus == std::string::npos ? 0 : std::strtoull(when.c_str() + plus + 1, nullptr, 0);
      } else {
        size_t plus = when.find('+');
        std::string symbol = when.substr(0, plus);
        auto found = symbols.find(symbol);
        if (found == symbols.end()) {
          error = "+" + name_ + "_reset names the unknown symbol " + symbol;
          return false;
        }
        pulse.symbolic = true;
        pulse.bundlePc = found->second & ~(bundleBytes - 1);
        pulse.at = plus == std::string::npos ? 0 : std::strtoull(when.c_str() + plus + 1, nullptr, 0);
      }
      if (pulse.length == 0) {
        error = "+" + name_ + "_reset item " + item + " has no length";
        return false;
      }
      pulses_.push_back(pulse);
    }
    return true;
  }

  // Cycle whose clock edge is edge n of a fixed-cycle pulse: Ln the n-th edge that sees the pin
  // low, Rn the n-th that sees it high again, L0 the last edge before L1
  bool edgeCycle(size_t pulse, char kind, unsigned n, uint64_t& cycle) const {
    if (pulse >= pulses_.size() || pulses_[pulse].symbolic || !pulses_[pulse].event.empty()) return false;
    if (kind == 'L' && pulses_[pulse].at + n >= 1) {
      cycle = pulses_[pulse].at + n - 1;
      return true;
    }
    if (kind == 'R' && n >= 1) {
      cycle = pulses_[pulse].at + pulses_[pulse].length + n - 1;
      return true;
    }
    return false;
  }

  // A commit of the bundle that arms the next pulse
  void commit(uint32_t bundlePc, uint64_t now) {
    if (finished() || triggered_) return;
    const Pulse& pulse = pulses_[next_];
    if (pulse.symbolic && bundlePc == pulse.bundlePc) {
      triggered_ = true;
      start_ = now + pulse.at;
    }
  }

  // A bus event that arms the next pulse
  void event(const std::string& name, uint64_t now) {
    if (finished() || triggered_) return;
    const Pulse& pulse = pulses_[next_];
    if (pulse.event != name) return;
    triggered_ = true;
    start_ = now + pulse.at;
    std::printf("harness: %s reset armed by a %s event at cycle %" PRIu64 "\n", name_.c_str(), name.c_str(), now);
  }

  // Whether the pin is low in this cycle
  bool low(uint64_t now) {
    if (finished()) return false;
    const Pulse& pulse = pulses_[next_];
    bool armed = pulse.symbolic || !pulse.event.empty();
    if (!armed) start_ = pulse.at;
    if ((armed && !triggered_) || now < start_) return false;
    if (now < start_ + pulse.length) return true;
    ++next_;
    triggered_ = false;
    return false;
  }

 private:
  struct Pulse {
    bool symbolic = false;
    std::string event;
    uint32_t bundlePc = 0;
    uint64_t at = 0;
    uint64_t length = 0;
  };

  std::string name_;
  std::vector<Pulse> pulses_;
  size_t next_ = 0;
  bool triggered_ = false;
  uint64_t start_ = 0;
};

// Configuration-port traffic during a run: a write of one register and its read-back at a time,
// and one such pair in the first cycle after every reset ends. The register is IRQ_PRIO(7),
// and every write that takes effect is handed to the reference model. Level 1 leaves 20 to 60
// cycles between pairs, level 2 none.
class CfgTraffic {
 public:
  static constexpr uint32_t REGISTER = 0x83c;

  CfgTraffic(uint32_t seed, unsigned background) : random_(seed * 7919u + 3u), background_(background) {
    candidates_.insert(0);
  }

  std::function<void(uint32_t, uint32_t)> onWrite;

  const std::string& error() const { return error_; }
  bool idle() const { return state_ == IDLE && !probe_ && !readNext_; }
  unsigned transfers() const { return transfers_; }
  void stop() { background_ = 0; }

  // Start from the value that the program's own configuration file wrote
  void preset(uint32_t value) { candidates_ = {value}; }

  void coreReset(bool low, uint64_t now) {
    if (low) {
      coreLow_ = true;
      candidates_.insert(0);
      return;
    }
    coreLow_ = false;
    coreRelease_ = now;
    probe_ = true;
  }

  void busReset(bool low, uint64_t now) {
    busLow_ = low;
    if (low) return;
    busRelease_ = now;
    probe_ = true;
  }

  // Drive the request for the coming clock edge from the outputs of the last one
  void cycle(Vtb_top& top, uint64_t now) {
    if (busLow_) {
      // The port's own logic and the testbench's APB master share the bus reset
      if (state_ == WAIT && writing_) candidates_.insert(value_);
      state_ = IDLE;
      top.cfg_req_i = 0;
      return;
    }
    if (state_ == WAIT && top.cfg_done_o) {
      finish(top, now);
      top.cfg_req_i = 0;
      state_ = IDLE;
      return;
    }
    if (state_ != IDLE || coreLow_) return;

    // Read back after every write, then the probe or the next background write
    bool start = readNext_ || probe_ || (background_ != 0 && now >= nextAt_);
    if (!start) return;
    writing_ = !readNext_;
    if (writing_) {
      value_ = static_cast<uint32_t>(random_()) | 1u;
      probing_ = probe_;
      probe_ = false;
      nextAt_ = now + (background_ >= 2 ? 0 : 20 + random_() % 40);
    }
    readNext_ = writing_;
    started_ = now;
    top.cfg_write_i = writing_;
    top.cfg_addr_i = REGISTER;
    top.cfg_wdata_i = value_;
    top.cfg_req_i = 1;
    state_ = WAIT;
  }

 private:
  enum State { IDLE, WAIT };

  void fail(const std::string& message) {
    if (error_.empty()) error_ = message;
  }

  bool nearReset(uint64_t now) const {
    return coreLow_ || busLow_ || (coreRelease_ && now <= coreRelease_ + RESET_MARGIN) ||
           (busRelease_ && now <= busRelease_ + RESET_MARGIN);
  }

  void finish(const Vtb_top& top, uint64_t now) {
    ++transfers_;
    char text[160];
    bool error = top.cfg_error_o;
    uint32_t data = top.cfg_rdata_o;
    if (probing_) {
      std::printf("harness: configuration probe %s %03x answered %s, %" PRIu64 " cycles after it started\n",
                  writing_ ? "write" : "read", REGISTER, error ? "PSLVERR" : "OKAY", now - started_);
      if (!writing_) probing_ = false;
    }
    if (error) {
      if (!nearReset(now)) {
        std::snprintf(text, sizeof text, "configuration %s of %03x answered PSLVERR away from any reset",
                      writing_ ? "write" : "read", REGISTER);
        fail(text);
      }
      return;
    }

    // A transfer accepted after the core reset pin rose is final, one before may still be reset
    if (writing_) {
      if (!coreLow_) candidates_.clear();
      candidates_.insert(value_);
      if (onWrite) onWrite(REGISTER, value_);
      return;
    }
    if (!candidates_.count(data)) {
      std::string allowed;
      for (uint32_t candidate : candidates_) {
        std::snprintf(text, sizeof text, "%s%08x", allowed.empty() ? "" : " or ", candidate);
        allowed += text;
      }
      std::snprintf(text, sizeof text, "configuration read of %03x gave %08x, expected ", REGISTER, data);
      fail(text + allowed);
      return;
    }
    if (!coreLow_) candidates_ = {data};
  }

  std::mt19937 random_;
  unsigned background_;
  State state_ = IDLE;
  bool writing_ = false;
  bool readNext_ = false;
  bool probe_ = false;
  bool probing_ = false;
  bool coreLow_ = false;
  bool busLow_ = false;
  uint64_t coreRelease_ = 0;
  uint64_t busRelease_ = 0;
  uint64_t nextAt_ = 0;
  uint64_t started_ = 0;
  uint32_t value_ = 0;
  unsigned transfers_ = 0;
  std::set<uint32_t> candidates_;
  std::string error_;
};

// Configuration transfers placed at bus reset edges, each EDGE@PULSE:w:ADDR:DATA or
// EDGE@PULSE:r:ADDR in hexadecimal, optionally followed by :hold (PSEL and PENABLE stay up
// while the pin falls) and :ok (the transfer must answer OKAY). EDGE names the clock edge that
// starts the setup phase (L0, Ln or Rn of ResetPulses::edgeCycle) of the PULSE-th bus reset,
// counted from 1. A transfer that answers PSLVERR must have had no effect, and one that answers
// OKAY must have its normal effect. Each write is read back once the reset is over.
class EdgeTransfers {
 public:
  std::function<void(uint32_t, uint32_t)> onWrite;
  std::function<bool(uint32_t, uint32_t&)> expected;

  bool any() const { return !transfers_.empty(); }
  const std::string& error() const { return error_; }
  bool finished() const { return next_ >= transfers_.size() && state_ == IDLE; }

  bool parse(const std::string& text, const ResetPulses& pulses, std::string& error) {
    size_t begin = 0;
    while (begin < text.size()) {
      size_t end = text.find(',', begin);
      if (end == std::string::npos) end = text.size();
      std::string item = text.substr(begin, end - begin);
      begin = end + 1;
      std::vector<std::string> fields;
      size_t from = 0;
      while (from <= item.size()) {
        size_t colon = item.find(':', from);
        if (colon == std::string::npos) colon = item.size();
        fields.push_back(item.substr(from, colon - from));
        from = colon + 1;
      }
      Transfer transfer;
      transfer.text = item;
      size_t at = fields[0].find('@');
      bool shaped = fields.size() >= 3 && at != std::string::npos && at >= 2 &&
                    (fields[0][0] == 'L' || fields[0][0] == 'R') && (fields[1] == "w" || fields[1] == "r");
      size_t options = shaped ? (fields[1] == "w" ? 4 : 3) : 0;
      uint64_t cycle = 0;
      if (shaped && fields.size() >= options) {
        unsigned n = static_cast<unsigned>(std::strtoul(fields[0].c_str() + 1, nullptr, 10));
        size_t pulse = std::strtoul(fields[0].c_str() + at + 1, nullptr, 10);
        shaped = pulse >= 1 && pulses.edgeCycle(pulse - 1, fields[0][0], n, cycle);
      }
      if (!shaped || fields.size() < options) {
        error = "+cfg_edge item " + item + " needs EDGE@PULSE:w:ADDR:DATA or EDGE@PULSE:r:ADDR on a fixed bus reset pulse";
        return false;
      }
      transfer.at = cycle;
      transfer.write = fields[1] == "w";
      transfer.address = static_cast<uint32_t>(std::strtoul(fields[2].c_str(), nullptr, 16));
      if (transfer.write) transfer.data = static_cast<uint32_t>(std::strtoul(fields[3].c_str(), nullptr, 16));
      for (size_t index = options; index < fields.size(); ++index) {
        if (fields[index] == "hold") {
          transfer.hold = true;
        } else if (fields[index] == "ok") {
          transfer.mustTake = true;
        } else {
          error = "+cfg_edge item " + item + " has the unknown option " + fields[index];
          return false;
        }
      }
      transfers_.push_back(transfer);
    }
    std::stable_sort(transfers_.begin(), transfers_.end(),
                     [](const Transfer& left, const Transfer& right) { return left.at < right.at; });
    return true;
  }

  void busReset(bool low, uint64_t now) {
    busLow_ = low;
    if (!low) release_ = now;
  }

  // Drive the request for the coming clock edge from the outputs of the last one
  void cycle(Vtb_top& top, uint64_t now) {
    if (state_ == WAIT && top.cfg_done_o) {
      finish(top, now);
      top.cfg_req_i = 0;
      top.cfg_keep_i = 0;
      return;
    }
    if (state_ == WAIT) {
      // A transfer that the pin cuts must have no effect, which the read-back shows
      if (!top.cfg_keep_i && busLow_) {
        std::printf("harness: configuration %s of %03x at %s was cut by the bus reset\n",
                    current().write ? "write" : "read", current().address, edgeName().c_str());
        if (current().mustTake) fail(current().text + ": the bus reset cut the transfer");
        top.cfg_req_i = 0;
        if (phase_ == PLACED && current().write) {
          state_ = READ_BACK;
        } else {
          state_ = phase_ == PLACED ? IDLE : READ_BACK;
          if (phase_ == PLACED) ++next_;
        }
      }
      return;
    }

    // Placed transfer at its edge, then its read-back once the reset is over
    if (state_ == IDLE && next_ < transfers_.size() && now >= current().at) {
      if (now != current().at) {
        fail(current().text + ": the port was still busy at its edge");
        ++next_;
        return;
      }
      start(top, current().write, current().address, current().data);
      top.cfg_keep_i = current().hold;
      state_ = WAIT;
      phase_ = PLACED;
      return;
    }
    if (state_ == READ_BACK && !busLow_ && now >= release_ + 2 * RESET_MARGIN) {
      start(top, false, current().address, 0);
      state_ = WAIT;
      phase_ = CHECK;
    }
  }

 private:
  enum State { IDLE, WAIT, READ_BACK };
  enum Phase { PLACED, CHECK };

  struct Transfer {
    std::string text;
    uint64_t at = 0;
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    bool hold = false;
    bool mustTake = false;
  };

  const Transfer& current() const { return transfers_[next_]; }
  std::string edgeName() const { return current().text.substr(0, current().text.find(':')); }

  void fail(const std::string& message) {
    if (error_.empty()) error_ = message;
  }

  void start(Vtb_top& top, bool write, uint32_t address, uint32_t data) {
    top.cfg_write_i = write;
    top.cfg_addr_i = address;
    top.cfg_wdata_i = data;
    top.cfg_req_i = 1;
  }

  void finish(const Vtb_top& top, uint64_t now) {
    const Transfer& transfer = current();
    bool error = top.cfg_error_o;
    uint32_t data = top.cfg_rdata_o;
    char text[200];
    uint32_t model = 0;
    bool decoded = expected && expected(transfer.address, model);
    if (phase_ == PLACED) {
      std::snprintf(text, sizeof text, "harness: configuration %s of %03x at %s answered %s with %08x, cycle %" PRIu64 "\n",
                    transfer.write ? "write" : "read", transfer.address, edgeName().c_str(),
                    error ? "PSLVERR" : "OKAY", data, now);
      std::printf("%s", text);
      if (transfer.mustTake && error) fail(transfer.text + ": answered PSLVERR, expected the normal transfer");
      if (!error && !decoded) fail(transfer.text + ": answered OKAY for an offset that no register decodes");
      if (transfer.write && !error && onWrite) onWrite(transfer.address, transfer.data);
      if (!transfer.write && !error && decoded && data != model) {
        std::snprintf(text, sizeof text, "%s: read answered OKAY with %08x, expected %08x", transfer.text.c_str(), data, model);
        fail(text);
      }
      state_ = transfer.write ? READ_BACK : IDLE;
      if (!transfer.write) ++next_;
      return;
    }

    // The read-back shows whether the placed write had its effect
    if (error != !decoded) {
      fail(transfer.text + ": read-back answered " + (error ? "PSLVERR" : "OKAY") + " away from any reset");
    } else if (!error && data != model) {
      std::snprintf(text, sizeof text, "%s: read-back gave %08x, expected %08x", transfer.text.c_str(), data, model);
      fail(text);
    }
    state_ = IDLE;
    ++next_;
  }

  std::vector<Transfer> transfers_;
  size_t next_ = 0;
  State state_ = IDLE;
  Phase phase_ = PLACED;
  bool busLow_ = false;
  uint64_t release_ = 0;
  std::string error_;
};

// One read of the debug status in the first cycle after the debug reset ends
class DebugProbe {
 public:
  static constexpr uint32_t STATUS = 0x004;
  static constexpr uint64_t LIMIT = 100;

  const std::string& error() const { return error_; }
  bool active() const { return state_ != IDLE; }

  void release(uint64_t now) {
    state_ = START;
    started_ = now;
  }

  // Drive the debug port while the probe owns it
  void cycle(Vtb_top& top, uint64_t now) {
    if (state_ == IDLE) return;
    top.dbg_write_i = 0;
    top.dbg_addr_i = STATUS;
    top.dbg_wdata_i = 0;
    if (state_ == START) {
      top.dbg_req_i = 1;
      state_ = WAIT;
      return;
    }
    if (top.dbg_done_o) {
      std::printf("harness: debug probe read of DBG_STATUS answered %s with %08x, %" PRIu64 " cycles after the reset\n",
                  top.dbg_error_o ? "PSLVERR" : "OKAY", static_cast<uint32_t>(top.dbg_rdata_o), now - started_);
      top.dbg_req_i = 0;
      state_ = IDLE;
      return;
    }
    top.dbg_req_i = 1;
    if (now > started_ + LIMIT && error_.empty()) error_ = "debug probe got no response in 100 cycles";
  }

 private:
  enum State { IDLE, START, WAIT };

  State state_ = IDLE;
  uint64_t started_ = 0;
  std::string error_;
};

}  // namespace tb
