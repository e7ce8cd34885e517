// Color-polarization top-level testbench

#include "cpd_bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "Vdpl_cpd_tb.h"
#include "dpl_cpd_regs.h"
#include "verilated.h"

namespace {

const uint32_t kControlTimeout = 20000;
const uint32_t kMaxReports = 12;

// FRAME_DONE sets in the cycle after a frame's last beat and irq follows in the next
const uint64_t kIrqWindow = 2;

const char* const kComponentNames[9] = {"R s0", "R s1", "R s2", "G s0", "G s1", "G s2", "B s0", "B s1", "B s2"};

const uint32_t kShadowAddresses[] = {DPL_CPD_GEOM, DPL_CPD_FORMAT, DPL_CPD_MAP0,  DPL_CPD_MAP1,
                                     DPL_CPD_BLACK0, DPL_CPD_BLACK1, DPL_CPD_WB0, DPL_CPD_WB1};

// Bits that a register keeps, for read-back
uint32_t register_mask(uint32_t address) {
  switch (address) {
    case DPL_CPD_CTRL: return DPL_CPD_CTRL_ENABLE;
    case DPL_CPD_IRQ_ENABLE: return DPL_CPD_IRQ_ALL;
    case DPL_CPD_GEOM: return DPL_CPD_GEOM_WIDTH_MASK | DPL_CPD_GEOM_HEIGHT_MASK;
    case DPL_CPD_FORMAT: return DPL_CPD_FORMAT_BITS_MASK | DPL_CPD_FORMAT_MODE;
    case DPL_CPD_BLACK0:
    case DPL_CPD_BLACK1:
      return DPL_CPD_BLACK_MASK << DPL_CPD_BLACK_LO_SHIFT | DPL_CPD_BLACK_MASK << DPL_CPD_BLACK_HI_SHIFT;
    case DPL_CPD_WB1: return DPL_CPD_WB_MASK;
    default: return 0xFFFFFFFFu;
  }
}

uint32_t* shadow_field(CpdSet& set, uint32_t address) {
  switch (address) {
    case DPL_CPD_GEOM: return &set.geom;
    case DPL_CPD_FORMAT: return &set.format;
    case DPL_CPD_MAP0: return &set.map0;
    case DPL_CPD_MAP1: return &set.map1;
    case DPL_CPD_BLACK0: return &set.black0;
    case DPL_CPD_BLACK1: return &set.black1;
    case DPL_CPD_WB0: return &set.wb0;
    case DPL_CPD_WB1: return &set.wb1;
    default: return nullptr;
  }
}

uint32_t strobe_mask(uint32_t strobes) {
  uint32_t mask = 0;
  for (int k = 0; k < 4; ++k)
    if (strobes >> k & 1) mask |= 0xFFu << (8 * k);
  return mask;
}

uint32_t component_of(const std::array<uint32_t, 18>& data, uint32_t index) {
  return data[index / 2] >> (16 * (index % 2)) & 0xFFFF;
}

bool keep_bit(const std::array<uint32_t, 3>& keep, uint32_t bit) { return keep[bit / 32] >> (bit % 32) & 1; }

}  // namespace

CpdBench::CpdBench(const CpdOptions& options, VerilatedContext* context)
    : options_(options), context_(context), top_(new Vdpl_cpd_tb(context)),
      source_(options, [this](uint32_t frame, uint32_t width, uint32_t height) {
        return source_pixels(frame, width, height);
      }),
      random_(options.seed * 977 + 1), ready_random_(options.seed * 131 + 7), probe_random_(options.seed * 59 + 3) {
  source_set_.geom = options.width | options.height << DPL_CPD_GEOM_HEIGHT_SHIFT;
  source_set_.format = options.bits_code | (options.mode ? DPL_CPD_FORMAT_MODE : 0);
  source_set_.map0 = options.map0;
  source_set_.map1 = options.map1;
  source_set_.black0 = options.black[0] | options.black[1] << DPL_CPD_BLACK_HI_SHIFT;
  source_set_.black1 = options.black[2] | options.black[3] << DPL_CPD_BLACK_HI_SHIFT;
  source_set_.wb0 = options.gain[0] | options.gain[1] << DPL_CPD_WB_HI_SHIFT;
  source_set_.wb1 = options.gain[2];
  source_.set_geometry(source_set_.width(), source_set_.height());
  source_.set_hold(true);
  measure_latency_ = options.fault == CpdFault::none && !options.commit_last_line && !options.disable_mid &&
                     !options.enable_mid && options.reset == CpdReset::none && options.meet == CpdMeet::none;
}

CpdBench::~CpdBench() { top_->final(); }

