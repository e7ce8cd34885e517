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

  // Register set and tables that the next start of frame takes. Both act as a COMMIT,
  // which stays pending until a start of frame takes it.
  void set_next_config(const DplRegs& regs, const DplTables& tables);
  void set_next_regs(const DplRegs& regs);
  bool pending() const;

  // Table window write, applied when its OKAY response arrives. It goes to the bank
  // that the pending set does not select, or without a pending commit to the bank
  // that the newest accepted frame does not use (bank 1 before the first frame).
  void write_table(uint32_t address, uint32_t data);

  // Table write answered with SLVERR: nothing is stored and ERR.TABLE_BUSY is recorded
  void reject_table_write();
  uint32_t table_bank(uint32_t address) const;
  const DplTables& tables() const;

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

// Tile statistics

constexpr uint32_t kDplTiles = 256;
constexpr uint32_t kDplTileWords = 64;
constexpr uint32_t kDplBins = 32;

// One output pixel as the statistics unit receives it
struct DplStsPixel {
  bool pad = false;
  bool floor = false;
  int32_t s0 = 0;         // signed s0 code
  uint32_t dolp = 0;      // DoLP16 code
  uint32_t aolp = 0xFFFF; // AoLP16 code
};

// Tile boundaries: tile column i holds beats column[i] to column[i + 1] - 1, row j lines row[j] to row[j + 1] - 1
struct DplTileGrid {
  uint32_t column[17] = {};
  uint32_t row[17] = {};
  DplTileGrid(uint32_t wout, uint32_t hout);
  uint32_t tile_of(uint32_t x, uint32_t y) const;

 private:
  std::vector<uint8_t> column_of_beat_;
  std::vector<uint8_t> row_of_line_;
};

// Expected tile, each field as a closed range
struct DplTileExpect {
  uint32_t pixels = 0;
  uint64_t s0 = 0;
  uint64_t dolp_low = 0;
  uint64_t dolp_high = 0;
  uint32_t count_low = 0;
  uint32_t count_high = 0;
  std::array<uint32_t, kDplBins> hist_low{};
  std::array<uint32_t, kDplBins> hist_high{};
  uint64_t hist_total_low = 0;
  uint64_t hist_total_high = 0;
  bool undefined = false;  // reserved layout: only the unused words are defined
};

// Builds the expected tiles pixel by pixel, so a frame need not be held
class DplStsAccumulator {
 public:
  // Slack in codes around the reference DoLP16 and AoLP16 (0 for exact codes)
  DplStsAccumulator(uint32_t wout, uint32_t hout, uint32_t threshold, uint32_t dolp_slack,
                    uint32_t aolp_slack);
  void add(uint32_t x, uint32_t y, const DplStsPixel& pixel);
  void mark_undefined();
  const std::vector<DplTileExpect>& tiles() const { return tiles_; }
  const DplTileGrid& grid() const { return grid_; }

 private:
  DplTileGrid grid_;
  uint32_t threshold_;
  uint32_t dolp_slack_;
  uint32_t aolp_slack_;
  std::vector<DplTileExpect> tiles_;
};

class DplStats {
 public:
  // Expected tiles of a reference frame, with the tolerances of the DoLP16 and AoLP16 planes
  static std::vector<DplTileExpect> expect(const DplFrameOut& frame);

  // Expected tiles of codes as driven into the unit, exact
  static std::vector<DplTileExpect> expect_exact(uint32_t wout, uint32_t hout, uint32_t threshold,
                                                 const std::vector<DplStsPixel>& pixels);

  // Compare the 64 words of a tile; why names every field that is out of range
  static bool check(const DplTileExpect& expected, const uint32_t* observed, std::string* why);
};

// Publish, release and overrun rules, and the order of FRAME_DONE
class DplStsControl {
 public:
  enum class Outcome { none, published, discarded };

  void reset();

  // One cycle: the release is taken before a frame end in the same cycle
  Outcome step(bool release, bool frame_end, uint32_t frame_number);

  bool published() const { return published_; }
  uint32_t published_frame() const { return published_frame_; }
  uint32_t overruns() const { return overruns_; }

  // A frame entered; its FRAME_DONE waits for its outcome and for done()
  void open(uint32_t frame_number);

  // The rest of the oldest frame without "done" (packing or DMA) has finished
  bool done(std::string* why);

  // Check a FRAME_DONE: the oldest open frame must have its outcome and be done
  bool frame_done(uint32_t* frame_number, std::string* why);

  size_t open_frames() const { return frames_.size(); }

 private:
  struct Frame {
    uint32_t number = 0;
    bool decided = false;
    bool done = false;
  };
  bool published_ = false;
  uint32_t published_frame_ = 0;
  uint32_t overruns_ = 0;
  std::vector<Frame> frames_;
};
