// HDR requests that meet in one cycle

#include <cstdio>

#include "dpl_hdr_regs.h"
#include "hdr_bench.h"

namespace {

const uint32_t kBadTagBit = 1u << DPL_HDR_ERR_CODE_BAD_TAG;

// Cycles from a start of frame handled to the register reads that show its outcome
const int kSettle = 2;

// Tag of each frame of the tag sweep, bad under a count of 2 and good under 3
const uint32_t kJudgedTag = 2;

}  // namespace

// Placement shared by the sweeps

bool HdrBench::sweep_ready() {
  // Hold each next start of frame, and go on only with the source waiting before it
  if (!source_.waiting_at_start()) {
    const CpdInBeat& beat = source_.beat();
    if (source_.presenting() && !beat.filler && beat.line + 1 >= beat.height) source_.set_hold_sof(true);
    return false;
  }
  if (!source_.frames_left() || source_.frames_built() == 0 || release_at_ != 0) return false;
  if (sweep_learned_ < 0) return false;
  wait_idle("a frame of the sweep");
  return true;
}

void HdrBench::write_visible_change() {
  // Change the output shift and the first gain, which every output pixel shows
  const uint32_t values[2] = {(shadow_.out + 1) % 8, 0x100 + static_cast<uint32_t>(random_.range(0, 0xFF))};
  const uint32_t addresses[2] = {DPL_HDR_OUT, DPL_HDR_GAIN0};
  for (int k = 0; k < 2; ++k) {
    uint32_t value = 0;
    shadow_.read(addresses[k], &value);
    if (value != values[k]) write_shadow(addresses[k], values[k]);
  }
}

int HdrBench::sweep_next_offset() {
  const int span = static_cast<int>(options_.sweep);
  return -span + static_cast<int>(sweep_step_++ % (2 * options_.sweep + 1));
}

uint64_t HdrBench::sweep_release(int offer_offset) {
  // Release the held start of frame and run to the cycle in which the write is offered
  const uint64_t release = cycle_ + options_.sweep + 4;
  const int64_t target = static_cast<int64_t>(release) + sweep_learned_ + offer_offset;
  release_at_ = release;
  sweep_release_cycle_ = release;
  while (static_cast<int64_t>(cycle_) < target) tick();
  return release;
}

void HdrBench::sweep_wait_take(uint64_t takes, uint64_t release) {
  while (takes_total_ == takes) {
    tick();
    if (cycle_ > release && cycle_ - release > options_.watchdog)
      abort_run("the start of frame of the sweep was never handled");
  }
}

bool HdrBench::sweep_wait_head(uint64_t takes, uint64_t drops, uint64_t release) {
  // Run until the front end handles the start of frame or drops it; true when handled
  while (takes_total_ == takes && drops_total_ == drops) {
    tick();
    if (cycle_ > release && cycle_ - release > options_.watchdog)
      abort_run("the start of frame of the sweep was neither handled nor dropped");
  }
  return takes_total_ != takes;
}

int64_t HdrBench::sweep_place_commit(int offset) {
  // Write COMMIT at an offset from the next start of frame, and measure the offset reached
  const uint64_t takes = takes_total_;
  const uint64_t release = sweep_release(offset - 1);
  write(DPL_HDR_COMMIT, DPL_HDR_COMMIT_GO, 0xF, true);
  ++commits_;
  sweep_wait_take(takes, release);
  const int64_t measured = commit_write_cycle_ - static_cast<int64_t>(last_take_cycle_);
  for (int k = 0; k < kSettle; ++k) tick();
  return measured;
}

void HdrBench::sweep_follow() {
  // Let the next start of frame go without a placed request
  const uint64_t takes = takes_total_;
  release_at_ = cycle_ + 1;
  sweep_wait_take(takes, release_at_);
  for (int k = 0; k < kSettle; ++k) tick();
}

void HdrBench::check_frame_count(const char* when) {
  const uint32_t count = read(DPL_HDR_FRAME_COUNT);
  if (count != model_.frame_count()) fail("FRAME_COUNT reads %u %s, the model %u", count, when, model_.frame_count());
}

void HdrBench::sweep_count(int64_t measured, const char* outcome) {
  ++sweep_offsets_[measured];
  if (measured == 0) ++sweep_hits_;
  if (outcome) sweep_outcomes_[measured] = outcome;
}

