// W1C writes against their events

#include <algorithm>
#include <cstdio>

#include "Vdpl_tb.h"
#include "dpl_regs.h"
#include "tb_bench.h"

namespace {

const uint64_t kClearLimit = 50000;
// Cycles without a burst or a write beat after which the DMA waits on responses alone
const uint64_t kQuietCycles = 400;
const uint32_t kRespOkay = 0;
const uint32_t kErrAll = DPL_ERR_SHORT_LINE | DPL_ERR_LONG_LINE | DPL_ERR_MISSING_EOL | DPL_ERR_EARLY_SOF |
                         DPL_ERR_EXTRA_LINES | DPL_ERR_NO_SOF | DPL_ERR_DMA_RESP | DPL_ERR_TABLE_BUSY;
const int kOffsetLow = -3;
const uint32_t kOffsets = 7;

// Cycles from a transfer on m_axi_b to the event it causes, as the interface specification states
const uint64_t kErrorRecordCycles = 2;
const uint64_t kDoneCycles = 5;

// Geometry codes in the order of the sweep, each with the fault that records it
struct GeomStep {
  uint32_t code;
  Fault fault;
  bool at_next_sof;    // recorded by the start of frame after the bent frame, when the front end first sees it
  bool on_next_frame;  // the frame after a clean one is bent
};

const GeomStep kGeomSteps[] = {
    {1, Fault::short_line, false, false},  {2, Fault::long_line, false, false}, {3, Fault::no_eol, true, false},
    {4, Fault::early_sof, true, false},    {5, Fault::extra_lines, false, false}, {6, Fault::no_sof, false, true},
};
const uint32_t kGeomStepCount = sizeof(kGeomSteps) / sizeof(kGeomSteps[0]);

}  // namespace

bool Bench::clear_sweep() const {
  return options_.meet == "geom" || options_.meet == "dma" || options_.meet == "done" || options_.meet == "overrun";
}

void Bench::clear_follow(uint64_t now) {
  // Note the cycle of each event that can set a W1C bit
  // A beat is new at the head of the input slice unless a beat waited there untaken in the cycle before.
  if (probe_beat_at_head_ && !head_waiting_ && meet_buffering_ && clear_sweep()) seen_cycles_.push_back(now);
  head_waiting_ = probe_beat_at_head_ && !probe_beat_handled_;
  if (probe_beat_handled_) {
    ++beats_handled_;
    if (meet_buffering_ && clear_sweep()) handled_cycles_.push_back(now);
  }
  if (probe_geom_err_) geom_err_cycle_ = now;
  if (probe_dma_err_) dma_err_cycle_ = now;
  if (probe_sts_end_) sts_end_cycle_ = now;
  if (probe_sts_overrun_) sts_overrun_cycle_ = now;
  for (int bit = 0; bit < 4; ++bit)
    if (probe_irq_set_ >> bit & 1) irq_set_cycle_[bit] = now;
  if (mem_out_.bvalid && top_->m_axi_bready) response_cycle_ = now;
}

void Bench::clear_frame(uint32_t frame) {
  if (options_.meet == "geom") clear_geom(frame);
  else if (options_.meet == "dma") clear_dma(frame);
  else if (options_.meet == "done") clear_done(frame);
  else clear_overrun(frame);
}

void Bench::clear_run(const char* what, const std::function<bool()>& finished) {
  const uint64_t start = cycle_;
  while (!finished()) {
    meet_drive();
    tick();
    if (cycle_ - start > kClearLimit) throw BenchAbort{std::string(what) + " did not come within the cycle limit"};
  }
}

void Bench::clear_hold_at(const std::function<bool(const VideoBeat&)>& target, const char* what) {
  // Hold the source before the target beat until the front end has handled every beat taken
  video_.hold_before(target);
  uint32_t settled = 0;
  clear_run(what, [&]() {
    settled = video_.held_before() && beats_taken_ == beats_handled_ ? settled + 1 : 0;
    return settled > 16;
  });
}

