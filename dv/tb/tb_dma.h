// DMA master on the AXI slave
#pragma once

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "cor_device.h"

namespace tb {

// Mailbox that a program polls, at fixed DTCM addresses
constexpr uint32_t MAILBOX_FLAG = 0x00102000u;
constexpr uint32_t MAILBOX_DATA = 0x00102010u;
constexpr unsigned MAILBOX_WORDS = 16;
constexpr uint32_t DMA_UNMAPPED = 0x00300000u;

// Words that a program loads while DMA writes them
constexpr uint32_t SHARED_DATA = 0x00102400u;
constexpr uint32_t SHARED_BYTES = 256;

// Words whose upper halfwords DMA writes while the program stores to their lower halfwords
constexpr uint32_t RACE_BYTES = 256;
constexpr uint16_t RACE_LANES = 0xcccc;

inline uint32_t mailboxWord(unsigned index) { return 0x5eed0000u + index * 0x01010101u; }

struct DmaArea {
  uint32_t base;
  uint32_t bytes;
};

class DmaMaster {
 public:
  static constexpr unsigned BYTES = 16;
  static constexpr unsigned BURST_FIXED = 0;
  static constexpr unsigned BURST_INCR = 1;
  static constexpr unsigned BURST_WRAP = 2;

  DmaMaster(uint32_t seed, std::vector<DmaArea> areas, unsigned transfers, bool mailbox, uint64_t mailboxDelay)
      : random_(seed * 40503u + 5u),
        areas_(std::move(areas)),
        transfers_(transfers),
        mailbox_(mailbox),
        mailboxDelay_(mailboxDelay) {}

  // Traffic starts with fetch, the mailbox after its delay
  void start() {
    started_ = true;
    mailboxCycle_ = cycle_ + mailboxDelay_;
  }

  // Byte of a DMA area as it stands before the run
  void preload(uint32_t address, uint8_t byte) { shadow_[address] = byte; }

  // Called at each write response and each shared beat, ahead of the bytes it writes
  std::function<void()> onWriteBegin;
  std::function<void(uint32_t, uint8_t)> onWrite;

  // Called for every byte that a write cut by a reset may or may not have written
  std::function<void(uint32_t, uint8_t)> onUncertain;

  // Write one word and read it back as soon as the write channel is free
  void probe() { probeWrite_ = true; }

  // Words that the program loads while DMA writes them. Every other write burst goes there,
  // and each beat is given to the model at its W handshake, before the bank can take it.
  void share(const DmaArea& area) {
    shared_ = area;
    sharing_ = true;
  }
  std::function<void(uint32_t, uint8_t)> onSharedBeat;

  // Words of the program whose byte lanes DMA shares with core stores. Every other write burst
  // goes there, strobed on the given lanes only, and is given to the model at its response.
  void race(const DmaArea& area, uint16_t lanes) {
    race_ = area;
    raceLanes_ = lanes;
    racing_ = true;
  }

  const std::string& error() const { return error_; }
  unsigned completed() const { return completed_; }
  bool mailboxDone() const { return !mailbox_ || mailboxStep_ >= 2; }
  bool done() const {
    return completed_ >= transfers_ && !write_.open && !read_.open && mailboxDone() && !probeWrite_ && !probeRead_;
  }

  // Whether the coming clock edge takes a write beat into a TCM that covers part of a word, so
  // that the bank must read, merge and write it
  bool narrowBeat(const Vtb_top& top) const {
    if (!write_.open || write_.beat > write_.len || write_.expectResp != cor::AXI_OKAY) return false;
    if (!top.s_axi_wvalid_i || !top.s_axi_wready_o) return false;
    uint16_t strobes = write_.strobes[write_.beat];
    for (unsigned word = 0; word < BYTES / 4; ++word) {
      unsigned nibble = (strobes >> (4 * word)) & 0xfu;
      if (nibble != 0 && nibble != 0xfu) return true;
    }
    return false;
  }

