// HDR merge and temporal denoiser front end model

#include <algorithm>
#include <cstdio>

#include "hdr_model.h"

namespace {

constexpr uint32_t kMinWidth = 64;
constexpr uint32_t kMaxWidth = 5376;
constexpr uint32_t kMinHeight = 8;
constexpr uint32_t kMaxHeight = 8192;
constexpr uint64_t kAddressMask = (uint64_t{1} << 40) - 1;

constexpr uint32_t kGeomFields = DPL_HDR_GEOM_WIDTH_MASK | DPL_HDR_GEOM_HEIGHT_MASK;
constexpr uint32_t kFormatFields = DPL_HDR_FORMAT_BITS_MASK | DPL_HDR_FORMAT_PHASE_X | DPL_HDR_FORMAT_PHASE_Y;
constexpr uint32_t kBlackFields = (DPL_HDR_BLACK_MASK << DPL_HDR_BLACK_LO_SHIFT) |
                                  (DPL_HDR_BLACK_MASK << DPL_HDR_BLACK_HI_SHIFT);
constexpr uint32_t kExpoFields = DPL_HDR_EXPO_COUNT_MASK | DPL_HDR_EXPO_SOURCE_COUNT | DPL_HDR_EXPO_FIRST_MASK |
                                 DPL_HDR_EXPO_SYNC | DPL_HDR_EXPO_RESTART | DPL_HDR_EXPO_C_MAX_MASK;
constexpr uint32_t kNoiseFields = DPL_HDR_NOISE_ENTRY_MASK | (DPL_HDR_NOISE_ENTRY_MASK << 16);
constexpr uint32_t kOutFields = DPL_HDR_OUT_SHIFT_MASK | DPL_HDR_OUT_WIDE;

// Find the register behind a shadow offset, with the mask of its fields
uint32_t* locate(HdrSet* set, uint32_t offset, uint32_t* fields) {
  if (offset >= DPL_HDR_GAIN0 && offset < DPL_HDR_WEIGHT0 && offset % 4 == 0) {
    *fields = DPL_HDR_GAIN_MASK;
    return &set->gain[(offset - DPL_HDR_GAIN0) / 4];
  }
  if (offset >= DPL_HDR_WEIGHT0 && offset < DPL_HDR_NOISE0 && offset % 4 == 0) {
    *fields = 0xFFFFFFFFu;
    return &set->weight[(offset - DPL_HDR_WEIGHT0) / 4];
  }
  if (offset >= DPL_HDR_NOISE0 && offset < DPL_HDR_STATE_BASE_LO && offset % 4 == 0) {
    *fields = kNoiseFields;
    return &set->noise[(offset - DPL_HDR_NOISE0) / 4];
  }
  switch (offset) {
    case DPL_HDR_GEOM:
      *fields = kGeomFields;
      return &set->geom;
    case DPL_HDR_FORMAT:
      *fields = kFormatFields;
      return &set->format;
    case DPL_HDR_CLIP_LEVEL:
      *fields = DPL_HDR_CLIP_LEVEL_MASK;
      return &set->clip_level;
    case DPL_HDR_BLACK0:
      *fields = kBlackFields;
      return &set->black0;
    case DPL_HDR_BLACK1:
      *fields = kBlackFields;
      return &set->black1;
    case DPL_HDR_EXPO:
      *fields = kExpoFields;
      return &set->expo;
    case DPL_HDR_STATE_BASE_LO:
      *fields = DPL_HDR_STATE_BASE_LO_MASK;
      return &set->state_base_lo;
    case DPL_HDR_STATE_BASE_HI:
      *fields = DPL_HDR_STATE_BASE_HI_MASK;
      return &set->state_base_hi;
    case DPL_HDR_STATE_PITCH:
      *fields = DPL_HDR_STATE_PITCH_MASK;
      return &set->state_pitch;
    case DPL_HDR_STATE_STRIDE:
      *fields = DPL_HDR_STATE_STRIDE_MASK;
      return &set->state_stride;
    case DPL_HDR_STATE_RING:
      *fields = DPL_HDR_STATE_RING_MASK;
      return &set->state_ring;
    case DPL_HDR_OUT:
      *fields = kOutFields;
      return &set->out;
    default:
      return nullptr;
  }
}

uint32_t byte_mask(uint32_t strobe) {
  uint32_t mask = 0;
  for (uint32_t n = 0; n < 4; ++n)
    if (strobe & (1u << n)) mask |= 0xFFu << (8 * n);
  return mask;
}

}  // namespace