// COMMIT around a start of frame

void HdrBench::sweep_commit() {
  if (!sweep_ready()) return;
  write_visible_change();

  const int offset = sweep_next_offset();
  const uint64_t takes = takes_total_;
  const uint64_t release = sweep_release(offset);
  write(DPL_HDR_COMMIT, DPL_HDR_COMMIT_GO, 0xF, true);
  ++commits_;
  sweep_wait_take(takes, release);
  const int64_t measured = commit_write_cycle_ - static_cast<int64_t>(last_take_cycle_);
  sweep_count(measured, nullptr);
  note("sweep: COMMIT taken %lld cycles from the start of frame handled (aimed at %d)", static_cast<long long>(measured),
       offset);
}

// W1C write to ERR or IRQ_STATUS around a bad tag

void HdrBench::sweep_err() {
  if (!sweep_ready()) return;

  // Alternate between ERR and IRQ_STATUS. The offsets repeat after an odd number of writes, so both registers
  // meet every offset.
  if (sweep_step_ % 2 == 1) {
    sweep_irq_clear();
    return;
  }

  // The bad tag of the frame before set bit 9 again after any earlier clear
  if (model_.err_bits() != kBadTagBit)
    fail("model: ERR 0x%03x before the clear at frame %llu, not bit 9 alone", model_.err_bits(),
         static_cast<unsigned long long>(model_.frames_started()));

  // Clear the only bit set at an offset from the next bad tag
  const uint32_t first_before = model_.err_first();
  const int offset = sweep_next_offset();
  const uint64_t takes = takes_total_;
  const uint64_t release = sweep_release(offset - 1);
  write(DPL_HDR_ERR, kBadTagBit, 0xF, true);
  err_written_ = true;
  const int64_t written = static_cast<int64_t>(write_taken_cycle_);
  sweep_wait_take(takes, release);
  const int64_t measured = written - static_cast<int64_t>(last_take_cycle_);
  for (int k = 0; k < kSettle; ++k) tick();

  // A clear in or before the cycle of the bad tag leaves the new bit set and ERR_FIRST naming the new frame
  const uint32_t frame = (model_.frame_count() - 1) & 0xFFFFu;
  const bool kept = measured <= 0;
  const uint32_t err_expected = kept ? kBadTagBit : 0;
  const uint32_t first_expected =
      kept ? (DPL_HDR_ERR_CODE_BAD_TAG | frame << DPL_HDR_ERR_FIRST_FRAME_SHIFT) : first_before;
  if (model_.err_bits() != err_expected || model_.err_first() != first_expected)
    fail("model: ERR 0x%03x and ERR_FIRST 0x%08x after a clear %lld cycles from a bad tag, not 0x%03x and 0x%08x",
         model_.err_bits(), model_.err_first(), static_cast<long long>(measured), err_expected, first_expected);
  const uint32_t err = read(DPL_HDR_ERR);
  const uint32_t first = read(DPL_HDR_ERR_FIRST);
  if (err != model_.err_bits())
    fail("ERR reads 0x%03x after a clear %lld cycles from the bad tag of frame %u, the model 0x%03x", err,
         static_cast<long long>(measured), frame, model_.err_bits());
  if (first != model_.err_first())
    fail("ERR_FIRST reads 0x%08x after a clear %lld cycles from the bad tag of frame %u, the model 0x%08x", first,
         static_cast<long long>(measured), frame, model_.err_first());
  sweep_count(measured, kept ? "bit kept, ERR_FIRST names the new frame" : "bit cleared, ERR_FIRST kept");
  note("sweep: ERR cleared in cycle %lld, %lld cycles from the bad tag of frame %u in cycle %llu (aimed at %d): ERR "
       "0x%03x, ERR_FIRST 0x%08x",
       static_cast<long long>(written), static_cast<long long>(measured), frame,
       static_cast<unsigned long long>(last_take_cycle_), offset, err, first);
}

