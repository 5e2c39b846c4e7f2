// Debug-port driver of the top-level harness
#pragma once

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <cstring>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

namespace cor {

// Debug register offsets and fields
constexpr uint32_t DBG_CTRL = 0x000;
constexpr uint32_t DBG_STATUS = 0x004;
constexpr uint32_t DBG_PC = 0x008;
constexpr uint32_t DBG_BP0 = 0x010;
constexpr uint32_t DBG_CMD = 0x020;
constexpr uint32_t DBG_DATA0 = 0x024;
constexpr uint32_t DBG_DATA1 = 0x028;
constexpr uint32_t DBG_HALTED = 1u << 0;
constexpr uint32_t DBG_BUSY = 1u << 1;
constexpr uint32_t DBG_ERROR = 1u << 2;
constexpr uint32_t DBG_STICKY = 0x18;

// Symbols of an ELF32 file, so that a sidecar can name program addresses
inline bool elfSymbols(const std::string& path, std::map<std::string, uint32_t>& symbols) {
  std::ifstream file(path, std::ios::binary);
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  auto word = [&data](size_t offset, size_t bytes) {
    uint32_t value = 0;
    for (size_t index = 0; index < bytes && offset + index < data.size(); ++index) {
      value |= static_cast<uint32_t>(data[offset + index]) << (8 * index);
    }
    return value;
  };
  if (data.size() < 52 || std::memcmp(data.data(), "\x7f" "ELF", 4) != 0 || data[4] != 1) return false;
  uint32_t sections = word(32, 4);
  uint32_t entrySize = word(46, 2);
  uint32_t count = word(48, 2);
  for (uint32_t index = 0; index < count; ++index) {
    size_t header = sections + index * entrySize;
    if (word(header + 4, 4) != 2) continue;
    uint32_t table = word(header + 16, 4);
    uint32_t size = word(header + 20, 4);
    size_t names = sections + word(header + 24, 4) * entrySize;
    uint32_t strings = word(names + 16, 4);
    for (uint32_t entry = 16; entry + 16 <= size; entry += 16) {
      uint32_t name = word(table + entry, 4);
      if (name == 0 || strings + name >= data.size()) continue;
      symbols[reinterpret_cast<const char*>(data.data() + strings + name)] = word(table + entry + 4, 4);
    }
  }
  return true;
}

enum DebugSpace : unsigned { SPACE_GPR = 0, SPACE_ACC = 1, SPACE_CSR = 2, SPACE_PC = 3 };

// Runs timed debug commands, one "CYCLE COMMAND ARGUMENTS" a line, over the APB master
class DebugDriver {
 public:
  struct Hooks {
    std::function<void(const std::string&)> fail;
    std::function<bool(unsigned space, uint32_t index, uint64_t& value)> modelRead;
    std::function<void(unsigned space, uint32_t index, uint64_t value)> modelWrite;
    std::function<void(unsigned slot, uint32_t address, bool enable)> breakpoint;
    std::function<void()> stepStarted;
    std::function<void(uint32_t control)> control;
  };

  explicit DebugDriver(const Hooks& hooks) : hooks_(hooks) {}

  // Arguments may name a program symbol as @name or @name+offset
  bool load(const std::string& path, const std::map<std::string, uint32_t>& symbols, std::string& error) {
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
      Command command;
      std::string cycleText;
      if (!(fields >> cycleText)) continue;
      if (!(fields >> command.name)) {
        error = path + ":" + std::to_string(number) + ": command missing";
        return false;
      }
      command.cycle = std::strtoull(cycleText.c_str(), nullptr, 0);
      std::string argument;
      while (fields >> argument) {
        uint64_t value = 0;
        if (argument[0] == '@') {
          size_t plus = argument.find('+');
          auto found = symbols.find(argument.substr(1, plus == std::string::npos ? std::string::npos : plus - 1));
          if (found == symbols.end()) {
            error = path + ":" + std::to_string(number) + ": unknown symbol " + argument;
            return false;
          }
          value = found->second;
          if (plus != std::string::npos) value += std::strtoull(argument.c_str() + plus + 1, nullptr, 0);
        } else {
          value = std::strtoull(argument.c_str(), nullptr, 0);
        }
        command.arguments.push_back(value);
      }
      command.line = number;
      if (!known(command)) {
        error = path + ":" + std::to_string(number) + ": unknown command or wrong arguments: " + command.name;
        return false;
      }
      commands_.push_back(command);
    }
    return true;
  }