  // Take the handshakes of the coming clock edge
  void sample(const Vtb_top& top, uint64_t cycle) {
    cycle_ = cycle;

    // The master shares the bus reset, so it drops its open transfers. The outputs seen here
    // are those of the cycle before, so they are checked from the second cycle of the reset on.
    if (!top.bus_rst_ni) {
      if (inReset_ && (top.s_axi_bvalid_o || top.s_axi_rvalid_o)) {
        fail("a slave valid is high while the bus reset is asserted");
      }
      inReset_ = true;
      abandon();
      return;
    }
    inReset_ = false;

    // Transfers that meet the core reset may end with SLVERR
    if (!top.rst_ni) {
      coreResetCycle_ = cycle;
      write_.nearReset |= write_.open;
      read_.nearReset |= read_.open;
    }

    // Write address and data
    if (write_.open) {
      if (!write_.addressDone && top.s_axi_awvalid_i && top.s_axi_awready_o) write_.addressDone = true;
      if (write_.beat <= write_.len && top.s_axi_wvalid_i && top.s_axi_wready_o) {
        if (write_.shared) sharedBeat(write_, write_.beat);
        ++write_.beat;
      }
      if (write_.addressDone && write_.beat > write_.len && top.s_axi_bvalid_o && top.s_axi_bready_i) {
        finishWrite(top.s_axi_bid_o, top.s_axi_bresp_o);
      }
    } else if (top.s_axi_bvalid_o) {
      fail("write response with no write open");
    }

    // Read address and data
    if (read_.open) {
      if (!read_.addressDone && top.s_axi_arvalid_i && top.s_axi_arready_o) read_.addressDone = true;
      if (read_.addressDone && top.s_axi_rvalid_o && top.s_axi_rready_i) readBeat(top);
    } else if (top.s_axi_rvalid_o) {
      fail("read data with no read open");
    }
  }

  // Drive the DMA inputs of the slave for the next cycle
  void drive(Vtb_top& top) {
    bool quiet = !top.bus_rst_ni || !top.rst_ni;
    if (started_ && !quiet && !write_.open) startWrite();
    if (started_ && !quiet && !read_.open) startRead();

    top.s_axi_awvalid_i = write_.open && !write_.addressDone;
    top.s_axi_awid_i = write_.id;
    top.s_axi_awaddr_i = write_.address;
    top.s_axi_awlen_i = write_.len;
    top.s_axi_awsize_i = write_.size;
    top.s_axi_awburst_i = write_.burst;
    bool beat = write_.open && write_.beat <= write_.len;
    top.s_axi_wvalid_i = beat;
    top.s_axi_wlast_i = beat && write_.beat == write_.len;
    top.s_axi_wstrb_i = beat ? write_.strobes[write_.beat] : 0;
    for (unsigned word = 0; word < BYTES / 4; ++word) {
      top.s_axi_wdata_i[word] = beat ? write_.data[write_.beat][word] : 0;
    }
    top.s_axi_bready_i = random_() % 4 != 0;

    top.s_axi_arvalid_i = read_.open && !read_.addressDone;
    top.s_axi_arid_i = read_.id;
    top.s_axi_araddr_i = read_.address;
    top.s_axi_arlen_i = read_.len;
    top.s_axi_arsize_i = read_.size;
    top.s_axi_arburst_i = read_.burst;
    top.s_axi_rready_i = random_() % 4 != 0;
  }

 private:
  struct Transfer {
    bool open = false;
    bool addressDone = false;
    unsigned id = 0;
    uint32_t address = 0;
    unsigned len = 0;
    unsigned size = 0;
    unsigned burst = 0;
    unsigned beat = 0;
    unsigned expectResp = cor::AXI_OKAY;
    bool mailbox = false;
    bool probe = false;
    bool shared = false;
    bool nearReset = false;
    uint64_t startCycle = 0;
    std::vector<uint16_t> strobes;
    std::vector<std::vector<uint32_t>> data;
  };

  void fail(const std::string& message) {
    if (error_.empty()) error_ = message;
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%08x", value);
    return text;
  }

  // Byte address of beat n under the AXI burst rules
  static uint32_t beatAddress(const Transfer& transfer, unsigned beat) {
    uint32_t bytes = 1u << transfer.size;
    if (transfer.burst == BURST_FIXED) return transfer.address;
    uint32_t address = transfer.address + beat * bytes;
    if (transfer.burst == BURST_WRAP) {
      uint32_t span = bytes * (transfer.len + 1);
      uint32_t low = transfer.address & ~(span - 1);
      address = low + ((transfer.address - low + beat * bytes) % span);
    }
    return address;
  }