void HdrBench::sweep_irq_clear() {
  // Unmask TAG_ERR alone, so that irq follows that bit only
  write(DPL_HDR_IRQ_ENABLE, DPL_HDR_IRQ_TAG_ERR);
  const uint64_t unmasked = write_taken_cycle_;

  // Clear TAG_ERR, which the last bad tag left set, at an offset from the next bad tag
  const int offset = sweep_next_offset();
  const uint64_t takes = takes_total_;
  const uint64_t release = sweep_release(offset - 1);
  write(DPL_HDR_IRQ_STATUS, DPL_HDR_IRQ_TAG_ERR, 0xF, true);
  const int64_t written = static_cast<int64_t>(write_taken_cycle_);
  sweep_wait_take(takes, release);
  const int64_t recorded = static_cast<int64_t>(last_take_cycle_);
  const int64_t measured = written - recorded;
  for (int k = 0; k < kSettle; ++k) tick();
  ++tag_seen_;

  // A clear in or before the cycle of the bad tag leaves the bit set
  const bool kept = measured <= 0;
  const uint32_t status = read(DPL_HDR_IRQ_STATUS);
  const uint64_t sampled = read_address_cycle_ + 1;
  if (((status & DPL_HDR_IRQ_TAG_ERR) != 0) != kept)
    fail("IRQ_STATUS reads 0x%02x after a clear %lld cycles from the bad tag of frame %u in cycle %lld, TAG_ERR "
         "should be %d",
         status, static_cast<long long>(measured), model_.frame_count() - 1, static_cast<long long>(recorded), kept);

  // The bit is set up to the clear, and again from the cycle after the bad tag unless the clear came later.
  // irq follows it one cycle late.
  for (uint64_t cycle = unmasked + 2; cycle <= sampled; ++cycle) {
    const int64_t bit_cycle = static_cast<int64_t>(cycle) - 1;
    const bool set = bit_cycle <= written || (kept && bit_cycle > recorded);
    if (irq_trace_[cycle] != set) {
      fail("irq is %d in cycle %llu with IRQ_ENABLE 0x%02x, after a clear of TAG_ERR in cycle %lld and a bad tag "
           "in cycle %lld, not %d",
           static_cast<int>(irq_trace_[cycle]), static_cast<unsigned long long>(cycle), DPL_HDR_IRQ_TAG_ERR,
           static_cast<long long>(written), static_cast<long long>(recorded), set);
      break;
    }
  }
  write(DPL_HDR_IRQ_ENABLE, DPL_HDR_IRQ_ALL & ~irq_owned_);

  ++irq_clear_offsets_[measured];
  const char* outcome = "TAG_ERR cleared after the bad tag set it, irq low";
  if (measured == 0) outcome = "TAG_ERR stays set, irq high";
  if (measured < 0) outcome = "TAG_ERR cleared, then set again by the bad tag, irq low in between";
  irq_clear_outcomes_[measured] = outcome;
  note("sweep: IRQ_STATUS cleared in cycle %lld, %lld cycles from the bad tag of frame %u in cycle %lld (aimed at %d): "
       "IRQ_STATUS 0x%02x",
       static_cast<long long>(written), static_cast<long long>(measured), model_.frame_count() - 1,
       static_cast<long long>(recorded), offset, status);
}

// Second COMMIT around a start of frame that takes a pending one

void HdrBench::sweep_second_commit() {
  if (follow_pending_) {
    follow_second_commit();
    return;
  }
  if (!sweep_ready()) return;

  // Commit one change well before the start of frame
  write_visible_change();
  write(DPL_HDR_COMMIT, DPL_HDR_COMMIT_GO);
  ++commits_;

  // Commit again at an offset from the start of frame that takes the first
  const int offset = sweep_next_offset();
  const uint64_t commits = model_.commits_taken();
  const int64_t measured = sweep_place_commit(offset);

  // A second commit in or after the cycle of the start of frame stays pending
  const bool pending = measured >= 0;
  if (model_.commits_taken() != commits + 1 || model_.pending() != pending)
    fail("model: %llu commits taken and PENDING %d after a second COMMIT %lld cycles from the start of frame",
         static_cast<unsigned long long>(model_.commits_taken() - commits), model_.pending(),
         static_cast<long long>(measured));
  const uint32_t status = read(DPL_HDR_STATUS);
  if (((status & DPL_HDR_STATUS_PENDING) != 0) != model_.pending())
    fail("STATUS reads 0x%08x after a second COMMIT %lld cycles from the start of frame, PENDING should be %d", status,
         static_cast<long long>(measured), model_.pending());

  // Change the set again, which only a pending commit passes to the next frame
  write_visible_change();
  follow_pending_ = true;
  follow_takes_ = model_.pending();
  follow_offset_ = measured;
  note("sweep: second COMMIT taken in cycle %lld, %lld cycles from the start of frame handled in cycle %llu (aimed at "
       "%d), PENDING %d",
       static_cast<long long>(commit_write_cycle_), static_cast<long long>(measured),
       static_cast<unsigned long long>(last_take_cycle_), offset, (status & DPL_HDR_STATUS_PENDING) != 0);
}

