// Top-level testbench

#include "tb_bench.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>

#include "Vdpl_tb.h"
#include "dpl_regs.h"
#include "verilated.h"

namespace {

const uint32_t kControlTimeout = 20000;
const uint32_t kRelease = 0x00010002u;
const uint32_t kRespOkay = 0;
const uint32_t kRespSlverr = 2;
// A table write is answered by the fourth cycle after its address and data are both taken
const uint64_t kTableAnswerCycles = 4;
const uint32_t kMaxReports = 12;
// Longest STATUS poll of wait_idle, its ticks and the read
const uint64_t kIdlePollCycles = 64;
const double kPi = 3.14159265358979323846;

uint32_t pixel_bytes(uint32_t format) {
  switch (format) {
    case DPL_FMT_DOLP8:
    case DPL_FMT_AOLP8: return 1;
    case DPL_FMT_S0:
    case DPL_FMT_S1:
    case DPL_FMT_S2:
    case DPL_FMT_DOLP16:
    case DPL_FMT_AOLP16: return 2;
    case DPL_FMT_RGB: return 4;
    default: return 0;
  }
}

bool plane_enabled(uint32_t format) { return pixel_bytes(format) != 0; }

uint32_t busy_bit(uint32_t address) {
  if (address >= DPL_CAL_WIN) return DPL_STATUS_CAL_BUSY;
  return address >= DPL_DEFECT_WIN ? DPL_STATUS_DEFECT_BUSY : DPL_STATUS_TONE_BUSY;
}

uint32_t writable_bit(uint32_t address) {
  if (address >= DPL_CAL_WIN) return DPL_STATUS_CAL_WR_BANK;
  return address >= DPL_DEFECT_WIN ? DPL_STATUS_DEFECT_WR_BANK : DPL_STATUS_TONE_WR_BANK;
}

const char* table_name(uint32_t address) {
  if (address >= DPL_CAL_WIN) return "calibration grid";
  return address >= DPL_DEFECT_WIN ? "defect list" : "tone table";
}

// Only knot word 5, defect entries and tone entries store into a bank
bool stores(uint32_t address) {
  return address < DPL_CAL_WIN || (address - DPL_CAL_WIN) % 32 == 4 * (DPL_CAL_WORDS - 1);
}

uint32_t layout_field(const int mosaic[4]) {
  uint32_t layout = 0;
  for (int k = 0; k < 4; ++k) layout |= static_cast<uint32_t>(mosaic[k] / 45) << (2 * k);
  return layout;
}

int64_t floor_div(int64_t numerator, int64_t denominator) {
  int64_t quotient = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) --quotient;
  return quotient;
}

double circular_degrees(double first, double second) {
  double difference = std::fmod(std::fabs(first - second), 180.0);
  return std::min(difference, 180.0 - difference);
}

}  // namespace

Bench::Bench(const Options& options, VerilatedContext* context)
    : options_(options), context_(context), top_(new Vdpl_tb(context)), scene_(options),
      video_(options, scene_), memory_(options.mem_accept, options.resp_min, options.resp_max, options.seed * 31 + 5),
      random_(options.seed * 977 + 1), regs_(DplRegs::reset_values()) {
  memory_.slot_of = [this](uint64_t address) { return slot_of(address); };
  memory_.on_error_taken = [this]() { model_.note_dma_error(error_frame_); };
  video_.set_hold(true);
  measure_latency_ = options.mem_accept >= 1.0 && options.fault == Fault::none && !options.reset_mid &&
                     !options.disable_mid && !options.err_resp;

  // A table stays busy while the older frame drains its y0 pad rows and flush rows
  const uint32_t y0 = std::max(options.roi_y, options.roi_change ? options.roi_change_y : 0u);
  const double drain = (std::min(y0, options.height) + 4.0) * (options.width / 4);
  write_timeout_ = kControlTimeout + static_cast<uint64_t>(2.0 * drain / options.mem_accept);
}

Bench::~Bench() { top_->final(); }

void Bench::fail(const char* format, ...) {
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

void Bench::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("[cycle %llu] ", static_cast<unsigned long long>(cycle_));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  std::fflush(stdout);
}

void Bench::report_scope() {
  for (const std::string& text : options_.notes) std::printf("dpl_tb: note: %s\n", text.c_str());
  auto skip = [](const char* check, const char* reason) { std::printf("dpl_tb: not checked: %s, %s\n", check, reason); };

  bool stokes_plane = false;
  for (uint32_t format : options_.planes) stokes_plane = stokes_plane || format != DPL_FMT_RGB;
  const bool tiny = options_.width - options_.roi_x <= 1 || options_.height - options_.roi_y <= 1;
  if (!scene_.has_patches()) skip("true Stokes values", "the scene has no uniform regions");
  else if (options_.cal_knots_x > 0) skip("true Stokes values", "a calibration grid moves them (exact codes are checked)");
  else if (!stokes_plane) skip("true Stokes values", "no Stokes, DoLP or AoLP plane is enabled");
  else if (tiny) skip("true Stokes values", "the real area is one pixel wide or high");
  else if (!scene_.any_checkable()) skip("true Stokes values", "every region is within the noise of zero or full scale");
  else truth_applies_ = true;
  if (options_.noise > 0.0 && scene_.has_patches()) skip("exact Stokes codes", "noise is added");
  exact_applies_ = scene_.has_patches() && options_.noise == 0.0 && stokes_plane && !tiny && scene_.any_checkable();
  if (!measure_latency_) skip("latency", "it needs --mem-accept 1 and no fault, reset, disable or error response");
  if (options_.expect_accept < 0.0) skip("input acceptance target", "no --expect-accept was given");
  if (!options_.stats) skip("tile statistics", "no --stats was given");
  if (options_.reset_mid) skip("SAT_COUNT and CLAMP_COUNT", "the counters restart at the reset");
  if (options_.planes.empty()) skip("plane contents", "no plane is enabled");
  if (options_.err_resp) std::printf("dpl_tb: note: frame %u is aborted, so its planes are checked for single writes only\n",
                                     options_.err_frame);
}

// Clock

void Bench::tick() {
  Vdpl_tb& top = *top_;

  // Drive inputs for this cycle
  top.aresetn = reset_n_;
  top.s_axis_video_tvalid = video_.tvalid();
  top.s_axis_video_tdata = video_.beat().data;
  top.s_axis_video_tuser = video_.beat().sof;
  top.s_axis_video_tlast = video_.beat().eol;
  if (reset_n_) {
    memory_.drive(mem_out_, cycle_);
  } else {
    memory_.reset();
    mem_out_ = MemOutputs();
  }
  top.m_axi_awready = mem_out_.awready;
  top.m_axi_wready = mem_out_.wready;
  top.m_axi_bvalid = mem_out_.bvalid;
  top.m_axi_bresp = mem_out_.bresp;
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

  // Sample the handshakes of the coming edge
  bool video_fire = top.s_axis_video_tvalid && top.s_axis_video_tready;
  VideoBeat beat = video_.beat();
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
  fire_.irq = top.irq;
  probe_sof_ = top.probe_sof_accept;
  probe_sof_handled_ = top.probe_sof_handled;
  probe_write_ = top.probe_reg_write;
  probe_leave_ = top.probe_frame_leave;
  probe_beat_at_head_ = top.probe_beat_at_head;
  probe_beat_handled_ = top.probe_beat_handled;
  probe_geom_err_ = top.probe_geom_err;
  probe_dma_err_ = top.probe_dma_err;
  probe_sts_end_ = top.probe_sts_frame_end;
  probe_sts_overrun_ = top.probe_sts_overrun;
  probe_irq_set_ = top.probe_irq_set;

  if (!reset_n_) {
    if (reset_cycles_++ > 0 && (top.s_axis_video_tready || top.s_axil_awready || top.s_axil_wready || top.s_axil_arready ||
        top.m_axi_awvalid || top.m_axi_wvalid || top.s_axil_bvalid || top.s_axil_rvalid || top.irq))
      fail("a port is active after the first edge in reset");
  } else {
    reset_cycles_ = 0;
    MemInputs in;
    in.awvalid = top.m_axi_awvalid;
    in.awaddr = top.m_axi_awaddr;
    in.awlen = top.m_axi_awlen;
    in.awsize = top.m_axi_awsize;
    in.awburst = top.m_axi_awburst;
    in.awcache = top.m_axi_awcache;
    in.awprot = top.m_axi_awprot;
    in.wvalid = top.m_axi_wvalid;
    for (int word = 0; word < 8; ++word)
      for (int k = 0; k < 4; ++k) in.wdata[4 * word + k] = static_cast<uint8_t>(top.m_axi_wdata[word] >> (8 * k));
    in.wstrb = top.m_axi_wstrb;
    in.wlast = top.m_axi_wlast;
    in.bready = top.m_axi_bready;
    if (memory_.sample(in, mem_out_, cycle_)) last_progress_ = cycle_;
  }

  // Measure acceptance over the frames
  if (counting_ && top.s_axis_video_tvalid) {
    ++valid_cycles_;
    if (video_fire) ++accepted_cycles_;
  }

  top.aclk = 1;
  top.eval();
  context_->timeInc(1);
  ++cycle_;

  // Follow the placed accesses and the start of frame by their own cycles
  if (reset_n_) meet_follow(cycle_ - 1);

  if (video_fire) {
    last_progress_ = cycle_;
    on_video_beat(beat);
  }
  video_.step(video_fire);

  if (context_->gotError() || context_->gotFinish()) throw BenchAbort{"an assertion failed"};
  if (cycle_ - last_progress_ > options_.watchdog) {
    char text[120];
    std::snprintf(text, sizeof(text), "watchdog: nothing progressed for %llu cycles",
                  static_cast<unsigned long long>(options_.watchdog));
    throw BenchAbort{text};
  }
}

void Bench::on_video_beat(const VideoBeat& beat) {
  ++beats_taken_;
  DplInBeat in;
  for (int lane = 0; lane < 4; ++lane) in.pix[lane] = static_cast<uint16_t>(beat.data >> (16 * lane));
  in.sof = beat.sof;
  in.eol = beat.eol;
  if (meet_buffering_) meet_beats_.push_back(in);
  else model_.push_beat(in);

  if (!enabled_) return;
  if (beat.eol && beat.line + 1 == options_.height) frame_end_cycle_ = cycle_ - 1;
  if (beat.sof) {
    frame_sof_cycle_ = cycle_ - 1;
    ++sof_count_;
    latency_frame_ = sof_count_ & 0xFFFF;
    latency_row_ = 0;
    latency_beat_ = 0;
    if (measure_latency_)
      accept_cycles_[latency_frame_].assign(static_cast<size_t>(options_.height) * (options_.width / 4), 0);
  }

  // Note when each sensor beat was taken
  auto found = accept_cycles_.find(latency_frame_);
  if (measure_latency_ && found != accept_cycles_.end() && latency_row_ < options_.height &&
      latency_beat_ < options_.width / 4)
    found->second[latency_row_ * (options_.width / 4) + latency_beat_] = cycle_ - 1;
  ++latency_beat_;
  if (beat.eol) {
    ++latency_row_;
    latency_beat_ = 0;
  }
}

// Control interface

uint32_t Bench::read(uint32_t address) {
  control_.arvalid = true;
  control_.araddr = address;
  uint32_t waited = 0;
  for (;;) {
    tick();
    if (fire_.ar) break;
    if (++waited > kControlTimeout) throw BenchAbort{"AXI4-Lite read address never taken"};
  }
  control_.arvalid = false;
  for (waited = 0;;) {
    control_.rready = random_.chance(0.7);
    tick();
    if (fire_.r) break;
    if (++waited > kControlTimeout) throw BenchAbort{"AXI4-Lite read got no response"};
  }
  control_.rready = false;
  if (fire_.rresp != 0) fail("read of 0x%05x answered with response %u", address, fire_.rresp);
  if (address == DPL_STATUS) check_writable_banks(fire_.rdata);
  return fire_.rdata;
}

uint32_t Bench::writable_banks() const {
  uint32_t banks = 0;
  for (uint32_t window : {DPL_CAL_WIN, DPL_DEFECT_WIN, DPL_TONE_WIN})
    if (model_.table_bank(window)) banks |= writable_bit(window);
  return banks;
}

void Bench::check_writable_banks(uint32_t status) {
  // Firmware alone moves the writable banks, so the model knows them at every read
  const uint32_t mask = DPL_STATUS_CAL_WR_BANK | DPL_STATUS_DEFECT_WR_BANK | DPL_STATUS_TONE_WR_BANK;
  if ((status & mask) != writable_banks())
    fail("STATUS 0x%08x shows writable banks 0x%04x, the model 0x%04x (%s)", status, status & mask, writable_banks(),
         model_.pending() ? "commit pending" : "no commit pending");
}

void Bench::send_write(uint32_t address, uint32_t data, uint32_t strobes) {
  // Offer address and data in a random order
  uint64_t order = random_.range(0, 2);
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
    if (++waited > write_timeout_) throw BenchAbort{"AXI4-Lite write never taken"};
  }
}

uint32_t Bench::write_response(uint32_t address, uint32_t data, uint32_t strobes) {
  send_write(address, data, strobes);
  for (uint32_t waited = 0;;) {
    control_.bready = random_.chance(0.7);
    tick();
    if (fire_.b) break;
    if (++waited > kControlTimeout) throw BenchAbort{"AXI4-Lite write got no response"};
  }
  control_.bready = false;
  return fire_.bresp;
}

void Bench::write(uint32_t address, uint32_t data, uint32_t strobes) {
  uint32_t response = write_response(address, data, strobes);
  if (response != kRespOkay) fail("write of 0x%05x answered with response %u", address, response);
}

