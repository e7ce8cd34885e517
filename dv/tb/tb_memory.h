// AXI4 write memory model

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_random.h"

struct MemInputs {
  bool awvalid = false;
  uint64_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = 0;
  uint32_t awcache = 0;
  uint32_t awprot = 0;
  bool wvalid = false;
  uint8_t wdata[32] = {};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

struct MemOutputs {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
};

struct Burst {
  uint64_t address = 0;
  uint32_t beats = 0;
  uint32_t written = 0;
  uint64_t done_cycle = 0;
  uint64_t respond_cycle = 0;
  uint32_t resp = 0;
  int slot = -1;
};

class Memory {
 public:
  Memory(double accept, uint32_t latency_min, uint32_t latency_max, uint64_t seed);

  // Reset with the block: forget bursts in flight and every unchecked byte
  void reset();

  // Readies and response for the coming edge
  void drive(MemOutputs& out, uint64_t cycle);

  // Take the handshakes of this edge; returns true on any transfer
  bool sample(const MemInputs& in, const MemOutputs& out, uint64_t cycle);

  // Written bytes: value, write count and cycle of the last write
  uint8_t byte(uint64_t address) const;
  uint32_t count(uint64_t address) const;
  uint64_t write_cycle(uint64_t address) const;

  // Forget the write counts of a range, returning how many bytes had been written
  uint64_t release(uint64_t begin, uint64_t end);

  // Bytes still counted anywhere
  uint64_t stray_bytes(uint64_t* first_address) const;

  // Bursts whose first byte falls in a range, removed from the record
  std::vector<Burst> take_bursts(uint64_t begin, uint64_t end);

  // Ring slot of an address, used to aim error responses
  std::function<int(uint64_t)> slot_of;

  // Called when the block takes an error response
  std::function<void()> on_error_taken;

  // Answer with SLVERR (even burst numbers) or DECERR the given burst of a slot, counted since the slot last finished
  void arm_error(int slot, uint32_t burst) {
    error_slot_ = slot;
    error_burst_ = burst;
    error_sent_ = false;
  }
  void slot_finished(int slot);
  bool error_sent() const { return error_sent_; }

  // Keep back the response at the head of the queue, and every one behind it, while this returns true
  std::function<bool(const Burst&)> hold_response;

  uint32_t outstanding() const { return outstanding_; }
  uint32_t max_outstanding() const { return max_outstanding_; }
  const std::vector<std::string>& errors() const { return errors_; }
  uint64_t bursts() const { return burst_total_; }
  uint64_t last_beat_cycle() const { return last_beat_cycle_; }

 private:
  struct Page {
    uint8_t data[4096];
    uint8_t count[4096];
    uint32_t cycle[4096];
  };
  Page* page(uint64_t address, bool create);
  const Page* page(uint64_t address) const;
  void fail(const std::string& text);

  double accept_;
  uint32_t latency_min_;
  uint32_t latency_max_;
  Random random_;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
  std::deque<Burst> waiting_;
  std::deque<Burst> answering_;
  std::vector<Burst> record_;
  uint64_t last_respond_ = 0;
  bool b_presenting_ = false;
  uint32_t outstanding_ = 0;
  uint32_t max_outstanding_ = 0;
  uint32_t slot_bursts_[3] = {0, 0, 0};
  int error_slot_ = -1;
  uint32_t error_burst_ = 0;
  bool error_sent_ = false;
  uint64_t burst_total_ = 0;
  uint64_t last_beat_cycle_ = 0;
  std::vector<std::string> errors_;
};