void HdrBench::follow_second_commit() {
  if (!sweep_ready()) return;
  follow_pending_ = false;

  // Clear COMMIT_TAKEN, then see whether the next frame raises it
  write(DPL_HDR_IRQ_STATUS, DPL_HDR_IRQ_COMMIT_TAKEN);
  const uint64_t commits = model_.commits_taken();
  sweep_follow();
  const bool took = model_.commits_taken() != commits;
  if (took != follow_takes_)
    fail("model: the frame after a second COMMIT %lld cycles from the start of frame took a commit %d, not %d",
         static_cast<long long>(follow_offset_), took, follow_takes_);
  const uint32_t status = read(DPL_HDR_IRQ_STATUS);
  if (((status & DPL_HDR_IRQ_COMMIT_TAKEN) != 0) != took)
    fail("IRQ_STATUS reads 0x%02x on the frame after a second COMMIT %lld cycles from the start of frame, "
         "COMMIT_TAKEN should be %d",
         status, static_cast<long long>(follow_offset_), took);
  sweep_count(follow_offset_, took ? "pending, the next frame takes it" : "merged, the next frame keeps its set");
  note("sweep: the next frame %s", took ? "took the second commit" : "kept the set");
}

// Shadow register write around a start of frame that takes a pending commit

void HdrBench::sweep_shadow() {
  if (!sweep_ready()) return;

  // Commit a change well before the start of frame
  write_visible_change();
  write(DPL_HDR_COMMIT, DPL_HDR_COMMIT_GO);
  ++commits_;
  const uint32_t committed = shadow_.out;
  const uint32_t placed = (committed + 2) % 8;

  // Write the output shift again at an offset from the start of frame that takes the commit
  const int offset = sweep_next_offset();
  const uint64_t takes = takes_total_;
  const uint64_t commits = model_.commits_taken();
  const uint64_t release = sweep_release(offset - 1);
  write(DPL_HDR_OUT, placed, 0xF, true);
  const int64_t written = static_cast<int64_t>(write_taken_cycle_);
  sweep_wait_take(takes, release);
  const int64_t measured = written - static_cast<int64_t>(last_take_cycle_);
  for (int k = 0; k < kSettle; ++k) tick();

  // Only a write before the start of frame reaches the frame; the output then shows which shift it took
  const uint32_t expected = measured < 0 ? placed : committed;
  if (model_.commits_taken() != commits + 1 || model_.active().out != expected)
    fail("model: the frame took %llu commits and OUT 0x%03x after a write of OUT %lld cycles from its start of frame, "
         "not 1 and 0x%03x",
         static_cast<unsigned long long>(model_.commits_taken() - commits), model_.active().out,
         static_cast<long long>(measured), expected);
  sweep_count(measured, measured < 0 ? "the frame takes the written OUT" : "the frame keeps the committed OUT");
  note("sweep: OUT written in cycle %lld, %lld cycles from the start of frame handled in cycle %llu (aimed at %d), "
       "frame OUT 0x%03x (committed 0x%03x, written 0x%03x)",
       static_cast<long long>(written), static_cast<long long>(measured),
       static_cast<unsigned long long>(last_take_cycle_), offset, model_.active().out, committed, placed);
}

// CTRL.ENABLE cleared around a start of frame handled, or set around one at the head of the slice