void Bench::clear_quiet(const char* what, const std::function<bool()>& ready) {
  // Wait until the DMA has sent no burst and no write beat for a while
  uint64_t bursts = memory_.bursts();
  uint64_t beat = memory_.last_beat_cycle();
  uint64_t since = cycle_;
  clear_run(what, [&]() {
    if (memory_.bursts() != bursts || memory_.last_beat_cycle() != beat) {
      bursts = memory_.bursts();
      beat = memory_.last_beat_cycle();
      since = cycle_;
    }
    return ready() && cycle_ - since > kQuietCycles;
  });
}

void Bench::clear_place(uint32_t address, uint32_t data, int64_t acts) {
  // Offer address and data together in the cycle before the write should act
  placed_ = PlacedAccess();
  placed_.active = true;
  placed_.address = address;
  placed_.data = data;
  placed_.offer = static_cast<uint64_t>(acts - 1);
}

void Bench::clear_place_read(uint32_t address, int64_t samples) {
  // Offer the address in the cycle before the read should sample
  placed_read_ = PlacedAccess();
  placed_read_.active = true;
  placed_read_.is_read = true;
  placed_read_.address = address;
  placed_read_.offer = static_cast<uint64_t>(samples - 1);
}

void Bench::clear_tally(const std::string& key, int64_t offset) { ++clear_offsets_[key][offset]; }

void Bench::check_clear(uint32_t address, uint32_t bit, int64_t offset, uint32_t before_bits, uint32_t before_first,
                        const char* event) {
  // The event's bit stays only when the clear acts in or before the event's cycle
  const bool kept = offset <= 0;
  if (address == DPL_IRQ_STATUS) {
    const uint32_t status = read(DPL_IRQ_STATUS);
    if (static_cast<bool>(status & bit) != kept)
      fail("IRQ_STATUS reads 0x%x after clearing 0x%x at offset %lld from %s", status, bit,
           static_cast<long long>(offset), event);
  } else {
    // A clear of every ERR bit lets ERR_FIRST take the new error unless an older bit was still set when it came
    const bool takes_new = before_bits == 0 || offset <= 0;
    if (static_cast<bool>(model_.err_bits() & bit) != kept || (model_.err_first() != before_first) != takes_new)
      fail("the model's ERR 0x%03x and ERR_FIRST 0x%08x after a clear at offset %lld from %s (before 0x%03x, 0x%08x)",
           model_.err_bits(), model_.err_first(), static_cast<long long>(offset), event, before_bits, before_first);
    if (before_bits != 0) clear_tally("clear of the last ERR bit", offset);
  }

  // ERR and ERR_FIRST follow the model either way
  const uint32_t errors = read(DPL_ERR);
  const uint32_t first = read(DPL_ERR_FIRST);
  if (errors != model_.err_bits() || first != model_.err_first())
    fail("ERR 0x%03x and ERR_FIRST 0x%08x after a clear of 0x%05x at offset %lld from %s (before 0x%03x, 0x%08x); "
         "expected 0x%03x and 0x%08x",
         errors, first, address, static_cast<long long>(offset), event, before_bits, before_first, model_.err_bits(),
         model_.err_first());
}

void Bench::clear_resync() {
  // Clear ERR in the block and the model when they differ, so that one fault is reported once
  const uint32_t errors = read(DPL_ERR);
  if (errors == model_.err_bits()) return;
  note("ERR 0x%03x and the model's 0x%03x cleared to start the next write from one state", errors, model_.err_bits());
  write(DPL_ERR, kErrAll);
  model_.clear_err(kErrAll);
}