void CpdBench::fail(const char* format, ...) {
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

void CpdBench::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("[cycle %llu] ", static_cast<unsigned long long>(cycle_));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

void CpdBench::abort_run(const char* format, ...) {
  char text[400];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  throw CpdAbort{text};
}

// Scenes

std::vector<uint16_t> CpdBench::source_pixels(uint32_t frame, uint32_t width, uint32_t height) {
  SourceFrame record;
  record.faulty = options_.fault != CpdFault::none && (frame == options_.fault_frame || options_.meet == CpdMeet::err);
  std::vector<uint16_t> raw;
  if (options_.scene == "flat") {
    raw.assign(static_cast<size_t>(width) * height, static_cast<uint16_t>(options_.value));
  } else {
    // Draw a new scene whenever the configuration that the frame takes changes
    CpdSceneOptions wanted;
    wanted.kind = options_.scene;
    wanted.width = width;
    wanted.height = height;
    wanted.bits = source_set_.bits();
    wanted.map0 = source_set_.map0;
    wanted.map1 = source_set_.map1;
    wanted.black0 = source_set_.black0;
    wanted.black1 = source_set_.black1;
    wanted.noise = options_.noise;
    wanted.saturate = options_.saturate;
    wanted.seed = options_.seed;
    if (!scene_ || wanted.width != scene_options_.width || wanted.height != scene_options_.height ||
        wanted.bits != scene_options_.bits || wanted.map0 != scene_options_.map0 ||
        wanted.map1 != scene_options_.map1 || wanted.black0 != scene_options_.black0 ||
        wanted.black1 != scene_options_.black1) {
      scene_options_ = wanted;
      scene_ = std::make_shared<CpdScene>(wanted);
      scene_frames_ = 0;
    }
    record.scene = scene_;
    record.scene_frame = scene_frames_++;
    raw = scene_->frame(record.scene_frame);
    if (raw.size() != static_cast<size_t>(width) * height)
      abort_run("scene %s gave %zu pixels for a %ux%u frame", options_.scene.c_str(), raw.size(), width, height);
  }
  source_frames_[frame] = record;
  return raw;
}

void CpdBench::report_scope() {
  for (const std::string& text : options_.notes) std::printf("dpl_cpd_tb: note: %s\n", text.c_str());
  auto skip = [](const char* check, const char* reason) {
    std::printf("dpl_cpd_tb: not checked: %s, %s\n", check, reason);
  };
  CpdSet probe = source_set_;
  if (options_.scene == "flat" || options_.scene == "random" || options_.scene == "ramp")
    skip("true Stokes values", "the scene has no uniform regions");
  else if (!probe.map_valid())
    skip("true Stokes values and component values", "the map is not a permutation (geometry and flags are checked)");
  else
    truth_applies_ = true;
  if (!measure_latency_) skip("latency", "it needs clean frames without a mid-run event");
  else if (options_.out_ready < 1.0 || options_.out_stall > 0)
    skip("latency target", "the output is not always ready (latency is printed only)");
  if (options_.expect_accept < 0.0) skip("input acceptance target", "no --expect-accept was given");
  if (options_.meet != CpdMeet::err)
    skip("ERR_FIRST after a W1C clear meets a new error", "only --meet err times it against the front end");
  if (options_.reset != CpdReset::none)
    std::printf("dpl_cpd_tb: note: the frame cut by the reset is not compared; the frames after it are\n");
}

// Clock

void CpdBench::drive_output_ready() {
  // Long stalls come every few stall lengths; otherwise ready is drawn each cycle
  if (force_ready_) {
    out_ready_ = true;
    return;
  }
  if (stall_output_) {
    out_ready_ = false;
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

void CpdBench::tick() {
  Vdpl_cpd_tb& top = *top_;

  // Drive inputs for this cycle
  drive_output_ready();
  top.aresetn = reset_n_;
  top.s_axis_video_tvalid = source_.tvalid();
  top.s_axis_video_tdata = source_.beat().data;
  top.s_axis_video_tuser = source_.beat().sof;
  top.s_axis_video_tlast = source_.beat().eol;
  top.m_axis_stokes_tready = out_ready_;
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

  // Now and then flip every stream input and see that tready holds, as it comes from the register slice
  if (reset_n_ && probe_random_.chance(0.125)) {
    const bool ready = top.s_axis_video_tready;
    top.s_axis_video_tvalid = !source_.tvalid();
    top.s_axis_video_tdata = ~source_.beat().data;
    top.s_axis_video_tuser = !source_.beat().sof;
    top.s_axis_video_tlast = !source_.beat().eol;
    top.m_axis_stokes_tready = !out_ready_;
    top.eval();
    if (top.s_axis_video_tready != ready) fail("s_axis_video_tready follows a stream input of the same cycle");
    top.s_axis_video_tvalid = source_.tvalid();
    top.s_axis_video_tdata = source_.beat().data;
    top.s_axis_video_tuser = source_.beat().sof;
    top.s_axis_video_tlast = source_.beat().eol;
    top.m_axis_stokes_tready = out_ready_;
    top.eval();
  }

  // Sample the handshakes of the coming edge
  const bool in_fire = top.s_axis_video_tvalid && top.s_axis_video_tready;
  const CpdInBeat in_beat = source_.beat();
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
  const bool out_valid = top.m_axis_stokes_tvalid;
  const bool out_fire = out_valid && out_ready_;
  out_valid_ = out_valid;
  probe_.beat_handled = top.probe_beat_handled;
  probe_.sof_handled = top.probe_sof_handled;
  probe_.reg_write = top.probe_reg_write;
  probe_.irq_event = top.probe_irq_event;
  probe_.geom_err = top.probe_geom_err;
  const bool irq = top.irq;
  SeenBeat seen;
  if (out_valid) {
    for (int k = 0; k < 18; ++k) seen.data[k] = top.m_axis_stokes_tdata[k];
    for (int k = 0; k < 3; ++k) seen.keep[k] = top.m_axis_stokes_tkeep[k];
    seen.user = top.m_axis_stokes_tuser;
    seen.last = top.m_axis_stokes_tlast;
  }

  if (!reset_n_) {
    // No port takes a transfer in reset, and registered outputs are low from the first edge
    if (top.s_axis_video_tready || top.s_axil_awready || top.s_axil_wready || top.s_axil_arready)
      fail("a port is ready in reset (tready %d awready %d wready %d arready %d)", top.s_axis_video_tready,
           top.s_axil_awready, top.s_axil_wready, top.s_axil_arready);
    if (reset_cycle_ > 0 && (out_valid || top.s_axil_bvalid || top.s_axil_rvalid || irq))
      fail("an output is active after the first edge in reset (tvalid %d bvalid %d rvalid %d irq %d)", out_valid,
           top.s_axil_bvalid, top.s_axil_rvalid, irq);
    ++reset_cycle_;
    held_valid_ = false;
  } else {
    reset_cycle_ = 0;

    // Hold the beat until it is taken
    if (held_valid_) {
      if (!out_valid)
        fail("m_axis_stokes_tvalid dropped before the beat was taken");
      else if (seen.data != held_beat_.data || seen.keep != held_beat_.keep || seen.user != held_beat_.user ||
               seen.last != held_beat_.last)
        fail("the output beat changed while it waited for tready");
    }
    held_valid_ = out_valid && !out_ready_;
    held_beat_ = seen;

    // Count valid input cycles of the measured frames
    if (counting_ && top.s_axis_video_tvalid && !in_beat.filler) {
      ++valid_cycles_;
      accepted_cycles_ += in_fire;
      if (output_started_) {
        ++valid_after_output_;
        accepted_after_output_ += in_fire;
      }
    }
  }
  irq_trace_.push_back(reset_n_ && irq);
  last_irq_ = reset_n_ && irq;

  top.aclk = 1;
  top.eval();
  context_->timeInc(1);
  const uint64_t now = cycle_++;

  if (options_.meet != CpdMeet::none && reset_n_) {
    meet_dispatch(now, in_fire, in_beat);
  } else if (reset_n_ && in_fire) {
    last_progress_ = cycle_;
    on_input(in_beat, now);
  }
  if (reset_n_ && out_fire) {
    last_progress_ = cycle_;
    seen.cycle = now;
    on_output(seen);
  }
  source_.step(reset_n_ && in_fire);
  check_irq_window();

  if (context_->gotError() || context_->gotFinish()) abort_run("an assertion failed");
  if (cycle_ - last_progress_ > options_.watchdog) {
    if (!want_.empty())
      abort_run("watchdog: nothing moved for %llu cycles; %zu beats of the model still expected, next frame %u "
                "line %u column %u",
                static_cast<unsigned long long>(options_.watchdog), want_.size(),
                frames_[want_.front().frame - frames_base_].number, want_.front().beat.line,
                want_.front().beat.first);
    abort_run("watchdog: nothing moved on either stream for %llu cycles",
              static_cast<unsigned long long>(options_.watchdog));
  }
  if (options_.max_cycles > 0 && cycle_ > options_.max_cycles)
    abort_run("the run passed --max-cycles %llu", static_cast<unsigned long long>(options_.max_cycles));
}

void CpdBench::on_input(const CpdInBeat& beat, uint64_t cycle) {
  const uint64_t started = model_.frames_started();
  model_.beat(beat.data, beat.sof, beat.eol);

  // Note which source frame each started frame came from
  if (model_.frames_started() != started) {
    current_started_ = started;
    current_line_ = 0;
    current_beat_ = 0;
    started_sources_.push_back(beat.filler ? -1 : static_cast<int64_t>(beat.frame));
    if (measure_latency_) {
      const CpdSet& set = model_.active();
      accept_cycles_[started].assign(static_cast<size_t>(set.height()) * (set.width() / 4), 0);
    }
  }

  // Note when each beat of a measured frame was taken
  auto found = accept_cycles_.find(current_started_);
  if (found != accept_cycles_.end()) {
    const uint32_t beats = model_.active().width() / 4;
    if (current_line_ < model_.active().height() && current_beat_ < beats)
      found->second[static_cast<size_t>(current_line_) * beats + current_beat_] = cycle;
  }
  ++current_beat_;
  if (beat.eol) {
    ++current_line_;
    current_beat_ = 0;
  }

  take_model_frames();

  // Aim a reset into the flush of frame 0: at a random point before its last output beat
  if (options_.reset == CpdReset::flush && !event_done_ && beat.frame == 0 && beat.last_of_frame &&
      !frames_.empty()) {
    event_done_ = true;
    const uint64_t total = frames_.front().beats;
    const uint64_t remaining = total > seen_total_ ? total - seen_total_ : 0;
    if (remaining == 0) {
      note("frame 0 had left before its last input beat; resetting at once");
      reset_at_seen_ = static_cast<int64_t>(seen_total_);
    } else {
      reset_at_seen_ = static_cast<int64_t>(total - random_.range(1, remaining));
      note("reset after output beat %lld of %llu of frame 0", static_cast<long long>(reset_at_seen_),
           static_cast<unsigned long long>(total));
    }
  }
}

void CpdBench::take_model_frames() {
  CpdFrame frame;
  while (model_.pop_frame(&frame)) {
    FrameRecord record;
    record.number = frame.number;
    record.set = frame.set;
    record.started = frames_popped_++;
    const CpdImage image = cpd_interpolate_and_stokes(frame);
    const std::vector<CpdBeat> beats = cpd_beats(image);
    record.values_defined = image.values_defined;
    record.out_width = image.width;
    record.out_height = image.height;
    record.beats = beats.size();
    if (!started_sources_.empty()) {
      record.source_frame = started_sources_.front();
      started_sources_.pop_front();
    }
    auto source = source_frames_.find(static_cast<uint32_t>(record.source_frame));
    const bool faulty = source == source_frames_.end() || source->second.faulty;
    if (source != source_frames_.end()) {
      record.scene = source->second.scene;
      record.scene_frame = source->second.scene_frame;
    }
    record.clean = truth_applies_ && !frame.cut_by_sof && !frame.cut_by_disable && !faulty && record.scene &&
                   record.scene->has_truth() && image.values_defined &&
                   record.scene->width() == frame.width() && record.scene->height() == frame.height();
    if (frame.cut_by_sof || frame.cut_by_disable)
      note("model: frame %u ends %s, padded to %ux%u", frame.number,
           frame.cut_by_sof ? "at an early start of frame" : "at the disable", frame.width(), frame.height());
    frames_.push_back(record);
    port_geometry_.push_back({image.width, image.height});

    const uint64_t index = frames_base_ + frames_.size() - 1;
    for (size_t k = 0; k < beats.size(); ++k) want_.push_back({beats[k], index, k + 1 == beats.size()});
  }
  CpdError error;
  while (model_.pop_error(&error))
    note("model: geometry error %u recorded in frame %u", error.code, error.frame);
  compare();
}

void CpdBench::on_output(const SeenBeat& beat) {
  if (beat.user & DPL_CPD_TUSER_SOF) output_started_ = true;
  ++seen_total_;
  frame_accounting(beat);
  seen_.push_back(beat);
  compare();
}

void CpdBench::frame_accounting(const SeenBeat& seen) {
  // Count pixels and lines between start-of-frame beats, from the port alone
  auto close = [this]() {
    if (!port_frame_open_) return;
    port_frame_open_ = false;
    if (port_frames_ >= port_geometry_.size()) {
      fail("output frame %llu has no frame of the model", static_cast<unsigned long long>(port_frames_));
    } else {
      const auto& size = port_geometry_[port_frames_];
      if (port_pixels_ != static_cast<uint64_t>(size.first) * size.second || port_lines_ != size.second)
        fail("output frame %llu has %llu pixels in %llu lines, not %u x %u", static_cast<unsigned long long>(port_frames_),
             static_cast<unsigned long long>(port_pixels_), static_cast<unsigned long long>(port_lines_), size.first,
             size.second);
    }
    ++port_frames_;
  };
  if (seen.user & DPL_CPD_TUSER_SOF) {
    close();
    port_frame_open_ = true;
    port_pixels_ = 0;
    port_lines_ = 0;
  } else if (!port_frame_open_) {
    fail("an output beat comes outside a frame (no tuser[0] before it)");
  }
  for (uint32_t i = 0; i < DPL_CPD_LANES; ++i) port_pixels_ += keep_bit(seen.keep, 18 * i);
  port_lines_ += seen.last;

  // Close at the frame's last line so that the check does not wait for the next frame
  if (port_frame_open_ && port_frames_ < port_geometry_.size() && port_lines_ == port_geometry_[port_frames_].second &&
      seen.last)
    close();
}

void CpdBench::compare() {
  while (!want_.empty() && !seen_.empty()) {
    const WantBeat want = want_.front();
    const SeenBeat seen = seen_.front();
    want_.pop_front();
    seen_.pop_front();
    compare_beat(want, seen);
  }
}

void CpdBench::compare_beat(const WantBeat& want, const SeenBeat& seen) {
  FrameRecord& record = frames_[want.frame - frames_base_];
  const CpdBeat& beat = want.beat;
  ++beats_compared_;
  for (uint32_t i = 0; i < beat.pixels; ++i) {
    saturated_pixels_ += beat.user >> (2 * i + 1) & 1;
    black_pixels_ += beat.user >> (2 * i + 2) & 1;
  }

  // Find the first difference of the beat
  std::string problem;
  char text[300];
  for (uint32_t i = 0; i < DPL_CPD_LANES && problem.empty(); ++i)
    for (uint32_t k = 0; k < DPL_CPD_COMPONENTS && problem.empty(); ++k) {
      if (i < beat.pixels && !record.values_defined) continue;
      const uint32_t expected = beat.data[9 * i + k];
      const uint32_t got = component_of(seen.data, 9 * i + k);
      if (expected != got) {
        std::snprintf(text, sizeof(text), "pixel (%u, %u) lane %u %s: expected 0x%04x got 0x%04x",
                      beat.first + i, beat.line, i, kComponentNames[k], expected, got);
        problem = text;
      }
    }
  for (uint32_t bit = 0; bit < 72 && problem.empty(); ++bit)
    if (keep_bit(seen.keep, bit) != beat.keep(bit)) {
      std::snprintf(text, sizeof(text), "line %u column %u: tkeep bit %u is %d", beat.line, beat.first, bit,
                    keep_bit(seen.keep, bit));
      problem = text;
    }
  if (problem.empty() && seen.user != beat.user) {
    std::snprintf(text, sizeof(text), "line %u column %u: tuser 0x%03x, expected 0x%03x", beat.line, beat.first,
                  seen.user, beat.user);
    problem = text;
  }
  if (problem.empty() && seen.last != beat.last) {
    std::snprintf(text, sizeof(text), "line %u column %u: tlast %d, expected %d", beat.line, beat.first, seen.last,
                  beat.last);
    problem = text;
  }
  if (!problem.empty()) {
    ++mismatches_;
    if (mismatches_ <= kMaxReports)
      fail("mismatch in frame %u (output beat taken at cycle %llu): %s", record.number,
           static_cast<unsigned long long>(seen.cycle), problem.c_str());
    else
      ++failures_;
  }

  // Keep the port's pixels for the truth check
  if (record.clean)
    for (uint32_t i = 0; i < beat.pixels; ++i) {
      for (uint32_t k = 0; k < DPL_CPD_COMPONENTS; ++k)
        record.seen_components.push_back(static_cast<uint16_t>(component_of(seen.data, 9 * i + k)));
      record.seen_flags.push_back(static_cast<uint8_t>((seen.user >> (2 * i + 1) & 1) | (seen.user >> (2 * i + 2) & 1) << 1));
    }

  // Latency of the input beats whose first result this beat carries
  auto found = accept_cycles_.find(record.started);
  if (found != accept_cycles_.end()) {
    const uint32_t beats = record.set.width() / 4;
    const uint32_t height = record.set.height();
    for (uint32_t i = 0; i < beat.pixels; ++i) {
      const uint32_t column = beat.first + i;
      uint32_t first_line = beat.line;
      uint32_t last_line = beat.line;
      uint32_t input_beat = column / 4;
      if (record.set.super()) {
        first_line = 4 * beat.line;
        last_line = std::min(height - 1, 4 * beat.line + 3);
        input_beat = column;
      } else if (column % 4 != 0) {
        continue;
      }
      for (uint32_t line = first_line; line <= last_line; ++line) {
        const uint64_t taken = found->second[static_cast<size_t>(line) * beats + input_beat];
        if (seen.cycle < taken) continue;
        max_latency_ = std::max(max_latency_, seen.cycle - taken);
        ++latency_samples_;
      }
    }
  }

  if (want.frame_end) {
    ++frames_done_;
    frame_end_cycles_.push_back(seen.cycle);
    irq_waits_.push_back(seen.cycle);
    close_frame(record);
    if (found != accept_cycles_.end()) {
      // Line period: cycles between the first beats of consecutive lines
      const uint32_t beats = record.set.width() / 4;
      for (uint32_t line = 1; line < record.set.height(); ++line) {
        line_period_sum_ += found->second[static_cast<size_t>(line) * beats] -
                            found->second[static_cast<size_t>(line - 1) * beats];
        ++line_period_count_;
      }
      accept_cycles_.erase(found);
    }
    while (!frames_.empty() && frames_base_ < want.frame + 1) {
      frames_.pop_front();
      ++frames_base_;
    }
  }
}

void CpdBench::close_frame(FrameRecord& record) {
  if (!record.clean) return;
  const CpdTruthReport report = record.scene->check(record.scene_frame, record.seen_components, record.seen_flags,
                                                    record.set.super(), record.set.wb0, record.set.wb1);
  ++truth_frames_;
  truth_pixels_ += report.checked;
  for (const std::string& text : report.notes) note("truth, frame %u: %s", record.number, text.c_str());
  if (report.checked == 0)
    note("truth, frame %u: no checkable pixel", record.number);
  else if (report.failures > 0)
    fail("truth check of frame %u: %s", record.number, report.summary().c_str());
  else
    note("truth, frame %u: %s", record.number, report.summary().c_str());
  record.seen_components.clear();
  record.seen_flags.clear();
}

void CpdBench::check_irq_window() {
  // Every frame's last beat raises irq within the window, FRAME_DONE being enabled throughout
  while (!irq_waits_.empty()) {
    const uint64_t end = irq_waits_.front();
    uint64_t delay = 0;
    for (uint64_t k = end + 1; k <= end + kIrqWindow && k < irq_trace_.size(); ++k)
      if (irq_trace_[k]) {
        delay = k - end;
        break;
      }
    if (delay == 0 && irq_trace_.size() <= end + kIrqWindow) return;
    irq_waits_.pop_front();
    if (delay == 0) {
      fail("irq is not high within %llu cycles of the last beat of a frame (taken at cycle %llu)",
           static_cast<unsigned long long>(kIrqWindow), static_cast<unsigned long long>(end));
      continue;
    }
    irq_delay_min_ = std::min(irq_delay_min_, delay);
    irq_delay_max_ = std::max(irq_delay_max_, delay);
  }
}

// Control interface

uint32_t CpdBench::read(uint32_t address) {
  control_.arvalid = true;
  control_.araddr = address;
  uint32_t waited = 0;
  for (;;) {
    tick();
    if (fire_.ar) break;
    if (++waited > kControlTimeout) abort_run("AXI4-Lite read of 0x%02x: address never taken", address);
  }
  read_address_cycle_ = cycle_ - 1;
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

void CpdBench::send_write(uint32_t address, uint32_t data, uint32_t strobes) {
  // Offer address and data in a random order
  const uint64_t order = random_.range(0, 2);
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
  write_taken_cycle_ = cycle_ - 1;
}

void CpdBench::write(uint32_t address, uint32_t data, uint32_t strobes) {
  send_write(address, data, strobes);
  for (uint32_t waited = 0;;) {
    control_.bready = random_.chance(0.7);
    tick();
    if (fire_.b) break;
    if (++waited > kControlTimeout) abort_run("AXI4-Lite write of 0x%02x got no response", address);
  }
  write_done_cycle_ = cycle_ - 1;
  control_.bready = false;
  if (fire_.bresp != 0) fail("write of 0x%02x answered with response %u", address, fire_.bresp);
}

void CpdBench::write_shadow(uint32_t address, uint32_t data, uint32_t strobes) {
  write(address, data, strobes);
  uint32_t* field = shadow_field(shadow_, address);
  const uint32_t keep = strobe_mask(strobes) & register_mask(address);
  *field = (*field & ~keep) | (data & keep);
  model_.set_shadow(shadow_);
}

// Firmware

void CpdBench::reset_block(uint32_t cycles) {
  // Offer every control request during the reset; none may be taken
  reset_n_ = false;
  control_ = ControlPins();
  control_.arvalid = control_.awvalid = control_.wvalid = true;
  control_.araddr = DPL_CPD_CTRL;
  control_.awaddr = DPL_CPD_CTRL;
  control_.wdata = DPL_CPD_CTRL_ENABLE;
  source_.force_beat();
  for (uint32_t k = 0; k < cycles; ++k) tick();
  control_ = ControlPins();

  // Restart every model with the block
  model_.reset();
  slice_.clear();
  shadow_ = CpdSet();
  enabled_ = false;
  counting_ = false;
  want_.clear();
  seen_.clear();
  frames_base_ += frames_.size();
  frames_.clear();
  started_sources_.clear();
  accept_cycles_.clear();
  port_frame_open_ = false;
  port_geometry_.clear();
  port_frames_ = 0;
  seen_total_ = 0;
  frames_done_total_ += frames_done_;
  frames_done_ = 0;
  frames_popped_ = 0;
  frame_end_cycles_.clear();
  irq_waits_.clear();
  clear_taken_cycle_ = 0;
  clear_done_cycle_ = 0;
  done_seen_ = errors_seen_ = commits_seen_ = 0;
  source_.force_beat();
  first_access();
}

void CpdBench::first_access() {
  // Read STATUS, write IRQ_ENABLE and offer a beat in the first cycle out of reset
  reset_n_ = true;
  control_.arvalid = true;
  control_.araddr = DPL_CPD_STATUS;
  control_.awvalid = true;
  control_.awaddr = DPL_CPD_IRQ_ENABLE;
  control_.wvalid = true;
  control_.wdata = DPL_CPD_IRQ_ALL;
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
      if (fire_.rdata != DPL_CPD_STATUS_IDLE)
        fail("STATUS read in the first cycle after reset is 0x%08x, not 0x%08x", fire_.rdata, DPL_CPD_STATUS_IDLE);
    }
    if (fire_.b) write_done = true;
    if (++waited > kControlTimeout) abort_run("the first access after reset got no response");
  }
  control_ = ControlPins();
}

void CpdBench::check_registers() {
  // Identification, read-only registers and unmapped addresses
  if (read(DPL_CPD_ID) != DPL_CPD_ID_VALUE) fail("ID reads 0x%08x", fire_.rdata);
  if (read(DPL_CPD_VERSION) != DPL_CPD_VERSION_VALUE) fail("VERSION reads 0x%08x", fire_.rdata);
  write(DPL_CPD_ID, 0);
  write(DPL_CPD_VERSION, ~DPL_CPD_VERSION_VALUE);
  write(DPL_CPD_STATUS, 0);
  write(DPL_CPD_FRAME_COUNT, 0xFFFF);
  write(DPL_CPD_ERR_FIRST, 0xFFFFFFFF);
  if (read(DPL_CPD_ID) != DPL_CPD_ID_VALUE) fail("ID reads 0x%08x after a write", fire_.rdata);
  if (read(DPL_CPD_VERSION) != DPL_CPD_VERSION_VALUE) fail("VERSION reads 0x%08x after a write", fire_.rdata);
  const uint32_t unmapped[] = {0x28, 0x3C, 0x60, 0x80, 0xFC};
  for (uint32_t address : unmapped) {
    write(address, 0xFFFFFFFF);
    const uint32_t value = read(address);
    if (value != 0) fail("unmapped address 0x%02x reads 0x%08x", address, value);
  }

  // Reset values
  const struct {
    uint32_t address;
    uint32_t value;
  } kResets[] = {{DPL_CPD_CTRL, 0},          {DPL_CPD_STATUS, DPL_CPD_STATUS_IDLE},
                 {DPL_CPD_IRQ_STATUS, 0},    {DPL_CPD_IRQ_ENABLE, DPL_CPD_IRQ_ALL},
                 {DPL_CPD_ERR, 0},           {DPL_CPD_ERR_FIRST, 0},
                 {DPL_CPD_FRAME_COUNT, 0},   {DPL_CPD_GEOM, DPL_CPD_GEOM_RESET},
                 {DPL_CPD_FORMAT, DPL_CPD_FORMAT_RESET}, {DPL_CPD_MAP0, DPL_CPD_MAP0_RESET},
                 {DPL_CPD_MAP1, DPL_CPD_MAP1_RESET},     {DPL_CPD_BLACK0, 0},
                 {DPL_CPD_BLACK1, 0},        {DPL_CPD_WB0, DPL_CPD_WB0_RESET},
                 {DPL_CPD_WB1, DPL_CPD_WB1_RESET}};
  for (const auto& entry : kResets) {
    const uint32_t value = read(entry.address);
    if (value != entry.value) fail("register 0x%02x reads 0x%08x after reset, not 0x%08x", entry.address, value, entry.value);
  }

  // Reserved bits and byte strobes of the shadow set
  for (uint32_t address : kShadowAddresses) {
    write_shadow(address, 0xFFFFFFFF);
    uint32_t value = read(address);
    if (value != register_mask(address))
      fail("register 0x%02x reads 0x%08x after writing all ones, not 0x%08x", address, value, register_mask(address));
    const uint32_t strobes = static_cast<uint32_t>(random_.range(0, 15));
    write_shadow(address, 0, strobes);
    value = read(address);
    if (value != *shadow_field(shadow_, address))
      fail("register 0x%02x reads 0x%08x after a write with strobes 0x%x, not 0x%08x", address, value, strobes,
           *shadow_field(shadow_, address));
  }
  write(DPL_CPD_CTRL, 0xFFFFFFFE);
  if (read(DPL_CPD_CTRL) != 0) fail("CTRL reads 0x%08x after writing reserved bits", fire_.rdata);
  write(DPL_CPD_IRQ_ENABLE, 0, 0x0);
  if (read(DPL_CPD_IRQ_ENABLE) != DPL_CPD_IRQ_ALL) fail("IRQ_ENABLE changed by a write without strobes");
  if (read(DPL_CPD_STATUS) != DPL_CPD_STATUS_IDLE) fail("STATUS reads 0x%08x with nothing committed", fire_.rdata);
}

void CpdBench::program(const CpdSet& set) {
  // Write each register of the set, some as two halves under byte strobes
  CpdSet target = set;
  for (uint32_t address : kShadowAddresses) {
    const uint32_t value = *shadow_field(target, address);
    if (random_.chance(0.25)) {
      write_shadow(address, value, 0x3);
      write_shadow(address, value, 0xC);
    } else {
      write_shadow(address, value);
    }
  }
}

void CpdBench::settle_start() {
  // Let a frame's first beat on the bus be taken, then wait for the front end to handle it
  uint64_t waited = 0;
  while (source_.presenting() && source_.beat().line == 0 && source_.beat().beat == 0) {
    tick();
    if (++waited > options_.watchdog) abort_run("a start of frame was never taken");
  }
  for (;;) {
    const uint32_t count = read(DPL_CPD_FRAME_COUNT) & DPL_CPD_FRAME_COUNT_MASK;
    if (count == model_.frame_count()) break;
    if (cycle_ - last_progress_ > options_.watchdog / 2)
      abort_run("FRAME_COUNT stays at %u while %u frames have started", count, model_.frame_count());
  }
}

void CpdBench::commit(const CpdSet& set, const char* why) {
  source_.set_hold_sof(true);
  settle_start();
  CpdSet target = set;
  for (uint32_t address : kShadowAddresses)
    if (*shadow_field(shadow_, address) != *shadow_field(target, address))
      write_shadow(address, *shadow_field(target, address));
  write(DPL_CPD_COMMIT, DPL_CPD_COMMIT_GO);
  model_.commit();
  ++commits_;
  const uint32_t status = read(DPL_CPD_STATUS);
  if (!(status & DPL_CPD_STATUS_PENDING)) fail("STATUS reads 0x%08x after COMMIT, without PENDING", status);
  source_set_ = set;
  source_.set_geometry(set.width(), set.height());
  note("commit %s: GEOM 0x%08x FORMAT 0x%02x MAP 0x%08x:0x%08x BLACK 0x%08x:0x%08x WB 0x%08x:0x%04x", why, set.geom,
       set.format, set.map0, set.map1, set.black0, set.black1, set.wb0, set.wb1);
  source_.set_hold_sof(false);
}

CpdSet CpdBench::changed_set(const CpdSet& from, bool height) {
  // Toggle the mode, draw a new map and new gains, and a new height if asked
  CpdSet set = from;
  set.format ^= DPL_CPD_FORMAT_MODE;
  const uint32_t angles_table[4][4] = {{90, 45, 135, 0}, {0, 45, 135, 90}, {45, 90, 0, 135}, {135, 0, 90, 45}};
  cpd_build_map(static_cast<uint32_t>(random_.range(0, 3)), angles_table[random_.range(0, 3)],
                static_cast<uint32_t>(random_.range(0, 3)), static_cast<uint32_t>(random_.range(0, 3)), &set.map0,
                &set.map1);

  // Swap the first two codes when the draw repeats the old map
  if (set.map0 == from.map0 && set.map1 == from.map1)
    set.map0 = (set.map0 & ~0xFFu) | (set.map0 >> 4 & 0xF) | (set.map0 & 0xF) << 4;
  set.wb0 = static_cast<uint32_t>(random_.range(0x4000, 0xFFFF)) |
            static_cast<uint32_t>(random_.range(0x4000, 0xFFFF)) << DPL_CPD_WB_HI_SHIFT;
  set.wb1 = static_cast<uint32_t>(random_.range(0x4000, 0xFFFF));
  if (height) {
    uint32_t lines = options_.early_height;
    if (lines == 0) lines = from.height() + 5 <= 8192 ? from.height() + 5 : from.height() - 5;
    set.geom = (set.geom & DPL_CPD_GEOM_WIDTH_MASK) | lines << DPL_CPD_GEOM_HEIGHT_SHIFT;
  }
  return set;
}

void CpdBench::quiesce() {
  // Stop the source and run the output until every beat taken has been handled
  source_.set_hold(true);
  uint64_t waited = 0;
  while (source_.presenting()) {
    tick();
    if (++waited > options_.watchdog) abort_run("the beat on the bus was never taken");
  }
  force_ready_ = true;
  const uint64_t cycles = source_set_.width() + 512;
  for (uint64_t k = 0; k < cycles; ++k) tick();
  force_ready_ = false;
}

void CpdBench::set_enable(bool enable) {
  const bool held = source_.held();
  quiesce();
  write(DPL_CPD_CTRL, enable ? DPL_CPD_CTRL_ENABLE : 0);
  const uint32_t control = read(DPL_CPD_CTRL);
  if (control != (enable ? DPL_CPD_CTRL_ENABLE : 0u)) fail("CTRL reads 0x%08x after writing ENABLE %d", control, enable);
  model_.set_enable(enable);
  enabled_ = enable;
  counting_ = enable;
  take_model_frames();
  note("ENABLE %d", enable);
  source_.set_hold(held);
}

void CpdBench::handle_irq() {
  in_handler_ = true;
  const uint32_t status = read(DPL_CPD_IRQ_STATUS);
  const uint64_t asked = read_address_cycle_;
  if ((status & DPL_CPD_IRQ_ALL) == 0) {
    if (++empty_handlers_ > 2) {
      fail("irq stays high while IRQ_STATUS reads 0x%08x", status);
      in_handler_ = false;
      abort_run("irq stuck high");
    }
  } else {
    empty_handlers_ = 0;
  }
  if (status & ~DPL_CPD_IRQ_ALL) fail("IRQ_STATUS reserved bits read 0x%08x", status);

  // FRAME_DONE follows the last beats of frames
  const bool ended = !frame_end_cycles_.empty();
  const uint64_t last_end = ended ? frame_end_cycles_.back() : 0;
  if (status & DPL_CPD_IRQ_FRAME_DONE) {
    ++done_seen_;
    if (!ended || last_end + kIrqWindow < clear_taken_cycle_ || done_seen_ > frames_done_)
      fail("FRAME_DONE is set with no frame's last beat taken since it was cleared");
  } else if (ended && last_end > clear_done_cycle_ && last_end + kIrqWindow < asked) {
    fail("FRAME_DONE is clear although a frame's last beat was taken at cycle %llu",
         static_cast<unsigned long long>(last_end));
  }
  if (status & DPL_CPD_IRQ_COMMIT_TAKEN && ++commits_seen_ > model_.commits_taken())
    fail("COMMIT_TAKEN is set more often (%llu) than frames took a commit (%llu)",
         static_cast<unsigned long long>(commits_seen_), static_cast<unsigned long long>(model_.commits_taken()));
  uint64_t recorded = 0;
  for (uint32_t code = 1; code <= 6; ++code) recorded += model_.error_count(code);
  if (status & DPL_CPD_IRQ_GEOM_ERR && ++errors_seen_ > recorded)
    fail("GEOM_ERR is set more often (%llu) than geometry errors were recorded (%llu)",
         static_cast<unsigned long long>(errors_seen_), static_cast<unsigned long long>(recorded));

  // Only a write that carries FRAME_DONE clears it
  write(DPL_CPD_IRQ_STATUS, status);
  if (status & DPL_CPD_IRQ_FRAME_DONE) {
    clear_taken_cycle_ = write_taken_cycle_;
    clear_done_cycle_ = write_done_cycle_;
  }

  // STATUS.FRAME counts the frames whose last beat was taken
  const uint32_t state = read(DPL_CPD_STATUS);
  const uint32_t frames = state >> DPL_CPD_STATUS_FRAME_SHIFT;
  uint64_t low = 0;
  uint64_t high = 0;
  for (uint64_t end : frame_end_cycles_) {
    low += end + kIrqWindow < asked;
    high += end < read_data_cycle_;
  }
  if (((frames - low) & 0xFFFF) > high - low)
    fail("STATUS.FRAME reads %u while %llu to %llu frames are done", frames, static_cast<unsigned long long>(low),
         static_cast<unsigned long long>(high));

  // A geometry error shows in ERR, and the first one in ERR_FIRST
  if (status & DPL_CPD_IRQ_GEOM_ERR) {
    const uint32_t err = read(DPL_CPD_ERR);
    if (err & ~model_.err_bits()) fail("ERR reads 0x%02x, the model has recorded 0x%02x", err, model_.err_bits());
    if (err == 0 && options_.meet != CpdMeet::err) fail("GEOM_ERR is set with ERR reading 0");
    const uint32_t first = read(DPL_CPD_ERR_FIRST);
    if (first != model_.err_first())
      fail("ERR_FIRST reads 0x%08x, the model 0x%08x (code %u of frame %u)", first, model_.err_first(),
           model_.err_first() & DPL_CPD_ERR_FIRST_CODE_MASK, model_.err_first() >> DPL_CPD_ERR_FIRST_FRAME_SHIFT);
  }
  in_handler_ = false;
}

void CpdBench::wait_idle(const char* why) {
  const uint64_t start = cycle_;
  const uint64_t limit = 4ull * source_set_.width() + 20000;
  for (;;) {
    const uint32_t status = read(DPL_CPD_STATUS);
    if (status & DPL_CPD_STATUS_IDLE) return;
    if (cycle_ - start > limit) {
      fail("STATUS.IDLE is still 0 (0x%08x) %llu cycles after %s", status, static_cast<unsigned long long>(limit), why);
      return;
    }
  }
}

// Mid-run events

void CpdBench::events() {
  if (options_.meet != CpdMeet::none) {
    meet_events();
    return;
  }
  // Re-enable before the next frame after a disable
  if (reenable_pending_ && source_.waiting_at_start()) {
    reenable_pending_ = false;
    set_enable(true);
    source_.set_hold_sof(false);
    return;
  }
  if (options_.commit_last_line) {
    commit_in_last_line();
    return;
  }
  if (reset_countdown_ > 0 && --reset_countdown_ == 0) do_reset();
  if (reset_at_seen_ >= 0 && seen_total_ >= static_cast<uint64_t>(reset_at_seen_)) {
    reset_at_seen_ = -1;
    do_reset();
  }
  const bool mid_frame = options_.early_commit || options_.disable_mid || options_.enable_mid ||
                         options_.reset == CpdReset::mid;
  if (event_done_ || !mid_frame) return;

  // Act in the middle of frame 0; holding the next start keeps the event inside it
  const CpdInBeat& beat = source_.beat();
  const bool on_bus = source_.presenting() && !beat.filler;
  if (on_bus && beat.frame == 0) source_.set_hold_sof(true);
  const uint32_t height = on_bus ? beat.height : source_set_.height();
  uint32_t line = height / 2;
  if (options_.early_commit) {
    const uint32_t row = options_.fault_line >= 0 ? static_cast<uint32_t>(options_.fault_line) : height / 2;
    line = row - 1;
  }
  const bool reached = (on_bus && beat.frame == 0 && beat.line >= line) ||
                       (source_.waiting_at_start() && source_.frames_built() == 1);
  if (!reached) return;
  event_done_ = true;

  // Once the front end has handled the start, frame 0 is open unless the block is still disabled
  settle_start();
  const bool open = enabled_ && model_.frame_open();
  const uint32_t status = read(DPL_CPD_STATUS);
  if (static_cast<bool>(status & DPL_CPD_STATUS_IDLE) == open)
    fail("STATUS reads 0x%08x in frame 0 with ENABLE %d and the frame %s", status, enabled_, open ? "open" : "not open");
  if (options_.early_commit) {
    commit(changed_set(source_set_, true), "before an early start of frame");
  } else if (options_.disable_mid) {
    set_enable(false);

    // The padded frame leaves without further input
    const bool held = source_.held();
    source_.set_hold(true);
    const uint64_t start = cycle_;
    while (!want_.empty() && cycle_ - start < options_.watchdog) tick();
    wait_idle("the disable");
    source_.set_hold(held);
    reenable_pending_ = true;
    return;
  } else if (options_.enable_mid) {
    set_enable(true);
  } else {
    reset_countdown_ = 1 + random_.range(0, source_set_.width() / 4);
  }
  source_.set_hold_sof(false);
}

void CpdBench::commit_in_last_line() {
  // Commit during the last line of every frame but the last
  const uint32_t frame = next_commit_frame_;
  if (frame + 1 >= options_.frames) return;
  const CpdInBeat& beat = source_.beat();
  const bool on_bus = source_.presenting() && !beat.filler;
  if (on_bus && beat.frame == frame) source_.set_hold_sof(true);
  if ((on_bus && beat.frame == frame && beat.line + 1 >= beat.height) ||
      (source_.waiting_at_start() && source_.frames_built() == frame + 1)) {
    ++next_commit_frame_;
    commit(changed_set(source_set_, false), "during the last line");
  }
}

void CpdBench::do_reset() {
  const uint32_t cycles = options_.reset_cycles ? options_.reset_cycles : static_cast<uint32_t>(random_.range(1, 8));
  note("reset for %u cycles, after %llu output beats, with %zu beats of finished frames still expected", cycles,
       static_cast<unsigned long long>(seen_total_), want_.size());
  ++resets_;

  // Drop the rest of the frame on the bus and send at least one whole frame after the reset
  source_.cut_frame();
  if (!source_.frames_left()) source_.add_frames(1);
  source_.set_hold_sof(true);
  reset_block(cycles);

  program(source_set_);
  commit(source_set_, "after the reset");
  set_enable(true);
  source_.set_hold_sof(false);
}

// Run

void CpdBench::drain() {
  // Wait for every expected beat, then make sure no further beat comes
  source_.set_hold(false);
  while (!want_.empty() || !source_.done()) {
    tick();
    if (last_irq_ && !in_handler_) handle_irq();
  }
  const uint64_t extra = source_set_.width() + 400;
  for (uint64_t k = 0; k < extra; ++k) tick();
  if (!seen_.empty())
    fail("%zu output beats came beyond the model's frames (first taken at cycle %llu)", seen_.size(),
         static_cast<unsigned long long>(seen_.front().cycle));
  if (port_frame_open_) fail("the last output frame has %llu pixels in %llu lines, short of its size",
                             static_cast<unsigned long long>(port_pixels_), static_cast<unsigned long long>(port_lines_));
  wait_idle("the last beat");
}

void CpdBench::final_checks() {
  const uint32_t status = read(DPL_CPD_STATUS);
  const uint32_t expected_status = DPL_CPD_STATUS_IDLE | (model_.pending() ? DPL_CPD_STATUS_PENDING : 0) |
                                   static_cast<uint32_t>(frames_done_ & 0xFFFF) << DPL_CPD_STATUS_FRAME_SHIFT;
  if (status != expected_status) fail("STATUS reads 0x%08x at the end, not 0x%08x", status, expected_status);
  const uint32_t count = read(DPL_CPD_FRAME_COUNT);
  if (count != model_.frame_count()) fail("FRAME_COUNT reads %u at the end, not %u", count, model_.frame_count());
  const uint32_t err = read(DPL_CPD_ERR);
  if (err != model_.err_bits()) fail("ERR reads 0x%02x at the end, not 0x%02x", err, model_.err_bits());
  const uint32_t first = read(DPL_CPD_ERR_FIRST);
  if (first != model_.err_first()) fail("ERR_FIRST reads 0x%08x at the end, not 0x%08x", first, model_.err_first());
  note("end: STATUS 0x%08x FRAME_COUNT %u ERR 0x%02x ERR_FIRST 0x%08x", status, count, err, first);

  // Interrupt bits of the events since the last clear
  uint64_t recorded = 0;
  for (uint32_t code = 1; code <= 6; ++code) recorded += model_.error_count(code);
  const uint32_t irq_status = read(DPL_CPD_IRQ_STATUS);
  const bool ended = !frame_end_cycles_.empty();
  const uint64_t last_end = ended ? frame_end_cycles_.back() : 0;
  const bool done = irq_status & DPL_CPD_IRQ_FRAME_DONE;
  if (ended && last_end > clear_done_cycle_ && !done)
    fail("IRQ_STATUS reads 0x%x at the end, without FRAME_DONE of the last frame", irq_status);
  if (done && (!ended || last_end + kIrqWindow < clear_taken_cycle_))
    fail("IRQ_STATUS reads 0x%x at the end, FRAME_DONE without a frame since the last clear", irq_status);
  const uint64_t errors_shown = errors_seen_ + ((irq_status & DPL_CPD_IRQ_GEOM_ERR) ? 1 : 0);
  if (errors_shown > recorded || (recorded > 0 && errors_shown == 0))
    fail("GEOM_ERR was seen %llu times for %llu geometry errors", static_cast<unsigned long long>(errors_shown),
         static_cast<unsigned long long>(recorded));
  const uint64_t commits_shown = commits_seen_ + ((irq_status & DPL_CPD_IRQ_COMMIT_TAKEN) ? 1 : 0);
  if (commits_shown > model_.commits_taken() || (model_.commits_taken() > 0 && commits_shown == 0))
    fail("COMMIT_TAKEN was seen %llu times for %llu commits taken", static_cast<unsigned long long>(commits_shown),
         static_cast<unsigned long long>(model_.commits_taken()));

  // Mask the bits still set, then unmask them, and see irq follow
  if (irq_status & DPL_CPD_IRQ_ALL) {
    write(DPL_CPD_IRQ_ENABLE, 0);
    for (int k = 0; k < 3; ++k) tick();
    if (last_irq_) fail("irq is high with IRQ_ENABLE 0 (IRQ_STATUS 0x%x)", irq_status);
    write(DPL_CPD_IRQ_ENABLE, irq_status & DPL_CPD_IRQ_ALL);
    for (int k = 0; k < 3; ++k) tick();
    if (!last_irq_) fail("irq is low with IRQ_STATUS and IRQ_ENABLE 0x%x", irq_status & DPL_CPD_IRQ_ALL);
    write(DPL_CPD_IRQ_ENABLE, DPL_CPD_IRQ_ALL);
  }

  // Clear everything and see irq fall
  write(DPL_CPD_ERR, DPL_CPD_ERR_ALL);
  model_.clear_err(DPL_CPD_ERR_ALL);
  write(DPL_CPD_IRQ_STATUS, DPL_CPD_IRQ_ALL);
  if (read(DPL_CPD_ERR) != 0) fail("ERR reads 0x%02x after clearing every bit", fire_.rdata);
  if (read(DPL_CPD_IRQ_STATUS) != 0) fail("IRQ_STATUS reads 0x%x after clearing every bit", fire_.rdata);
  for (int k = 0; k < 4; ++k) tick();
  if (last_irq_) fail("irq is high with IRQ_STATUS clear");
  if (read(DPL_CPD_ID) != DPL_CPD_ID_VALUE) fail("ID reads 0x%08x at the end", fire_.rdata);
}

void CpdBench::report_measurements() {
  std::printf("dpl_cpd_tb: %llu frames done, %llu beats compared, %llu mismatching beats, %u commits, %u resets\n",
              static_cast<unsigned long long>(frames_done_total_ + frames_done_),
              static_cast<unsigned long long>(beats_compared_), static_cast<unsigned long long>(mismatches_), commits_,
              resets_);
  std::printf("dpl_cpd_tb: %llu output pixels flagged saturated, %llu black-clamped\n",
              static_cast<unsigned long long>(saturated_pixels_), static_cast<unsigned long long>(black_pixels_));
  if (truth_applies_)
    std::printf("dpl_cpd_tb: truth check on %llu frames, %llu pixels\n", static_cast<unsigned long long>(truth_frames_),
                static_cast<unsigned long long>(truth_pixels_));
  if (irq_delay_max_ > 0)
    std::printf("dpl_cpd_tb: irq rises %llu to %llu cycles after a frame's last beat\n",
                static_cast<unsigned long long>(irq_delay_min_), static_cast<unsigned long long>(irq_delay_max_));

  // Input acceptance
  if (valid_cycles_ > 0) {
    const double whole = static_cast<double>(accepted_cycles_) / valid_cycles_;
    const double after = valid_after_output_ ? static_cast<double>(accepted_after_output_) / valid_after_output_ : 0.0;
    std::printf("dpl_cpd_tb: input accepted on %llu of %llu valid cycles (%.2f %%), %llu of %llu (%.2f %%) from the "
                "first output beat\n",
                static_cast<unsigned long long>(accepted_cycles_), static_cast<unsigned long long>(valid_cycles_),
                100.0 * whole, static_cast<unsigned long long>(accepted_after_output_),
                static_cast<unsigned long long>(valid_after_output_), 100.0 * after);
    if (options_.expect_accept >= 0.0) {
      const double measured = options_.accept_from_output ? after : whole;
      const bool met = measured >= options_.expect_accept;
      std::printf("dpl_cpd_tb: acceptance target %.2f %%%s: %s\n", 100.0 * options_.expect_accept,
                  options_.accept_from_output ? " from the first output beat" : "", met ? "met" : "MISSED");
      if (!met) fail("input acceptance %.2f %% is below the target %.2f %%", 100.0 * measured, 100.0 * options_.expect_accept);
    }
  } else if (options_.expect_accept >= 0.0) {
    fail("no valid input cycle was counted, so acceptance can't be measured");
  }

  // Latency
  if (measure_latency_) {
    if (latency_samples_ == 0 || line_period_count_ == 0) {
      if (options_.expect_latency) fail("no latency sample was taken");
      return;
    }
    const double period = static_cast<double>(line_period_sum_) / line_period_count_;
    const double target = 3.0 * period + 128.0;
    const double lines = static_cast<double>(max_latency_) / period;
    const uint32_t whole_lines = static_cast<uint32_t>(lines);
    std::printf("dpl_cpd_tb: latency at most %llu cycles = %u line periods + %.0f cycles (line period %.1f cycles, "
                "%llu samples)\n",
                static_cast<unsigned long long>(max_latency_), whole_lines, max_latency_ - whole_lines * period, period,
                static_cast<unsigned long long>(latency_samples_));
    if (options_.expect_latency) {
      const bool met = max_latency_ <= target;
      std::printf("dpl_cpd_tb: latency target 3 line periods + 128 = %.0f cycles: %s\n", target, met ? "met" : "MISSED");
      if (!met) fail("latency %llu cycles exceeds 3 line periods + 128 cycles (%.0f)",
                     static_cast<unsigned long long>(max_latency_), target);
    }
  }
}

int CpdBench::run() {
  int result = 0;
  try {
    report_scope();
    reset_block(options_.reset_cycles ? options_.reset_cycles : static_cast<uint32_t>(random_.range(1, 8)));
    check_registers();
    if (options_.meet == CpdMeet::access) meet_access();
    program(source_set_);
    commit(source_set_, "of the first configuration");
    if (!options_.enable_mid) set_enable(true);
    if (options_.meet == CpdMeet::err) source_.set_hold_line(static_cast<int>(source_set_.height()));
    source_.set_hold(false);

    while (!source_.done()) {
      tick();
      if (last_irq_ && !in_handler_) handle_irq();
      events();
    }
    source_.set_hold_sof(false);
    source_.set_hold_line(-1);
    drain();
    final_checks();
    report_measurements();
    if (options_.meet != CpdMeet::none) meet_report();
  } catch (const CpdAbort& abort) {
    ++failures_;
    std::printf("ERROR [cycle %llu] %s\n", static_cast<unsigned long long>(cycle_), abort.reason.c_str());
    result = 1;
  }
  if (failures_ > 0) {
    std::printf("dpl_cpd_tb: FAIL (%llu errors, %llu cycles)\n", static_cast<unsigned long long>(failures_),
                static_cast<unsigned long long>(cycle_));
    return 1;
  }
  std::printf("dpl_cpd_tb: PASS (%llu cycles)\n", static_cast<unsigned long long>(cycle_));
  return result;
}