void HdrBench::sweep_enable() {
  if (!sweep_ready()) return;
  if (follow_pending_) {
    follow_enabled();
    return;
  }

  // Send a disabled block's start of frame alone, so that a frame handled holds that beat and pads only
  const bool clearing = options_.event == HdrEvent::disable_sweep;
  if (clearing) hold_after_sof_ = true;
  else set_ctrl(false, out_enabled_);

  // Write ENABLE at an offset from the cycle in which the start of frame is at the head of the slice
  const uint32_t control = (clearing ? 0 : DPL_HDR_CTRL_ENABLE) | (out_enabled_ ? DPL_HDR_CTRL_OUT_ENABLE : 0);
  const int offset = sweep_next_offset();
  const uint64_t takes = takes_total_;
  const uint64_t drops = drops_total_;
  const uint64_t started = model_.frames_started();
  const uint64_t release = sweep_release(offset - 1);
  write(DPL_HDR_CTRL, control, 0xF, true);
  const int64_t written = static_cast<int64_t>(write_taken_cycle_);
  const bool handled = sweep_wait_head(takes, drops, release);
  const uint64_t head = handled ? last_take_cycle_ : last_drop_cycle_;
  const int64_t measured = written - static_cast<int64_t>(head);
  for (int k = 0; k < kSettle; ++k) tick();

  // The front end handles the beat when ENABLE is 1 in its cycle, which a write changes from the next cycle
  const bool expected = clearing ? measured >= 0 : measured < 0;
  const char* const verb = clearing ? "cleared" : "set";
  if (handled != expected)
    fail("the start of frame at the head of the slice in cycle %llu was %s with CTRL.ENABLE %s %lld cycles from it",
         static_cast<unsigned long long>(head), handled ? "handled" : "dropped", verb,
         static_cast<long long>(measured));
  if ((model_.frames_started() != started) != expected || model_.frame_open() != (expected && !clearing))
    fail("model: %llu frames started and a frame %s after ENABLE %s %lld cycles from the start of frame",
         static_cast<unsigned long long>(model_.frames_started() - started), model_.frame_open() ? "open" : "closed",
         verb, static_cast<long long>(measured));

  // A frame cut by the clear holds its one beat and pads, and ends without further input
  if (clearing && handled) wait_idle("the disable, with only the start-of-frame beat sent");
  check_frame_count(clearing ? "after the disable" : "after the enable");
  const char* outcome = clearing ? (expected ? "handled, its one beat and pads reach memory" : "dropped")
                                 : (expected ? "handled" : "dropped, the next start of frame is handled");
  sweep_count(measured, outcome);
  note("sweep: ENABLE %s in cycle %lld, %lld cycles from the start of frame at the head of the slice in cycle %llu "
       "(aimed at %d): %s",
       verb, static_cast<long long>(written), static_cast<long long>(measured), static_cast<unsigned long long>(head),
       offset, handled ? "handled" : "dropped");

  // Enable again and send the rest of the frame, which the front end drops
  if (clearing) {
    set_ctrl(true, out_enabled_);
    source_.set_hold(false);
  }
  follow_pending_ = true;
}

void HdrBench::follow_enabled() {
  follow_pending_ = false;
  sweep_follow();
  check_frame_count("after the next start of frame");
  note("sweep: the next start of frame is handled as frame %u", model_.frame_count() - 1);
}

// COMMIT of a new exposure count around a start of frame whose tag the count judges

