// Device model on the AXI master
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <string>

#include "Vtb_top.h"
#include "cor_device.h"

namespace tb {

constexpr unsigned AXI_BYTES = 16;
constexpr unsigned ID_REFILL = 0;
constexpr unsigned ID_DEVICE = 1;

// One address-channel request as it crossed the bus
struct AxiRequest {
  unsigned id = 0;
  uint32_t address = 0;
  unsigned len = 0;
  unsigned size = 0;
  unsigned burst = 0;
  unsigned cache = 0;
  unsigned prot = 0;
  bool lock = false;

  bool operator!=(const AxiRequest& other) const {
    return id != other.id || address != other.address || len != other.len || size != other.size ||
           burst != other.burst || cache != other.cache || prot != other.prot || lock != other.lock;
  }
};

// A read as the device served it
struct DeviceRead {
  AxiRequest request;
  uint64_t cycle = 0;
  uint64_t requestCycle = 0;
  unsigned resp = cor::AXI_OKAY;
};

// A write once its response was taken
struct DeviceWrite {
  AxiRequest request;
  uint16_t strobe = 0;
  uint8_t data[AXI_BYTES] = {};
  uint64_t cycle = 0;
  uint64_t requestCycle = 0;
  unsigned resp = cor::AXI_OKAY;
};

class AxiDevice {
 public:
  AxiDevice(uint32_t seed, unsigned readyPercent, unsigned maxDelay, unsigned minDelay = 0)
      : seed_(seed), readyPercent_(readyPercent), maxDelay_(maxDelay), minDelay_(minDelay) {}

  const std::string& error() const { return error_; }
  std::deque<DeviceRead>& reads() { return reads_; }
  std::deque<DeviceWrite>& writes() { return writes_; }
  std::deque<DeviceRead>& cutReads() { return cutReads_; }
  uint32_t fifoPops() const { return fifoPops_; }
  uint64_t transfers() const { return transfers_; }

  // Program bytes placed in the device RAM before the run
  void preload(uint32_t address, uint8_t byte) {
    uint32_t word = ramWord(address);
    unsigned shift = 8 * (address & 3);
    ram_[address & ~3u] = (word & ~(0xffu << shift)) | (static_cast<uint32_t>(byte) << shift);
  }

  // Every refill's data follows its request after exactly this many cycles
  void refillDelay(unsigned cycles) {
    refillFixed_ = true;
    refillDelay_ = cycles;
  }

  // Refills of the line at this address answer SLVERR
  void refillError(uint32_t address) {
    refillError_ = true;
    refillErrorLine_ = address & ~63u;
  }

  uint32_t ramWord(uint32_t address) const {
    auto found = ram_.find(address & ~3u);
    return found == ram_.end() ? cor::deviceRamReset(address) : found->second;
  }

  // Take the handshakes of the coming clock edge
  void sample(const Vtb_top& top, uint64_t cycle) {
    cycle_ = cycle;
    // The outputs seen here are those of the cycle before, so they are checked from the second
    // cycle of the reset on
    if (!top.bus_rst_ni) {
      if (inReset_ && (top.m_axi_awvalid_o || top.m_axi_wvalid_o || top.m_axi_arvalid_o)) {
        fail("a master valid is high while the bus reset is asserted");
      }
      inReset_ = true;
      reset();
      return;
    }
    inReset_ = false;

    // Requests hold their payload until taken
    AxiRequest aw = writeRequest(top);
    AxiRequest ar = readRequest(top);
    Beat w = writeBeat(top);
    checkHeld("AW", awHeld_, top.m_axi_awvalid_o, aw);
    checkHeld("AR", arHeld_, top.m_axi_arvalid_o, ar);
    if (wHeld_.valid && (!top.m_axi_wvalid_o || w != wHeld_.beat)) fail("W changed before its handshake");

    // Address and data handshakes
    if (!awHeld_.valid) awSince_ = cycle;
    if (!arHeld_.valid) arSince_ = cycle;
    if (top.m_axi_awvalid_o && top.m_axi_awready_i) acceptWrite(aw);
    if (top.m_axi_wvalid_o && top.m_axi_wready_i) acceptBeat(w);
    if (top.m_axi_arvalid_o && top.m_axi_arready_i) acceptRead(ar);
    awWait_.advance(top.m_axi_awvalid_o, top.m_axi_awready_i);
    wWait_.advance(top.m_axi_wvalid_o, top.m_axi_wready_i);
    arWait_[ar.id & 1].advance(top.m_axi_arvalid_o, top.m_axi_arready_i);
    awHeld_.valid = top.m_axi_awvalid_o && !top.m_axi_awready_i;
    awHeld_.request = aw;
    arHeld_.valid = top.m_axi_arvalid_o && !top.m_axi_arready_i;
    arHeld_.request = ar;
    wHeld_.valid = top.m_axi_wvalid_o && !top.m_axi_wready_i;
    wHeld_.beat = w;
    completeWrites();

    // Response handshakes
    if (bActive_ && top.m_axi_bready_o) {
      writes_.push_back(responses_.front());
      writes_.back().cycle = cycle;
      responses_.pop_front();
      bActive_ = false;
    }
    if (rActive_ && top.m_axi_rready_o) {
      Pending& read = pendingReads_.front();
      if (++read.beat > read.served.request.len) {
        pendingReads_.pop_front();
      }
      rActive_ = false;
    }
  }

