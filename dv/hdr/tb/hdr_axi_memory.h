// AXI4 state memory slave

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_random.h"

using BusWord = std::array<uint32_t, 8>;

// Block outputs toward memory, as sampled before the edge
struct AxiMasterPins {
  bool arvalid = false;
  uint64_t araddr = 0;
  uint32_t arlen = 0;
  uint32_t arsize = 0;
  uint32_t arburst = 0;
  uint32_t arcache = 0;
  uint32_t arprot = 0;
  bool rready = false;
  bool awvalid = false;
  uint64_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = 0;
  uint32_t awcache = 0;
  uint32_t awprot = 0;
  bool wvalid = false;
  BusWord wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
};

// Memory outputs for the coming edge
struct AxiSlavePins {
  bool arready = false;
  bool rvalid = false;
  BusWord rdata{};
  uint32_t rresp = 0;
  bool rlast = false;
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
};

// One burst as the memory took it
struct AxiBurst {
  bool write = false;
  uint64_t address = 0;
  uint32_t words = 0;
  uint64_t cycle = 0;       // address transfer
  uint64_t ready = 0;       // first cycle its data (read) or response (write) may be shown
  uint32_t resp = 0;        // response to give, chosen when the address is taken
  int64_t tag = -1;         // the harness's own reference
  uint32_t done = 0;        // beats moved
  std::vector<BusWord> data;
};

// Transfers that the harness follows, all in the cycle in which they happen
struct AxiEvents {
  std::function<uint32_t(AxiBurst& burst)> on_address;  // returns the response to give
  std::function<void(const AxiBurst& burst, uint32_t beat, const BusWord& data, uint32_t strobe)> on_write_beat;
  std::function<void(const AxiBurst& burst, uint32_t beat, uint64_t address, bool error)> on_read_beat;
  std::function<void(const AxiBurst& burst)> on_response;
};

struct AxiMemoryOptions {
  double accept = 1.0;
  uint32_t latency_min = 1;
  uint32_t latency_max = 40;
  std::string stall_channel;
  uint32_t stall_cycles = 0;
  uint64_t seed = 1;
};

class AxiMemory {
 public:
  AxiMemory(const AxiMemoryOptions& options, AxiEvents events);

  // Reset with the block: bursts in flight are forgotten, contents are kept
  void reset();

  // Readies, read data and response for the coming edge
  void drive(AxiSlavePins& out, uint64_t cycle, bool force_ready);

  // Take the handshakes of this edge; returns true on any transfer
  bool sample(const AxiMasterPins& in, const AxiSlavePins& out, uint64_t cycle);

  BusWord read_word(uint64_t address) const;

  uint32_t reads_outstanding() const { return static_cast<uint32_t>(reads_.size()); }
  uint32_t writes_outstanding() const { return static_cast<uint32_t>(writes_.size()); }
  uint32_t max_reads() const { return max_reads_; }
  uint32_t max_writes() const { return max_writes_; }
  uint64_t read_bursts() const { return read_total_; }
  uint64_t write_bursts() const { return write_total_; }
  uint64_t stall_count() const { return stalls_; }
  uint64_t error_count() const { return error_count_; }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  struct Page {
    std::array<BusWord, 128> words{};
    std::array<uint16_t, 128> pending{};  // writes taken but not answered
  };
  Page* page(uint64_t address, bool create);
  const Page* page(uint64_t address) const;
  void write_word(uint64_t address, const BusWord& data, uint32_t strobe);
  void mark_pending(const AxiBurst& burst, int delta);
  void check_address(const char* channel, uint64_t address, uint32_t len, uint32_t size, uint32_t burst,
                     uint32_t cache, uint32_t prot, uint64_t cycle);
  bool stalled(const std::string& channel, uint64_t cycle);
  void fail(uint64_t cycle, const char* format, ...);

  AxiMemoryOptions options_;
  AxiEvents events_;
  Random random_;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;

  std::deque<AxiBurst> reads_;        // from the address transfer to the last beat
  std::deque<AxiBurst> writes_;       // from the address transfer to the response
  size_t data_index_ = 0;             // first write burst still waiting for data
  bool r_showing_ = false;
  bool b_showing_ = false;
  AxiSlavePins shown_;

  // Payloads offered and not yet taken, for the hold checks
  bool ar_offered_ = false;
  bool aw_offered_ = false;
  bool w_offered_ = false;
  AxiMasterPins offered_;

  // One long stall at a time on the chosen channel
  uint64_t stall_until_ = 0;
  uint64_t next_stall_ = 0;
  uint64_t stalls_ = 0;

  uint32_t max_reads_ = 0;
  uint32_t max_writes_ = 0;
  uint64_t read_total_ = 0;
  uint64_t write_total_ = 0;
  uint64_t error_count_ = 0;
  std::vector<std::string> errors_;
};