void Bench::clear_geom(uint32_t frame) {
  // Send a plain frame when the step needs a frame that the run does not have before its last
  const GeomStep& step = kGeomSteps[clear_turn_ % kGeomStepCount];
  const uint32_t frames = step.at_next_sof || step.on_next_frame ? 2 : 1;
  if (frame + frames >= options_.frames) {
    video_.stop_before(frame + 1);
    return;
  }
  const int64_t offset = kOffsetLow + static_cast<int>(clear_turn_ % kOffsets);
  const bool to_err = (clear_turn_ / (kGeomStepCount * kOffsets)) % 2 == 0;
  ++clear_turn_;
  clear_resync();

  // Bend the frame and hold the source before the beat that records the code
  const uint32_t height = options_.height;
  const uint32_t bent = frame + (step.on_next_frame ? 1 : 0);
  const uint32_t row = step.fault == Fault::no_eol ? height - 1 : height / 2;
  video_.set_fault(step.fault, bent, static_cast<int>(row));
  std::function<bool(const VideoBeat&)> target;
  if (step.at_next_sof)
    target = [frame](const VideoBeat& beat) { return beat.sof && beat.frame == frame + 1; };
  else if (step.fault == Fault::extra_lines)
    target = [frame, height](const VideoBeat& beat) { return beat.frame == frame && beat.line == height; };
  else if (step.fault == Fault::no_sof)
    target = [bent, height](const VideoBeat& beat) {
      return beat.frame == bent && beat.eol && beat.line + 1 == height;
    };
  else
    target = [frame, row](const VideoBeat& beat) { return beat.frame == frame && beat.eol && beat.line == row; };
  video_.stop_before(frame + frames);
  meet_next_ = frame + frames;
  clear_hold_at(target, "the beat that records a geometry code");

  // Let the frame drain first when the held beat follows it, so that the front end takes the beat at once
  if (step.fault == Fault::extra_lines)
    clear_run("the frame before an extra line draining",
              [this]() { return (read(DPL_STATUS) & DPL_STATUS_IDLE) != 0; });

  // Let that beat in alone, with the write placed around the cycle the front end first sees it (codes 3 and 4)
  // or takes it (the other codes)
  const std::string code = "code " + std::to_string(step.code);
  const uint32_t address = to_err ? DPL_ERR : DPL_IRQ_STATUS;
  const uint32_t data = to_err ? kErrAll : DPL_IRQ_GEOM_ERR;
  const uint32_t before_bits = model_.err_bits();
  const uint32_t before_first = model_.err_first();
  const uint32_t recorded = model_.err_events(step.code);
  const uint32_t number = model_.frames_opened() & 0xFFFF;
  const uint64_t release = cycle_ + 4;
  const auto learned = clear_delay_.find(code);
  const int64_t delay = learned != clear_delay_.end() ? learned->second : 2;
  clear_place(address, data, static_cast<int64_t>(release) + delay + offset);
  meet_beats_.clear();
  seen_cycles_.clear();
  handled_cycles_.clear();
  meet_buffering_ = true;
  bool presented = false;
  clear_run("a clear placed beside a geometry code", [&]() {
    if (cycle_ == release) video_.hold_before(nullptr);
    if (cycle_ > release && !presented && video_.presenting()) {
      video_.set_hold(true);
      presented = true;
    }
    return !handled_cycles_.empty() && placed_.answered &&
           cycle_ > std::max(handled_cycles_.front(), placed_.acts) + 2;
  });
  control_ = ControlPins();
  placed_.active = false;
  meet_buffering_ = false;
  if (placed_.response != kRespOkay) fail("clear of 0x%05x answered with %u", address, placed_.response);
  if (meet_beats_.size() != 1 || seen_cycles_.size() != 1 || handled_cycles_.size() != 1)
    fail("%zu beats taken, %zu seen and %zu handled beside the held beat", meet_beats_.size(), seen_cycles_.size(),
         handled_cycles_.size());
  const uint64_t seen = seen_cycles_.empty() ? 0 : seen_cycles_.front();
  const uint64_t handled = handled_cycles_.front();
  const uint64_t event = step.at_next_sof ? seen : handled;
  clear_delay_[code] = static_cast<int64_t>(event) - static_cast<int64_t>(release);
  const int64_t met = static_cast<int64_t>(placed_.acts) - static_cast<int64_t>(event);

  // Give the model the clear and the beat in the order of their cycles, the clear first when they meet
  if (to_err && placed_.acts <= event) model_.clear_err(data);
  for (const DplInBeat& beat : meet_beats_) model_.push_beat(beat);
  if (to_err && placed_.acts > event) model_.clear_err(data);
  meet_beats_.clear();
  video_.set_hold(false);
  if (model_.err_events(step.code) != recorded + 1)
    fail("the model did not record code %u at the held beat after frame %u", step.code, number);
  note("clear 0x%03x of 0x%05x acts in cycle %llu, the front end sees the beat of code %u in cycle %llu, takes it "
       "in cycle %llu and reports a code in cycle %llu (offset %lld)",
       data, address, static_cast<unsigned long long>(placed_.acts), step.code, static_cast<unsigned long long>(seen),
       static_cast<unsigned long long>(handled), static_cast<unsigned long long>(geom_err_cycle_),
       static_cast<long long>(met));
  clear_tally("clear at " + code, met);
  clear_tally(to_err ? "ERR clear" : "GEOM_ERR clear", met);
  ++meet_offsets_[met];

  // Check the bit against the row, and ERR and ERR_FIRST against the model
  const std::string event_name = code + " in frame " + std::to_string(number);
  check_clear(address, to_err ? 1u << step.code : DPL_IRQ_GEOM_ERR, met, before_bits, before_first, event_name.c_str());
}