  // Random burst that stays inside one area and one 4 KiB page
  bool pick(Transfer& transfer) {
    if (areas_.empty()) return false;
    const DmaArea& area = areas_[random_() % areas_.size()];
    unsigned kind = random_() % 10;
    transfer.burst = kind < 6 ? BURST_INCR : kind < 8 ? BURST_WRAP : BURST_FIXED;
    transfer.size = random_() % 5;
    if (transfer.burst == BURST_WRAP) {
      static const unsigned lengths[] = {1, 3, 7, 15};
      transfer.len = lengths[random_() % 4];
    } else {
      transfer.len = random_() % (transfer.burst == BURST_INCR ? 8 : 4);
    }
    uint32_t span = (transfer.len + 1) << transfer.size;
    uint32_t page = area.base + (random_() % (area.bytes / 4096)) * 4096;
    uint32_t offset = transfer.burst == BURST_INCR ? random_() % (4096 - span + 1) : random_() % 4096;
    transfer.address = (page + offset) & ~((1u << transfer.size) - 1);
    transfer.id = random_() % 16;
    transfer.beat = 0;
    transfer.addressDone = false;
    transfer.expectResp = cor::AXI_OKAY;
    transfer.mailbox = false;
    transfer.probe = false;
    transfer.shared = false;

    // Now and then a transfer outside both TCMs
    if (random_() % 16 == 0) {
      transfer.address = DMA_UNMAPPED + (transfer.address & 0xfff);
      transfer.expectResp = cor::AXI_DECERR;
    }
    return true;
  }

  void fillData(Transfer& transfer, bool randomStrobes) {
    transfer.strobes.assign(transfer.len + 1, 0);
    transfer.data.assign(transfer.len + 1, std::vector<uint32_t>(BYTES / 4, 0));
    for (unsigned beat = 0; beat <= transfer.len; ++beat) {
      uint32_t lane = beatAddress(transfer, beat) % BYTES;
      uint16_t lanes = static_cast<uint16_t>(((1u << (1u << transfer.size)) - 1) << lane);
      transfer.strobes[beat] = randomStrobes && random_() % 3 == 0 ? lanes & random_() : lanes;
      for (unsigned word = 0; word < BYTES / 4; ++word) transfer.data[beat][word] = random_();
    }
  }

  // A transfer that starts within a few cycles of the core reset pin may still meet the reset
  void open(Transfer& transfer) {
    transfer.open = true;
    transfer.startCycle = cycle_;
    transfer.nearReset = coreResetCycle_ && cycle_ <= coreResetCycle_ + RESET_MARGIN;
  }

  // Write of one full word at the start of the first area
  void startProbe() {
    write_ = Transfer();
    write_.probe = true;
    write_.burst = BURST_INCR;
    write_.size = 2;
    write_.id = 14;
    write_.address = areas_[0].base + 4 * (probes_++ % 16);
    fillData(write_, false);
    open(write_);
  }

  void startWrite() {
    if (probeWrite_ && !areas_.empty()) {
      probeWrite_ = false;
      startProbe();
      return;
    }
    if (mailbox_ && mailboxStep_ < 2 && cycle_ >= mailboxCycle_) {
      startMailbox();
      return;
    }
    if (completed_ + (read_.open ? 1 : 0) >= transfers_ || !pick(write_)) return;
    fillData(write_, true);
    if (sharing_ && random_() % 2 == 0) pickShared(write_);
    else if (racing_ && random_() % 2 == 0) pickRace(write_);
    open(write_);
  }

  // Full-word INCR burst inside the shared words
  void pickShared(Transfer& transfer) {
    transfer.shared = true;
    transfer.burst = BURST_INCR;
    transfer.size = 2 + random_() % 3;
    transfer.len = random_() % 4;
    uint32_t span = (transfer.len + 1) << transfer.size;
    uint32_t slots = shared_.bytes >= span ? (shared_.bytes - span) / (1u << transfer.size) + 1 : 1;
    transfer.address = shared_.base + (random_() % slots) * (1u << transfer.size);
    transfer.expectResp = cor::AXI_OKAY;
    fillData(transfer, false);
  }

