// Color-polarization top-level testbench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "cpd_model.h"
#include "cpd_options.h"
#include "cpd_scene.h"
#include "cpd_source.h"
#include "tb_random.h"

class Vdpl_cpd_tb;
class VerilatedContext;

// Thrown to end a run that can't go on
struct CpdAbort {
  std::string reason;
};

class CpdBench {
 public:
  CpdBench(const CpdOptions& options, VerilatedContext* context);
  ~CpdBench();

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
  };

  // Cover-module events of one cycle
  struct Probe {
    bool beat_handled = false;
    bool sof_handled = false;
    bool reg_write = false;
    uint32_t irq_event = 0;
    uint32_t geom_err = 0;
  };

  // A write or read offered in a chosen cycle, for requests that meet
  struct TimedAccess {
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

  // An input beat taken at the port, waiting in the register slice
  struct SliceBeat {
    CpdInBeat beat;
    uint64_t cycle = 0;
  };

  // One output beat as the port showed it
  struct SeenBeat {
    std::array<uint32_t, 18> data{};
    std::array<uint32_t, 3> keep{};
    uint32_t user = 0;
    bool last = false;
    uint64_t cycle = 0;
  };

  // One expected beat and the frame it belongs to
  struct WantBeat {
    CpdBeat beat;
    uint64_t frame = 0;  // index into frames_
    bool frame_end = false;
  };

  // A frame of the model on its way to the output
  struct FrameRecord {
    uint32_t number = 0;
    uint64_t started = 0;  // order of the frame's start since reset
    CpdSet set;
    bool values_defined = true;
    uint32_t out_width = 0;
    uint32_t out_height = 0;
    uint64_t beats = 0;
    int64_t source_frame = -1;
    bool clean = false;
    std::shared_ptr<CpdScene> scene;
    uint32_t scene_frame = 0;
    std::vector<uint16_t> seen_components;
    std::vector<uint8_t> seen_flags;
  };

  // Scene of one configuration and the source frames drawn from it
  struct SourceFrame {
    std::shared_ptr<CpdScene> scene;
    uint32_t scene_frame = 0;
    bool faulty = false;
  };

  // Clock
  void tick();
  void drive_output_ready();
  void on_input(const CpdInBeat& beat, uint64_t cycle);
  void on_output(const SeenBeat& beat);
  void take_model_frames();
  void compare();
  void compare_beat(const WantBeat& want, const SeenBeat& seen);
  void close_frame(FrameRecord& record);
  void frame_accounting(const SeenBeat& seen);
  void check_irq_window();

  // AXI4-Lite master
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data, uint32_t strobes = 0xF);
  void send_write(uint32_t address, uint32_t data, uint32_t strobes);
  void write_shadow(uint32_t address, uint32_t data, uint32_t strobes = 0xF);

  // Firmware
  void reset_block(uint32_t cycles);
  void first_access();
  void check_registers();
  void program(const CpdSet& set);
  void commit(const CpdSet& set, const char* why);
  void settle_start();
  void quiesce();
  void set_enable(bool enable);
  void handle_irq();
  void wait_idle(const char* why);
  void drain();
  void final_checks();
  CpdSet changed_set(const CpdSet& from, bool height);

  // Mid-run events and scenes
  void events();
  void commit_in_last_line();
  void do_reset();
  std::vector<uint16_t> source_pixels(uint32_t frame, uint32_t width, uint32_t height);
  void report_scope();
  void report_measurements();

  // Requests that meet
  void meet_dispatch(uint64_t now, bool in_fire, const CpdInBeat& in_beat);
  void meet_drive();
  void meet_act(uint64_t now);
  void meet_run_until(uint64_t limit_cycles, const char* what, const std::function<bool()>& finished);
  void meet_events();
  void meet_settle();
  void meet_drain_output();
  int meet_next_offset();
  int64_t meet_at_start(uint32_t address, uint32_t data);
  int64_t meet_at_frame_end(uint32_t address, uint32_t data);
  int64_t meet_at_line(uint32_t address, uint32_t data);
  void meet_commit(uint32_t frame);
  void meet_shadow(uint32_t frame);
  void meet_enable(uint32_t frame);
  void meet_clear(uint32_t frame);
  void meet_err(uint32_t frame);
  void meet_access();
  void meet_slice(uint32_t frame);
  void meet_tally(int64_t offset);
  void meet_report();

  void fail(const char* format, ...);
  void note(const char* format, ...);
  [[noreturn]] void abort_run(const char* format, ...);

  CpdOptions options_;
  VerilatedContext* context_;
  std::unique_ptr<Vdpl_cpd_tb> top_;
  CpdSource source_;
  CpdFrontEnd model_;
  Random random_;
  Random ready_random_;
  Random probe_random_;

  // Pins and registers as the harness drives and sees them
  ControlPins control_;
  ControlFire fire_;
  bool reset_n_ = false;
  bool last_irq_ = false;
  uint64_t read_address_cycle_ = 0;
  uint64_t read_data_cycle_ = 0;
  uint64_t write_taken_cycle_ = 0;
  uint64_t write_done_cycle_ = 0;
  uint32_t reset_cycle_ = 0;
  bool enabled_ = false;
  bool in_handler_ = false;
  bool force_ready_ = false;
  bool out_ready_ = false;
  uint32_t stall_left_ = 0;
  uint64_t next_stall_ = 0;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  CpdSet shadow_;
  CpdSet source_set_;

  // Output port checks
  bool held_valid_ = false;
  SeenBeat held_beat_;
  std::deque<SeenBeat> seen_;
  std::deque<WantBeat> want_;
  std::deque<FrameRecord> frames_;
  uint64_t frames_base_ = 0;
  uint64_t seen_total_ = 0;
  uint64_t frames_done_ = 0;
  uint64_t frames_done_total_ = 0;
  uint64_t frames_popped_ = 0;
  std::vector<uint64_t> frame_end_cycles_;
  uint64_t mismatches_ = 0;
  uint64_t beats_compared_ = 0;
  uint64_t saturated_pixels_ = 0;
  uint64_t black_pixels_ = 0;

  // Frame accounting on the port's own tuser and tlast
  bool port_frame_open_ = false;
  uint64_t port_pixels_ = 0;
  uint64_t port_lines_ = 0;
  uint64_t port_frames_ = 0;
  std::vector<std::pair<uint32_t, uint32_t>> port_geometry_;

  // Scenes
  std::shared_ptr<CpdScene> scene_;
  CpdSceneOptions scene_options_;
  uint32_t scene_frames_ = 0;
  std::map<uint32_t, SourceFrame> source_frames_;
  std::deque<int64_t> started_sources_;
  uint64_t truth_frames_ = 0;
  uint64_t truth_pixels_ = 0;
  bool truth_applies_ = false;

  // Interrupts
  std::vector<bool> irq_trace_;
  std::deque<uint64_t> irq_waits_;
  uint64_t irq_delay_min_ = ~0ull;
  uint64_t irq_delay_max_ = 0;
  uint64_t clear_taken_cycle_ = 0;
  uint64_t clear_done_cycle_ = 0;
  uint64_t done_seen_ = 0;
  uint64_t errors_seen_ = 0;
  uint64_t commits_seen_ = 0;
  uint32_t empty_handlers_ = 0;

  // Events
  bool event_done_ = false;
  bool reenable_pending_ = false;
  int64_t reset_at_seen_ = -1;
  uint64_t reset_countdown_ = 0;
  uint32_t next_commit_frame_ = 0;
  uint32_t resets_ = 0;
  uint32_t commits_ = 0;

  // Measurements
  bool measure_latency_ = false;
  std::map<uint64_t, std::vector<uint64_t>> accept_cycles_;
  uint64_t current_started_ = 0;
  uint32_t current_line_ = 0;
  uint32_t current_beat_ = 0;
  uint64_t max_latency_ = 0;
  uint64_t latency_samples_ = 0;
  uint64_t line_period_sum_ = 0;
  uint64_t line_period_count_ = 0;
  bool counting_ = false;
  bool output_started_ = false;
  uint64_t valid_cycles_ = 0;
  uint64_t accepted_cycles_ = 0;
  uint64_t valid_after_output_ = 0;
  uint64_t accepted_after_output_ = 0;

  // Requests that meet
  Probe probe_;
  TimedAccess timed_;
  TimedAccess timed_read_;
  std::deque<SliceBeat> slice_;
  bool stall_output_ = false;
  bool out_valid_ = false;
  uint64_t sof_handled_cycle_ = 0;
  uint64_t beat_handled_cycle_ = 0;
  uint64_t last_beat_cycle_ = 0;
  uint64_t irq_event_cycle_[3] = {0, 0, 0};
  uint64_t geom_err_cycle_ = 0;
  int64_t start_delay_ = 2;
  uint32_t meet_frame_ = 0;
  uint32_t meet_index_ = 0;
  uint32_t meet_turns_ = 0;
  std::map<int64_t, uint32_t> meet_offsets_;

  uint64_t failures_ = 0;
};