  bool finished() const { return next_ >= commands_.size() && ops_.empty() && !busy_ && !armed_; }

  // Commits and the halted edge, for halts timed from a program point
  void committed(uint32_t bundlePc, uint64_t now) {
    lastCommit_ = now;
    if (armed_ && triggerAt_ == UINT64_MAX && bundlePc == armPc_) triggerAt_ = now + armDelay_;
  }

  void haltSeen(uint64_t now) {
    if (!timing_) return;
    timing_ = false;
    HaltTiming timing{now - requested_, now - lastCommit_};
    latencies_[label_] = timing;
    std::printf("harness: halt %" PRIu64 " requested at cycle %" PRIu64 ", halted at cycle %" PRIu64
                ": %" PRIu64 " cycles after the request, %" PRIu64 " after the last commit\n",
                label_, requested_, now, timing.request, timing.commit);
  }

  // One cycle ahead of the clock edge: take the last response and drive the next request
  void cycle(uint64_t now, bool done, bool error, uint32_t readData, bool& request, bool& write, uint32_t& address,
             uint32_t& writeData) {
    if (busy_ && done) {
      busy_ = false;
      request = false;
      Op op = ops_.front();
      ops_.pop_front();
      if (error) {
        hooks_.fail("debug " + std::string(op.write ? "write" : "read") + " of offset " + hex(op.address) +
                    " answered with an error (" + where_ + ")");
        return;
      }
      if (op.poll && (readData & op.mask) != op.value) {
        if (op.tries == 0) {
          hooks_.fail("debug status " + hex(readData) + " did not reach " + hex(op.value) + " under mask " +
                      hex(op.mask) + " (" + where_ + ")");
          return;
        }
        --op.tries;
        ops_.push_front(op);
      } else if (op.then) {
        op.then(readData);
      }
      return;
    }
    if (busy_ || done) return;

    // Hold the queue until the armed program point has committed and its delay has passed
    if (armed_) {
      if (now < triggerAt_) return;
      armed_ = false;
      timedHalt(now);
    }
    if (ops_.empty() && next_ < commands_.size() && commands_[next_].cycle <= now) expand(commands_[next_++]);
    if (ops_.empty()) return;
    const Op& op = ops_.front();
    busy_ = true;
    request = true;
    write = op.write;
    address = op.address;
    writeData = op.data;
  }

 private:
  struct Command {
    uint64_t cycle = 0;
    std::string name;
    std::vector<uint64_t> arguments;
    unsigned line = 0;
  };