  // Full-width INCR burst inside the race words, strobed on the race lanes
  void pickRace(Transfer& transfer) {
    unsigned beats = race_.bytes / BYTES;
    transfer.burst = BURST_INCR;
    transfer.size = 4;
    transfer.len = std::min<unsigned>(random_() % 4, beats - 1);
    transfer.address = race_.base + (random_() % (beats - transfer.len)) * BYTES;
    transfer.id = random_() % 16;
    transfer.expectResp = cor::AXI_OKAY;
    fillData(transfer, false);
    for (uint16_t& strobes : transfer.strobes) {
      strobes = static_cast<uint16_t>(raceLanes_ & random_());
      if (strobes == 0) strobes = raceLanes_;
    }
  }

  void sharedBeat(const Transfer& transfer, unsigned beat) {
    uint32_t base = beatAddress(transfer, beat) & ~(BYTES - 1);

    // Take the old value of each word afresh at every beat. An earlier burst to the same word
    // may be all that the bank holds while this beat waits for its bank, so a load may return it.
    if (onWriteBegin) onWriteBegin();
    for (unsigned byte = 0; byte < BYTES; ++byte) {
      if (!((transfer.strobes[beat] >> byte) & 1u)) continue;
      uint8_t value = static_cast<uint8_t>(transfer.data[beat][byte / 4] >> (8 * (byte % 4)));
      shadow_[base + byte] = value;
      if (onSharedBeat) onSharedBeat(base + byte, value);
    }
  }

  // Payload first, then the flag once the payload's response is back
  void startMailbox() {
    write_ = Transfer();
    write_.mailbox = true;
    write_.burst = BURST_INCR;
    write_.size = 4;
    write_.id = 15;
    if (mailboxStep_ == 0) {
      write_.address = MAILBOX_DATA;
      write_.len = MAILBOX_WORDS / 4 - 1;
    } else {
      write_.address = MAILBOX_FLAG;
      write_.len = 0;
      write_.size = 2;
    }
    fillData(write_, false);
    for (unsigned beat = 0; beat <= write_.len; ++beat) {
      for (unsigned word = 0; word < BYTES / 4; ++word) {
        write_.data[beat][word] = mailboxStep_ == 0 ? mailboxWord(beat * 4 + word) : 1;
      }
    }
    open(write_);
  }

  void finishWrite(unsigned id, unsigned resp) {
    std::string at = "DMA write " + hex(write_.address);
    if (id != write_.id) fail(at + ": response ID " + std::to_string(id) + ", expected " + std::to_string(write_.id));
    bool cut = write_.nearReset && resp == cor::AXI_SLVERR;
    if (resp != write_.expectResp && !cut) {
      fail(at + ": response " + std::to_string(resp) + ", expected " + std::to_string(write_.expectResp));
    }
    if (write_.probe) {
      std::printf("harness: DMA probe write %s answered %u, %" PRIu64 " cycles after it started\n",
                  hex(write_.address).c_str(), resp, cycle_ - write_.startCycle);
      probeRead_ = true;
      probeAddress_ = write_.address;
    }

    // A burst cut by the core reset keeps the beats written before it, and a single beat has no effect
    if (cut && write_.len != 0 && write_.expectResp == cor::AXI_OKAY) markUncertain(write_);
    if (resp == cor::AXI_OKAY && !write_.shared) {
      if (onWriteBegin) onWriteBegin();
      for (unsigned beat = 0; beat <= write_.len; ++beat) {
        uint32_t base = beatAddress(write_, beat) & ~(BYTES - 1);
        for (unsigned byte = 0; byte < BYTES; ++byte) {
          if (!((write_.strobes[beat] >> byte) & 1u)) continue;
          uint8_t value = static_cast<uint8_t>(write_.data[beat][byte / 4] >> (8 * (byte % 4)));
          shadow_[base + byte] = value;
          if (onWrite) onWrite(base + byte, value);
        }
      }
    }
    if (write_.mailbox) ++mailboxStep_;
    else if (!write_.probe) ++completed_;
    write_.open = false;
  }

  void startRead() {
    if (probeRead_) {
      probeRead_ = false;
      read_ = Transfer();
      read_.probe = true;
      read_.burst = BURST_INCR;
      read_.size = 2;
      read_.id = 14;
      read_.address = probeAddress_;
      open(read_);
      return;
    }
    if (completed_ + (write_.open && !write_.mailbox ? 1 : 0) >= transfers_ || !pick(read_)) return;
    open(read_);
  }