bool HdrSet::write(uint32_t offset, uint32_t value, uint32_t strobe) {
  uint32_t fields = 0;
  uint32_t* reg = locate(this, offset, &fields);
  if (!reg) return false;
  uint32_t mask = byte_mask(strobe);
  *reg = ((*reg & ~mask) | (value & mask)) & fields;
  return true;
}

bool HdrSet::read(uint32_t offset, uint32_t* value) const {
  uint32_t fields = 0;
  const uint32_t* reg = locate(const_cast<HdrSet*>(this), offset, &fields);
  if (!reg) return false;
  *value = *reg & fields;
  return true;
}

HdrSet HdrSet::masked() const {
  HdrSet out;
  for (uint32_t offset = DPL_HDR_GEOM; offset <= DPL_HDR_OUT; offset += 4) {
    uint32_t value = 0;
    if (read(offset, &value)) out.write(offset, value);
  }
  return out;
}

uint32_t HdrSet::width() const {
  uint32_t field = (geom & DPL_HDR_GEOM_WIDTH_MASK) >> DPL_HDR_GEOM_WIDTH_SHIFT;
  return std::clamp(field & ~3u, kMinWidth, kMaxWidth);
}

uint32_t HdrSet::height() const {
  uint32_t field = (geom & DPL_HDR_GEOM_HEIGHT_MASK) >> DPL_HDR_GEOM_HEIGHT_SHIFT;
  return std::clamp(field, kMinHeight, kMaxHeight);
}

uint32_t HdrSet::bits() const {
  switch ((format & DPL_HDR_FORMAT_BITS_MASK) >> DPL_HDR_FORMAT_BITS_SHIFT) {
    case DPL_HDR_FORMAT_BITS_8:
      return 8;
    case DPL_HDR_FORMAT_BITS_10:
      return 10;
    default:
      return 12;
  }
}

uint32_t HdrSet::full_scale() const { return (1u << bits()) - 1; }

uint32_t HdrSet::shift() const { return 12 - bits(); }

uint32_t HdrSet::phase_x() const { return (format & DPL_HDR_FORMAT_PHASE_X) ? 1 : 0; }

uint32_t HdrSet::phase_y() const { return (format & DPL_HDR_FORMAT_PHASE_Y) ? 1 : 0; }

uint32_t HdrSet::clip() const { return clip_level & DPL_HDR_CLIP_LEVEL_MASK; }

uint32_t HdrSet::black(uint32_t x_phase, uint32_t y_phase) const {
  uint32_t reg = (y_phase & 1) ? black1 : black0;
  uint32_t shift = (x_phase & 1) ? DPL_HDR_BLACK_HI_SHIFT : DPL_HDR_BLACK_LO_SHIFT;
  return (reg >> shift) & DPL_HDR_BLACK_MASK;
}

uint32_t HdrSet::count() const {
  uint32_t field = (expo & DPL_HDR_EXPO_COUNT_MASK) >> DPL_HDR_EXPO_COUNT_SHIFT;
  return std::clamp(field, 1u, 4u);
}

bool HdrSet::counted() const { return (expo & DPL_HDR_EXPO_SOURCE_COUNT) != 0; }

uint32_t HdrSet::first() const { return (expo & DPL_HDR_EXPO_FIRST_MASK) >> DPL_HDR_EXPO_FIRST_SHIFT; }

bool HdrSet::sync() const { return (expo & DPL_HDR_EXPO_SYNC) != 0; }

bool HdrSet::restart() const { return (expo & DPL_HDR_EXPO_RESTART) != 0; }

