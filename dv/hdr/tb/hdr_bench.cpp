// HDR top-level testbench

#include "hdr_bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "Vdpl_hdr_tb.h"
#include "Vdpl_hdr_tb__Dpi.h"
#include "dpl_hdr_regs.h"
#include "verilated.h"

namespace {

const uint32_t kControlTimeout = 20000;
const uint32_t kMaxReports = 12;

// FRAME_DONE is raised within two cycles of the later of its events
const uint64_t kIrqWindow = 2;

// Bursts of one frame carry the frame's sequence above this many bits of burst index
const int kBurstBits = 24;

const uint32_t kShadowAddresses[] = {
    DPL_HDR_GEOM,       DPL_HDR_FORMAT,        DPL_HDR_CLIP_LEVEL,    DPL_HDR_BLACK0,       DPL_HDR_BLACK1,
    DPL_HDR_EXPO,       DPL_HDR_GAIN0,         DPL_HDR_GAIN0 + 4,     DPL_HDR_GAIN0 + 8,    DPL_HDR_GAIN0 + 12,
    DPL_HDR_WEIGHT0,    DPL_HDR_WEIGHT0 + 4,   DPL_HDR_WEIGHT0 + 8,   DPL_HDR_WEIGHT0 + 12, DPL_HDR_WEIGHT0 + 16,
    DPL_HDR_WEIGHT0 + 20, DPL_HDR_WEIGHT0 + 24, DPL_HDR_WEIGHT0 + 28, DPL_HDR_NOISE0,       DPL_HDR_NOISE0 + 4,
    DPL_HDR_NOISE0 + 8, DPL_HDR_NOISE0 + 12,   DPL_HDR_NOISE0 + 16,   DPL_HDR_NOISE0 + 20,  DPL_HDR_NOISE0 + 24,
    DPL_HDR_NOISE0 + 28, DPL_HDR_STATE_BASE_LO, DPL_HDR_STATE_BASE_HI, DPL_HDR_STATE_PITCH, DPL_HDR_STATE_STRIDE,
    DPL_HDR_STATE_RING, DPL_HDR_OUT};

HdrBench* g_bench = nullptr;

uint32_t strobe_mask(uint32_t strobes) {
  uint32_t mask = 0;
  for (int k = 0; k < 4; ++k)
    if (strobes >> k & 1) mask |= 0xFFu << (8 * k);
  return mask;
}

uint32_t shadow_value(const HdrSet& set, uint32_t address) {
  uint32_t value = 0;
  set.read(address, &value);
  return value;
}

// Tag bits of a beat that is not a start of frame, fixed while the beat waits
uint32_t filler_tag(const CpdInBeat& beat) { return static_cast<uint32_t>(beat.data >> 21 ^ beat.data >> 47) & 3; }

}  // namespace

void dpl_hdr_cover_sof_seen() {
  if (g_bench) g_bench->sof_seen();
}

void dpl_hdr_cover_sof_take() {
  if (g_bench) g_bench->sof_taken();
}

void dpl_hdr_cover_sof_drop() {
  if (g_bench) g_bench->sof_dropped();
}

HdrBench::HdrBench(const HdrOptions& options, VerilatedContext* context)
    : options_(options), context_(context), top_(new Vdpl_hdr_tb(context)),
      source_(hdr_source_options(options), [this](uint32_t frame, uint32_t width, uint32_t height) {
        return source_pixels(frame, width, height);
      }),
      model_(true), random_(options.seed * 977 + 1), ready_random_(options.seed * 131 + 7),
      probe_random_(options.seed * 59 + 3) {
  g_bench = this;

  // The set that the options describe
  HdrSet& set = source_set_;
  set.write(DPL_HDR_GEOM, options.width | options.height << DPL_HDR_GEOM_HEIGHT_SHIFT);
  set.write(DPL_HDR_FORMAT, options.bits_code | (options.phase_x ? DPL_HDR_FORMAT_PHASE_X : 0) |
                                (options.phase_y ? DPL_HDR_FORMAT_PHASE_Y : 0));
  set.write(DPL_HDR_CLIP_LEVEL, static_cast<uint32_t>(options.clip));
  set.write(DPL_HDR_BLACK0, options.black[0] | options.black[1] << DPL_HDR_BLACK_HI_SHIFT);
  set.write(DPL_HDR_BLACK1, options.black[2] | options.black[3] << DPL_HDR_BLACK_HI_SHIFT);
  set.write(DPL_HDR_EXPO, options.expo_count | (options.counted ? DPL_HDR_EXPO_SOURCE_COUNT : 0) |
                              options.expo_first << DPL_HDR_EXPO_FIRST_SHIFT | (options.sync ? DPL_HDR_EXPO_SYNC : 0) |
                              options.cmax << DPL_HDR_EXPO_C_MAX_SHIFT);
  for (uint32_t e = 0; e < 4; ++e) set.write(DPL_HDR_GAIN(e), options.gain[e]);
  Random tables(options.seed * 31 + 5);
  for (uint32_t e = 0; e < 4; ++e)
    for (uint32_t half = 0; half < 2; ++half) {
      uint32_t value = 0;
      for (uint32_t j = 0; j < 8; ++j) {
        const uint32_t level = 8 * half + j;
        uint32_t weight = 4;
        if (options.weights == "ramp") weight = 1 + (level + 3 * e) % 15;
        else if (options.weights == "random") weight = static_cast<uint32_t>(tables.range(0, 15));
        else if (options.weights == "zero") weight = 0;
        else if (options.weights == "max") weight = 15;
        value |= weight << (4 * j);
      }
      set.write(DPL_HDR_WEIGHT0 + 8 * e + 4 * half, value);
    }
  for (uint32_t j = 0; j < 8; ++j) {
    uint32_t entries[2];
    for (uint32_t k = 0; k < 2; ++k) {
      const uint32_t level = 2 * j + k;
      entries[k] = options.noise_table == "zero"   ? 0
                   : options.noise_table == "max"  ? 4095
                   : options.noise_table == "random" ? static_cast<uint32_t>(tables.range(0, 4095))
                                                     : 24 + 40 * level;
    }
    set.write(DPL_HDR_NOISE0 + 4 * j, entries[0] | entries[1] << 16);
  }
  const uint64_t stride = options.stride ? options.stride : 32ull * ((set.width() + 7) / 8) + 96;
  const uint64_t pitch = options.pitch ? options.pitch : ((stride * set.height() + 4095) & ~4095ull) + 0x1A0;
  set.write(DPL_HDR_STATE_BASE_LO, static_cast<uint32_t>(options.base));
  set.write(DPL_HDR_STATE_BASE_HI, static_cast<uint32_t>(options.base >> 32));
  set.write(DPL_HDR_STATE_PITCH, static_cast<uint32_t>(pitch));
  set.write(DPL_HDR_STATE_STRIDE, static_cast<uint32_t>(stride));
  set.write(DPL_HDR_STATE_RING, options.ring);
  set.write(DPL_HDR_OUT, options.out_shift | (options.out_wide ? DPL_HDR_OUT_WIDE : 0));

  HdrSceneOptions scene;
  scene.kind = options.scene;
  scene.full_scale = set.full_scale();
  for (int k = 0; k < 4; ++k) scene.black[k] = options.black[k];
  for (uint32_t gain : options.gain) scene.max_gain = std::max(scene.max_gain, gain);
  scene.noise = options.noise;
  scene.value = options.value;
  scene.seed = options.seed;
  scene_.reset(new HdrScene(scene));

  AxiMemoryOptions memory;
  memory.accept = options.mem_accept;
  memory.latency_min = options.latency_min;
  memory.latency_max = options.latency_max;
  memory.stall_channel = options.stall_channel;
  memory.stall_cycles = options.stall_cycles;
  memory.seed = options.seed;
  AxiEvents events;
  events.on_address = [this](AxiBurst& burst) { return on_address(burst); };
  events.on_write_beat = [this](const AxiBurst& burst, uint32_t beat, const BusWord& data, uint32_t strobe) {
    on_write_beat(burst, beat, data, strobe);
  };
  events.on_read_beat = [this](const AxiBurst& burst, uint32_t beat, uint64_t address, bool error) {
    on_read_beat(burst, beat, address, error);
  };
  events.on_response = [this](const AxiBurst& burst) { on_response(burst); };
  memory_.reset(new AxiMemory(memory, events));

  source_.set_geometry(set.width(), set.height());
  source_.set_hold(true);
  measure_latency_ = options.fault == CpdFault::none && options.event == HdrEvent::none &&
                     options.reset == HdrReset::none && options.out_enable;
  track_drops_ = options.event == HdrEvent::disable_sweep || options.event == HdrEvent::enable_sweep;
}

HdrBench::~HdrBench() {
  top_->final();
  g_bench = nullptr;
}