void Bench::write_table(uint32_t address, uint32_t data) {
  // Only a COMMIT or a bank field written since the busy bit read 0 can make the bank busy, and the
  // loads write neither, so every write here must store
  const uint32_t response = write_response(address, data, 0xF);
  if (response == kRespOkay) {
    model_.write_table(address, data);
    return;
  }
  if (response == kRespSlverr && stores(address)) model_.reject_table_write();
  fail("%s write to 0x%05x answered with response %u after the bank read free", table_name(address), address,
       response);
}

void Bench::wait_table_free(uint32_t address) {
  const uint64_t start = cycle_;
  for (;;) {
    if (!(read(DPL_STATUS) & busy_bit(address))) return;
    for (int k = 0; k < 16; ++k) tick();
    if (cycle_ - start > write_timeout_) throw BenchAbort{std::string(table_name(address)) + " stayed busy"};
  }
}

void Bench::clear_table_error() {
  // ERR.TABLE_BUSY holds until it is written with 1
  if (!(read(DPL_ERR) & DPL_ERR_TABLE_BUSY)) fail("ERR.TABLE_BUSY clear after a rejected table write");
  write(DPL_ERR, DPL_ERR_TABLE_BUSY);
  model_.clear_err(DPL_ERR_TABLE_BUSY);
  uint32_t errors = read(DPL_ERR);
  if (errors & DPL_ERR_TABLE_BUSY) fail("ERR 0x%03x after writing 1 to TABLE_BUSY", errors);
}

void Bench::write_register(uint32_t address, uint32_t data) {
  write(address, data);
  if (address < 0x200) regs_.set(address, data);
}

// Firmware

void Bench::reset_block(uint32_t cycles) {
  reset_n_ = false;
  control_ = ControlPins();
  for (uint32_t k = 0; k < cycles; ++k) tick();

  // Reset every model with the block
  memory_.reset();
  model_.reset();
  pending_.clear();
  accept_cycles_.clear();
  regs_ = DplRegs::reset_values();
  enabled_ = false;
  sof_count_ = 0;
  last_done_ = 0;
  commits_ = 0;
  commits_taken_ = 0;
  first_access();
}

void Bench::first_access() {
  // Read STATUS and write IRQ_ENABLE in the first cycle out of reset
  reset_n_ = true;
  control_.arvalid = true;
  control_.araddr = DPL_STATUS;
  control_.awvalid = true;
  control_.awaddr = DPL_IRQ_ENABLE;
  control_.wvalid = true;
  control_.wdata = DPL_IRQ_FRAME_DONE | DPL_IRQ_GEOM_ERR | DPL_IRQ_DMA_ERR | DPL_IRQ_COMMIT_TAKEN;
  control_.wstrb = 0xF;
  tick();
  if (!fire_.ar || !fire_.aw || !fire_.w || !fire_.video_ready)
    fail("a port is not ready in the first cycle after reset (ar %d aw %d w %d tready %d)", fire_.ar, fire_.aw,
         fire_.w, fire_.video_ready);
  control_.arvalid = fire_.ar ? false : control_.arvalid;
  control_.awvalid = fire_.aw ? false : control_.awvalid;
  control_.wvalid = fire_.w ? false : control_.wvalid;
  bool read_done = false;
  bool write_done = false;
  uint32_t waited = 0;
  while (!read_done || !write_done) {
    control_.rready = !read_done && control_.arvalid == false;
    control_.bready = !write_done && !control_.awvalid && !control_.wvalid;
    tick();
    if (fire_.ar) control_.arvalid = false;
    if (fire_.aw) control_.awvalid = false;
    if (fire_.w) control_.wvalid = false;
    if (fire_.r) {
      read_done = true;
      if (fire_.rdata != (DPL_STATUS_IDLE | writable_banks()))
        fail("STATUS read in the first cycle after reset is 0x%08x", fire_.rdata);
    }
    if (fire_.b) write_done = true;
    if (++waited > kControlTimeout) throw BenchAbort{"first access after reset got no response"};
  }
  control_ = ControlPins();
  regs_.set(DPL_IRQ_ENABLE, DPL_IRQ_FRAME_DONE | DPL_IRQ_GEOM_ERR | DPL_IRQ_DMA_ERR | DPL_IRQ_COMMIT_TAKEN);
}

void Bench::configure_planes() {
  const uint32_t max_bytes = 4;
  uint32_t stride_min = (options_.width * max_bytes + 31) / 32 * 32;
  uint64_t next_base = 0x1234000000ull;
  for (uint32_t p = 0; p < DPL_PLANES; ++p) {
    uint32_t format = p < options_.planes.size() ? options_.planes[p] : DPL_FMT_OFF;
    uint32_t stride = stride_min + 32 * static_cast<uint32_t>(random_.range(0, 3));
    uint32_t pitch = options_.height * stride + 32 * static_cast<uint32_t>(random_.range(0, 7));
    uint64_t base = next_base + 32 * random_.range(0, 127);
    next_base = ((base + 3ull * pitch + (1u << 20)) >> 20 << 20) + 0x40000;
    write_register(DPL_PLANE_FMT(p), format);
    write_register(DPL_PLANE_ADDR_LO(p), static_cast<uint32_t>(base) & DPL_PLANE_ALIGN_MASK);
    write_register(DPL_PLANE_ADDR_HI(p), static_cast<uint32_t>(base >> 32) & DPL_PLANE_ADDR_HI_MASK);
    write_register(DPL_PLANE_STRIDE(p), stride);
    write_register(DPL_PLANE_PITCH(p), pitch);
  }
}

void Bench::program() {
  uint32_t id = read(DPL_ID);
  if (id != DPL_ID_VALUE) fail("ID reads 0x%08x", id);
  if (DPL_VERSION_VALUE != kRelease) fail("the register header gives VERSION 0x%08x, not 0x%08x", DPL_VERSION_VALUE, kRelease);
  uint32_t version = read(DPL_VERSION);
  if (version != kRelease) fail("VERSION reads 0x%08x, not 0x%08x", version, kRelease);
  write(DPL_VERSION, ~DPL_VERSION_VALUE);
  version = read(DPL_VERSION);
  if (version != kRelease) fail("VERSION reads 0x%08x after a write to it", version);

  // Probe an unmapped address, a table window and the byte strobes
  const uint32_t unmapped = 0x0F0;
  write(unmapped, 0xFFFFFFFF);
  uint32_t value = read(unmapped);
  if (value != 0) fail("unmapped address 0x%03x reads 0x%08x", unmapped, value);
  value = read(DPL_TONE_ENTRY(3));
  if (value != 0) fail("tone table window reads 0x%08x", value);
  write(DPL_IRQ_ENABLE, 0, 0x0);
  value = read(DPL_IRQ_ENABLE);
  if (value != regs_.get(DPL_IRQ_ENABLE)) fail("IRQ_ENABLE 0x%x changed by a write without strobes", value);

  uint32_t bits_code = options_.bits == 8 ? DPL_FORMAT_BITS_8 : options_.bits == 10 ? DPL_FORMAT_BITS_10 : DPL_FORMAT_BITS_12;
  uint32_t format = bits_code | layout_field(options_.mosaic) << DPL_FORMAT_LAYOUT_SHIFT |
                    options_.dms << DPL_FORMAT_DMS_SHIFT | (options_.half ? DPL_FORMAT_HALF : 0);
  write_register(DPL_GEOM_SIZE, options_.width | options_.height << DPL_GEOM_HEIGHT_SHIFT);
  write_register(DPL_GEOM_ROI, options_.roi_reg_x | options_.roi_reg_y << DPL_GEOM_Y0_SHIFT);
  write_register(DPL_FORMAT, format);
  write_register(DPL_BLACK_0_45, options_.black[0] | options_.black[1] << DPL_BLACK_HI_SHIFT);
  write_register(DPL_BLACK_90_135, options_.black[2] | options_.black[3] << DPL_BLACK_HI_SHIFT);
  write_register(DPL_POL_FLOOR, options_.floor);
  write_register(DPL_BURST_AGE, options_.burst_age);
  if (options_.dms_ratio >= 0) write_register(DPL_DMS_RATIO, static_cast<uint32_t>(options_.dms_ratio));
  if (options_.stats) write_register(DPL_STS_THRESH, 20000);

  if (options_.defects > 0) load_defects();
  if (options_.cal_knots_x > 0) load_grid();
  // Load a tone table into the idle bank when a plane shows the color map
  if (uses_rgb()) load_tone_table(options_.tone);
  configure_planes();

  // Read back a shadow register
  uint32_t size = read(DPL_GEOM_SIZE);
  if (size != regs_.get(DPL_GEOM_SIZE)) fail("GEOM_SIZE reads 0x%08x after writing 0x%08x", size, regs_.get(DPL_GEOM_SIZE));
}

void Bench::load_defects() {
  // Write an earlier list first, so that COUNT can reach past the new entries
  const std::vector<uint32_t>& entries = scene_.defect_entries();
  const std::vector<uint32_t>& earlier = scene_.earlier_entries();
  wait_table_free(DPL_DEFECT_WIN);
  for (size_t k = 0; k < earlier.size(); ++k) write_table(DPL_DEFECT_ENTRY(k), earlier[k]);
  load_defect_list(entries, scene_.defect_count());
}

void Bench::load_defect_list(const std::vector<uint32_t>& entries, uint32_t count) {
  // Load the list into the idle bank and turn correction on
  wait_table_free(DPL_DEFECT_WIN);
  uint32_t bank = model_.table_bank(DPL_DEFECT_WIN);
  for (size_t k = 0; k < entries.size(); ++k) write_table(DPL_DEFECT_ENTRY(k), entries[k]);
  write_register(DPL_DPC, (options_.dpc_static ? DPL_DPC_STATIC_EN : 0) |
                              (options_.dpc_dynamic ? DPL_DPC_DYNAMIC_EN : 0) | (bank ? DPL_DPC_BANK : 0) |
                              count << DPL_DPC_COUNT_SHIFT);
  write_register(DPL_DPC_THRESH, options_.dpc_hot << DPL_DPC_HOT_SHIFT | options_.dpc_cold << DPL_DPC_COLD_SHIFT);
}

std::vector<Bench::Knot> Bench::draw_grid() {
  // Draw knots near the ideal matrix, in raster order
  static const int kIdeal[12] = {16384, 0, 16384, 0, 16384, 0, -16384, 0, 0, 16384, 0, -16384};
  std::vector<Knot> grid(options_.cal_knots_x * options_.cal_knots_y);
  for (Knot& knot : grid)
    for (int c = 0; c < 12; ++c)
      knot[c] = static_cast<int16_t>(kIdeal[c] + static_cast<int>(random_.range(0, 4000)) - 2000);
  return grid;
}

void Bench::write_knot(uint32_t index, const Knot& knot, uint32_t first_word, uint32_t last_word) {
  const uint32_t kx = index % options_.cal_knots_x;
  const uint32_t ky = index / options_.cal_knots_x;
  for (uint32_t w = first_word; w <= last_word; ++w)
    write_table(DPL_CAL_WORD(kx, ky, w), static_cast<uint16_t>(knot[2 * w]) |
                                             static_cast<uint32_t>(static_cast<uint16_t>(knot[2 * w + 1])) << 16);
}

void Bench::select_grid(uint32_t bank) {
  write_register(DPL_CAL, options_.cal_knots_x | options_.cal_knots_y << DPL_CAL_KNOTS_Y_SHIFT |
                              options_.cal_spacing << DPL_CAL_SPACING_SHIFT | (bank ? DPL_CAL_BANK : 0));
}

void Bench::load_grid() {
  // Load a grid into the idle bank and select it
  wait_table_free(DPL_CAL_WIN);
  uint32_t bank = model_.table_bank(DPL_CAL_WIN);
  std::vector<Knot> grid = draw_grid();
  for (uint32_t k = 0; k < grid.size(); ++k) write_knot(k, grid[k], 0, DPL_CAL_WORDS - 1);
  select_grid(bank);
}

bool Bench::quiesce_video() {
  // Let the beat on the bus finish, so that no beat meets the register write
  bool held = video_.held();
  video_.set_hold(true);
  uint32_t waited = 0;
  while (video_.presenting()) {
    tick();
    if (++waited > options_.watchdog) throw BenchAbort{"video beat never taken"};
  }
  return held;
}

void Bench::commit() {
  bool held = quiesce_video();
  write(DPL_COMMIT, DPL_COMMIT_GO);
  model_.set_next_regs(regs_);
  ++commits_;
  for (int k = 0; k < 4; ++k) tick();
  video_.set_hold(held);
}

void Bench::set_enable(bool enable) {
  quiesce_video();
  write_register(DPL_CTRL, enable ? DPL_CTRL_ENABLE : 0);
  uint32_t control = read(DPL_CTRL);
  if (control != (enable ? DPL_CTRL_ENABLE : 0u)) fail("CTRL reads 0x%08x after writing ENABLE %d", control, enable);
  model_.set_enable(enable);
  enabled_ = enable;
  enable_cycle_ = cycle_;
  counting_ = enable;
  for (int k = 0; k < 4; ++k) tick();
  video_.set_hold(false);
}

bool Bench::uses_rgb() const {
  for (uint32_t format : options_.planes)
    if (format == DPL_FMT_RGB) return true;
  return false;
}

std::array<uint8_t, 256> Bench::tone_values(uint32_t kind) {
  // Ramp, falling ramp or random entries
  std::array<uint8_t, 256> values{};
  for (uint32_t i = 0; i < 256; ++i)
    values[i] = static_cast<uint8_t>(kind == 0 ? i : kind == 1 ? 255 - i : random_.range(0, 255));
  return values;
}