  // Drive the device outputs for the next cycle
  void drive(Vtb_top& top) {
    top.m_axi_awready_i = ready(awWait_, STREAM_AW, top.m_axi_awvalid_o);
    top.m_axi_wready_i = ready(wWait_, STREAM_W, top.m_axi_wvalid_o);
    unsigned readId = top.m_axi_arid_o & 1;
    top.m_axi_arready_i = ready(arWait_[readId], STREAM_AR + readId, top.m_axi_arvalid_o);

    // Write response once its delay has passed
    if (!bActive_ && !responses_.empty() && cycle_ >= responses_.front().cycle) bActive_ = true;
    top.m_axi_bvalid_i = bActive_;
    top.m_axi_bid_i = bActive_ ? responses_.front().request.id : 0;
    top.m_axi_bresp_i = bActive_ ? responses_.front().resp : 0;

    // Read beats once the delay has passed
    if (!rActive_ && !pendingReads_.empty() && cycle_ >= pendingReads_.front().due) rActive_ = true;
    top.m_axi_rvalid_i = rActive_;
    for (unsigned word = 0; word < AXI_BYTES / 4; ++word) top.m_axi_rdata_i[word] = 0;
    top.m_axi_rid_i = 0;
    top.m_axi_rresp_i = 0;
    top.m_axi_rlast_i = 0;
    if (rActive_) {
      const Pending& read = pendingReads_.front();
      for (unsigned word = 0; word < AXI_BYTES / 4; ++word) top.m_axi_rdata_i[word] = read.data[read.beat][word];
      top.m_axi_rid_i = read.served.request.id;
      top.m_axi_rresp_i = read.served.resp;
      top.m_axi_rlast_i = read.beat == read.served.request.len;
    }
  }

 private:
  struct Beat {
    uint32_t data[AXI_BYTES / 4] = {};
    uint16_t strobe = 0;
    bool last = false;

    bool operator!=(const Beat& other) const {
      for (unsigned word = 0; word < AXI_BYTES / 4; ++word) {
        if (data[word] != other.data[word]) return true;
      }
      return strobe != other.strobe || last != other.last;
    }
  };

  struct HeldRequest {
    bool valid = false;
    AxiRequest request;
  };

  struct HeldBeat {
    bool valid = false;
    Beat beat;
  };

  // Ready wait of the request now on one channel, counted per handshake
  struct ChannelWait {
    uint64_t index = 0;
    uint64_t waited = 0;

    void advance(bool valid, bool ready) {
      if (valid && ready) {
        ++index;
        waited = 0;
      } else if (valid) {
        ++waited;
      }
    }
  };

  // Random streams, one per channel and ID
  enum Stream : unsigned { STREAM_AW, STREAM_W, STREAM_AR, STREAM_AR_DEVICE, STREAM_B, STREAM_R, STREAM_R_DEVICE };

  struct Pending {
    DeviceRead served;
    uint32_t data[256][AXI_BYTES / 4] = {};
    unsigned beat = 0;
    uint64_t due = 0;
  };

  void fail(const std::string& message) {
    if (error_.empty()) error_ = message;
  }

  // Draw a number from the seed, a stream, a transaction index and a step within it. Delays
  // come from the transaction's own index rather than a per-cycle stream, so that every
  // checking mode meets the same bus however its requests are timed.
  uint64_t draw(unsigned stream, uint64_t index, uint64_t step) const {
    uint64_t value = (static_cast<uint64_t>(seed_) << 32) ^ (static_cast<uint64_t>(stream) << 56) ^
                     (index << 8) ^ step;
    value += 0x9e3779b97f4a7c15ull;
    value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
    value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
    return value ^ (value >> 31);
  }

  // Keep ready low for as many cycles of valid as the transaction's draws miss the ready share
  bool ready(const ChannelWait& channel, unsigned stream, bool valid) const {
    if (!valid) return false;
    uint64_t wait = 0;
    while (wait < MAX_READY_WAIT && draw(stream, channel.index, wait) % 100 >= readyPercent_) ++wait;
    return channel.waited >= wait;
  }

