// Color-polarization demosaic front end model

#include <algorithm>

#include "cpd_model.h"

namespace {

constexpr uint32_t kMinWidth = 64;
constexpr uint32_t kMaxWidth = 5376;
constexpr uint32_t kMinHeight = 8;
constexpr uint32_t kMaxHeight = 8192;

}  // namespace

uint32_t CpdSet::width() const {
  uint32_t field = (geom & DPL_CPD_GEOM_WIDTH_MASK) >> DPL_CPD_GEOM_WIDTH_SHIFT;
  return std::clamp(field & ~3u, kMinWidth, kMaxWidth);
}

uint32_t CpdSet::height() const {
  uint32_t field = (geom & DPL_CPD_GEOM_HEIGHT_MASK) >> DPL_CPD_GEOM_HEIGHT_SHIFT;
  return std::clamp(field, kMinHeight, kMaxHeight);
}

uint32_t CpdSet::bits() const {
  switch ((format & DPL_CPD_FORMAT_BITS_MASK) >> DPL_CPD_FORMAT_BITS_SHIFT) {
    case DPL_CPD_FORMAT_BITS_8:
      return 8;
    case DPL_CPD_FORMAT_BITS_10:
      return 10;
    default:
      return 12;
  }
}

uint32_t CpdSet::full_scale() const { return (1u << bits()) - 1; }

bool CpdSet::super() const { return (format & DPL_CPD_FORMAT_MODE) != 0; }

uint32_t CpdSet::out_width() const { return super() ? width() / 4 : width(); }

uint32_t CpdSet::out_height() const { return super() ? (height() + 3) / 4 : height(); }

uint32_t CpdSet::code(uint32_t x, uint32_t y) const {
  uint32_t column = x & 3, row = y & 3;
  uint32_t reg = DPL_CPD_MAP_REG(column, row) == DPL_CPD_MAP0 ? map0 : map1;
  return (reg >> DPL_CPD_MAP_SHIFT(column, row)) & DPL_CPD_MAP_CODE_MASK;
}

uint32_t CpdSet::black(uint32_t quadrant) const {
  uint32_t reg = quadrant < DPL_CPD_QUAD_GB ? black0 : black1;
  uint32_t shift = (quadrant & 1) ? DPL_CPD_BLACK_HI_SHIFT : DPL_CPD_BLACK_LO_SHIFT;
  return (reg >> shift) & DPL_CPD_BLACK_MASK;
}

uint32_t CpdSet::gain(uint32_t color) const {
  uint32_t reg = color < 2 ? wb0 : wb1;
  uint32_t shift = color == 1 ? DPL_CPD_WB_HI_SHIFT : DPL_CPD_WB_LO_SHIFT;
  return (reg >> shift) & DPL_CPD_WB_MASK;
}

bool CpdSet::map_valid() const {
  uint32_t seen = 0;
  for (uint32_t y = 0; y < 4; ++y)
    for (uint32_t x = 0; x < 4; ++x) seen |= 1u << code(x, y);
  return seen == 0xFFFFu;
}

void CpdSet::position(uint32_t channel, uint32_t* cx, uint32_t* cy) const {
  *cx = 0;
  *cy = 0;
  for (uint32_t n = 0; n < 16; ++n) {
    if (code(n & 3, n >> 2) == channel) {
      *cx = n & 3;
      *cy = n >> 2;
      return;
    }
  }
}

bool CpdSet::operator==(const CpdSet& other) const {
  return geom == other.geom && format == other.format && map0 == other.map0 && map1 == other.map1 &&
         black0 == other.black0 && black1 == other.black1 && wb0 == other.wb0 && wb1 == other.wb1;
}

void cpd_condition(uint32_t raw, uint32_t x, uint32_t y, const CpdSet& set, uint16_t* value,
                   uint8_t* flags) {
  uint32_t full = set.full_scale();
  uint8_t mark = 0;

  // Clamp to full scale
  uint32_t pixel = raw & 0xFFFFu;
  if (pixel >= full) {
    pixel = full;
    mark |= kCpdFlagSat;
  }

  // Subtract black level of the quadrant
  uint32_t black = set.black(set.code(x, y) >> 2);
  if (pixel < black) {
    pixel = 0;
    mark |= kCpdFlagBlack;
  } else {
    pixel -= black;
  }

  // Align to 12 bits
  *value = static_cast<uint16_t>(pixel << (12 - set.bits()));
  *flags = mark;
}

void CpdFrontEnd::reset() { *this = CpdFrontEnd(); }

void CpdFrontEnd::set_enable(bool enable) {
  if (enable) {
    if (!enable_) state_ = State::kArmed;
    enable_ = true;
    return;
  }

  // Complete the open frame with pad pixels
  if (state_ == State::kOpen || (state_ == State::kOverrun && line_ < active_.height())) {
    open_.cut_by_disable = true;
    finish_frame();
  }
  state_ = State::kDisabled;
  enable_ = false;
}