uint32_t HdrSet::c_max() const {
  uint32_t field = (expo & DPL_HDR_EXPO_C_MAX_MASK) >> DPL_HDR_EXPO_C_MAX_SHIFT;
  return std::max(field, 1u);
}

uint32_t HdrSet::gain_of(uint32_t exposure) const { return gain[exposure & 3] & DPL_HDR_GAIN_MASK; }

uint32_t HdrSet::weight_of(uint32_t exposure, uint32_t level) const {
  uint32_t reg = weight[2 * (exposure & 3) + ((level >> 3) & 1)];
  return (reg >> DPL_HDR_WEIGHT_SHIFT(level)) & DPL_HDR_WEIGHT_ENTRY_MASK;
}

uint32_t HdrSet::noise_of(uint32_t level) const {
  return (noise[(level & 15) >> 1] >> DPL_HDR_NOISE_SHIFT(level)) & DPL_HDR_NOISE_ENTRY_MASK;
}

uint64_t HdrSet::base() const {
  return (static_cast<uint64_t>(state_base_hi & DPL_HDR_STATE_BASE_HI_MASK) << 32) |
         (state_base_lo & DPL_HDR_STATE_BASE_LO_MASK);
}

uint64_t HdrSet::pitch() const { return state_pitch & DPL_HDR_STATE_PITCH_MASK; }

uint64_t HdrSet::stride() const { return state_stride & DPL_HDR_STATE_STRIDE_MASK; }

uint32_t HdrSet::ring() const { return (state_ring & DPL_HDR_STATE_RING_MASK) == 3 ? 3 : 2; }

uint32_t HdrSet::row_words() const { return (width() + 7) / 8; }

uint64_t HdrSet::address(uint32_t buffer, uint32_t row, uint32_t word) const {
  return (base() + buffer * pitch() + row * stride() + 32 * static_cast<uint64_t>(word)) & kAddressMask;
}

uint32_t HdrSet::out_shift() const { return std::min(out & DPL_HDR_OUT_SHIFT_MASK, 12u); }

uint32_t HdrSet::out_max() const { return (out & DPL_HDR_OUT_WIDE) ? 65535 : 4095; }

bool HdrSet::forces_restart(const HdrSet& before) const {
  HdrSet now = masked(), old = before.masked();
  return now.restart() || now.geom != old.geom || now.state_base_lo != old.state_base_lo ||
         now.state_base_hi != old.state_base_hi || now.state_pitch != old.state_pitch ||
         now.state_stride != old.state_stride || now.state_ring != old.state_ring;
}

bool HdrSet::operator==(const HdrSet& other) const {
  return geom == other.geom && format == other.format && clip_level == other.clip_level &&
         black0 == other.black0 && black1 == other.black1 && expo == other.expo && gain == other.gain &&
         weight == other.weight && noise == other.noise && state_base_lo == other.state_base_lo &&
         state_base_hi == other.state_base_hi && state_pitch == other.state_pitch &&
         state_stride == other.state_stride && state_ring == other.state_ring && out == other.out;
}

HdrModel::HdrModel(bool track_memory) : track_memory_(track_memory) {}

void HdrModel::reset() {
  HdrMemory kept = std::move(memory_);
  bool track = track_memory_;
  *this = HdrModel(track);
  memory_ = std::move(kept);
}

void HdrModel::set_shadow(const HdrSet& set) { shadow_ = set.masked(); }

void HdrModel::commit() { pending_ = true; }

void HdrModel::set_ctrl(uint32_t ctrl) {
  set_enable((ctrl & DPL_HDR_CTRL_ENABLE) != 0);
  set_out_enable((ctrl & DPL_HDR_CTRL_OUT_ENABLE) != 0);
}

void HdrModel::set_enable(bool enable) {
  ++events_;
  if (enable) {
    if (!enable_) state_ = State::kArmed;
    enable_ = true;
    return;
  }

  // Complete the open frame with pad pixels
  if (frame_open()) cut_frame(false);
  state_ = State::kDisabled;
  enable_ = false;
  restart_pending_ |= kHdrRestartDisable;
}