void Bench::load_tone_table(uint32_t kind) { load_tone_values(tone_values(kind), 256); }

void Bench::load_tone_values(const std::array<uint8_t, 256>& values, uint32_t skip) {
  // Fill the idle bank, except an entry already written, then select it
  wait_table_free(DPL_TONE_WIN);
  uint32_t bank = model_.table_bank(DPL_TONE_WIN);
  for (uint32_t i = 0; i < 256; ++i)
    if (i != skip) write_table(DPL_TONE_ENTRY(i), values[i]);
  write_register(DPL_MAP, options_.map_gain | options_.map_shift << DPL_MAP_SHIFT_SHIFT |
                              (bank ? DPL_MAP_TONE_BANK : 0));
}

void Bench::change_config() {
  // Reload the defect list and the grid into their idle banks while the frame runs
  bool held = quiesce_video();
  if (options_.defects > 0) load_defects();
  if (options_.cal_knots_x > 0) load_grid();
  video_.set_hold(held);

  // Move the ROI origin back and forth between the two given
  if (options_.roi_change) {
    uint32_t roi = regs_.get(DPL_GEOM_ROI);
    uint32_t first = options_.roi_reg_x | options_.roi_reg_y << DPL_GEOM_Y0_SHIFT;
    uint32_t second = options_.roi_change_x | options_.roi_change_y << DPL_GEOM_Y0_SHIFT;
    write_register(DPL_GEOM_ROI, roi == first ? second : first);
  }

  // Swap the tone table with a color map, toggle half resolution in superpixel
  // mode, else rotate the plane formats
  if (uses_rgb()) {
    // Hold the source while the table loads, so the commit still lands in the last line
    bool held = quiesce_video();
    load_tone_table((options_.tone + 1 + video_.frame_index()) % 3);
    video_.set_hold(held);
  } else if (options_.dms == DPL_FORMAT_DMS_SUPER) {
    write_register(DPL_FORMAT, regs_.get(DPL_FORMAT) ^ DPL_FORMAT_HALF);
  } else {
    static const uint32_t kNext[] = {0, DPL_FMT_S1, DPL_FMT_S2, DPL_FMT_DOLP16, DPL_FMT_AOLP16,
                                     DPL_FMT_DOLP8, DPL_FMT_AOLP8, DPL_FMT_S0, 0};
    for (uint32_t p = 0; p < DPL_PLANES; ++p) {
      uint32_t format = regs_.get(DPL_PLANE_FMT(p)) & DPL_PLANE_FMT_MASK;
      if (format != 0 && format < 8) write_register(DPL_PLANE_FMT(p), kNext[format]);
    }
  }
  note("new configuration committed during the last line of frame %u", video_.frame_index());
  commit();
}

void Bench::reload_before_commit() {
  // Load the second table during the first frame and draw the third
  bool held = quiesce_video();
  const uint32_t window = options_.reload_table == "cal" ? DPL_CAL_WIN
                          : options_.reload_table == "tone" ? DPL_TONE_WIN : DPL_DEFECT_WIN;
  older_bank_ = model_.table_bank(window) ^ 1;
  if (options_.reload_table == "cal") {
    load_grid();
    third_grid_ = draw_grid();
  } else if (options_.reload_table == "tone") {
    // Keep the three tables apart: a random second table unless the first is random
    load_tone_table(options_.tone == 2 ? 0 : 2);
    third_tone_ = tone_values(options_.tone);
    for (uint8_t& value : third_tone_) value = static_cast<uint8_t>(255 - value);
  } else {
    const std::vector<uint32_t>& entries = scene_.defect_entries();
    std::vector<uint32_t> second;
    third_list_.clear();
    for (size_t k = 0; k < entries.size(); ++k) (k % 2 ? third_list_ : second).push_back(entries[k]);
    load_defect_list(second, static_cast<uint32_t>(second.size()));
  }

  // Stage the words of the first knot now, so that the write after COMMIT_TAKEN stores at once
  if (options_.reload_table == "cal" && !options_.load_pending) {
    uint32_t first = reload_first_address();
    write_knot((first - DPL_CAL_WIN) / 32, third_grid_[(first - DPL_CAL_WIN) / 32], 0, DPL_CAL_WORDS - 2);
  }
  note("second %s table loaded into bank %u during the last line of frame 1", options_.reload_table.c_str(),
       older_bank_ ^ 1);
  commit();
  reload_stage_ = 1;
  if (options_.load_pending) {
    // Keep the next frame out until the third table is under way, as a long vertical blanking would
    video_.stop_before(video_.frame_index() + 1);
    reload_stage_ = 3;
    const uint32_t status = read(DPL_STATUS);
    const uint32_t bank = model_.table_bank(window);
    note("commit pending, writable %s bank %u", table_name(window), bank);
    if (!(status & DPL_STATUS_PENDING)) fail("STATUS 0x%08x not pending after COMMIT in the last line", status);
    if (bank != older_bank_) fail("the model's writable bank is %u, not bank %u of frame 1", bank, older_bank_);
    if (!(status & busy_bit(window)))
      fail("STATUS 0x%08x shows the %s free while frame 1 still uses bank %u", status, table_name(window), bank);
  }
  video_.set_hold(held);
}

uint32_t Bench::reload_first_address() {
  // Aim the first write at what the last real row of frame 1 uses
  const uint32_t last_row = options_.height - 1;
  if (options_.reload_table == "cal") {
    uint32_t ky = std::min(last_row / options_.cal_spacing, options_.cal_knots_y - 1);
    return DPL_CAL_WORD(0, ky, DPL_CAL_WORDS - 1);
  }
  if (options_.reload_table == "defect") return DPL_DEFECT_ENTRY(0);

  // The tone entry of a pixel in the middle of that row, from the model
  DplFrameOut frame;
  while (model_.pop_frame(frame)) pending_.push_back(frame);
  for (const DplFrameOut& done : pending_) {
    if (done.number != 1) continue;
    const DplPixel& pixel = done.pixels[static_cast<size_t>(last_row - options_.roi_y) * done.wout + done.wout / 2];
    int32_t index = pixel.s0 > 0 ? std::min<int32_t>(255, pixel.s0 >> options_.map_shift) : 0;
    return DPL_TONE_ENTRY(index);
  }
  fail("frame 1 is missing from the model when its tone entry is needed");
  return DPL_TONE_ENTRY(0);
}

void Bench::reload_after_commit() {
  // Write the third table into the bank that the older frame still uses
  reload_stage_ = 2;
  const uint32_t address = reload_first_address();
  uint32_t data = 0;
  if (options_.reload_table == "cal") {
    const Knot& knot = third_grid_[(address - DPL_CAL_WIN) / 32];
    data = static_cast<uint16_t>(knot[10]) | static_cast<uint32_t>(static_cast<uint16_t>(knot[11])) << 16;
  } else if (options_.reload_table == "tone") {
    data = third_tone_[(address - DPL_TONE_WIN) / 4];
  } else {
    data = third_list_[0];
  }
  const uint32_t bank = model_.table_bank(address);
  if (bank != older_bank_) fail("the write after COMMIT_TAKEN goes to bank %u, not to bank %u of frame 1", bank, older_bank_);

  // The crop appends y0 pad rows of W/4 beats after the last input beat, one beat a cycle at most,
  // so frame 1 can't leave before this cycle
  const uint64_t earliest = frame_end_cycle_ + static_cast<uint64_t>(options_.roi_y) * (options_.width / 4);
  note("bank %u of the %s is used by frame 1 until at least cycle %llu", bank, table_name(address),
       static_cast<unsigned long long>(earliest));

  // The busy bit shows the bank in use
  const uint32_t status = read(DPL_STATUS);
  if (cycle_ >= earliest)
    fail("COMMIT_TAKEN handled at cycle %llu, when frame 1 may have left, so the busy bit can't be checked",
         static_cast<unsigned long long>(cycle_));
  else if (!(status & busy_bit(address)))
    fail("STATUS 0x%08x shows the %s free while frame 1 uses bank %u", status, table_name(address), bank);
  if (options_.busy_write) write_while_busy(address, data, bank);

  // Poll the busy bit, then write the entry of frame 1's last row
  poll_busy_clear(address, earliest);
  if (options_.busy_write) {
    clear_table_error();
  } else {
    send_write(address, data, 0xF);
    const uint64_t taken = cycle_ - 1;
    control_.bready = true;
    for (uint32_t waited = 0; !fire_.b; ++waited) {
      if (waited > kControlTimeout) throw BenchAbort{"write to a free bank got no response"};
      tick();
    }
    control_.bready = false;
    const uint64_t answered = cycle_ - 1;
    note("write to free bank %u taken at cycle %llu and answered at cycle %llu", bank,
         static_cast<unsigned long long>(taken), static_cast<unsigned long long>(answered));
    if (fire_.bresp != kRespOkay) fail("write of 0x%05x to a free bank answered with response %u", address, fire_.bresp);
    else model_.write_table(address, data);
    if (answered - taken > kTableAnswerCycles)
      fail("table write answered %llu cycles after it was taken", static_cast<unsigned long long>(answered - taken));
  }

  // Finish the third table with the source held, select it and commit. After a dropped write the
  // entry is left out, so the bank keeps the first table's value there.
  bool held = quiesce_video();
  if (options_.reload_table == "cal") {
    wait_table_free(address);
    for (uint32_t k = 0; k < third_grid_.size(); ++k)
      if (k != (address - DPL_CAL_WIN) / 32) write_knot(k, third_grid_[k], 0, DPL_CAL_WORDS - 1);
    select_grid(bank);
  } else if (options_.reload_table == "tone") {
    load_tone_values(third_tone_, (address - DPL_TONE_WIN) / 4);
  } else {
    wait_table_free(address);
    std::vector<uint32_t> rest(third_list_.begin() + 1, third_list_.end());
    for (size_t k = 0; k < rest.size(); ++k) write_table(DPL_DEFECT_ENTRY(k + 1), rest[k]);
    write_register(DPL_DPC, DPL_DPC_STATIC_EN | (bank ? DPL_DPC_BANK : 0) |
                                static_cast<uint32_t>(third_list_.size()) << DPL_DPC_COUNT_SHIFT);
  }
  note("third %s table loaded into bank %u and committed%s", options_.reload_table.c_str(), bank,
       options_.busy_write ? ", without the dropped entry" : "");
  commit();
  video_.set_hold(held);
}

void Bench::load_before_take() {
  // Load the third table while the commit of the second is still pending
  reload_stage_ = 2;
  const uint32_t window = options_.reload_table == "cal" ? DPL_CAL_WIN
                          : options_.reload_table == "tone" ? DPL_TONE_WIN : DPL_DEFECT_WIN;
  wait_table_free(window);
  const uint32_t status = read(DPL_STATUS);
  if (!(status & DPL_STATUS_PENDING)) fail("STATUS 0x%08x: the commit was taken before the third table", status);
  const uint32_t bank = model_.table_bank(window);
  if (bank != older_bank_) fail("the third %s goes to bank %u, not to bank %u of frame 1", table_name(window), bank,
                                older_bank_);
  note("%s bank %u free with the commit of bank %u pending", table_name(window), bank, bank ^ 1);

  // List the writes of the whole table
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  if (options_.reload_table == "cal") {
    for (uint32_t k = 0; k < third_grid_.size(); ++k)
      for (uint32_t w = 0; w < DPL_CAL_WORDS; ++w)
        writes.emplace_back(DPL_CAL_WORD(k % options_.cal_knots_x, k / options_.cal_knots_x, w),
                            static_cast<uint16_t>(third_grid_[k][2 * w]) |
                                static_cast<uint32_t>(static_cast<uint16_t>(third_grid_[k][2 * w + 1])) << 16);
  } else if (options_.reload_table == "tone") {
    for (uint32_t i = 0; i < 256; ++i) writes.emplace_back(DPL_TONE_ENTRY(i), third_tone_[i]);
  } else {
    for (size_t k = 0; k < third_list_.size(); ++k) writes.emplace_back(DPL_DEFECT_ENTRY(k), third_list_[k]);
  }

  // Write the first half, let the next frame in, and write the rest
  const uint32_t frames_before = read(DPL_FRAME_COUNT);
  size_t taken_at = writes.size();
  for (size_t k = 0; k < writes.size(); ++k) {
    if (k == writes.size() / 2) {
      if (!model_.pending()) fail("a frame took the commit before the video was let in");
      video_.stop_before(UINT32_MAX);
    }
    if (taken_at == writes.size() && !model_.pending()) taken_at = k;
    write_table(writes[k].first, writes[k].second);
  }
  const uint32_t frames_after = read(DPL_FRAME_COUNT);
  note("third %s table loaded into bank %u, frame 2 accepted before write %zu of %zu", table_name(window), bank,
       taken_at, writes.size());
  if (frames_after == frames_before || taken_at + 1 >= writes.size())
    fail("frame 2 was not accepted during the load (FRAME_COUNT %u to %u), so the case missed its condition",
         frames_before, frames_after);

  // Select the third table and commit
  bool held = quiesce_video();
  if (options_.reload_table == "cal") {
    select_grid(bank);
  } else if (options_.reload_table == "tone") {
    write_register(DPL_MAP, options_.map_gain | options_.map_shift << DPL_MAP_SHIFT_SHIFT |
                                (bank ? DPL_MAP_TONE_BANK : 0));
  } else {
    write_register(DPL_DPC, DPL_DPC_STATIC_EN | (bank ? DPL_DPC_BANK : 0) |
                                static_cast<uint32_t>(third_list_.size()) << DPL_DPC_COUNT_SHIFT);
  }
  commit();
  video_.set_hold(held);
}