void CpdFrontEnd::set_shadow(const CpdSet& set) { shadow_ = set; }

void CpdFrontEnd::commit() { pending_ = true; }

void CpdFrontEnd::clear_err(uint32_t bits) { err_bits_ &= ~(bits & DPL_CPD_ERR_ALL); }

uint64_t CpdFrontEnd::error_count(uint32_t code) const {
  return code < error_counts_.size() ? error_counts_[code] : 0;
}

bool CpdFrontEnd::pop_frame(CpdFrame* frame) {
  if (frames_.empty()) return false;
  *frame = std::move(frames_.front());
  frames_.pop_front();
  return true;
}

bool CpdFrontEnd::pop_error(CpdError* error) {
  if (errors_.empty()) return false;
  *error = errors_.front();
  errors_.pop_front();
  return true;
}

void CpdFrontEnd::record(uint32_t code) {
  CpdError error;
  error.code = code;
  error.frame = static_cast<uint32_t>((frames_started_ - 1) & 0xFFFFu);
  error.beat = beats_;
  if (err_bits_ == 0) {
    err_first_ = (code & DPL_CPD_ERR_FIRST_CODE_MASK) |
                 ((error.frame << DPL_CPD_ERR_FIRST_FRAME_SHIFT) & DPL_CPD_ERR_FIRST_FRAME_MASK);
  }
  err_bits_ |= 1u << code;
  ++error_counts_[code];
  errors_.push_back(error);
}

void CpdFrontEnd::beat(uint64_t data, bool sof, bool eol) {
  switch (state_) {
    case State::kDisabled:
      break;

    case State::kArmed:
      if (sof) start_frame(data, eol);
      break;

    case State::kWaiting:
      if (sof) {
        start_frame(data, eol);
        break;
      }
      if (!extra_recorded_) {
        record(kCpdExtraLines);
        extra_recorded_ = true;
      }
      if (eol && ++dropped_lines_ == active_.height() && !no_sof_recorded_) {
        record(kCpdNoSof);
        no_sof_recorded_ = true;
      }
      break;

    case State::kOpen:
      if (sof) {
        record(kCpdEarlySof);
        open_.cut_by_sof = true;
        finish_frame();
        start_frame(data, eol);
        break;
      }
      take(data, eol);
      break;

    case State::kOverrun:
      if (sof) {
        record(kCpdMissingEol);
        if (line_ < active_.height()) {
          record(kCpdEarlySof);
          open_.cut_by_sof = true;
          finish_frame();
        }
        start_frame(data, eol);
        break;
      }
      if (eol) {
        record(kCpdLongLine);
        state_ = line_ < active_.height() ? State::kOpen : State::kWaiting;
      }
      break;
  }
  ++beats_;
}

void CpdFrontEnd::start_frame(uint64_t data, bool eol) {
  // Take the committed set
  bool took = pending_;
  if (pending_) {
    active_ = shadow_;
    pending_ = false;
    ++commits_taken_;
  }

  // Open the frame with every pixel padded
  open_ = CpdFrame();
  open_.number = static_cast<uint32_t>(frames_started_ & 0xFFFFu);
  open_.set = active_;
  open_.took_commit = took;
  size_t size = static_cast<size_t>(active_.width()) * active_.height();
  open_.value.assign(size, 0);
  open_.flags.assign(size, 0);
  ++frames_started_;
  column_ = 0;
  line_ = 0;
  state_ = State::kOpen;

  take(data, eol);
}

void CpdFrontEnd::take(uint64_t data, bool eol) {
  uint32_t width = open_.width();

  // Condition the four pixels
  for (uint32_t lane = 0; lane < DPL_CPD_LANES; ++lane) {
    uint32_t x = 4 * column_ + lane;
    size_t index = static_cast<size_t>(line_) * width + x;
    uint32_t raw = static_cast<uint32_t>(data >> (16 * lane)) & 0xFFFFu;
    cpd_condition(raw, x, line_, open_.set, &open_.value[index], &open_.flags[index]);
  }
  ++column_;

  // Close the line
  if (column_ == width / 4) {
    end_line();
    if (!eol) state_ = State::kOverrun;
  } else if (eol) {
    record(kCpdShortLine);
    end_line();
  }
}

void CpdFrontEnd::end_line() {
  column_ = 0;
  if (++line_ < active_.height()) return;
  finish_frame();
  state_ = State::kWaiting;
}

void CpdFrontEnd::finish_frame() {
  frames_.push_back(std::move(open_));
  open_ = CpdFrame();
  extra_recorded_ = false;
  no_sof_recorded_ = false;
  dropped_lines_ = 0;
}
