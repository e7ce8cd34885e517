// Color map reference

#pragma once

#include <cstdint>
#include <string>

#include "dpl_model.h"

namespace DplRgb {

// Flag byte in bits 27:24 of the RGB pixel
uint32_t flags(const DplPixel& pixel);

// Tone table entry that gives the pixel's value
uint32_t tone(const DplPixel& pixel, const DplRegs& regs, const DplTables& tables);

// Hexcone conversion, hue in degrees and saturation and value in [0, 1], channels in codes before rounding
void hexcone(double hue_deg, double saturation, double value, double channel[3]);

// Channel tolerance in codes for the frame's gain
uint32_t tolerance(const DplRegs& regs);

// RGB pixel of the double-precision reference, rounded, with the flag byte
uint32_t encode(const DplPixel& pixel, const DplRegs& regs, const DplTables& tables);

// Observed RGB pixel against the reference: flags and gray exact, channels of a valid pixel within tolerance
bool check(const DplPixel& pixel, uint32_t observed, const DplRegs& regs, const DplTables& tables,
           std::string* why);

}  // namespace DplRgb
