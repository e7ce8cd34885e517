// Demosaic frames through the reference model

#pragma once

#include <cstdint>
#include <vector>

#include "dpl_model.h"
#include "dpl_regs.h"

struct DmsFrameSetup {
  uint32_t width = 64;
  uint32_t height = 8;
  uint32_t x0 = 0;
  uint32_t y0 = 0;
  uint32_t layout = 0x36;  // orientation codes at sensor (0,0), (1,0), (0,1), (1,1)
  uint32_t demosaic = DPL_FORMAT_DMS_EDGE;
  bool half = false;
  uint32_t ratio = 0x18;
  uint32_t black[4] = {0, 0, 0, 0};
  uint32_t short_line = 0;  // line ended halfway, so the geometry checker pads it (0: none)
};

// Feed a 12-bit sensor frame to the model with calibration bypassed
inline bool dms_model_frame(const DmsFrameSetup& setup, const std::vector<uint32_t>& raw, DplFrameOut* frame) {
  DplRegs regs = DplRegs::reset_values();
  regs.set(DPL_GEOM_SIZE, setup.width | (setup.height << DPL_GEOM_HEIGHT_SHIFT));
  regs.set(DPL_GEOM_ROI, setup.x0 | (setup.y0 << DPL_GEOM_Y0_SHIFT));
  regs.set(DPL_FORMAT, DPL_FORMAT_BITS_12 | (setup.layout << DPL_FORMAT_LAYOUT_SHIFT) |
                           (setup.demosaic << DPL_FORMAT_DMS_SHIFT) | (setup.half ? DPL_FORMAT_HALF : 0));
  regs.set(DPL_BLACK_0_45, setup.black[0] | (setup.black[1] << DPL_BLACK_HI_SHIFT));
  regs.set(DPL_BLACK_90_135, setup.black[2] | (setup.black[3] << DPL_BLACK_HI_SHIFT));
  regs.set(DPL_DMS_RATIO, setup.ratio);
  regs.set(DPL_CAL, regs.get(DPL_CAL) | DPL_CAL_BYPASS);

  DplModel model;
  model.set_next_config(regs, DplTables());
  model.set_enable(true);
  const uint32_t beats = setup.width / 4;
  for (uint32_t y = 0; y < setup.height; y++) {
    for (uint32_t b = 0; b < beats; b++) {
      DplInBeat beat;
      for (int lane = 0; lane < 4; lane++)
        beat.pix[lane] = static_cast<uint16_t>(raw[static_cast<size_t>(y) * setup.width + 4 * b + lane]);
      beat.sof = y == 0 && b == 0;
      beat.eol = b + 1 == beats || (setup.short_line != 0 && y == setup.short_line && b == beats / 2);
      model.push_beat(beat);
      if (beat.eol) break;
    }
  }
  return model.pop_frame(*frame) && !frame->pixels.empty() &&
         frame->pixels.size() == static_cast<size_t>(frame->wout) * frame->hout;
}