  // Every strobed byte of a write that a reset cut may hold its old or its new value
  void markUncertain(const Transfer& transfer) {
    for (unsigned beat = 0; beat <= transfer.len; ++beat) {
      uint32_t base = beatAddress(transfer, beat) & ~(BYTES - 1);
      for (unsigned byte = 0; byte < BYTES; ++byte) {
        if (!((transfer.strobes[beat] >> byte) & 1u)) continue;
        shadow_.erase(base + byte);
        if (onUncertain) onUncertain(base + byte, static_cast<uint8_t>(transfer.data[beat][byte / 4] >> (8 * (byte % 4))));
      }
    }
  }

  // Bus reset: beats already handed to a TCM still land, and their responses are dropped
  void abandon() {
    if (write_.open) {
      if (write_.expectResp == cor::AXI_OKAY) markUncertain(write_);
      if (!write_.mailbox && !write_.probe) ++completed_;
      write_.open = false;
    }
    if (read_.open) {
      if (!read_.probe) ++completed_;
      read_.open = false;
    }
  }

  // Compare the beat with the bytes known, skipping those an open write may change
  void readBeat(const Vtb_top& top) {
    std::string at = "DMA read " + hex(read_.address) + " beat " + std::to_string(read_.beat);
    if (top.s_axi_rid_o != read_.id) fail(at + ": ID " + std::to_string(top.s_axi_rid_o));
    bool cut = read_.nearReset && top.s_axi_rresp_o == cor::AXI_SLVERR;
    if (top.s_axi_rresp_o != read_.expectResp && !cut) {
      fail(at + ": response " + std::to_string(top.s_axi_rresp_o) + ", expected " + std::to_string(read_.expectResp));
    }
    if (read_.probe) {
      std::printf("harness: DMA probe read %s answered %u\n", hex(read_.address).c_str(),
                  static_cast<unsigned>(top.s_axi_rresp_o));
    }
    if (static_cast<bool>(top.s_axi_rlast_o) != (read_.beat == read_.len)) fail(at + ": last flag wrong");
    uint32_t address = beatAddress(read_, read_.beat);
    uint32_t base = address & ~(BYTES - 1);
    unsigned lane = address % BYTES;
    bool compare = read_.expectResp == cor::AXI_OKAY && !cut;
    for (unsigned byte = lane; byte < lane + (1u << read_.size) && compare; ++byte) {
      auto known = shadow_.find(base + byte);
      if (known == shadow_.end() || writeMayTouch(base + byte)) continue;
      uint8_t seen = static_cast<uint8_t>(top.s_axi_rdata_o[byte / 4] >> (8 * (byte % 4)));
      if (seen != known->second) {
        fail(at + ": byte " + hex(base + byte) + " expected " + hex(known->second) + ", seen " + hex(seen));
        break;
      }
    }
    if (++read_.beat > read_.len) {
      read_.open = false;
      if (!read_.probe) ++completed_;
    }
  }

  bool writeMayTouch(uint32_t address) const {
    if (!write_.open) return false;
    for (unsigned beat = 0; beat <= write_.len; ++beat) {
      if ((beatAddress(write_, beat) & ~(BYTES - 1)) == (address & ~(BYTES - 1))) return true;
    }
    return false;
  }

  static constexpr uint64_t RESET_MARGIN = 8;

  std::mt19937 random_;
  std::vector<DmaArea> areas_;
  unsigned transfers_;
  bool mailbox_;
  uint64_t mailboxDelay_;
  uint64_t mailboxCycle_ = 0;
  bool started_ = false;
  unsigned mailboxStep_ = 0;
  uint64_t cycle_ = 0;
  unsigned completed_ = 0;
  std::string error_;
  Transfer write_;
  Transfer read_;
  std::map<uint32_t, uint8_t> shadow_;
  uint64_t coreResetCycle_ = 0;
  bool probeWrite_ = false;
  bool probeRead_ = false;
  uint32_t probeAddress_ = 0;
  unsigned probes_ = 0;
  DmaArea shared_{0, 0};
  bool sharing_ = false;
  DmaArea race_{0, 0};
  uint16_t raceLanes_ = 0;
  bool racing_ = false;
  bool inReset_ = false;
};

}  // namespace tb