  uint64_t delay(unsigned stream, uint64_t index) const {
    if (maxDelay_ <= minDelay_) return minDelay_;
    return minDelay_ + draw(stream, index, 0) % (maxDelay_ - minDelay_ + 1);
  }

  // Drop every device read and write still open at a bus reset, which the core completes with errors
  void reset() {
    for (const Pending& pending : pendingReads_) {
      if (pending.served.request.id != ID_DEVICE) continue;
      for (auto read = reads_.begin(); read != reads_.end(); ++read) {
        if (read->request.id == ID_DEVICE && read->cycle == pending.served.cycle) {
          reads_.erase(read);
          break;
        }
      }
      cutReads_.push_back(pending.served);
    }
    awWait_.waited = 0;
    wWait_.waited = 0;
    for (ChannelWait& channel : arWait_) channel.waited = 0;
    awHeld_ = HeldRequest();
    arHeld_ = HeldRequest();
    wHeld_ = HeldBeat();
    writeRequests_.clear();
    writeSince_.clear();
    writeBeats_.clear();
    responses_.clear();
    pendingReads_.clear();
    bActive_ = false;
    rActive_ = false;
  }

  static AxiRequest writeRequest(const Vtb_top& top) {
    AxiRequest request;
    request.id = top.m_axi_awid_o;
    request.address = top.m_axi_awaddr_o;
    request.len = top.m_axi_awlen_o;
    request.size = top.m_axi_awsize_o;
    request.burst = top.m_axi_awburst_o;
    request.cache = top.m_axi_awcache_o;
    request.prot = top.m_axi_awprot_o;
    request.lock = top.m_axi_awlock_o;
    return request;
  }

  static AxiRequest readRequest(const Vtb_top& top) {
    AxiRequest request;
    request.id = top.m_axi_arid_o;
    request.address = top.m_axi_araddr_o;
    request.len = top.m_axi_arlen_o;
    request.size = top.m_axi_arsize_o;
    request.burst = top.m_axi_arburst_o;
    request.cache = top.m_axi_arcache_o;
    request.prot = top.m_axi_arprot_o;
    request.lock = top.m_axi_arlock_o;
    return request;
  }

  static Beat writeBeat(const Vtb_top& top) {
    Beat beat;
    for (unsigned word = 0; word < AXI_BYTES / 4; ++word) beat.data[word] = top.m_axi_wdata_o[word];
    beat.strobe = top.m_axi_wstrb_o;
    beat.last = top.m_axi_wlast_o;
    return beat;
  }

  void checkHeld(const char* channel, const HeldRequest& held, bool valid, const AxiRequest& request) {
    if (held.valid && (!valid || request != held.request)) {
      fail(std::string(channel) + " changed before its handshake");
    }
  }

  // Request fields that the interface guide fixes for each ID
  void checkRequest(const char* channel, const AxiRequest& request, bool write) {
    std::string at = std::string(channel) + " " + hex(request.address) + ": ";
    if (request.lock) fail(at + "lock set");
    if (request.id == ID_DEVICE) {
      unsigned bytes = 1u << request.size;
      if (request.len != 0 || request.size > 2) fail(at + "device access is not one beat of at most a word");
      if (request.address & (bytes - 1)) fail(at + "device access not aligned to its size");
      if (request.cache != 0) fail(at + "device access with a cache type other than 0");
      if (request.prot & 4) fail(at + "device access marked as an instruction fetch");
    } else if (request.id == ID_REFILL && !write) {
      if (request.len != 3 || request.size != 4 || request.burst != 1) fail(at + "refill is not 4 beats of 16 bytes");
      if (request.address & 63) fail(at + "refill not aligned to its line");
      if (request.cache != 2 || !(request.prot & 4)) fail(at + "refill cache or protection type wrong");
    } else {
      fail(at + "unexpected ID " + std::to_string(request.id));
    }
  }

  void acceptWrite(const AxiRequest& request) {
    ++transfers_;
    checkRequest("AW", request, true);
    if (writeRequests_.size() + responses_.size() >= 1) fail("a second device store was issued before the first returned");
    writeRequests_.push_back(request);
    writeSince_.push_back(awSince_);
  }

  void acceptBeat(const Beat& beat) {
    ++transfers_;
    writeBeats_.push_back(beat);
  }