void Bench::write_while_busy(uint32_t address, uint32_t data, uint32_t bank) {
  // Send the write with a VERSION read beside it; the write is dropped with SLVERR at once
  send_write(address, data, 0xF);
  const uint64_t taken = cycle_ - 1;
  control_.arvalid = true;
  control_.araddr = DPL_VERSION;
  control_.rready = true;
  control_.bready = true;
  uint64_t answered = 0;
  uint32_t response = 0;
  bool read_answered = false;
  for (uint32_t waited = 0; answered == 0 || !read_answered; ++waited) {
    if (waited > kControlTimeout) throw BenchAbort{"write to a busy bank got no response"};
    tick();
    if (fire_.b) {
      answered = cycle_ - 1;
      response = fire_.bresp;
      control_.bready = false;
    }
    if (fire_.ar) control_.arvalid = false;
    if (fire_.r) {
      read_answered = true;
      control_.rready = false;
      if (fire_.rdata != kRelease) fail("VERSION read beside a write to a busy bank is 0x%08x", fire_.rdata);
    }
  }
  control_ = ControlPins();
  note("write of 0x%05x to busy bank %u taken at cycle %llu and answered at cycle %llu with response %u", address,
       bank, static_cast<unsigned long long>(taken), static_cast<unsigned long long>(answered), response);
  if (response != kRespSlverr) fail("write of 0x%05x to busy bank %u answered with response %u, not SLVERR", address,
                                    bank, response);
  if (answered - taken > kTableAnswerCycles)
    fail("write to a busy bank answered %llu cycles after it was taken", static_cast<unsigned long long>(answered - taken));
  model_.reject_table_write();

  // The error bit is set, with the code and frame in ERR_FIRST
  const uint32_t errors = read(DPL_ERR);
  if (errors != model_.err_bits()) fail("ERR 0x%03x after the dropped write, the model 0x%03x", errors, model_.err_bits());
  const uint32_t first = read(DPL_ERR_FIRST);
  if (first != model_.err_first()) fail("ERR_FIRST 0x%08x after the dropped write, the model 0x%08x", first,
                                        model_.err_first());
}

uint64_t Bench::poll_busy_clear(uint32_t address, uint64_t earliest) {
  // The bit must hold while frame 1 can still be in the pipeline, and clear before its FRAME_DONE
  const uint64_t start = cycle_;
  for (;;) {
    const bool irq_before = top_->irq;
    const uint32_t status = read(DPL_STATUS);
    if (!(status & busy_bit(address))) break;
    if (irq_before && (read(DPL_IRQ_STATUS) & DPL_IRQ_FRAME_DONE))
      fail("FRAME_DONE raised while STATUS 0x%08x still shows the %s busy", status, table_name(address));
    for (int k = 0; k < 8; ++k) tick();
    if (cycle_ - start > write_timeout_) throw BenchAbort{std::string(table_name(address)) + " stayed busy"};
  }
  const uint64_t cleared = cycle_ - 1;
  note("%s free at cycle %llu", table_name(address), static_cast<unsigned long long>(cleared));
  if (cleared <= earliest)
    fail("the %s read free at cycle %llu, while frame 1 still used it", table_name(address),
         static_cast<unsigned long long>(cleared));
  if (options_.busy_write && !(read(DPL_ERR) & DPL_ERR_TABLE_BUSY))
    fail("ERR.TABLE_BUSY cleared by itself while the older frame drained");
  return cleared;
}

uint64_t Bench::sweep_offset() const {
  return 1 + static_cast<uint64_t>(sweep_resets_) * options_.reset_sweep;
}

bool Bench::sweep_armed() const {
  // A frame taken whole since the last enable, whose drain still has a sweep point ahead
  return options_.reset_sweep > 0 && drain_window_ > 0 && sweep_offset() <= drain_window_ &&
         enabled_ && frame_sof_cycle_ > enable_cycle_;
}

bool Bench::sweep_reset_due() {
  // The reset's first cycle falls the next sweep offset after the frame's last input beat
  return sweep_armed() && frame_end_cycle_ > frame_sof_cycle_ && cycle_ - frame_end_cycle_ >= sweep_offset();
}

void Bench::handle_irq() {
  uint32_t status = read(DPL_IRQ_STATUS);
  if (status == 0) return;
  write(DPL_IRQ_STATUS, status);
  if (status & DPL_IRQ_COMMIT_TAKEN) ++commits_taken_;
  if ((status & DPL_IRQ_COMMIT_TAKEN) && reload_stage_ == 1) reload_after_commit();
  if (status & DPL_IRQ_FRAME_DONE) on_frame_done();
}

void Bench::on_frame_done() {
  uint32_t status = read(DPL_STATUS);
  uint32_t number = status >> DPL_STATUS_FRAME_SHIFT;
  uint32_t slot = (status & DPL_STATUS_SLOT_MASK) >> DPL_STATUS_SLOT_SHIFT;
  if (number == 0) {
    fail("FRAME_DONE raised with STATUS.FRAME 0");
    return;
  }
  if (slot != (number - 1) % 3) fail("STATUS.SLOT %u for frame %u", slot, number);

  // Collect the model's finished frames and check those now done
  DplFrameOut frame;
  while (model_.pop_frame(frame)) pending_.push_back(frame);
  bool found = false;
  while (!pending_.empty() && pending_.front().number <= number) {
    if (pending_.front().number == number) found = true;
    check_frame(pending_.front());
    pending_.pop_front();
  }
  if (!found && number != last_done_) fail("block reports frame %u done, which the model has not finished", number);
  last_done_ = number;

  // Measure the drain of the clean first frame, from its last input beat to its last write
  if (options_.reset_sweep > 0 && drain_window_ == 0 && number == 1) {
    drain_window_ = memory_.last_beat_cycle() > frame_end_cycle_ ? memory_.last_beat_cycle() - frame_end_cycle_ : 0;
    note("frame 1 drained in %llu cycles from its last input beat to its last write; the reset sweeps them in "
         "steps of %u", static_cast<unsigned long long>(drain_window_), options_.reset_sweep);
    if (drain_window_ == 0) fail("frame 1 wrote nothing after its last input beat, so the drain can't be swept");
  }
  if (options_.stats) read_stats();

  // Geometry errors recorded so far must be ones the model expects
  uint32_t frame_count = read(DPL_FRAME_COUNT);
  if (frame_count < number) fail("FRAME_COUNT %u below the done frame %u", frame_count, number);
  uint32_t errors = read(DPL_ERR);
  uint32_t unexpected = errors & ~model_.err_bits();
  if (unexpected) fail("ERR has 0x%03x, the model 0x%03x", errors, model_.err_bits());
  uint32_t first = read(DPL_ERR_FIRST);
  if (first != 0 && model_.err_first() != 0 && first != model_.err_first())
    fail("ERR_FIRST 0x%08x at frame %u, the model 0x%08x", first, number, model_.err_first());
  if (memory_.error_sent() && error_frame_ && number >= error_frame_ && !error_checked_) {
    error_checked_ = true;
    if (!(errors & DPL_ERR_DMA_RESP)) fail("ERR.DMA_RESP clear after the error response to frame %u", error_frame_);
    uint32_t aborted = read(DPL_DMA_ERR_FRAME);
    if ((aborted & 0xFFFF) != error_frame_) fail("DMA_ERR_FRAME is %u, expected %u", aborted, error_frame_);
  }
}

void Bench::wait_idle(const char* why) {
  note("waiting for STATUS.IDLE %s", why);
  for (;;) {
    for (int k = 0; k < 32; ++k) tick();
    if (top_->irq) handle_irq();
    uint32_t status = read(DPL_STATUS);
    if (status & DPL_STATUS_IDLE) break;

    // End the wait before the watchdog of the next poll, so that the failure shows STATUS
    const uint64_t quiet = cycle_ - last_progress_;
    if (quiet + kIdlePollCycles > options_.watchdog) {
      char text[200];
      std::snprintf(text, sizeof(text),
                    "STATUS 0x%08x: IDLE still 0 %llu cycles after the last video or memory transfer, with %u "
                    "bursts outstanding and frame %u done",
                    status, static_cast<unsigned long long>(quiet), memory_.outstanding(), last_done_);
      throw BenchAbort{text};
    }
  }
}

// Frame checks

PlaneBuffer Bench::plane_of(const DplRegs& regs, uint32_t slot) const {
  PlaneBuffer plane;
  plane.format = regs.get(DPL_PLANE_FMT(slot)) & DPL_PLANE_FMT_MASK;
  plane.base = (regs.get(DPL_PLANE_ADDR_LO(slot)) & DPL_PLANE_ALIGN_MASK) |
               static_cast<uint64_t>(regs.get(DPL_PLANE_ADDR_HI(slot)) & DPL_PLANE_ADDR_HI_MASK) << 32;
  plane.stride = regs.get(DPL_PLANE_STRIDE(slot)) & DPL_PLANE_STRIDE_MASK;
  plane.pitch = regs.get(DPL_PLANE_PITCH(slot)) & DPL_PLANE_ALIGN_MASK;
  return plane;
}

int Bench::slot_of(uint64_t address) const {
  for (uint32_t p = 0; p < DPL_PLANES; ++p) {
    PlaneBuffer plane = plane_of(regs_, p);
    if (!plane_enabled(plane.format) || plane.pitch == 0) continue;
    if (address >= plane.base && address < plane.base + 3ull * plane.pitch)
      return static_cast<int>((address - plane.base) / plane.pitch);
  }
  return -1;
}