void HdrModel::set_out_enable(bool enable) { out_enable_ = enable; }

void HdrModel::clear_err(uint32_t bits) { err_bits_ &= ~(bits & DPL_HDR_ERR_ALL); }

bool HdrModel::frame_open() const {
  if (state_ != State::kOpen && state_ != State::kOverrun) return false;
  return !work_.empty() && !work_.back().closed;
}

uint64_t HdrModel::error_count(uint32_t code) const {
  return code < error_counts_.size() ? error_counts_[code] : 0;
}

bool HdrModel::pop_result(HdrResult* result) {
  if (results_.empty()) return false;
  *result = std::move(results_.front());
  results_.pop_front();
  return true;
}

bool HdrModel::pop_error(HdrError* error) {
  if (errors_.empty()) return false;
  *error = errors_.front();
  errors_.pop_front();
  return true;
}

bool HdrModel::refuse(const std::string& why) {
  if (problem_.empty()) problem_ = why;
  return false;
}

void HdrModel::record(uint32_t code, uint32_t frame) {
  HdrError error;
  error.code = code;
  error.frame = frame & 0xFFFFu;
  error.event = events_;
  if (err_bits_ == 0) {
    err_first_ = (code & DPL_HDR_ERR_FIRST_CODE_MASK) |
                 ((error.frame << DPL_HDR_ERR_FIRST_FRAME_SHIFT) & DPL_HDR_ERR_FIRST_FRAME_MASK);
  }
  err_bits_ |= 1u << code;
  ++error_counts_[code];
  errors_.push_back(error);
}

void HdrModel::record_geometry(uint32_t code) { record(code, static_cast<uint32_t>(frames_started_ - 1)); }

void HdrModel::sof_seen() {
  ++events_;
  if (state_ == State::kOpen) {
    record_geometry(kHdrEarlySof);
    cut_frame(true);
    state_ = State::kSofSeen;
  } else if (state_ == State::kOverrun) {
    record_geometry(kHdrMissingEol);
    if (frame_open()) {
      record_geometry(kHdrEarlySof);
      cut_frame(true);
    }
    state_ = State::kSofSeen;
  }
}

void HdrModel::beat(uint64_t data, bool sof, bool eol, uint32_t tag) {
  ++events_;
  switch (state_) {
    case State::kDisabled:
      break;

    case State::kArmed:
      if (sof) start_frame(data, eol, tag);
      break;

    case State::kSofSeen:
      if (sof) {
        start_frame(data, eol, tag);
      } else {
        refuse("a beat without a start of frame was handled after sof_seen()");
      }
      break;

    case State::kWaiting:
      if (sof) {
        start_frame(data, eol, tag);
        break;
      }
      if (!extra_recorded_) {
        record_geometry(kHdrExtraLines);
        extra_recorded_ = true;
      }
      if (eol && ++dropped_lines_ == active_.height() && !no_sof_recorded_) {
        record_geometry(kHdrNoSof);
        no_sof_recorded_ = true;
      }
      break;

    case State::kOpen:
      if (sof) {
        record_geometry(kHdrEarlySof);
        cut_frame(true);
        start_frame(data, eol, tag);
        break;
      }
      take(data, eol);
      break;

    case State::kOverrun:
      if (sof) {
        record_geometry(kHdrMissingEol);
        if (frame_open()) {
          record_geometry(kHdrEarlySof);
          cut_frame(true);
        }
        start_frame(data, eol, tag);
        break;
      }
      if (eol) {
        record_geometry(kHdrLongLine);
        state_ = frame_open() ? State::kOpen : State::kWaiting;
      }
      break;
  }
}