void Bench::clear_dma(uint32_t frame) {
  const bool to_err = clear_turn_ % 2 == 0;
  const int64_t offset = kOffsetLow + static_cast<int>((clear_turn_ / 2) % kOffsets);
  ++clear_turn_;
  clear_resync();

  // Aim an error response at an early burst of the frame and keep it back
  const uint32_t number = (model_.frames_opened() + 1) & 0xFFFF;
  const uint32_t burst = static_cast<uint32_t>(random_.range(0, std::min<uint32_t>(3, min_bursts(options_) - 1)));
  error_frame_ = number;
  error_checked_ = true;
  memory_.arm_error(static_cast<int>((number - 1) % 3), burst);
  memory_.hold_response = [](const Burst& held) { return held.resp != 0; };
  const std::function<void()> record = memory_.on_error_taken;
  memory_.on_error_taken = [this]() { error_cycle_ = cycle_; };
  video_.stop_before(frame + 1);
  clear_quiet("the error response", [this]() { return memory_.error_sent(); });

  // Let the response go, with the write and a read of DMA_ERR_FRAME placed around the stated event
  const std::string key = to_err ? "DMA_RESP clear" : "DMA_ERR clear";
  const uint32_t address = to_err ? DPL_ERR : DPL_IRQ_STATUS;
  const uint32_t data = to_err ? kErrAll : DPL_IRQ_DMA_ERR;
  const uint32_t before_bits = model_.err_bits();
  const uint32_t before_first = model_.err_first();
  const uint32_t aborted_before = read(DPL_DMA_ERR_FRAME);
  const uint64_t release = cycle_ + 4;
  const int64_t aimed = static_cast<int64_t>(release + kErrorRecordCycles) + offset;
  error_cycle_ = 0;
  dma_err_cycle_ = 0;
  irq_set_cycle_[2] = 0;
  clear_place(address, data, aimed);
  clear_place_read(DPL_DMA_ERR_FRAME, aimed);
  clear_run("a clear placed beside an error response", [&]() {
    if (cycle_ == release) memory_.hold_response = nullptr;
    return error_cycle_ != 0 && dma_err_cycle_ != 0 && irq_set_cycle_[2] != 0 && placed_.answered &&
           placed_read_.answered && cycle_ > std::max(error_cycle_ + kErrorRecordCycles, placed_.acts) + 2;
  });
  control_ = ControlPins();
  placed_.active = false;
  placed_read_.active = false;
  memory_.on_error_taken = record;
  if (placed_.response != kRespOkay) fail("clear of 0x%05x answered with %u", address, placed_.response);

  // Count from the response's transfer, and check that the block records it in the stated cycle
  const uint64_t event = error_cycle_ + kErrorRecordCycles;
  const int64_t met = static_cast<int64_t>(placed_.acts) - static_cast<int64_t>(event);
  if (dma_err_cycle_ != event || irq_set_cycle_[2] != event)
    fail("the error response to frame %u is taken in cycle %llu and recorded in ERR in cycle %llu and in IRQ_STATUS "
         "in cycle %llu instead of cycle %llu",
         number, static_cast<unsigned long long>(error_cycle_), static_cast<unsigned long long>(dma_err_cycle_),
         static_cast<unsigned long long>(irq_set_cycle_[2]), static_cast<unsigned long long>(event));

  // Record the error and the clear in the order of their cycles, the clear first when they meet
  if (to_err && placed_.acts <= event) model_.clear_err(data);
  model_.note_dma_error(number);
  if (to_err && placed_.acts > event) model_.clear_err(data);
  note("clear 0x%03x of 0x%05x acts in cycle %llu, the error response to burst %u of frame %u is taken in cycle %llu "
       "and recorded in cycle %llu (offset %lld)",
       data, address, static_cast<unsigned long long>(placed_.acts), burst, number,
       static_cast<unsigned long long>(error_cycle_), static_cast<unsigned long long>(dma_err_cycle_),
       static_cast<long long>(met));
  clear_tally(key, met);
  ++meet_offsets_[met];

  // DMA_ERR_FRAME reads the new frame from the cycle after the event
  const int64_t sampled = static_cast<int64_t>(placed_read_.acts) - static_cast<int64_t>(event);
  const uint32_t expected = sampled >= 1 ? number : aborted_before;
  if (placed_read_.read_data != expected)
    fail("DMA_ERR_FRAME sampled at offset %lld from the error response to frame %u reads %u; expected %u",
         static_cast<long long>(sampled), number, placed_read_.read_data, expected);
  clear_tally("DMA_ERR_FRAME read", sampled);

  // Check the bit against the row, and ERR, ERR_FIRST and DMA_ERR_FRAME against the model
  const uint32_t aborted = read(DPL_DMA_ERR_FRAME);
  if (aborted != number) fail("DMA_ERR_FRAME reads %u after the error response to frame %u", aborted, number);
  const std::string event_name = "the error response to frame " + std::to_string(number);
  check_clear(address, to_err ? DPL_ERR_DMA_RESP : DPL_IRQ_DMA_ERR, met, before_bits, before_first,
              event_name.c_str());
}

