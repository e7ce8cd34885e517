// Top-level testbench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "dpl_model.h"
#include "tb_memory.h"
#include "tb_options.h"
#include "tb_scene.h"
#include "tb_video.h"

class Vdpl_tb;
class VerilatedContext;

// Thrown to end a run that can't go on
struct BenchAbort {
  std::string reason;
};

// Reference statistics of one tile, with the specified slack
struct TileStats {
  uint32_t pixels = 0;
  uint64_t s0 = 0;
  uint64_t dolp = 0;
  uint64_t dolp_slack = 0;
  uint32_t count = 0;
  uint32_t count_slack = 0;
  uint64_t hist_low[32] = {};
  uint64_t hist_high[32] = {};
};

struct PlaneBuffer {
  uint32_t format = 0;
  uint64_t base = 0;
  uint32_t stride = 0;
  uint32_t pitch = 0;
};

class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context);
  ~Bench();

  // Run the whole test; returns the process exit code
  int run();

 private:
  struct ControlPins {
    bool awvalid = false;
    uint32_t awaddr = 0;
    bool wvalid = false;
    uint32_t wdata = 0;
    uint32_t wstrb = 0xF;
    bool bready = false;
    bool arvalid = false;
    uint32_t araddr = 0;
    bool rready = false;
  };

  struct ControlFire {
    bool aw = false;
    bool w = false;
    bool b = false;
    bool ar = false;
    bool r = false;
    uint32_t bresp = 0;
    uint32_t rdata = 0;
    uint32_t rresp = 0;
    bool video_ready = false;
    bool irq = false;
  };

  using Knot = std::array<int16_t, 12>;

  // A register access offered in a chosen cycle, for requests that meet
  struct PlacedAccess {
    bool active = false;
    bool is_read = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint64_t offer = 0;
    bool address_taken = false;
    bool data_taken = false;
    uint64_t taken = 0;
    uint64_t acts = ~0ull;  // the write's own cycle, or the read's sampling cycle
    bool answered = false;
    uint64_t answer_cycle = 0;
    uint32_t response = 0;
    uint32_t read_data = 0;
  };

  // One clock cycle of every model around the block
  void tick();
  void on_video_beat(const VideoBeat& beat);

  // AXI4-Lite master
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data, uint32_t strobes = 0xF);
  uint32_t write_response(uint32_t address, uint32_t data, uint32_t strobes);
  void send_write(uint32_t address, uint32_t data, uint32_t strobes);
  void write_register(uint32_t address, uint32_t data);
  void write_table(uint32_t address, uint32_t data);
  void wait_table_free(uint32_t address);
  void clear_table_error();
  uint32_t writable_banks() const;
  void check_writable_banks(uint32_t status);

  // Firmware
  void reset_block(uint32_t cycles);
  void first_access();
  void program();
  void configure_planes();
  void commit();
  void set_enable(bool enable);
  bool quiesce_video();
  void handle_irq();
  void on_frame_done();
  void wait_idle(const char* why);
  bool uses_rgb() const;
  void load_tone_table(uint32_t kind);
  void load_tone_values(const std::array<uint8_t, 256>& values, uint32_t skip);
  std::array<uint8_t, 256> tone_values(uint32_t kind);
  void load_defects();
  void load_defect_list(const std::vector<uint32_t>& entries, uint32_t count);
  void load_grid();
  std::vector<Knot> draw_grid();
  void write_knot(uint32_t index, const Knot& knot, uint32_t first_word, uint32_t last_word);
  void select_grid(uint32_t bank);
  void change_config();

  // Table reload into the bank that the older frame still uses
  void reload_before_commit();
  void reload_after_commit();
  uint32_t reload_first_address();
  void write_while_busy(uint32_t address, uint32_t data, uint32_t bank);
  uint64_t poll_busy_clear(uint32_t address, uint64_t earliest);
  void load_before_take();

  // Reset at a point swept over the drain of successive frames
  bool sweep_reset_due();
  bool sweep_armed() const;
  uint64_t sweep_offset() const;

  // Requests that meet a start of frame
  void meet_frame(uint32_t frame);
  int64_t meet_at_start(bool is_read, uint32_t address, uint32_t data, const std::function<void()>& act,
                        int64_t decision = 0);
  void meet_drive();
  void meet_follow(uint64_t now);
  void meet_access();
  void meet_report();

  // Requests that meet a frame leaving the pipeline
  bool leave_sweep() const;
  void leave_load_other_bank();
  void leave_wait_input();
  int64_t leave_place(bool is_read, uint32_t address, uint32_t data, int offset);
  void meet_leave(uint32_t frame);
  void leave_table_write(uint32_t frame, uint32_t busy);
  void leave_status_read(uint32_t frame, uint32_t busy);
  // W1C writes placed against the events that set their bits
  bool clear_sweep() const;
  void clear_frame(uint32_t frame);
  void clear_follow(uint64_t now);
  void clear_run(const char* what, const std::function<bool()>& finished);
  void clear_hold_at(const std::function<bool(const VideoBeat&)>& target, const char* what);
  void clear_quiet(const char* what, const std::function<bool()>& ready);
  void clear_place(uint32_t address, uint32_t data, int64_t acts);
  void clear_place_read(uint32_t address, int64_t samples);
  void clear_resync();
  void clear_tally(const std::string& key, int64_t offset);
  void clear_geom(uint32_t frame);
  void clear_dma(uint32_t frame);
  void clear_done(uint32_t frame);
  void clear_overrun(uint32_t frame);
  void check_clear(uint32_t address, uint32_t bit, int64_t offset, uint32_t before_bits, uint32_t before_first,
                   const char* event);
  void clear_report();

  // Frame checks
  void check_frame(const DplFrameOut& frame);
  void check_truth(const DplFrameOut& frame, uint32_t format, uint32_t x, uint32_t y, uint32_t observed);
  void final_checks();
  bool exact_stokes(const DplFrameOut& frame, uint32_t sensor_x, uint32_t sensor_y, int64_t stokes[3]) const;
  void check_exact(const DplFrameOut& frame, uint32_t format, uint32_t x, uint32_t y, uint32_t observed,
                   const int64_t stokes[3]);
  void reference_stats(const DplFrameOut& frame);
  void read_stats();
  int64_t count_saturated(const DplFrameOut& frame) const;

  // Print which checks the options leave out, and decide whether the truth must be reached
  void report_scope();

  void fail(const char* format, ...);
  void note(const char* format, ...);
  PlaneBuffer plane_of(const DplRegs& regs, uint32_t slot) const;
  int slot_of(uint64_t address) const;

  Options options_;
  VerilatedContext* context_;
  std::unique_ptr<Vdpl_tb> top_;
  Scene scene_;
  VideoSource video_;
  Memory memory_;
  DplModel model_;
  Random random_;

  DplRegs regs_;
  MemOutputs mem_out_;
  ControlPins control_;
  ControlFire fire_;
  bool reset_n_ = false;
  uint32_t reset_cycles_ = 0;
  bool enabled_ = false;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t write_timeout_ = 0;

  // Table reload after a commit
  uint32_t reload_stage_ = 0;
  uint32_t older_bank_ = 0;
  uint64_t frame_end_cycle_ = 0;
  std::vector<Knot> third_grid_;
  std::vector<uint32_t> third_list_;
  std::array<uint8_t, 256> third_tone_{};

  // Reset sweep over the drain window
  uint64_t drain_window_ = 0;
  uint32_t sweep_resets_ = 0;
  uint64_t enable_cycle_ = 0;
  uint64_t frame_sof_cycle_ = 0;

  // Frames
  std::deque<DplFrameOut> pending_;
  uint32_t frames_checked_ = 0;
  uint32_t last_done_ = 0;
  uint32_t sof_count_ = 0;
  uint32_t commits_ = 0;
  uint32_t commits_taken_ = 0;
  uint32_t error_frame_ = 0;
  bool error_checked_ = false;
  uint32_t last_sat_ = 0;
  uint32_t last_clamp_ = 0;
  int64_t last_sat_own_ = -1;
  uint32_t last_clamp_free_ = 0;

  // Statistics
  std::map<uint32_t, std::vector<TileStats>> stats_refs_;
  uint32_t last_published_ = 0;
  uint32_t banks_read_ = 0;
  uint32_t overruns_ = 0;
  bool overrun_after_read_ = false;

  // Measurements
  bool measure_latency_ = false;
  uint32_t latency_row_ = 0;
  uint32_t latency_beat_ = 0;
  uint32_t latency_frame_ = 0;
  std::map<uint32_t, std::vector<uint64_t>> accept_cycles_;
  uint64_t valid_cycles_ = 0;
  uint64_t accepted_cycles_ = 0;
  bool counting_ = false;
  uint64_t max_latency_ = 0;
  double line_period_ = 0.0;
  uint32_t latency_frames_ = 0;
  uint64_t truth_checked_ = 0;
  uint64_t truth_within_noise_ = 0;
  bool truth_applies_ = false;
  bool exact_applies_ = false;
  uint32_t truth_frames_ = 0;
  uint64_t exact_checked_ = 0;

  // Requests that meet
  PlacedAccess placed_;
  PlacedAccess placed_read_;
  bool probe_sof_ = false;
  bool probe_sof_handled_ = false;
  bool probe_write_ = false;
  uint64_t sof_accept_cycle_ = 0;
  bool meet_buffering_ = false;
  std::deque<DplInBeat> meet_beats_;
  int64_t meet_delay_ = 2;
  uint32_t meet_index_ = 0;
  uint32_t meet_next_ = 1;
  std::map<int64_t, uint32_t> meet_offsets_;

  // Requests that meet a frame leaving
  bool probe_leave_ = false;
  uint64_t leave_cycle_ = 0;
  int64_t leave_delay_ = 0;
  // W1C writes against their events
  bool probe_beat_at_head_ = false;
  bool probe_beat_handled_ = false;
  bool probe_geom_err_ = false;
  bool probe_dma_err_ = false;
  bool probe_sts_end_ = false;
  bool probe_sts_overrun_ = false;
  uint32_t probe_irq_set_ = 0;
  uint64_t beats_taken_ = 0;
  uint64_t beats_handled_ = 0;
  bool head_waiting_ = false;
  std::vector<uint64_t> seen_cycles_;
  std::vector<uint64_t> handled_cycles_;
  uint64_t geom_err_cycle_ = 0;
  uint64_t dma_err_cycle_ = 0;
  uint64_t sts_end_cycle_ = 0;
  uint64_t sts_overrun_cycle_ = 0;
  uint64_t irq_set_cycle_[4] = {};
  uint64_t response_cycle_ = 0;
  uint64_t error_cycle_ = 0;
  uint32_t clear_turn_ = 0;
  std::map<std::string, int64_t> clear_delay_;
  std::map<std::string, std::map<int64_t, uint32_t>> clear_offsets_;

  // Results
  uint64_t failures_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t pixels_compared_ = 0;
};