void HdrBench::sweep_tag_commit() {
  if (!sweep_ready()) return;

  // A commit left pending goes to the next frame, whose tag is good under either count
  if (model_.pending()) {
    sweep_follow();
    const uint32_t status = read(DPL_HDR_STATUS);
    if (model_.pending() || (status & DPL_HDR_STATUS_PENDING))
      fail("STATUS reads 0x%08x after the frame that follows a pending commit, PENDING should be 0", status);
    note("sweep: the next frame takes the pending commit");
    return;
  }

  // Commit the other count, so that the count decides whether the tag is bad
  const uint32_t before = model_.active().count();
  const uint32_t after = before == 2 ? 3 : 2;
  write_shadow(DPL_HDR_EXPO, (shadow_.expo & ~DPL_HDR_EXPO_COUNT_MASK) | after);
  write(DPL_HDR_ERR, DPL_HDR_ERR_ALL);
  err_written_ = true;
  tag_override_[source_.next_beat_frame()] = kJudgedTag;

  // Commit at an offset from the start of frame that carries the tag
  const int offset = sweep_next_offset();
  const uint64_t commits = model_.commits_taken();
  const uint64_t bad_tags = model_.error_count(kHdrBadTag);
  const int64_t measured = sweep_place_commit(offset);

  // A commit before the start of frame is taken and its count judges the tag; a later one waits
  const bool taken = measured < 0;
  const uint32_t count = taken ? after : before;
  const bool bad = kJudgedTag >= count;
  if ((model_.commits_taken() != commits) != taken || model_.pending() == taken ||
      (model_.error_count(kHdrBadTag) != bad_tags) != bad || model_.status_expo() != kJudgedTag)
    fail("model: commit taken %d, PENDING %d, bad tag %d and index %u for tag %u and a COMMIT of count %u over %u "
         "%lld cycles from the start of frame",
         model_.commits_taken() != commits, model_.pending(), model_.error_count(kHdrBadTag) != bad_tags,
         model_.status_expo(), kJudgedTag, after, before, static_cast<long long>(measured));
  const uint32_t err = read(DPL_HDR_ERR);
  const uint32_t status = read(DPL_HDR_STATUS);
  const bool shown_bad = (err & kBadTagBit) != 0;
  const bool shown_pending = (status & DPL_HDR_STATUS_PENDING) != 0;
  const uint32_t shown_index = (status & DPL_HDR_STATUS_EXPO_MASK) >> DPL_HDR_STATUS_EXPO_SHIFT;
  if (shown_bad != bad || shown_pending == taken || shown_index != kJudgedTag)
    fail("ERR reads 0x%03x and STATUS 0x%08x for tag %u after a COMMIT of count %u over %u %lld cycles from the "
         "start of frame; bit 9 should be %d, PENDING %d and EXPO %u",
         err, status, kJudgedTag, after, before, static_cast<long long>(measured), bad, !taken, kJudgedTag);
  sweep_count(measured, taken ? "taken, the committed count judges the tag" : "pending, the old count judges the tag");
  note("sweep: COMMIT of count %u over %u taken in cycle %lld, %lld cycles from the start of frame handled in cycle "
       "%llu (aimed at %d): tag %u %s",
       after, before, static_cast<long long>(commit_write_cycle_), static_cast<long long>(measured),
       static_cast<unsigned long long>(last_take_cycle_), offset, kJudgedTag, shown_bad ? "bad" : "good");
}

// Read and write of one register around the cycle in which the read samples it

void HdrBench::sweep_read_write() {
  const uint32_t kAddresses[] = {DPL_HDR_CTRL,    DPL_HDR_IRQ_ENABLE,  DPL_HDR_GEOM,
                                 DPL_HDR_GAIN(1), DPL_HDR_NOISE0 + 12, DPL_HDR_STATE_STRIDE};
  const uint32_t control = read(DPL_HDR_CTRL);
  for (uint32_t address : kAddresses) {
    for (uint32_t step = 0; step < 2 * options_.sweep + 1; ++step) {
      // Pick a new value that reads back differently; CTRL flips OUT_ENABLE alone, so the block stays disabled
      const uint32_t before = read(address);
      uint32_t after = before ^ DPL_HDR_CTRL_OUT_ENABLE;
      if (address == DPL_HDR_IRQ_ENABLE) after = before ^ static_cast<uint32_t>(random_.range(1, DPL_HDR_IRQ_ALL));
      if (address >= DPL_HDR_GEOM) {
        HdrSet probe = shadow_;
        do {
          probe.write(address, static_cast<uint32_t>(random_.next()));
          probe.read(address, &after);
        } while (after == before);
      }

      // Offer the read and the write so that the write cycle falls at the offset from the read's sample cycle
      const int offset = sweep_next_offset();
      const int read_at = offset < 0 ? -offset : 0;
      const int write_at = offset < 0 ? 0 : offset;
      bool address_taken = false;
      bool data_taken = false;
      bool read_taken = false;
      bool read_done = false;
      bool write_done = false;
      uint64_t sample = 0;
      uint32_t value = 0;
      for (int index = 0; !read_done || !write_done; ++index) {
        control_.araddr = address;
        control_.arvalid = !read_taken && index >= read_at;
        control_.rready = read_taken && !read_done;
        control_.awaddr = address;
        control_.awvalid = !address_taken && index >= write_at;
        control_.wdata = after;
        control_.wstrb = 0xF;
        control_.wvalid = !data_taken && index >= write_at;
        control_.bready = address_taken && data_taken && !write_done;
        tick();
        if (fire_.ar) {
          read_taken = true;
          sample = cycle_;
        }
        address_taken = address_taken || fire_.aw;
        data_taken = data_taken || fire_.w;
        if (fire_.r) {
          read_done = true;
          value = fire_.rdata;
        }
        write_done = write_done || fire_.b;
        if (index > static_cast<int>(options_.watchdog))
          abort_run("a read and a write of 0x%02x were never answered", address);
      }
      control_ = ControlPins();

      // The read returns the new value only when the write cycle came before its sample cycle
      const int64_t measured = static_cast<int64_t>(write_taken_cycle_) - static_cast<int64_t>(sample);
      const uint32_t expected = measured < 0 ? after : before;
      if (value != expected)
        fail("register 0x%02x reads 0x%08x with a write of 0x%08x %lld cycles from the read's sample cycle, not 0x%08x",
             address, value, after, static_cast<long long>(measured), expected);
      uint32_t modelled = after;
      if (address >= DPL_HDR_GEOM && (!model_.shadow().read(address, &modelled) || modelled != after))
        fail("model: shadow register 0x%02x holds 0x%08x after a write of 0x%08x", address, modelled, after);
      sweep_count(measured, measured < 0 ? "the read returns the written value" : "the read returns the value before");
      note("sweep: register 0x%02x written %lld cycles from its read's sample cycle (aimed at %d): read 0x%08x, "
           "before 0x%08x, written 0x%08x",
           address, static_cast<long long>(measured), offset, value, before, after);
    }
  }

  // Put back the control registers that the rest of the run relies on
  write(DPL_HDR_CTRL, control);
  write(DPL_HDR_IRQ_ENABLE, DPL_HDR_IRQ_ALL);
}

