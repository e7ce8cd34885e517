// HDR requests that meet in one cycle

#include <cstdio>

#include "dpl_hdr_regs.h"
#include "hdr_bench.h"

namespace {

const uint32_t kBadTagBit = 1u << DPL_HDR_ERR_CODE_BAD_TAG;

// Cycles from a start of frame handled to the register reads that show its outcome
const int kSettle = 2;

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

// W1C write to ERR around a bad tag

void HdrBench::sweep_err() {
  if (!sweep_ready()) return;

  // A clear after the last bad tag left ERR at 0, so let this frame set the bit again first
  if (model_.err_bits() != kBadTagBit) {
    note("sweep: ERR reads 0x%03x in the model, so frame %llu only records its bad tag", model_.err_bits(),
         static_cast<unsigned long long>(model_.frames_started()));
    release_at_ = cycle_ + 1;
    return;
  }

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
  const uint64_t takes = takes_total_;
  const uint64_t commits = model_.commits_taken();
  const uint64_t release = sweep_release(offset - 1);
  write(DPL_HDR_COMMIT, DPL_HDR_COMMIT_GO, 0xF, true);
  ++commits_;
  sweep_wait_take(takes, release);
  const int64_t measured = commit_write_cycle_ - static_cast<int64_t>(last_take_cycle_);
  for (int k = 0; k < kSettle; ++k) tick();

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
  const uint64_t takes = takes_total_;
  const uint64_t commits = model_.commits_taken();
  release_at_ = cycle_ + 1;
  sweep_wait_take(takes, release_at_);
  for (int k = 0; k < kSettle; ++k) tick();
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

void HdrBench::report_sweep() {
  const char* what = nullptr;
  if (options_.event == HdrEvent::commit_sweep) what = "COMMIT around the start of frame, offset (write - handled)";
  if (options_.event == HdrEvent::err_sweep) what = "the ERR clear around the bad tag, offset (write - bad tag)";
  if (options_.event == HdrEvent::second_commit_sweep)
    what = "a second COMMIT around the start of frame, offset (write - handled)";
  if (!what) return;
  std::printf("dpl_hdr_tb: sweep of %s: count:", what);
  for (const auto& entry : sweep_offsets_) std::printf(" %lld:%u", static_cast<long long>(entry.first), entry.second);
  std::printf("; %u in the same cycle, %llu commits taken\n", sweep_hits_,
              static_cast<unsigned long long>(model_.commits_taken()));
  for (const auto& entry : sweep_outcomes_)
    std::printf("dpl_hdr_tb: offset %lld expects: %s\n", static_cast<long long>(entry.first), entry.second.c_str());
  if (sweep_hits_ == 0) fail("no write of the sweep met its event in one cycle");

  // The later sweeps also need the cycles on either side
  if (options_.event != HdrEvent::commit_sweep)
    for (int64_t offset = -1; offset <= 1; offset += 2)
      if (sweep_offsets_.count(offset) == 0)
        fail("no write of the sweep was placed %lld cycles from its event", static_cast<long long>(offset));
}