void HdrModel::start_frame(uint64_t data, bool eol, uint32_t tag) {
  // Take the committed set
  bool took = pending_;
  uint32_t causes = restart_pending_;
  if (pending_) {
    HdrSet before = active_;
    active_ = shadow_;
    pending_ = false;
    ++commits_taken_;
    if (active_.restart()) causes |= kHdrRestartCommit;
    HdrSet without = active_;
    without.expo &= ~DPL_HDR_EXPO_RESTART;
    if (without.forces_restart(before)) causes |= kHdrRestartLayout;
  }
  restart_pending_ = 0;

  // Fix the exposure index
  uint32_t count = active_.count();
  uint32_t exposure = 0;
  bool bad_tag = false;
  if (!active_.counted()) {
    exposure = tag & 3;
    bad_tag = exposure >= count;
  } else {
    exposure = took && active_.sync() ? active_.first() : (last_exposure_ + 1) & 3;
    if (exposure >= count) exposure = 0;
  }
  last_exposure_ = exposure;

  // Open the frame with every pixel padded
  Work work;
  HdrFrame& frame = work.frame;
  frame.sequence = frames_started_;
  frame.number = static_cast<uint32_t>(frames_started_ & 0xFFFFu);
  frame.set = active_;
  frame.took_commit = took;
  frame.out_enable = out_enable_;
  frame.tag = tag & 3;
  frame.exposure = exposure;
  frame.bad_tag = bad_tag;
  frame.restart_causes = causes;
  size_t size = static_cast<size_t>(active_.width()) * active_.height();
  frame.raw.assign(size, 0);
  frame.real.assign(size, 0);
  work.restart_causes = causes;
  work_.push_back(std::move(work));
  ++frames_started_;
  if (bad_tag) record(kHdrBadTag, frame.number);

  column_ = 0;
  line_ = 0;
  extra_recorded_ = false;
  no_sof_recorded_ = false;
  dropped_lines_ = 0;
  state_ = State::kOpen;
  resolve();
  take(data, eol);
}

void HdrModel::take(uint64_t data, bool eol) {
  HdrFrame& frame = work_.back().frame;
  uint32_t width = frame.width();

  // Store the four samples
  for (uint32_t lane = 0; lane < DPL_HDR_LANES; ++lane) {
    size_t index = static_cast<size_t>(line_) * width + 4 * column_ + lane;
    frame.raw[index] = static_cast<uint16_t>(data >> (16 * lane));
    frame.real[index] = 1;
  }
  ++column_;

  // Close the line
  if (column_ == width / 4) {
    end_line();
    if (!eol) state_ = State::kOverrun;
  } else if (eol) {
    record_geometry(kHdrShortLine);
    end_line();
  }
}

void HdrModel::end_line() {
  column_ = 0;
  if (++line_ < active_.height()) return;
  close_frame();
  state_ = State::kWaiting;
}

void HdrModel::cut_frame(bool by_sof) {
  HdrFrame& frame = work_.back().frame;
  if (by_sof) {
    frame.cut_by_sof = true;
  } else {
    frame.cut_by_disable = true;
  }
  close_frame();
}

void HdrModel::close_frame() {
  work_.back().closed = true;
  extra_recorded_ = false;
  no_sof_recorded_ = false;
  dropped_lines_ = 0;
  line_ = active_.height();
  resolve();
}

bool HdrModel::next_read(uint64_t* address) const {
  for (const Work& work : work_) {
    if (!work.restart_known) return false;
    if (!work.restart && work.reads_taken < work.read_words.size()) {
      *address = work.read_words[work.reads_taken];
      return true;
    }
  }
  return false;
}

uint64_t HdrModel::writes_owed() const {
  uint64_t owed = 0;
  for (const Work& work : work_)
    if (work.restart_known) owed += work.write_bursts - work.writes_taken;
  return owed;
}

bool HdrModel::bursts(uint64_t sequence, std::vector<HdrBurst>* reads, std::vector<HdrBurst>* writes) const {
  for (const Work& work : work_) {
    if (work.frame.sequence != sequence) continue;
    if (!work.restart_known) return false;
    *reads = work.reads;
    *writes = hdr_bursts(work.frame.set, work.write_buffer);
    return true;
  }
  return false;
}

