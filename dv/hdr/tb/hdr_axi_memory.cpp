// AXI4 state memory slave

#include "hdr_axi_memory.h"

#include <cstdarg>
#include <cstdio>
#include <utility>

namespace {

const uint32_t kMaxOutstanding = 16;
const uint32_t kMaxBurst = 16;

}  // namespace

AxiMemory::AxiMemory(const AxiMemoryOptions& options, AxiEvents events)
    : options_(options), events_(std::move(events)), random_(options.seed * 2654435761ull + 11) {}

void AxiMemory::fail(uint64_t cycle, const char* format, ...) {
  char text[300];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  if (++error_count_ <= 20) std::printf("ERROR [cycle %llu] memory: %s\n", static_cast<unsigned long long>(cycle), text);
  if (errors_.size() < 100) errors_.push_back(text);
}

void AxiMemory::reset() {
  // Forget the bursts in flight, with their unanswered writes
  for (const AxiBurst& burst : writes_) mark_pending(burst, -1);
  reads_.clear();
  writes_.clear();
  data_index_ = 0;
  r_showing_ = false;
  b_showing_ = false;
  shown_ = AxiSlavePins();
  ar_offered_ = aw_offered_ = w_offered_ = false;
  stall_until_ = 0;
}

AxiMemory::Page* AxiMemory::page(uint64_t address, bool create) {
  auto found = pages_.find(address >> 12);
  if (found != pages_.end()) return found->second.get();
  if (!create) return nullptr;
  Page* fresh = new Page;
  pages_[address >> 12].reset(fresh);
  return fresh;
}

const AxiMemory::Page* AxiMemory::page(uint64_t address) const {
  auto found = pages_.find(address >> 12);
  return found == pages_.end() ? nullptr : found->second.get();
}

BusWord AxiMemory::read_word(uint64_t address) const {
  const Page* found = page(address);
  return found ? found->words[(address >> 5) & 127] : BusWord{};
}

void AxiMemory::write_word(uint64_t address, const BusWord& data, uint32_t strobe) {
  BusWord& word = page(address, true)->words[(address >> 5) & 127];
  for (int lane = 0; lane < 8; ++lane)
    for (int byte = 0; byte < 4; ++byte)
      if (strobe >> (4 * lane + byte) & 1) {
        const uint32_t mask = 0xFFu << (8 * byte);
        word[lane] = (word[lane] & ~mask) | (data[lane] & mask);
      }
}

void AxiMemory::mark_pending(const AxiBurst& burst, int delta) {
  for (uint32_t k = 0; k < burst.words; ++k) {
    const uint64_t address = (burst.address + 32ull * k) & ((1ull << 40) - 1);
    Page* found = page(address, true);
    uint16_t& count = found->pending[(address >> 5) & 127];
    count = static_cast<uint16_t>(count + delta);
  }
}

void AxiMemory::check_address(const char* channel, uint64_t address, uint32_t len, uint32_t size, uint32_t burst,
                              uint32_t cache, uint32_t prot, uint64_t cycle) {
  if (size != 5) fail(cycle, "%ssize %u, not 5", channel, size);
  if (burst != 1) fail(cycle, "%sburst %u, not INCR", channel, burst);
  if (cache != 3) fail(cycle, "%scache 0x%x, not 0x3", channel, cache);
  if (prot != 0) fail(cycle, "%sprot %u, not 0", channel, prot);
  if (len + 1 > kMaxBurst) fail(cycle, "%slen %u, longer than %u words", channel, len, kMaxBurst);
  if (address & 31) fail(cycle, "%saddr 0x%010llx is not 32-byte aligned", channel, static_cast<unsigned long long>(address));
  const uint64_t last = address + 32ull * len;
  if ((address >> 12) != (last >> 12))
    fail(cycle, "%s burst at 0x%010llx of %u words crosses a 4 KB boundary", channel,
         static_cast<unsigned long long>(address), len + 1);
}

