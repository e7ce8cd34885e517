// Requests that meet a frame leaving

#include <algorithm>
#include <vector>

#include "tb_bench.h"

#include "dpl_regs.h"

namespace {

const uint32_t kOkay = 0;
const uint32_t kSlverr = 2;
const uint64_t kAnswerCycles = 4;
const uint32_t kLeaveTimeout = 20000;

// A key past every row, so the walk never takes the entry
const uint32_t kUnreachableEntry = 8191u << DPL_DEFECT_Y_SHIFT;

struct BankField {
  const char* sweep;
  uint32_t window;
  uint32_t reg;
  uint32_t bit;
  uint32_t busy;
};

const BankField kBankFields[] = {
    {"tone-leave", DPL_TONE_WIN, DPL_MAP, DPL_MAP_TONE_BANK, DPL_STATUS_TONE_BUSY},
    {"defect-leave", DPL_DEFECT_WIN, DPL_DPC, DPL_DPC_BANK, DPL_STATUS_DEFECT_BUSY},
    {"cal-leave", DPL_CAL_WIN, DPL_CAL, DPL_CAL_BANK, DPL_STATUS_CAL_BUSY},
};

}  // namespace

bool Bench::leave_sweep() const {
  return options_.meet == "tone-leave" || options_.meet == "cal-leave" || options_.meet == "defect-leave" ||
         options_.meet == "status-leave";
}

void Bench::leave_load_other_bank() {
  // Fill the bank that frame 0 left, so that every later frame reads a whole table
  if (options_.meet == "tone-leave") load_tone_values(tone_values(2), 256);
  if (options_.meet == "cal-leave") load_grid();
  if (options_.meet == "defect-leave") load_defect_list(scene_.defect_entries(), scene_.defect_count());
}

void Bench::leave_wait_input() {
  const uint64_t start = cycle_;
  while (!video_.stopped()) {
    tick();
    if (cycle_ - start > kLeaveTimeout) throw BenchAbort{"the frame's input never ended"};
  }
}

int64_t Bench::leave_place(bool is_read, uint32_t address, uint32_t data, int offset) {
  // Offer the access so that it is decided, or samples, at the offset from the learned leave cycle
  const uint64_t sof = sof_accept_cycle_;
  const int64_t decision = is_read ? 0 : 1;
  const int64_t target = static_cast<int64_t>(frame_end_cycle_) + leave_delay_ + offset;
  const uint64_t offer = static_cast<uint64_t>(std::max<int64_t>(static_cast<int64_t>(cycle_), target - 1 - decision));
  PlacedAccess& access = is_read ? placed_read_ : placed_;
  access = PlacedAccess{true, is_read, address, data, offer};

  // Run until the access is answered and the frame has left
  const uint64_t start = cycle_;
  for (;;) {
    meet_drive();
    tick();
    if (access.answered && leave_cycle_ > sof && cycle_ > std::max(leave_cycle_, access.acts) + 2) break;
    if (cycle_ - start > kLeaveTimeout) throw BenchAbort{"an access placed beside a frame leaving did not complete"};
  }
  control_ = ControlPins();
  access.active = false;

  // Learn the leave from the frame's last input beat, which the crop's pad rows and the flush follow
  leave_delay_ = static_cast<int64_t>(leave_cycle_) - static_cast<int64_t>(frame_end_cycle_);
  const int64_t met = static_cast<int64_t>(access.acts) + decision - static_cast<int64_t>(leave_cycle_);
  ++meet_offsets_[met];
  note("%s 0x%08x of 0x%05x %s in cycle %llu, the frame leaves in cycle %llu (offset %lld)",
       is_read ? "read" : "write", is_read ? access.read_data : data, address, is_read ? "samples" : "is decided",
       static_cast<unsigned long long>(access.acts + decision), static_cast<unsigned long long>(leave_cycle_),
       static_cast<long long>(met));
  return met;
}

void Bench::meet_leave(uint32_t frame) {
  if (frame == 1) leave_load_other_bank();

  // Let the frame in and wait until the front end takes its start of frame
  const uint64_t start = cycle_;
  video_.stop_before(frame + 1);
  while (sof_accept_cycle_ < start) {
    tick();
    if (cycle_ - start > kLeaveTimeout) throw BenchAbort{"the start of frame was never accepted"};
  }

  // Select the banks that the frame does not use and commit, so that the frame's own banks become
  // writable and stay busy until it leaves
  uint32_t busy = 0;
  for (const BankField& field : kBankFields) {
    if (options_.meet != "status-leave" && options_.meet != field.sweep) continue;
    const uint32_t other = model_.table_bank(field.window);
    write_register(field.reg, (regs_.get(field.reg) & ~field.bit) | (other ? field.bit : 0));
    busy |= field.busy;
  }
  write(DPL_COMMIT, DPL_COMMIT_GO);
  model_.set_next_regs(regs_);
  ++commits_;
  const uint32_t status = read(DPL_STATUS);
  if (!(status & DPL_STATUS_PENDING)) fail("STATUS 0x%08x not pending after COMMIT in frame %u", status, frame);
  if ((status & busy) != busy)
    fail("STATUS 0x%08x after COMMIT in frame %u; the frame's banks should read busy (0x%03x)", status, frame, busy);

  if (options_.meet == "status-leave") {
    leave_status_read(frame, busy);
  } else {
    leave_table_write(frame, busy);
  }
}