void Bench::check_frame(const DplFrameOut& frame) {
  const DplRegs& regs = frame.regs;
  const uint32_t ring = (frame.number - 1) % 3;
  const bool aborted = memory_.error_sent() && frame.number == error_frame_;
  // The block clamps an origin outside the frame to its last pixel
  const uint32_t x0 = std::min<uint32_t>(regs.get(DPL_GEOM_ROI) & DPL_GEOM_X0_MASK, frame.width - 1);
  const uint32_t y0 = std::min<uint32_t>((regs.get(DPL_GEOM_ROI) & DPL_GEOM_Y0_MASK) >> DPL_GEOM_Y0_SHIFT,
                                         frame.height - 1);
  const uint32_t format_reg = regs.get(DPL_FORMAT);
  const bool half = (format_reg & DPL_FORMAT_HALF) &&
                    ((format_reg & DPL_FORMAT_DMS_MASK) >> DPL_FORMAT_DMS_SHIFT) == DPL_FORMAT_DMS_SUPER;
  const uint32_t step = half ? 2 : 1;
  uint64_t frame_mismatches = 0;
  uint32_t planes = 0;
  uint32_t sat = 0;
  uint32_t clamp = 0;

  if (frame.pixels.size() != static_cast<size_t>(frame.wout) * frame.hout) {
    fail("model frame %u has %zu pixels for %ux%u", frame.number, frame.pixels.size(), frame.wout, frame.hout);
    return;
  }
  uint32_t clamp_free = 0;
  for (const DplPixel& pixel : frame.pixels) {
    sat += pixel.sat;
    clamp += pixel.clamp;
    clamp_free += DplModel::clamp_may_differ(pixel);
  }
  last_sat_ = sat;
  last_sat_own_ = count_saturated(frame);
  last_clamp_ = clamp;
  last_clamp_free_ = clamp_free;

  const bool truth_valid = options_.width - x0 > 1 && options_.height - y0 > 1 && options_.cal_knots_x == 0;

  // Skip the truth in a frame that the geometry checker or a disable padded, because its zero pad pixels
  // inside the real area feed their neighbors' windows
  bool checker_padded = false;
  for (uint32_t y = 0; y < frame.hout && !checker_padded; ++y)
    for (uint32_t x = 0; x < frame.wout && !checker_padded; ++x)
      checker_padded = frame.pixels[static_cast<size_t>(y) * frame.wout + x].pad && step * x + x0 < options_.width &&
                       step * y + y0 < options_.height;
  if (checker_padded) note("frame %u has pad pixels inside the real area, so its truth check is skipped", frame.number);
  if (!checker_padded && !aborted) ++truth_frames_;
  auto accepts = accept_cycles_.find(frame.number & 0xFFFF);
  bool timing = measure_latency_ && accepts != accept_cycles_.end();
  const uint32_t beats = options_.width / 4;

  for (uint32_t p = 0; p < DPL_PLANES; ++p) {
    PlaneBuffer plane = plane_of(regs, p);
    if (!plane_enabled(plane.format)) continue;
    ++planes;
    const uint32_t bytes = pixel_bytes(plane.format);
    const uint64_t line_bytes = static_cast<uint64_t>(frame.wout) * bytes;
    const uint64_t region = plane.base + static_cast<uint64_t>(ring) * plane.pitch;
    uint32_t reports = 0;
    uint64_t line_written = 0;

    for (uint32_t y = 0; y < frame.hout; ++y) {
      uint64_t line = region + static_cast<uint64_t>(y) * plane.stride;

      // Every byte of the line written exactly once
      for (uint64_t offset = 0; offset < line_bytes; ++offset) {
        uint32_t count = memory_.count(line + offset);
        line_written += count ? 1 : 0;
        if (count > 1 || (count == 0 && !aborted)) {
          if (reports++ < kMaxReports)
            fail("frame %u plane %u (%s) line %u byte %llu written %u times", frame.number, p,
                 format_name(plane.format), y, static_cast<unsigned long long>(offset), count);
        }
      }
      if (aborted) continue;

      for (uint32_t x = 0; x < frame.wout; ++x) {
        uint32_t observed = 0;
        uint64_t written_at = 0;
        for (uint32_t k = 0; k < bytes; ++k) {
          observed |= static_cast<uint32_t>(memory_.byte(line + x * bytes + k)) << (8 * k);
          written_at = std::max(written_at, memory_.write_cycle(line + x * bytes + k));
        }
        const DplPixel& pixel = frame.pixels[static_cast<size_t>(y) * frame.wout + x];
        ++pixels_compared_;

        // Against the model
        std::string why;
        if (!DplModel::check(plane.format, pixel, observed, regs, frame.tables, &why)) {
          ++frame_mismatches;
          if (reports++ < kMaxReports)
            fail("MISMATCH frame %u plane %u (%s) x %u y %u: expected 0x%x observed 0x%x %s", frame.number, p,
                 format_name(plane.format), x, y, DplModel::encode(plane.format, pixel, regs, frame.tables),
                 observed, why.c_str());
        }

        // Pad pixels are invalid whatever the model says
        uint32_t sensor_x = step * x + x0;
        uint32_t sensor_y = step * y + y0;
        bool cropped = sensor_x >= options_.width || sensor_y >= options_.height;
        if (cropped && !pixel.pad && reports++ < kMaxReports)
          fail("model frame %u pixel x %u y %u lies outside the ROI but is not a pad pixel", frame.number, x, y);
        if (cropped || pixel.pad) {
          uint32_t invalid = plane.format == DPL_FMT_AOLP16 ? DPL_AOLP16_INVALID
                             : plane.format == DPL_FMT_AOLP8 ? DPL_AOLP8_INVALID
                             : plane.format == DPL_FMT_RGB   ? DPL_RGB_FLAG_PAD : 0;
          if (observed != invalid && reports++ < kMaxReports) {
            ++frame_mismatches;
            fail("frame %u plane %u (%s) pad pixel x %u y %u is 0x%x, not 0x%x", frame.number, p,
                 format_name(plane.format), x, y, observed, invalid);
          }
          continue;
        }

        // Against the true light of uniform regions, where the mirror keeps the mosaic phase
        if (!checker_padded && options_.width - x0 > 1 && options_.height - y0 > 1 &&
            scene_.uniform_at(sensor_x, sensor_y, x0, y0)) {
          int64_t stokes[3];
          if (truth_valid) check_truth(frame, plane.format, x, y, observed);
          if (exact_stokes(frame, sensor_x, sensor_y, stokes)) check_exact(frame, plane.format, x, y, observed, stokes);
        }

        // Latency from the sensor beat to the write carrying the result
        if (timing) {
          uint64_t earliest = 0;
          for (uint32_t dy = 0; dy < step; ++dy)
            for (uint32_t dx = 0; dx < step; ++dx) {
              if (sensor_y + dy >= options_.height || sensor_x + dx >= options_.width) continue;
              uint64_t accepted = accepts->second[static_cast<size_t>(sensor_y + dy) * beats + (sensor_x + dx) / 4];
              if (accepted > 0 && (earliest == 0 || accepted < earliest)) earliest = accepted;
            }
          if (earliest > 0 && written_at > earliest) max_latency_ = std::max(max_latency_, written_at - earliest);
        }
      }
    }

    // Bursts stay inside one line
    std::vector<Burst> bursts = memory_.take_bursts(region, region + static_cast<uint64_t>(frame.hout) * plane.stride);
    for (const Burst& burst : bursts) {
      uint64_t first_line = (burst.address - region) / plane.stride;
      uint64_t offset = (burst.address - region) % plane.stride;
      if (offset + 32ull * burst.beats > (line_bytes + 31) / 32 * 32 && reports++ < kMaxReports)
        fail("frame %u plane %u burst at 0x%010llx of %u beats leaves line %llu", frame.number, p,
             static_cast<unsigned long long>(burst.address), burst.beats, static_cast<unsigned long long>(first_line));
    }

    // Nothing else written inside the frame buffer
    uint64_t written = memory_.release(region, region + static_cast<uint64_t>(frame.hout) * plane.stride);
    if (written != line_written)
      fail("frame %u plane %u: %llu bytes written between lines", frame.number, p,
           static_cast<unsigned long long>(written - line_written));
  }

  // Line period and latency of the frame
  if (timing && options_.height > 1) {
    const std::vector<uint64_t>& cycles = accepts->second;
    uint64_t first = cycles[0];
    uint64_t last = cycles[static_cast<size_t>(options_.height - 1) * beats];
    if (last > first) {
      line_period_ = static_cast<double>(last - first) / (options_.height - 1);
      ++latency_frames_;
    }
  }
  if (accepts != accept_cycles_.end()) accept_cycles_.erase(accepts);

  // Statistics don't depend on the writes, so an aborted frame publishes them too
  if (options_.stats) reference_stats(frame);
  memory_.slot_finished(static_cast<int>(ring));
  mismatches_ += frame_mismatches;
  ++frames_checked_;
  note("frame %u checked: %ux%u out, %u planes, slot %u%s, %llu mismatches", frame.number, frame.wout, frame.hout,
       planes, ring, aborted ? ", aborted by error response" : "", static_cast<unsigned long long>(frame_mismatches));
}

int64_t Bench::count_saturated(const DplFrameOut& frame) const {
  // Recount only where the frame is the scene as rendered, without geometry faults, changes or defects
  if (options_.fault != Fault::none || options_.reset_mid || options_.disable_mid || options_.commit_last_line ||
      options_.meet == "geom" || options_.noise > 0.0 || options_.dms == DPL_FORMAT_DMS_EDGE || options_.defects > 0)
    return -1;
  std::vector<uint16_t> raw;
  scene_.frame(frame.number - 1, raw);
  const uint32_t x0 = options_.roi_x;
  const uint32_t y0 = options_.roi_y;
  const int real_w = static_cast<int>(options_.width - x0);
  const int real_h = static_cast<int>(options_.height - y0);
  auto mirror = [](int u, int n) {
    if (n == 1) return 0;
    if (n == 2) return ((u % 2) + 2) % 2;
    if (u < 0) return -u;
    if (u > n - 1) return 2 * (n - 1) - u;
    return u;
  };
  auto saturated = [&](int u, int v) {
    int x = mirror(u, real_w);
    int y = mirror(v, real_h);
    return raw[static_cast<size_t>(y + y0) * options_.width + x + x0] >= scene_.full_scale();
  };
  const bool super = options_.dms == DPL_FORMAT_DMS_SUPER;
  const bool half = super && options_.half;
  int64_t total = 0;
  for (uint32_t y = 0; y < frame.hout; ++y)
    for (uint32_t x = 0; x < frame.wout; ++x) {
      int u = static_cast<int>(half ? 2 * x : x);
      int v = static_cast<int>(half ? 2 * y : y);
      if (u >= real_w || v >= real_h) continue;
      bool flag = false;
      if (super) {
        int left = u - u % 2;
        int top = v - v % 2;
        for (int dy = 0; dy < 2; ++dy)
          for (int dx = 0; dx < 2; ++dx) flag = flag || saturated(left + dx, top + dy);
      } else {
        for (int dy = -1; dy <= 1; ++dy)
          for (int dx = -1; dx <= 1; ++dx) flag = flag || saturated(u + dx, v + dy);
      }
      total += flag;
    }
  return total;
}

bool Bench::exact_stokes(const DplFrameOut& frame, uint32_t sensor_x, uint32_t sensor_y, int64_t stokes[3]) const {
  if (options_.noise > 0.0) return false;
  const DplRegs& regs = frame.regs;
  const Patch& patch = scene_.patch(scene_.patch_of(sensor_x, sensor_y));
  const uint32_t shift = 12 - options_.bits;

  // Intensity codes of a clean region are exact in every demosaic mode
  int64_t codes[4];
  for (int k = 0; k < 4; ++k) {
    int64_t raw = scene_.raw_code(patch, 45 * k);
    int64_t black = k % 2 ? (regs.get(k < 2 ? DPL_BLACK_0_45 : DPL_BLACK_90_135) >> DPL_BLACK_HI_SHIFT) & DPL_BLACK_MASK
                          : regs.get(k < 2 ? DPL_BLACK_0_45 : DPL_BLACK_90_135) & DPL_BLACK_MASK;
    codes[k] = 4 * (std::max<int64_t>(raw - black, 0) << shift);
  }

  // Per-pixel matrix from the grid, step by step as specified
  int64_t matrix[12] = {16384, 0, 16384, 0, 16384, 0, -16384, 0, 0, 16384, 0, -16384};
  const uint32_t cal = regs.get(DPL_CAL);
  if (!(cal & DPL_CAL_BYPASS)) {
    const int64_t knots_x = std::clamp<int64_t>(cal & DPL_CAL_KNOTS_X_MASK, 2, 33);
    const int64_t knots_y = std::clamp<int64_t>((cal & DPL_CAL_KNOTS_Y_MASK) >> DPL_CAL_KNOTS_Y_SHIFT, 2, 33);
    const int64_t spacing = std::clamp<int64_t>((cal & DPL_CAL_SPACING_MASK) >> DPL_CAL_SPACING_SHIFT, 32, 256);
    const std::vector<std::array<int16_t, 12>>& grid = frame.tables.cal[(cal & DPL_CAL_BANK) ? 1 : 0];
    if (grid.size() < 33u * 33u) return false;
    const int64_t reciprocal = floor_div((1ll << 22) + spacing, 2 * spacing);
    const int64_t cy = std::min<int64_t>(sensor_y / spacing, knots_y - 1);
    const int64_t cy_next = std::min<int64_t>(cy + 1, knots_y - 1);
    const int64_t t = cy < knots_y - 1 ? sensor_y - cy * spacing : 0;
    const int64_t fy = floor_div(t * reciprocal + 32, 64);
    const int64_t cx = std::min<int64_t>(sensor_x / spacing, knots_x - 1);
    const int64_t j = cx < knots_x - 1 ? sensor_x - cx * spacing : 0;
    auto vertical = [&](int64_t k, int c) {
      int64_t top = grid[33 * cy + k][c];
      int64_t bottom = grid[33 * cy_next + k][c];
      return floor_div((bottom - top) * fy + (1ll << 15) * top + (1ll << 14) + (1ll << 12), 1ll << 13);
    };
    for (int c = 0; c < 12; ++c) {
      int64_t here = vertical(cx, c);
      int64_t slope = cx < knots_x - 1 ? floor_div((vertical(cx + 1, c) - here) * reciprocal, 1ll << 13) : 0;
      matrix[c] = floor_div((1ll << 8) * here + j * slope, 1ll << 10);
    }
  }
  for (int r = 0; r < 3; ++r) {
    int64_t sum = 0;
    for (int i = 0; i < 4; ++i) sum += matrix[4 * r + i] * codes[i];
    stokes[r] = cal & DPL_CAL_BYPASS ? (r == 0 ? codes[0] + codes[2] : r == 1 ? codes[0] - codes[2] : codes[1] - codes[3])
                                     : floor_div(sum + (1ll << 13), 1ll << 14);
  }
  return true;
}

void Bench::check_exact(const DplFrameOut& frame, uint32_t format, uint32_t x, uint32_t y, uint32_t observed,
                        const int64_t stokes[3]) {
  const int64_t floor = frame.regs.get(DPL_POL_FLOOR) & DPL_POL_FLOOR_MASK;
  const double s0 = static_cast<double>(stokes[0]);
  const double magnitude = std::hypot(static_cast<double>(stokes[1]), static_cast<double>(stokes[2]));
  const bool valid = stokes[0] > floor;
  int64_t expected = 0;
  int64_t slack = 0;
  ++exact_checked_;

  switch (format) {
    case DPL_FMT_S0: expected = std::clamp<int64_t>(stokes[0], 0, 65535); break;
    case DPL_FMT_S1: expected = std::clamp<int64_t>(stokes[1], -32768, 32767) & 0xFFFF; break;
    case DPL_FMT_S2: expected = std::clamp<int64_t>(stokes[2], -32768, 32767) & 0xFFFF; break;
    case DPL_FMT_DOLP8:
    case DPL_FMT_DOLP16: {
      int64_t top = format == DPL_FMT_DOLP8 ? 255 : 65535;
      if (valid && magnitude < 16.0) {
        --exact_checked_;
        return;
      }
      expected = valid ? std::min<int64_t>(top, std::llround(magnitude / s0 * (top + 1))) : 0;
      slack = valid ? (format == DPL_FMT_DOLP8 ? 1 : 32) : 0;
      break;
    }
    case DPL_FMT_AOLP8:
    case DPL_FMT_AOLP16: {
      double codes = format == DPL_FMT_AOLP8 ? 256.0 : 65536.0;
      uint32_t invalid = format == DPL_FMT_AOLP8 ? DPL_AOLP8_INVALID : DPL_AOLP16_INVALID;
      if (!valid) {
        expected = invalid;
        break;
      }
      if (magnitude < 16.0) {
        --exact_checked_;
        return;
      }
      double angle = std::atan2(static_cast<double>(stokes[2]), static_cast<double>(stokes[1])) * 90.0 / kPi;
      if (angle < 0.0) angle += 180.0;
      double limit = format == DPL_FMT_AOLP8 ? 1.0 * 180.0 / codes + 0.5 * 180.0 / codes : 0.05 + 0.5 * 180.0 / codes;
      if (observed == invalid || circular_degrees(observed * 180.0 / codes, angle) > limit + 1e-9)
        fail("frame %u %s x %u y %u is 0x%x, the exact Stokes codes %lld %lld %lld give %.4f deg", frame.number,
             format_name(format), x, y, observed, static_cast<long long>(stokes[0]), static_cast<long long>(stokes[1]),
             static_cast<long long>(stokes[2]), angle);
      return;
    }
    default:
      --exact_checked_;
      return;
  }
  if (std::llabs(static_cast<int64_t>(observed) - expected) > slack)
    fail("frame %u %s x %u y %u is 0x%x, the exact Stokes codes %lld %lld %lld give 0x%llx", frame.number,
         format_name(format), x, y, observed, static_cast<long long>(stokes[0]), static_cast<long long>(stokes[1]),
         static_cast<long long>(stokes[2]), static_cast<unsigned long long>(expected));
}

