# Dipolog-ISP

Dipolog-ISP is a polarization image signal processor for sensors with a 2×2
micropolarizer mosaic. It takes four pixels a clock of RAW8, RAW10 or RAW12
video over AXI4-Stream, checks and crops the frame, demosaics it, forms
calibrated Stokes parameters, computes the degree and angle of linear
polarization, and writes up to five planes to memory through a 256-bit
AXI4 write master. Firmware controls it over AXI4-Lite.

```
 s_axis_video ──► dpl_fe ──► dpl_dms ──► dpl_cal ──► dpl_pol ──┬──► dpl_map ──► dpl_dma ──► m_axi
   (64-bit,       geometry   demosaic    calibrated  CORDIC    │    plane        bursts,
    4 pixels)     ROI, black             Stokes      DoLP,AoLP │    packing      ring of 3
                  level,                                       └──► dpl_sts
                  window                                            tile statistics
 s_axil ◄──► dpl_reg: shadow and active registers, table windows, statistics read-out, irq
```

The specification is [doc/interface.rst](doc/interface.rst). The register
header for software is [sw/dpl_regs.h](sw/dpl_regs.h).

## Features

- AXI4-Stream video input, four 16-bit pixels a beat, RAW8, RAW10 or RAW12,
  lines of 64 to 5,376 pixels and frames of 8 to 8,192 lines, taken through
  a register slice so that no input reaches `tready` in the same cycle.
- A geometry checker that makes every frame exactly W×H: it pads short
  lines, drops long ones, closes a line without `tlast`, pads a frame cut
  short by an early start of frame, drops extra lines, and records six error
  codes with the first one's frame.
- An ROI origin at any pixel, with pad pixels that leave the pipeline
  invalid and a mirror at the last real row and column, so no real result
  uses a pad pixel.
- Saturation clamp, black level per orientation and alignment to 12 bits.
- Static defect correction from a list of up to 4,096 sorted sensor
  coordinates in two banks, matched four a beat, and dynamic hot and cold
  detection, both replacing the pixel with the median of its eight
  same-orientation neighbours.
- Three demosaic modes: the bilinear kernel of the Stokes imaging pipeline
  paper, an edge-directed Hamilton–Adams mode with a programmable fall-back
  ratio, and superpixel at full and half resolution.
- Calibrated Stokes from a grid of up to 33×33 knots of 3×4 Q2.14 matrices
  in two banks, any spacing from 32 to 256, bilinear in sensor coordinates,
  48 multiplies a clock, and an exact ideal-matrix bypass.
- DoLP and AoLP from four normalized vectoring CORDIC lanes and a
  table-seeded Newton-Raphson reciprocal, with the floor, clamp and invalid
  codes.
- An HSV color map to RGB888 with a two-bank tone table.
- Five plane slots, each any of S0, S1, S2, DoLP8/16, AoLP8/16 or RGB.
- 16×16 tile statistics (s0 sum, DoLP sum, count above a threshold and a
  32-bin AoLP histogram weighted by DoLP), double-buffered and handed to
  firmware by publish and release.
- A 256-bit AXI4 write DMA with per-plane FIFOs, bursts of up to 16 beats
  that never cross 4 KB, oldest-first arbitration, up to 16 bursts
  outstanding, a ring of three frame buffers and frame abort on an error
  response.
- AXI4-Lite registers with a shadow set committed at the start of a frame,
  table windows that write the bank not in use, and a level interrupt.

## Build and test

You need Verilator, slang, Python 3 with NumPy and SciPy, a C++17 compiler,
and the team's simulator and synthesis tool, which `tools/` names with their
versions and commands.

| Command | What it does |
| --- | --- |
| `make test SEED=7` | builds the testbench with the simulator and runs the suite of `dv/tests/suite.txt` |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | the synthesis tool's elaboration check for latches, loops and bad drivers |
| `make synth` | synthesis of the full design for ASAP7 at the slow corner |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, with Verilator |
| `make formal` | the bounded proofs of the DMA's outstanding bursts and the statistics forwarding |
| `make mutants` | runs the 30 rows of the mutant table `dv/mutants/table.csv` |

`make test` runs the reference model's self-test and its NumPy checks, the
RAM wrapper, demosaic, polarization, DMA and statistics unit testbenches,
and the top-level suite of `dv/tests/suite.txt`. `.ci/run` installs the
Python packages and runs `make lint test elab coverage formal mutants`.
`tools/README.rst` names the tools that run each step.

The testbench binary takes the scene and configuration on its command line,
for example:

```
obj_dir/Vdpl_tb --scene malus --w 5328 --h 64 --bits 12 --mosaic 90,45,135,0 --dms edge --planes s0,dolp8,aolp8 --mem-accept 0.6 --seed 7
```

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL, one module per file, with `.f` file lists (`rtl/dpl_top.f` is the whole block) |
| `dv/` | testbench top, C++ harness, reference model, bound checkers, unit testbenches and the test suite |
| `doc/` | specification, design review and fixed-point study |
| `syn/` | timing constraints and memory macro models |
| `sw/` | register header |
| `scripts/` | lint, table generators and the mutant script |
| `tools/` | everything that names the team's own tools |

## Measured results

Every figure names the make target that measured it, on this repository's
default seed. The targets are those of the requirements.