void Bench::leave_table_write(uint32_t frame, uint32_t busy) {
  const int offset = -3 + static_cast<int>(meet_index_++ % 7);
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t bank = 0;

  // Stage the other words of a knot that the frame reads, which the busy bank does not refuse
  if (options_.meet == "cal-leave") {
    bank = model_.table_bank(DPL_CAL_WIN);
    const uint32_t used = std::min(options_.cal_knots_x - 1, (options_.width - 1) / options_.cal_spacing + 1);
    const uint32_t kx = static_cast<uint32_t>(random_.range(0, used));
    Knot knot = model_.tables().cal[bank][kx];
    for (int c = 10; c < 12; ++c) knot[c] = static_cast<int16_t>(knot[c] + (random_.chance(0.5) ? 1500 : -1500));
    write_knot(kx, knot, 0, DPL_CAL_WORDS - 2);
    address = DPL_CAL_WORD(kx, 0, DPL_CAL_WORDS - 1);
    data = static_cast<uint16_t>(knot[10]) | static_cast<uint32_t>(static_cast<uint16_t>(knot[11])) << 16;
  }

  leave_wait_input();
  if (options_.meet == "tone-leave") {
    // Change the entry of a real pixel of this frame, which the frame after next reads again
    bank = model_.table_bank(DPL_TONE_WIN);
    DplFrameOut done;
    while (model_.pop_frame(done)) pending_.push_back(done);
    std::vector<uint32_t> indices;
    for (const DplPixel& pixel : pending_.back().pixels)
      if (!pixel.pad) indices.push_back(pixel.s0 > 0 ? std::min<uint32_t>(255, pixel.s0 >> options_.map_shift) : 0);
    const uint32_t index = indices[random_.range(0, indices.size() - 1)];
    address = DPL_TONE_ENTRY(index);
    data = model_.tables().tone[bank][index] ^ 0x80u;
  }
  if (options_.meet == "defect-leave") {
    // Take the last listed defect out of the list, or put it back
    bank = model_.table_bank(DPL_DEFECT_WIN);
    const uint32_t last = static_cast<uint32_t>(scene_.defect_entries().size()) - 1;
    const uint32_t listed = scene_.defect_entries()[last];
    address = DPL_DEFECT_ENTRY(last);
    data = model_.tables().defect[bank][last] == listed ? kUnreachableEntry : listed;
  }

  // Place the write and check the row's rule: busy up to and in the leave cycle, free after it
  const int64_t met = leave_place(false, address, data, offset);
  const bool dropped = met <= 0;
  const uint64_t wait = placed_.answer_cycle - placed_.taken;
  note("%s write to bank %u of frame %u decided at offset %lld, answered with %u after %llu cycles",
       options_.meet.c_str(), bank, frame, static_cast<long long>(met), placed_.response,
       static_cast<unsigned long long>(wait));
  if (wait > kAnswerCycles)
    fail("table write decided at offset %lld from the frame leaving answered %llu cycles after its transfers",
         static_cast<long long>(met), static_cast<unsigned long long>(wait));
  if (placed_.response != (dropped ? kSlverr : kOkay))
    fail("table write to bank %u decided at offset %lld from the frame leaving answered with %u, not %s", bank,
         static_cast<long long>(met), placed_.response, dropped ? "SLVERR" : "OKAY");
  if (placed_.response == kOkay) {
    model_.write_table(address, data);
  } else if (placed_.response == kSlverr) {
    model_.reject_table_write();
    const uint32_t first = read(DPL_ERR_FIRST);
    if (first != model_.err_first())
      fail("ERR_FIRST 0x%08x after the dropped write, the model 0x%08x", first, model_.err_first());
    clear_table_error();
  }

  // The bank is free once the frame has left, and the writable bank stays
  const uint32_t status = read(DPL_STATUS);
  if (status & busy) fail("STATUS 0x%08x still shows the bank busy after frame %u left", status, frame);
}

void Bench::leave_status_read(uint32_t frame, uint32_t busy) {
  const int offset = -3 + static_cast<int>(meet_index_++ % 7);
  leave_wait_input();

  // Sample STATUS around the leave; the frame's banks show busy up to and in the leave cycle
  const int64_t met = leave_place(true, DPL_STATUS, 0, offset);
  const uint32_t status = placed_read_.read_data;
  check_writable_banks(status);
  const uint32_t expected = met <= 0 ? busy : 0;
  if ((status & busy) != expected)
    fail("STATUS sampled at offset %lld from frame %u leaving reads 0x%08x; busy bits should be 0x%03x",
         static_cast<long long>(met), frame, status, expected);
  if (!(status & DPL_STATUS_PENDING))
    fail("STATUS sampled at offset %lld from frame %u leaving reads 0x%08x without PENDING",
         static_cast<long long>(met), frame, status);
}
