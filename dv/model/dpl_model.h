// Dipolog-ISP transaction-level reference model

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

// Register values as firmware wrote them, by byte offset (0x000 to 0x1FF)
struct DplRegs {
  std::array<uint32_t, 0x200 / 4> word{};
  uint32_t get(uint32_t offset) const { return word[offset / 4]; }
  void set(uint32_t offset, uint32_t value) { word[offset / 4] = value; }
  static DplRegs reset_values();
};

// Table contents, both banks, as written through the windows
struct DplTables {
  std::vector<uint32_t> defect[2];
  std::vector<std::array<int16_t, 12>> cal[2];
  std::array<uint8_t, 256> tone[2]{};
  DplTables();
};

// One input beat as accepted by the block
struct DplInBeat {
  std::array<uint16_t, 4> pix{};
  bool sof = false;
  bool eol = false;
};

// Reference result of one output pixel
struct DplPixel {
  bool pad = false;
  bool sat = false;
  bool clamp = false;
  bool floor = false;
  std::array<int32_t, 4> intensity{};  // I0, I45, I90, I135 as 12.2 codes
  int32_t s0 = 0;
  int32_t s1 = 0;
  int32_t s2 = 0;
  double dolp = 0.0;      // before the clamp, so it can exceed 1
  double aolp_deg = 0.0;  // [0, 180)
};

// Reference result of one frame
struct DplFrameOut {
  uint32_t number = 0;
  uint32_t width = 0;
  uint32_t height = 0;
  uint32_t wout = 0;
  uint32_t hout = 0;
  DplRegs regs;
  DplTables tables;
  std::vector<DplPixel> pixels;
};

class DplModel {
 public:
  DplModel();
  ~DplModel();
  DplModel(const DplModel&) = delete;
  DplModel& operator=(const DplModel&) = delete;

  // Reset state, as aresetn does
  void reset();

  // CTRL.ENABLE as seen by the front end; clearing it pads the open frame
  void set_enable(bool enable);

  // Register set and tables that the next start of frame takes
  void set_next_config(const DplRegs& regs, const DplTables& tables);

  // Feed an accepted input beat
  void push_beat(const DplInBeat& beat);

  // Take a finished frame, oldest first
  bool pop_frame(DplFrameOut& frame);

  // Geometry error state: ERR bits and ERR_FIRST as the block reports them
  uint32_t err_bits() const;
  uint32_t err_first() const;
  void clear_err(uint32_t bits);

  // DMA error response, which shares ERR and ERR_FIRST with the geometry codes
  void note_dma_error(uint32_t frame_number);

  // Occurrences of one error code recorded since reset
  uint32_t err_events(uint32_t code) const;

  // Start-of-frame beats taken while enabled (FRAME_COUNT)
  uint32_t frames_opened() const;

  // Plane encoding of a reference pixel for a format (exact value)
  static uint32_t encode(uint32_t format, const DplPixel& pixel, const DplRegs& regs,
                         const DplTables& tables);

  // Check an observed plane value against the reference within the specified tolerance
  static bool check(uint32_t format, const DplPixel& pixel, uint32_t observed,
                    const DplRegs& regs, const DplTables& tables, std::string* why);

  static uint32_t bytes_per_pixel(uint32_t format);

  // DoLP, AoLP and the floor and clamp flags from the Stokes codes
  static void describe(DplPixel& pixel, int32_t floor_code);

  // True where the block's clamp flag may differ from the reference
  static bool clamp_may_differ(const DplPixel& pixel);

  // True when FORMAT.LAYOUT is a permutation; otherwise plane values are undefined
  static bool layout_valid(const DplRegs& regs);

 private:
  struct State;
  State* state_;
};