void Bench::check_truth(const DplFrameOut& frame, uint32_t format, uint32_t x, uint32_t y, uint32_t observed) {
  const uint32_t x0 = std::min<uint32_t>(frame.regs.get(DPL_GEOM_ROI) & DPL_GEOM_X0_MASK, frame.width - 1);
  const uint32_t y0 = std::min<uint32_t>((frame.regs.get(DPL_GEOM_ROI) & DPL_GEOM_Y0_MASK) >> DPL_GEOM_Y0_SHIFT,
                                         frame.height - 1);
  const bool half = frame.wout != frame.width;
  const uint32_t sensor_x = (half ? 2 * x : x) + x0;
  const uint32_t sensor_y = (half ? 2 * y : y) + y0;
  const Patch& patch = scene_.patch(scene_.patch_of(sensor_x, sensor_y));
  const double scale = static_cast<double>(1u << (12 - options_.bits));
  const double s0 = patch.s0 * scale;
  const double magnitude = s0 * patch.dolp;
  const double s1 = magnitude * std::cos(2.0 * patch.aolp_deg * kPi / 180.0);
  const double s2 = magnitude * std::sin(2.0 * patch.aolp_deg * kPi / 180.0);
  const double error = 2.0 * scene_.pixel_error() * scale;
  const double floor = static_cast<double>(frame.regs.get(DPL_POL_FLOOR) & DPL_POL_FLOOR_MASK);
  double expected = 0.0;
  double value = 0.0;
  double bound = 0.0;
  const char* what = "";

  ++truth_checked_;
  switch (format) {
    case DPL_FMT_S0:
    case DPL_FMT_S1:
    case DPL_FMT_S2: {
      double truth = format == DPL_FMT_S0 ? s0 : format == DPL_FMT_S1 ? s1 : s2;
      expected = format == DPL_FMT_S0 ? std::min(4.0 * truth, 65535.0) : std::clamp(4.0 * truth, -32768.0, 32767.0);
      value = format == DPL_FMT_S0 ? static_cast<double>(observed) : static_cast<double>(static_cast<int16_t>(observed));
      bound = 4.0 * error + 0.5;
      what = "Stokes code";
      break;
    }
    case DPL_FMT_DOLP8:
    case DPL_FMT_DOLP16: {
      double codes = format == DPL_FMT_DOLP8 ? 256.0 : 65536.0;
      if (4.0 * (s0 + error) <= floor) {
        expected = 0.0;
        value = observed;
        bound = 0.0;
      } else if (4.0 * (s0 - error) > floor) {
        expected = patch.dolp;
        value = observed / codes;
        bound = (std::sqrt(2.0) * error + patch.dolp * error) / (s0 - error) +
                (format == DPL_FMT_DOLP8 ? 1.5 / 256.0 : 1.0 / 2048.0 + 1.0 / 65536.0);
      } else {
        --truth_checked_;
        ++truth_within_noise_;
        return;
      }
      what = "DoLP";
      break;
    }
    case DPL_FMT_AOLP8:
    case DPL_FMT_AOLP16: {
      uint32_t invalid = format == DPL_FMT_AOLP8 ? DPL_AOLP8_INVALID : DPL_AOLP16_INVALID;
      double codes = format == DPL_FMT_AOLP8 ? 256.0 : 65536.0;
      if (4.0 * (s0 + error) <= floor) {
        if (observed != invalid) fail("frame %u AoLP x %u y %u is 0x%x below the floor, not invalid", frame.number, x, y, observed);
        return;
      }
      if (4.0 * (s0 - error) <= floor || magnitude - std::sqrt(2.0) * error < 4.0) {
        --truth_checked_;
        ++truth_within_noise_;
        return;
      }
      if (observed == invalid) {
        fail("frame %u AoLP x %u y %u is invalid above the floor", frame.number, x, y);
        return;
      }
      double angle = observed * 180.0 / codes;
      double spread = std::asin(std::min(1.0, std::sqrt(2.0) * error / magnitude)) * 90.0 / kPi;
      bound = spread + 0.05 + 1.5 * 180.0 / codes;
      if (circular_degrees(angle, patch.aolp_deg) > bound)
        fail("frame %u %s x %u y %u: %.3f deg, true %.3f deg, bound %.3f", frame.number, format_name(format), x, y, angle,
             patch.aolp_deg, bound);
      return;
    }
    default:
      --truth_checked_;
      return;
  }
  if (std::fabs(value - expected) > bound + 1e-9)
    fail("frame %u %s x %u y %u: %s %.5f, true %.5f, bound %.5f", frame.number, format_name(format), x, y, what, value,
         expected, bound);
}

void Bench::reference_stats(const DplFrameOut& frame) {
  const DplRegs& regs = frame.regs;
  const uint32_t threshold = regs.get(DPL_STS_THRESH) & DPL_STS_THRESH_MASK;
  const uint32_t beats = (frame.wout + 3) / 4;
  std::vector<uint32_t> column_of(beats, 0);
  std::vector<uint32_t> row_of(frame.hout, 0);
  for (uint32_t i = 0; i < 16; ++i) {
    for (uint32_t b = i * beats / 16; b < (i + 1) * beats / 16; ++b) column_of[b] = i;
    for (uint32_t y = i * frame.hout / 16; y < (i + 1) * frame.hout / 16; ++y) row_of[y] = i;
  }
  std::vector<TileStats> tiles(256);

  for (uint32_t y = 0; y < frame.hout; ++y)
    for (uint32_t x = 0; x < frame.wout; ++x) {
      const DplPixel& pixel = frame.pixels[static_cast<size_t>(y) * frame.wout + x];
      if (pixel.pad || pixel.floor) continue;
      TileStats& tile = tiles[16 * row_of[y] + column_of[x / 4]];
      uint32_t s0 = DplModel::encode(DPL_FMT_S0, pixel, regs, frame.tables);
      uint32_t dolp = DplModel::encode(DPL_FMT_DOLP16, pixel, regs, frame.tables);
      uint32_t aolp = DplModel::encode(DPL_FMT_AOLP16, pixel, regs, frame.tables);
      ++tile.pixels;
      tile.s0 += s0;
      tile.dolp += dolp;
      tile.dolp_slack += 32;

      // Pixels near the threshold may count either way
      if (dolp + 32 >= threshold && dolp <= threshold + 32) ++tile.count_slack;
      else if (dolp > threshold) ++tile.count;

      // Weight and bin, each with its specified slack
      uint32_t weight = dolp >> 8;
      bool weight_near = (dolp % 256) <= 32 || (dolp % 256) >= 256 - 32;
      uint32_t weight_low = weight_near && weight > 0 ? weight - 1 : weight;
      uint32_t weight_high = weight_near ? std::min(weight + 1, 255u) : weight;
      uint32_t bin = aolp >> 11;
      uint32_t within = aolp % 2048;
      bool bin_near = within <= 18 || within >= 2048 - 18;
      if (!bin_near) {
        tile.hist_low[bin] += weight_low;
        tile.hist_high[bin] += weight_high;
      } else {
        uint32_t other = within <= 18 ? (bin + 31) % 32 : (bin + 1) % 32;
        tile.hist_high[bin] += weight_high;
        tile.hist_high[other] += weight_high;
      }
    }
  stats_refs_[frame.number & 0xFFFF] = tiles;
  while (stats_refs_.size() > 8) stats_refs_.erase(stats_refs_.begin());
}

void Bench::read_stats() {
  uint32_t info = read(DPL_STS_INFO);
  if (!(info & DPL_STS_INFO_PUBLISHED)) return;
  uint32_t number = info & DPL_STS_INFO_FRAME_MASK;
  if (number == last_published_) return;
  auto found = stats_refs_.find(number);
  if (found == stats_refs_.end()) {
    fail("STS_INFO publishes frame %u, which has no reference", number);
    write(DPL_STS_RELEASE, 1);
    last_published_ = number;
    return;
  }

  // Hold the source so that no frame buffer is reused while the bank is read
  bool held = quiesce_video();
  note("reading the statistics of frame %u", number);
  uint32_t reports = 0;
  bool empty_read = false;
  for (uint32_t t = 0; t < 256; ++t) {
    const TileStats& tile = found->second[t];
    if (tile.pixels == 0) {
      if (!empty_read) {
        empty_read = true;
        uint32_t value = read(DPL_STS_WORD(t, DPL_STS_S0_LO)) | read(DPL_STS_WORD(t, DPL_STS_COUNT));
        if (value != 0) fail("statistics of empty tile %u read 0x%x", t, value);
      }
      continue;
    }
    uint64_t s0 = read(DPL_STS_WORD(t, DPL_STS_S0_LO)) | static_cast<uint64_t>(read(DPL_STS_WORD(t, DPL_STS_S0_HI))) << 32;
    uint64_t dolp = read(DPL_STS_WORD(t, DPL_STS_DOLP_LO)) |
                    static_cast<uint64_t>(read(DPL_STS_WORD(t, DPL_STS_DOLP_HI))) << 32;
    uint32_t count = read(DPL_STS_WORD(t, DPL_STS_COUNT));
    bool bad = s0 != tile.s0 || dolp + tile.dolp_slack < tile.dolp || dolp > tile.dolp + tile.dolp_slack ||
               count < tile.count || count > tile.count + tile.count_slack;
    if (bad && reports++ < kMaxReports)
      fail("frame %u tile %u: S0_SUM %llu (expected %llu), DOLP_SUM %llu (%llu within %llu), COUNT %u (%u to %u)",
           number, t, static_cast<unsigned long long>(s0), static_cast<unsigned long long>(tile.s0),
           static_cast<unsigned long long>(dolp), static_cast<unsigned long long>(tile.dolp),
           static_cast<unsigned long long>(tile.dolp_slack), count, tile.count, tile.count + tile.count_slack);
    for (uint32_t b = 0; b < DPL_STS_BINS; ++b) {
      uint32_t value = read(DPL_STS_WORD(t, DPL_STS_HIST(b)));
      if ((value < tile.hist_low[b] || value > tile.hist_high[b]) && reports++ < kMaxReports)
        fail("frame %u tile %u HIST %u is %u, expected %llu to %llu", number, t, b, value,
             static_cast<unsigned long long>(tile.hist_low[b]), static_cast<unsigned long long>(tile.hist_high[b]));
    }
  }

  // A skipped frame must have raised the overrun, now or while the previous bank was read
  uint32_t status = read(DPL_STATUS);
  bool skipped = last_published_ != 0 && number != ((last_published_ + 1) & 0xFFFF);
  if (skipped && !(status & DPL_STATUS_STS_OVERRUN) && !overrun_after_read_)
    fail("statistics went from frame %u to %u without STATUS.STS_OVERRUN", last_published_, number);
  // An overrun seen here discarded frames after this one, while this bank was held
  overrun_after_read_ = (status & DPL_STATUS_STS_OVERRUN) != 0;
  if (overrun_after_read_) {
    ++overruns_;
    write(DPL_STATUS, DPL_STATUS_STS_OVERRUN);
  }
  write(DPL_STS_RELEASE, 1);
  last_published_ = number;
  ++banks_read_;
  video_.set_hold(held);
}

void Bench::final_checks() {
  // Frames the model finished but the block never reported
  DplFrameOut frame;
  while (model_.pop_frame(frame)) pending_.push_back(frame);
  for (const DplFrameOut& left : pending_) fail("frame %u finished in the model but never reported done", left.number);
  pending_.clear();

  uint32_t status = read(DPL_STATUS);
  if (!(status & DPL_STATUS_IDLE)) fail("STATUS 0x%08x not idle at the end", status);
  if (status & DPL_STATUS_PENDING) fail("STATUS 0x%08x still pending at the end", status);
  if ((status >> DPL_STATUS_FRAME_SHIFT) != last_done_) fail("STATUS.FRAME %u, last done frame %u", status >> 16, last_done_);

  uint32_t frame_count = read(DPL_FRAME_COUNT);
  if (frame_count != sof_count_ || frame_count != model_.frames_opened())
    fail("FRAME_COUNT %u, %u frames started, the model %u", frame_count, sof_count_, model_.frames_opened());

  uint32_t errors = read(DPL_ERR);
  uint32_t expected = model_.err_bits();
  if (errors != expected) fail("ERR 0x%03x, the model 0x%03x", errors, expected);
  if (memory_.error_sent() && model_.err_events(8) == 0) fail("the model missed the error response");
  uint32_t first = read(DPL_ERR_FIRST);
  if (first != model_.err_first()) fail("ERR_FIRST 0x%08x, the model 0x%08x", first, model_.err_first());

  // Clear the error bits, which are write-one-to-clear
  if (errors != 0) {
    write(DPL_ERR, errors);
    uint32_t cleared = read(DPL_ERR);
    if (cleared != 0) fail("ERR reads 0x%03x after writing 0x%03x to clear it", cleared, errors);
  }
  if (options_.err_resp && !memory_.error_sent()) fail("the error response was never sent");
  if (commits_taken_ == 0 && commits_ > 0) fail("COMMIT_TAKEN never raised");

  if (!options_.reset_mid) {
    uint32_t sat = read(DPL_SAT_COUNT);
    uint32_t clamp = read(DPL_CLAMP_COUNT);
    if (sat != last_sat_) fail("SAT_COUNT %u, the model's last frame has %u saturated pixels", sat, last_sat_);
    if (last_sat_own_ >= 0 && sat != static_cast<uint32_t>(last_sat_own_))
      fail("SAT_COUNT %u, the scene gives %d saturated pixels", sat, static_cast<int>(last_sat_own_));
    if (clamp + last_clamp_free_ < last_clamp_ || clamp > last_clamp_ + last_clamp_free_)
      fail("CLAMP_COUNT %u, the last frame has %u clamped pixels (%u near DoLP 1)", clamp, last_clamp_,
           last_clamp_free_);
  }

  // The last frame's statistics are published or counted as overrun
  if (options_.stats) {
    read_stats();
    uint32_t info = read(DPL_STS_INFO);
    uint32_t overrun = read(DPL_STATUS) & DPL_STATUS_STS_OVERRUN;
    if (last_published_ != (last_done_ & 0xFFFF) && !overrun && !overrun_after_read_)
      fail("statistics of the last frame %u neither published nor overrun (STS_INFO 0x%08x)", last_done_, info);
    if (banks_read_ == 0) fail("no statistics bank was published");
    note("%u statistics banks read, %u overruns", banks_read_, overruns_);
  }

  // Nothing written outside the frame buffers
  uint64_t first_address = 0;
  uint64_t stray = memory_.stray_bytes(&first_address);
  if (stray) fail("%llu bytes written outside the planes' lines, first at 0x%010llx",
                  static_cast<unsigned long long>(stray), static_cast<unsigned long long>(first_address));
  for (const std::string& error : memory_.errors()) {
    (void)error;
    ++failures_;
  }
}