bool HdrModel::read_beat(uint64_t address, bool error) {
  ++events_;
  if (!track_memory_) return refuse("read_beat() on a model that does not track memory");

  // Find the frame that the beat belongs to
  Work* owner = nullptr;
  for (Work& work : work_) {
    if (!work.restart_known) break;
    if (!work.restart && work.reads_taken < work.read_words.size()) {
      owner = &work;
      break;
    }
  }
  if (!owner) {
    char text[96];
    std::snprintf(text, sizeof text, "read beat at 0x%010llx with no read outstanding",
                  static_cast<unsigned long long>(address));
    return refuse(text);
  }

  // Take it even when the address is wrong, so later beats still line up
  uint64_t expected = owner->read_words[owner->reads_taken];
  size_t index = owner->reads_taken++;
  if (error) {
    owner->read_failed[index] = 1;
    owner->read_errors.push_back(expected);
    record(kHdrReadResp, owner->frame.number);
  }
  bool ok = true;
  if (address != expected) {
    char text[128];
    std::snprintf(text, sizeof text, "read beat at 0x%010llx, expected 0x%010llx (frame %u)",
                  static_cast<unsigned long long>(address), static_cast<unsigned long long>(expected),
                  owner->frame.number);
    ok = refuse(text);
  }
  resolve();
  return ok;
}

bool HdrModel::write_response(bool error) {
  ++events_;
  if (!track_memory_) return refuse("write_response() on a model that does not track memory");

  // Find the frame that the response belongs to
  size_t index = 0;
  for (; index < work_.size(); ++index) {
    const Work& work = work_[index];
    if (!work.restart_known) return refuse("write response before the frame's buffers are known");
    if (work.writes_taken < work.write_bursts) break;
  }
  if (index == work_.size()) return refuse("write response with no write burst outstanding");

  Work& owner = work_[index];
  ++owner.writes_taken;
  if (error) {
    ++owner.write_errors;
    record(kHdrWriteResp, owner.frame.number);

    // Make the next frame handled a restart frame
    if (index + 1 < work_.size()) {
      work_[index + 1].restart_causes |= kHdrRestartWriteError;
      work_[index + 1].frame.restart_causes |= kHdrRestartWriteError;
    } else {
      restart_pending_ |= kHdrRestartWriteError;
    }
  }
  resolve();
  return true;
}

void HdrModel::resolve() {
  bool progress = true;
  while (progress) {
    progress = false;

    // Fix restart and buffers in frame order, each once the frame before it is fully answered
    for (size_t index = 0; index < work_.size(); ++index) {
      Work& work = work_[index];
      if (work.restart_known) continue;
      if (index > 0) {
        const Work& before = work_[index - 1];
        if (!before.restart_known) break;
        if (track_memory_ && before.writes_taken < before.write_bursts) break;
      }
      const HdrSet& set = work.frame.set;
      work.restart = work.restart_causes != 0 || !have_previous_;
      if (!have_previous_) work.restart_causes |= kHdrRestartReset;
      if (work.restart) {
        work.read_buffer = 0;
        work.write_buffer = 0;
      } else {
        work.read_buffer = previous_buffer_;
        work.write_buffer = (previous_buffer_ + 1) % set.ring();
        work.reads = hdr_bursts(set, work.read_buffer);
        for (const HdrBurst& burst : work.reads)
          for (uint32_t n = 0; n < burst.words; ++n) work.read_words.push_back(burst.address + 32 * n);
        work.read_failed.assign(work.read_words.size(), 0);
      }
      work.write_bursts = static_cast<uint32_t>(hdr_bursts(set, work.write_buffer).size());
      work.restart_known = true;
      have_previous_ = true;
      previous_buffer_ = work.write_buffer;
      progress = true;
    }

    // Form results in frame order
    for (Work& work : work_) {
      if (work.formed) continue;
      bool reads_done = !track_memory_ || work.restart || work.reads_taken == work.read_words.size();
      if (!work.closed || !work.restart_known || !reads_done) break;
      form(&work);
      progress = true;
    }

    // Retire frames whose writes are all answered
    while (!work_.empty() && work_.front().formed &&
           (!track_memory_ || work_.front().writes_taken == work_.front().write_bursts)) {
      work_.pop_front();
      progress = true;
    }
  }
}