  struct Op {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    bool poll = false;
    uint32_t mask = 0;
    uint32_t value = 0;
    unsigned tries = 0;
    std::function<void(uint32_t)> then;
  };

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "%" PRIx64, value);
    return text;
  }

  static bool known(const Command& command) {
    static const std::vector<std::pair<std::string, size_t>> table = {
        {"halt", 0},      {"resume", 0},    {"step", 0},      {"expect-halt", 1}, {"check-pc", 0},
        {"set-pc", 1},    {"check-gpr", 1}, {"set-gpr", 2},   {"check-acc", 1},   {"set-acc", 2},
        {"check-csr", 1}, {"set-csr", 2},   {"break", 2},     {"unbreak", 1},     {"ctrl", 1},
        {"command-error", 1}, {"step-cause", 1}, {"halt-after", 3}, {"halt-compare", 3}, {"expect-pc", 1}};
    for (const auto& entry : table) {
      if (entry.first == command.name) return entry.second == command.arguments.size();
    }
    return false;
  }

  void write(uint32_t address, uint32_t data) {
    Op op;
    op.write = true;
    op.address = address;
    op.data = data;
    ops_.push_back(op);
  }

  void read(uint32_t address, std::function<void(uint32_t)> then) {
    Op op;
    op.address = address;
    op.then = then;
    ops_.push_back(op);
  }

  void poll(uint32_t mask, uint32_t value, unsigned tries) {
    Op op;
    op.address = DBG_STATUS;
    op.poll = true;
    op.mask = mask;
    op.value = value;
    op.tries = tries;
    ops_.push_back(op);
  }

  void expectCause(unsigned cause) {
    read(DBG_STATUS, [this, cause](uint32_t status) {
      if (((status >> 4) & 0xfu) != cause) {
        hooks_.fail("halt cause " + std::to_string((status >> 4) & 0xfu) + ", expected " + std::to_string(cause) +
                    " (" + where_ + ")");
      }
    });
  }

  // Compare a register command's data with the model
  void compare(unsigned space, uint32_t index) {
    auto check = [this, space, index](uint64_t seen) {
      uint64_t expected = 0;
      if (hooks_.modelRead(space, index, expected) && seen != expected) {
        hooks_.fail("debug read of space " + std::to_string(space) + " index " + hex(index) + ": expected " +
                    hex(expected) + ", seen " + hex(seen) + " (" + where_ + ")");
      }
    };
    if (space == SPACE_PC) {
      read(DBG_PC, [check](uint32_t value) { check(value); });
      return;
    }
    write(DBG_CMD, index | (space << 12));
    poll(DBG_BUSY, 0, 100);
    commandOk(false);
    if (space == SPACE_ACC) {
      auto low = std::make_shared<uint32_t>(0);
      read(DBG_DATA0, [low](uint32_t value) { *low = value; });
      read(DBG_DATA1, [low, check](uint32_t value) { check((static_cast<uint64_t>(value) << 32) | *low); });
    } else {
      read(DBG_DATA0, [check](uint32_t value) { check(value); });
    }
  }

  void assign(unsigned space, uint32_t index, uint64_t value) {
    if (space == SPACE_PC) {
      write(DBG_PC, static_cast<uint32_t>(value));
    } else {
      write(DBG_DATA0, static_cast<uint32_t>(value));
      if (space == SPACE_ACC) write(DBG_DATA1, static_cast<uint32_t>(value >> 32));
      write(DBG_CMD, index | (space << 12) | (1u << 16));
      poll(DBG_BUSY, 0, 100);
      commandOk(false);
    }
    read(DBG_STATUS, [this, space, index, value](uint32_t) { hooks_.modelWrite(space, index, value); });
  }

  void timedHalt(uint64_t now) {
    requested_ = now;
    timing_ = true;
    write(DBG_CTRL, DBG_HALTED | sticky_);
    poll(DBG_HALTED, DBG_HALTED, 200);
    expectCause(1);
  }

  void commandOk(bool errorExpected) {
    read(DBG_STATUS, [this, errorExpected](uint32_t status) {
      if (((status & DBG_ERROR) != 0) != errorExpected) {
        hooks_.fail(std::string("register command error bit ") + ((status & DBG_ERROR) ? "set" : "clear") + " (" +
                    where_ + ")");
      }
    });
  }

  void expand(const Command& command) {
    where_ = "debug command line " + std::to_string(command.line) + ", " + command.name;
    const std::vector<uint64_t>& args = command.arguments;
    const std::string& name = command.name;
    if (name == "halt") {
      write(DBG_CTRL, DBG_HALTED | sticky_);
      poll(DBG_HALTED, DBG_HALTED, 200);
      expectCause(1);
    } else if (name == "resume") {
      write(DBG_CTRL, 2u | sticky_);
      poll(DBG_HALTED, 0, 200);
    } else if (name == "step" || name == "step-cause") {
      if (hooks_.stepStarted) hooks_.stepStarted();
      write(DBG_CTRL, 6u | sticky_);
      poll(DBG_HALTED, DBG_HALTED, 2000);
      expectCause(name == "step" ? 2 : static_cast<unsigned>(args[0]));
    } else if (name == "expect-halt") {
      poll(DBG_HALTED, DBG_HALTED, 5000);
      expectCause(static_cast<unsigned>(args[0]));
    } else if (name == "check-pc") {
      compare(SPACE_PC, 0);
    } else if (name == "set-pc") {
      assign(SPACE_PC, 0, args[0]);
    } else if (name == "check-gpr" || name == "check-acc" || name == "check-csr") {
      compare(name == "check-gpr" ? SPACE_GPR : name == "check-acc" ? SPACE_ACC : SPACE_CSR,
              static_cast<uint32_t>(args[0]));
    } else if (name == "set-gpr" || name == "set-acc" || name == "set-csr") {
      assign(name == "set-gpr" ? SPACE_GPR : name == "set-acc" ? SPACE_ACC : SPACE_CSR,
             static_cast<uint32_t>(args[0]), args[1]);
    } else if (name == "break") {
      unsigned slot = static_cast<unsigned>(args[0] & 3);
      uint32_t address = static_cast<uint32_t>(args[1]) & ~3u;
      write(DBG_BP0 + 4 * slot, address | 1u);
      if (hooks_.breakpoint) hooks_.breakpoint(slot, address, true);
    } else if (name == "unbreak") {
      unsigned slot = static_cast<unsigned>(args[0] & 3);
      write(DBG_BP0 + 4 * slot, 0);
      if (hooks_.breakpoint) hooks_.breakpoint(slot, 0, false);
    } else if (name == "ctrl") {
      sticky_ = static_cast<uint32_t>(args[0]) & DBG_STICKY;
      write(DBG_CTRL, sticky_);
      uint32_t control = sticky_;
      read(DBG_STATUS, [this, control](uint32_t) {
        if (hooks_.control) hooks_.control(control);
      });
    } else if (name == "command-error") {
      // A register command while running must set the error bit and change nothing
      write(DBG_CMD, static_cast<uint32_t>(args[0]) | (SPACE_GPR << 12));
      poll(DBG_BUSY, 0, 100);
      commandOk(true);
    } else if (name == "halt-after") {
      // Request a halt DELAY cycles after the bundle at the symbol commits, and time it under LABEL
      armed_ = true;
      armPc_ = static_cast<uint32_t>(args[0]);
      armDelay_ = args[1];
      triggerAt_ = UINT64_MAX;
      label_ = args[2];
    } else if (name == "halt-compare") {
      // Fail a halt that took more than SLACK cycles longer than the reference halt
      auto reference = latencies_.find(args[0]);
      auto measured = latencies_.find(args[1]);
      if (reference == latencies_.end() || measured == latencies_.end()) {
        hooks_.fail("no halt timed under label " + std::to_string(reference == latencies_.end() ? args[0] : args[1]) +
                    " (" + where_ + ")");
        return;
      }
      uint64_t limit = reference->second.request + args[2];
      std::printf("harness: halt %" PRIu64 " took %" PRIu64 " cycles, halt %" PRIu64 " took %" PRIu64
                  ", at most %" PRIu64 " allowed\n",
                  args[0], reference->second.request, args[1], measured->second.request, limit);
      if (measured->second.request > limit) {
        hooks_.fail("halt " + std::to_string(args[1]) + " came " + std::to_string(measured->second.request) +
                    " cycles after its request, against " + std::to_string(reference->second.request) + " for halt " +
                    std::to_string(args[0]) + " (" + where_ + ")");
      }
    } else if (name == "expect-pc") {
      uint32_t expected = static_cast<uint32_t>(args[0]);
      read(DBG_PC, [this, expected](uint32_t seen) {
        if (seen != expected) {
          hooks_.fail("halted at PC " + hex(seen) + ", expected " + hex(expected) + " (" + where_ + ")");
        }
      });
    }
  }

  struct HaltTiming {
    uint64_t request = 0;
    uint64_t commit = 0;
  };

  Hooks hooks_;
  std::vector<Command> commands_;
  size_t next_ = 0;
  std::deque<Op> ops_;
  bool busy_ = false;
  uint32_t sticky_ = 0;
  std::string where_;
  bool armed_ = false;
  uint32_t armPc_ = 0;
  uint64_t armDelay_ = 0;
  uint64_t triggerAt_ = UINT64_MAX;
  bool timing_ = false;
  uint64_t label_ = 0;
  uint64_t requested_ = 0;
  uint64_t lastCommit_ = 0;
  std::map<uint64_t, HaltTiming> latencies_;
};

}  // namespace cor