| Result | Target | Measured | Make target |
| --- | --- | --- | --- |
| input accepted, s0 + DoLP8 + AoLP8, memory accepting 60 %, one 5,328 × 64 frame | ≥ 99 % | 100.00 % in bilinear, edge and superpixel (`throughput_*`, `req_malus_5328`) | `make test` |
| latency, bilinear and superpixel, full and 75 % pace, full and half resolution | ≤ 3 line periods + 256 cycles | at most 2.93 line periods + 256 (`latency_bilinear_100` at W = 5,328) | `make test` |
| latency, edge mode | ≤ 4 line periods + 256 cycles | 3.64 line periods + 256 (`latency_edge_100`) | `make test` |
| latency, five planes at half resolution | ≤ 3 line periods + 256 cycles | 2.69 line periods + 256 (`latency_five_planes_half`) | `make test` |
| worst DoLP16 error inside the accuracy bounds, 8, 10 and 12 bits | ≤ 32 codes (2⁻¹¹) | 4.80, 5.00 and 4.88 codes; 7.23 over every s0 mantissa | `make pol-study` |
| worst AoLP16 error inside the accuracy bounds, 8, 10 and 12 bits | ≤ 0.05° | 0.0034°, 0.0036° and 0.0036° | `make pol-study` |
| polarization RTL against the study's fixed-point model | bit-exact | bit-exact on 200,000 vectors a seed | `make pol-unit` |
| RTL line coverage (Verilator points, after the listed exclusions) | ≥ 90 % | 99.9 % (89.6 % without the exclusions) | `make coverage` |
| RTL branch coverage | ≥ 90 % | 99.5 % | `make coverage` |
| test plan cover points | all hit | 66 of 66 | `make coverage` |
| mutants killed or waived | 30 of 30, at most 2 waived | see the known issues | `make mutants` |

`doc/pol_study.rst` describes the accuracy sweep. The top-level suite also
checks every DoLP and AoLP value against the reference model within the
specification's bounds.

Synthesis for ASAP7 at the slow corner (`make synth`, 1,876 ps clock) gives
252,344 cells and 146,312 µm², macros included. The synthesis tool's layout
estimate meets the clock with 3 ps to spare. The tool trades spare time for
area once the clock is met, so the margin is small by construction. The
tightest paths are in the calibration unit's coefficient and product
multiplies.

| Unit | Cells | Area (µm²) |
| --- | --- | --- |
| `dpl_reg` | 8,684 | 1,310 |
| `dpl_fe` | 20,109 | 29,262 |
| `dpl_dms` | 22,223 | 18,219 |
| `dpl_cal` | 78,623 | 31,924 |
| `dpl_pol` | 31,321 | 5,574 |
| `dpl_map` | 41,120 | 5,207 |
| `dpl_sts` | 23,490 | 44,013 |
| `dpl_dma` | 26,729 | 10,799 |

The memories map to 180 single-port 128 × 64 macros, 119 single-port
256 × 32 macros and 25 register-file 128 × 64 macros.

## Known issues
Each line is a missed target, a check not yet run or a weakness found by a
test, a probe or by reasoning. None of them is known data corruption or a
hang in the specified range of operation.

- The release flow is not built: there is no `make pnr`, so no layout, no
  check of hold time or of the fast corner, no equivalence proof of a
  routed netlist and no simulation of the synthesized netlist has been
  run. Timing rests on the synthesis tool's layout estimate alone, which
  meets the clock with 3 ps to spare.
- The proofs of `make formal` are bounded: the DMA's outstanding-burst
  accounting to 21 cycles at one plane slot and four outstanding bursts,
  and the statistics forwarding to 16 cycles at 2 × 8 tiles with narrow
  sums. Unbounded attempts did not finish within 25 minutes.
- Four rows of the mutant table are not killed by a test. Two are waived
  as equivalent by reasoning (rows 8 and 26, with their reasons in the
  table), and two are proved equivalent by the unbounded proofs
  `make formal-mutant-25` and `make formal-mutant-28`, which
  `make mutants` runs. The case
  `reset_frame_drain`, which kills row 12, kills it only when the reset
  falls within three cycles of a frame's last beat leaving the map, so it
  must be retuned when that pipeline's latency changes.
- Defect list entries in the rows that the ROI crop drops are walked at the
  start of the first kept row, four a beat, so a long list with such
  entries can miss defects in that row's first beats. Firmware should leave
  them out, as the specification says.
- Edge mode improves on bilinear on horizontal and diagonal edges but was
  about 2 % worse in RMS error on vertical edges, and doubled the error on a
  smooth ramp (0.5 to 1.1 LSB), in a check of synthetic scenes made while
  the mode was designed. That check is not part of the repository.
- With write responses spread over 200 to 400 cycles, input acceptance at
  W = 5,328 fell to 84 % in a DMA unit run made during design, because
  16 outstanding bursts of 8 words do not cover the latency at a
  `BURST_AGE` of 64. The target, at a 200-cycle response, is met.
- At W = 64, 16 outstanding bursts cover a 200-cycle response only at about
  42 % of the full input rate, as the specification states. No target
  applies there.
- The statistics tile memories map to 120 macros that are each half used,
  which costs area.
- The coverage figures come from the top-level suite only; the unit
  testbenches are not merged in. Line coverage is 89.6 % before the
  exclusions of `dv/coverage/exclusions.txt`, most of which is the
  calibration reciprocal table, of which a frame reads one entry.
- The cover point of bursts cut at a 4 KB boundary judges the cut from the
  active plane registers when the burst's address is sent, so a burst sent
  after a commit that changed them can be counted wrongly.
- Reserved `FORMAT.LAYOUT` values (not a permutation) keep the geometry and
  the writes, but the plane values are undefined.
