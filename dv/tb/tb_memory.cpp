// AXI4 write memory model

#include "tb_memory.h"

#include <cstdio>
#include <cstring>

Memory::Memory(double accept, uint32_t latency_min, uint32_t latency_max, uint64_t seed)
    : accept_(accept), latency_min_(latency_min), latency_max_(latency_max), random_(seed) {}

void Memory::fail(const std::string& text) {
  if (errors_.size() < 20) std::printf("MEMORY ERROR: %s\n", text.c_str());
  errors_.push_back(text);
}

void Memory::reset() {
  pages_.clear();
  waiting_.clear();
  answering_.clear();
  record_.clear();
  outstanding_ = 0;
  last_respond_ = 0;
  b_presenting_ = false;
  for (uint32_t& count : slot_bursts_) count = 0;
}

Memory::Page* Memory::page(uint64_t address, bool create) {
  auto found = pages_.find(address >> 12);
  if (found != pages_.end()) return found->second.get();
  if (!create) return nullptr;
  std::unique_ptr<Page> fresh(new Page);
  std::memset(fresh->data, 0, sizeof(fresh->data));
  std::memset(fresh->count, 0, sizeof(fresh->count));
  std::memset(fresh->cycle, 0, sizeof(fresh->cycle));
  Page* result = fresh.get();
  pages_[address >> 12] = std::move(fresh);
  return result;
}

const Memory::Page* Memory::page(uint64_t address) const {
  auto found = pages_.find(address >> 12);
  return found == pages_.end() ? nullptr : found->second.get();
}

uint8_t Memory::byte(uint64_t address) const {
  const Page* found = page(address);
  return found ? found->data[address & 4095] : 0;
}

uint32_t Memory::count(uint64_t address) const {
  const Page* found = page(address);
  return found ? found->count[address & 4095] : 0;
}

uint64_t Memory::write_cycle(uint64_t address) const {
  const Page* found = page(address);
  return found ? found->cycle[address & 4095] : 0;
}

uint64_t Memory::release(uint64_t begin, uint64_t end) {
  uint64_t written = 0;
  for (uint64_t address = begin; address < end;) {
    uint64_t page_end = (address | 4095) + 1;
    if (page_end > end) page_end = end;
    Page* found = page(address, false);
    if (found) {
      for (uint64_t offset = address; offset < page_end; ++offset) {
        if (found->count[offset & 4095]) ++written;
        found->count[offset & 4095] = 0;
      }
    }
    address = page_end;
  }
  return written;
}

uint64_t Memory::stray_bytes(uint64_t* first_address) const {
  uint64_t total = 0;
  for (const auto& entry : pages_)
    for (uint32_t offset = 0; offset < 4096; ++offset)
      if (entry.second->count[offset]) {
        uint64_t address = (entry.first << 12) | offset;
        if (total == 0 || address < *first_address) *first_address = address;
        ++total;
      }
  return total;
}

std::vector<Burst> Memory::take_bursts(uint64_t begin, uint64_t end) {
  std::vector<Burst> taken;
  std::vector<Burst> kept;
  for (const Burst& burst : record_) {
    if (burst.address >= begin && burst.address < end) taken.push_back(burst);
    else kept.push_back(burst);
  }
  record_.swap(kept);
  return taken;
}

void Memory::slot_finished(int slot) {
  if (slot >= 0 && slot < 3) slot_bursts_[slot] = 0;
}

void Memory::drive(MemOutputs& out, uint64_t cycle) {
  out.awready = random_.chance(accept_);
  out.wready = random_.chance(accept_);

  // Hold a response until it is taken
  if (!b_presenting_ && !answering_.empty() && answering_.front().respond_cycle <= cycle &&
      !(hold_response && hold_response(answering_.front())))
    b_presenting_ = true;
  out.bvalid = b_presenting_;
  out.bresp = b_presenting_ ? answering_.front().resp : 0;
}