int Bench::run() {
  std::string planes;
  for (uint32_t format : options_.planes) planes += std::string(planes.empty() ? "" : ",") + format_name(format);
  std::printf("dpl_tb: scene %s, %ux%u, %u bits, dms %u%s, planes %s, roi %u,%u, %u frames, seed %llu\n",
              options_.scene.c_str(), options_.width, options_.height, options_.bits, options_.dms,
              options_.half ? " half" : "", planes.empty() ? "none" : planes.c_str(), options_.roi_x, options_.roi_y,
              options_.frames, static_cast<unsigned long long>(options_.seed));
  report_scope();

  std::string abort_reason;
  try {
    reset_block(16);
    program();
    if (options_.meet == "access") meet_access();
    commit();
    if (options_.err_resp) {
      error_frame_ = options_.err_frame;
      memory_.arm_error(static_cast<int>((options_.err_frame - 1) % 3), options_.err_burst);
    }
    set_enable(true);
    if (!options_.meet.empty() && options_.meet != "access") video_.stop_before(1);

    std::set<uint32_t> committed;
    bool disabled = false;
    bool was_reset = false;
    int drained = 0;
    bool shadow_written = false;
    while (!video_.done()) {
      tick();
      // Leave interrupts alone while a swept reset is due, so that it lands on its cycle
      bool sweep_due = options_.reset_sweep > 0 && sweep_reset_due();
      if (top_->irq && !sweep_armed()) handle_irq();
      uint32_t frame = video_.frame_index();
      uint32_t line = video_.line_index();
      bool busy = video_.presenting();

      if (options_.disable_mid && !disabled && busy && frame == 0 && line >= options_.height / 2) {
        disabled = true;
        note("clearing CTRL.ENABLE in line %u of frame 0", line);
        quiesce_video();
        write_register(DPL_CTRL, 0);
        model_.set_enable(false);
        enabled_ = false;
        wait_idle("with the source held after disable");
        set_enable(true);
      }
      // Reset in the middle of frame 0, or a set time after its last beat was taken
      bool reset_due = busy && frame == 0 && line >= options_.height / 2;
      if (options_.reset_drain >= 0)
        reset_due = !busy && frame == 0 && video_.beat().eol && line + 1 == options_.height &&
                    drained++ == options_.reset_drain;
      if (options_.reset_sweep > 0) reset_due = sweep_due;
      if (options_.reset_mid && (!was_reset || options_.reset_sweep > 0) && reset_due) {
        was_reset = true;
        if (options_.reset_sweep > 0)
          note("reset %llu cycles after the last input beat of a frame with %u bursts outstanding (sweep point %u)",
               static_cast<unsigned long long>(cycle_ - frame_end_cycle_), memory_.outstanding(), sweep_resets_++);
        else
          note("reset in line %u of frame 0 with %u bursts outstanding", line, memory_.outstanding());
        reset_block(options_.reset_cycles ? options_.reset_cycles : 3 + static_cast<uint32_t>(random_.range(0, 5)));
        program();
        commit();
        set_enable(true);

        // Frames sent while the tables reloaded were dropped by the disabled block, so send one more, and
        // keep two in hand while the sweep goes on
        const uint32_t wanted = options_.reset_sweep > 0 && sweep_offset() <= drain_window_ ? 2 : 1;
        if (video_.frames_unstarted() < wanted) {
          video_.add_frames(wanted - video_.frames_unstarted());
          note("frames added, because the frames after the reset passed while the block was disabled");
        }
      }
      if (options_.write_no_commit && busy && frame == 0 && line == options_.height / 2 && !shadow_written) {
        // Change the shadow set without a commit; later frames must not take it
        shadow_written = true;
        bool held = quiesce_video();
        DplRegs committed_regs = regs_;
        write_register(DPL_GEOM_ROI, 3 | 1u << DPL_GEOM_Y0_SHIFT);
        for (uint32_t p = 0; p < DPL_PLANES; ++p)
          if (regs_.get(DPL_PLANE_FMT(p)) & DPL_PLANE_FMT_MASK) write_register(DPL_PLANE_FMT(p), DPL_FMT_S2);

        // Flip every table's bank selection; without a commit the writable banks must stay
        write_register(DPL_CAL, regs_.get(DPL_CAL) ^ DPL_CAL_BANK);
        write_register(DPL_DPC, regs_.get(DPL_DPC) ^ DPL_DPC_BANK);
        write_register(DPL_MAP, regs_.get(DPL_MAP) ^ DPL_MAP_TONE_BANK);
        const uint32_t status = read(DPL_STATUS);
        if (status & DPL_STATUS_PENDING) fail("STATUS 0x%08x pending after shadow writes without a commit", status);
        regs_ = committed_regs;
        video_.set_hold(held);
        note("shadow registers written in frame 0 without a commit");
      }
      if (!options_.meet.empty() && options_.meet != "access" && video_.stopped() && meet_next_ < options_.frames) {
        if (meet_next_ + 1 < options_.frames) {
          meet_frame(meet_next_++);
        } else {
          // Send the last frame with nothing placed, so the end checks see a whole frame
          wait_idle("before the last frame");
          if (!enabled_) set_enable(true);
          video_.stop_before(UINT32_MAX);
          ++meet_next_;
        }
      }
      if (!options_.reload_table.empty() && reload_stage_ == 0 && busy && frame == 0 && line + 1 == options_.height)
        reload_before_commit();
      if (reload_stage_ == 3 && video_.stopped()) load_before_take();
      if (options_.commit_last_line && busy && line + 1 == options_.height && frame + 1 < options_.frames &&
          !committed.count(frame)) {
        committed.insert(frame);
        change_config();
      }
    }
    counting_ = false;
    wait_idle("after the last frame");
    handle_irq();
    final_checks();

    // A mid-run event that never happened leaves its checks undone
    if (options_.reset_mid && !was_reset) fail("the reset was never applied (the source left no room for it)");
    if (options_.reset_sweep > 0 && (drain_window_ == 0 || sweep_offset() <= drain_window_))
      fail("the reset sweep ended at %llu of %llu cycles after the last input beat",
           static_cast<unsigned long long>(sweep_offset()), static_cast<unsigned long long>(drain_window_));
    if (options_.disable_mid && !disabled) fail("CTRL.ENABLE was never cleared in mid-frame");
    if (options_.write_no_commit && !shadow_written) fail("the shadow registers were never written without a commit");
    if (options_.commit_last_line && committed.empty()) fail("no commit was written during a last line");
    if (!options_.reload_table.empty() && reload_stage_ != 2) fail("the third table was never written");
    if (!options_.meet.empty()) meet_report();
  } catch (const BenchAbort& abort) {
    abort_reason = abort.reason;
    ++failures_;
    std::printf("ERROR [cycle %llu] %s\n", static_cast<unsigned long long>(cycle_), abort.reason.c_str());
  }

  // Targets
  double acceptance = valid_cycles_ ? static_cast<double>(accepted_cycles_) / valid_cycles_ : 0.0;
  std::printf("dpl_tb: acceptance %.4f (%llu of %llu valid cycles)\n", acceptance,
              static_cast<unsigned long long>(accepted_cycles_), static_cast<unsigned long long>(valid_cycles_));
  if (measure_latency_ && latency_frames_ > 0) {
    double limit = options_.expect_latency_lines * line_period_ + 256.0;
    std::printf("dpl_tb: latency %llu cycles, %.2f line periods + 256, line period %.1f cycles\n",
                static_cast<unsigned long long>(max_latency_),
                (static_cast<double>(max_latency_) - 256.0) / line_period_, line_period_);
    if (options_.expect_latency_lines >= 0.0 && static_cast<double>(max_latency_) > limit) {
      ++failures_;
      std::printf("ERROR latency %llu cycles exceeds %.1f line periods + 256 = %.0f\n",
                  static_cast<unsigned long long>(max_latency_), options_.expect_latency_lines, limit);
    }
  } else if (options_.expect_latency_lines >= 0.0) {
    ++failures_;
    std::printf("ERROR latency was not measured (it needs --mem-accept 1 and no faults, resets or disables)\n");
  }
  if (options_.expect_accept >= 0.0 && acceptance < options_.expect_accept) {
    ++failures_;
    std::printf("ERROR acceptance %.4f below the target %.4f\n", acceptance, options_.expect_accept);
  }
  // Report the truth check as skipped when the noise bound covers every pixel
  if (options_.scene == "uniform" && truth_applies_ && truth_frames_ > 0 && truth_checked_ == 0) {
    if (truth_within_noise_ > 0) {
      std::printf("dpl_tb: not checked: true Stokes values, every pixel of the enabled planes lies within the noise "
                  "bound of the floor or of zero polarization (%llu pixels)\n",
                  static_cast<unsigned long long>(truth_within_noise_));
    } else {
      ++failures_;
      std::printf("ERROR no pixel was checked against the true Stokes values\n");
    }
  }
  if (options_.scene == "uniform" && exact_applies_ && truth_frames_ > 0 && exact_checked_ == 0) {
    ++failures_;
    std::printf("ERROR no value was checked against the exact Stokes codes\n");
  }
  if (frames_checked_ == 0) {
    ++failures_;
    std::printf("ERROR no frame was compared\n");
  }

  std::printf("dpl_tb: %llu values checked against exact Stokes codes\n", static_cast<unsigned long long>(exact_checked_));
  std::printf("dpl_tb: %u frames, %llu pixels compared, %llu mismatches, %llu checked against the truth, "
              "%llu bursts, %u outstanding at most, %llu cycles\n",
              frames_checked_, static_cast<unsigned long long>(pixels_compared_),
              static_cast<unsigned long long>(mismatches_), static_cast<unsigned long long>(truth_checked_),
              static_cast<unsigned long long>(memory_.bursts()), memory_.max_outstanding(),
              static_cast<unsigned long long>(cycle_));
  std::printf("dpl_tb: %s (%llu errors)\n", failures_ ? "FAIL" : "PASS", static_cast<unsigned long long>(failures_));
  return failures_ ? 1 : 0;
}

// Requests that meet a start of frame

void Bench::meet_follow(uint64_t now) {
  // A start of frame counts from the cycle the front end takes it, which is its acceptance while enabled
  if (!options_.meet.empty() && probe_sof_ && !probe_sof_handled_)
    fail("the front end accepted a start of frame in a cycle in which it took no start-of-frame beat");
  if (probe_sof_handled_) sof_accept_cycle_ = now;
  if (probe_leave_) leave_cycle_ = now;
  clear_follow(now);
  if (placed_.active) {
    if (placed_.acts == now && !probe_write_)
      fail("the write to 0x%05x did not act in the cycle after its transfers", placed_.address);
    placed_.address_taken = placed_.address_taken || fire_.aw;
    placed_.data_taken = placed_.data_taken || fire_.w;
    if (placed_.acts == ~0ull && placed_.address_taken && placed_.data_taken) {
      placed_.taken = now;
      placed_.acts = now + 1;
    }
    if (fire_.b) {
      placed_.answered = true;
      placed_.answer_cycle = now;
      placed_.response = fire_.bresp;
    }
  }
  if (placed_read_.active) {
    if (fire_.ar) placed_read_.acts = now + 1;
    placed_read_.address_taken = placed_read_.address_taken || fire_.ar;
    if (fire_.r) {
      placed_read_.answered = true;
      placed_read_.response = fire_.rresp;
      placed_read_.read_data = fire_.rdata;
    }
  }
}

void Bench::meet_drive() {
  // Offer each placed access from its cycle on
  if (placed_.active) {
    const bool offered = cycle_ >= placed_.offer;
    control_.awaddr = placed_.address;
    control_.wdata = placed_.data;
    control_.wstrb = 0xF;
    control_.awvalid = offered && !placed_.address_taken;
    control_.wvalid = offered && !placed_.data_taken;
    control_.bready = placed_.address_taken && placed_.data_taken && !placed_.answered;
  }
  if (placed_read_.active) {
    control_.araddr = placed_read_.address;
    control_.arvalid = cycle_ >= placed_read_.offer && !placed_read_.address_taken;
    control_.rready = placed_read_.address_taken && !placed_read_.answered;
  }
}

