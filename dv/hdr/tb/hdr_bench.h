// HDR top-level testbench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "cpd_source.h"
#include "hdr_axi_memory.h"
#include "hdr_model.h"
#include "hdr_options.h"
#include "hdr_scene.h"
#include "tb_random.h"

class Vdpl_hdr_tb;
class VerilatedContext;

// Thrown to end a run that can't go on
struct HdrAbort {
  std::string reason;
};

class HdrBench {
 public:
  HdrBench(const HdrOptions& options, VerilatedContext* context);
  ~HdrBench();

  // Run the whole test; returns the process exit code
  int run();

  // Called by the cover module in the cycle in which the front end first sees a start of frame, in the
  // cycle in which it handles one, and in the cycle in which it drops one from the head of its input slice
  void sof_seen();
  void sof_taken();
  void sof_dropped();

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

  // A register write as the block takes it: address and data may come in different cycles
  struct PendingWrite {
    bool address = false;
    bool data = false;
    uint32_t awaddr = 0;
    uint32_t wdata = 0;
    uint32_t wstrb = 0;
  };

  // An input beat taken at the port, kept until the front end handles it
  struct TakenBeat {
    CpdInBeat beat;
    uint32_t tag = 0;
    uint64_t cycle = 0;
    bool seen = false;
  };

  struct SeenBeat {
    uint64_t data = 0;
    bool sof = false;
    bool eol = false;
    uint64_t cycle = 0;
  };

  struct WantBeat {
    HdrOutBeat beat;
    uint64_t sequence = 0;
    uint32_t index = 0;
    bool frame_end = false;
  };

  // One written bus word as the block sent it
  struct WrittenWord {
    uint64_t address = 0;
    BusWord data{};
    uint32_t strobe = 0;
  };

  // Everything the harness follows of one frame handled, by sequence since reset
  struct FrameTrack {
    bool lists_known = false;
    std::vector<HdrBurst> reads;
    std::vector<HdrBurst> writes;
    uint32_t read_index = 0;
    uint32_t write_index = 0;
    uint32_t responses = 0;
    std::vector<WrittenWord> written;
    bool result_known = false;
    bool writes_checked = false;
    HdrResult result;
    uint64_t last_response = 0;
    bool responses_done = false;
    uint64_t last_output = 0;
    bool output_done = false;
    bool done_known = false;
    uint64_t done_cycle = 0;

    // Cycles in which each input beat was taken at the port, for latency
    std::vector<uint64_t> accepted;
  };

  // Clock
  void tick();
  void drive_output_ready();
  void after_edge(bool in_fire, const CpdInBeat& in_beat, uint32_t in_tag, bool out_fire, const SeenBeat& seen,
                  const AxiMasterPins& master);
  void apply_register_write(const PendingWrite& write);
  void on_input(const TakenBeat& taken);
  void first_seen();
  void feed(const TakenBeat& taken);
  void release_deferred();
  void drop_deferred();
  void take_results();
  void compare();
  void compare_beat(const WantBeat& want, const SeenBeat& seen);
  void frame_accounting(const SeenBeat& seen);
  void check_irq_window();
  void check_frame_writes(uint64_t sequence);
  void frame_end(uint64_t sequence);

  // Memory events
  FrameTrack* track(uint64_t sequence);
  bool load_lists(uint64_t sequence);
  uint32_t on_address(AxiBurst& burst);
  void on_write_beat(const AxiBurst& burst, uint32_t beat, const BusWord& data, uint32_t strobe);
  void on_read_beat(const AxiBurst& burst, uint32_t beat, uint64_t address, bool error);
  void on_response(const AxiBurst& burst);