void HdrBench::report_sweep() {
  const char* what = nullptr;
  if (options_.event == HdrEvent::commit_sweep) what = "COMMIT around the start of frame, offset (write - handled)";
  if (options_.event == HdrEvent::err_sweep) what = "the ERR clear around the bad tag, offset (write - bad tag)";
  if (options_.event == HdrEvent::second_commit_sweep)
    what = "a second COMMIT around the start of frame, offset (write - handled)";
  if (options_.event == HdrEvent::shadow_sweep)
    what = "an OUT write around the start of frame that takes a commit, offset (write - handled)";
  if (options_.event == HdrEvent::disable_sweep)
    what = "ENABLE cleared around the start of frame, offset (write - head of the slice)";
  if (options_.event == HdrEvent::enable_sweep)
    what = "ENABLE set around the start of frame, offset (write - head of the slice)";
  if (options_.event == HdrEvent::tag_commit_sweep)
    what = "a COMMIT of a new count around the start of frame with tag 2, offset (write - handled)";
  if (options_.event == HdrEvent::read_write_sweep)
    what = "a register write around a read of it, offset (write - read sample)";
  if (!what) return;
  report_offsets(what, sweep_offsets_, sweep_outcomes_);
  if (sweep_hits_ == 0) fail("no write of the sweep met its event in one cycle");

  // The later sweeps also need the cycles on either side
  if (options_.event != HdrEvent::commit_sweep)
    for (int64_t offset = -1; offset <= 1; offset += 2)
      if (sweep_offsets_.count(offset) == 0)
        fail("no write of the sweep was placed %lld cycles from its event", static_cast<long long>(offset));

  // The IRQ_STATUS clears of the error sweep need the same three cycles
  if (options_.event == HdrEvent::err_sweep) {
    report_offsets("the IRQ_STATUS clear around the bad tag, offset (write - bad tag)", irq_clear_offsets_,
                   irq_clear_outcomes_);
    for (int64_t offset = -1; offset <= 1; ++offset)
      if (irq_clear_offsets_.count(offset) == 0)
        fail("no IRQ_STATUS clear was placed %lld cycles from the bad tag", static_cast<long long>(offset));
  }
}

void HdrBench::report_offsets(const char* what, const std::map<int64_t, uint32_t>& offsets,
                              const std::map<int64_t, std::string>& outcomes) {
  const auto same = offsets.find(0);
  std::printf("dpl_hdr_tb: sweep of %s: count:", what);
  for (const auto& entry : offsets) std::printf(" %lld:%u", static_cast<long long>(entry.first), entry.second);
  std::printf("; %u in the same cycle, %llu commits taken\n", same == offsets.end() ? 0 : same->second,
              static_cast<unsigned long long>(model_.commits_taken()));
  for (const auto& entry : outcomes)
    std::printf("dpl_hdr_tb: offset %lld expects: %s\n", static_cast<long long>(entry.first), entry.second.c_str());
}