bool AxiMemory::stalled(const std::string& channel, uint64_t cycle) {
  if (options_.stall_cycles == 0 || channel != options_.stall_channel) return false;
  if (cycle < stall_until_) return true;

  // Start the next long stall a random stretch after the last one
  if (next_stall_ == 0) next_stall_ = cycle + random_.range(200, 2000);
  if (cycle >= next_stall_) {
    ++stalls_;
    stall_until_ = cycle + options_.stall_cycles;
    next_stall_ = stall_until_ + random_.range(options_.stall_cycles / 2, 2ull * options_.stall_cycles);
    return true;
  }
  return false;
}

void AxiMemory::drive(AxiSlavePins& out, uint64_t cycle, bool force_ready) {
  const double accept = force_ready ? 1.0 : options_.accept;
  out = AxiSlavePins();
  out.arready = !stalled("ar", cycle) && random_.chance(accept);
  out.awready = !stalled("aw", cycle) && random_.chance(accept);
  out.wready = !stalled("w", cycle) && random_.chance(accept);

  // Show the next read beat once its burst is due; hold it until taken
  const bool r_stall = stalled("r", cycle);
  if (!r_showing_ && !reads_.empty() && reads_.front().ready <= cycle && !r_stall && random_.chance(accept)) {
    AxiBurst& burst = reads_.front();
    r_showing_ = true;
    shown_.rdata = burst.data[burst.done];
    shown_.rresp = burst.resp;
    shown_.rlast = burst.done + 1 == burst.words;
  }
  out.rvalid = r_showing_;
  if (r_showing_) {
    out.rdata = shown_.rdata;
    out.rresp = shown_.rresp;
    out.rlast = shown_.rlast;
  }

  // Answer writes in order once their data is in and the latency has passed
  const bool b_stall = stalled("b", cycle);
  if (!b_showing_ && !writes_.empty() && data_index_ > 0 && writes_.front().ready <= cycle && !b_stall &&
      random_.chance(accept)) {
    b_showing_ = true;
    shown_.bresp = writes_.front().resp;
  }
  out.bvalid = b_showing_;
  out.bresp = b_showing_ ? shown_.bresp : 0;
}