  // AXI4-Lite master
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data, uint32_t strobes = 0xF, bool together = false);
  void write_shadow(uint32_t address, uint32_t data, uint32_t strobes = 0xF);

  // Firmware
  void reset_block(uint32_t cycles);
  void first_access();
  void check_registers();
  void program(const HdrSet& set);
  void commit(const HdrSet& set, const char* why);
  void quiesce();
  void set_ctrl(bool enable, bool out_enable);
  void handle_irq();
  void wait_idle(const char* why);
  void drain();
  void final_checks();
  HdrSet changed_set(const HdrSet& from, const std::string& kind);

  // Mid-run events and scenes
  void events();
  void sweep_commit();
  bool sweep_ready();
  void write_visible_change();
  int sweep_next_offset();
  uint64_t sweep_release(int offer_offset);
  void sweep_wait_take(uint64_t takes, uint64_t release);
  void sweep_count(int64_t measured, const char* outcome);
  void sweep_err();
  void sweep_irq_clear();
  void sweep_second_commit();
  void follow_second_commit();
  bool sweep_wait_head(uint64_t takes, uint64_t drops, uint64_t release);
  int64_t sweep_place_commit(int offset);
  void sweep_follow();
  void follow_enabled();
  void check_frame_count(const char* when);
  void sweep_shadow();
  void sweep_enable();
  void sweep_tag_commit();
  void sweep_read_write();
  void report_sweep();
  void report_offsets(const char* what, const std::map<int64_t, uint32_t>& offsets,
                      const std::map<int64_t, std::string>& outcomes);
  void do_reset();
  uint32_t tag_of(uint32_t frame) const;
  std::vector<uint16_t> source_pixels(uint32_t frame, uint32_t width, uint32_t height);
  void report_scope();
  void report_measurements();

  void fail(const char* format, ...);
  void note(const char* format, ...);
  [[noreturn]] void abort_run(const char* format, ...);

  HdrOptions options_;
  VerilatedContext* context_;
  std::unique_ptr<Vdpl_hdr_tb> top_;
  CpdSource source_;
  HdrModel model_;
  std::unique_ptr<AxiMemory> memory_;
  std::unique_ptr<HdrScene> scene_;
  Random random_;
  Random ready_random_;
  Random probe_random_;

  // Pins and registers as the harness drives and sees them
  ControlPins control_;
  ControlFire fire_;
  PendingWrite pending_write_;
  PendingWrite ready_write_;
  bool write_ready_ = false;
  AxiSlavePins memory_pins_;
  bool reset_n_ = false;
  bool last_irq_ = false;
  uint64_t read_address_cycle_ = 0;
  uint64_t read_data_cycle_ = 0;
  uint64_t write_taken_cycle_ = 0;
  uint64_t write_done_cycle_ = 0;
  uint32_t reset_cycle_ = 0;
  bool enabled_ = false;
  bool out_enabled_ = true;
  bool in_handler_ = false;
  bool force_ready_ = false;
  bool out_ready_ = true;
  uint32_t stall_left_ = 0;
  uint64_t next_stall_ = 0;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  HdrSet shadow_;
  HdrSet source_set_;

  // Start-of-frame handling seen through the cover module
  uint32_t seen_now_ = 0;
  uint32_t takes_now_ = 0;
  uint64_t takes_total_ = 0;
  uint64_t last_take_cycle_ = 0;
  std::deque<TakenBeat> deferred_;
  uint64_t release_at_ = 0;

  // Start-of-frame beats dropped by a disabled front end, which the enable sweeps follow
  bool track_drops_ = false;
  uint32_t drops_now_ = 0;
  uint64_t drops_total_ = 0;
  uint64_t last_drop_cycle_ = 0;

  // Frames of the model and the output port
  std::map<uint64_t, FrameTrack> frames_;
  uint64_t read_sequence_ = 0;
  uint64_t write_sequence_ = 0;
  std::deque<SeenBeat> seen_;
  std::deque<WantBeat> want_;
  uint64_t results_popped_ = 0;
  uint64_t frames_done_ = 0;
  uint64_t frames_done_total_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t beats_compared_ = 0;
  uint64_t words_compared_ = 0;
  uint64_t frames_checked_ = 0;
  std::vector<uint64_t> frame_end_cycles_;
  std::vector<uint32_t> frame_end_buffers_;
  std::deque<uint64_t> irq_waits_;
  uint64_t last_done_cycle_ = 0;

  // Frame accounting on the port's own tuser and tlast
  bool port_frame_open_ = false;
  uint64_t port_pixels_ = 0;
  uint64_t port_lines_ = 0;
  uint64_t port_frames_ = 0;
  std::deque<std::pair<uint32_t, uint32_t>> port_geometry_;

  // Interrupts
  std::vector<bool> irq_trace_;
  uint64_t irq_delay_min_ = ~0ull;
  uint64_t irq_delay_max_ = 0;
  uint64_t clear_taken_cycle_ = 0;
  uint64_t clear_done_cycle_ = 0;
  uint64_t done_seen_ = 0;
  uint64_t geom_seen_ = 0;
  uint64_t mem_seen_ = 0;
  uint64_t tag_seen_ = 0;
  uint64_t commits_seen_ = 0;
  uint32_t empty_handlers_ = 0;
  uint32_t expo_at_read_ = 3;
  uint32_t irq_owned_ = 0;  // bits that a sweep clears itself, masked between its writes

  // Events
  bool event_done_ = false;
  bool reenable_pending_ = false;
  bool out_restore_pending_ = false;
  int64_t reset_at_cycle_ = -1;
  uint32_t resets_ = 0;
  uint32_t commits_ = 0;
  int sweep_learned_ = -1;
  uint64_t sweep_release_cycle_ = 0;
  uint32_t sweep_step_ = 0;
  int64_t commit_write_cycle_ = -1;
  std::map<int64_t, uint32_t> sweep_offsets_;
  uint32_t sweep_hits_ = 0;
  uint32_t sweep_taken_ = 0;
  bool err_written_ = false;
  std::map<int64_t, uint32_t> irq_clear_offsets_;
  std::map<int64_t, std::string> irq_clear_outcomes_;
  bool follow_pending_ = false;
  bool follow_takes_ = false;
  int64_t follow_offset_ = 0;
  std::map<int64_t, std::string> sweep_outcomes_;
  bool hold_after_sof_ = false;
  std::map<uint32_t, uint32_t> tag_override_;  // source frame: tag

  // Measurements
  bool measure_latency_ = false;
  uint64_t max_latency_ = 0;
  uint64_t latency_samples_ = 0;
  uint64_t line_period_sum_ = 0;
  uint64_t line_period_count_ = 0;
  uint64_t handled_sequence_ = 0;
  uint32_t handled_line_ = 0;
  uint32_t handled_beat_ = 0;
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> accept_by_frame_;  // source frame: valid, accepted

  uint64_t failures_ = 0;
};