void Bench::clear_done(uint32_t frame) {
  const int64_t offset = kOffsetLow + static_cast<int>(clear_turn_ % kOffsets);
  ++clear_turn_;

  // Keep every response of the frame back until it has sent all its bursts
  const uint32_t number = (model_.frames_opened() + 1) & 0xFFFF;
  memory_.hold_response = [](const Burst&) { return true; };
  video_.stop_before(frame + 1);
  clear_quiet("the frame's last burst", [this]() { return video_.stopped() && beats_taken_ == beats_handled_; });
  const uint32_t waiting = memory_.outstanding();
  if (waiting == 0 || waiting >= 16) {
    memory_.hold_response = nullptr;
    fail("frame %u waits with %u bursts outstanding, so its last response can't be placed", number, waiting);
    return;
  }

  // Release the responses one a cycle, with the write and a read of STATUS placed around the stated event
  const uint32_t done_fields = DPL_STATUS_FRAME_MASK | DPL_STATUS_SLOT_MASK;
  const uint32_t done_before = read(DPL_STATUS) & done_fields;
  const uint64_t release = cycle_ + 4;
  const uint64_t last = release + waiting - 1;
  const int64_t aimed = static_cast<int64_t>(last + kDoneCycles) + offset;
  irq_set_cycle_[0] = 0;
  uint32_t left = 0;
  clear_place(DPL_IRQ_STATUS, DPL_IRQ_FRAME_DONE, aimed);
  clear_place_read(DPL_STATUS, aimed);
  clear_run("a clear placed beside a frame's FRAME_DONE", [&]() {
    if (cycle_ == release) memory_.hold_response = nullptr;
    if (irq_set_cycle_[0] + 1 == cycle_) left = memory_.outstanding();
    return irq_set_cycle_[0] != 0 && placed_.answered && placed_read_.answered &&
           cycle_ > std::max(irq_set_cycle_[0], placed_.acts) + 2;
  });
  control_ = ControlPins();
  placed_.active = false;
  placed_read_.active = false;
  if (placed_.response != kRespOkay) fail("clear of FRAME_DONE answered with %u", placed_.response);

  // Count from the last response's transfer, and check that the frame is done in the stated cycle
  const uint64_t raised = irq_set_cycle_[0];
  const uint64_t event = response_cycle_ + kDoneCycles;
  const int64_t met = static_cast<int64_t>(placed_.acts) - static_cast<int64_t>(event);
  if (raised != event)
    fail("FRAME_DONE of frame %u is raised in cycle %llu instead of cycle %llu, after its last response in cycle %llu",
         number, static_cast<unsigned long long>(raised), static_cast<unsigned long long>(event),
         static_cast<unsigned long long>(response_cycle_));
  note("clear of FRAME_DONE acts in cycle %llu, the last of %u responses of frame %u is taken in cycle %llu and "
       "FRAME_DONE is raised in cycle %llu (offset %lld)",
       static_cast<unsigned long long>(placed_.acts), waiting, number, static_cast<unsigned long long>(response_cycle_),
       static_cast<unsigned long long>(raised), static_cast<long long>(met));
  if (left != 0) fail("FRAME_DONE of frame %u raised with %u of its responses still to come", number, left);
  clear_tally("FRAME_DONE clear", met);
  ++meet_offsets_[met];

  // STATUS reads the frame's number and slot from the cycle after the event
  const uint32_t done_now = number << DPL_STATUS_FRAME_SHIFT | ((number - 1) % 3) << DPL_STATUS_SLOT_SHIFT;
  const int64_t sampled = static_cast<int64_t>(placed_read_.acts) - static_cast<int64_t>(event);
  const uint32_t expected = sampled >= 1 ? done_now : done_before;
  if ((placed_read_.read_data & done_fields) != expected)
    fail("STATUS sampled at offset %lld from FRAME_DONE of frame %u reads 0x%08x; expected frame and slot 0x%08x",
         static_cast<long long>(sampled), number, placed_read_.read_data, expected);
  clear_tally("STATUS read", sampled);

  // Check the bit against the row and the done frame in STATUS
  const uint32_t irq = read(DPL_IRQ_STATUS);
  if (static_cast<bool>(irq & DPL_IRQ_FRAME_DONE) != (met <= 0))
    fail("IRQ_STATUS reads 0x%x after clearing FRAME_DONE at offset %lld from its event in frame %u", irq,
         static_cast<long long>(met), number);
  const uint32_t status = read(DPL_STATUS);
  if ((status >> DPL_STATUS_FRAME_SHIFT) != number) fail("STATUS 0x%08x after FRAME_DONE of frame %u", status, number);

  // Clear what is left and check the frame, whose interrupt the write may have taken
  if (irq != 0) write(DPL_IRQ_STATUS, irq);
  if (irq & DPL_IRQ_COMMIT_TAKEN) ++commits_taken_;
  on_frame_done();
}