void HdrBench::fail(const char* format, ...) {
  ++failures_;
  if (failures_ > 40) return;
  va_list args;
  va_start(args, format);
  std::printf("ERROR [cycle %llu] ", static_cast<unsigned long long>(cycle_));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

void HdrBench::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("[cycle %llu] ", static_cast<unsigned long long>(cycle_));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

void HdrBench::abort_run(const char* format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  throw HdrAbort{text};
}

// Scenes and tags

uint32_t HdrBench::tag_of(uint32_t frame) const {
  const auto chosen = tag_override_.find(frame);
  if (chosen != tag_override_.end()) return chosen->second;
  const uint32_t count = source_set_.count();
  if (options_.event == HdrEvent::err_sweep) return count;
  if (options_.bad_tag_frame >= 0 && frame == static_cast<uint32_t>(options_.bad_tag_frame)) return count;
  const uint32_t lost = options_.lose_frame >= 0 && frame >= static_cast<uint32_t>(options_.lose_frame) ? 1 : 0;
  return (frame + lost) % count;
}

std::vector<uint16_t> HdrBench::source_pixels(uint32_t frame, uint32_t width, uint32_t height) {
  return scene_->frame(frame, source_set_.gain_of(tag_of(frame) % 4), width, height);
}

void HdrBench::report_scope() {
  for (const std::string& text : options_.notes) std::printf("dpl_hdr_tb: note: %s\n", text.c_str());
  auto skip = [](const char* check, const char* reason) {
    std::printf("dpl_hdr_tb: not checked: %s, %s\n", check, reason);
  };
  if (!measure_latency_) skip("latency", "it needs clean frames with the output on and no mid-run event");
  else if (options_.out_ready < 1.0 || options_.out_stall > 0 || options_.mem_accept < 1.0)
    skip("latency target", "the output or memory is not always ready (latency is printed only)");
  if (options_.expect_accept < 0.0) skip("input acceptance target", "no --expect-accept was given");
  if (options_.reset != HdrReset::none)
    std::printf("dpl_hdr_tb: note: the frames cut by the reset are not compared; the frames after it are\n");
}

// Clock

void HdrBench::sof_seen() { ++seen_now_; }

void HdrBench::sof_taken() { ++takes_now_; }

void HdrBench::sof_dropped() { ++drops_now_; }

void HdrBench::drive_output_ready() {
  // Draw ready each cycle, with a long stall every few stall lengths
  if (force_ready_) {
    out_ready_ = true;
    return;
  }
  if (options_.out_stall > 0) {
    if (stall_left_ > 0) {
      --stall_left_;
      out_ready_ = false;
      return;
    }
    if (cycle_ >= next_stall_) {
      if (next_stall_ > 0) {
        stall_left_ = static_cast<uint32_t>(ready_random_.range(options_.out_stall / 2, options_.out_stall));
        out_ready_ = false;
        next_stall_ = cycle_ + stall_left_ + ready_random_.range(options_.out_stall, 4ull * options_.out_stall);
        return;
      }
      next_stall_ = cycle_ + ready_random_.range(options_.out_stall, 4ull * options_.out_stall);
    }
  }
  out_ready_ = ready_random_.chance(options_.out_ready);
}

void HdrBench::tick() {
  Vdpl_hdr_tb& top = *top_;
  if (release_at_ != 0 && cycle_ >= release_at_) {
    release_at_ = 0;
    source_.set_hold_sof(false);
  }

  // Drive inputs for this cycle, holding the interconnect in reset with the block
  drive_output_ready();
  if (reset_n_) memory_->drive(memory_pins_, cycle_, force_ready_);
  else memory_pins_ = AxiSlavePins();
  const CpdInBeat& beat = source_.beat();
  const uint32_t tag = beat.sof ? tag_of(beat.frame) : filler_tag(beat);
  top.aresetn = reset_n_;
  top.s_axis_video_tvalid = source_.tvalid();
  top.s_axis_video_tdata = beat.data;
  top.s_axis_video_tuser = (beat.sof ? 1 : 0) | tag << 1;
  top.s_axis_video_tlast = beat.eol;
  top.m_axis_video_tready = out_ready_;
  top.m_axi_arready = memory_pins_.arready;
  top.m_axi_rvalid = memory_pins_.rvalid;
  for (int k = 0; k < 8; ++k) top.m_axi_rdata[k] = memory_pins_.rdata[k];
  top.m_axi_rresp = memory_pins_.rresp;
  top.m_axi_rlast = memory_pins_.rlast;
  top.m_axi_awready = memory_pins_.awready;
  top.m_axi_wready = memory_pins_.wready;
  top.m_axi_bvalid = memory_pins_.bvalid;
  top.m_axi_bresp = memory_pins_.bresp;
  top.s_axil_awvalid = control_.awvalid;
  top.s_axil_awaddr = control_.awaddr;
  top.s_axil_awprot = 0;
  top.s_axil_wvalid = control_.wvalid;
  top.s_axil_wdata = control_.wdata;
  top.s_axil_wstrb = control_.wstrb;
  top.s_axil_bready = control_.bready;
  top.s_axil_arvalid = control_.arvalid;
  top.s_axil_araddr = control_.araddr;
  top.s_axil_arprot = 0;
  top.s_axil_rready = control_.rready;
  top.aclk = 0;
  top.eval();

  // Now and then flip the stream and memory inputs and see that tready holds, as it comes from the register slice
  if (reset_n_ && probe_random_.chance(0.125)) {
    const bool ready = top.s_axis_video_tready;
    top.s_axis_video_tvalid = !source_.tvalid();
    top.s_axis_video_tdata = ~beat.data;
    top.s_axis_video_tuser = ~top.s_axis_video_tuser & 7;
    top.s_axis_video_tlast = !beat.eol;
    top.m_axis_video_tready = !out_ready_;
    top.m_axi_rvalid = !memory_pins_.rvalid;
    top.m_axi_bvalid = !memory_pins_.bvalid;
    top.eval();
    if (top.s_axis_video_tready != ready) fail("s_axis_video_tready follows an input of the same cycle");
    top.s_axis_video_tvalid = source_.tvalid();
    top.s_axis_video_tdata = beat.data;
    top.s_axis_video_tuser = (beat.sof ? 1 : 0) | tag << 1;
    top.s_axis_video_tlast = beat.eol;
    top.m_axis_video_tready = out_ready_;
    top.m_axi_rvalid = memory_pins_.rvalid;
    top.m_axi_bvalid = memory_pins_.bvalid;
    top.eval();
  }

  // Sample the handshakes of the coming edge
  const bool in_fire = top.s_axis_video_tvalid && top.s_axis_video_tready;
  const CpdInBeat in_beat = beat;
  fire_ = ControlFire();
  fire_.aw = control_.awvalid && top.s_axil_awready;
  fire_.w = control_.wvalid && top.s_axil_wready;
  fire_.b = control_.bready && top.s_axil_bvalid;
  fire_.ar = control_.arvalid && top.s_axil_arready;
  fire_.r = control_.rready && top.s_axil_rvalid;
  fire_.bresp = top.s_axil_bresp;
  fire_.rdata = top.s_axil_rdata;
  fire_.rresp = top.s_axil_rresp;
  fire_.video_ready = top.s_axis_video_tready;
  const bool out_valid = top.m_axis_video_tvalid;
  const bool out_fire = out_valid && out_ready_;
  const bool irq = top.irq;
  SeenBeat seen;
  if (out_valid) {
    seen.data = top.m_axis_video_tdata;
    seen.sof = top.m_axis_video_tuser & 1;
    seen.eol = top.m_axis_video_tlast;
  }
  AxiMasterPins master;
  master.arvalid = top.m_axi_arvalid;
  master.araddr = top.m_axi_araddr;
  master.arlen = top.m_axi_arlen;
  master.arsize = top.m_axi_arsize;
  master.arburst = top.m_axi_arburst;
  master.arcache = top.m_axi_arcache;
  master.arprot = top.m_axi_arprot;
  master.rready = top.m_axi_rready;
  master.awvalid = top.m_axi_awvalid;
  master.awaddr = top.m_axi_awaddr;
  master.awlen = top.m_axi_awlen;
  master.awsize = top.m_axi_awsize;
  master.awburst = top.m_axi_awburst;
  master.awcache = top.m_axi_awcache;
  master.awprot = top.m_axi_awprot;
  master.wvalid = top.m_axi_wvalid;
  for (int k = 0; k < 8; ++k) master.wdata[k] = top.m_axi_wdata[k];
  master.wstrb = top.m_axi_wstrb;
  master.wlast = top.m_axi_wlast;
  master.bready = top.m_axi_bready;

  if (!reset_n_) {
    // No port takes a transfer in reset, and the block's valids are low from the first edge
    if (top.s_axis_video_tready || top.s_axil_awready || top.s_axil_wready || top.s_axil_arready ||
        top.m_axi_rready || top.m_axi_bready)
      fail("a port is ready in reset (tready %d awready %d wready %d arready %d rready %d bready %d)",
           top.s_axis_video_tready, top.s_axil_awready, top.s_axil_wready, top.s_axil_arready, top.m_axi_rready,
           top.m_axi_bready);
    if (reset_cycle_ > 0 && (out_valid || top.s_axil_bvalid || top.s_axil_rvalid || irq || master.arvalid ||
                             master.awvalid || master.wvalid))
      fail("an output is active after the first edge in reset (tvalid %d bvalid %d rvalid %d irq %d arvalid %d "
           "awvalid %d wvalid %d)",
           out_valid, top.s_axil_bvalid, top.s_axil_rvalid, irq, master.arvalid, master.awvalid, master.wvalid);
    ++reset_cycle_;
  } else {
    reset_cycle_ = 0;

    // Count valid input cycles per source frame while the block is enabled
    if (enabled_ && top.s_axis_video_tvalid && !in_beat.filler) {
      auto& counts = accept_by_frame_[in_beat.frame];
      ++counts.first;
      counts.second += in_fire;
    }
  }
  irq_trace_.push_back(reset_n_ && irq);
  last_irq_ = reset_n_ && irq;

  top.aclk = 1;
  top.eval();
  context_->timeInc(1);
  ++cycle_;

  if (reset_n_) {
    after_edge(in_fire, in_beat, tag, out_fire, seen, master);
  } else {
    seen_now_ = 0;
    takes_now_ = 0;
    drops_now_ = 0;
  }
  source_.step(reset_n_ && in_fire);
  if (hold_after_sof_ && source_.presenting() && source_.beat().sof) {
    source_.set_hold(true);
    hold_after_sof_ = false;
  }
  check_irq_window();

  if (context_->gotError() || context_->gotFinish()) abort_run("an assertion failed");
  if (cycle_ - last_progress_ > options_.watchdog) {
    if (!want_.empty())
      abort_run("watchdog: nothing moved for %llu cycles; %zu output beats of the model still expected, next of "
                "frame %llu beat %u",
                static_cast<unsigned long long>(options_.watchdog), want_.size(),
                static_cast<unsigned long long>(want_.front().sequence), want_.front().index);
    abort_run("watchdog: nothing moved for %llu cycles (%zu beats wait for a start of frame to be handled, %llu "
              "handled so far)",
              static_cast<unsigned long long>(options_.watchdog), deferred_.size(),
              static_cast<unsigned long long>(takes_total_));
  }
  if (options_.max_cycles > 0 && cycle_ > options_.max_cycles)
    abort_run("the run passed --max-cycles %llu", static_cast<unsigned long long>(options_.max_cycles));
}

void HdrBench::after_edge(bool in_fire, const CpdInBeat& in_beat, uint32_t in_tag, bool out_fire,
                          const SeenBeat& seen_in, const AxiMasterPins& master) {
  const uint64_t now = cycle_ - 1;

  // A register write acts in its write cycle, the cycle after the later of its two transfers
  bool write_now = false;
  PendingWrite taken;
  if (write_ready_) {
    taken = ready_write_;
    write_ready_ = false;
    write_now = true;
    write_taken_cycle_ = now;
  }
  if (fire_.aw) {
    pending_write_.address = true;
    pending_write_.awaddr = control_.awaddr;
  }
  if (fire_.w) {
    pending_write_.data = true;
    pending_write_.wdata = control_.wdata;
    pending_write_.wstrb = control_.wstrb;
  }
  if (pending_write_.address && pending_write_.data) {
    ready_write_ = pending_write_;
    pending_write_ = PendingWrite();
    write_ready_ = true;
  }

  // Feed the model in its order, which is the ERR clear, the front end, memory, then the other writes
  if (write_now && taken.awaddr == DPL_HDR_ERR) model_.clear_err(taken.wdata & strobe_mask(taken.wstrb));
  if (seen_now_ > 0) {
    if (seen_now_ > 1) fail("the front end first saw %u starts of frame in one cycle", seen_now_);
    seen_now_ = 0;
    first_seen();
  }
  if (takes_now_ > 0) {
    if (takes_now_ > 1) fail("the front end handled %u starts of frame in one cycle", takes_now_);
    if (!enabled_) fail("the front end handled a start of frame while CTRL.ENABLE is 0");
    takes_now_ = 0;
    ++takes_total_;
    last_take_cycle_ = now;
    release_deferred();
  }
  if (drops_now_ > 0) {
    drops_now_ = 0;
    ++drops_total_;
    last_drop_cycle_ = now;
    if (track_drops_) drop_deferred();
  }
  if (in_fire) {
    last_progress_ = cycle_;
    TakenBeat beat;
    beat.beat = in_beat;
    beat.tag = in_tag;
    beat.cycle = now;
    on_input(beat);
  }
  if (memory_->sample(master, memory_pins_, now)) last_progress_ = cycle_;
  if (write_now) apply_register_write(taken);
  if (!model_.problem().empty()) abort_run("the model refused a transfer: %s", model_.problem().c_str());

  if (out_fire) {
    last_progress_ = cycle_;
    SeenBeat seen = seen_in;
    seen.cycle = now;
    frame_accounting(seen);
    seen_.push_back(seen);
  }
  take_results();
}

void HdrBench::apply_register_write(const PendingWrite& write) {
  const uint32_t address = write.awaddr;
  const uint32_t mask = strobe_mask(write.wstrb);
  if (address & 3) return;
  if (address >= DPL_HDR_GEOM && address <= DPL_HDR_OUT) {
    shadow_.write(address, write.wdata, write.wstrb);
    model_.set_shadow(shadow_);
  } else if (address == DPL_HDR_COMMIT) {
    if (write.wstrb & 1 && write.wdata & DPL_HDR_COMMIT_GO) {
      model_.commit();
      commit_write_cycle_ = static_cast<int64_t>(write_taken_cycle_);
    }
  } else if (address == DPL_HDR_CTRL) {
    const uint32_t before = (enabled_ ? DPL_HDR_CTRL_ENABLE : 0) | (out_enabled_ ? DPL_HDR_CTRL_OUT_ENABLE : 0);
    const uint32_t control = ((before & ~mask) | (write.wdata & mask)) & 3;
    enabled_ = control & DPL_HDR_CTRL_ENABLE;
    out_enabled_ = control & DPL_HDR_CTRL_OUT_ENABLE;
    model_.set_ctrl(control);

    // A start of frame still waiting in the slice is dropped by a disabled front end, now or, when the
    // harness follows the drops, once it reaches the head of the slice
    if (!enabled_ && !track_drops_) release_deferred();
  }
}

void HdrBench::on_input(const TakenBeat& taken) {
  // Hold a start of frame, and the beats behind it, until the front end handles it
  if (!deferred_.empty()) {
    deferred_.push_back(taken);
    return;
  }
  if (taken.beat.sof && (enabled_ || track_drops_)) {
    deferred_.push_back(taken);
    return;
  }
  feed(taken);
}

void HdrBench::first_seen() {
  // An early start of frame, or one after a long line, records its codes when the front end first sees it
  if (!enabled_) return;
  if (deferred_.empty() || !deferred_.front().beat.sof || deferred_.front().seen) {
    fail("the front end saw a start of frame that the harness has not sent (%zu beats held)", deferred_.size());
    return;
  }
  deferred_.front().seen = true;
  model_.sof_seen();
}

void HdrBench::release_deferred() {
  if (enabled_) {
    if (deferred_.empty() || !deferred_.front().beat.sof) {
      fail("the front end handled a start of frame that the harness has not sent (%zu beats held)", deferred_.size());
      return;
    }
    feed(deferred_.front());
    deferred_.pop_front();
  }
  while (!deferred_.empty() && !(deferred_.front().beat.sof && enabled_)) {
    feed(deferred_.front());
    deferred_.pop_front();
  }
}

void HdrBench::drop_deferred() {
  // Give the model the dropped start of frame, unless the harness still has the block enabled
  if (deferred_.empty() || !deferred_.front().beat.sof) {
    fail("the front end dropped a start of frame that it had already handled (%zu beats held)", deferred_.size());
    return;
  }
  if (enabled_) fail("the front end dropped a start of frame while CTRL.ENABLE is 1");
  else feed(deferred_.front());
  deferred_.pop_front();
  while (!deferred_.empty() && !deferred_.front().beat.sof) {
    feed(deferred_.front());
    deferred_.pop_front();
  }
}

void HdrBench::feed(const TakenBeat& taken) {
  const uint64_t started = model_.frames_started();
  model_.beat(taken.beat.data, taken.beat.sof, taken.beat.eol, taken.tag);
  if (model_.frames_started() != started) {
    handled_sequence_ = started;
    handled_line_ = 0;
    handled_beat_ = 0;
    FrameTrack& frame = frames_[started];
    load_lists(started);
    if (measure_latency_) {
      const HdrSet& set = model_.active();
      frame.accepted.assign(static_cast<size_t>(set.height()) * (set.width() / 4), 0);
    }
  }

  // Note when each beat of a measured frame was taken at the port
  auto found = frames_.find(handled_sequence_);
  if (found != frames_.end() && !found->second.accepted.empty()) {
    const uint32_t beats = model_.active().width() / 4;
    if (handled_line_ < model_.active().height() && handled_beat_ < beats)
      found->second.accepted[static_cast<size_t>(handled_line_) * beats + handled_beat_] = taken.cycle;
  }
  ++handled_beat_;
  if (taken.beat.eol) {
    ++handled_line_;
    handled_beat_ = 0;
  }
}

// Memory

HdrBench::FrameTrack* HdrBench::track(uint64_t sequence) {
  auto found = frames_.find(sequence);
  return found == frames_.end() ? nullptr : &found->second;
}

bool HdrBench::load_lists(uint64_t sequence) {
  FrameTrack* frame = track(sequence);
  if (!frame) return false;
  if (!frame->lists_known && model_.bursts(sequence, &frame->reads, &frame->writes)) frame->lists_known = true;
  return frame->lists_known;
}

uint32_t HdrBench::on_address(AxiBurst& burst) {
  const uint64_t now = cycle_ - 1;
  const bool write = burst.write;
  uint64_t& sequence = write ? write_sequence_ : read_sequence_;
  FrameTrack* frame = nullptr;
  for (;;) {
    frame = track(sequence);
    if (!frame) {
      fail("%s burst at 0x%010llx of %u words with no frame handled to %s it", write ? "write" : "read",
           static_cast<unsigned long long>(burst.address), burst.words, write ? "write" : "read");
      return 0;
    }
    if (!load_lists(sequence)) {
      fail("%s burst at 0x%010llx before the restart of frame %llu is decided", write ? "write" : "read",
           static_cast<unsigned long long>(burst.address), static_cast<unsigned long long>(sequence));
      return 0;
    }
    const uint32_t index = write ? frame->write_index : frame->read_index;
    const size_t count = write ? frame->writes.size() : frame->reads.size();
    if (index < count) break;
    ++sequence;
  }

  // The burst must be the next one of the frame's cut
  uint32_t& index = write ? frame->write_index : frame->read_index;
  const std::vector<HdrBurst>& list = write ? frame->writes : frame->reads;
  const HdrBurst& expected = list[index];
  if (burst.address != expected.address || burst.words != expected.words)
    fail("%s burst %u of frame %llu (row %u) at 0x%010llx of %u words, expected 0x%010llx of %u words",
         write ? "write" : "read", index, static_cast<unsigned long long>(sequence), expected.row,
         static_cast<unsigned long long>(burst.address), burst.words,
         static_cast<unsigned long long>(expected.address), expected.words);
  burst.tag = static_cast<int64_t>(sequence << kBurstBits | index);

  // Aim an error response at the chosen burst
  const HdrErrorShot& shot = write ? options_.write_error : options_.read_error;
  uint32_t resp = 0;
  if (shot.frame >= 0 && static_cast<uint64_t>(shot.frame) == sequence) {
    const HdrBurst& last = list.back();
    const bool first_of_last_row = expected.row == last.row && (index == 0 || list[index - 1].row != last.row);
    if (shot.burst == static_cast<int>(index) || (shot.burst < 0 && (write ? index + 1 == list.size() : first_of_last_row)))
      resp = shot.resp;
  }
  if (resp)
    note("memory: %s error response %u on burst %u of frame %llu (row %u, 0x%010llx)", write ? "write" : "read", resp,
         index, static_cast<unsigned long long>(sequence), expected.row,
         static_cast<unsigned long long>(burst.address));
  (void)now;
  ++index;
  return resp;
}

void HdrBench::on_write_beat(const AxiBurst& burst, uint32_t beat, const BusWord& data, uint32_t strobe) {
  if (burst.tag < 0) return;
  const uint64_t sequence = static_cast<uint64_t>(burst.tag) >> kBurstBits;
  FrameTrack* frame = track(sequence);
  if (!frame) return;
  WrittenWord word;
  word.address = (burst.address + 32ull * beat) & ((1ull << 40) - 1);
  word.data = data;
  word.strobe = strobe;
  frame->written.push_back(word);
  check_frame_writes(sequence);
}

void HdrBench::on_read_beat(const AxiBurst& burst, uint32_t beat, uint64_t address, bool error) {
  (void)burst;
  (void)beat;
  if (!model_.read_beat(address, error))
    fail("the model did not expect a read beat of 0x%010llx: %s", static_cast<unsigned long long>(address),
         model_.problem().c_str());
}

void HdrBench::on_response(const AxiBurst& burst) {
  if (!model_.write_response(burst.resp != 0))
    fail("the model did not expect a write response: %s", model_.problem().c_str());
  if (burst.tag < 0) return;
  const uint64_t sequence = static_cast<uint64_t>(burst.tag) >> kBurstBits;
  FrameTrack* frame = track(sequence);
  if (!frame) return;
  ++frame->responses;
  if (frame->lists_known && frame->responses == frame->writes.size()) {
    frame->responses_done = true;
    frame->last_response = cycle_ - 1;
    frame_end(sequence);
  }
}

// Results

void HdrBench::take_results() {
  HdrResult result;
  while (model_.pop_result(&result)) {
    ++results_popped_;
    FrameTrack& frame = frames_[result.sequence];
    if (!frame.lists_known) {
      frame.reads = result.reads;
      frame.writes = result.writes;
      frame.lists_known = true;
    }
    note("model: frame %u (sequence %llu) exposure %u%s%s%s, buffer %u -> %u, %ux%u, output %s%s%s", result.number,
         static_cast<unsigned long long>(result.sequence), result.exposure, result.pass ? " pass" : "",
         result.restart ? " restart" : "", result.took_commit ? " commit" : "", result.read_buffer,
         result.write_buffer, result.width(), result.height(), result.out_enable ? "on" : "off",
         result.cut_by_sof ? ", cut by a start of frame" : "", result.cut_by_disable ? ", cut by the disable" : "");
    if (result.out_enable) {
      const std::vector<HdrOutBeat> beats = hdr_output_beats(result);
      for (size_t k = 0; k < beats.size(); ++k)
        want_.push_back({beats[k], result.sequence, static_cast<uint32_t>(k), k + 1 == beats.size()});
      port_geometry_.push_back({result.width(), result.height()});
    }
    frame.result = std::move(result);
    frame.result_known = true;
    check_frame_writes(frame.result.sequence);
    frame_end(frame.result.sequence);
  }
  HdrError error;
  while (model_.pop_error(&error)) note("model: error code %u recorded in frame %u", error.code, error.frame);
  compare();
}

void HdrBench::check_frame_writes(uint64_t sequence) {
  FrameTrack* frame = track(sequence);
  if (!frame || !frame->result_known || frame->writes_checked || !frame->lists_known) return;
  uint64_t words = 0;
  for (const HdrBurst& burst : frame->writes) words += burst.words;
  if (frame->written.size() < words) return;
  frame->writes_checked = true;

  // Every bus word of the state buffer as the model writes it
  const std::vector<HdrBusWord> expected = hdr_state_words(frame->result);
  const HdrResult& result = frame->result;
  const uint32_t row_words = result.set.row_words();
  uint32_t reported = 0;
  if (expected.size() != frame->written.size())
    fail("frame %u wrote %zu bus words, the model %zu", result.number, frame->written.size(), expected.size());
  for (size_t k = 0; k < std::min(expected.size(), frame->written.size()); ++k) {
    const HdrBusWord& want = expected[k];
    const WrittenWord& got = frame->written[k];
    ++words_compared_;
    std::string problem;
    char text[300];
    const uint32_t row = static_cast<uint32_t>(k / row_words);
    const uint32_t column = static_cast<uint32_t>(k % row_words);
    if (got.address != want.address || got.strobe != want.strobe) {
      std::snprintf(text, sizeof(text), "word %u of row %u at 0x%010llx with wstrb 0x%08x, expected 0x%010llx with 0x%08x",
                    column, row, static_cast<unsigned long long>(got.address), got.strobe,
                    static_cast<unsigned long long>(want.address), want.strobe);
      problem = text;
    }
    for (uint32_t lane = 0; lane < 8 && problem.empty(); ++lane) {
      if ((want.strobe >> (4 * lane) & 0xF) == 0) continue;
      if (got.data[lane] != want.data[lane]) {
        const uint32_t x = 8 * column + lane;
        const size_t pixel = static_cast<size_t>(row) * result.width() + x;
        std::snprintf(text, sizeof(text),
                      "state of pixel (%u, %u): 0x%08x, expected 0x%08x (old 0x%08x, merge row %u, moved %u)", x, row,
                      got.data[lane], want.data[lane], pixel < result.old_state.size() ? result.old_state[pixel] : 0,
                      pixel < result.merge_row.size() ? result.merge_row[pixel] : 0,
                      pixel < result.moved.size() ? result.moved[pixel] : 0);
        problem = text;
      }
    }
    if (!problem.empty()) {
      ++mismatches_;
      if (++reported <= kMaxReports) fail("state buffer of frame %u: %s", result.number, problem.c_str());
      else ++failures_;
    }
  }
  ++frames_checked_;
  frame->written.clear();
  frame->written.shrink_to_fit();
}

void HdrBench::frame_end(uint64_t sequence) {
  (void)sequence;

  // FRAME_DONE comes in frame order, so settle the frames from the oldest
  for (;;) {
    const uint64_t next = frames_done_;
    FrameTrack* frame = track(next);
    if (!frame || !frame->result_known || !frame->responses_done) return;
    uint64_t end = frame->last_response;
    if (frame->result.out_enable) {
      if (!frame->output_done) return;
      end = std::max(end, frame->last_output);
    } else if (next > 0) {
      end = std::max(end, last_done_cycle_ + 1);
    }
    frame->done_known = true;
    frame->done_cycle = end;
    last_done_cycle_ = end;
    ++frames_done_;
    frame_end_cycles_.push_back(end);
    frame_end_buffers_.push_back(frame->result.write_buffer);
    irq_waits_.push_back(end);

    // Measure the line period from the first beats of consecutive lines
    if (!frame->accepted.empty()) {
      const uint32_t beats = frame->result.width() / 4;
      for (uint32_t line = 1; line < frame->result.height(); ++line) {
        const uint64_t first = frame->accepted[static_cast<size_t>(line - 1) * beats];
        const uint64_t second = frame->accepted[static_cast<size_t>(line) * beats];
        if (first && second > first) {
          line_period_sum_ += second - first;
          ++line_period_count_;
        }
      }
    }
    if (frame->writes_checked) {
      FrameTrack kept;
      kept.lists_known = true;
      kept.result_known = true;
      kept.writes_checked = true;
      kept.responses_done = true;
      kept.output_done = true;
      kept.done_known = true;
      kept.responses = frame->responses;
      kept.read_index = frame->read_index;
      kept.write_index = frame->write_index;
      kept.result.write_buffer = frame->result.write_buffer;
      kept.result.out_enable = frame->result.out_enable;
      kept.result.number = frame->result.number;
      kept.result.set = frame->result.set;
      kept.reads.resize(frame->reads.size());
      kept.writes.resize(frame->writes.size());
      *frame = kept;
    }
  }
}

// Output port

void HdrBench::frame_accounting(const SeenBeat& seen) {
  // Count pixels and lines between start-of-frame beats, from the port alone
  auto close = [this]() {
    if (!port_frame_open_) return;
    port_frame_open_ = false;
    if (port_geometry_.empty()) {
      fail("output frame %llu has no frame of the model", static_cast<unsigned long long>(port_frames_));
    } else {
      const auto size = port_geometry_.front();
      port_geometry_.pop_front();
      if (port_pixels_ != static_cast<uint64_t>(size.first) * size.second || port_lines_ != size.second)
        fail("output frame %llu has %llu pixels in %llu lines, not %u x %u",
             static_cast<unsigned long long>(port_frames_), static_cast<unsigned long long>(port_pixels_),
             static_cast<unsigned long long>(port_lines_), size.first, size.second);
    }
    ++port_frames_;
  };
  if (seen.sof) {
    close();
    port_frame_open_ = true;
    port_pixels_ = 0;
    port_lines_ = 0;
  } else if (!port_frame_open_) {
    fail("an output beat comes outside a frame (no tuser[0] before it)");
  }
  port_pixels_ += DPL_HDR_LANES;
  port_lines_ += seen.eol;

  // Close at the frame's last line so that the check does not wait for the next frame
  if (port_frame_open_ && !port_geometry_.empty() && port_lines_ == port_geometry_.front().second && seen.eol) close();
}

void HdrBench::compare() {
  while (!want_.empty() && !seen_.empty()) {
    const WantBeat want = want_.front();
    const SeenBeat seen = seen_.front();
    want_.pop_front();
    seen_.pop_front();
    compare_beat(want, seen);
  }
}

void HdrBench::compare_beat(const WantBeat& want, const SeenBeat& seen) {
  FrameTrack* frame = track(want.sequence);
  ++beats_compared_;
  const uint32_t width = frame ? frame->result.width() : 64;
  const uint32_t line = want.index / (width / 4);
  const uint32_t first = 4 * (want.index % (width / 4));
  std::string problem;
  char text[300];
  for (uint32_t i = 0; i < DPL_HDR_LANES && problem.empty(); ++i) {
    const uint32_t expected = want.beat.data >> (16 * i) & 0xFFFF;
    const uint32_t got = seen.data >> (16 * i) & 0xFFFF;
    if (expected != got) {
      const size_t pixel = static_cast<size_t>(line) * width + first + i;
      uint32_t state = 0;
      if (frame && pixel < frame->result.state.size()) state = frame->result.state[pixel];
      std::snprintf(text, sizeof(text), "pixel (%u, %u): expected 0x%04x got 0x%04x (new state 0x%08x)", first + i,
                    line, expected, got, state);
      problem = text;
    }
  }
  if (problem.empty() && (seen.sof != want.beat.sof || seen.eol != want.beat.eol)) {
    std::snprintf(text, sizeof(text), "line %u column %u: tuser %d tlast %d, expected %d and %d", line, first, seen.sof,
                  seen.eol, want.beat.sof, want.beat.eol);
    problem = text;
  }
  if (!problem.empty()) {
    ++mismatches_;
    if (mismatches_ <= kMaxReports)
      fail("output of frame %llu (beat taken at cycle %llu): %s", static_cast<unsigned long long>(want.sequence),
           static_cast<unsigned long long>(seen.cycle), problem.c_str());
    else
      ++failures_;
  }

  // Latency of the input beat that carried these pixels
  if (frame && !frame->accepted.empty() && want.index < frame->accepted.size()) {
    const uint64_t taken = frame->accepted[want.index];
    if (taken && seen.cycle >= taken) {
      max_latency_ = std::max(max_latency_, seen.cycle - taken);
      ++latency_samples_;
    }
  }
  if (want.frame_end && frame) {
    frame->last_output = seen.cycle;
    frame->output_done = true;
    frame_end(want.sequence);
  }
}

void HdrBench::check_irq_window() {
  // Every frame's end raises irq within the window, FRAME_DONE being enabled throughout
  while (!irq_waits_.empty()) {
    const uint64_t end = irq_waits_.front();
    uint64_t delay = 0;
    for (uint64_t k = end + 1; k <= end + kIrqWindow + 1 && k < irq_trace_.size(); ++k)
      if (irq_trace_[k]) {
        delay = k - end;
        break;
      }
    if (delay == 0 && irq_trace_.size() <= end + kIrqWindow + 1) return;
    irq_waits_.pop_front();
    if (delay == 0) {
      fail("irq is not high within %llu cycles of the end of a frame (cycle %llu)",
           static_cast<unsigned long long>(kIrqWindow), static_cast<unsigned long long>(end));
      continue;
    }
    irq_delay_min_ = std::min(irq_delay_min_, delay);
    irq_delay_max_ = std::max(irq_delay_max_, delay);
  }
}

// Control interface

uint32_t HdrBench::read(uint32_t address) {
  control_.arvalid = true;
  control_.araddr = address;
  uint32_t waited = 0;
  for (;;) {
    tick();
    if (fire_.ar) break;
    if (++waited > kControlTimeout) abort_run("AXI4-Lite read of 0x%02x: address never taken", address);
  }
  read_address_cycle_ = cycle_ - 1;
  expo_at_read_ = model_.status_expo();
  control_.arvalid = false;
  for (waited = 0;;) {
    control_.rready = random_.chance(0.7);
    tick();
    if (fire_.r) break;
    if (++waited > kControlTimeout) abort_run("AXI4-Lite read of 0x%02x got no response", address);
  }
  read_data_cycle_ = cycle_ - 1;
  control_.rready = false;
  if (fire_.rresp != 0) fail("read of 0x%02x answered with response %u", address, fire_.rresp);
  return fire_.rdata;
}

void HdrBench::write(uint32_t address, uint32_t data, uint32_t strobes, bool together) {
  // Offer address and data in a random order
  const uint64_t order = together ? 0 : random_.range(0, 2);
  control_.awaddr = address;
  control_.wdata = data;
  control_.wstrb = strobes;
  control_.awvalid = order != 2;
  control_.wvalid = order != 1;
  bool address_taken = false;
  bool data_taken = false;
  uint32_t waited = 0;
  while (!address_taken || !data_taken) {
    tick();
    if (fire_.aw) {
      address_taken = true;
      control_.awvalid = false;
    }
    if (fire_.w) {
      data_taken = true;
      control_.wvalid = false;
    }
    if (address_taken && !data_taken) control_.wvalid = true;
    if (data_taken && !address_taken) control_.awvalid = true;
    if (++waited > kControlTimeout) abort_run("AXI4-Lite write of 0x%02x never taken", address);
  }
  for (waited = 0;;) {
    control_.bready = random_.chance(0.7);
    tick();
    if (fire_.b) break;
    if (++waited > kControlTimeout) abort_run("AXI4-Lite write of 0x%02x got no response", address);
  }
  write_done_cycle_ = cycle_ - 1;
  control_.bready = false;
  if (fire_.bresp != 0) fail("write of 0x%02x answered with response %u", address, fire_.bresp);
}

void HdrBench::write_shadow(uint32_t address, uint32_t data, uint32_t strobes) { write(address, data, strobes); }

// Firmware

void HdrBench::reset_block(uint32_t cycles) {
  // Offer every control request and a beat during the reset; none may be taken
  reset_n_ = false;
  control_ = ControlPins();
  control_.arvalid = control_.awvalid = control_.wvalid = true;
  control_.araddr = DPL_HDR_CTRL;
  control_.awaddr = DPL_HDR_CTRL;
  control_.wdata = DPL_HDR_CTRL_ENABLE;
  memory_->reset();
  source_.force_beat();
  for (uint32_t k = 0; k < cycles; ++k) tick();
  control_ = ControlPins();

  // Restart every model with the block
  model_.reset();
  shadow_ = HdrSet();
  enabled_ = false;
  out_enabled_ = true;
  pending_write_ = PendingWrite();
  ready_write_ = PendingWrite();
  write_ready_ = false;
  deferred_.clear();
  seen_now_ = 0;
  takes_now_ = 0;
  drops_now_ = 0;
  want_.clear();
  seen_.clear();
  frames_.clear();
  read_sequence_ = 0;
  write_sequence_ = 0;
  port_frame_open_ = false;
  port_geometry_.clear();
  frames_done_total_ += frames_done_;
  frames_done_ = 0;
  frame_end_cycles_.clear();
  frame_end_buffers_.clear();
  irq_waits_.clear();
  last_done_cycle_ = 0;
  clear_taken_cycle_ = 0;
  clear_done_cycle_ = 0;
  done_seen_ = geom_seen_ = mem_seen_ = tag_seen_ = commits_seen_ = 0;
  source_.force_beat();
  first_access();
}

void HdrBench::first_access() {
  // Read STATUS, write IRQ_ENABLE and offer a beat in the first cycle out of reset
  reset_n_ = true;
  control_.arvalid = true;
  control_.araddr = DPL_HDR_STATUS;
  control_.awvalid = true;
  control_.awaddr = DPL_HDR_IRQ_ENABLE;
  control_.wvalid = true;
  control_.wdata = DPL_HDR_IRQ_ALL;
  control_.wstrb = 0xF;
  const bool offered = source_.presenting();
  tick();
  if (!fire_.ar || !fire_.aw || !fire_.w || !fire_.video_ready || !offered)
    fail("a port is not ready in the first cycle after reset (ar %d aw %d w %d tready %d, beat offered %d)", fire_.ar,
         fire_.aw, fire_.w, fire_.video_ready, offered);
  if (fire_.ar) control_.arvalid = false;
  if (fire_.aw) control_.awvalid = false;
  if (fire_.w) control_.wvalid = false;
  bool read_done = false;
  bool write_done = false;
  uint32_t waited = 0;
  while (!read_done || !write_done) {
    control_.rready = !read_done && !control_.arvalid;
    control_.bready = !write_done && !control_.awvalid && !control_.wvalid;
    tick();
    if (fire_.ar) control_.arvalid = false;
    if (fire_.aw) control_.awvalid = false;
    if (fire_.w) control_.wvalid = false;
    if (fire_.r) {
      read_done = true;
      if (fire_.rdata != DPL_HDR_STATUS_RESET)
        fail("STATUS read in the first cycle after reset is 0x%08x, not 0x%08x", fire_.rdata, DPL_HDR_STATUS_RESET);
    }
    if (fire_.b) write_done = true;
    if (++waited > kControlTimeout) abort_run("the first access after reset got no response");
  }
  control_ = ControlPins();
}

void HdrBench::check_registers() {
  // Identification, read-only registers and unmapped addresses
  if (read(DPL_HDR_ID) != DPL_HDR_ID_VALUE) fail("ID reads 0x%08x", fire_.rdata);
  if (read(DPL_HDR_VERSION) != DPL_HDR_VERSION_VALUE) fail("VERSION reads 0x%08x", fire_.rdata);
  write(DPL_HDR_ID, 0);
  write(DPL_HDR_VERSION, ~DPL_HDR_VERSION_VALUE);
  write(DPL_HDR_STATUS, 0);
  write(DPL_HDR_FRAME_COUNT, 0xFFFF);
  write(DPL_HDR_ERR_FIRST, 0xFFFFFFFF);
  if (read(DPL_HDR_ID) != DPL_HDR_ID_VALUE) fail("ID reads 0x%08x after a write", fire_.rdata);
  if (read(DPL_HDR_VERSION) != DPL_HDR_VERSION_VALUE) fail("VERSION reads 0x%08x after a write", fire_.rdata);
  if (read(DPL_HDR_COMMIT) != 0) fail("COMMIT, which is write-only, reads 0x%08x", fire_.rdata);
  const uint32_t unmapped[] = {0x28, 0x2C, 0x3C, 0xC0, 0xFC};
  for (uint32_t address : unmapped) {
    write(address, 0xFFFFFFFF);
    const uint32_t value = read(address);
    if (value != 0) fail("unmapped address 0x%02x reads 0x%08x", address, value);
  }

  // An address with its low bits set is unmapped, even inside a register
  write(DPL_HDR_GEOM | 1, 0x12345678);
  if (read(DPL_HDR_GEOM | 2) != 0) fail("address 0x%02x reads 0x%08x", DPL_HDR_GEOM | 2, fire_.rdata);
  if (read(DPL_HDR_GEOM) != DPL_HDR_GEOM_RESET) fail("GEOM reads 0x%08x after a write to 0x41", fire_.rdata);

  // Reset values
  HdrSet defaults;
  const struct {
    uint32_t address;
    uint32_t value;
  } kResets[] = {{DPL_HDR_CTRL, DPL_HDR_CTRL_RESET},  {DPL_HDR_STATUS, DPL_HDR_STATUS_RESET},
                 {DPL_HDR_IRQ_STATUS, 0},              {DPL_HDR_IRQ_ENABLE, DPL_HDR_IRQ_ALL},
                 {DPL_HDR_ERR, 0},                     {DPL_HDR_ERR_FIRST, 0},
                 {DPL_HDR_FRAME_COUNT, 0}};
  for (const auto& entry : kResets) {
    const uint32_t value = read(entry.address);
    if (value != entry.value) fail("register 0x%02x reads 0x%08x after reset, not 0x%08x", entry.address, value, entry.value);
  }
  for (uint32_t address : kShadowAddresses) {
    const uint32_t value = read(address);
    if (value != shadow_value(defaults, address))
      fail("register 0x%02x reads 0x%08x after reset, not 0x%08x", address, value, shadow_value(defaults, address));
  }

  // Reserved bits and byte strobes of the shadow set
  for (uint32_t address : kShadowAddresses) {
    write_shadow(address, 0xFFFFFFFF);
    uint32_t value = read(address);
    if (value != shadow_value(shadow_, address))
      fail("register 0x%02x reads 0x%08x after writing all ones, not 0x%08x", address, value,
           shadow_value(shadow_, address));
    const uint32_t strobes = static_cast<uint32_t>(random_.range(0, 15));
    write_shadow(address, 0, strobes);
    value = read(address);
    if (value != shadow_value(shadow_, address))
      fail("register 0x%02x reads 0x%08x after a write with strobes 0x%x, not 0x%08x", address, value, strobes,
           shadow_value(shadow_, address));
  }
  write(DPL_HDR_CTRL, 0xFFFFFFFC);
  if (read(DPL_HDR_CTRL) != 0) fail("CTRL reads 0x%08x after writing reserved bits only", fire_.rdata);
  write(DPL_HDR_CTRL, DPL_HDR_CTRL_OUT_ENABLE);
  write(DPL_HDR_IRQ_ENABLE, 0, 0x0);
  if (read(DPL_HDR_IRQ_ENABLE) != DPL_HDR_IRQ_ALL) fail("IRQ_ENABLE changed by a write without strobes");
  write(DPL_HDR_COMMIT, DPL_HDR_COMMIT_GO, 0xE);
  if (read(DPL_HDR_STATUS) != DPL_HDR_STATUS_RESET)
    fail("STATUS reads 0x%08x after a COMMIT write without the strobe of GO", fire_.rdata);
}

void HdrBench::program(const HdrSet& set) {
  // Write each register of the set, some as two halves under byte strobes
  for (uint32_t address : kShadowAddresses) {
    const uint32_t value = shadow_value(set, address);
    if (random_.chance(0.25)) {
      write_shadow(address, value, 0x3);
      write_shadow(address, value, 0xC);
    } else {
      write_shadow(address, value);
    }
  }
}

void HdrBench::commit(const HdrSet& set, const char* why) {
  // Keep the next start of frame on the source until the commit is pending
  const bool held = source_.held();
  source_.set_hold_sof(true);
  uint64_t waited = 0;
  while (!deferred_.empty()) {
    tick();
    if (++waited > options_.watchdog) abort_run("a start of frame was never handled");
  }
  for (uint32_t address : kShadowAddresses)
    if (shadow_value(shadow_, address) != shadow_value(set, address)) write_shadow(address, shadow_value(set, address));
  write(DPL_HDR_COMMIT, DPL_HDR_COMMIT_GO);
  ++commits_;
  const uint32_t status = read(DPL_HDR_STATUS);
  if (!(status & DPL_HDR_STATUS_PENDING) && model_.pending())
    fail("STATUS reads 0x%08x after COMMIT, without PENDING", status);
  source_set_ = set;
  source_.set_geometry(set.width(), set.height());
  note("commit %s: GEOM 0x%08x FORMAT 0x%02x EXPO 0x%08x OUT 0x%03x STRIDE 0x%04x RING %u", why, set.geom, set.format,
       set.expo, set.out, set.state_stride, set.ring());
  source_.set_hold_sof(false);
  source_.set_hold(held);
}

HdrSet HdrBench::changed_set(const HdrSet& from, const std::string& kind) {
  HdrSet set = from;

  // Every change draws new gains and output settings, which force no restart
  for (uint32_t e = 0; e < 4; ++e)
    set.write(DPL_HDR_GAIN(e), static_cast<uint32_t>(random_.range(0x100, e == 0 ? 0x200 : 0x4000)));
  set.write(DPL_HDR_OUT, static_cast<uint32_t>(random_.range(0, 15)) | (random_.chance(0.5) ? DPL_HDR_OUT_WIDE : 0));
  set.write(DPL_HDR_EXPO, (set.expo & ~DPL_HDR_EXPO_C_MAX_MASK) |
                              static_cast<uint32_t>(random_.range(0, 63)) << DPL_HDR_EXPO_C_MAX_SHIFT);
  if (kind == "geom") {
    uint32_t lines = options_.early_height;
    if (lines == 0) lines = from.height() + 5 <= 8192 ? from.height() + 5 : from.height() - 5;
    uint32_t width = from.width() + 4 <= 5376 ? from.width() + 4 : from.width() - 4;
    set.write(DPL_HDR_GEOM, width | lines << DPL_HDR_GEOM_HEIGHT_SHIFT);
    const uint64_t stride = 32ull * ((width + 7) / 8) + 96;
    set.write(DPL_HDR_STATE_STRIDE, static_cast<uint32_t>(stride));
    set.write(DPL_HDR_STATE_PITCH, static_cast<uint32_t>(((stride * lines + 4095) & ~4095ull) + 0x1A0));
  } else if (kind == "layout") {
    set.write(DPL_HDR_STATE_RING, from.ring() == 3 ? 2 : 3);
    set.write(DPL_HDR_STATE_BASE_LO, static_cast<uint32_t>(from.base() + 0x40));
  } else if (kind == "restart") {
    set.write(DPL_HDR_EXPO, set.expo | DPL_HDR_EXPO_RESTART);
  } else if (kind == "expo") {
    const uint32_t count = options_.early_count ? options_.early_count : from.count() % 4 + 1;
    set.write(DPL_HDR_EXPO, (set.expo & ~DPL_HDR_EXPO_COUNT_MASK) | count);
  } else if (kind == "sync") {
    const uint32_t first = (from.first() + 2) % 4;
    set.write(DPL_HDR_EXPO, (set.expo & ~DPL_HDR_EXPO_FIRST_MASK) | first << DPL_HDR_EXPO_FIRST_SHIFT |
                                DPL_HDR_EXPO_SYNC);
  } else if (kind == "phase") {
    set.write(DPL_HDR_FORMAT, set.format ^ (DPL_HDR_FORMAT_PHASE_X | DPL_HDR_FORMAT_PHASE_Y));
  } else if (kind == "early") {
    // A new exposure count and a new height, as an early start of frame meets them
    const uint32_t count = options_.early_count ? options_.early_count : from.count() % 4 + 1;
    set.write(DPL_HDR_EXPO, (set.expo & ~DPL_HDR_EXPO_COUNT_MASK) | count);
    uint32_t lines = options_.early_height;
    if (lines == 0) lines = from.height() + 5 <= 8192 ? from.height() + 5 : from.height() - 5;
    set.write(DPL_HDR_GEOM, from.width() | lines << DPL_HDR_GEOM_HEIGHT_SHIFT);
    const uint64_t stride = from.stride();
    if (stride * lines > from.pitch())
      set.write(DPL_HDR_STATE_PITCH, static_cast<uint32_t>(((stride * lines + 4095) & ~4095ull) + 0x1A0));
  }
  return set;
}

void HdrBench::quiesce() {
  // Stop the source and run until the input slice must be empty, with memory quiet and the output ready
  source_.set_hold(true);
  uint64_t waited = 0;
  while (source_.presenting()) {
    tick();
    if (++waited > options_.watchdog) abort_run("the beat on the bus was never taken");
  }
  force_ready_ = true;
  const uint64_t least = source_set_.width() / 4 + 512;
  uint64_t quiet = 0;
  for (uint64_t k = 0; k < least || quiet < 64; ++k) {
    tick();
    quiet = memory_->reads_outstanding() == 0 && memory_->writes_outstanding() == 0 ? quiet + 1 : 0;
    if (k > options_.watchdog) abort_run("memory never went quiet while the source was held");
  }
  force_ready_ = false;
}

void HdrBench::set_ctrl(bool enable, bool out_enable) {
  write(DPL_HDR_CTRL, (enable ? DPL_HDR_CTRL_ENABLE : 0) | (out_enable ? DPL_HDR_CTRL_OUT_ENABLE : 0));
  const uint32_t control = read(DPL_HDR_CTRL);
  const uint32_t expected = (enable ? DPL_HDR_CTRL_ENABLE : 0u) | (out_enable ? DPL_HDR_CTRL_OUT_ENABLE : 0u);
  if (control != expected) fail("CTRL reads 0x%08x after writing 0x%x", control, expected);
  note("CTRL ENABLE %d OUT_ENABLE %d", enable, out_enable);
}

void HdrBench::handle_irq() {
  in_handler_ = true;
  const uint32_t status = read(DPL_HDR_IRQ_STATUS);
  const uint64_t asked = read_address_cycle_;
  if ((status & DPL_HDR_IRQ_ALL) == 0) {
    if (++empty_handlers_ > 2) {
      fail("irq stays high while IRQ_STATUS reads 0x%08x", status);
      in_handler_ = false;
      abort_run("irq stuck high");
    }
  } else {
    empty_handlers_ = 0;
  }
  if (status & ~DPL_HDR_IRQ_ALL) fail("IRQ_STATUS reserved bits read 0x%08x", status);

  // FRAME_DONE follows the end of frames
  const bool ended = !frame_end_cycles_.empty();
  const uint64_t last_end = ended ? frame_end_cycles_.back() : 0;
  if (status & DPL_HDR_IRQ_FRAME_DONE) {
    ++done_seen_;
    if (!ended || last_end + kIrqWindow < clear_taken_cycle_ || done_seen_ > frames_done_)
      fail("FRAME_DONE is set with no frame ended since it was cleared");
  } else if (ended && last_end > clear_done_cycle_ && last_end + kIrqWindow < asked) {
    fail("FRAME_DONE is clear although a frame ended at cycle %llu", static_cast<unsigned long long>(last_end));
  }

  // Each other bit needs an event of its kind, and a bit that a sweep owns is left to the sweep
  const uint32_t handled = status & ~irq_owned_;
  uint64_t geometry = 0;
  for (uint32_t code = 1; code <= 6; ++code) geometry += model_.error_count(code);
  if (handled & DPL_HDR_IRQ_GEOM_ERR && ++geom_seen_ > geometry)
    fail("GEOM_ERR is set more often (%llu) than geometry errors were recorded (%llu)",
         static_cast<unsigned long long>(geom_seen_), static_cast<unsigned long long>(geometry));
  const uint64_t memory_errors = model_.error_count(7) + model_.error_count(8);
  if (handled & DPL_HDR_IRQ_MEM_ERR && ++mem_seen_ > memory_errors)
    fail("MEM_ERR is set more often (%llu) than error responses were taken (%llu)",
         static_cast<unsigned long long>(mem_seen_), static_cast<unsigned long long>(memory_errors));
  if (handled & DPL_HDR_IRQ_TAG_ERR && ++tag_seen_ > model_.error_count(9))
    fail("TAG_ERR is set more often (%llu) than bad tags were recorded (%llu)",
         static_cast<unsigned long long>(tag_seen_), static_cast<unsigned long long>(model_.error_count(9)));
  if (handled & DPL_HDR_IRQ_COMMIT_TAKEN && ++commits_seen_ > model_.commits_taken())
    fail("COMMIT_TAKEN is set more often (%llu) than frames took a commit (%llu)",
         static_cast<unsigned long long>(commits_seen_), static_cast<unsigned long long>(model_.commits_taken()));

  // Clear what was read
  write(DPL_HDR_IRQ_STATUS, handled);
  if (status & DPL_HDR_IRQ_FRAME_DONE) {
    clear_taken_cycle_ = write_taken_cycle_;
    clear_done_cycle_ = write_done_cycle_;
  }

  // Check the frames done, the buffer of the last of them and the exposure of the last frame handled
  const uint32_t state = read(DPL_HDR_STATUS);
  const uint32_t frames = state >> DPL_HDR_STATUS_FRAME_SHIFT;
  uint64_t low = 0;
  uint64_t high = 0;
  for (uint64_t end : frame_end_cycles_) {
    low += end + kIrqWindow < asked;
    high += end < read_data_cycle_;
  }
  const uint64_t done = low + ((frames - low) & 0xFFFF);
  if (((frames - low) & 0xFFFF) > high - low) {
    fail("STATUS.FRAME reads %u while %llu to %llu frames are done since reset", frames,
         static_cast<unsigned long long>(low), static_cast<unsigned long long>(high));
  } else if (done > 0) {
    const uint32_t buffer = frame_end_buffers_[done - 1];
    const uint32_t shown = (state & DPL_HDR_STATUS_BUFFER_MASK) >> DPL_HDR_STATUS_BUFFER_SHIFT;
    if (shown != buffer || !(state & DPL_HDR_STATUS_BUFFER_VALID))
      fail("STATUS reads 0x%08x after %llu frames done; the last wrote buffer %u", state,
           static_cast<unsigned long long>(done), buffer);
  }
  const uint32_t expo = (state & DPL_HDR_STATUS_EXPO_MASK) >> DPL_HDR_STATUS_EXPO_SHIFT;
  if (expo != expo_at_read_ && expo != model_.status_expo())
    fail("STATUS.EXPO reads %u, the model %u", expo, model_.status_expo());

  // An error shows in ERR, and the first one in ERR_FIRST
  if (handled & (DPL_HDR_IRQ_GEOM_ERR | DPL_HDR_IRQ_MEM_ERR | DPL_HDR_IRQ_TAG_ERR)) {
    const uint32_t err = read(DPL_HDR_ERR);
    if (err & ~model_.err_bits()) fail("ERR reads 0x%03x, the model has recorded 0x%03x", err, model_.err_bits());
    if (err == 0 && !err_written_) fail("an error bit of IRQ_STATUS is set with ERR reading 0");
    err_written_ = false;
    const uint32_t first = read(DPL_HDR_ERR_FIRST);
    if (first != model_.err_first())
      fail("ERR_FIRST reads 0x%08x, the model 0x%08x (code %u of frame %u)", first, model_.err_first(),
           model_.err_first() & DPL_HDR_ERR_FIRST_CODE_MASK, model_.err_first() >> DPL_HDR_ERR_FIRST_FRAME_SHIFT);
  }
  in_handler_ = false;
}

void HdrBench::wait_idle(const char* why) {
  const uint64_t start = cycle_;
  const uint64_t limit = 8ull * source_set_.width() + options_.watchdog;
  for (;;) {
    const uint32_t status = read(DPL_HDR_STATUS);
    if (status & DPL_HDR_STATUS_IDLE) return;
    if (last_irq_ && !in_handler_) handle_irq();
    if (cycle_ - start > limit) {
      fail("STATUS.IDLE is still 0 (0x%08x) %llu cycles after %s", status, static_cast<unsigned long long>(limit), why);
      return;
    }
  }
}

// Mid-run events

void HdrBench::events() {
  // Re-enable before the next frame after a disable
  if (reenable_pending_ && source_.waiting_at_start()) {
    reenable_pending_ = false;
    quiesce();
    set_ctrl(true, out_enabled_);
    source_.set_hold_sof(false);
    source_.set_hold(false);
    return;
  }
  if (reset_at_cycle_ >= 0 && cycle_ >= static_cast<uint64_t>(reset_at_cycle_)) {
    reset_at_cycle_ = -1;
    do_reset();
    return;
  }
  switch (options_.event) {
    case HdrEvent::commit_sweep: sweep_commit(); return;
    case HdrEvent::err_sweep: sweep_err(); return;
    case HdrEvent::second_commit_sweep: sweep_second_commit(); return;
    case HdrEvent::shadow_sweep: sweep_shadow(); return;
    case HdrEvent::disable_sweep:
    case HdrEvent::enable_sweep: sweep_enable(); return;
    case HdrEvent::tag_commit_sweep: sweep_tag_commit(); return;
    case HdrEvent::read_write_sweep: return;
    default: break;
  }
  if (event_done_ || (options_.event == HdrEvent::none && options_.reset == HdrReset::none)) return;

  const CpdInBeat& beat = source_.beat();
  const bool on_bus = source_.presenting() && !beat.filler;
  const uint32_t frame = options_.event_frame;

  // Give the OUT_ENABLE toggle back in the middle of the last frame with the output off
  if (out_restore_pending_) {
    if (on_bus && beat.frame == frame + options_.out_off_frames && beat.line >= beat.height / 2) {
      out_restore_pending_ = false;
      event_done_ = true;
      set_ctrl(true, true);
    }
    return;
  }

  // Reset during the flush: a little after the frame's last beat is taken
  if (options_.reset == HdrReset::flush) {
    if (on_bus && beat.frame == frame && beat.last_of_frame) {
      source_.set_hold_sof(true);
      while (source_.presenting()) tick();
      event_done_ = true;
      reset_at_cycle_ = static_cast<int64_t>(cycle_ + random_.range(1, source_set_.width() / 4 + 200));
    }
    return;
  }

  uint32_t line = beat.height / 2;
  if (options_.event == HdrEvent::early_commit)
    line = options_.fault_line >= 0 ? static_cast<uint32_t>(options_.fault_line) - 1 : beat.height / 2 - 1;
  if (!(on_bus && beat.frame == frame && beat.line >= line)) return;
  event_done_ = true;

  switch (options_.event) {
    case HdrEvent::early_commit:
      commit(changed_set(source_set_, "early"), "before an early start of frame");
      break;
    case HdrEvent::commit:
      commit(changed_set(source_set_, options_.commit_kind), ("of a " + options_.commit_kind + " change").c_str());
      break;
    case HdrEvent::disable_mid: {
      // The padded frame leaves without further input
      source_.set_hold_sof(true);
      quiesce();
      set_ctrl(false, out_enabled_);
      wait_idle("the disable");
      source_.set_hold(false);
      reenable_pending_ = true;
      break;
    }
    case HdrEvent::enable_mid:
      set_ctrl(true, out_enabled_);
      break;
    case HdrEvent::out_toggle:
      set_ctrl(true, false);
      out_restore_pending_ = true;
      event_done_ = false;
      break;
    default:
      if (options_.reset == HdrReset::mid) {
        // Wait, within a line or two, for reads and writes to be outstanding together
        const uint64_t limit = cycle_ + 2ull * source_set_.width();
        while (cycle_ < limit && !(memory_->reads_outstanding() > 0 && memory_->writes_outstanding() > 0)) tick();
        note("reset with %u reads and %u writes outstanding", memory_->reads_outstanding(),
             memory_->writes_outstanding());
        do_reset();
      }
      break;
  }
}

void HdrBench::do_reset() {
  const uint32_t cycles = options_.reset_cycles ? options_.reset_cycles : static_cast<uint32_t>(random_.range(2, 8));
  note("reset for %u cycles, with %u reads and %u writes outstanding and %zu output beats still expected", cycles,
       memory_->reads_outstanding(), memory_->writes_outstanding(), want_.size());
  ++resets_;

  // Drop the rest of the frame on the bus and send at least one whole frame after the reset
  source_.cut_frame();
  if (!source_.frames_left()) source_.add_frames(1);
  source_.set_hold_sof(true);
  reset_block(cycles);

  program(source_set_);
  commit(source_set_, "after the reset");
  source_.set_hold_sof(true);
  set_ctrl(true, options_.out_enable);
  source_.set_hold_sof(false);
}

// Run

void HdrBench::drain() {
  // Wait for every frame to be done, then make sure nothing further comes
  source_.set_hold(false);
  source_.set_hold_sof(false);
  while (!source_.done() || !deferred_.empty() || !want_.empty() || model_.frames_in_flight() > 0 ||
         frames_done_ < model_.frames_started()) {
    tick();
    if (last_irq_ && !in_handler_) handle_irq();
  }
  const uint64_t extra = source_set_.width() + 400;
  for (uint64_t k = 0; k < extra; ++k) tick();
  if (!seen_.empty())
    fail("%zu output beats came beyond the model's frames (first taken at cycle %llu)", seen_.size(),
         static_cast<unsigned long long>(seen_.front().cycle));
  if (port_frame_open_)
    fail("the last output frame has %llu pixels in %llu lines, short of its size",
         static_cast<unsigned long long>(port_pixels_), static_cast<unsigned long long>(port_lines_));
  if (memory_->reads_outstanding() || memory_->writes_outstanding())
    fail("%u reads and %u writes are outstanding at the end", memory_->reads_outstanding(),
         memory_->writes_outstanding());
  for (const auto& entry : frames_) {
    const FrameTrack& frame = entry.second;
    if (!frame.writes_checked)
      fail("the state buffer of frame sequence %llu was never completely written (%zu words)",
           static_cast<unsigned long long>(entry.first), frame.written.size());
    if (frame.read_index != frame.reads.size())
      fail("frame sequence %llu read %u of its %zu bursts", static_cast<unsigned long long>(entry.first),
           frame.read_index, frame.reads.size());
  }
  wait_idle("the last frame");
}

void HdrBench::final_checks() {
  const uint32_t status = read(DPL_HDR_STATUS);
  uint32_t expected = DPL_HDR_STATUS_IDLE | (model_.pending() ? DPL_HDR_STATUS_PENDING : 0) |
                      model_.status_expo() << DPL_HDR_STATUS_EXPO_SHIFT |
                      static_cast<uint32_t>(frames_done_ & 0xFFFF) << DPL_HDR_STATUS_FRAME_SHIFT;
  if (!frame_end_buffers_.empty())
    expected |= DPL_HDR_STATUS_BUFFER_VALID | frame_end_buffers_.back() << DPL_HDR_STATUS_BUFFER_SHIFT;
  if (status != expected) fail("STATUS reads 0x%08x at the end, not 0x%08x", status, expected);
  const uint32_t count = read(DPL_HDR_FRAME_COUNT);
  if (count != model_.frame_count()) fail("FRAME_COUNT reads %u at the end, not %u", count, model_.frame_count());
  const uint32_t err = read(DPL_HDR_ERR);
  if (err != model_.err_bits()) fail("ERR reads 0x%03x at the end, not 0x%03x", err, model_.err_bits());
  const uint32_t first = read(DPL_HDR_ERR_FIRST);
  if (first != model_.err_first()) fail("ERR_FIRST reads 0x%08x at the end, not 0x%08x", first, model_.err_first());
  note("end: STATUS 0x%08x FRAME_COUNT %u ERR 0x%03x ERR_FIRST 0x%08x", status, count, err, first);
  if (frames_done_ != model_.frames_started())
    fail("%llu frames raised FRAME_DONE of %llu handled", static_cast<unsigned long long>(frames_done_),
         static_cast<unsigned long long>(model_.frames_started()));

  // Interrupt bits of the events since the last clear
  const uint32_t irq_status = read(DPL_HDR_IRQ_STATUS);
  const bool ended = !frame_end_cycles_.empty();
  const uint64_t last_end = ended ? frame_end_cycles_.back() : 0;
  const bool done = irq_status & DPL_HDR_IRQ_FRAME_DONE;
  if (ended && last_end > clear_done_cycle_ && !done)
    fail("IRQ_STATUS reads 0x%x at the end, without FRAME_DONE of the last frame", irq_status);
  if (done && (!ended || last_end + kIrqWindow < clear_taken_cycle_))
    fail("IRQ_STATUS reads 0x%x at the end, FRAME_DONE without a frame since the last clear", irq_status);
  uint64_t geometry = 0;
  for (uint32_t code = 1; code <= 6; ++code) geometry += model_.error_count(code);
  const uint64_t geom_shown = geom_seen_ + ((irq_status & DPL_HDR_IRQ_GEOM_ERR) ? 1 : 0);
  if (geom_shown > geometry || (geometry > 0 && geom_shown == 0))
    fail("GEOM_ERR was seen %llu times for %llu geometry errors", static_cast<unsigned long long>(geom_shown),
         static_cast<unsigned long long>(geometry));
  const uint64_t memory_errors = model_.error_count(7) + model_.error_count(8);
  const uint64_t mem_shown = mem_seen_ + ((irq_status & DPL_HDR_IRQ_MEM_ERR) ? 1 : 0);
  if (mem_shown > memory_errors || (memory_errors > 0 && mem_shown == 0))
    fail("MEM_ERR was seen %llu times for %llu error responses", static_cast<unsigned long long>(mem_shown),
         static_cast<unsigned long long>(memory_errors));
  const uint64_t tag_shown = tag_seen_ + ((irq_status & DPL_HDR_IRQ_TAG_ERR) ? 1 : 0);
  if (tag_shown > model_.error_count(9) || (model_.error_count(9) > 0 && tag_shown == 0))
    fail("TAG_ERR was seen %llu times for %llu bad tags", static_cast<unsigned long long>(tag_shown),
         static_cast<unsigned long long>(model_.error_count(9)));
  const uint64_t commits_shown = commits_seen_ + ((irq_status & DPL_HDR_IRQ_COMMIT_TAKEN) ? 1 : 0);
  if (commits_shown > model_.commits_taken() || (model_.commits_taken() > 0 && commits_shown == 0))
    fail("COMMIT_TAKEN was seen %llu times for %llu commits taken", static_cast<unsigned long long>(commits_shown),
         static_cast<unsigned long long>(model_.commits_taken()));

  // Mask the bits still set, then unmask them, and see irq follow
  if (irq_status & DPL_HDR_IRQ_ALL) {
    write(DPL_HDR_IRQ_ENABLE, 0);
    for (int k = 0; k < 3; ++k) tick();
    if (last_irq_) fail("irq is high with IRQ_ENABLE 0 (IRQ_STATUS 0x%x)", irq_status);
    write(DPL_HDR_IRQ_ENABLE, irq_status & DPL_HDR_IRQ_ALL);
    for (int k = 0; k < 3; ++k) tick();
    if (!last_irq_) fail("irq is low with IRQ_STATUS and IRQ_ENABLE 0x%x", irq_status & DPL_HDR_IRQ_ALL);
    write(DPL_HDR_IRQ_ENABLE, DPL_HDR_IRQ_ALL);
  }

  // Clear everything and see irq fall
  write(DPL_HDR_ERR, DPL_HDR_ERR_ALL);
  write(DPL_HDR_IRQ_STATUS, DPL_HDR_IRQ_ALL);
  if (read(DPL_HDR_ERR) != 0) fail("ERR reads 0x%03x after clearing every bit", fire_.rdata);
  if (read(DPL_HDR_ERR_FIRST) != model_.err_first())
    fail("ERR_FIRST reads 0x%08x after clearing ERR, not 0x%08x", fire_.rdata, model_.err_first());
  if (read(DPL_HDR_IRQ_STATUS) != 0) fail("IRQ_STATUS reads 0x%x after clearing every bit", fire_.rdata);
  for (int k = 0; k < 4; ++k) tick();
  if (last_irq_) fail("irq is high with IRQ_STATUS clear");
  if (read(DPL_HDR_ID) != DPL_HDR_ID_VALUE) fail("ID reads 0x%08x at the end", fire_.rdata);
}

void HdrBench::report_measurements() {
  std::printf("dpl_hdr_tb: %llu frames done, %llu output beats and %llu state words compared in %llu frames, %llu "
              "mismatches, %u commits, %u resets\n",
              static_cast<unsigned long long>(frames_done_total_ + frames_done_),
              static_cast<unsigned long long>(beats_compared_), static_cast<unsigned long long>(words_compared_),
              static_cast<unsigned long long>(frames_checked_), static_cast<unsigned long long>(mismatches_), commits_,
              resets_);
  std::printf("dpl_hdr_tb: memory took %llu read and %llu write bursts, at most %u and %u outstanding, %llu long "
              "stalls\n",
              static_cast<unsigned long long>(memory_->read_bursts()),
              static_cast<unsigned long long>(memory_->write_bursts()), memory_->max_reads(), memory_->max_writes(),
              static_cast<unsigned long long>(memory_->stall_count()));
  if (irq_delay_max_ > 0)
    std::printf("dpl_hdr_tb: irq high %llu to %llu cycles after a frame's end\n",
                static_cast<unsigned long long>(irq_delay_min_), static_cast<unsigned long long>(irq_delay_max_));
  report_sweep();

  // Input acceptance of the restart frame and of the steady frames after it
  uint64_t valid[2] = {0, 0};
  uint64_t accepted[2] = {0, 0};
  for (const auto& entry : accept_by_frame_) {
    const int kind = entry.first == 0 ? 0 : 1;
    valid[kind] += entry.second.first;
    accepted[kind] += entry.second.second;
  }
  const char* const kKinds[2] = {"restart frame", "steady frames"};
  for (int kind = 0; kind < 2; ++kind) {
    if (valid[kind] == 0) continue;
    const double rate = static_cast<double>(accepted[kind]) / valid[kind];
    std::printf("dpl_hdr_tb: input accepted on %llu of %llu valid cycles (%.2f %%) in the %s\n",
                static_cast<unsigned long long>(accepted[kind]), static_cast<unsigned long long>(valid[kind]),
                100.0 * rate, kKinds[kind]);
    if (options_.expect_accept >= 0.0) {
      const bool met = rate >= options_.expect_accept;
      std::printf("dpl_hdr_tb: acceptance target %.2f %% in the %s: %s\n", 100.0 * options_.expect_accept,
                  kKinds[kind], met ? "met" : "MISSED");
      if (!met)
        fail("input acceptance %.2f %% in the %s is below the target %.2f %%", 100.0 * rate, kKinds[kind],
             100.0 * options_.expect_accept);
    }
  }
  if (options_.expect_accept >= 0.0 && (valid[0] == 0 || valid[1] == 0))
    fail("acceptance needs a restart frame and a steady frame; raise --frames");

  // Latency
  if (measure_latency_) {
    if (latency_samples_ == 0 || line_period_count_ == 0) {
      if (options_.expect_latency) fail("no latency sample was taken");
      return;
    }
    const double period = static_cast<double>(line_period_sum_) / line_period_count_;
    const double target = 2.0 * period + 256.0;
    const double lines = static_cast<double>(max_latency_) / period;
    const uint32_t whole_lines = static_cast<uint32_t>(lines);
    std::printf("dpl_hdr_tb: latency at most %llu cycles = %u line periods + %.0f cycles (line period %.1f cycles, "
                "%llu samples)\n",
                static_cast<unsigned long long>(max_latency_), whole_lines, max_latency_ - whole_lines * period, period,
                static_cast<unsigned long long>(latency_samples_));
    if (options_.expect_latency) {
      const bool met = max_latency_ <= target;
      std::printf("dpl_hdr_tb: latency target 2 line periods + 256 = %.0f cycles: %s\n", target, met ? "met" : "MISSED");
      if (!met)
        fail("latency %llu cycles exceeds 2 line periods + 256 cycles (%.0f)",
             static_cast<unsigned long long>(max_latency_), target);
    }
  }
}

int HdrBench::run() {
  int result = 0;
  try {
    report_scope();
    reset_block(options_.reset_cycles ? options_.reset_cycles : static_cast<uint32_t>(random_.range(2, 8)));
    check_registers();
    if (options_.event == HdrEvent::read_write_sweep) sweep_read_write();
    program(source_set_);
    commit(source_set_, "of the first configuration");
    if (options_.event != HdrEvent::enable_mid) set_ctrl(true, options_.out_enable);
    else set_ctrl(false, options_.out_enable);

    // Mask TAG_ERR for the error sweep, which clears the bit itself and unmasks it around each of its writes
    if (options_.event == HdrEvent::err_sweep) {
      irq_owned_ = DPL_HDR_IRQ_TAG_ERR;
      write(DPL_HDR_IRQ_ENABLE, DPL_HDR_IRQ_ALL & ~irq_owned_);
    }

    // The sweep learns how long a start of frame takes from the source to the front end
    if (options_.sweep_event()) {
      source_.set_hold_sof(true);
      source_.set_hold(false);
      release_at_ = cycle_ + 1;
      const uint64_t release = release_at_;
      while (takes_total_ == 0) {
        tick();
        if (cycle_ - release > options_.watchdog) abort_run("the first start of frame was never handled");
      }
      sweep_learned_ = static_cast<int>(last_take_cycle_ - release);
      note("sweep: a start of frame is handled %d cycles after the source releases it", sweep_learned_);
    }
    source_.set_hold(false);

    while (!source_.done()) {
      tick();
      if (last_irq_ && !in_handler_) handle_irq();
      events();
    }
    drain();
    final_checks();
    if (memory_->error_count() > 0) {
      failures_ += memory_->error_count();
      std::printf("ERROR memory: %llu protocol errors, the first: %s\n",
                  static_cast<unsigned long long>(memory_->error_count()), memory_->errors().front().c_str());
    }
    report_measurements();
  } catch (const HdrAbort& abort) {
    ++failures_;
    std::printf("ERROR [cycle %llu] %s\n", static_cast<unsigned long long>(cycle_), abort.reason.c_str());
    if (memory_->error_count() > 0)
      std::printf("ERROR memory: %llu protocol errors, the first: %s\n",
                  static_cast<unsigned long long>(memory_->error_count()), memory_->errors().front().c_str());
    result = 1;
  }
  if (failures_ > 0) {
    std::printf("dpl_hdr_tb: FAIL (%llu errors, %llu cycles)\n", static_cast<unsigned long long>(failures_),
                static_cast<unsigned long long>(cycle_));
    return 1;
  }
  std::printf("dpl_hdr_tb: PASS (%llu cycles)\n", static_cast<unsigned long long>(cycle_));
  return result;
}