int64_t Bench::meet_at_start(bool is_read, uint32_t address, uint32_t data, const std::function<void()>& act,
                             int64_t decision) {
  // Let the held frame in and place the access at an offset from the cycle its start of frame is accepted
  const int offset = -3 + static_cast<int>(meet_index_++ % 7);
  const uint64_t release = cycle_ + 4;
  const uint32_t frame = meet_next_ - 1;
  PlacedAccess& access = is_read ? placed_read_ : placed_;
  access = PlacedAccess();
  access.active = true;
  access.is_read = is_read;
  access.address = address;
  access.data = data;
  access.offer = static_cast<uint64_t>(static_cast<int64_t>(release) + meet_delay_ + offset - 1 - decision);

  // Only the start-of-frame beat goes in until both cycles are known, so the model can take the two in order
  meet_buffering_ = true;
  meet_beats_.clear();
  const uint64_t start = cycle_;
  bool held = false;
  for (;;) {
    if (cycle_ == release) video_.stop_before(frame + 1);
    if (!held && video_.presenting() && video_.beat().sof) {
      video_.set_hold(true);
      held = true;
    }
    meet_drive();
    tick();
    if (access.answered && sof_accept_cycle_ > release && cycle_ > std::max(sof_accept_cycle_, access.acts) + 2) break;
    if (cycle_ - start > kControlTimeout) throw BenchAbort{"an access placed beside a start of frame did not complete"};
  }
  control_ = ControlPins();
  access.active = false;
  meet_buffering_ = false;
  if (access.response != kRespOkay)
    fail("access to 0x%05x beside a start of frame answered with %u", address, access.response);

  // Give the model the write and the start of frame in the order of their cycles
  const int64_t met = static_cast<int64_t>(access.acts) + decision - static_cast<int64_t>(sof_accept_cycle_);
  if (met < 0) act();
  for (const DplInBeat& beat : meet_beats_) model_.push_beat(beat);
  meet_beats_.clear();
  if (met >= 0) act();
  video_.set_hold(false);
  meet_delay_ = static_cast<int64_t>(sof_accept_cycle_ - release);
  ++meet_offsets_[met];
  note("%s 0x%08x of 0x%05x %s in cycle %llu, the start of frame %u is accepted in cycle %llu (offset %lld)",
       is_read ? "read" : "write", is_read ? access.read_data : data, address, is_read ? "samples" : "acts",
       static_cast<unsigned long long>(access.acts), frame, static_cast<unsigned long long>(sof_accept_cycle_),
       static_cast<long long>(met));
  return met;
}

void Bench::meet_frame(uint32_t frame) {
  // Start each experiment with the pipeline empty
  wait_idle("before an access placed beside a start of frame");
  if (top_->irq) handle_irq();
  if (leave_sweep()) {
    meet_leave(frame);
    return;
  }
  if (clear_sweep()) {
    clear_frame(frame);
    return;
  }
  if (options_.meet == "commit") {
    if (model_.pending()) {
      note("frame %u takes the commit left pending", frame);
      video_.stop_before(frame + 1);
      return;
    }

    // Stage new plane formats and the other grid bank, then place the COMMIT
    static const uint32_t kNext[] = {0, DPL_FMT_S1, DPL_FMT_S2, DPL_FMT_DOLP16, DPL_FMT_AOLP16,
                                     DPL_FMT_DOLP8, DPL_FMT_AOLP8, DPL_FMT_S0, 0};
    for (uint32_t p = 0; p < DPL_PLANES; ++p) {
      uint32_t format = regs_.get(DPL_PLANE_FMT(p)) & DPL_PLANE_FMT_MASK;
      if (format != 0 && format < 8) write_register(DPL_PLANE_FMT(p), kNext[format]);
    }
    write_register(DPL_CAL, regs_.get(DPL_CAL) ^ DPL_CAL_BANK);
    const int64_t offset = meet_at_start(false, DPL_COMMIT, DPL_COMMIT_GO, [this]() {
      model_.set_next_regs(regs_);
      ++commits_;
    });

    // A commit in or after the cycle of the start of frame waits for the next frame, and its writable grid
    // bank is then the one that this frame uses
    const bool stays = offset >= 0;
    const uint32_t status = read(DPL_STATUS);
    if (static_cast<bool>(status & DPL_STATUS_PENDING) != stays)
      fail("COMMIT acting at offset %lld from the start of frame leaves STATUS 0x%08x; PENDING should be %d",
           static_cast<long long>(offset), status, stays);
    if (static_cast<bool>(status & DPL_STATUS_CAL_BUSY) != stays)
      fail("COMMIT acting at offset %lld from the start of frame leaves STATUS 0x%08x; CAL_BUSY should be %d",
           static_cast<long long>(offset), status, stays);
    return;
  }

  if (options_.meet == "bank") {
    // Load both tone banks once, so that either selection gives a defined frame
    if (frame == 1) {
      load_tone_values(tone_values(1), 256);
      note("tone table loaded into bank %u", (regs_.get(DPL_MAP) & DPL_MAP_TONE_BANK) ? 1u : 0u);
    }

    // Commit, move the tone bank while the commit is pending, and see the writable bank follow
    write(DPL_COMMIT, DPL_COMMIT_GO);
    model_.set_next_regs(regs_);
    ++commits_;
    write_register(DPL_MAP, regs_.get(DPL_MAP) ^ DPL_MAP_TONE_BANK);
    model_.set_next_regs(regs_);
    uint32_t status = read(DPL_STATUS);
    if (!(status & DPL_STATUS_PENDING)) fail("STATUS 0x%08x not pending after COMMIT", status);

    // Move it back in a cycle around the start of frame
    const uint32_t map = regs_.get(DPL_MAP) ^ DPL_MAP_TONE_BANK;
    const int64_t offset = meet_at_start(false, DPL_MAP, map, [this, map]() {
      regs_.set(DPL_MAP, map);
      if (model_.pending()) model_.set_next_regs(regs_);
    });
    status = read(DPL_STATUS);
    if (status & DPL_STATUS_PENDING)
      fail("STATUS 0x%08x still pending after a bank field write at offset %lld", status,
           static_cast<long long>(offset));
    note("frame %u takes tone bank %u", frame,
         ((offset < 0 ? map : map ^ DPL_MAP_TONE_BANK) & DPL_MAP_TONE_BANK) ? 1u : 0u);
    return;
  }

  if (options_.meet == "enable") {
    // Clear CTRL.ENABLE around the start of frame; a frame opened by that beat is padded at once
    if (!enabled_) set_enable(true);
    const uint32_t opened = model_.frames_opened();
    const int64_t offset = meet_at_start(false, DPL_CTRL, 0, [this]() {
      regs_.set(DPL_CTRL, 0);
      model_.set_enable(false);
      enabled_ = false;
      counting_ = false;
    });
    const bool taken = model_.frames_opened() != opened;
    if (!taken) --sof_count_;
    if (taken != (offset >= 0))
      fail("the model %s frame %u after a disable at offset %lld", taken ? "opened" : "did not open", frame,
           static_cast<long long>(offset));
    const uint32_t count = read(DPL_FRAME_COUNT);
    if (count != model_.frames_opened())
      fail("FRAME_COUNT reads %u after a disable at offset %lld, the model %u", count, static_cast<long long>(offset),
           model_.frames_opened());
    note("disable at offset %lld: frame %u %s", static_cast<long long>(offset), frame,
         taken ? "is opened and padded" : "is dropped");
    return;
  }

  if (options_.meet == "clear") {
    // Commit, then clear COMMIT_TAKEN around the start of frame that takes the commit
    write(DPL_COMMIT, DPL_COMMIT_GO);
    model_.set_next_regs(regs_);
    ++commits_;
    const int64_t offset = meet_at_start(false, DPL_IRQ_STATUS, DPL_IRQ_COMMIT_TAKEN, []() {});
    const uint32_t status = read(DPL_IRQ_STATUS);
    if (static_cast<bool>(status & DPL_IRQ_COMMIT_TAKEN) != (offset <= 0))
      fail("IRQ_STATUS reads 0x%x after clearing COMMIT_TAKEN at offset %lld from the start of frame", status,
           static_cast<long long>(offset));
    if (offset > 0) ++commits_taken_;
    return;
  }

  if (options_.meet == "table") {
    // Load the other tone bank once, then move the tone bank with each frame
    if (frame == 1) load_tone_values(tone_values(2), 256);
    write_register(DPL_MAP, regs_.get(DPL_MAP) ^ DPL_MAP_TONE_BANK);
    write(DPL_COMMIT, DPL_COMMIT_GO);
    model_.set_next_regs(regs_);
    ++commits_;

    // Write a tone entry into the bank that this frame leaves, decided around its start of frame; the
    // next frame reads that bank
    const uint32_t address = DPL_TONE_ENTRY(random_.range(0, 255));
    const uint32_t value = static_cast<uint32_t>(random_.range(0, 255));
    const uint32_t bank = model_.table_bank(address);
    const int64_t decided = meet_at_start(false, address, value, []() {}, 1);
    if (placed_.response != kRespOkay) {
      fail("tone write to free bank %u decided at offset %lld from the start of frame answered with %u", bank,
           static_cast<long long>(decided), placed_.response);
    } else {
      model_.write_table(address, value);
    }
    if (model_.table_bank(address) != bank)
      fail("the start of frame moved the writable tone bank from %u", bank);
    const uint64_t wait = placed_.answer_cycle - placed_.taken;
    if (wait > kTableAnswerCycles)
      fail("tone write decided at offset %lld answered %llu cycles after its transfers",
           static_cast<long long>(decided), static_cast<unsigned long long>(wait));
    note("tone write to bank %u decided at offset %lld, answered %llu cycles after its transfers", bank,
         static_cast<long long>(decided), static_cast<unsigned long long>(wait));
    return;
  }

  // Commit a new grid bank, then read STATUS with its sampling cycle around the start of frame
  write_register(DPL_CAL, regs_.get(DPL_CAL) ^ DPL_CAL_BANK);
  write(DPL_COMMIT, DPL_COMMIT_GO);
  model_.set_next_regs(regs_);
  ++commits_;
  const int64_t offset = meet_at_start(true, DPL_STATUS, 0, []() {});
  const uint32_t status = placed_read_.read_data;
  check_writable_banks(status);
  const bool before = offset <= 0;
  if (static_cast<bool>(status & DPL_STATUS_PENDING) != before)
    fail("STATUS sampled at offset %lld from the start of frame reads 0x%08x; PENDING should be %d",
         static_cast<long long>(offset), status, before);
}

void Bench::meet_access() {
  // Read and write one register with the write placed around the read's sampling cycle
  const uint32_t addresses[] = {DPL_IRQ_ENABLE, DPL_STS_THRESH};
  const uint32_t masks[] = {0xFu, DPL_STS_THRESH_MASK};
  for (int round = 0; round < 5; ++round)
    for (uint32_t k = 0; k < 2; ++k) {
      const uint32_t address = addresses[k];
      const uint32_t before = read(address);
      uint32_t data = static_cast<uint32_t>(random_.next()) & masks[k];
      if (data == before) data ^= 1;
      const int offset = -2 + static_cast<int>(meet_index_++ % 5);
      const uint64_t base = cycle_ + 2;
      placed_read_ = PlacedAccess();
      placed_read_.active = true;
      placed_read_.is_read = true;
      placed_read_.address = address;
      placed_read_.offer = base;
      placed_ = PlacedAccess();
      placed_.active = true;
      placed_.address = address;
      placed_.data = data;
      placed_.offer = static_cast<uint64_t>(static_cast<int64_t>(base) + offset);
      const uint64_t start = cycle_;
      while (!placed_.answered || !placed_read_.answered) {
        meet_drive();
        tick();
        if (cycle_ - start > kControlTimeout) throw BenchAbort{"a read and a write of one register did not complete"};
      }
      control_ = ControlPins();
      placed_.active = false;
      placed_read_.active = false;
      regs_.set(address, data);
      const int64_t met = static_cast<int64_t>(placed_.acts) - static_cast<int64_t>(placed_read_.acts);
      const uint32_t want = met < 0 ? data : before;
      ++meet_offsets_[met];
      note("read of 0x%05x samples in cycle %llu, the write of 0x%08x acts in cycle %llu (offset %lld), the read "
           "returns 0x%08x",
           address, static_cast<unsigned long long>(placed_read_.acts), data,
           static_cast<unsigned long long>(placed_.acts), static_cast<long long>(met), placed_read_.read_data);
      if (placed_read_.read_data != want)
        fail("read of 0x%05x returns 0x%08x with a write of 0x%08x at offset %lld; expected 0x%08x", address,
             placed_read_.read_data, data, static_cast<long long>(met), want);
    }
  write_register(DPL_IRQ_ENABLE, DPL_IRQ_FRAME_DONE | DPL_IRQ_GEOM_ERR | DPL_IRQ_DMA_ERR | DPL_IRQ_COMMIT_TAKEN);
}

void Bench::meet_report() {
  std::string text;
  for (const auto& entry : meet_offsets_) {
    char part[40];
    std::snprintf(part, sizeof(part), " %+lld:%u", static_cast<long long>(entry.first), entry.second);
    text += part;
  }
  std::printf("dpl_tb: meet %s, offsets and counts%s\n", options_.meet.c_str(), text.c_str());
  for (int offset = -1; offset <= 1; ++offset)
    if (meet_offsets_[offset] == 0) fail("the sweep never placed the access at offset %d from its event", offset);
  if (clear_sweep()) clear_report();
}