  // Pair the data beats with their address and write them
  void completeWrites() {
    while (!writeRequests_.empty() && writeBeats_.size() > writeRequests_.front().len) {
      AxiRequest request = writeRequests_.front();
      writeRequests_.pop_front();
      DeviceWrite write;
      write.request = request;
      write.requestCycle = writeSince_.front();
      writeSince_.pop_front();
      for (unsigned beat = 0; beat <= request.len; ++beat) {
        Beat data = writeBeats_.front();
        writeBeats_.pop_front();
        if (data.last != (beat == request.len)) fail("W last does not mark the final beat");
        uint32_t lane = request.address % AXI_BYTES;
        uint16_t expected = static_cast<uint16_t>(((1u << (1u << request.size)) - 1) << lane);
        if (data.strobe != expected) {
          fail("AW " + hex(request.address) + ": strobe " + hex(data.strobe) + ", expected " + hex(expected));
        }
        write.strobe = data.strobe;
        for (unsigned byte = 0; byte < AXI_BYTES; ++byte) {
          write.data[byte] = static_cast<uint8_t>(data.data[byte / 4] >> (8 * (byte % 4)));
        }
        storeBytes(request.address & ~(AXI_BYTES - 1), write);
      }
      write.resp = cor::deviceResponse(request.address);
      write.cycle = cycle_ + 1 + delay(STREAM_B, writeIndex_++);
      responses_.push_back(write);
    }
  }

  void storeBytes(uint32_t base, const DeviceWrite& write) {
    for (unsigned byte = 0; byte < AXI_BYTES; ++byte) {
      uint32_t address = base + byte;
      if (!((write.strobe >> byte) & 1u) || cor::deviceRegion(address) != cor::DEVICE_RAM) continue;
      uint32_t word = ramWord(address);
      unsigned shift = 8 * (address & 3);
      ram_[address & ~3u] = (word & ~(0xffu << shift)) | (static_cast<uint32_t>(write.data[byte]) << shift);
    }
  }

  // Serve a read at its handshake, so the FIFO pops in bus order
  void acceptRead(const AxiRequest& request) {
    ++transfers_;
    checkRequest("AR", request, false);
    unsigned sameId = 0;
    for (const Pending& pending : pendingReads_) sameId += pending.served.request.id == request.id;
    if (sameId) fail("AR " + hex(request.address) + ": a second read of ID " + std::to_string(request.id) + " is outstanding");
    Pending read;
    read.served.request = request;
    read.served.cycle = cycle_;
    read.served.requestCycle = arSince_;
    read.served.resp = cor::deviceResponse(request.address);
    if (request.id == ID_REFILL && refillError_ && (request.address & ~63u) == refillErrorLine_) {
      read.served.resp = cor::AXI_SLVERR;
    }
    for (unsigned beat = 0; beat <= request.len && beat < 256; ++beat) {
      uint32_t base = (request.address & ~(AXI_BYTES - 1)) + beat * AXI_BYTES;
      for (unsigned word = 0; word < AXI_BYTES / 4; ++word) {
        uint32_t address = base + 4 * word;
        cor::DeviceRegion region = cor::deviceRegion(address);
        if (region == cor::DEVICE_RAM) read.data[beat][word] = ramWord(address);
        if (region == cor::DEVICE_COUNT) read.data[beat][word] = fifoPops_;
      }
      if (cor::deviceRegion(request.address) == cor::DEVICE_FIFO) {
        read.data[beat][(request.address / 4) % (AXI_BYTES / 4)] = cor::deviceFifoWord(fifoPops_++);
      }
    }
    read.due = cycle_ + 1 + delay(STREAM_R + (request.id & 1), readIndex_[request.id & 1]++);
    if (request.id == ID_REFILL && refillFixed_) read.due = cycle_ + 1 + refillDelay_;
    reads_.push_back(read.served);
    pendingReads_.push_back(read);
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%08x", value);
    return text;
  }

  static constexpr uint64_t MAX_READY_WAIT = 32;

  uint32_t seed_;
  unsigned readyPercent_;
  unsigned maxDelay_;
  unsigned minDelay_;
  uint64_t cycle_ = 0;
  uint64_t transfers_ = 0;
  std::string error_;
  ChannelWait awWait_;
  ChannelWait wWait_;
  ChannelWait arWait_[2];
  uint64_t writeIndex_ = 0;
  uint64_t readIndex_[2] = {};
  HeldRequest awHeld_;
  HeldRequest arHeld_;
  HeldBeat wHeld_;
  std::deque<AxiRequest> writeRequests_;
  std::deque<uint64_t> writeSince_;
  uint64_t awSince_ = 0;
  uint64_t arSince_ = 0;
  std::deque<DeviceRead> cutReads_;
  std::deque<Beat> writeBeats_;
  std::deque<DeviceWrite> responses_;
  std::deque<Pending> pendingReads_;
  bool bActive_ = false;
  bool rActive_ = false;
  std::deque<DeviceRead> reads_;
  std::deque<DeviceWrite> writes_;
  std::map<uint32_t, uint32_t> ram_;
  uint32_t fifoPops_ = 0;
  bool refillFixed_ = false;
  unsigned refillDelay_ = 0;
  bool refillError_ = false;
  uint32_t refillErrorLine_ = 0;
  bool inReset_ = false;
};

}  // namespace tb
