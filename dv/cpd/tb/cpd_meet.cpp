// Color-polarization requests that meet in one cycle

#include <algorithm>
#include <cstdio>

#include "Vdpl_cpd_tb.h"
#include "cpd_bench.h"
#include "dpl_cpd_regs.h"

namespace {

const uint64_t kMeetLimit = 20000;

// Offsets swept around the event, in cycles from the event to the write's own cycle
const int kOffsetLow = -3;
const int kOffsetCount = 7;

uint32_t kept_bits(uint32_t address) {
  switch (address) {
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

}  // namespace

// Model side, cycle by cycle

void CpdBench::meet_dispatch(uint64_t now, bool in_fire, const CpdInBeat& in_beat) {
  // Beats reach the model in the cycle in which the front end handles them
  if (in_fire) {
    last_progress_ = cycle_;
    slice_.push_back({in_beat, now});
  }
  const bool write_acts = timed_.active && timed_.acts == now;
  if (write_acts && !probe_.reg_write)
    fail("the write to 0x%02x taken in cycle %llu did not act in the cycle after its transfers", timed_.address,
         static_cast<unsigned long long>(timed_.taken));

  // A clear of ERR comes before the beat of its cycle, every other write after it
  if (write_acts && timed_.address == DPL_CPD_ERR) model_.clear_err(timed_.data & DPL_CPD_ERR_ALL);
  if (probe_.beat_handled) {
    beat_handled_cycle_ = now;
    if (slice_.empty()) {
      fail("the front end handled a beat that the port never took");
    } else {
      const SliceBeat taken = slice_.front();
      slice_.pop_front();
      if (taken.beat.sof != probe_.sof_handled)
        fail("the front end handled a beat with tuser %d, the port took it with tuser %d", probe_.sof_handled,
             taken.beat.sof);
      on_input(taken.beat, taken.cycle);
    }
  }
  if (probe_.sof_handled) sof_handled_cycle_ = now;
  if (write_acts) meet_act(now);
  for (int bit = 0; bit < 3; ++bit)
    if (probe_.irq_event >> bit & 1) irq_event_cycle_[bit] = now;
  if (probe_.geom_err) geom_err_cycle_ = now;

  // Transfers of the placed accesses
  if (timed_.active) {
    timed_.address_taken = timed_.address_taken || fire_.aw;
    timed_.data_taken = timed_.data_taken || fire_.w;
    if (timed_.acts == ~0ull && timed_.address_taken && timed_.data_taken) {
      timed_.taken = now;
      timed_.acts = now + 1;
    }
    if (fire_.b) {
      timed_.answered = true;
      timed_.answer_cycle = now;
      timed_.response = fire_.bresp;
      if (timed_.address == DPL_CPD_IRQ_STATUS && timed_.data & DPL_CPD_IRQ_FRAME_DONE) clear_done_cycle_ = now;
    }
  }
  if (timed_read_.active) {
    if (fire_.ar) {
      timed_read_.address_taken = true;
      timed_read_.taken = now;
      timed_read_.acts = now + 1;
    }
    if (fire_.r) {
      timed_read_.answered = true;
      timed_read_.read_data = fire_.rdata;
      timed_read_.response = fire_.rresp;
    }
  }
}

void CpdBench::meet_act(uint64_t now) {
  // Apply the write to the model in its own cycle
  const uint32_t data = timed_.data;
  switch (timed_.address) {
    case DPL_CPD_COMMIT:
      if (data & DPL_CPD_COMMIT_GO) {
        model_.commit();
        ++commits_;
      }
      break;
    case DPL_CPD_CTRL:
      model_.set_enable(data & DPL_CPD_CTRL_ENABLE);
      enabled_ = data & DPL_CPD_CTRL_ENABLE;
      counting_ = enabled_;
      take_model_frames();
      break;
    case DPL_CPD_IRQ_STATUS:
      if (data & DPL_CPD_IRQ_FRAME_DONE) clear_taken_cycle_ = now - 1;
      break;
    case DPL_CPD_ERR:
    case DPL_CPD_IRQ_ENABLE:
      break;
    default: {
      uint32_t* field = nullptr;
      switch (timed_.address) {
        case DPL_CPD_GEOM: field = &shadow_.geom; break;
        case DPL_CPD_FORMAT: field = &shadow_.format; break;
        case DPL_CPD_MAP0: field = &shadow_.map0; break;
        case DPL_CPD_MAP1: field = &shadow_.map1; break;
        case DPL_CPD_BLACK0: field = &shadow_.black0; break;
        case DPL_CPD_BLACK1: field = &shadow_.black1; break;
        case DPL_CPD_WB0: field = &shadow_.wb0; break;
        case DPL_CPD_WB1: field = &shadow_.wb1; break;
        default: break;
      }
      if (field) {
        const uint32_t keep = kept_bits(timed_.address);
        *field = (*field & ~keep) | (data & keep);
        model_.set_shadow(shadow_);
      }
    }
  }
}

void CpdBench::meet_drive() {
  // Offer each placed access from its cycle on
  if (timed_.active) {
    const bool offered = cycle_ >= timed_.offer;
    control_.awaddr = timed_.address;
    control_.wdata = timed_.data;
    control_.wstrb = 0xF;
    control_.awvalid = offered && !timed_.address_taken;
    control_.wvalid = offered && !timed_.data_taken;
    control_.bready = timed_.address_taken && timed_.data_taken && !timed_.answered;
  }
  if (timed_read_.active) {
    control_.araddr = timed_read_.address;
    control_.arvalid = cycle_ >= timed_read_.offer && !timed_read_.address_taken;
    control_.rready = timed_read_.address_taken && !timed_read_.answered;
  }
}

void CpdBench::meet_run_until(uint64_t limit_cycles, const char* what, const std::function<bool()>& finished) {
  const uint64_t start = cycle_;
  for (;;) {
    meet_drive();
    tick();
    if (finished()) break;
    if (cycle_ - start > limit_cycles)
      abort_run("%s did not complete within %llu cycles", what, static_cast<unsigned long long>(limit_cycles));
  }
  control_ = ControlPins();
}

// Placing one write against an event

int CpdBench::meet_next_offset() { return kOffsetLow + static_cast<int>(meet_index_++ % kOffsetCount); }

void CpdBench::meet_settle() {
  // Let the output drain and the input register slice empty, answering interrupts
  const uint64_t start = cycle_;
  while (!want_.empty() || !seen_.empty() || !slice_.empty()) {
    tick();
    if (last_irq_ && !in_handler_) handle_irq();
    if (cycle_ - start > kMeetLimit) abort_run("the pipeline did not drain before a placed write");
  }
  for (int k = 0; k < 16; ++k) tick();
  if (last_irq_ && !in_handler_) handle_irq();
}

int64_t CpdBench::meet_at_start(uint32_t address, uint32_t data) {
  // Release the held start of frame and place the write at an offset from the cycle the front end handles it
  const int offset = meet_next_offset();
  const uint64_t release = cycle_ + 4;
  timed_ = TimedAccess();
  timed_.active = true;
  timed_.address = address;
  timed_.data = data;
  timed_.offer = static_cast<uint64_t>(static_cast<int64_t>(release) + start_delay_ + offset - 1);
  bool released = false;
  bool presented = false;
  meet_run_until(kMeetLimit, "a write beside a start of frame", [&]() {
    if (!released && cycle_ >= release) {
      source_.set_hold_sof(false);
      released = true;
    } else if (released && !presented && source_.presenting() && source_.beat().sof) {
      source_.set_hold_sof(true);
      presented = true;
    }
    const bool handled = presented && sof_handled_cycle_ > release;
    return handled && timed_.answered && cycle_ > std::max(sof_handled_cycle_, timed_.acts) + 2;
  });
  timed_.active = false;
  if (timed_.response != 0) fail("write of 0x%02x beside a start of frame answered with %u", address, timed_.response);
  start_delay_ = static_cast<int64_t>(sof_handled_cycle_ - release);
  const int64_t met = static_cast<int64_t>(timed_.acts) - static_cast<int64_t>(sof_handled_cycle_);
  note("meet: write 0x%08x to 0x%02x acts in cycle %llu, the front end handles the start of frame in cycle %llu "
       "(offset %lld)",
       data, address, static_cast<unsigned long long>(timed_.acts), static_cast<unsigned long long>(sof_handled_cycle_),
       static_cast<long long>(met));
  meet_tally(met);
  return met;
}

int64_t CpdBench::meet_at_frame_end(uint32_t address, uint32_t data) {
  // Hold the frame's last beat at the port, then take it with the write placed around it
  meet_run_until(kMeetLimit, "the last beat of a frame", [&]() {
    stall_output_ = seen_.empty() && !want_.empty() && want_.front().frame_end;
    return stall_output_ && out_valid_;
  });
  const int offset = meet_next_offset();
  const uint64_t release = cycle_ + 4;
  const size_t ends = frame_end_cycles_.size();
  timed_ = TimedAccess();
  timed_.active = true;
  timed_.address = address;
  timed_.data = data;
  timed_.offer = static_cast<uint64_t>(static_cast<int64_t>(release) + offset - 1);
  meet_run_until(kMeetLimit, "a write beside the last beat of a frame", [&]() {
    if (cycle_ >= release) {
      stall_output_ = false;
      force_ready_ = true;
    }
    return frame_end_cycles_.size() > ends && timed_.answered &&
           cycle_ > std::max(frame_end_cycles_.back(), timed_.acts) + 2;
  });
  force_ready_ = false;
  timed_.active = false;
  const uint64_t last = frame_end_cycles_.back();
  if (irq_event_cycle_[0] != last)
    fail("FRAME_DONE was set by an event in cycle %llu, not in cycle %llu of the frame's last beat",
         static_cast<unsigned long long>(irq_event_cycle_[0]), static_cast<unsigned long long>(last));
  const int64_t met = static_cast<int64_t>(timed_.acts) - static_cast<int64_t>(last);
  note("meet: write 0x%08x to 0x%02x acts in cycle %llu, the frame's last beat is taken in cycle %llu (offset %lld)",
       data, address, static_cast<unsigned long long>(timed_.acts), static_cast<unsigned long long>(last),
       static_cast<long long>(met));
  meet_tally(met);
  return met;
}

int64_t CpdBench::meet_at_line(uint32_t address, uint32_t data) {
  // Release the line held at the source and place the write around the cycle its first beat is handled
  const int line = static_cast<int>(source_set_.height());
  const int offset = meet_next_offset();
  const uint64_t release = cycle_ + 4;
  timed_ = TimedAccess();
  timed_.active = true;
  timed_.address = address;
  timed_.data = data;
  timed_.offer = static_cast<uint64_t>(static_cast<int64_t>(release) + start_delay_ + offset - 1);
  bool released = false;
  bool presented = false;
  uint64_t handled = 0;
  meet_run_until(kMeetLimit, "a write beside a dropped line", [&]() {
    if (!released && cycle_ >= release) {
      source_.set_hold_line(-1);
      released = true;
    } else if (released && !presented && source_.presenting()) {
      source_.set_hold_line(line);
      presented = true;
    }
    if (presented && handled == 0 && beat_handled_cycle_ > release) handled = beat_handled_cycle_;
    return handled > 0 && timed_.answered && cycle_ > std::max(handled, timed_.acts) + 3;
  });
  timed_.active = false;
  start_delay_ = static_cast<int64_t>(handled - release);
  const int64_t met = static_cast<int64_t>(timed_.acts) - static_cast<int64_t>(handled);
  note("meet: write 0x%08x to 0x%02x acts in cycle %llu, the front end handles the first dropped beat in cycle %llu "
       "and reports its code in cycle %llu (offset %lld)",
       data, address, static_cast<unsigned long long>(timed_.acts), static_cast<unsigned long long>(handled),
       static_cast<unsigned long long>(geom_err_cycle_), static_cast<long long>(met));
  meet_tally(met);
  return met;
}

void CpdBench::meet_tally(int64_t offset) { ++meet_offsets_[offset]; }

// Experiments

void CpdBench::meet_events() {
  // Frame 0 runs as usual; each later frame carries one experiment
  const CpdMeet kind = options_.meet;
  if (kind == CpdMeet::access) return;
  if (kind == CpdMeet::err) {
    if (!source_.holding_line()) return;
    const uint32_t frame = source_.next_beat_frame();
    if (frame >= 1) {
      meet_err(frame);
      return;
    }

    // Let frame 0 record the first code
    const int line = static_cast<int>(source_set_.height());
    source_.set_hold_line(-1);
    meet_run_until(kMeetLimit, "the dropped line of frame 0", [&]() { return source_.presenting(); });
    source_.set_hold_line(line);
    return;
  }
  if (kind == CpdMeet::slice) {
    const CpdInBeat& beat = source_.beat();
    if (source_.presenting() && !beat.filler && beat.frame >= 1 && beat.frame == meet_frame_ &&
        beat.line == beat.height / 2) {
      ++meet_frame_;
      meet_slice(beat.frame);
    } else if (source_.presenting() && !beat.filler && beat.frame > meet_frame_) {
      meet_frame_ = beat.frame;
    }
    return;
  }

  // The others act at a held start of frame
  if (source_.presenting() && source_.beat().sof) source_.set_hold_sof(true);
  if (!source_.waiting_at_start()) return;
  const uint32_t frame = source_.frames_built();
  if (frame == 0 || frame < meet_frame_) {
    source_.set_hold_sof(false);
    return;
  }
  meet_frame_ = frame + 1;
  if (kind == CpdMeet::commit) meet_commit(frame);
  else if (kind == CpdMeet::shadow) meet_shadow(frame);
  else if (kind == CpdMeet::enable) meet_enable(frame);
  else if (kind == CpdMeet::clear) meet_clear(frame);
}

void CpdBench::meet_commit(uint32_t frame) {
  meet_settle();
  if (model_.pending()) {
    note("meet: frame %u takes the commit left pending", frame);
    source_.set_hold_sof(false);
    return;
  }

  // Stage a set that differs in mode and gains, then place the COMMIT
  const uint32_t format = shadow_.format ^ DPL_CPD_FORMAT_MODE;
  write_shadow(DPL_CPD_FORMAT, format);
  write_shadow(DPL_CPD_WB0, static_cast<uint32_t>(random_.range(0x4000, 0xFFFF)) |
                                static_cast<uint32_t>(random_.range(0x4000, 0xFFFF)) << DPL_CPD_WB_HI_SHIFT);
  write_shadow(DPL_CPD_WB1, static_cast<uint32_t>(random_.range(0x4000, 0xFFFF)));
  const int64_t offset = meet_at_start(DPL_CPD_COMMIT, DPL_CPD_COMMIT_GO);

  // The frame takes the set only from a commit that acted before the start of frame
  const bool stays = offset >= 0;
  const uint32_t status = read(DPL_CPD_STATUS);
  if (static_cast<bool>(status & DPL_CPD_STATUS_PENDING) != stays)
    fail("COMMIT acting at offset %lld from the start of frame leaves STATUS 0x%08x; PENDING should be %d",
         static_cast<long long>(offset), status, stays);
  if (model_.pending() != stays) fail("the model's commit is %s at offset %lld", model_.pending() ? "pending" : "taken",
                                      static_cast<long long>(offset));
  if ((model_.active().format == format) == stays)
    fail("the model's frame %u has FORMAT 0x%x at offset %lld", frame, model_.active().format,
         static_cast<long long>(offset));
}

void CpdBench::meet_shadow(uint32_t frame) {
  // Commit the set as it stands, then place a FORMAT write that changes the mode
  meet_settle();
  write(DPL_CPD_COMMIT, DPL_CPD_COMMIT_GO);
  model_.commit();
  ++commits_;
  const uint32_t before = shadow_.format;
  const uint32_t format = before ^ DPL_CPD_FORMAT_MODE;
  const int64_t offset = meet_at_start(DPL_CPD_FORMAT, format);

  // The frame sees the write only if it acted before the start of frame
  const uint32_t want = offset < 0 ? format : before;
  if (model_.active().format != want)
    fail("the model's frame %u has FORMAT 0x%x, not 0x%x, at offset %lld", frame, model_.active().format, want,
         static_cast<long long>(offset));
  const uint32_t status = read(DPL_CPD_STATUS);
  if (status & DPL_CPD_STATUS_PENDING) fail("STATUS 0x%08x is still pending after the start of frame", status);
  if (read(DPL_CPD_FORMAT) != format) fail("FORMAT reads 0x%08x after the write of 0x%08x", fire_.rdata, format);
}

void CpdBench::meet_enable(uint32_t frame) {
  // Alternate a disable and an enable, each placed against a start of frame
  meet_settle();
  const bool enable = !enabled_;
  const uint64_t started = model_.frames_started();
  const int64_t offset = meet_at_start(DPL_CPD_CTRL, enable ? DPL_CPD_CTRL_ENABLE : 0);
  const bool opened = model_.frames_started() != started;
  if (opened != (enable ? offset < 0 : offset >= 0))
    fail("the model %s frame %u after %s at offset %lld", opened ? "opened" : "did not open", frame,
         enable ? "an enable" : "a disable", static_cast<long long>(offset));
  const uint32_t count = read(DPL_CPD_FRAME_COUNT);
  if (count != model_.frame_count())
    fail("FRAME_COUNT reads %u after %s at offset %lld, the model %u", count, enable ? "an enable" : "a disable",
         static_cast<long long>(offset), model_.frame_count());
  note("meet: %s at offset %lld, frame %u %s", enable ? "enable" : "disable", static_cast<long long>(offset), frame,
       opened ? (enable ? "is taken" : "is opened and padded") : "is dropped");
}

void CpdBench::meet_clear(uint32_t frame) {
  // Clear FRAME_DONE around the last beat of the frame before, if it is still to come
  meet_run_until(kMeetLimit, "the input register slice emptying", [&]() { return slice_.empty(); });
  if (!want_.empty() && want_.back().frame_end) {
    const int64_t offset = meet_at_frame_end(DPL_CPD_IRQ_STATUS, DPL_CPD_IRQ_FRAME_DONE);
    const uint32_t status = read(DPL_CPD_IRQ_STATUS);
    if (static_cast<bool>(status & DPL_CPD_IRQ_FRAME_DONE) != (offset <= 0))
      fail("IRQ_STATUS reads 0x%x after clearing FRAME_DONE at offset %lld from its event", status,
           static_cast<long long>(offset));
  }

  // Commit, then clear COMMIT_TAKEN around the start of frame that takes the commit
  meet_settle();
  write(DPL_CPD_COMMIT, DPL_CPD_COMMIT_GO);
  model_.commit();
  ++commits_;
  const int64_t offset = meet_at_start(DPL_CPD_IRQ_STATUS, DPL_CPD_IRQ_COMMIT_TAKEN);
  if (irq_event_cycle_[2] != sof_handled_cycle_)
    fail("COMMIT_TAKEN was set by an event in cycle %llu, not in cycle %llu of the start of frame",
         static_cast<unsigned long long>(irq_event_cycle_[2]), static_cast<unsigned long long>(sof_handled_cycle_));
  const uint32_t status = read(DPL_CPD_IRQ_STATUS);
  if (static_cast<bool>(status & DPL_CPD_IRQ_COMMIT_TAKEN) != (offset <= 0))
    fail("IRQ_STATUS reads 0x%x after clearing COMMIT_TAKEN at offset %lld from its event (frame %u)", status,
         static_cast<long long>(offset), frame);
}

void CpdBench::meet_err(uint32_t frame) {
  // Let the slice empty, so that the first dropped beat is handled soon after it is released
  const uint64_t start = cycle_;
  while (!slice_.empty() || cycle_ - start < 16) {
    tick();
    if (cycle_ - start > kMeetLimit) abort_run("the input register slice did not empty");
  }

  // Clear GEOM_ERR on every other frame around the dropped beat that records EXTRA_LINES again
  if (meet_turns_++ % 2 == 1) {
    const int64_t offset = meet_at_line(DPL_CPD_IRQ_STATUS, DPL_CPD_IRQ_GEOM_ERR);
    const uint32_t status = read(DPL_CPD_IRQ_STATUS);
    if (static_cast<bool>(status & DPL_CPD_IRQ_GEOM_ERR) != (offset <= 0))
      fail("IRQ_STATUS reads 0x%x after clearing GEOM_ERR at offset %lld from the dropped beat of frame %u", status,
           static_cast<long long>(offset), frame);
    return;
  }

  // Clear EXTRA_LINES itself on the others, and see ERR_FIRST take the new code only after a clear
  const uint32_t first_before = model_.err_first();
  const bool clear_before = model_.err_bits() == 0;
  const int64_t offset = meet_at_line(DPL_CPD_ERR, DPL_CPD_ERR_EXTRA_LINES);
  const bool kept = offset <= 0;
  if (static_cast<bool>(model_.err_bits() & DPL_CPD_ERR_EXTRA_LINES) != kept)
    fail("the model's ERR is 0x%02x after a clear at offset %lld", model_.err_bits(), static_cast<long long>(offset));
  if ((model_.err_first() != first_before) != (kept || clear_before))
    fail("the model's ERR_FIRST is 0x%08x after a clear at offset %lld", model_.err_first(),
         static_cast<long long>(offset));
  const uint32_t err = read(DPL_CPD_ERR);
  const uint32_t first = read(DPL_CPD_ERR_FIRST);
  if (err != model_.err_bits() || first != model_.err_first())
    fail("ERR 0x%02x and ERR_FIRST 0x%08x after a clear at offset %lld from the dropped beat of frame %u; "
         "expected 0x%02x and 0x%08x",
         err, first, static_cast<long long>(offset), frame, model_.err_bits(), model_.err_first());
}

void CpdBench::meet_access() {
  // Read and write one register with the write placed around the read's sampling cycle
  const uint32_t addresses[] = {DPL_CPD_WB1, DPL_CPD_IRQ_ENABLE, DPL_CPD_GEOM};
  uint32_t values[3] = {shadow_.wb1, DPL_CPD_IRQ_ALL, shadow_.geom};
  for (int round = 0; round < 3; ++round)
    for (uint32_t k = 0; k < 3; ++k) {
      const uint32_t address = addresses[k];
      const uint32_t mask = kept_bits(address);
      uint32_t data = static_cast<uint32_t>(random_.next()) & mask;
      if (data == values[k]) data ^= mask & 0x5;
      const int offset = -2 + static_cast<int>((meet_index_++) % 5);
      const uint64_t base = cycle_ + 2;
      timed_read_ = TimedAccess();
      timed_read_.active = true;
      timed_read_.is_read = true;
      timed_read_.address = address;
      timed_read_.offer = base;
      timed_ = TimedAccess();
      timed_.active = true;
      timed_.address = address;
      timed_.data = data;
      timed_.offer = static_cast<uint64_t>(static_cast<int64_t>(base) + offset);
      meet_run_until(kMeetLimit, "a read and a write of one register", [&]() {
        return timed_.answered && timed_read_.answered;
      });
      timed_.active = false;
      timed_read_.active = false;
      const int64_t met = static_cast<int64_t>(timed_.acts) - static_cast<int64_t>(timed_read_.acts);
      const uint32_t want = met < 0 ? data : values[k];
      note("meet: read of 0x%02x samples in cycle %llu, the write of 0x%08x acts in cycle %llu (offset %lld), the "
           "read returns 0x%08x",
           address, static_cast<unsigned long long>(timed_read_.acts), data,
           static_cast<unsigned long long>(timed_.acts), static_cast<long long>(met), timed_read_.read_data);
      meet_tally(met);
      if (timed_read_.read_data != want)
        fail("read of 0x%02x returns 0x%08x with a write of 0x%08x at offset %lld; expected 0x%08x", address,
             timed_read_.read_data, data, static_cast<long long>(met), want);
      values[k] = data;
    }
  write(DPL_CPD_IRQ_ENABLE, DPL_CPD_IRQ_ALL);
}

void CpdBench::meet_slice(uint32_t frame) {
  // Stall the output until the input register slice is full, then disable
  stall_output_ = true;
  meet_run_until(kMeetLimit, "the input register slice filling", [&]() {
    return !fire_.video_ready && source_.presenting();
  });
  timed_ = TimedAccess();
  timed_.active = true;
  timed_.address = DPL_CPD_CTRL;
  timed_.data = 0;
  timed_.offer = cycle_;
  meet_run_until(kMeetLimit, "a disable with the slice full", [&]() { return timed_.answered && cycle_ > timed_.acts + 4; });
  timed_.active = false;
  stall_output_ = false;
  note("meet: disable acts in cycle %llu in frame %u with the input register slice full",
       static_cast<unsigned long long>(timed_.acts), frame);

  // Enable again two lines on, while the slice passes the rest of the frame
  const uint32_t line = source_.beat().line + 2;
  meet_run_until(kMeetLimit, "the frame going on", [&]() {
    const CpdInBeat& beat = source_.beat();
    return source_.done() || (source_.presenting() && (beat.line >= line || beat.frame != frame));
  });
  timed_ = TimedAccess();
  timed_.active = true;
  timed_.address = DPL_CPD_CTRL;
  timed_.data = DPL_CPD_CTRL_ENABLE;
  timed_.offer = cycle_ + random_.range(0, 3);
  bool busy = false;
  meet_run_until(kMeetLimit, "an enable in mid-frame", [&]() {
    if (timed_.acts == cycle_ - 1) busy = probe_.beat_handled && !probe_.sof_handled;
    return timed_.answered && cycle_ > timed_.acts + 1;
  });
  timed_.active = false;
  note("meet: enable acts in cycle %llu in frame %u%s", static_cast<unsigned long long>(timed_.acts), frame,
       busy ? " while the front end drops a beat from the slice" : "");
  meet_tally(busy ? 0 : 1);
}

void CpdBench::meet_report() {
  std::string text;
  for (const auto& entry : meet_offsets_) {
    char part[40];
    std::snprintf(part, sizeof(part), " %+lld:%u", static_cast<long long>(entry.first), entry.second);
    text += part;
  }
  std::printf("dpl_cpd_tb: meet %s, offsets and counts%s\n", cpd_meet_name(options_.meet), text.c_str());
  if (options_.meet == CpdMeet::slice) {
    if (meet_offsets_[0] == 0) fail("no enable acted while the front end dropped a beat from the slice");
    return;
  }
  for (int offset = -1; offset <= 1; ++offset)
    if (meet_offsets_[offset] == 0)
      fail("the sweep never placed the request at offset %d from its event", offset);
}
