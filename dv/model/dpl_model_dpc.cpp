// Defect correction

#include "dpl_model_dpc.h"

#include <algorithm>

#include "../../sw/dpl_regs.h"

namespace {

constexpr uint32_t kListEntries = 4096;
constexpr uint32_t kKeyMask = 0x03FFFFFFu;
constexpr uint32_t kRowKey = 8192;

}  // namespace

DplDpcSetup DplDpcSetup::from_regs(const DplRegs& regs) {
  DplDpcSetup setup;
  const uint32_t control = regs.get(DPL_DPC);
  const uint32_t thresholds = regs.get(DPL_DPC_THRESH);
  setup.static_enable = (control & DPL_DPC_STATIC_EN) != 0;
  setup.dynamic_enable = (control & DPL_DPC_DYNAMIC_EN) != 0;
  setup.bank = (control & DPL_DPC_BANK) ? 1 : 0;
  setup.count = std::min<uint32_t>((control & DPL_DPC_COUNT_MASK) >> DPL_DPC_COUNT_SHIFT, kListEntries);
  setup.hot = static_cast<int32_t>((thresholds >> DPL_DPC_HOT_SHIFT) & DPL_DPC_THRESH_MASK);
  setup.cold = static_cast<int32_t>((thresholds >> DPL_DPC_COLD_SHIFT) & DPL_DPC_THRESH_MASK);
  return setup;
}

namespace DplDpc {

int32_t median(std::array<int32_t, 8> values) {
  std::sort(values.begin(), values.end());
  return (values[3] + values[4]) >> 1;
}

std::vector<uint8_t> walk(const std::vector<uint32_t>& list, uint32_t count, uint32_t width,
                          uint32_t height) {
  std::vector<uint8_t> marked(static_cast<size_t>(width) * height, 0);
  const uint32_t entries = std::min<uint32_t>(count, static_cast<uint32_t>(list.size()));
  uint32_t next = 0;

  // Walk every sensor row beat by beat, the rows that the crop drops included
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t beat = 0; beat < width / 4; beat++) {
      const uint32_t key = kRowKey * y + 4 * beat;
      for (uint32_t taken = 0; taken < 4 && next < entries; taken++) {
        const uint32_t entry = list[next] & kKeyMask;
        if (entry > key + 3) break;
        next++;

        // Entries below the beat's first key lie behind the walk
        if (entry >= key) marked[static_cast<size_t>(y) * width + 4 * beat + (entry - key)] = 1;
      }
    }
  }
  return marked;
}

uint32_t correct(const DplDpcSetup& setup, const DplTables& tables, uint32_t width, uint32_t height,
                 uint32_t x0, uint32_t y0, const DplDpcArea& area) {
  if (!setup.static_enable && !setup.dynamic_enable) return 0;
  const std::vector<uint8_t> marked =
      walk(tables.defect[setup.bank], setup.static_enable ? setup.count : 0, width, height);

  // Neighbors use the values before correction
  const size_t pixels = static_cast<size_t>(area.real_width) * area.real_height;
  const std::vector<int32_t> value(area.value, area.value + pixels);
  const std::vector<uint8_t> saturated(area.saturated, area.saturated + pixels);
  uint32_t corrected = 0;

  for (int32_t y = 0; y < area.real_height; y++) {
    for (int32_t x = 0; x < area.real_width; x++) {
      const size_t index = static_cast<size_t>(y) * area.real_width + x;
      if (area.pad[index]) continue;

      // Gather the eight same-orientation neighbors through the mirror
      std::array<int32_t, 8> neighbor{};
      bool neighbor_sat = false;
      bool neighbor_pad = false;
      int count = 0;
      for (int32_t dy = -2; dy <= 2; dy += 2) {
        for (int32_t dx = -2; dx <= 2; dx += 2) {
          if (dx == 0 && dy == 0) continue;
          const int32_t row = area.row_map[y + dy + 2];
          const int32_t column = area.column_map[x + dx + 2];

          // A one-pixel real area has no pixel at odd offsets, which count as zero
          if (row < 0 || column < 0) {
            neighbor[count++] = 0;
            continue;
          }
          const size_t source = static_cast<size_t>(row) * area.real_width + column;
          neighbor[count++] = value[source];
          neighbor_sat |= saturated[source] != 0;
          neighbor_pad |= area.pad[source] != 0;
        }
      }
      if (neighbor_pad) continue;

      // Decide whether it is listed, hot or cold
      std::array<int32_t, 8> sorted = neighbor;
      std::sort(sorted.begin(), sorted.end());
      const int32_t own = value[index];
      const bool clipped = saturated[index] != 0;
      const bool listed = marked[static_cast<size_t>(y + y0) * width + x + x0] != 0;
      const bool hot = setup.dynamic_enable && !clipped && own - sorted[7] > setup.hot;
      const bool cold = setup.dynamic_enable && !clipped && sorted[0] - own > setup.cold;
      if (!listed && !hot && !cold) continue;

      area.value[index] = (sorted[3] + sorted[4]) >> 1;
      area.saturated[index] = neighbor_sat ? 1 : 0;
      corrected++;
    }
  }
  return corrected;
}

}  // namespace DplDpc