void Bench::clear_overrun(uint32_t frame) {
  const int64_t offset = kOffsetLow + static_cast<int>(clear_turn_ % kOffsets);
  ++clear_turn_;

  // Hold the frame's last beat, with the bank of an earlier frame still published
  const uint32_t height = options_.height;
  video_.stop_before(frame + 1);
  const auto last_beat = [frame, height](const VideoBeat& beat) {
    return beat.frame == frame && beat.eol && beat.line + 1 == height;
  };
  clear_hold_at(last_beat, "the last beat of a frame");
  const uint32_t number = model_.frames_opened() & 0xFFFF;
  const uint32_t info = read(DPL_STS_INFO);
  if (!(info & DPL_STS_INFO_PUBLISHED)) fail("STS_INFO 0x%08x before frame %u ends, so it can't overrun", info, number);

  // Let the beat in, with the write placed around the cycle the statistics unit reports the overrun
  const uint64_t release = cycle_ + 4;
  const auto learned = clear_delay_.find("overrun");
  const int64_t delay = learned != clear_delay_.end() ? learned->second : 0;
  sts_overrun_cycle_ = 0;
  clear_place(DPL_STATUS, DPL_STATUS_STS_OVERRUN, static_cast<int64_t>(release) + delay + offset);
  clear_run("a clear placed beside a statistics overrun", [&]() {
    if (cycle_ == release) video_.hold_before(nullptr);
    return sts_overrun_cycle_ != 0 && placed_.answered && cycle_ > std::max(sts_overrun_cycle_, placed_.acts) + 2;
  });
  control_ = ControlPins();
  placed_.active = false;
  if (placed_.response != kRespOkay) fail("clear of STS_OVERRUN answered with %u", placed_.response);
  clear_delay_["overrun"] = static_cast<int64_t>(sts_overrun_cycle_) - static_cast<int64_t>(release);
  const int64_t met = static_cast<int64_t>(placed_.acts) - static_cast<int64_t>(sts_overrun_cycle_);
  if (sts_overrun_cycle_ < sts_end_cycle_)
    fail("the overrun of frame %u is reported in cycle %llu, before its last beat reaches the statistics unit in "
         "cycle %llu", number, static_cast<unsigned long long>(sts_overrun_cycle_),
         static_cast<unsigned long long>(sts_end_cycle_));
  note("clear of STS_OVERRUN acts in cycle %llu, the last beat of frame %u reaches the statistics unit in cycle %llu "
       "and the overrun is reported in cycle %llu (offset %lld)",
       static_cast<unsigned long long>(placed_.acts), number, static_cast<unsigned long long>(sts_end_cycle_),
       static_cast<unsigned long long>(sts_overrun_cycle_), static_cast<long long>(met));
  clear_tally("STS_OVERRUN clear", met);
  ++meet_offsets_[met];

  const uint32_t status = read(DPL_STATUS);
  if (static_cast<bool>(status & DPL_STATUS_STS_OVERRUN) != (met <= 0))
    fail("STATUS reads 0x%08x after clearing STS_OVERRUN at offset %lld from the overrun of frame %u", status,
         static_cast<long long>(met), number);
}

void Bench::clear_report() {
  if (clear_offsets_.empty()) fail("no W1C write was placed against its event");
  for (const auto& entry : clear_offsets_) {
    std::string text;
    for (const auto& count : entry.second) {
      char part[40];
      std::snprintf(part, sizeof(part), " %+lld:%u", static_cast<long long>(count.first), count.second);
      text += part;
    }
    std::printf("dpl_tb: %s, offsets and counts%s\n", entry.first.c_str(), text.c_str());
    for (int offset = -1; offset <= 1; ++offset)
      if (!entry.second.count(offset))
        fail("the sweep placed no %s at offset %d from its event", entry.first.c_str(), offset);
  }
}