bool Memory::sample(const MemInputs& in, const MemOutputs& out, uint64_t cycle) {
  bool progress = false;
  char text[200];

  // Address channel
  if (in.awvalid && out.awready) {
    progress = true;
    Burst burst;
    burst.address = in.awaddr;
    burst.beats = in.awlen + 1;
    if (in.awsize != 5 || in.awburst != 1 || in.awcache != 3 || in.awprot != 0) {
      std::snprintf(text, sizeof(text), "AW at 0x%010llx has size %u, burst %u, cache %u, prot %u",
                    static_cast<unsigned long long>(in.awaddr), in.awsize, in.awburst, in.awcache, in.awprot);
      fail(text);
    }
    if (in.awlen > 15) {
      std::snprintf(text, sizeof(text), "AW at 0x%010llx has %u beats", static_cast<unsigned long long>(in.awaddr),
                    in.awlen + 1);
      fail(text);
    }
    if (in.awaddr % 32 != 0) {
      std::snprintf(text, sizeof(text), "AW at 0x%010llx is not aligned to 32 bytes",
                    static_cast<unsigned long long>(in.awaddr));
      fail(text);
    }
    if ((in.awaddr >> 12) != ((in.awaddr + 32ull * burst.beats - 1) >> 12)) {
      std::snprintf(text, sizeof(text), "burst at 0x%010llx of %u beats crosses a 4 KB boundary",
                    static_cast<unsigned long long>(in.awaddr), burst.beats);
      fail(text);
    }
    if (++outstanding_ > 16) {
      std::snprintf(text, sizeof(text), "%u bursts outstanding", outstanding_);
      fail(text);
    }
    if (outstanding_ > max_outstanding_) max_outstanding_ = outstanding_;

    // Aim the armed error response
    burst.slot = slot_of ? slot_of(in.awaddr) : -1;
    if (burst.slot >= 0) {
      if (burst.slot == error_slot_ && slot_bursts_[burst.slot] == error_burst_ && !error_sent_) {
        burst.resp = (error_burst_ & 1) ? 3 : 2;
        error_sent_ = true;
      }
      ++slot_bursts_[burst.slot];
    }
    ++burst_total_;
    waiting_.push_back(burst);
    record_.push_back(burst);
  }

  // Data channel
  if (in.wvalid && out.wready) {
    progress = true;
    last_beat_cycle_ = cycle;
    if (waiting_.empty()) {
      fail("W beat before its AW transfer");
    } else {
      Burst& burst = waiting_.front();
      uint64_t address = burst.address + 32ull * burst.written;
      bool last = burst.written + 1 == burst.beats;
      if (in.wlast != last) {
        std::snprintf(text, sizeof(text), "wlast %d on beat %u of %u of the burst at 0x%010llx", in.wlast,
                      burst.written + 1, burst.beats, static_cast<unsigned long long>(burst.address));
        fail(text);
      }
      Page* target = page(address, true);
      for (uint32_t lane = 0; lane < 32; ++lane) {
        if (!((in.wstrb >> lane) & 1)) continue;
        uint32_t offset = (address + lane) & 4095;
        target->data[offset] = in.wdata[lane];
        if (target->count[offset] < 255) ++target->count[offset];
        target->cycle[offset] = static_cast<uint32_t>(cycle);
      }
      if (++burst.written == burst.beats) {
        uint64_t latency = random_.range(latency_min_, latency_max_);
        burst.done_cycle = cycle;
        burst.respond_cycle = cycle + latency > last_respond_ ? cycle + latency : last_respond_;
        last_respond_ = burst.respond_cycle;
        answering_.push_back(burst);
        waiting_.pop_front();
      }
    }
  }

  // Response channel
  if (out.bvalid && in.bready) {
    progress = true;
    if (answering_.empty()) {
      fail("response taken with no burst waiting");
    } else {
      if (answering_.front().resp != 0 && on_error_taken) on_error_taken();
      answering_.pop_front();
      --outstanding_;
      b_presenting_ = false;
    }
  }
  return progress;
}