bool AxiMemory::sample(const AxiMasterPins& in, const AxiSlavePins& out, uint64_t cycle) {
  bool progress = false;

  // Payloads must hold while valid is high and ready low
  if (ar_offered_) {
    if (!in.arvalid) fail(cycle, "arvalid dropped before the address was taken");
    else if (in.araddr != offered_.araddr || in.arlen != offered_.arlen || in.arsize != offered_.arsize ||
             in.arburst != offered_.arburst || in.arcache != offered_.arcache || in.arprot != offered_.arprot)
      fail(cycle, "the read address changed while it waited for arready");
  }
  if (aw_offered_) {
    if (!in.awvalid) fail(cycle, "awvalid dropped before the address was taken");
    else if (in.awaddr != offered_.awaddr || in.awlen != offered_.awlen || in.awsize != offered_.awsize ||
             in.awburst != offered_.awburst || in.awcache != offered_.awcache || in.awprot != offered_.awprot)
      fail(cycle, "the write address changed while it waited for awready");
  }
  if (w_offered_) {
    if (!in.wvalid) fail(cycle, "wvalid dropped before the data was taken");
    else if (in.wdata != offered_.wdata || in.wstrb != offered_.wstrb || in.wlast != offered_.wlast)
      fail(cycle, "the write data changed while it waited for wready");
  }
  if (!in.rready) fail(cycle, "rready is low out of reset");
  if (!in.bready) fail(cycle, "bready is low out of reset");

  // Write address: count the burst as outstanding and its words as unanswered
  if (in.awvalid && out.awready) {
    progress = true;
    check_address("aw", in.awaddr, in.awlen, in.awsize, in.awburst, in.awcache, in.awprot, cycle);
    AxiBurst burst;
    burst.write = true;
    burst.address = in.awaddr;
    burst.words = in.awlen + 1;
    burst.cycle = cycle;
    burst.resp = events_.on_address ? events_.on_address(burst) : 0;
    writes_.push_back(burst);
    mark_pending(burst, 1);
    ++write_total_;
    if (writes_.size() > kMaxOutstanding)
      fail(cycle, "%zu write bursts outstanding, more than %u", writes_.size(), kMaxOutstanding);
    if (writes_.size() > max_writes_) max_writes_ = static_cast<uint32_t>(writes_.size());
  }

  // Write data goes to the oldest burst still short of data, which must have been addressed
  if (in.wvalid && out.wready) {
    progress = true;
    if (data_index_ >= writes_.size()) {
      fail(cycle, "a w beat taken before the aw transfer of its burst");
    } else {
      AxiBurst& burst = writes_[data_index_];
      const uint32_t beat = burst.done;
      const uint64_t address = (burst.address + 32ull * beat) & ((1ull << 40) - 1);
      const bool last = beat + 1 == burst.words;
      if (in.wlast != last)
        fail(cycle, "wlast %d on beat %u of a %u-word burst at 0x%010llx", in.wlast, beat, burst.words,
             static_cast<unsigned long long>(burst.address));
      if (in.wstrb != 0xFFFFFFFFu && !(in.wstrb == 0x0000FFFFu && last))
        fail(cycle, "wstrb 0x%08x on beat %u of a %u-word burst", in.wstrb, beat, burst.words);
      if (in.wstrb == 0x0000FFFFu && (in.wdata[4] | in.wdata[5] | in.wdata[6] | in.wdata[7]) != 0)
        fail(cycle, "half word at 0x%010llx carries data in bits 255:128", static_cast<unsigned long long>(address));
      write_word(address, in.wdata, in.wstrb);
      if (events_.on_write_beat) events_.on_write_beat(burst, beat, in.wdata, in.wstrb);
      ++burst.done;
      if (last) {
        burst.ready = cycle + random_.range(options_.latency_min, options_.latency_max);
        ++data_index_;
      }
    }
  }

  // Write response: the burst's words are answered
  if (b_showing_ && in.bready) {
    progress = true;
    b_showing_ = false;
    AxiBurst burst = writes_.front();
    writes_.pop_front();
    --data_index_;
    mark_pending(burst, -1);
    if (events_.on_response) events_.on_response(burst);
  }

  // Read address: no word of the burst may have an unanswered write
  if (in.arvalid && out.arready) {
    progress = true;
    check_address("ar", in.araddr, in.arlen, in.arsize, in.arburst, in.arcache, in.arprot, cycle);
    AxiBurst burst;
    burst.address = in.araddr;
    burst.words = in.arlen + 1;
    burst.cycle = cycle;
    burst.ready = cycle + random_.range(options_.latency_min, options_.latency_max);
    if (!reads_.empty() && burst.ready < reads_.back().ready) burst.ready = reads_.back().ready;
    for (uint32_t k = 0; k < burst.words; ++k) {
      const uint64_t address = (burst.address + 32ull * k) & ((1ull << 40) - 1);
      const Page* found = page(address);
      if (found && found->pending[(address >> 5) & 127] > 0)
        fail(cycle, "read of 0x%010llx, whose last write has not been answered", static_cast<unsigned long long>(address));
      burst.data.push_back(read_word(address));
    }
    burst.resp = events_.on_address ? events_.on_address(burst) : 0;

    // An error beat carries garbage
    if (burst.resp != 0)
      for (BusWord& word : burst.data)
        for (uint32_t& lane : word) lane = static_cast<uint32_t>(random_.next());
    reads_.push_back(burst);
    ++read_total_;
    if (reads_.size() > kMaxOutstanding)
      fail(cycle, "%zu read bursts outstanding, more than %u", reads_.size(), kMaxOutstanding);
    if (reads_.size() > max_reads_) max_reads_ = static_cast<uint32_t>(reads_.size());
  }

  // Read beat taken
  if (r_showing_ && in.rready) {
    progress = true;
    r_showing_ = false;
    AxiBurst& burst = reads_.front();
    const uint32_t beat = burst.done;
    const uint64_t address = (burst.address + 32ull * beat) & ((1ull << 40) - 1);
    if (events_.on_read_beat) events_.on_read_beat(burst, beat, address, burst.resp != 0);
    if (++burst.done == burst.words) reads_.pop_front();
  }

  // Remember what is offered for the hold checks of the next edge
  ar_offered_ = in.arvalid && !out.arready;
  aw_offered_ = in.awvalid && !out.awready;
  w_offered_ = in.wvalid && !out.wready;
  offered_ = in;
  return progress;
}
